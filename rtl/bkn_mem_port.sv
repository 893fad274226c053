// Memory port

module bkn_mem_port
  import bkn_pkg::*;
#(
    parameter int unsigned READ_OUTSTANDING = AXI_READS_OUTSTANDING,
    parameter int unsigned WRITE_OUTSTANDING = AXI_WRITES_OUTSTANDING,
    parameter int unsigned CMD_BUFFER_BEATS = 16,
    parameter int unsigned LIST_BUFFER_BEATS = 64,
    parameter int unsigned LOAD_BUFFER_BEATS = 64,
    parameter int unsigned AGE_LIMIT = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read client cmd
    input  logic       i_cmd_rd_req_valid,
    output logic       o_cmd_rd_req_ready,
    input  mem_req_t   i_cmd_rd_req,
    output logic       o_cmd_rd_data_valid,
    input  logic       i_cmd_rd_data_ready,
    output mem_rdata_t o_cmd_rd_data,

    // Read client list
    input  logic       i_list_rd_req_valid,
    output logic       o_list_rd_req_ready,
    input  mem_req_t   i_list_rd_req,
    output logic       o_list_rd_data_valid,
    input  logic       i_list_rd_data_ready,
    output mem_rdata_t o_list_rd_data,

    // Read client load
    input  logic       i_load_rd_req_valid,
    output logic       o_load_rd_req_ready,
    input  mem_req_t   i_load_rd_req,
    output logic       o_load_rd_data_valid,
    input  logic       i_load_rd_data_ready,
    output mem_rdata_t o_load_rd_data,

    // Write client bin, one request and data channel per manager
    input  logic       [1:0] i_bin_wr_req_valid,
    output logic       [1:0] o_bin_wr_req_ready,
    input  mem_wreq_t  [1:0] i_bin_wr_req,
    input  logic       [1:0] i_bin_wr_data_valid,
    output logic       [1:0] o_bin_wr_data_ready,
    input  mem_wdata_t [1:0] i_bin_wr_data,
    output logic             o_bin_wr_ack_valid,
    output logic       [7:0] o_bin_wr_ack_tag,

    // Write client store, with a request and data channel per store engine
    input  logic       [STORE_CHANNELS-1:0] i_store_wr_req_valid,
    output logic       [STORE_CHANNELS-1:0] o_store_wr_req_ready,
    input  mem_wreq_t  [STORE_CHANNELS-1:0] i_store_wr_req,
    input  logic       [STORE_CHANNELS-1:0] i_store_wr_data_valid,
    output logic       [STORE_CHANNELS-1:0] o_store_wr_data_ready,
    input  mem_wdata_t [STORE_CHANNELS-1:0] i_store_wr_data,
    output logic                            o_store_wr_ack_valid,
    output logic       [               7:0] o_store_wr_ack_tag,

    // QoS registers and error report
    input  logic [23:0] i_qos,
    input  logic [ 5:0] i_qos_override,
    output logic        o_bus_error,
    output logic [31:0] o_error_info,

    // Abort
    input  abort_t      i_abort,
    output logic        o_quiet,

    // A strip-binning pass is in the list writer
    input  logic        i_strip_binning,

    // Manager 0
    output logic            o_m0_axi_awvalid,
    input  logic            i_m0_axi_awready,
    output axi_id_t         o_m0_axi_awid,
    output addr_t           o_m0_axi_awaddr,
    output logic      [7:0] o_m0_axi_awlen,
    output logic      [2:0] o_m0_axi_awsize,
    output logic      [1:0] o_m0_axi_awburst,
    output logic            o_m0_axi_awlock,
    output logic      [3:0] o_m0_axi_awcache,
    output logic      [2:0] o_m0_axi_awprot,
    output logic      [3:0] o_m0_axi_awqos,
    output logic            o_m0_axi_wvalid,
    input  logic            i_m0_axi_wready,
    output axi_data_t       o_m0_axi_wdata,
    output axi_strb_t       o_m0_axi_wstrb,
    output logic            o_m0_axi_wlast,
    input  logic            i_m0_axi_bvalid,
    output logic            o_m0_axi_bready,
    input  axi_id_t         i_m0_axi_bid,
    input  logic      [1:0] i_m0_axi_bresp,
    output logic            o_m0_axi_arvalid,
    input  logic            i_m0_axi_arready,
    output axi_id_t         o_m0_axi_arid,
    output addr_t           o_m0_axi_araddr,
    output logic      [7:0] o_m0_axi_arlen,
    output logic      [2:0] o_m0_axi_arsize,
    output logic      [1:0] o_m0_axi_arburst,
    output logic            o_m0_axi_arlock,
    output logic      [3:0] o_m0_axi_arcache,
    output logic      [2:0] o_m0_axi_arprot,
    output logic      [3:0] o_m0_axi_arqos,
    input  logic            i_m0_axi_rvalid,
    output logic            o_m0_axi_rready,
    input  axi_id_t         i_m0_axi_rid,
    input  axi_data_t       i_m0_axi_rdata,
    input  logic      [1:0] i_m0_axi_rresp,
    input  logic            i_m0_axi_rlast,

    // Manager 1
    output logic            o_m1_axi_awvalid,
    input  logic            i_m1_axi_awready,
    output axi_id_t         o_m1_axi_awid,
    output addr_t           o_m1_axi_awaddr,
    output logic      [7:0] o_m1_axi_awlen,
    output logic      [2:0] o_m1_axi_awsize,
    output logic      [1:0] o_m1_axi_awburst,
    output logic            o_m1_axi_awlock,
    output logic      [3:0] o_m1_axi_awcache,
    output logic      [2:0] o_m1_axi_awprot,
    output logic      [3:0] o_m1_axi_awqos,
    output logic            o_m1_axi_wvalid,
    input  logic            i_m1_axi_wready,
    output axi_data_t       o_m1_axi_wdata,
    output axi_strb_t       o_m1_axi_wstrb,
    output logic            o_m1_axi_wlast,
    input  logic            i_m1_axi_bvalid,
    output logic            o_m1_axi_bready,
    input  axi_id_t         i_m1_axi_bid,
    input  logic      [1:0] i_m1_axi_bresp,
    output logic            o_m1_axi_arvalid,
    input  logic            i_m1_axi_arready,
    output axi_id_t         o_m1_axi_arid,
    output addr_t           o_m1_axi_araddr,
    output logic      [7:0] o_m1_axi_arlen,
    output logic      [2:0] o_m1_axi_arsize,
    output logic      [1:0] o_m1_axi_arburst,
    output logic            o_m1_axi_arlock,
    output logic      [3:0] o_m1_axi_arcache,
    output logic      [2:0] o_m1_axi_arprot,
    output logic      [3:0] o_m1_axi_arqos,
    input  logic            i_m1_axi_rvalid,
    output logic            o_m1_axi_rready,
    input  axi_id_t         i_m1_axi_rid,
    input  axi_data_t       i_m1_axi_rdata,
    input  logic      [1:0] i_m1_axi_rresp,
    input  logic            i_m1_axi_rlast
);

  // Pick each stream's QoS, from the register where its override bit is set. The choice is
  // registered, so a write of the QOS register applies one clock later.
  logic [5:0][3:0] qos_default;
  logic [5:0][3:0] qos;

  assign qos_default = {QOS_STORE, QOS_FLUSH, QOS_BIN, QOS_LOAD, QOS_LIST, QOS_CMD};

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < 6; i++) begin
      qos[i] <= i_qos_override[i] ? i_qos[4*i+:4] : qos_default[i];
    end
  end

  // Read side
  logic       [READ_STREAMS-1:0]      rd_req_valid;
  logic       [READ_STREAMS-1:0]      rd_req_ready;
  mem_req_t   [READ_STREAMS-1:0]      rd_req;
  logic       [READ_STREAMS-1:0]      rd_data_valid;
  logic       [READ_STREAMS-1:0]      rd_data_ready;
  mem_rdata_t [READ_STREAMS-1:0]      rd_data;

  logic       [             1:0]      arvalid;
  logic       [             1:0]      arready;
  axi_id_t    [             1:0]      arid;
  addr_t      [             1:0]      araddr;
  logic       [             1:0][7:0] arlen;
  logic       [             1:0][3:0] arqos;
  logic       [             1:0]      rvalid;
  axi_id_t    [             1:0]      rid;
  axi_data_t  [             1:0]      rdata;
  logic       [             1:0][1:0] rresp;
  logic       [             1:0]      rlast;

  logic                               rd_quiet;
  logic                               wr_quiet;
  logic                               clear_rst_n;

  // Take the abort phases through a register, one clock after the sequencer
  abort_t abort_r;

  bkn_abort_stage u_abort (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cancel(i_abort.cancel),
      .i_clear (i_abort.clear),
      .o_cancel(abort_r.cancel),
      .o_clear (abort_r.clear)
  );

  // Reset both sides on the clear of an abort. BREADY and RREADY follow i_rst_n alone.
  assign clear_rst_n = i_rst_n && !abort_r.clear;
  logic       [             1:0]      rd_error_valid;
  logic       [             1:0][2:0] rd_error_stream;
  logic       [             1:0][1:0] rd_error_resp;

  logic       [READ_STREAMS-1:0]      rd_in_valid;
  logic       [READ_STREAMS-1:0]      rd_in_ready;
  mem_req_t   [READ_STREAMS-1:0]      rd_in;

  assign rd_in_valid = {i_load_rd_req_valid, i_list_rd_req_valid, i_cmd_rd_req_valid};
  assign rd_in = {i_load_rd_req, i_list_rd_req, i_cmd_rd_req};
  assign rd_data_ready = {i_load_rd_data_ready, i_list_rd_data_ready, i_cmd_rd_data_ready};
  assign o_cmd_rd_req_ready = rd_in_ready[2'(STREAM_CMD)];
  assign o_list_rd_req_ready = rd_in_ready[2'(STREAM_LIST)];
  assign o_load_rd_req_ready = rd_in_ready[2'(STREAM_LOAD)];

  // Take each request through a skid buffer, so that every ready is a register and no request's
  // valid reaches the arbitration of another in the same clock
  for (genvar s = 0; s < READ_STREAMS; s++) begin : g_rd_skid
    bkn_skid #(
        .WIDTH($bits(mem_req_t))
    ) u_skid (
        .i_clk  (i_clk),
        .i_rst_n(clear_rst_n),
        .i_valid(rd_in_valid[s]),
        .o_ready(rd_in_ready[s]),
        .i_data (rd_in[s]),
        .o_valid(rd_req_valid[s]),
        .i_ready(rd_req_ready[s]),
        .o_data (rd_req[s])
    );
  end
  assign o_cmd_rd_data_valid = rd_data_valid[2'(STREAM_CMD)];
  assign o_list_rd_data_valid = rd_data_valid[2'(STREAM_LIST)];
  assign o_load_rd_data_valid = rd_data_valid[2'(STREAM_LOAD)];
  assign o_cmd_rd_data = rd_data[2'(STREAM_CMD)];
  assign o_list_rd_data = rd_data[2'(STREAM_LIST)];
  assign o_load_rd_data = rd_data[2'(STREAM_LOAD)];

  bkn_mem_port_read #(
      .READ_OUTSTANDING (READ_OUTSTANDING),
      .CMD_BUFFER_BEATS (CMD_BUFFER_BEATS),
      .LIST_BUFFER_BEATS(LIST_BUFFER_BEATS),
      .LOAD_BUFFER_BEATS(LOAD_BUFFER_BEATS),
      .ORDER_DEPTH      (2 * READ_OUTSTANDING),
      .AGE_LIMIT        (AGE_LIMIT)
  ) u_read (
      .i_clk         (i_clk),
      .i_rst_n       (clear_rst_n),
      .i_req_valid   (rd_req_valid),
      .o_req_ready   (rd_req_ready),
      .i_req         (rd_req),
      .o_data_valid  (rd_data_valid),
      .i_data_ready  (rd_data_ready),
      .o_data        (rd_data),
      .i_qos         (qos[2:0]),
      .i_cancel      (abort_r.cancel),
      .o_quiet       (rd_quiet),
      .o_arvalid     (arvalid),
      .i_arready     (arready),
      .o_arid        (arid),
      .o_araddr      (araddr),
      .o_arlen       (arlen),
      .o_arqos       (arqos),
      .i_rvalid      (rvalid),
      .i_rid         (rid),
      .i_rdata       (rdata),
      .i_rresp       (rresp),
      .i_rlast       (rlast),
      .o_error_valid (rd_error_valid),
      .o_error_stream(rd_error_stream),
      .o_error_resp  (rd_error_resp)
  );

  // Write side, with the bin client's two manager lanes ahead of the store channels
  localparam int unsigned WRITE_LANES = WRITE_STREAMS + STORE_CHANNELS;

  logic       [  WRITE_LANES-1:0]      wr_req_valid;
  logic       [  WRITE_LANES-1:0]      wr_req_ready;
  mem_wreq_t  [  WRITE_LANES-1:0]      wr_req;
  logic       [  WRITE_LANES-1:0]      wr_data_valid;
  logic       [  WRITE_LANES-1:0]      wr_data_ready;
  mem_wdata_t [  WRITE_LANES-1:0]      wr_data;
  logic       [WRITE_STREAMS-1:0]      wr_ack_valid;
  logic       [WRITE_STREAMS-1:0][7:0] wr_ack_tag;

  logic       [              1:0]      awvalid;
  logic       [              1:0]      awready;
  axi_id_t    [              1:0]      awid;
  addr_t      [              1:0]      awaddr;
  logic       [              1:0][7:0] awlen;
  logic       [              1:0][3:0] awqos;
  logic       [              1:0]      wvalid;
  logic       [              1:0]      wready;
  axi_data_t  [              1:0]      wdata;
  axi_strb_t  [              1:0]      wstrb;
  logic       [              1:0]      wlast;
  logic       [              1:0]      bvalid;
  axi_id_t    [              1:0]      bid;
  logic       [              1:0][1:0] bresp;

  logic       [              1:0]      wr_error_valid;
  logic       [              1:0][2:0] wr_error_stream;
  logic       [              1:0][1:0] wr_error_resp;

  logic       [  WRITE_LANES-1:0]      wr_in_req_valid;
  logic       [  WRITE_LANES-1:0]      wr_in_req_ready;
  mem_wreq_t  [  WRITE_LANES-1:0]      wr_in_req;
  logic       [  WRITE_LANES-1:0]      wr_in_data_valid;
  logic       [  WRITE_LANES-1:0]      wr_in_data_ready;
  mem_wdata_t [  WRITE_LANES-1:0]      wr_in_data;

  assign wr_in_req_valid = {i_store_wr_req_valid, i_bin_wr_req_valid};
  assign wr_in_req = {i_store_wr_req, i_bin_wr_req};
  assign wr_in_data_valid = {i_store_wr_data_valid, i_bin_wr_data_valid};
  assign wr_in_data = {i_store_wr_data, i_bin_wr_data};
  assign o_bin_wr_req_ready = wr_in_req_ready[1:0];
  assign o_store_wr_req_ready = wr_in_req_ready[WRITE_LANES-1:WRITE_STREAMS];
  assign o_bin_wr_data_ready = wr_in_data_ready[1:0];
  assign o_store_wr_data_ready = wr_in_data_ready[WRITE_LANES-1:WRITE_STREAMS];

  // Check every field of a waiting request but the urgent flag, which may rise while it waits
  // because its strip has ended
  localparam mem_wreq_t BIN_HELD = '{addr: '1, beats_m1: '1, urgent: 1'b0, tag: '1};

  for (genvar c = 0; c < WRITE_LANES; c++) begin : g_wr_skid
    if (c < WRITE_STREAMS) begin : g_bin
      // Skid buffers on the binning requests and data, whose acceptance otherwise follows the
      // address handshake and WREADY in the same clock
      bkn_skid #(
          .WIDTH    ($bits(mem_wreq_t)),
          .HELD_MASK(BIN_HELD)
      ) u_req (
          .i_clk  (i_clk),
          .i_rst_n(clear_rst_n),
          .i_valid(wr_in_req_valid[c]),
          .o_ready(wr_in_req_ready[c]),
          .i_data (wr_in_req[c]),
          .o_valid(wr_req_valid[c]),
          .i_ready(wr_req_ready[c]),
          .o_data (wr_req[c])
      );

      bkn_skid #(
          .WIDTH($bits(mem_wdata_t))
      ) u_data (
          .i_clk  (i_clk),
          .i_rst_n(clear_rst_n),
          .i_valid(wr_in_data_valid[c]),
          .o_ready(wr_in_data_ready[c]),
          .i_data (wr_in_data[c]),
          .o_valid(wr_data_valid[c]),
          .i_ready(wr_data_ready[c]),
          .o_data (wr_data[c])
      );
    end else begin : g_store
      // Take store requests straight, because a skid buffer would accept an older burst ahead of
      // a new tile's first burst and hide the first burst from the grant
      assign wr_req_valid[c]     = wr_in_req_valid[c];
      assign wr_in_req_ready[c]  = wr_req_ready[c];
      assign wr_req[c]           = wr_in_req[c];
      assign wr_data_valid[c]    = wr_in_data_valid[c];
      assign wr_in_data_ready[c] = wr_data_ready[c];
      assign wr_data[c]          = wr_in_data[c];
    end
  end
  assign o_bin_wr_ack_valid = wr_ack_valid[0];
  assign o_store_wr_ack_valid = wr_ack_valid[1];
  assign o_bin_wr_ack_tag = wr_ack_tag[0];
  assign o_store_wr_ack_tag = wr_ack_tag[1];

  bkn_mem_port_write #(
      .WRITE_OUTSTANDING(WRITE_OUTSTANDING),
      .AGE_LIMIT        (AGE_LIMIT)
  ) u_write (
      .i_clk         (i_clk),
      .i_rst_n       (clear_rst_n),
      .i_req_valid   (wr_req_valid),
      .o_req_ready   (wr_req_ready),
      .i_req         (wr_req),
      .i_data_valid  (wr_data_valid),
      .o_data_ready  (wr_data_ready),
      .i_data        (wr_data),
      .o_ack_valid   (wr_ack_valid),
      .o_ack_tag     (wr_ack_tag),
      .i_qos         (qos[5:3]),
      .i_cancel       (abort_r.cancel),
      .i_strip_binning(i_strip_binning),
      .o_quiet        (wr_quiet),
      .o_awvalid     (awvalid),
      .i_awready     (awready),
      .o_awid        (awid),
      .o_awaddr      (awaddr),
      .o_awlen       (awlen),
      .o_awqos       (awqos),
      .o_wvalid      (wvalid),
      .i_wready      (wready),
      .o_wdata       (wdata),
      .o_wstrb       (wstrb),
      .o_wlast       (wlast),
      .i_bvalid      (bvalid),
      .i_bid         (bid),
      .i_bresp       (bresp),
      .o_error_valid (wr_error_valid),
      .o_error_stream(wr_error_stream),
      .o_error_resp  (wr_error_resp)
  );

  // Report one error per clock, manager 0 and reads first. The error flags come from the
  // registered response channels, so the report leaves in the clock after the handshake and STATUS
  // can show the abort from then on.
  logic [31:0] error_info_now;

  function automatic logic [31:0] error_info(logic [2:0] stream, logic manager, logic [1:0] resp);
    return {1'b1, 13'd0, resp, 7'd0, manager, 5'd0, stream};
  endfunction

  always_comb begin
    error_info_now = '0;
    if (rd_error_valid[0]) begin
      error_info_now = error_info(rd_error_stream[0], 1'b0, rd_error_resp[0]);
    end else if (wr_error_valid[0]) begin
      error_info_now = error_info(wr_error_stream[0], 1'b0, wr_error_resp[0]);
    end else if (rd_error_valid[1]) begin
      error_info_now = error_info(rd_error_stream[1], 1'b1, rd_error_resp[1]);
    end else if (wr_error_valid[1]) begin
      error_info_now = error_info(wr_error_stream[1], 1'b1, wr_error_resp[1]);
    end
  end

  assign o_bus_error  = |{rd_error_valid, wr_error_valid};
  assign o_quiet      = rd_quiet && wr_quiet;
  assign o_error_info = error_info_now;

  // Mask every valid and ready of the managers with the reset, so that each is low in every reset
  // clock. BREADY and RREADY are the reset itself, high from the first clock after reset.
  logic [1:0] awvalid_out;
  logic [1:0] wvalid_out;
  logic [1:0] arvalid_out;

  assign awvalid_out = awvalid & {2{i_rst_n}};
  assign wvalid_out = wvalid & {2{i_rst_n}};
  assign arvalid_out = arvalid & {2{i_rst_n}};

  // Manager ports
  assign o_m0_axi_awvalid = awvalid_out[0];
  assign awready[0] = i_m0_axi_awready;
  assign o_m0_axi_awid = awid[0];
  assign o_m0_axi_awaddr = awaddr[0];
  assign o_m0_axi_awlen = awlen[0];
  assign o_m0_axi_awsize = AXI_SIZE_32B;
  assign o_m0_axi_awburst = AXI_BURST_INCR;
  assign o_m0_axi_awlock = 1'b0;
  assign o_m0_axi_awcache = AXI_CACHE_NORMAL;
  assign o_m0_axi_awprot = 3'b000;
  assign o_m0_axi_awqos = awqos[0];
  assign o_m0_axi_wvalid = wvalid_out[0];
  assign wready[0] = i_m0_axi_wready;
  assign o_m0_axi_wdata = wdata[0];
  assign o_m0_axi_wstrb = wstrb[0];
  assign o_m0_axi_wlast = wlast[0];
  assign bvalid[0] = i_m0_axi_bvalid && i_rst_n;
  assign o_m0_axi_bready = i_rst_n;
  assign bid[0] = i_m0_axi_bid;
  assign bresp[0] = i_m0_axi_bresp;
  assign o_m0_axi_arvalid = arvalid_out[0];
  assign arready[0] = i_m0_axi_arready;
  assign o_m0_axi_arid = arid[0];
  assign o_m0_axi_araddr = araddr[0];
  assign o_m0_axi_arlen = arlen[0];
  assign o_m0_axi_arsize = AXI_SIZE_32B;
  assign o_m0_axi_arburst = AXI_BURST_INCR;
  assign o_m0_axi_arlock = 1'b0;
  assign o_m0_axi_arcache = AXI_CACHE_NORMAL;
  assign o_m0_axi_arprot = 3'b000;
  assign o_m0_axi_arqos = arqos[0];
  assign rvalid[0] = i_m0_axi_rvalid && i_rst_n;
  assign o_m0_axi_rready = i_rst_n;
  assign rid[0] = i_m0_axi_rid;
  assign rdata[0] = i_m0_axi_rdata;
  assign rresp[0] = i_m0_axi_rresp;
  assign rlast[0] = i_m0_axi_rlast;

  assign o_m1_axi_awvalid = awvalid_out[1];
  assign awready[1] = i_m1_axi_awready;
  assign o_m1_axi_awid = awid[1];
  assign o_m1_axi_awaddr = awaddr[1];
  assign o_m1_axi_awlen = awlen[1];
  assign o_m1_axi_awsize = AXI_SIZE_32B;
  assign o_m1_axi_awburst = AXI_BURST_INCR;
  assign o_m1_axi_awlock = 1'b0;
  assign o_m1_axi_awcache = AXI_CACHE_NORMAL;
  assign o_m1_axi_awprot = 3'b000;
  assign o_m1_axi_awqos = awqos[1];
  assign o_m1_axi_wvalid = wvalid_out[1];
  assign wready[1] = i_m1_axi_wready;
  assign o_m1_axi_wdata = wdata[1];
  assign o_m1_axi_wstrb = wstrb[1];
  assign o_m1_axi_wlast = wlast[1];
  assign bvalid[1] = i_m1_axi_bvalid && i_rst_n;
  assign o_m1_axi_bready = i_rst_n;
  assign bid[1] = i_m1_axi_bid;
  assign bresp[1] = i_m1_axi_bresp;
  assign o_m1_axi_arvalid = arvalid_out[1];
  assign arready[1] = i_m1_axi_arready;
  assign o_m1_axi_arid = arid[1];
  assign o_m1_axi_araddr = araddr[1];
  assign o_m1_axi_arlen = arlen[1];
  assign o_m1_axi_arsize = AXI_SIZE_32B;
  assign o_m1_axi_arburst = AXI_BURST_INCR;
  assign o_m1_axi_arlock = 1'b0;
  assign o_m1_axi_arcache = AXI_CACHE_NORMAL;
  assign o_m1_axi_arprot = 3'b000;
  assign o_m1_axi_arqos = arqos[1];
  assign rvalid[1] = i_m1_axi_rvalid && i_rst_n;
  assign o_m1_axi_rready = i_rst_n;
  assign rid[1] = i_m1_axi_rid;
  assign rdata[1] = i_m1_axi_rdata;
  assign rresp[1] = i_m1_axi_rresp;
  assign rlast[1] = i_m1_axi_rlast;

`ifdef BKN_ASSERT
  // Every error pulse carries its report
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bus_error |-> o_error_info[31]);
`endif

endmodule
