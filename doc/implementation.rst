Baikonur-TBR implementation on ASAP7
=====================================

The block is implemented with the OpenROAD flow on the ASAP7 platform at one
clock of 3,125 ps (320 MHz). The flow settings are in ``syn/config.mk`` and the
constraints in ``syn/constraint.sdc``. Every RAM is a ``bkn_ram_*`` wrapper, and
in the flow every wrapper array over 4,096 bits becomes a set of the platform's
register file macros.

RAM macros
----------

The wrappers use the three register file macros of the platform. They have one
read port and one write port with a write mask per bit, so they serve the
two-port wrapper directly and need no read-modify-write for a group mask.

======================  =====  =====  =========  ============  ===========
Macro                   Words  Bits   Area um2   Clock to Q    Setup
======================  =====  =====  =========  ============  ===========
``fakeregfile_32x46``   32     46     82.4       218 ps        50 ps
``fakeregfile_64x64``   64     64     229.3      218 ps        50 ps
``fakeregfile_128x64``  128    64     275.2      218 ps        50 ps
======================  =====  =====  =========  ============  ===========

The single-port ``fakeram7_*`` macros are not used. They cannot take a read
and a write in one clock, and by their LIB areas they store a bit in more area
than ``fakeregfile_128x64`` (0.042 against 0.034 um2). ``bkn_ram_1rw`` therefore
also maps to the register files, with both ports on the one address.

``bkn_ram_regfile`` builds an array of any shape from one macro type. For every
macro type and for 1, 2, 4 or 8 words per macro row it counts the macros that
the shape needs and picks the smallest total area. Words that share a row are
written through the bit mask, so a narrow deep RAM (2,048 x 9 bits) packs four
words per 64-bit row. The upper address bits select a row of macros, and only
that row is enabled for a read or a write.

The macro output is unknown after a clock without a read, while the wrappers
hold the data of the last read. The array keeps a copy of the read word in
flops and selects it when no read happened in the previous clock, so read
latency and hold behaviour at the wrapper ports are the same as on flops. A
read of the word written in the same clock returns the old word, as the
platform's behavioural models do. The LIB files state no collision rule, so a
real macro without that behaviour needs a bypass in ``bkn_ram_regfile``.

The group-masked wrapper ``bkn_ram_1r1w_mask`` has the ports of
``bkn_ram_1r1w`` plus ``i_wr_groups``, one write enable per group of
``WIDTH / GROUPS`` bits. On macros each group enable drives its bits of the
write mask. On flops it keeps one ``bkn_ram_1r1w`` per group.

Choosing macros or flops
------------------------

Each wrapper has a parameter ``MACROS``. Its default is 1 when ``BKN_MACROS``
is defined, which ``syn/config.mk`` does for the flow, and 0 otherwise. Arrays
of 4,096 bits or less stay in flops either way. Simulation, lint and Yosys
elaboration (``make elab``) therefore build flop arrays, and the mapped form is
simulated only by its own testbench.

The macro simulation models are in ``rtl/macros`` with the file list
``rtl/macros/asap7_macros.f``. They follow the pins of the LEF and LIB views.
Read data is unknown after a clock without a read, and an unknown write enable
or address makes the whole array unknown. The flow reads the LIB views, not
these models.

``make test-common_ram_macros`` runs each wrapper with ``MACROS`` set on the
macro models and with ``MACROS`` clear on flops, side by side, against a memory
model in the testbench. It covers the shapes of the design (for example the
23 x 563 FIFO, the 4,096 x 92 tail table, the 2,048 x 9 ticket tables and the
256 x 72 tag tables), the tile buffer colour, depth and stencil shapes with
group masks, a single-port RAM, and an array at the 4,096-bit limit. It checks
held data, reads of a word written in the same clock and partial group writes.

Mapped RAMs of bkn_top
----------------------

=====================================================  ======  ===========  ===============  ===============  ======
RAM                                                    Count   Words x bits Macro            Words per row    Macros
=====================================================  ======  ===========  ===============  ===============  ======
``u_list_writer.u_tail`` banks                         4       4,096 x 92   128x64           2                192
``u_list_writer.u_image`` banks                        32      320 x 32     128x64           2                64
``u_list_reader`` chain words, records and IDs         4       128 to 256   128x64           1                24
                                                               x 256
``u_mem_port`` read buffers                            6       16 or 64     32x46            1                60
                                                               x 258
