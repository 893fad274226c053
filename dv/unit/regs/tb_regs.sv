// Register block testbench

module tb_regs;
  import bkn_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned PERF_FIRST = 12'h080;
  localparam int unsigned PERF_LAST = 12'h0B0;

  typedef logic [31:0] word_t;
  typedef enum {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_NONE
  } access_e;

  logic i_clk;
  logic i_rst_n;
  longint cycle;
  string seed_name;
  int unsigned failures;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  word_t pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  word_t prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Block side
  logic enable;
  logic abort;
  addr_t ring_base;
  logic [15:0] ring_size;
  logic [15:0] ring_tail;
  logic [23:0] qos;
  logic [5:0] qos_override;
  logic [15:0] ring_head;
  status_events_t events;
  logic [4:0] status;
  word_t last_pass_id;
  logic [1:0] abort_cancel;
  word_t error_info;
  perf_inc_t perf;

  bkn_regs u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_irq         (irq),
      .o_enable      (enable),
      .o_abort       (abort),
      .o_ring_base   (ring_base),
      .o_ring_size   (ring_size),
      .o_ring_tail   (ring_tail),
      .o_qos         (qos),
      .o_qos_override(qos_override),
      .i_ring_head   (ring_head),
      .i_events      (events),
      .i_status      (status),
      .i_last_pass_id(last_pass_id),
      .i_abort_cancel(abort_cancel),
      .i_error_info  (error_info),
      .i_perf        (perf)
  );

  // Register model, written from the register table
  word_t m_ctrl_enable;
  word_t m_irq_status;
  word_t m_irq_enable;
  word_t m_ring_base_lo;
  word_t m_ring_base_hi;
  word_t m_ring_size;
  word_t m_ring_tail;
  word_t m_pass_done_count;
  word_t m_desc_error_count;
  word_t m_abort_count;
  word_t m_segment_count;
  word_t m_last_pass_id;
  word_t m_error_info;
  word_t m_qos;
  word_t m_qos_override;
  word_t m_perf[13];
  bit m_abort_pulse;

  // Register values seen at the last clock edge, which ends a read's setup phase
  word_t view_setup[int unsigned];

  // Figures
  int unsigned reads;
  int unsigned writes;
  int unsigned slave_errors;
  int unsigned set_clear_collisions;
  int unsigned refusals;

  function automatic void fail(string what);
    failures++;
    $display("ERROR: cycle %0d: %s", cycle, what);
  endfunction

  function automatic int unsigned seed_hash(string name);
    int unsigned h;
    h = 32'h811C_9DC5;
    for (int i = 0; i < name.len(); i++) h = (h ^ 32'(name[i])) * 32'h0100_0193;
    return h;
  endfunction

  function automatic access_e access_of(logic [11:0] addr);
    case ({
      addr[11:2], 2'b00
    })
      12'h000, 12'h004, 12'h00C, 12'h02C, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054:
      return ACCESS_RO;
      12'h008, 12'h014, 12'h020, 12'h024, 12'h028, 12'h030, 12'h060, 12'h064: return ACCESS_RW;
      12'h010: return ACCESS_W1C;
      default: return (addr >= PERF_FIRST && addr <= PERF_LAST + 3) ? ACCESS_RO : ACCESS_NONE;
    endcase
  endfunction

  // STATUS as a read in this clock sees it. ABORTING is 1 from the clock after a trigger, busy or
  // idle: the trigger reaches this block as the abort pulse or an error event one clock after it,
  // and the sequencer's own flag follows one clock later still. BUSY is the OR of the other bits.
  function automatic word_t status_read();
    logic aborting;
    aborting = status[3] || m_abort_pulse || events.bus_error || events.protocol_error;
    return {27'd0, status[4], aborting, status[2:1], status[0] || aborting || (status[4:1] != 0)};
  endfunction

  function automatic word_t model_read(logic [11:0] addr);
    case ({
      addr[11:2], 2'b00
    })
      12'h000: return 32'h424B_4E31;
      12'h004: return 32'h0001_0000;
      12'h008: return m_ctrl_enable;
      12'h00C: return status_read();
      12'h010: return m_irq_status;
      12'h014: return m_irq_enable;
      12'h020: return m_ring_base_lo;
      12'h024: return m_ring_base_hi;
      12'h028: return m_ring_size;
      12'h02C: return {16'd0, ring_head};
      12'h030: return m_ring_tail;
      12'h040: return m_pass_done_count;
      12'h044: return m_desc_error_count;
      12'h048: return m_abort_count;
      12'h04C: return m_segment_count;
      12'h050: return m_last_pass_id;
      12'h054: return m_error_info;
      12'h060: return m_qos;
      12'h064: return m_qos_override;
      default:
      return (addr >= PERF_FIRST && addr <= PERF_LAST + 3) ? m_perf[(addr-PERF_FIRST)/4] : 32'd0;
    endcase
  endfunction

  function automatic void model_reset();
    m_ctrl_enable = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_ring_base_lo = 0;
    m_ring_base_hi = 0;
    m_ring_size = 1;
    m_ring_tail = 0;
    m_pass_done_count = 0;
    m_desc_error_count = 0;
    m_abort_count = 0;
    m_segment_count = 0;
    m_last_pass_id = 0;
    m_error_info = 0;
    m_qos = 32'h004C_0480;
    m_qos_override = 0;
    foreach (m_perf[i]) m_perf[i] = 0;
    m_abort_pulse = 0;
  endfunction

  // Outcome of a write: refused (with PSLVERR) or applied
  function automatic bit write_refused(logic [11:0] addr, word_t data, logic [3:0] strb);
    word_t mask, merged;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    case (access_of(
        addr
    ))
      ACCESS_NONE, ACCESS_RO: return 1'b1;
      default: ;
    endcase
    case ({
      addr[11:2], 2'b00
    })
      12'h020, 12'h024: return (m_ctrl_enable[0] || view_setup[12'h00C][0]);
      12'h028: begin
        merged = (m_ring_size & ~mask) | (data & mask);
        return (m_ctrl_enable[0] || view_setup[12'h00C][0] || merged[15:0] == 0);
      end
      12'h030: begin
        merged = (m_ring_tail & ~mask) | (data & mask);
        return (merged[15:0] >= m_ring_size[15:0]);
      end
      default: return 1'b0;
    endcase
  endfunction

  // One clock of the model: events of this clock, then a write completing in it
  function automatic void model_clock(bit write_now, logic [11:0] addr, word_t data,
                                      logic [3:0] strb, bit refused);
    word_t mask, clear, set;
    int unsigned steps[13];
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    set = {
      25'd0,
      events.strip_done,
      events.segment_done,
      events.abort_done,
      events.protocol_error,
      events.bus_error,
      events.desc_error,
      events.pass_done
    };
    clear = (write_now && !refused && {addr[11:2], 2'b00} == 12'h010) ? (data & mask & 32'h7F) : 0;
    if ((set & clear) != 0) set_clear_collisions++;

    // Error report of the first bus error, replaced when cleared in the same clock
    if (events.bus_error && (clear[2] || !m_error_info[31]))
      m_error_info = {1'b1, error_info[30:0]};
    else if (clear[2]) m_error_info = 0;
    m_irq_status = (m_irq_status & ~clear) | set;
    m_pass_done_count += word_t'(events.pass_done);
    m_desc_error_count += word_t'(events.desc_error);
    m_abort_count += word_t'(abort_cancel);
    m_segment_count += word_t'(events.segment_done);
    if (events.pass_done) m_last_pass_id = last_pass_id;
    steps = '{
        perf.triangle,
        perf.culled,
        perf.hits,
        perf.quads,
        perf.tile,
        perf.hiz_rejects,
        perf.parked,
        perf.credit_stall,
        perf.shader_stall,
        perf.stream_stall,
        perf.read_beats,
        perf.write_beats,
        status_read() & 1
    };
    foreach (m_perf[i]) m_perf[i] += word_t'(steps[i]);
    m_abort_pulse = 0;
    if (write_now && !refused) begin
      case ({
        addr[11:2], 2'b00
      })
        12'h008: begin
          if (strb[0]) m_ctrl_enable = {31'd0, data[0]};
          m_abort_pulse = strb[0] && data[1];
        end
        12'h014: m_irq_enable = ((m_irq_enable & ~mask) | (data & mask)) & 32'h7F;
        12'h020: m_ring_base_lo = ((m_ring_base_lo & ~mask) | (data & mask)) & 32'hFFFF_FF00;
        12'h024: m_ring_base_hi = ((m_ring_base_hi & ~mask) | (data & mask)) & 32'hFF;
        12'h028: m_ring_size = ((m_ring_size & ~mask) | (data & mask)) & 32'hFFFF;
        12'h030: m_ring_tail = ((m_ring_tail & ~mask) | (data & mask)) & 32'hFFFF;
        12'h060: m_qos = ((m_qos & ~mask) | (data & mask)) & 32'hFF_FFFF;
        12'h064: m_qos_override = ((m_qos_override & ~mask) | (data & mask)) & 32'h3F;
        default: ;
      endcase
    end
  endfunction

  // Stimulus of the block side, changed at the falling edge
  int unsigned event_percent;
  bit hold_status;

  task automatic drive_block_side();
    events = '0;
    perf = '0;
    abort_cancel = '0;
    if ($urandom_range(99, 0) < event_percent) events = status_events_t'($urandom);
    if ($urandom_range(99, 0) < event_percent) begin
      perf.triangle = 1'($urandom);
      perf.culled = 1'($urandom);
      perf.hits = 3'($urandom_range(4, 0));
      perf.quads = 3'($urandom_range(4, 0));
      perf.tile = 1'($urandom);
      perf.hiz_rejects = 3'($urandom_range(4, 0));
      perf.parked = 3'($urandom_range(4, 0));
      perf.credit_stall = 1'($urandom);
      perf.shader_stall = 1'($urandom);
      perf.stream_stall = 1'($urandom);
      perf.read_beats = 2'($urandom_range(2, 0));
      perf.write_beats = 2'($urandom_range(2, 0));
    end
    abort_cancel = 2'($urandom_range(99, 0) < event_percent / 2) + 2'($urandom_range(99, 0) < event_percent / 4);
    error_info   = $urandom;
    last_pass_id = $urandom;
    if ($urandom_range(99, 0) < 5) ring_head = 16'($urandom);
    // The command queue is busy while it fetches, bins or renders
    if (!hold_status && $urandom_range(99, 0) < 10) begin
      logic [2:0] bits;
      bits = 3'($urandom);
      status = {bits[2], status[3], bits[1:0], bits != 0};
    end
  endtask

  // Stand-in for the abort sequencer: its flag rises in the clock after every trigger, and in the
  // random phase falls again at random
  bit sequencer_start;
  bit sequencer_falls;

  always @(posedge i_clk) begin
    sequencer_start <= i_rst_n && (abort || events.bus_error || events.protocol_error);
  end

  always @(negedge i_clk) begin
    if (!i_rst_n) status[3] = 1'b0;
    else if (sequencer_start) status[3] = 1'b1;
    else if (sequencer_falls && !hold_status && $urandom_range(99, 0) < 10) status[3] = 1'b0;
  end

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // Model state follows every clock edge; outputs are checked at the falling edge
  bit write_completing;
  bit write_refused_now;
  logic [11:0] write_addr;
  word_t write_data;
  logic [3:0] write_strb;
  bit in_reset;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    if (!i_rst_n) begin
      model_reset();
      in_reset <= 1'b1;
    end else begin
      in_reset <= 1'b0;
      for (int a = 0; a < 256; a += 4) view_setup[a] = model_read(12'(a));
      model_clock(write_completing, write_addr, write_data, write_strb, write_refused_now);
    end
  end

  always @(negedge i_clk) begin
    if (in_reset && !i_rst_n) begin
      if (pready || prdata != 0 || pslverr || irq || abort || enable)
        fail("an output is active in reset");
    end else if (i_rst_n) begin
      // PREADY rises one clock after the last reset edge
      if (!pready && !in_reset) fail("PREADY low outside reset");
      if (irq != ((m_irq_status & m_irq_enable) != 0))
        fail($sformatf("IRQ %0d with status %h enable %h", irq, m_irq_status, m_irq_enable));
      if (abort != m_abort_pulse)
        fail($sformatf("abort output %0d, expected %0d", abort, m_abort_pulse));
      if (enable != m_ctrl_enable[0]) fail("ENABLE output differs");
      if (ring_base != {m_ring_base_hi[7:0], m_ring_base_lo[31:8], 8'd0})
        fail("ring base output differs");
      if (ring_size != m_ring_size[15:0] || ring_tail != m_ring_tail[15:0])
        fail("ring size or tail output differs");
      if (qos != m_qos[23:0] || qos_override != m_qos_override[5:0]) fail("QoS outputs differ");
    end
  end

  // One APB transfer, setup then access, signals changed at falling edges
  task automatic apb(bit write, logic [11:0] addr, word_t data, logic [3:0] strb,
                     output word_t rdata, output bit error);
    word_t setup_value;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'd0;
    pprot = 3'($urandom);
    @(negedge i_clk);
    penable = 1'b1;
    setup_value = view_setup.exists(32'({addr[11:2], 2'b00})) ?
        view_setup[32'({addr[11:2], 2'b00})] : 0;
    write_completing = write;
    write_addr = addr;
    write_data = data;
    write_strb = strb;
    write_refused_now = write ? write_refused(addr, data, strb) : 1'b0;
    @(posedge i_clk);
    rdata = prdata;
    error = pslverr;
    @(negedge i_clk);
    write_completing = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;

    // Check the outcome against the register table
    if (!i_rst_n) return;
    if (write) begin
      writes++;
      if (error != write_refused_now)
        fail($sformatf(
             "write %h to %h strobes %b: PSLVERR %0d, expected %0d",
             data,
             addr,
             strb,
             error,
             write_refused_now
             ));
      if (write_refused_now) refusals++;
    end else begin
      word_t expected_now;
      bit undefined;
      reads++;
      undefined = (access_of(addr) == ACCESS_NONE);
      expected_now = undefined ? 0 : setup_value;
      if (error != undefined) fail($sformatf("read of %h: PSLVERR %0d", addr, error));
      if (rdata != expected_now)
        fail($sformatf("read of %h returned %h, expected %h", addr, rdata, expected_now));
    end
    if (error) slave_errors++;
  endtask

  task automatic write_reg(logic [11:0] addr, word_t data, logic [3:0] strb = 4'hF);
    word_t rdata;
    bit error;
    apb(1'b1, addr, data, strb, rdata, error);
  endtask

  task automatic read_reg(logic [11:0] addr, output word_t rdata);
    bit error;
    apb(1'b0, addr, 0, 4'h0, rdata, error);
  endtask

  task automatic idle(int unsigned count);
    repeat (count) @(negedge i_clk);
  endtask

  import "DPI-C" function int unsigned bkn_header_value(
    input string name,
    output int found
  );

  // Compare the software header with the register table
  task automatic check_header();
    int unsigned expected[string];
    int unsigned value;
    int found;
    string names[] = '{
        "ID",
        "VERSION",
        "CTRL",
        "STATUS",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "RING_BASE_LO",
        "RING_BASE_HI",
        "RING_SIZE",
        "RING_HEAD",
        "RING_TAIL",
        "PASS_DONE_COUNT",
        "DESC_ERROR_COUNT",
        "ABORT_COUNT",
        "SEGMENT_COUNT",
        "LAST_PASS_ID",
        "ERROR_INFO",
        "QOS",
        "QOS_OVERRIDE",
        "PERF_TRIANGLES",
        "PERF_CULLED",
        "PERF_HITS",
        "PERF_QUADS",
        "PERF_TILES",
        "PERF_HIZ_REJECTS",
        "PERF_PARKED",
        "PERF_CREDIT_STALLS",
        "PERF_SHADER_STALLS",
        "PERF_STREAM_STALLS",
        "PERF_READ_BEATS",
        "PERF_WRITE_BEATS",
        "PERF_BUSY_CLOCKS"
    };
    int unsigned offsets[] = '{
        'h000,
        'h004,
        'h008,
        'h00C,
        'h010,
        'h014,
        'h020,
        'h024,
        'h028,
        'h02C,
        'h030,
        'h040,
        'h044,
        'h048,
        'h04C,
        'h050,
        'h054,
        'h060,
        'h064,
        'h080,
        'h084,
        'h088,
        'h08C,
        'h090,
        'h094,
        'h098,
        'h09C,
        'h0A0,
        'h0A4,
        'h0A8,
        'h0AC,
        'h0B0
    };
    string irq_names[] = '{
        "PASS_DONE",
        "DESC_ERROR",
        "BUS_ERROR",
        "PROTOCOL_ERROR",
        "ABORT_DONE",
        "SEGMENT_DONE",
        "STRIP_DONE"
    };
    string status_names[] = '{"BUSY", "BINNING", "RENDERING", "ABORTING", "FETCHING"};
    string stream_names[] = '{"CMD", "LIST", "LOAD", "BIN", "STORE", "FLUSH"};
    foreach (names[i]) expected[names[i]] = offsets[i];
    foreach (irq_names[i]) expected[{"IRQ_", irq_names[i], "_MASK"}] = 1 << i;
    foreach (status_names[i]) expected[{"STATUS_", status_names[i], "_MASK"}] = 1 << i;
    foreach (stream_names[i]) expected[{"STREAM_", stream_names[i]}] = i;
    expected["ID_VALUE"] = 'h424B_4E31;
    expected["VERSION_VALUE"] = 'h0001_0000;
    expected["RING_SIZE_RESET"] = 1;
    expected["QOS_RESET"] = 'h004C_0480;
    expected["CTRL_ENABLE_MASK"] = 'h1;
    expected["CTRL_ABORT_MASK"] = 'h2;
    expected["IRQ_ALL_MASK"] = 'h7F;
    expected["RING_BASE_LO_ADDR_MASK"] = 'hFFFF_FF00;
    expected["RING_BASE_HI_ADDR_MASK"] = 'hFF;
    expected["RING_SIZE_MASK"] = 'hFFFF;
    expected["RING_TAIL_MASK"] = 'hFFFF;
    expected["ERROR_INFO_STREAM_MASK"] = 'h7;
    expected["ERROR_INFO_MANAGER_MASK"] = 'h100;
    expected["ERROR_INFO_RESP_MASK"] = 'h3_0000;
    expected["ERROR_INFO_VALID_MASK"] = 'h8000_0000;
    expected["QOS_OVERRIDE_MASK"] = 'h3F;
    foreach (expected[name]) begin
      value = bkn_header_value(name, found);
      if (found == 0) fail({"header has no BKN_", name});
      else if (value != expected[name])
        fail($sformatf("header BKN_%s is %h, expected %h", name, value, expected[name]));
    end
    $display("cycle %0d: %0d header values checked", cycle, expected.num());
  endtask

  // Read every defined register and compare with its reset value
  task automatic check_reset_values();
    word_t value;
    word_t expected[int unsigned];
    expected[12'h000] = 32'h424B_4E31;
    expected[12'h004] = 32'h0001_0000;
    expected[12'h008] = 0;
    expected[12'h010] = 0;
    expected[12'h014] = 0;
    expected[12'h020] = 0;
    expected[12'h024] = 0;
    expected[12'h028] = 1;
    expected[12'h030] = 0;
    expected[12'h040] = 0;
    expected[12'h044] = 0;
    expected[12'h048] = 0;
    expected[12'h04C] = 0;
    expected[12'h050] = 0;
    expected[12'h054] = 0;
    expected[12'h060] = 32'h004C_0480;
    expected[12'h064] = 0;
    for (int a = PERF_FIRST; a <= PERF_LAST; a += 4) expected[a] = 0;
    foreach (expected[a]) begin
      read_reg(12'(a), value);
      if (value != expected[a])
        fail($sformatf("reset value of %h is %h, expected %h", a, value, expected[a]));
    end
  endtask

  // Trigger an abort and read STATUS with its setup phase in the clock after the trigger: the
  // access phase of the CTRL write, or the response or return beat, whose event reaches this
  // block one clock later
  task automatic check_aborting_read(string what, int unsigned trigger, logic [4:0] block_status,
                                     word_t expected);
    word_t value;
    status = block_status;
    idle(2);
    if (trigger == 0) begin
      write_reg(REG_CTRL, 32'h3);
    end else begin
      if (trigger == 1) events.bus_error = 1'b1;
      else events.protocol_error = 1'b1;
      fork
        begin
          @(negedge i_clk);
          events = '0;
        end
      join_none
    end
    read_reg(REG_STATUS, value);
    if (value != expected)
      fail($sformatf("STATUS %h in the clock after %s, expected %h", value, what, expected));
    read_reg(REG_STATUS, value);
    if (!value[3])
      fail($sformatf("STATUS %h two clocks after %s", value, what));
    write_reg(REG_CTRL, 32'h0);
    write_reg(REG_IRQ_STATUS, 32'h7F);
    status = '0;
    idle(2);
  endtask

  task automatic apply_reset(int unsigned length);
    i_rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    idle(length);
  endtask

  initial begin
    int unsigned seed;
    word_t value;
    bit error;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "regs";
    seed = seed_hash(seed_name);
    void'($urandom(seed));
    $display("regs test: seed %s (%0d)", seed_name, seed);
    cycle = 0;
    failures = 0;
    reads = 0;
    writes = 0;
    slave_errors = 0;
    set_clear_collisions = 0;
    refusals = 0;
    write_completing = 1'b0;
    event_percent = 0;
    hold_status = 1'b1;
    status = '0;
    ring_head = '0;
    events = '0;
    perf = '0;
    abort_cancel = '0;
    error_info = '0;
    last_pass_id = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    model_reset();

    // Reset, then a read in the very first clock out of reset
    i_rst_n = 1'b0;
    idle(4);
    i_rst_n = 1'b1;
    read_reg(REG_ID, value);
    if (value != BKN_ID_VALUE) fail("first read after reset did not return the ID");
    check_reset_values();
    $display("cycle %0d: reset values checked", cycle);
    check_header();

    // Access types over the whole address space
    for (int a = 0; a < 4096; a += 4) begin
      if (access_of(12'(a)) == ACCESS_NONE && (a < 12'h100 || $urandom_range(15, 0) == 0)) begin
        apb(1'b0, 12'(a), 0, 0, value, error);
        apb(1'b1, 12'(a), $urandom, 4'hF, value, error);
      end
      if (access_of(12'(a)) == ACCESS_RO) apb(1'b1, 12'(a), $urandom, 4'hF, value, error);
    end
    check_reset_values();
    $display("cycle %0d: undefined and read-only addresses checked", cycle);

    // Read-write registers with every strobe pattern
    for (int round = 0; round < 4; round++) begin
      for (int s = 0; s < 16; s++) begin
        write_reg(REG_QOS, $urandom, 4'(s));
        read_reg(REG_QOS, value);
        write_reg(REG_IRQ_ENABLE, $urandom, 4'(s));
        read_reg(REG_IRQ_ENABLE, value);
        write_reg(REG_RING_BASE_LO, $urandom, 4'(s));
        read_reg(REG_RING_BASE_LO, value);
        write_reg(REG_RING_BASE_HI, $urandom, 4'(s));
        read_reg(REG_RING_BASE_HI, value);
        write_reg(REG_QOS_OVERRIDE, $urandom, 4'(s));
        read_reg(REG_QOS_OVERRIDE, value);
      end
    end

    // Ring registers: size, tail limit, refusal while enabled or busy
    write_reg(REG_RING_SIZE, 0);
    write_reg(REG_RING_SIZE, 8);
    write_reg(REG_RING_TAIL, 8);
    write_reg(REG_RING_TAIL, 7);
    write_reg(REG_RING_TAIL, 32'h0001_0003, 4'b0100);
    write_reg(REG_RING_TAIL, 3);
    write_reg(REG_CTRL, 1);
    write_reg(REG_RING_BASE_LO, 32'h1234_5600);
    write_reg(REG_RING_SIZE, 4);
    write_reg(REG_CTRL, 0);
    status = 5'b00001;
    write_reg(REG_RING_BASE_HI, 32'h12);
    status = 5'b00000;
    write_reg(REG_RING_BASE_HI, 32'h12);
    write_reg(REG_RING_SIZE, 2);
    write_reg(REG_RING_TAIL, 2);
    read_reg(REG_RING_TAIL, value);
    if (value != 3) fail($sformatf("RING_TAIL %0d after refused writes, expected 3", value));

    // Abort is a pulse and reads as 0
    write_reg(REG_CTRL, 3);
    read_reg(REG_CTRL, value);
    if (value != 1) fail($sformatf("CTRL reads %h after writing 3", value));
    write_reg(REG_CTRL, 2, 4'b0010);
    write_reg(REG_CTRL, 0);

    // Raise every source under every single enable; the per-clock check compares o_irq
    for (int enable_bit = 0; enable_bit < IRQ_BITS; enable_bit++) begin
      write_reg(REG_IRQ_ENABLE, 32'd1 << enable_bit);
      for (int source_bit = 0; source_bit < IRQ_BITS; source_bit++) begin
        @(negedge i_clk);
        events = status_events_t'(7'(1) << (IRQ_BITS - 1 - source_bit));
        @(negedge i_clk);
        events = '0;
        idle(1);
        if (irq != (source_bit == enable_bit))
          fail($sformatf("o_irq %0d with source %0d and enable %0d", irq, source_bit, enable_bit));
        write_reg(REG_IRQ_STATUS, 32'd1 << source_bit);
        read_reg(REG_IRQ_STATUS, value);
        if (value != 0) fail($sformatf("IRQ_STATUS %h after W1C of bit %0d", value, source_bit));
      end
    end
    write_reg(REG_IRQ_ENABLE, 0);
    $display("cycle %0d: every interrupt source checked under every single enable", cycle);

    // Interrupt set in the clock of its W1C clear: the set wins
    write_reg(REG_IRQ_ENABLE, 32'h7F);
    for (int bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin
      fork
        write_reg(REG_IRQ_STATUS, 32'h7F);
        begin
          @(negedge i_clk);
          events = status_events_t'(7'(1) << (IRQ_BITS - 1 - bit_index));
          @(negedge i_clk);
          events = '0;
        end
      join
      read_reg(REG_IRQ_STATUS, value);
      if (value != (32'd1 << bit_index))
        fail($sformatf("IRQ_STATUS %h after set and clear of bit %0d", value, bit_index));
      write_reg(REG_IRQ_STATUS, 32'h7F);
    end
    $display("cycle %0d: ring, abort and interrupt cases checked (%0d set-clear collisions)",
             cycle, set_clear_collisions);

    // Read STATUS in the clock after each abort trigger while a pass renders, then while idle
    check_aborting_read("CTRL.ABORT while rendering", 0, 5'b00101, 32'h0D);
    check_aborting_read("a bus error while rendering", 1, 5'b00101, 32'h0D);
    check_aborting_read("a return protocol error while binning", 2, 5'b00011, 32'h0B);
    check_aborting_read("CTRL.ABORT while idle", 0, 5'b00000, 32'h09);
    check_aborting_read("a bus error while idle", 1, 5'b00000, 32'h09);
    $display("cycle %0d: STATUS read in the clock after each abort trigger checked", cycle);

    // Random traffic with events, then a reset during a transfer
    event_percent = 20;
    hold_status   = 1'b0;
    sequencer_falls = 1'b1;
    fork
      begin
        forever begin
          @(negedge i_clk);
          drive_block_side();
        end
      end
    join_none
    for (int phase = 0; phase < 2; phase++) begin
      for (int i = 0; i < 6000; i++) begin
        logic [11:0] addr;
        int unsigned pick;
        pick = $urandom_range(99, 0);
        if (pick < 80) begin
          case ($urandom_range(
              23, 0
          ))
            0: addr = REG_ID;
            1: addr = REG_VERSION;
            2: addr = REG_CTRL;
            3: addr = REG_STATUS;
            4: addr = REG_IRQ_STATUS;
            5: addr = REG_IRQ_ENABLE;
            6: addr = REG_RING_BASE_LO;
            7: addr = REG_RING_BASE_HI;
            8: addr = REG_RING_SIZE;
            9: addr = REG_RING_HEAD;
            10: addr = REG_RING_TAIL;
            11: addr = REG_PASS_DONE_COUNT;
            12: addr = REG_DESC_ERROR_COUNT;
            13: addr = REG_ABORT_COUNT;
            14: addr = REG_SEGMENT_COUNT;
            15: addr = REG_LAST_PASS_ID;
            16: addr = REG_ERROR_INFO;
            17: addr = REG_QOS;
            18: addr = REG_QOS_OVERRIDE;
            19: addr = REG_PERF_TRIANGLES;
            20: addr = REG_PERF_CULLED;
            21: addr = REG_PERF_HITS;
            22: addr = REG_PERF_QUADS;
            default: addr = 12'(PERF_FIRST + 4 * $urandom_range(12, 0));
          endcase
        end else begin
          addr = 12'($urandom);
        end
        addr[1:0]   = 2'($urandom);
        hold_status = 1'b1;
        if ($urandom_range(1, 0) == 0) begin
          word_t data;
          data = $urandom;
          if (addr[11:2] == REG_RING_TAIL[11:2] && $urandom_range(1, 0) == 0)
            data = data % (m_ring_size + 1);
          if (addr[11:2] == REG_RING_SIZE[11:2]) data = data % 8;
          apb(1'b1, addr, data, 4'($urandom), value, error);
        end else begin
          apb(1'b0, addr, 0, 0, value, error);
        end
        hold_status = 1'b0;
        if ($urandom_range(3, 0) == 0) idle($urandom_range(3, 1));
      end
      if (phase == 0) begin
        $display("cycle %0d: reset in the middle of a transfer", cycle);
        fork
          begin
            word_t ignored;
            apb(1'b1, REG_QOS, $urandom, 4'hF, ignored, error);
          end
          begin
            @(negedge i_clk);
            apply_reset(5);
          end
        join
        i_rst_n = 1'b1;
        write_reg(REG_QOS_OVERRIDE, 32'h15);
        read_reg(REG_QOS_OVERRIDE, value);
        if (value != 32'h15)
          fail($sformatf("QOS_OVERRIDE %h after a write in the first clock", value));
        read_reg(REG_QOS, value);
        if (value != 32'h004C_0480)
          fail($sformatf("QOS %h in the first access after reset", value));
        $display("cycle %0d: out of reset", cycle);
      end
    end

    $display(
        "figures: %0d reads, %0d writes, %0d PSLVERR responses, %0d refused writes, %0d set-clear collisions",
        reads, writes, slave_errors, refusals, set_clear_collisions);
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", failures);
      $fatal(1);
    end
  end

endmodule
