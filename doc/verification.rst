Verification
============

Baikonur-TBR is verified at two levels. Each hard unit has its own testbench under ``dv/unit/``. The whole block is verified by the top-level testbench in ``dv/tb/``, which drives every port of ``bkn_top`` with models of the vertex stage, the shader array, two AXI memories and an APB manager, and checks every result against the C reference model of ``dv/model/`` over DPI-C. Expected values never come from the design. This document describes the top-level testbench, its tests and what they cover. The SymbiYosys proofs and their simulations are described in ``doc/formal.rst``.

Testbench
---------

The testbench is plain SystemVerilog run in Verilator. Each component is a module or a package of its own:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Job
   * - ``bkn_tb_vertex.sv``
     - Vertex stage: AXI4-Stream driver with random gaps, fed beat by beat from a scene
   * - ``bkn_tb_shader.sv``
     - Shader array: four lanes, programmable latency (64 to 256 clocks by default), return in random, oldest-first or newest-first order, a hold switch, a hold until dispatch has been quiet for a set number of clocks (once, or again after every dispatch), a scripted beat order with set gaps, colour, depth and discard from the test shader, the primitive side channel, each quad's interval and the 64-clock frame rule with its last 4 clocks reserved, and on request one beat that breaks the interval or the frame rule
   * - ``bkn_tb_order_monitor.sv``
     - Parking credits seen at the ports, and per-position retire order and parked-quad wake times seen on the ``retire`` and ``retire_beat`` channels (below)
   * - ``bkn_tb_retire_monitor.sv``
     - Last return to colour write of every quad that is free or independent by the specification's rule, seen on the ``retire_beat`` channel and the tile buffer's colour write port (below)
   * - ``bkn_tb_axi_mem.sv``
     - AXI4 subordinate, one per manager, on one shared sparse memory: random latency, random READY on AW, W and AR, random gaps on B and R, reordering across IDs, a fixed B latency after WLAST on request, and error responses on request, for a stream ID or an address range
   * - ``bkn_tb_apb.sv``
     - APB4 manager, whose queued accesses can be held and released so that a setup phase falls in a chosen clock
   * - ``bkn_tb_reset_check.sv``
     - Handshake outputs during and right after reset
   * - ``bkn_tb_watchdog.sv``
     - Cycle limit and progress limit of every test
   * - ``bkn_tb_cover.sv``
     - The test plan's cover points, bound into the block (see Cover points)
   * - ``bkn_tb_scoreboard_pkg.sv``
     - Tile lists, large lists, stored targets and depth against the model, with the mismatching words of a buffer counted per tile
   * - ``bkn_tb_scene_pkg.sv``
     - Generated scenes (random triangles, two-tile triangles, tile-aligned meshes)
   * - ``bkn_tb_pass_pkg.sv``
     - Memory map, descriptor, state table and buffer preload of a pass, and random modes, formats and states that fit the footprints
   * - ``tb_top.sv``
     - The block with every model, and the test steps

The testbench checks these protocol rules as the tests run, and a violation fails the test:

- AXI: AxSIZE 5, INCR, at most 8 beats, no 256-byte boundary crossed, address bit 8 selecting the manager, AxLOCK, AxCACHE and AxPROT values, AxQOS equal to the stream's default, IDs of the stream table, WVALID only after the AW handshake of its burst, WLAST on the last beat, VALID held with a stable payload until READY, and at most 32 reads and 16 writes outstanding per manager.
- Memory order: two writes to overlapping bytes are never in flight together, and no read overlaps a write in flight, on either manager.
- Quad dispatch: the lane matches the position class, the mask is not empty and has no sample beyond the pass's count, the tag is not in flight on its lane, the slot's planes were delivered on an earlier clock, the quad lies in the tile of its planes, ``targets_m1`` matches the pass, ``late`` is set for a state with ``writes_depth`` or ``may_discard``, and the interval equals the specification's formula.
- Side channel: a slot gets new planes only when none of its quads is in flight.
- Parking credits: the credits that are surely in use never exceed 128 (see Quad ordering monitor).
- Reset: every valid and ready output and ``o_irq`` are low in each cycle after an edge that sampled reset, PREADY, BREADY and RREADY are high outside reset, and TREADY is low in the first cycle after reset, because no pass can be open before a descriptor has been read.

The stream rule of the specification is checked at the ports by ``dv/tb/tb_top_strip_start.svh`` in the tests that arm it (the strip start tests and the reset tests). The monitor knows each pass from the AR handshake of its descriptor read (ID 0 inside the ring), takes the state table's address and record count from that descriptor, and marks the pass open from the clock after the R handshake of the last beat of its state table. Passes take beats in fetch order, and each TLAST handshake moves the stream on to the next pass. While the pass that takes beats is not open, TREADY high is an error, and so is a beat taken, so no beat is taken before its pass's state table has been read in full, nor between a TLAST handshake and that point of the next pass. For each pass the tests print the clocks of its descriptor read, the end of its state table read, the first clock of TREADY high, its first beat and its TLAST, counted from the RING_TAIL write that posted it. The monitor does not model a rejected descriptor or a pass cancelled before its state table read, so the tests that arm it have neither.

Every test prints its progress and measured figures. A check of a rate or latency target of the specification reports a figure short of its target as ``TARGET MISSED [<source>] <figure>``, and every other check reports a failure as an error (``ERROR [<source>] <message>``). Misses are counted apart from errors, so a miss neither stops the test nor keeps a later check from running. A test stops at 40 errors. Its last line is one of these verdicts:

- ``TEST PASSED`` when no check failed.
- ``TEST MISSED TARGET: <first miss>`` when one or more targets were missed and there was no error. The test exits with status 1.
- ``TEST FAILED: <first error>`` when there was an error, whatever else was missed.

The source of a miss names the figure, and the known-failure list refers to it (see CI):

.. list-table::
   :header-rows: 1

   * - Source
     - Figure
     - Checked in
   * - ``bin_rate``
     - One triangle per clock in mesh order
     - top_bin_rate_mesh, top_strip_rate_mesh, top_strip_rate_mesh_stores, tile_overlap_rate, list_writer_rate
   * - ``strip_latency``
     - A strip's writes acknowledged within 320 clocks of its end, or the list writer's share of that budget in its unit testbench
     - top_strip_latency and the other strip tests, list_writer_strip_latency
   * - ``store_start``
     - A tile's first store burst within 40 clocks of its last retire and tile end
     - top_retire_store and its variants, top_strip_store_flush, top_strip_retire_end, resolve_store_together and its 4x and FP variants
   * - ``return_to_store``
     - A tile's first store burst within 50 clocks of its last return, when that quad was not parked and the tile had ended by then
     - top_retire_store and its variants, top_store_together
   * - ``retire_latency``
     - A quad without an earlier quad pending at its position in the tile buffer within 10 clocks of its last return
     - the tests that run the retire monitor, zs_late_random and zs_late_disjoint
   * - ``raster_rate``
     - 13.6 pixels per clock at 1x and 2x, 6.8 at 4x
     - the raster rate, mesh, random, mixed and slot rate tests, and the raster_perf tests
   * - ``resolve_rate``
     - 8 stored pixels per clock
     - top_resolve_rate, top_resolve_rate_cleared, top_resolve_rate_32x32
   * - ``tile_rate``
     - Half a tile per clock from the tile scheduler
     - the rate tests of tile_sched
   * - ``read_rate``
     - One read beat per clock over both managers
     - mem_port_throughput
   * - ``dispatch_rate``
     - 0.9 quads per lane per clock from dispatch
     - quad_order_rate

``scripts/vtest.sh`` writes the result of a run to ``build/results/<test>.result``. It is ``PASS`` when the test ended with ``TEST PASSED`` and status 0, and ``MISS`` when it ended with ``TEST MISSED TARGET`` and status 1 and its log holds no error line. Anything else is ``FAIL``: an error, an assertion, a crash, a build error, the wall-clock limit, or a run that ended without a verdict.

Quad ordering monitor
^^^^^^^^^^^^^^^^^^^^^

The monitor sees every dispatch handshake and every returned beat at the ports. It counts the parking credits that are surely in use, which is a lower bound of the block's own count:

- A quad takes credits when it is dependent by the specification's rule. The monitor classifies it with the retire notices standing in for the tile buffer writes, so it finds a position free a few clocks early, and a quad that it calls dependent is dependent in the block as well. Such a quad surely takes credits when, at its dispatch handshake, an earlier quad at its quad position has not yet returned all of its beats, because that quad cannot have retired.
- It surely still holds them while it or an earlier quad at its position has beats to return.
- It then holds its number of targets in credits until every earlier quad at its position has returned all of its beats. From then on its predecessor can retire, and the quad can give its credits back before it returns.

The bound is checked in every clock against the pool of 128. Once returns have started, a quad whose predecessor returned shortly before its dispatch is not counted, so the bound can lie below the true count. Before the first return of a pass nothing can have retired, so the bound is exact. The credit tests hold every return until dispatch has been quiet for 500 clocks, and at that first stall the credits in use must exceed 128 less the quad's target count, with quads still to be dispatched.

Retire is not seen at the ports. For the figures that need it, the monitor observes the ``retire`` and ``retire_beat`` channels of the microarchitecture document through hierarchical references to the nets of those names in ``bkn_top`` (``dut.retire_valid``, ``dut.retire``, ``dut.retire_beat_valid`` and ``dut.retire_beat``). With them it checks the following:

- A quad retires only after all of its beats have returned. It may retire ahead of an earlier quad at its position only if their sample masks do not meet and it took no credit.
- A beat that enters retire more than 3 clocks after its return was parked. It is ready from the later of two clocks: 2 clocks after its return, when it parks, and its quad's turn, the retire notice of the last earlier quad at its position, which marks the entry of that quad's last beat. It must enter retire within 64 x (p + 1) + 6 clocks of becoming ready, the specification's bound. p counts the parked beats of its lane that became ready before it and entered retire 3 or more clocks after it became ready (a beat picked in that clock enters 2 clocks later). Beats woken in the clock in which it parks count as ahead, and so do its own quad's earlier beats. A beat without samples leaves no retire beat, so it counts as waiting until its quad's retire notice, which can only raise p.

The monitor also counts, from the retire notices, the credits taken by dependent quads, less the credits that such a quad gives back early by the specification's rule (no beat returned by the clock after its turn). Its peak and its mean over the clocks with quads in flight are printed beside PERF_PARKED and PERF_CREDIT_STALLS, which every ordering test reads over each step. The count is not checked, because the clock in which the block takes its decision is not visible.

The retire monitor measures the retire latency of the specification for top_retire_latency, top_order_late_retire and top_order_disjoint. It classifies every quad as free, independent or dependent by the rule of Return timing and parking, with a quad pending at its position until it and every earlier quad there have been written to the tile buffer, including the clock of that write. The ports do not show the clock in which dispatch decides a quad's kind, so the monitor takes every clock that the rule allows: the clock before the quad is first presented on ``o_quad[L]`` and, when the quad ahead of it on the lane had its handshake in that clock, every clock from that quad's first presentation on. That quad counts as pending throughout the window when it is at the same position, because dispatch decided its kind first. A quad is measured only when no clock of this window makes it dependent. It counts as free when no quad is pending in the last clock of the window, and as independent otherwise. The coverage of a position starts again only at a quad that found no quad pending in the first clock of its window, so it never falls short of the coverage that dispatch used. Free and independent quads are measured from their last return to the colour write of their last beat, early and late quads apart. Free quads are held to 10 clocks in every test. Independent quads are held to them in top_order_disjoint and in the tests run with ``+check_independent``, and otherwise printed. Blend writes a beat's first word 5 clocks after the beat enters it (microarchitecture document, "Blend") and its further words in the clocks after that, so a colour write belongs to the latest retire beat of its lane that entered 5 or more clocks before it. A quad counts as written once the clock of its last beat's last word has passed, whether or not a write came. A quad whose samples were all discarded or failed the late test writes nothing and is not measured. A quad whose last beat leaves no retire beat ends with its retire notice.

Pipeline probe
^^^^^^^^^^^^^^

The raster rate tests (top_raster_rate and its variants, top_raster_mesh_*, top_raster_random_* and top_raster_mixed*) print the probe of ``dv/tb/tb_top_perf.svh`` after each rate figure, so that a miss names its binding resource. The probe reads nets of ``bkn_top`` and its units by hierarchical name in every clock. It counts from the first dispatch handshake of the measured pass to the last one, the span of the rate figure. The rate line itself carries the mean number of open tiles and of parking credits in use.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Line
     - Figures
   * - ``probe over``
     - Mean open tiles (between their tile start and tile end pairs at the list reader output), parking credits in use (``credits_r`` of ``bkn_quad_dispatch``) and quads in flight (tags in use)
   * - ``probe flow``
     - Triangle pairs, setups, raster quads, quads after the early test, dispatched quads and retire beats per clock
   * - ``probe front``
     - Share of clocks in which no pair is offered, a pair waits for setup, setup waits for the rasterizer, a primitive token waits for dispatch, and the next tile of the list reader waits for its slot
   * - ``probe lanes``
     - Share of lane clocks in which a raster lane is empty, a raster quad waits for the depth unit, a quad waits for dispatch, and a quad waits for the shader array
   * - ``probe dispatch stalls``
     - Share of lane clocks in which a dispatch lane holds a quad, by cause in this order: output register full, no tag, planes not yet sent, no parking credit
   * - ``probe slots and memory``
     - Mean slots in use, slots ready, slots between their last retire and their free, tiles held by the list reader, write places in use over both managers, and share of clocks with 16 writes outstanding on a manager

The probe only prints. The hierarchical names must follow the RTL when a unit renames them.

Running the tests
-----------------

``make test`` runs every test, and ``make test-<name>`` runs one. Each test has a named seed (``+seed_name=``), which ``scripts/vtest.sh`` hashes into the Verilator seed and which every component hashes into its own random stream, so a run can be repeated exactly. Simulations start from random register contents (``+verilator+rand+reset+2``). Tests with the same sources share one build. ``make test`` first builds every distinct simulator in parallel and then runs the tests, so that no test holds a job slot while it waits for a shared build. A build that fails is not tried again for the same sources.