``u_tri_setup.u_geometry`` FIFO                        1       23 x 563     32x46            1                13
``u_quad_dispatch`` issue and shadow tickets           8       2,048 x 9    128x64           4                32
``u_quad_order`` retire tickets                        4       2,048 x 9    128x64           4                16
``u_quad_order`` tag tables                            4       256 x 72     128x64           2                12
``u_zs`` state records                                 4       128 x 80     128x64           1                8
``g_blend`` state records                              4       128 x 172    128x64           1                12
``u_resolve_store`` beat buffers                       2       16 x 289     32x46            1                14
``u_tile_buffer`` colour, 8 byte groups                8       512 x 256    128x64           1                128
``u_tile_buffer`` depth and mirror, 32 byte groups     16      128 x 256    128x64           1                64
``u_tile_buffer`` stencil and mirror, 32 byte groups   16      32 x 256     32x46            1                96
=====================================================  ======  ===========  ===============  ===============  ======

In all, 623 macros with 145,417 um2 of macro area in the synthesis run, which
came before the depth and stencil mirrors. By the macro shapes above the mirrors
add 80 macros and 12,762 um2, which no synthesis run has measured yet. Each tile
buffer RAM (``bkn_tile_buffer_ram``) is one ``bkn_ram_1r1w_mask``, one per lane
and bank, and a depth or stencil bank has a second one as its mirror.

Synthesis and timing
--------------------

``make synth`` runs the flow's synthesis (slang front end) on every unit that
``bkn_top`` instantiates, at full size and with the RAM macros, and then times
each netlist with OpenROAD at the slow corner. The top level adds only wiring
between the units, so a path between units is timed in two halves, each
against the port delays of ``syn/constraint.sdc``. Every input and output has
a maximum delay of half the period outside the unit, so the two halves of a
path between units add up to one period, and a path from an input straight to
an output of a unit gets no time and must be registered. The minimum delay is
5% of the period. The tables below give, for each run, the port delay it was
timed against. A flat ``bkn_top`` is not synthesized,
because its first step grew past the memory that the machine allows.

The units run one at a time, smallest first. Each unit runs under a
wall-clock limit of 25 minutes (``SYNTH_TIMEOUT``, in seconds) and an address
space limit of 6 GB (``SYNTH_MEMORY``, in bytes), and ``SYNTH_JOBS`` sets how
many units run at once. A unit that fails, or is stopped by a limit, is
reported as failed with the time it ran, and the target then fails. A unit
whose report is newer than its sources, the common blocks and the flow files
is not run again, and a unit whose netlist is still current is only timed
again. You can name units on the command line, for example
``syn/synth.sh bkn_regs bkn_cmdq``.

The timing is taken before placement. The clock is ideal and wires have no
parasitics. The timing step first runs ``repair_design -pre_placement``, which
builds buffer trees by gain from pin loads alone and sizes cells against the
library's slew and capacitance limits, as the flow does after placement.
Without it the list writer's registered tail address, which reaches the
192 macros of the tail table, gave a slack of -480 ns, because its slew lay far
outside the library's tables and every gate behind it inherited the error.
Sizing alone left -157 ns. The reset input is not timed, because its net is
not buffered until placement.

The summary gives per unit the cell count, macros, area, worst slack with its
logic depth and end points, the number of failing endpoints and the seconds
that the last run took. A second line gives the worst path between flops,
which the port delays cannot hide. The report of each unit
(``build/synth/<unit>/reports/asap7/<unit>/base/bkn_timing.txt``) adds the
cells and area per block and the 20 worst endpoints, and
``bkn_worst_paths.txt`` beside it lists both worst paths cell by cell with
slew, load and fanout.

Kept modules
^^^^^^^^^^^^

Three units contain many copies of one large datapath, and flattened they do
not finish. ``bkn_raster`` and ``bkn_zs`` each hold 32 ``bkn_depth_sum``
instances, and ``bkn_blend`` holds eight ``bkn_blend_pixel`` and eight
``bkn_blend_f32`` instances. ``syn/synth.sh`` therefore synthesizes each of
these modules once as a design of its own, with its default parameters, and
synthesizes the unit with the module as a black box (``SYNTH_BLACKBOXES``).
The timing step then links the unit's netlist with the module netlists, so
the unit is timed flat, across the module boundaries, as one design. No
logic is optimized across a kept module's ports. The module's own run is
timed against the port delays like a unit, and its row is printed above the
unit's in the summary. ``bkn_raster`` and ``bkn_zs`` also keep their four lanes
(``bkn_raster_lane``, ``bkn_zs_lane``), and ``bkn_raster_lane`` keeps its own
depth interpolators in turn.

