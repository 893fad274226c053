// Memory port write side

module bkn_mem_port_write
  import bkn_pkg::*;
#(
    parameter int unsigned WRITE_OUTSTANDING = AXI_WRITES_OUTSTANDING,
    parameter int unsigned AGE_LIMIT = 8,
    parameter int unsigned STORE_LEAD_BEATS = 8,
    parameter int unsigned STRIP_STORE_PLACES = 12,
    parameter int unsigned FLUSH_FIRST_PLACES = 2,
    localparam int unsigned WRITE_LANES = WRITE_STREAMS + STORE_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request and data lanes: bin to manager 0, bin to manager 1, then the store channels
    input  logic       [  WRITE_LANES-1:0]      i_req_valid,
    output logic       [  WRITE_LANES-1:0]      o_req_ready,
    input  mem_wreq_t  [  WRITE_LANES-1:0]      i_req,
    input  logic       [  WRITE_LANES-1:0]      i_data_valid,
    output logic       [  WRITE_LANES-1:0]      o_data_ready,
    input  mem_wdata_t [  WRITE_LANES-1:0]      i_data,
    // Acknowledgements in stream order: bin, store
    output logic       [WRITE_STREAMS-1:0]      o_ack_valid,
    output logic       [WRITE_STREAMS-1:0][7:0] o_ack_tag,

    // QoS of IDs 8, 9 and 10
    input logic [2:0][3:0] i_qos,
    input logic            i_cancel,
    input logic            i_strip_binning,
    output logic           o_quiet,

    // Write channels of both managers
    output logic      [1:0]      o_awvalid,
    input  logic      [1:0]      i_awready,
    output axi_id_t   [1:0]      o_awid,
    output addr_t     [1:0]      o_awaddr,
    output logic      [1:0][7:0] o_awlen,
    output logic      [1:0][3:0] o_awqos,
    output logic      [1:0]      o_wvalid,
    input  logic      [1:0]      i_wready,
    output axi_data_t [1:0]      o_wdata,
    output axi_strb_t [1:0]      o_wstrb,
    output logic      [1:0]      o_wlast,
    input  logic      [1:0]      i_bvalid,
    input  axi_id_t   [1:0]      i_bid,
    input  logic      [1:0][1:0] i_bresp,

    // Error responses seen this clock, per manager
    output logic [1:0]      o_error_valid,
    output logic [1:0][2:0] o_error_stream,
    output logic [1:0][1:0] o_error_resp
);

  // Write IDs: binning, flush (urgent binning) and store
  localparam int unsigned KINDS = 3;
  localparam int unsigned OUTSTANDING_WIDTH = $clog2(WRITE_OUTSTANDING + 1);
  localparam int unsigned DATA_ORDER_DEPTH = 2 * WRITE_OUTSTANDING;
  // A tag stays pending one clock past the response that frees its place
  localparam int unsigned PENDING_DEPTH = WRITE_OUTSTANDING + 1;
  // Responses can gather faster than one client acknowledgement per clock drains them
  localparam int unsigned DONE_DEPTH = 2 * WRITE_OUTSTANDING;
  localparam int unsigned TOTAL_WIDTH = $clog2(DONE_DEPTH + 1);

  typedef logic [OUTSTANDING_WIDTH-1:0] outstanding_t;
  typedef logic [TOTAL_WIDTH-1:0] total_t;
  typedef logic [1:0] kind_t;
  typedef logic [OUTSTANDING_WIDTH+2:0] store_beats_t;

  localparam int unsigned FIRST_STORE_LANE = WRITE_STREAMS;

  typedef logic [1:0] lane_t;

  typedef struct packed {
    lane_t      lane;
    logic [2:0] beats_m1;
  } burst_t;

  function automatic kind_t kind_of(int unsigned lane, logic urgent);
    if (lane >= FIRST_STORE_LANE) return kind_t'(2);
    return urgent ? kind_t'(1) : kind_t'(0);
  endfunction

  function automatic axi_id_t kind_id(kind_t kind);
    case (kind)
      2'd0: return AXI_ID_BIN;
      2'd1: return AXI_ID_FLUSH;
      default: return AXI_ID_STORE;
    endcase
  endfunction

  // Qualities of each lane's head request. A tile's first store burst ranks above
  // every stream, because the store start bound runs while a flush waits.
  kind_t [WRITE_LANES-1:0] req_kind;
  logic [WRITE_LANES-1:0][3:0] req_qos;
  logic [WRITE_LANES-1:0][3:0] arb_prio;
  logic [WRITE_LANES-1:0] req_first;

  always_comb begin
    for (int unsigned c = 0; c < WRITE_LANES; c++) begin
      req_kind[c]  = kind_of(c, i_req[c].urgent);
      req_qos[c]   = i_qos[req_kind[c]];
      req_first[c] = c >= FIRST_STORE_LANE && i_req[c].urgent;
      arb_prio[c]  = req_first[c] ? 4'hF : req_qos[c];
    end
  end

  // Register the response channels
  logic    [1:0]      b_valid_r;
  axi_id_t [1:0]      b_id_r;
  logic    [1:0][1:0] b_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= '0;
    end else begin
      b_valid_r <= i_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    b_id_r   <= i_bid;
    b_resp_r <= i_bresp;
  end

  always_comb begin
    for (int unsigned m = 0; m < 2; m++) begin
      o_error_valid[m]  = b_valid_r[m] && b_resp_r[m][1];
      o_error_resp[m]   = b_resp_r[m];
      case (b_id_r[m])
        AXI_ID_STORE: o_error_stream[m] = STREAM_STORE;
        AXI_ID_FLUSH: o_error_stream[m] = STREAM_FLUSH;
        default:      o_error_stream[m] = STREAM_BIN;
      endcase
    end
  end

  // Data order per lane: the manager of each granted burst
  logic [WRITE_LANES-1:0] order_push;
  logic [WRITE_LANES-1:0] order_push_ready;
  logic [WRITE_LANES-1:0] order_manager;
  logic [WRITE_LANES-1:0] order_valid;
  logic [WRITE_LANES-1:0] order_head;
  logic [WRITE_LANES-1:0] order_pop;

  logic [1:0][WRITE_LANES-1:0] grant;
  logic [1:0] accept;

  for (genvar c = 0; c < WRITE_LANES; c++) begin : g_lane_order
    bkn_fifo #(
        .WIDTH(1),
        .DEPTH(DATA_ORDER_DEPTH)
    ) u_order (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(order_push[c]),
        .o_push_ready(order_push_ready[c]),
        .i_push_data (order_manager[c]),
        .o_pop_valid (order_valid[c]),
        .i_pop_ready (order_pop[c]),
        .o_pop_data  (order_head[c]),
        // verilator lint_off PINCONNECTEMPTY
        // The fill level is not needed: outstanding limits bound this queue.
        .o_count     ()
        // verilator lint_on PINCONNECTEMPTY
    );

    assign order_push[c] = (accept[0] && grant[0][c]) || (accept[1] && grant[1][c]);
    assign order_manager[c] = accept[1] && grant[1][c];
  end

  // Tags waiting for a response, per manager and ID, then acknowledged tags per client
  logic [1:0][KINDS-1:0] pending_push;
  logic [1:0][KINDS-1:0] pending_push_ready;
  logic [1:0][KINDS-1:0] pending_pop;
  logic [1:0][KINDS-1:0] pending_valid;
  logic [1:0][KINDS-1:0][7:0] pending_tag;
  logic [1:0][KINDS-1:0] pending_first;

  logic [1:0][WRITE_STREAMS-1:0] done_push;
  logic [1:0][WRITE_STREAMS-1:0] done_push_ready;
  logic [1:0][WRITE_STREAMS-1:0][7:0] done_push_tag;
  logic [1:0][WRITE_STREAMS-1:0] done_pop;
  logic [1:0][WRITE_STREAMS-1:0] done_valid;
  logic [1:0][WRITE_STREAMS-1:0][7:0] done_tag;

  outstanding_t [1:0] outstanding_r;
  total_t [1:0] total_r;
  logic [1:0] place_free;
  logic [1:0] stage_free;
  logic [1:0] awvalid_r;
  axi_id_t [1:0] awid_r;
  addr_t [1:0] awaddr_r;
  logic [1:0][7:0] awlen_r;
  logic [1:0][3:0] awqos_r;
  burst_t [1:0] awburst_r;

  logic [1:0] aw_fire;
  logic [1:0] burst_push;
  logic [1:0] burst_push_ready;
  logic [1:0] burst_valid;
  burst_t [1:0] burst_head;
  logic [1:0] burst_pop;
  logic [1:0] w_head_valid;
  burst_t [1:0] w_head;

  logic [1:0] w_move;
  logic [1:0] w_stage_free;
  logic [1:0] wvalid_r;
  axi_data_t [1:0] wdata_r;
  axi_strb_t [1:0] wstrb_r;
  logic [1:0] wlast_r;
  logic [1:0][2:0] wbeat_r;
  logic [1:0] w_last_beat;
  store_beats_t [1:0] store_beats_r;
  outstanding_t [1:0] store_places_r;
  outstanding_t [1:0] first_places_r;
  logic [1:0] store_answer;
  logic [1:0] stores_over;
  logic list_ok;

  // Hold a strip pass's list writes while stores of either manager hold more than their share,
  // counted for the clock after the grant, when the AW handshake can come at the earliest. Stores
  // granted before the pass can hold every place, and they drain through their responses because
  // no store is granted past the share while the pass bins.
  assign list_ok = !i_strip_binning || (stores_over == '0);

  for (genvar m = 0; m < 2; m++) begin : g_manager
    logic [WRITE_LANES-1:0] request;
    lane_t grant_index;
    kind_t b_kind;

    logic flush_waiting;
    logic bin_waiting;
    logic first_waiting;
    logic store_place;
    logic lead_room;
    logic first_room;
    logic [WRITE_LANES-1:0] store_ok;

    // Hold back stores while a strip flush waits here. A store holds its place
    // for a whole memory round trip, so only a tile's first burst may pass, into
    // places kept for it.
    assign flush_waiting = i_req_valid[m] && i_req[m].urgent;

    // In strip binning every list write waiting here goes ahead of the older store
    // bursts, so that the writes forced by the dirty-line cap never queue behind stores
    assign bin_waiting   = i_strip_binning && i_req_valid[m];
    assign first_room    = first_places_r[m] < outstanding_t'(FLUSH_FIRST_PLACES);

    // Leave places to the strip flush in strip binning
    assign store_place   = !i_strip_binning || store_places_r[m] < outstanding_t'(STRIP_STORE_PLACES);

    // Grant an older store burst only while the store data still to send here is
    // short, so that a newly finished tile's first burst never queues behind a long run
    assign lead_room     = store_beats_r[m] <= store_beats_t'(STORE_LEAD_BEATS);

    always_comb begin
      first_waiting = 1'b0;
      for (int unsigned c = FIRST_STORE_LANE; c < WRITE_LANES; c++) begin
        if (i_req_valid[c] && req_first[c] && i_req[c].addr[8] == 1'(m)) first_waiting = 1'b1;
      end
      for (int unsigned c = 0; c < WRITE_LANES; c++) begin
        if (c < FIRST_STORE_LANE) store_ok[c] = list_ok;
        else if (req_first[c]) store_ok[c] = store_place && (!flush_waiting || first_room);
        else store_ok[c] = store_place && lead_room && !bin_waiting && !flush_waiting && !first_waiting;
      end
    end

    // Arbitrate the address channel
    always_comb begin
      for (int unsigned c = 0; c < WRITE_LANES; c++) begin
        request[c] = i_req_valid[c] && (i_req[c].addr[8] == 1'(m)) && !i_cancel
            && order_push_ready[c] && pending_push_ready[m][req_kind[c]] && store_ok[c];
      end
    end

    // The shared limit holds the grant, not the requests, so waiting streams keep their age.
    // A response frees its place in its own clock, so the next AW can follow it at once.
    assign stage_free[m] = !awvalid_r[m] || i_awready[m];
    assign place_free[m] = (outstanding_r[m] < outstanding_t'(WRITE_OUTSTANDING)) || i_bvalid[m];
    assign accept[m] = stage_free[m] && place_free[m] && (total_r[m] < total_t'(DONE_DEPTH)) && (|request);

    bkn_arb_age #(
        .N         (WRITE_LANES),
        .PRIO_WIDTH(4),
        .AGE_WIDTH (4),
        .AGE_LIMIT (AGE_LIMIT)
    ) u_arbiter (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (request),
        .i_prio       (arb_prio),
        .i_accept     (accept[m]),
        .o_grant      (grant[m]),
        .o_grant_index(grant_index)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        awvalid_r[m] <= 1'b0;
      end else if (accept[m]) begin
        awvalid_r[m] <= 1'b1;
      end else if (i_awready[m]) begin
        awvalid_r[m] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (accept[m]) begin
        awid_r[m] <= kind_id(req_kind[grant_index]);
        awaddr_r[m] <= i_req[grant_index].addr;
        awlen_r[m] <= 8'(i_req[grant_index].beats_m1);
        awqos_r[m] <= req_qos[grant_index];
        awburst_r[m].lane <= grant_index;
        awburst_r[m].beats_m1 <= i_req[grant_index].beats_m1;
      end
    end

    // Queue each burst for its data once the address handshake is done. The
    // first beat of a burst that finds the queue empty moves in the handshake
    // clock itself, and a one-beat burst that completes there is not queued.
    assign aw_fire[m] = awvalid_r[m] && i_awready[m];
    assign w_head_valid[m] = burst_valid[m] || aw_fire[m];
    assign w_head[m] = burst_valid[m] ? burst_head[m] : awburst_r[m];
    assign burst_push[m] = aw_fire[m] && !(!burst_valid[m] && w_move[m] && w_last_beat[m]);

    bkn_fifo #(
        .WIDTH($bits(burst_t)),
        .DEPTH(WRITE_OUTSTANDING)
    ) u_bursts (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(burst_push[m]),
        .o_push_ready(burst_push_ready[m]),
        .i_push_data (awburst_r[m]),
        .o_pop_valid (burst_valid[m]),
        .i_pop_ready (burst_pop[m]),
        .o_pop_data  (burst_head[m]),
        // verilator lint_off PINCONNECTEMPTY
        // The fill level is not needed: outstanding limits bound this queue.
        .o_count     ()
        // verilator lint_on PINCONNECTEMPTY
    );

    // Move a data beat when the burst's lane has its data for this manager next
    assign w_stage_free[m] = !wvalid_r[m] || i_wready[m];
    assign w_move[m] = w_head_valid[m] && w_stage_free[m]
        && order_valid[w_head[m].lane] && (order_head[w_head[m].lane] == 1'(m))
        && i_data_valid[w_head[m].lane];
    assign w_last_beat[m] = (wbeat_r[m] == w_head[m].beats_m1);
    assign burst_pop[m] = w_move[m] && w_last_beat[m] && burst_valid[m];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wvalid_r[m] <= 1'b0;
        wbeat_r[m]  <= '0;
      end else begin
        if (w_move[m]) begin
          wvalid_r[m] <= 1'b1;
        end else if (i_wready[m]) begin
          wvalid_r[m] <= 1'b0;
        end
        if (w_move[m]) begin
          wbeat_r[m] <= w_last_beat[m] ? 3'd0 : wbeat_r[m] + 3'd1;
        end
      end
    end

    // Count store beats from grant to data, store places and first-burst places from
    // grant to response. Responses are counted from the registered B channel, one clock
    // late, so the counts never fall short.
    logic store_grant;
    assign store_grant     = accept[m] && (32'(grant_index) >= FIRST_STORE_LANE);
    assign store_answer[m] = pending_pop[m][2];
    assign stores_over[m]  = store_places_r[m] - outstanding_t'(store_answer[m])
        > outstanding_t'(STRIP_STORE_PLACES);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        store_beats_r[m]  <= '0;
        store_places_r[m] <= '0;
        first_places_r[m] <= '0;
      end else begin
        store_beats_r[m] <= store_beats_r[m]
            + (store_grant ? store_beats_t'(i_req[grant_index].beats_m1) + 1'b1 : store_beats_t'(0))
            - store_beats_t'(w_move[m] && (32'(w_head[m].lane) >= FIRST_STORE_LANE));
        store_places_r[m] <= store_places_r[m] + outstanding_t'(store_grant)
            - outstanding_t'(store_answer[m]);
        first_places_r[m] <= first_places_r[m] + outstanding_t'(store_grant && req_first[grant_index])
            - outstanding_t'(store_answer[m] && pending_first[m][2]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (w_move[m]) begin
        wdata_r[m] <= i_data[w_head[m].lane].data;
        wstrb_r[m] <= i_data[w_head[m].lane].strb;
        wlast_r[m] <= w_last_beat[m];
      end
    end

    // Keep each tag until its response
    for (genvar k = 0; k < KINDS; k++) begin : g_pending
      assign pending_push[m][k] = accept[m] && (req_kind[grant_index] == kind_t'(k));

      bkn_fifo #(
          .WIDTH(9),
          .DEPTH(PENDING_DEPTH)
      ) u_pending (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_push_valid(pending_push[m][k]),
          .o_push_ready(pending_push_ready[m][k]),
          .i_push_data ({req_first[grant_index], i_req[grant_index].tag}),
          .o_pop_valid (pending_valid[m][k]),
          .i_pop_ready (pending_pop[m][k]),
          .o_pop_data  ({pending_first[m][k], pending_tag[m][k]}),
          // verilator lint_off PINCONNECTEMPTY
          // The fill level is not needed: outstanding limits bound this queue.
          .o_count     ()
          // verilator lint_on PINCONNECTEMPTY
      );
    end

    always_comb begin
      case (b_id_r[m])
        AXI_ID_BIN: b_kind = kind_t'(0);
        AXI_ID_FLUSH: b_kind = kind_t'(1);
        default: b_kind = kind_t'(2);
      endcase
      for (int unsigned k = 0; k < KINDS; k++) begin
        pending_pop[m][k] = b_valid_r[m] && (b_kind == kind_t'(k));
      end
      done_push[m][0] = b_valid_r[m] && (b_kind != kind_t'(2));
      done_push[m][1] = b_valid_r[m] && (b_kind == kind_t'(2));
      done_push_tag[m][0] = (b_kind == kind_t'(1)) ? pending_tag[m][1] : pending_tag[m][0];
      done_push_tag[m][1] = pending_tag[m][2];
    end

    for (genvar c = 0; c < WRITE_STREAMS; c++) begin : g_done
      bkn_fifo #(
          .WIDTH(8),
          .DEPTH(DONE_DEPTH)
      ) u_done (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_push_valid(done_push[m][c]),
          .o_push_ready(done_push_ready[m][c]),
          .i_push_data (done_push_tag[m][c]),
          .o_pop_valid (done_valid[m][c]),
          .i_pop_ready (done_pop[m][c]),
          .o_pop_data  (done_tag[m][c]),
          // verilator lint_off PINCONNECTEMPTY
          // The fill level is not needed: outstanding limits bound this queue.
          .o_count     ()
          // verilator lint_on PINCONNECTEMPTY
      );
    end

    // Count places from grant to response, and tags from grant until their acknowledgement leaves
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        outstanding_r[m] <= '0;
        total_r[m]       <= '0;
      end else begin
        outstanding_r[m] <= outstanding_r[m] + (accept[m] ? outstanding_t'(1) : outstanding_t'(0))
            - (i_bvalid[m] ? outstanding_t'(1) : outstanding_t'(0));
        total_r[m] <= total_r[m] + (accept[m] ? total_t'(1) : total_t'(0))
            - (done_pop[m][0] ? total_t'(1) : total_t'(0))
            - (done_pop[m][1] ? total_t'(1) : total_t'(0));
      end
    end
  end

  // Hand acknowledgements back, alternating between the managers
  logic [WRITE_STREAMS-1:0] ack_turn_r;
  logic [WRITE_STREAMS-1:0] ack_valid_r;
  logic [WRITE_STREAMS-1:0][7:0] ack_tag_r;

  for (genvar c = 0; c < WRITE_STREAMS; c++) begin : g_ack
    logic from_manager;

    assign from_manager   = done_valid[1][c] && (!done_valid[0][c] || ack_turn_r[c]);
    assign done_pop[0][c] = done_valid[0][c] && !from_manager;
    assign done_pop[1][c] = done_valid[1][c] && from_manager;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ack_turn_r[c]  <= 1'b0;
        ack_valid_r[c] <= 1'b0;
      end else begin
        ack_valid_r[c] <= done_valid[0][c] || done_valid[1][c];
        if (done_valid[0][c] && done_valid[1][c]) begin
          ack_turn_r[c] <= !from_manager;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      ack_tag_r[c] <= done_tag[from_manager][c];
    end

    assign o_ack_valid[c] = ack_valid_r[c];
    assign o_ack_tag[c]   = ack_tag_r[c];
  end

  // Lane handshakes
  always_comb begin
    for (int unsigned c = 0; c < WRITE_LANES; c++) begin
      o_req_ready[c] = i_rst_n && ((accept[0] && grant[0][c]) || (accept[1] && grant[1][c]));
      o_data_ready[c] = i_rst_n && ((w_move[0] && (w_head[0].lane == lane_t'(c)))
          || (w_move[1] && (w_head[1].lane == lane_t'(c))));
      order_pop[c] = (w_move[0] && w_last_beat[0] && (w_head[0].lane == lane_t'(c)))
          || (w_move[1] && w_last_beat[1] && (w_head[1].lane == lane_t'(c)));
    end
  end

  assign o_quiet = (outstanding_r == '0);
  assign o_awvalid = awvalid_r;
  assign o_awid = awid_r;
  assign o_awaddr = awaddr_r;
  assign o_awlen = awlen_r;
  assign o_awqos = awqos_r;
  assign o_wvalid = wvalid_r;
  assign o_wdata = wdata_r;
  assign o_wstrb = wstrb_r;
  assign o_wlast = wlast_r;

`ifdef BKN_ASSERT
  for (genvar m = 0; m < 2; m++) begin : g_assert_manager
    // Channels hold until accepted
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_awvalid[m] && !i_awready[m] |=> o_awvalid[m] && $stable(
        o_awaddr[m]
    ) && $stable(
        o_awid[m]
    ) && $stable(
        o_awlen[m]
    ) && $stable(
        o_awqos[m]
    ));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wvalid[m] && !i_wready[m] |=> o_wvalid[m] && $stable(
        o_wdata[m]
    ) && $stable(
        o_wstrb[m]
    ) && $stable(
        o_wlast[m]
    ));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_awvalid[m] |-> (o_awaddr[m][8] == 1'(m)) && (o_awaddr[m][4:0] == '0)
        && ({1'b0, o_awaddr[m][7:5]} + o_awlen[m][3:0] <= 4'd7));

    // Every response names an ID with a tag waiting
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        b_valid_r[m] |-> ((b_id_r[m] == AXI_ID_BIN) || (b_id_r[m] == AXI_ID_FLUSH)
        || (b_id_r[m] == AXI_ID_STORE)) && (|(pending_pop[m] & pending_valid[m])));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        outstanding_r[m] <= outstanding_t'(WRITE_OUTSTANDING));

    // Store counts stay within the places. They fall one clock after the response,
    // when the freed place can already have been granted again.
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        store_places_r[m] <= outstanding_t'(WRITE_OUTSTANDING + 1));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) first_places_r[m] <= store_places_r[m]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        store_beats_r[m] <= store_beats_t'(8 * WRITE_OUTSTANDING));

    // Bounded by the outstanding limit, so these never fill
    assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_push[m] |-> burst_push_ready[m]);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(done_push[m][0] && !done_push_ready[m][0]) && !(done_push[m][1] && !done_push_ready[m][1]));
  end

  // Each bin lane carries bursts of its own manager only
  for (genvar c = 0; c < FIRST_STORE_LANE; c++) begin : g_assert_bin_lane
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid[c] |-> i_req[c].addr[8] == 1'(c));
  end

  for (genvar c = 0; c < WRITE_LANES; c++) begin : g_assert_lane
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] |-> (i_req[c].addr[4:0] == '0)
        && ({1'b0, i_req[c].addr[7:5]} + {1'b0, i_req[c].beats_m1} <= 4'd7));

    // A waiting binning request may be raised to flush priority, never lowered
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] && !o_req_ready[c] |=> i_req_valid[c] && $stable(
        i_req[c].addr
    ) && $stable(
        i_req[c].beats_m1
    ) && $stable(
        i_req[c].tag
    ) && (i_req[c].urgent || !$past(
        i_req[c].urgent
    )));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_data_valid[c] && !o_data_ready[c] |=> i_data_valid[c] && $stable(
        i_data[c]
    ));

    // The lane's last flag agrees with the burst length
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_data_ready[c] && i_data_valid[c] |-> (i_data[c].last == order_pop[c]));
  end
`endif

endmodule
