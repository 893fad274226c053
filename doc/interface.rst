Baikonur-TBR interface specification
====================================

Baikonur-TBR takes post-transform triangles on an AXI4-Stream port, sorts them into per-tile lists in memory, and then renders the render area one tile at a time on chip. For each tile it rasterizes the triangles of the tile's list in submission order, tests depth and stencil, sends quads to the shader array, retires the shaded quads in primitive order into the tile buffer, blends, and writes the finished tile to memory through two AXI4 managers. This document gives everything that is visible at the ports and registers. It is the reference for the reference model and the tests, and it decides wherever another document disagrees.

Work is organized in render passes. Software writes a render-pass descriptor into a ring in memory and advances the ring tail register. The block fetches the descriptor, checks it, loads the pass's state table, and then accepts the pass's triangles on the stream until TLAST. When the pass has been rendered and every tile store has been acknowledged, the pass-done status is raised.

Clock and reset
---------------

============  =====  ==============================================================
Port          Dir    Description
============  =====  ==============================================================
``i_clk``     in     The only clock. APB, the stream, AXI and the shader ports use it.
``i_rst_n``   in     Synchronous reset, active low.
============  =====  ==============================================================

There is one clock domain, so a reset always resets the whole block. While ``i_rst_n`` is low at a rising edge, every valid and ready output of the block is low at the next edge and stays low until reset ends, ``o_irq`` is low, and every register returns to its reset value. Outstanding AXI transactions and quads in the shader array are forgotten, so the system must reset the memory and the shader array together with the block. A reset in the middle of a pass forgets that pass too, and the beats of it that are still at the source would be taken as beats of the next pass, so the stream source must also be reset with the block, or restart at the first beat of a pass. The first cycle after reset is the clock period that follows the first rising edge at which ``i_rst_n`` is high. A manager must hold ``i_psel`` low while ``i_rst_n`` is low, so the setup phase of the first APB access is the first cycle after reset, and its access phase in the next cycle completes with PREADY high and no wait state. In the first cycle after reset the block accepts AXI responses (BREADY and RREADY high), each completing at the edge that ends the cycle. TREADY stays low until the first pass opens to the stream (see Triangle stream), so a stream beat offered in that cycle waits at the source.

The block is specified for a clock of 320 MHz (3,125 ps). The table gives the timing budget of the ports, measured from the rising edge of ``i_clk`` at the block. The latest arrival of an input is the time by which it must be stable, and the earliest change of an input is the time before which it must keep the value of the previous cycle. For an output the block meets the same figures, so an output is stable 1,562.5 ps after the edge and holds its previous value for 31.25 ps.

===========================  ====================  ====================
Ports                        Latest arrival        Earliest change
===========================  ====================  ====================
``i_rst_n``                  312.5 ps (10%)        31.25 ps (1%)
Every other input            1,562.5 ps (50%)      31.25 ps (1%)
Every output                 1,562.5 ps (50%)      31.25 ps (1%)
===========================  ====================  ====================

``i_rst_n`` must therefore come from a flop placed at the block, such as the last flop of the system's reset synchronizer. Inside the block it only loads one reset flop per unit, placed at the unit, and every unit takes its reset from its own flop. All units therefore enter reset at the edge after the first edge at which ``i_rst_n`` is low and leave it at the edge after the first edge at which it is high, together, for a reset of any length from one edge on. Each unit masks the valid and ready outputs that it drives at the ports with its own reset, so the rules above hold at every port.

APB4 register port
------------------

==================  =====  =====  ===============================================
Port                Dir    Width  Description
==================  =====  =====  ===============================================
``i_psel``          in     1      Select
``i_penable``       in     1      Access phase
``i_pwrite``        in     1      Write
``i_paddr``         in     12     Byte address, bits [1:0] ignored
``i_pwdata``        in     32     Write data
``i_pstrb``         in     4      Write strobes, bytes with a 0 strobe are not written
``i_pprot``         in     3      Ignored
``o_prdata``        out    32     Read data, valid in the access phase
``o_pready``        out    1      Always high outside reset, so every access takes two cycles
``o_pslverr``       out    1      Error: undefined address, or a refused write
``o_irq``           out    1      Level interrupt: OR of IRQ_STATUS AND IRQ_ENABLE
==================  =====  =====  ===============================================

A read of an undefined address returns 0 with PSLVERR. A write to an undefined or read-only address has no effect and returns PSLVERR.

Triangle stream
---------------

=====================  =====  =====  ==================================================
Port                   Dir    Width  Description
=====================  =====  =====  ==================================================
``i_tri_tvalid``       in     1      Beat valid
``o_tri_tready``       out    1      Beat accepted when both are high
``i_tri_tdata``        in     256    Three vertices (below)
``i_tri_tuser``        in     40     Primitive ID, state ID, end of strip, marker
``i_tri_tlast``        in     1      Last beat of the pass
=====================  =====  =====  ==================================================

================  ===========  =====================================================
Field             Bits         Description
================  ===========  =====================================================
v0.x              TDATA[23:0]  Signed 16.8 fixed point, pixels
v0.y              [47:24]      Signed 16.8, y grows downwards
v0.z              [79:48]      FP32 depth
v1.x, v1.y, v1.z  [159:80]     As v0
v2.x, v2.y, v2.z  [239:160]    As v0
reserved          [255:240]    Ignored
prim_id           TUSER[31:0]  Primitive ID, stored in the record block
state_id          [37:32]      Index into the pass's state table
end_of_strip      [38]         Last beat of the current strip (strip binning only)
marker            [39]         The beat carries no triangle
================  ===========  =====================================================

Each beat is one triangle, in submission order, unless ``marker`` is set. A marker beat exists only to carry ``end_of_strip`` or TLAST, so that an empty strip or an empty pass can be ended. Beats belong to the oldest started pass whose TLAST has not been accepted.

TREADY is high exactly while a pass is open to the stream, the input buffer has room and, in strip binning, the current strip holds a domain slot (below). A pass opens when bin setup starts it, once the previous pass's TLAST has left the input buffer and the pass can bin. A pass can bin when its descriptor has been checked and its whole state table has been read and loaded, which is after the last read beat of the state table has been accepted on the R channel. A pass whose descriptor was rejected, or that an abort has cancelled, opens in the same turn without a state table read, and its beats are consumed and dropped up to and including TLAST. From the handshake of a pass's TLAST until the next pass opens, TREADY is low, and after reset it is low until the first pass opens. A beat is therefore never taken for a pass that cannot bin it yet. While CTRL.ENABLE is low or no pass is posted, TREADY stays low and beats wait at the source.

In strip binning the block holds at most four ordering domains of the pass (strips, or segments of a strip) from their first hit until they enter the 8-deep queue of domains to rendering, one domain slot each. A slot is idle from the clock after its domain enters that queue, which is after every write of the domain has been acknowledged and the queue had room, and it is taken again when the next domain starts to bin in it, in slot order. A strip's beats are taken only while a slot is reserved for the strip and, unless it is the pass's last strip, for the strip after it, because a strip ends and the next one starts to bin in the same step:

- Strips 0 and 1 are reserved in the clock in which their pass opens, because a binning pass starts only after every domain of the previous binning pass has entered the queue.
- Each later strip is reserved in the clock of the handshake of the ``end_of_strip`` beat that ends the strip two before it, or in the first later clock, in which the idle slots outnumber the strips that are reserved, or that a TLAST has ended empty, and that have not yet started to bin.
- A segment that pool exhaustion ends takes the next slot without a reservation, so the strips after it can wait longer.

With a slot idle, the first beat of the next strip is therefore taken in the clock after the ``end_of_strip`` handshake, and TREADY is low between strips only while the four slots are taken or reserved. The beats of a rejected or cancelled pass are dropped without a reservation.

In frame binning ``end_of_strip`` is ignored. In strip binning the render area is cut into strips of ``strip_rows`` tile rows, numbered from the top. The vertex stage sends every strip's triangles as one group, in strip order, and ends each group with a beat that has ``end_of_strip`` set, repeating a triangle in every strip that it crosses. The last strip's final beat carries both ``end_of_strip`` and TLAST. If TLAST arrives before the last strip has been ended, the strips that remain are ended empty. An ``end_of_strip`` after the last strip has no effect, and triangles that follow the end of the last strip are culled.

AXI4 managers
-------------

