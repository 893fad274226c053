Baikonur-TBR microarchitecture
==============================

The block is a binning front end and a rendering back end that meet only in memory, plus a command queue that feeds both with pass state. All units run on ``i_clk`` and reset together. Shared types are in ``bkn_pkg``. RAMs, FIFOs, skid buffers and arbiters come from ``rtl/common``.

Units
-----

=====================  ==========================================================================================
Unit                   Job
=====================  ==========================================================================================
``bkn_regs``           APB4 registers, interrupt status and enables, ring pointers, QoS values, counters
``bkn_cmdq``           Descriptor fetch and check, state table load, one binning copy and two rendering copies of the pass state, pass sequencing, pass-done
``bkn_bin_setup``      Stream input buffer, z clamp, double area, orientation swap, culls, tile box, large-primitive decision
``bkn_tile_overlap``   Walk of the tile box in 4x4-tile blocks, one block per clock, conservative tile test, up to four hits per clock
``bkn_list_writer``    Record blocks, list chunks, tail table, write-combining buffer, pool allocator, flush and headers, domain completion
``bkn_mem_port``       Two AXI4 managers, stream arbitration with aging, read reorder per stream, write acknowledgement routing
``bkn_tile_sched``     Tile visit order, colour and depth-stencil slot allocation by footprint, domain sequencing, store bookkeeping per slot
``bkn_list_reader``    Header, chunk and record prefetch for up to 16 tiles, merge with the large list, pool release
``bkn_tri_setup``      Edge coefficients at the tile origin, top-left bias, depth plane, pixel box in the tile
``bkn_raster``         8x8-block tests, quads into four lane queues, sample masks, depth interpolation
``bkn_zs``             Early and late depth and stencil tests against the tile buffer
``bkn_quad_dispatch``  Tags, issue tickets, parking credits, primitive slots and the side channel
``bkn_quad_order``     Return intake, parking, retire tickets, in-order retire, tile completion per slot
``bkn_blend``          Blend per lane, read-modify-write of the colour words
``bkn_tile_buffer``    Colour, depth and stencil RAMs per lane and bank, fast-clear flags, port arbitration
``bkn_resolve_store``  Resolve, format packing and write-out of a finished slot
``bkn_tile_load``      Clear or load of a slot before it renders
=====================  ==========================================================================================

Channels
--------

Every channel is valid/ready with the payload type of ``bkn_pkg`` unless it is marked as a pulse. A producer names its ports ``o_<channel>_valid``, ``i_<channel>_ready`` and ``o_<channel>``; the consumer names them ``i_<channel>_valid``, ``o_<channel>_ready`` and ``i_<channel>``. Per-lane channels are packed arrays indexed by lane. The top level connects the channels by these names.

==================  =======================  ========================  ==================  =================================================
Channel             Producer                 Consumer                  Payload             Notes
==================  =======================  ========================  ==================  =================================================
``state_write``     cmdq                     bin_setup, zs, blend,     ``state_write_t``   Pulse (valid only). One state record per beat, tagged with the copy it belongs to
                                             quad_dispatch, order,
                                             tri_setup
``bin_tri``         bin_setup                tile_overlap              ``bin_tri_t``       Triangles and end-of-strip and end-of-pass tokens
``bin_hits``        tile_overlap             list_writer               ``bin_hits_t``      Up to four hits per beat. ``first`` on the triangle's first beat
``domain``          list_writer              tile_sched                ``domain_t``        A strip or segment whose writes are all acknowledged
``slots_idle``      list_writer              bin_setup                 3-bit count         Level. Domain slots in ``DOMAIN_IDLE``
``strip_opened``    list_writer              bin_setup                 --                  Pulse. A strip domain started, at the edge that also moved ``slots_idle``
``release``         list_reader              list_writer               ``release_t``       Pulse. Pool units up to ``pool_end`` may be reused
``job``             tile_sched               list_reader               ``tile_job_t``      Tiles in visit order, each with its slot
``job_mark``        tile_sched               list_reader               ``job_mark_t``      Beside ``job``: last tile of its domain, last tile of its pass
``reader_domain``   tile_sched               list_reader               ``domain_t``        Each domain, ahead of its jobs, with its pool range
``scan_req``        tile_sched               list_reader               ``mem_req_t``       Header bursts of a segment's scan. The reader answers with the pulse ``scan_data_valid`` and ``scan_entries``, one flag per header of the beat
``store_end``       tile_sched               resolve_store             ``copy_t``          Pulse with the store job of a pass's last tile
``prep``            tile_sched               tile_load                 ``tile_job_t``      Clear or load of the slot
``store_job``       tile_sched               resolve_store             ``tile_job_t``      Job of a slot, given when the slot opens
``pair``            list_reader              tri_setup                 ``pair_t``          Triangles of a tile in submission order, between tile start and tile end tokens
``setup``           tri_setup                raster                    ``setup_t``         One triangle-tile pair per clock
``raster_quad``     raster                   zs                        ``raster_quad_t``   Per lane. Tile start and end tokens appear on every lane
``prim_token``      raster                   quad_dispatch             ``prim_token_t``    One per triangle-tile pair that produced a quad, in order
``hiz_query``       raster                   hiz                       ``hiz_query_t``     Pulse per triangle window. ``hiz_reject`` (one bit per 8x8 block) answers it ``HIZ_LATENCY`` clocks later
``hiz_deal``        raster                   hiz                       ``hiz_deal_t``      Pulse per lane, in the clock of the answer: the quads per block that the lane queue takes from the window
``hiz_update``      zs                       hiz                       ``update_t``        Pulse per lane. Depth that a quad's early or late test wrote: the samples, their values and the quad's block
``hiz_release``     zs                       hiz                       ``block_t``         Pulse per lane. The early lane has passed a quad of a depth-writing state
``hiz_raise``       zs                       hiz                       ``block_t``         Pulse per lane. A quad left the early lane late
``hiz_lower``       zs                       hiz                       ``block_t``         Pulse per lane. A late quad's pending count fell
``zs_quad``         zs                       quad_dispatch             ``zs_quad_t``       Per lane, after the early test. Killed quads are not forwarded, except as markers
``issue``           quad_dispatch            quad_order                ``issue_t``         Pulse per lane. Written into the tag table at dispatch
``retire``          quad_order               quad_dispatch, zs         ``retire_t``        Pulse per lane. Frees the tag, credits and primitive reference
``credit_return``   quad_order               quad_dispatch             ``credit_count_t``  Level per lane. Credits given back this clock by quads that can no longer park
``retire_beat``     quad_order               blend, zs                 ``retire_beat_t``   Pulse per lane, from the retire pipeline
``survivors``       zs                       blend                     ``quad_mask_t``     Level per lane. Samples of the beat in blend's write stage that passed the late test
``slot_done``       quad_order               tile_sched, then store    ``tile_slot_t``     Pulse. Every quad of the slot has retired and the tile end has passed
``slot_free``       resolve_store            tile_sched, tile_load     ``tile_slot_t``     Pulse. The colour slot's store has been issued and read out of the buffer
``zs_end``          zs                       tile_sched                ``tile_slot_t``     Pulse. Depth-stencil slot whose tile end has passed every early lane and which has no late quad pending
``zs_free``         tile_sched               hiz                       ``tile_slot_t``     Pulse. Depth-stencil slot given back
``pass_stored``     resolve_store            cmdq                      ``copy_t``          Pulse. Every store of the pass copy is acknowledged
``slot_ready``      tile_load                zs, resolve_store         32-bit mask         Level. Slot prepared (cleared or loaded)
==================  =======================  ========================  ==================  =================================================

Pass state reaches the units as levels: ``o_bin_pass`` (``pass_t``) with ``o_bin_valid`` and ``o_bin_copy`` for the binning side, and ``o_rnd_pass[2]`` with ``o_rnd_valid[2]`` for the two rendering copies. A unit takes the copy named by the work it holds and never a live register.

Payload conventions
^^^^^^^^^^^^^^^^^^^