Every instance of a kept module must use the default parameters, because
one netlist serves them all. ``bkn_tri_setup`` uses ``bkn_depth_sum`` with a
wider offset, so there it stays flattened.

Run time
^^^^^^^^

``SYNTH_ARGS = -noabc`` removes only the generic ABC pass inside Yosys's
``synth`` script. The flow then maps the netlist to cells with ABC in every
case, and its default speed script repeats five rounds of restructuring and
mapping over the whole flattened unit, which is where ``bkn_raster`` spent
over an hour. ``syn/config.mk`` therefore sets ``ABC_AREA = 1``. The area
script maps once and still buffers and sizes the gates against the clock
period.

``SYNTH_ARGS`` also holds ``-noshare``. The SAT-based sharing of operators
ran for over ten minutes on ``bkn_blend`` without an end, and it only saves
area.

The timing step no longer visits every register pin from Tcl. It asks the
timer once for the worst endpoints and counts the failing ones with
``sta::endpoint_violation_count``. The earlier script also stopped with an
error at the output ports on this OpenROAD version (a port object has no
``is_top_level_port`` method), so it could not have produced a report.

The slang front end infers no memories (``--no-implicit-memories``), so every
array in the RTL becomes flops as it is read, and only the macro instances of
the RAM wrappers are RAMs. An inferred memory of an unpacked array whose every
entry is written in a loop has a write port per entry, and mapping it to flops
took ``bkn_quad_order`` past the memory limit.

Results
^^^^^^^

The first table below was timed against port delays of half the period, as
``syn/constraint.sdc`` now sets them. The later tables were timed against
port delays of 30% of the period, which left 40% of the period unaccounted on
a path between units, and have not been run again.

=====================  =======  ======  =======  =======  =======  ======================================================  =======  ====
Unit                   Cells    Macros  Area     Slack    Failing  Worst path                                              Between  Time
                                                                                                                                    flops
=====================  =======  ======  =======  =======  =======  ======================================================  =======  ====
``bkn_regs``           6,202    0       809      +1072.8  0        ``i_paddr[2]`` to ``prdata_r[6]``                       +2601.9  40
``bkn_bin_setup``      44,947   0       6,224    -255.8   2        ``i_abort[1]`` to ``o_bin_pass_end``                    +2008.4  143
``bkn_tile_overlap``   107,735  0       14,256   +968.6   0        ``i_bin_pass[1190]`` to ``tiles_x3_r[9]``               +2020.7  362
``bkn_tri_setup``      159,254  13      21,651   -348.4   55       ``i_pair[332]`` to ``u_plane_math.u_d1.u_add.sum_r``    +549.1   816
``bkn_depth_sum``      16,098   0       1,781    -826.5   65       ``i_dy[14]`` to ``sticky_any_r``                        +1067.3  122
``bkn_zs_lane``        92,934   2       12,565   -1181.5  41       ``i_layout[83]`` to ``o_hiz_raise_valid``               +1563.4  1465
``bkn_zs_late``        179,625  5       22,795   -592.6   17       ``i_retire_beat[457]`` to ``o_depth_rd_addr[6]``        +407.5   1125
=====================  =======  ======  =======  =======  =======  ======================================================  =======  ====

``bkn_regs`` was run after its read data and error response were moved into
flops (before that change it failed by 147 ps from ``i_psel`` to
``o_pslverr``). The failing paths of ``bkn_bin_setup`` run from the abort
input to two outputs without a register, and those of ``bkn_zs_lane`` from
the layout input to the hierarchical-Z outputs. Such a path gets no time under
the even split and must be registered. ``bkn_tri_setup`` fails from its pair
input into the first adder of the plane arithmetic, which now has half the
period instead of 70%. ``bkn_depth_sum`` fails alone only because its inputs
come from flops inside the units that instantiate it. ``bkn_zs`` itself has no
result: with its early and late lanes and its interpolators kept as separate
netlists, the netlist was written, but the pre-placement buffering of the
linked design (about 1.1 million instances) did not finish within the 40-minute
limit. The units that the ordering, hierarchical-Z, retire and store changes
touched have not been run again.