Two identical AXI4 manager ports, ``m0`` and ``m1``, with the signal names ``o_m0_axi_awvalid``, ``i_m0_axi_awready``, ``o_m0_axi_awid`` and so on for every AXI4 signal of the five channels (AW, W, B, AR, R). ID is 4 bits, address 40 bits, data 256 bits with 32 strobes. AxUSER, WUSER, RUSER, BUSER and AxREGION are absent.

Every burst is INCR with AxSIZE = 5 (32 bytes), AxLEN from 0 to 7, and never crosses a 256-byte boundary. A burst goes to ``m0`` when address bit 8 is 0 and to ``m1`` when it is 1. AxLOCK is 0, AxCACHE is 0b0011 and AxPROT is 0b000. Each manager has at most 32 reads and 16 writes outstanding. BREADY and RREADY are high outside reset, so responses are never stalled. WVALID is never raised for a burst before its AW handshake has completed on that manager.

=====  ================================================================  =====  ============
ID     Stream                                                            Dir    Default QoS
=====  ================================================================  =====  ============
0      Descriptors and state tables                                      read   0
1      List prefetch: tile headers, list chunks, record blocks           read   8
2      Tile load: target, depth and scratch reads                        read   4
8      Binning writes: record blocks, list chunks                        write  0
9      Flush writes: every binning write of a strip whose end has been   write  12
       accepted, and every tile header write
10     Tile store: target, depth and scratch writes                      write  4
=====  ================================================================  =====  ============

Read data of one ID may come back from the two managers in any order relative to each other. The block puts it back into request order. Write responses are counted per stream. Requests are arbitrated by priority (the QoS value) with aging, so that no stream waits without bound. AxQOS carries the stream's QoS value, which the QOS register can override per stream.

Tile store bursts (ID 10) follow further rules on each manager, because a store burst holds its write place for a whole memory round trip. The first burst of a newly finished tile is a first store burst, and every other store burst is an older store burst.

=====================================================  ==========================================================================
Condition on the manager                               Store bursts granted there
=====================================================  ==========================================================================
A first store burst waits                              The first store burst goes ahead of every other request, flush writes included. No older store burst is granted.
More than 8 store W beats granted and not yet sent     No older store burst. A first store burst is not held back.
Strip binning, 12 store bursts granted and unanswered  None. Seen at the ports, stores never hold more than 12 of the 16 places from the AW handshake of a strip-binning pass's first list write (ID 8 or 9) to that of its last, a place being held from its AW handshake through the clock after its B handshake.
A flush write (ID 9) waits                             No older store burst. A first store burst only while fewer than 2 first store bursts are unanswered there.
Strip binning, a binning write (ID 8) waits            No older store burst.
=====================================================  ==========================================================================

A burst counts as unanswered from its grant to its B handshake, and the 12 and 2 places are counted up to one clock past the B handshake. Stores may be granted while flush writes are in flight, as long as none waits.

Two writes to one address are never outstanding at once: a chunk or header that is written again waits for the response to its earlier write. A read of a region is never issued while a write to that region is outstanding or still to be issued by an earlier pass, segment or tile (see Ordering between requests).

An SLVERR or DECERR response on either manager sets IRQ_STATUS.BUS_ERROR, records the stream in ERROR_INFO and starts an abort.

Quad dispatch
-------------

Four dispatch lanes. Lane ``L`` carries the quads whose position class is ``L``, where the class of the quad at quad coordinates (qx, qy) is (qx mod 2) + 2 * (qy mod 2). A quad covers pixels (2qx, 2qy), (2qx+1, 2qy), (2qx, 2qy+1) and (2qx+1, 2qy+1), numbered 0 to 3 in that order.

=========================  =====  ============  =================================================
Port                       Dir    Width         Description
=========================  =====  ============  =================================================
``o_quad_valid[L]``        out    4 x 1         Quad valid on lane L
``i_quad_ready[L]``        in     4 x 1         Shader array takes the quad
``o_quad[L]``              out    4 x 58        ``quad_dispatch_t``, below
=========================  =====  ============  =================================================

=============  =====  =======================================================================
Field          Width  Description
=============  =====  =======================================================================
tag            8      Tag of the quad, unique among the lane's quads in flight
qx, qy         10     Quad coordinates in the render target
mask           16     Sample mask, bit 4 * pixel + sample. Samples beyond the pass's count are 0
prim_slot      8      Primitive slot whose planes the side channel has delivered
interval       3      Clocks that each returned beat of this quad occupies (1 to 4)
targets_m1     2      Number of render targets minus 1, so the number of return beats minus 1
late           1      The depth test runs after shading. Depth and discard returned on the first beat are used. Set for a quad of a state with ``writes_depth`` or ``may_discard``, with or without a depth attachment, and for a quad that finds a late quad pending at its position
=============  =====  =======================================================================

A quad is dispatched only with a non-zero mask. Every dispatched quad must be returned exactly once, as ``targets_m1 + 1`` beats on the lane it was dispatched on.

Primitive side channel
----------------------

