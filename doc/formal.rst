Formal verification
===================

Two parts of the block are verified with SymbiYosys: the quad dispatch and order units, which keep quads in primitive order at each quad position, and the tile list writer, which turns triangle-tile hits into lists in memory. Each proof wraps its units at a small size, constrains the inputs to what the specification allows, and states every property as an assertion over the unit ports and a few helper registers. The pool allocator proof is complete. The quad ordering properties and the list contents of the list writer are checked to a bounded depth only, and in simulation.

Running the proofs
------------------

``make formal`` runs every proof task below, four at a time, and ``make formal-<name>`` runs one. Each task writes ``build/results/formal_<name>.result`` (``PASS`` or ``FAIL``) and a log that says what kind of result it is: proved, bounded to a depth, or every cover point reached. A bounded task that passes means only that no counterexample exists within its depth. A time-out, an undecided induction, a failed cover point or a missing tool is a ``FAIL``. The time limit of a task is 900 seconds (``FORMAL_TIMEOUT`` changes it). The runs go to ``build/formal/<name>``.

You need Yosys with its ``read_slang`` front end, SymbiYosys and the Yices SMT solver. Every proof uses the ``smtbmc`` engine with Yices.

.. list-table::
   :header-rows: 1

   * - Task
     - SymbiYosys file and task
     - Units and size
     - Result
     - Time
   * - ``quad_order``
     - ``dv/formal/quad_order/quad_order.sby``, ``bmc``
     - dispatch and order, 16 tags, 4 credits
     - fails: time limit at step 22 of 24, with no assertion failing in steps 0 to 21, on a machine shared with other builds
     - 900 s (limit)
   * - ``quad_order_cover``
     - ``quad_order.sby``, ``cover``
     - the same
     - fails: time limit at step 20 of 34, with ``c_wait_behind`` (step 11), ``c_back_to_back`` (step 15) and ``c_all_tags`` (step 17) reached and the four others not
     - 1,500 s (limit)
   * - ``list_writer_pool``
     - ``dv/formal/list_writer/list_writer.sby``, ``pool``
     - pool allocator, 8 units
     - proved, k-induction at depth 2
     - 18 s
   * - ``list_writer_pool_cover``
     - ``list_writer.sby``, ``pool_cover``
     - the same
     - every cover point reached within 24 clocks
     - 1 s
   * - ``list_writer_lists_bmc``
     - ``list_writer.sby``, ``bmc``
     - list writer, 2 x 2 tiles, 8 pool units
     - bounded only, no counterexample in 13 clocks
     - 259 s
   * - ``list_writer_lists_cover``
     - ``list_writer.sby``, ``cover``
     - the same, memory and renderer always ready
     - every cover point reached within 13 clocks
     - 40 s

The times were measured on the 8-core development machine. ``make formal`` takes about 12 minutes with four tasks at a time. The depth of the bounded task is chosen to stay below ten minutes: each further clock roughly doubles its run time.

How a proof is built
--------------------

Each folder of ``dv/formal`` holds a wrapper module that instantiates the units at the proof size, the SymbiYosys file, a file with the same properties as concurrent assertions, and a Verilator testbench. The wrapper contains:

- the environment, as assumptions over its inputs, with registers that follow the handshakes (``as_*``);
- helper registers that record what the environment has sent and what has come back, for example each quad's position and its number at that position;
- the properties, one boolean expression each (``a_*``);
- invariants that tie the tables and pipeline registers of the units to the helper registers (``h_*``), so that the properties are inductive.

In a proof the assertions are immediate, so that induction sees them in the same clock. In simulation the same lines are sampled at each clock edge outside reset. The invariants read RAM contents through ``formal_ram_probe``, which is bound into every ``bkn_ram_1r1w``. The first clock of every proof is in reset, and reset may be asserted again at any clock.

A proof by k-induction passes only if the base case holds for the first clocks after reset and every run of two clocks that satisfies all assertions is followed by a clock that satisfies them too. Such a proof covers every reachable state, not only those near reset. The cover tasks show that the environment is not over-constrained: each cover point must be reached by a legal trace.

Quad dispatch and order
-----------------------

