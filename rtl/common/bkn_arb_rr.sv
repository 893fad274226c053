// Round-robin arbiter

module bkn_arb_rr #(
    parameter  int N           = 4,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [          N-1:0] i_req,
    input  logic                   i_accept,
    output logic [          N-1:0] o_grant,
    output logic [INDEX_WIDTH-1:0] o_grant_index
);

  logic [INDEX_WIDTH-1:0] pointer_r;
  logic [          N-1:0] upper_req;
  logic [          N-1:0] pick_from;
  logic [          N-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_index;

  // Prefer requesters at or above the pointer, then wrap
  assign upper_req = i_req & ~((N'(1) << pointer_r) - N'(1));
  assign pick_from = (upper_req != '0) ? upper_req : i_req;
  assign grant     = pick_from & (~pick_from + N'(1));

  // Encode the one-hot grant
  always_comb begin
    grant_index = '0;
    for (int index = 0; index < N; index++) begin
      if (grant[index]) begin
        grant_index = grant_index | INDEX_WIDTH'(index);
      end
    end
  end

  assign o_grant       = i_rst_n ? grant : '0;
  assign o_grant_index = grant_index;

  // Move the pointer past the accepted requester
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else if (i_accept) begin
      pointer_r <= (grant_index == INDEX_WIDTH'(N - 1)) ? '0 : grant_index + 1'b1;
    end
  end

`ifdef BKN_ASSERT
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("bkn_arb_rr: grant %b not one-hot", o_grant);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("bkn_arb_rr: grant %b without request %b", o_grant, i_req);

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_grant != '0))
  else $error("bkn_arb_rr: requests %b left without grant", i_req);

  a_accept_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> (o_grant != '0))
  else $error("bkn_arb_rr: accept without grant");

  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pointer_r) < N)
  else $error("bkn_arb_rr: pointer %0d out of range", pointer_r);
`endif

endmodule
