[tasks]
pool
pool_cover
bmc
cover
segments
segments_cover

[options]
pool: mode prove
pool: depth 2
pool_cover: mode cover
pool_cover: depth 24
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 18
cover: vcd off
segments: mode bmc
segments: depth 14
segments_cover: mode cover
segments_cover: depth 14
segments_cover: vcd off

[engines]
pool: smtbmc yices
pool_cover: smtbmc yices
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
segments: smtbmc bitwuzla
segments_cover: smtbmc bitwuzla

[script]
pool: read_slang -D FORMAL bkn_pkg.sv bkn_list_writer_pkg.sv bkn_list_writer_alloc.sv formal_list_writer_alloc.sv --top formal_list_writer_alloc
pool_cover: read_slang -D FORMAL bkn_pkg.sv bkn_list_writer_pkg.sv bkn_list_writer_alloc.sv formal_list_writer_alloc.sv --top formal_list_writer_alloc
bmc: read_slang -D FORMAL -G FREE_HANDSHAKES=1 bkn_pkg.sv bkn_list_writer_pkg.sv bkn_fifo.sv bkn_ram_1r1w.sv bkn_list_writer_alloc.sv bkn_list_writer_records.sv bkn_list_writer_image.sv bkn_list_writer_lines.sv bkn_list_writer_retire.sv bkn_list_writer_tail.sv bkn_list_writer_launch.sv bkn_list_writer_cache.sv bkn_list_writer.sv formal_list_writer.sv --top formal_list_writer
cover: read_slang -D FORMAL -G FREE_HANDSHAKES=0 bkn_pkg.sv bkn_list_writer_pkg.sv bkn_fifo.sv bkn_ram_1r1w.sv bkn_list_writer_alloc.sv bkn_list_writer_records.sv bkn_list_writer_image.sv bkn_list_writer_lines.sv bkn_list_writer_retire.sv bkn_list_writer_tail.sv bkn_list_writer_launch.sv bkn_list_writer_cache.sv bkn_list_writer.sv formal_list_writer.sv --top formal_list_writer
pool: prep -top formal_list_writer_alloc
pool_cover: prep -top formal_list_writer_alloc
bmc: prep -top formal_list_writer
cover: prep -top formal_list_writer
segments: read_slang -D FORMAL -D FORMAL_SEGMENTS -G FREE_HANDSHAKES=1 -G POOL_UNITS=4 bkn_pkg.sv bkn_list_writer_pkg.sv bkn_fifo.sv bkn_ram_1r1w.sv bkn_list_writer_alloc.sv bkn_list_writer_records.sv bkn_list_writer_image.sv bkn_list_writer_lines.sv bkn_list_writer_retire.sv bkn_list_writer_tail.sv bkn_list_writer_launch.sv bkn_list_writer_cache.sv bkn_list_writer.sv formal_list_writer.sv --top formal_list_writer
segments_cover: read_slang -D FORMAL -D FORMAL_SEGMENTS -G FREE_HANDSHAKES=0 -G POOL_UNITS=4 bkn_pkg.sv bkn_list_writer_pkg.sv bkn_fifo.sv bkn_ram_1r1w.sv bkn_list_writer_alloc.sv bkn_list_writer_records.sv bkn_list_writer_image.sv bkn_list_writer_lines.sv bkn_list_writer_retire.sv bkn_list_writer_tail.sv bkn_list_writer_launch.sv bkn_list_writer_cache.sv bkn_list_writer.sv formal_list_writer.sv --top formal_list_writer
segments: prep -top formal_list_writer
segments_cover: prep -top formal_list_writer

[files]
../../../rtl/bkn_pkg.sv
../../../rtl/bkn_list_writer_pkg.sv
../../../rtl/common/bkn_fifo.sv
../../../rtl/common/bkn_ram_1r1w.sv
../../../rtl/bkn_list_writer_alloc.sv
../../../rtl/bkn_list_writer_records.sv
../../../rtl/bkn_list_writer_image.sv
../../../rtl/bkn_list_writer_lines.sv
../../../rtl/bkn_list_writer_retire.sv
../../../rtl/bkn_list_writer_tail.sv
../../../rtl/bkn_list_writer_launch.sv
../../../rtl/bkn_list_writer_cache.sv
../../../rtl/bkn_list_writer.sv
../formal_defs.svh
formal_list_writer.sv
formal_list_writer_alloc.sv
