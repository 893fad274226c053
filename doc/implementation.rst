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
``u_list_writer.u_image`` banks                        16      320 x 32     128x64           2                32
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
``u_tile_buffer`` depth, 32 byte groups                8       128 x 256    128x64           1                32
``u_tile_buffer`` stencil, 32 byte groups              8       32 x 256     32x46            1                48
=====================================================  ======  ===========  ===============  ===============  ======

In all, 623 macros with 145,417 um2 of macro area. Each tile buffer RAM
(``bkn_tile_buffer_ram``) is one ``bkn_ram_1r1w_mask``, one per lane and bank.

Synthesis and timing
--------------------

``make synth`` runs the flow's synthesis (slang front end) on every unit that
``bkn_top`` instantiates, at full size and with the RAM macros, and then times
each netlist with OpenROAD at the slow corner. The top level adds only wiring
between the units, so a path between units is timed in two halves, each
against the port delays of ``syn/constraint.sdc`` (30% of the period outside
the unit on every input and output). A flat ``bkn_top`` is not synthesized,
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
unit's in the summary.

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

These figures come from ``make synth`` at the slow corner (3,125 ps, before
placement). Slack is in ps, area in um2 and time in seconds of wall clock on a
shared, heavily loaded machine.

=====================  ============  ======  =======  =======  =====  =======================================================  ====================
Unit                   Cells         Macros  Area     Slack    Depth  Worst path                                               Time
=====================  ============  ======  =======  =======  =====  =======================================================  ====================
``bkn_regs``           3,466         0       466      +1132.6  3      ``i_penable`` to ``o_prdata[10]``                        19
``bkn_tile_sched``     5,812         0       746      +1083.1  5      ``i_domain[103]`` to ``o_domain_ready``                  705
``bkn_tile_load``      24,340        0       2,648    +809.9   13     ``i_load_rd_data[72]`` to ``o_load_color_wr_data[966]``  436
``bkn_cmdq``           27,119        0       3,453    +624.4   16     ``i_ring_base[8]`` to ``o_cmd_rd_req[42]``               104
``bkn_bin_setup``      40,988        0       5,900    +1524.3  18     ``i_bin_pass[1197]`` to ``clip_x1_r[12]``                139
``bkn_tile_overlap``   99,062        0       13,102   +1534.0  19     ``i_bin_pass[1185]`` to ``tiles_x3_r[9]``                240
``bkn_tile_buffer``    573,286       848     154,290  +255.0   19     ``i_color_wr_addr[11]`` to ``colour macro wmask_in[0]``  744
``bkn_quad_dispatch``  not finished                                                                                            timeout after 1500 s
``bkn_blend``          not finished                                                                                            stopped after 18 s
``bkn_raster``         not finished                                                                                            timeout after 1500 s
=====================  ============  ======  =======  =======  =====  =======================================================  ====================

No unit has a failing endpoint. The worst paths start at input ports, whose
30% input delay dominates. ``bkn_tile_buffer`` holds 16 colour parts per
bank, each on its own 32 x 46 macros. Of its 42,800 flops, 36,864 are the
copies of the last read word that ``bkn_ram_regfile`` keeps per part, and
these copies with their read selection make up most of its cells.

``bkn_blend`` was stopped from outside while the machine ran out of memory.
``bkn_quad_dispatch`` spent its 25 minutes in the flop mapping of the
primitive reference counts described above, before they were declared
packed. ``bkn_raster`` spent 13 minutes in Yosys before the cell mapping, handed 1,086,452 gates to ABC and was stopped at 25
minutes. Its 32 ``bkn_depth_sum`` instances (eight per lane) alone come to
about 508,000 cells at the 15,881 cells of the ``bkn_depth_sum`` layout, and
``bkn_zs`` has as many. Synthesizing ``bkn_depth_sum`` as a module of its own
(the flow's ``SYNTH_HIERARCHICAL`` with ``SYNTH_MINIMUM_KEEP_SIZE``) would give
ABC one adder tree at a time. It has not been tried. The units
``bkn_tri_setup``, ``bkn_quad_order``, ``bkn_mem_port``, ``bkn_zs``,
``bkn_resolve_store``, ``bkn_list_reader`` and ``bkn_list_writer`` have no
result yet.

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

