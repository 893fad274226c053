Quad ordering models
====================

The quad ordering protocol of one lane is model-checked in Murphi with Rumur.
The protocol covers tags, issue and retire tickets, parking credits, the
parking storage and its wake-up, and the timing rule of the return channel.
Two models check it at the smallest size at which requests collide. The
message model lets every message arrive in any order. The pipeline model runs
the retire path of the order unit clock by clock. Lanes share no tags,
tickets or retire pipeline, and a parked beat waits only for quads of its own
lane. Both models therefore hold one lane, and its credits stand for those it
holds from the pool.

Both models are in ``dv/murphi``. ``make model`` generates, builds and runs
every model and replays every case file in ``dv/tests/cases/order``. ``make
model-neg`` runs the variants that must fail. Neither target installs anything.
They need ``rumur`` (Debian package ``rumur``), a C compiler and ``python3``,
and they stop with a message when one is missing. Results go to
``build/murphi``.

Message model
-------------

``order_message.m`` has two positions, three tags, two parking credits and up
to two targets per quad. Each quad chooses one or two targets at dispatch, so
quads of passes with different target counts are in flight together.

Dispatch takes any free tag and the position's issue ticket. It takes one
credit per target when its own copy of the retire ticket shows an earlier quad
pending. In that case it also writes a successor link into the tag entry of
the last quad dispatched at the position. The order unit sends a retire notice
back for each retired quad, carrying the tag, the position and the credits. The
notice reaches dispatch after any delay and then frees the tag and credits and
advances dispatch's copy of the retire ticket.

