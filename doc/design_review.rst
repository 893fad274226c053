Design review
=============

The plan of the block was reviewed before design work by reviewers who had no part in it. They worked concrete cases through the plan and reported the faults that they could show. A second review added six cases later. Each row gives the failing case in short, its severity, the fix that the design carries, and the tests or runs that cover it. Whether a test passes today is listed in the verification document and in ``dv/known_failures.txt``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 12 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A 4x RGBA16F pass still has quads in flight when a 1x RGBA8 pass starts. A return interval published per pass makes the shader array space the old pass's beats too closely.
     - data corruption, hang
     - The interval travels with every dispatched quad. Two rendering copies of the pass state, and every piece of work names its copy.
     - ``top_pass_change``
   * - DR-02
     - 2x D32F_S8X24 with a discarding shader needs two depth-stencil words per quad against an interval of one.
     - data corruption, throughput
     - Depth and stencil of D32F_S8X24 sit in separate RAMs, and the interval counts colour, depth and stencil words.
     - ``resolve_store_d32f_contended`` (unit), ``top_discard_d32f``, ``top_depth_d32f``
   * - DR-03
     - A two-target quad with ``may_discard`` and stencil INCR is late-tested on each beat, so stencil is incremented twice.
     - data corruption
     - The late test runs on the first beat only, and its mask is kept with the tag.
     - ``zs_late_two_targets`` (unit), ``top_order_two_target_stencil``
   * - DR-04
     - In strip binning a ring wrap inside one long domain makes a later record's key smaller, and a half-full record block spans two strips.
     - wrong order, data corruption
     - Each strip is its own ordering domain. Keys are relative to the domain's first block, and record block and large list are closed at each strip end.
     - ``list_writer_strip`` (unit), ``top_strip_bin``
   * - DR-05
     - After a parked quad is woken, a run of unparked beats on its lane leaves it no clock to retire.
     - hang, unprovable bound
     - Reserved clocks on every return lane. The second review changed the rule to the last four clocks of every 64-clock frame (case R2-4).
     - Murphi models (``make model``), ``formal_order_lane_bound`` and ``formal_order_lane_cover`` (proof), ``quad_order_heavy``, ``quad_order_reverse_*`` (unit), ``top_order_wake_run``
   * - DR-06
     - At pool exhaustion, triangles behind the interrupted one already had records in the old segment's block, which is released.
     - data corruption
     - Records are written at a triangle's first hit, so only the interrupted triangle's record is written again.
     - ``list_writer_exhaust``, ``list_writer_exhaust_strip`` (unit), ``top_incremental``, ``top_incremental_split``, ``top_incremental_hits``, ``top_incremental_strip``
   * - DR-07
     - A full-screen triangle in the large list is lost from the tiles that a non-final segment does not visit.
     - data corruption
     - The incremental render also visits the union of the large primitives' tile boxes. The list writer widens the box of the domain as each large primitive enters its list, and the scheduler's header scan keeps every tile inside it besides the tiles with entries.
     - ``tile_sched_segments`` and ``tile_sched_random`` (unit, random boxes and entries), ``tile_overlap_random`` (unit, box on the large beat), ``top_incremental``, ``top_incremental_split``, ``top_incremental_hits``, ``top_incremental_strip``
   * - DR-08
     - A one-tile pass stores to scratch and the next segment loads the same addresses while the store is still in flight.
     - data corruption
     - A load from scratch waits while any scratch store is unacknowledged and while the store of its tile from an earlier segment is open.
     - ``resolve_store_segments``, ``tile_load_scratch`` (unit), ``top_incremental``, ``top_incremental_split``
   * - DR-09
     - Abort with two passes in flight drops the stream to the wrong TLAST or frees lists and tags still in use.
     - data corruption, hang
     - Abort cancels every started pass, turns the binning pass into a stream drop to its TLAST, and waits until no descriptor read, AXI transaction or quad is open before a one-clock reset of the binning and rendering units frees pool, slots and tags.
     - ``top_abort`` (round 3 has one pass rendering and the next binning), ``top_abort_bus``
   * - DR-10
     - Setup every two clocks and lanes in lockstep gave 40% of the quad rate on 16-pixel triangles.
     - throughput
     - Setup every clock, a quad queue per lane. The rate counts four pixels per emitted quad.
     - ``raster_perf_1x`` (unit), ``top_raster_rate_16x16``, ``top_raster_rate_32x32``
   * - DR-11
     - Two whole-bank slots cannot cover 64 to 256 cycles of shader latency.
     - throughput
     - Tile slots by footprint, up to 16 per bank.
     - ``top_raster_rate``
   * - DR-12
     - A one-tile list prefetch is a chain of 100-cycle reads.
     - throughput
     - The list reader follows up to 16 tiles' chains at once and buffers records.
     - ``list_reader_rate`` (unit), ``top_raster_rate_16x16``
   * - DR-13
     - 576-byte record blocks and 64-byte chunks needed 0.32 write bursts per triangle against 0.31 available.
     - throughput
     - 512-byte blocks of 14 records in two bursts, 128-byte chunks.
     - ``list_writer_long_lists`` (unit), ``top_bin_rate_mesh``
   * - DR-14
     - FP32 depth in eight stages and a late-Z retire in 16 cycles.
     - timing, latency
     - One fused sum of products with one rounding in three stages, shared by early and late tests.
     - ``quad_order_random``, ``blend_landing``, ``zs_late_random`` (unit), ``top_retire_latency``, ``top_order_late_retire``
   * - DR-15
     - Strict priority lets tile stores hold off a strip's low-priority writes past 320 cycles.
     - latency
     - Every write of an ended strip gets flush priority, arbitration ages requests, and a manager grants no tile store while a flush write is waiting or in flight on it.
     - ``list_writer_strip_latency`` (unit), ``top_strip_latency``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 12 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - Two targets, quads A, B, C at one position. B's parked first beat waits for a free clock while B's second beat, with a matching ticket, retires first with no late-test mask and lets C overtake B on target 0.
     - data corruption
     - A beat goes straight to retire only when its ticket matches and no earlier beat of its quad is parked. Otherwise it parks on the credit that its quad already holds.
     - Murphi models, negative variant (``make model-neg``), ``formal_order_lane`` (proof), ``quad_order_case_same_quad_park*`` (unit), ``top_order_beat_parked``
   * - R2-2
     - Hierarchical Z rejects B (LESS, z = 0.5) against a block maximum of 0.2 while A (ALWAYS, z = 0.9, depth write) waits in the lane queues to raise it.
     - data corruption
     - A block reject is allowed only when no quad that can still move the block's range is between block acceptance and its range update.
     - ``top_hiz`` (steps 2 and 3), ``top_hiz_bounds`` (steps 16 to 19), ``hiz_d24_1x``, ``hiz_d32f_2x``, ``hiz_d24_4x`` (unit: no block rejected while a quad of a depth-writing state is in flight over it, including quads that an older window deals while the new one waits for its answer)
   * - R2-3
     - Pass N+1 clears and stores a tile of the same target before pass N's slow tile is stored, and pass N's store lands last.
     - data corruption
     - The tile scheduler compares the target and depth regions of the two passes in flight. If they overlap, every load and store of the newer pass waits until the older pass is stored.
     - ``top_pass_overlap``
   * - R2-4
     - A parked interval-2 beat never fits into single-clock gaps among interval-1 beats.
     - hang, unprovable bound
     - The last four clocks of every 64-clock frame carry no return beat, enough for the longest beat.
     - Murphi models (``make model``), ``formal_order_lane_bound`` (proof), ``quad_order_case_*window*`` (unit), ``top_order_wake_interval``
   * - R2-5
     - With chunks bump-allocated, 40 of 60 dirty lines can sit on one manager and the strip flush ends after 340 cycles, and a smaller cap drops the binning rate.
     - latency, throughput
     - Chunks of even and odd tiles come from granules on different managers.
     - ``list_writer_strip_latency`` (unit), ``top_strip_latency``
   * - R2-6
     - Two tiles finishing on one clock share one store path of 128 clocks per 32x32 tile, so the second starts late.
     - latency
     - A store position per slot, and each newly finished tile's first burst goes ahead of other stores through urgent queues in its engine. Colour RAMs are split per smallest slot, so store reads never wait for retire, and rows of more than four beats go as two bursts. Each engine has its own channel into the memory port, and a manager grants a tile store only while at most one store burst there waits for its data, so no long run of older store bursts sits ahead of a new tile's first burst.
     - ``resolve_store_together``, ``resolve_store_together_fp`` (unit), ``top_store_together``, ``top_retire_store``, ``top_retire_store_busy``

