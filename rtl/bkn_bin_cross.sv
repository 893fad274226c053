// Exact difference of two products

module bkn_bin_cross #(
    parameter int unsigned IN_WIDTH  = 25,
    parameter int unsigned OUT_WIDTH = 52
) (
    input  logic                        i_clk,
    input  logic signed [ IN_WIDTH-1:0] i_a,
    input  logic signed [ IN_WIDTH-1:0] i_b,
    input  logic signed [ IN_WIDTH-1:0] i_c,
    input  logic signed [ IN_WIDTH-1:0] i_d,
    output logic signed [OUT_WIDTH-1:0] o_result
);

  // Split each operand into a signed high and an unsigned low half
  localparam int unsigned LOW_WIDTH = IN_WIDTH / 2;
  localparam int unsigned HIGH_WIDTH = IN_WIDTH - LOW_WIDTH;
  localparam int unsigned HIGH_PRODUCT_WIDTH = 2 * HIGH_WIDTH;
  localparam int unsigned CROSS_WIDTH = HIGH_WIDTH + LOW_WIDTH + 1;
  localparam int unsigned LOW_PRODUCT_WIDTH = 2 * LOW_WIDTH;
  localparam int unsigned UPPER_WIDTH = HIGH_PRODUCT_WIDTH + LOW_PRODUCT_WIDTH;
  localparam int unsigned MID_WIDTH = CROSS_WIDTH + 2;

  logic signed [HIGH_WIDTH-1:0] a_high, b_high, c_high, d_high;
  logic signed [LOW_WIDTH:0] a_low, b_low, c_low, d_low;

  assign a_high = i_a[IN_WIDTH-1:LOW_WIDTH];
  assign b_high = i_b[IN_WIDTH-1:LOW_WIDTH];
  assign c_high = i_c[IN_WIDTH-1:LOW_WIDTH];
  assign d_high = i_d[IN_WIDTH-1:LOW_WIDTH];
  assign a_low  = {1'b0, i_a[LOW_WIDTH-1:0]};
  assign b_low  = {1'b0, i_b[LOW_WIDTH-1:0]};
  assign c_low  = {1'b0, i_c[LOW_WIDTH-1:0]};
  assign d_low  = {1'b0, i_d[LOW_WIDTH-1:0]};

  // Stage 1: form the partial products
  logic signed [HIGH_PRODUCT_WIDTH-1:0] ab_high_r, cd_high_r;
  logic signed [CROSS_WIDTH-1:0] ab_cross_r, ba_cross_r, cd_cross_r, dc_cross_r;
  logic [LOW_PRODUCT_WIDTH-1:0] ab_low_r, cd_low_r;

  always_ff @(posedge i_clk) begin
    ab_high_r  <= HIGH_PRODUCT_WIDTH'(a_high) * HIGH_PRODUCT_WIDTH'(b_high);
    ab_cross_r <= CROSS_WIDTH'(a_high) * CROSS_WIDTH'(b_low);
    ba_cross_r <= CROSS_WIDTH'(a_low) * CROSS_WIDTH'(b_high);
    ab_low_r   <= LOW_PRODUCT_WIDTH'(a_low * b_low);
    cd_high_r  <= HIGH_PRODUCT_WIDTH'(c_high) * HIGH_PRODUCT_WIDTH'(d_high);
    cd_cross_r <= CROSS_WIDTH'(c_high) * CROSS_WIDTH'(d_low);
    dc_cross_r <= CROSS_WIDTH'(c_low) * CROSS_WIDTH'(d_high);
    cd_low_r   <= LOW_PRODUCT_WIDTH'(c_low * d_low);
  end

  // Stage 2: concatenate the high and low products, which do not overlap
  logic signed [UPPER_WIDTH-1:0] ab_upper, cd_upper;
  logic signed [MID_WIDTH-1:0] ab_mid, cd_mid;
  logic signed [UPPER_WIDTH:0] upper_r;
  logic signed [MID_WIDTH-1:0] mid_r;

  assign ab_upper = {ab_high_r, ab_low_r};
  assign cd_upper = {cd_high_r, cd_low_r};
  assign ab_mid   = MID_WIDTH'(ab_cross_r) + MID_WIDTH'(ba_cross_r);
  assign cd_mid   = MID_WIDTH'(cd_cross_r) + MID_WIDTH'(dc_cross_r);

  always_ff @(posedge i_clk) begin
    upper_r <= (UPPER_WIDTH + 1)'(ab_upper) - (UPPER_WIDTH + 1)'(cd_upper);
    mid_r   <= ab_mid - cd_mid;
  end

  // Stage 3: add the middle terms
  always_ff @(posedge i_clk) begin
    o_result <= OUT_WIDTH'(upper_r) + (OUT_WIDTH'(mid_r) <<< LOW_WIDTH);
  end

endmodule
