Formal verification
===================

Two parts of the block are verified with SymbiYosys: the quad order unit with quad dispatch, which keep quads in primitive order at each quad position, and the tile list writer, which turns triangle-tile hits into lists in memory. Each proof wraps its units at a small size, constrains the inputs to what the specification allows, and states every property as an assertion over the unit ports and a few helper registers. The ordering properties of the order unit for free and dependent quads, the parked-quad bound and the pool allocator are proved for every reachable state. The ordering properties with independent quads, that dispatch meets the order unit's issue rules, that the list writer keeps the allocator's interface rules, and the list contents of the list writer are checked to a bounded depth only, and in simulation.

Running the proofs
------------------

``make formal`` runs every proof task below, two at a time, and ``make formal-<name>`` runs one. Each task writes ``build/results/formal_<name>.result`` (``PASS`` or ``FAIL``) and a log that says what kind of result it is: proved, bounded to a depth, or every cover point reached. A bounded task that passes means only that no counterexample exists within its depth. A time-out, an undecided induction, a failed cover point or a missing tool is a ``FAIL``. Each task has its own time limit (``formal_<name>_LIMIT`` in ``dv/formal/formal.mk``), and ``FORMAL_TIMEOUT`` overrides every limit. The runs go to ``build/formal/<name>``.

You need Yosys with its ``read_slang`` front end, SymbiYosys and the Yices and Bitwuzla SMT solvers. Every task uses the ``smtbmc`` engine. The pool allocator tasks use Yices, and every other task Bitwuzla, which decides the lane's induction steps in minutes where Yices did not finish and runs the deeper bounded tasks several times faster. SymbiYosys runs ``yosys-smtbmc`` through ``dv/formal/smtbmc.sh``, which writes only the Yosys witness of each trace and no Verilog testbench or constraint file, because each of those took one to four minutes per trace on the dispatch and order model. The cover tasks of the dispatch and order model and of the full list writer write no VCD file either. To see a trace, replay its witness with ``sby`` or ``yosys-witness``.

.. list-table::
   :header-rows: 1

   * - Task
     - SymbiYosys file and task
     - Units and size
     - Result
     - Limit (s)
     - Time
   * - ``order_lane``
     - ``dv/formal/order_lane/order_lane.sby``, ``prove``
     - one order lane with its parking, 4 tags, 4 credits, 2 tile slots, no independent quads
     - proved, k-induction at depth 1
     - 900
     - 452 s
   * - ``order_lane_bound``
     - ``order_lane.sby``, ``park_bound``
     - the same
     - proved, k-induction at depth 1
     - 300
     - 77 s
   * - ``order_lane_cover``
     - ``order_lane.sby``, ``cover``
     - the same, with independent quads
     - every cover point reached within 19 clocks
     - 900
     - 224 s
   * - ``order_lane_independent``
     - ``order_lane.sby``, ``independent``
     - the same, with independent quads
     - bounded only, no counterexample in 16 clocks
     - 600
     - 321 s
   * - ``quad_order``
     - ``dv/formal/quad_order/quad_order.sby``, ``bmc``
     - dispatch and order, 16 tags, 4 credits, 2 tile slots
     - bounded only, no counterexample in 17 clocks
     - 900
     - 398 s
   * - ``quad_order_cover``
     - ``quad_order.sby``, ``cover``
     - the same, lane 0 only
     - ``c_wait_behind`` and ``c_independent`` reached within 14 clocks
     - 900
     - 224 s
   * - ``quad_order_cover_tags``
     - ``quad_order.sby``, ``cover_tags``
     - the same, lane 0 only, its returns held back
     - ``c_all_tags`` reached at 17 clocks
     - 900
     - 403 s
   * - ``quad_order_cover_beats``
     - ``quad_order.sby``, ``cover_beats``
     - the same, lane 0 only
     - ``c_back_to_back`` reached at 15 clocks
     - 900
     - 272 s
   * - ``list_writer_pool``
     - ``dv/formal/list_writer/list_writer.sby``, ``pool``
     - pool allocator, 8 units
     - proved, k-induction at depth 2
     - 200
     - 62 s
   * - ``list_writer_pool_cover``
     - ``list_writer.sby``, ``pool_cover``
     - the same
     - every cover point reached within 24 clocks
     - 100
     - 4 s
   * - ``list_writer_lists_bmc``
     - ``list_writer.sby``, ``bmc``
     - list writer, 2 x 2 tiles, 8 pool units, no segment end
     - bounded only, no counterexample in 13 clocks
     - 400
     - 213 s
   * - ``list_writer_lists_cover``
     - ``list_writer.sby``, ``cover``
     - the same, memory and renderer always ready
     - every cover point reached within 16 clocks
     - 400
     - 120 s
   * - ``list_writer_segments``
     - ``list_writer.sby``, ``segments``
     - list writer, 2 x 2 tiles, 4 pool units, segment ends, no list property
     - bounded only, no counterexample in 14 clocks
     - 600
     - 215 s
   * - ``list_writer_segments_cover``
     - ``list_writer.sby``, ``segments_cover``
     - the same, memory and renderer always ready
     - every cover point reached within 11 clocks, the first segment end at 8
     - 400
     - 50 s

