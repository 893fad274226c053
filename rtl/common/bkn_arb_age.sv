// Priority arbiter with aging

module bkn_arb_age #(
    parameter  int N           = 4,
    parameter  int PRIO_WIDTH  = 2,
    parameter  int AGE_WIDTH   = 4,
    parameter  int AGE_LIMIT   = 8,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic [          N-1:0]                 i_req,
    input  logic [          N-1:0][PRIO_WIDTH-1:0] i_prio,
    input  logic                                   i_accept,
    output logic [          N-1:0]                 o_grant,
    output logic [INDEX_WIDTH-1:0]                 o_grant_index
);

  localparam int LEVEL_WIDTH = PRIO_WIDTH + 1;

  if (AGE_LIMIT >= (1 << AGE_WIDTH)) begin : g_age_check
    $error("bkn_arb_age: AGE_LIMIT does not fit AGE_WIDTH");
  end

  logic [          N-1:0][  AGE_WIDTH-1:0] age_r;
  logic [          N-1:0][LEVEL_WIDTH-1:0] level;
  logic [LEVEL_WIDTH-1:0]                  top_level;
  logic [          N-1:0]                  eligible;

  // Rank each requester. Aged ones tie above every priority and share out round-robin.
  always_comb begin
    for (int index = 0; index < N; index++) begin
      if (age_r[index] == AGE_WIDTH'(AGE_LIMIT)) begin
        level[index] = {1'b1, {PRIO_WIDTH{1'b0}}};
      end else begin
        level[index] = {1'b0, i_prio[index]};
      end
    end
  end

  // Find the highest level among the requesters
  always_comb begin
    top_level = '0;
    for (int index = 0; index < N; index++) begin
      if (i_req[index] && (level[index] > top_level)) begin
        top_level = level[index];
      end
    end
  end

  always_comb begin
    for (int index = 0; index < N; index++) begin
      eligible[index] = i_req[index] && (level[index] == top_level);
    end
  end

  // Break ties round-robin
  bkn_arb_rr #(
      .N(N)
  ) u_round_robin (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (eligible),
      .i_accept     (i_accept),
      .o_grant      (o_grant),
      .o_grant_index(o_grant_index)
  );

  // Age waiting requesters on every grant to another, saturating at the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        if (!i_req[index] || (i_accept && o_grant[index])) begin
          age_r[index] <= '0;
        end else if (i_accept && (age_r[index] != AGE_WIDTH'(AGE_LIMIT))) begin
          age_r[index] <= age_r[index] + 1'b1;
        end
      end
    end
  end

`ifdef BKN_ASSERT
  localparam bit AGE_BELOW_MAX = AGE_LIMIT < (1 << AGE_WIDTH) - 1;

  // Check the saturation unless the limit is already the largest age
  if (AGE_BELOW_MAX) begin : g_age_assert
    for (genvar index = 0; index < N; index++) begin : g_requester
      a_age_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (age_r[index] <= AGE_WIDTH'(AGE_LIMIT)))
      else $error("bkn_arb_age: age of requester %0d above the limit", index);
    end
  end

  a_grant_top_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~eligible) == '0)
  else $error("bkn_arb_age: grant %b below the top level", o_grant);
`endif

endmodule
