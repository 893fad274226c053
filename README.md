# Baikonur-TBR

Baikonur-TBR is a tile-based binner and ordered raster back end for a mobile and XR GPU, written in SystemVerilog. It takes post-transform triangles on an AXI4-Stream port, bins them into per-tile lists in memory, renders each tile on chip (rasterization, depth and stencil, quads to the shader array and back, in-order retire, blend) and writes the finished tiles to memory through two AXI4 managers. One clock, one synchronous reset, an APB4 register port and a level interrupt complete the interface.

```
   APB4 ----> bkn_regs <----> bkn_cmdq  (descriptor ring, state tables, pass copies)
                                  |
   triangles --> bkn_bin_setup --> bkn_tile_overlap --> bkn_list_writer --+
   (AXI4-Stream)  culls, box        4x4-tile blocks       records, lists   |
                                                                           v
   m0, m1 <===========================  bkn_mem_port  <=====================+
   (AXI4)                                ^    ^    ^
                                   lists |    |    | loads, stores
        bkn_tile_sched --> bkn_list_reader    |    +------------------------+
                                 |            |                             |
                           bkn_tri_setup      |                      bkn_tile_load
                                 |            |                             |
                            bkn_raster        |                             v
                                 |      bkn_resolve_store <------- bkn_tile_buffer
                              bkn_zs  --- early Z --------------------> ^    ^
                                 |                                      |    |
                       bkn_quad_dispatch --> shader array --> bkn_quad_order --> bkn_blend x4
                        (quads, planes)       (outside)        (returns, retire)
```

The specification is `doc/interface.rst`: ports, registers, descriptor and state record, memory formats, binning and rendering rules, and the exact arithmetic. `doc/microarch.rst` describes the units and the channels between them, and `doc/design_review.rst` the faults found in the plan and how they are handled.

## Features

Working and tested at the top level, bit for bit against the C reference model:

- Descriptor ring with the descriptor check, state tables and pass copies, APB4 registers with interrupts.
- Frame binning: culls (zero area, facing, scissor and render area, no sample in the box), tile box, conservative tile test, large-primitive list, record blocks, list chunks and tile headers in memory.
- Strip binning at every tile size with 1 to 4 tile rows per strip, empty strips, an early TLAST, a large list per strip and beats after the last strip (`top_strip_bin`).
- Rendering with exact edge functions and the top-left rule, the fused FP32 depth interpolation, early depth and stencil with every function and operation, quads to the shader array with the primitive side channel, in-order retire, blending with every factor and equation, write masks, fast clear and tile store.
- 2x MSAA, every tile size, and a triangle at the coordinate limits at every tile size and sample count (`top_msaa_2x`, `top_tile_sizes`, `top_limits_images`), slivers and fans on tile boundaries at 2x and 4x (`top_msaa_edges`).
- Passes with new modes back to back (sample count, targets and formats, depth format, tile order, strip and frame binning), including RGBA16F and R32F targets with FP resolve (`top_pass_modes`).
- Two tiles finishing on one clock start their stores within 37 cycles of their last returns (`top_store_together`).
- Blended RGBA16F and R32F targets, and D32F_S8X24 with stencil at every tile size, match the model bit for bit in every pass that the tests complete (`top_tile_orders`, and the passes of `top_msaa_4x`, `top_depth_d32f`, `top_formats_color` and `top_targets_four` before their parked-quad errors). R32F targets blend in FP32 (`blend_r32f` checks the blend unit against the model).
- Abort of every started pass by CTRL.ABORT in mid-binning, mid-render and mid-store and with two passes in flight, by SLVERR or DECERR on each stream kind of either manager and by a return whose tag is not in flight, each followed by a pass bit for bit (`top_abort`).
- Loads and stores of a pass wait for the previous pass's stores when their target or depth regions overlap (`top_pass_overlap`).
- Blended RGBA16F and R32F targets, and D32F_S8X24 with stencil at every tile size, match the model bit for bit in every pass that the tests complete (`top_tile_orders`, `top_msaa_4x`, `top_depth_d32f`, `top_formats_color` and `top_targets_four`). R32F targets blend in FP32 (`blend_r32f` checks the blend unit against the model).

Built and tested in unit testbenches, not yet passing at the top level:

