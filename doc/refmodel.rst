Reference model
===============

The reference model is a C transaction-level model of Baikonur-TBR, written from the interface specification alone. It takes the same descriptor, state table and triangle beats as the block and gives the expected tile lists, the expected samples of every target and of depth and stencil, and the final memory image of every target and depth-stencil buffer. The testbench reaches it over DPI-C. It has no notion of clocks, tiles in flight or the order in which quads return, because the specification makes the image independent of all three.

The model has three layers:

- The arithmetic layer (``bkn_arith.c``) holds the FP16 and FP32 operations, the UNORM conversions, the fused depth sums and the depth plane of the Arithmetic section.
- The pixel layer (``bkn_pixel.c``) holds the depth and stencil tests, the stencil operations, blend, resolve and the test shader.
- The pass layer (``bkn_model.c``) decodes and checks descriptors and state records, bins triangles, renders them, resolves and stores the pass, and reads lists back from a memory image written by the design.

Building and running
--------------------

Every C file of the model is compiled with ``cc -O2 -std=c11 -ffp-contract=off -fno-fast-math``. The make fragment ``dv/model/model.mk`` adds three entries to ``make test``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Entry
     - What it runs
   * - ``model_softfloat``
     - ``check_softfloat.py`` against a shared object of the model: every FP16 and FP32 operation, the UNORM conversions, the depth conversions, the fused sums, the plane setup, blend in every format and resolve in every format, compared bit for bit with softfloatpy and with exact fractions
   * - ``model_selftest``
     - ``model_selftest.c``: directed cases worked by hand (shared edges, a fan on a tile corner, a triangle at the coordinate limits, slivers, strips, culls, the descriptor check, linear and blocked loads and stores, blend and resolve)
   * - ``model_dpi``
     - ``tb_model_dpi.sv`` under Verilator: every DPI-C entry point on two small passes, and the test shader written in SystemVerilog against the C one

Each writes ``PASS`` or ``FAIL`` to ``build/results/<name>.result`` and its log beside it. A check that cannot build or cannot import softfloatpy fails. You can run one alone with ``make check-model_softfloat``, ``make check-model_selftest`` or ``make test-model_dpi``.

On creation the model checks that the host rounds to nearest and keeps subnormals (a host with flush-to-zero or denormals-are-zero set is refused), and the build refuses a compiler that evaluates float expressions in a wider format.

Linking the model into a testbench
----------------------------------

``make model-library`` builds ``build/model/libbkn_model.a``, which contains the model and its DPI-C wrapper (``bkn_model_dpi.c``). A Verilator test links it by naming the archive among its files, and includes the import declarations:

.. code-block:: make

   <test>_EXTRA := -Idv/model $(MODEL_LIBRARY)
   test-<test>: $(MODEL_LIBRARY)

