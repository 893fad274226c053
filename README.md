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

- Descriptor ring with the descriptor check, state tables and pass copies. APB4 registers with interrupts and the thirteen performance counters (`top_regs`, `regs_random`, `regs_busy`). The register header `sw/include/bkn_regs.h` is checked against the register table.
- Frame binning: culls (zero area, facing, scissor and render area, no sample in the box), tile box, conservative tile test, large-primitive list, record blocks, list chunks and tile headers in memory.
- Strip binning at every tile size with 1 to 4 tile rows per strip, empty strips, an early TLAST, a large list per strip and beats after the last strip (`top_strip_bin`). A strip's headers are written beside its entries, and its lists are complete once every write of the strip, headers included, has its response. Strips of every tile size and partial strips are acknowledged within 320 cycles with stores running, and stores hold at most 12 write places of a manager from a strip pass's first list write to its last, also when the pass starts while stores of an earlier pass hold every place (`top_strip_sizes_16x16`, `top_strip_sizes_32x16`, `top_strip_sizes_32x32`, `top_strip_partial`, `top_strip_store_places`).
- The triangle stream takes a pass's beats only once the pass can bin them (its descriptor checked and its state table loaded) and, in strip binning, a strip's beats only once list writer domain slots are reserved for it and the strip after it, so the strip latency never includes a pass start or the rendering of earlier strips: a strip pass posted right after reset, right after an abort, on an idle block and behind two frame passes that hold both pass copies, and 64 strips binned far ahead of rendering (`top_strip_start_idle`, `top_strip_start_queued` and its `_b` to `_d` scenes, `top_strip_latency_restart`, `top_strip_far_ahead`, `top_strip_far_ahead_depth`, `bin_setup_stream_rule`, `bin_setup_strip_slots`).
- Rendering with exact edge functions and the top-left rule, the fused FP32 depth interpolation, early depth and stencil with every function and operation, quads to the shader array with the primitive side channel, in-order retire, blending with every factor and equation, write masks, fast clear and tile store.
- Quads of disjoint coverage: a quad whose sample mask misses the coverage of the 1 to 16 quads pending at its position takes no credit and retires as soon as its beats return, and a retire in turn passes the whole run of tickets retired early in the same clock (`top_order_disjoint`, `top_order_reverse_masks` with 64 quads at one position newest first, overlapping and disjoint, `top_order_mixed`, `top_retire_latency_independent`, `top_order_late_retire_independent`, and the order unit's tests of the review cases R3-1 and R3-5).
- Quad parking: a quad that finds an earlier quad pending at its position and meets its coverage takes parking credits and is parked in its lane until its predecessor has retired, dispatch stalls only when the credits run out, and woken quads retire within the specification's bound (`top_order_reverse` with 64 quads at one position returned newest first, `top_order_credits`, `top_order_wake_run`, `top_order_wake_interval`, `top_order_beat_parked`, `top_order_parked_bound`).
- The late depth and stencil test for states that discard or write depth, on the first beat of a quad, with the kept mask for its other beats, the late-Z pending count and the demotion of early quads behind a late one at 1x, 2x and 4x (`top_pass_discard`, `top_discard_d32f`, `top_order_discard`, `top_order_random`, `top_order_late_retire`, `top_order_two_target_stencil`, `top_late_msaa`). A tile whose every fragment is discarded is among them. Every quad with no earlier quad pending reaches the tile buffer within the specification's 10 cycles (`top_retire_latency`).
- The register block with its performance counters checked pass by pass against counts made at the ports, through a frame, a strip, a rejected descriptor, pool exhaustion, a bus error and a return-rule abort (`top_regs_counters`), with PERF_HITS counting tile-list and large-list entries (`top_perf_hits_large`). STATUS.ABORTING reads 1 from the clock after every abort trigger, CTRL.ABORT busy or idle, SLVERR and DECERR on each stream kind and manager and each return-rule break, until ABORT_DONE can be read (`top_aborting_status`). A tile's store starts within 40 cycles of its last retire under the review case R2-6 conditions (`top_retire_store_busy`).
- 2x and 4x MSAA, every tile size and tile order, a triangle at the coordinate limits at every tile size and sample count, and slivers and fans on tile boundaries at 2x and 4x (`top_msaa_2x`, `top_msaa_4x`, `top_tile_sizes`, `top_tile_orders`, `top_limits_images`, `top_msaa_edges`).
- Every colour format (RGBA8, RGB10A2, RGBA16F, R32F blended in FP32), up to four targets, FP16 and FP32 resolve, and D32F_S8X24 (`top_formats_color`, `top_targets_four`, `top_depth_d32f`).
- A linear or blocked layout for each target and for depth. A blocked surface is stored and loaded in whole 256-byte granules of 8 beats, with linear and blocked surfaces mixed in one pass and in incremental render (`top_layout_linear`, `top_layout_blocked`, `top_layout_incremental`, `top_layout_incremental_linear`, `top_layout_incremental_formats`, `top_layout_incremental_linear_formats`, `resolve_store_blocked`, `resolve_store_blocked_mixed`).
- Hierarchical Z: a minimum and maximum per 8x8 block of each tile slot, kept from per-quad ranges, rejects a block wherever the specification's conditions hold, at every depth function, both depth formats and every sample count, also in the third block column and row of a rasterizer window (`top_hiz`, `top_hiz_bounds`, counted exactly against the edge functions).
- Store start within 40 cycles also for a pass whose every colour target is discarded, with late-tested quads in the bank, because depth and stencil store reads have their own copy of the RAM (`top_retire_store_depth`, `top_store_start_depth`, `top_store_start_depth_write`). A store engine starts no burst of a pass copy while 64 of its bursts wait for their acknowledgement (`tile_load_scratch`, `resolve_store_held_acks`).
- Passes with new modes back to back, one starting while the previous one stores (`top_pass_modes`, and `top_pass_change` and `top_hiz_pass_change`, where the second pass dispatches while quads of the first are in flight or its tiles store, with hierarchical Z on in both passes or off in one), and loads and stores of a pass held behind the previous pass's stores when their target or depth regions overlap (`top_pass_overlap`).
- Abort of every started pass by CTRL.ABORT in mid-binning, mid-render and mid-store and with two passes in flight, by SLVERR or DECERR on each stream kind of either manager, and by a return beat that breaks the interval or reserved-clock rule or comes in its quad's dispatch clock, each followed by a pass bit for bit (`top_abort`, `top_abort_bus`, `top_return_dispatch_clock`, `top_return_dispatch_clock_b`).
- Incremental render: a segment ends when the pool runs out and binning resumes with the interrupted triangle's record written again, in frame and strip binning (`list_writer_exhaust`, 44 segments, `list_writer_exhaust_strip`, 85 segments), tiles are stored unresolved to scratch and loaded back (`resolve_store_segments`), and a segment renders only the tiles with entries in its headers and the tiles inside its large primitives' tile box (`tile_sched_segments`, `tile_sched_random`). At the top level, frame binning matches the unbroken pass bit for bit when the pool runs out inside a triangle's hits and among small triangles, at 1x and 4x with both depth formats and large primitives in the segments (`top_incremental`, `top_incremental_4x`, `top_incremental_4x_records`, `top_incremental_split`, `top_incremental_hits`), and strip binning ends a segment of a strip that alone exhausts the pool (`top_incremental_strip`).
- Reset in mid-traffic in every mode, with an access in the first clock after reset (`top_reset_modes`, `top_reset_traffic`, `top_reset_first_cycle`). Resets of one to four clocks while binning, while rendering with list reads, loads, stores and quads in flight, and with requests held inside the block by AWREADY and ARREADY low, and a power-up reset of one edge, after which nothing leaves the block until a pass is posted (`top_reset_one_edge`, `top_reset_two_clocks`, `top_reset_three_clocks`, `top_reset_four_clocks`, `top_reset_power_up`, `top_reset_power_up_other_state`, `top_reset_power_up_two_edges`). Every unit takes its reset from a flop of its own, so all units enter and leave reset at the same edge.
- Separate colour and depth-stencil tile slots, each kind allocated by its own footprint. A tile opens with one of each, gives its depth-stencil slot back once its end has passed the early depth test, no late-tested quad of it is pending and its depth is stored or discarded, and its colour slot once its store has read it out (`top_slots_small`, `top_slots_incremental`, `top_slots_pass_change`, with late-tested quads last in every tile, depth stored, discarded and loaded, hierarchical Z on and a pass change, and `tile_sched_random`, `tile_sched_layouts`).
- Interleaved open tiles: the list reader keeps up to 16 tiles open, takes one item of each per turn in its own submission order, admits a tile only once its slot is ready, and ends and stores tiles in the order their lists end (`top_open_long_list`, `top_open_footprint`, `top_open_large`, `top_open_strip`, `top_open_abort`, `top_open_layout_change`, `top_open_load_wait`, and the list reader's unit tests).
- Many tiles queued behind the open ones: incremental render with every tile of the later segments loading, a pass whose loads wait for the previous pass's stores over 288 tiles, CTRL.ABORT with hundreds of tiles queued and a pass change while the old pass's lists are still being read, each bit for bit (`top_readahead_incremental`, `top_readahead_load_wait`, `top_readahead_abort`, `top_readahead_pass_change`).
- A lane of the early depth test whose quads all fail still sends a marker at least every 64 primitive tokens, so dispatch never waits for it (`top_failed_lanes`, `zs_markers`, `quad_order_idle_lane_wide`).
- Store reads of two words per lane and clock: a second colour store read port per lane, words of slots of two or more parts interleaved over pairs of parts, and store engines that read both lane pairs of a granule at once (`tile_buffer_ports`, `resolve_store_*`).

Every part of the revision of the architecture for the raster rate and the strip latency is built. The strip flush follows the budget in the specification (dirty-line cap of 10 per manager, headers beside the entries, the next strip held until the last flush write is launched, stores capped at 12 places while the pass's list writes go out), but the budget's first step does not hold at the top level (see Known issues).

## Running

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with `softfloatpy` (pip), a C compiler, and for `make model` the Debian package `rumur`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/bkn_top.f` and `rtl/common.f` |
| `make elab` | Yosys `read_slang` of `bkn_top`: no latch, loop, undriven or multiply driven net |
| `make test` | every unit test, top-level test and model check, then `N passed, N failed` |
| `make test-<name>` | one test (names from `make list-tests`) |
| `make formal` | SymbiYosys proofs, two at a time, each with its own time limit (`doc/formal.rst`) |
| `make coverage` | the tests in coverage builds, then line and branch coverage of `rtl/` per unit against 90% and every cover point of the test plan (`COVERAGE_TESTS` names a subset) |
| `make coverage-report` | the coverage check alone, over the data of the last run made with `VTEST_COVERAGE=1` |
| `make model`, `make model-neg` | Murphi models of the quad ordering protocol, and the variants that must fail |
| `make mutants` | deliberate one-line test bugs from `dv/mutants/mutants.tsv` |
| `make synth` | OpenROAD flow synthesis of every unit of `bkn_top` at full size on ASAP7, with RAMs on the register file macros, and timing before placement (`doc/implementation.rst`) |
| `make pnr PNR_UNITS="<module> ..."` | OpenROAD layout of each unit on ASAP7, one at a time, then `make pnr-report` |
| `make pnr-report PNR_UNITS="<module> ..."` | cells, area, utilization, routed nets, router DRC violations and the worst setup and hold slack at both corners of each finished layout; a missing report or figure fails |
| `make netlist-reset NETLIST_UNIT=<module>` | the unit's layout or synthesis netlist in Icarus, started from X, must leave reset with every control output known |
| `bash .ci/run` | what CI runs: lint, test, elab and mutants |

The software register header is `sw/include/bkn_regs.h`.

## Measured results

| Figure | Target | Measured | Conditions | Make target |
|---|---|---|---|---|
| Binning rate, mesh order | 1 triangle/clock | 0.999 triangles/clock | 4,000 triangles of at most two 16x16 tiles in mesh order, memory 100 cycles | `make test-top_bin_rate_mesh` |
| Binning rate, scattered | 1 triangle/clock | 0.194 triangles/clock, 40.3% of the bound R_lists 0.482 that the model's lists allow | 4,000 triangles of at most two 16x16 tiles placed at random over 2,048 tiles, memory 100 cycles | `make test-top_bin_rate` |
| Binning rate, strip binning | 1 triangle/clock | 0.871 triangles/clock | strips of 4 tile rows in mesh order, memory 100 cycles | `make test-top_strip_rate_mesh` |
| Binning rate, strip binning with stores | 1 triangle/clock | 0.872 triangles/clock with every tile discarded, 0.647 with RGBA8 and D24S8 stored | 4,000 mesh triangles at 1024 x 512, memory 100 cycles | `make test-top_strip_rate_mesh_stores` |
| Bin setup and tile overlap | 1 triangle/clock | 1.000 triangles/clock | 1- to 2-tile triangles | `make test-tile_overlap_rate` |
| List writer alone | 1 triangle/clock | 0.994 triangles/clock from the pass start | two-tile triangles on a random walk, memory 100 cycles | `make test-list_writer_rate` |
| Strip latency | 320 cycles | worst 371, mean 341.5 cycles over 8 strips | 60-tile strips, memory 100 cycles, the renderer loading and storing, dirty-line cap 10 per manager | `make test-top_strip_latency` |
| Strip latency after a reset and after an abort | 320 cycles | 172 and 177 cycles, after the power-up reset and after an abort alike | strip pass of two 60-tile strips of three one-tile triangles posted right after reset or ABORT_DONE, memory 100 cycles | `make test-top_strip_latency_restart` |
| Strip latency of a pass posted on an idle block | 320 cycles | 172 and 177 cycles after reset, on a block idle for 6,000 clocks and after an abort, the pass opening to the stream 366 clocks after its RING_TAIL write | as above, beats offered from the RING_TAIL write on | `make test-top_strip_start_idle` |
| Strip latency of a pass posted behind two frame passes | 320 cycles | 252 to 317 cycles in three scenes, 322 and 329 in `top_strip_start_queued` | two 128 x 128 frame passes of 150 random triangles, then the strip pass, beats offered right behind the second frame pass's TLAST | `make test-top_strip_start_queued` |
| Strip latency, binning far ahead of rendering | 320 cycles | worst 198, mean 161.5 cycles over 64 strips (206 and 175.1 with six triangles per strip and D24S8 stored) | 64 strips of 60 tiles offered back to back, RGBA8 stored linear | `make test-top_strip_far_ahead` |
| Strip latency, empty tail | 320 cycles | worst 225 cycles | a strip whose tiles 28 to 59 are empty while the next strips end 3,000 clocks late, from the end_of_strip handshake to the last B response, header granules included | `make test-top_strip_empty_tail` |
| Strip latency, largest strips | 320 cycles | worst 224 / 234 / 240 cycles at 16x16 / 32x16 / 32x32, every held end with 12 store places held | the largest strip of each tile size, stores filling the places the cap allows | `make test-top_strip_largest` |
| Strip latency, strip end beside a last retire | 320 cycles | worst 226 cycles, closest distance 2 clocks over 6 rounds | 60-tile strips, 16x16 tiles, target and depth loaded and stored | `make test-top_strip_retire_clock` |
| Strip latency, many hits in flight at the end | 320 cycles | worst 1,424, mean 1,326.5 cycles over 4 strips | 12 triangles of 24 to 30 tiles right before every end_of_strip | `make test-top_strip_held_end` |
| Strip flush latency, list writer alone | 320 cycles | max 262, mean 232.3 cycles | 60-tile strips, memory 100 cycles, from the last hit accepted | `make test-list_writer_strip_latency` |
| Rasterizer alone, 1x | 13.6 px/clock | 14.23 / 15.09 / 15.32 / 15.33 px/clock (4 per quad) | 16 / 64 / 256 / 1,024-pixel triangles, 16x16 tiles, ready always | `make test-raster_perf_1x` |
| Rasterizer alone, 2x | 13.6 px/clock | 14.48 / 14.99 / 15.20 / 15.25 px/clock | as above | `make test-raster_perf_2x` |
| Rasterizer alone, 4x | 6.8 px/clock | 9.22 / 8.70 / 8.30 / 8.05 px/clock | as above | `make test-raster_perf_4x` |
| Raster rate at the top level, 1x | 13.6 px/clock | 2.77 px/clock, 1.0 open tiles and 26.8 parking credits in use | 32x32 tiles, 16- to 1,024-pixel triangles, shader 64 to 256 cycles out of order, colour and depth stored linear, memory 100 cycles | `make test-top_raster_rate` |
| Raster rate at the top level, 2x | 13.6 px/clock | 2.05 px/clock | as above at 2x | `make test-top_raster_rate_2x` |
| Raster rate at the top level, 4x | 6.8 px/clock | 1.16 px/clock | as above at 4x | `make test-top_raster_rate_4x` |
| Raster rate per triangle size, 32x32 tiles | 13.6 px/clock | 4.61 / 4.49 / 3.47 / 4.57 px/clock | right triangles of 16 / 64 / 256 / 1,024 pixels on 256 x 256 pixels | `make test-top_raster_rate_32x32` |
| Raster rate per triangle size, 16x16 tiles | 13.6 px/clock | 3.54 / 2.78 / 2.73 / 2.90 px/clock | as above at 16x16 tiles | `make test-top_raster_rate_16x16` |
| Raster rate, mixed scene at the target's conditions | 13.6 px/clock (6.8 at 4x) | 7.52 px/clock at 1x (5.10 with linear targets), 4.65 at 2x, 2.44 at 4x; 4.8, 2.4 and 1.0 open tiles | the `top_raster_rate` scene, 32x32 tiles, colour blocked and stored, depth discarded, shader 64 to 256 cycles, memory 100 cycles | `make test-top_raster_mixed`, `make test-top_raster_mixed_2x`, `make test-top_raster_mixed_4x` |
| Raster rate, meshes | 13.6 px/clock | 10.49 / 12.83 / 12.32 / 11.74 px/clock at 16x16 tiles, 9.54 / 12.25 / 13.94 / 14.99 at 32x32 | meshes of 16- / 64- / 256- / 1,024-pixel triangles over the render area, 1x, colour blocked and stored, depth discarded | `make test-top_raster_mesh_16x16`, `make test-top_raster_mesh_32x32` |
| Raster rate, random triangles | 13.6 px/clock | 6.31 / 11.59 / 9.34 / 7.01 px/clock at 16x16 tiles, 8.36 / 11.86 / 10.15 / 10.37 at 32x32 | random 16- to 1,024-pixel triangles at depth complexity 2, 1x, as above | `make test-top_raster_random_16x16`, `make test-top_raster_random_32x32` |
| Raster rate, separate slots case | 13.6 px/clock | 10.42 / 10.00 px/clock, 5.7 and 5.0 open tiles | meshes of 64- / 256-pixel triangles, 2x, 16x16 tiles, RGBA8 blocked and stored, D24S8 discarded | `make test-top_slots_rate_2x` |
| List reader | 0.85 pairs/clock for 16-pixel triangles at the raster target | 0.826 triangle-tile pairs/clock | 8x8 tiles of 16x16, mean list 138, memory 100 cycles, 32 reads per manager | `make test-list_reader_rate` |
| List reader, scattered triangles | 0.85 pairs/clock for 16-pixel triangles at the raster target | 0.405 triangle-tile pairs/clock, 2.35 entries per record group | 16x16 tiles of 16x16, one or two neighbouring tiles per triangle, mean list 35.4, memory 100 cycles, 32 reads per manager | `make test-list_reader_rate_random` |
| Return to retire beat, unparked quad, order unit | 3 of the 10 cycles | 3 cycles | 24,947 beats | `make test-quad_order_random` |
| Return to tile buffer, unparked quad, top level | 10 cycles | worst 8 cycles for early quads (487) and for late quads (507), last return to last colour write | 256 x 256, 1x RGBA8, early and late states, random return order | `make test-top_order_late_retire` |
| Return to tile buffer write, blend and late test alone | 10 cycles with the order unit's 3 | 5 cycles in blend, also for blended R32F; the late test's last depth write 6 cycles after the beat (the second depth word of a 4x quad), so 9 with the order unit | every format; late quads of one to four beats at 1x, 2x and 4x, D24S8 and D32F_S8X24, 2,000 quads per phase | `make test-blend_r32f`, `make test-zs_late_random` |
| Retire latency at the top level, unparked quad | 10 cycles from the last return to the tile buffer | worst 9 cycles at 1x, early and late alike; 10 at 4x for early independent quads | one and four RGBA8 targets, D24S8, shader 1 to 256 cycles in random order, last return to the colour write of the quad's last beat | `make test-top_retire_latency` |
| Parked quad, ready to retire pipeline | 64 x (p + 1) + 6 clocks | worst 23 clocks (one beat ahead), least slack 48 clocks | 1,775 parked beats in two steps | `make test-top_order_parked_bound` |
| Store start | 40 cycles from the later of the last retire and the tile end at the order unit | worst 32, mean 19.1 cycles (last return to first burst: worst 35 against 50), measured while the store requests still had a skid buffer | random triangles, 16x16 tiles, memory 20 cycles | `make test-top_retire_store` |
| Store start, depth only | 40 cycles | worst 22 (D24S8) and 26 (D32F_S8X24) cycles, means 15.0 and 19.0 | every colour target discarded, depth stored, 16x16 tiles, memory 20 cycles | `make test-top_retire_store_depth` |
| Store start, two tiles on one clock | 50 cycles from the last return | worst 31 cycles | two 32x32 tiles, 1x and 4x RGBA8, 1x RGBA16F, memory 20 cycles | `make test-top_store_together` |
| Store start, review case R2-6 | 40 cycles | worst 19 cycles, mean 16.0 over 64 tiles; two tiles on one clock while others render: worst 17 | full 16x16 tiles blended, four lanes busy, tiles of one bank rendering, memory 20 cycles | `make test-top_retire_store_busy` |
| Resolve and store rate | 8 px/clock | 7.07 to 7.45 px/clock for the 32-bit formats drawn (7.47 for tiles only cleared), 6.98 at 2x and 6.73 at 4x for RGBA16F | every format at 2x and 4x, 16x16 tiles, memory 20 cycles, always ready | `make test-top_resolve_rate` |
| Resolve and store rate, tiles only cleared | 8 px/clock | 7.47 px/clock for RGBA8, RGB10A2 and R32F, 7.03 (2x) and 6.90 (4x) for RGBA16F | 16x16 tiles, 128 x 128, memory 20 cycles, always ready | `make test-top_resolve_rate_cleared` |
| Resolve and store rate, 32x32 tiles | 8 px/clock | 14.37 to 15.21 px/clock for the 32-bit formats, RGBA16F 5.34 (2x) and 5.28 (4x) drawn, 5.34 and 5.41 only cleared | 32x32 tiles, 128 x 128, memory 20 cycles, always ready | `make test-top_resolve_rate_32x32` |
| Layout of `bkn_regs` on ASAP7 | 320 MHz | routed, 0 DRC, setup slack +890.6 ps (slow) and +1130.2 ps (fast), hold slack +13.9 ps (slow) and +15.5 ps (fast), 6,208 cells, 797.9 um2 at 49.2% | slow and fast corners, port delays of half the period (maximum) and the hold budget of 1% (minimum) | `make pnr PNR_UNITS=bkn_regs` |
| Layout of `bkn_cmdq_abort` on ASAP7 | 320 MHz | routed, 0 DRC, setup slack +1350.9 ps (slow) and +1466.0 ps (fast), hold slack +12.7 ps and +22.6 ps, 98 cells | as above | `make pnr PNR_UNITS=bkn_cmdq_abort` |
| Layout of `bkn_depth_sum` alone on ASAP7 (a common block inside four units) | 320 MHz | routed, 0 DRC, hold slack +33.5 ps and +22.8 ps, setup slack -472.3 ps (slow) from the input `i_dx[14]`, +634.0 ps (fast), 15,983 cells | as above, which gives its inputs half the period although every unit drives them from a register | `make pnr PNR_UNITS=bkn_depth_sum` |
| Layout of `bkn_tile_overlap` on ASAP7, up to global route | 320 MHz | setup slack +955.7 ps (fmax 461 MHz) after global route, no hold violation after repair, 82,460 cells; detailed routing was stopped at 17 GB | slow corner | `make pnr PNR_UNITS=bkn_tile_overlap` |
| Layout of `bkn_tile_load` on ASAP7, up to global route | 320 MHz | setup slack +11.4 ps, no hold violation after global route, 27,467 instances at 10% utilization (6,457 ports); detailed routing ended by the memory limit at 50% | slow and fast corners, port delays 30% (an earlier revision) | `make pnr PNR_UNITS=bkn_tile_load` |
| Layout of `bkn_cmdq` on ASAP7, up to global route | 320 MHz | after global route (read from its database with OpenSTA by hand) setup slack +361.2 ps (slow) and +866.1 ps (fast), hold slack +33.9 ps and +26.4 ps, no overflow, 27,358 cells at 25% utilization; detailed routing was ended by the memory limit at 9.9 GB, halfway through its first pass | slow and fast corners, port delays of half the period (maximum) and 5% (minimum) | `make pnr PNR_UNITS=bkn_cmdq` |
| Timing of each unit before placement, port delays of half the period, paths from the reset input not timed because its net is not buffered before placement | 320 MHz | passing: `bkn_regs` +1072.8 ps (before its PREADY and IRQ change, laid out since), `bkn_tile_overlap` +968.6, `bkn_cmdq` +875.6, `bkn_bin_setup` +856.1, `bkn_tri_setup` +523.6, `bkn_hiz` +491.8, `bkn_zs_late` +302.0, `bkn_raster` +237.5; failing: `bkn_mem_port` -1262.5 (4 endpoints, input to output paths of the store requests: `i_strip_binning` to `o_store_wr_req_ready`, and `i_store_wr_data_valid` and `i_m1_axi_wready` to `o_store_wr_data_ready`), `bkn_quad_dispatch` -124.8 (4 endpoints, `i_quad_ready` to `o_issue_valid`), `bkn_list_writer` -316.0 (between flops, before the background clear of its tail table; the run of this RTL was stopped at the 1,500 s limit), `bkn_blend` -350.9 (137 endpoints, tile-buffer read data through the last-write merge into the R32F alignment), `bkn_zs_lane` -785.4 and `bkn_zs` -813.7 (tile-buffer read data through the early test to the hierarchical-Z report); not timed on this RTL: `bkn_quad_order`, `bkn_resolve_store` and `bkn_tile_buffer` (ABC reached the 6 GB memory limit), `bkn_tile_sched`, `bkn_tile_load` and `bkn_list_reader` (`doc/implementation.rst`) | slow corner, full size, RAMs on macros, each unit alone, pre-placement buffering | `make synth`, `syn/synth.sh <unit>` |

Mutants: `dv/mutants/mutants.tsv` holds 32 deliberate one-line test bugs (30 drawn, and 2 brought back as M36 and M37 on the lines that now do the jobs of M07 and M14, whose lines were rewritten), and CI runs every row. None is waived. In the last CI run 29 rows were killed by unit tests, among them M01 by `bin_setup_wide_boxes` and M06 by `list_reader_large`, and 3 (M09, M13, M15) were proved equivalent with eqy (`dv/formal/eqy/`). eqy, sby, yosys-smtbmc and Bitwuzla are not Debian packages: CI finds them on PATH, and a row that cannot be proved counts as not run.

The quad ordering protocol, with quads of disjoint coverage, the pass of the retire ticket over a run of early retires and the early give-back of credits, is model-checked in Murphi (`make model`, and `make model-neg` for the variants that must fail, among them the review cases R3-1 and R3-5); `doc/ordering_model.rst` gives the models, what each leaves out and the bound on parked quads. `make formal` proves, at a 4x4-pixel tile with 2 tile slots, 16 tags and 4 parking credits, that one lane of the order unit with its parking never flags or drops a legal return beat, retires quads per position in issue order with none lost or duplicated, sends every beat once and in its quad's turn, retires a quad without credits within 10 clocks and a parked quad within 272 clocks of its turn, and returns each quad's credits once (k-induction, `formal_order_lane` and `formal_order_lane_bound`). These proofs leave out independent quads, which are checked to 16 clocks in the lane (`formal_order_lane_independent`) and to 17 clocks with dispatch (`formal_quad_order`, which covers a ticket walk of 8 clocks), and in simulation. Every cover task reaches all its points, the dispatch and order points over three tasks. The pool allocator never hands out a unit twice, for every reachable state and with segment ends allowed (`formal_list_writer_pool`); in the whole list writer with segment ends the same properties are bounded to 14 clocks (`formal_list_writer_segments`). That every hit appears exactly once and in order in its tile's list is checked to a depth of 13 clocks, which reaches no completed list, and in simulation. The proofs are not run in CI. Every one of the 14 tasks passed on the RTL of this revision, run in groups of two at a time beside simulation builds rather than as one `make formal`: the four `quad_order` tasks in 224 to 403 s each, `formal_list_writer_pool` in 62 s and its cover in 4 s, and the lane and list writer tasks on the same files in the branches that changed them (`doc/formal.rst`). The order lane proofs' environment never returns a beat in its quad's dispatch clock, so that rule is checked by an assertion in the lane and by simulation only.

## Known issues

A test that misses a target of the specification, and fails no other check, is listed in `dv/known_failures.txt` with the figures it misses and the reason. CI reports it as a known failure only while those figures are its only failures (verification document, section CI).

- Binning rate with scattered triangles: 0.194 triangles per clock against 1 (`top_bin_rate`). The reference model's lists of that scene need 1,912 chunks and 286 record blocks, at least 2,484 write bursts of 12,224 beats for 4,000 triangles. At a memory latency of 100 and 16 write places per manager, the specification's Binning rate section bounds any list writer to 0.482 triangles per clock for them, because the 5,684 hits leave 2.8 entries per tile on average, far short of the 13 per chunk that one triangle per clock needs. The block reaches 40.3% of that bound. It issues 1.54 write bursts per triangle, of 2.6 beats on average, against the 0.62 that the lists need.
- List reader: 0.826 triangle pairs per clock in mesh order (`list_reader_rate`) and 0.405 with scattered triangles (`list_reader_rate_random`), against the 0.85 that 16-pixel triangles need at the raster target, both with the memory port's 32 reads per manager modelled. Scattered triangles give record groups of 2.35 entries, each with its own ID read, and the ID beats and records 8 to 13 of every record block lie on manager 1, so the 32 read places of that manager bind (Microarchitecture, Read bound with scattered triangles).
- Raster rate at the top level is below its target in almost every scene. In the target's conditions (blocked colour stored, depth discarded) the mixed scene gives 7.52 px/clock at 1x, 4.65 at 2x and 2.44 at 4x, with 4.8, 2.4 and 1.0 tiles open (`top_raster_mixed`, `top_raster_mixed_2x`, `top_raster_mixed_4x`). Meshes give 9.5 to 12.8 px/clock, and reach 13.94 and 14.99 with 256- and 1,024-pixel triangles at 32x32 tiles. Random triangles at depth complexity 2 give 6.3 to 11.9. With linear targets and depth stored (`top_raster_rate`, 2.77 px/clock) all 16 write places of each manager are taken in 98.7% of the clocks. Most often no quad is there to dispatch. At 4x with 32x32 tiles no pair is offered in 95.3% of the clocks, both depth-stencil slots are always taken, and the next tile's first pair comes a mean of 266 clocks after a list ends, because each tile reads its header, chunk and records only once it has its slots; reading tiles ahead of their slots is not built. With 16-pixel triangles the list reader binds (above). At depth complexity 2 above 16 pixels the 128 parking credits bind. With 1,024-pixel triangles most depth-stencil slots in use belong to tiles merged but still waiting in the list reader's item queue behind credit stalls, so only about 2.4 tiles interleave.
- Strip latency: worst 371 cycles (mean 341.5) against 320 (`top_strip_latency`), and 358 to 360 cycles in `top_strip_latency_cases`. The flush budget in the specification counts from the `end_of_strip` beat reaching the list writer, but for about 125 cycles after its handshake the triangles still in bin setup and tile overlap reach the list writer only as binning write places free. Flush priority from the stream handshake is not built, and a binning write already in the memory port's input buffer is not raised to flush priority when its strip ends. With 12 triangles of 24 to 30 tiles right before every `end_of_strip` the latency is 1,424 cycles (`top_strip_held_end`), because nothing bounds the hits in flight between the stream port and the list writer, and the budget assumes at most 4 hits per manager in flight at the end. A strip pass posted behind two frame passes takes up to 329 cycles in one of four scenes (`top_strip_start_queued`), after its pass has opened and with the second frame pass storing beside it; the cause has not been analysed. A segment that pool exhaustion ends takes the next domain slot without a reservation, so the strips after it can wait for that segment's render, and strips that an early TLAST ends empty open one by one through the four slots; the specification gives the strip latency for neither.
- STATUS.FETCHING: the specification sets it while a descriptor or its state table is being read, but the command queue shows it from the fetch start until the pass opens, also while a fetched pass waits for the previous one to finish binning and while unused state IDs are filled. This was found by reading the RTL and is not covered by a test.
- Strip binning runs at 0.871 triangles per clock against 1 (`top_strip_rate_mesh`), because the next strip's writes wait until the ended strip's last write has been launched and write-backs under the dirty-line cap stall the update stage. With RGBA8 and D24S8 stored while later strips bin it gives 0.647 (`top_strip_rate_mesh_stores`), which has not been analysed.
- Resolve rate against 8 px/clock: 7.07 to 7.45 for the 32-bit formats drawn, 6.98 (2x) and 6.73 (4x) for RGBA16F at 16x16 tiles (`top_resolve_rate`), 7.47 with tiles only cleared (7.03 and 6.90 for RGBA16F, `top_resolve_rate_cleared`), and at 32x32 tiles RGBA16F 5.28 to 5.41 while the 32-bit formats reach 14.4 to 15.2 (`top_resolve_rate_32x32`). A 16x16 slot of a 4-byte format at 2x or 4x lies in one part RAM, so its second store port is always refused and each engine takes two clocks a beat. The two engines then read exactly 8 px/clock, and every clock without a read is lost (about 2.3 clocks per cleared tile while a new slot settles). RGBA16F at 8 px/clock needs a beat on both store data channels in every clock, and a channel waits while the other engine's burst holds the same manager. Spreading every slot over a pair of parts is not built.
- Proofs: the order lane proofs run at 2 tile slots. Independent quads are left out of the induction proofs (with them the invariants, which assume in-order retire, fail at once) and are checked to 16 clocks in the lane and 17 with dispatch. The dispatch unit's issue rules are bounded to 17 clocks. The list contents are bounded to 13 clocks, which reach no completed list, and assume that no segment ends; a watched-tile proof is not written. The list writer's pool properties with segment ends are bounded to 14 clocks, which reach no chunk handed out after a segment end (`doc/formal.rst`).
- Timing at 320 MHz before placement (`make synth`, `doc/implementation.rst`): `bkn_mem_port` fails by 1262.5 ps on four paths from an input straight to an output of its store requests (`i_strip_binning` through the strip store-place check to `o_store_wr_req_ready`, and the store data valid and `i_m1_axi_wready` to `o_store_wr_data_ready`), which need a register between the store engines and the memory port that does not hide a new tile's first burst; `bkn_blend` fails by 350.9 ps on 137 endpoints (tile-buffer read data through the last-write merge into the R32F alignment, a path the old R32F rounding miss hid), `bkn_list_writer` by 316.0 ps between flops (the cache's first-stage tile through the victim choice to the tail-table write address, measured before its tail table was cleared in the background; the run of the current RTL did not finish within its 1,500 s limit), `bkn_quad_dispatch` by 124.8 ps on `i_quad_ready` to `o_issue_valid` (removing it needs the order unit to take the issue notice a clock later, with same-clock forwarding in its tag table), and `bkn_zs_lane` and `bkn_zs` by 785.4 and 813.7 ps (tile-buffer read data through the early test to the hierarchical-Z report). An early lane that registers its read words before the test timed at -52.1 ps alone and +727.3 ps inside `bkn_zs`, but with it a late quad of disjoint coverage reached the tile buffer 13 cycles after its last return (`top_retire_latency_independent`), so it is not in this revision. `bkn_quad_order`, `bkn_resolve_store` and `bkn_tile_buffer` could not be synthesized within the flow's 6 GB memory limit for ABC, and `bkn_tile_sched`, `bkn_tile_load` and `bkn_list_reader` have no run on this RTL. `bkn_quad_order` did synthesize in the layout flow at 573,277 cells (120,142 um2) on the revision before its dispatch-clock check; its layout was stopped before placement, because routing at that size is far beyond the machine's memory.
- Layout: on this revision `bkn_regs` and `bkn_cmdq_abort` are laid out to the end and pass at both corners, and their netlists pass `make netlist-reset`. `bkn_depth_sum`, laid out alone, misses setup by 472.3 ps from an input port, because the units' port delays give its inputs half the period (`doc/implementation.rst`). `bkn_mem_port` (59,120 cells after the layout flow's synthesis), `bkn_bin_setup`, `bkn_list_writer` and `bkn_quad_order` (573,277 cells) and every other unit are not laid out, because detailed routing of 27,000 cells and more has ended at the machine's memory limit: `bkn_cmdq` (27,358 cells, global routing with positive slack at both corners at minimum port delays of 5%, detailed routing ended at 9.9 GB in two attempts), and `bkn_bin_setup`, `bkn_tile_overlap` and `bkn_tile_load` on earlier revisions. `bkn_tile_sched` (one attempt, on the revision before this one, whose RTL of that unit this revision does not change) stopped in clock tree synthesis: hold repair reached the resizer's buffer limit after 4,881 buffers with -103.6 ps left, on flops loaded straight from input ports (`header_base_r`, `u_hold.stage_base_r`), whose minimum input delay of 1% of the period does not cover the insertion delay of the unit's clock tree. No unit is laid out at a reduced size, and `bkn_top` has no size parameters to reduce it, so `make netlist-reset` on `bkn_top` fails (no netlist). The reset flops in `bkn_top`, one per unit, are therefore not placed or timed in a layout, and a flat synthesis of `bkn_top` would merge them (Yosys merges flops with the same input). The RAM macros' collision rule (a read of the word being written returns the old word) is assumed, because their LIB states none.
- CI run time: the last complete `.ci/run`, in a clean clone with an empty HOME on eight cores, on the revision before the last change to `top_strip_retire_clock`, took 32.7 minutes (make test 1,642 s, then the mutants), just over the 30-minute aim, and counted 309 checks passed, 1 failed and 25 known failures, with all 32 mutant rows killed (3 proved by eqy) and none waived. The failure was `top_strip_retire_clock`, whose aim of the end_of_strip beat at the last retire overshot from round to round (4, 3, 5, 4 and 4 clocks apart against 2) after the stream rules shifted its timing. Its aim now halves its step after an overshoot, and it passes in its own run (0 clocks apart in the sixth round); no full `.ci/run` has been made since. The tests used 7,664 s of CPU and the simulator builds 2,982 s, so `make test` alone would take about 89 minutes on two cores, and elaboration and the mutants add to that, so a two-core run may exceed the 120-minute limit; a two-core run has not been made. Measured side by side, tests common to two revisions take the same CPU, and a test's CPU time varies by up to about 35% with the other work on the machine (verification document, section CPU time against the previous revision). A `.ci/run` that also ran every test in a coverage build, the proofs and every mutant row beside the tests was stopped after 92 minutes with 115 tests done, so `.ci/run` runs lint, test, elab and mutants only.
- Coverage and the proofs are not run in CI (see above). `make coverage` builds every test with line and branch coverage and the test plan's cover points (`dv/tb/bkn_tb_cover.sv`) and checks 90% per unit, but it has not been run over the whole suite: five top-level tests together reached 95.0% of the lines, 93.0% of the branches and 36 of the 55 cover points. All 14 proof tasks pass on this revision's RTL, run outside CI (see above).