- The command queue raises ``o_bin_valid`` only after every state record of the pass has been written, and holds ``o_bin_pass`` steady while the pass is open. A rejected descriptor, and a fetch cancelled by an abort, is shown as ``o_bin_drop`` high with ``o_bin_valid`` low, held until bin setup reports the pass's TLAST. Both drop for at least one clock between passes. Bin setup raises TREADY only from the clock after it starts a pass on either signal until that pass's TLAST enters its input buffer, so the buffer holds beats of the started pass only. Records with ``bin_copy`` set arrive only while no binning pass is open.
- ``o_rnd_pass[c]`` is valid only after its state records are written. Sizes and counts in ``desc_t`` hold real values. ``tile_slot_stride`` is 65,536 divided by ``slots_per_bank``, in colour bytes.
- ``bin_hits.hit_tile`` is the pass-wide raster tile index. A triangle with no hits produces no beat, and its last beat may carry no hits. Tokens and large primitives are one beat each, with ``first`` and ``last`` set. A large primitive's beat carries its tile box in ``hit_tile`` (x0, y0, x1, y1 in elements 0 to 3) with ``hit_valid`` clear, and the list writer widens the domain's ``large_x0`` to ``large_y1`` with it when the primitive enters the large list.
- ``edge_t.origin`` is the exact edge value at the first sample reference of the tile (the centre of its first pixel). ``step_x`` and ``step_y`` are per 1/256 pixel, so a pixel step is the step shifted left by 8. The pixel box of ``setup_t`` is inclusive, in tile pixel coordinates, and an empty box has x0 greater than x1. For D24 passes the planes carry the scaled plane. ``planes.slot`` is assigned by dispatch.
- The pool fields of ``domain_t`` and ``release_t`` count 512-byte pool units from ``pool_base``, and an end is exclusive. Releases come in domain order. The list writer takes ``i_bin_pass`` at the first beat of a pass and holds ``o_bin_hits_ready`` low after the pass's end token until ``o_bin_done``.
- A ``retire_beat`` carries the quad's tag, its first and last beat flags, the ``late`` flag and, on the first beat, the shader's depth and discard bits. Its mask is the dispatched mask less the discarded pixels, and the order unit keeps that mask for the quad's later beats. For a late quad the depth unit runs the late test on the first beat, keeps the passing mask per lane and tag, and applies it to the later beats, so blend writes only samples that passed. ``retire.late`` lets the depth unit count the late quads still pending at each position.
- ``domain.segment`` marks a frame-binning domain that pool exhaustion ended. Its ``large_x0`` to ``large_y1`` give the union of the tile boxes of the domain's large primitives, inclusive, and the box is empty when ``large_x0`` is greater than ``large_x1``. A job with ``segment_final`` low stores every sample of every target and of depth-stencil unresolved to scratch and writes no target. A job with ``loaded`` high fills its slot from scratch instead of from the clear value or the target.
- ``prim_sequence`` counts primitive tokens from 0 after reset and wraps. The rasterizer holds a quad while its token is still in the rasterizer's token queue, so dispatch always sees a primitive's token before its quads. A tile token carries the sequence of the last token issued before it. The rasterizer is never more than 15 tokens ahead of the tokens that dispatch has taken, so at most 240 primitives are open at once. A lane can trail the taken tokens by up to those 240, so the rasterizer decides a quad's release from the number of queued tokens and not from the sign of the 8-bit distance. When the rasterizer issues a token, every lane that gets no quad with it, and whose last item carries a sequence 64 or more below the token's, receives a marker (``PAIR_MARKER``, no samples) carrying the token's sequence, so consecutive items on a lane differ by at most 64. The early depth and stencil lane drops a quad whose samples all fail, unless the last item it sent on carries a sequence 64 or more below the quad's. It then sends the quad on as a marker with the quad's sequence. Consecutive items at dispatch therefore differ by at most 127, and a lane whose quads all fail the early test still closes its tokens well inside the 240.

Memory clients
^^^^^^^^^^^^^^

Read clients (``cmd``, ``list``, ``load``) have ``o_<client>_rd_req_valid``, ``i_<client>_rd_req_ready``, ``o_<client>_rd_req`` (``mem_req_t``) and the data channel ``i_<client>_rd_data_valid``, ``o_<client>_rd_data_ready``, ``i_<client>_rd_data`` (``mem_rdata_t``). Data returns in request order, one beat per clock at most, with ``last`` on each burst's final beat. Write clients (``bin``, ``store``) have the request channel (``mem_wreq_t``), the data channel ``o_<client>_wr_data_*`` (``mem_wdata_t``) in request order, and the pulse ``i_<client>_wr_ack_valid`` with ``i_<client>_wr_ack_tag``, one per acknowledged burst, in any order. A request must not cross a 256-byte boundary or exceed eight beats. The ``bin`` client has two request and data channels, element ``m`` carrying only bursts whose address bit 8 is ``m`` (the bursts of manager ``m``), each in request order, so that binning can write two beats per clock. Its acknowledgements stay one channel. The ``store`` client also has two request and data channels, one per store engine, each carrying bursts for either manager in its own request order. Its acknowledgements are one channel too. The ``urgent`` flag of a waiting ``bin`` request can rise when the strip of the write ends, and the port takes the stream (binning or flush) from the flag at the handshake. The other request fields are held until the handshake. On a ``store`` request ``urgent`` marks the first burst of a newly finished tile. The list writer drives ``o_strip_binning`` into the port while a strip-binning pass is in it.

Every request and write data channel enters the port through a ``bkn_skid`` buffer, so each ready is a register and no client's valid reaches the arbitration of another in its clock. A request is granted at the earliest in the clock after its handshake. The abort phases and each stream's QoS choice reach the arbitration through registers, so a write of the QOS register applies one clock later. A write place of a manager is taken at the grant, one clock before AWVALID, and is free again in the clock of the burst's B handshake, so the next grant can use it at once. The first W beat of a burst moves in the clock of its AW handshake when no earlier burst of that manager is still sending data. These are the earliest times that the specification's Binning rate allows.

Each manager counts its store W beats from grant to data (``STORE_LEAD_BEATS``, 8), its store places and its first-burst places from grant to the registered B response (``STRIP_STORE_PLACES``, 12, and ``FLUSH_FIRST_PLACES``, 2). The specification's store rules are masks on the store lanes' requests, and a first store burst is given the highest arbitration level. Without the lead in beats the store addresses would run ahead of their data by as many bursts as there are write places, and the first burst of a newly finished tile would wait behind all of them. Outside strip binning the counts hold back store bursts only, so binning and flush writes never wait for them. While ``i_strip_binning`` is high, no store burst is granted past 12 places on either manager, and a binning or flush write is granted only while neither manager's store count, less a response being taken in the same clock, is above 12. Stores granted for an earlier pass, or between two strip passes, can hold all 16 places when a strip pass starts, and the first list write then waits for their responses. From its grant on, the stores of both managers stay within 12 places until the pass ends, so the specification's count from the first list write's AW handshake holds on both managers. In strip binning a waiting request on a ``bin`` channel masks the older store bursts of its manager as a flush write does, because a write-back forced by the dirty-line cap stalls the update stage until it is launched.

Tile scheduler
--------------

The tile scheduler turns each completed domain into tiles in visit order, gives every tile a colour slot (``slot``) and a depth-stencil slot (``zs_slot``) of the tile buffer, and hands the same job to three places at once: the list reader (``job``), the clear or load (``prep``) and the store (``store_job``). The scheduler does not wait for a tile to render before it allocates the next one, so as many tiles are in flight as the slots of the pass allow, and they finish in any order. ``bkn_tile_sched_slots`` keeps the slots of one kind, and the scheduler has one for each kind. A tile is allocated in the clock in which both find a slot. Slots are taken lowest first in the bank that was not used last, and a bank takes a new pass's layout of a kind only once all its slots of that kind are free (see Passes in flight).

Rendering order among the allocated tiles is not decided here. The list reader interleaves their pairs, so tiles end, and are stored, in the order in which their lists end. The scheduler therefore keeps no order among slots. It parks ``slot_done`` only for the pass-overlap hold, and stores, ``slot_free`` and ``store_end`` work per slot.

List reader
-----------

The list reader keeps up to 16 tiles in contexts, from the job to the end of their merge, and up to 16 of them open at once. Each context prefetches its tile header, its chunk chain and the large list of its domain, so the tiles that follow the open ones are prefetched while fewer than 16 are open. At the footprints of the raster target the slots of the pass bound the tiles in flight before the contexts do. A tile becomes open, in job order, once both of its lists have started and its slot is ready (``i_slot_ready``, the tile load's ``o_slot_ready``). Its tile start pair is sent then, and no pair of it leaves before. A tile whose slot waits for a load therefore holds only the tiles behind it in job order, never an open tile, so a load that waits for the store of an open tile (a pass that loads the target of the pass before, or a segment's tile that loads the store of the same tile from the segment before) cannot stall the reader.

Open tiles take turns, round robin. In each turn a tile gives one item: its next entry, merged from its tile list and the large list by ordering key, or its end. A tile's pairs therefore stay in its own submission order between its tile start and tile end, while its consecutive pairs are spaced by the pairs of the other open tiles. A tile ends its merge when both lists are at their end, and its context is free again at once, so a tile with a far longer list than its neighbours stays open while new tiles join behind it.

Open tiles are kept close together in submission order. Every clock the smallest key of the open tiles' next entries (the domain's age, then the block distance) is found in two registered stages, and a tile whose next entry lies more than ``KEY_WINDOW`` (8) record blocks past it waits for its turn. Without this, tiles drift apart along the submission order and a triangle's entries in two neighbouring tiles are read twice, in different groups. The window applies among the tiles of the domain of the smallest key. Tiles of other domains take their turns freely, so a long tile at the end of a strip does not hold the next strip back.

==========================  ======================================================================
Storage                     Contents
==========================  ======================================================================
Contexts (16)               Job, domain, header, chain state. A free mask gives contexts out, and a ring of positions keeps the job order for header reads, list starts and admission
Chunk segments (64 and 32)  Chunk images of the tile lists and of the large lists, up to 8 and 4 per context. Every context without a segment can always take one, so open tiles never wait for segments held by tiles that are not open
Head words (16 per list)    The keyed word of each context's next entries, filled one word per clock from the segments
Open groups (16)            Groups of entries that share a record block, oldest first, with their slot mask and member count
Item queue (256)            Start, entry and end items in output order, each with its job
Record and ID rings         Record beats (256) and ID beats (128) of the closed groups, in close order
==========================  ======================================================================

