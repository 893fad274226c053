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

=====================================================  ======  ============  ===============  ===============  ======
RAM                                                    Count   Words x bits  Macro            Words per row    Macros
=====================================================  ======  ============  ===============  ===============  ======
``u_list_writer.u_tail`` banks                         4       4,096 x 92    128x64           2                192
``u_list_writer.u_image`` banks                        32      320 x 32      128x64           2                64
``u_list_reader`` chain words, records and IDs         4       128 to 256    128x64           1                24
                                                               x 256
``u_mem_port`` read buffers                            6       16 or 64      32x46            1                60
                                                               x 258
``u_tri_setup.u_geometry`` FIFO                        1       24 x 563      32x46            1                13
``u_quad_dispatch`` issue and shadow tickets           8       2,048 x 9     128x64           4                32
``u_quad_order`` retire tickets                        4       2,048 x 9     128x64           4                16
``u_quad_order`` tag tables                            4       256 x 72      128x64           2                12
``u_zs`` state records                                 4       128 x 80      128x64           1                8
``g_blend`` state records                              4       128 x 172     128x64           1                12
``u_resolve_store`` beat buffers, half 0               2       32 x 289      32x46            1                14
``u_resolve_store`` beat buffers, half 1               2       16 x 289      32x46            1                14
``u_resolve_store`` first beat buffers, half 0         2       32 x 289      32x46            1                14
``u_resolve_store`` first beat buffers, half 1         2       16 x 289      32x46            1                14
``u_tile_buffer`` colour, 8 byte groups                8       512 x 256     128x64           1                128
``u_tile_buffer`` depth and mirror, 32 byte groups     16      128 x 256     128x64           1                64
``u_tile_buffer`` stencil and mirror, 32 byte groups   16      32 x 256      32x46            1                96
=====================================================  ======  ============  ===============  ===============  ======

In all, 623 macros with 145,417 um2 of macro area in the synthesis run, which
came before the depth and stencil mirrors. By the macro shapes above the mirrors
add 80 macros and 12,762 um2, which no synthesis run has measured yet. The
first beat buffers of both halves of a store engine add 28 macros of 32x46
(2,307 um2), also not yet measured. With ``BEAT_DEPTH`` at 32 the beat buffer
of half 1 holds 16 beats (4,624 bits), which is over the wrapper limit as
well, so it adds another 14 macros of 32x46 (1,154 um2), and the two store
engines hold 56 of them (4,614 um2). The second colour store port reads the
existing part RAMs. Each tile buffer RAM (``bkn_tile_buffer_ram``) is one
``bkn_ram_1r1w_mask``, one per lane and bank, and a depth or stencil bank has
a second one as its mirror.

Synthesis and timing
--------------------

``make synth`` runs the flow's synthesis (slang front end) on every unit that
``bkn_top`` instantiates, at full size and with the RAM macros, and then times
each netlist with OpenROAD at the slow corner. The top level adds only wiring
between the units, so a path between units is timed in two halves, each
against the port delays of ``syn/constraint.sdc``. Every input and output has
a maximum delay of half the period outside the unit, so the two halves of a
path between units add up to one period, and a path from an input straight to
an output of a unit gets no time and must be registered. The minimum delays
are described under Port delays. The reset input ``i_rst_n`` alone has a
maximum delay of 10% of the period, because in every unit it comes straight
from a flop, a reset flop of the unit's own in ``bkn_top`` that takes
``i_rst_n`` (and, for the units that an abort clears, the clear). A valid or ready that is gated with the reset therefore
reaches an output port within the period in a layout, where the reset is
timed. The layout of ``bkn_bin_setup`` at half the period on every input
ended global routing at -246.4 ps on such a path (``i_rst_n`` through six
gates to ``o_bin_pass_end``), before this delay was set. The tables below give, for each run, the port delay it was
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

