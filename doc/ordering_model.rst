Quad ordering models
====================

The quad ordering protocol of one lane is model-checked in Murphi with Rumur.
The protocol covers tags, issue and retire tickets, the sample coverage of each
quad position, parking credits and their early give-back, the parking storage
and its wake-up, and the timing rule of the return channel. Two models check it
at the smallest size at which requests collide. The message model lets every
message arrive in any order. The pipeline model runs the retire path of the
order unit clock by clock. Lanes share no tags, tickets or retire pipeline, and
a parked beat waits only for quads of its own lane. Both models therefore hold
one lane, and its credits stand for those it holds from the pool.

Both models are in ``dv/murphi``. ``make model`` generates, builds and runs
every model and replays every case file in ``dv/tests/cases/order``. ``make
model-neg`` runs the variants that must fail. Neither target installs anything.
They need ``rumur`` (Debian package ``rumur``), a C compiler and ``python3``,
and they stop with a message when one is missing. Results go to
``build/murphi``. The verifiers run with 4 threads, or with ``MODEL_THREADS``.

Quads of disjoint coverage
--------------------------

Depth, stencil and blend work per sample, so two quads at one position whose
sample masks do not meet can retire in either order. Dispatch keeps the
coverage of each position, the union of the masks of the quads dispatched there
since it was last free. A quad that finds the position free takes the retire
ticket at once. A quad that finds an earlier quad pending is independent when
its mask does not meet the coverage and its issue ticket lies at most *W* after
dispatch's copy of the retire ticket. It takes no credit and retires as soon as
its beats are back. Every other quad is dependent. It takes one credit per
target, parks when it returns before its turn, and retires only in its turn,
after every earlier quad at its position. *W* is 16 in the block.

The order unit keeps, per position, a bitmap of the retired tickets in the *W*
after its retire ticket. An independent quad that retires out of turn sets its
bit. A quad that retires in its turn moves the retire ticket over itself and
over the whole run of set bits after it, in the same clock. The ticket then
lands on the next quad that has not retired, and the dependent quad that holds
that ticket, if any, is woken. Each position also names its waiter, the oldest
dependent quad that does not hold the ticket yet, and every dependent quad
links to the dependent quad issued before it at the position. Dependent quads
retire in ticket order, so a wake never needs more than the waiter and its
link.

Message model
-------------

``order_message.m`` has one position, three tags, two parking credits, up to
two targets per quad, two samples and a window *W* of 1. Each quad chooses one
or two targets and one of the three sample masks at dispatch, so quads of
passes with different target counts are in flight together.

Dispatch takes any free tag and the position's issue ticket, and classifies
the quad against the coverage and its own copy of the retire ticket. A
dependent quad takes one credit per target. If the position has a waiter, its
link goes into the tag entry of the last dependent quad that dispatch issued
there. If the retire ticket has already reached the quad, it holds the ticket
and needs no wake. Otherwise it becomes the waiter. The order unit sends a
retire notice back for each retired quad, carrying the tag, the credits and,
for a retire in turn, the new retire ticket. The notice reaches dispatch after
any delay and then frees the tag and credits and sets dispatch's copy of the
retire ticket. Dispatch starts a new coverage when its copy shows the position
free.

A dependent quad gives its credits back early, on a return path of its own,
whenever it holds the retire ticket and none of its beats has come back. The
rule may fire at any moment while that holds, which contains the clocked rule
of the pipeline model.

The shader array returns the beats of each quad in target order, interleaved
with the beats of other quads in any order. A beat of an independent quad goes
straight to retire. A beat of a dependent quad goes straight to retire when its
quad holds the retire ticket and none of its earlier beats is parked.
Otherwise it parks, and it is ready at once if its quad holds the retire
ticket. Ready beats retire one at a time, oldest first, at any moment. When a
quad's last beat retires in its turn, the retire ticket advances over the run
and the waiter's parked beats become ready in target order if the ticket lands
on it.

The model leaves out timing, the retire pipeline (a beat retires atomically),
colour and depth data, the late test, abort, primitive slots and tile slot
reuse. It checks the data at the level of samples: every beat writes its
quad's samples of its target, and no sample of a target may be written by a
later quad while an earlier quad that covers it has not written it.

