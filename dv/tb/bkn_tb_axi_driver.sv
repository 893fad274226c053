// AXI4 manager driver

module bkn_tb_axi_driver
  import bkn_pkg::*;
#(
    parameter int unsigned MANAGER = 0
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    output logic            o_awvalid,
    input  logic            i_awready,
    output axi_id_t         o_awid,
    output addr_t           o_awaddr,
    output logic      [7:0] o_awlen,
    output logic      [2:0] o_awsize,
    output logic      [1:0] o_awburst,
    output logic            o_awlock,
    output logic      [3:0] o_awcache,
    output logic      [2:0] o_awprot,
    output logic      [3:0] o_awqos,
    output logic            o_wvalid,
    input  logic            i_wready,
    output axi_data_t       o_wdata,
    output axi_strb_t       o_wstrb,
    output logic            o_wlast,
    input  logic            i_bvalid,
    output logic            o_bready,
    input  axi_id_t         i_bid,
    input  logic      [1:0] i_bresp,
    output logic            o_arvalid,
    input  logic            i_arready,
    output axi_id_t         o_arid,
    output addr_t           o_araddr,
    output logic      [7:0] o_arlen,
    output logic      [2:0] o_arsize,
    output logic      [1:0] o_arburst,
    output logic            o_arlock,
    output logic      [3:0] o_arcache,
    output logic      [2:0] o_arprot,
    output logic      [3:0] o_arqos,
    input  logic            i_rvalid,
    output logic            o_rready,
    input  axi_id_t         i_rid,
    input  axi_data_t       i_rdata,
    input  logic      [1:0] i_rresp,
    input  logic            i_rlast
);

  import bkn_tb_pkg::*;

  typedef axi_request_t request_t;
  typedef axi_completion_t completion_t;

  string name = $sformatf("m%0d_driver", MANAGER);

  // Settings
  int unsigned gap_percent = 20;
  int unsigned max_reads = AXI_READS_OUTSTANDING;
  int unsigned max_writes = AXI_WRITES_OUTSTANDING;
  bit data_before_address = 0;

  // Requests and completions
  request_t write_requests[$];
  request_t read_requests[$];
  request_t write_data[$];
  request_t write_wait[16][$];
  request_t read_wait[16][$];
  longint unsigned issue_cycle[longint unsigned];
  axi_data_t read_beats[16][$];
  completion_t completions[$];
  int unsigned reads_outstanding = 0;
  int unsigned writes_outstanding = 0;
  int unsigned write_beat = 0;

  // Figures
  longint unsigned cycle = 0;
  longint unsigned serial = 0;
  int unsigned stalled_cycles = 0;

  random_source random;

  initial random = new({seed_name(), "/", name});

  function automatic longint unsigned write(axi_id_t id, addr_t addr, int unsigned len,
                                            axi_data_t data[AXI_MAX_BEATS],
                                            axi_strb_t strobes[AXI_MAX_BEATS], logic [3:0] qos);
    request_t request;
    request.is_write = 1;
    request.id = id;
    request.addr = addr;
    request.len = len;
    request.size = AXI_SIZE_32B;
    request.burst = AXI_BURST_INCR;
    request.qos = qos;
    request.data = data;
    request.strobes = strobes;
    request.serial = ++serial;
    write_requests.push_back(request);
    return request.serial;
  endfunction

  function automatic longint unsigned read(axi_id_t id, addr_t addr, int unsigned len,
                                           logic [3:0] qos);
    request_t request;
    request.is_write = 0;
    request.id = id;
    request.addr = addr;
    request.len = len;
    request.size = AXI_SIZE_32B;
    request.burst = AXI_BURST_INCR;
    request.qos = qos;
    request.serial = ++serial;
    read_requests.push_back(request);
    return request.serial;
  endfunction

  // Request with any field, to provoke the subordinate's checks
  function automatic longint unsigned raw(request_t request);
    request.serial = ++serial;
    if (request.is_write) write_requests.push_back(request);
    else read_requests.push_back(request);
    return request.serial;
  endfunction

  function automatic bit idle();
    return write_requests.size() == 0 && read_requests.size() == 0 && write_data.size() == 0 &&
        reads_outstanding == 0 && writes_outstanding == 0;
  endfunction

  function automatic void reset_state();
    write_requests.delete();
    read_requests.delete();
    write_data.delete();
    for (int id = 0; id < 16; id++) begin
      write_wait[id].delete();
      read_wait[id].delete();
      read_beats[id].delete();
    end
    reads_outstanding = 0;
    writes_outstanding = 0;
    write_beat = 0;
    o_awvalid <= 1'b0;
    o_wvalid  <= 1'b0;
    o_arvalid <= 1'b0;
    o_bready  <= 1'b0;
    o_rready  <= 1'b0;
  endfunction

  function automatic void complete(request_t request, logic [1:0] resp);
    completion_t done;
    done.request = request;
    done.resp = resp;
    done.issue_cycle = issue_cycle[request.serial];
    done.done_cycle = cycle;
    issue_cycle.delete(request.serial);
    if (!request.is_write) begin
      for (int beat = 0; beat <= request.len; beat++)
      done.data[beat] = read_beats[request.id][beat];
      read_beats[request.id].delete();
    end
    completions.push_back(done);
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      reset_state();
    end else begin
      if ((o_awvalid && !i_awready) || (o_arvalid && !i_arready) || (o_wvalid && !i_wready))
        stalled_cycles++;

      // Handshakes of the cycle that ends
      if (o_awvalid && i_awready) begin
        automatic request_t request = write_requests.pop_front();
        issue_cycle[request.serial] = cycle;
        write_wait[request.id].push_back(request);
        if (!data_before_address) write_data.push_back(request);
      end
      if (o_wvalid && i_wready) begin
        if (write_beat == write_data[0].len) begin
          void'(write_data.pop_front());
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end
      if (o_arvalid && i_arready) begin
        automatic request_t request = read_requests.pop_front();
        issue_cycle[request.serial] = cycle;
        read_wait[request.id].push_back(request);
      end
      if (i_bvalid && o_bready) begin
        if (write_wait[i_bid].size() == 0) begin
          fail(name, $sformatf("B for id %0d with no write outstanding", i_bid));
        end else begin
          complete(write_wait[i_bid].pop_front(), i_bresp);
          writes_outstanding--;
        end
      end
      if (i_rvalid && o_rready) begin
        if (read_wait[i_rid].size() == 0) begin
          fail(name, $sformatf("R for id %0d with no read outstanding", i_rid));
        end else begin
          automatic request_t request = read_wait[i_rid][0];
          read_beats[i_rid].push_back(i_rdata);
          if (i_rlast != (read_beats[i_rid].size() == request.len + 1))
            fail(name, $sformatf(
                 "RLAST %0d on beat %0d of a %0d-beat read",
                 i_rlast,
                 read_beats[i_rid].size(),
                 request.len + 1
                 ));
          if (read_beats[i_rid].size() == request.len + 1) begin
            complete(read_wait[i_rid].pop_front(), i_rresp);
            reads_outstanding--;
          end
        end
      end

      // Address channels hold their request until it is taken
      if (!(o_awvalid && !i_awready)) begin
        o_awvalid <= 1'b0;
        if (write_requests.size() != 0 && writes_outstanding < max_writes && !random.chance(
                gap_percent
            )) begin
          automatic request_t request = write_requests[0];
          o_awvalid <= 1'b1;
          o_awid <= request.id;
          o_awaddr <= request.addr;
          o_awlen <= 8'(request.len);
          o_awsize <= request.size;
          o_awburst <= request.burst;
          o_awlock <= 1'b0;
          o_awcache <= AXI_CACHE_NORMAL;
          o_awprot <= 3'b000;
          o_awqos <= request.qos;
          writes_outstanding++;
          if (data_before_address) write_data.push_back(request);
        end
      end
      if (!(o_arvalid && !i_arready)) begin
        o_arvalid <= 1'b0;
        if (read_requests.size() != 0 && reads_outstanding < max_reads && !random.chance(
                gap_percent
            )) begin
          automatic request_t request = read_requests[0];
          o_arvalid <= 1'b1;
          o_arid <= request.id;
          o_araddr <= request.addr;
          o_arlen <= 8'(request.len);
          o_arsize <= request.size;
          o_arburst <= request.burst;
          o_arlock <= 1'b0;
          o_arcache <= AXI_CACHE_NORMAL;
          o_arprot <= 3'b000;
          o_arqos <= request.qos;
          reads_outstanding++;
        end
      end

      // Write data of the oldest burst whose address was taken
      if (!(o_wvalid && !i_wready)) begin
        o_wvalid <= 1'b0;
        if (write_data.size() != 0 && !random.chance(gap_percent)) begin
          o_wvalid <= 1'b1;
          o_wdata  <= write_data[0].data[write_beat];
          o_wstrb  <= write_data[0].strobes[write_beat];
          o_wlast  <= (write_beat == write_data[0].len);
        end
      end

      o_bready <= 1'b1;
      o_rready <= 1'b1;
    end
  end

endmodule