``bkn_zs`` is timed against models of its lanes instead. Linked flat with its
four early and four late lanes it came to about 1.1 million instances, and the
pre-placement buffering did not finish in 40 minutes. ``bkn_zs_lane`` and
``bkn_zs_late`` are therefore synthesized and timed alone, and after the
buffering their timing step writes a timing model of the module with OpenSTA's
``write_timing_model`` (``<module>_model.lib`` beside the netlist). A model
holds the port arcs of its module: a setup time from every input that reaches
a register, a delay from the clock to every output that comes from a
register, and a delay from input to output where a path runs through without
a register. ``syn/compose.tcl`` then reads the netlist of ``bkn_zs`` with
the eight lanes as cells of these models and times it in OpenSTA, without
buffering of its own, against the same constraints. Its row therefore covers
every path that enters or leaves a lane, and the paths inside a lane are
covered by the lane's own row. In that row the column of macros counts the
model instances. The setup times of a model are single values that do not
depend on the input slew, so a slow slew at a lane input is not seen there.

``bkn_zs`` and its two lanes together take longer than the default limit of
one unit. Run the lanes first (``syn/synth.sh bkn_zs_lane bkn_zs_late``), so
that the run of ``bkn_zs`` finds their models current, or raise
``SYNTH_TIMEOUT``.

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

The table below gives the units that were synthesized on this revision, each
with ``syn/synth.sh <unit>`` (the per-unit form of ``make synth``) against
port delays of half the period, as ``syn/constraint.sdc`` sets them. Slack is
in ps and area in um2. The column "Between flops" gives the slack of the worst
path that neither starts nor ends at a port, and Time the wall clock in seconds
of the synthesis and timing. The machine was shared with simulation builds and
a layout run and was loaded far beyond its eight cores, so the times are
not comparable with those of the earlier tables.

=====================  =======  ======  =======  =======  =======  ==============================================================  =======  ====
Unit                   Cells    Macros  Area     Slack    Failing  Worst path                                                      Between  Time
                                                                                                                                   flops
=====================  =======  ======  =======  =======  =======  ==============================================================  =======  ====
``bkn_cmdq_abort``     89       0       11       +1387.3  0        ``i_fetch_quiet`` to ``settle_r[4]``                            +2813.6  28
``bkn_cmdq``           29,650   0       3,773    +875.6   0        ``i_ring_base[8]`` to ``desc_addr_r[39]``                       +1943.0  179
``bkn_bin_setup``      46,039   0       6,335    +857.1   0        ``i_bin_pass[1202]`` to ``clip_x1_r[12]``                       +2063.2  110
``bkn_tile_sched``     20,334   8       4,844    -785.8   9        ``i_rnd_valid[0]`` to ``o_slot_done[1]``                        +1639.7  218
``bkn_tile_load``      27,603   0       3,127    -438.5   3,085    ``i_load_rd_data[152]`` to ``o_load_color_wr_data[950]``        +1582.1  1695
``bkn_mem_port``       73,097   60      16,120   +113.5   0        ``i_strip_binning`` to ``u_write.store_beats_r[7]``             +1308.4  438
``bkn_quad_dispatch``  94,402   56      27,395   -124.8   4        ``i_quad_ready[0]`` to ``o_issue_valid[0]``                     +129.1   2094
``bkn_depth_sum``      16,098   0       1,781    -826.5   65       ``i_dy[14]`` to ``sticky_any_r``                                +1067.3  284
``bkn_tri_setup``      161,181  13      21,981   +523.6   0        ``u_plane_math.u_scale_delay.o_data[90]`` to                    +523.6   2677
                                                                   ``u_plane_math.u_plane_c.sticky_r[0]``
``bkn_zs_late``        179,182  5       22,605   +302.0   0        ``g_unit[2].u_sum`` result to ``o_hiz_update[529]``             +430.2   872
``bkn_zs_lane``        100,520  2       13,435   -785.4   33       ``i_zs_stencil_rd_data[197]`` to ``o_hiz_update[529]``          +1582.6  1896
``bkn_zs``             10,891   8       145,027  -813.7   2,120    ``i_zs_stencil_rd_data[453]`` to ``o_hiz_update[1073]``         +1596.3  51
``bkn_blend_pixel``    33,804   0       3,654    -536.5   127      ``i_color_equation[2]`` to ``encode_value_r[46]``               +921.2   493
``bkn_blend_f32``      19,837   0       2,244    -212.4   42       ``i_equation[2]`` to ``u_sum.g_ahead.count_r[1]``               +134.6   488
``bkn_blend``          449,779  4       50,743   -350.9   137      ``i_color_rd_data[145]`` to                                     +134.6   2392
                                                                   ``g_pixel[2].u_wide/g_inverse[2].u_inverse.sum_r[24]``