- The late depth and stencil test (first beat only, kept mask, shader depth and plane depth, both depth formats), the late-Z pending count and the demotion of early quads. It waits for the order unit to carry the late fields on the retire beat.
- FP16 and FP32 resolve at 4x.
- Incremental render in frame binning: a segment ends when the pool runs out, its tiles are stored unresolved to scratch and loaded back, and binning resumes with the interrupted triangle's record written again (`list_writer_exhaust`, 75 segments). At the top level the first step of `top_incremental` (1x D24S8, 10 segments) matches the unbroken pass bit for bit, and the whole test runs past its time limit.
- The mapping of every RAM over 4,096 bits to the ASAP7 register file macros (`common_ram_macros`).
- The thirteen performance counters of the register block (`regs_random`, `regs_busy`). No top-level test compares them with the traffic yet.

Not built yet (see Known issues): incremental render sequencing, abort of a started pass, the ordering of stores between passes, hierarchical Z.
Not built yet (see Known issues): quad parking in the block (it exists on a development branch and is not integrated), incremental render sequencing, R32F blending, hierarchical Z, the performance counters of the full register block.
Not built yet (see Known issues): quad parking in the block (it exists on a development branch and is not integrated), abort of a started pass, the ordering of stores between passes, R32F blending, hierarchical Z, the performance counters of the full register block.

