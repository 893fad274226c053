Common blocks
=============

The blocks in ``rtl/common`` hold the storage, flow control and arithmetic that
every unit shares. They take parameters instead of package types, so you can
instantiate them anywhere. ``rtl/common.f`` lists the files in dependency order.
Blocks with control state take the synchronous active-low reset ``i_rst_n``,
and every handshake output is low while it is asserted. The RAMs have no reset.

Storage
-------

The RAMs keep no reset and start from unknown contents. Read data has one
clock of latency and holds until the next read, so a write never changes
``o_rdata`` or ``o_rd_data``. Each RAM takes a parameter ``MACROS``. In the
layout flow it is set, and arrays over 4,096 bits are built from the platform's
register file macros by ``bkn_ram_regfile``. Everywhere else they are flop
arrays. The ports behave the same in both forms (see the implementation
document, RAM macros).

``bkn_ram_1rw #(WIDTH, DEPTH)`` is a single-port RAM.

============  =========  ==========================================
Port          Direction  Meaning
============  =========  ==========================================
``i_clk``     in         clock
``i_en``      in         access this clock
``i_we``      in         write when set, read when clear
``i_addr``    in         word address, below ``DEPTH``
``i_wdata``   in         write data
``o_rdata``   out        data of the last read
============  =========  ==========================================

``bkn_ram_1r1w #(WIDTH, DEPTH)`` has one read port and one write port.

=============  =========  ==========================================
Port           Direction  Meaning
=============  =========  ==========================================
``i_clk``      in         clock
``i_rd_en``    in         read this clock
``i_rd_addr``  in         read address
``o_rd_data``  out        data of the last read
``i_wr_en``    in         write this clock
``i_wr_addr``  in         write address
``i_wr_data``  in         write data
=============  =========  ==========================================

A read of the address written in the same clock returns the old word. If you
need the new word, bypass it around the RAM.

``bkn_ram_1r1w_mask #(WIDTH, DEPTH, GROUPS)`` has the ports of ``bkn_ram_1r1w``
and ``i_wr_groups``, one write enable for each group of ``WIDTH / GROUPS`` bits.
Groups whose enable is clear keep their bits.

Flow control
------------

``bkn_fifo #(WIDTH, DEPTH)`` is a first-word fall-through FIFO for any
``DEPTH`` of at least 2. Its indices wrap by compare, so the depth need not be a
power of two.

==================  =========  =============================================
Port                Direction  Meaning
==================  =========  =============================================
``i_push_valid``    in         a word is offered
``o_push_ready``    out        the FIFO has room
``i_push_data``     in         offered word
``o_pop_valid``     out        the oldest word is presented
``i_pop_ready``     in         the presented word is taken
``o_pop_data``      out        oldest word
``o_count``         out        words held, including words in flight inside
==================  =========  =============================================

``o_push_ready`` depends only on the count, so no path runs from ``i_pop_ready``
to the push side. A full FIFO therefore takes no push in the clock in which it
is popped. Below full, it takes a push and gives a pop in every clock. A pushed
word is presented in the next clock.

The FIFO keeps its words in registers unless it holds more than 4096 bits and
is at least 8 deep. Then it uses ``bkn_ram_1r1w`` with a two-word output queue
and reads ahead into that queue. A word that passes through the RAM needs three
clocks, which is why shallower FIFOs keep registers. While the RAM form refills
its queue, ``o_pop_valid`` can stay low for one clock while the count is nonzero.

``bkn_skid #(WIDTH)`` is a two-entry register slice with ports ``i_valid``,
``o_ready``, ``i_data`` on the input side and ``o_valid``, ``i_ready``, ``o_data``
on the output side. Its output is registered with one clock of latency, and
``o_ready`` is the emptiness of the skid register, gated only by reset. It passes
one word per clock.

``bkn_arb_rr #(N)`` grants one of the requesters in ``i_req`` in round-robin
order.

===================  =========  ==============================================
Port                 Direction  Meaning
===================  =========  ==============================================
``i_req``            in         one bit per requester
``i_accept``         in         the current grant is taken this clock
``o_grant``          out        one-hot grant, zero without requests
``o_grant_index``    out        index of the granted requester
===================  =========  ==============================================

