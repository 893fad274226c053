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
- Rendering at 1x with one RGBA8 target and D24S8: exact edge functions with the top-left rule, the fused FP32 depth interpolation, early depth and stencil with every function and operation, quads to the shader array with the primitive side channel, in-order retire, blending with every factor and equation, write masks, fast clear and tile store.
- Strip binning at every tile size with 1 to 4 tile rows per strip, empty strips, an early TLAST, a large list per strip and beats after the last strip (`top_strip_bin`).
- Passes with new modes running while the pass before them stores: 1x D24S8 in raster order, then 2x with RGBA8 and RGB10A2 targets and D32F_S8X24 in Morton order with strip binning, then 4x in strip order (`top_pass_modes`, first round).
- Target and depth loads in strip binning while later strips bin, 960 x 128 in strip order (`top_strip_latency`, image and lists; its latency figure fails).

Built and tested in unit testbenches, not yet at the top level: strip binning, 2x and 4x masks and depth, RGB10A2 and RGBA16F blending, D32F_S8X24, Morton and strip tile orders, tile loads, resolve of every format (UNORM, FP16 and FP32), the unresolved store of an incremental render to scratch and its load back.
Built and tested in unit testbenches, not yet at the top level: RGBA16F blending.
- 2x and 4x MSAA with UNORM resolve, up to four RGBA8 and RGB10A2 targets, every tile size, raster, strip and Morton tile order, and D32F depth, in random passes with blending and write masks per target.

Built and tested in unit testbenches, not yet passing at the top level: strip binning, RGBA16F blending, D32F_S8X24 stencil, tile loads.

Not built yet (see Known issues): quad parking and the late depth test, incremental render, abort, pass-to-pass store ordering, R32F blending, hierarchical Z, RAM macro mapping.
Not built yet (see Known issues): quad parking, the late test of 4x quads, incremental render, abort, pass-to-pass store ordering, R32F blending and FP resolve, hierarchical Z, RAM macro mapping.
Quad parking (shared credits, parking storage, wake and in-order retire) passes its unit tests and `top_pass_directed`.