Review of the throughput revision
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 7 33 12 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - At 1x, A covers pixel 0 and B pixel 1 of one position, so B is independent and retires while the retire ticket still waits for A. C covers pixels 0 and 1 and is dependent, with B before it. Keyed to B's retire, C gives its credit back at once and then returns before A, so it either blends pixel 0 ahead of A or parks without a credit and is never woken.
     - wrong order, hang
     - The early give-back, the link between dependent quads and the test that a quad holds the ticket all key to the clock in which the retire ticket lands on the quad, and the wake comes from that advance through the position's waiter.
     - Murphi models and their negative variants with the give-back keyed to the predecessor (``make model``, ``make model-neg``), ``quad_order_case_give_back_landing``, ``quad_order_case_give_back_late_return``, ``quad_order_r3_1``, ``quad_order_independent_pair``, ``quad_order_mixed``, ``quad_order_mixed_heavy`` (unit), ``formal_order_lane_independent`` (bounded proof), ``top_order_disjoint`` (step 4), ``top_order_mixed``
   * - R3-5
     - At 2x, 56 independent quads at eight positions retire early, and the eight quads before them then retire on consecutive clocks. A retire ticket that passes one retired ticket per clock takes 56 clocks before the last parked quad wakes, against the bound's 16.
     - latency bound
     - Each position keeps a bitmap of the retired tickets within 16 after its retire ticket, a quad is independent only inside that window, and a retire in turn moves the ticket over the whole run of retired tickets in its own clock.
     - Murphi models and their negative variants with a ticket that walks one step per clock (``make model``, ``make model-neg``), ``quad_order_case_retire_run_advance``, ``quad_order_r3_5``, ``quad_order_independent_run_4x``, ``quad_order_reverse_disjoint_4x`` (unit), ``top_order_disjoint`` (steps 2 and 3), ``top_order_reverse_masks``
   * - R3-2
     - Pass N+1 loads the target of pass N, so its loads wait for pass N to be stored. Its tile Y is open in the interleave and its first quad stalls for lack of a ready slot, while pass N's last tile W has pairs queued behind Y. W never ends and Y never loads. A segment's tile that waits for the store of the same tile from the segment before loops the same way.
     - deadlock
     - A tile joins the list reader's rotation, in job order, only once its slot is ready (cleared or loaded). No pair of it, not even its tile start, leaves the reader before then, and every wait of a load is on a tile that joined earlier.
     - ``list_reader_load_wait`` (unit: slots that become ready only after an earlier open tile has ended, every pair checked against its slot's ready flag). ``top_open_load_wait``: a pass that loads and blends onto the target that the pass before it stores, submitted back to back, whose first load must follow the last store response of the earlier pass, with both images checked. ``top_incremental``, ``top_incremental_split``, ``top_layout_incremental_formats``, ``top_slots_incremental``: a tile of a later segment loads from scratch behind the store of the same tile in the segment before, and the image must match the unbroken pass. A deadlock fails these tests on the cycle watchdog
   * - R3-3
     - Each store engine reads two lanes, which are two of the four pixel rows of a blocked granule, so it can build only 4-beat bursts. Re-split for 8-beat bursts, the store-start sum, which assumed at most three 4-beat bursts ahead at the port, grows to about 49 cycles against 40.
     - throughput, latency
     - Each engine takes whole granules, alternating by granule row, so every burst of a blocked surface is one full 8-beat granule. The urgent grant of a tile's first burst and the lead counted in beats are not built in the memory port, so the specification does not give the 40 cycles for a tile whose first burst is of a blocked surface.
     - ``resolve_store_blocked`` and ``resolve_store_blocked_mixed`` (unit: every blocked store and load burst must be one 8-beat granule, in every format, with linear surfaces beside them in the second). ``top_layout_blocked``, ``top_layout_incremental`` and ``top_layout_incremental_formats`` store and load blocked surfaces of every format at the top level, images bit for bit. ``top_raster_mesh_16x16``, ``top_raster_mesh_32x32`` and ``top_raster_mixed`` measure the raster rate with blocked stores. The burst length is not checked at the top level, and store start with blocked surfaces is not measured.
   * - R3-4
     - At 2x, 16x16, RGBA8 and D24S8 there are 16 slots in all. At 13.6 px/clk a tile finishes every 19 cycles and holds its slot about 280 cycles more, so about 15 slots drain and one tile is open where 16 were assumed.
     - throughput
     - Colour and depth-stencil slots are allocated separately, each kind by its own footprint, and a tile opens with one of each. It frees its depth-stencil slot once its tile end has passed every early lane, no late quad of it is pending and its depth is stored or discarded, and its colour slot when its store has read it out.
     - ``tile_sched_random``, ``tile_sched_layouts`` and ``tile_sched_reset`` (unit: the depth-stencil slot comes back only after the tile end and, when depth is stored, after the colour slot). ``top_slots_small``, ``top_slots_incremental`` and ``top_slots_pass_change`` would catch a slot freed too early: RGBA8 and D24S8 on 16x16 tiles, so that many tiles are open, with a late-tested triangle last in every tile. They cover depth stored, discarded, and loaded and stored (also through incremental-render segments), hierarchical Z rejecting blocks, and a pass of new modes starting while the tiles of the one before drain. Every target, depth and stencil word is checked against the model. ``top_slots_rate_2x`` measures the raster rate at the modes of the case (2x, 16x16, RGBA8, D24S8 discarded).