The proof runs ``bkn_quad_dispatch`` and ``bkn_quad_order`` together at the specification's proof size:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Tile size
     - 4x4 pixels, so each lane has one quad position per tile slot (``POSITION_BITS`` 1, quad coordinates fixed to the lane's class)
   * - Tags
     - 16 in all, 4 per lane (``TAGS`` 4)
   * - Parking credits
     - 4 (``CREDITS`` 4)
   * - Tile slots
     - 4, so a lane has as many positions as tags
   * - Primitive slots
     - 4
   * - Return frame
     - 64 clocks with 4 reserved, from the package. The units have no frame parameter.

The environment follows the specification. The rasterizer hands out primitive tokens in order, and a quad names a token already taken and no older than the last item of its lane. Quads have a non-empty mask. Every channel holds its payload until it is taken. The shader array returns only dispatched tags, from the clock after the dispatch handshake, each target exactly once in target order, with ``last`` on the final target. A beat starts only when the interval of the lane's previous beat has passed, and no beat or its interval reaches into the last 4 clocks of a frame. Frame position 0 is the first cycle after reset, as the specification defines it. A tile token or lane marker names the next token or a taken one, never older than the last item of its lane. A token named further ahead is handled by dispatch like the next one, so the proof needs no case of its own for it. Pass modes, state flags and the ready inputs are free. The shader returns no discard, because discard changes data and not order, and each beat's colour carries its tag and target so that retired beats can be identified.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
     - Result
   * - Quads retire per position in issue order
     - ``a_retire_order``: a retiring quad has the number of the next quad to retire at its position. ``a_retire_position``, ``a_issue_fields``: the order unit learns the quad's position and tag at its dispatch.
     - proved
   * - No quad lost or duplicated
     - ``a_dispatch_expected``, ``a_dispatch_quad``: dispatch forwards the accepted quads in order. ``a_dispatch_tag_free``: a tag in flight is never handed out. ``a_retire_in_flight``: only a quad in flight with every beat back retires, once. ``a_retire_bound``: a quad whose beats are back and whose turn has come retires within 10 clocks, the specification's retire latency.
     - proved
   * - The return channel never blocks
     - ``a_no_protocol_error``: no legal beat is flagged or dropped. ``a_beat_in_order``, ``a_beat_position``: every returned beat leaves the order unit once, in target order, with its quad's position and mask. ``a_retire_with_last_beat``.
     - proved
   * - Tags and credits are conserved
     - ``a_tag_conserved``: per lane, free tags, tags in flight, the tag in dispatch's output register and the tags of retire notices not yet applied by dispatch partition the tags. ``a_credits_conserved``: free credits plus the credits of quads in flight, of quads in dispatch's output registers and of retire notices not yet applied equal the pool. ``a_retire_credits``: a retire returns what its quad took.
     - proved
   * - A quad that takes no credit finds no earlier quad pending
     - ``a_unparked_first``. ``a_unparked_written``: the quad is dispatched at least 6 clocks after its predecessor's retire notice, so after blend's last write of the predecessor (5 clocks after the notice).
     - proved
   * - A parked quad retires within the bound of its predecessor's retire
     - ``a_retire_bound`` for quads that hold credits: 64 x 4 + 6 + 10 = 272 clocks, the ordering model's bound at four parking entries.
     - not proved. The bounded task is shorter than the bound, and the cover points that show a parked quad retiring were not reached in the run above. In the ``formal_sva_quad_order`` simulations the test fails unless a quad with credits retires.

Every result of this table other than the bound is bounded to the depth of the ``bmc`` task. The k-induction invariants of the unit before parking tied every table and pipeline register of the order unit to the helper registers. They do not hold for the parking storage, its lists and its wake, and they were removed with it. A new set for the parking lists is not written, so the quad ordering properties are not proved for every reachable state.

The cover task keeps lanes 1 to 3 idle and runs two tile slots (``-G TILE_SLOT_COUNT=2``), so that the ticket tables take 8 clocks to clear instead of 16. Every cover point is on lane 0. It is meant to reach, within 34 clocks, a quad accepted while an earlier quad waits at its position, all four tags of a lane in flight, a four-target quad retiring, a position used a second time, back-to-back beats on a lane, a parked quad retiring from parking (``c_parked_retire``) and a parked two-target quad retiring from parking (``c_parked_two_targets``). The last two would show that the parked-quad bound is not vacuous at the proof size. In the run above the solver needed 4 to 5 minutes per clock past step 15, and the task ended at its time limit before reaching them.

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
     - bounded, 13 clocks
   * - The same pool property in the full model, and pool writes only to handed-out units
     - ``a_record_unit_fresh``, ``a_chunk_fresh``, ``a_write_in_use``, ``a_write_region``, ``a_write_channel``, ``a_strobe_whole``, ``a_data_last``
     - bounded, 13 clocks
   * - Every accepted triangle-tile hit appears exactly once, in order, in its tile's list
     - ``a_header_written``, ``a_header_count``, ``a_header_head``, ``a_pointer_written``, ``a_entry_written``, ``a_next_entry_written``, ``a_entry_record``, ``a_next_entry_record``, ``a_entry_slot``
     - not proved. The bounded run does not reach a completed domain: the earliest pool write is in the last of its 13 clocks, and a domain completes only after its record blocks, its chunks and its headers are written and acknowledged. The property is checked in simulation only.

The full model assumes that no segment ends on an exhausted pool (``as_no_segment``), because the wrapper counts a tile's hits per pass. Segments are checked in simulation by ``list_writer_exhaust``, which follows each tile's list across the segments of a pass.

The allocator proof needs invariants on the ring of units in use: the free count and the fresh units follow the bump and release pointers, a unit outside the ring is unused, the half units and spares of both classes belong to the open domain with their unused chunks unused, and domain ends wait for release in order.

The cover tasks reach a unit given back and handed out again and a spare half taken by the other class (allocator, 24 clocks), and a record unit, a chunk and the first pool write (full model, 13 clocks, with memory and renderer always ready).

Simulation of the properties
----------------------------

Every property above is also written as a concurrent assertion (``p_*``), in ``formal_quad_order_sva.sv`` and ``formal_list_writer_sva.sv``, each bound into its wrapper. The ``formal_sva_*`` tests run each wrapper in Verilator with random legal stimulus, so the assumptions, the immediate properties, the invariants (of the list writer) and the concurrent assertions all run as checks. They are part of ``make test``.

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

The list writer tests run each pass twice. The first run records every input of every clock and reads all lists from its own memory image, checking each tile's list against the hits that it sent. The test then picks the longest list and a position in it, reads the chunk and record slot that the symbolic choices must name, and replays the same clocks from reset with those choices, so that the list assertions fire on a real list. A test fails if the list check never fires.

Known limits
------------

- The list contents of the list writer are not formally proved. A full proof needs invariants for the update pipeline, the ways, the tail table, the chunk images and the write launcher.
- The quad ordering properties are bounded, not proved. The parked-quad bound (272 clocks) is longer than the depth of the bounded task, so no counterexample to it can appear there. The bound is measured in simulation by the quad order unit tests (``quad_order_heavy``, the ``quad_order_reverse_*`` tests and the case replays), which print the worst delay beside it.
- No property checks the slot completion output of the order unit (``o_slot_done``).
- The frame length is a package constant, so the proof runs the full 64-clock frame. The induction covers it in full.