Both models keep a quad's credits until its retire notice. The block gives them
back earlier when the quad can no longer park (specification, "Return timing
and parking"), and the models leave that out. The early return is checked by
the quad order unit tests, which follow each quad's credits, and by the credit
conservation assertion of the dispatch and order proof wrapper, run in
simulation (``formal_sva_quad_order``).

The shader array returns the beats of each quad in target order, interleaved
with the beats of other quads in any order. A beat goes straight to retire
when its quad holds the retire ticket and none of its earlier beats is parked.
Otherwise it parks, and it is ready at once if its quad holds the retire
ticket. Ready beats retire one at a time, oldest first, at any moment. When a
quad's last beat retires, the retire ticket advances and the linked successor's
parked beats become ready in target order.

The model leaves out timing, the retire pipeline (a beat retires atomically),
color, depth and mask data, the late test, abort, primitive slots and tile slot
reuse.

Pipeline model
--------------

``order_pipeline.m`` has the same sizes and adds the timing of the return
channel. Frames of 64 clocks start at the end of reset. A returning beat
carries an interval of 1 to 4 clocks, chosen by the shader array for each beat.
A new beat starts only when the previous interval has passed, and no interval
runs into the last 4 clocks of a frame. Dispatch, the return channel and the
retire pipeline each take at most one new item per clock.

In each clock the model runs these steps against the tables as they stood at
the start of the clock:

1. A returning beat is sent straight to the retire pipeline or parked, by the
   same rule as in the message model.
2. In a clock without a returning beat, the oldest ready parked beat starts if
   the retire pipeline is free and its interval ends before the earliest clock
   at which a beat could arrive. That clock is the end of the current interval,
   or the next clock, moved to the next frame when it falls into the reserved
   clocks.
3. Dispatch takes a free tag and credits. When its predecessor retires in the
   same clock, dispatch still sees it pending.
4. A beat that enters the retire pipeline retires there (see the decisions
   below). The last beat of a quad advances the retire ticket, frees tag and
   credits for the next clock and wakes the successor.

A parameter selects the rule for parked beats longer than one clock. With
``GAP_RULE`` set to 1 (the rule as planned), they start in any gap that the
unit can prove free. That includes the remaining clocks of a parked arrival's
interval and clock 59 when it is idle. With ``GAP_RULE`` set to 0 (the cheaper
rule below), they start only inside the reserved clocks.

Clocks 0 to 56 of a frame allow a returning beat of every interval, and a gap
proved free there never reaches the reserved clocks. The model therefore folds
them into one state (``ABSTRACT_FRAME``), which it may leave after any number of
clocks. The folded model contains every frame of 8 clocks or more with 4
reserved clocks, the 64-clock frame among them, and has 13 times fewer states
than the exact counter. Folding can add behavior but never removes any, so
every assertion and invariant that holds in the folded model holds for the
64-clock frame. Reachability is not preserved in the same way, so the check
that every quad can retire also runs on the exact counter at a 16-clock frame.
On the exact counter at 64 clocks that check took 8.5 minutes on this 8-core
machine. Replays and the variants that must fail use the exact counter, so
their traces are real.

The pipeline model leaves out the same data and events as the message model.
It also leaves out the depth of the retire pipeline and the delay of the retire
notice, because dispatch reads the retire ticket directly.

Properties
----------

Every check below is an assertion or invariant of the model. A failure stops
the run with a trace.

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
     - Models
   * - Retire order per position equals issue order
     - A checker queue per position records the dispatched tags. Every retiring beat must belong to the quad at its head.
     - both
   * - No quad lost or duplicated
     - The checker queue is popped once per quad, and a tag is reused only after its entry is retired. Every quad can still retire from every state.
     - both
   * - Beats of a quad retire in target order, before any beat of a later quad
     - A retiring beat's target must equal the quad's retired count, and its quad must be at the head of the checker queue.
     - both
   * - No unexpected message
     - A beat must name a live entry with its next target. A notice must free a busy tag. A link must name the live quad that holds the next ticket. The ready queue must name a ready slot.
     - both
   * - Credit conservation
     - Free credits plus credits held plus credits in notices equal the pool. Parking storage in use equals parked beats.
     - both
   * - Tag conservation
     - Tags busy at dispatch equal live entries plus notices in flight. The pipeline model keeps one busy flag per tag, so it needs no such check.
     - message
   * - A quad with no earlier quad pending never parks
     - A beat may park only if its quad holds credits.
     - both
   * - Parked beats are ready exactly when their quad holds the retire ticket
     - Invariant over every parking slot.
     - both
   * - Tickets are wide enough
     - Tickets count modulo the number of tags. Issue minus retire must equal the live quads at the position.
     - both
   * - No returning beat meets a busy retire pipeline
     - Asserted in every clock with a returning beat.
     - pipeline
   * - Parked beats retire within the bound
     - See below.
     - pipeline
   * - Deadlock freedom
     - Rumur liveness: from every state, a state without live quads can be reached.
     - message, pipeline with the exact counter at a 16-clock frame and folded at 64

Cover points make sure that the models reach the interesting cases. Rumur
reports an error for a cover point that is never hit. The message model covers
a woken parked successor, a stale pending view at dispatch, and a beat parked
behind a ready beat of its own quad. The pipeline model also covers parked
beats in idle gaps and behind parked arrivals, parked beats of interval 2 and 4
in the reserved clocks, a parked beat that misses a window, and a predecessor
that retires in its successor's dispatch clock.

Retire bound
------------

A parked beat becomes ready in the clock in which its predecessor's last beat
enters the retire pipeline, or in the clock in which it parks behind an earlier
beat of a quad that already holds the retire ticket. Let *p* be the number of
ready parked beats ahead of it in its lane at that time. The pipeline model
proves that the beat enters the retire pipeline no later than

    64 · (*p* + 1) + 6 clocks

after that clock. A parked beat can start as early as clock 57 behind a parked
interval 4 arrival and run into the reserved clocks. The model therefore counts
a window from clock 57. A beat that was ready at the start of clock 57 and is
still parked after clock 63 must have had a beat ahead of it retire in that
window. The model asserts that the number of such missed windows never exceeds
*p*, and the formula follows from the frame. The 6 extra clocks are 63 − 57. In
general they are *R* + *I* − 2, for *R* reserved clocks and a largest interval of
*I*.

For a quad B parked behind quad A at one position, let *n* be B's parked beats
and *p* the ready beats of other quads ahead of B's first beat. Let *L* be the
clocks from a beat's entry into the retire pipeline to its last tile buffer
write. Then B reaches the tile buffer no later than

    64 · (*p* + *n*) + 6 + *L* clocks

after A's last beat enters the retire pipeline, provided that B's beats have
returned by then. The specification's retire latency of 10 cycles for an
unparked quad gives *L* = 10. Parked beats of a lane never exceed its parking
entries *P*, so *p* + *n* ≤ *P*. The figures are 134 + *L* clocks at the
model's 2 entries, 262 + *L* at the 4 credits of the formal configuration, and
8,198 + *L* clocks (about 25.6 µs at 320 MHz) if one lane holds all 128 credits.

Return channel rule
-------------------

The reserved clocks cannot be fewer than the largest interval. With 3 reserved
clocks, the shader array can return a beat in clock 60 of every frame, and a
parked interval 4 beat then never finds 4 free clocks. The model finds this
(``make model-neg``, ``pipeline_short_window``). The plan's rule of one empty
interval in sixteen was not modeled. It fails the same way whenever the empty
interval is shorter than the parked beat.

A cheaper rule for the order unit is safe, and you should prefer it. A parked
beat of one clock starts in any idle clock. A longer parked beat starts only
inside the reserved clocks (``GAP_RULE`` 0). The unit then needs no
look-ahead to the next possible arrival, only a compare of the frame clock. No
parked beat runs into the reserved clocks from before, so the bound tightens to
64 · (*p* + 1) + 3 clocks. The rule gives up the gaps behind parked arrivals
for beats of 2 to 4 clocks. Such beats occur only in modes whose interval
exceeds one clock. In the raster target's configuration (1x and 2x with 32-bit
targets and D24S8) every interval is one clock, and both rules behave the
same. ``make model`` checks this variant as ``pipeline_cheaper``.

