// Fused depth plane sum, three stages

module bkn_depth_sum #(
    parameter int OFFSET_WIDTH = 15
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic [            31:0] i_c,
    input  logic [            31:0] i_a,
    input  logic [            31:0] i_b,
    input  logic [OFFSET_WIDTH-1:0] i_dx,
    input  logic [OFFSET_WIDTH-1:0] i_dy,
    input  logic                    i_int_mode,
    output logic                    o_valid,
    output logic [            31:0] o_result
);

  // Term, window and field sizes
  localparam int PROD_WIDTH = 24 + OFFSET_WIDTH;
  localparam int WINDOW = 2 * PROD_WIDTH + 3;
  localparam int FIELD_WIDTH = WINDOW + 4;
  localparam int HEADROOM = 26;
  localparam int NORM_WIDTH = FIELD_WIDTH + HEADROOM;
  localparam int ALIGN_WIDTH = PROD_WIDTH + WINDOW + 1;
  localparam int DIST_WIDTH = $clog2(ALIGN_WIDTH + 1);
  localparam int SINGLE_SHIFT_WIDTH = $clog2(PROD_WIDTH);
  localparam int NORM_SHIFT_WIDTH = $clog2(NORM_WIDTH + 1);
  localparam int FIELD_COUNT_WIDTH = $clog2(FIELD_WIDTH + 1);
  localparam int PROD_COUNT_WIDTH = $clog2(PROD_WIDTH + 1);
  localparam int SIG_COUNT_WIDTH = $clog2(25);
  localparam int OFFSET_COUNT_WIDTH = $clog2(OFFSET_WIDTH + 1);
  localparam int TRAIL_WIDTH = $clog2(PROD_WIDTH + 2);

  // Bit positions are signed powers of two
  localparam int POS_WIDTH = 12;
  typedef logic signed [POS_WIDTH-1:0] position_t;
  localparam position_t ZERO_KEY = -position_t'(512);
  localparam position_t SMALLEST_TOP = -position_t'(126);
  localparam position_t FAR_GAP = position_t'(PROD_WIDTH + 3);

  // The normalizer's top bit weighs 2^(frame + 28). These limits of its shift follow from the frame.
  typedef struct packed {
    logic [NORM_SHIFT_WIDTH-1:0] float_limit;
    logic [NORM_SHIFT_WIDTH-1:0] int_shift;
    logic                        int_small;
    position_t                   exp_base;
  } frame_limits_t;

  function automatic frame_limits_t limits_of(position_t frame);
    frame_limits_t limits;
    position_t     float_limit;
    position_t     int_shift;
    // Stop normalizing at the smallest normal exponent
    float_limit = frame + position_t'(154);
    limits.float_limit = (float_limit > position_t'(NORM_WIDTH)) ? NORM_SHIFT_WIDTH'(NORM_WIDTH)
                                                                 : NORM_SHIFT_WIDTH'(float_limit);
    // Put 2^26 at the top for the integer result. Below a frame of -2 the sum rounds to zero.
    int_shift = frame + position_t'(2);
    limits.int_small = int_shift < 0;
    limits.int_shift = limits.int_small ? '0
                     : (int_shift > position_t'(NORM_WIDTH)) ? NORM_SHIFT_WIDTH'(NORM_WIDTH)
                     : NORM_SHIFT_WIDTH'(int_shift);
    limits.exp_base = frame + position_t'(155);
    return limits;
  endfunction

  if (OFFSET_WIDTH < 8 || OFFSET_WIDTH > 40) begin : g_width_check
    $error("bkn_depth_sum: OFFSET_WIDTH must be 8 to 40");
  end

  logic [2:0] valid_r;

  // Stage 1: unpack, multiply, rank the terms and plan the alignment
  logic [31:0] operand[3];
  logic [23:0] significand[3];
  position_t lsb[3];
  logic [SIG_COUNT_WIDTH-1:0] sig_leading[3];
  logic [SIG_COUNT_WIDTH-1:0] sig_trailing[3];
  logic [OFFSET_WIDTH-1:0] offset[2];
  logic offset_sign[2];
  logic [OFFSET_WIDTH-1:0] offset_complement[2];
  logic [OFFSET_COUNT_WIDTH-1:0] complement_leading[2];
  logic [OFFSET_COUNT_WIDTH-1:0] offset_leading[2];
  logic [OFFSET_COUNT_WIDTH-1:0] offset_trailing[2];

  logic [PROD_WIDTH-1:0] term_magnitude[3];
  logic term_sign[3];
  logic term_nonzero[3];
  position_t term_top[3];
  logic [TRAIL_WIDTH-1:0] term_trailing[3];
  position_t key[3];

  assign operand[0] = i_c;
  assign operand[1] = i_a;
  assign operand[2] = i_b;
  assign offset[0]  = i_dx;
  assign offset[1]  = i_dy;

  // Unpack the three FP32 inputs, with the weight of each significand's lowest bit
  for (genvar index = 0; index < 3; index++) begin : g_unpack
    logic [7:0] field_exp;
    logic [7:0] scale_exp;
    assign field_exp = operand[index][30:23];
    assign scale_exp = (field_exp == '0) ? 8'd1 : field_exp;
    assign significand[index] = {field_exp != '0, operand[index][22:0]};
    assign lsb[index] = position_t'({4'b0000, scale_exp}) - position_t'(150);

    bkn_lzc #(
        .WIDTH(24)
    ) u_sig_leading (
        .i_value(significand[index]),
        .o_count(sig_leading[index])
    );

    bkn_lzc #(
        .WIDTH(24)
    ) u_sig_trailing (
        .i_value({<<{significand[index]}}),
        .o_count(sig_trailing[index])
    );
  end

  // Count the zeros of each offset magnitude without negating the offset. A negative offset
  // -2^m has one leading zero fewer than its ones' complement.
  for (genvar index = 0; index < 2; index++) begin : g_offset
    assign offset_sign[index] = offset[index][OFFSET_WIDTH-1];
    assign offset_complement[index] = offset[index] ^ {OFFSET_WIDTH{offset_sign[index]}};

    bkn_lzc #(
        .WIDTH(OFFSET_WIDTH)
    ) u_complement_leading (
        .i_value(offset_complement[index]),
        .o_count(complement_leading[index])
    );

    bkn_lzc #(
        .WIDTH(OFFSET_WIDTH)
    ) u_offset_trailing (
        .i_value({<<{offset[index]}}),
        .o_count(offset_trailing[index])
    );

    assign offset_leading[index] = complement_leading[index] - OFFSET_COUNT_WIDTH'(
        offset_sign[index] && (32'(complement_leading[index]) + 32'(offset_trailing[index]) == OFFSET_WIDTH));
  end

  // Form the terms c, a*dx and b*dy with a bound on each magnitude
  assign term_magnitude[0] = PROD_WIDTH'(significand[0]);
  assign term_sign[0] = i_c[31];
  assign term_nonzero[0] = significand[0] != '0;
  assign term_top[0] = lsb[0] + position_t'(24) - position_t'(sig_leading[0]);
  assign term_trailing[0] = TRAIL_WIDTH'(sig_trailing[0]);

  // Multiply by the ones' complement and add the significand once more for a negative offset,
  // so that no carry chain precedes the multiplier
  for (genvar index = 1; index < 3; index++) begin : g_product
    assign term_magnitude[index] = significand[index] * offset_complement[index-1]
        + (offset_sign[index-1] ? PROD_WIDTH'(significand[index]) : '0);
    assign term_sign[index] = operand[index][31] ^ offset_sign[index-1];
    assign term_nonzero[index] = (significand[index] != '0) && (offset[index-1] != '0);
    assign term_top[index] = lsb[index] + position_t'(24 + OFFSET_WIDTH)
                           - position_t'(sig_leading[index]) - position_t'(offset_leading[index-1]);
    assign term_trailing[index] = TRAIL_WIDTH'(sig_trailing[index])
                                + TRAIL_WIDTH'(offset_trailing[index-1]);
  end

  for (genvar index = 0; index < 3; index++) begin : g_key
    assign key[index] = term_nonzero[index] ? term_top[index] : ZERO_KEY;
  end

  // Rank the terms by their bounds, lower index first on a tie
  logic first_over_second;
  logic first_over_third;
  logic second_over_third;
  logic [1:0] first_term;
  logic [1:0] second_term;
  logic [1:0] last_term;

  assign first_over_second = key[0] >= key[1];
  assign first_over_third  = key[0] >= key[2];
  assign second_over_third = key[1] >= key[2];

  always_comb begin
    if (first_over_second && first_over_third) begin
      first_term  = 2'd0;
      second_term = second_over_third ? 2'd1 : 2'd2;
      last_term   = second_over_third ? 2'd2 : 2'd1;
    end else if (!first_over_second && second_over_third) begin
      first_term  = 2'd1;
      second_term = first_over_third ? 2'd0 : 2'd2;
      last_term   = first_over_third ? 2'd2 : 2'd0;
    end else begin
      first_term  = 2'd2;
      second_term = first_over_second ? 2'd0 : 2'd1;
      last_term   = first_over_second ? 2'd1 : 2'd0;
    end
  end

  // Anchor the window at the top term, or at the second when the top one is far above
  position_t first_top;
  position_t second_top;
  logic      far;
  position_t anchor;

  assign first_top  = key[first_term];
  assign second_top = key[second_term];
  assign far        = (first_top - second_top) > FAR_GAP;

  always_comb begin
    anchor = far ? second_top : first_top;
    if (anchor < SMALLEST_TOP) begin
      anchor = SMALLEST_TOP;
    end
  end

  // Plan each term's shift into the window and its sticky bit below it
  logic in_window[3];
  logic [DIST_WIDTH-1:0] distance[3];
  logic sticky[3];

  for (genvar index = 0; index < 3; index++) begin : g_plan
    position_t raw_distance;
    assign in_window[index] = term_nonzero[index] && !(far && (first_term == 2'(index)));
    assign raw_distance = anchor - lsb[index];
    assign distance[index] = (raw_distance < 0) ? '0
                           : (raw_distance > position_t'(ALIGN_WIDTH)) ? DIST_WIDTH'(ALIGN_WIDTH)
                           : DIST_WIDTH'(raw_distance);
    assign sticky[index] = in_window[index]
        && (position_t'(term_trailing[index]) < position_t'(distance[index]) - position_t'(WINDOW));
  end

  // Plan the single-term result: the top term when far, else the last term
  logic [1:0] single_term;
  position_t single_top;
  position_t single_distance;
  logic [SINGLE_SHIFT_WIDTH-1:0] single_shift;

  assign single_term = far ? first_term : last_term;

  always_comb begin
    single_top = key[single_term];
    if (single_top < SMALLEST_TOP) begin
      single_top = SMALLEST_TOP;
    end
  end

  assign single_distance = lsb[single_term] - single_top + position_t'(PROD_WIDTH);

  always_comb begin
    if (single_distance < 0) begin
      single_shift = '0;
    end else if (single_distance > position_t'(PROD_WIDTH - 1)) begin
      single_shift = SINGLE_SHIFT_WIDTH'(PROD_WIDTH - 1);
    end else begin
      single_shift = SINGLE_SHIFT_WIDTH'(single_distance);
    end
  end

  logic [PROD_WIDTH-1:0] magnitude_r[3];
  logic sign_r[3];
  logic in_window_r[3];
  logic [DIST_WIDTH-1:0] distance_r[3];
  logic sticky_r[3];
  logic far_r;
  logic sticky_any_r;
  position_t anchor_r;
  logic [1:0] single_term_r;
  position_t single_top_r;
  logic [SINGLE_SHIFT_WIDTH-1:0] single_shift_r;
  logic int_mode_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int index = 0; index < 3; index++) begin
        magnitude_r[index] <= term_magnitude[index];
        sign_r[index]      <= term_sign[index];
        in_window_r[index] <= in_window[index];
        distance_r[index]  <= distance[index];
        sticky_r[index]    <= sticky[index];
      end
      far_r <= far;
      sticky_any_r <= sticky[0] | sticky[1] | sticky[2];
      anchor_r <= anchor;
      single_term_r <= single_term;
      single_top_r <= single_top;
      single_shift_r <= single_shift;
      int_mode_r <= i_int_mode;
    end
  end

  // Stage 2: align, add exactly and prepare the single-term path
  logic [FIELD_WIDTH-1:0] aligned[3];
  logic negate[3];
  logic [FIELD_WIDTH-1:0] addend[3];
  logic [1:0] negatives;
  logic [FIELD_WIDTH-1:0] negative_count;
  logic [FIELD_WIDTH-1:0] count_less_one;

  // Shift each term into the window above its sticky bit
  for (genvar index = 0; index < 3; index++) begin : g_align
    logic [FIELD_WIDTH-2:0] shifted;
    assign shifted = (FIELD_WIDTH - 1)'({magnitude_r[index], WINDOW'(0)} >> distance_r[index]);
    assign aligned[index] = in_window_r[index] ? {shifted, sticky_r[index]} : '0;
    assign negate[index] = in_window_r[index] & sign_r[index];
    assign addend[index] = negate[index] ? ~aligned[index] : aligned[index];
  end

  assign negatives = 2'(negate[0]) + 2'(negate[1]) + 2'(negate[2]);
  assign negative_count = FIELD_WIDTH'(negatives);
  assign count_less_one = FIELD_WIDTH'(negatives) - FIELD_WIDTH'(1);

  // Compress to two rows, once for the sum and once for the sum less one
  logic [FIELD_WIDTH-1:0] partial_sum;
  logic [FIELD_WIDTH-1:0] partial_carry;
  logic [FIELD_WIDTH-1:0] row_sum;
  logic [FIELD_WIDTH-1:0] row_carry;
  logic [FIELD_WIDTH-1:0] less_sum;
  logic [FIELD_WIDTH-1:0] less_carry;

  assign partial_sum = addend[0] ^ addend[1] ^ addend[2];
  assign partial_carry = ((addend[0] & addend[1]) | (addend[0] & addend[2])
                        | (addend[1] & addend[2])) << 1;
  assign row_sum = partial_sum ^ partial_carry ^ negative_count;
  assign row_carry = ((partial_sum & partial_carry) | (partial_sum & negative_count)
                    | (partial_carry & negative_count)) << 1;
  assign less_sum = partial_sum ^ partial_carry ^ count_less_one;
  assign less_carry = ((partial_sum & partial_carry) | (partial_sum & count_less_one)
                     | (partial_carry & count_less_one)) << 1;

  // Add both pairs, the second giving the negated sum as the complement of the sum less one
  logic [FIELD_WIDTH-1:0] total;
  logic [FIELD_WIDTH-1:0] negated;
  logic                   negative;
  logic [FIELD_WIDTH-1:0] sum_magnitude;
  logic                   upper_zero;

  assign total = row_sum + row_carry;
  assign negated = ~(less_sum + less_carry);
  assign negative = total[FIELD_WIDTH-1];
  assign sum_magnitude = negative ? negated : total;
  assign upper_zero = negative ? (negated[FIELD_WIDTH-1:PROD_WIDTH+1] == '0)
                               : (total[FIELD_WIDTH-1:PROD_WIDTH+1] == '0);

  // Fall back to the last term alone when the two above it cancel exactly
  logic tail;
  logic use_single;
  assign tail = !far_r && sticky_any_r && upper_zero;
  assign use_single = far_r | tail;

  // Normalize the single term, and when far, take the side of the two below it
  logic [PROD_WIDTH-1:0] single_magnitude;
  logic                  single_sign;
  logic                  below_nonzero;

  assign single_magnitude = PROD_WIDTH'(magnitude_r[single_term_r] << single_shift_r);
  assign single_sign = sign_r[single_term_r];
  assign below_nonzero = far_r && (total != '0);

  // Derive the normalizer limits from each candidate frame ahead of the choice
  frame_limits_t anchor_limits;
  frame_limits_t single_limits;
  assign anchor_limits = limits_of(anchor_r);
  assign single_limits = limits_of(single_top_r);

  logic          [FIELD_WIDTH-1:0] sum_magnitude_r;
  logic          [ PROD_WIDTH-1:0] single_magnitude_r;
  logic                            use_single_r;
  frame_limits_t                   anchor_limits_r;
  frame_limits_t                   single_limits_r;
  logic                            negative_r;
  logic                            single_sign_r;
  logic                            epsilon_up_r;
  logic                            epsilon_down_r;
  logic                            int_mode_late_r;

  // Keep both frames, so that the late choice lands beside the leading zero count
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      sum_magnitude_r    <= sum_magnitude;
      single_magnitude_r <= single_magnitude;
      use_single_r       <= use_single;
      anchor_limits_r    <= anchor_limits;
      single_limits_r    <= single_limits;
      negative_r         <= negative;
      single_sign_r      <= single_sign;
      epsilon_up_r       <= below_nonzero && (negative == single_sign);
      epsilon_down_r     <= below_nonzero && (negative != single_sign);
      int_mode_late_r    <= int_mode_r;
    end
  end

  // Stage 3: normalize and round to FP32 or to a saturated integer
  logic          [      FIELD_WIDTH-1:0] field;
  logic                                  field_zero;
  frame_limits_t                         limits;
  logic                                  result_sign;
  logic          [FIELD_COUNT_WIDTH-1:0] field_leading;
  logic          [FIELD_COUNT_WIDTH-1:0] field_trailing;
  logic          [ NORM_SHIFT_WIDTH-1:0] leading;
  logic          [ NORM_SHIFT_WIDTH-1:0] float_shift;
  logic          [ NORM_SHIFT_WIDTH-1:0] shift;
  logic          [       NORM_WIDTH-1:0] normal;
  logic          [   NORM_SHIFT_WIDTH:0] low_end;

  assign field = use_single_r ? {3'b000, single_magnitude_r, (FIELD_WIDTH - 3 - PROD_WIDTH)'(0)}
                              : sum_magnitude_r;
  assign limits = use_single_r ? single_limits_r : anchor_limits_r;
  assign result_sign = use_single_r ? single_sign_r : negative_r;

  // Count the zeros of both candidates and choose the counts, beside the choice of the field
  logic [FIELD_COUNT_WIDTH-1:0] sum_leading;
  logic [FIELD_COUNT_WIDTH-1:0] sum_trailing;
  logic [ PROD_COUNT_WIDTH-1:0] single_leading;
  logic [ PROD_COUNT_WIDTH-1:0] single_trailing;

  bkn_lzc #(
      .WIDTH(FIELD_WIDTH)
  ) u_sum_leading (
      .i_value(sum_magnitude_r),
      .o_count(sum_leading)
  );

  bkn_lzc #(
      .WIDTH(FIELD_WIDTH)
  ) u_sum_trailing (
      .i_value({<<{sum_magnitude_r}}),
      .o_count(sum_trailing)
  );

  bkn_lzc #(
      .WIDTH(PROD_WIDTH)
  ) u_single_leading (
      .i_value(single_magnitude_r),
      .o_count(single_leading)
  );

  bkn_lzc #(
      .WIDTH(PROD_WIDTH)
  ) u_single_trailing (
      .i_value({<<{single_magnitude_r}}),
      .o_count(single_trailing)
  );

  always_comb begin
    if (use_single_r) begin
      field_leading = FIELD_COUNT_WIDTH'(single_leading) + FIELD_COUNT_WIDTH'(3);
      field_trailing = FIELD_COUNT_WIDTH'(single_trailing)
                     + FIELD_COUNT_WIDTH'(FIELD_WIDTH - 3 - PROD_WIDTH);
      field_zero = single_magnitude_r == '0;
    end else begin
      field_leading  = sum_leading;
      field_trailing = sum_trailing;
      field_zero     = sum_magnitude_r == '0;
    end
  end

  assign leading = NORM_SHIFT_WIDTH'(field_leading) + NORM_SHIFT_WIDTH'(HEADROOM);
  assign float_shift = (leading < limits.float_limit) ? leading : limits.float_limit;
  assign shift = int_mode_late_r ? limits.int_shift : float_shift;
  assign normal = {HEADROOM'(0), field} << shift;

  // Find bits below a result position from the trailing zeros, beside the shifter
  assign low_end = (NORM_SHIFT_WIDTH + 1)'(field_trailing) + (NORM_SHIFT_WIDTH + 1)'(shift);

  // Round the FP32 significand, with the far neighbours deciding ties
  logic      [22:0] float_fraction;
  logic             float_round;
  logic             float_rest;
  logic             float_up;
  position_t        float_exp;
  logic      [31:0] float_result;

  assign float_fraction = normal[NORM_WIDTH-2-:23];
  assign float_round = normal[NORM_WIDTH-25];
  assign float_rest = !field_zero && (low_end <= (NORM_SHIFT_WIDTH + 1)'(NORM_WIDTH - 26));
  assign float_up = float_round
                  & (float_rest | epsilon_up_r | (!epsilon_down_r & float_fraction[0]));
  assign float_exp = limits.exp_base - position_t'(shift);

  always_comb begin
    if (field_zero) begin
      float_result = 32'h0000_0000;
    end else if (!normal[NORM_WIDTH-1]) begin
      float_result = {result_sign, 8'h00, float_fraction} + 32'(float_up);
    end else if (float_exp >= position_t'(255)) begin
      float_result = {result_sign, 31'h7f80_0000};
    end else begin
      float_result = {result_sign, float_exp[7:0], float_fraction} + 32'(float_up);
    end
  end

  // Round to an integer, ties to even, and saturate to 26 bits signed
  logic [26:0] int_magnitude;
  logic        int_round;
  logic        int_rest;
  logic        int_up;
  logic        int_overflow;
  logic        int_saturate;
  logic [25:0] int_value;
  logic [25:0] int_result;

  assign int_magnitude = normal[NORM_WIDTH-1-:27];
  assign int_round = normal[NORM_WIDTH-28];
  assign int_rest = !field_zero && (low_end <= (NORM_SHIFT_WIDTH + 1)'(NORM_WIDTH - 29));
  assign int_up = int_round & (int_rest | epsilon_up_r | (!epsilon_down_r & int_magnitude[0]));
  assign int_overflow = leading < limits.int_shift;

  // Saturate beyond 2^25 - 1, or below -2^25 for a negative result
  always_comb begin
    if (result_sign) begin
      int_saturate = int_overflow | int_magnitude[26]
                   | (int_magnitude[25] & ((int_magnitude[24:0] != '0) | int_up));
    end else begin
      int_saturate = int_overflow | (int_magnitude[26:25] != 2'b00)
                   | ((int_magnitude[24:0] == '1) & int_up);
    end
  end

  // Negate as the complement plus one, less the rounding increment
  assign int_value = result_sign ? ~int_magnitude[25:0] + 26'(!int_up)
                                   : int_magnitude[25:0] + 26'(int_up);

  always_comb begin
    if (limits.int_small || field_zero) begin
      int_result = '0;
    end else if (int_saturate) begin
      int_result = result_sign ? 26'h200_0000 : 26'h1ff_ffff;
    end else begin
      int_result = int_value;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      o_result <= int_mode_late_r ? {{6{int_result[25]}}, int_result} : float_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  assign o_valid = valid_r[2];

`ifdef BKN_ASSERT
  a_finite_inputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_c[30:23] != 8'hff) && (i_a[30:23] != 8'hff) && (i_b[30:23] != 8'hff))
  else $error("bkn_depth_sum: non-finite input c=%h a=%h b=%h", i_c, i_a, i_b);

  a_only_last_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> !sticky[first_term] && !sticky[second_term])
  else $error("bkn_depth_sum: a term other than the last fell below the window");

  for (genvar index = 0; index < 3; index++) begin : g_window_assert
    a_window_top :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && in_window[index] |-> (term_top[index] <= anchor) && (lsb[index] < anchor))
    else $error("bkn_depth_sum: term %0d above the window", index);
  end

  a_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[0] |-> !sum_magnitude[FIELD_WIDTH-1])
  else $error("bkn_depth_sum: window sum out of range");
`endif

endmodule
