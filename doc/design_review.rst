Design review
=============

The plan of the block was reviewed before design work by reviewers who had no part in it. They worked concrete cases through the plan and reported the faults that they could show. A second review added six cases later. Each row gives the failing case in short, its severity, the fix that the design carries, and the test or run that covers it. A row whose test does not exist yet says so.

First review
------------

======  =========================================================================================  ===================  ==========================================================================================  ==========================================
Case    Failing case                                                                               Severity             Fix                                                                                         Covered by
======  =========================================================================================  ===================  ==========================================================================================  ==========================================
DR-01   A 4x RGBA16F pass still has quads in flight when a 1x RGBA8 pass starts. A return           data corruption,     The interval travels with every dispatched quad. Two rendering copies of the pass state,      ``top_pass_change``, failing (listed)
        interval published per pass makes the shader array space the old pass's beats too           hang                 and every piece of work names its copy.
        closely.
DR-02   2x D32F_S8X24 with a discarding shader needs two depth-stencil words per quad against an   data corruption,     Depth and stencil of D32F_S8X24 sit in separate RAMs, and the interval counts colour,        ``top_discard_d32f``, failing (listed)
        interval of one.                                                                           throughput           depth and stencil words.
DR-03   A two-target quad with ``may_discard`` and stencil INCR is late-tested on each beat, so      data corruption      The late test runs on the first beat only, and its mask is kept with the tag.               ``zs_late_two_targets`` (unit)
DR-03   A two-target quad with ``may_discard`` and stencil INCR is late-tested on each beat, so      data corruption      The late test runs on the first beat only, and its mask is kept with the tag.               ``top_order_two_target_stencil``, failing (listed)
        stencil is incremented twice.
DR-04   In strip binning a ring wrap inside one long domain makes a later record's key smaller,    wrong order,         Each strip is its own ordering domain. Keys are relative to the domain's first block, and   ``list_writer_strip`` (unit), ``top_strip_bin``
        and a half-full record block spans two strips.                                             data corruption      record block and large list are closed at each strip end.
DR-05   After a parked quad is woken, a run of unparked beats on its lane leaves it no clock to     hang, unprovable     Reserved clocks on every return lane. The second review changed the rule to the last four    Murphi models, ``quad_order_heavy``,
        retire.                                                                                    bound                clocks of every 64-clock frame (case R2-4).                                                   ``quad_order_reverse_*``
DR-06   At pool exhaustion, triangles behind the interrupted one already had records in the old   data corruption      Records are written at a triangle's first hit, so only the interrupted triangle's record     No test yet (incremental render not built)
DR-05   After a parked quad is woken, a run of unparked beats on its lane leaves it no clock to     hang, unprovable     Reserved clocks on every return lane. The second review changed the rule to the last four    Murphi models (``make model``)
DR-05   After a parked quad is woken, a run of unparked beats on its lane leaves it no clock to     hang, unprovable     Reserved clocks on every return lane. The second review changed the rule to the last four    Murphi models (``make model``), ``top_order_wake_run``, failing (listed)
        retire.                                                                                    bound                clocks of every 64-clock frame (case R2-4).
DR-06   At pool exhaustion, triangles behind the interrupted one already had records in the old   data corruption      Records are written at a triangle's first hit, so only the interrupted triangle's record     ``top_incremental`` (fails, listed: incremental render not built)
        segment's block, which is released.                                                                             is written again.
DR-07   A full-screen triangle in the large list is lost from the tiles that a non-final segment  data corruption      The incremental render also visits the union of the large primitives' tile boxes.            ``top_incremental`` (fails, listed: incremental render not built)
        does not visit.
DR-08   A one-tile pass stores to scratch and the next segment loads the same addresses while the  data corruption      A load from scratch waits while any scratch store is unacknowledged and while the store     ``resolve_store_segments`` (unit) fails any load
        store is still in flight.                                                                                       of its tile from an earlier segment is open.                                                that overlaps an unacknowledged store. No top-level test yet
DR-09   Abort with two passes in flight drops the stream to the wrong TLAST or frees lists and     data corruption,     Abort cancels every started pass and waits for every response and return before it resets   No test yet (abort not built)
DR-08   A one-tile pass stores to scratch and the next segment loads the same addresses while the  data corruption      A load waits until every earlier store to its region is acknowledged.                       ``top_incremental`` (fails, listed: incremental render not built)
        store is still in flight.
DR-09   Abort with two passes in flight drops the stream to the wrong TLAST or frees lists and     data corruption,     Abort cancels every started pass and waits for every response and return before it resets   ``top_abort`` round 3 (fails, listed: abort not built)
        tags still in use.                                                                         hang                 pool, slots and tags.
DR-10   Setup every two clocks and lanes in lockstep gave 40% of the quad rate on 16-pixel          throughput           Setup every clock, a quad queue per lane. The rate counts four pixels per emitted quad.    ``raster_perf_1x`` (unit): 14.22 px/clock on 16-pixel triangles
        triangles.
DR-11   Two whole-bank slots cannot cover 64 to 256 cycles of shader latency.                      throughput           Tile slots by footprint, up to 16 per bank.                                                 ``top_raster_rate``, failing (listed)
DR-12   A one-tile list prefetch is a chain of 100-cycle reads.                                    throughput           The list reader follows up to 16 tiles' chains at once and buffers records.                 ``list_reader_rate`` (unit): 0.619 pairs/clock
DR-13   576-byte record blocks and 64-byte chunks needed 0.32 write bursts per triangle against    throughput           512-byte blocks of 14 records in two bursts, 128-byte chunks.                               ``list_writer_long_lists``, ``top_bin_rate_mesh``: 0.23 bursts per triangle
        0.31 available.
