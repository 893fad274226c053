// Fixed delay line

module bkn_tri_setup_delay #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 1
) (
    // The clock is idle in a delay of no stages
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             i_clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  if (STAGES == 0) begin : g_wire
    assign o_data = i_data;
  end else begin : g_stages
    logic [WIDTH-1:0] stage_r[STAGES];

    always_ff @(posedge i_clk) begin
      stage_r[0] <= i_data;
      for (int n = 1; n < STAGES; n++) begin
        stage_r[n] <= stage_r[n-1];
      end
    end

    assign o_data = stage_r[STAGES-1];
  end

endmodule