``bkn_raster_lane``    154,596  0       17,980   -767.5   2        ``i_entry[117]`` to ``o_entry_pop``                             +627.9   831
``bkn_raster``         888,881  0       104,764  +237.5   0        ``u_cover.answered_r[257]`` to ``o_hiz_deal[133]``              +627.9   3024
``bkn_list_writer``    316,307  256     112,609  -316.0   4,668    ``u_cache.o_tail_read_tile[5]`` to                              -316.0   2746
                                                                   ``u_tail.g_bank[1].stage_addr_r[5]``
``bkn_hiz_lane``       77,412   4       11,449   +892.9   0        ``i_start[1999]`` to ``write_quads_r[137]``                     +2004.0  617
``bkn_hiz``            530,364  18      70,546   +491.8   0        ``i_rnd_pass[750]`` to ``clear_r[0]``                           +639.5   947
``bkn_regs``           6,202    0       809      +1072.8  0        ``i_paddr[2]`` to ``o_prdata[6]``                               +2601.9  38
=====================  =======  ======  =======  =======  =======  ==============================================================  =======  ====

``bkn_depth_sum`` fails alone only from its input ports. Inside ``bkn_raster``
and ``bkn_zs_late`` its inputs come from flops of the unit, and the linked
timing of those units covers its instances in context. ``bkn_blend_pixel``
fails alone for the same reason, from equation inputs that come from blend's
stage registers, and ``bkn_blend_f32`` from its operand and equation inputs.

``bkn_raster`` passes with its four lanes and their interpolators linked in,
now that ``i_hiz_reject`` goes straight into a register. Its worst path runs
from the answered window in ``u_cover`` through the quad count per block to
``o_hiz_deal``. ``bkn_raster_lane`` fails alone only from the head entry of
its queue to the queue's pop (``i_entry`` to ``o_entry_pop``), which gets no
time between two port delays. Inside ``bkn_raster`` both ends are flops of the
lane's queue, and the unit's linked timing covers that path. The run of
``bkn_raster`` was stopped by the wall-clock limit in its timing step, and its
netlist was then timed again, so its Time is the Yosys run (2,148 s) plus the
second timing step (876 s).

``bkn_list_writer`` fails between flops, 134 cells deep. The path starts at
the tile of the cache's first stage (``s1_slice_r``, which drives
``o_tail_read_tile``), runs through the hit test of the ways, the choice of
the victim and the selection of the victim's tile, and ends at the staged
write address of every tail table bank (``u_tail.g_bank[*].stage_addr_r``).
The cut it needs takes the tail write address from a register, either by
choosing the victim one clock ahead, as the launcher's chunks already are, or
by staging the tail write a second clock, with reads of both staged entries
forwarded. This change was not made, so the unit is listed as a miss.

``bkn_hiz`` passes with its four lanes and four interpolators linked in. Its
worst path runs from the pass descriptor input to the converted clear depth
(``clear_r``), and between flops its worst path runs from the offset
registers of the unit into an interpolator.
The four ``bkn_depth_sum`` instances are the same netlist as in
``bkn_raster``, so that module has one row.

The rows of ``bkn_regs``, ``bkn_cmdq``, ``bkn_tri_setup``, the depth and
stencil unit, blend, dispatch, the rasterizer's lane, the interpolator and the
lane of hierarchical Z come from the runs on this revision. To finish in the time available,
several of these units were synthesized at the same time rather than one
after another, beside other units and a layout run, so their times are longer
than a run alone would take. The rows of ``bkn_raster`` and ``bkn_hiz`` are
those of the earlier RTL, because their runs on this revision had not
finished, as the list at the end of this section says.

The rows of the depth and stencil unit, of blend and of dispatch come from the
runs after the changes below. The early lane now registers the tile buffer's
read data before its test and reports to hierarchical Z from a register, the
late lane's report is registered with it, blend counts the leading zeros of
the R32F sum ahead of the sum register, and the side channel of dispatch
leaves through a ``bkn_skid`` buffer. The microarchitecture document
describes each pipeline.