Entries are grouped by record block across tiles. An entry joins an open group of its block whatever its tile, and opens a new group otherwise. A group closes once it has taken no entry for 40 clocks, when it has 15 members, or when a new group needs its place, oldest first, and its reads go out then: one burst per run of slots, plus the ID beats it needs (beat 14 for slots 0 to 7, beat 15 for slots 8 to 13). A run that reaches slot 13 brings beat 15 and beat 14 along, and a beat the group does not need is dropped on arrival. Entries of two tiles that name one record read it once. The output issues items in queue order, each entry once its group is closed and its beats have arrived, and a group's ring space is freed once it and every older group have served all their members. Ring space is reserved as entries join their groups, not when a group closes, because a group that waited at its close for space held by older groups could wait for members that sit behind its own items in the queue.

The output releases a domain's pool range once the last tile of the domain has started and every tile of it has ended, oldest domain first. The reader's rate is bound by its read data, one beat per clock: a triangle pair costs its record beat, a share of an ID beat and of a chunk. ``list_reader_rate`` gives the figures (see Budgets).

Read bound with scattered triangles
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

With long lists of local triangles the read data binds, as above. With small triangles scattered over the render area the read places bind first. A read holds one of its manager's 32 places from its grant to its last data beat, about 105 clocks at a memory latency of 100, so each manager completes at most about 0.30 reads per clock, whatever their length. A record block sends its records 0 to 7 to manager 0 and its records 8 to 13 and both ID beats to manager 1, because a block is 512-byte aligned and the manager follows address bit 8. Scattered triangles put about two entries in each group, each entry of its own record, so a group costs about two single-beat record reads and one ID read. Per triangle pair that is about 0.43 record reads and 0.5 ID reads on manager 1, and 0.57 record reads on manager 0:

================================  =============  =============
Figure                            Manager 0      Manager 1
================================  =============  =============
Reads per triangle pair           0.57           0.93
Reads per clock at the limit      0.30           0.30
Triangle pairs per clock, bound   0.53           0.33
================================  =============  =============

The top-level probe of ``top_raster_random_16x16`` (16-pixel triangles at depth complexity 2, 16x16 tiles, memory 100 cycles) agrees: 0.40 triangle pairs per clock, with manager 1 at its 32 reads in 60% of the clocks and manager 0 at about 19 reads in flight. The raster target needs about 0.83 pairs per clock there, which would take about 77 places on manager 1 at one read per record. Longer reads do not help, because a read of the whole upper half of a block costs 8 data beats for about two records. Only more entries per group do, which takes more neighbouring tiles open together, so that the hits of one triangle in two tiles share a record read.

Open tiles behind a stalled back end
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A tile's context is free once its merge has ended, but its items stay in the item queue until the output sends them, and the tile keeps its slots until its end has passed the depth unit. When the back end stalls, the item queue fills with whole tiles that are merged but not yet sent. ``top_raster_random_16x16`` with 1,024-pixel triangles shows it: of 28.8 depth-stencil slots in use, 20.3 belong to tiles whose start pair has not left the reader, 3.1 to open tiles and 5.3 to tiles whose list has ended but not yet passed the depth unit, while parking credits stall 52% of the lane clocks. Only about 2.4 tiles are then in the merge at once, so the layers of one tile leave the reader close together and most of their quads are dependent. The interleave is set in the merge, not at the output, so keeping the merge from running more than a few tiles ahead of the output would leave the slots to more tiles open in the merge together.

Separate colour and depth-stencil slots
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A tile holds its colour slot from allocation until its store has read it out (``slot_free``). It holds its depth-stencil slot only while depth can still change or be read, so the tiles that wait for their last returns and their store do not keep others from opening. The rule of the specification (Tile slots) is kept as follows:

=========================================  ===============================================================================================
Condition                                  Where it is seen
=========================================  ===============================================================================================
Tile end passed on every lane              Each early lane reports a tile end item when it leaves the compute stage. ``bkn_zs`` gathers the four lanes per depth-stencil slot
No late-Z quad pending                     Each early lane counts its pending late quads per depth-stencil slot, raised and lowered with the per-position counts
Depth stored or discarded                  Set at allocation from the pass's ``depth_discard`` and ``segment_final``, cleared by the ``slot_free`` of the tile's colour slot
=========================================  ===============================================================================================

``bkn_zs`` reports one finished depth-stencil slot a clock on ``zs_end``. The tile scheduler acts on the report ``END_DELAY`` (8) clocks later, because the last early test's hierarchical-Z update and the last count fall land four clocks after they are reported, and hierarchical Z marks the slot's blocks fresh at the free (``zs_free``). Without that delay the next tile of the slot could start from the previous tile's range.

A quad, a tile token and every job carry both slots. The tile buffer's colour banks take their layout from the colour slot of a clear and the depth and stencil banks from its depth-stencil slot. Depth and stencil addresses of the early lane, the load and the store use ``zs_slot``, and the colour addresses of blend, the load and the store use ``slot``. The order unit and blend see only the colour slot, so a retire notice and a retire beat name the colour slot. Each early lane therefore keeps the depth-stencil slot of every colour slot, learned from its tile tokens, and the late lane of the same lane and the pending counts look it up there. The entry stays valid while the tile has late quads, because the tile keeps both slots until then. ``slot_ready`` stays indexed by the colour slot and rises once both slots of the tile are prepared.

Rasterizer
----------Rasterizer
----------

The rasterizer walks each pair in windows 16 pixels wide and 16, 8 or 4 rows tall (1x, 2x, 4x), one window per clock. A window starts on a block column (a multiple of 8 pixels), and at 1x also on a block row, so it touches at most two block columns and two block rows. Windows of 8 and 4 rows start on the pair's first quad row, because they touch at most two block rows from any quad row, and a start on a block row would add a row of windows. Within a 16-pixel tile this start adds no window. In a 32-pixel tile it can add a window column or row to a pair, which costs rate only where windows and not lanes bound it. A triangle window asks hierarchical Z which 8x8 blocks of the tile reject it in the clock it enters the cover stage (``hiz_query``), and its coverage waits ``HIZ_LATENCY`` clocks for the answer. The answer is registered with the window on arrival, and the samples in rejected blocks are cleared in the next clock, when the window is dealt to the lane queues and ``hiz_deal`` reports the quads that each lane takes. The lane queues and the token queue are ``HIZ_LATENCY`` entries deeper to keep one window per clock. Windows that are held for the answer are not yet counted in ``hiz_deal``, so hierarchical Z reads its counts again just before it answers and counts the two windows that are answered but not yet dealt from their covered and rejected blocks (see Hierarchical Z).

List writer tail table
----------------------

``bkn_list_writer_tail`` holds the tail of every tile's list in four banks of 4,096 entries (``MAX_TILES`` / ``TAIL_BANKS``), banked by the low tile bits so that the header walk reads four tiles a clock. An entry with a generation of 0 holds no list. The update pipeline reads a tail when it installs a list in a way and writes it back when the way is evicted or its domain ends. The header walk reads the tails of an ended domain and clears the entries that held a list. Every write is staged one clock before it reaches the RAM, and a read of the staged entry takes the staged data.

After a reset, and after an abort, whose clear phase resets the list writer, the table is cleared in the background. The RAM starts from any value after power-up and holds the aborted pass's tails after an abort, so no entry may be used before it is cleared. The clear writes one address of every bank per clock, so it passes four tiles a clock in tile order from tile 0 and ends 4,096 clocks after reset when nothing else writes the table. It takes the write ports only in clocks in which no bank has a staged write. The count of cleared tiles is a register (``o_cleared``, all ones once the clear has ended), and only the work that needs an entry beyond it waits:

===============================================  ===========================================================================================
Work                                             Waits until
===============================================  ===========================================================================================
A slice in the cache's first stage               Each of its tile lists lies below the cleared count. The flag (``s1_cleared_r``) is registered as the slice enters the stage, so it adds nothing to the path from the way lookup to the staged tail write address
A header granule of the walk                     The last tile that the granule walks lies below the count, 28 tiles into the first granule and 32 into each later one. The flag (``hdr_cleared_r``) is registered and dropped in the clock after a granule starts
A tail write-back, a walked-entry clear          Nothing, because these entries were read after the clear had passed them
===============================================  ===========================================================================================

A pass starts at once. A hit names the pass-wide raster index of its tile for every tile order and layout, and strip ``s`` covers the indices from ``s`` x ``strip_rows`` x tiles_x up, so the hits of a strip pass come in tile order from strip to strip. The clear passes the 60 tiles of a first strip within 15 clocks and then stays ahead of binning. In frame binning a hit of tile ``t`` waits until about ``t`` / 4 clocks after reset, and the headers of a frame follow the clear closely.

