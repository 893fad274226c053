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

Built and tested in unit testbenches, not yet at the top level: strip binning, 2x and 4x masks and depth, RGB10A2 and RGBA16F blending, D32F_S8X24, Morton and strip tile orders, tile loads, resolve of UNORM targets.

Not built yet (see Known issues): quad parking and the late depth test, incremental render, abort, pass-to-pass store ordering, R32F blending and FP resolve, hierarchical Z, RAM macro mapping.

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
| `make pnr PNR_TOP=<module> PNR_LIST=<file list>` | OpenROAD layout of one module on ASAP7 |
| `bash .ci/run` | what CI runs: lint, test, elab and mutants |

The software register header is `sw/include/bkn_regs.h`.

## Measured results

| Figure | Target | Measured | Conditions | Make target |
|---|---|---|---|---|
| Binning rate at the top level | 1 triangle/clock | 0.992 triangles/clock, 0.233 write bursts per triangle | 4,000 triangles of at most two 16x16 tiles in mesh order, memory 100 cycles | `make test-top_bin_rate_mesh` |
| Binning rate at the top level, no locality | 1 triangle/clock | 0.177 triangles/clock, 1.544 bursts per triangle | triangles placed uniformly at random over 2,048 tiles | `make test-top_bin_rate` |
| Bin setup and tile overlap | 1 triangle/clock | 1.000 triangles/clock | 1- to 2-tile triangles | `make test-tile_overlap_rate` |
| List writer alone | 1 triangle/clock | 0.966 triangles/clock from the pass start | two-tile triangles on a random walk, memory 100 cycles | `make test-list_writer_rate` |
| Strip flush latency, list writer alone | 320 cycles | max 273, mean 235.6 cycles from the last hit to the strip's lists acknowledged | 60-tile strips, memory 100 cycles | `make test-list_writer_strip_latency` |
| Rasterizer alone, 1x | 13.6 px/clock | 14.22 / 15.06 / 15.29 / 15.31 px/clock (4 per quad) | 16 / 64 / 256 / 1,024-pixel triangles, 16x16 tiles, ready always | `make test-raster_perf_1x` |
| Rasterizer alone, 2x | 13.6 px/clock | 14.46 / 14.96 / 15.18 / 15.24 px/clock | as above | `make test-raster_perf_2x` |
| Rasterizer alone, 4x | 6.8 px/clock | 9.20 / 8.68 / 8.27 / 8.04 px/clock | as above | `make test-raster_perf_4x` |
| Raster rate at the top level | 13.6 px/clock | 1.27 px/clock (0.94 covered samples per clock) | 1x, 32x32 tiles, shader 64 to 256 cycles out of order | `make test-top_raster_rate` |
| Raster rate per triangle size, 32x32 tiles | 13.6 px/clock | 0.83 / 1.07 / 1.46 / 2.03 px/clock (0.48 / 0.79 / 1.25 / 1.85 covered samples per clock) | right triangles of 16 / 64 / 256 / 1,024 pixels, about 64,000 pixels per step on 256 x 256, 1x, shader 64 to 256 cycles out of order | `make test-top_raster_rate_32x32` |
| Raster rate per triangle size, 16x16 tiles | 13.6 px/clock | not measured (wall-clock time-out) | as above with 16x16 tiles | `make test-top_raster_rate_16x16` |
| Return to tile buffer write, unparked quad | 10 cycles | 8 cycles (3 in quad order, 5 in blend) | every beat of the unit tests | `make test-quad_order_random`, `make test-blend_landing` |
| Last return to first store burst | 50 cycles (10 retire + 40 store start) | worst 244, mean 19.2 cycles | 249 tiles, memory 20 cycles | `make test-top_retire_store` |
| Store start after the last retire beat, store unit alone | 40 cycles | at most 23 cycles | 8 tiles of 32x32 finishing within 2 clocks, memory always ready | `make test-resolve_store_together` |
| List reader | (feeds the rasterizer) | 0.619 triangle-tile pairs/clock | 16x16 tiles, mean list 138, memory 100 cycles | `make test-list_reader_rate` |
| Layout of `bkn_depth_sum` on ASAP7 | 320 MHz | routed, 0 DRC, setup slack +48.8 ps, hold slack +50.8 ps, fmax 325 MHz, 15,881 cells | slow and fast corners | `make pnr PNR_TOP=bkn_depth_sum PNR_LIST=rtl/common.f` |

