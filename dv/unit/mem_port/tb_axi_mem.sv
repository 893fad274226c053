// AXI4 subordinate memory model

module tb_axi_mem
  import bkn_pkg::*;
  import tb_mem_pkg::*;
#(
    parameter int unsigned MANAGER = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Behaviour
    input int unsigned i_latency_min,
    input int unsigned i_latency_max,
    input int unsigned i_ready_percent,
    input int unsigned i_response_percent,
    input int unsigned i_error_one_in,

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
    output logic            o_rvalid,
    input  logic            i_rready,
    output axi_id_t         o_rid,
    output axi_data_t       o_rdata,
    output logic      [1:0] o_rresp,
    output logic            o_rlast
);

  typedef struct {
    int unsigned serial;
    axi_id_t     id;
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
    longint      due;
    logic [1:0]  resp;
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  logic [255:0] mem[longint unsigned];

  longint cycle;
  int unsigned serial;
  int unsigned read_outstanding;
  int unsigned write_outstanding;
  int unsigned write_beat;
  int unsigned r_serial;
  int unsigned b_serial;

  // Figures for the test report
  int unsigned protocol_errors;
  longint read_beats;
  longint write_beats;
  int unsigned max_read_outstanding;
  int unsigned max_write_outstanding;
  int unsigned reorders;

  function automatic logic [255:0] read_word(addr_t addr);
    longint unsigned key;
    key = longint'(addr >> 5);
    return mem.exists(key) ? mem[key] : fill_pattern(addr);
  endfunction

  function automatic longint due_after(longint now);
    int unsigned span;
    span = (i_latency_max > i_latency_min) ? i_latency_max - i_latency_min : 0;
    return now + longint'(i_latency_min) + longint'($urandom_range(span, 0));
  endfunction

  function automatic void fail(string what);
    protocol_errors++;
    $display("ERROR: manager %0d: %s (cycle %0d)", MANAGER, what, cycle);
  endfunction

  function automatic void check_address(string channel, addr_t addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, logic lock,
                                        logic [3:0] cache, logic [2:0] prot);
    if (addr[8] != 1'(MANAGER))
      fail($sformatf("%s address %h on the wrong manager", channel, addr));
    if (addr[4:0] != 0) fail($sformatf("%s address %h not 32-byte aligned", channel, addr));
    if (len > 7) fail($sformatf("%s length %0d beyond 8 beats", channel, len));
    if (32'(addr[7:5]) + 32'(len) > 7)
      fail($sformatf("%s burst %h+%0d crosses 256 bytes", channel, addr, len));
    if (size != 3'd5) fail($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", channel, burst));
    if (lock != 1'b0 || cache != 4'b0011 || prot != 3'b000)
      fail($sformatf("%s lock/cache/prot %0d/%0d/%0d", channel, lock, cache, prot));
  endfunction

  // Pick among IDs whose oldest burst is due, so IDs overtake each other
  function automatic int pick(ref burst_t queue[$]);
    int candidates[$];
    logic [15:0] seen;
    seen = '0;
    for (int i = 0; i < queue.size(); i++) begin
      if (!seen[queue[i].id]) begin
        seen[queue[i].id] = 1'b1;
        if (queue[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    if (candidates.size() > 1 && candidates[0] != 0) reorders++;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function automatic int find(ref burst_t queue[$], int unsigned wanted);
    for (int i = 0; i < queue.size(); i++) begin
      if (queue[i].serial == wanted) return i;
    end
    return -1;
  endfunction

  initial begin
    serial = 0;
    protocol_errors = 0;
    read_beats = 0;
    write_beats = 0;
    max_read_outstanding = 0;
    max_write_outstanding = 0;
    reorders = 0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads.delete();
      writes.delete();
      responses.delete();
      mem.delete();
      read_outstanding <= 0;
      write_outstanding <= 0;
      write_beat <= 0;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_bvalid <= 1'b0;
      cycle <= 0;
    end else begin
      int unsigned rd_count;
      int unsigned wr_count;
      rd_count = read_outstanding;
      wr_count = write_outstanding;
      cycle <= cycle + 1;

      // Write data must follow an accepted address
      if (i_wvalid && writes.size() == 0) fail("WVALID before its AW handshake");
      if (o_wready && i_wvalid && writes.size() != 0) begin
        longint unsigned key;
        logic [255:0] word;
        addr_t addr;
        addr = writes[0].addr + addr_t'(32 * write_beat);
        key  = longint'(addr >> 5);
        word = read_word(addr);
        for (int b = 0; b < 32; b++) begin
          if (i_wstrb[b]) word[8*b+:8] = i_wdata[8*b+:8];
        end
        mem[key] = word;
        write_beats++;
        if (i_wlast != (write_beat == writes[0].len))
          fail($sformatf("WLAST %0d at beat %0d of %0d", i_wlast, write_beat, writes[0].len + 1));
        if (write_beat == writes[0].len) begin
          burst_t done;
          done = writes.pop_front();
          done.due = due_after(cycle);
          responses.push_back(done);
          write_beat <= 0;
        end else begin
          write_beat <= write_beat + 1;
        end
      end

      // Accept addresses
      if (i_arvalid && o_arready) begin
        burst_t burst;
        check_address("AR", i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache, i_arprot);
        burst.serial = serial;
        burst.id = i_arid;
        burst.addr = i_araddr;
        burst.len = 32'(i_arlen);
        burst.beat = 0;
        burst.due = due_after(cycle);
        burst.resp = error_resp(i_araddr, i_error_one_in);
        serial++;
        reads.push_back(burst);
        rd_count++;
        if (rd_count > AXI_READS_OUTSTANDING) fail($sformatf("%0d reads outstanding", rd_count));
      end
      if (i_awvalid && o_awready) begin
        burst_t burst;
        check_address("AW", i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache, i_awprot);
        burst.serial = serial;
        burst.id = i_awid;
        burst.addr = i_awaddr;
        burst.len = 32'(i_awlen);
        burst.beat = 0;
        burst.due = 0;
        burst.resp = error_resp(i_awaddr, i_error_one_in);
        serial++;
        writes.push_back(burst);
        wr_count++;
        if (wr_count > AXI_WRITES_OUTSTANDING) fail($sformatf("%0d writes outstanding", wr_count));
      end
      o_arready <= ($urandom_range(99, 0) < i_ready_percent);
      o_awready <= ($urandom_range(99, 0) < i_ready_percent);
      o_wready  <= ($urandom_range(99, 0) < i_ready_percent);

      // Read data, beats of different IDs interleaved
      if (o_rvalid && i_rready) begin
        int index;
        index = find(reads, r_serial);
        read_beats++;
        if (reads[index].beat == reads[index].len) begin
          reads.delete(index);
          rd_count--;
        end else begin
          reads[index].beat++;
        end
      end
      if (!o_rvalid || i_rready) begin
        int index;
        index = ($urandom_range(99, 0) < i_response_percent) ? pick(reads) : -1;
        if (index >= 0) begin
          o_rvalid <= 1'b1;
          o_rid <= reads[index].id;
          o_rdata <= read_word(reads[index].addr + addr_t'(32 * reads[index].beat));
          o_rresp <= reads[index].resp;
          o_rlast <= (reads[index].beat == reads[index].len);
          r_serial <= reads[index].serial;
        end else begin
          o_rvalid <= 1'b0;
          o_rid <= 'x;
          o_rdata <= 'x;
          o_rlast <= 1'bx;
        end
      end

      // Write responses
      if (o_bvalid && i_bready) begin
        responses.delete(find(responses, b_serial));
        wr_count--;
      end
      if (!o_bvalid || i_bready) begin
        int index;
        index = ($urandom_range(99, 0) < i_response_percent) ? pick(responses) : -1;
        if (index >= 0) begin
          o_bvalid <= 1'b1;
          o_bid <= responses[index].id;
          o_bresp <= responses[index].resp;
          b_serial <= responses[index].serial;
        end else begin
          o_bvalid <= 1'b0;
          o_bid <= 'x;
        end
      end

      read_outstanding  <= rd_count;
      write_outstanding <= wr_count;
      if (rd_count > max_read_outstanding) max_read_outstanding <= rd_count;
      if (wr_count > max_write_outstanding) max_write_outstanding <= wr_count;
    end
  end

endmodule