==================  =====  =====  ==============================================
Port                Dir    Width  Description
==================  =====  =====  ==============================================
``o_prim_valid``    out    1      Planes valid
``i_prim_ready``    in     1      Shader array takes them
``o_prim``          out    --     ``prim_planes_t``: slot, primitive ID, state ID, facing, pass copy, the three vertices (after the orientation swap), the depth plane of the tile (c, a, b, or for D24S8 c', a', b') and the tile coordinates
==================  =====  =====  ==============================================

The handshake of a slot's planes completes before the first quad that names the slot is dispatched on any lane, and a slot is not given new planes until every quad that named it has been returned in full. A primitive that produces quads in several tiles gets a side channel beat per tile.

A side channel beat stays open from its handshake until every lane has dispatched its quads of that beat. Up to 240 beats can be open at once, so the planes can run up to 240 beats ahead of the oldest quad still to be dispatched. A lane that cannot dispatch (its ready is low, or its quad waits for parking credits) holds back the other lanes and the side channel once its queues in the block are full. Until then the other lanes go on. The queues of a lane hold 33 items, the quad at ``o_quad[L]`` included, and an item is a quad, a tile end or a marker, so at least 33 quads of the lane, less one for each tile end and marker among them, wait before the other lanes are held. A lane that falls 240 beats behind holds back the side channel, and with it the other lanes, until it catches up.

The pass copy is 0 or 1. A pass takes the lower copy that no other pass holds when its descriptor fetch starts, and holds it until its PASS_DONE, or until it is consumed when the descriptor is rejected or the pass is cancelled. Two passes in flight therefore always carry different copies, and a pass that starts while no other pass holds a copy carries copy 0. A descriptor fetch waits while both copies are held.

Quad return
-----------

================================  =====  ======  ===============================================
Port                              Dir    Width   Description
================================  =====  ======  ===============================================
``i_ret_valid[L]``                in     4 x 1   Beat valid on lane L. There is no ready
``i_ret[L].tag``                  in     8       Tag of the quad
``i_ret[L].target``               in     2       Render target of this beat
``i_ret[L].last``                 in     1       Last beat of the quad
``i_ret[L].color``                in     4 x 64  Colour per pixel: FP16 RGBA (R in [15:0]), or for R32F red FP32 in [31:0] and alpha FP32 in [63:32]
``i_ret[L].depth``                in     4 x 32  FP32 depth per pixel, first beat only, used when the state has ``writes_depth``
``i_ret[L].discard``              in     4       Discard per pixel, first beat only, used when the state has ``may_discard``
================================  =====  ======  ===============================================

The beats of one quad arrive in increasing target order, starting with target 0. Beats of different quads of a lane may interleave in any order, and quads return in any order. A beat occupies the lane for the quad's interval: after a beat with interval ``n`` the next beat on that lane may arrive ``n`` clocks later at the earliest. The clocks of each lane are grouped in frames of 64 clocks counted from the first clock after reset. No beat arrives in the last 4 clocks of a frame, and no beat's interval reaches into them. The block uses these reserved clocks to retire parked quads. A beat that breaks either rule, names a tag that is not in flight, or does not follow its quad's target order (target and ``last``) sets IRQ_STATUS.PROTOCOL_ERROR, writes nothing to the tile buffer and starts an abort. Such a beat still counts toward its quad when the tag is in flight. A beat that breaks only a timing rule is taken as its quad's beat, so the quad retires, and a dropped beat with ``last`` set ends its quad. The abort therefore waits for no beat that the shader array has already returned.

The interval of a quad is the number of 256-bit words that one beat reads and writes in the tile buffer, at least 1. For target ``t`` that is 4 x samples x bytes per pixel / 32, rounded up, and it is doubled for an R32F target with blending enabled. For a late quad the depth-stencil words of the quad (4 x samples x 4 / 32, rounded up) also count. The quad's interval is the largest of these over its targets. At 1x and 2x with 32-bit targets and D24S8 it is 1.

Registers
---------

All registers are 32 bits. Reset values are given in hexadecimal. RW is read-write, RO read-only, W1C write one to clear, WO write-only (reads 0).

==========  ===================  ======  ==========  ===============================================
Offset      Name                 Access  Reset       Description
==========  ===================  ======  ==========  ===============================================
0x000       ID                   RO      424B4E31    Block identifier
0x004       VERSION              RO      00010000    Major [31:16], minor [15:0]
0x008       CTRL                 RW      0           [0] ENABLE: fetch descriptors. [1] ABORT (WO, self-clearing): cancel every started pass
0x00C       STATUS               RO      0           [0] BUSY, [1] BINNING, [2] RENDERING, [3] ABORTING, [4] FETCHING
0x010       IRQ_STATUS           W1C     0           [0] PASS_DONE, [1] DESC_ERROR, [2] BUS_ERROR, [3] PROTOCOL_ERROR, [4] ABORT_DONE, [5] SEGMENT_DONE, [6] STRIP_DONE
0x014       IRQ_ENABLE           RW      0           One enable per IRQ_STATUS bit
0x020       RING_BASE_LO         RW      0           Ring base address [31:8]; bits [7:0] read 0
0x024       RING_BASE_HI         RW      0           Ring base address [39:32] in bits [7:0]
0x028       RING_SIZE            RW      1           Number of descriptors in the ring, 1 to 65535 in bits [15:0]. A write of 0 is refused with PSLVERR
0x02C       RING_HEAD            RO      0           Index of the next descriptor the block will fetch
0x030       RING_TAIL            RW      0           Index one past the last descriptor written by software
0x040       PASS_DONE_COUNT      RO      0           Passes completed, wraps
0x044       DESC_ERROR_COUNT     RO      0           Descriptors rejected, wraps
0x048       ABORT_COUNT          RO      0           Descriptors cancelled by an abort, wraps
0x04C       SEGMENT_COUNT        RO      0           Incremental-render segments ended, wraps
0x050       LAST_PASS_ID         RO      0           ``pass_id`` of the last completed pass
0x054       ERROR_INFO           RO      0           [2:0] stream of the first bus error, [8] manager, [17:16] response, [31] valid. Cleared with IRQ_STATUS.BUS_ERROR
0x060       QOS                  RW      004C0480    AxQOS per stream, 4 bits each: [3:0] ID 0, [7:4] ID 1, [11:8] ID 2, [15:12] ID 8, [19:16] ID 9, [23:20] ID 10
0x064       QOS_OVERRIDE         RW      0           [5:0] one bit per nibble of QOS: 1 uses the QOS value, 0 the default
0x080       PERF_TRIANGLES       RO      0           Triangle beats accepted, also those dropped for a rejected descriptor or an abort (marker beats excluded), wraps
0x084       PERF_CULLED          RO      0           Triangles culled by bin setup, wraps
0x088       PERF_HITS            RO      0           Entries written to tile lists and large lists, wraps
0x08C       PERF_QUADS           RO      0           Quads dispatched, wraps
0x090       PERF_TILES           RO      0           Tile stores completed, to the targets or unresolved to scratch, wraps
0x094       PERF_HIZ_REJECTS     RO      0           8x8 blocks rejected by hierarchical Z, wraps
0x098       PERF_PARKED          RO      0           Quads that took parking credits at dispatch, wraps
0x09C       PERF_CREDIT_STALLS   RO      0           Clocks in which a quad waited at dispatch because the parking pool was short, wraps
0x0A0       PERF_SHADER_STALLS   RO      0           Clocks in which some lane's ``o_quad_valid`` was high and its ``i_quad_ready`` low, wraps
0x0A4       PERF_STREAM_STALLS   RO      0           Clocks in which TVALID was high and TREADY low on the triangle stream, wraps
0x0A8       PERF_READ_BEATS      RO      0           AXI read data beats accepted on both managers, wraps
0x0AC       PERF_WRITE_BEATS     RO      0           AXI write data beats sent on both managers, wraps
0x0B0       PERF_BUSY_CLOCKS     RO      0           Clocks with STATUS.BUSY set, wraps
==========  ===================  ======  ==========  ===============================================

ERROR_INFO names the stream of the first bus error in [2:0] with these codes:

=====  ========================================================
Code   Stream
=====  ========================================================
0      Descriptors and state tables (ID 0)
1      List prefetch (ID 1)
2      Tile load (ID 2)
3      Binning writes (ID 8)
4      Tile store (ID 10)
5      Flush writes (ID 9)
=====  ========================================================

SEGMENT_DONE and SEGMENT_COUNT count the segments that pool exhaustion ends. The final segment of a pass is not counted, so a pass that never exhausts the pool leaves SEGMENT_COUNT unchanged. STRIP_DONE is set when every write of a strip (records, chunks and headers) has been acknowledged, so the strip's lists are complete in memory.

STATUS.BUSY is the OR of BINNING, RENDERING, ABORTING and FETCHING. FETCHING is set while a descriptor or its state table is being read, BINNING while a pass accepts or bins triangles, RENDERING from a pass's first tile job until its last store is acknowledged, and ABORTING from an abort's trigger until ABORT_DONE is raised.

Note that the QOS reset value equals the default QoS of each stream, with QOS_OVERRIDE clear. Writes to RING_BASE_LO, RING_BASE_HI and RING_SIZE are refused with PSLVERR while CTRL.ENABLE is 1 or STATUS.BUSY is 1. A RING_TAIL value of RING_SIZE or more is refused with PSLVERR. RING_SIZE must stay above RING_HEAD and RING_TAIL. A smaller value is not allowed. The block fetches while ENABLE is 1 and RING_HEAD differs from RING_TAIL. RING_HEAD advances, modulo RING_SIZE, once a descriptor and its state table have been read, so software may then reuse that ring entry. Clearing ENABLE stops further fetches and lets started passes finish. A write that changes QOS or QOS_OVERRIDE applies to bursts arbitrated after the write. The performance counters count while the block runs and are reset only by ``i_rst_n``.

Render-pass descriptor
----------------------

A descriptor is 256 bytes, at ring base + 256 x index, read as one burst. It is a sequence of 64 little-endian 32-bit words. Reserved bits must be 0. Addresses are byte addresses of 40 bits, given as a low word and a high word (bits [7:0]).

======  =======  =================================================================================
Word    Bits     Field
======  =======  =================================================================================
0       [1:0]    ``tile_size``: 0 is 16x16, 1 is 32x16 (width x height), 2 is 32x32
0       [3:2]    ``samples``: 0 is 1x, 1 is 2x, 2 is 4x
0       [5:4]    ``targets_m1``: number of colour targets minus 1
0       [7:6]    ``depth_format``: 0 none, 1 D24S8, 2 D32F_S8X24
0       [9:8]    ``tile_order``: 0 raster, 1 strip, 2 Morton
0       [10]     ``strip_mode``: 0 frame binning, 1 strip binning
0       [11]     ``hiz_off``: 1 turns hierarchical Z off for the pass. The image is the same either way
0       [23:16]  ``strip_rows``: tile rows per strip, 1 to 255
1       [11:0]   ``width`` minus 1, in pixels (render area width 1 to 2048)
1       [27:16]  ``height`` minus 1
2       [11:0]   ``scissor_x0``, first pixel column inside the scissor
2       [27:16]  ``scissor_y0``
3       [12:0]   ``scissor_x1``, first pixel column past the scissor (exclusive)
3       [28:16]  ``scissor_y1``
4       [3:0]    ``color_load``: bit t is 1 to load target t at tile start, 0 to clear it
4       [11:8]   ``color_discard``: bit t is 1 to discard target t at tile end, 0 to store it
4       [16]     ``depth_load``
4       [17]     ``depth_discard``
5       [15:0]   ``large_threshold``: tile count above which a triangle goes to the large list, 0 disables
6, 7             ``state_base``, 64-byte aligned
7       [13:8]   ``state_count`` minus 1 (1 to 64 states)
8, 9             ``pool_base``, 512-byte aligned
10      [31:0]   ``pool_bytes``, a multiple of 512, at least 8192
11, 12           ``header_base``, 256-byte aligned
13      [31:0]   ``header_bytes``
14, 15           ``scratch_base``, 256-byte aligned
16      [31:0]   ``scratch_bytes``
17, 18           ``depth_base``, 256-byte aligned
19      [23:0]   ``depth_pitch`` in bytes, a multiple of 256
19      [24]     ``depth_layout``: 0 linear, 1 blocked (see Target and depth layouts)
20      [31:0]   ``depth_clear``, FP32, converted like a shader depth (see Arithmetic)
21      [7:0]    ``stencil_clear``
22      [31:0]   ``pass_id``, copied to LAST_PASS_ID when the pass completes
24+4t            target t: ``base`` low word, 256-byte aligned
25+4t   [7:0]    target t: ``base`` high bits. [9:8] ``format``: 0 RGBA8, 1 RGB10A2, 2 RGBA16F, 3 R32F
26+4t   [23:0]   target t: ``pitch`` in bytes, a multiple of 256. [24] ``layout``: 0 linear, 1 blocked
27+4t            reserved
40+2t            target t: clear value, low word, packed in the target's format
41+2t            target t: clear value, high word (RGBA16F only)
======  =======  =================================================================================

Words 23, 48 to 63 and the words of targets beyond ``targets_m1`` are reserved.

The descriptor check
^^^^^^^^^^^^^^^^^^^^

A descriptor is rejected when any of the following holds:

- an encoding marked illegal above: ``tile_size``, ``samples``, ``depth_format`` or ``tile_order`` equal to 3;
- ``strip_mode`` is 1 and ``strip_rows`` is 0;
- the scissor is empty after clipping to the render area;
- a base address of a target in use, or of the depth buffer when ``depth_format`` is not none, is not aligned as stated, a pitch is not a multiple of 256, a pitch is smaller than width x bytes per pixel (for a blocked surface, width rounded up to a multiple of 16), ``pool_bytes`` is not a multiple of 512 or is below 8192;
- the colour footprint exceeds 65,536 bytes: tile pixels x samples x the sum of the targets' bytes per pixel (4 for RGBA8, RGB10A2 and R32F, 8 for RGBA16F);
- the depth-stencil footprint exceeds 16,384 bytes: tile pixels x samples x 4 for D24S8 or 8 for D32F_S8X24;
- ``header_bytes`` is smaller than the header area that the pass needs, or ``scratch_bytes`` smaller than the scratch area (see Memory formats).

A rejected descriptor sets IRQ_STATUS.DESC_ERROR, increments DESC_ERROR_COUNT and is consumed: RING_HEAD advances, its stream beats are dropped up to TLAST, and nothing of it is written to memory. The next descriptor then starts.

Software must give two passes that can run at once (consecutive descriptors) pool, header and scratch regions that do not overlap. The block does not check this.

State record
------------

The state table has ``state_count`` records of 64 bytes (16 words) at ``state_base``. A triangle whose ``state_id`` is ``state_count`` or more is processed with state 0, and its record holds state ID 0.

======  =======  ============================================================================
Word    Bits     Field
======  =======  ============================================================================
0       [1:0]    ``cull``: 0 none, 1 cull front faces, 2 cull back faces, 3 reserved (none)
0       [2]      ``front_negative``: 0 when A > 0 is front-facing, 1 when A < 0 is
0       [3]      ``depth_enable``: 0 makes the depth test pass without writing
0       [6:4]    ``depth_func``
0       [7]      ``depth_write``
0       [8]      ``stencil_enable``
0       [9]      ``writes_depth``: the shader returns depth
0       [10]     ``may_discard``: the shader can discard pixels
1       [2:0]    front stencil ``func``
1       [5:3]    front ``fail_op``
1       [8:6]    front ``depth_fail_op``
1       [11:9]   front ``pass_op``
1       [23:16]  front ``reference``
2       [7:0]    front ``read_mask``
2       [15:8]   front ``write_mask``
3, 4             back stencil state, laid out as words 1 and 2
5+t     [0]      target t: blend ``enable``
5+t     [4:1]    ``src_color`` factor
5+t     [8:5]    ``dst_color`` factor
5+t     [11:9]   ``color_equation``
5+t     [15:12]  ``src_alpha`` factor
5+t     [19:16]  ``dst_alpha`` factor
5+t     [22:20]  ``alpha_equation``
5+t     [27:24]  colour write mask: [24] R, [25] G, [26] B, [27] A
9-12             blend constant R, G, B, A as FP32
13-15            reserved
======  =======  ============================================================================

A factor or equation encoding beyond the ones listed in Arithmetic is treated as ZERO or ADD.

Memory formats
--------------

Pool
^^^^

The pool is a ring of 512-byte units in ``[pool_base, pool_base + pool_bytes)``. The list writer takes units in ring order. A unit holds either one record block or four list chunks. Within an ordering domain (a strip in strip binning, a segment in frame binning) record blocks are allocated in submission order, so the distance of a record's block from the domain's first block, in units and modulo the pool size, orders records.

Primitive record and record block
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A record is 32 bytes (256 bits, little-endian, bit 0 is bit 0 of byte 0):

===========  ===========================================================
Bits         Field
===========  ===========================================================
[23:0]       v0.x
[47:24]      v0.y
[79:48]      v0.z after the clamp of bin setup
[159:80]     v1 as v0
[239:160]    v2 as v0
[245:240]    state_id
[246]        front: 1 when the triangle is front-facing
[255:247]    0
===========  ===========================================================

The vertices are stored after the orientation swap, so their double area is positive. A record block is 512 bytes: records 0 to 13 at byte 32 x slot, then the 14 primitive IDs as 32-bit words at byte 448 + 4 x slot, then 8 bytes of 0. A block that is closed before it is full has 0 in its unused slots. A record is written when its triangle's first tile hit is taken, or for a large primitive when it enters the large list.

List entry, chunk and header
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A list entry is a 32-bit word: [3:0] slot within the record block, [27:4] block index (byte offset of the block from ``pool_base`` divided by 512), [31:28] 0.

A chunk is 128 bytes: 31 entries at byte 4 x i, then a next pointer at byte 124. A pointer is [30:0] chunk index (byte offset of the chunk from ``pool_base`` divided by 128) and [31] valid. The last chunk of a list has a pointer of 0. Entries that follow the last entry of a list are undefined.

A tile header is 8 bytes: [31:0] the pointer to the list's first chunk (0 when the list is empty) and [63:32] the entry count.

A header area holds the large-primitive list's header at byte 0, 24 bytes of 0, and then one header per tile of the domain at byte 32 + 8 x i, in raster order of the tiles that the domain covers. In frame binning the header area of the pass is at ``header_base`` and covers every tile. In strip binning strip ``s`` has its own area at ``header_base + s x stride``, covering the tiles of its rows, where stride is 32 + 8 x tiles_x x strip_rows rounded up to a multiple of 256. ``header_bytes`` must reach the end of the last area: (strips - 1) x stride + 32 + 8 x tiles_x x (tile rows of the last strip) in strip binning, 32 + 8 x tiles in frame binning. The headers are written beside the domain's chunks and record blocks, in any order relative to them. The domain is complete, and its lists are read, only when every write of it has been acknowledged, so no reader sees a header ahead of its entries.

Target and depth layouts
^^^^^^^^^^^^^^^^^^^^^^^^

Each target and the depth buffer has its own layout bit. A linear surface has pixel (x, y) at base + y x pitch + x x bytes per pixel. A blocked surface is a grid of 16x16-pixel blocks in raster order, each block contiguous with its pixels in row-major order, and a row of blocks takes 16 pitches. Pixel (x, y) of a blocked surface is at base + (y / 16) x 16 x pitch + (x / 16) x 256 x bytes per pixel + (y mod 16) x 16 x bytes per pixel + (x mod 16) x bytes per pixel, with integer division. Every tile size is a whole number of blocks, so a tile of a blocked surface is stored in full 8-beat bursts. Each burst is one 256-byte granule: four rows of a block for a 4-byte format, two rows for an 8-byte one. A granule that holds no pixel of the render area is neither written nor read. Loads of a blocked surface read whole granules in the same way. A store burst of a linear surface holds part of one tile row and at most four beats, so a row of more than four beats is written as two bursts, the first of four beats. A load burst of a linear surface reads one tile row. In either layout only pixels inside the render area are written, and a byte outside it has its write strobe low. RGBA8 packs R in bits [7:0] to A in [31:24]. RGB10A2 packs R in [9:0], G in [19:10], B in [29:20] and A in [31:30]. RGBA16F packs four FP16 values with R in [15:0]. R32F is one FP32 value. A stored target holds the resolved pixel. A loaded target gives every sample of a pixel the stored value.

The depth buffer has ``depth_pitch`` and ``depth_layout``. D24S8 is 4 bytes per pixel: depth in [23:0], stencil in [31:24]. D32F_S8X24 is 8 bytes: FP32 depth in the low word, stencil in bits [39:32], 0 above. A stored depth buffer holds sample 0 of each pixel. A loaded one gives every sample the stored values, without a clamp.

Scratch layout
^^^^^^^^^^^^^^

An incremental render stores every sample of each rendered tile, unresolved, to scratch. Tile ``i`` (raster index) has an area at ``scratch_base + i x stride``, where stride is the colour footprint plus the depth-stencil footprint, rounded up to a multiple of 256. Inside it, target ``t`` starts at the sum of the footprints of the targets before it, and its sample ``s`` of tile pixel (x, y) is at ((s x tile_height + y) x tile_width + x) x bytes per pixel. The depth-stencil area follows the colour area, laid out the same way with the depth format's bytes per sample. ``scratch_bytes`` must hold the stride times the tile count.

Binning
-------

Bin setup takes a triangle and works in 1/256 pixel units. It clamps z (see Arithmetic), computes the double area A, and culls the triangle, counting it in PERF_CULLED, when any of the following holds:

- A is 0;
- the state's ``cull`` names the triangle's facing (front-facing when A > 0 with ``front_negative`` 0, or A < 0 with ``front_negative`` 1);
- its pixel box misses the clip rectangle;
- for every sample index of the pass, either no sample x position or no sample y position of that index lies within the vertex bounding box (closed, and sample positions are taken anywhere on the screen, not only inside the clip rectangle).

The vertex bounding box is [minX, maxX] x [minY, maxY] over the three vertices. The pixel box is columns floor(minX / 256) to floor(maxX / 256) and rows floor(minY / 256) to floor(maxY / 256), both inclusive. The clip rectangle is the render area intersected with the scissor and, in strip binning, with the current strip's pixel rows. Sample positions are given in Arithmetic.

The tile box is the pixel box intersected with the clip rectangle, divided by the tile size (rounding down). A triangle whose tile box holds more tiles than ``large_threshold`` (when that is non-zero) goes once to the domain's large-primitive list and to no tile list. Every other triangle goes to the list of every tile of its tile box that passes the tile test, in submission order. A tile at pixel rectangle [X0, X1) x [Y0, Y1) passes when, for each of the three edges, E(P) >= 0 at the corner P of the closed rectangle with x in {256 X0, 256 X1} and y in {256 Y0, 256 Y1} that maximizes E. This test is conservative, so a tile can be listed and receive no sample.

Every triangle-tile hit appears exactly once in its tile's list, and the entries of a list are in submission order. The large list holds its triangles in submission order.

Binning rate
^^^^^^^^^^^^

The block bins one triangle per clock, in frame binning and in strip binning alike, when each triangle touches at most two tiles, in any order of the triangles. The rate is counted at the stream port, as accepted beats per clock, from the 64th beat of the pass to its TLAST, with no gaps from the vertex stage and with the testbench memory model at a latency setting of 100 and its READY signals always high.

The writes of the lists bound the rate, because each manager may have only 16 writes outstanding. A write burst of ``n`` beats holds one of its manager's places for at least ``n + L + 2`` clocks, where ``L`` is the latency setting of the memory model: the number of clocks from the handshake of the burst's WLAST beat to the first clock in which its B response can be valid. The place is taken at the AW handshake, the earliest W beat follows one clock later, and the place can be taken again in the clock after the B handshake. When the ``T`` triangles of a scene need ``B`` write bursts of ``W`` beats in all, spread evenly over the two managers, no list writer that writes them while the triangles are binned exceeds

    R_lists = min(1, 2 x T / W, 32 x T / ((L + 2) x B + W))

triangles per clock. The least that a scene needs is every chunk written once, as one burst of 4 beats, and every record block written once, as two bursts of 8 beats (one 256-byte granule on each manager). Header areas are left out in frame binning, where they are written after TLAST. ``B`` and ``W`` are counted from the expected lists of the reference model.

At ``L`` = 100 the two managers hold 32 places, so one triangle per clock leaves each triangle 32 place-clocks (one place held for one clock). A record block of 14 records of 32 bytes, with their 4-byte IDs, is two 8-beat bursts of 110 place-clocks each, so a triangle's record costs 15.7 place-clocks. A chunk holds 31 entries of 4 bytes, and its burst holds a place for 106 clocks. In mesh order, where each triangle touches the tiles of the triangle before it or tiles next to them and the tiles in use move on about once in ten triangles, a chunk is full when it is written. Two entries then cost 6.8 place-clocks, and a triangle 22.6 in all. Scattered triangles leave most lists short, and a chunk written with ``e`` entries costs 106 / ``e`` place-clocks per entry. Two entries per triangle fit in the 32 place-clocks only when the chunks hold 13 entries each on average. For scattered triangles whose lists are shorter, ``R_lists`` is below one triangle per clock, and it is then the rate that the lists allow.

Strip latency
^^^^^^^^^^^^^

In strip binning every write of a strip (its records, chunks and headers) is acknowledged within 320 clocks of the handshake of the strip's ``end_of_strip`` beat. That handshake comes only once the strip's pass is open to the stream and the strip holds a domain slot (see Triangle stream), so neither the pass's descriptor and state table reads nor the rendering of earlier strips, which frees slots, lie inside the measured time. The figure holds for strips of 60 tiles, with the testbench memory model at a latency setting of 100, READY always high, and tiles of earlier strips loading and storing at the same time. Binning goes on into the next strip meanwhile. A strip's tiles are queued for rendering, behind those of earlier strips, as soon as its writes are acknowledged, and its pool range is released once the lists of its last tile have been read.

After a reset or an abort the list writer clears its table of list tails in the background, from tile 0 in raster order at four tiles a clock. A pass waits for a tile's entry at most until the clear reaches it, so a strip pass waits only in its first clocks, and in frame binning a hit of tile ``t`` waits until about ``t`` / 4 clocks after reset.

The bound is built from a budget. The list writer keeps few lines of a strip dirty, so that little is left to write at its end:

- A dirty line that no hit has touched for a whole epoch of 32 clocks is written back at the next epoch boundary, so the lines of tiles that binning has left are clean before the strip ends.
- Above 8 dirty lines on a manager, dirty lines of that manager are written back at once (the soft cap). At 10 dirty lines on a manager (the cap), a hit that would dirty one more line there waits for a write-back to be launched.

While a strip is binned, its writes (ID 8) go ahead of older store bursts on their manager (see AXI4 managers), so that a hit waiting at the cap waits for one place and not for the stores. When the ``end_of_strip`` beat enters the list writer, every write of the strip still queued there is raised to flush priority (ID 9). When it reaches the update stage, the strip's lines are written back on both managers at once, its record block and large list are closed, and its headers are written beside the entries as soon as its tails are back in the tail table. The strip's write count closes once its last write has been launched, and the strip is complete when the count reaches zero. Writes of the next strip wait in the list writer until the last write of the ended strip has been launched, so they hold no place that the flush needs.

The budget is counted per manager, from the handshake of the ``end_of_strip`` beat. At that moment all 16 places of the manager can be held, 12 of them by tile stores. No older store burst is granted there while a flush write waits, so the flush takes every place as it frees, at about one every 7 clocks (16 places over the 110 clocks that an 8-beat burst holds one). A flush burst's own place comes back about 106 clocks after its grant, so that rate holds while the flush runs. These bursts need a place:

=====================================================================================  =====
Bursts of one manager after the ``end_of_strip`` handshake                             Count
=====================================================================================  =====
Dirty lines of the strip at the cap                                                    10
Header granule (a 60-tile strip's header area is one granule per manager)              1
Record block halves (the open block and one full block waiting)                        2
Large-list chunk                                                                       1
Write-backs forced at the cap by hits still ahead of the ``end_of_strip`` beat         4
First store bursts in the 2 places kept for them, each place used twice                4
Total                                                                                  22
=====================================================================================  =====

=============================================================================  ======  =======
Step                                                                           Clocks  Reached
=============================================================================  ======  =======
``end_of_strip`` beat through bin setup, tile overlap and the update stage     24      24
First write-back picked, launched, taken by the memory port and granted        7       31
21 more grants, one per 7 clocks                                               147     178
AWVALID of the last flush burst                                                1       179
Its 4 beats, the memory latency of 100 clocks and the B response               106     285
=============================================================================  ======  =======

The cap of 10 dirty lines per manager, 20 for the strip, is what fits this budget, and the 35 clocks to spare cover 5 more write-backs forced at the cap. The cap is ``DIRTY_CAP`` + 2 of ``bkn_list_writer``. A strip with more than 20 tiles keeps every line beyond the cap clean by writing lines back during binning, which costs write bursts but no bound. Headers and record halves are launched ahead of chunks, so the last flush burst is a chunk of at most 4 beats.

The bound assumes that at most 4 hits of each manager that are still in bin setup and tile overlap when the ``end_of_strip`` beat is accepted open a line there, which holds for triangles sent in tile order, such as a mesh, with up to two tiles each. Each further hit that opens a line adds about 7 clocks.

Rendering
---------

Tiles are visited in the pass's tile order: raster order, strip order (strips of ``strip_rows`` tile rows from the top, or one strip of the whole height when ``strip_rows`` is 0, then tile columns from the left, then rows within the strip) or Morton order (tiles sorted by the interleaved bits of tile x and y, x in the even bits, skipping codes outside the tile grid). Visit order affects only timing and the order of writes to memory.

For each tile, every sample of every target starts as the clear value or as the loaded value, and depth and stencil likewise. Then the triangles of the tile's list and of the large list are processed in submission order. A triangle covers the samples given by Arithmetic. For each covered sample, in submission order of the triangles:

1. A state with ``may_discard`` removes every sample of a pixel whose discard bit the shader set. A discarded sample changes nothing.
2. The stencil and depth tests of Arithmetic run, with the interpolated depth, or for a state with ``writes_depth`` the depth returned by the shader.
3. The surviving samples are blended into each target with the state of that target.

The result equals processing every sample strictly in submission order, whatever the order in which the shader array returns quads. At the end of the tile each target with a store end action is resolved (Arithmetic) and written to memory, and depth-stencil with a store end action is written as sample 0. Pixels outside the render area are neither stored nor loaded. The pass completes when every tile has been stored and every write acknowledged.

Tile slots
^^^^^^^^^^

The tile buffer holds the tiles in flight in slots of two kinds. A colour slot holds every target of one tile, and a depth-stencil slot holds its depth and stencil. Each bank (64 KB of colour and 16 KB of depth-stencil) is cut into slots of each kind by the pass's footprint of that kind:

=============  =====================================================================  ================================================================
Kind           Footprint of one tile                                                  Slots per bank
=============  =====================================================================  ================================================================
Colour         Pixels x samples x the bytes per sample of all targets                 65,536 / footprint, rounded down to a power of two, at most 16
Depth-stencil  Pixels x samples x 4 (D24S8) or 8 (D32F_S8X24), 0 without depth        16,384 / footprint, rounded down to a power of two, at most 16
=============  =====================================================================  ================================================================

A tile takes one slot of each kind when the tile scheduler opens it, and its pairs reach triangle setup only once both slots are cleared or loaded. The tile gives its depth-stencil slot back once all of these hold:

1. Its tile end has passed the early depth and stencil test on every lane, so its list has ended.
2. No late-Z quad of the tile is pending.
3. Its depth has been read out by its store, or the pass discards depth (``depth_discard``) and the tile is not stored to scratch.

It gives its colour slot back when its store has read it out. A bank takes a new pass's layout of a kind only when every slot of that kind in it is free. At most 16 tiles are open at once, and no more than the free slots of each kind allow, so with depth discarded the depth-stencil slots bound the open tiles while the tiles that wait for their last returns and their store hold only colour slots.

Hierarchical Z
^^^^^^^^^^^^^^

Hierarchical Z never changes the image. It keeps a conservative minimum and maximum depth per 8x8 pixel block of a depth-stencil slot and rejects a block for a triangle only when the depth function is LESS, LEQUAL, GREATER or GEQUAL, no stencil operation of the state can write, and no quad that could still move the block's range is in flight between the block's acceptance and its range update. The last condition covers quads in the lane queues, quads waiting for a late test, and quads of a state with ALWAYS or NOTEQUAL that write depth. A clear sets the range to the clear value and a load sets it to the full range. The range of a block is the union of the ranges of its 16 quads. A depth write that covers every sample of a quad sets that quad's range to the values written, and a partial one widens it to include them. Rejection is required as well as allowed: when the conditions above hold and the triangle's depth over the block fails the depth function against every value of the block's range, the block is rejected and counted in PERF_HIZ_REJECTS.

The triangle's depth over a block is its depth interpolation (see Arithmetic) at the four corners of the block's sample box. The box spans the centres of the block's pixels, widened by 64 at 2x and by 96 at 4x in 1/256 pixel, and the plane counts there whether or not the triangle reaches it. After a load the range is 0 to 16777215 for D24S8, and every 32-bit value compared as unsigned for D32F_S8X24, because loaded depth is not clamped. A state whose shader returns depth (``writes_depth``) is never rejected. PERF_HIZ_REJECTS counts a triangle and block once per tile, in the first window of the triangle that rejects the block and covers one of its samples.

Ordering between requests
-------------------------

==========================================  ===================================================================================
Requests that meet                          Outcome
==========================================  ===================================================================================
Two quads at one quad position              Applied per sample in primitive order. Quads whose sample masks do not meet may retire in either order. A dependent quad retires only after every earlier quad at its position, and is parked if it returns first.
An early and a late test at one position    An early test that finds a late quad pending at its position is run late instead, so the order is kept.
Two beats of one multi-target quad          A beat goes to retire only if no earlier beat of its quad is parked. Otherwise it parks behind it.
A chunk or header written twice             The second write waits for the first one's response, so memory ends with the second.
A store and a later load of one region      The load is issued after the store has been acknowledged.
Two passes writing one region               If a target or depth buffer of pass N+1 overlaps one written by pass N, no tile of pass N+1 is loaded and no store of pass N+1 is issued until every store of pass N has been acknowledged. Otherwise their writes are independent.
APB write to RING_BASE or RING_SIZE         Refused with PSLVERR while ENABLE or BUSY is 1.
APB write of ABORT while idle               Raises ABORT_DONE with ABORT_COUNT unchanged. STATUS.ABORTING is 1 until then, as for any trigger.
Two passes in flight                        Every piece of work carries the copy of the pass state it belongs to. A pass never reads a live register.
Interrupt set and W1C clear in one clock    The set wins, so no event is lost.
==========================================  ===================================================================================

Return timing and parking
-------------------------

A quad's position is its quad coordinates within its pass, so quads of two passes never wait for each other. An earlier quad is pending at the position from its dispatch until it and every earlier quad at the position have been written to the tile buffer. The coverage of a position is the union of the sample masks of the quads dispatched there since it last had no quad pending. At dispatch each quad is of one of three kinds:

===========  ======================================================================================  ==============
Kind         Condition at dispatch                                                                   Credits taken
===========  ======================================================================================  ==============
free         No earlier quad is pending at its position                                              none
independent  1 to 16 earlier quads are pending, and its sample mask does not meet the coverage       none
dependent    Any other case: its mask meets the coverage, or more than 16 earlier quads are pending  one per target
===========  ======================================================================================  ==============

Dispatch decides a quad's kind in the clock before the quad is first presented on ``o_quad[L]``, or earlier while a quad ahead of it on the lane waits for ready, from the quads pending in that clock. A quad written to the tile buffer in that clock still counts as pending.

A free or independent quad reaches the tile buffer within 10 cycles of its last beat's return, whatever the earlier quads at its position are doing, so the free and independent quads of one position retire in the order in which they return. A dependent quad takes its credits from a pool of 128, and dispatch stalls while the pool is short. A dependent quad retires only after every earlier quad at its position, of every kind, has retired. Its turn comes in the clock in which the last beat of the last of those quads enters the retire pipeline. The credits go back to the pool when the quad retires. They go back earlier when no beat of the quad has been returned by the clock after the later of its dispatch and its turn, because such a quad can no longer park, and then they go back 2 clocks after that later event. The turn is what counts, not the retire of the quad dispatched just before it, which can be an independent quad that retired early. PERF_PARKED counts every dependent quad, whether or not its credits go back early.

A beat of a dependent quad that returns before its quad's turn is parked, and a beat whose quad has an earlier beat parked is parked behind it. In its turn a parked quad becomes ready, and its beats retire in target order. Each lane keeps one queue of ready parked beats, in the order in which their quads became ready. A ready beat with an interval of one clock starts in any clock in which no beat arrives on its lane and no earlier beat's interval is still running, and a longer one starts only inside the reserved clocks of a frame and must end with the frame. Blend reads a stored word when a beat enters and writes it at the end of the pipeline, and it writes only the samples that the beat covers. A beat of a dependent quad therefore enters the retire pipeline at least 5 clocks after the last earlier beat of the same position and target whose samples meet its own, and a ready parked beat waits for that. A beat of disjoint samples can enter right behind it. A free quad never meets this spacing, because its position has no quad pending, and an independent quad needs none, because its samples are disjoint from those of every earlier quad still in flight there. A ready parked beat enters the retire pipeline within 64 x (p + 1) + 6 clocks of becoming ready, which is its quad's turn, or its own return for a beat parked behind an earlier beat of a quad whose turn has come. Here p is the number of ready parked beats ahead of it in its lane at that time. The beat reaches the tile buffer 5 clocks after it enters. Of the 6 clocks, 3 are the spacing behind the last earlier beat whose samples meet its own. The ordering model document gives the proof.

A quad that fails the early depth or stencil test, or that hierarchical Z rejects, is not dispatched and holds nothing back. A side channel beat whose quads on a lane all fail, or that has no quad there, is closed on that lane no later than when the lane reaches the 127th beat after it. A lane with nothing to dispatch therefore never reaches the 240 open beats of Primitive side channel, and never holds back the side channel or the other lanes, whatever the parking credits and the pending quads.

The shader array may return a quad from the clock after its dispatch handshake on.

Tile store timing
-----------------

A tile's store starts when its last quad has retired. Its first write burst is presented on the AW channel of a manager (AWVALID) within 40 clocks of the later of the tile's last retire and its tile end (see the note below). A quad retires when its last beat reaches the tile buffer. A quad that was not parked does so within 10 clocks of its last return beat, so when it is the tile's last quad to retire and the tile has ended by then, the burst follows that beat within 50 clocks. A parked quad retires within the bound of Return timing and parking. The 40 clocks hold when at most two tiles finish in the same clock, no binning write is waiting at the memory port and the memory takes every W beat when it is presented. A flush write does not delay them, because a tile's first burst is granted beside a waiting flush write while fewer than two first store bursts of its manager are unanswered.

The first burst of a tile passes every burst of older tiles that the store has read but not yet presented, and a manager grants a tile store only while at most one tile store burst granted there is still waiting for its last W beat. For a linear surface, from the last retire to AWVALID it takes at most 38 clocks. The slot's completion comes 3 clocks before its last write lands, and the slot then waits 6 clocks. An older burst that the store engine started before the completion holds it for at most 2 clocks more. The tile's first burst reads for up to 8 clocks, then takes 1 clock of capture, 6 of averaging and 2 to queue its request. At the memory port up to three bursts of at most four beats each can go ahead of it on its manager (one still sending data, one already presented by its own engine and one of the other engine), which takes up to 14 clocks, and AWVALID follows its grant by 1 clock. Store reads of depth and stencil never wait for the depth tests, so the same sum holds when the tile's first burst reads depth, as in a pass whose every target is discarded. A stored row of more than four beats (RGBA16F and D32F_S8X24 at a tile width of 32) is written as two bursts, the first of four beats. A blocked surface is stored in whole granules of 8 beats (see Target and depth layouts). A granule of a 4-byte format is read on both pairs of lanes at once, in at most 8 clocks. An 8-byte granule reads for up to 16 clocks when its beats take two words per lane (RGBA16F at 4x), and up to three such bursts can go ahead of the first burst at the memory port, so the 40 clocks are not given for a tile whose first burst is of a blocked surface. The store also starts no burst of a pass copy while 64 bursts of that copy wait for their acknowledgement, and the sum assumes fewer.

Note that a tile ends only when the rasterizer has finished its last triangle. When the last triangles of a tile send no quad to the shader array (their quads are killed by the early depth test or cover no sample), the 40 clocks count from the later of the last retire and the tile's end reaching the order unit (Baikonur-TBR microarchitecture, "Tile buffer").

Incremental render
------------------

The list writer takes the hits of a triangle up to two at a time. For each such step it counts one pool unit per hit, and one more when the step writes the triangle's record, because each can need a new chunk or record block. One unit of the pool is always kept free. When the next step's count does not fit beside the units that the steps ahead of it may still take, the step waits until they are done. If it still does not fit and no domain is waiting to be released, the list writer ends the segment. The segment's tiles (every tile with entries, and every tile inside the union of the tile boxes of the segment's large primitives) are rendered and every sample of their targets and depth-stencil is stored unresolved to scratch. A tile rendered in an earlier segment is loaded from scratch before rendering, and a tile not rendered before starts from its clear or load value. Binning then resumes with the interrupted hit, and the interrupted triangle's record is written again in the new segment. The final segment renders and stores every tile. The final image equals that of an unbroken pass bit for bit. IRQ_STATUS.SEGMENT_DONE is set and SEGMENT_COUNT incremented at each segment end.

In strip binning the same rule ends a segment of the current strip. The segment's tiles are the strip's tiles with entries and those inside its large primitives' tile boxes, and they are stored unresolved to scratch as above. Binning resumes in a new segment of the same strip, which writes its headers to the strip's own header area. The strip's last segment renders and stores its tiles like any strip. The strip latency figure does not hold for a strip that ends a segment.

Abort
-----

Writing CTRL.ABORT cancels every pass that the block has started. Fetch and dispatch stop, stream beats are consumed and dropped up to the TLAST of the newest started pass, every AXI transaction already issued completes, every dispatched quad's return is accepted and dropped, and no further target data is written: no tile store burst has AWVALID rise later than 8 clocks after the access phase of the APB write of ABORT, or after the handshake of the response or return beat that started the abort. A burst whose AW is already valid completes with all its W beats. Each cancelled descriptor is consumed from the ring and counted in ABORT_COUNT, and ABORT_DONE is raised. A bus error or a return protocol violation runs the same sequence.

A cancelled pass is one whose descriptor fetch had started: a pass that renders, a pass that bins, and a descriptor still being fetched or checked. A fetch starts in the clock after the block sees ENABLE set, RING_HEAD different from RING_TAIL and a pass copy free, so a pass can be cancelled whose descriptor read reaches the port after the trigger. Such a pass shows FETCHING while its reads are outstanding and until its beats start to be dropped, and BINNING from then until its TLAST has been accepted. A descriptor already rejected is counted in DESC_ERROR_COUNT only. STATUS.ABORTING is 1 from the clock after the trigger until ABORT_DONE is raised, and ABORT_COUNT is updated no later than ABORT_DONE. The stream of a cancelled pass may still be dropped after ABORT_DONE, and STATUS.BINNING stays 1 until its TLAST has been accepted. A descriptor fetched after the abort binds to the beats that follow that TLAST.


Arithmetic
----------

Every operation below is given exactly, so that the reference model reproduces the block bit for bit. FP32 and FP16 are IEEE 754 binary32 and binary16 with subnormals, and every rounding is round to nearest, ties to even (RNE). ``f32_add``, ``f32_sub``, ``f32_mul``, ``f32_div``, ``f16_add``, ``f16_sub``, ``f16_mul``, ``f32_to_f16`` and ``f16_lt`` are the IEEE operations of those names (as in Berkeley SoftFloat), each rounded once. No operation is fused unless this section says so.

Coordinates and samples
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Vertex coordinates are signed 16.8 fixed point (24 bits, range -32768 to 32767.99609375 pixels). Internally a coordinate is an integer in units of 1/256 pixel. Pixel (px, py) covers [px, px+1) x [py, py+1) with y pointing down, and its centre is at (256*px + 128, 256*py + 128). Sample positions are offsets from the pixel centre in 1/256 pixel:

============  ======================================================
Samples       Offsets (x, y) in 1/256 pixel, in sample index order
============  ======================================================
1             (0, 0)
2             (64, 64), (-64, -64)
4             (-32, -96), (96, -32), (-96, 32), (32, 96)
============  ======================================================

These are the standard positions (4, 4) and (-4, -4), and (-2, -6), (6, -2), (-6, 2), (2, 6) in sixteenths of a pixel.

Edge functions and the fill rule
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

With vertices V0, V1, V2 at integer coordinates (Xi, Yi), the double area is

    A = (X1 - X0) * (Y2 - Y0) - (X2 - X0) * (Y1 - Y0)

computed exactly (at most 51 bits signed). Wherever a result is an exact zero it is +0. A = 0 culls the triangle. The facing is taken from the sign of A (see the state record). If A < 0, V1 and V2 are swapped and A negated before anything else, so every later step sees A > 0.

For the edge from Va to Vb (edges V0->V1, V1->V2, V2->V0) and a sample point P = (Px, Py):

    E(P) = (Xb - Xa) * (Py - Ya) - (Yb - Ya) * (Px - Xa)

computed exactly. The edge is a top-left edge when (Yb - Ya) < 0, or when (Yb - Ya) = 0 and (Xb - Xa) > 0. A sample is inside the edge when E(P) > 0, or E(P) = 0 and the edge is top-left. A sample is covered when it is inside all three edges, lies inside the render area, the scissor and (in strip mode) the current strip. Two triangles that share an edge traverse it in opposite directions, so a sample on the shared edge is covered by exactly one of them.

Depth plane
^^^^^^^^^^^

Bin setup replaces a vertex z that is NaN by +0, and clamps z to [+0, 1.0] (-0 becomes +0). Triangle setup then computes, after the swap above,

    d1 = f32_sub(z1, z0)
    d2 = f32_sub(z2, z0)
    nx = RNE32( d1 * (Y2 - Y0) - d2 * (Y1 - Y0) )
    ny = RNE32( d2 * (X1 - X0) - d1 * (X2 - X0) )
    r  = f32_div(1.0, RNE32(A))
    a  = f32_mul(nx, r)
    b  = f32_mul(ny, r)

where RNE32(expr) is the exact value of the expression rounded once to FP32. The gradients a and b are in depth units per 1/256 pixel. For a tile whose top-left corner is at (TX, TY) in 1/256 pixel (TX = 256 * tile_x * tile_width),

    c = RNE32( z0 + a * (TX - X0) + b * (TY - Y0) )

with the sum and products exact and one rounding. For D24S8, setup scales first:

    z0' = f32_mul(z0, 16777215.0)
    a'  = f32_mul(a, 16777215.0)
    b'  = f32_mul(b, 16777215.0)
    c'  = RNE32( z0' + a' * (TX - X0) + b' * (TY - Y0) )