The quad ordering protocol is model-checked in Murphi (`make model`); `doc/ordering_model.rst` gives the models, their sizes and the bound on parked quads. `make formal` proves by k-induction, at a 4x4-pixel tile with 16 tags and 4 credits, that quads retire per position in issue order with none lost or duplicated, that the return channel never blocks, and that tags and credits are conserved, and it proves that the pool allocator never hands out a unit twice. That every hit appears exactly once and in order in its tile's list is checked only to a depth of 13 clocks, which ends before any list completes, and in simulation (`doc/formal.rst`).

## Known issues

Every failing test is listed in `dv/known_failures.txt` with its reason; CI reports them as known failures and does not fail on them.

- `top_pass_discard`: the late depth and stencil test is not built, so quads of a state with `may_discard` or `writes_depth` write no depth.
- `top_raster_rate`: 1.27 px/clock against 13.6. Quad parking is not built, so a quad whose position has an earlier quad pending waits at dispatch for the whole shader latency.
- `top_retire_store`: worst 244 cycles from a tile's last return to its first store burst against 50, because store reads wait behind blend reads of tiles rendering in the same bank.
- `top_order_reverse`, `top_order_credits`, `top_order_wake_run`, `top_order_beat_parked`, `top_raster_rate_16x16`, `top_raster_rate_32x32`: quad parking is not built (0.83 to 2.03 px/clock per triangle size at 32x32 tiles against 13.6, and the 16x16 test runs past its 600 s limit), so no quad is dispatched while an earlier quad at its position is pending, no parking credit is ever used, and a scripted return order that holds the earlier quad cannot start.
- `top_order_discard`, `top_order_random`, `top_order_parked_bound`, `top_order_late_retire`, `top_order_two_target_stencil`: the late depth and stencil test is not built, so late quads write no depth or stencil and discarded pixels are blended.
- `top_order_wake_interval`: needs parking and R32F blending, neither of which is built.
- `list_writer_rate`: the list writer alone bins 0.966 triangles/clock against 1.0. The loss is in its tail cache pipeline.
- `top_bin_rate`: with no locality, triangles need 1.54 write bursts each, and the specification's 16 outstanding writes per manager at 100-cycle latency cap any design near 0.32 bursts per clock. The workload of the binning-rate requirement needs to be stated.
- Not built: quad parking and wake, the late depth test and the late-Z pending count, incremental render (the list writer stops cleanly on pool exhaustion), abort and the bus-error abort (an abort is handled only while idle), the pass-to-pass ordering of stores and loads, R32F blending, FP16 and FP32 resolve, the unresolved scratch store and load, hierarchical Z.
- Strip binning, MSAA, the other formats, D32F_S8X24, tile loads and the Morton and strip orders pass their unit tests but have no top-level test yet.
- RAMs are behavioural arrays. The mapping of arrays over 4,096 bits to the ASAP7 macros is not written, so the whole design has not been synthesized (`make synth` does not exist yet) and only `bkn_depth_sum` has been laid out.
- Coverage and the SymbiYosys proofs are not run in CI yet. The list-content property of the list writer is not proved (bounded to 13 clocks only), and the parked-quad bound holds only vacuously until parking lands. A list writer built with two ways and `FRAME_RESERVE` of 1 hangs (found in the formal simulations); the default sizes are safe, but no parameter check guards it. The mutant table holds 30 deliberate test bugs. CI runs the 23 rows of the units whose own tests all pass (21 caught, 2 waived with their reasons in the table), and the 7 rows of the list writer join once `list_writer_rate` passes.
- CI takes about 35 minutes on 8 cores, against the aim of ten.