The earlier figures below come from ``make synth`` (``syn/synth.sh``) at the slow corner,
3,125 ps, before placement and after the pre-placement buffering. Slack is in
ps and area in um2. Each unit's row gives its worst path, and the column
"Between flops" the slack of its worst path that neither starts nor ends at a
port. Time is the wall clock in seconds of the unit's synthesis and first
timing on a shared machine. A kept module's row times it alone against the
port delays, and its instances are timed again inside the units.

=====================  =======  ======  =======  =======  =======  =============================================================  =======  ====
Unit                   Cells    Macros  Area     Slack    Failing  Worst path                                                     Between  Time
                                                                                                                                  flops
=====================  =======  ======  =======  =======  =======  =============================================================  =======  ====
``bkn_list_reader``    206,147  24      34,394   +1007.6  0        ``i_job[24]`` to ``ctx_header_r[118]``                         +1088.0  323
``bkn_resolve_store``  280,862  14      36,134   +112.6   0        ``i_store_color_rd_data[812]`` to an averaging sum register    +769.4   511
``bkn_quad_order``     432,464  60      79,129   +709.4   0        ``u_done.pointer_r[1]`` to ``o_slot_done[1]``                  +1138.5  1063
``bkn_blend_pixel``    33,061   0       3,595    +13.3    0        ``i_color_equation[2]`` to ``encode_value_r[13]``              +963.7   81
``bkn_blend_f32``      20,021   0       2,247    +349.0   0        ``u_destination_term.product_r[44]`` to ``u_sum.sum_r[26]``    +349.0   58
``bkn_blend``          445,091  4       50,226   +234.4   0        ``i_retire_beat_valid`` to ``o_color_rd_addr[8]``              +270.9   281
``bkn_quad_dispatch``  81,049   40      21,114   -356.0   2,476    ``i_quad_ready[2]`` to ``refs_r[934]``                         -7.2     265
``bkn_list_writer``    311,134  224     102,440  -413.3   7,690    ``u_cache.u_retire.valid_r[1]`` to ``u_launch.tag_chunk_r``    -413.3   1010
``bkn_depth_sum``      16,098   0       1,781    -201.5   23       ``i_dy[14]`` to ``sticky_any_r``                               +1067.3  50
``bkn_raster_lane``    154,562  0       17,994   +474.6   0        ``i_entry[116]`` to ``o_entry_pop``                            +627.9   115
``bkn_raster``         863,556  0       101,883  -2673.0  192      ``i_hiz_reject[0]`` to ``o_hiz_deal[100]``                     +630.8   1198
=====================  =======  ======  =======  =======  =======  =============================================================  =======  ====

``bkn_blend`` is one lane's blend, and ``bkn_top`` has four. It contains its
eight ``bkn_blend_pixel`` and eight ``bkn_blend_f32`` instances, and its
figures include them. ``bkn_depth_sum``
fails alone only from its input ports, whose 30% input delay it would not see
inside a unit.

The rows of ``bkn_quad_dispatch`` and ``bkn_list_writer`` are their second
runs. Between the runs a dispatched quad was made to wait out the clock in
which its planes hand over, and every tail table write was staged one clock.
The worst paths of ``bkn_quad_dispatch`` still start at the shader array's
quad ready inputs (``i_quad_ready``) and end at the primitive reference counts
or at the ready output to the depth unit, and between flops it now fails by
7.2 ps from the shadow ticket RAM to the reference counts (89 cells). The tail
table paths of ``bkn_list_writer`` are gone, and it now fails between flops on
the path from the retire stage's valid flags in the cache to the chunk tags of
the write launcher (124 cells). Since that run the retire stage and the cache
pick each manager's chunk one clock ahead into registers, and the launcher's
selection no longer computes a chunk's manager from its address, which cuts
this path. The cache also decides whether a way may be written back from the
update stage's cap and pool flags rather than from its commit, so the retire
queue's free count, the spare lines and the record block no longer reach the
launcher's selection and tag writes. The chunk images are kept twice, one copy per manager, so the
image banks doubled. ``bkn_list_writer`` has not been synthesized again.

Since that run, each dispatch lane hands its quads to the shader array through
a ``bkn_skid`` buffer, so ``i_quad_ready`` reaches only the buffer's output
register and no longer the ticket lookup, the credit grant or the ready output
to the depth unit. The primitive reference counts take an accepted quad one
clock later from a register, which cuts the path from the shadow ticket RAM.
The issue table word grew to 38 bits (ticket, union of masks, last ordered tag
and a count), and the order unit's retire table to 43 bits with two further
tables of 17 and 9 bits. Neither unit has been synthesized again with these
changes, so the rows and the RAM table above are those of the earlier runs.