Staged writes could keep the clear out for as long as binning goes on among tiles already cleared, so the clear is given a share. After 8 clocks in a row without a step it lowers the table's ready (``o_ready``), so that the update pipeline starts no tail read or write and the walk starts no granule until the clear has taken its next step. A walk granule already started still finishes, so the clear waits at most 26 clocks for a step. The unit asserts that no read, write, walk read or walked-entry clear reaches an entry at or beyond the cleared count, that the count only rises, by four tiles in every clock in which the clear writes, and that the clear ends within that bound per step.

Strip slot reservation
----------------------

The list writer names every strip and segment of a pass by one of ``DOMAIN_SLOTS`` (4) domain slots, taken in ring order at ``cur_slot_r + 1`` and freed in the same order at ``out_slot_r`` when the domain enters the 8-deep domain queue (``done_push``). The idle slots are therefore always the next ones to be taken. The hits of a strip wait in the list writer until its slot is idle, so without a limit at the stream port a strip's few beats can be taken, ``end_of_strip`` included, while 12 or more strips wait ahead of it for rendering, and its writes are acknowledged thousands of clocks after the handshake.

Bin setup therefore takes a strip's beats only against a reservation. The list writer reports ``o_slots_idle``, the count of idle slots, and ``o_strip_opened``, a registered pulse for each strip domain that starts (at its pass start for strip 0, and at ``token_close`` with ``next_starts``). The pulse is set at the edge at which the slot leaves ``DOMAIN_IDLE``, so in its clock ``o_slots_idle`` already excludes the slot. Bin setup keeps:

======================  ==================================================================================
Register                Contents
======================  ==================================================================================
``opens_owed_r``        Strip opens that the list writer still owes: strips reserved and strips that a TLAST ended empty, less each ``i_strip_opened``
``strip_reserved_r``    The strip after the stream's current one holds a reservation, or none is needed (the pass's last strip, frame binning, a dropped pass, ``cancel``)
``strips_left_r``       Strips of the pass after the stream's current strip, from ``derived.strips`` at the pass start, counted down at each ``end_of_strip`` handshake that leaves one
======================  ==================================================================================

TREADY is ANDed with ``strip_reserved_r``. The reservation runs one strip ahead of the stream because the update stage closes a strip only in the step that opens the next one (``token_step`` waits for ``dom_state_r[next_slot]`` to be idle), so a strip's end token that found no idle slot would hold the strip's flush and headers until rendering frees one. Strips 0 and 1 are reserved at the pass start, because the command queue holds ``o_bin_valid`` until ``i_bin_done``, so a strip pass starts only with every slot idle and nothing owed (asserted). A later strip is reserved when ``i_slots_idle + i_strip_opened`` is above ``opens_owed_r``, in the clock of the ``end_of_strip`` handshake when it can be. While a slot is idle the next strip's first beat therefore never waits for the 24 clocks that the end token takes to reach the list writer. At TLAST the strips that remain beyond the reserved next one are added to ``opens_owed_r``, because the list writer opens each of them empty. A segment takes a slot without a pulse, so the count does not drift, and the strip behind it waits until a slot frees. The clear phase of an abort resets ``opens_owed_r`` in the clock in which the list writer is reset, and ``cancel`` sets ``strip_reserved_r`` so that the cancelled pass's beats are dropped at once. Assertions check that no pulse comes while nothing is owed and that TREADY is held only after a clock without room.

Incremental render
------------------

The list writer admits a slice (up to two hits of one triangle, or one large primitive) into its update pipeline only if the pool can give that slice and every slice ahead of it their largest counts and still keep a unit free. ``reserve_r`` holds the count of the slices inside the pipeline, so an admitted slice never waits for units at the update stage. A slice that finds no room waits for the pipeline to drain. If it still finds no room, and the allocator reports no earlier domain waiting for its release, the list writer ends the segment in that clock. The domain's ways, record block and large list are closed as at the end of a strip, and the next domain slot opens at once with a new generation, the same header area and ``pool_start`` at the bump pointer. That slot takes no hit until the release of the ended segment makes room. Its first slice writes its triangle's record again, whatever its place in the triangle's hits.

The tile scheduler finds a segment's tiles before it walks them. ``bkn_tile_sched_scan`` reads the segment's header area in one burst per granule through the list reader's read client (``scan`` requests share its arbiter and come back as one flag per header, set when the entry count is not 0). Each beat covers four tiles, which are also tested against the segment's large box, so the scan keeps up with the memory port at four tiles per clock. The flags are gathered into words of 32 tiles, in raster order from the domain's first tile, and written to a tile map, a 1R1W RAM of 1,024 words with one region per pass copy. A word holds the tiles that the segment renders and the tiles that an earlier segment of the pass rendered. The scan reads each old word before it writes the new one, and the first segment of a pass writes no earlier tiles.

The walk then looks every tile up in the map in visit order, one per clock, and passes on only the tiles that the segment renders, with ``loaded`` set for those rendered before. The scan also counts the tiles it keeps, so the last of them carries ``domain_last`` and the domain is released after it. A segment whose scan keeps no tile renders the walk's last tile, because a domain without a job would never be released. The domain that follows the segments (the final segment of a frame pass, or a strip's last domain) renders every tile of its area and sets ``loaded`` on each tile that one of those segments kept. A domain that follows no segment skips the scan and the map. In strip binning the segments of one strip come in a row with the same strip index and header area, so the map region of the copy serves them as it serves a frame pass.

In strip binning the list writer ends a segment of the current strip by the same rule, and the new segment keeps the strip's index, tiles and header area. It waits while a strip end token is still between the slicer and the update stage, because that token moves the domain slot, and while the next domain slot is still taken by an empty strip that holds no units. The tile scheduler scans such a segment like a frame segment, and the strip's last domain loads the tiles that its segments rendered.

Depth and stencil unit
----------------------

``bkn_zs`` has one early lane (``bkn_zs_lane``) and one late lane (``bkn_zs_late``) per quad lane. Both apply the per-sample test of ``bkn_zs_word`` and share the lane's depth and stencil ports of the tile buffer.

The early lane tests a quad before dispatch. It takes quads from the rasterizer through a skid buffer, so its ready comes from a register and a quad spends one more clock before the input stage. A quad whose state has ``writes_depth`` or ``may_discard``, or that finds a late quad pending at its position, leaves untested with ``late`` set, and dispatch sends it late. The lane keeps a 9-bit pending count for each of its 512 quad positions (first depth word of the quad and, at 1x, the half of that word). The count rises when a late quad leaves the early lane's input stage and falls six clocks after the order unit's retire notice with ``late`` set, which is after the quad's depth write has reached the RAM. Without a depth attachment two positions can share a count, which only demotes more quads.

The late lane takes the retire beats of its lane. On the first beat of a late quad it reads the state and the depth plane of the beat's primitive slot, and one clock later the depth word (and for D32F_S8X24 the stencil word), interpolates the samples with eight ``bkn_depth_sum`` instances or converts the shader's depth, and tests in the fifth clock. The planes are written from the side channel handshake (``o_prim_valid`` and ``i_prim_ready``) into a RAM per lane indexed by primitive slot. The passing mask is kept per tag for the quad's later beats.

=============  =========================================================================================
Clock          Late lane (beat in clock 0)
=============  =========================================================================================
0              State, plane and kept-mask lookups
1              Depth and stencil reads at retire priority, depth sums start, shader depth converted
2              Words merged with the write of clock 1, depth sums
3              Depth sums
4              Test, kept mask written, depth and stencil writes registered
5              Writes reach the RAM, ``o_survivors`` is shown to blend's write stage
=============  =========================================================================================

Blend computes beside the late test and, in its write stage (clock 5 of the beat), drops the bytes of every sample that is not in ``o_survivors``. A beat of a quad that is not late sees all survivors. The order unit adds 3 clocks, so a late quad reaches the tile buffer 8 clocks after its return.

The late lane holds the ports in the clock of its read (clock 1) and in clock 3, because the early lane writes two clocks after its own read and a late write lands four clocks after the late read. The read is made from the registered beat so that no path runs from the retire beat input to the RAM address output in one clock. Two tests at one quad position whose masks meet must be at least five clocks apart, since a read is merged only with the write of its own clock. Tests whose masks are disjoint may follow each other in consecutive beat clocks. The depth and stencil RAMs have a write enable per byte, and a test writes only the depth and stencil bytes of its covered samples, so the bytes of other samples that it read before an earlier test's write landed are never written back. The same holds for the stencil byte of a D24S8 sample in the depth word and for the D32F_S8X24 stencil RAM, where four samples share each 32 bits of a word. Blend follows the same rule for colour (see Blend), and both units assert it.

The pending count stays per position, whatever the masks of the quads. An early quad is therefore demoted behind every pending late quad at its position, also one that shares none of its samples, and the count falls once per late quad in whatever order the quads of the position retire. Late quads of one position with disjoint masks report on ``hiz_update`` in consecutive beat clocks, each with its own samples.

A late 4x quad has two depth words, one for pixels 0 and 1 and one for pixels 2 and 3. The late lane tests the first word in the beat's own clock and the second one clock later, each through the table above, which the quad's interval of two leaves free. Blend's first colour word meets the first half's survivors and its later words meet the whole quad's, one clock behind. The kept mask is written from the second half, so a late 4x quad reaches the tile buffer 10 clocks after its return.

