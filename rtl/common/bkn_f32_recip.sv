// FP32 reciprocal, eight stages

module bkn_f32_recip (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic [31:0] i_x,
    output logic        o_valid,
    output logic [31:0] o_result
);

  localparam int STAGES = 8;

  // Seed table: 1/M at the centre of each of 256 intervals of M, with 10 fraction bits
  function automatic logic [255:0][9:0] seed_table();
    logic [255:0][9:0] entries;
    for (int index = 0; index < 256; index++) begin
      entries[index] = 10'((2 ** 20 + 513 + 2 * index) / (2 * (513 + 2 * index)));
    end
    return entries;
  endfunction

  localparam logic [255:0][9:0] SEED = seed_table();

  logic        [STAGES-1:0] valid_r;

  // Divisor, sign, result exponent and power-of-two flag travel with every stage
  logic        [      23:0] divisor_r          [STAGES-1];
  logic                     sign_r             [STAGES-1];
  logic        [       7:0] exponent_r         [STAGES-1];
  logic                     power_r            [STAGES-1];

  logic        [      23:0] divisor;
  logic        [       9:0] seed;
  logic        [      33:0] first_product;
  logic signed [      15:0] first_error;
  logic        [       9:0] seed_r;
  logic signed [      15:0] first_error_r;
  logic signed [      26:0] first_step;
  logic        [      19:0] first_estimate;
  logic        [      19:0] first_estimate_r;
  logic        [      31:0] upper_product_r;
  logic        [      31:0] lower_product_r;
  logic        [      19:0] product_estimate_r;
  logic        [      43:0] second_product;
  logic signed [      15:0] second_error;
  logic signed [      15:0] second_error_r;
  logic        [      19:0] error_estimate_r;
  logic signed [      36:0] second_step;
  logic        [      24:0] quotient;
  logic        [      24:0] quotient_r;
  logic        [      36:0] upper_check_r;
  logic        [      36:0] lower_check_r;
  logic        [      23:0] check_quotient_r;
  logic        [      48:0] remainder;
  logic                     above_r;
  logic        [      23:0] final_quotient_r;
  logic        [      23:0] corrected;
  logic        [      30:0] magnitude;

  assign divisor = {1'b1, i_x[22:0]};
  assign seed    = SEED[i_x[22:15]];

  // Stage 1: look up the seed and form the first error term, 1 - M*seed, in units of 2^-23
  assign first_product = divisor * seed;
  assign first_error   = 16'((34'h2_0000_0000 - first_product) >> 10);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      divisor_r[0]  <= divisor;
      sign_r[0]     <= i_x[31];
      exponent_r[0] <= (i_x[22:0] == '0) ? 8'(8'd254 - i_x[30:23]) : 8'(8'd253 - i_x[30:23]);
      power_r[0]    <= i_x[22:0] == '0;
      seed_r        <= seed;
      first_error_r <= first_error;
    end
  end

  // Stage 2: first Newton-Raphson estimate, 20 fraction bits
  assign first_step     = $signed({1'b0, seed_r}) * first_error_r;
  assign first_estimate = 20'({seed_r, 10'b0} + 20'(first_step >>> 13));

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      first_estimate_r <= first_estimate;
    end
  end

  // Stage 3: divisor times the first estimate, as two partial products
  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      upper_product_r    <= divisor_r[1][23:12] * first_estimate_r;
      lower_product_r    <= divisor_r[1][11:0] * first_estimate_r;
      product_estimate_r <= first_estimate_r;
    end
  end

  // Stage 4: second error term, 1 - M*estimate, in units of 2^-32
  assign second_product = {upper_product_r, 12'b0} + 44'(lower_product_r);
  assign second_error   = 16'((44'h800_0000_0000 - second_product) >> 11);

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      second_error_r   <= second_error;
      error_estimate_r <= product_estimate_r;
    end
  end

  // Stage 5: second estimate, truncated to the candidate floor(2^48 / divisor)
  assign second_step = $signed({1'b0, error_estimate_r}) * second_error_r;
  assign quotient    = 25'(({error_estimate_r, 12'b0} + 32'(second_step >>> 20)) >> 7);

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      quotient_r <= quotient;
    end
  end

  // Stage 6: candidate times the divisor, as two partial products
  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      upper_check_r    <= quotient_r * divisor_r[4][23:12];
      lower_check_r    <= quotient_r * divisor_r[4][11:0];
      check_quotient_r <= quotient_r[23:0];
    end
  end

  // Stage 7: the candidate is never high and at most one low, so one compare corrects it
  assign remainder = 49'h1_0000_0000_0000 - ({upper_check_r, 12'b0} + 49'(lower_check_r));

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      above_r          <= remainder >= 49'(divisor_r[5]);
      final_quotient_r <= check_quotient_r;
    end
  end

  // Stage 8: correct and round, dropping the leading one, with no tie possible
  assign corrected = final_quotient_r + 24'(above_r);
  assign magnitude = power_r[6] ? {exponent_r[6], 23'b0}
                                : {exponent_r[6], corrected[23:1]} + 31'(corrected[0]);

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      o_result <= {sign_r[6], magnitude};
    end
  end

  // Pass the divisor and exponent down the pipe
  always_ff @(posedge i_clk) begin
    for (int stage = 1; stage < STAGES - 1; stage++) begin
      if (valid_r[stage-1]) begin
        divisor_r[stage]  <= divisor_r[stage-1];
        sign_r[stage]     <= sign_r[stage-1];
        exponent_r[stage] <= exponent_r[stage-1];
        power_r[stage]    <= power_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[STAGES-1];

`ifdef BKN_ASSERT
  a_input_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_x[30:23] >= 8'd127) && (i_x[30:23] <= 8'd178))
  else $error("bkn_f32_recip: input %h outside 1 to 2^52 in magnitude", i_x);

  // The error terms must fit the 16 bits kept of them
  a_first_error_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (first_product > 34'h1_fe00_0000) && (first_product <= 34'h2_0200_0000))
  else $error("bkn_f32_recip: first error term out of range");

  a_second_error_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[2] |-> (second_product > 44'h7ff_fc00_0000) && (second_product <= 44'h800_0000_0000))
  else $error("bkn_f32_recip: second error term out of range");

  a_remainder_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] && !power_r[5] |-> remainder < {24'b0, divisor_r[5], 1'b0})
  else $error("bkn_f32_recip: candidate quotient off by more than one");
`endif

endmodule
