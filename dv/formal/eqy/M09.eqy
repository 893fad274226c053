# M09 against the unmutated RTL

[gold]
# Keep the submodules as black boxes, because the line is in the top of the list writer
read_slang --keep-hierarchy --no-proc gold/rtl/bkn_pkg.sv gold/rtl/bkn_list_writer_pkg.sv gold/rtl/common/bkn_fifo.sv gold/rtl/common/bkn_ram_1r1w.sv gold/rtl/bkn_list_writer_alloc.sv gold/rtl/bkn_list_writer_records.sv gold/rtl/bkn_list_writer_image.sv gold/rtl/bkn_list_writer_lines.sv gold/rtl/bkn_list_writer_retire.sv gold/rtl/bkn_list_writer_tail.sv gold/rtl/bkn_list_writer_launch.sv gold/rtl/bkn_list_writer_cache.sv gold/rtl/bkn_list_writer.sv --top bkn_list_writer
blackbox bkn_list_writer_* bkn_fifo* bkn_ram_1r1w*
prep -top bkn_list_writer

[gate]
read_slang --keep-hierarchy --no-proc rtl/bkn_pkg.sv rtl/bkn_list_writer_pkg.sv rtl/common/bkn_fifo.sv rtl/common/bkn_ram_1r1w.sv rtl/bkn_list_writer_alloc.sv rtl/bkn_list_writer_records.sv rtl/bkn_list_writer_image.sv rtl/bkn_list_writer_lines.sv rtl/bkn_list_writer_retire.sv rtl/bkn_list_writer_tail.sv rtl/bkn_list_writer_launch.sv rtl/bkn_list_writer_cache.sv rtl/bkn_list_writer.sv --top bkn_list_writer
blackbox bkn_list_writer_* bkn_fifo* bkn_ram_1r1w*
prep -top bkn_list_writer

[collect *]
group *

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1