The times come from runs of the current RTL, two tasks at a time on the 8-core development machine beside simulation builds and a layout run, in three groups: the order lane tasks, the list writer tasks other than the pool, and the dispatch and order tasks with the pool. Every task passed. The last single ``make formal`` run, of an earlier revision under a load average of 20 to 27, took 2,481 s (41 minutes). A cover task spends most of its time writing the witness of each trace, for example about 8 of the 10 minutes of ``quad_order_cover_tags``. The depth of a bounded task is chosen to stay below ten minutes, because each further clock roughly doubles its run time.

How a proof is built
--------------------

Each folder of ``dv/formal`` holds a wrapper module that instantiates the units at the proof size and the SymbiYosys file. The dispatch and order folder and the list writer folder also hold a file with the same properties as concurrent assertions and a Verilator testbench. A wrapper contains:

- the environment, as assumptions over its inputs, with registers that follow the handshakes (``as_*``);
- helper registers that record what the environment has sent and what has come back, for example each quad's position and its number at that position;
- the properties, one boolean expression each (``a_*``);
- invariants that tie the tables and pipeline registers of the units to the helper registers (``h_*``), so that the properties are inductive.

In a proof the assertions are immediate, so that induction sees them in the same clock. In simulation the same lines are sampled at each clock edge outside reset. The order lane invariants read RAM contents through ``formal_ram_probe``, which the order lane tasks bind into every ``bkn_ram_1r1w``. The dispatch and order tasks leave it out, because their properties read no RAM and the probe only adds a read port per word. The first clock of every proof is in reset, and reset may be asserted again at any clock.

A proof by k-induction passes only if the base case holds for the first k clocks after reset and every run of k clocks that satisfies all assertions is followed by a clock that satisfies them too. Such a proof covers every reachable state, not only those near reset. The cover tasks show that the environment is not over-constrained: each cover point must be reached by a legal trace.

Quad order lane
---------------

The ordering properties are proved on one lane of the order unit, ``bkn_quad_order_lane`` with its parking storage ``bkn_quad_order_park``, at the specification's proof size. The lanes of the order unit share only the frame count, the ticket walk and the discard flags of the states. The wrapper drives the first two as the unit's top level does and gives no discard, so one lane stands for all four. The other half of the argument, that dispatch gives the lane only issues that meet the lane's assumptions, is checked in the dispatch and order model below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Tile size
     - 4x4 pixels, so the lane has one quad position per tile slot (``POSITION_BITS`` 1)
   * - Tags
     - 4 per lane, 16 in all (``TAGS`` 4)
   * - Parking credits and entries
     - 4 (``CREDITS`` 4, ``PARK_DEPTH`` 4)
   * - Tile slots
     - 2, so that the ticket walk takes 8 clocks. With 4 slots, as many positions as tags, the ``prove`` task did not finish within the time limit after the order unit gained its retire state and links (it had taken 265 s before).
   * - Return frame
     - 64 clocks with 4 reserved, from the package