Blend spacing
-------------

The order unit also holds a beat until 5 clocks after the previous beat of its
position and target entered the retire pipeline, because blend merges a read
only with the write of its own clock. The models leave this out. The hold
delays a ready beat only behind its own predecessor's beat, which entered the
retire pipeline no later than the clock in which the beat became ready. Every
beat at or ahead of it in the ready list became ready earlier, so all of them
are free of the hold 3 clocks after that clock. The cheaper rule's bound holds
from there, which gives the 64 · (*p* + 1) + 6 clocks that the specification
states. A quad without credits never meets the hold, because dispatch keeps its
position pending until blend has written the predecessor's last beat.

A longer frame costs less of the return channel (4 clocks in 128 is 3.1%). The
folded model covers every frame of 8 clocks or more, so the window count above
holds for any of them. The bound becomes *F* · (*p* + 1) + 6 clocks for a frame
of *F* clocks, so a 128-clock frame doubles it.

Decisions
---------

The rules given for the protocol left these choices open. The models were
built on them, and the specification should state them.

- Tickets count modulo the number of tags of the lane with no extra bit. A
  dispatch needs a free tag, so at most tags − 1 quads are pending when it
  compares.
- Dispatch writes a successor link into the predecessor's tag entry. Retire
  follows the link to wake the next quad, without searching the tags.
- Dispatch decides "earlier quad pending" from a retire ticket that may lag
  (by a notice in flight, or within the clock). A quad whose predecessor has
  just retired then takes credits it never uses, and its link write finds a
  retired entry and is dropped. The model checks that such a quad already holds
  the retire ticket.
- A beat that parks while its quad holds the retire ticket is ready at once.
  A woken quad's parked beats join the ready queue in target order.
- Ready beats of a lane wait in one queue, oldest first. A head whose interval
  does not fit blocks the queue, so the beats of a quad stay in target order.
- The return intake decides in the clock a beat arrives, against the tables as
  they stood at the start of that clock. An implementation that reads its
  tables over more clocks must forward every retire ticket, parked count and
  wake that lands in between.
- A parked beat never starts in a clock with a returning beat, even when that
  beat parks.
- Retire is atomic at the entry to the retire pipeline, because the pipeline
  forwards its writes. The retire ticket advances at the end of the clock in
  which the last beat enters, and tag and credits are free from the next clock.
- The order unit writes a quad's entry in its dispatch clock. The shader array
  returns no beat before the next clock.
- The shader array chooses each beat's interval freely. This covers intervals
  per quad and per target.
- The parking storage of a lane has one entry per credit that the lane can hold.

Counterexamples and case files
------------------------------

Each counterexample became a case file in ``dv/tests/cases/order``, along with
directed cases for the review's scenarios. The stimulus of a case is replayed
through the pipeline model by ``dv/murphi/order_case.py``. The model writes the
expected retire lines and checks every assertion on the way. ``make model``
replays every case and compares its retire lines with the model.

.. list-table::
   :header-rows: 1

   * - Case
     - Origin
     - What it checks
   * - ``same_quad_park``
     - Counterexample of both models with the same-quad condition removed
     - A woken quad's last beat arrives with a matching ticket while its first beat waits in parking, and must park behind it
   * - ``same_quad_park_two_targets``
     - Directed, review case (a)
     - The same with two-target quads A, B and C and a beat of another position in between
   * - ``parked_interval2_window``
     - Directed, review case (b)
     - A parked interval 2 beat among interval 1 returns retires in the reserved clocks
   * - ``parked_interval4_window``
     - Directed, review case (b)
     - A parked interval 4 beat among interval 1 returns of another pass retires in the reserved clocks
   * - ``window_interval4_pair``
     - Counterexample with 3 reserved clocks, its return in clock 60 moved to 59
     - Two parked interval 4 beats of one quad retire in two successive windows
   * - ``gap_overlap_window``
     - Counterexample to a first, tighter statement of the bound that counted windows from clock 59
     - A woken beat misses a window with no beat ahead, because its predecessor's parked beat started in clock 58 behind a parked arrival