Pipeline model
--------------

``order_pipeline.m`` has two positions and otherwise the same sizes, and adds
the timing of the return channel. Frames of 64 clocks start at the end of reset. A returning beat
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
3. Dispatch takes a free tag, classifies the quad and takes its credits. When
   an earlier quad retires in the same clock, dispatch still sees it pending.
   The order unit's side of the issue (link, waiter, or the ticket already on
   the quad) sees that clock's retire.
4. A beat that enters the retire pipeline retires there (see the decisions
   below). The last beat of a quad advances the retire ticket over the run or
   sets its bit, frees tag and credits for the next clock and wakes the waiter
   that the ticket lands on.
5. A dependent quad whose give-back check started two clocks before, in the
   clock in which the retire ticket landed on it or in its issue clock if it
   held the ticket then, gives its credits back if none of its beats has
   arrived since. Dispatch can use them from the next clock.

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
that every quad can retire also runs on the exact counter at an 8-clock frame.
Replays and the variants that must fail use the exact counter, so their traces
are real.

The pipeline model leaves out the same data and events as the message model.
It also leaves out the depth of the retire pipeline and the delay of the retire
notice, because dispatch reads the retire ticket directly.

The full model is too large to run in five minutes, so ``make model`` runs it
in three cut-down forms, each of which keeps what the others leave out:

- ``pipeline`` keeps two positions and intervals up to 4 but gives every quad
  the full mask, so every quad behind a pending one is dependent. It checks the
  return channel rule, the window bound across positions and the early
  give-back.
- ``pipeline_disjoint`` has one position, two samples, a window of 1 and
  intervals up to 2, with the check that every quad can retire. It checks the
  independent quads, the run advance, the waiter and the give-back keyed to
  the landing of the retire ticket. One position and short intervals never
  start a parked beat behind a parked arrival or miss a window, so those two
  cover points are left to ``pipeline``.
- ``pipeline_exact_drain`` is ``pipeline_disjoint`` on the exact counter at an
  8-clock frame, for the check that every quad can retire.

Properties
----------

Every check below is an assertion or invariant of the model. A failure stops
the run with a trace.

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
     - Models
   * - Ownership and data: a sample of a target belongs to one quad at a time, in submission order, so it ends with the value of its last quad
     - When a beat retires, no earlier live quad at its position whose mask meets the beat's quad may still owe the same target.
     - both
   * - Order: a dependent quad retires only in its turn
     - A dependent beat must hold the retire ticket, and no earlier quad at its position may be live. Only an independent quad retires out of turn, and only inside the window.
     - both
   * - No quad lost or duplicated
     - A checker list per position holds the live quads in ticket order and loses a quad once, when it retires. A tag is reused only after its entry is retired. Every quad can still retire from every state.
     - both
   * - Beats of a quad retire in target order
     - A retiring beat's target must equal the quad's retired count.
     - both
   * - No unexpected message
     - A beat must name a live entry with its next target. A notice must free a busy tag. A link must name the live last dependent quad, and the waiter a live dependent quad. The ready queue must name a ready slot.
     - both
   * - Credit conservation
     - Free credits plus credits held plus credits in notices and on the give-back path equal the pool. Parking storage in use equals parked beats.
     - both
   * - Tag conservation
     - Tags busy at dispatch equal live entries plus notices in flight. The pipeline model keeps one busy flag per tag, so it needs no such check.
     - message
   * - Only a quad with credits parks
     - A beat may park only if its quad still holds credits, so a give-back that comes too early stops the run.
     - both
   * - Parked beats are ready exactly when their quad holds the retire ticket, and exactly when every earlier quad at the position has retired
     - Two invariants over every parking slot. The second fails if the ticket lags behind a run of retired tickets.
     - both
   * - The waiter is the oldest dependent quad without the ticket
     - Invariant over every live dependent quad.
     - both
   * - Tickets are wide enough
     - Tickets count modulo the tag count plus *W* plus one. Issue minus retire must equal the live quads plus the retired tickets after the retire ticket.
     - both
   * - Dispatch follows the retire ticket
     - The retire ticket of the last advancing notice in flight, or dispatch's copy if there is none, equals the order unit's.
     - message
   * - No returning beat meets a busy retire pipeline
     - Asserted in every clock with a returning beat.
     - pipeline
   * - Parked beats retire within the bound
     - See below.
     - pipeline
   * - Deadlock freedom
     - Rumur liveness: from every state, a state without live quads can be reached.
     - message, ``pipeline_disjoint`` folded at 64 and on the exact counter at 8