The issue side follows what dispatch guarantees. A quad takes a free tag, never during the ticket walk, and carries its position's next ticket, a non-empty mask and an interval of one to four clocks. Its predecessor is the tag of the last ordered (free or dependent) quad issued at its position, and ``linked`` is set while that quad is in flight and may stay set after it has retired, as long as its tag has not been handed out again. A free quad is issued only when no earlier quad is pending at its position and the last one retired at least 5 clocks before, when blend has written it. An independent quad takes no credit, and its mask misses the masks of every quad issued at its position since the position last had none pending. Dispatch's view of the drain can lag, so an independent quad may also find nothing pending. A dependent quad may find its predecessor still pending or already retired, but a retired predecessor's tag has not been handed out again. The credits of the quads in flight never exceed the pool, and a quad stops counting once it has given its credits back early. The shader side is the one of the dispatch and order model: beats only for quads in flight, each target once in target order, spaced by the interval of the beat before, and clear of the reserved clocks of each frame. Reset may come at any clock.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
     - Result
   * - The return channel never blocks
     - ``a_no_protocol_error``: no legal beat is flagged or dropped, so parking always has room
     - proved
   * - Quads retire per position in issue order where their samples meet, none lost or duplicated
     - ``a_retire_order``: a retiring quad holds its position's retire ticket, the ticket of the oldest quad in flight there, or is independent and its mask misses the masks of every earlier quad in flight there. ``a_retire_ticket``: the notice carries the retire ticket after the retire, past every quad that has retired. ``a_retire_in_flight``: only a quad in flight with every beat back retires, once. ``a_retire_position``: the notice names the quad's position.
     - proved
   * - Each quad returns its credits once
     - ``a_credit_return``: credits come back early exactly when the specification's rule gives them back, 2 clocks after the later of the clock in which the retire ticket reaches the quad and the quad's issue, when no beat of the quad has returned by the clock after that. ``a_retire_credits``: otherwise the retire notice returns them.
     - proved
   * - Every beat leaves once, in order
     - ``a_beat_in_order``: every returned beat goes to blend once, in target order. ``a_beat_turn``: only while its quad holds its position's turn or is independent of every earlier quad in flight there, so no later quad overtakes on a sample it shares. ``a_beat_position``, ``a_retire_with_last_beat``.
     - proved
   * - A quad without credits retires within the retire latency
     - ``a_retire_bound``: 10 clocks from its last beat, the specification's figure, also for a quad that gave its credits back
     - proved
   * - A parked quad retires within the bound of its predecessor's retire
     - ``a_parked_bound``: 64 x 4 + 6 + 10 = 272 clocks from the clock its turn has come and its beats are back, the ordering model's bound at four parking entries
     - proved

Independent quads enter the lane only where ``FORMAL_INDEPENDENT`` is defined, in the ``independent`` and ``cover`` tasks. There the retire ticket of the wrapper is the ticket of the oldest quad in flight at the position. The ``independent`` task checks every property of the table except the parked bound with independent quads, bounded to 16 clocks, of which the ticket walk takes the first 8. The ``prove`` and ``park_bound`` tasks run without independent quads, with the retire ticket as a count of retires, so their invariants describe quads that retire in ticket order, and they cover the free and dependent quads only. They do cover the changed order unit: the retire state with its bitmap and waiting quad (both shown empty), the links with their tickets, and the decision one clock after the issue of a dependent quad without a link.

The ``prove`` task proves the first five rows by k-induction at depth 1 with Bitwuzla in about three minutes. Induction at depth 1 needs every reachable state to be described by invariants (``h_*``) over the lane's registers and the wrapper's helper registers:

- the tag table, the kept masks and the retire tickets hold the quad fields and the retire counts of the wrapper, once the walk has passed them;
- each beat in the arrival, ticket and retire stages and in the pick register belongs to a quad in flight and has its next target, and the beats of a quad returned so far are exactly those retired, in the pipeline and parked;
- each parking entry in use holds a beat of a quad with credits, no two of one quad share a target, and it is on the ready list if its quad holds its turn and on its quad's own list otherwise, each list in target order and ending at its tail;
- a quad that waits for its turn has a valid successor link from its predecessor, which is in flight at the same position with the ticket before;
- a quad without credits holds its turn, parks nothing, and its predecessor retired at least 5 clocks before, so no beat of the same position and target entered retire in the last 3 clocks;
- a quad that gave its credits back holds its turn and parks nothing, and its beats reach the ticket stage at least 3 clocks after its predecessor's retire;
- each give-back check in the unit's two-clock delay names a quad that has a beat in, or a quad with credits that holds its turn, and names it once.

The ``park_bound`` task proves the parked bound by k-induction at depth 1 with Bitwuzla. It assumes the invariants above, which ``prove`` has proved for every reachable state, and adds three of its own:

- the beat in the pick stage, arrived or picked, has ended by the first reserved clock of its frame (``h_pick_busy``), so the ready list picks in that clock unless its head is blocked by blend's spacing;
- a quad ages only from the clock its turn has come with every beat back, and its last beat is then in the arrival stage with age 0, in the ticket stage with age at most 1, in the pick register or retire stage within the bound, or on the ready list at index k with its age plus the clocks to the next reserved window plus 64 k plus 2 at most 272 (``h_age_stage``);
- a quad whose last beat is listed behind a beat of a quad that got its turn in the last 3 clocks has aged at most 2 clocks longer than that turn (``h_age_behind``). Blend's spacing blocks the head only in the 2 clocks after its quad got its turn, so a blocked window costs a waiting quad at most one frame, and only at the start of its wait.

With four parking entries, a quad's last beat waits behind at most three entries, so it is picked within the clocks to the next window plus 3 x 64 and retires 2 clocks later. This is within the 272 clocks of the ordering model.

The cover task runs with independent quads. It reaches, on the lane alone, back-to-back beats (step 11), credits given back early (``c_credits_back``, step 11), an independent quad retiring ahead of the retire ticket (``c_retire_early``, step 14), a retire in turn whose ticket passes an early retire (``c_pass_over``, step 15), a dependent quad retiring with parked beats ready after an independent quad was issued (``c_wake_after_early``, step 15), all four parking entries in use (``c_parked_full``, step 17), a quad with credits retiring from parking at least 4 clocks after its turn came (``c_parked_retire``, step 18), the same for a two-target quad (``c_parked_two_targets``, step 19), a four-target quad retiring and a position used a second time. The parked cases show that the parked bound is not vacuous at the proof size, and the early give-back shows the same for ``a_credit_return``.

Quad dispatch and order
-----------------------

The dispatch and order model runs ``bkn_quad_dispatch`` and ``bkn_quad_order`` together, four lanes, at the same size with 4 primitive slots.

