// Memory port read side

module bkn_mem_port_read
  import bkn_pkg::*;
#(
    parameter int unsigned READ_OUTSTANDING = AXI_READS_OUTSTANDING,
    parameter int unsigned CMD_BUFFER_BEATS = 16,
    parameter int unsigned LIST_BUFFER_BEATS = 64,
    parameter int unsigned LOAD_BUFFER_BEATS = 64,
    parameter int unsigned ORDER_DEPTH = 2 * AXI_READS_OUTSTANDING,
    parameter int unsigned AGE_LIMIT = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Clients in stream order: cmd, list, load
    input  logic       [READ_STREAMS-1:0]      i_req_valid,
    output logic       [READ_STREAMS-1:0]      o_req_ready,
    input  mem_req_t   [READ_STREAMS-1:0]      i_req,
    output logic       [READ_STREAMS-1:0]      o_data_valid,
    input  logic       [READ_STREAMS-1:0]      i_data_ready,
    output mem_rdata_t [READ_STREAMS-1:0]      o_data,
    input  logic       [READ_STREAMS-1:0][3:0] i_qos,
    input  logic                               i_cancel,
    output logic                               o_quiet,

    // Read channels of both managers
    output logic      [1:0]      o_arvalid,
    input  logic      [1:0]      i_arready,
    output axi_id_t   [1:0]      o_arid,
    output addr_t     [1:0]      o_araddr,
    output logic      [1:0][7:0] o_arlen,
    output logic      [1:0][3:0] o_arqos,
    input  logic      [1:0]      i_rvalid,
    input  axi_id_t   [1:0]      i_rid,
    input  axi_data_t [1:0]      i_rdata,
    input  logic      [1:0][1:0] i_rresp,
    input  logic      [1:0]      i_rlast,

    // Error responses seen this clock, per manager
    output logic [1:0]      o_error_valid,
    output logic [1:0][2:0] o_error_stream,
    output logic [1:0][1:0] o_error_resp
);

  localparam int unsigned MAX_BUFFER_BEATS = (LIST_BUFFER_BEATS > LOAD_BUFFER_BEATS) ?
      ((LIST_BUFFER_BEATS > CMD_BUFFER_BEATS) ? LIST_BUFFER_BEATS : CMD_BUFFER_BEATS) :
      ((LOAD_BUFFER_BEATS > CMD_BUFFER_BEATS) ? LOAD_BUFFER_BEATS : CMD_BUFFER_BEATS);
  localparam int unsigned RESERVE_WIDTH = $clog2(MAX_BUFFER_BEATS + AXI_MAX_BEATS + 1);
  localparam int unsigned OUTSTANDING_WIDTH = $clog2(READ_OUTSTANDING + 1);
  localparam int unsigned STREAM_INDEX_WIDTH = $clog2(READ_STREAMS);
  localparam int unsigned DATA_WIDTH = $bits(mem_rdata_t);

  typedef logic [RESERVE_WIDTH-1:0] reserve_t;
  typedef logic [OUTSTANDING_WIDTH-1:0] outstanding_t;

  function automatic int unsigned buffer_beats(int unsigned stream);
    case (stream)
      0: return CMD_BUFFER_BEATS;
      1: return LIST_BUFFER_BEATS;
      default: return LOAD_BUFFER_BEATS;
    endcase
  endfunction

  function automatic axi_id_t read_id(int unsigned stream);
    case (stream)
      0: return AXI_ID_CMD;
      1: return AXI_ID_LIST;
      default: return AXI_ID_LOAD;
    endcase
  endfunction

  // Register the response channels
  logic      [1:0]      r_valid_r;
  axi_id_t   [1:0]      r_id_r;
  axi_data_t [1:0]      r_data_r;
  logic      [1:0][1:0] r_resp_r;
  logic      [1:0]      r_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= '0;
    end else begin
      r_valid_r <= i_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    r_id_r   <= i_rid;
    r_data_r <= i_rdata;
    r_resp_r <= i_rresp;
    r_last_r <= i_rlast;
  end

  // Report error responses
  always_comb begin
    for (int unsigned m = 0; m < 2; m++) begin
      o_error_valid[m] = r_valid_r[m] && r_resp_r[m][1];
      o_error_resp[m]  = r_resp_r[m];
      case (r_id_r[m])
        AXI_ID_CMD: o_error_stream[m] = STREAM_CMD;
        AXI_ID_LIST: o_error_stream[m] = STREAM_LIST;
        default: o_error_stream[m] = STREAM_LOAD;
      endcase
    end
  end

  // Per-stream buffers, one per manager, and the request order
  logic       [READ_STREAMS-1:0][             1:0] buffer_push;
  logic       [READ_STREAMS-1:0][             1:0] buffer_push_ready;
  logic       [READ_STREAMS-1:0][             1:0] buffer_pop;
  logic       [READ_STREAMS-1:0][             1:0] buffer_valid;
  mem_rdata_t [READ_STREAMS-1:0][             1:0] buffer_data;
  logic       [READ_STREAMS-1:0][             1:0] buffer_reserve;
  reserve_t   [READ_STREAMS-1:0][             1:0] reserved_r;

  logic       [READ_STREAMS-1:0]                   order_push;
  logic       [READ_STREAMS-1:0]                   order_push_ready;
  logic       [READ_STREAMS-1:0]                   order_manager;
  logic       [READ_STREAMS-1:0]                   order_valid;
  logic       [READ_STREAMS-1:0]                   order_head;
  logic       [READ_STREAMS-1:0]                   order_pop;

  logic       [             1:0][READ_STREAMS-1:0] grant;
  logic       [             1:0]                   accept;

  for (genvar s = 0; s < READ_STREAMS; s++) begin : g_stream
    localparam int unsigned DEPTH = buffer_beats(s);

    for (genvar m = 0; m < 2; m++) begin : g_manager
      mem_rdata_t push_data;
      logic [$clog2(DEPTH+1)-1:0] count;

      assign buffer_push[s][m] = r_valid_r[m] && (r_id_r[m] == read_id(s));
      assign push_data.data = r_data_r[m];
      assign push_data.last = r_last_r[m];
      assign push_data.error = r_resp_r[m][1];

      bkn_fifo #(
          .WIDTH(DATA_WIDTH),
          .DEPTH(DEPTH)
      ) u_buffer (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_push_valid(buffer_push[s][m]),
          .o_push_ready(buffer_push_ready[s][m]),
          .i_push_data (push_data),
          .o_pop_valid (buffer_valid[s][m]),
          .i_pop_ready (buffer_pop[s][m]),
          .o_pop_data  (buffer_data[s][m]),
          .o_count     (count)
      );

      // Reserve buffer space at request time, so a response never waits
      assign buffer_reserve[s][m] = accept[m] && grant[m][s];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          reserved_r[s][m] <= '0;
        end else begin
          reserved_r[s][m] <= reserved_r[s][m]
              + (buffer_reserve[s][m] ? reserve_t'(i_req[s].beats_m1) + reserve_t'(1) : reserve_t'(0))
              - (buffer_pop[s][m] ? reserve_t'(1) : reserve_t'(0));
        end
      end

      // verilator lint_off UNUSEDSIGNAL
      // The reservation counter, not the fill level, limits requests.
      logic unused_count;
      assign unused_count = ^count;
      // verilator lint_on UNUSEDSIGNAL
    end

    bkn_fifo #(
        .WIDTH(1),
        .DEPTH(ORDER_DEPTH)
    ) u_order (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(order_push[s]),
        .o_push_ready(order_push_ready[s]),
        .i_push_data (order_manager[s]),
        .o_pop_valid (order_valid[s]),
        .i_pop_ready (order_pop[s]),
        .o_pop_data  (order_head[s]),
        // verilator lint_off PINCONNECTEMPTY
        // The fill level is not needed: outstanding limits bound this queue.
        .o_count     ()
        // verilator lint_on PINCONNECTEMPTY
    );

    // Record the manager of each burst in request order
    assign order_push[s] = (accept[0] && grant[0][s]) || (accept[1] && grant[1][s]);
    assign order_manager[s] = accept[1] && grant[1][s];

    // Return the beats of the oldest burst
    assign o_data_valid[s] = order_valid[s] && buffer_valid[s][order_head[s]];
    assign o_data[s] = buffer_data[s][order_head[s]];
    assign buffer_pop[s][0] = o_data_valid[s] && i_data_ready[s] && !order_head[s];
    assign buffer_pop[s][1] = o_data_valid[s] && i_data_ready[s] && order_head[s];
    assign order_pop[s] = o_data_valid[s] && i_data_ready[s] && o_data[s].last;
  end

  // Arbitrate each manager's address channel
  outstanding_t [1:0] outstanding_r;
  logic [1:0] stage_free;
  logic [1:0] arvalid_r;
  axi_id_t [1:0] arid_r;
  addr_t [1:0] araddr_r;
  logic [1:0][7:0] arlen_r;
  logic [1:0][3:0] arqos_r;

  for (genvar m = 0; m < 2; m++) begin : g_arbiter
    logic [READ_STREAMS-1:0] request;
    logic [STREAM_INDEX_WIDTH-1:0] grant_index;
    logic retire;

    always_comb begin
      for (int unsigned s = 0; s < READ_STREAMS; s++) begin
        request[s] = i_req_valid[s] && (i_req[s].addr[8] == 1'(m))
            && !(i_cancel && (s != 32'(STREAM_CMD)))
            && (reserved_r[s][m] + reserve_t'(i_req[s].beats_m1) + reserve_t'(1)
                <= reserve_t'(buffer_beats(s))) && order_push_ready[s];
      end
    end

    // The shared limit holds the grant, not the requests, so waiting streams keep their age
    assign stage_free[m] = !arvalid_r[m] || i_arready[m];
    assign accept[m] = stage_free[m] && (outstanding_r[m] < outstanding_t'(READ_OUTSTANDING)) && (|request);

    bkn_arb_age #(
        .N         (READ_STREAMS),
        .PRIO_WIDTH(4),
        .AGE_WIDTH (4),
        .AGE_LIMIT (AGE_LIMIT)
    ) u_arbiter (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (request),
        .i_prio       (i_qos),
        .i_accept     (accept[m]),
        .o_grant      (grant[m]),
        .o_grant_index(grant_index)
    );

    // Load the address stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        arvalid_r[m] <= 1'b0;
      end else if (accept[m]) begin
        arvalid_r[m] <= 1'b1;
      end else if (i_arready[m]) begin
        arvalid_r[m] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (accept[m]) begin
        arid_r[m]   <= read_id(32'(grant_index));
        araddr_r[m] <= i_req[grant_index].addr;
        arlen_r[m]  <= 8'(i_req[grant_index].beats_m1);
        arqos_r[m]  <= i_qos[grant_index];
      end
    end

    // Count bursts from grant to their last beat
    assign retire = r_valid_r[m] && r_last_r[m];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        outstanding_r[m] <= '0;
      end else begin
        outstanding_r[m] <= outstanding_r[m] + (accept[m] ? outstanding_t'(1) : outstanding_t'(0))
            - (retire ? outstanding_t'(1) : outstanding_t'(0));
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < READ_STREAMS; s++) begin
      o_req_ready[s] = i_rst_n && ((accept[0] && grant[0][s]) || (accept[1] && grant[1][s]));
    end
  end

  assign o_quiet = (outstanding_r == '0);
  assign o_arvalid = arvalid_r;
  assign o_arid = arid_r;
  assign o_araddr = araddr_r;
  assign o_arlen = arlen_r;
  assign o_arqos = arqos_r;

`ifdef BKN_ASSERT
  for (genvar m = 0; m < 2; m++) begin : g_assert_manager
    // Address channel holds until accepted
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_arvalid[m] && !i_arready[m] |=> o_arvalid[m] && $stable(
        o_araddr[m]
    ) && $stable(
        o_arid[m]
    ) && $stable(
        o_arlen[m]
    ) && $stable(
        o_arqos[m]
    ));

    // Bursts stay inside one granule and on their own manager
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_arvalid[m] |-> (o_araddr[m][8] == 1'(m)) && (o_araddr[m][4:0] == '0)
        && ({1'b0, o_araddr[m][7:5]} + o_arlen[m][3:0] <= 4'd7));

    // Responses name a read stream
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        r_valid_r[m] |-> (r_id_r[m] == AXI_ID_CMD) || (r_id_r[m] == AXI_ID_LIST)
        || (r_id_r[m] == AXI_ID_LOAD));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        outstanding_r[m] <= outstanding_t'(READ_OUTSTANDING));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        r_valid_r[m] && r_last_r[m] |-> outstanding_r[m] != '0);
  end

  for (genvar s = 0; s < READ_STREAMS; s++) begin : g_assert_stream
    // Client requests are legal bursts
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[s] |-> (i_req[s].addr[4:0] == '0)
        && ({1'b0, i_req[s].addr[7:5]} + {1'b0, i_req[s].beats_m1} <= 4'd7));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[s] && !o_req_ready[s] |=> i_req_valid[s] && $stable(
        i_req[s]
    ));

    // Reserved space always takes the response
    for (genvar m = 0; m < 2; m++) begin : g_assert_buffer
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          buffer_push[s][m] |-> buffer_push_ready[s][m] && (reserved_r[s][m] != '0));

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          reserved_r[s][m] <= reserve_t'(buffer_beats(
          s
      )));
    end
  end
`endif

endmodule