Cover points make sure that the models reach the interesting cases. Rumur
reports an error for a cover point that is never hit, and a run that leaves
one out says so (``drop-cover`` in ``dv/murphi/Makefile``). Both models cover
an independent quad dispatched behind a pending quad and retiring ahead of
it, a disjoint quad made dependent by the window, an advance over a retired
ticket, a parked dependent quad woken by that advance, an early give-back, a
stale pending view at dispatch, and a beat parked behind a ready beat of its own
quad. The pipeline model also covers parked beats in idle gaps and behind
parked arrivals, parked beats of interval 2 and 4 in the reserved clocks, a
parked beat that misses a window, and an earlier quad that retires in the
dispatch clock.

Retire bound
------------

A parked beat becomes ready in the clock in which the last earlier quad at its
position to retire has its last beat enter the retire pipeline, or in the
clock in which it parks behind an earlier beat of a quad that already holds the
retire ticket. The last earlier quad to retire always retires in its turn, so
this is the clock of the advance that lands the ticket on the beat's quad. Let *p* be the number of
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

For a dependent quad B parked at one position, let A be the last of the
earlier quads there to retire, *n* B's parked beats and *p* the ready beats of
other quads ahead of B's first beat. Let *L* be the clocks from a beat's entry
into the retire pipeline to its last tile buffer write. Then B reaches the tile
buffer no later than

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

The order unit also holds a beat of a dependent quad until 5 clocks after the
previous beat of its position and target whose samples meet its own entered the
retire pipeline, because blend merges a read
only with the write of its own clock. The models leave this out. The hold
delays a ready beat only behind the beats of earlier quads at its position,
which all entered the retire pipeline no later than the clock in which the beat
became ready. Every
beat at or ahead of it in the ready list became ready earlier, so all of them
are free of the hold 3 clocks after that clock. The cheaper rule's bound holds
from there, which gives the 64 · (*p* + 1) + 6 clocks that the specification
states. A quad that finds its position free never meets the hold, because
dispatch keeps the position pending until blend has written the last beat of
the quad before it. An independent quad is not held. It can enter blend right
behind a beat of its position, because its samples are disjoint from those of
every quad still in the retire pipeline there, and blend writes only the write
groups of the beat's covered samples.

A longer frame costs less of the return channel (4 clocks in 128 is 3.1%). The
folded model covers every frame of 8 clocks or more, so the window count above
holds for any of them. The bound becomes *F* · (*p* + 1) + 6 clocks for a frame
of *F* clocks, so a 128-clock frame doubles it.

Decisions
---------

The rules given for the protocol left these choices open. The models were
built on them, and the specification states them.

- Tickets count modulo the number of tags of the lane plus *W* plus one, with
  no further bit. A position can hold every tag of its lane live and, beside
  them, up to *W* retired tickets that the retire ticket has not yet passed.
  For 256 tags and a window of 16 the tickets are 9 bits wide.
- Dispatch classifies a quad against its own copy of the retire ticket, which
  lags by the notices in flight. The lag only makes a quad dependent that could
  have been independent, and a dependent quad that already holds the ticket
  when the order unit writes its entry gives its credits back by the rule
  below. Dispatch starts a new coverage with the first quad that finds the
  position free, so a lagging copy keeps the old coverage a little longer.
- The window is taken from dispatch's copy: a quad is independent only if its
  issue ticket is at most *W* after it. The order unit's retire ticket can only
  be later, so an independent quad always finds its bit inside the bitmap.
- Dispatch keeps the tag of the last dependent quad per position, and the issue
  record of a dependent quad carries it. If the position has a waiter, the order
  unit writes the new quad into that quad's link. That quad is then still live,
  because dependent quads retire in ticket order. If the position has no waiter
  and the retire ticket has reached the new quad, the quad holds the ticket and
  is not linked. Otherwise it becomes the waiter. Independent quads are never
  linked and never wait.