The environment follows the specification. The rasterizer hands out primitive tokens in order, and a quad names a token already taken and no older than the last item of its lane. Quads have a non-empty mask. Every channel holds its payload until it is taken. The shader array returns only dispatched tags, from the clock after the dispatch handshake, each target exactly once in target order, with ``last`` on the final target. A beat starts only when the interval of the lane's previous beat has passed, and no beat or its interval reaches into the last 4 clocks of a frame. Frame position 0 is the clock after the last edge at which the order unit sees reset, which in the block is the first cycle after reset as the specification defines it, because the unit takes its reset from a flop in ``bkn_top``. A tile token or lane marker names the next token or a taken one, never older than the last item of its lane. A token named further ahead is handled by dispatch like the next one, so the model needs no case of its own for it. Pass modes, state flags and the ready inputs are free. The shader returns no discard, because discard changes data and not order, and each beat's colour carries its tag and target so that retired beats can be identified.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - Dispatch meets the issue assumptions of the lane proof
     - ``a_issue_after_walk``, ``a_issue_ticket``, ``a_issue_interval``, ``a_dispatch_tag_free``, ``a_dispatch_quad``. ``a_issue_predecessor``: a quad with credits names the last quad issued at its position, and that tag is either retired and not handed out again or still at the position. ``a_unparked_first``, ``a_unparked_written``: a quad without credits finds no earlier quad pending, and its predecessor's retire notice is at least 6 clocks old, after blend's last write of it.
   * - Dispatch forwards the accepted quads in order
     - ``a_dispatch_expected``, ``a_issue_with_quad``, ``a_issue_fields``
   * - Tags and credits are conserved
     - ``a_tag_conserved``: per lane, free tags, tags in flight, the tag in dispatch's output register and the tags of retire notices not yet applied partition the tags. ``a_credits_conserved``: free credits plus the credits of quads in flight, in dispatch's output registers and in notices not yet applied equal the pool, so no lane holds more than the pool. The wrapper clears a quad's credits when the give-back rule returns them, and ``a_credit_return`` checks the order unit's early returns against that rule on every lane.
   * - The lane properties on all four lanes together
     - the assertions of the lane proof with the same names, and ``a_retire_bound`` with both bounds

These are bounded only: the ``bmc`` task runs 2 tile slots, so that the ticket walks take 8 clocks, and finds no counterexample in 17 clocks. Before the changes for independent quads it ran 4 tile slots to 24 clocks, of which the walks took 16. A run of 4 slots to 20 clocks also passed (329 s), and 2 slots to 20 clocks did not finish within the time limit. Dispatch classifies quads from their 4-bit masks, so the run contains free, independent and dependent quads. The wrapper's retire ticket is the ticket of the oldest quad at the position that has not retired, in flight or waiting in dispatch. ``a_retire_order`` and ``a_beat_turn`` allow an independent quad ahead of it when its mask misses those of every earlier quad in flight there, ``a_independent_apart`` checks that dispatch makes a quad independent only then, and ``a_retire_ticket`` checks the retire ticket that the notice carries. They also run as concurrent assertions in ``formal_sva_quad_order`` and ``formal_sva_quad_order_busy``. The dispatch unit is not proved for every reachable state, so the lane proof holds for every issue sequence that meets its assumptions, and dispatch is shown to meet them only to that depth and in simulation.

The cover points are spread over three tasks, each with lanes 1 to 3 idle and two tile slots, because the solver reaches one group far sooner than all four together. The ``cover`` task reaches a quad accepted while an earlier quad waits at its position (``c_wait_behind``, step 11) and a quad that dispatch makes independent (``c_independent``, step 14). The ``cover_tags`` task holds back lane 0's returns and reaches all four tags of the lane in flight (``c_all_tags``, step 17). The ``cover_beats`` task reaches back-to-back beats (``c_back_to_back``, step 15). An assumption can only remove traces, so a point reached under it is also reachable in the full environment. The parked cases are reached by the lane's cover task, which is far smaller.

Tile list writer
----------------

The list writer is run at these sizes:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Render area
     - 2 x 2 tiles, frame or strip binning (one tile row per strip), held for the run
   * - Tail table
     - ``TILES`` 8, the smallest table with two entries per bank
   * - Cache
     - ``WAYS`` 2, ``LINES`` 8, ``RETIRE_ENTRIES`` 2, ``WRITE_TAGS`` 4
   * - Cleaning
     - ``DIRTY_CAP`` 0 and ``FRAME_RESERVE`` 2, so that every dirty way is written back. With two ways and a reserve of one, a slice that holds one way while the other stays dirty below the cap stalls the writer for good (seen in simulation), so the list writer refuses to elaborate with ``FRAME_RESERVE`` below two.
   * - Pool
     - 8 units of 512 bytes, below the specification's minimum, so that the ring is reused within a short trace

