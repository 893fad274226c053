// Register block

module bkn_regs
  import bkn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic [APB_ADDR_WIDTH-1:0] i_paddr,
    input  logic [APB_DATA_WIDTH-1:0] i_pwdata,
    input  logic [               3:0] i_pstrb,
    input  logic [               2:0] i_pprot,
    output logic [APB_DATA_WIDTH-1:0] o_prdata,
    output logic                      o_pready,
    output logic                      o_pslverr,
    output logic                      o_irq,

    // Control to the command queue and the memory port
    output logic         o_enable,
    output logic         o_abort,
    output addr_t        o_ring_base,
    output logic  [15:0] o_ring_size,
    output logic  [15:0] o_ring_tail,
    output logic  [23:0] o_qos,
    output logic  [ 5:0] o_qos_override,

    // Status from the block
    input logic           [15:0] i_ring_head,
    input status_events_t        i_events,
    input logic           [ 4:0] i_status,
    input logic           [31:0] i_last_pass_id,
    input logic           [ 1:0] i_abort_cancel,
    input logic           [31:0] i_error_info,
    input perf_inc_t             i_perf
);

  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_ABORTING_BIT = 3;
  localparam int unsigned ERROR_VALID_BIT = 31;

  // Performance counters in address order from PERF_TRIANGLES
  localparam int unsigned PERF_TRIANGLES = 0;
  localparam int unsigned PERF_CULLED = 1;
  localparam int unsigned PERF_HITS = 2;
  localparam int unsigned PERF_QUADS = 3;
  localparam int unsigned PERF_TILES = 4;
  localparam int unsigned PERF_HIZ_REJECTS = 5;
  localparam int unsigned PERF_PARKED = 6;
  localparam int unsigned PERF_CREDIT_STALLS = 7;
  localparam int unsigned PERF_SHADER_STALLS = 8;
  localparam int unsigned PERF_STREAM_STALLS = 9;
  localparam int unsigned PERF_READ_BEATS = 10;
  localparam int unsigned PERF_WRITE_BEATS = 11;
  localparam int unsigned PERF_BUSY_CLOCKS = 12;
  localparam int unsigned PERF_INDEX_WIDTH = $clog2(PERF_COUNTERS);
  localparam logic [APB_ADDR_WIDTH-1:0] PERF_LAST_ADDR =
      REG_PERF_TRIANGLES + APB_ADDR_WIDTH'(4 * (PERF_COUNTERS - 1));

  typedef logic [31:0] word_t;
  typedef logic [2:0] perf_step_t;

  // Registers
  logic                         enable_r;
  logic                         abort_r;
  logic  [        IRQ_BITS-1:0] irq_status_r;
  logic  [        IRQ_BITS-1:0] irq_enable_r;
  logic  [                31:8] ring_base_lo_r;
  logic  [                 7:0] ring_base_hi_r;
  logic  [                15:0] ring_size_r;
  logic  [                15:0] ring_tail_r;
  word_t                        pass_done_count_r;
  word_t                        desc_error_count_r;
  word_t                        abort_count_r;
  word_t                        segment_count_r;
  word_t                        last_pass_id_r;
  word_t                        error_info_r;
  logic  [                23:0] qos_r;
  logic  [                 5:0] qos_override_r;
  word_t [   PERF_COUNTERS-1:0] perf_count_r;
  logic                         irq_r;

  // Decode in the setup phase and keep the result for the access phase
  logic                         setup;
  logic                         access;
  logic  [  APB_ADDR_WIDTH-1:0] word_addr;
  word_t                        strobe_mask;
  word_t                        read_value;
  logic                         defined;
  logic                         writable;
  logic                         refused;
  logic  [                15:0] tail_merged;
  logic  [                15:0] size_merged;
  logic                         perf_selected;
  logic  [PERF_INDEX_WIDTH-1:0] perf_index;
  word_t                        prdata_r;
  logic                         pslverr_r;
  logic                         write_ok_r;

  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign word_addr = {i_paddr[APB_ADDR_WIDTH-1:2], 2'b00};
  assign perf_selected = (word_addr >= REG_PERF_TRIANGLES) && (word_addr <= PERF_LAST_ADDR);
  assign perf_index = PERF_INDEX_WIDTH'((word_addr - REG_PERF_TRIANGLES) >> 2);

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      strobe_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  function automatic word_t merge(word_t old_value, word_t new_value, word_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Show an abort in STATUS from the clock in which the sequencer takes its trigger, busy or idle.
  // The sequencer's own flag rises a clock later.
  logic       abort_start;
  logic [4:0] status_now;

  assign abort_start = abort_r || i_events.bus_error || i_events.protocol_error;

  always_comb begin
    status_now = i_status;
    status_now[STATUS_ABORTING_BIT] = i_status[STATUS_ABORTING_BIT] || abort_start;
    status_now[STATUS_BUSY_BIT] = i_status[STATUS_BUSY_BIT] || status_now[STATUS_ABORTING_BIT];
  end

  assign tail_merged = (ring_tail_r & ~strobe_mask[15:0]) | (i_pwdata[15:0] & strobe_mask[15:0]);
  assign size_merged = (ring_size_r & ~strobe_mask[15:0]) | (i_pwdata[15:0] & strobe_mask[15:0]);

  always_comb begin
    read_value = '0;
    defined = 1'b1;
    writable = 1'b0;
    refused = 1'b0;
    case (word_addr)
      REG_ID: read_value = BKN_ID_VALUE;
      REG_VERSION: read_value = BKN_VERSION_VALUE;
      REG_CTRL: begin
        read_value[CTRL_ENABLE_BIT] = enable_r;
        writable = 1'b1;
      end
      REG_STATUS: read_value = {27'd0, status_now};
      REG_IRQ_STATUS: begin
        read_value = {{(32 - IRQ_BITS) {1'b0}}, irq_status_r};
        writable   = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        read_value = {{(32 - IRQ_BITS) {1'b0}}, irq_enable_r};
        writable   = 1'b1;
      end
      REG_RING_BASE_LO: begin
        read_value = {ring_base_lo_r, 8'd0};
        writable = 1'b1;
        refused = enable_r || status_now[STATUS_BUSY_BIT];
      end
      REG_RING_BASE_HI: begin
        read_value = {24'd0, ring_base_hi_r};
        writable = 1'b1;
        refused = enable_r || status_now[STATUS_BUSY_BIT];
      end
      REG_RING_SIZE: begin
        read_value = {16'd0, ring_size_r};
        writable = 1'b1;
        // A ring of no descriptors is refused too, because RING_HEAD counts modulo RING_SIZE
        refused = enable_r || status_now[STATUS_BUSY_BIT] || (size_merged == '0);
      end
      REG_RING_HEAD: read_value = {16'd0, i_ring_head};
      REG_RING_TAIL: begin
        read_value = {16'd0, ring_tail_r};
        writable = 1'b1;
        refused = (tail_merged >= ring_size_r);
      end
      REG_PASS_DONE_COUNT: read_value = pass_done_count_r;
      REG_DESC_ERROR_COUNT: read_value = desc_error_count_r;
      REG_ABORT_COUNT: read_value = abort_count_r;
      REG_SEGMENT_COUNT: read_value = segment_count_r;
      REG_LAST_PASS_ID: read_value = last_pass_id_r;
      REG_ERROR_INFO: read_value = error_info_r;
      REG_QOS: begin
        read_value = {8'd0, qos_r};
        writable   = 1'b1;
      end
      REG_QOS_OVERRIDE: begin
        read_value = {26'd0, qos_override_r};
        writable   = 1'b1;
      end
      default: begin
        defined = perf_selected;
        if (perf_selected) begin
          read_value = perf_count_r[perf_index];
        end
      end
    endcase
  end

  // Load the response in the setup phase and clear it after the access phase, so that PRDATA
  // and PSLVERR come straight from flops and are 0 outside the access phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r   <= '0;
      pslverr_r  <= 1'b0;
      write_ok_r <= 1'b0;
    end else if (setup) begin
      prdata_r   <= (defined && !i_pwrite) ? read_value : '0;
      pslverr_r  <= !defined || (i_pwrite && (!writable || refused));
      write_ok_r <= i_pwrite && defined && writable && !refused;
    end else begin
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end
  end

  // Take PREADY from the reset flop, so that it is low in every reset clock and high from the
  // first clock after reset
  assign o_pready  = i_rst_n;
  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;

  // Apply a write at the end of its access phase
  logic write;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_status_nxt;
  logic [IRQ_BITS-1:0] irq_enable_nxt;

  assign write = access && i_pwrite && write_ok_r;
  assign irq_clear = (write && (word_addr == REG_IRQ_STATUS)) ?
      (i_pwdata[IRQ_BITS-1:0] & strobe_mask[IRQ_BITS-1:0]) : '0;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_PASS_DONE_BIT] = i_events.pass_done;
    irq_set[IRQ_DESC_ERROR_BIT] = i_events.desc_error;
    irq_set[IRQ_BUS_ERROR_BIT] = i_events.bus_error;
    irq_set[IRQ_PROTOCOL_ERROR_BIT] = i_events.protocol_error;
    irq_set[IRQ_ABORT_DONE_BIT] = i_events.abort_done;
    irq_set[IRQ_SEGMENT_DONE_BIT] = i_events.segment_done;
    irq_set[IRQ_STRIP_DONE_BIT] = i_events.strip_done;
  end

  // Set wins over a clear in the same clock, so no event is lost
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  assign irq_enable_nxt = (write && (word_addr == REG_IRQ_ENABLE)) ? merge(
      {{(32 - IRQ_BITS) {1'b0}}, irq_enable_r}, i_pwdata, strobe_mask
  ) [IRQ_BITS-1:0] : irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      abort_r        <= 1'b0;
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      ring_base_lo_r <= '0;
      ring_base_hi_r <= '0;
      ring_size_r    <= 16'd1;
      ring_tail_r    <= '0;
      qos_r          <= QOS_RESET[23:0];
      qos_override_r <= '0;
      irq_r          <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      abort_r <= write && (word_addr == REG_CTRL) && i_pstrb[0] && i_pwdata[CTRL_ABORT_BIT];
      if (write) begin
        case (word_addr)
          REG_CTRL: if (i_pstrb[0]) enable_r <= i_pwdata[CTRL_ENABLE_BIT];
          REG_RING_BASE_LO:
          ring_base_lo_r <= merge({ring_base_lo_r, 8'd0}, i_pwdata, strobe_mask) [31:8];
          REG_RING_BASE_HI: if (i_pstrb[0]) ring_base_hi_r <= i_pwdata[7:0];
          REG_RING_SIZE: ring_size_r <= size_merged;
          REG_RING_TAIL: ring_tail_r <= tail_merged;
          REG_QOS: qos_r <= merge({8'd0, qos_r}, i_pwdata, strobe_mask) [23:0];
          REG_QOS_OVERRIDE: if (i_pstrb[0]) qos_override_r <= i_pwdata[5:0];
          default: ;
        endcase
      end
    end
  end

  // Gather the performance steps of this clock
  perf_step_t [PERF_COUNTERS-1:0] perf_step;

  always_comb begin
    perf_step[PERF_TRIANGLES] = perf_step_t'(i_perf.triangle);
    perf_step[PERF_CULLED] = perf_step_t'(i_perf.culled);
    perf_step[PERF_HITS] = i_perf.hits;
    perf_step[PERF_QUADS] = i_perf.quads;
    perf_step[PERF_TILES] = perf_step_t'(i_perf.tile);
    perf_step[PERF_HIZ_REJECTS] = i_perf.hiz_rejects;
    perf_step[PERF_PARKED] = i_perf.parked;
    perf_step[PERF_CREDIT_STALLS] = perf_step_t'(i_perf.credit_stall);
    perf_step[PERF_SHADER_STALLS] = perf_step_t'(i_perf.shader_stall);
    perf_step[PERF_STREAM_STALLS] = perf_step_t'(i_perf.stream_stall);
    perf_step[PERF_READ_BEATS] = perf_step_t'(i_perf.read_beats);
    perf_step[PERF_WRITE_BEATS] = perf_step_t'(i_perf.write_beats);
    perf_step[PERF_BUSY_CLOCKS] = perf_step_t'(status_now[STATUS_BUSY_BIT]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_count_r <= '0;
    end else begin
      for (int unsigned counter = 0; counter < PERF_COUNTERS; counter++) begin
        perf_count_r[counter] <= perf_count_r[counter] + word_t'(perf_step[counter]);
      end
    end
  end

  // Counters and captured values
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_done_count_r  <= '0;
      desc_error_count_r <= '0;
      abort_count_r      <= '0;
      segment_count_r    <= '0;
      last_pass_id_r     <= '0;
      error_info_r       <= '0;
    end else begin
      pass_done_count_r  <= pass_done_count_r + word_t'(i_events.pass_done);
      desc_error_count_r <= desc_error_count_r + word_t'(i_events.desc_error);
      abort_count_r      <= abort_count_r + word_t'(i_abort_cancel);
      segment_count_r    <= segment_count_r + word_t'(i_events.segment_done);
      if (i_events.pass_done) begin
        last_pass_id_r <= i_last_pass_id;
      end

      // Keep the first bus error until software clears BUS_ERROR
      if (i_events.bus_error && (irq_clear[IRQ_BUS_ERROR_BIT] || !error_info_r[ERROR_VALID_BIT])) begin
        error_info_r <= {1'b1, i_error_info[30:0]};
      end else if (irq_clear[IRQ_BUS_ERROR_BIT]) begin
        error_info_r <= '0;
      end
    end
  end

  assign o_irq = irq_r && i_rst_n;
  assign o_enable = enable_r;
  assign o_abort = abort_r;
  assign o_ring_base = {ring_base_hi_r, ring_base_lo_r, 8'd0};
  assign o_ring_size = ring_size_r;
  assign o_ring_tail = ring_tail_r;
  assign o_qos = qos_r;
  assign o_qos_override = qos_override_r;

  // verilator lint_off UNUSEDSIGNAL
  // Protection type and the other bits of the error report do not affect the registers.
  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, i_error_info[31]};
  // verilator lint_on UNUSEDSIGNAL

`ifdef BKN_ASSERT
  // Every setup phase is followed by its access phase
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  // The abort request is a single-clock pulse
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort |=> !o_abort);

  // The sequencer raises its ABORTING flag exactly in the clock after a start shown here
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abort_start && !i_status[STATUS_ABORTING_BIT] |=> i_status[STATUS_ABORTING_BIT]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_status[STATUS_ABORTING_BIT]
  ) |-> $past(
      abort_start
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ring_size != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_perf.hits <= 3'd4 && i_perf.quads <= 3'd4);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_perf.hiz_rejects <= 3'd4 && i_perf.parked <= 3'd4 && i_perf.read_beats <= 2'd2 &&
      i_perf.write_beats <= 2'd2);
`endif

endmodule