DR-14   FP32 depth in eight stages and a late-Z retire in 16 cycles.                               timing, latency      One fused sum of products with one rounding in three stages, shared by early and late       ``quad_order_random``, ``blend_landing``: 3 + 5 cycles. ``zs_late_random``: late depth
                                                                                                                        tests.                                                                                      written 5 cycles after the retire beat
DR-15   Strict priority lets tile stores hold off a strip's low-priority writes past 320 cycles.   latency              Every write of an ended strip gets flush priority, and arbitration ages requests.           ``list_writer_strip_latency`` (unit): max 273 cycles
DR-14   FP32 depth in eight stages and a late-Z retire in 16 cycles.                               timing, latency      One fused sum of products with one rounding in three stages, shared by early and late       ``quad_order_random``, ``blend_landing``: 3 + 5 cycles. Late half not built
DR-14   FP32 depth in eight stages and a late-Z retire in 16 cycles.                               timing, latency      One fused sum of products with one rounding in three stages, shared by early and late       ``quad_order_random``, ``blend_landing``: 3 + 5 cycles. Late half: ``top_order_late_retire``, failing (listed)
                                                                                                                        tests.
DR-15   Strict priority lets tile stores hold off a strip's low-priority writes past 320 cycles.   latency              Every write of an ended strip gets flush priority, and arbitration ages requests.           ``list_writer_strip_latency`` (unit): max 273 cycles. ``top_strip_latency``: worst 23,192 cycles (fails, listed)
======  =========================================================================================  ===================  ==========================================================================================  ==========================================

Second review
-------------

======  =========================================================================================  ===================  ==========================================================================================  ==========================================
Case    Failing case                                                                               Severity             Fix                                                                                         Covered by
======  =========================================================================================  ===================  ==========================================================================================  ==========================================
R2-1    Two targets, quads A, B, C at one position. B's parked first beat waits for a free clock   data corruption      A beat goes straight to retire only when its ticket matches and no earlier beat of its      Murphi models (``make model-neg``),
        while B's second beat, with a matching ticket, retires first with no late-test mask and                         quad is parked. Otherwise it parks on the credit that its quad already holds.               ``quad_order_case_same_quad_park*``
R2-1    Two targets, quads A, B, C at one position. B's parked first beat waits for a free clock   data corruption      A beat goes straight to retire only when its ticket matches and no earlier beat of its      Murphi models, negative variant
        while B's second beat, with a matching ticket, retires first with no late-test mask and                         quad is parked. Otherwise it parks on the credit that its quad already holds.               (``make model-neg``), ``top_order_beat_parked``, failing (listed)
        lets C overtake B on target 0.
R2-2    Hierarchical Z rejects B (LESS, z = 0.5) against a block maximum of 0.2 while A (ALWAYS,   data corruption      A block reject is allowed only when no quad that can still move the block's range is        No test yet (hierarchical Z not built)
        z = 0.9, depth write) waits in the lane queues to raise it.                                                     between block acceptance and its range update.
R2-3    Pass N+1 clears and stores a tile of the same target before pass N's slow tile is         data corruption      A pass whose targets overlap the previous pass's waits for every store of that pass before  ``top_pass_overlap`` (fails, listed)
        stored, and pass N's store lands last.                                                                          it loads or stores.
R2-4    A parked interval-2 beat never fits into single-clock gaps among interval-1 beats.        hang, unprovable     The last four clocks of every 64-clock frame carry no return beat, enough for the longest    Murphi models, the window cases
                                                                                                   bound                beat.                                                                                       ``quad_order_case_*window*``
R2-5    With chunks bump-allocated, 40 of 60 dirty lines can sit on one manager and the strip      latency,             Chunks of even and odd tiles come from granules on different managers.                      ``list_writer_strip_latency`` (unit)
R2-4    A parked interval-2 beat never fits into single-clock gaps among interval-1 beats.        hang, unprovable     The last four clocks of every 64-clock frame carry no return beat, enough for the longest    Murphi models (``make model``)
R2-4    A parked interval-2 beat never fits into single-clock gaps among interval-1 beats.        hang, unprovable     The last four clocks of every 64-clock frame carry no return beat, enough for the longest    Murphi models (``make model``), ``top_order_wake_interval``, failing (listed)
                                                                                                   bound                beat.
R2-5    With chunks bump-allocated, 40 of 60 dirty lines can sit on one manager and the strip      latency,             Chunks of even and odd tiles come from granules on different managers.                      ``list_writer_strip_latency`` (unit), ``top_strip_latency`` (fails, listed)
        flush ends after 340 cycles, and a smaller cap drops the binning rate.                     throughput
R2-6    Two tiles finishing on one clock share one store path of 128 clocks per 32x32 tile, so     latency              A store position per slot, and each newly finished tile's first burst goes ahead of other   ``resolve_store_together`` and ``resolve_store_together_fp``
        the second starts late.                                                                                         stores. Colour RAMs are split per smallest slot, so store reads never wait for retire,      (unit): at most 29 and 33 cycles. ``top_retire_store`` fails
                                                                                                                        and rows of more than four beats go as two bursts.                                          (listed) on one tile whose end reaches quad order late
R2-6    Two tiles finishing on one clock share one store path of 128 clocks per 32x32 tile, so     latency              A store position per slot, and each newly finished tile's first burst goes ahead of other   ``resolve_store_together`` (unit): at most 23 cycles. ``top_store_together``: at most 31 cycles. ``top_retire_store`` fails (listed)
        the second starts late.                                                                                         stores.
======  =========================================================================================  ===================  ==========================================================================================  ==========================================