Directed scenes are text files in ``dv/tests/cases/``, one beat per line::

   tri PRIM STATE X0 Y0 Z0 X1 Y1 Z1 X2 Y2 Z2 [eos] [last]
   marker [eos] [last]

Coordinates are pixels with at most eight fractional bits (``-32768`` to ``32767.99609375``) and depths are FP32 in hexadecimal. A coordinate that is not an exact 16.8 value is refused.

Checking a pass
^^^^^^^^^^^^^^^

A test step writes the descriptor into the ring and the state table into memory, fills every target and depth buffer with noise, mirrors all of it into the model's memory image and opens the pass in the model. Every beat that the block accepts is passed to the model in the same clock. Once binning writes have stopped and all are acknowledged, the scoreboard follows each tile header, chunk pointer and list entry in memory and compares every entry's primitive ID and 32-byte record with the model's list. It also checks that no chunk serves two lists, that no pool unit holds both chunks and records, and that each list ends with a null pointer. After PASS_DONE it compares every word of every target and depth buffer with the model's image, over the whole pitch and, for a blocked surface, over whole rows of 16x16-pixel blocks, so a write outside the render area is caught too.

Tests
-----

Each top-level test builds ``bkn_top`` from ``rtl/bkn_top.f``. A test that fails by missing a target alone is listed in ``dv/known_failures.txt`` (see CI).

The Status column gives the result of the last full CI run (``.ci/run``) of this revision's RTL and the figures that its logs print. "Misses its target, listed" means that the test ended with ``TEST MISSED TARGET``, with every missed source on its line of the known-failure list.

The mode tests (top_msaa_2x to top_pass_change) run several passes each, one theme per test. Random passes draw the unspecified modes, formats that fit the specification's footprints and four random states. Only top_formats_color, top_targets_four and top_pass_change use RGBA16F and R32F targets, so that a fault of an FP format shows in those tests and not in every other theme.