* ``bkn_zs_lane`` and ``bkn_zs`` (-785.4 and -813.7, from the tile buffer's read
  data through the early test to the hierarchical-Z report). An early lane that
  registers its read words before the test, merged with the writes that the
  read missed, and registers its reports, timed at -52.1 ps alone (``i_hold``
  to the read enables, port to port) and +727.3 ps inside ``bkn_zs``. With it
  a late quad of disjoint coverage reached the tile buffer 13 cycles after its
  last return (``top_retire_latency_independent``, against 10), and the cause
  was not found, so that version is not in the RTL and the rows above are
  those of the unregistered test.
* ``bkn_blend`` (-254.1 before, -350.9 now, 137 endpoints, first run after
  the change). The R32F write data is no longer among the failing endpoints.
  Alone, ``bkn_blend_f32`` now drives ``o_result`` with +254.5 ps against the
  output delay (it was -182.7), and its sum stage, which now also counts the
  leading zeros, keeps +134.6 ps between flops. What fails now are the paths
  from ``i_color_rd_data`` through the merge with the last write to the
  alignment of 1 - x of the R32F destination in the first stage of
  ``bkn_blend_f32``. They were among the 271 failing endpoints of the run
  before, at no worse than -254.1. The read word reaches that alignment in
  the clock in which it leaves the RAM, and no change was made there, so the
  unit is listed as a miss. ``bkn_blend_f32`` fails alone only from its input
  ports, now that its result leaves within the output delay.
* ``bkn_quad_dispatch`` (-141.1 before, -124.8 now, 4 endpoints, first run
  after the change). The path from ``i_prim_ready`` to
  ``o_prim_token_ready`` is gone. What fails is ``i_quad_ready`` to
  ``o_issue_valid`` on each lane, because the order unit learns a quad at its
  handshake with the shader array. The cut needs the order unit to take the
  issue notice one clock after the handshake, which is also the clock of the
  quad's earliest return, so the order lane would have to forward the notice
  to a return of the same tag in that clock, in its tag table, its in-flight
  flags and the early credit check. This change was not made, so the unit is
  listed as a miss.

Every failing path of the previous revision in the units below ran from an
input port straight to an output port, or started at a port with half the
period already used. Each was registered or moved one stage in the RTL:

=====================  ======================================================  ============================================================
Unit                   Path that failed                                        Change
=====================  ======================================================  ============================================================
``bkn_bin_setup``      ``i_abort`` to ``o_bin_pass_end`` and                   ``abort_t`` is taken through ``bkn_abort_stage``, so bin
                       ``o_bin_tri_valid`` (-255.8)                            setup drops and clears one clock after the phase
``bkn_tri_setup``      ``i_pair`` into the first adder of the depth plane      The accepted pair is registered before setup starts, and the
                       (-348.4)                                                output buffers hold one more pair (24)
``bkn_zs_lane``        ``i_layout`` and the slot ready and grants to           The raise is registered, and quads enter through a
                       ``o_hiz_raise_valid`` (-1181.5), and to the ready       ``bkn_skid`` buffer whose ready is a register
``bkn_zs_late``        ``i_retire_beat`` to ``o_depth_rd_addr`` (-592.6)       The depth and stencil words are read one clock after the
                                                                               beat, from the first stage, and the test keeps its clock
``bkn_cmdq``           ``i_ring_base`` to ``o_cmd_rd_req`` (-683.6)            The descriptor address is formed in a register one clock
                                                                               ahead of the request
``bkn_cmdq``           ``i_abort`` to ``o_status[3]`` (-88.3)                  STATUS.ABORTING comes from a flop of ``bkn_cmdq_abort`` that
                                                                               moves with the phase, and ``bkn_top`` puts it into STATUS
``bkn_quad_dispatch``  ``i_abort`` to ``o_zs_quad_ready`` (-1736.1), to the    ``abort_t`` through ``bkn_abort_stage``, quads enter each
                       parking and stall counter pulses, and into the          lane through a ``bkn_skid`` buffer whose output register is
                       credit count (-556.9)                                   the input stage, and the counter pulses are registered
