# M13 against the unmutated RTL

[gold]
read_slang gold/rtl/bkn_pkg.sv gold/rtl/bkn_list_writer_pkg.sv dv/formal/eqy/ram_box.sv gold/rtl/bkn_list_writer_image.sv --top bkn_list_writer_image
prep -top bkn_list_writer_image

[gate]
read_slang rtl/bkn_pkg.sv rtl/bkn_list_writer_pkg.sv dv/formal/eqy/ram_box.sv rtl/bkn_list_writer_image.sv --top bkn_list_writer_image
prep -top bkn_list_writer_image

[collect *]
group *

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1