The following units were timed in an earlier run, before the pre-placement
buffering and without the path between flops, and their arrays were mapped to
flops after memory inference. The first seven were also synthesized with the
SAT share pass. They have not been run again with the present settings.

====================  =======  ======  =======  =======  =========================================================  ====
Unit                  Cells    Macros  Area     Slack    Worst path                                                 Time
====================  =======  ======  =======  =======  =========================================================  ====
``bkn_regs``          3,466    0       466      +1132.6  ``i_penable`` to ``o_prdata[10]``                          19
``bkn_tile_sched``    5,812    0       746      +1083.1  ``i_domain[103]`` to ``o_domain_ready``                    705
``bkn_tile_load``     24,340   0       2,648    +809.9   ``i_load_rd_data[72]`` to ``o_load_color_wr_data[966]``    436
``bkn_cmdq``          27,119   0       3,453    +624.4   ``i_ring_base[8]`` to ``o_cmd_rd_req[42]``                 104
``bkn_bin_setup``     40,988   0       5,900    +1524.3  ``i_bin_pass[1197]`` to ``clip_x1_r[12]``                  139
``bkn_tile_overlap``  99,062   0       13,102   +1534.0  ``i_bin_pass[1185]`` to ``tiles_x3_r[9]``                  240
``bkn_tile_buffer``   573,286  848     154,290  +255.0   ``i_color_wr_addr[11]`` to a colour macro ``wmask_in[0]``  744
``bkn_tri_setup``     147,774  13      19,986   +143.2   ``i_pair[332]`` to ``u_plane_math.u_d2.u_add.sum_r[26]``   274
``bkn_mem_port``      49,459   60      12,887   +101.4   ``i_cmd_rd_req[2]`` to ``o_cmd_rd_req_ready``              54
====================  =======  ======  =======  =======  =========================================================  ====

None of them had a failing endpoint. ``bkn_tile_buffer`` holds 16 colour
parts per bank, each on its own 32 x 46 macros. Of its 42,800 flops, 36,864
are the copies of the last read word that ``bkn_ram_regfile`` keeps per part,
and these copies with their read selection make up most of its cells.

``bkn_raster`` is timed with its four ``bkn_raster_lane`` instances and their
32 ``bkn_depth_sum`` instances linked in. It passes between flops, and its
failing paths run from the hierarchical Z reject input (``i_hiz_reject``)
through the unit to the deal output (``o_hiz_deal``), 145 cells deep, against
30% of the period at each port. That run predates the registered answer: the
rasterizer now takes ``i_hiz_reject`` straight into a register and computes the
deal from registers one clock later, so no path runs from the input to the
output. The table row is the result of the earlier run, and the unit has not
been synthesized again since.

``bkn_zs`` has no result. With only its ``bkn_depth_sum`` instances kept, ABC
ran for more than 19 minutes on the rest and the run was stopped, because it
could not have been timed within the limit. A second run with
``bkn_zs_lane`` kept as well was started and stopped unfinished at the end of
the working time.

Layout
------

``make pnr PNR_TOP=<module> PNR_LIST=<file list>`` runs the whole flow on one
module from the same ``syn/config.mk`` and ``syn/constraint.sdc``, at 45%
core utilization. The layouts below were run to the end. Slack is in ps at
the slow corner for setup and at the fast corner for hold.

=================  ==========  =========  ===========  ==========  ==========  ===========================
Module             File list   Cells      Area um2     Setup       Hold        Router DRC violations
=================  ==========  =========  ===========  ==========  ==========  ===========================
``bkn_depth_sum``  common.f    15,881     not kept     +48.8       +50.8       0
``bkn_regs``       bkn_top.f   6,201      777.8        +956.1      +35.6       0
=================  ==========  =========  ===========  ==========  ==========  ===========================

``bkn_regs`` has no antenna violation and took about 20 minutes. The layout
of ``bkn_tile_overlap`` (82,460 cells) reached global routing with a setup
slack of +955.7 ps and no hold violation after repair, and was stopped in
detailed routing when it reached 17 GB. No larger unit has been laid out.

``bkn_tile_load`` has 6,457 ports, which do not fit the die perimeter at 45%
utilization, so it was run at ``CORE_UTILIZATION=10`` (27,467 instances,
port delays of 30% of the period). It reached global routing with a setup
slack of +11.4 ps and no hold violation, and detailed routing was ended at
50% by the machine's memory limit (14 GB, with other builds running).