``make model-neg`` also replays both same-quad cases with the condition removed
and passes only when the model stops on the beat order check.

The same case files are replayed against the order unit by
``tb_quad_order_case`` (``make test-quad_order_case_<case>``). The testbench
drives the issue records and returns of each case from the first frame after
the ticket tables are cleared, and it gives every quad a tag of its own,
because the order unit frees a tag a few clocks later than the model. It takes
credits as dispatch would, from the retires that the order unit has reported.
It checks that the beats of every position retire in the model's order, that
every beat retires, and that every parked beat retires within 64 · (*p* + 1) +
6 clocks of becoming ready, the specification's bound with blend's spacing. The
interleaving of beats of different positions on one lane may differ from the
model, because the order unit uses the cheaper rule for long parked beats, and
the testbench reports it without failing.

The return interface carries one interval per quad, the largest over its
targets, while the model gives every beat its own. A case is legal for the
order unit only where every beat is followed by at least its quad's interval.
``gap_overlap_window`` was first written with tag 2's beats at 4 and 1 clocks
and the next beat one clock after the second. Its first beat now takes 1 clock
as well. Nothing returns in the 20 clocks after it, so the model's retire lines
are unchanged.

Each case file begins with a comment that describes the case and defines the
format. Every other line is one event:

.. code-block:: text

   cycle 1 dispatch lane 0 pos 0 tag 1 targets 2 intervals 1 1 credits 2
   cycle 2 return lane 0 tag 1 target 0 last 0 interval 1
   cycle 7 retire lane 0 tag 1 target 0 from parking

.. list-table::
   :header-rows: 1

   * - Event
     - Fields
   * - ``dispatch``
     - Lane, quad position, tag, target count, the interval of each target's beat, and the parking credits the quad takes (from the model). The ticket is the number of earlier dispatches at the position.
   * - ``return``
     - Lane, tag, target index, last beat flag and interval.
   * - ``retire``
     - Lane, tag and target of a beat entering the retire pipeline, and whether it came straight from the return or from parking.

Cycle 0 is the first clock after reset, and it starts a frame. Dispatch and
return lines are the stimulus. Retire lines are the expected result, and their
order per lane is exact. Their cycle is the clock in which the model starts the
beat. An order unit with a longer intake can start beats later than the model.
Its testbench then checks the retire order exactly and the delay of each parked
beat against the bound above.

Results
-------

The figures below were measured by ``make model`` and ``make model-neg`` with
Rumur 2025.02.02 on an 8-core machine. Other jobs were running at the same time
(load average 10 to 25), so run times vary. ``make model`` took 3 minutes 47
seconds in all, including the case replays, and ``make model-neg`` took 65
seconds.

.. list-table::
   :header-rows: 1

   * - Run
     - Settings
     - Result
     - States
     - Time
   * - ``message``
     - as planned, with liveness
     - pass
     - 2,648
     - 0 s
   * - ``pipeline``
     - frame of 64 folded, with liveness
     - pass
     - 202,815
     - 51 s
   * - ``pipeline_exact_drain``
     - frame of 16, exact counter, with liveness
     - pass
     - 493,890
     - 108 s
   * - ``pipeline_cheaper``
     - frame of 64 folded, ``GAP_RULE`` 0
     - pass
     - 170,904
     - 15 s
   * - ``message_same_quad``
     - same-quad condition removed
     - fails on beat order, as expected
     - 235 to the failure
     - 0 s
   * - ``pipeline_same_quad``
     - same-quad condition removed, exact counter
     - fails on beat order, as expected
     - 3,764 to the failure
     - 0 s
   * - ``pipeline_short_window``
     - 3 reserved clocks, exact counter
     - fails on the bound, as expected
     - 629,292 to the failure
     - 39 s

The verifiers search with several threads, so the state count at which a
failing variant stops varies from run to run. Before folding, the exact counter
at 64 clocks passed the same checks without liveness with 2,620,482 states (about 30
seconds at light load, up to 6 minutes under heavy load). The message model
also passed once at four tags and three credits (25,292 states), outside
``make model``.

The checks were also run against broken copies of the pipeline model. The
copies had no fit check, no wake, a last-in first-out ready queue, parked beats
started in arrival clocks, or 3 reserved clocks. Each broken copy failed. A copy
that ignored the channel's remaining interval is safe and was caught only by its
cover point.