``bkn_mem_port``       A request valid to the readies of the other requests    ``abort_t`` through ``bkn_abort_stage``, and a ``bkn_skid``
                       (-1298.9 to -1134.9), ``i_abort`` to the write data     buffer on every request and write data input. The issued
                       readies and read data valids (-1181.4 to -174.2),       pulse has been removed from the port since that run. Then
                       ``i_m1_axi_awready`` to ``o_bin_wr_issued`` (-99.6),    ``i_qos_override`` into the grant (-58.2, 31 endpoints), so
                       and in the next run                                     each stream's QoS choice is registered
``bkn_blend``          ``i_retire_beat_valid`` to ``o_color_rd_addr``          The beat and the survivors are registered at the input, so
                       (-1015.6), ``i_survivors`` to ``o_color_wr_en`` and     the colour word is read one clock after the beat and written
                       ``o_color_wr_mask`` (-428.1)                            six clocks after it
=====================  ======================================================  ============================================================

The store requests and their data were later taken into the memory port
without the skid buffer again. The buffer accepted an older store burst ahead
of a new tile's first burst and hid the first burst from the grant, so store
start reached 166 cycles in ``make test-top_store_start_depth_write``.
Timed again on the current RTL with ``syn/synth.sh bkn_mem_port`` (65,674
cells, 60 macros), the unit fails by 1262.5 ps on four endpoints, all paths
from an input straight to an output, which get no time at these port delays:
``i_strip_binning`` to ``o_store_wr_req_ready[0]`` and ``[1]`` (-1262.5 and
-1097.3 ps, through the strip store-place check), ``i_store_wr_data_valid[0]``
to ``o_store_wr_data_ready[0]`` (-377.5 ps) and ``i_m1_axi_wready`` to
``o_store_wr_data_ready[1]`` (-345.9 ps). Its worst path between flops has
+1275.6 ps. In the same run ``bkn_bin_setup`` passes at +848.8 ps (45,658
cells), and ``bkn_list_writer`` did not finish within the 1,500 s limit on a
machine loaded with a CI run. With its stream held to open passes and reserved
strip slots, ``bkn_bin_setup`` passes at +856.1 ps (46,689 cells), its worst
path from ``i_bin_pass`` to ``clip_x1_r[12]`` and +2043.8 ps between flops.

The abort phases already leave ``bkn_cmdq_abort`` from flops, so one more
register in ``bkn_top`` would shorten no real path, and a unit timed alone
would still see half the period used on ``i_abort``. Bin setup, dispatch and
the memory port therefore take the phases through their own instance of
``bkn_abort_stage`` (``rtl/common``). The other cleared units take their reset
from one register of ``clear`` in ``bkn_top``, so that every cleared unit
except the order unit leaves the clear in the same clock.

The failing paths of the units below were port to port as well. They were
changed in the RTL as the table says, and the units have not been timed
again since:

=====================  ======================================================  ============================================================
Unit                   Failing paths                                           Change made
=====================  ======================================================  ============================================================
``bkn_tile_sched``     ``i_rnd_valid`` to the slot done and prep outputs       ``i_rnd_valid`` registered in ``bkn_tile_sched_hold``,
                       (-785.8 to -336.5), ``i_domain`` to ``o_domain_ready``  ``slot_done`` and the store end pulse registered, the load
                       (-176.1), ``i_store_job_ready`` to                      flag of a prep worked out at allocation, and ``i_domain``
                       ``o_store_end_valid`` (-53.9)                           taken through a ``bkn_skid`` buffer
``bkn_tile_load``      ``i_load_rd_data`` to the colour and depth write data   Returned beats enter through a ``bkn_skid`` buffer, and each
                       of the tile buffer (-438.5, 3,085 endpoints)            lane's tile buffer write comes from a register
=====================  ======================================================  ============================================================

The following units were not synthesized on this revision, and their last
results are those of the earlier tables:

* ``bkn_list_reader`` reached the limit of 2,400 s in ABC, and
  ``bkn_resolve_store`` was stopped after it started, to leave the machine's
  cores to the units above.
