// Exact cross product difference

module bkn_tri_setup_cross #(
    parameter int unsigned WIDTH = 25
) (
    input  logic                      i_clk,
    input  logic signed [  WIDTH-1:0] i_a,
    input  logic signed [  WIDTH-1:0] i_b,
    input  logic signed [  WIDTH-1:0] i_c,
    input  logic signed [  WIDTH-1:0] i_d,
    output logic signed [2*WIDTH+1:0] o_result
);

  // The result a*b - c*d arrives three clocks after the operands. Each
  // product is split into four partial products of at most 13x13 bits.
  localparam int unsigned LOW_WIDTH = 13;
  localparam int unsigned HIGH_WIDTH = WIDTH - LOW_WIDTH;
  localparam int unsigned PRODUCT_WIDTH = 2 * WIDTH;

  typedef logic signed [2*HIGH_WIDTH-1:0] high_high_t;
  typedef logic signed [HIGH_WIDTH+LOW_WIDTH:0] high_low_t;
  typedef logic [2*LOW_WIDTH-1:0] low_low_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;

  high_high_t hh_r[2];
  high_low_t hl_r[2];
  high_low_t lh_r[2];
  low_low_t ll_r[2];
  product_t product_r[2];

  // Split the operands
  logic signed [WIDTH-1:0] left[2];
  logic signed [WIDTH-1:0] right[2];

  assign left[0]  = i_a;
  assign right[0] = i_b;
  assign left[1]  = i_c;
  assign right[1] = i_d;

  // Form partial products
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < 2; n++) begin
      hh_r[n] <= $signed(left[n][WIDTH-1:LOW_WIDTH]) * $signed(right[n][WIDTH-1:LOW_WIDTH]);
      hl_r[n] <= $signed(left[n][WIDTH-1:LOW_WIDTH]) * $signed({1'b0, right[n][LOW_WIDTH-1:0]});
      lh_r[n] <= $signed({1'b0, left[n][LOW_WIDTH-1:0]}) * $signed(right[n][WIDTH-1:LOW_WIDTH]);
      ll_r[n] <= left[n][LOW_WIDTH-1:0] * right[n][LOW_WIDTH-1:0];
    end
  end

  // Sum each product
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < 2; n++) begin
      product_r[n] <= $signed({hh_r[n], ll_r[n]}) +
          ($signed(product_t'(hl_r[n]) + product_t'(lh_r[n])) <<< LOW_WIDTH);
    end
  end

  // Take the difference
  always_ff @(posedge i_clk) begin
    o_result <= (2 * WIDTH + 2)'(product_r[0]) - (2 * WIDTH + 2)'(product_r[1]);
  end

endmodule