Depth interpolation
^^^^^^^^^^^^^^^^^^^

For a sample at (SX, SY) in 1/256 pixel, with DX = SX - TX and DY = SY - TY (both in [32, 8160]):

- D32F: z = RNE32( c + a * DX + b * DY ), exact sum, one rounding, then clamped to [+0, 1.0] (a -0 result becomes +0).
- D24: z = RNI( c' + a' * DX + b' * DY ), exact sum rounded once to the nearest integer with ties to even, then clamped to [0, 16777215].

This fused sum of products is the only depth interpolation. The early and the late test use it alike.

A depth written by the shader (FP32, one per pixel, used for every sample of the pixel) is converted as follows. NaN becomes +0, the value is clamped to [+0, 1.0]. For D32F that is the depth. For D24 it is RNI(z * 16777215) computed exactly.

Depth and stencil tests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Compare functions are encoded NEVER=0, LESS=1, EQUAL=2, LEQUAL=3, GREATER=4, NOTEQUAL=5, GEQUAL=6, ALWAYS=7. The depth test passes when (incoming FUNC stored), for example incoming < stored for LESS. D32F values are compared as numbers (both are in [+0, 1.0], so the unsigned bit patterns order the same way). D24 values are compared as unsigned integers.

The stencil test passes when ((ref & read_mask) FUNC (stored & read_mask)). Stencil operations are KEEP=0, ZERO=1, REPLACE=2, INCR_SAT=3, DECR_SAT=4, INVERT=5, INCR_WRAP=6, DECR_WRAP=7 on 8-bit values. Per sample, the stencil test runs first. If it fails, the fail operation is applied and the sample is killed. Otherwise the depth test runs: on failure the depth-fail operation is applied and the sample is killed, on success the pass operation is applied and, if depth writes are enabled, the incoming depth is written. The result of an operation is written through the write mask: new = (old & ~write_mask) | (result & write_mask). A disabled stencil test passes and writes nothing. Front-facing triangles use the front stencil state, back-facing ones the back state. Without a depth attachment every sample passes and nothing is written.

Colour conversion
^^^^^^^^^^^^^^^^^

- UNORM n bits to FP16: the FP16 value nearest to u / (2^n - 1), RNE. The exact quotient never falls on a tie except for u = 0 and u = 2^n - 1, which give 0.0 and 1.0.
- FP16 to UNORM n bits: NaN becomes 0, the value is clamped to [0, 1.0], and u = RNI(f * (2^n - 1)) computed exactly, ties to even.
- The canonical FP16 NaN is 0x7E00 and the canonical FP32 NaN is 0x7FC00000. Every NaN that blend or resolve would write is replaced by the canonical NaN.

Blend
^^^^^

RGBA8 and RGB10A2 targets blend in FP16 after converting the destination from UNORM. For these UNORM targets the source colour and the blend constant are clamped to [0, 1.0] (NaN becomes 0) before blending. RGBA16F blends in FP16 with no clamping. R32F blends in FP32 on two channels, red and alpha, where the source alpha is the upper FP32 word of the shader colour, the constant alpha is the constant's alpha, and the destination alpha is 1.0. Only red is stored, and write-mask bit R alone decides whether it is written.

Factors are encoded ZERO=0, ONE=1, SRC_COLOR=2, ONE_MINUS_SRC_COLOR=3, DST_COLOR=4, ONE_MINUS_DST_COLOR=5, SRC_ALPHA=6, ONE_MINUS_SRC_ALPHA=7, DST_ALPHA=8, ONE_MINUS_DST_ALPHA=9, CONSTANT_COLOR=10, ONE_MINUS_CONSTANT_COLOR=11, CONSTANT_ALPHA=12, ONE_MINUS_CONSTANT_ALPHA=13, SRC_ALPHA_SATURATE=14. A ONE_MINUS factor is sub(1.0, x). SRC_ALPHA_SATURATE is min(As, sub(1.0, Ad)) for the colour channels and 1.0 for alpha. Equations are encoded ADD=0, SUBTRACT=1, REVERSE_SUBTRACT=2, MIN=3, MAX=4:

- ADD: add(mul(S, Fs), mul(D, Fd))
- SUBTRACT: sub(mul(S, Fs), mul(D, Fd))
- REVERSE_SUBTRACT: sub(mul(D, Fd), mul(S, Fs))
- MIN: min(S, D), MAX: max(S, D), with the factors ignored

where add, sub and mul are the FP16 (or for R32F the FP32) operations, each rounded once, and min(x, y) = lt(y, x) ? y : x, max(x, y) = lt(x, y) ? y : x. The colour channels use the colour factors and equation, alpha uses the alpha factors and equation. With blending disabled the result is S. The result is then converted to the target format (UNORM targets clamp and convert as above). A channel whose write-mask bit is 0 keeps its stored bits. The blend constant is held as four FP32 values in the state record. The FP16 path uses f32_to_f16 of each.

Resolve
^^^^^^^

Resolve averages the samples of a pixel. For UNORM channels the stored integers are summed and divided with rounding half up: (sum + n/2) >> log2(n). For RGBA16F, 2x gives f16_mul(f16_add(s0, s1), 0.5) and 4x gives f16_mul(f16_add(f16_add(s0, s1), f16_add(s2, s3)), 0.25). R32F uses the same sequence in FP32. At 1x the sample is stored unchanged. A resolved store of depth writes sample 0 of each pixel.

Resolve and write-out run at eight pixels per clock for every format, with the memory always ready. The rate is the number of stored pixels divided by the clocks in which at least one tile store is between its first and its last W beat, because several tiles store interleaved. RGBA16F needs two beats per clock for that, one on each manager, so its figure holds where consecutive rows of the target alternate managers (a pitch that is an odd multiple of 256 bytes).