.. code-block:: systemverilog

   `include "bkn_model_dpi.svh"

The archive is compiled by ``model.mk`` with the C flags above, so the arithmetic does not depend on the flags that Verilator gives its own C++ files.

Arithmetic
----------

Every exact sum (the fused depth sums, ``nx`` and ``ny`` of the plane setup, the FP16 sums and products) is formed in integers: a 384-bit two's complement accumulator in units of 2^-160 for the FP32 sums, and 64-bit integers for FP16. A single routine then rounds the exact value once to FP16, FP32 or an integer, nearest with ties to even, with subnormal results and overflow to infinity. ``f32_add``, ``f32_sub``, ``f32_mul`` and ``f32_div`` are single host operations on binary32, because each is one IEEE operation. FP16 has no host type, so ``f16_add``, ``f16_sub``, ``f16_mul``, ``f16_lt`` and ``f32_to_f16`` are built on the same exact rounding.

These conventions fill points that the specification leaves open:

- An exact sum of zero rounds to +0, whatever the signs of its terms.
- A NaN result of an FP16 or FP32 operation is returned as the canonical NaN. Only blend and resolve results are written to memory, and those are canonical by the specification.
- ``depth_clear`` is converted like a depth written by the shader: NaN becomes +0, the value is clamped to [+0, 1.0] and, for D24, rounded to RNI(z x 16777215).
- A loaded D32F depth is kept as loaded, and D32F depths are compared as unsigned bit patterns.
- The fused sums accept finite inputs only. A non-finite input gives the canonical NaN (FP32) or 0 (integer), which cannot happen with clamped vertex depths.

The exactness of the model is checked against softfloatpy and Python fractions, not only by construction (see Results).

Binning
-------

The model bins each triangle beat as soon as it is pushed, in the order given:

1. Depths are clamped, the double area A is formed, and the state is the triangle's ``state_id`` if it is below ``state_count`` and state 0 otherwise.
2. The triangle is culled for A = 0, for the facing named by ``cull``, for a pixel box that misses the clip rectangle, and when no sample index has both an x and a y position inside the vertex bounding box. A culled triangle counts in the culled counter and leaves no record.
3. V1 and V2 are swapped when A < 0, and the record keeps the swapped vertices and the remapped state ID.
4. A triangle whose tile box holds more than ``large_threshold`` tiles goes to its domain's large list. Any other triangle goes to the list of every tile of its tile box that passes the tile test, in raster order of the box. A triangle with no tile hit leaves no record.

In strip binning, the strip index counts ``end_of_strip`` beats and stays at the last strip once it is reached, so the last strip ends only with TLAST. Each ordering domain (a strip, or the whole pass in frame binning) has its own large list. The model does not predict incremental-render segments, because the point of pool exhaustion depends on when the renderer releases pool units. Its lists are those of an unbroken pass. The lists that the design writes for the segments of one domain, read back in segment order and joined per tile, must equal them, because binning resumes with the interrupted hit.

Rendering
---------

Each binned triangle is rendered as soon as it is binned, over every sample of its pixel box inside the clip rectangle of its strip. This equals rendering tile by tile in submission order, because every operation on a sample depends only on earlier triangles at that sample. The depth plane value ``c`` is recomputed for the origin of each tile, as the specification requires. For each covered pixel the test shader is evaluated once per target. A state with ``may_discard`` drops every sample of a pixel whose discard bit is set before any test. The depth and stencil tests then run per sample in the order of the Arithmetic section, and each surviving sample is blended into every target.

The model keeps every sample of every target and of depth and stencil for the whole render area, so a 2048 x 2048 pass at 4x with four RGBA16F targets needs about 620 MB. At ``bkn_model_finish_pass`` (or ``bkn_dpi_finish_pass``) it resolves each target with a store end action and writes it, and depth-stencil sample 0, into its own memory image at the addresses of the target and depth layouts. Each target and the depth buffer is addressed by its own layout bit, linear or blocked, through one function (``bkn_surface_address``) that loads and stores share, and the pitch check takes the width of a blocked surface rounded up to 16 pixels. Targets and depth with a load start action are read from that memory image when the pass begins, so the testbench must write into the model every byte that it preloads into its memory model.

Test shader
-----------

The shader array model of the testbench and the reference model compute the same pure function of the primitive ID ``p``, the state ID ``s``, the pixel ``(x, y)`` in the render target and the target index ``t``. Every operation is on 32-bit unsigned integers and wraps. ``mix`` is:

.. code-block:: text

   mix(v): v ^= v >> 16; v *= 0x7FEB352D; v ^= v >> 15; v *= 0x846CA68B; v ^= v >> 16

and the outputs are:

==============  ==================================================================================
Value           Definition
==============  ==================================================================================
position        (s[5:0] << 22) | (y[10:0] << 11) | x[10:0]
pixel           mix(p ^ mix(position))
low             mix(pixel + 0x9E3779B9 * (2t + 1))
high            mix(low ^ 0x85EBCA6B)
ch(h)           {h[15] & h[14], 0, h[13:0]} of a 16-bit value h
colour          {ch(high[31:16]), ch(high[15:0]), ch(low[31:16]), ch(low[15:0])}, 64 bits, red in [15:0]
depth hash d    mix(pixel ^ 0x27D4EB2F)
depth           0x3F800000 + d[2:0] when d[31:28] = 15, 0x7FC00000 | d[7:0] when 14, 0xBF000000 | d[15:0] when 13, and 0x3E800000 + d[23:0] otherwise
discard         p[31] | (mix(pixel ^ 0x165667B1)[2:0] == 0)
==============  ==================================================================================

Each FP16 channel lies in (-2, 2) and is negative for one channel in four. The same 64 bits read as R32F give red and alpha in (-2, 2). Depth lies in [0.25, 1.0) for most pixels, and one pixel in sixteen each gets a depth at or just above 1.0, a NaN or a negative depth, so that the clamps are exercised. Depth and discard do not depend on the target, so the first beat of a quad carries them. Setting bit 31 of the primitive ID discards every pixel of the primitive under a state with ``may_discard``. ``tb_model_dpi.sv`` holds a SystemVerilog copy of the function, checked against the C one.

DPI-C entry points
------------------

``dv/model/bkn_model_dpi.svh`` declares the imports. There is one model instance. Addresses are byte addresses.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Function
     - Result
   * - ``void bkn_dpi_reset()``
     - Forgets every pass and both memory images
   * - ``void bkn_dpi_mem_write32(longint address, int unsigned data)``
     - Writes the model's memory image (descriptors, state tables, loaded targets)
   * - ``int unsigned bkn_dpi_mem_read32(longint address)``
     - Reads the model's memory image, which holds the expected stores once a pass is finished
   * - ``int bkn_dpi_begin_pass(longint descriptor_address)``
     - Starts a pass from a descriptor and state table in the memory image. Returns 0, or the OR of the refusal reasons below
   * - ``int bkn_dpi_begin_pass_words(bit [2047:0] desc, bit [32767:0] states)``
     - As above with the descriptor and 64 state records given directly
   * - ``int bkn_dpi_push_beat(bit [255:0] tdata, bit [39:0] tuser, int tlast)``
     - Bins and renders one beat. Returns the outcome below
   * - ``int bkn_dpi_finish_pass()``
     - Resolves and stores the pass into the memory image. Returns 0, or -1 with no pass open
   * - ``int unsigned bkn_dpi_counter(int counter)``
     - A counter of the current pass (below)
   * - ``int bkn_dpi_domains()``
     - Ordering domains of the pass (strips, or 1)
   * - ``int bkn_dpi_tile_count(int tile_x, int tile_y)``
     - Entries of the tile's list, or -1 for no such tile
   * - ``int unsigned bkn_dpi_tile_prim(int tile_x, int tile_y, int index)``
     - Primitive ID of an entry
   * - ``void bkn_dpi_tile_record(int tile_x, int tile_y, int index, output bit [255:0] record)``
     - The 32-byte record of an entry
   * - ``int bkn_dpi_large_count(int domain)``
     - Entries of the domain's large list
   * - ``int unsigned bkn_dpi_large_prim(int domain, int index)``
     - Primitive ID of a large-list entry
   * - ``void bkn_dpi_large_record(int domain, int index, output bit [255:0] record)``
     - Record of a large-list entry
   * - ``void bkn_dpi_design_write32(longint address, int unsigned data)``
     - Writes a second image that mirrors what the design wrote
   * - ``void bkn_dpi_design_clear()``
     - Empties the design image
   * - ``void bkn_dpi_collect_clear()``
     - Forgets the lists collected so far
   * - ``int bkn_dpi_collect_domain(int domain)``
     - Follows the domain's headers, chunks and records in the design image and appends each list to the collected lists. Returns the number of malformed lists
   * - ``int bkn_dpi_compare_lists()``
     - Compares the collected lists of every domain with the expected ones, record by record. Returns the number of mismatches and prints the first ten
   * - ``int bkn_dpi_write_list_image()``
     - Writes the expected lists into the design image in the specification's formats, for testing the reader
   * - ``void bkn_dpi_pixel(int target, int x, int y, output bit [63:0] value)``
     - Resolved pixel as stored in memory
   * - ``void bkn_dpi_sample_color(int target, int x, int y, int sample, output bit [63:0] value)``
     - One sample of a target in its stored format
   * - ``int unsigned bkn_dpi_depth(int x, int y, int sample)``
     - Depth of a sample: the D24 integer or the FP32 bits
   * - ``int bkn_dpi_stencil(int x, int y, int sample)``
     - Stencil of a sample
   * - ``void bkn_dpi_shader(int unsigned prim_id, int state_id, int x, int y, int target, output bit [127:0] result)``
     - Test shader: colour in [63:0], depth in [95:64], discard in bit 96
   * - ``void bkn_dpi_blend(int format, int unsigned blend_word, bit [127:0] constant, bit [63:0] source, bit [63:0] destination, output bit [63:0] result)``
     - Blend of one sample, with the blend word of a state record and the four FP32 constants
   * - ``void bkn_dpi_resolve(int format, int samples, bit [255:0] values, output bit [63:0] result)``
     - Resolve of up to four 64-bit samples
   * - ``int unsigned bkn_dpi_depth_sum(int unsigned c, int unsigned a, int unsigned b, int dx, int dy, int d24)``
     - One interpolated depth, clamped, D32F or D24

A refused descriptor returns the OR of these reasons, and the beats of its pass are dropped up to TLAST:

=====  ===============================================================
Bit    Reason
=====  ===============================================================
0      An encoding equal to 3
1      Strip binning with ``strip_rows`` 0
2      Scissor empty after clipping to the render area
3      A base address not aligned (only targets in use, and depth when present)
4      A pitch not a multiple of 256 or below width x bytes per pixel
5      ``pool_bytes`` not a multiple of 512 or below 8192
6      Colour footprint above 65,536 bytes
7      Depth-stencil footprint above 16,384 bytes
8      ``header_bytes`` below the end of the last header area
9      ``scratch_bytes`` below the scratch stride times the tile count
=====  ===============================================================

The outcome of a beat is 0 dropped (no pass, or a refused one), 1 marker, 2 culled, 3 listed in tile lists, 4 listed in the large list, and 5 not culled but with no tile hit. The counters are 0 beats (markers included), 1 triangle beats, 2 culled triangles, 3 tile hits, 4 large-list entries, 5 records, 6 covered samples and 7 samples that passed every test.

Checking a pass
---------------

You drive the model in stream order: begin the pass when its first beat is about to be sent, push every beat as the block accepts it, and finish the pass after its TLAST. Beginning a pass finishes an open one. For each domain that the design completes, copy the design's header area, chunks and record blocks into the design image and call ``bkn_dpi_collect_domain``. After an incremental-render segment, collect before the pool range is released, and the next segment's lists are appended to the same tiles. Then ``bkn_dpi_compare_lists`` must return 0. After the pass has completed in the design, compare every stored target and depth byte with ``bkn_dpi_mem_read32``.

Results
-------

These results are from the checks above as last run:

.. list-table::
   :header-rows: 1
   :widths: 20 65 15

   * - Check
     - Cases
     - Result
   * - ``model_softfloat``
     - 961,632 cases in 36 checks, 20,000 or more random cases each, plus directed and exhaustive ones (every UNORM value, every FP16 value to UNORM)
     - PASS
   * - ``model_selftest``
     - 5,572 checks in 12 directed cases
     - PASS
   * - ``model_dpi``
     - 40 checks on two passes, 2,000 shader evaluations
     - PASS

The fused sums were compared with softfloat's f128 in 13,241 FP32 and 15,325 integer cases whose f128 additions were exact, and with exact fractions in all 40,040. The checker and the self-test were run once with faults put into the model by hand (ties rounded up, no subnormal floor, a lost carry, a flipped fill rule, a strict tile test, a wrong pixel box, a lost facing flip, a lost stencil pass operation, a lost strip advance, a blocked surface addressed as linear), and each fault was reported. The blend and resolve checks use a second implementation of the Arithmetic section written in Python on softfloatpy operations, with random factors, equations (the undefined encodings included), write masks, constants and NaN, infinite and subnormal inputs. They were run once against a model with a wrong 4x FP16 resolve scale, a wrong R32F destination alpha, a lost SRC_ALPHA_SATURATE and a swapped minimum, and reported each. Ties in the UNORM and D24 conversions could not be told apart from rounding half up, because the only exact ties, 0.5 x (2^n - 1), round up either way.