- A retire in turn advances the retire ticket over the quad and the run of set
  bits after it in the retire clock, and wakes the waiter if the ticket lands
  on it. The bitmap shifts by the same count.
- A quad frees its tag, credits and primitive reference when it retires, in
  turn or not. Its retire notice carries the new retire ticket only for a
  retire in turn.
- The early give-back of a dependent quad starts in the clock in which the
  retire ticket lands on it, or in its issue clock if it holds the ticket then.
  Call that clock T. If none of its beats has come back by clock T + 1, its
  credits go back in clock T + 2 and its retire notice carries none. The rule
  never looks at the retire of the quad with the ticket before it, which may be
  an independent quad that retired early.
- A beat that parks while its quad holds the retire ticket is ready at once.
  A woken quad's parked beats join the ready queue in target order.
- Ready beats of a lane wait in one queue, oldest first. A head whose interval
  does not fit blocks the queue, so the beats of a quad stay in target order.
- The return intake decides in the clock a beat arrives, against the tables as
  they stood at the start of that clock. An implementation that reads its
  tables over more clocks must forward every retire ticket, bitmap, waiter,
  parked count and wake that lands in between.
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
expected retire and give-back lines and checks every assertion on the way.
``make model`` replays every case and compares those lines with the model.
Replays run at the specification's window of 16 and with four samples, which
stand for the four pixels of a quad at 1x.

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
   * - ``give_back_landing``
     - Counterexample of the pipeline model with the give-back keyed to the predecessor's retire (review row R3-1)
     - An independent quad on pixel 1 retires while the quad on pixel 0 is pending. A dependent quad behind it returns before the pixel 0 quad and must still hold its credit and park
   * - ``give_back_late_return``
     - Directed, review row R3-1
     - The same quads with the dependent quad returning late. Its two credits go back two clocks after the retire ticket lands on it, not after its predecessor retires
   * - ``retire_run_advance``
     - Directed, review row R3-5, and the trace of both models with a walking retire ticket
     - At two positions three independent quads retire early. Each pixel 0 quad then retires, and the parked dependent quad behind the run is ready in the same clock
   * - ``gap_overlap_window``
     - Counterexample to a first, tighter statement of the bound that counted windows from clock 59
     - A woken beat misses a window with no beat ahead, because its predecessor's parked beat started in clock 58 behind a parked arrival

``make model-neg`` also replays both same-quad cases with the condition removed
and passes only when the model stops on the beat order check. It replays
``give_back_landing`` with the give-back keyed to the predecessor, which must
stop because a beat parks without a credit, and ``retire_run_advance`` with a
walking retire ticket, which must stop on the readiness invariant.

The same case files are replayed against the order unit by
``tb_quad_order_case`` (``make test-quad_order_case_<case>``). The testbench
drives the issue records and returns of each case from the first frame after
the ticket tables are cleared, and it gives every quad a tag of its own,
because the order unit frees a tag a few clocks later than the model. It takes
credits as dispatch would, from the retires that the order unit has reported.
It checks that the beats of every position retire in the model's order, that
every beat retires, that each early give-back comes in the clock that its own
view of the retires predicts (it skips the model's giveback lines, because it
takes credits from that view and not from the model), and that every parked beat retires within 64 · (*p* + 1) +
6 clocks of becoming ready, the specification's bound with blend's spacing. The
interleaving of beats of different positions on one lane may differ from the
model, because the order unit uses the cheaper rule for long parked beats, and
the testbench reports it without failing. With independent quads the order
of beats at one position is fixed only between quads whose masks meet, and the
credits that the testbench takes must follow the classification of
"Quads of disjoint coverage" above. The cases of review rows R3-1 and R3-5 need
both.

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

   cycle 1 dispatch lane 0 pos 0 tag 1 targets 2 intervals 1 1 credits 2 mask 0x0011
   cycle 2 return lane 0 tag 1 target 0 last 0 interval 1
   cycle 7 retire lane 0 tag 1 target 0 from parking
   cycle 12 giveback lane 0 tag 2 credits 2