## Running

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with `softfloatpy` (pip), a C compiler, and for `make model` the Debian package `rumur`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/bkn_top.f` and `rtl/common.f` |
| `make elab` | Yosys `read_slang` of `bkn_top`: no latch, loop, undriven or multiply driven net |
| `make test` | every unit test, top-level test and model check, then `N passed, N failed` |
| `make test-<name>` | one test (names from `make list-tests`) |
| `make formal` | SymbiYosys proofs, about 12 minutes (see `doc/formal.rst`) |
| `make model`, `make model-neg` | Murphi models of the quad ordering protocol, and the variants that must fail |
| `make mutants` | deliberate one-line test bugs from `dv/mutants/mutants.tsv` |
| `make synth` | OpenROAD flow synthesis of every unit of `bkn_top` at full size on ASAP7, with RAMs on the register file macros, and timing before placement (`doc/implementation.rst`) |
| `make pnr PNR_TOP=<module> PNR_LIST=<file list>` | OpenROAD layout of one module on ASAP7 |
| `bash .ci/run` | what CI runs: lint, test, elab and mutants |

The software register header is `sw/include/bkn_regs.h`.

## Measured results

| Figure | Target | Measured | Conditions | Make target |
|---|---|---|---|---|
| Binning rate at the top level, mesh order | 1 triangle/clock | 0.999 triangles/clock | 4,000 triangles of at most two 16x16 tiles in mesh order, memory 100 cycles | `make test-top_bin_rate_mesh` |
| Binning rate at the top level, scattered | 90% of the write bound R_max (0.200 in this run) | 0.182 triangles/clock (91%), 1.54 write bursts per triangle | triangles of at most two tiles placed uniformly at random over 2,048 tiles, memory 100 cycles | `make test-top_bin_rate` |
| Binning rate at the top level, strip binning | 1 triangle/clock | 0.923 triangles/clock | strips of 4 tile rows in mesh order, memory 100 cycles | `make test-top_strip_rate_mesh` |
| Bin setup and tile overlap | 1 triangle/clock | 1.000 triangles/clock | 1- to 2-tile triangles | `make test-tile_overlap_rate` |
| List writer alone | 1 triangle/clock | 0.995 triangles/clock from the pass start | two-tile triangles on a random walk, memory 100 cycles | `make test-list_writer_rate` |
| Strip latency at the top level | 320 cycles | worst 486, mean 418 cycles | 60-tile strips, memory 100 cycles, the renderer loading and storing | `make test-top_strip_latency` |
| Strip flush latency, list writer alone | 320 cycles | max 269, mean 237.8 cycles | 60-tile strips, memory 100 cycles | `make test-list_writer_strip_latency` |
| Rasterizer alone, 1x | 13.6 px/clock | 14.22 / 15.06 / 15.29 / 15.31 px/clock (4 per quad) | 16 / 64 / 256 / 1,024-pixel triangles, 16x16 tiles, ready always | `make test-raster_perf_1x` |
| Rasterizer alone, 2x | 13.6 px/clock | 14.46 / 14.96 / 15.18 / 15.24 px/clock | as above | `make test-raster_perf_2x` |
| Rasterizer alone, 4x | 6.8 px/clock | 9.20 / 8.68 / 8.27 / 8.04 px/clock | as above | `make test-raster_perf_4x` |
| Raster rate at the top level, 1x | 13.6 px/clock | 1.25 px/clock | 32x32 tiles, 16- to 1,024-pixel triangles, shader 64 to 256 cycles out of order | `make test-top_raster_rate` |
| Raster rate at the top level, 2x | 13.6 px/clock | 1.19 px/clock | as above at 2x | `make test-top_raster_rate_2x` |
| Raster rate at the top level, 4x | 6.8 px/clock | 0.81 px/clock | as above at 4x | `make test-top_raster_rate_4x` |
| Raster rate per triangle size, 32x32 tiles | 13.6 px/clock | 0.82 px/clock on 16-pixel, 2.04 on 1,024-pixel triangles | right triangles of one size per step, 256 x 256 pixels | `make test-top_raster_rate_32x32` |
| Strip latency at the top level | 320 cycles | worst 666, mean 416 cycles | 60-tile strips, memory 100 cycles, the renderer loading and storing | `make test-top_strip_latency` |
| Strip flush latency, list writer alone | 320 cycles | max 273, mean 235.6 cycles | 60-tile strips, memory 100 cycles | `make test-list_writer_strip_latency` |
| Rasterizer alone, 1x | 13.6 px/clock | 14.23 / 15.09 / 15.32 / 15.33 px/clock (4 per quad) | 16 / 64 / 256 / 1,024-pixel triangles, 16x16 tiles, ready always | `make test-raster_perf_1x` |
| Rasterizer alone, 2x | 13.6 px/clock | 14.48 / 14.99 / 15.20 / 15.25 px/clock | as above | `make test-raster_perf_2x` |
| Rasterizer alone, 4x | 6.8 px/clock | 9.22 / 8.70 / 8.30 / 8.05 px/clock | as above | `make test-raster_perf_4x` |
| Raster rate at the top level, 1x | 13.6 px/clock | 1.58 px/clock (1.18 covered samples/clock) | 32x32 tiles, 16- to 1,024-pixel triangles, shader 64 to 256 cycles out of order, colour and depth stored, memory 100 cycles | `make test-top_raster_rate` |
| Raster rate at the top level, 2x | 13.6 px/clock | 1.67 px/clock | as above at 2x | `make test-top_raster_rate_2x` |
| Raster rate at the top level, 4x | 6.8 px/clock | 1.14 px/clock | as above at 4x | `make test-top_raster_rate_4x` |
| Raster rate per triangle size, 32x32 tiles | 13.6 px/clock | 4.48 / 3.61 / 3.31 / 3.66 px/clock | right triangles of 16 / 64 / 256 / 1,024 pixels, 256 x 256 pixels | `make test-top_raster_rate_32x32` |
| Raster rate per triangle size, 16x16 tiles | 13.6 px/clock | 2.47 / 2.01 / 1.86 / 2.03 px/clock | as above at 16x16 tiles | `make test-top_raster_rate_16x16` |
| Return to tile buffer write, unparked quad | 10 cycles | 8 cycles (3 in quad order, 5 in blend) | every beat of the unit tests | `make test-quad_order_random`, `make test-blend_landing` |
| Return to tile buffer write, blended R32F, blend alone | 10 cycles | 5 cycles in blend (8 with quad order) | 6,000 beats of every format, 17,549 blended R32F samples | `make test-blend_r32f` |
| Return to tile buffer write, late quad, depth unit and blend alone | 10 cycles | 8 cycles (3 in quad order, 5 in the late test beside blend) | 6,764 late quads of one to four beats, D24S8 and D32F_S8X24 at 1x and 2x | `make test-zs_late_random` |
| Store start at the top level | 40 cycles from the later of last return + 10 and the tile end at the order unit | worst 24, mean 14.9 cycles (last return to first burst: worst 34 against 50) | 169 tiles whose last quad was not parked (80 more left out), 400 random triangles, 16x16 tiles, memory 20 cycles | `make test-top_retire_store` |
| Last return to first store burst | 50 cycles (10 retire + 40 store start) | worst 34, mean 25.1 cycles | 249 tiles, memory 20 cycles | `make test-top_retire_store` |
| Last return to first store burst, two tiles on one clock | 50 cycles | worst 37 cycles | two 32x32 tiles, 1x and 4x RGBA8, 1x RGBA16F, memory 20 cycles | `make test-top_store_together` |
| Store start after the last retire beat, store unit alone | 40 cycles | at most 29 cycles (RGBA8 1x), 33 cycles (RGBA16F 4x) | 8 tiles of 32x32 finishing within 2 clocks, memory always ready | `make test-resolve_store_together`, `make test-resolve_store_together_fp` |
| Resolve and store rate at the top level | 8 px/clock | 3.90 px/clock for RGBA16F at 4x, 7.12 px/clock for the worst 32-bit case | every format at 2x and 4x, 16x16 tiles, memory 20 cycles | `make test-top_resolve_rate` |
| List reader | (feeds the rasterizer) | 0.619 triangle-tile pairs/clock | 16x16 tiles, mean list 138, memory 100 cycles | `make test-list_reader_rate` |
| Resolve and store rate at the top level | 8 px/clock | 7.36 px/clock on the worst case | every format at 2x and 4x, 16x16 tiles, memory 20 cycles | `make test-top_resolve_rate` |
| List reader | (feeds the rasterizer) | 0.632 triangle-tile pairs/clock, 0.99 read beats/clock | 16x16 tiles, mean list 138, memory 100 cycles | `make test-list_reader_rate` |
| Layout of `bkn_depth_sum` on ASAP7 | 320 MHz | routed, 0 DRC, setup slack +48.8 ps, hold slack +50.8 ps, fmax 325 MHz, 15,881 cells | slow and fast corners | `make pnr PNR_TOP=bkn_depth_sum PNR_LIST=rtl/common.f` |
| Timing of `bkn_tri_setup` before placement | 320 MHz | worst slack +38.7 ps, fmax 324 MHz, 221,638 cells, 28,990 um2 | slow corner, after the flow's floorplan step; the layout was stopped in global placement for lack of memory | `make pnr PNR_TOP=bkn_tri_setup PNR_LIST=rtl/bkn_top.f` |
| Timing of seven units before placement, `make synth` | 320 MHz | worst slack +255 ps (`bkn_tile_buffer`), no failing endpoint in `bkn_regs`, `bkn_tile_sched`, `bkn_tile_load`, `bkn_cmdq`, `bkn_bin_setup`, `bkn_tile_overlap`, `bkn_tile_buffer` | slow corner, full size, RAMs on macros, each unit alone with 30% port delays (`doc/implementation.rst`) | `make synth` |
| Synthesis of `bkn_tile_buffer` on ASAP7 | (none) | 573,286 cells, 154,290 um2, of which 848 register file macros | full size, RAMs on macros | `make synth` |

The quad ordering protocol is model-checked in Murphi (`make model`); `doc/ordering_model.rst` gives the models, their sizes and the bound on parked quads. `make formal` proves by k-induction, at a 4x4-pixel tile with 16 tags and 4 credits, that quads retire per position in issue order with none lost or duplicated, that the return channel never blocks, and that tags and credits are conserved, and it proves that the pool allocator never hands out a unit twice. That every hit appears exactly once and in order in its tile's list is checked only to a depth of 13 clocks, which ends before any list completes, and in simulation (`doc/formal.rst`).

## Known issues

Every failing test is listed in `dv/known_failures.txt` with its reason; CI reports them as known failures and does not fail on them.

- Quad parking (shared credits, parking storage, wake, oldest-ready retire) is built, and dispatch keeps a position pending until blend has written its predecessor's last beat, so an unparked quad never meets blend's five-clock spacing. Its unit tests pass. The top-level tests that depend on it have not been rerun with it and stay listed: the raster rate (`top_raster_rate`, `top_raster_rate_2x`, `top_raster_rate_4x`, `top_raster_rate_16x16`, `top_raster_rate_32x32`) and the parking tests (`top_order_reverse`, `top_order_credits`, `top_order_wake_run`, `top_order_wake_interval`, `top_order_beat_parked`, `top_order_parked_bound`).
- Quad parking (shared credits, parking storage, wake, oldest-ready retire) is built, and dispatch keeps a position pending until blend has written its predecessor's last beat, so an unparked quad never meets blend's five-clock spacing. Its unit tests pass. The top-level tests that depend on it have not been rerun with it and stay listed: the parking tests (`top_order_reverse`, `top_order_credits`, `top_order_wake_run`, `top_order_wake_interval`, `top_order_beat_parked`, `top_order_parked_bound`).
- The ordering model case `gap_overlap_window` is not legal stimulus for the order unit (`quad_order_case_gap_overlap_window`): the model gives each beat an interval of its own, while the specification spaces every beat of a quad by the quad's largest interval, so the order unit reports a protocol error on the beat that follows tag 2's second beat.
- The raster rate at the top level is below 13.6 px/clock in every test (`top_raster_rate`, `top_raster_rate_2x`, `top_raster_rate_4x`, `top_raster_rate_16x16`, `top_raster_rate_32x32`). The scenes store colour and depth, and at 100-cycle memory the stores bound them: a 32x32 tile writes 64 bursts, each holding one of the 32 write places for about 106 cycles, which allows about 3 px/clock on the 1x scene whatever the raster path does. With stores left out, the parking credits bind instead: a tile's quads leave in 30 to 50 clocks at the target rate, so a later quad at a position nearly always finds its predecessor still in the shader and holds a credit for about 200 clocks, far more than the 128 credits cover. Small scattered triangles are also bound by the list reader, which needs a record burst and an ID burst per pair against 64 reads outstanding.
- Quad parking (shared credits, parking storage, wake, oldest-ready retire) is built, and dispatch keeps a position pending until blend has written its predecessor's last beat, so an unparked quad never meets blend's five-clock spacing. Its unit tests pass. The top-level tests that depend on it have not been rerun with it and stay listed: the raster rate (`top_raster_rate`, `top_raster_rate_2x`, `top_raster_rate_4x`, `top_raster_rate_16x16`, `top_raster_rate_32x32`). The parking tests (`top_order_reverse`, `top_order_credits`, `top_order_wake_run`, `top_order_wake_interval`, `top_order_parked_bound` and `top_order_beat_parked`) pass.
- The late depth and stencil test never runs at the top level, because the order unit does not yet carry the late flag, facing, primitive slot and shader depth on the retire beat: `top_pass_discard`, `top_discard_d32f`, `top_order_discard`, `top_order_random`, `top_order_late_retire`, `top_order_two_target_stencil` fail. A late 4x quad (two depth words) is not handled by the late lane and stops on an assertion.
- Hierarchical Z is not built. The specification requires a block to be rejected whenever its conditions hold, so that requirement and PERF_HIZ_REJECTS are not met.
- Binning: scattered triangles reach 88% of the outstanding-write bound against 90% (`top_bin_rate`). Strip binning runs at 0.929 triangles/clock (`top_strip_rate_mesh`) and a strip's lists complete up to 666 cycles after its end against 320, with one strip's header written a clock before its last entry (`top_strip_latency`).
- Store: RGBA16F resolves at 3.85 px/clock in the store unit alone and the worst top-level case at 7.36 against 8 (`top_resolve_rate`), because the store client has one 32-byte data channel into the memory port.
- D32F_S8X24 stores stencil 0 at pixels where a stencil operation changed it, in passes with several depth slots per bank (16x16 tiles, and 32x16 at 1x): `top_msaa_4x`, `top_depth_d32f`, `top_tile_orders`, `top_formats_color`. Depth matches everywhere.
- R32F blending is not built, and an assertion stops the simulation at the first R32F target with blending enabled (`top_targets_four`, `top_formats_color`).
- Binning: strip binning runs at 0.923 triangles/clock (`top_strip_rate_mesh`), and a strip's lists complete up to 486 cycles after its end against 320 while tiles load and store (`top_strip_latency`). The first strip, with no store running yet, already takes 332 cycles.
- Store: the top-level resolve rate is 3.90 px/clock for RGBA16F at 4x, 4.00 at 2x and 7.12 to 7.52 for the 32-bit formats against 8 (`top_resolve_rate`), because the store client has one 32-byte data channel into the memory port, and at 4x one read per lane and clock also caps RGBA16F at 4 px/clock. Depth and stencil store reads share their RAM with the depth tests of the bank: with early tests running, a tile's first burst can follow its last retire by up to 42 clocks (50 when every target is discarded) against 40, and late tests delay them without a bound. No test measures these cases yet.
- A pass with new modes does not start while a large previous pass stores; it waits for its completion (`top_pass_change`, second round).
- Not built: incremental render sequencing in the list writer and tile scheduler (`top_incremental` hangs at pool exhaustion), abort of a started pass and the bus-error abort (`top_abort`; an abort is handled only while idle), the ordering of stores between passes that share a target (`top_pass_overlap`, review case R2-3), hierarchical Z (so PERF_HIZ_REJECTS stays 0), and a second store data channel.
- `make synth` has not completed for every unit. Seven units have timing reports with no failing endpoint. `bkn_quad_dispatch` ran out of its 25 minutes in the flop mapping of an array that is now declared packed and has not been run again, `bkn_blend` was stopped from outside during a memory shortage, and `bkn_raster`, `bkn_tri_setup`, `bkn_quad_order`, `bkn_mem_port`, `bkn_zs`, `bkn_resolve_store`, `bkn_list_reader` and `bkn_list_writer` have no result yet. A flat `bkn_top` does not fit the machine's memory, so the target runs unit by unit. Only `bkn_depth_sum` has been laid out to the end. The RAM macros' collision rule (a read of the word being written returns the old word) is assumed, because their LIB states none.
- Binning: scattered triangles reach 88% of the outstanding-write bound against 90% (`top_bin_rate`). Strip binning runs at 0.929 triangles/clock (`top_strip_rate_mesh`) and a strip's lists complete up to 666 cycles after its end against 320, with one strip's header written a clock before its last entry (`top_strip_latency`).
- Store: the worst tile starts its store 151 cycles after its last return (`top_retire_store`). The test still measures from the last return, while the microarchitecture counts from the later of the last retire and the tile end, which reaches the order unit late on such a tile. RGBA16F resolves at 3.85 px/clock in the store unit alone and the worst top-level case at 7.36 against 8 (`top_resolve_rate`), because the store client has one 32-byte data channel into the memory port.
- A pass with new modes now starts while a 128 x 96 previous pass stores, because the tile scheduler steers the old layout's last tiles into one bank. After a one-tile 4x pass, the 1x pass still dispatches its first quad only once every quad of the 4x pass has retired (`top_pass_change`, first and third rounds).
- Not built: incremental render sequencing in the list writer and tile scheduler (`top_incremental` hangs at pool exhaustion), hierarchical Z, a second store data channel, and the performance counters of the full register block.
- A return beat that breaks the spacing or reserved-clock rule is dropped, so its quad never retires and the abort that the violation starts waits without end. A return whose tag is not in flight completes its abort (`top_abort`).
- A pass with new modes does not start while a large previous pass stores; it waits for its completion (`top_pass_change`, second round).
- Incremental render renders every tile of the pass in each segment, not only the tiles with entries and the large primitives' tile box, so each segment stores and loads the whole render area to and from scratch. The image is the same, but `top_incremental` and `top_incremental_split` run past the 600 s limit. In strip binning a strip that alone exhausts the pool waits for ever.
- Not built: abort of a started pass and the bus-error abort (`top_abort`; an abort is handled only while idle), the ordering of stores between passes that share a target (`top_pass_overlap`, review case R2-3), hierarchical Z, a second store data channel, and the performance counters of the full register block.
- `make synth` has not completed. Only `bkn_tile_buffer` has been synthesized with the RAM macros, and no unit has a timing report from it; a flat `bkn_top` does not fit the machine's memory, so the target runs unit by unit. Only `bkn_depth_sum` has been laid out to the end. The RAM macros' collision rule (a read of the word being written returns the old word) is assumed, because their LIB states none, and reads from the macros arrive about 170 ps later than from flops, which is not yet timed.
- The list writer's mutant rows M09, M13 and M15 survive: M09 weakens an elaboration check that no legal size trips, and M13 and M15 run a loop one step past a two-element array whose extra writes are dropped. They need an equivalence proof, so the list writer stays out of the CI mutant run. CI runs the rows of the units listed in `dv/mutants/units.txt` whose own tests all pass.
- Store start under the review case R2-6 conditions (`top_retire_store_busy`): with full 16x16 tiles drawn with blending and all four lanes busy, the worst tile starts its store 123 cycles after the later of its last return + 10 and its tile end, against 40.
- The specification tests of features that this branch does not have fail: `top_regs_counters` (performance counters past PERF_TILES answer PSLVERR), `top_hiz` (no block rejected, every image matches), `top_abort_bus` (no progress after an SLVERR on a tile store) and `top_incremental_hits` (no progress at pool exhaustion).
- Coverage and the SymbiYosys proofs are not run in CI. The list-content property of the list writer is bounded to 13 clocks, and the parked-quad bound holds only vacuously until parking is integrated.
