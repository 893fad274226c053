# M15 against the unmutated RTL

[gold]
# slang stops on the out-of-range element of the mutant's third generate pass, which
# Verilator builds with a warning, so the check is kept as a warning on both sides
read_slang -Wno-index-oob gold/rtl/bkn_pkg.sv gold/rtl/bkn_list_writer_pkg.sv dv/formal/eqy/ram_box.sv gold/rtl/bkn_list_writer_records.sv --top bkn_list_writer_records
prep -top bkn_list_writer_records

[gate]
read_slang -Wno-index-oob rtl/bkn_pkg.sv rtl/bkn_list_writer_pkg.sv dv/formal/eqy/ram_box.sv rtl/bkn_list_writer_records.sv --top bkn_list_writer_records
prep -top bkn_list_writer_records

[collect *]
group *

[strategy smt]
use sby
engine smtbmc bitwuzla
depth 1