Not built yet (see Known issues): the late depth test, incremental render, abort, pass-to-pass store ordering, R32F blending and FP resolve, hierarchical Z, RAM macro mapping.
Not built yet (see Known issues): quad parking and the late depth test, incremental render, abort, pass-to-pass store ordering, R32F blending and FP resolve, hierarchical Z.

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
| Binning rate at the top level | 1 triangle/clock | 0.992 triangles/clock, 0.233 write bursts per triangle | 4,000 triangles of at most two 16x16 tiles in mesh order, memory 100 cycles | `make test-top_bin_rate_mesh` |
| Binning rate at the top level, no locality | 90% of the write bound R_max (0.200 in this run) | 0.176 triangles/clock (88%), 1.544 bursts per triangle | triangles placed uniformly at random over 2,048 tiles, memory 100 cycles | `make test-top_bin_rate` |
| Binning rate at the top level, strip binning | 1 triangle/clock | 0.025 triangles/clock | 8 strips of 4 tile rows, 500 triangles each in mesh order, memory 100 cycles | `make test-top_strip_rate_mesh` |
| Bin setup and tile overlap | 1 triangle/clock | 1.000 triangles/clock | 1- to 2-tile triangles | `make test-tile_overlap_rate` |
| List writer alone | 1 triangle/clock | 0.995 triangles/clock from the pass start | two-tile triangles on a random walk, memory 100 cycles | `make test-list_writer_rate` |
| Strip latency at the top level | 320 cycles | worst 23,192 cycles; 343 to 431 cycles for five of eight strips | 60-tile strips, memory 100 cycles, the renderer loading and storing | `make test-top_strip_latency` |
| Strip flush latency, list writer alone | 320 cycles | max 273, mean 235.6 cycles from the last hit to the strip's lists acknowledged | 60-tile strips, memory 100 cycles | `make test-list_writer_strip_latency` |
| Rasterizer alone, 1x | 13.6 px/clock | 14.22 / 15.06 / 15.29 / 15.31 px/clock (4 per quad) | 16 / 64 / 256 / 1,024-pixel triangles, 16x16 tiles, ready always | `make test-raster_perf_1x` |
| Rasterizer alone, 2x | 13.6 px/clock | 14.46 / 14.96 / 15.18 / 15.24 px/clock | as above | `make test-raster_perf_2x` |
| Rasterizer alone, 4x | 6.8 px/clock | 9.20 / 8.68 / 8.27 / 8.04 px/clock | as above | `make test-raster_perf_4x` |
| Raster rate at the top level | 13.6 px/clock | 1.27 px/clock (0.94 covered samples per clock) | 1x, 32x32 tiles, shader 64 to 256 cycles out of order | `make test-top_raster_rate` |
| Raster rate per triangle size, 32x32 tiles | 13.6 px/clock | 0.83 / 1.07 / 1.46 / 2.03 px/clock (0.48 / 0.79 / 1.25 / 1.85 covered samples per clock) | right triangles of 16 / 64 / 256 / 1,024 pixels, about 64,000 pixels per step on 256 x 256, 1x, shader 64 to 256 cycles out of order | `make test-top_raster_rate_32x32` |
| Raster rate per triangle size, 16x16 tiles | 13.6 px/clock | not measured (wall-clock time-out) | as above with 16x16 tiles | `make test-top_raster_rate_16x16` |
| Return to tile buffer write, unparked quad | 10 cycles | 8 cycles (3 in quad order, 5 in blend) | every beat of the unit tests | `make test-quad_order_random`, `make test-blend_landing` |
| Last return to first store burst | 50 cycles (10 retire + 40 store start) | worst 250, mean 24.4 cycles | 249 tiles, memory 20 cycles | `make test-top_retire_store` |
| Store start after the last retire beat, store unit alone | 40 cycles | at most 29 cycles | 8 tiles of 32x32 RGBA8 at 1x finishing within 2 clocks, memory always ready | `make test-resolve_store_together` |
| Store start after the last retire beat, store unit alone | 40 cycles | at most 33 cycles | as above, RGBA16F at 4x | `make test-resolve_store_together_fp` |
| Store output, store unit alone | 8 px/clock | 3.85 px/clock (0.96 beats/clock) | RGBA16F at 4x, 32x32 tiles, memory always ready | `make test-resolve_store_together_fp` |
| Return to tile buffer write, unparked late quad | 10 cycles | 8 cycles (3 in quad order, 5 in the late test beside blend) | 6,764 late quads of one to four beats, D24S8 and D32F_S8X24 at 1x and 2x | `make test-zs_late_random` |
| Last return to first store burst | 50 cycles (10 retire + 40 store start) | worst 244, mean 19.2 cycles | 249 tiles, memory 20 cycles | `make test-top_retire_store` |
| Raster rate at the top level, 2x | 13.6 px/clock | 1.18 px/clock (1.59 covered samples per clock) | 2x, 32x32 tiles, shader 64 to 256 cycles out of order | `make test-top_raster_rate_2x` |
| Raster rate at the top level, 4x | 6.8 px/clock | 0.81 px/clock (2.02 covered samples per clock) | 4x, as above | `make test-top_raster_rate_4x` |
| Last return to first store burst, two tiles on one clock | 50 cycles | worst 31 cycles | two 32x32 tiles, 1x and 4x RGBA8, 1x RGBA16F, memory 20 cycles | `make test-top_store_together` |
| Resolve rate | 8 px/clock | 7.52 px/clock cleared only, 4.62 (4x) and 5.68 (2x) drawn, RGBA8 and RGB10A2 (FP resolve not built) | 16x16 tiles, memory 20 cycles, no backpressure | `make test-top_resolve_rate` |
| Store start after the last retire beat, store unit alone | 40 cycles | at most 23 cycles | 8 tiles of 32x32 finishing within 2 clocks, memory always ready | `make test-resolve_store_together` |
| List reader | (feeds the rasterizer) | 0.619 triangle-tile pairs/clock | 16x16 tiles, mean list 138, memory 100 cycles | `make test-list_reader_rate` |
| Layout of `bkn_depth_sum` on ASAP7 | 320 MHz | routed, 0 DRC, setup slack +48.8 ps, hold slack +50.8 ps, fmax 325 MHz, 15,881 cells | slow and fast corners | `make pnr PNR_TOP=bkn_depth_sum PNR_LIST=rtl/common.f` |
| Synthesis of `bkn_tile_buffer` on ASAP7 | (none) | 161,786 cells, 65,891 um2, of which 208 register file macros (47,986 um2) | full size, RAMs on macros, flow synthesis only (its timing step did not finish) | `make synth` |
| Timing of `bkn_tri_setup` before placement | 320 MHz | worst slack +38.7 ps, no failing endpoint, fmax 324 MHz, 221,638 cells, 28,990 um2 | slow corner, after the flow's floorplan step, geometry FIFO in flops (before the macro mapping); the layout stopped in global placement | `make pnr PNR_TOP=bkn_tri_setup PNR_LIST=rtl/bkn_top.f` |