* ``bkn_tile_buffer`` was not started, because the units before it took the
  time.
* ``bkn_quad_order`` was started with ``syn/synth.sh bkn_quad_order``. After
  51 minutes ABC stopped on the address space limit of 6 GB (its peak was
  6.2 GB), so no netlist was written and the unit has no row.
* ``bkn_tile_sched`` and ``bkn_tile_load`` changed after their rows above
  were measured, as the table above says. ``bkn_tile_sched`` and
  ``bkn_tile_buffer`` changed again when colour and depth-stencil slots were
  separated. Their rows are those of the earlier RTL.
* ``bkn_raster`` and ``bkn_hiz`` were started on this revision, and their
  runs had not finished when this table was written. Their rows are those of
  the earlier RTL, apart from the rows of ``bkn_raster_lane`` and
  ``bkn_hiz_lane``, which finished.
* ``bkn_tile_overlap`` has not changed since its run at half the period.

The previous revision's results at half the period follow. Its row of
``bkn_tile_overlap`` stands, because that unit has not changed since.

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
``o_pslverr``).

The earlier figures below come from ``make synth`` (``syn/synth.sh``) at port delays of 30% of the period, which left 40% of the period unaccounted on a path between units. They were taken at the slow corner,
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

``make pnr`` lays out the units of ``bkn_top`` one at a time with the whole
OpenROAD flow, each from ``rtl/bkn_top.f`` and the same ``syn/config.mk`` and
``syn/constraint.sdc``, and then prints the summary described below. You name
the units with ``PNR_UNITS``, for example ``make pnr PNR_UNITS="bkn_regs
bkn_cmdq"``, and ``syn/pnr.sh <unit> rtl/bkn_top.f`` runs a single unit. A
unit's flow folder is ``build/pnr/<unit>``. The flow runs on three threads
(``NUM_CORES``, default 3).

Every unit is placed at 45% core utilization except those whose ports do not
fit along the die edge at that size. ``syn/config.mk`` sets these by unit:

=================  ======  ===========
Unit               Ports   Utilization
=================  ======  ===========
``bkn_cmdq``       4,451   25%
``bkn_tile_load``  6,457   10%
=================  ======  ===========

A unit whose detailed routing does not fit the machine's memory at full size
is to be laid out at a reduced size that keeps every lane and pipeline stage
and shrinks only tables or slots. The reduced values are set per unit in
``syn/config.mk`` through ``VERILOG_TOP_PARAMS``, which the slang front end
applies to the top parameters. No unit has been laid out at a reduced size
yet, so the file sets none.

Port delays
^^^^^^^^^^^

The clock ``i_clk`` has a period of 3,125 ps. Every other port has its own
minimum and maximum delay, and the SDC holds no timing exception.

===========================  ==================  ==================
Ports                        Maximum delay       Minimum delay
===========================  ==================  ==================
Inputs except ``i_rst_n``    1,562.5 ps (50%)    31.25 ps (1%)
``i_rst_n``                  312.5 ps (10%)      31.25 ps (1%)
Outputs                      1,562.5 ps (50%)    -31.25 ps (-1%)
===========================  ==================  ==================