The environment sends one pass of whole triangles: a triangle's first beat has a hit or is a large primitive, each tile is hit at most once per triangle, hits in strip binning lie in the current strip, and strip ends and the pass end follow the specification. Triangles are numbered in submission order through the primitive ID. Each of the two write channels takes requests and then their data in order, and a burst is acknowledged in any order once its last beat is taken. The renderer releases each completed domain once, in order.

The list property uses one symbolic tile and one symbolic list position in the first two chunks. The wrapper keeps six words of the memory image, at symbolic addresses: the tile's header (head pointer and count), the entry at the position in a symbolic first chunk, that chunk's next pointer, the entry in a symbolic second chunk, and the primitive ID of a symbolic record slot. When the tile's domain is complete, the header must count exactly the tile's hits and point to a chunk. If it points to the symbolic chunk, the entry at the position must be written, and if that entry names the symbolic record slot, the slot must hold the ID of the triangle of that hit. Because every choice is symbolic, this covers every tile, position, chunk and record. The pool property follows one symbolic unit from its hand-out to its release.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
     - Result
   * - No pool unit or chunk is handed out twice before its release
     - ``formal_list_writer_alloc``: ``a_record_unit_fresh``, ``a_chunk_fresh``, ``a_chunk_not_record``, ``a_chunks_apart``, ``a_chunk_in_pool``, ``a_record_in_pool``, ``a_chunk_class`` on ``bkn_list_writer_alloc`` alone
     - proved, under the allocator's interface rules: a step runs only while more units are free than the list writer has reserved, and the step takes no more units than that reserve, a record unit is taken only in a step, a domain ends and a pass starts between steps, and releases return ended domains in order
   * - The list writer keeps those interface rules
     - ``a_alloc_end_alone``, ``a_alloc_room``, ``a_alloc_reserved``, ``a_alloc_record_in_step``, ``a_alloc_start_alone``, ``a_domain_end_bump`` in the full model
     - bounded, 13 clocks (``bmc``), and 14 clocks with segment ends (``segments``)
   * - The same pool property in the full model, and pool writes only to handed-out units
     - ``a_record_unit_fresh``, ``a_chunk_fresh``, ``a_write_in_use``, ``a_write_region``, ``a_write_channel``, ``a_strobe_whole``, ``a_data_last``
     - bounded, 13 clocks (``bmc``), and 14 clocks with segment ends on a pool of 4 units (``segments``)
   * - Every accepted triangle-tile hit appears exactly once, in order, in its tile's list
     - ``a_header_written``, ``a_header_count``, ``a_header_head``, ``a_pointer_written``, ``a_entry_written``, ``a_next_entry_written``, ``a_entry_record``, ``a_next_entry_record``, ``a_entry_slot``
     - not proved. The bounded run does not reach a completed domain: the earliest pool write is in clock 11 of its 13, and a domain completes only after its record blocks, its chunks and its headers are written and acknowledged. With memory and renderer always ready the first domain completes and is checked at clock 16 (``c_domain_checked``), and a bounded run to that depth did not finish within the time limit. The property is checked in simulation only.

The list property counts a tile's hits per pass, so the ``bmc`` and ``cover`` tasks assume that no segment ends on an exhausted pool (``as_no_segment``, on the unit's ``o_pool_exhausted``). The ``segments`` task drops that assumption and the list property. It runs the pool properties and the allocator's interface rules with a pool of 4 units, in which the first segment ends at step 8 (``c_segment_end`` of ``segments_cover``). A unit handed out after a segment end needs that segment's domain to complete and be released first, which lies beyond the depth of the task. The allocator proof covers that case for every reachable state, because it takes any domain end, of a strip or of a segment. The lists across segments are checked in simulation by ``list_writer_exhaust``, which follows each tile's list across the segments of a pass, and the pool properties across segments by ``formal_sva_list_writer_segments``.