The quad ordering protocol is model-checked in Murphi (`make model`); `doc/ordering_model.rst` gives the models, their sizes and the bound on parked quads. `make formal` checks to a bounded depth, at a 4x4-pixel tile with 16 tags and 4 credits, that quads retire per position in issue order with none lost or duplicated, that the return channel never blocks, and that tags and credits are conserved, and it proves that the pool allocator never hands out a unit twice. That every hit appears exactly once and in order in its tile's list is checked only to a depth of 13 clocks, which ends before any list completes, and in simulation (`doc/formal.rst`).

## Known issues

Every failing test is listed in `dv/known_failures.txt` with its reason; CI reports them as known failures and does not fail on them.

- `top_pass_discard`: the order unit does not yet put the late flag, facing, primitive slot and shader depth on the retire beat, nor the late flag on the retire notice, so the late test never runs at the top level and quads of a state with `may_discard` or `writes_depth` write no depth.
- `top_raster_rate`: 1.27 px/clock against 13.6. Quad parking is not built, so a quad whose position has an earlier quad pending waits at dispatch for the whole shader latency.
- `top_pass_discard`: the late depth and stencil test is not built, so quads of a state with `may_discard` or `writes_depth` write no depth.
- `top_raster_rate`: 1.61 px/clock against 13.6, with parking built (1.27 before). The images match the model. Where the remaining rate is lost is not measured yet.
- `top_msaa_4x`, `top_formats_color`, `top_depth_d32f`, `top_tile_orders`: D32F_S8X24 stores stencil 0 at pixels where a stencil operation changed it, in passes with 16x16 tiles or 32x16 tiles at 1x. Depth matches, and so do the 32x32 passes.
- `top_formats_color`, `top_targets_four`: R32F blending is not built, and an assertion stops the simulation at the first R32F target with blending enabled.
- `top_raster_rate_2x`, `top_raster_rate_4x`: 1.18 and 0.81 px/clock against 13.6 and 6.8, for the reason given for `top_raster_rate`.
- `top_resolve_rate`: 7.52 px/clock against 8 with the area cleared only, and 4.62 (4x) and 5.68 (2x) while neighbouring tiles render. FP16 and FP32 resolve are not built.
- `top_discard_d32f`: fails for the reason given for `top_pass_discard`.
- `top_pass_change`: after a 128x96 4x pass, the next pass (1x) dispatches its first quad only once the 4x pass has completed, so it does not start while the previous pass stores. After a one-tile 4x pass the overlap of review row DR-01 is reached and both images match. The RGBA16F round needs FP16 resolve.
- `top_retire_store`: worst 244 cycles from a tile's last return to its first store burst against 50, because store reads wait behind blend reads of tiles rendering in the same bank.
- `top_bin_rate`: scattered triangles bin at 0.176 triangles/clock, 88% of the outstanding-write bound of the specification's Binning rate section (0.200 for this run), against a pass mark of 90%.
- `top_strip_rate_mesh`: strip binning of a mesh-order scene runs at 0.025 triangles/clock against 1, with lists matching the model. Each strip takes about as long as the rendering of the strip before it, so binning appears to wait for rendering.
- `top_strip_latency`: a strip's lists are complete 343 to 431 cycles after its end-of-strip beat for five of the eight strips, against 320, and 5,723 to 23,192 cycles for the other three, while the renderer loads and stores.
- `top_pass_overlap` (review case R2-3): a pass that clears tiles of the previous pass's target stores them while the previous pass's stores are in flight, and the previous pass's last tile lands last.
- `top_incremental`, `top_abort`: incremental render and the abort of a started pass are not built, so the pass hangs at pool exhaustion, and an abort lets the pass run to PASS_DONE.
- `top_pass_modes`: the first round (three passes with new modes back to back) matches the model bit for bit. The second round needs RGBA16F and R32F resolve, which is not built.
- Not built: quad parking and wake, the late depth test and the late-Z pending count, incremental render (the list writer stops cleanly on pool exhaustion), abort and the bus-error abort (an abort is handled only while idle), the pass-to-pass ordering of stores and loads, R32F blending, FP16 and FP32 resolve, the unresolved scratch store and load, hierarchical Z.
- `top_retire_store`: worst 250 cycles from a tile's last return to its first store burst against 50, on one tile of 249 (every other tile within 40). That tile's `slot_done` comes 231 cycles after its last return, because its tile end tokens reach quad order late, and its first store burst request follows `slot_done` after 17 cycles. Store reads no longer wait for tiles rendering in the same bank.
- RGBA16F resolves at 3.85 pixels per clock against 8 (4x, store unit alone). The store client has one 32-byte data channel into the memory port, which caps RGBA16F at 4 pixels per clock, and at 4x the tile buffer reads (one 32-byte word per lane and clock, a whole pixel's samples) cap it at 4 as well. Eight pixels per clock need a store data channel per manager, as the binning client has, and at 4x two reads per lane and clock.
- `top_order_reverse`, `top_order_credits`, `top_order_wake_run`, `top_order_beat_parked`, `top_raster_rate_16x16`, `top_raster_rate_32x32`: quad parking is not built, so no quad is dispatched while an earlier quad at its position is pending, no parking credit is ever used, and a scripted return order that holds the earlier quad cannot start.
- `top_order_reverse`, `top_order_credits`, `top_order_wake_run`, `top_order_beat_parked`, `top_raster_rate_16x16`, `top_raster_rate_32x32`: quad parking is not built (0.83 to 2.03 px/clock per triangle size at 32x32 tiles against 13.6, and the 16x16 test runs past its 600 s limit), so no quad is dispatched while an earlier quad at its position is pending, no parking credit is ever used, and a scripted return order that holds the earlier quad cannot start.
- `top_order_discard`, `top_order_random`, `top_order_parked_bound`, `top_order_late_retire`, `top_order_two_target_stencil`: the late depth and stencil test is not built, so late quads write no depth or stencil and discarded pixels are blended.
- `top_order_wake_interval`: needs parking and R32F blending, neither of which is built.
- `list_writer_rate`: the list writer alone bins 0.966 triangles/clock against 1.0. The loss is in its tail cache pipeline.
- `top_bin_rate`: with no locality, triangles need 1.54 write bursts each, and the specification's 16 outstanding writes per manager at 100-cycle latency cap any design near 0.32 bursts per clock. The workload of the binning-rate requirement needs to be stated.
- Not built: quad parking and wake, the late depth test and the late-Z pending count, incremental render (the list writer stops cleanly on pool exhaustion), abort and the bus-error abort (an abort is handled only while idle), the pass-to-pass ordering of stores and loads, R32F blending, hierarchical Z. The store and load of an incremental render's scratch work in their unit test, but the scheduler does not send segment jobs yet.
- Not built: quad parking and wake, the late test of 4x quads (two depth words per quad), incremental render (the list writer stops cleanly on pool exhaustion), abort and the bus-error abort (an abort is handled only while idle), the pass-to-pass ordering of stores and loads, R32F blending, FP16 and FP32 resolve, the unresolved scratch store and load, hierarchical Z.
- Strip binning, MSAA, the other formats, D32F_S8X24, tile loads and the Morton and strip orders pass their unit tests but have no top-level test yet.
- RGBA16F and R32F targets have a top-level test (`top_pass_modes`, second round) that stops on the missing resolve before it checks them.
- RAMs are behavioural arrays. The mapping of arrays over 4,096 bits to the ASAP7 macros is not written, so the whole design has not been synthesized (`make synth` does not exist yet) and only `bkn_depth_sum` has been laid out.
- Coverage and the SymbiYosys proofs are not run in CI yet. The list-content property of the list writer is not proved (bounded to 13 clocks only), and the parked-quad bound holds only vacuously until parking lands. A list writer with `FRAME_RESERVE` below 2 can hang (found in the formal simulations with two ways), so it fails to elaborate. The mutant table holds 30 deliberate test bugs. CI runs the 23 rows of the units whose own tests all pass (21 caught, 2 waived with their reasons in the table), The list writer's own tests now pass, but only 4 of its 7 rows are caught (M10, M11 and M14 by `list_writer_frame`, M12 by `list_writer_rate`). M09 weakens an elaboration check that no legal size trips, and M13 and M15 run a loop one step past a two-element array, whose extra writes are dropped, so no simulation can catch them. The list writer stays out of the CI mutant run until they are proved equivalent or waived.
- `quad_order_case_gap_overlap_window`: the ordering model case gives the two beats of one quad intervals of 4 and 1 clocks, which the return interface (one interval per quad) cannot carry, so its replay against the order unit stops on a spacing error.
- Not built: the late depth test and the late-Z pending count, incremental render (the list writer stops cleanly on pool exhaustion), abort and the bus-error abort (an abort is handled only while idle), the pass-to-pass ordering of stores and loads, R32F blending, FP16 and FP32 resolve, the unresolved scratch store and load, hierarchical Z.
- Strip binning, MSAA, the other formats, D32F_S8X24, tile loads and the Morton and strip orders pass their unit tests but have no top-level test yet.
- Not built: quad parking and wake, the late depth test and the late-Z pending count, incremental render (the list writer stops cleanly on pool exhaustion), abort and the bus-error abort (an abort is handled only while idle), the pass-to-pass ordering of stores and loads, R32F blending, FP16 and FP32 resolve, the unresolved scratch store and load, hierarchical Z.
- Strip binning and tile loads pass their unit tests but have no top-level test yet. MSAA at 2x and 4x with RGBA8 and RGB10A2, every tile size, the Morton and strip orders and D32F_S8X24 depth are tested at the top level (`top_msaa_2x`, `top_tile_sizes`, `top_limits_images`, `top_msaa_edges`), D32F_S8X24 stencil excepted.
- RAMs are behavioural arrays. The mapping of arrays over 4,096 bits to the ASAP7 macros is not written, so the whole design has not been synthesized (`make synth` does not exist yet) and only `bkn_depth_sum` has been laid out.
- Coverage and the SymbiYosys proofs are not run in CI yet. The list-content property of the list writer is not proved (bounded to 13 clocks only), and the quad ordering properties are bounded only, because the induction invariants were written for the unit before parking. A list writer built with two ways and `FRAME_RESERVE` of 1 hangs (found in the formal simulations); the default sizes are safe, but no parameter check guards it. The mutant table holds 30 deliberate test bugs. CI runs the 23 rows of the units whose own tests all pass (21 caught, 2 waived with their reasons in the table), and the 7 rows of the list writer join once `list_writer_rate` passes.
- `make synth` has not completed. Only `bkn_tile_buffer` has been synthesized with the RAM macros, its timing step did not finish within 15 minutes on the loaded machine, and `bkn_raster` was still in the flow's ABC mapping after an hour. No unit has a timing report from `make synth`, so no path of the full-size design is known to meet 320 MHz except those of `bkn_tri_setup` (flow floorplan step, before the macro mapping). Only `bkn_depth_sum` has been laid out to the end.
- Coverage and the SymbiYosys proofs are not run in CI yet. The list-content property of the list writer is not proved (bounded to 13 clocks only), and the parked-quad bound holds only vacuously until parking lands. A list writer built with two ways and `FRAME_RESERVE` of 1 hangs (found in the formal simulations); the default sizes are safe, but no parameter check guards it. The mutant table holds 30 deliberate test bugs. CI runs the 23 rows of the units whose own tests all pass (21 caught, 2 waived with their reasons in the table), and the 7 rows of the list writer join once `list_writer_rate` passes.
- CI takes about 35 minutes on 8 cores, against the aim of ten.