The maximum delays split the period between the two units of a path, as
described under Synthesis and timing. The minimum delays form a hold budget
that also adds up between units. An input may change 31.25 ps after the
edge, about the clock-to-output delay of a flop at the fast corner, and the
negative minimum output delay makes every output hold its value for that
long, so hold repair pads an output that a flop drives through too little
logic. The receiving unit's hold repair then relies on exactly what the
sending unit's output check guarantees. The same figures are the block's
hold budget at its own ports (Baikonur-TBR interface specification, "Clock
and reset").

Layout summary
^^^^^^^^^^^^^^

``make pnr-report`` (``syn/pnr_report.sh <unit> ...``) reads each finished
layout and prints one row per unit. It loads ``6_final.odb`` with the
parasitics that the flow extracted (``6_final.spef``) and propagated clocks,
and times it in OpenROAD at both corners. ``PNR_DIR`` names another layout
folder.

====================  ==============================================================
Column                Meaning
====================  ==============================================================
Cells                 Instances other than fillers, tap cells and other
                      physical-only cells, macros included
Area um2              Sum of the areas of those cells
Util                  Area over the core area
Routed nets           Signal nets with a wire, out of all signal nets with two or
                      more pins
DRC                   Violations left by the detailed router after its last
                      iteration (``5_2_route.log``)
Setup WC, Hold WC     Worst setup and hold slack in ps at the slow corner
Setup BC, Hold BC     Worst setup and hold slack in ps at the fast corner
====================  ==============================================================

Below each row it names the start and end of the worst setup and hold paths.
A unit passes when every net is routed, the router reports no violation and
no slack is negative. A unit without a finished layout, a figure that cannot
be read, missing parasitics or an unfinished detailed route fails the unit,
and any failed unit fails the target.

Results
^^^^^^^

The table gives the units laid out to the end on this revision, each with
``syn/pnr.sh <unit> rtl/bkn_top.f`` on three threads and summarized with
``make pnr-report PNR_UNITS=<unit>``, at the port delays above. Slack is in ps.

==================  ======  ========  =====  ================  ===  ========  =======  ========  =======
Unit                Cells   Area um2  Util   Routed nets       DRC  Setup WC  Hold WC  Setup BC  Hold BC
==================  ======  ========  =====  ================  ===  ========  =======  ========  =======
``bkn_cmdq_abort``  98      11.8      53.4%  107 of 107        0    +1350.9   +12.7    +1466.0   +22.6
``bkn_regs``        6,208   797.9     49.2%  6,285 of 6,285    0    +890.6    +13.9    +1130.2   +15.5
``bkn_depth_sum``   15,983  1,721.1   48.2%  16,065 of 16,065  0    -472.3    +33.5    +634.0    +22.8
==================  ======  ========  =====  ================  ===  ========  =======  ========  =======

``bkn_cmdq_abort`` and ``bkn_regs`` pass, and ``make netlist-reset`` passes on
both netlists. ``bkn_cmdq_abort`` took 2 minutes and ``bkn_regs`` 38, beside
simulation builds. The worst setup path of ``bkn_cmdq_abort`` runs from
``state_r[2]`` to ``o_abort[1]`` and its worst hold path from ``i_rst_n`` to
``settle_r[4]``. The worst setup path of ``bkn_regs`` runs from ``i_paddr[10]``
to ``o_prdata[3]`` and its worst hold path from ``i_perf[11]`` to
``perf_count_r[161]``. ``o_pready`` is the unit's reset input itself, a path
from ``i_rst_n`` to an output that the reset's early arrival leaves 40% of the
period. In both units the worst
hold path starts at an input, where hold repair works against the 31.25 ps of
the hold budget.

``bkn_depth_sum`` is a common block, not a unit of ``bkn_top``. It sits inside
the rasterizer lanes, hierarchical Z, triangle setup and the late depth test,
which drive every one of its inputs from a register. Laid out alone at the
units' port delays it fails setup by 472.3 ps at the slow corner, from
``i_dx[14]`` to ``sticky_r[2]``, because those delays give its inputs half the
period. Its timing inside the four units is covered by their synthesis runs
above.

``bkn_cmdq``, whose RTL this revision does not change, was laid out with
``syn/pnr.sh bkn_cmdq rtl/bkn_top.f`` at minimum port delays of 5% of the
period, before the hold budget above, at 25% utilization on three threads, on a machine loaded far
beyond its eight cores. Synthesis gave 27,358 cells (3,495 um2). After clock
tree synthesis and hold repair, global routing ended with no overflow and the
figures below, taken from ``5_1_grt.odb`` with parasitics estimated from the
global routes. No endpoint fails at either corner.

======  ==========  =========  ==========================================================
Corner  Setup (ps)  Hold (ps)  Worst path
======  ==========  =========  ==========================================================
Slow    +361.2      +33.9      Setup: ``o_bin_copy`` register to ``o_bin_pass[603]``
Fast    +866.1      +26.4      Hold: ``record_low_r[70]`` to ``state0_r[286]``
======  ==========  =========  ==========================================================

Detailed routing did not finish. Pin access took about 25 minutes, and in
the first optimization iteration the router's memory rose with its progress,
from 4.2 GB at 10% to 9.0 GB at 50% (1,446 violations at that point). At a
peak of 9.9 GB, 48 minutes into the step, the process was ended by the
machine's out-of-memory killer, with other builds running. ``bkn_cmdq`` has no
parameters that would reduce it, so a further attempt needs a router setting
that holds its memory down, or a machine with the memory to spare.

Earlier layouts
^^^^^^^^^^^^^^^

The following runs, on earlier revisions and at minimum port delays of 5% of
the period, did not finish:

* ``bkn_tile_sched`` (RTL unchanged since), at the port delays above, stopped in
  clock tree synthesis. Hold repair reached the resizer's buffer limit
  (RSZ-0060) after 4,881 buffers with a worst hold slack of -103.6 ps left, on
  flops loaded straight from input ports (``header_base_r``,
  ``header_stride_r`` and ``u_hold.stage_base_r``). A minimum input delay of 1%
  of the period does not cover the insertion delay of the unit's clock tree,
  which drives eight RAM macros. A minimum input delay that includes the
  insertion delay of the driving unit would remove these paths, and would
  change the constraints of every laid-out unit.

* ``bkn_tile_overlap`` (82,460 cells) reached global routing with a setup
  slack of +955.7 ps and no hold violation after repair, and was stopped in
  detailed routing when it reached 17 GB.
* ``bkn_tile_load`` (27,467 instances at 10% utilization, port delays of 30%
  of the period) reached global routing with a setup slack of +11.4 ps and no
  hold violation. Detailed routing was ended at 50% by the machine's memory
  limit (14 GB, with other builds running).
* ``bkn_bin_setup`` at 45% utilization, with every input and the reset at
  half the period, ended global routing at -246.4 ps on the path from
  ``i_rst_n`` through six gates to ``o_bin_pass_end``, which is why the reset
  input now has its own delay. Its detailed routing was ended by the memory
  limit at 12.4 GB, in the first optimization pass with 6,015 violations
  left, after two hours.
* ``bkn_cmdq`` at 25% utilization, before its abort status came from a flop,
  ended global routing at -132.5 ps from the abort input to STATUS.ABORTING
  (``o_status[3]``). Its detailed routing did not finish.

Netlist reset check
-------------------

``make netlist-reset NETLIST_UNIT=<unit>`` (``syn/netlist_reset.sh``) takes
a unit's netlist out of reset in Icarus Verilog. It uses the layout netlist
(``6_final.v``) when the unit has been laid out, and otherwise the synthesis
netlist (``1_2_yosys.v``), which ``syn/pnr.sh <unit> rtl/bkn_top.f synth``
writes on its own. It simulates the netlist with the platform's ``*RVT*.v``
and ``empty.v`` cell models and the macro models of ``rtl/macros``. The flops
of the cell models start unknown. The testbench holds every input other than the clock at
zero, keeps ``i_rst_n`` low for 16 clocks and then checks the control outputs
at the falling edge of each of the next four clocks. A control output is
every one-bit output and every output whose name ends in ``valid``,
``ready``, ``last``, ``done``, ``irq``, ``err``, ``status``, ``events``,
``cancelled`` or ``abort``. An unknown bit in any of them fails the check, as
does a missing netlist or a failed compile. With ``NETLIST_RESET_CLOCKS=0``
no reset edge is seen and the check fails, which shows that it can.

The check has been run on the netlists below, each with ``make
netlist-reset NETLIST_UNIT=<unit>``. Every one passes.

==================  ==========  ===============  ==========================
Unit                Netlist     Control outputs  Control bits
==================  ==========  ===============  ==========================
``bkn_cmdq_abort``  layout      3                4
``bkn_cmdq_abort``  synthesis   3                4
``bkn_regs``        layout      5                5
``bkn_regs``        synthesis   5                5
``bkn_cmdq``        synthesis   11               23
==================  ==========  ===============  ==========================

``bkn_top`` has no netlist, because its flat synthesis grows past the
machine's memory and the top has no parameters that would reduce it. ``make
netlist-reset`` at its default unit (``bkn_top``) therefore fails, and no
top-level test has been run on a netlist.