.. list-table::
   :header-rows: 1
   :widths: 18 67 15

   * - Test
     - What it checks
     - Status
   * - tb_axi_mem
     - Memory model against an AXI driver: 4,000 random transfers on both managers checked against an independent copy, reordering, backpressure, latency floor, injected SLVERR and DECERR, and each AXI rule above reported when broken
     - passes
   * - tb_shader
     - Shader model against a dispatch driver: every beat against the model's C shader function, beat spacing, the frame rule, target order, 64 quads at one position returned newest first, and each dispatch rule reported when broken
     - passes
   * - tb_stream_apb
     - Vertex stage against a receiver (order, VALID held, rate, reset), the scene parser on exact limits, the APB driver against a register file with wait states
     - passes
   * - tb_scoreboard
     - List walker and image check against list images built from the model's lists in the specification's formats, and six corruptions each reported
     - passes
   * - top_regs
     - Reset value of every register, read 0 with PSLVERR on undefined addresses, refused writes to read-only registers, field widths, PSTRB, RING_TAIL and the ring locks, ABORT while idle, W1C and ``o_irq``
     - passes
   * - top_reset_traffic
     - Reset 300 and 4,000 clocks into a pass, outputs low during reset, an APB access and ready response channels right after it, and a stream beat offered from the first cycle after it. The beat must wait until its pass has been posted and has opened (stream rule), and the clean pass that follows starts with it
     - passes (the beat taken 308 and 347 clocks after the first cycle after reset)
   * - top_reset_one_edge
     - A reset of one edge at five points of a pass: binning with beats waiting and binning writes outstanding, rendering with list reads, loads, stores and quads in flight, the same with AWREADY and ARREADY held low for the 150 clocks before it, and at 2x and 4x with a W burst part-way and load beats arriving (four tries each). After each reset a stream beat is offered from the first cycle on. Then 400 clocks pass without an APB access, in which no AR, AW or W valid, quad or planes valid, ``o_irq`` or PSEL may rise and the beat may not be taken. Every register and counter must be at its reset value, except PERF_STREAM_STALLS, which must count the clocks that the beat has waited as the ports show them. Then a pass that starts with the waiting beat is checked bit for bit, and the stream rule holds the beat until that pass opens
     - passes (every point reached, no request, quad, planes or interrupt in any window, and each waiting beat taken 132 clocks after its pass's state table was read in full)
   * - top_reset_two_clocks, top_reset_three_clocks, top_reset_four_clocks
     - The same with resets of two, three and four clocks
     - pass
   * - top_reset_power_up, top_reset_power_up_other_state, top_reset_power_up_two_edges
     - Power-up with ``i_rst_n`` low at one rising edge, from two random initial states, and at two edges, each followed by the beat, the window and the registers above and a 128 x 128 pass that starts with the beat. The block's assertions are held off only up to the first rising edge, before which no flop has a value
     - pass
   * - top_bin_limits
     - Triangles with vertices at the coordinate limits over a 2048 x 2048 area, listed in every tile, then in the large list, and a triangle that hits no tile
     - passes
   * - top_bin_edges
     - Fans around tile corners, slivers 1/256 pixel thick on tile boundaries, vertices on tile corners and a zero-area triangle, at 16x16 and 32x16
     - passes
   * - top_bin_large
     - Large primitives at the threshold and one tile column over it, between small ones
     - passes
   * - top_bin_random
     - 1,500 random triangles with cull modes, the front-face flip, a scissor and the large list
     - passes
   * - top_bin_rate
     - Binning rate with triangles on at most two tiles scattered over 2,048 tiles, 100-clock memory, against one triangle per clock. The bound ``R_lists`` of the specification's Binning rate section is computed from the model's chunks and record blocks and printed with the rate as a fraction of it, beside the bound of the bursts and beats that each manager took
     - misses its target, listed (0.194 triangles per clock, 40.3% of ``R_lists`` 0.482)
   * - top_bin_rate_mesh
     - Binning rate with triangles in mesh order (a cursor tile that steps to a neighbour about once in ten triangles), at most two tiles each, 100-clock memory, and write bursts per triangle
     - passes (0.999 triangles per clock, 0.233 write bursts per triangle)
   * - top_pass_directed
     - A depth-tested scene with clamped depths, then an additive mesh on tile boundaries in which any sample hit twice or missed changes the image
     - passes
   * - top_pass_random
     - 600 random triangles with depth functions, stencil operations and masks
     - passes
   * - top_pass_blend
     - 64 states over every blend factor and equation, write masks and a loaded target
     - passes
   * - top_pass_discard
     - A tile whose every fragment is discarded, next to tiles with sparse discards
     - passes
   * - top_raster_rate
     - Raster throughput with the shader at 64 to 256 clocks, out of order
     - misses its target, listed (2.77 pixels per clock)
   * - top_retire_store
     - Store start of every tile of 400 random triangles on 16x16 tiles against the specification's Tile store timing. The first store burst (target or depth) must follow the later of the last retire and the tile end at the order unit by at most 40 clocks, and the last return by at most 50 clocks where that quad was not parked and retired last and the tile had ended by then
     - passes (worst 25 cycles over 256 tiles, last return to first burst worst 30 over the 165 tiles that had ended by then)
   * - top_retire_store_busy
     - The store start of top_retire_store under the conditions of review case R2-6: full 16x16 tiles drawn with blending on every quad, so that all four lanes are busy and many tiles of one bank render together, and then two tiles whose only quads return on one clock (shader held, then oldest first at one clock) while the tiles below them render
     - passes (worst 18 cycles in the blending step, 17 in the step with two tiles on one clock)
   * - top_retire_store_depth
     - The store start of top_retire_store for passes whose every target is discarded and whose depth is stored, D24S8 and then D32F_S8X24, 300 random triangles on 128 x 128 pixels in 16x16 tiles drawn with two states, one of which may discard so that its quads are tested late. The first burst of every tile reads depth while the other tiles of its bank run early and late tests
     - passes (worst 19 cycles with D24S8 and 30 with D32F_S8X24, 64 tiles each)
   * - top_strip_bin
     - Strip binning at 16x16 (1 row per strip), 32x16 (2 rows, strip tile order, an empty strip sent as a marker), 32x32 (1 row, Morton order, TLAST on the third of five strips) and 16x16 (4 rows, a large list per strip, an end of strip, a culled triangle and a marker after the last strip). Each strip's headers, lists and records against the model, the image bit for bit, and at least one STRIP_DONE
     - passes
   * - top_strip_latency
     - Eight 60-tile strips (960 x 128, 16x16, one row each), memory at 100 clocks, the renderer loading target and depth and storing while later strips bin. Per strip, from its end-of-strip beat to the last write response of its headers, chunks and record blocks, and no read of the strip's header area before that response
     - misses its target, listed (worst 371 cycles, mean 341.5 over 8 strips)
   * - top_strip_latency_cases
     - As top_strip_latency with the 60-tile strips of 32x16 tiles (1920 x 96) and of 32x32 tiles (1920 x 128), and with 16x16 strips that end with a triangle in each of their 60 tiles, so that every tile has a partial chunk to write
     - misses its target, listed (worst 358 cycles at 32x16, 359 at 32x32 and 360 for the 16x16 strips that end in every tile)
   * - top_strip_latency_restart
     - The first strip pass after the power-up reset and the strip pass posted right after ABORT_DONE of an aborted frame pass (960 x 32, 16x16 tiles, two 60-tile strips of three one-tile triangles, memory 100 cycles, READY high, shader 20 to 60 cycles): each strip's latency against 320, lists and image against the model. It also prints the clocks from the descriptor read to the first list write of a frame pass after a reset and after an abort, for which the specification states no bound
     - passes (strips 172 and 177 cycles after the reset and after the abort; frame pass descriptor read to first list write 400 and 402 cycles)
   * - top_strip_start_idle
     - The strip pass of top_strip_latency_restart, its beats sent from the RING_TAIL write on, in three phases: right after the power-up reset, on a block idle for 6,000 clocks after a 128 x 96 frame pass, and right after ABORT_DONE of a frame pass aborted while it renders. Each strip's latency against 320, the stream rule on every pass of the test, and the lists and images against the model
     - passes (strips 172 and 177 cycles in each phase, each strip pass opening 366 clocks after its RING_TAIL write and 132 after its state table was read in full)
   * - top_strip_start_queued, top_strip_start_queued_b, top_strip_start_queued_c, top_strip_start_queued_d
     - Two frame passes of 128 x 128 (16x16 tiles, one RGBA8 target, no depth, 150 random triangles of 20 to 800 pixels, shader 64 to 256 cycles) and the strip pass of top_strip_latency_restart, posted by one RING_TAIL write, the strip pass's beats right behind the second frame pass's TLAST, one scene each. The strip pass's descriptor is read only once the first frame pass has freed its pass copy. Each strip's latency against 320, also printed from the second frame pass's TLAST, the stream rule on the three passes, the three images and the strip pass's lists against the model
     - top_strip_start_queued misses its target, listed (strips 322 and 329 cycles). The other three pass (298 and 303, 308 and 317, 252 and 317 cycles). Each strip pass's first beat is taken 5,325 to 5,711 clocks after the second frame pass's TLAST.
   * - top_strip_far_ahead
     - A strip pass of 960 x 1,024 (16x16 tiles, ``strip_rows`` 1, 64 strips of 60 tiles, one RGBA8 target stored linear, no depth), memory 100 clocks with READY high, shader 20 to 60 clocks. Each strip has one small triangle in each of its tiles 0, 1 and 2, the last with ``end_of_strip``, and every beat is offered back to back from the start, so binning runs far ahead of the tile stores. Every strip's latency against 320 clocks, with the clocks of TREADY low, and the lists and the image bit for bit
     - passes (worst 198 cycles, mean 161.5 over 64 strips, TREADY low for 219,391 clocks while a beat was offered, because the stream waits for domain slots that the renderer frees)
   * - top_strip_far_ahead_depth
     - As top_strip_far_ahead with six triangles per strip, in tiles 0 to 5, and D24S8 stored beside the target (LESS with depth writes)
     - passes (worst 206 cycles, mean 175.1 over 64 strips, TREADY low for 425,128 clocks while a beat was offered)
   * - top_strip_rate_mesh
     - Binning rate in strip binning (8 strips of 4 tile rows) with triangles in mesh order, as top_bin_rate_mesh, and every strip's lists
     - misses its target, listed (0.871 triangles per clock)
   * - top_incremental, top_incremental_4x, top_incremental_4x_records
     - Pool of 8,192 bytes (16 units): chunks run out inside triangles of 2,000 to 12,000 pixels (steps 0 and 2) and record blocks among 700 small triangles (steps 1 and 3), at 1x D24S8, 1x D32F_S8X24, 4x D32F_S8X24 and 4x D24S8, with stencil increments and two large primitives over the whole area, one of them in the first segment. The image bit for bit against the unbroken pass, SEGMENT_DONE, and SEGMENT_COUNT at least the pool units that the model's lists need divided by the pool units, minus one
     - pass. top_incremental runs steps 0 and 1 (10 and 21 segments), top_incremental_4x step 2 (11 segments) and top_incremental_4x_records step 3 (22 segments), each 4x step alone with its own seed
   * - top_incremental_split
     - Pool of 8,192 bytes. In each step 60 random triangles are followed by one listed triangle over many tiles and 60 more random triangles, so the pool runs out inside the listed triangle's hits. Step 0 is 1x D24S8 at 16x16 over 256 x 128 pixels (the listed triangle covers the area), step 1 is 4x D32F_S8X24 at 32x16 over 128 x 128 (a 3 x 8 tile box, and one more triangle over the whole area in the large list), and step 2 is 1x D32F_S8X24 at 32x32 over 256 x 192 (the whole area). Additive blending and stencil increments show a sample hit twice or missed. Checks as top_incremental, and at least one segment over the test must end inside a triangle's hits (seen at the list writer)
     - passes (17 segments over the three steps, 2 of them inside a triangle's hits)
   * - top_pass_modes
     - Passes submitted back to back and running together: 1x D24S8 raster frame, then 2x with two targets and D32F_S8X24 in Morton order with strip binning, then 4x without depth in strip order. Then 4x RGBA16F in Morton order with strip binning, then four targets of every format with D32F_S8X24. Every image bit for bit
     - passes
   * - top_pass_overlap
     - Review case R2-3: a pass with a slow last tile (shader 200 to 256 clocks) and a pass right behind it that clears and stores the last four tiles of the same target. Memory must end with the second pass's clear colour, the second pass completes last, and no two writes to one line are in flight together
     - passes
   * - top_abort
     - CTRL.ABORT on a 128 x 96 pass in mid-binning (150 beats), mid-render (150 quads dispatched) and mid-store (first store burst), and with one pass rendering while the next bins, then SLVERR or DECERR on binning, list, store, load and flush transfers of either manager, then a return beat whose tag is not in flight. Each round checks ABORT_DONE, ABORT_COUNT (one per cancelled pass), BUS_ERROR, PROTOCOL_ERROR and ERROR_INFO, no transaction or quad outstanding at ABORT_DONE, no tile store burst presented later than 8 clocks after the abort started, the stream dropped up to the newest TLAST, STATUS idle, ERROR_INFO cleared with BUS_ERROR, then a clean pass bit for bit
     - passes
   * - top_reset_modes
     - Reset in mid-traffic during strip binning, an incremental render, an abort and two passes in flight, each followed by the first-cycle checks of top_reset_traffic and a clean pass
     - passes
   * - top_order_reverse
     - 64 quads at one quad position (three-pixel triangles over quad (5, 3)), every return held until dispatch has been quiet for 300 clocks and then returned newest first, in four steps: one target early, one target late, four targets early, four targets late. Order-dependent blending, stencil INCR_WRAP and a depth write make any reordering visible in the image. At least 63 quads with one target, and 32 with four (one pool of credits), must be dispatched behind an earlier quad, and with four targets the quads return newest first in batches that the pool allows
     - passes (63 quads behind an earlier quad in every step)
   * - top_order_discard
     - The scene of top_pass_discard with two and with four targets, a late state that writes depth, stencil REPLACE and INVERT operations, returned in random and newest-first order
     - passes
   * - top_order_random
     - 500 random triangles on a 64 x 64 area with four states (early, discard, shader depth, both), random stencil, one, two and four targets, shader latency 1 to 400 clocks, newest-first returns in three steps and random in one
     - passes
   * - top_order_credits
     - 400 one-pixel triangles on four positions (one and four targets) and on sixteen positions (two targets). Returns are held until dispatch has been quiet for 500 clocks. The credits surely in use stay at or below 128 in every clock, and at the first stall they exceed 128 less the target count while quads are still to be dispatched
     - passes (128 credits in use at each first stall, with 132, 36 and 80 of 400 quads dispatched)
   * - top_order_parked_bound
     - 400 overlapping triangles on a 64 x 64 area, early and late states, one and two targets, newest-first returns. Every parked beat's entry into retire against 64 x (p + 1) + 6 clocks from the clock in which it became ready
     - passes (658 parked beats measured, least slack 42 cycles)
   * - top_order_late_retire
     - 300 small triangles on a 256 x 256 area, early and late states, random return order. Last return to last retire beat, and last return to last colour write in the tile buffer, of every free quad (retire monitor), at most 10 clocks to the tile buffer for early and for late quads. Independent quads are printed apart
     - passes (free quads worst 3 cycles to the last retire beat and 9 to the last colour write, early and late)
   * - top_retire_latency_independent, top_order_late_retire_independent
     - top_retire_latency and top_order_late_retire with ``+check_independent``, which holds independent quads to the same 10 clocks
     - both pass (top_retire_latency_independent: independent quads worst 9 cycles at 1x and 2x and 10 for early quads at 4x, 675 measured; top_order_late_retire_independent: independent quads worst 9 cycles)
   * - top_order_disjoint
     - Quads of disjoint coverage returned newest first, each image bit for bit: the four pixels of quad (5, 3) at 1x, the same at quads (5, 3) and (7, 3) of one lane, the sixteen samples of quad (5, 3) at 4x, those sixteen and then a quad on sample 0 (dependent, woken when the run of sixteen has retired), and review row R3-1 at 1x (A on pixel 0, B on pixel 1, C on both, returned B, C 20 clocks later, A 40 clocks after that). PERF_PARKED must rise by 0, 0, 0, 1 and 1, and every quad without credits reaches the tile buffer within 10 clocks of its last return
     - passes (PERF_PARKED rose by 0, 0, 0, 1 and 1, worst 10 cycles to the tile buffer)
   * - top_order_reverse_masks
     - 64 quads at quad (5, 3) returned newest first: all on pixel 0 at 1x, on the sixteen samples in turn at 4x, and on the four pixels in turn at 1x. PERF_PARKED must rise by 63, 48 and 60
     - passes (PERF_PARKED rose by 63, 48 and 60)
   * - top_order_mixed
     - 600 triangles over eight quad positions (single samples, pixel pairs, pixels, whole quads with neighbours) with four states (early, discard, shader depth, both), random stencil, four targets, random returns after 1 to 300 clocks, at 1x and 4x. Every image bit for bit, no quad ahead of an earlier one whose mask meets its own, PERF_PARKED at least the dependent quads that the monitor finds
     - passes
   * - top_order_two_target_stencil
     - Two targets, a state with ``may_discard``, depth LESS, stencil INCR_SAT on pass and INCR_WRAP on depth fail, 300 overlapping triangles returned newest first and at random. A second late test on the second beat changes the stencil image
     - passes
   * - top_order_wake_run
     - Quads A and B at one position and 200 unparked one-pixel quads on the same lane. The script returns B, then A, then the 200 quads back to back, so B is woken ahead of a dense run and must enter retire within 70 clocks of A's retire
     - passes (B entered retire 24 cycles after A's retire)
   * - top_order_wake_interval
     - As top_order_wake_run with an R32F target, where B's state blends (interval 2) and every other quad's does not (interval 1)
     - passes (B entered retire 35 cycles after A's retire)
   * - top_order_beat_parked
     - Two targets, quads A, B and C at one position, 40 passes. B's first beat returns before A, and its second beat 0 to 16 clocks after A's last beat, before or after C's first beat. B fails its late depth test in half of the passes and passes in the others
     - passes
   * - top_raster_rate_16x16
     - Raster rate of right triangles of exactly 16, 64, 256 and 1,024 pixels (one step each, about 64,000 pixels per step on a 256 x 256 area), 16x16 tiles, shader 64 to 256 clocks out of order, each step against 13.6 pixels per clock
     - misses its target, listed (3.54, 2.78, 2.73 and 2.90 pixels per clock)
   * - top_raster_rate_32x32
     - As top_raster_rate_16x16 with 32x32 tiles
     - misses its target, listed (4.61, 4.49, 3.47 and 4.57 pixels per clock)
   * - top_msaa_2x
     - Four random passes at 2x, one per tile size and a second 16x16 one, with one to four RGBA8 and RGB10A2 targets, every depth format, random tile order, and four random states each (depth function and write, stencil, blend enable, factors, equations and write mask per target)
     - passes
   * - top_msaa_4x
     - The same at 4x, where D32F_S8X24 falls back to D24S8 when it does not fit
     - passes
   * - top_formats_color
     - One target of each format at 1x, then each format at 4x, random blend states, random tile size and depth format
     - passes
   * - top_targets_four
     - Four passes of four targets in formats drawn from all four until the footprint fits, random sample count and tile size
     - passes
   * - top_depth_d32f
     - D32F_S8X24 at 1x and 2x with 32x32 tiles, at 4x with 32x16 and 16x16 tiles, random depth and stencil states
     - passes
   * - top_tile_sizes
     - One random pass at each tile size
     - passes
   * - top_tile_orders
     - Raster, strip (1 to 3 tile rows) and Morton order on a 144 x 112 area, which leaves partial tiles and Morton codes outside the grid
     - passes
   * - top_limits_images
     - The coordinate-limit scene drawn with additive blending at every tile size and sample count on a 160 x 96 area, so both windings add into every sample of every tile
     - passes
   * - top_msaa_edges
     - The sliver and fan scene and a mesh of 32 x 32 squares, drawn additively at 2x and 4x with 16x16 and 32x16 tiles, so a sample hit twice or missed changes the image
     - passes
   * - top_regs_counters
     - An APB read in the first clock after reset, reset value and read-only access of every performance counter, 0x0B4 undefined, a RING_SIZE write of 0 refused. Then each interrupt source in turn (idle abort, frame pass, strip pass, rejected descriptor, pool exhaustion, SLVERR on a store, a return in the reserved clocks): its IRQ_STATUS bit set, ``o_irq`` low with every enable clear and high with that bit enabled, W1C clearing it, and PASS_DONE_COUNT, DESC_ERROR_COUNT, ABORT_COUNT, SEGMENT_COUNT, RING_HEAD, LAST_PASS_ID and ERROR_INFO. Over each event the increments of PERF_TRIANGLES, PERF_QUADS, PERF_SHADER_STALLS, PERF_STREAM_STALLS, PERF_READ_BEATS and PERF_WRITE_BEATS must equal what the testbench counts at the ports, PERF_CULLED and PERF_HITS what the model counts for a completed pass, PERF_TILES the tiles of a completed pass plus its scratch stores, and PERF_BUSY_CLOCKS must lie between the span of the pass's writes and the clocks of the event. PERF_PARKED is at most PERF_QUADS, and PERF_CREDIT_STALLS is 0 when no quad parked
     - passes
   * - top_hiz
     - Three scenes, each with ``hiz_off`` 0 and then 1, every image bit for bit: a full-area occluder at 0.2 (ALWAYS) and 400 LESS triangles behind it, at least one block rejected with hierarchical Z on; review case R2-2 on every 8x8 block of a 64 x 64 area (block at 0.2, an ALWAYS quad at 0.9 with depth write, early on even blocks and late with shader depth on odd ones, then a LESS quad at 0.5); the occluder with LESS triangles behind it whose stencil operations write, where no block may be rejected. PERF_HIZ_REJECTS is printed per pass and must not rise with ``hiz_off`` set
     - passes (PERF_HIZ_REJECTS rose by 351 in step 0 and by 0 in every other step)
   * - top_hiz_bounds
     - Rejections per pass against what the specification makes certain, on a 64 x 64 area with 16x16 tiles, every pass with ``hiz_off`` 0 and then 1 and every image bit for bit. Steps 0 to 15: the depth clear value is the occluder (0.25 for LESS and LEQUAL, 0.75 for GREATER and GEQUAL), at 1x and 4x with D24S8 and D32F_S8X24. 48 triangles of constant depth fail against it (LESS and GREATER also at exactly the clear value, the second function with stencil on and every stencil operation KEEP), then 8 ALWAYS triangles draw. PERF_HIZ_REJECTS must rise by exactly the (triangle, 8x8 block) pairs in which a triangle covers a sample, computed in the testbench from the edge functions of the specification. Steps 16 to 19: an ALWAYS quad at 0.9 with depth write (late with a discarding shader on every other block at 1x) and then a LESS quad at 0.5 on the same samples over every block (review case R2-2), then NEVER, EQUAL, NOTEQUAL, ALWAYS and a LESS state whose depth-fail operation writes stencil, where no block may be rejected. Steps 20 to 23: a full-area occluder drawn first and 150 triangles behind it, at least one block rejected and at most the pairs in which those triangles cover a sample. Steps 24 to 27: depth loaded from a buffer of noise (the full range), 48 triangles at the end of the range that fail against every value (LESS at 1.0 with D24S8 at 1x, GREATER at 0 with D32F_S8X24 at 4x), counted exactly, then 16 that test without writing depth and can never be rejected. Steps 28 to 35 repeat the scene of steps 0 to 15 on 32-pixel-wide tiles (32x32 at 1x with D24S8, 32x16 at 4x with D32F_S8X24, 32x32 at 2x with D24S8 and at 1x with D32F_S8X24), where a triangle's box that starts inside a block reaches a third block column and, at 1x, a third block row from its first quad, counted exactly
     - passes (every exact count met, and 118 and 236 rejections in steps 20 and 22 against bounds of 454 and 361)
   * - top_retire_latency
     - Retire latency of the specification's Return timing and parking: 300 random triangles on a 128 x 128 area with one early state (depth ALWAYS with write) and one late state (shader depth), shader at 16 to 256 clocks, then 1 to 40 clocks, at 1x, then 16 to 256 clocks at 2x, then with four RGBA8 targets at 1x, then the early state alone at 4x (two colour words per beat), returns in random order. Every free quad (retire monitor) must have its last beat written to the tile buffer within 10 clocks of its last return. Independent quads are measured and printed apart, and top_retire_latency_independent (``+check_independent``) holds them to the same 10 clocks. The worst and mean figures are printed for early and late quads
     - passes (worst 9 cycles for early and late quads at 1x and 2x, 10 for early quads at 4x, 11,922 free quads measured)
   * - top_late_msaa
     - Late depth and stencil tests at 4x on a 64 x 64 area, D24S8 and then D32F_S8X24: 300 random triangles with one early state and three late ones (discarding shader, depth-writing shader, both), LEQUAL or ALWAYS, random stencil, blending. The image bit for bit
     - passes
   * - top_incremental_strip
     - Pool exhaustion in strip binning: 256 x 128 pixels, 16x16 tiles, strips of 4 tile rows (64 tiles), a pool of 8,192 bytes. Two squares over 60 tiles of every strip need a chunk per tile and a record block, more than the pool, between small triangles, and a triangle over the whole area goes to every strip's large list. 1x D24S8, then 4x D32F_S8X24, LEQUAL with stencil increments. The image bit for bit against the unbroken pass, and SEGMENT_COUNT at least the sum over the strips of the strip's pool units divided by the pool units, minus one
     - passes (5 segments in each step, at least 2 needed)
   * - top_abort_bus
     - Error responses chosen by address range: SLVERR on a tile store write of m0, DECERR on a list read of m0, SLVERR on a binning write of m1, DECERR on a depth load of m1. Then a return beat one clock after a beat of interval 2 (4x), and a return beat in the reserved clocks of a frame. Each round checks BUS_ERROR or PROTOCOL_ERROR, ABORT_DONE, ERROR_INFO built from the first error response seen at the ports, ABORT_COUNT, no tile store burst presented later than 8 clocks after the trigger, nothing outstanding at ABORT_DONE, ERROR_INFO cleared with BUS_ERROR, STATUS idle, then a following pass bit for bit
     - passes
   * - top_return_dispatch_clock, top_return_dispatch_clock_b
     - A return beat on lane L naming the tag of the quad whose dispatch handshake on L is in the same clock (target 0, ``last`` set, colours opposite to the shader's), four rounds over the lanes chosen by the seed, in the first pass after reset and in the pass after the abort that follows: PROTOCOL_ERROR, ABORTING in the STATUS read whose setup phase is the next clock and until ABORT_DONE, ABORT_COUNT, nothing outstanding at ABORT_DONE, no trace of the beat in memory, then a clean pass
     - pass (PROTOCOL_ERROR and ABORTING from the next clock in every round)
   * - top_incremental_hits, top_incremental_hits_4x, top_incremental_hits_records
     - Pool of 8,192 bytes. Chunks run out inside the hits of one triangle over about 130 tiles (1x D32F_S8X24 in step 0, then 4x D24S8 in step 1), and record blocks run out among 400 triangles on the corner of four tiles (1x D24S8, then 4x D32F_S8X24, steps 2 and 3). A large primitive over the whole area opens every pass and another one closes it. Each image bit for bit against the model's unbroken pass, SEGMENT_COUNT between the pool units needed divided by the pool units, minus one, and the pool units needed, and at least one and at most SEGMENT_COUNT SEGMENT_DONE interrupts. The three tests run step 0, step 1, and steps 2 and 3 with one seed, and each draws and drops the scenes of the steps before its first, so every step gets the scene of the full run
     - pass (6, 7, 3 and 3 segments)
   * - top_raster_rate_2x, top_raster_rate_4x
     - The scene and conditions of top_raster_rate at 2x and 4x
     - miss their targets, listed (2.05 and 1.16 pixels per clock)
   * - top_resolve_rate
     - Store rate per format on a 128 x 128 area, 16x16 tiles, at 4x and 2x, with the area drawn by two triangles and then cleared only
     - misses its target, listed (7.07 to 7.47 pixels per clock for the 32-bit formats, 6.98 for RGBA16F at 2x and 6.73 at 4x)
   * - top_store_together
     - One quad in each of two 32x32 tiles, held in the shader model and returned on one clock, at 1x, at 4x with D24S8 and with RGBA16F. Both tiles must have ended at the order unit by that clock, and each first store burst must follow it within 50 clocks
     - passes (worst 30 cycles)
   * - top_discard_d32f
     - 2x D32F_S8X24 with a discarding shader, stencil increment on pass and invert on depth fail, and a tile whose every fragment is discarded
     - passes
   * - top_pass_change
     - A 4x pass followed by a 1x RGBA8 pass (interval 1) submitted while the first has quads in flight, in three rounds: a one-tile 4x RGBA8 pass (interval 2), a 128 x 96 one, and a one-tile 4x RGBA16F pass (interval 4). Both images are checked
     - passes (55, 103 and 49 quads of the first pass in flight at the second pass's first dispatch)
   * - top_hiz_pass_change
     - Two passes submitted back to back with new modes, the second rendering while the first stores: a 4x D32F_S8X24 pass of 32x16 tiles with GREATER and GEQUAL behind a clear value of 0.75, then a 1x D24S8 pass of 16x16 tiles with LESS and LEQUAL behind 0.25, each with 120 flat triangles behind the clear value and 24 drawn over it, on 64 x 64. Three rounds: hierarchical Z on in both passes, off in the second, off in the first. Both images are checked against the model, the second pass's first dispatch must come before the first pass's last store burst, and PERF_HIZ_REJECTS must rise by exactly the covered (triangle, block) pairs of the passes with hierarchical Z on
     - passes. The second pass dispatches 740, 577 and 642 cycles before the first pass's last store burst, and PERF_HIZ_REJECTS rises by 623, 357 and 294 as predicted
   * - top_failed_lanes
     - One 16x16 tile at 1x behind a clear depth of 0.25 with hierarchical Z off: 300 triangles over the tile at 0.5 with LESS fail the early test on every lane, then two squares in front are drawn. This is more tokens than dispatch keeps open, so every lane must close them with no quad to dispatch (Return timing and parking). The image and lists are checked, no quad of the failing state may be dispatched, and no lane may trail the taken tokens by 240
     - passes (92 quads dispatched, lanes at most 78 tokens behind)
   * - top_layout_linear
     - Eight passes of 88 x 72 pixels, so that the last block row and column are partial, with two targets of different formats. Target 0 takes each of the four formats with D24S8 and again with D32F_S8X24, at 1x, 2x and 4x and every tile size. Each pass loads one target and clears the other, and loads depth in half of them, over preloaded noise. Every surface is stored and compared bit for bit, linear layouts
     - passes
   * - top_layout_blocked
     - The passes of top_layout_linear with target 0 and depth blocked, target 1 linear on odd steps and depth linear on every fourth, so that both layouts meet in one pass. Noise is preloaded and compared over whole block rows, so a write into the padding of a partial block is caught
     - passes
   * - top_layout_incremental, top_layout_incremental_linear
     - Incremental render on an 8,192-byte pool with a large primitive first and 700 small triangles: 1x 16x16 RGBA8 and RGBA16F with D24S8, then 2x 32x32 RGB10A2 and R32F with D32F_S8X24 loaded. Blocked targets and depth (the second target linear in the second pass), and the same passes all linear. Scratch keeps its own layout. At least one segment must end, and each image matches the unbroken pass bit for bit
     - pass (6 and 1 segments in each)
   * - top_raster_mesh_16x16, top_raster_mesh_32x32
     - Raster rate on a 256 x 256 area covered once by a mesh in mesh order (squares split on a diagonal, row by row) of 16-, 64-, 256- and 1,024-pixel triangles, then the 256-pixel mesh with linear targets. 1x, RGBA8 blocked and stored, D24S8 discarded, shader 64 to 256 clocks out of order, memory 100 clocks. Each step checks its image and 13.6 pixels per clock
     - miss their targets, listed (10.49, 12.83, 12.32 and 11.74 pixels per clock at 16x16, 9.54, 12.25, 13.94 and 14.99 at 32x32, and 5.59 and 12.59 with linear targets), every image matches
   * - top_raster_random_16x16, top_raster_random_32x32
     - As the mesh tests with right triangles of 16, 64, 256 and 1,024 pixels at random places and orientations, twice as many as cover the area once (depth complexity 2)
     - miss their targets, listed (6.31, 11.59, 9.34 and 7.01 pixels per clock at 16x16, 8.36, 11.86, 10.15 and 10.37 at 32x32), every image matches
   * - top_raster_mixed, top_raster_mixed_2x, top_raster_mixed_4x
     - The scene of top_raster_rate (1,500 triangles of 16 to 1,024 pixels on 512 x 512, 32x32 tiles) under the conditions of the mesh tests, at 1x, 2x and 4x. top_raster_mixed adds the pass with linear targets. 13.6 pixels per clock at 1x and 2x, 6.8 at 4x
     - miss their targets, listed (7.52 pixels per clock at 1x and 5.10 with linear targets, 4.65 at 2x and 2.44 at 4x), every image matches
   * - top_strip_sizes_16x16, top_strip_sizes_32x16, top_strip_sizes_32x32
     - 60-tile strips of one to four tile rows per strip at one tile size per test, three strips, three triangles in every tile, target and depth loaded and stored, memory 100 clocks. Every strip's lists within 320 clocks of its end-of-strip beat, no header of a strip read before its last write response, and no more than 12 store places held on either manager over the pass's list writes (see Readings of the specification)
     - pass (worst 229 to 233, 229 to 230 and 231 to 235 cycles over the steps at 16x16, 32x16 and 32x32). No store place was held while a pass's list writes went out, because binning ends before the first store
   * - top_strip_partial
     - Two 60-tile strips whose every tile ends with a partly filled chunk, alone (1 to 30 entries) and behind a full chunk (32 to 60 entries). Bounds as top_strip_sizes_16x16
     - passes (worst 210 and 211 cycles)
   * - top_strip_store_flush
     - Three 60-tile strips with two RGBA16F targets and D32F_S8X24, linear and then blocked. The last end-of-strip beat is held until a manager has 12 store bursts outstanding, so that the flush meets every write place that stores may hold. Strip latency, the store cap, and the store start of every tile against 40 clocks
     - passes (at most 12 store places held on a manager while a pass's list writes went out, store start worst 25 cycles, last return to first store burst worst 35)
   * - top_strip_retire_end
     - A quad in tile (5, 0) of strip 0 held in the shader model, then released a set number of clocks before the end-of-strip beat of a 60-tile strip 1, after the stores of the empty tiles have drained. Each of eight rounds moves the end toward the tile's last retire, at least one round must put both on one clock, and every round checks the strip latency of both strips and the store start of tile (5, 0) against 40 clocks
     - passes (strip 0 at 156 cycles and strip 1 at 207 in every round, store start of tile (5, 0) 14 cycles, both on one clock in 7 rounds)
   * - top_store_start_depth
     - Depth-only passes (target discarded, depth stored), 16x16 D24S8 and 32x32 D32F_S8X24, 20-clock memory, with a late-tested state (``may_discard``) on about half the triangles, so late quads retire in the other slots of the bank while tiles finish. Store start of every tile against 40 clocks
     - passes (worst 22 and 26 cycles)
   * - top_open_long_list
     - One tile whose list is far longer than its neighbours': 600 triangles of 8 to 96 pixels inside one tile among 120 random triangles over a 256 x 128 area, four random states. 16x16 tiles at 1x with D24S8, then 32x32 tiles at 2x with D32F_S8X24. Lists and images bit for bit
     - passes
   * - top_open_footprint
     - The largest footprint of a bank: four RGBA16F targets at 4x on 32x16 tiles with D32F_S8X24, which fills both the 65,536-byte colour and the 16,384-byte depth footprint, on a 128 x 64 area with 250 random triangles and a 120-triangle tile. The second pass loads targets 0 and 2 and depth, with targets 0 and 1 and depth blocked. Lists and images bit for bit
     - passes
   * - top_open_large
     - Six groups of 50 small triangles, each followed by four triangles of 4,000 to 30,000 pixels over the large threshold of 8 tiles, and a 200-triangle tile, on 256 x 192. 16x16 tiles at 1x, then 32x16 tiles at 4x, D24S8, four random states with blending. Tile lists, large list and images bit for bit
     - passes
   * - top_open_strip
     - Strip binning of a scene with six large primitives (threshold 12 tiles) and a 300-triangle tile, with strips of one and then two tile rows, strip order, 16x16 tiles at 1x and 2x. Lists and images bit for bit
     - passes
   * - top_layout_incremental_formats
     - Incremental render on an 8,192-byte pool with blocked loads of the formats that top_layout_incremental leaves out: RGBA16F, R32F and RGB10A2 targets and D24S8 depth, all blocked and loaded, at 1x, then RGBA8 and RGB10A2 with D24S8, all blocked and loaded, at 4x. A large primitive first and a 150-triangle tile. At least one segment must end, and each image matches the unbroken pass bit for bit
     - passes (5 and 6 segments)
   * - top_open_abort
     - CTRL.ABORT while a tile store burst is outstanding and at least 8 quads are at the shader array, 16x16 tiles at 1x and 32x32 at 4x, shader 64 to 256 clocks. ABORT_DONE alone in IRQ_STATUS, nothing outstanding at ABORT_DONE, no tile store burst presented later than 8 clocks after the APB write, ABORT_COUNT up by one, STATUS idle once TLAST is dropped, then a following pass bit for bit
     - passes (352 and 8 quads at the shader array when ABORT is written)
   * - top_open_layout_change
     - Two passes submitted back to back: linear 4x RGBA16F on 32x32 tiles with D24S8, then two blocked targets (RGBA8 and RGB10A2, or RGBA8 blocked and R32F linear) with blocked D32F_S8X24 at 1x on 16x16 and then 32x16 tiles. The second pass's first dispatch must come before the first pass's last store burst, and both images are checked
     - passes (the second pass dispatches 1,463 and 2,076 cycles before the first pass's last store burst)
   * - top_open_load_wait
     - A pass that loads and blends onto the RGBA8 target that the pass before it stores, submitted back to back, the second on 32x16 and then 16x16 tiles. Every store burst of the first pass must be acknowledged before the second pass's first load read and before its first store burst, and both images are checked
     - passes (the first load read 70 and 58 cycles after the first pass's last store response)
   * - top_reset_first_cycle
     - Reset of the block, the memory and the shader array in eight rounds, two in each of four traffic states: stream beats waiting with binning writes outstanding, quads at the shader array with reads outstanding, a tile store burst sending data, and quads at the shader array with stores outstanding. A round fails if its state is not reached. An APB access queued during reset (a read of ID, or a write of IRQ_ENABLE read back afterwards) must have its setup phase in the first cycle after reset and complete in the second. A stream beat offered from the first cycle may not be taken before its pass has been posted and has opened (stream rule). The beat is the first of the next pass, which is checked bit for bit
     - passes (every traffic state reached, and in each of the eight rounds the APB access set up in the first cycle after reset and completed in the second, and the beat offered there taken 277 to 392 clocks after it, 132 clocks after its pass's state table was read in full)
   * - top_store_start_depth_write
     - The passes of top_store_start_depth with the late state's shader also returning depth (``writes_depth``). Store start of every tile against 40 clocks, and the last return against 50 clocks on the tiles that had ended by then
     - passes (store start worst 21 and 26 cycles, last return to first burst worst 30 and 36 cycles over the 73 and 13 tiles that had ended by their last return)
   * - top_layout_incremental_linear_formats
     - The first pass of top_layout_incremental_formats with every surface linear: RGBA16F, R32F and RGB10A2 targets and D24S8 depth, all loaded, at 1x on 16x16 tiles, a large primitive first and 300 small triangles on an 8,192-byte pool. At least one segment must end, and the image matches the unbroken pass bit for bit
     - passes (9 segments)
   * - top_slots_small
     - Passes with small footprints, so that many tiles are open: RGBA8 and D24S8 on 16x16 tiles over 256 x 128, four random states of which one discards in the shader and one returns depth, and a small triangle of one of those two late states last in every tile, so that late quads are still at the shader array when each list ends (shader 64 to 256 clocks). The four steps are 2x with depth stored, 2x with depth discarded, 1x with depth loaded and stored, and 2x with LESS and LEQUAL triangles behind occluders at 0.25, where hierarchical Z must reject at least one block. Lists and every target, depth and stencil word bit for bit
     - passes (17, 1, 0 and 81 blocks rejected by hierarchical Z in the four steps)
   * - top_slots_incremental
     - The modes of top_slots_small on 128 x 128 with an 8,192-byte pool: 2x with target and depth loaded and stored, then 1x with depth stored. At least one segment must end in each step, and each image matches the unbroken pass bit for bit
     - passes (11 and 10 segments)
   * - top_slots_pass_change
     - Two passes of the kind of top_slots_small submitted back to back, in two rounds: 2x with depth stored and then 2x with depth discarded, and 2x with depth stored and then 1x D32F_S8X24 stored on 32x16 tiles. The second pass's first dispatch must come before the first pass's last store burst, and both images are checked
     - passes (the second pass dispatches 1,133 and 411 cycles before the first pass's last store burst)
   * - top_slots_rate_2x
     - Raster rate under the conditions of the mesh tests at 2x on 16x16 tiles (RGBA8 blocked and stored, D24S8 discarded, so 16 depth-stencil slots), meshes of 64- and 256-pixel triangles, against 13.6 pixels per clock. Each image is checked
     - misses its target, listed (10.42 and 10.00 pixels per clock, 5.7 and 5.0 open tiles), both images match
   * - top_readahead_incremental
     - Incremental render with target and depth loaded and a triangle over the whole area first, so that every tile is stored to scratch in the first segment and every tile of a later segment loads colour and depth from scratch. 90 triangles of 1,500 to 9,000 pixels on 256 x 128 with 16x16 tiles at 1x, D24S8 and a 16,384-byte pool, then 300 triangles of 300 to 3,000 pixels on 192 x 128 with 32x32 tiles at 2x, D32F_S8X24 and an 8,192-byte pool. At least one segment must end and scratch must be read, and each image matches the unbroken pass bit for bit
     - passes (3 segments ended in each step, 10,400 and 9,216 scratch load bursts)
   * - top_readahead_load_wait
     - Two passes of 288 tiles on 384 x 192 submitted back to back on one RGBA8 target and one D24S8 buffer. The second loads and blends onto both, on 16x16 and then on 32x32 tiles. Every load burst must come after the response to the first pass's store of the same bytes, and both images are checked
     - passes (no load ahead of its store's response, the closest 35,198 and 30,983 cycles after it)
   * - top_readahead_abort
     - A pass of 700 random triangles on 384 x 256 (384 tiles of 16x16 at 1x, then 96 tiles of 32x32 at 4x) with every shader return held, so that dispatch stops with tiles queued behind the open ones. CTRL.ABORT is written once dispatch has been quiet for 1,000 clocks, and the returns are then released. ABORT_DONE alone, nothing outstanding at ABORT_DONE, ABORT_COUNT up by one and STATUS idle, then a following pass bit for bit. The headers read and the tiles with quads dispatched at the abort are printed
     - passes (at the abort 60 of 384 headers had been read, 32 tiles had dispatched quads and 1,018 quads were held at 16x16, and 28 of 96, 2 and 371 at 32x32 4x. ABORT_DONE came 325 and 243 cycles after ABORT)
   * - top_readahead_pass_change
     - A pass of 900 triangles on 384 x 256 tiles of 16x16, followed at once by a pass of two targets on 32x32 tiles at 2x and then 4x. The second pass's first binning write must come before the first pass's last list read, and both images are checked. The clocks by which the second pass's binning and list reads lead the first pass's last list read are printed
     - passes (the second pass started binning 45,819 and 46,584 cycles and reading lists 685 and 704 cycles before the first pass's last list read)
   * - top_strip_empty_tail
     - Three 60-tile strips of 16x16 tiles, target and depth loaded and stored, memory 100 clocks. Strip 0 has triangles in tiles 0 to 27 only, so the second granule of its header area holds empty tiles alone, and the end-of-strip beats of strips 1 and 2 are sent 3,000 clocks after their last triangles. Every strip's lists within 320 clocks of its end-of-strip handshake, and the lists bit for bit
     - passes (worst 225 cycles, for strip 0, whose last write was the header granule of its empty tiles)
   * - top_strip_held_end
     - Four 60-tile strips, each of 120 small triangles followed by 12 triangles of 24 to 30 tiles right before its end-of-strip beat, so that about 330 hits are in flight behind the end. Strip latency against 320 clocks, with the clocks of TREADY low printed
     - misses its target, listed (worst 1,424 cycles, mean 1,326.5, TREADY low for 4,946 clocks while a beat was offered)
   * - top_strip_largest
     - Three 60-tile strips at each tile size (16x16, 32x16 and 32x32) with two RGBA16F targets and D32F_S8X24, all loaded and stored linear. Each end-of-strip beat after the first is held until a manager has 12 store bursts outstanding. Strip latency against 320 clocks, the store cap, and the store places held at every end
     - passes (worst 240 cycles, every held end at 12 store places, at most 12 held on a manager while a pass's list writes went out)
   * - top_strip_retire_clock
     - Two 60-tile strips with three triangles in every tile and shader latency 1. The end-of-strip beat of strip 1 is moved from round to round toward the last retire of tile 59 of strip 0, the last tile that strip 0 renders, by half the distance after an overshoot, in up to eight rounds. At least one round must put both within 2 clocks, and every round checks the strip latency of both strips
     - passes in its own run after the CI run below (both on one clock in the sixth round, worst strip latency 225 cycles). In the CI run, with full steps, the rounds came 4, 3, 5, 4 and 4 clocks apart and the test failed
   * - top_resolve_rate_cleared
     - The conditions of top_resolve_rate with tiles only cleared, for every format at 2x and 4x on 16x16 tiles, against 8 pixels per clock
     - misses its target, listed (7.47 pixels per clock for the 32-bit formats, 7.03 for RGBA16F at 2x and 6.90 at 4x)
   * - top_resolve_rate_32x32
     - The conditions of top_resolve_rate on 32x32 tiles, every format at 2x and 4x, drawn and then only cleared, against 8 pixels per clock
     - misses its target, listed (RGBA16F 5.34 and 5.28 pixels per clock drawn, 5.34 and 5.41 cleared, and 14.37 to 15.21 for the 32-bit formats)
   * - top_strip_rate_mesh_stores
     - The scene of top_strip_rate_mesh rendered in full, once with the target discarded and no depth and once with RGBA8 and D24S8 stored, so that stores run while later strips bin. Binning rate against one triangle per clock, and the store bursts granted while the stream was binned
     - misses its target, listed (0.872 triangles per clock without stores, 0.647 with stores running, 580 store bursts granted while the stream was binned)
   * - top_perf_hits_large
     - PERF_HITS over passes with large primitives: the scene ``perf_hits_large.scene`` (64 x 64, 16x16 tiles, ``large_threshold`` 2, one tile-list entry and two large-list entries), three random frame passes of 200 triangles of up to 4,000 pixels at each tile size with a threshold of 3 to 8 tiles, and a strip pass of two-row strips with a threshold of 4. The rise of PERF_HITS over each pass must equal the entries of the model's tile lists and large lists. Lists and images bit for bit
     - passes (PERF_HITS rose by 3, 322, 579, 388 and 397, the tile-list and large-list entries of each pass)
   * - top_aborting_status
     - STATUS.ABORTING from the clock after each abort trigger: CTRL.ABORT while idle, while the descriptor is read (reads at 300 clocks) and while binning a slow stream, SLVERR and DECERR on binning writes, store writes, list reads and load reads of both managers, and return beats inside an interval, in the reserved clocks and with a tag not in flight. The first STATUS read has its setup phase in the clock after the trigger (the access phase of the CTRL write, the clock of the error response's handshake or of the return beat), and STATUS is read again until ABORT_DONE and after it. ABORT_DONE with the error bit of the trigger, ABORT_COUNT, nothing outstanding, STATUS idle once TLAST is dropped, then a following pass bit for bit
     - passes (in all 14 rounds the read in the clock after the trigger shows ABORTING, and no read before ABORT_DONE is wrong)
   * - top_strip_store_places
     - Store places at the ports while a strip pass's list writes go out. Pass A stores four blocked RGBA8 targets (64 x 64, 16x16 tiles, eight triangles over the area), and strip pass B (64 x 32, ``strip_rows`` 2, twelve small triangles) is submitted with it, its beats sent once A's stores hold 14 places of a manager. Writes are answered 300 clocks after WLAST, reads after 20, the shader after 1 to 20 clocks. Three rounds: A in frame binning, A in strip binning, and A in frame binning with B's beats sent once both managers hold 16 store places. On each manager at most 12 store places may be held from the AW handshake of each strip pass's first list write to that of its last. Both images and B's lists bit for bit
     - passes. B's first list write finds 12 store places held on each manager in rounds 0 and 1, and 10 on m0 and 12 on m1 in round 2, and no clock of B's list writes has more than 12

Measured figures
^^^^^^^^^^^^^^^^

The tests print these, each with its conditions. The README lists the figures measured so far.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - Figure
     - Conditions
     - Pass mark
   * - Binning rate
     - At most two tiles per triangle, 100-clock memory, no backpressure, 4,000 triangles
     - 0.99 triangles per clock from beat 64
   * - Write bursts per triangle
     - The same run
     - Printed only
   * - Raster rate
     - 1x, RGBA8, D24S8, 32x32 tiles, 16- to 1,024-pixel triangles, shader 64 to 256 clocks out of order
     - 13.6 pixels per clock, four per quad
   * - Covered samples per clock
     - The same run
     - Printed only
   * - Store start
     - One RGBA8 target, D24S8, 20-clock memory, from the later of the last return plus 10 and the tile end at the order unit
     - 40 clocks. The last return to the first burst is printed beside it against 50
   * - Strip latency
     - 60-tile strips, 100-clock memory, loads and stores running, worst over every strip
     - 320 clocks from the end-of-strip beat to the strip's last write response
   * - Binning rate, scattered triangles
     - As the binning rate, triangles over 2,048 tiles
     - 0.99 triangles per clock from beat 64, and the fraction of ``R_lists`` printed beside it
   * - Raster rate per triangle size
     - As above on a 256 x 256 area, with right triangles of exactly 16, 64, 256 or 1,024 pixels, at 16x16 and at 32x32 tiles
     - 13.6 pixels per clock in every step, covered samples per clock printed beside it
   * - Parked beat ready to retire
     - From the clock in which the beat became ready to its entry into retire, with p ready parked beats ahead in its lane
     - 64 x (p + 1) + 6 clocks
   * - Return to tile buffer of a quad without credits
     - Last returned beat to the colour write of the quad's last beat, for free and independent quads, early and late apart (top_retire_latency, top_order_late_retire, top_order_disjoint)
     - 10 clocks
   * - Parking credits in use
     - Lower bound from the ports, and the count from the retire notices with its peak and mean, beside PERF_PARKED and PERF_CREDIT_STALLS
     - 128 for the lower bound, in every clock
   * - Raster rate at 2x and 4x
     - As the raster rate at 1x, with 2 or 4 samples
     - 13.6 pixels per clock at 2x, 6.8 at 4x, four per quad
   * - Resolve rate
     - One target of each format, 2x and 4x, 16x16 tiles, 20-clock memory always ready, rows on alternate managers
     - 8 pixels per clock
   * - Raster rate scenes
     - Mesh and depth complexity 2 scenes per triangle size at 16x16 and 32x32 tiles, and the mixed scene at 1x, 2x and 4x, with blocked targets stored and depth discarded, and one linear figure per tile size
     - 13.6 pixels per clock at 1x and 2x, 6.8 at 4x, four per quad. Covered samples per clock, parking and stall counters printed beside it
   * - Store bursts outstanding in strip binning
     - Write bursts of ID 10 on each manager from the AW to the B handshake, during strip-binning passes
     - 12 on each manager
   * - Return to store start, two tiles on one clock
     - Two 32x32 tiles whose only quads return on one clock, 20-clock memory
     - 50 clocks for each tile

Retire latency and store start cannot be told apart at the ports. top_retire_store therefore takes the store start of the specification's Tile store timing: the first store burst of a tile (AWVALID of ID 10 to any target or the depth buffer) minus the later of the tile's last retire and the clock in which its tile end reaches the order unit. The tile end is seen on the ``issue`` channel of the microarchitecture document, through ``dut.issue_valid`` and ``dut.issue`` (kind ``PAIR_TILE_END``, tile coordinates of its job), and the last of the tile's four lanes counts. A quad's retire is taken as 7 clocks after the order unit's retire notice (``dut.retire_valid``, ``dut.retire``), which is the specification's 10 clocks from the return for a quad that was not parked, because its last beat enters the retire stage 3 clocks after the return. Parked quads count the same way, so every stored tile is measured, also one whose last quad to retire returned before an unparked quad that returned last. The 50 clocks from the last return are checked on the tiles whose last retire is that of their last returned quad, which was not parked, and whose tile end reached the order unit no later than that return.

The resolve rate is taken from the write data on both AXI ports. Each write burst of ID 10 into a colour target is attributed to its tile, and each tile's window runs from its first to its last write beat. The store writes many tiles interleaved, so the windows are merged, and the rate is the number of stored pixels (strobed bytes divided by the bytes per pixel) over the cycles inside at least one window. The mean number of tiles storing at once is printed beside it. The target pitch is an odd multiple of 256 bytes, so consecutive rows alternate between the managers. No internal channel is observed.

The raster scenes measure from the first to the last dispatch handshake. Open tiles are not visible at the ports, so the tests print instead the mean number of tiles that have quads at the shader array, counted by tag from the dispatch to the last returned beat. The credits come from the performance counters: PERF_PARKED over the pass, as a share of the quads, and PERF_CREDIT_STALLS as a share of the measured clocks. Beside them the tests count the clocks in which no lane offers a quad and the clocks in which a manager has 16 writes outstanding. A scene below its target names the first of these that holds: credit stalls in 20% of the clocks or more (parking credits), 16 writes outstanding in 30% or more (write places, which the tile stores fill), no quad offered in 30% or more (nothing to dispatch, whose cause the counters do not resolve).

The strip tests reuse the strip latency measure of top_strip_latency and, for the held end-of-strip beat, read the lists after PASS_DONE, because the last strip's flush then comes late. The read log of the header check is cleared at each step, so a step compares only its own reads with its own write responses. The store cap is counted after each step from the memory models' logs of both managers. For each strip they print the last list write to be acknowledged (its ID, address and area), which names the write that a late strip waited for. top_strip_far_ahead and its depth variant report a miss for every strip above 320 clocks, and print for each strip the clocks from its end-of-strip handshake to its first list write and to the first store burst into its rows. With ``+strip_trace``, top_strip_latency also prints each strip's list writer steps, the places that each write ID held on each manager at the end-of-strip beat, and every write of both managers from that beat to the strip's last response.

Cover points
------------

The test plan's cover points are cover properties and covergroups in ``dv/tb/bkn_tb_cover.sv``, which is compiled into every build of ``tb_top`` and bound to ``bkn_top``, ``bkn_quad_order_lane`` and ``bkn_zs_lane``. They read the nets of those modules and change nothing in them. Verilator counts them only in a coverage build (``--coverage-user``), and ``make coverage`` reads the counts from the coverage data file, because ``get_coverage()`` returns 0 in Verilator 5.052. A point is reached when any test reaches it in any instance. A point that no test reaches fails the check ``cover_<module>.<label>`` or ``cover_<group>.<coverpoint>.<bin>``, unless ``dv/known_failures.txt`` lists that name with its reason.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Condition
   * - ``pass_modes_cg``
     - Sampled once per pass when binning starts: each tile size, sample count, target count (1 to 4), depth format (none, D24S8, D32F_S8X24), depth layout, tile order (raster, strip, Morton), frame and strip binning, hierarchical Z on and off
   * - ``target_modes_cg``
     - Sampled for every target in use: each colour format and each layout
   * - ``c_parked``, ``c_independent``
     - A quad issued to the order unit as parked, and as independent (``issue.parked``, ``issue.independent``)
   * - ``c_wake_by_retire``, ``c_wake_by_race``
     - A parked quad woken by the retire of its predecessor, and by a registration that meets that retire
   * - ``c_early_give_back``
     - Parking credits given back before the quad returns (``credit_return``)
   * - ``c_demoted``
     - A quad of an early-tested state sent late because a late quad is pending at its position
   * - ``c_hiz_reject``
     - A block rejected by hierarchical Z
   * - ``c_segment_frame``, ``c_segment_strip``
     - An incremental-render segment ended in frame binning and in strip binning
   * - ``c_strip_end``
     - A strip completed (``strip_done``)
   * - ``c_store_under_flush``
     - A tile store request accepted while the list writer flushes an ended strip
   * - ``c_abort_idle``, ``c_abort_binning``, ``c_abort_rendering``, ``c_abort_storing``
     - CTRL.ABORT written while no pass is in the block, while a pass bins, while a pass renders, and while a tile store request waits
   * - ``c_abort_cancel``, ``c_abort_clear``, ``c_abort_done``
     - The cancel and clear phases of the abort sequence, and ABORT_DONE
   * - ``c_m0_write_slverr`` to ``c_m1_read_decerr``, ``c_bus_error_event``
     - SLVERR and DECERR on the B and R channels of each manager, and the bus error event

The tests also count some conditions themselves and fail when they are not reached. The table below gives those and the conditions that the tests are written to reach without counting them.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Cover point
     - Where
   * - Responses reordered across IDs on each manager
     - tb_axi_mem (counted, must be non-zero)
   * - Backpressure on the AXI request channels
     - tb_axi_mem (counted)
   * - Beats of every interval, 1 to 4
     - tb_shader (counted)
   * - A beat ending on the last open clock of a frame
     - tb_shader (dense interval-1 run), not counted
   * - Quads returned out of order on one lane
     - tb_shader (counted), top-level passes (not counted)
   * - 64 quads at one position returned in reverse order
     - tb_shader, top_order_reverse (counted, must be 64)
   * - Parking credits exhausted, dispatch stalled
     - top_order_credits (checked at the first stall)
   * - A parked quad woken ahead of a run of unparked beats
     - top_order_wake_run, top_order_wake_interval (a woken quad must be measured)
   * - Every cull reason
     - top_bin_random and top_bin_edges, not counted
   * - A triangle with no tile hit
     - top_bin_limits
   * - Large list at the threshold and one over
     - top_bin_large
   * - Every blend factor and equation
     - top_pass_blend, by construction of its states
   * - Every stencil operation and compare function
     - top_pass_random, random choice, not counted
   * - Every fragment of a tile discarded
     - top_pass_discard, top_order_discard
   * - Reset during binning and during rendering
     - top_reset_traffic
   * - Reset during strip binning, an incremental render, an abort and two passes
     - top_reset_modes
   * - Reset of one to four clocks with requests held inside the block, and a power-up reset of one edge
     - top_reset_one_edge, top_reset_two_clocks, top_reset_three_clocks, top_reset_four_clocks, top_reset_power_up
   * - A return beat in its quad's dispatch clock, after reset and after an abort
     - top_return_dispatch_clock, top_return_dispatch_clock_b, and the unit test quad_order_issue_clock
   * - An empty strip, and TLAST before the last strip
     - top_strip_bin
   * - A strip pass posted right after the power-up reset, on a block idle for 6,000 clocks, right after ABORT_DONE, and behind two frame passes that hold both pass copies
     - top_strip_start_idle, top_strip_start_queued and its three variants (the stream rule checked on every pass)
   * - An error response on each stream kind and on each manager
     - top_abort
   * - SLVERR and DECERR on each manager, chosen by address range
     - top_abort_bus
   * - A return beat inside another beat's interval, and one in the reserved clocks of a frame
     - top_abort_bus
   * - Each interrupt source with its enable clear and set
     - top_regs_counters
   * - Hierarchical Z with ALWAYS quads in flight over a block, and with stencil writes
     - top_hiz, top_hiz_bounds (count must be 0)
   * - Hierarchical Z rejections with each of LESS, LEQUAL, GREATER and GEQUAL, both depth formats, 1x and 4x, after a clear and after a load
     - top_hiz_bounds (count must equal the covered pairs)
   * - A late quad at 4x
     - top_late_msaa
   * - A strip that alone needs more than the pool
     - top_incremental_strip

Code coverage
-------------

``make coverage`` runs every test in a coverage build and then checks the line and branch coverage of ``rtl/`` over all of them. A coverage build is verilated with ``--coverage-line --coverage-user`` and ``dv/coverage_scope.vlt``, which turns code coverage off in ``dv/`` so that only the RTL and the cover points are counted. Each test writes its own data file to ``build/coverage/``. The figures come from the tests of ``make test`` themselves and not from a second run, because the counters cost a unit test little more than the spread of the load, while a second run would repeat every test (see Run time). ``scripts/coverage.py`` merges them with ``verilator_coverage``, writes ``build/coverage/merged.info`` for ``genhtml``, and adds up every source point over its instances and testbenches, so a unit reached only by its own testbench and one reached only at the top level count alike.

A line is a Verilator line point, which is one block of statements. A branch is one arm of a decision: an ``if`` or ``else`` arm, a ``case`` item or one side of a conditional operator. The threshold is 90% of the lines and 90% of the branches of each unit, where a unit is the group of files named after it (``bkn_list_writer_*.sv`` belong to ``list_writer``, ``rtl/common/`` is ``common``). A unit below the threshold fails the check ``coverage_<unit>``, and a cover point not reached fails ``cover_<point>``. The known-failure list does not apply to these checks, which only an exclusion with its reason in ``dv/coverage_exclusions.txt`` can narrow. ``coverage-report`` prints each unit's figures, the total over ``rtl/`` and every cover point not reached.

``dv/coverage_exclusions.txt`` lists the code that is left out of the figures, one file or line range per line, each with its reason. A line without a reason fails the check ``coverage``, and so does a run with no coverage data.

You can run the check on a few tests, for example ``make coverage COVERAGE_TESTS="blend_mixed blend_landing"``. It then reports only the units that those tests reach. ``scripts/coverage.py --missed <unit>`` lists the points of a unit that no test reached, and ``make coverage-report`` checks the data of the last run again.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Corner case
     - Test
   * - A triangle with vertices at the coordinate limits, covering every tile
     - top_bin_limits (lists), top_limits_images (images at every tile size and sample count)
   * - Slivers and fans sharing edges on tile boundaries, with no sample hit twice or missed
     - top_bin_edges (lists), top_pass_directed (image of an additive mesh), top_msaa_edges (images at 2x and 4x)
   * - Pool exhaustion in the middle of a triangle's tile hits
     - top_incremental, top_incremental_split, top_incremental_hits, top_incremental_strip (strip binning)
   * - 64 quads at one position, returned in reverse order
     - top_order_reverse
   * - A pass changing modes while the previous one stores
     - top_pass_modes, top_pass_overlap, top_pass_change, top_hiz_pass_change
   * - A tile whose every fragment is discarded
     - top_pass_discard (one target), top_order_discard (two and four targets, stencil, shader depth), top_discard_d32f (2x, D32F_S8X24)

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Case
     - Test
   * - DR-01
     - top_pass_change. The shader model checks each quad's interval against the modes of the quad's own pass copy, and the test checks that the first pass takes copy 0 and the second copy 1. The test fails when no quad of the first pass is in flight at the second pass's first dispatch, because the case is then not reached, and when the second pass dispatches only after the first has completed.
   * - DR-02
     - top_discard_d32f. Every quad of the discarding state is late and must carry the interval of the specification's formula.
   * - DR-03
     - top_order_two_target_stencil
   * - DR-04
     - top_strip_bin (large list and record blocks per strip, lists checked per strip)
   * - DR-05
     - top_order_wake_run. The shader model keeps the reserved clocks (tb_shader).
   * - DR-06
     - top_incremental (record blocks run out among small triangles), top_incremental_split and top_incremental_hits (chunks run out inside one triangle's hits), top_incremental_strip (in strip binning)
   * - DR-07
     - top_incremental (a large primitive over the whole area in the first segment), top_incremental_split step 1, top_incremental_hits, top_incremental_strip (a large primitive in every strip)
   * - DR-08
     - top_incremental. The memory model reports a read that overlaps a write in flight.
   * - DR-09
     - top_abort, round 3 (one pass rendering, the next binning), top_abort_bus (errors on each manager)
   * - DR-10
     - top_raster_rate_16x16 and top_raster_rate_32x32 (16-pixel triangles in their first step)
   * - DR-11
     - top_raster_rate
   * - DR-12
     - top_raster_rate_16x16 (16- and 64-pixel triangles on 16x16 tiles, where the list chains of many tiles must be followed at once)
   * - DR-13
     - top_bin_rate (write bursts per triangle)
   * - DR-14
     - top_retire_latency and top_order_late_retire (early and late quads, last return to the colour write), top_retire_store (retire and store start together)
   * - DR-15
     - top_strip_latency (stores and loads running)
   * - R2-1
     - top_order_beat_parked
   * - R2-2
     - top_hiz, steps 2 and 3 (a block at 0.2, an ALWAYS quad at 0.9 with depth write, early or late, then a LESS quad at 0.5 over the same block), and top_hiz_bounds, steps 16 to 19 (the same with early ALWAYS quads behind the clear value, where no block may be rejected at all).
   * - R2-3
     - top_pass_overlap
   * - R2-4
     - top_order_wake_interval. The shader model keeps the last 4 clocks of each frame free.
   * - R2-5
     - top_strip_latency
   * - R2-6
     - top_store_together, and top_retire_store_busy (blending on every quad, all four lanes busy, tiles of one bank rendering, two tiles finishing on one clock).

Hierarchical Z testbench
------------------------

The unit testbench of ``bkn_hiz`` (``dv/unit/hiz``) plays the rasterizer and the depth unit around it. It deals a window's quads one clock after the answer, as the rasterizer does, and frees each tile's slot at its end. It keeps the stored depth of every sample of the tile, the quad ranges as the specification defines them and the quads in flight per block, and prepares each tile's slot by a clear or a load. Dealt quads pass the early test or go late with random delays, and their depth writes cover all or some samples of a quad. Each tile runs busy traffic, then quads written in two or three parts with disjoint samples on consecutive clocks of their lane (as quads of one position that retire back to back), some with a write to the same block of another slot between the parts, and then windows one at a time on settled ranges. Windows start on a block column, and at 1x on a block row, as the rasterizer walks them. Every answer is checked as follows:

- A rejected block has no quad of a depth-writing state in flight, counting the quads that older windows still waiting for their answer deal there, and every sample of the block fails the depth test against its stored depth. The sample depths come from the reference model's depth interpolation.
- Where nothing has touched the block from 12 clocks before the window to its answer, every block of the window is rejected exactly when the plane at the corners of its sample box fails against the block's range.
- PERF_HIZ_REJECTS steps by the rejected blocks that hold covered samples.

==============  ==========================================================================  =======
Test            Settings                                                                     Status
==============  ==========================================================================  =======
hiz_d24_1x      D24S8, 1x, 32x32 tiles, 24 tiles                                             passes
hiz_d32f_2x     D32F_S8X24, 2x, 32x16 tiles, 24 tiles                                        passes
hiz_d24_4x      D24S8, 4x, 16x16 tiles, 24 tiles                                             passes
hiz_off         D32F_S8X24 with ``hiz_off`` set, where no block may be rejected              passes
hiz_reset       D24S8, 1x, a reset in mid-traffic every fourth tile                          passes
==============  ==========================================================================  =======

Readings of the specification
-----------------------------

The testbench takes these readings where the specification leaves room:

- The return frame starts in the first cycle whose inputs the block samples out of reset, that is the cycle after the first rising edge with ``i_rst_n`` high.
- The interval of a late quad is the largest of each target's words and the depth-stencil words, and depth-stencil words count only when the pass has a depth attachment.
- Register bits outside the fields of the register table are not checked.
- A quad's position for parking is its quad coordinates within its own pass, so quads of two passes in flight at the same coordinates do not wait for each other. The ordering monitor takes the pass copy from the primitive side channel.
- The ready parked beats of a lane are queued in the order in which their quads were woken.
- A quad retires when its ``retire`` notice is seen. The budget of 10 cycles from return to the tile buffer is checked at that notice, which comes before blend writes the tile buffer.
- Binning writes are over when no write of IDs 8 and 9 has been issued for 500 clocks and none is in flight. The lists are read then, before PASS_DONE, so the binning tests do not depend on the back end.
- A strip's writes are the lines of its header area and of every chunk and record block that its lists reach in memory after binning. Its latency runs from the clock in which its end-of-strip beat is accepted to the last write response on any of those lines.
- Passes of one group may complete in either order unless their buffers overlap, so LAST_PASS_ID must name one of them, and the last one only in top_pass_overlap.
- The testbench learns which pass copy a pass uses from the planes of its first primitive (``o_prim.copy``) and does not check the copy rule of the specification.
- A tile store burst counts as presented in the clock in which its AW is valid after a clock without AW valid or with an AW handshake. Every store (ID 10) counts, whether to a target, depth or scratch.
- PERF_TRIANGLES counts every accepted beat without ``marker``, including the beats of a cancelled pass. PERF_TILES must equal the tiles of a completed pass plus its unresolved scratch stores, each counted by the AW handshake at the first byte of a tile's scratch area. PERF_BUSY_CLOCKS must cover at least the span from the first AW handshake of a pass to its last response, and at most the clocks of the event.
- Hierarchical Z must reject at least one block in the simplest case, a full-area occluder at 0.2 drawn first and LESS triangles behind it, where the specification requires rejection. The count is not predicted exactly.
- Where no quad has been sent into a block since its clear, a triangle of constant depth that fails against the clear value must be rejected in every block in which it covers a sample. PERF_HIZ_REJECTS counts a rejected block once per triangle and tile, and only where the triangle covers a sample, so the count of such a pass is exact. Predictions use triangles of constant depth only, so that the triangle's depth over a block does not depend on the block's sample box.
- A quad reaches the tile buffer in the clock of its last colour write on the lane's colour write port (``dut.color_wr_en``, the ``color_wr_en`` net of the microarchitecture document). A colour write belongs to the latest retire beat of its lane (``dut.retire_beat``) that entered 5 or more clocks before it, which holds wherever every beat of a step has the same interval. The quad is written with its last beat's last word. A quad is pending at its position from its dispatch handshake until it and every earlier quad there are written, and it is still pending in the clock of that write. An independent quad is one that finds 1 to 16 quads pending and whose mask meets none of the masks dispatched at the position since it was last free.
- ERROR_INFO names the manager and response of the first SLVERR or DECERR handshake seen at the ports, and the stream code of its ID.
- In strip binning a strip whose lists and records need U pool units ends at least ceil(U / P) - 1 segments, where P is the pool's units, because a segment of the strip holds fewer than P of them. U counts the chunks of the strip's tile lists and large list (four per unit) and the record blocks of its distinct primitives.
- A STATUS read returns the register as it is in the clock of its setup phase. For top_aborting_status the clock of ABORT_DONE is taken as the rise of ``o_irq`` with only ABORT_DONE enabled. Because ``o_irq`` may follow IRQ_STATUS by a clock, a STATUS read whose setup phase is that clock or the one before it may show ABORTING either way. The specification names no exception for an ABORT written while idle, so the same rule applies there.
- The store cap of strip binning is checked on the store places of each manager, counted in every clock at the ports. A store burst (ID 10) holds its place from its AW handshake through the clock after its B handshake. A list write of a pass is an ID 8 or 9 write into that pass's pool or header area, which tells apart the writes of passes in flight together. For each strip pass on its own, no more than 12 places may be held on either manager in any clock from the AW handshake of the pass's first list write to that of its last, both included. Places that stores of an earlier pass hold when the first list write goes out count as well. An ID 8 or 9 write outside the areas of every pass that the test watches fails the test, because its pass and span cannot be decided. top_strip_store_places uses this count, and so do top_strip_sizes_16x16, top_strip_sizes_32x16, top_strip_sizes_32x32, top_strip_partial, top_strip_store_flush, top_strip_retire_end and top_strip_largest, with one pass watched in each step.
- STRIP_DONE is raised at least once in a strip-binning pass. Segment and strip interrupts that arrive before PASS_DONE are counted and cleared.

CI
--

``.ci/run`` installs what is missing and runs the checks of a landing on a clean clone with an empty HOME. Lint (``make lint``) and then elaboration (``make elab``) run at nice 10 beside ``make test``. After the tests it runs the mutant rows of every unit listed in ``dv/mutants/units.txt`` whose own tests all passed. The run ends with one line ``N passed, N failed``. Lint and elaboration count as one check each, every test and model check of ``make test`` as one, and every mutant row as one, which passes when it is killed or proved equivalent. A waived row is not counted. A listed unit whose own tests did not all pass has its mutant rows not run and counts as one failed check. A missing result file, test list or mutant summary counts as a failure.

A test that fails only because it misses targets can be a known failure. ``dv/known_failures.txt`` gives one test per line, in three fields separated by blanks: the test, the sources of its known misses joined by commas, and the reason, which runs to the end of the line. For example::

   top_raster_mixed_4x  raster_rate  2.44 pixels per clock at 4x against 6.8, ...

A listed test counts as a known failure only when its result is ``MISS``, its log shows a clean miss and every source of its ``TARGET MISSED`` lines is on its line. A listed test that fails in any other way (an error, an assertion, a crash, the wall-clock limit, a missing log or a miss of a source not listed) counts as failed. A listed test that passes is reported with a note, so that its line can be removed. ``scripts/verdict.sh`` applies this rule for both ``make test`` (through ``scripts/summarize.sh``) and ``.ci/run``, and ``scripts/vtest.sh`` calls it to classify each run. Known failures are reported and do not fail the run.

Coverage (``make coverage``) and the proofs (``make formal``) are not part of ``.ci/run``. One run of ``.ci/run`` that also ran every test in a coverage build, the proofs at nice 10 and every mutant row beside the tests was stopped after 92 minutes on eight cores with 115 of its tests done. Its first 101 tests had used 27,539 s of CPU against about 14,000 s estimated for the whole suite, and 13 of its 14 proofs had failed on their wall-clock limits, because at nice 10 beside eight top-level simulations each proof got about a tenth of a core. Run that way, CI would exceed its 120-minute limit on eight cores, so ``.ci/run`` keeps the form above until the tests are cheaper. The coverage builds, the cover points and the coverage check are in place for ``make coverage``, and the figures of a full coverage run have not been taken.

``make test`` runs two makes side by side, each with ``JOBS`` job slots. The first builds the simulator of ``tb_top`` with ``JOBS`` compile jobs and runs its tests, the tests listed in ``SLOW_TESTS`` (``dv/tb/top.mk``) first and slowest first. The second runs every other test (unit tests and the self-tests of the testbench components) and the model checks at nice 10, so that they take only the cores that ``tb_top`` leaves idle. Its builds compile with two jobs each, because several run at once, and leave the first build place to the build of ``tb_top``. A test waits in make for the first test of its simulator to build it, so no test holds a job slot while a build runs elsewhere.

Build options
^^^^^^^^^^^^^

``scripts/vtest.sh`` compiles the model at -O1 and the code that runs only once (constructors, static initialisation, the ``__Slow`` files) at -O0. The levels are given as ``OPT_FAST``, ``OPT_GLOBAL`` and ``OPT_SLOW`` to the generated makefile, because ``verilated.mk`` places ``-CFLAGS`` after them. Its objects are dropped whenever the options change, because make compares only file times. The test program of ``tb_top`` (its initial block, with every task of the module inlined) becomes one coroutine of about 150,000 lines of C++. gcc takes over ten minutes on it at -O1 and about one minute at -O0, so the one generated file that holds it is compiled at the level given by ``tb_top_PROGRAM_OPT`` (-O0). Each build and each test prints its CPU time, and the test's wall time and limit are written to ``build/results/<test>.time``.

A coverage build (``VTEST_COVERAGE=1``) has its own build folder, so it never replaces the plain build of the same sources. Its counters slow the model severalfold, so its wall-clock limits are doubled.

Each test prints its wall-clock time and limit, and the summary lists the ten slowest and every test that used more than a third of its limit. Its ``cpu:`` line gives the CPU time of the tests and that of the simulator builds made in the run, each with its count, and ``.ci/run`` repeats it. The wall-clock limit is only a safety net, because the cycle watchdog of each testbench finds a hang. It is 1800 s by default and 2700 s or 3600 s for the longest incremental-render tests, at least three times each test's time in the run below. A test that runs past about eight minutes is split by step with ``+first_step`` and ``+last_step``: top_incremental runs as three tests, each 4x step alone with its own seed, and top_incremental_hits as three tests (step 0, step 1, steps 2 and 3) with one seed, where each part draws and drops the scenes of the steps before its first, so that every step keeps the scene of a full run. Steps that take several minutes on their own (top_incremental_4x and top_incremental_4x_records) set the shortest time a run can take after the top-level build.

Run time
^^^^^^^^

The table below gives the ten slowest tests of the last complete ``.ci/run``, in a clean clone with an empty HOME on eight cores, on the revision before the last change to top_strip_retire_clock. The run took 1,963 s (32.7 minutes), of which ``make test`` took 1,642 s and the mutants the rest. The top-level build took 264 s with eight compile jobs (verilation 132 s of it). Lint took 99 s beside the tests, and elaboration, at a lower priority beside them, ended 1,372 s into the run. The 299 tests used 7,664 s of CPU and the 40 simulator builds 2,982 s, so ``make test`` alone would take about 89 minutes on two cores, and elaboration and the mutants add to that. The run counted 309 checks passed, 1 failed (top_strip_retire_clock, whose aim at the last retire oscillated, since mended) and 25 known failures, with all 32 mutant rows killed (3 proved by eqy) and none waived.

================================  =======  =======
Test                              Seconds  Limit
================================  =======  =======
top_incremental_4x                538      3600
top_incremental_4x_records        534      3600
top_incremental_hits_4x           298      2700
top_layout_incremental_formats    291      2700
top_strip_far_ahead_depth         284      1800
top_incremental                   268      2700
top_incremental_strip             266      2700
top_incremental_split             224      1800
top_slots_incremental             218      2700
top_strip_rate_mesh_stores        205      1800
================================  =======  =======

The pieces below, for a ``.ci/run`` with coverage builds, proofs and every mutant row (see CI), were measured one by one on the shared eight-core machine at a load of 16 to 27, so a wall time is an upper bound and the CPU time (user and system) is the figure to use.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Measurement
     - How
     - Result
   * - Top-level build, options before this change
     - ``make build-top_regs`` with three compile jobs
     - 1,548 s of CPU, 1,809 s wall
   * - The ``__Slow`` files at -O0
     - four of the 80 ``__Slow`` files of ``tb_top``, compiled alone at -O1 and at -O0
     - 44.7 s and 30.1 s of CPU. These files hold 91 of the 231 MB of C++ of ``tb_top``
   * - Unit build at -O0 for the ``__Slow`` files
     - ``tb_blend`` before and after the change
     - 153 s and 129 s of CPU
   * - Unit coverage build
     - ``tb_blend`` and ``tb_quad_order`` with ``VTEST_COVERAGE=1`` and code coverage in ``rtl/`` only, and ``tb_blend`` with the testbench counted as well
     - 140 s and 163 s of CPU, against 129 s and 130 s plain, and 219 s
   * - Unit simulation in a coverage build
     - the plain and the coverage simulator run in turn, ``quad_order_random`` twice and ``blend_mixed`` three times
     - 25 to 36 s and 23 to 41 s of CPU for ``quad_order_random``, so the counters cost less than the spread of the load. ``blend_mixed`` runs for 0.5 s, and its 1.5 to 2.1 s in the coverage build are mostly the fixed cost of the counters and their file
   * - Top-level test CPU time
     - ``top_strip_sizes_32x16`` on the simulator built with the options before this change
     - 191 s of CPU and 213 s wall, against 277 s wall in the run above
   * - Top-level profile
     - ``perf record`` over ``top_pass_directed`` (31.7 s of CPU)
     - 81% evaluation of the model and the testbench's clocked blocks, 11% associative-array lookups (8% the shader model's scan of its quads in flight, in every clock and lane), 2.5% assertion sampling, under 1% coroutines and the C model
   * - Mutant row
     - ``dv/mutants/run.sh M02``
     - killed in 162 s, almost all of it the build of ``tb_blend``

The test program is 59 s of CPU at -O0 in a top-level build of about 1,500 s of CPU, so splitting it into several simulators would repeat the rest of the build, which is the model, once per simulator. It is not split. The profile leaves little to gain in the testbench: the largest item is the shader model's scan of its quads in flight, which a queue ordered by return time would remove, at most 8% of a top-level test.

CPU time against the previous revision
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

This section compares the revision that brought the per-unit reset flops and the background clear of the list writer's tail table (now) with the revision before it (before), whose CI runs used 11,468 s and 9,898 s of CPU for tests and builds. The tests in the first table below were run at both revisions, each from its own build of ``tb_top`` with the options of ``scripts/vtest.sh`` and two compile jobs, one or two tests at a time on the shared eight-core machine. CPU is user and system time. The clocks are the simulated time of Verilator's closing report divided by the clock period.

================================  ==========  ========  =============  ==========
Test                              CPU before  CPU now   Clocks before  Clocks now
================================  ==========  ========  =============  ==========
top_regs                          0.2 s       0.2 s     487            487
top_pass_directed                 9.0 s       7.9 s     21,708         19,038
top_order_reverse                 4.8 s       4.0 s     13,556         10,729
top_reset_traffic                 13.4 s      11.4 s    34,994         28,086
top_abort                         34.7 s      25.1 s    92,384         62,996
top_msaa_4x                       21.7 s      20.8 s    54,898         50,815
top_strip_sizes_32x16             66.3 s      67.9 s    173,720        170,047
top_incremental_split             195.0 s     195.9 s   487,870        485,676
top_incremental_4x                447.5 s     459.4 s   1,173,703      1,171,618
================================  ==========  ========  =============  ==========

The nine tests take 792.6 s of CPU before and 792.5 s now. The later revision runs fewer clocks in every test that resets the block or aborts a pass, because the list writer now clears its tail table in the background, whereas the revision before held the first pass after each reset or abort for the 4,096 clocks of the clear. The CPU time per clock is 0 to 6% higher now, which is within the spread of repeated runs given below. A ``perf record`` profile of top_pass_directed is spread over the same kinds of functions at both revisions (clocked evaluation of the model, the shader model's map lookups, assertion sampling), none above 6%. The 44 unit tests of the list writer and the order unit take 139.5 s of CPU before and 137.8 s now. The top-level build takes 599 s of CPU now against 512 s before.

The tests that the later revision adds take 245 s of CPU in all.

================================  =======
Test                              CPU
================================  =======
top_reset_one_edge                46.9 s
top_reset_two_clocks              52.2 s
top_reset_three_clocks            47.7 s
top_reset_four_clocks             52.9 s
top_reset_power_up                4.8 s
top_reset_power_up_other_state    4.8 s
top_reset_power_up_two_edges      5.7 s
top_strip_latency_restart         12.7 s
top_return_dispatch_clock         6.3 s
top_return_dispatch_clock_b       5.8 s
list_writer_clear                 0.5 s
list_writer_clear_strip           0.1 s
quad_order_issue_clock            4.2 s
================================  =======

The CPU time of a test on this machine depends on the other work that runs beside it. top_strip_sizes_32x16 took 66.3 s and 67.9 s of CPU with little else running, and 79.3 s and 88.9 s (revision before) and 78.4 s and 90.4 s (now) when both revisions ran it at once while two other simulations and two compile jobs shared the machine. CPU sums of two CI runs can therefore be compared only when the machine carried the same load, and you should measure a change between revisions by running both at once.

In the conditions of the run before, the tests of the later revision would take about 6,900 s of CPU (6,660 s plus 245 s for the new tests) and the builds about 3,330 s (3,238 s plus 87 s for the larger top-level build). That is 10,230 s of the 11,468 s of its CI run. The remaining 1,240 s (12%) were not seen on a lightly loaded machine. They fit the sharing that the wall times of that CI run show, but its load was not recorded. The measurements show no rise from slower simulation or from longer tests, so no testbench or build option was changed for it.

Estimate
^^^^^^^^

The estimate adds up the CPU time of each stream of ``.ci/run`` and divides it by the cores, because the run is bound by throughput and not by its longest chain. That chain is the top-level build and the longest test, about 25 minutes on eight cores. The test times of the run above are wall times under load, which top_strip_sizes_32x16 puts at 1.45 times its CPU time. The builds are taken as the top-level build measured above and 38 unit builds of 150 s of CPU each in their coverage form, near the two unit builds measured.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Stream
     - CPU (s)
     - Source
   * - Tests, plain builds
     - 8,900
     - 12,926 s of wall time divided by 1.45, estimated
   * - Coverage counters in the tests
     - 900
     - 10% of the tests, estimated from ``quad_order_random``
   * - Simulator builds, coverage builds
     - 7,300
     - 1,548 s less 13% for the ``__Slow`` files plus 20% for the counters, and 38 x 150 s, estimated
   * - Mutant rows
     - 4,200
     - 27 unit builds of 130 s and three eqy proofs of 725 s in all, estimated from the measured builds and the mutant run times below
   * - Proofs
     - 3,800
     - the times of the formal document, measured two at a time under load, at most 9,000 at 900 s per task
   * - Lint and elaboration
     - 2,600
     - wall times of the run above, an upper bound
   * - Total
     - 27,700
     -

On eight cores this gives 58 minutes, and on two cores 231 minutes. The run is within about an hour on eight cores, but not within 30 minutes, and on two cores it is far beyond the 120-minute limit. Leaving out the coverage counters would save about 2,000 s of CPU, so coverage is taken from the tests themselves, whereas a separate coverage run would repeat every test. The two-core limit needs about half of the CPU time, which only cheaper tests and builds can give, since every test, proof and mutant row must still run.

Mutants
-------

``dv/mutants/draw.py --count N`` draws N lines of the units that have a unit testbench, with ``shuf`` on a fixed random source, half of them control lines. It gives each line one fault from a fixed list (flip ``==`` and ``!=``, make a comparison strict or loose, swap ``&&`` and ``||``, invert an ``if``, add one to a sized constant, swap ``_nxt`` and ``_r`` on the right-hand side, drop a reset, swap ``+`` and ``-``, swap ``&`` and ``|``) and appends the rows to ``dv/mutants/mutants.tsv``, with the unit's first test as the catching test. Later draws only add rows. Each row is a deliberate test bug that is applied only to a copy of the tree.

``dv/mutants/run.sh [UNIT|ID...]`` applies each row of the table, or of the given units, or the given rows, to a copy of the tree, runs its test and reports it killed, survived, not built, timed out or stale, with the time it took. A build error and a run stopped by the wall-clock limit are not kills. A failing test is, and so is a test stopped by its cycle watchdog or an assertion, or one that misses a target. A row whose test column starts with ``waived:`` is not run, and at most two may be. A row follows its line when the code above it moves and the line still reads as in the table. CI runs the rows of every unit listed in ``dv/mutants/units.txt`` whose own tests passed in the same run, after the tests. Run with no argument, ``run.sh`` runs every row, two at a time by default in CI's former form (``MUTANT_JOBS``).

The table holds 32 rows: 30 drawn rows and two that bring back faults whose lines were rewritten. Of these, 29 are killed by a test and three are proved equivalent with eqy. No row is waived.

Equivalence proofs
^^^^^^^^^^^^^^^^^^

A row whose test column reads ``eqy:<ID>`` is proved rather than simulated. ``run.sh`` copies the unmutated RTL to ``gold/`` in the mutant's copy of the tree, applies the fault and runs ``dv/formal/eqy/<ID>.eqy`` there with eqy. Both designs are read by ``read_slang``, with the RAM wrapper as a black box (``dv/formal/eqy/ram_box.sv``) or with every module around the mutated one as a black box. All matched signals of a module are collected into one partition, which smtbmc with Bitwuzla proves by induction at depth 1, because every register has the same name in both designs. The row counts as killed only when eqy ends with PASS. A missing eqy, an eqy error, a run past ``EQY_TIMEOUT`` (900 s) or a process above 6 GB counts as not run. Proofs run one at a time.

.. list-table::
   :header-rows: 1

   * - Row
     - Module proved
     - Why the fault cannot be seen at the ports
   * - M09
     - ``bkn_list_writer``
     - The weakened size check is false at the shipped sizes either way, so the same design is built.
   * - M13
     - ``bkn_list_writer_image``
     - The extra loop pass reads a third write lane, which does not exist, so it sets no slot.
   * - M15
     - ``bkn_list_writer_records``
     - The third generate pass adds a record RAM whose read data drives nothing, and its other writes fall outside the arrays.

Note that M09 is proved only at the default sizes of the list writer. At other sizes the fault changes which sizes are refused at elaboration. It accepts ``LINES=70`` with 64 ways and 8 retire entries, and it refuses every size with more retire entries than ways, which the unmutated check accepts when ``LINES`` is large enough. No simulation of a built design can see that.

Rows that left the table
^^^^^^^^^^^^^^^^^^^^^^^^

A row leaves the table only when its mutant does not build or its line is gone. A fault whose line was rewritten comes back as a new row on the line that now does the same job, with the same operator change.

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Reason
     - New row
   * - M07
     - ``rtl/bkn_list_reader_merge.sv``
     - The open-context flag (``started_r``) became one flag per open tile, cleared by ``o_context_done``.
     - M36
   * - M14
     - ``rtl/bkn_list_writer_launch.sv``
     - Beats are now formatted by a case on the job kind, and a header job is marked at issue (``hdr_job``).
     - M37
   * - M21
     - ``rtl/bkn_resolve_store.sv``
     - The mutant did not build.
     - none
   * - M22
     - ``rtl/bkn_resolve_store_engine.sv``
     - The per-lane read flag became one bit per word (``word_done_r``), with no step term left.
     - none

M36 swaps ``&&`` for ``||`` in ``o_context_done = step && both_end``, the term that closes a tile's context. M37 inverts the header comparison of ``hdr_job``, which drives the tail-table walk, the clears and the header capture. The case that formats the beat has no condition to invert. M22 is not brought back, because the resolve-store engine now records each lane's reads per word. A grant sets a bit and the issued beat clears all of them, through the branches of one ``if`` statement, so no line holds the step-done term whose ``&&`` the fault swapped. The table has never held a row M32.

M01 and M06
^^^^^^^^^^^

M01 narrows the cast of the upper pixel in the bounding-box span of bin setup, which takes 32,768 from the span of a box whose right or bottom pixel is 16,384 or more. A box from -16,384.0 to +16,384.0 pixels then has a span of 0, hits no sample column and is culled, although its triangle covers the whole render area. ``bin_setup_wide_boxes`` bins such boxes, wide, tall and both, and boxes that reach the coordinate limits, at every tile size and sample count. It passes on the design and fails with M01 applied, at the first of these triangles.

M06 runs the queue-link loop of a list chain once past its last context. The extra pass changes which entries the reader delivers, and ``list_reader_large`` fails with it applied, on a pair whose triangle differs from the expected one. ``list_reader_reset``, ``list_reader_rate``, ``list_reader_strip_open`` and ``list_reader_abort_open`` fail with it too.

Each of the two rows was run alone with ``dv/mutants/run.sh M01 M06``, in 17 s and 35 s. They were not part of the full run below.

Run times
^^^^^^^^^

The times below come from one run of ``dv/mutants/run.sh`` over every row with three rows at a time (``JOBS=3``), on the shared eight-core machine at a load of 18 to 30. The run took about 54 minutes and ended with 30 rows killed (three of them proved), none surviving, none not run and two waived. A test row's time is almost all the build of its unit testbench, because every mutant made its test fail within 12 s of simulation, apart from M05 at 110 s. The test of each row is a test of its own unit, whose build is the smallest that contains the line. An eqy row's time includes the wait for the proof before it, and the figure in parentheses is the proof alone. CI did not run M09 to M15, M35, M36 and M37 before. Together they take 2,417 s of row time, about 13 minutes of the run at three rows at a time.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Test or proof
     - Seconds
   * - M02
     - blend
     - ``blend_mixed``
     - 265
   * - M03
     - cmdq
     - ``cmdq_random``
     - 94
   * - M04
     - cmdq
     - ``cmdq_random``
     - 100
   * - M05
     - cmdq
     - ``cmdq_random``
     - 220
   * - M08
     - list_reader
     - ``list_reader_random``
     - 230
   * - M09
     - list_writer
     - ``eqy:M09``
     - 222 (eqy 219)
   * - M10
     - list_writer
     - ``list_writer_frame``
     - 274
   * - M11
     - list_writer
     - ``list_writer_frame``
     - 277
   * - M12
     - list_writer
     - ``list_writer_rate``
     - 236
   * - M13
     - list_writer
     - ``eqy:M13``
     - 352 (eqy 347)
   * - M15
     - list_writer
     - ``eqy:M15``
     - 493 (eqy 159)
   * - M16
     - mem_port
     - ``mem_port_random``
     - 99
   * - M17
     - raster
     - ``raster_directed``
     - 546
   * - M18
     - raster
     - ``raster_directed``
     - 704
   * - M19
     - regs
     - ``regs_random``
     - 183
   * - M20
     - regs
     - ``regs_random``
     - 186
   * - M23
     - tile_overlap
     - ``tile_overlap_directed``
     - 173
   * - M24
     - zs
     - ``zs_reset``
     - 1479
   * - M25
     - common
     - ``common_fp``
     - 251
   * - M26
     - common
     - ``common_fifo``
     - 185
   * - M27
     - common
     - ``common_fp``
     - 265
   * - M28
     - common
     - ``common_fp``
     - 259
   * - M29
     - common
     - ``common_fp``
     - 221
   * - M30
     - common
     - ``common_fp``
     - 232
   * - M31
     - common
     - ``common_fifo``
     - 168
   * - M33
     - mem_port
     - ``mem_port_random``
     - 197
   * - M34
     - common
     - ``common_fp``
     - 186
   * - M35
     - quad_order
     - ``quad_order_random``
     - 482
   * - M36
     - list_reader
     - ``list_reader_random``
     - 244
   * - M37
     - list_writer
     - ``list_writer_frame``
     - 179