The allocator proof needs invariants on the ring of units in use: the free count and the fresh units follow the bump and release pointers, a unit outside the ring is unused, the half units and spares of both classes belong to the open domain with their unused chunks unused, and domain ends wait for release in order.

The cover tasks reach a unit given back and handed out again and a spare half taken by the other class (allocator, 24 clocks), and a record unit, a chunk, the first pool write (12 clocks) and a completed domain whose list is checked (17 clocks) in the full model, with memory and renderer always ready.

Simulation of the properties
----------------------------

Every property above is also written as a concurrent assertion (``p_*``), in ``formal_quad_order_sva.sv`` and ``formal_list_writer_sva.sv``, each bound into its wrapper. The properties of the order lane proof have their twins in the dispatch and order model under the same names, checked on all four lanes, and so do the issue rules that the lane proof assumes. The ``formal_sva_*`` tests run each wrapper in Verilator with random legal stimulus, so the assumptions, the immediate properties, the invariants (of the list writer) and the concurrent assertions all run as checks. They are part of ``make test``. The invariants of the order lane proof run only in its proof tasks.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``formal_sva_quad_order``
     - 400 tiles of one to three primitives on four tile slots, random returns and ready inputs, mode and state changes, a reset in traffic
   * - ``formal_sva_quad_order_busy``
     - The same with every ready input and return at full rate
   * - ``formal_sva_list_writer_frame``
     - Frame binning, 18 triangles, random handshakes and acknowledgements
   * - ``formal_sva_list_writer_strip``
     - Strip binning, 40 triangles per strip, releases, a pool of 16 units
   * - ``formal_sva_list_writer_chain``
     - As the strip test, with the checked position in a list's second chunk
   * - ``formal_sva_list_writer_segments``
     - Frame binning, 40 triangles, a pool of 4 units, so that segments end. Only the pool properties and the allocator's interface rules are checked, and the test fails if no segment ends.

The list writer tests other than ``formal_sva_list_writer_segments`` run each pass twice. The first run records every input of every clock and reads all lists from its own memory image, checking each tile's list against the hits that it sent. The test then picks the longest list and a position in it, reads the chunk and record slot that the symbolic choices must name, and replays the same clocks from reset with those choices, so that the list assertions fire on a real list. A test fails if the list check never fires.

Known limits
------------

- The list contents of the list writer are not proved for every reachable state. A full proof needs invariants for the update pipeline, the ways, the tail table, the chunk images and the write launcher. The list property counts a tile's hits per pass, so it is checked only in passes without a segment end.
- The dispatch unit is not proved for every reachable state. That it issues only what the order lane proof assumes is bounded to the depth of the ``quad_order`` task and checked in simulation, so the ordering proof of free and dependent quads is complete for the order unit and bounded for the pair. The 17 clocks of that task hold the ticket walk of 8 clocks and 9 clocks of traffic after it.
- That the list writer keeps the allocator's interface rules is bounded (``bmc`` and ``segments``), so the pool property is proved for the allocator and bounded for the list writer.
- The induction proofs of the order lane (``prove`` and ``park_bound``) issue no independent quad. Their invariants describe quads that retire in ticket order, and a proof with independent quads needs invariants for the retire bitmap, the waiting quad and early retires. With independent quads in the mix, the lane properties, the return channel included, are bounded to 16 clocks (``independent``) and to 17 clocks in the dispatch and order model, and the parked bound of 272 clocks is checked only in simulation.
- The order lane proof drives no abort and no discard. A beat that breaks the return rules is outside its environment, so only the legal case of the return protocol is proved.
- No property checks the slot completion output of the order unit (``o_slot_done``).
- The frame length is a package constant, so the proofs run the full 64-clock frame. The induction covers it in full.
