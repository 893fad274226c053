// Memory port testbench

module tb_mem_port;
  import bkn_pkg::*;
  import tb_mem_pkg::*;

  localparam int unsigned AGE_LIMIT = 8;
  localparam int unsigned WAIT_BOUND = AGE_LIMIT + READ_STREAMS - 1;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DRAIN_CYCLES = 20_000;

  // Write lanes: bin to manager 0, bin to manager 1, then the store channels
  localparam int unsigned WRITE_LANES = WRITE_STREAMS + STORE_CHANNELS;

  // Expected traffic
  typedef struct {
    addr_t      addr;
    logic [2:0] beats_m1;
    axi_id_t    id;
    logic [3:0] qos;
    logic       first;
  } exp_request_t;

  typedef struct {
    addr_t  addr;
    logic   last;
    logic   error;
    longint issued;
  } exp_beat_t;

  typedef struct {
    mem_wreq_t         request;
    logic [7:0][255:0] data;
    logic [7:0][31:0]  strb;
  } write_t;

  logic                                 i_clk;
  logic                                 i_rst_n;
  bit                                   reset_edge_seen;
  longint                               cycle;

  // Test setup
  string                                seed_name;
  string                                mode;
  int unsigned                          traffic_cycles;
  int unsigned                          latency_min;
  int unsigned                          latency_max;
  int unsigned                          ready_percent;
  int unsigned                          response_percent;
  int unsigned                          error_one_in;
  int unsigned                          request_percent    [STREAMS];
  int unsigned                          data_ready_percent;
  int unsigned                          data_valid_percent;
  int unsigned                          max_beats_m1;
  bit                                   one_manager;
  bit                                   traffic_on;
  bit                                   mid_reset;
  int unsigned                          reset_cycles_left;
  bit                                   first_access;
  logic                                 strip_binning;
  int unsigned                          failures;

  // Client side of the memory port
  logic        [ READ_STREAMS-1:0]      rd_req_valid;
  logic        [ READ_STREAMS-1:0]      rd_req_ready;
  mem_req_t    [ READ_STREAMS-1:0]      rd_req;
  logic        [ READ_STREAMS-1:0]      rd_data_valid;
  logic        [ READ_STREAMS-1:0]      rd_data_ready;
  mem_rdata_t  [ READ_STREAMS-1:0]      rd_data;

  logic        [  WRITE_LANES-1:0]      wr_req_valid;
  logic        [  WRITE_LANES-1:0]      wr_req_ready;
  mem_wreq_t   [  WRITE_LANES-1:0]      wr_req;
  logic        [  WRITE_LANES-1:0]      wr_data_valid;
  logic        [  WRITE_LANES-1:0]      wr_data_ready;
  mem_wdata_t  [  WRITE_LANES-1:0]      wr_data;
  logic        [WRITE_STREAMS-1:0]      wr_ack_valid;
  logic        [WRITE_STREAMS-1:0][7:0] wr_ack_tag;

  logic        [             23:0]      qos;
  logic        [              5:0]      qos_override;
  logic                                 bus_error;
  logic        [             31:0]      error_info;

  // Manager signals, index 0 and 1
  logic [1:0] awvalid, awready, awlock, wvalid, wready, wlast, bvalid, bready;
  logic [1:0] arvalid, arready, arlock, rvalid, rready, rlast;
  axi_id_t [1:0] awid, bid, arid, rid;
  addr_t [1:0] awaddr, araddr;
  logic [1:0][7:0] awlen, arlen;
  logic [1:0][2:0] awsize, awprot, arsize, arprot;
  logic [1:0][1:0] awburst, bresp, arburst, rresp;
  logic [1:0][3:0] awcache, awqos, arcache, arqos;
  axi_data_t [1:0] wdata, rdata;
  axi_strb_t [1:0] wstrb;

  bkn_mem_port #(
      .AGE_LIMIT(AGE_LIMIT)
  ) u_dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cmd_rd_req_valid   (rd_req_valid[0]),
      .o_cmd_rd_req_ready   (rd_req_ready[0]),
      .i_cmd_rd_req         (rd_req[0]),
      .o_cmd_rd_data_valid  (rd_data_valid[0]),
      .i_cmd_rd_data_ready  (rd_data_ready[0]),
      .o_cmd_rd_data        (rd_data[0]),
      .i_list_rd_req_valid  (rd_req_valid[1]),
      .o_list_rd_req_ready  (rd_req_ready[1]),
      .i_list_rd_req        (rd_req[1]),
      .o_list_rd_data_valid (rd_data_valid[1]),
      .i_list_rd_data_ready (rd_data_ready[1]),
      .o_list_rd_data       (rd_data[1]),
      .i_load_rd_req_valid  (rd_req_valid[2]),
      .o_load_rd_req_ready  (rd_req_ready[2]),
      .i_load_rd_req        (rd_req[2]),
      .o_load_rd_data_valid (rd_data_valid[2]),
      .i_load_rd_data_ready (rd_data_ready[2]),
      .o_load_rd_data       (rd_data[2]),
      .i_bin_wr_req_valid   (wr_req_valid[1:0]),
      .o_bin_wr_req_ready   (wr_req_ready[1:0]),
      .i_bin_wr_req         (wr_req[1:0]),
      .i_bin_wr_data_valid  (wr_data_valid[1:0]),
      .o_bin_wr_data_ready  (wr_data_ready[1:0]),
      .i_bin_wr_data        (wr_data[1:0]),
      .o_bin_wr_ack_valid   (wr_ack_valid[0]),
      .o_bin_wr_ack_tag     (wr_ack_tag[0]),
      .i_store_wr_req_valid (wr_req_valid[WRITE_LANES-1:WRITE_STREAMS]),
      .o_store_wr_req_ready (wr_req_ready[WRITE_LANES-1:WRITE_STREAMS]),
      .i_store_wr_req       (wr_req[WRITE_LANES-1:WRITE_STREAMS]),
      .i_store_wr_data_valid(wr_data_valid[WRITE_LANES-1:WRITE_STREAMS]),
      .o_store_wr_data_ready(wr_data_ready[WRITE_LANES-1:WRITE_STREAMS]),
      .i_store_wr_data      (wr_data[WRITE_LANES-1:WRITE_STREAMS]),
      .o_store_wr_ack_valid (wr_ack_valid[1]),
      .o_store_wr_ack_tag   (wr_ack_tag[1]),
      .i_qos                (qos),
      .i_qos_override       (qos_override),
      .o_bus_error          (bus_error),
      .o_error_info         (error_info),
      .i_abort              ('0),
      .i_strip_binning      (strip_binning),
      // verilator lint_off PINCONNECTEMPTY
      .o_quiet              (),
      // verilator lint_on PINCONNECTEMPTY
      .o_m0_axi_awvalid     (awvalid[0]),
      .i_m0_axi_awready     (awready[0]),
      .o_m0_axi_awid        (awid[0]),
      .o_m0_axi_awaddr      (awaddr[0]),
      .o_m0_axi_awlen       (awlen[0]),
      .o_m0_axi_awsize      (awsize[0]),
      .o_m0_axi_awburst     (awburst[0]),
      .o_m0_axi_awlock      (awlock[0]),
      .o_m0_axi_awcache     (awcache[0]),
      .o_m0_axi_awprot      (awprot[0]),
      .o_m0_axi_awqos       (awqos[0]),
      .o_m0_axi_wvalid      (wvalid[0]),
      .i_m0_axi_wready      (wready[0]),
      .o_m0_axi_wdata       (wdata[0]),
      .o_m0_axi_wstrb       (wstrb[0]),
      .o_m0_axi_wlast       (wlast[0]),
      .i_m0_axi_bvalid      (bvalid[0]),
      .o_m0_axi_bready      (bready[0]),
      .i_m0_axi_bid         (bid[0]),
      .i_m0_axi_bresp       (bresp[0]),
      .o_m0_axi_arvalid     (arvalid[0]),
      .i_m0_axi_arready     (arready[0]),
      .o_m0_axi_arid        (arid[0]),
      .o_m0_axi_araddr      (araddr[0]),
      .o_m0_axi_arlen       (arlen[0]),
      .o_m0_axi_arsize      (arsize[0]),
      .o_m0_axi_arburst     (arburst[0]),
      .o_m0_axi_arlock      (arlock[0]),
      .o_m0_axi_arcache     (arcache[0]),
      .o_m0_axi_arprot      (arprot[0]),
      .o_m0_axi_arqos       (arqos[0]),
      .i_m0_axi_rvalid      (rvalid[0]),
      .o_m0_axi_rready      (rready[0]),
      .i_m0_axi_rid         (rid[0]),
      .i_m0_axi_rdata       (rdata[0]),
      .i_m0_axi_rresp       (rresp[0]),
      .i_m0_axi_rlast       (rlast[0]),
      .o_m1_axi_awvalid     (awvalid[1]),
      .i_m1_axi_awready     (awready[1]),
      .o_m1_axi_awid        (awid[1]),
      .o_m1_axi_awaddr      (awaddr[1]),
      .o_m1_axi_awlen       (awlen[1]),
      .o_m1_axi_awsize      (awsize[1]),
      .o_m1_axi_awburst     (awburst[1]),
      .o_m1_axi_awlock      (awlock[1]),
      .o_m1_axi_awcache     (awcache[1]),
      .o_m1_axi_awprot      (awprot[1]),
      .o_m1_axi_awqos       (awqos[1]),
      .o_m1_axi_wvalid      (wvalid[1]),
      .i_m1_axi_wready      (wready[1]),
      .o_m1_axi_wdata       (wdata[1]),
      .o_m1_axi_wstrb       (wstrb[1]),
      .o_m1_axi_wlast       (wlast[1]),
      .i_m1_axi_bvalid      (bvalid[1]),
      .o_m1_axi_bready      (bready[1]),
      .i_m1_axi_bid         (bid[1]),
      .i_m1_axi_bresp       (bresp[1]),
      .o_m1_axi_arvalid     (arvalid[1]),
      .i_m1_axi_arready     (arready[1]),
      .o_m1_axi_arid        (arid[1]),
      .o_m1_axi_araddr      (araddr[1]),
      .o_m1_axi_arlen       (arlen[1]),
      .o_m1_axi_arsize      (arsize[1]),
      .o_m1_axi_arburst     (arburst[1]),
      .o_m1_axi_arlock      (arlock[1]),
      .o_m1_axi_arcache     (arcache[1]),
      .o_m1_axi_arprot      (arprot[1]),
      .o_m1_axi_arqos       (arqos[1]),
      .i_m1_axi_rvalid      (rvalid[1]),
      .o_m1_axi_rready      (rready[1]),
      .i_m1_axi_rid         (rid[1]),
      .i_m1_axi_rdata       (rdata[1]),
      .i_m1_axi_rresp       (rresp[1]),
      .i_m1_axi_rlast       (rlast[1])
  );

  tb_axi_mem #(
      .MANAGER(0)
  ) u_mem0 (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_latency_min     (latency_min),
      .i_latency_max     (latency_max),
      .i_ready_percent   (ready_percent),
      .i_response_percent(response_percent),
      .i_error_one_in    (error_one_in),
      .i_awvalid         (awvalid[0]),
      .o_awready         (awready[0]),
      .i_awid            (awid[0]),
      .i_awaddr          (awaddr[0]),
      .i_awlen           (awlen[0]),
      .i_awsize          (awsize[0]),
      .i_awburst         (awburst[0]),
      .i_awlock          (awlock[0]),
      .i_awcache         (awcache[0]),
      .i_awprot          (awprot[0]),
      .i_wvalid          (wvalid[0]),
      .o_wready          (wready[0]),
      .i_wdata           (wdata[0]),
      .i_wstrb           (wstrb[0]),
      .i_wlast           (wlast[0]),
      .o_bvalid          (bvalid[0]),
      .i_bready          (bready[0]),
      .o_bid             (bid[0]),
      .o_bresp           (bresp[0]),
      .i_arvalid         (arvalid[0]),
      .o_arready         (arready[0]),
      .i_arid            (arid[0]),
      .i_araddr          (araddr[0]),
      .i_arlen           (arlen[0]),
      .i_arsize          (arsize[0]),
      .i_arburst         (arburst[0]),
      .i_arlock          (arlock[0]),
      .i_arcache         (arcache[0]),
      .i_arprot          (arprot[0]),
      .o_rvalid          (rvalid[0]),
      .i_rready          (rready[0]),
      .o_rid             (rid[0]),
      .o_rdata           (rdata[0]),
      .o_rresp           (rresp[0]),
      .o_rlast           (rlast[0])
  );

  tb_axi_mem #(
      .MANAGER(1)
  ) u_mem1 (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_latency_min     (latency_min),
      .i_latency_max     (latency_max),
      .i_ready_percent   (ready_percent),
      .i_response_percent(response_percent),
      .i_error_one_in    (error_one_in),
      .i_awvalid         (awvalid[1]),
      .o_awready         (awready[1]),
      .i_awid            (awid[1]),
      .i_awaddr          (awaddr[1]),
      .i_awlen           (awlen[1]),
      .i_awsize          (awsize[1]),
      .i_awburst         (awburst[1]),
      .i_awlock          (awlock[1]),
      .i_awcache         (awcache[1]),
      .i_awprot          (awprot[1]),
      .i_wvalid          (wvalid[1]),
      .o_wready          (wready[1]),
      .i_wdata           (wdata[1]),
      .i_wstrb           (wstrb[1]),
      .i_wlast           (wlast[1]),
      .o_bvalid          (bvalid[1]),
      .i_bready          (bready[1]),
      .o_bid             (bid[1]),
      .o_bresp           (bresp[1]),
      .i_arvalid         (arvalid[1]),
      .o_arready         (arready[1]),
      .i_arid            (arid[1]),
      .i_araddr          (araddr[1]),
      .i_arlen           (arlen[1]),
      .i_arsize          (arsize[1]),
      .i_arburst         (arburst[1]),
      .i_arlock          (arlock[1]),
      .i_arcache         (arcache[1]),
      .i_arprot          (arprot[1]),
      .o_rvalid          (rvalid[1]),
      .i_rready          (rready[1]),
      .o_rid             (rid[1]),
      .o_rdata           (rdata[1]),
      .o_rresp           (rresp[1]),
      .o_rlast           (rlast[1])
  );

  // Requests wait in the port's input skid buffers, so the grant is the handshake behind them
  logic     [READ_STREAMS-1:0] rd_grant_valid;
  logic     [READ_STREAMS-1:0] rd_grant_ready;
  mem_req_t [READ_STREAMS-1:0] rd_grant;
  logic     [ WRITE_LANES-1:0] wr_grant_valid;
  logic     [ WRITE_LANES-1:0] wr_grant_ready;
  mem_wreq_t [WRITE_LANES-1:0] wr_grant;

  assign rd_grant_valid = u_dut.rd_req_valid;
  assign rd_grant_ready = u_dut.rd_req_ready;
  assign rd_grant = u_dut.rd_req;
  assign wr_grant_valid = u_dut.wr_req_valid;
  assign wr_grant_ready = u_dut.wr_req_ready;
  assign wr_grant = u_dut.wr_req;

  // Expected behaviour, written from the specification
  exp_request_t exp_ar[READ_STREAMS][2][$];
  exp_request_t exp_aw[WRITE_STREAMS][2][$];
  exp_beat_t exp_read[READ_STREAMS][$];
  write_t write_queue[WRITE_LANES][$];
  write_t write_taken[WRITE_LANES][$];
  mem_wdata_t write_beats[WRITE_LANES][$];
  write_t write_outstanding[WRITE_STREAMS][int unsigned];
  bit word_busy[longint unsigned];
  logic [255:0] exp_mem[longint unsigned];
  logic [31:0] exp_error[$];
  longint exp_error_cycle[$];

  // Figures
  longint read_bursts[READ_STREAMS];
  longint read_beats[READ_STREAMS];
  longint write_bursts[WRITE_LANES];
  int unsigned data_waiting[2];
  bit aw_store_order[2][$];
  int unsigned store_ahead_max;
  int unsigned store_places[2];
  int unsigned store_places_max;
  bit b_store_first[2][$];
  int unsigned first_places[2];
  longint stores_beside_flush;
  int unsigned flush_out[2];

  // Store places as the specification counts them: from the AW handshake through the clock
  // after the B handshake. Over 12 counts only up to the pass's last list write AW.
  int unsigned places_held[2];
  bit store_b_late[2][2];
  bit strip_list_seen;
  bit strip_pass_over;
  int unsigned places_over[2];
  int unsigned strip_passes;
  int unsigned strip_passes_over;
  int unsigned places_at_first_list_max;
  int unsigned places_at_start_max;
  bit strip_binning_q;

  function automatic bit pending_flush(int unsigned m);
    return flush_out[m] != 0;
  endfunction
  longint firsts_beside_flush;
  longint latency_sum[READ_STREAMS];
  longint latency_max_seen[READ_STREAMS];
  longint wait_cycles[STREAMS];
  longint wait_max[STREAMS];
  longint wait_now[STREAMS];
  int unsigned others_granted[READ_STREAMS];
  int unsigned others_granted_max[READ_STREAMS];
  longint error_pulses;
  longint window_start;
  longint window_read_beats;
  longint window_write_beats;
  longint acks;
  longint phase_bursts[3][READ_STREAMS];

  function automatic logic [3:0] default_qos(int unsigned index);
    case (index)
      0: return QOS_CMD;
      1: return QOS_LIST;
      2: return QOS_LOAD;
      3: return QOS_BIN;
      4: return QOS_FLUSH;
      default: return QOS_STORE;
    endcase
  endfunction

  // QoS of a register nibble: 0 ID 0, 1 ID 1, 2 ID 2, 3 ID 8, 4 ID 9, 5 ID 10
  // The port registers its QoS choice, so a grant carries the QOS register of the clock before
  logic [23:0] qos_q;
  logic [ 5:0] qos_override_q;

  always @(posedge i_clk) begin
    qos_q <= qos;
    qos_override_q <= qos_override;
  end

  function automatic logic [3:0] expected_qos(int unsigned index);
    return qos_override_q[index] ? qos_q[4*index+:4] : default_qos(index);
  endfunction

  function automatic void fail(string what);
    failures++;
    $display("ERROR: cycle %0d: %s", cycle, what);
  endfunction

  function automatic logic [255:0] model_word(addr_t addr);
    longint unsigned key;
    key = longint'(addr >> 5);
    if (addr[8] == 1'b0) return u_mem0.mem.exists(key) ? u_mem0.mem[key] : fill_pattern(addr);
    return u_mem1.mem.exists(key) ? u_mem1.mem[key] : fill_pattern(addr);
  endfunction

  function automatic logic [255:0] expected_word(addr_t addr);
    longint unsigned key;
    key = longint'(addr >> 5);
    return exp_mem.exists(key) ? exp_mem[key] : fill_pattern(addr);
  endfunction

  // Legal burst inside one granule, optionally on manager 0 only
  function automatic mem_req_t random_burst(addr_t base, int unsigned window_words);
    mem_req_t request;
    int unsigned room;
    request.addr = base + addr_t'($urandom_range(window_words - 1, 0)) * 32;
    if (one_manager) request.addr[8] = 1'b0;
    room = 7 - 32'(request.addr[7:5]);
    if (room > max_beats_m1) room = max_beats_m1;
    request.beats_m1 = 3'($urandom_range(room, 0));
    return request;
  endfunction

  function automatic addr_t read_base(int unsigned stream);
    return 40'h00_0000_0000 + (addr_t'(stream) << 24);
  endfunction

  function automatic addr_t write_base(int unsigned client);
    return 40'h10_0000_0000 + (addr_t'(client) << 24);
  endfunction

  // Client of a write lane: bin for the first two, store for the others
  function automatic int unsigned lane_client(int unsigned lane);
    return (lane >= WRITE_STREAMS) ? 1 : 0;
  endfunction

  // Create a write whose words and tag are not in flight
  function automatic bit new_write(int unsigned lane);
    write_t write;
    mem_req_t burst;
    bit tag_used[256];
    int unsigned tag;
    int unsigned client;
    client = lane_client(lane);
    for (int attempt = 0; attempt < 4; attempt++) begin
      bit clash;
      burst = random_burst(write_base(client), 2048);
      // A bin lane carries bursts of its own manager only
      if (client == 0) burst.addr[8] = 1'(lane);
      clash = 1'b0;
      for (int b = 0; b <= int'(burst.beats_m1); b++) begin
        if (word_busy.exists(longint'((burst.addr + addr_t'(32 * b)) >> 5))) clash = 1'b1;
      end
      if (!clash) begin
        for (int l = 0; l < WRITE_LANES; l++) begin
          if (lane_client(l) == client) begin
            foreach (write_queue[l][i]) tag_used[write_queue[l][i].request.tag] = 1'b1;
            foreach (write_taken[l][i]) tag_used[write_taken[l][i].request.tag] = 1'b1;
          end
        end
        foreach (write_outstanding[client][t]) tag_used[t] = 1'b1;
        do tag = $urandom_range(255, 0); while (tag_used[tag]);
        write.request.addr = burst.addr;
        write.request.beats_m1 = burst.beats_m1;
        write.request.urgent = (client == 0) ? ($urandom_range(3, 0) == 0) : ($urandom_range(7, 0) == 0);
        write.request.tag = 8'(tag);
        for (int b = 0; b < 8; b++) begin
          for (int w = 0; w < 8; w++) write.data[b][32*w+:32] = $urandom;
          write.strb[b] = ($urandom_range(3, 0) == 0) ? $urandom : 32'hFFFF_FFFF;
        end
        for (int b = 0; b <= int'(burst.beats_m1); b++) begin
          mem_wdata_t beat;
          word_busy[longint'((burst.addr+addr_t'(32*b))>>5)] = 1'b1;
          beat.data = write.data[b];
          beat.strb = write.strb[b];
          beat.last = (b == int'(burst.beats_m1));
          write_beats[lane].push_back(beat);
        end
        write_queue[lane].push_back(write);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void clear_expectations();
    for (int s = 0; s < READ_STREAMS; s++) begin
      exp_read[s].delete();
      for (int m = 0; m < 2; m++) exp_ar[s][m].delete();
    end
    for (int l = 0; l < WRITE_LANES; l++) begin
      write_queue[l].delete();
      write_taken[l].delete();
      write_beats[l].delete();
    end
    for (int c = 0; c < WRITE_STREAMS; c++) begin
      write_outstanding[c].delete();
      for (int m = 0; m < 2; m++) exp_aw[c][m].delete();
    end
    word_busy.delete();
    exp_mem.delete();
    exp_error.delete();
    exp_error_cycle.delete();
    for (int s = 0; s < STREAMS; s++) wait_now[s] = 0;
  endfunction

  function automatic int unsigned in_flight();
    int unsigned count;
    count = exp_error.size();
    for (int s = 0; s < READ_STREAMS; s++) count += exp_read[s].size();
    for (int l = 0; l < WRITE_LANES; l++)
      count += write_queue[l].size() + write_taken[l].size() + write_beats[l].size();
    for (int c = 0; c < WRITE_STREAMS; c++) count += write_outstanding[c].size();
    return count;
  endfunction

  // Compare an address handshake with the oldest expected one of its stream
  function automatic void check_address(string channel, int unsigned manager, bit present,
                                        exp_request_t expect_request, axi_id_t id, addr_t addr,
                                        logic [7:0] len, logic [3:0] qos_seen);
    if (!present) begin
      fail($sformatf("%s on manager %0d with ID %0d and nothing requested", channel, manager, id));
    end else if (id != expect_request.id || addr != expect_request.addr
        || len != 8'(expect_request.beats_m1) || qos_seen != expect_request.qos) begin
      fail($sformatf(
           "%s on manager %0d: id %0d addr %h len %0d qos %0d, expected id %0d addr %h len %0d qos %0d",
           channel,
           manager,
           id,
           addr,
           len,
           qos_seen,
           expect_request.id,
           expect_request.addr,
           expect_request.beats_m1,
           expect_request.qos
           ));
    end
  endfunction

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // Clients, monitors and checks, one clock at a time
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end

    if (!i_rst_n) begin
      clear_expectations();
      data_waiting  = '{default: 0};
      store_places  = '{default: 0};
      first_places  = '{default: 0};
      flush_out     = '{default: 0};
      places_held   = '{default: 0};
      places_over   = '{default: 0};
      store_b_late  = '{default: 0};
      strip_list_seen = 1'b0;
      for (int m = 0; m < 2; m++) begin
        aw_store_order[m].delete();
        b_store_first[m].delete();
      end
      rd_req_valid  <= '0;
      rd_data_ready <= '0;
      wr_req_valid  <= '0;
      wr_data_valid <= '0;
      if (reset_cycles_left > 1) begin
        reset_cycles_left <= reset_cycles_left - 1;
      end else if (reset_cycles_left == 1) begin
        // Leave reset with a request waiting in the very first clock
        reset_cycles_left <= 0;
        i_rst_n <= 1'b1;
        first_access <= 1'b1;
        rd_req_valid <= 3'b001;
        rd_req[0] <= random_burst(read_base(0), 4096);
        rd_data_ready <= '1;
      end
    end else begin
      if (first_access) begin
        first_access <= 1'b0;
        if (!rd_req_ready[0]) fail("request not accepted in the first clock after reset");
      end
      // The clock after the last reset edge still counts as reset for RREADY and BREADY
      if (!reset_edge_seen && (rready != 2'b11 || bready != 2'b11))
        fail("RREADY or BREADY low outside reset");

      // Read clients
      for (int s = 0; s < READ_STREAMS; s++) begin
        if (rd_grant_valid[s] && rd_grant_ready[s]) begin
          exp_request_t expect_request;
          expect_request.addr = rd_grant[s].addr;
          expect_request.beats_m1 = rd_grant[s].beats_m1;
          expect_request.id = axi_id_t'(s);
          expect_request.qos = expected_qos(s);
          exp_ar[s][rd_grant[s].addr[8]].push_back(expect_request);
          for (int b = 0; b <= int'(rd_grant[s].beats_m1); b++) begin
            exp_beat_t beat;
            beat.addr   = rd_grant[s].addr + addr_t'(32 * b);
            beat.last   = (b == int'(rd_grant[s].beats_m1));
            beat.error  = error_resp(rd_grant[s].addr, error_one_in) [1];
            beat.issued = (b == 0) ? cycle : -1;
            exp_read[s].push_back(beat);
          end
          read_bursts[s]++;
          if (wait_now[s] > wait_max[s]) wait_max[s] = wait_now[s];
          wait_now[s] = 0;
          if (others_granted[s] > others_granted_max[s]) others_granted_max[s] = others_granted[s];
          others_granted[s] = 0;
          for (int o = 0; o < READ_STREAMS; o++) begin
            if (o != s && rd_grant_valid[o] && !rd_grant_ready[o] && rd_grant[o].addr[8] == rd_grant[s].addr[8])
              others_granted[o]++;
          end
        end else if (rd_grant_valid[s]) begin
          wait_now[s]++;
          wait_cycles[s]++;
        end
        if (!rd_req_valid[s] || rd_req_ready[s]) begin
          if (traffic_on && $urandom_range(99, 0) < request_percent[s]) begin
            rd_req_valid[s] <= 1'b1;
            rd_req[s] <= random_burst(read_base(s), 1 << 16);
          end else begin
            rd_req_valid[s] <= 1'b0;
          end
        end

        if (rd_data_valid[s] && rd_data_ready[s]) begin
          if (exp_read[s].size() == 0) begin
            fail($sformatf("stream %0d returned data with nothing outstanding", s));
          end else begin
            exp_beat_t beat;
            beat = exp_read[s].pop_front();
            read_beats[s]++;
            window_read_beats++;
            if (beat.issued >= 0) begin
              latency_sum[s] += cycle - beat.issued;
              if (cycle - beat.issued > latency_max_seen[s])
                latency_max_seen[s] = cycle - beat.issued;
            end
            if (rd_data[s].data != fill_pattern(
                    beat.addr
                ) || rd_data[s].last != beat.last || rd_data[s].error != beat.error) begin
              fail($sformatf(
                   "stream %0d beat at %h: last %0d error %0d, expected last %0d error %0d%s",
                   s,
                   beat.addr,
                   rd_data[s].last,
                   rd_data[s].error,
                   beat.last,
                   beat.error,
                   (rd_data[s].data != fill_pattern(
                       beat.addr
                   )) ? ", wrong data" : ""
                   ));
            end
          end
        end
        rd_data_ready[s] <= ($urandom_range(99, 0) < data_ready_percent);
      end

      // Write lanes
      for (int l = 0; l < WRITE_LANES; l++) begin
        int unsigned c;
        c = lane_client(l);
        if (wr_req_valid[l] && wr_req_ready[l]) write_taken[l].push_back(write_queue[l].pop_front());
        if (wr_grant_valid[l] && wr_grant_ready[l]) begin
          write_t write;
          exp_request_t expect_request;
          write = write_taken[l].pop_front();
          expect_request.addr = write.request.addr;
          expect_request.beats_m1 = write.request.beats_m1;
          expect_request.id = (c == 1) ? AXI_ID_STORE : (write.request.urgent ? AXI_ID_FLUSH : AXI_ID_BIN);
          expect_request.qos = expected_qos((c == 1) ? 5 : (write.request.urgent ? 4 : 3));
          expect_request.first = (c == 1) && write.request.urgent;
          // Check the store rules at the grant: no older store burst while a flush waits on
          // its manager, and a first burst there only into a free kept place
          if (c == 1) begin
            int unsigned m;
            m = int'(write.request.addr[8]);
            if (wr_grant_valid[m] && wr_grant[m].urgent) begin
              if (!write.request.urgent)
                fail($sformatf("manager %0d: store burst granted while a flush write waits", m));
              else if (first_places[m] >= 2)
                fail($sformatf("manager %0d: first store burst granted beside a flush with %0d kept places taken",
                               m, first_places[m]));
              if (write.request.urgent) firsts_beside_flush++;
            end else if (strip_binning && wr_grant_valid[m] && !write.request.urgent) begin
              fail($sformatf("manager %0d: older store burst granted while a list write waits in strip binning", m));
            end else if (pending_flush(m)) begin
              stores_beside_flush++;
            end
            if (write.request.urgent) first_places[m]++;
            b_store_first[m].push_back(write.request.urgent);
          end
          exp_aw[c][write.request.addr[8]].push_back(expect_request);
          write_outstanding[c][write.request.tag] = write;
          write_bursts[l]++;
          if (wait_now[3+c] > wait_max[3+c]) wait_max[3+c] = wait_now[3+c];
          wait_now[3+c] = 0;
        end else if (wr_grant_valid[l]) begin
          wait_now[3+c]++;
          wait_cycles[3+c]++;
        end
        if (traffic_on && write_queue[l].size() < 4 && $urandom_range(
                99, 0
            ) < request_percent[3+c]) begin
          void'(new_write(l));
        end
        if (!wr_req_valid[l] || wr_req_ready[l]) begin
          if (write_queue[l].size() != 0 && $urandom_range(99, 0) < 80) begin
            wr_req_valid[l] <= 1'b1;
            wr_req[l] <= write_queue[l][0].request;
          end else begin
            wr_req_valid[l] <= 1'b0;
          end
        end

        if (wr_data_valid[l] && wr_data_ready[l]) begin
          void'(write_beats[l].pop_front());
          window_write_beats++;
        end
        if (!wr_data_valid[l] || wr_data_ready[l]) begin
          if (write_beats[l].size() != 0 && $urandom_range(99, 0) < data_valid_percent) begin
            wr_data_valid[l] <= 1'b1;
            wr_data[l] <= write_beats[l][0];
          end else begin
            wr_data_valid[l] <= 1'b0;
          end
        end
      end

      // Write clients
      for (int c = 0; c < WRITE_STREAMS; c++) begin
        // An acknowledged write is in memory
        if (wr_ack_valid[c]) begin
          int unsigned tag;
          tag = 32'(wr_ack_tag[c]);
          acks++;
          if (!write_outstanding[c].exists(tag)) begin
            fail($sformatf("client %0d acknowledged tag %0d that is not outstanding", c, tag));
          end else begin
            write_t write;
            write = write_outstanding[c][tag];
            write_outstanding[c].delete(tag);
            for (int b = 0; b <= int'(write.request.beats_m1); b++) begin
              addr_t addr;
              logic [255:0] word;
              addr = write.request.addr + addr_t'(32 * b);
              word = expected_word(addr);
              for (int k = 0; k < 32; k++) begin
                if (write.strb[b][k]) word[8*k+:8] = write.data[b][8*k+:8];
              end
              exp_mem[longint'(addr>>5)] = word;
              word_busy.delete(longint'(addr >> 5));
              if (model_word(addr) != word)
                fail($sformatf("client %0d tag %0d: memory at %h differs", c, tag, addr));
            end
          end
        end
      end

      // Address channels against the requests
      for (int m = 0; m < 2; m++) begin
        if (arvalid[m] && arready[m]) begin
          exp_request_t expect_request;
          bit present;
          present = 1'b0;
          if (arid[m] <= 2 && exp_ar[arid[m]][m].size() != 0) begin
            expect_request = exp_ar[arid[m]][m].pop_front();
            present = 1'b1;
          end
          check_address("AR", m, present, expect_request, arid[m], araddr[m], arlen[m], arqos[m]);
        end
        // An older tile store burst is presented only while at most eight store beats of its
        // manager wait to be sent, counted from the AW handshake to the W handshake, plus the
        // beat in the W register. A first burst is not held back.
        if (awvalid[m] && awready[m] && awid[m] == AXI_ID_STORE && exp_aw[1][m].size() != 0 &&
            !exp_aw[1][m][0].first) begin
          if (data_waiting[m] > store_ahead_max) store_ahead_max = data_waiting[m];
          if (data_waiting[m] > 9)
            fail($sformatf("manager %0d: store burst presented with %0d store beats waiting to be sent",
                           m, data_waiting[m]));
        end
        if (wvalid[m] && wready[m] && aw_store_order[m].size() != 0) begin
          if (aw_store_order[m][0]) data_waiting[m]--;
          if (wlast[m]) void'(aw_store_order[m].pop_front());
        end
        if (awvalid[m] && awready[m]) begin
          aw_store_order[m].push_back(awid[m] == AXI_ID_STORE);
          if (awid[m] == AXI_ID_STORE) data_waiting[m] += int'(awlen[m]) + 1;
        end

        // Store places in strip binning, from the AW handshake to the B handshake
        if (awvalid[m] && awready[m] && awid[m] == AXI_ID_STORE) begin
          store_places[m]++;
          if (store_places[m] > store_places_max) store_places_max = store_places[m];
          if (strip_binning && store_places[m] > 12)
            fail($sformatf("manager %0d: %0d store bursts outstanding in strip binning", m, store_places[m]));
        end
        if (awvalid[m] && awready[m] && awid[m] == AXI_ID_FLUSH) flush_out[m]++;
        if (bvalid[m] && bready[m] && bid[m] == AXI_ID_FLUSH && flush_out[m] != 0) flush_out[m]--;
        if (bvalid[m] && bready[m] && bid[m] == AXI_ID_STORE) begin
          if (store_places[m] != 0) store_places[m]--;
          if (b_store_first[m].size() != 0 && b_store_first[m].pop_front()) first_places[m]--;
        end
        if (awvalid[m] && awready[m]) begin
          exp_request_t expect_request;
          bit present;
          int unsigned client;
          client  = (awid[m] == AXI_ID_STORE) ? 1 : 0;
          present = 1'b0;
          if ((awid[m] == AXI_ID_BIN || awid[m] == AXI_ID_FLUSH || awid[m] == AXI_ID_STORE)
              && exp_aw[client][m].size() != 0) begin
            expect_request = exp_aw[client][m].pop_front();
            present = 1'b1;
          end
          check_address("AW", m, present, expect_request, awid[m], awaddr[m], awlen[m], awqos[m]);
        end
      end

      // Store places of each manager between a strip pass's first and last list write
      for (int m = 0; m < 2; m++) begin
        if (awvalid[m] && awready[m] && awid[m] == AXI_ID_STORE) places_held[m]++;
        if (store_b_late[m][1] && places_held[m] != 0) places_held[m]--;
        store_b_late[m][1] = store_b_late[m][0];
        store_b_late[m][0] = bvalid[m] && bready[m] && bid[m] == AXI_ID_STORE;
      end
      if (strip_binning && !strip_binning_q) begin
        if (places_held[0] > places_at_start_max) places_at_start_max = places_held[0];
        if (places_held[1] > places_at_start_max) places_at_start_max = places_held[1];
      end
      strip_binning_q = strip_binning;
      if (!strip_binning) begin
        strip_list_seen = 1'b0;
        strip_pass_over = 1'b0;
        places_over = '{default: 0};
      end else begin
        bit list_aw;
        list_aw = 1'b0;
        for (int m = 0; m < 2; m++)
          if (awvalid[m] && awready[m] && (awid[m] == AXI_ID_BIN || awid[m] == AXI_ID_FLUSH)) list_aw = 1'b1;
        if (list_aw && !strip_list_seen) begin
          strip_list_seen = 1'b1;
          strip_passes++;
          if (places_held[0] > places_at_first_list_max) places_at_first_list_max = places_held[0];
          if (places_held[1] > places_at_first_list_max) places_at_first_list_max = places_held[1];
        end
        for (int m = 0; m < 2; m++) begin
          if (strip_list_seen && places_held[m] > 12 && places_held[m] > places_over[m])
            places_over[m] = places_held[m];
          if (list_aw && places_over[m] != 0) begin
            if (!strip_pass_over) strip_passes_over++;
            strip_pass_over = 1'b1;
            fail($sformatf("manager %0d: stores held %0d places before a list write AW of a strip pass",
                           m, places_over[m]));
            places_over[m] = 0;
          end
        end
      end

      // One error report per clock with an error response, manager 0 and reads first.
      // Write streams use the specification's codes: binning 3, tile store 4, flush 5.
      begin
        logic [31:0] info;
        logic [2:0] write_code;
        info = '0;
        for (int m = 1; m >= 0; m--) begin
          case (bid[m])
            AXI_ID_STORE: write_code = 3'd4;
            AXI_ID_FLUSH: write_code = 3'd5;
            default:      write_code = 3'd3;
          endcase
          if (bvalid[m] && bready[m] && bresp[m][1])
            info = {1'b1, 13'd0, bresp[m], 7'd0, 1'(m), 5'd0, write_code};
          if (rvalid[m] && rready[m] && rresp[m][1])
            info = {1'b1, 13'd0, rresp[m], 7'd0, 1'(m), 5'd0, 3'(rid[m])};
        end
        if (info[31]) begin
          exp_error.push_back(info);
          exp_error_cycle.push_back(cycle);
        end
      end
      // The pulse follows the response in the next clock, so that STATUS.ABORTING can show the
      // abort from the clock after the handshake
      if (bus_error) begin
        error_pulses++;
        if (exp_error.size() == 0)
          fail($sformatf("bus error pulse with info %h and no error response", error_info));
        else if (exp_error[0] != error_info)
          fail($sformatf("error info %h, expected %h", error_info, exp_error[0]));
        else if (cycle != exp_error_cycle[0] + 1)
          fail($sformatf("bus error pulse %0d clocks after its response, expected 1", cycle - exp_error_cycle[0]));
        if (exp_error.size() != 0) begin
          void'(exp_error.pop_front());
          void'(exp_error_cycle.pop_front());
        end
      end

      if (mid_reset) begin
        mid_reset <= 1'b0;
        i_rst_n <= 1'b0;
        reset_cycles_left <= 6;
      end
    end
  end

  // Outputs stay low after a clock edge in reset
  always @(posedge i_clk) reset_edge_seen <= !i_rst_n;

  always @(negedge i_clk) begin
    if (!i_rst_n && reset_edge_seen) begin
      if (|{awvalid, wvalid, arvalid, bready, rready, rd_req_ready, rd_data_valid, wr_req_ready,
            wr_data_ready, wr_ack_valid, bus_error})
        fail("a valid or ready output is high in reset");
    end
  end

  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge i_clk);
  endtask

  // Vary QoS values and override bits while traffic runs
  task automatic shuffle_qos();
    qos <= $urandom;
    qos_override <= 6'($urandom);
  endtask

  task automatic report();
    $display("figures (%s, latency %0d..%0d, ready %0d%%, response %0d%%):", mode, latency_min,
             latency_max, ready_percent, response_percent);
    for (int s = 0; s < READ_STREAMS; s++) begin
      $display(
          "  read stream %0d: %0d bursts, %0d beats, mean latency %0.1f, max latency %0d, mean wait %0.2f, max wait %0d cycles, max other grants while waiting %0d",
          s, read_bursts[s], read_beats[s],
          (read_bursts[s] != 0) ? real'(latency_sum[s]) / real'(read_bursts[s]) : 0.0,
          latency_max_seen[s],
          (read_bursts[s] != 0) ? real'(wait_cycles[s]) / real'(read_bursts[s]) : 0.0, wait_max[s],
          others_granted_max[s]);
    end
    for (int l = 0; l < WRITE_LANES; l++) begin
      $display("  write lane %0d (%s): %0d bursts, max wait %0d cycles", l, (lane_client(l
               ) == 1) ? "store" : "bin", write_bursts[l], wait_max[3+lane_client(l)]);
    end
    $display("  older store bursts presented with up to %0d store beats of their manager waiting to be sent",
             store_ahead_max);
    $display("  store bursts outstanding on one manager: up to %0d (strip binning %0d)", store_places_max,
             strip_binning);
    if (mode == "strip_passes")
      $display("  strip passes with list writes: %0d, %0d of them with over 12 store places, up to %0d places held at a pass start and %0d at a first list write",
               strip_passes, strip_passes_over, places_at_start_max, places_at_first_list_max);
    $display("  first store bursts granted beside a waiting flush: %0d, store bursts granted with flush writes in flight: %0d",
             firsts_beside_flush, stores_beside_flush);
    $display(
        "  acknowledgements %0d, error pulses %0d, memory reorders %0d/%0d, max outstanding reads %0d/%0d writes %0d/%0d",
        acks, error_pulses, u_mem0.reorders, u_mem1.reorders, u_mem0.max_read_outstanding,
        u_mem1.max_read_outstanding, u_mem0.max_write_outstanding, u_mem1.max_write_outstanding);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "mem_port";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 40000;
    if (!$value$plusargs("strip_binning=%d", strip_binning)) strip_binning = 1'b0;
    seed = seed_hash(seed_name);
    void'($urandom(seed));
    $display("mem_port test: mode %s, seed %s (%0d)", mode, seed_name, seed);

    latency_min = 10;
    latency_max = 150;
    ready_percent = 70;
    response_percent = 80;
    error_one_in = 0;
    data_ready_percent = 80;
    data_valid_percent = 85;
    max_beats_m1 = 7;
    one_manager = 1'b0;
    for (int s = 0; s < STREAMS; s++) request_percent[s] = 30;
    if (mode == "errors") begin
      error_one_in = 13;
    end else if (mode == "qos") begin
      latency_min = 8;
      latency_max = 16;
      ready_percent = 100;
      response_percent = 100;
      data_ready_percent = 100;
      max_beats_m1 = 0;
      one_manager = 1'b1;
      for (int s = 0; s < STREAMS; s++) request_percent[s] = (s < READ_STREAMS) ? 100 : 0;
    end else if (mode == "strip_passes") begin
      // Stores on every clock and a long round trip, so that they fill all 16 places between passes
      latency_min = 100;
      latency_max = 200;
      request_percent[4] = 100;
    end else if (mode == "throughput") begin
      latency_min = 100;
      latency_max = 100;
      ready_percent = 100;
      response_percent = 100;
      data_ready_percent = 100;
      data_valid_percent = 100;
      for (int s = 0; s < STREAMS; s++) request_percent[s] = 100;
    end

    for (int s = 0; s < READ_STREAMS; s++) begin
      read_bursts[s] = 0;
      read_beats[s] = 0;
      latency_sum[s] = 0;
      latency_max_seen[s] = 0;
      others_granted[s] = 0;
      others_granted_max[s] = 0;
    end
    for (int s = 0; s < STREAMS; s++) begin
      wait_cycles[s] = 0;
      wait_max[s] = 0;
      wait_now[s] = 0;
    end
    for (int l = 0; l < WRITE_LANES; l++) write_bursts[l] = 0;
    error_pulses = 0;
    window_start = 0;
    window_read_beats = 0;
    window_write_beats = 0;
    acks = 0;
    qos = 24'h4C_0480;
    qos_override = '0;
    cycle = 0;
    failures = 0;
    traffic_on = 1'b0;
    mid_reset = 1'b0;
    first_access = 1'b0;
    i_rst_n = 1'b0;
    reset_cycles_left = 4;

    // Reset, then the first access, then traffic
    wait (i_rst_n === 1'b1);
    run_cycles(2);
    traffic_on = 1'b1;
    $display("cycle %0d: traffic on", cycle);

    // Strip passes with frame binning between them
    if (mode == "strip_passes") begin
      strip_binning = 1'b0;
      fork
        while (traffic_on) begin
          run_cycles($urandom_range(2000, 600));
          strip_binning <= !strip_binning;
        end
      join_none
    end

    if (mode == "throughput") begin
      run_cycles(2000);
      window_start = cycle;
      window_read_beats = 0;
      window_write_beats = 0;
      run_cycles(traffic_cycles);
      $display(
          "throughput at %0d-cycle latency: %0.3f read beats and %0.3f write beats per clock over both managers (%0d cycles)",
          latency_min, real'(window_read_beats) / real'(cycle - window_start),
          real'(window_write_beats) / real'(cycle - window_start), cycle - window_start);
      if (real'(window_read_beats) / real'(cycle - window_start) < 1.0)
        bkn_tb_pkg::target_miss("read_rate", "read throughput below one beat per clock with three streams on two managers");
    end else if (mode == "qos") begin
      // Every read stream busy on one manager, then list idle, then all busy against the outstanding limit
      for (int phase = 0; phase < 3; phase++) begin
        longint start[READ_STREAMS];
        for (int s = 0; s < READ_STREAMS; s++) start[s] = read_bursts[s];
        if (phase == 1) request_percent[1] = 0;
        if (phase == 2) begin
          request_percent[1] = 100;
          latency_min = 100;
          latency_max = 100;
        end
        run_cycles(traffic_cycles / 3);
        for (int s = 0; s < READ_STREAMS; s++) phase_bursts[phase][s] = read_bursts[s] - start[s];
        $display("cycle %0d: QoS phase %0d grants cmd %0d, list %0d, load %0d", cycle, phase,
                 phase_bursts[phase][0], phase_bursts[phase][1], phase_bursts[phase][2]);
      end
    end else begin
      for (int i = 0; i < 8; i++) begin
        run_cycles(traffic_cycles / 8);
        shuffle_qos();
        $display("cycle %0d: %0d bursts read, %0d written, %0d acknowledged, %0d failures", cycle,
                 read_bursts[0] + read_bursts[1] + read_bursts[2],
                 write_bursts[0] + write_bursts[1] + write_bursts[2] + write_bursts[3], acks, failures);
        if (i == 3) begin
          mid_reset = 1'b1;
          $display("cycle %0d: reset in the middle of traffic", cycle);
          wait (i_rst_n === 1'b0);
          wait (i_rst_n === 1'b1);
          run_cycles(2);
          $display("cycle %0d: out of reset", cycle);
        end
      end
    end

    // Drain and compare memory
    traffic_on = 1'b0;
    for (int i = 0; i < DRAIN_CYCLES && in_flight() != 0; i++) run_cycles(1);
    run_cycles(300);
    if (in_flight() != 0)
      fail($sformatf("%0d transactions still in flight after draining", in_flight()));
    foreach (exp_mem[key]) begin
      if (model_word(addr_t'(key << 5)) != exp_mem[key])
        fail($sformatf("final memory differs at %h", key << 5));
    end
    $display("checked %0d written words in the final memory", exp_mem.size());

    report();
    if (u_mem0.protocol_errors + u_mem1.protocol_errors != 0)
      fail($sformatf("%0d AXI protocol errors", u_mem0.protocol_errors + u_mem1.protocol_errors));
    if (mode == "qos") begin
      for (int s = 0; s < READ_STREAMS; s++) begin
        if (others_granted_max[s] > WAIT_BOUND)
          fail($sformatf(
               "stream %0d waited %0d grants, bound %0d", s, others_granted_max[s], WAIT_BOUND));
      end
      if (!(phase_bursts[0][1] > phase_bursts[0][2] && phase_bursts[0][1] > phase_bursts[0][0]))
        fail("with every stream busy, list (QoS 8) did not take the largest share");
      if (!(phase_bursts[2][1] > phase_bursts[2][2] && phase_bursts[2][1] > phase_bursts[2][0]))
        fail("at the outstanding limit, list (QoS 8) did not take the largest share");
      if (!(phase_bursts[1][2] > phase_bursts[1][0]))
        fail("with list idle, load (QoS 4) did not take a larger share than cmd (QoS 0)");
    end
    if (mode == "errors" && error_pulses == 0) fail("no error was injected");
    if (mode == "strip_passes" && places_at_start_max <= 12)
      fail($sformatf("no strip pass started with over 12 store places held (up to %0d)", places_at_start_max));
    if (read_bursts[0] == 0 || read_bursts[1] == 0 || read_bursts[2] == 0)
      fail("a read stream moved no data");
    for (int l = 0; l < WRITE_LANES; l++) begin
      if (mode != "qos" && write_bursts[l] == 0) fail($sformatf("write lane %0d moved no data", l));
    end

    if (failures == 0) begin
      bkn_tb_pkg::finish_test();
    end else begin
      $display("TEST FAILED: %0d errors", failures);
      $fatal(1);
    end
  end

endmodule