.. list-table::
   :header-rows: 1

   * - Event
     - Fields
   * - ``dispatch``
     - Lane, quad position, tag, target count, the interval of each target's beat, the parking credits the quad takes (from the model) and the sample mask in hexadecimal, bit 4 · pixel + sample. A line without a mask has the mask 0x1111 (every pixel at 1x). The ticket is the number of earlier dispatches at the position.
   * - ``return``
     - Lane, tag, target index, last beat flag and interval.
   * - ``retire``
     - Lane, tag and target of a beat entering the retire pipeline, and whether it came straight from the return or from parking.
   * - ``giveback``
     - Lane, tag and credits of a quad that gives its credits back early, in the clock in which they go back.

Cycle 0 is the first clock after reset, and it starts a frame. Dispatch and
return lines are the stimulus. Retire and giveback lines are the expected
result, and the order of retire lines per lane is exact. Their cycle is the clock in which the model starts the
beat. An order unit with a longer intake can start beats later than the model.
Its testbench then checks the retire order exactly and the delay of each parked
beat against the bound above.

Results
-------

The figures below were measured by ``make model`` and ``make model-neg`` with
Rumur 2025.02.02 on an 8-core machine, with 3 and 2 verifier threads
(``MODEL_THREADS``). Other jobs were running at the same time (load average 17
to 21), so run times vary. ``make model`` took 13 minutes 26 seconds in all,
including the case replays. Earlier runs of ``pipeline`` and
``pipeline_cheaper`` at a load of 28 took 14 minutes each for about 4 minutes
of CPU time.

.. list-table::
   :header-rows: 1

   * - Run
     - Settings
     - Result
     - States
     - Time
   * - ``message``
     - one position, window 1, with liveness
     - pass
     - 33,200
     - 4 s
   * - ``pipeline``
     - two positions, full masks, frame of 64 folded
     - pass
     - 1,173,034
     - 200 s
   * - ``pipeline_disjoint``
     - one position, window 1, intervals up to 2, frame of 64 folded, with liveness
     - pass
     - 279,885
     - 94 s
   * - ``pipeline_exact_drain``
     - as ``pipeline_disjoint`` on the exact counter at a frame of 8, with liveness
     - pass
     - 378,525
     - 109 s
   * - ``pipeline_cheaper``
     - as ``pipeline`` with ``GAP_RULE`` 0
     - pass
     - 1,083,096
     - 200 s
   * - ``message_same_quad``
     - same-quad condition removed
     - fails on beat order, as expected
     - 1,205 to the failure
     - 0 s
   * - ``pipeline_same_quad``
     - same-quad condition removed, exact counter
     - fails on beat order, as expected
     - 101,414 to the failure
     - 14 s
   * - ``pipeline_short_window``
     - 3 reserved clocks, one position, full masks, exact counter
     - fails on the bound, as expected
     - 397,310 to the failure
     - 85 s
   * - ``message_give_back_predecessor``
     - give-back keyed to the predecessor's retire
     - fails on a beat that must park without a credit, as expected
     - 180 to the failure
     - 0 s
   * - ``pipeline_give_back_predecessor``
     - the same, one position, exact counter
     - fails on a beat that must park without a credit, as expected
     - 5,787 to the failure
     - 0 s
   * - ``message_walk``
     - retire ticket walks one ticket per step
     - fails on the readiness invariant, as expected
     - 1,834 to the failure
     - 0 s
   * - ``pipeline_walk``
     - retire ticket walks one ticket per clock, one position, exact counter
     - fails on the readiness invariant, as expected
     - 13,442 to the failure
     - 2 s

``make model-neg`` took 4 minutes 41 seconds in all, with the case replays
that must stop. The verifiers search with several threads, so the state count
at which a failing variant stops varies from run to run. The message model also passed
at two positions without liveness (4,020,122 states, 528 s), outside ``make
model``. Every case file replays with the model's retire and give-back lines
(``make model``, ``cases``), and the three new cases stop as expected under
the variants of ``make model-neg``.

The checks were also run against broken copies of the pipeline model before
this revision. The copies had no fit check, no wake, a last-in first-out ready
queue, parked beats started in arrival clocks, or 3 reserved clocks. Each
broken copy failed. A copy that ignored the channel's remaining interval is
safe and was caught only by its cover point.