Hierarchical Z
--------------

``bkn_hiz`` keeps a depth range per 8x8 block and answers each window query ``HIZ_LATENCY`` (6) clocks after it. The blocks of a depth-stencil slot are numbered within its bank the way the slots divide the depth RAM: slot ``s`` starts at block ``s[3:0]`` x 64 / depth-stencil slots per bank of bank ``s[4]``. A bank therefore holds at most 64 blocks while the pass has a depth attachment, and slots of two layouts in one bank never share a block. Each lane keeps its own part of every block:

=======================  =========  ===========================================================================
Storage                  Entries    Contents
=======================  =========  ===========================================================================
Quad ranges              128        Minimum and maximum of the lane's four quads of the block, in ``bkn_ram_1r1w``
Block ranges             4 x 32     Union of those four quads, one RAM per parity of block column and row, so the blocks of a window are read in one clock
Fresh flags              128        The block still holds the start range of its slot
Busy counts              128        Quads that can still move the block's range, 10 bits
=======================  =========  ===========================================================================

The depth unit reports every quad whose test wrote depth on ``hiz_update``: the early lane in its compute stage on the quad's last word, and the late lane in its test clock. The two reports never meet in one clock, because they share the lane's depth write port. The lane reduces the written samples to a range in two clocks and then reads the block's quad ranges. A write that covers every sample of the quad replaces the quad's range, and a partial one widens it. The quad ranges and the lane's block range are written four clocks after the report, and a read that misses the two writes before it takes them by forwarding. Reset and the free of a depth-stencil slot (``zs_free``) mark the slot's blocks fresh in every lane. A query reads a fresh block as the start range of its own tile: the clear depth of its pass copy, converted as a shader depth, or for a loaded tile the range from 0 to the largest value of the format. For D32F that is all ones, because loaded depth is not clamped. A write into a fresh block starts from the range that the slot's prep handshake recorded. A bank takes a new layout only once all its slots are free, so all its blocks are fresh then.

