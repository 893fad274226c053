// AXI4 memory subordinate model

module bkn_tb_axi_mem
  import bkn_pkg::*;
#(
    parameter int unsigned MANAGER = 0
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_awvalid,
    output logic            o_awready,
    input  axi_id_t         i_awid,
    input  addr_t           i_awaddr,
    input  logic      [7:0] i_awlen,
    input  logic      [2:0] i_awsize,
    input  logic      [1:0] i_awburst,
    input  logic            i_awlock,
    input  logic      [3:0] i_awcache,
    input  logic      [2:0] i_awprot,
    input  logic      [3:0] i_awqos,
    input  logic            i_wvalid,
    output logic            o_wready,
    input  axi_data_t       i_wdata,
    input  axi_strb_t       i_wstrb,
    input  logic            i_wlast,
    output logic            o_bvalid,
    input  logic            i_bready,
    output axi_id_t         o_bid,
    output logic      [1:0] o_bresp,
    input  logic            i_arvalid,
    output logic            o_arready,
    input  axi_id_t         i_arid,
    input  addr_t           i_araddr,
    input  logic      [7:0] i_arlen,
    input  logic      [2:0] i_arsize,
    input  logic      [1:0] i_arburst,
    input  logic            i_arlock,
    input  logic      [3:0] i_arcache,
    input  logic      [2:0] i_arprot,
    input  logic      [3:0] i_arqos,
    output logic            o_rvalid,
    input  logic            i_rready,
    output axi_id_t         o_rid,
    output axi_data_t       o_rdata,
    output logic      [1:0] o_rresp,
    output logic            o_rlast
);

  import bkn_tb_pkg::*;

  typedef struct {
    axi_id_t         id;
    addr_t           addr;
    int unsigned     len;
    int unsigned     beat;
    logic [1:0]      resp;
    longint unsigned ready_cycle;
    longint unsigned request_cycle;
    longint unsigned serial;
  } burst_t;

  string name = $sformatf("m%0d_mem", MANAGER);

  // Settings, changed by the test at any time
  int unsigned latency_min = 20;
  int unsigned latency_max = 120;
  int unsigned ready_percent = 70;
  int unsigned gap_percent = 20;
  bit check_qos = 1;

  // B response latency after WLAST when not 0, otherwise the latency range above
  int unsigned write_latency = 0;
  logic [3:0] expected_qos[16];

  // Protocol violations are failures unless the test provokes them
  bit expect_violations = 0;
  int unsigned violations = 0;

  // Injected error responses, by stream ID or by address range
  typedef struct {
    bit          is_write;
    axi_id_t     id;
    logic [1:0]  resp;
    int unsigned count;
    bit          by_address;
    addr_t       low;
    addr_t       high;
  } injection_t;
  injection_t injections[$];
  int unsigned errors_sent = 0;

  // Figures
  longint unsigned cycle = 0;
  int unsigned write_bursts[16];
  int unsigned read_bursts[16];
  int unsigned write_beats = 0;
  int unsigned read_beats = 0;
  int unsigned reads_outstanding = 0;
  int unsigned writes_outstanding = 0;
  int unsigned max_reads_outstanding = 0;
  int unsigned max_writes_outstanding = 0;
  int unsigned reordered_responses = 0;
  longint unsigned first_write_cycle[16];
  longint unsigned last_write_cycle[16];

  // Completed write bursts, kept while log_writes is set
  bit log_writes = 0;
  write_record_t write_log[$];

  // Transfers in progress
  burst_t write_data[$];
  burst_t write_response[$];
  burst_t read_request[$];
  burst_t read_active;
  bit read_busy = 0;
  burst_t write_active;

  // Previous cycle, for the stability rules
  logic previous_awvalid = 0;
  logic previous_awready = 0;
  logic previous_wvalid = 0;
  logic previous_wready = 0;
  logic previous_arvalid = 0;
  logic previous_arready = 0;
  logic [61:0] previous_aw;
  logic [61:0] previous_ar;
  logic [288:0] previous_w;

  random_source random;

  initial begin
    random = new({seed_name(), "/", name});
    reset_expected_qos();
    clear_figures();
  end

  function automatic void reset_expected_qos();
    foreach (expected_qos[i]) expected_qos[i] = 4'd0;
    expected_qos[AXI_ID_CMD]   = QOS_CMD;
    expected_qos[AXI_ID_LIST]  = QOS_LIST;
    expected_qos[AXI_ID_LOAD]  = QOS_LOAD;
    expected_qos[AXI_ID_BIN]   = QOS_BIN;
    expected_qos[AXI_ID_FLUSH] = QOS_FLUSH;
    expected_qos[AXI_ID_STORE] = QOS_STORE;
  endfunction

  function automatic void clear_figures();
    foreach (write_bursts[i]) begin
      write_bursts[i] = 0;
      read_bursts[i] = 0;
      first_write_cycle[i] = 0;
      last_write_cycle[i] = 0;
    end
    write_beats = 0;
    read_beats = 0;
    max_reads_outstanding = 0;
    max_writes_outstanding = 0;
    reordered_responses = 0;
  endfunction

  function automatic void inject(bit is_write, axi_id_t id, logic [1:0] resp, int unsigned count);
    injection_t injection;
    injection.is_write = is_write;
    injection.id = id;
    injection.resp = resp;
    injection.count = count;
    injection.by_address = 0;
    injection.low = '0;
    injection.high = '0;
    injections.push_back(injection);
  endfunction

  // Error responses for bursts that start in [low, high)
  function automatic void inject_range(bit is_write, addr_t low, addr_t high, logic [1:0] resp,
                                       int unsigned count);
    injection_t injection;
    injection.is_write = is_write;
    injection.id = '0;
    injection.resp = resp;
    injection.count = count;
    injection.by_address = 1;
    injection.low = low;
    injection.high = high;
    injections.push_back(injection);
  endfunction

  function automatic void violation(string message);
    violations++;
    if (expect_violations) note(name, {"expected violation: ", message});
    else fail(name, message);
  endfunction

  function automatic logic [1:0] response_for(bit is_write, axi_id_t id, addr_t addr);
    foreach (injections[i]) begin
      if (injections[i].is_write == is_write &&
          (injections[i].by_address ? (addr >= injections[i].low && addr < injections[i].high) :
                                      injections[i].id == id)) begin
        logic [1:0] resp = injections[i].resp;
        if (--injections[i].count == 0) injections.delete(i);
        errors_sent++;
        return resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  // Request rules shared by AW and AR
  function automatic void check_request(string channel, axi_id_t id, addr_t addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, logic lock,
                                        logic [3:0] cache, logic [2:0] prot, logic [3:0] qos);
    string what = $sformatf("%s id %0d addr 0x%010h len %0d", channel, id, addr, len);
    if (size != AXI_SIZE_32B) violation($sformatf("%s: AxSIZE %0d", what, size));
    if (burst != AXI_BURST_INCR) violation($sformatf("%s: AxBURST %0d", what, burst));
    if (len > AXI_MAX_BEATS - 1)
      violation($sformatf("%s: more than %0d beats", what, AXI_MAX_BEATS));
    if (addr[4:0] != 0) violation($sformatf("%s: address not 32-byte aligned", what));
    if ((addr[7:0] >> 5) + len > 7) violation($sformatf("%s: crosses a 256-byte boundary", what));
    if (addr[8] != MANAGER[0])
      violation($sformatf("%s: address bit 8 selects the other manager", what));
    if (lock != 1'b0) violation($sformatf("%s: AxLOCK set", what));
    if (cache != AXI_CACHE_NORMAL) violation($sformatf("%s: AxCACHE 0x%h", what, cache));
    if (prot != 3'b000) violation($sformatf("%s: AxPROT 0x%h", what, prot));
    if (check_qos && qos != expected_qos[id])
      violation($sformatf("%s: AxQOS %0d, expected %0d", what, qos, expected_qos[id]));
  endfunction

  function automatic void take_write_request();
    burst_t burst;
    check_request("AW", i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache,
                  i_awprot, i_awqos);
    if (i_awid != AXI_ID_BIN && i_awid != AXI_ID_FLUSH && i_awid != AXI_ID_STORE)
      violation($sformatf("AW with id %0d, which is not a write stream", i_awid));
    writes_outstanding++;
    if (writes_outstanding > AXI_WRITES_OUTSTANDING)
      violation($sformatf("%0d writes outstanding", writes_outstanding));
    if (writes_outstanding > max_writes_outstanding) max_writes_outstanding = writes_outstanding;
    burst.id = i_awid;
    burst.addr = i_awaddr;
    burst.len = i_awlen;
    burst.beat = 0;
    burst.resp = response_for(1, i_awid, i_awaddr);
    burst.request_cycle = cycle;
    burst.serial = write_issued(i_awaddr, i_awaddr + addr_t'(32 * (i_awlen + 1) - 1), MANAGER);
    write_bursts[i_awid]++;
    if (first_write_cycle[i_awid] == 0) first_write_cycle[i_awid] = cycle;
    last_write_cycle[i_awid] = cycle;
    write_data.push_back(burst);
  endfunction

  function automatic void log_write(burst_t burst);
    write_record_t entry;
    entry.id = burst.id;
    entry.addr = burst.addr;
    entry.len = burst.len;
    entry.resp = burst.resp;
    entry.request_cycle = burst.request_cycle;
    entry.response_cycle = cycle;
    write_log.push_back(entry);
  endfunction

  function automatic void take_write_beat();
    burst_t burst = write_data[0];
    memory_write_line(burst.addr + addr_t'(32 * burst.beat), i_wdata, i_wstrb);
    write_beats++;
    if (i_wlast != (burst.beat == burst.len))
      violation($sformatf(
                "WLAST %0d on beat %0d of a %0d-beat burst at 0x%010h",
                i_wlast,
                burst.beat,
                burst.len + 1,
                burst.addr
                ));
    if (burst.beat == burst.len) begin
      burst.ready_cycle = cycle + ((write_latency != 0) ? write_latency :
                                                          random.range(latency_min, latency_max));
      write_response.push_back(burst);
      void'(write_data.pop_front());
    end else begin
      write_data[0].beat++;
    end
  endfunction

  function automatic void take_read_request();
    burst_t burst;
    check_request("AR", i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache,
                  i_arprot, i_arqos);
    if (i_arid != AXI_ID_CMD && i_arid != AXI_ID_LIST && i_arid != AXI_ID_LOAD)
      violation($sformatf("AR with id %0d, which is not a read stream", i_arid));
    reads_outstanding++;
    if (reads_outstanding > AXI_READS_OUTSTANDING)
      violation($sformatf("%0d reads outstanding", reads_outstanding));
    if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
    read_issued(i_araddr, i_araddr + addr_t'(32 * (i_arlen + 1) - 1), MANAGER);
    burst.id = i_arid;
    burst.addr = i_araddr;
    burst.len = i_arlen;
    burst.beat = 0;
    burst.resp = response_for(0, i_arid, i_araddr);
    burst.ready_cycle = cycle + random.range(latency_min, latency_max);
    read_bursts[i_arid]++;
    read_request.push_back(burst);
  endfunction

  // Pick a response whose time has come, oldest first within an ID
  function automatic int pick(ref burst_t queue[$]);
    int candidates[$];
    bit seen[16];
    foreach (seen[i]) seen[i] = 0;
    foreach (queue[i]) begin
      if (!seen[queue[i].id]) begin
        seen[queue[i].id] = 1;
        if (queue[i].ready_cycle <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[random.range(0, candidates.size()-1)];
  endfunction

  function automatic void drive_write_response();
    int index;
    o_bvalid <= 1'b0;
    if (random.chance(gap_percent)) return;
    index = pick(write_response);
    if (index < 0) return;
    if (index > 0) reordered_responses++;
    write_active = write_response[index];
    write_response.delete(index);
    o_bvalid <= 1'b1;
    o_bid <= write_active.id;
    o_bresp <= write_active.resp;
  endfunction

  function automatic void drive_read_beat();
    o_rvalid <= 1'b0;
    if (random.chance(gap_percent)) return;
    if (!read_busy) begin
      int index = pick(read_request);
      if (index < 0) return;
      if (index > 0) reordered_responses++;
      read_active = read_request[index];
      read_request.delete(index);
      read_busy = 1;
    end
    o_rvalid <= 1'b1;
    o_rid <= read_active.id;
    o_rdata <= memory_read_line(read_active.addr + addr_t'(32 * read_active.beat));
    o_rresp <= read_active.resp;
    o_rlast <= (read_active.beat == read_active.len);
  endfunction

  function automatic void reset_state();
    write_data.delete();
    write_response.delete();
    read_request.delete();
    read_busy = 0;
    reads_outstanding = 0;
    writes_outstanding = 0;
    writes_forget(MANAGER);
    previous_awvalid = 0;
    previous_wvalid  = 0;
    previous_arvalid = 0;
    o_awready <= 1'b0;
    o_wready <= 1'b0;
    o_arready <= 1'b0;
    o_bvalid <= 1'b0;
    o_rvalid <= 1'b0;
    o_bid <= '0;
    o_bresp <= '0;
    o_rid <= '0;
    o_rdata <= '0;
    o_rresp <= '0;
    o_rlast <= 1'b0;
  endfunction

  // Once raised, VALID holds with a stable payload until READY
  function automatic void check_stability();
    logic [61:0] aw = {
      i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache, i_awprot
    };
    logic [61:0] ar = {
      i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache, i_arprot
    };
    logic [288:0] w = {i_wdata, i_wstrb, i_wlast};
    if (previous_awvalid && !previous_awready && (!i_awvalid || aw != previous_aw))
      violation("AWVALID dropped or AW changed before AWREADY");
    if (previous_arvalid && !previous_arready && (!i_arvalid || ar != previous_ar))
      violation("ARVALID dropped or AR changed before ARREADY");
    if (previous_wvalid && !previous_wready && (!i_wvalid || w != previous_w))
      violation("WVALID dropped or W changed before WREADY");
    previous_awvalid = i_awvalid;
    previous_awready = o_awready;
    previous_aw = aw;
    previous_arvalid = i_arvalid;
    previous_arready = o_arready;
    previous_ar = ar;
    previous_wvalid = i_wvalid;
    previous_wready = o_wready;
    previous_w = w;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_state();
    end else begin
      cycle++;
      check_stability();

      // Write data, which needs a completed AW on this manager
      if (i_wvalid && write_data.size() == 0) violation("WVALID before its AW handshake");
      if (i_wvalid && o_wready && write_data.size() != 0) take_write_beat();

      // Requests
      if (i_awvalid && o_awready) take_write_request();
      if (i_arvalid && o_arready) take_read_request();

      // Responses taken by the manager
      if (o_bvalid && i_bready) begin
        if (log_writes) log_write(write_active);
        write_done(write_active.serial);
        writes_outstanding--;
      end
      if (o_rvalid && i_rready) begin
        read_beats++;
        if (read_active.beat == read_active.len) begin
          read_busy = 0;
          reads_outstanding--;
        end else begin
          read_active.beat++;
        end
      end

      // Next responses
      if (!(o_bvalid && !i_bready)) drive_write_response();
      if (!(o_rvalid && !i_rready)) drive_read_beat();

      o_awready <= random.chance(ready_percent);
      o_wready  <= random.chance(ready_percent);
      o_arready <= random.chance(ready_percent);
    end
  end

endmodule