The grant is combinational from the requests. When ``i_accept`` is set the
priority moves to the requester after the granted one. A requester that holds
its request waits for at most N - 1 accepted grants to others.

``bkn_arb_age #(N, PRIO_WIDTH, AGE_WIDTH, AGE_LIMIT)`` adds ``i_prio``, one
priority of ``PRIO_WIDTH`` bits per requester, with higher values winning, and
keeps the ports of ``bkn_arb_rr``. Each requester counts the accepted grants to
others while it requests. Its count clears when it is granted or drops its
request. Once the count reaches ``AGE_LIMIT`` the requester is promoted above
every priority. All promoted requesters share one level, and requesters on the
same level are served round-robin. A requester that holds its request waits for
at most AGE_LIMIT + N - 1 accepted grants to others, because after
``AGE_LIMIT`` of them it stays on the top level and each further grant moves the
round-robin pointer strictly closer to it. With ``AGE_LIMIT`` of 0 the arbiter
is plain round-robin.

Arithmetic
----------

FP32 and FP16 are IEEE 754 binary32 and binary16 with subnormals, and every
result is rounded to nearest, ties to even, as in the Arithmetic section of the
specification. A NaN result is always the canonical NaN (``16'h7E00`` or
``32'h7FC0_0000``), as Berkeley SoftFloat produces it.

======================  =====================================  ====================  =======
Block                   Inputs                                 Result                Latency
======================  =====================================  ====================  =======
``bkn_f16_add``         ``i_a``, ``i_b``, ``i_sub``            ``o_result``          0
``bkn_f16_mul``         ``i_a``, ``i_b``                       ``o_result``          0
``bkn_f16_lt``          ``i_a``, ``i_b``                       ``o_less``            0
``bkn_f16_minmax``      ``i_a``, ``i_b``                       ``o_min``, ``o_max``  0
``bkn_f32_to_f16``      ``i_value``                            ``o_result``          0
``bkn_unorm_to_f16``    ``i_value`` (``BITS``)                 ``o_result``          0
``bkn_f16_to_unorm``    ``i_value``                            ``o_result``          0
``bkn_i64_to_f32``      ``i_value`` (51 bits, unsigned)        ``o_result``          0
``bkn_f32_add``         ``i_a``, ``i_b``, ``i_sub``            ``o_result``          2
``bkn_f32_mul``         ``i_a``, ``i_b``                       ``o_result``          2
``bkn_f32_recip``       ``i_x``                                ``o_result``          8
``bkn_depth_sum``       see below                              ``o_result``          3
======================  =====================================  ====================  =======

``i_sub`` subtracts ``i_b``. ``o_less`` is ``i_a < i_b`` and is false when
either input is NaN. ``o_min`` and ``o_max`` follow the specification's min and
max, so each returns ``i_a`` unless ``i_b`` compares strictly beyond it. A
pipelined block also has ``i_clk``, ``i_rst_n`` and ``i_valid``. It raises
``o_valid`` with its result exactly its latency in clocks after ``i_valid``,
takes a new operation in every clock and never stalls.

If you pipeline around a combinational block, you need its depth. The figures
below come from the synthesis step of the OpenROAD flow for ASAP7 (Yosys with
its speed script for ABC), timed by OpenSTA at the slow corner before placement,
so wires are not included.

=============================  ==========
Block                          Delay (ns)
=============================  ==========
``bkn_f16_add``                1.64
``bkn_f16_mul``                1.85
``bkn_f16_lt``                 0.26
``bkn_f16_minmax``             0.44
``bkn_f32_to_f16``             0.52
``bkn_unorm_to_f16`` (8, 10)   0.32, 0.44
``bkn_f16_to_unorm`` (8, 10)   0.82, 0.71
``bkn_i64_to_f32``             0.93
=============================  ==========

Every block fits a 3.125 ns stage on its own. An FP16 multiply followed by an
FP16 add does not, so a blend equation takes at least two stages, and a
ONE_MINUS factor (a subtract) feeding the multiply takes one more. Give the FP16
add and multiply a stage each, because placement adds wire delay to these
figures. In the same flow the longest stage takes 1.45 ns in ``bkn_f32_add``,
1.73 ns in ``bkn_f32_mul`` and 1.59 ns in ``bkn_f32_recip``.

UNORM conversions follow the specification's colour conversion rules for
``BITS`` of 2 to 14 (to FP16) and 2 to 13 (to UNORM). To FP16, u/(2^n - 1)
written in binary repeats the n-bit pattern of u. The block normalizes that
pattern and rounds on the first dropped bit alone, because the quotient is never
a tie and its tail is never zero. To UNORM, it multiplies exactly by 2^n - 1 in
fixed point and rounds to the nearest integer, ties to even. It maps NaN and
negative values to 0 and values of one or more to 2^n - 1.

``bkn_f32_recip`` returns the correctly rounded reciprocal for inputs whose
magnitude lies in [1, 2^52), the range that triangle setup needs, and keeps the
input's sign. It looks up a 10-bit seed of 1/M for the significand M in a
256-entry constant table, refines it with two Newton-Raphson steps, and
truncates the result to a candidate Q for floor(2^48 / M). The candidate is
never high and at most one low, so one remainder 2^48 - Q * M against M
corrects it. The quotient is never a tie unless M is a power of two, which the
block handles apart. The wide products are split into two partial products of
at most 25 by 12 bits that run side by side, and no multiply in the pipeline is
wider than that or than 21 by 16 bits.

Fused depth sum
~~~~~~~~~~~~~~~

``bkn_depth_sum #(OFFSET_WIDTH)`` computes the depth plane sum of the
specification exactly, with a single rounding.

================  =====================  ===============================================
Port              Width                  Meaning
================  =====================  ===============================================
``i_valid``       1                      operation this clock
``i_c``           32                     plane value at the origin, FP32
``i_a``           32                     x gradient, FP32
``i_b``           32                     y gradient, FP32
``i_dx``          ``OFFSET_WIDTH``       signed x offset from the origin
``i_dy``          ``OFFSET_WIDTH``       signed y offset from the origin
``i_int_mode``    1                      round to an integer instead of FP32
``o_valid``       1                      result three clocks after ``i_valid``
``o_result``      32                     FP32 result, or the integer sign-extended
================  =====================  ===============================================

In FP32 mode the result is ``RNE32(c + a*dx + b*dy)``. In integer mode it is
the same exact sum rounded to the nearest integer, ties to even, and saturated
to the range -2^25 to 2^25 - 1. The caller clamps it to the depth range. An
exact zero sum gives +0 whatever the signs of the terms, and no result is -0,
because every nonzero sum is at least 2^-149 in magnitude. The inputs must be
finite, which an assertion checks. The rasterizer uses ``OFFSET_WIDTH`` 15 and
triangle setup uses 26. The block accepts 8 to 40.

Each term is an integer magnitude M times 2^E, where E is the weight of its
lowest bit, and is at most P = 24 + ``OFFSET_WIDTH`` bits wide. The three stages
do the following work:

1. Multiply the significands of ``i_a`` and ``i_b`` by the offset magnitudes.
   From the leading zero counts, give each nonzero term a bound t with
   2^(t-2) <= \|T\| < 2^t, rank the terms by t as A, B and C, and plan the
   alignment.
2. Shift the terms into a window W = 2P + 3 bits wide below an anchor, with a
   sticky bit below it and three bits above it for the sign and carries, and add
   them exactly. Both the sum and its negation are formed, so that the magnitude
   needs no extra carry chain.
3. Normalize, round to FP32 or to an integer, and saturate.

The anchor is the bound of A. When A lies far above B (tA - tB > P + 3), the
anchor is the bound of B instead and A stays out of the window. The anchor is
never below -126.

The window is exact for the following reasons. In the near case A and B always
fit in the window, so only C can reach below it, and its bits there are replaced
by a sticky bit of C's sign (rounding to odd). If C is cut, then
\|C\| < 2^(tA-P-4). If A + B is not zero, then \|A + B\| >= 2^(tA-P-2): it is a
multiple of its lowest bit, or A dominates when tB <= tA - 3. The exact sum is
then at least 2^(tA-P-3) in magnitude. Its rounding position lies at or above
the lowest bit of the window (24 bits below its leading one for FP32, 2^-1 for
an integer that does not saturate). The sticky bit therefore cannot move the sum
across a rounding boundary. If A + B is exactly zero and C is cut, the window
holds less than 2^(L+P), where 2^L is the weight of its lowest bit. That never
happens otherwise, so the block detects it and rounds C alone from its own
significand.

In the far case \|B + C\| < 2^(tA-P-3), while A is a multiple of 2^(tA-P). The
window adds B and C exactly apart from C's own sticky bit, so the sign of B + C
is exact, zero included. The block rounds A alone, and that sign decides only
the cases where A sits exactly on a tie or on a representable value. A result
below 2^-126 is always exact, because every term is a multiple of 2^-149, and
the anchor floor keeps all those bits inside the window.

In the flow synthesis described above, the longest stage of the block takes
2.04 ns at the slow corner for ``OFFSET_WIDTH`` 15, before placement.

Internal blocks
~~~~~~~~~~~~~~~

``bkn_lzc #(WIDTH)`` counts leading zeros with a tree of depth log2(WIDTH),
giving ``WIDTH`` for a zero input. Trailing zeros are counted by reversing the
input. ``bkn_fp_add_align`` and ``bkn_fp_add_round``, and
``bkn_fp_mul_product`` and ``bkn_fp_mul_round``, are the two halves of the FP
adder and multiplier, parameterized by ``EXP_WIDTH`` and ``FRAC_WIDTH``. The
FP16 blocks join the halves directly. ``bkn_fp_add_split`` and
``bkn_fp_mul_split`` place a register between them, enabled by ``i_enable``,
so a result appears combinationally in the clock after its operands. The FP32
blocks add an output register to these, and R32F blend uses them bare to fit
its five clocks. ``bkn_fp_lt`` is the compare of any width, and ``bkn_f16_lt``
is its FP16 instance.

Verification
------------

The testbenches are in ``dv/unit/common`` and run with ``make test-<name>``.
``dv/unit/common/gen_vectors.py`` writes the arithmetic vectors into
``build/vectors/common``. It takes expected values from Berkeley SoftFloat
(``softfloatpy``) for the IEEE operations. For the UNORM conversions and the
depth sum it uses exact rational arithmetic, whose rounding it first checks
against SoftFloat on 20,000 doubles. Each random stream has a fixed named seed.

==================  =======================================================================
Test                Content
==================  =======================================================================
``common_fp``       FP16 add and subtract (60,648 vectors), multiply, compare and
                    min/max (30,324 each), FP32 to FP16 (30,046), integer to FP32
                    (30,014), UNORM to FP16 for 2, 8 and 10 bits (exhaustive), FP16 to
                    UNORM for 2, 8 and 10 bits (65,536 each, exhaustive), FP32 add and
                    subtract (60,648), multiply (30,324) and reciprocal (32,462), with
                    random gaps and the latency checked
``common_depth``    fused depth sum, 120,092 vectors for each offset width, half in
                    integer mode, with exact cancellation, far terms, ties, subnormal
                    results, overflow and saturation
``common_fifo``     six FIFO configurations (registers and RAM, depths 2 to 100) against
                    a queue model, with backpressure, resets in mid-traffic, a push in the
                    first clock after reset, and a full-rate throughput check
``common_skid``     skid buffer against a model, with the same traffic and reset checks
``common_arb``      both arbiters against a reference model, with the wait bound checked
                    on every accepted grant
``common_ram``      both RAMs against a memory model, with reads during writes
==================  =======================================================================

Known issues
------------

- The stage timing of ``bkn_depth_sum`` with ``OFFSET_WIDTH`` 26 is not known
  yet, because ABC did not finish mapping it within an hour in the flow
  synthesis.