A lane's busy count of a block rises by the quads that the lane takes from a window (``hiz_deal``, one clock after the answer) when the window's state writes depth, and falls when the early lane passes such a quad (``hiz_release``). It also rises for every quad that leaves the early lane late, whatever its state (``hiz_raise``, registered one clock after the quad leaves the lane's input stage), and falls when the depth unit lowers that quad's pending count (``hiz_lower``), six clocks after its retire. Falls take effect four clocks after their report, in the clock in which the range write of the same quad lands, so a block whose counts read zero already holds every write reported before. The counts are read in clock 1 with the block ranges, and again in clock 5, because the windows that were between query and deal in clock 1 have been dealt since. The window one stage ahead (answered, dealt next clock) and the window two stages ahead (being dealt) are not in the counts yet. A window deals quads to exactly the blocks where it covers a sample and that it did not reject, so the unit takes these two windows' quads from their ``covered`` bits and their answers. A window that was rejected deals no quad and leaves its blocks free, so consecutive triangles over one block are each rejected. Quads dealt after clock 1 cannot have their range writes land before clock 5, so the ranges read in clock 1 hold for them.

=====  ===========================================================================================
Clock  Query (window in clock 0)
=====  ===========================================================================================
0      State lookup
1      Blocks of the window, busy counts and fresh flags, block range reads, corners of the sample boxes
2      Union of the four lanes' ranges, depth sums start
3, 4   Depth sums
5      Busy counts and the covered blocks of the two windows ahead, bound against range, reject registered
6      Answer, PERF_HIZ_REJECTS step
7      Quads dealt (the rasterizer's registered answer) and counted
=====  ===========================================================================================

The rasterizer starts every window on a block column, and at 1x on a block row, so a window touches at most two block columns and two block rows, which fall in different parity classes. The unit tests every block that the window touches, one per class.

A tested block is rejected when all of the following hold: the pass has a depth attachment and ``hiz_off`` clear, the state has depth enabled with LESS, LEQUAL, GREATER or GEQUAL and no shader depth, no stencil operation of the triangle's facing can write (stencil disabled, a write mask of 0, or KEEP for all three operations), the depth plane is finite, the block is not busy, and the triangle's bound fails against the whole range. The bound is the depth interpolation at the corner of the block's sample box where the plane is lowest (LESS, LEQUAL) or highest (GREATER, GEQUAL), picked by the signs of the gradients. The box spans the block's pixel centres, widened by 64 at 2x and 96 at 4x in 1/256 pixel. The fused sum and the clamp are monotonic, so no sample of the block lies beyond the bound. A state with shader depth is never rejected, because its plane does not give its depth. A window is tested whether or not its tile's clear or load has finished, because no quad of the tile writes depth before then, and the specification requires the reject from the tile's start.

A rejected block counts in PERF_HIZ_REJECTS when the window has covered samples in it (``hiz_query.covered``) and the block has not been counted for the same pair before. The record of counted blocks starts again with the first window of each pair (``hiz_query.first``), because a block spans several windows.

Reset
-----

Every unit takes its reset from a flop of its own in ``bkn_top``, which is loaded from ``i_rst_n`` at every edge and placed at the unit, so the reset net inside each unit starts at a flop, as the units' port delays assume (Baikonur-TBR implementation, "Port delays"). No unit takes ``i_rst_n`` itself. All units enter reset at the edge after the first edge at which ``i_rst_n`` is low and leave it at the edge after the first edge at which it is high, so they are in reset together for a reset of any length, one edge included, and each unit meets only neighbours in the same state. In the clock after the first reset edge the units still hold the state of the clock before, so every unit that drives a port masks its valid and ready outputs with its own reset:

=====================================================  =====================  ==================================================================================
Port                                                   Unit                   Output
=====================================================  =====================  ==================================================================================
``o_pready``                                           ``bkn_regs``           The unit's reset
``o_irq``                                              ``bkn_regs``           Interrupt flop AND reset
``o_tri_tready``                                       ``bkn_bin_setup``      Stream-open flop AND strip reservation flop AND the input buffer's ready, which ``bkn_fifo`` gates with reset
``o_mN_axi_awvalid``, ``wvalid``, ``arvalid``          ``bkn_mem_port``       Valid register of the write or read unit AND reset
``o_mN_axi_bready``, ``o_mN_axi_rready``               ``bkn_mem_port``       The unit's reset, which also gates BVALID and RVALID inside the unit
``o_quad_valid``, ``o_prim_valid``                     ``bkn_quad_dispatch``  Valid of the output skid buffer, which ``bkn_skid`` gates with the unit's reset and the abort clear
=====================================================  =====================  ==================================================================================

Each of these is low in the clock after every edge at which ``i_rst_n`` is low. In the first clock after reset every reset flop is high and every unit holds its reset state, so PREADY, BREADY and RREADY are high, and the setup phase of the first APB access in that clock is taken at the edge that ends it. TREADY stays low until bin setup starts the first pass, because the stream-open flop resets low. The order unit's frame count resets to position 0, so that its frames start with the block's first clock after reset, as the shader array's do.

The flops of the units that an abort clears also take ``clear`` (see Abort). A ``clear`` that the sequencer shows while it is itself in reset is dropped, because after a reset of one edge it would keep the cleared units in reset one clock longer than the others. Assertions at the end of ``bkn_top`` check that the flops of each group agree, that the cleared units leave reset with the others except after a ``clear``, and the port outputs in and out of reset. Yosys merges flops with the same input, so a flow that synthesizes ``bkn_top`` flat must keep the reset flops apart to place one at each unit.

Abort
-----

An abort runs in two phases that ``bkn_cmdq_abort`` drives through ``abort_t``. A write of CTRL.ABORT, an SLVERR or DECERR response (the memory port's bus error pulse) and a return protocol violation (the order unit's pulse) all start it, and a trigger that arrives while an abort runs is merged into it. A trigger while STATUS.BUSY is 0 raises ABORT_DONE in the next clock and changes nothing else but STATUS.

Every trigger reaches the sequencer one clock after the event that the specification names, because ``bkn_regs`` registers the CTRL write, the memory port sends its bus error pulse from the registered response channels, and the order unit sends its pulse from the first stage of its return check. The sequencer's ABORTING flag rises a clock after it takes the trigger, so ``bkn_regs`` also sets ABORTING and BUSY in a STATUS read whose setup phase is the clock of the trigger pulse. An assertion in ``bkn_regs`` checks that the flag rises in the clock after each such pulse. The flag stays up in the clock of the ABORT_DONE pulse, because IRQ_STATUS and ABORT_COUNT show the end of the abort only from the next clock. You therefore read ABORTING from the clock after every trigger, also one while the block is idle, until ABORT_DONE can be read.

In the first phase ``cancel`` is high. The work is stopped at the ports of the block, and the units in between keep running until the second phase resets them:

===========================  ==========================================================================================
Unit                         While ``cancel`` is high
===========================  ==========================================================================================
``bkn_cmdq``                 Starts no fetch. A fetch in progress takes the data of the requests already taken, issues no further state read, and is then consumed from the ring (RING_HEAD advances) and counted. The binning pass becomes a stream drop unless its TLAST is already in, and PASS_DONE is not raised
``bkn_bin_setup``            Drops the running pass's beats up to its TLAST from the clock after ``cancel`` rises, and emits nothing after that clock
``bkn_mem_port``             Grants no new request except the descriptor reads of the command queue. Every address already granted is issued, its W beats are sent and its response is taken
``bkn_quad_dispatch``        Takes and drops every quad and primitive token and starts no quad. A quad already in its output register still leaves and returns
``bkn_quad_order``           Takes every return and retires its quads as usual, but sends no beat to blend
===========================  ==========================================================================================

A tile store burst can only start at a grant of the memory port, which follows the trigger by at most five clocks, so no tile store AWVALID rises later than 8 clocks after the trigger. Loads, list reads and binning writes that are waiting at the port stay waiting, and a finished tile is never stored.

The sequencer moves to the second phase once the command queue has no descriptor read open, both managers have no transaction outstanding, no quad or planes valid is up and the order unit is quiet, and all of this has held for 16 clocks. The order unit's ``o_quiet`` stands for the quads in the shader array: it is high while the shader array owes no beat and the unit's intake holds none, counted from the dispatch handshake, which also writes the quad into the order unit.

In the second phase ``clear`` is high for one clock and acts as a synchronous reset of every unit except the register block, the command queue and the input buffer and pass state of bin setup. Bin setup, dispatch and the memory port take ``abort_t`` through a ``bkn_abort_stage`` register, so they see both phases one clock after the command queue and the order unit. The reset flop of each other cleared unit (see Reset) registers ``clear`` together with ``i_rst_n``, so every cleared unit except the order unit is reset in the clock after ``clear``, together with its neighbours. Every pool pointer, tile slot, tag, primitive slot, credit, ticket and late-Z count therefore returns to its reset value, dispatch and the order unit walk their tables again and hold their inputs until done, and the list writer clears its tail table again in the background (see List writer tail table), as after ``i_rst_n``. In the same clock the command queue frees both rendering copies and reports the cancelled passes (the rendering copies that were valid and the fetches consumed during ``cancel``) to ABORT_COUNT, and ABORT_DONE is raised in the next clock. Bin setup keeps dropping the stream up to the TLAST of each cancelled pass, so a descriptor fetched after the abort binds to the right beats.

A return beat that breaks a timing rule of the return channel goes through the order unit with an empty mask, so it writes nothing and its quad retires. A beat dropped for its tag or target order ends its quad when ``last`` is set. Either way the abort that the beat starts finds every returned quad accounted for.

Passes in flight
----------------

Two passes can render together. A bank of the tile buffer takes a new slot layout only once all its slots are free, so the tile scheduler steers the last tiles of a layout into one bank when a domain of another layout is waiting. Once the walk has at most one bank's slots of the old layout left, new slots of that layout are taken only from the bank of the latest allocation, and the other bank empties while these tiles finish.

When a pass starts while the other copy is valid, the tile scheduler compares the regions of the two copies' targets and depth buffers (base to base plus pitch times height), one surface pair per clock over 25 clocks in a three-stage pipeline. If any pair overlaps, every load (``prep`` with a target or depth load, or from scratch) and every store of the newer pass, the one whose first domain arrives while the other pass is open, waits until the older pass's PASS_DONE, when all its stores are acknowledged. The newer pass is also held while the comparison runs. The tile scheduler holds such a ``prep`` and parks such a ``slot_done`` on its way from the order unit to the store, and releases the parked slots one per clock when the older pass completes. A cleared tile renders without waiting, so only its store is held.

Quad dispatch and parking
-------------------------

Each dispatch lane reads one word per quad position from its issue table: the next issue ticket, the union of the masks of the quads issued there since the position last drained, the tag of the last ordered (free or dependent) quad, and the count of independent quads issued after that one. A quad whose issue ticket equals dispatch's copy of the retire ticket is free, and its mask starts the union. A quad whose mask misses the union and whose ticket is at most 16 after the copy is independent. Any other quad is dependent: it asks the shared pool for one credit per target and leaves only with them. The pool grants lanes in a rotating order. When the lane at the head of that order is short, no lane is granted in that clock, so the credits it waits for collect in the pool. The issue record carries ``parked`` (dependent), ``independent``, the last ordered quad's tag as predecessor, and ``linked``, which is set when that quad is still pending in dispatch's view, so that its tag has not been handed out again.

The lane's output register is a ``bkn_skid`` buffer, so the shader array's ready reaches only the buffer's output stage and the ticket lookup never waits for it. The side channel also leaves through a ``bkn_skid`` buffer, so ``i_prim_ready`` reaches only its output register and a token is taken whenever the buffer has room. A quad waits in its lane while its token is one of the up to two tokens in that buffer, so its planes always leave first. Quads from the depth unit also enter through a ``bkn_skid`` buffer, whose output register is the lane's input stage, so the ready to the depth unit is a register and no longer waits for the credit grant. The parking and credit stall counts for the register block leave from registers. The primitive reference counts take each accepted quad one clock after dispatch takes it. A slot is reused only once every lane has closed its token, which a quad of a later token shows no earlier than that count.

In the order unit each lane keeps a retire state per position: the retire ticket, a bitmap of the 16 tickets after it whose quads have retired early, and one waiting dependent quad (tag and ticket). The state is read in the clock before the retire decision, for the returned beat of the intake or for the parked beat that is picked, and written by the retire stage, with the writes of both clocks forwarded. When a quad's last beat enters the retire stage in its turn, the retire ticket passes it and the run of set bits after it in the same clock, and the bitmap shifts. An independent quad that retires ahead of its turn sets its bit. A dependent quad links behind its predecessor (the last ordered quad) when that quad has not reached the retire decision at the issue. When the predecessor retires and the ticket lands on the linked quad, it is woken at once; otherwise the link moves into the position's waiting entry and the retire that later lands the ticket on it wakes it. A dependent quad issued without a link reads a copy of the retire tickets at its issue. In the next clock it either holds the ticket already, is reached by the retire of that clock, or is registered in a table written only at issue, whose entry is valid while the quad's own flag is set and its position matches. A wake splices the quad's parked beats onto the ready list and starts its early credit check. Every lane keeps its own parking storage:

=======================  =========  ===========================================================================
Storage                  Entries    Contents
=======================  =========  ===========================================================================
Retire state             positions  Retire ticket, 16-bit bitmap of early retires, waiting quad, in ``bkn_ram_1r1w``
Registered quads         positions  Tag and ticket of a dependent quad issued without a link, in ``bkn_ram_1r1w``
Retire ticket copy       positions  Read at the issue of an unlinked dependent quad, in ``bkn_ram_1r1w``
Parked beats             128        The beat with every field of its quad, in ``bkn_ram_1r1w``
Entry links              128        Next entry of the list that the entry is on, its tag, interval, key and mask
Quad lists               256 tags   Head, tail and count of the quad's parked beats
Quad flags               256 tags   Successor link (tag and ticket), credits, registration and its position
Ready list               1          Head, tail and count of the lane's ready parked beats, oldest first
=======================  =========  ===========================================================================

A returned beat reads its tag entry in the clock after its return and the position's retire state in the clock after that. A beat of a free or independent quad goes straight to the retire stage. A beat of a dependent quad goes straight when its quad holds the ticket and has no beat parked. Otherwise it is written into a free entry and appended to the ready list if its quad holds the ticket, or to its quad's own list if not. Parked beats leave from the head of the ready list through a one-clock read of the parking RAM, so a pick is made only for a clock whose beat slot (the clock before the pick) carries no return and no running interval. A beat longer than one clock is picked only for a slot in the reserved clocks of a frame from which its interval ends with the frame. Blend forwards a stored word only from the write of the clock in which it reads it, so beats of one position and target whose samples meet must enter blend at least five clocks apart. The order unit keeps the keys (position and target) and masks of the last four beats that entered the retire stage. A returned beat of a dependent quad whose dispatched mask meets one of them too closely is parked as a ready beat, and a pick whose head meets one waits. Free and independent quads never meet this case: dispatch applies each retire notice 5 clocks after the order unit sends it, and a quad leaves dispatch at the earliest 2 clocks after the notice is applied, so a free quad is handed out after its predecessor's last colour write (6 clocks after the retire beat), and an independent quad's samples miss those of every quad that can still be in blend. The delay also holds the tag, the credits and the primitive reference 5 clocks longer. The return path takes 3 clocks from the return to the retire beat (``o_retire_beat``).

For the return check a tag is in flight from the clock after its dispatch handshake until its last beat enters the intake. The handshake clock is also the clock of the issue pulse, and the issue sets the tag's in-flight flag and writes its tag entry at the edge that ends that clock. A beat of that clock would therefore find the flag set and read the entry of the tag's previous quad. To avoid this, the lane compares the beat's tag with the issued tag in the beat's own clock and keeps the result with the beat, and a match counts as a tag not in flight. The beat raises the protocol error from the intake stage like any other broken rule, writes nothing and leaves the new quad owed. It is also not taken as an arrival of the new quad, so that quad's early credit return is unchanged.

A dependent quad gives its credits back early when it can no longer park. Let T be the later of its issue and the clock in which the retire ticket reaches it. The check runs in clock T + 2: a wake queues it from the wake's clock, and a quad found holding the ticket one clock after its issue joins the check's second stage. Its beats go straight to retire from then on unless one of them arrived by clock T + 1: such a beat meets the spacing behind the last beat before it, or holds no ticket yet. A per-tag flag records every beat that reaches the intake, and the check also looks at the beat in the intake stage of clock T + 2. If neither shows a beat, the credits go to dispatch on ``credit_return`` and a second per-tag flag zeroes the credits of the quad's retire notice. Two checks can end in a clock, so the count can reach 8 per lane. Dispatch adds the count to its pool in the next clock, without the 5-clock delay of the retire notices, because a credit does not guard a position.

The spacing delays a ready parked beat only behind an earlier beat of its position whose samples meet its own, and such a beat entered the retire stage no later than the clock in which the ready beat's quad was reached by the retire ticket. Later quads of the position whose samples meet it are dependent and retire after it. A pick is therefore free of the spacing from 3 clocks after that, and every beat ahead of it in the ready list is too, because it became ready earlier. The window argument of the ordering model then holds from that clock, which gives the specification's 64 x (p + 1) + 6 clocks. The unit tests measure every ready parked beat against it, counting the beats without samples that leave no retire beat.

An abort's ``clear`` resets dispatch and the order unit as ``i_rst_n`` does and starts their table walks again, except for the order unit's frame count, which keeps counting from the block's reset as the shader array does. While ``cancel`` is high, dispatch takes and drops quads and primitive tokens and starts no quad, and the order unit retires every quad as usual but sends no beat to blend. A quad that is still waiting for its predecessor, or whose last beat was dropped, need not retire: ``o_quiet`` looks only at the beats that the shader array owes, and parked beats that are still waiting at the ``clear`` are dropped by it.

Tile buffer
-----------

A tile's store start is counted from the later of its last retire and the clock in which its tile end reaches the order unit (the ``issue`` pulse of kind tile end), because triangles that produce no quad can still hold the tile open after its last quad has retired. A beat reaches the tile buffer in the clock in which blend writes its colour words, on the lane's colour write port (``color_wr_en`` at the top level). The retire latency of the specification is measured there.

Each lane owns one colour RAM of 1,024 words, one depth RAM of 256 words and one stencil RAM of 64 words (256-bit words, 1R1W). The upper half of each RAM is bank 1. A pass cuts each bank into colour slots and depth-stencil slots, each kind by its own footprint, at most 16 of a kind per bank, and slot ``s`` of either kind lies in bank ``s[4]``.

Within a slot, a lane's quads of the tile are numbered in raster order of the lane's quad positions, and their data is packed by bytes, so two quads can share a word at 1x. Depth sample ``i`` of lane quad ``q`` sits at byte (q x 4 x samples + i) x 4 of the slot, and a depth-stencil slot starts at byte ``slot[4]`` x 4096 + ``slot[3:0]`` x (4096 / depth-stencil slots per bank) of the lane's depth RAM. D24S8 keeps stencil in byte 3 of each depth sample. D32F_S8X24 keeps stencil at byte q x 4 x samples + i of the lane's stencil RAM, whose banks are 1,024 bytes. Colour is packed the same way per target, each target in its own region of the slot.

Each colour bank of a lane is built from 16 part RAMs, one per smallest slot (32 words), and every part has its own read and write port. A slot of a larger footprint takes several whole parts, so no two slots share a part. Requests of one clock meet only when they address the same part, and there retire has priority over store reads and load writes. A slot that is being stored or loaded has no quad in flight, so its colour store reads and load writes are granted in every clock in which they are made, however busy the other slots of the bank are. The parts are 1R1W arrays of 32 words in 32-bit write groups.

Each lane has two colour store read ports. The second (``store_color2_rd``) is granted in a part that neither the retire read nor the first store read asks for in that clock, and it uses that part's own read port, so it adds no RAM. In a slot of two or more parts, word ``w`` of the slot lies in the part of the slot whose lowest index bit is w[0] xor w[1], and the part's word keeps the slot's own lowest part bit in place of w[0]. The two words of a store step pair (``w`` and ``w`` + 1, or ``w`` and ``w`` + 2) therefore lie in different parts and are read in one clock. The mapping depends on the bank's layout, which is taken only while every slot of the bank is free (see Passes in flight), so no stored word is read under another mapping. Slots of one part keep the plain mapping, and there both store ports read one part, so the second port is granted only when the two store reads are in different slots.

A depth or stencil bank is one RAM and a mirror of it. Every write goes to both, the early and late tests read the RAM and the store reads the mirror, so a depth or stencil store read is granted in every clock in which it is made, however many tests the other slots of the bank run. A shared port could not give that, because a late test cannot wait and quads can retire in a bank without pause. Parts per slot, as colour has, would also separate the store from the tests, but a part of the smallest slot holds 8 depth words and 2 stencil words per lane, which would be built of flops at far more area than the 40 KB of mirror macros. Load writes wait for early and late depth writes to the same RAM. The store assembles each 8-byte D32F_S8X24 pixel from two captures, the depth capture writing bytes 0 to 3 and the stencil capture byte 4.

Blend
-----

Each lane's blend takes the retire beat and the late lane's survivors through registers, so that the read address and the write mask start at flops. It reads a colour word in the clock after a retire beat arrives, or in the clock of the next word of a beat, and writes it five clocks later, six clocks after the beat. RGBA8, RGB10A2 and RGBA16F samples are blended in FP16 by ``bkn_blend_pixel``, eight slots per word. R32F samples are blended beside them by ``bkn_blend_f32`` with the same five clocks, so the write clock never depends on the format. Only red is computed, because alpha is not stored. Its factors take the source alpha from the upper word of the shader colour, 1.0 as the destination alpha, and the constant's red and alpha as FP32 from the state record, and the colour factors and equation apply.

The FP32 path uses the shared add and multiply halves, one half per clock:

=====  =============================================================================================================
Clock  R32F path (word read in clock 0)
=====  =============================================================================================================
1      1 - x aligned for the source red and alpha and the destination
2      1 - x rounded, factors picked
3      Significand products
4      Products rounded, their sum aligned and its leading zeros counted, min or max picked and a NaN made canonical
5      Sum normalized and rounded, word written
=====  =============================================================================================================

The path takes a whole word per clock, although a blended R32F beat holds the lane for twice its words, because a half-word path would write the last samples of a 4x beat 11 clocks after its return.

Beats at one position
^^^^^^^^^^^^^^^^^^^^^

Quads whose sample masks are disjoint can retire in either order, so their beats can reach blend back to back. Blend writes only the samples of the beat's mask (less the samples that the late test killed), and every format keeps each sample in whole 32-bit write groups of the colour parts, one group for the 32-bit formats and two for RGBA16F. A word that a beat read before an earlier beat's write landed is therefore written back only in the groups of its own samples. Only beats whose masks meet need the forwarding distance:

=====================================================================  ============================================
Two beats at one position (copy, slot and quad coordinates)             Least distance from the first to the second
=====================================================================  ============================================
Masks disjoint, any targets, early or late                              The interval of the first beat
Masks meet, different targets, not both first beats of late quads       The interval of the first beat
Masks meet, same target                                                 5 clocks
Masks meet, both first beats of late quads                              5 clocks
=====================================================================  ============================================

The interval of a late 4x beat already includes the clock of its second depth word. The masks are the beats' masks as the order unit sends them, so a check on the dispatched masks of the quads is stricter and also holds. ``a_same_bytes`` in ``bkn_blend`` and the spacing assertions of ``bkn_zs_late`` check the rule on the bytes and samples that meet. The latency does not change: the colour write and the late test's last depth write both come six clocks after the beat.

Resolve and store
-----------------

A finished slot waits seven clocks after the order unit's ``slot_done`` so that its last blend writes have landed, and then joins the store. The tile scheduler registers ``slot_done`` on its way to the store, so the store itself waits six (``SETTLE``). Two engines write it out, each with its own request and data channel into the memory port. An engine works one burst at a time. Every beat of a burst takes its pixels from one tile row or two neighbouring rows, whose quads lie on lanes 0 and 1 or on lanes 2 and 3, so the engine reads the words of each beat from one pair of lanes, assembles the 32-byte beat, and requests the burst once all its beats are queued. A newly finished slot is taken ahead of the bursts of older slots, so two slots that finish in one clock start at once, one on each engine.

An engine has two halves, each with two readers, a beat assembly and its own beat queues. A granule of a 4-byte format has its first four beats on lanes 0 and 1 and its last four on lanes 2 and 3, so half 0 reads the first four and half 1 the last four at the same time, and the data channel sends the four beats of half 0 and then the four of half 1. Every other burst is read by half 0 alone, and when its beats take two words per lane, the readers of half 1 read the second word of each step pair on the second store port of the same lanes. The beat queue of half 0 holds 32 beats and that of half 1 holds 16 (``BEAT_DEPTH``). A burst takes its places at its start and gives them back with its W beats, about 34 clocks later at a memory latency of 20, so a queue of 16 beats held only two 8-beat bursts in that time and limited RGBA16F to about 5 pixels per clock.

Bursts of a linear surface are tile rows, and the engines take them in pairs of rows: engine 0 rows 4k and 4k+1, engine 1 rows 4k+2 and 4k+3, so each engine stays on its own pair of lanes. A burst of a blocked surface is one granule, four rows of a 16-pixel block column for a 4-byte format and two rows for an 8-byte one. The engines take the granule rows of a slot in turn, engine 0 the even ones and engine 1 the odd ones, and a tile 32 pixels wide gives each granule row two bursts, one per block column.

The engines reach the tile buffer's store ports through a crossbar. On each pair of lanes, engine 0 takes the first colour store port whenever it reads there and engine 1 the second, and a port that no engine's first reads take serves a second word of a step pair. Where both engines read one part, which happens when they store the same slot of one part, engine 0 reads and engine 1 waits. Engine 1 then falls behind by a slot and reads the older slot beside engine 0, so two slots are read at once and the lanes give two words per clock. The depth and stencil store ports have one reader per pair, the engine that owns the pair first, and ownership passes to the other engine when the owner starts its next burst.

A burst's address is its surface base plus row times pitch, with the multiply split over two stages. For a blocked granule the row is the first row of its block row, and the base is advanced by 256 x bytes per pixel for each block column and by 16 x bytes per pixel for each row inside the block.

The store counts the bursts of each pass copy from their start to their acknowledgement, and a copy's pass is stored once its count is zero after its last job. No burst of a copy starts while 64 of its bursts are unacknowledged (``OUTSTANDING``), so the count stays within its width whatever the memory answers. With write places taken for a whole memory round trip the limit can be reached, and then the engines wait for acknowledgements, which they would otherwise wait for at the memory port.

Every captured colour word passes through ``bkn_resolve_store_average``, which adds sample pairs and then pairs of pairs with the shared FP16 and FP32 adders, scales by 0.5 or 0.25 with the shared multipliers and makes NaN canonical. It places each pixel's average where that pixel's sample 0 was, so the beat assembly takes the same bytes for every format. UNORM channels are summed and rounded in the assembly itself. Every word, floating-point or not, spends ``RESOLVE_LATENCY`` (6) clocks in this pipeline, so captures of different shapes never overtake each other.

The store is split into these modules:

================================  ==================================================================
Module                            Contents
================================  ==================================================================
``bkn_resolve_store``             Slot jobs, settling, fresh and per-engine slot queues, picks, burst counts, slot free
``bkn_resolve_store_burst``       Burst of an engine's pick and the engine's next position in the slot
``bkn_resolve_store_ports``       Crossbar from the engines' readers to the tile buffer's store ports
``bkn_resolve_store_engine``      Reads of one burst, beat queues, request queues and the data channel
``bkn_resolve_store_assembly``    Capture, averaging delay and assembly of the beats with their strobes
``bkn_resolve_store_beats``       Beat queues of one engine half, urgent and older
``bkn_resolve_store_average``     Floating-point averages of the captured words
================================  ==================================================================

The burst of a surface row (address, pitch and shape) comes from ``surface_burst`` in ``bkn_resolve_store_pkg``, which the load uses as well. The store cuts a linear row of more than four beats into two bursts after it.

Tile load
^^^^^^^^^

The load turns a prep job into a clear of the slot and then into read bursts, one tile row or granule each, for every surface that the job loads. Returned beats enter through a skid buffer, so ``o_load_rd_data_ready`` comes from a register. Each beat is written to its pair of lanes one word per lane and step, and every word goes through a write register per lane before the tile buffer, so the load's write ports are driven from flops only. A step moves into its lane's register once the word there has been granted, which keeps one word per clock and lane while the tile buffer grants every write. The slot's ``slot_ready`` rises only after the words of the job's last beat have left these registers, because a quad of the tile may otherwise retire into a word that a load write still has to overwrite.

Scratch store and load
^^^^^^^^^^^^^^^^^^^^^^

A job with ``segment_final`` clear is stored to scratch. Its surfaces are every target and depth-stencil whatever their end actions, and each tile row is written once per sample as an unresolved burst (``shape.unresolved``, ``shape.sample``), which takes that sample's bytes from the same words a resolved row reads. Row r of sample s is at row s x tile height + r of a linear surface whose pitch is the tile width in bytes. The tile's area (``scratch_base`` + tile x stride) is computed in two clocks when its store job arrives. Scratch bursts carry tag bit 1, so their acknowledgements are counted apart from the pass's.

A job with ``loaded`` set is filled from scratch the same way, sample by sample, instead of from its targets. Its bursts start only while ``o_scratch_wait`` is low. The store raises it while any scratch burst is unacknowledged, and while a store job of the same copy and tile with ``segment_final`` clear is open in another slot, so the load never overtakes the store of the tile from an earlier segment. A waiting load holds back later loads and clears. Every store that it waits for belongs to a tile that was prepared before it, so that tile renders and stores without help and the wait ends.

The store starts a finished slot only once its clear or load has completed (``slot_ready``), and holds the slot's ``slot_done`` until then. A tile end passes the depth unit without waiting for its slot, so a tile whose triangles send no quad can finish while its load from scratch still waits. Without the hold the store would read the slot before the load had filled it.

Store start
^^^^^^^^^^^

Because store reads of colour, depth and stencil are never refused (see Tile buffer), and the engines of a linear surface never want the same pair of lanes, the time from a slot's last retire beat to its first burst request depends only on the shapes involved. It is 2 clocks to ``slot_done``, 6 to settle (one of them in the tile scheduler), up to one burst of an older slot still being read by the engine, the first burst's own reads, 1 clock of capture, 6 of averaging and 2 to queue the request. Engines start no burst of an older slot while a finished slot settles, so the older burst overlaps the settling clocks.

The first burst of a slot is the one that an engine takes from the queue of fresh slots. Its beats and address go into the engine's urgent queues (room for four requests and 16 beats), and the engine presents an urgent request ahead of its queued requests of older slots, with the request's ``urgent`` flag set so that the memory port grants it ahead of older store bursts. A request already presented stays until the memory port takes it, and the beats leave in the order in which the requests were taken, which a one-bit queue per engine records. The urgent path is what keeps the start bound when stores fall behind rendering: the engine reads up to 48 beats ahead of the memory port, and without it the first burst of a new tile would queue behind them. A burst reads for beats x steps clocks, which is 4 for a 32-pixel RGBA8 row at 1x. A linear row of more than four beats is cut into two bursts, so no linear burst reads for more than 8 clocks (4 beats of two words per lane, as for RGBA16F at 4x). A granule of a 4-byte format reads its two halves at once, in 4 clocks, or in 8 when its beats take two words per lane. An 8-byte granule reads for 8 clocks, or for 16 when its beats take two words per lane and the second port is refused. The unit figures are in the README.

Performance counters
--------------------

The register block adds a step to every counter in each clock. The top level
gathers the steps in ``perf_inc_t`` from the units that see the events, and
the register block counts busy clocks itself.

======================  ====================================================================
Counter                 Step in a clock
======================  ====================================================================
PERF_TRIANGLES          ``o_perf_triangle`` of bin setup
PERF_CULLED             ``o_perf_culled`` of bin setup
PERF_HITS               ``o_perf_hits`` of the list writer, every entry written to a tile list or a large list, 0 to 2
PERF_QUADS              lanes with ``o_quad_valid`` and ``i_quad_ready`` both high
PERF_TILES              ``o_slot_free_valid`` of the store unit
PERF_HIZ_REJECTS        ``o_perf_rejects`` of hierarchical Z, 0 to 4
PERF_PARKED             ``o_perf_parked`` of quad dispatch, the lanes granted parking credits
PERF_CREDIT_STALLS      ``o_perf_credit_stall`` of quad dispatch, a credit request not granted
PERF_SHADER_STALLS      some lane with ``o_quad_valid`` high and ``i_quad_ready`` low
PERF_STREAM_STALLS      ``i_tri_tvalid`` high and ``o_tri_tready`` low
PERF_READ_BEATS         R beats taken on ``m0`` and ``m1``, 0 to 2
PERF_WRITE_BEATS        W beats taken on ``m0`` and ``m1``, 0 to 2
PERF_BUSY_CLOCKS        STATUS.BUSY
======================  ====================================================================

A credit request is raised only by a quad that is ready to leave in every
other respect, so a request that is not granted waits for credits alone.

Budgets
-------

=============================  ===========================================================  =================================================
Target                         Figure                                                       Where it is met
=============================  ===========================================================  =================================================
Binning rate                   1 triangle per clock, up to 2 tiles each                      one block test per clock, four hits per clock
Raster rate                    85% of 16 px/clk at 1x and 2x, of 8 px/clk at 4x              setup every clock, per-lane quad queues, 16 open tiles
Strip latency                  320 cycles from a strip's last triangle to its lists acked    capped dirty lines, flush priority, no older store grant while a list write waits, next strip held until the last flush launch
Retire latency                 10 cycles from return to the tile buffer (unparked)           one retire pipeline per lane
Store start                    40 cycles from a tile's last retire                           slot moves to store at its last retire
Clock                          320 MHz on ASAP7                                              two chained 32-bit adds or one 16x16 multiply per stage
=============================  ===========================================================  =================================================
