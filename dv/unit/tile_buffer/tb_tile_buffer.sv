// Tile buffer ports, grants and fast clear against a word model

`timescale 1ns / 1ps

module tb_tile_buffer;

  import bkn_pkg::*;
  import tb_blend_pkg::tb_random;
  import tb_buffer_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int KINDS = 3;
  localparam int COLOR = 0;
  localparam int DEPTH = 1;
  localparam int STENCIL = 2;

  logic     clk = 1'b0;
  logic     rst_n = 1'b0;
  longint   cycle = 0;
  string    seed_name;
  int       cycles_to_run;
  int       errors = 0;
  tb_random random;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void report_error(string what);
    errors++;
    if (errors <= 20) $display("ERROR: [%0d] %s", cycle, what);
    if (errors >= 40) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  endfunction

  // Requests of every port, per kind and lane: a is retire or early depth, b is store or load,
  // c the second colour store read
  typedef struct {
    bit          a_rd;
    int          a_rd_addr;
    bit          b_rd;
    int          b_rd_addr;
    bit          c_rd;
    int          c_rd_addr;
    bit          a_wr;
    int          a_wr_addr;
    ram_word_t   a_wr_data;
    logic [31:0] a_wr_mask;
    bit          b_wr;
    int          b_wr_addr;
    ram_word_t   b_wr_data;
    logic [31:0] b_wr_mask;
  } port_t;

  port_t                                 port                   [KINDS][LANES];

  logic          [PASS_COPIES-1:0]       rnd_valid = '0;
  pass_t         [PASS_COPIES-1:0]       rnd_pass = '0;
  logic          [      LANES-1:0]       color_rd_en;
  color_addr_t   [      LANES-1:0]       color_rd_addr;
  ram_word_t     [      LANES-1:0]       color_rd_data;
  logic          [      LANES-1:0]       color_wr_en;
  color_addr_t   [      LANES-1:0]       color_wr_addr;
  ram_word_t     [      LANES-1:0]       color_wr_data;
  logic          [      LANES-1:0][31:0] color_wr_mask;
  logic          [      LANES-1:0]       zs_depth_rd_en;
  logic          [      LANES-1:0]       zs_depth_rd_grant;
  depth_addr_t   [      LANES-1:0]       zs_depth_rd_addr;
  ram_word_t     [      LANES-1:0]       zs_depth_rd_data;
  logic          [      LANES-1:0]       zs_depth_wr_en;
  depth_addr_t   [      LANES-1:0]       zs_depth_wr_addr;
  ram_word_t     [      LANES-1:0]       zs_depth_wr_data;
  logic          [      LANES-1:0][31:0] zs_depth_wr_mask;
  logic          [      LANES-1:0]       zs_stencil_rd_en;
  logic          [      LANES-1:0]       zs_stencil_rd_grant;
  stencil_addr_t [      LANES-1:0]       zs_stencil_rd_addr;
  ram_word_t     [      LANES-1:0]       zs_stencil_rd_data;
  logic          [      LANES-1:0]       zs_stencil_wr_en;
  stencil_addr_t [      LANES-1:0]       zs_stencil_wr_addr;
  ram_word_t     [      LANES-1:0]       zs_stencil_wr_data;
  logic          [      LANES-1:0][31:0] zs_stencil_wr_mask;
  logic          [      LANES-1:0]       store_color_rd_en;
  logic          [      LANES-1:0]       store_color_rd_grant;
  color_addr_t   [      LANES-1:0]       store_color_rd_addr;
  ram_word_t     [      LANES-1:0]       store_color_rd_data;
  logic          [      LANES-1:0]       store_color2_rd_en;
  logic          [      LANES-1:0]       store_color2_rd_grant;
  color_addr_t   [      LANES-1:0]       store_color2_rd_addr;
  ram_word_t     [      LANES-1:0]       store_color2_rd_data;
  logic          [      LANES-1:0]       store_depth_rd_en;
  logic          [      LANES-1:0]       store_depth_rd_grant;
  depth_addr_t   [      LANES-1:0]       store_depth_rd_addr;
  ram_word_t     [      LANES-1:0]       store_depth_rd_data;
  logic          [      LANES-1:0]       store_stencil_rd_en;
  logic          [      LANES-1:0]       store_stencil_rd_grant;
  stencil_addr_t [      LANES-1:0]       store_stencil_rd_addr;
  ram_word_t     [      LANES-1:0]       store_stencil_rd_data;
  logic          [      LANES-1:0]       load_color_wr_en;
  logic          [      LANES-1:0]       load_color_wr_grant;
  color_addr_t   [      LANES-1:0]       load_color_wr_addr;
  ram_word_t     [      LANES-1:0]       load_color_wr_data;
  logic          [      LANES-1:0][31:0] load_color_wr_mask;
  logic          [      LANES-1:0]       load_depth_wr_en;
  logic          [      LANES-1:0]       load_depth_wr_grant;
  depth_addr_t   [      LANES-1:0]       load_depth_wr_addr;
  ram_word_t     [      LANES-1:0]       load_depth_wr_data;
  logic          [      LANES-1:0][31:0] load_depth_wr_mask;
  logic          [      LANES-1:0]       load_stencil_wr_en;
  logic          [      LANES-1:0]       load_stencil_wr_grant;
  stencil_addr_t [      LANES-1:0]       load_stencil_wr_addr;
  ram_word_t     [      LANES-1:0]       load_stencil_wr_data;
  logic          [      LANES-1:0][31:0] load_stencil_wr_mask;
  logic                                  clear_valid = 1'b0;
  tile_slot_t                            clear_slot = '0;
  copy_t                                 clear_copy = '0;

  // Drive the ports from the request table
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      color_rd_en[lane] = port[COLOR][lane].a_rd;
      color_rd_addr[lane] = color_addr_t'(port[COLOR][lane].a_rd_addr);
      store_color_rd_en[lane] = port[COLOR][lane].b_rd;
      store_color_rd_addr[lane] = color_addr_t'(port[COLOR][lane].b_rd_addr);
      store_color2_rd_en[lane] = port[COLOR][lane].c_rd;
      store_color2_rd_addr[lane] = color_addr_t'(port[COLOR][lane].c_rd_addr);
      color_wr_en[lane] = port[COLOR][lane].a_wr;
      color_wr_addr[lane] = color_addr_t'(port[COLOR][lane].a_wr_addr);
      color_wr_data[lane] = port[COLOR][lane].a_wr_data;
      color_wr_mask[lane] = port[COLOR][lane].a_wr_mask;
      load_color_wr_en[lane] = port[COLOR][lane].b_wr;
      load_color_wr_addr[lane] = color_addr_t'(port[COLOR][lane].b_wr_addr);
      load_color_wr_data[lane] = port[COLOR][lane].b_wr_data;
      load_color_wr_mask[lane] = port[COLOR][lane].b_wr_mask;
      zs_depth_rd_en[lane] = port[DEPTH][lane].a_rd;
      zs_depth_rd_addr[lane] = depth_addr_t'(port[DEPTH][lane].a_rd_addr);
      store_depth_rd_en[lane] = port[DEPTH][lane].b_rd;
      store_depth_rd_addr[lane] = depth_addr_t'(port[DEPTH][lane].b_rd_addr);
      zs_depth_wr_en[lane] = port[DEPTH][lane].a_wr;
      zs_depth_wr_addr[lane] = depth_addr_t'(port[DEPTH][lane].a_wr_addr);
      zs_depth_wr_data[lane] = port[DEPTH][lane].a_wr_data;
      zs_depth_wr_mask[lane] = port[DEPTH][lane].a_wr_mask;
      load_depth_wr_en[lane] = port[DEPTH][lane].b_wr;
      load_depth_wr_addr[lane] = depth_addr_t'(port[DEPTH][lane].b_wr_addr);
      load_depth_wr_data[lane] = port[DEPTH][lane].b_wr_data;
      load_depth_wr_mask[lane] = port[DEPTH][lane].b_wr_mask;
      zs_stencil_rd_en[lane] = port[STENCIL][lane].a_rd;
      zs_stencil_rd_addr[lane] = stencil_addr_t'(port[STENCIL][lane].a_rd_addr);
      store_stencil_rd_en[lane] = port[STENCIL][lane].b_rd;
      store_stencil_rd_addr[lane] = stencil_addr_t'(port[STENCIL][lane].b_rd_addr);
      zs_stencil_wr_en[lane] = port[STENCIL][lane].a_wr;
      zs_stencil_wr_addr[lane] = stencil_addr_t'(port[STENCIL][lane].a_wr_addr);
      zs_stencil_wr_data[lane] = port[STENCIL][lane].a_wr_data;
      zs_stencil_wr_mask[lane] = port[STENCIL][lane].a_wr_mask;
      load_stencil_wr_en[lane] = port[STENCIL][lane].b_wr;
      load_stencil_wr_addr[lane] = stencil_addr_t'(port[STENCIL][lane].b_wr_addr);
      load_stencil_wr_data[lane] = port[STENCIL][lane].b_wr_data;
      load_stencil_wr_mask[lane] = port[STENCIL][lane].b_wr_mask;
    end
  end

  bkn_tile_buffer u_dut (
      .i_clk                   (clk),
      .i_rst_n                 (rst_n),
      .i_rnd_valid             (rnd_valid),
      .i_rnd_pass              (rnd_pass),
      .i_color_rd_en           (color_rd_en),
      .i_color_rd_addr         (color_rd_addr),
      .o_color_rd_data         (color_rd_data),
      .i_color_wr_en           (color_wr_en),
      .i_color_wr_addr         (color_wr_addr),
      .i_color_wr_data         (color_wr_data),
      .i_color_wr_mask         (color_wr_mask),
      .i_zs_depth_rd_en        (zs_depth_rd_en),
      .o_zs_depth_rd_grant     (zs_depth_rd_grant),
      .i_zs_depth_rd_addr      (zs_depth_rd_addr),
      .o_zs_depth_rd_data      (zs_depth_rd_data),
      .i_zs_depth_wr_en        (zs_depth_wr_en),
      .i_zs_depth_wr_addr      (zs_depth_wr_addr),
      .i_zs_depth_wr_data      (zs_depth_wr_data),
      .i_zs_depth_wr_mask      (zs_depth_wr_mask),
      .i_zs_stencil_rd_en      (zs_stencil_rd_en),
      .o_zs_stencil_rd_grant   (zs_stencil_rd_grant),
      .i_zs_stencil_rd_addr    (zs_stencil_rd_addr),
      .o_zs_stencil_rd_data    (zs_stencil_rd_data),
      .i_zs_stencil_wr_en      (zs_stencil_wr_en),
      .i_zs_stencil_wr_addr    (zs_stencil_wr_addr),
      .i_zs_stencil_wr_data    (zs_stencil_wr_data),
      .i_zs_stencil_wr_mask    (zs_stencil_wr_mask),
      .i_store_color_rd_en     (store_color_rd_en),
      .o_store_color_rd_grant  (store_color_rd_grant),
      .i_store_color_rd_addr   (store_color_rd_addr),
      .o_store_color_rd_data   (store_color_rd_data),
      .i_store_color2_rd_en    (store_color2_rd_en),
      .o_store_color2_rd_grant (store_color2_rd_grant),
      .i_store_color2_rd_addr  (store_color2_rd_addr),
      .o_store_color2_rd_data  (store_color2_rd_data),
      .i_store_depth_rd_en     (store_depth_rd_en),
      .o_store_depth_rd_grant  (store_depth_rd_grant),
      .i_store_depth_rd_addr   (store_depth_rd_addr),
      .o_store_depth_rd_data   (store_depth_rd_data),
      .i_store_stencil_rd_en   (store_stencil_rd_en),
      .o_store_stencil_rd_grant(store_stencil_rd_grant),
      .i_store_stencil_rd_addr (store_stencil_rd_addr),
      .o_store_stencil_rd_data (store_stencil_rd_data),
      .i_load_color_wr_en      (load_color_wr_en),
      .o_load_color_wr_grant   (load_color_wr_grant),
      .i_load_color_wr_addr    (load_color_wr_addr),
      .i_load_color_wr_data    (load_color_wr_data),
      .i_load_color_wr_mask    (load_color_wr_mask),
      .i_load_depth_wr_en      (load_depth_wr_en),
      .o_load_depth_wr_grant   (load_depth_wr_grant),
      .i_load_depth_wr_addr    (load_depth_wr_addr),
      .i_load_depth_wr_data    (load_depth_wr_data),
      .i_load_depth_wr_mask    (load_depth_wr_mask),
      .i_load_stencil_wr_en    (load_stencil_wr_en),
      .o_load_stencil_wr_grant (load_stencil_wr_grant),
      .i_load_stencil_wr_addr  (load_stencil_wr_addr),
      .i_load_stencil_wr_data  (load_stencil_wr_data),
      .i_load_stencil_wr_mask  (load_stencil_wr_mask),
      .i_clear_valid           (clear_valid),
      .i_clear_slot            (clear_slot),
      .i_clear_zs_slot         (clear_slot),
      .i_clear_copy            (clear_copy)
  );

  // Model: words, clear flags, bank layouts and the read turn of each shared port. A bank takes
  // a new layout only while all its slots are free, so a colour word that is neither cleared nor
  // wholly written since the layout of its bank last changed is unknown and its reads are not
  // checked.
  localparam int WORDS[KINDS] = '{COLOR_LANE_WORDS, DEPTH_LANE_WORDS, STENCIL_LANE_WORDS};
  localparam int BANK_BITS[KINDS] = '{9, 7, 5};

  ram_word_t memory         [      KINDS] [LANES] [COLOR_LANE_WORDS];
  bit        cleared        [      KINDS] [LANES] [COLOR_LANE_WORDS];
  bit        unknown        [      LANES] [COLOR_LANE_WORDS];
  int        bank_slots_log2[      BANKS];
  int        slot_copy      [      BANKS] [   16];
  layout_t   layout         [PASS_COPIES];

  function automatic ram_word_t pattern(int kind, int addr);
    int bank;
    int local_addr;
    int shift;
    int slot;
    int copy;
    int offset;
    int region;
    pass_t pass;
    bank = addr >> BANK_BITS[kind];
    local_addr = addr % (1 << BANK_BITS[kind]);
    shift = BANK_BITS[kind] - bank_slots_log2[bank];
    slot = local_addr >> shift;
    copy = slot_copy[bank][slot];
    offset = local_addr % (1 << shift);
    pass = rnd_pass[copy];
    case (kind)
      COLOR: begin
        region = 0;
        for (int target = 1; target < 4; target++) begin
          if (offset >= layout[copy].region_base[target]) region = target;
        end
        if (pass.desc.target[region].format == FORMAT_RGBA16F)
          return {4{pass.desc.target[region].clear}};
        return {8{pass.desc.target[region].clear[31:0]}};
      end
      DEPTH: begin
        if (pass.desc.depth_format == DEPTH_D32F_S8) return {8{clamp_depth(pass.desc.depth_clear)}};
        return {8{pass.desc.stencil_clear, depth_d24(pass.desc.depth_clear)}};
      end
      default: return {32{pass.desc.stencil_clear}};
    endcase
  endfunction

  // Layout of a bank in the current clock, which a clear changes at once
  function automatic int layout_now(int bank);
    if (clear_valid && (int'(clear_slot[4]) == bank)) return $clog2(layout[clear_copy].slots);
    return bank_slots_log2[bank];
  endfunction

  // A colour bank has one RAM per smallest slot, a depth or stencil bank one RAM, and requests
  // meet only within one RAM. A slot of two or more colour RAMs keeps word w in the one of its
  // RAMs whose lowest index bit is w[0] xor w[1].
  function automatic int part(int kind, int addr);
    int index;
    if (kind != COLOR) return addr >> BANK_BITS[kind];
    index = addr >> (BANK_BITS[kind] - 4);
    if (layout_now(addr >> BANK_BITS[kind]) < 4) index = (index & ~1) | ((addr ^ (addr >> 1)) & 1);
    return index;
  endfunction

  // Forget the colour words of a bank whose layout changes
  function automatic void forget_bank(int bank);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int word = 0; word < (1 << BANK_BITS[COLOR]); word++)
        unknown[lane][(bank<<BANK_BITS[COLOR])+word] = 1;
    end
  endfunction

  function automatic bit checkable(int kind, int lane, int addr);
    return (kind != COLOR) || cleared[kind][lane][addr] || !unknown[lane][addr];
  endfunction

  function automatic ram_word_t read_word(int kind, int lane, int addr);
    return cleared[kind][lane][addr] ? pattern(kind, addr) : memory[kind][lane][addr];
  endfunction

  function automatic void write_word(int kind, int lane, int addr, ram_word_t data,
                                     logic [31:0] mask);
    ram_word_t fill;
    fill = pattern(kind, addr);
    for (int index = 0; index < 32; index++) begin
      if (mask[index]) memory[kind][lane][addr][8*index+:8] = data[8*index+:8];
      else if (cleared[kind][lane][addr]) memory[kind][lane][addr][8*index+:8] = fill[8*index+:8];
    end
    if ((kind == COLOR) && (cleared[kind][lane][addr] || (mask == '1))) unknown[lane][addr] = 0;
    cleared[kind][lane][addr] = 0;
  endfunction

  // Expected grants and read data of this clock
  bit        expect_b_rd_grant [KINDS][LANES];
  bit        expect_c_rd_grant [LANES];
  ram_word_t expect_c_data     [LANES];
  bit        check_c           [LANES];
  int        second_reads = 0;
  int        second_denied = 0;
  int        unknown_reads = 0;
  bit        expect_a_rd_grant [KINDS][LANES];
  bit        expect_b_wr_grant [KINDS][LANES];
  ram_word_t expect_a_data     [KINDS][LANES];
  ram_word_t expect_b_data     [KINDS][LANES];
  bit        check_a           [KINDS][LANES];
  bit        check_b           [KINDS][LANES];
  int        reads_checked = 0;
  int        cleared_reads = 0;
  int        store_denied = 0;
  int        load_denied = 0;
  int        mirror_reads = 0;
  int        clears = 0;
  bit        disjoint;
  int        disjoint_writes [KINDS];
  int        disjoint_cleared[KINDS];
  int        last_write_addr [KINDS][LANES];
  bit        last_write_valid[KINDS][LANES];
  bit        last_write_clear[KINDS][LANES];
  logic [31:0] last_write_mask[KINDS][LANES];

  function automatic void decide_grants();
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        port_t request;
        bit same_part;
        request = port[kind][lane];
        same_part = part(kind, request.a_rd_addr) == part(kind, request.b_rd_addr);
        expect_a_rd_grant[kind][lane] = request.a_rd;
        expect_b_rd_grant[kind][lane] = request.b_rd;
        // Depth and stencil store reads take their mirror, so only colour reads meet
        if (request.a_rd && request.b_rd && same_part && (kind == COLOR)) expect_b_rd_grant[kind][lane] = 0;
        expect_b_wr_grant[kind][lane] = request.b_wr
            && !(request.a_wr && (part(kind, request.a_wr_addr) == part(kind, request.b_wr_addr)));
      end
    end
    // The second store read takes a colour RAM that neither other read asks for
    for (int lane = 0; lane < LANES; lane++) begin
      port_t request;
      request = port[COLOR][lane];
      expect_c_rd_grant[lane] = request.c_rd
          && !(request.a_rd && (part(COLOR, request.a_rd_addr) == part(COLOR, request.c_rd_addr)))
          && !(request.b_rd && (part(COLOR, request.b_rd_addr) == part(COLOR, request.c_rd_addr)));
    end
  endfunction

  function automatic void check_grants();
    for (int lane = 0; lane < LANES; lane++) begin
      if (store_color_rd_grant[lane] !== expect_b_rd_grant[COLOR][lane])
        report_error("store colour read grant");
      if (store_color2_rd_grant[lane] !== expect_c_rd_grant[lane])
        report_error("second store colour read grant");
      if (zs_depth_rd_grant[lane] !== expect_a_rd_grant[DEPTH][lane])
        report_error("depth read grant");
      if (store_depth_rd_grant[lane] !== expect_b_rd_grant[DEPTH][lane])
        report_error("store depth read grant");
      if (zs_stencil_rd_grant[lane] !== expect_a_rd_grant[STENCIL][lane])
        report_error("stencil read grant");
      if (store_stencil_rd_grant[lane] !== expect_b_rd_grant[STENCIL][lane])
        report_error("store stencil read grant");
      if (load_color_wr_grant[lane] !== expect_b_wr_grant[COLOR][lane])
        report_error("load colour write grant");
      if (load_depth_wr_grant[lane] !== expect_b_wr_grant[DEPTH][lane])
        report_error("load depth write grant");
      if (load_stencil_wr_grant[lane] !== expect_b_wr_grant[STENCIL][lane])
        report_error("load stencil write grant");
    end
  endfunction

  // Apply the clock: reads see the words before this clock's writes
  function automatic void apply_clock();
    for (int bank = 0; bank < BANKS; bank++) begin
      if (layout_now(bank) != bank_slots_log2[bank]) forget_bank(bank);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      port_t request;
      request = port[COLOR][lane];
      check_c[lane] = expect_c_rd_grant[lane] && checkable(COLOR, lane, request.c_rd_addr);
      if (check_c[lane]) expect_c_data[lane] = read_word(COLOR, lane, request.c_rd_addr);
      if (expect_c_rd_grant[lane] && !check_c[lane]) unknown_reads++;
      if (expect_c_rd_grant[lane]) second_reads++;
      if (request.c_rd && !expect_c_rd_grant[lane]) second_denied++;
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        port_t request;
        request = port[kind][lane];
        check_a[kind][lane] = expect_a_rd_grant[kind][lane] && checkable(kind, lane, request.a_rd_addr);
        check_b[kind][lane] = expect_b_rd_grant[kind][lane] && checkable(kind, lane, request.b_rd_addr);
        unknown_reads += int'(expect_a_rd_grant[kind][lane] && !check_a[kind][lane])
            + int'(expect_b_rd_grant[kind][lane] && !check_b[kind][lane]);
        if (check_a[kind][lane]) begin
          expect_a_data[kind][lane] = read_word(kind, lane, request.a_rd_addr);
          cleared_reads += int'(cleared[kind][lane][request.a_rd_addr]);
        end
        if (check_b[kind][lane]) begin
          expect_b_data[kind][lane] = read_word(kind, lane, request.b_rd_addr);
          cleared_reads += int'(cleared[kind][lane][request.b_rd_addr]);
        end
        if (request.b_rd && !expect_b_rd_grant[kind][lane]) store_denied++;
        if (request.b_wr && !expect_b_wr_grant[kind][lane]) load_denied++;
        if (request.a_rd && request.b_rd && (kind != COLOR)
            && (part(kind, request.a_rd_addr) == part(kind, request.b_rd_addr))) begin
          mirror_reads++;
        end
      end
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        port_t request;
        request = port[kind][lane];
        if (request.a_wr && last_write_valid[kind][lane] && (last_write_addr[kind][lane] == request.a_wr_addr)
            && ((last_write_mask[kind][lane] & request.a_wr_mask) == '0)) begin
          disjoint_writes[kind]++;
          disjoint_cleared[kind] += int'(last_write_clear[kind][lane]);
        end
        last_write_valid[kind][lane] = request.a_wr;
        last_write_addr[kind][lane] = request.a_wr_addr;
        last_write_mask[kind][lane] = request.a_wr_mask;
        last_write_clear[kind][lane] = request.a_wr && cleared[kind][lane][request.a_wr_addr];
        if (request.a_wr)
          write_word(kind, lane, request.a_wr_addr, request.a_wr_data, request.a_wr_mask);
        if (expect_b_wr_grant[kind][lane])
          write_word(kind, lane, request.b_wr_addr, request.b_wr_data, request.b_wr_mask);
      end
    end
    if (clear_valid) begin
      int bank;
      bank = clear_slot[4];
      bank_slots_log2[bank] = $clog2(layout[clear_copy].slots);
      slot_copy[bank][clear_slot[3:0]] = int'(clear_copy);
      for (int kind = 0; kind < KINDS; kind++) begin
        int shift;
        shift = BANK_BITS[kind] - bank_slots_log2[bank];
        for (int word = 0; word < (1 << BANK_BITS[kind]); word++) begin
          if ((word >> shift) == int'(clear_slot[3:0])) begin
            for (int lane = 0; lane < LANES; lane++) begin
              cleared[kind][lane][(bank<<BANK_BITS[kind])+word] = 1;
              if (kind == COLOR) unknown[lane][(bank<<BANK_BITS[kind])+word] = 0;
            end
          end
        end
      end
      clears++;
    end
  endfunction

  function automatic void check_reads();
    for (int lane = 0; lane < LANES; lane++) begin
      if (check_a[COLOR][lane] && (color_rd_data[lane] !== expect_a_data[COLOR][lane])) begin
        report_error($sformatf(
                     "lane %0d retire read %h, expected %h",
                     lane,
                     color_rd_data[lane],
                     expect_a_data[COLOR][lane]
                     ));
      end
      if (check_b[COLOR][lane] && (store_color_rd_data[lane] !== expect_b_data[COLOR][lane])) begin
        report_error($sformatf(
                     "lane %0d store colour read %h, expected %h",
                     lane,
                     store_color_rd_data[lane],
                     expect_b_data[COLOR][lane]
                     ));
      end
      if (check_a[DEPTH][lane] && (zs_depth_rd_data[lane] !== expect_a_data[DEPTH][lane])) begin
        report_error($sformatf(
                     "lane %0d depth read %h, expected %h",
                     lane,
                     zs_depth_rd_data[lane],
                     expect_a_data[DEPTH][lane]
                     ));
      end
      if (check_b[DEPTH][lane] && (store_depth_rd_data[lane] !== expect_b_data[DEPTH][lane])) begin
        report_error($sformatf(
                     "lane %0d store depth read %h, expected %h",
                     lane,
                     store_depth_rd_data[lane],
                     expect_b_data[DEPTH][lane]
                     ));
      end
      if (check_a[STENCIL][lane] && (zs_stencil_rd_data[lane] !== expect_a_data[STENCIL][lane])) begin
        report_error($sformatf(
                     "lane %0d stencil read %h, expected %h",
                     lane,
                     zs_stencil_rd_data[lane],
                     expect_a_data[STENCIL][lane]
                     ));
      end
      if (check_b[STENCIL][lane] && (store_stencil_rd_data[lane] !== expect_b_data[STENCIL][lane])) begin
        report_error($sformatf(
                     "lane %0d store stencil read %h, expected %h",
                     lane,
                     store_stencil_rd_data[lane],
                     expect_b_data[STENCIL][lane]
                     ));
      end
      if (check_c[lane] && (store_color2_rd_data[lane] !== expect_c_data[lane])) begin
        report_error($sformatf(
                     "lane %0d second store colour read %h, expected %h",
                     lane,
                     store_color2_rd_data[lane],
                     expect_c_data[lane]
                     ));
      end
      reads_checked += int'(check_c[lane]);
      for (int kind = 0; kind < KINDS; kind++) begin
        reads_checked += int'(check_a[kind][lane]) + int'(check_b[kind][lane]);
      end
    end
  endfunction

  // Addresses gather in two slots per bank so that clears, writes and reads meet
  function automatic int random_addr(int kind);
    int bank;
    int copy;
    int shift;
    int slot;
    bank  = int'(random.below(2));
    copy  = bank;
    shift = BANK_BITS[kind] - $clog2(layout[copy].slots);
    slot  = int'(random.below((layout[copy].slots > 2) ? 2 : layout[copy].slots));
    return (bank << BANK_BITS[kind]) + (slot << shift) + int'(random.below(1 << shift));
  endfunction

  function automatic logic [31:0] random_mask(int kind);
    logic [31:0] mask;
    if (random.chance(30)) return '1;
    for (int group = 0; group < 8; group++) begin
      if (kind == COLOR) mask[4*group+:4] = random.chance(50) ? 4'hF : 4'h0;
      else mask[4*group+:4] = 4'(random.below(16));
    end
    return mask;
  endfunction

  function automatic ram_word_t random_word();
    ram_word_t word;
    for (int part = 0; part < 8; part++) word[32*part+:32] = 32'(random.next());
    return word;
  endfunction

  function automatic void randomize_ports(int load);
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        port[kind][lane].a_rd = random.chance(load);
        port[kind][lane].a_rd_addr = random_addr(kind);
        port[kind][lane].b_rd = random.chance(load);
        port[kind][lane].b_rd_addr = random_addr(kind);
        // Read a neighbour of the store word, as a store step does, or any word
        port[kind][lane].c_rd = (kind == COLOR) && random.chance(load);
        port[kind][lane].c_rd_addr = random.chance(70)
            ? (port[kind][lane].b_rd_addr ^ (1 + int'(random.below(3)))) : random_addr(kind);
        port[kind][lane].a_wr = random.chance(load);
        port[kind][lane].a_wr_addr = random_addr(kind);
        port[kind][lane].a_wr_data = random_word();
        port[kind][lane].a_wr_mask = random_mask(kind);
        port[kind][lane].b_wr = random.chance(load);
        port[kind][lane].b_wr_addr = random_addr(kind);
        port[kind][lane].b_wr_data = random_word();
        port[kind][lane].b_wr_mask = (kind == COLOR) ? random_mask(kind) : random_mask(kind);
      end
    end
  endfunction

  function automatic void quiet_ports();
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int lane = 0; lane < LANES; lane++) port[kind][lane] = '{default: 0};
    end
  endfunction

  function automatic void make_passes();
    for (int copy = 0; copy < PASS_COPIES; copy++) begin
      pass_t pass;
      pass = '0;
      pass.desc.tile_size = tile_size_e'(random.below(3));
      pass.desc.samples = samples_e'(random.below(3));
      pass.desc.targets_m1 = 2'(random.below(4));
      pass.desc.depth_format = depth_format_e'(random.below(3));
      for (int target = 0; target < 4; target++) begin
        pass.desc.target[target].format = color_format_e'(random.below(4));
        pass.desc.target[target].clear  = {32'(random.next()), 32'(random.next())};
      end
      while (color_footprint(pass) > 65536) pass.desc.targets_m1 = pass.desc.targets_m1 - 2'd1;
      pass.desc.depth_clear = depth_value(int'(random.below(8)), 32'(random.next()));
      pass.desc.stencil_clear = 8'(random.next());
      pass.derived.slots_per_bank = 5'(slots_for(pass));
      pass.derived.zs_slots_per_bank = pass.derived.slots_per_bank;
      pass.derived.tile_slot_stride = 17'(65536 / slots_for(pass));
      rnd_pass[copy] = pass;
      layout[copy] = layout_of(pass);
      $display(
          "[tile_buffer] copy %0d: %0d samples, %0d targets, depth %s, depth clear %h, %0d slots per bank",
          copy, layout[copy].samples, layout[copy].targets, pass.desc.depth_format.name(),
          pass.desc.depth_clear, layout[copy].slots);
    end
  endfunction

  function automatic void reset_model();
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_slots_log2[bank] != 0) forget_bank(bank);
      bank_slots_log2[bank] = 0;
      for (int slot = 0; slot < 16; slot++) slot_copy[bank][slot] = 0;
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int word = 0; word < COLOR_LANE_WORDS; word++) cleared[kind][lane][word] = 0;
        check_a[kind][lane] = 0;
        check_b[kind][lane] = 0;
      end
    end
    for (int lane = 0; lane < LANES; lane++) check_c[lane] = 0;
  endfunction

  // The model follows every rising edge, and the checks every falling edge once the drive has settled
  bit model_on = 0;
  bit grants_checked = 0;

  always @(posedge clk) begin
    if (model_on) apply_clock();
  end

  always @(negedge clk) begin
    if (model_on) begin
      check_reads();
      #1;
      decide_grants();
      if (grants_checked) check_grants();
    end
  end

  // Write the word of the last clock's write again with other bytes, and often read it between
  function automatic void follow_writes();
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (last_write_valid[kind][lane] && random.chance(60)) begin
          logic [31:0] mask;
          mask = random_mask(kind) & ~last_write_mask[kind][lane];
          if (mask == '0) mask = ~last_write_mask[kind][lane];
          if (mask != '0) begin
            port[kind][lane].a_wr = 1;
            port[kind][lane].a_wr_addr = last_write_addr[kind][lane];
            port[kind][lane].a_wr_mask = mask;
            if (random.chance(50)) begin
              port[kind][lane].a_rd = 1;
              port[kind][lane].a_rd_addr = last_write_addr[kind][lane];
            end
          end
        end
      end
    end
  endfunction

  // One clock of random traffic, driven at the falling edge
  task automatic run_clock(int load, int clear_percent);
    randomize_ports(load);
    if (disjoint) follow_writes();
    clear_valid = random.chance(clear_percent);
    clear_copy = copy_t'(random.below(2));
    clear_slot = tile_slot_t
        '((int'(clear_copy) << 4) +
          int'(random.below((layout[clear_copy].slots > 2) ? 2 : layout[clear_copy].slots)));
    @(negedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "tile_buffer";
    if (!$value$plusargs("cycles=%d", cycles_to_run)) cycles_to_run = 20000;
    disjoint = $test$plusargs("disjoint");
    for (int kind = 0; kind < KINDS; kind++) begin
      disjoint_writes[kind] = 0;
      disjoint_cleared[kind] = 0;
      for (int lane = 0; lane < LANES; lane++) last_write_valid[kind][lane] = 0;
    end
    random = new(seed_name);
    $display("[tile_buffer] seed %s, %0d cycles", seed_name, cycles_to_run);
    make_passes();
    rnd_valid = '1;
    quiet_ports();
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_on = 1;

    // Fill every word once so that the model knows the RAM
    for (int word = 0; word < COLOR_LANE_WORDS; word++) begin
      quiet_ports();
      for (int kind = 0; kind < KINDS; kind++) begin
        if (word < WORDS[kind]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            port[kind][lane].a_wr = 1;
            port[kind][lane].a_wr_addr = word;
            port[kind][lane].a_wr_data = random_word();
            port[kind][lane].a_wr_mask = '1;
          end
        end
      end
      @(negedge clk);
    end
    grants_checked = 1;
    $display("[tile_buffer] RAM filled at cycle %0d", cycle);

    for (int step = 0; step < cycles_to_run; step++) begin
      if (step == cycles_to_run / 2) begin
        // Reset in traffic, then an access in the first clock after it
        $display("[tile_buffer] reset at cycle %0d", cycle);
        quiet_ports();
        clear_valid = 1'b0;
        model_on = 0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        reset_model();
        rst_n = 1'b1;
        model_on = 1;
        for (int lane = 0; lane < LANES; lane++) begin
          port[COLOR][lane].a_rd = 1;
          port[COLOR][lane].a_rd_addr = random_addr(COLOR);
          port[DEPTH][lane].b_rd = 1;
          port[DEPTH][lane].b_rd_addr = random_addr(DEPTH);
        end
        @(negedge clk);
      end
      run_clock((step % 3000 < 1500) ? 60 : 25, disjoint ? 5 : 2);
      if (step % 5000 == 4999)
        $display("[tile_buffer] %0d clocks, %0d reads checked", step + 1, reads_checked);
    end
    quiet_ports();
    repeat (3) @(negedge clk);

    $display("[tile_buffer] %0d reads checked, %0d of them of cleared words, %0d clears",
             reads_checked, cleared_reads, clears);
    $display("[tile_buffer] second store reads: %0d granted, %0d waited, %0d reads of words unknown after a layout change",
             second_reads, second_denied, unknown_reads);
    $display(
        "[tile_buffer] store reads waited %0d times, load writes waited %0d times, %0d depth or stencil store reads beside a test read of their RAM",
        store_denied, load_denied, mirror_reads);
    if (cleared_reads == 0) report_error("no cleared word was read");
    if (disjoint) begin
      $display("[tile_buffer] writes of one word on consecutive clocks with disjoint bytes: colour %0d, depth %0d, stencil %0d",
               disjoint_writes[COLOR], disjoint_writes[DEPTH], disjoint_writes[STENCIL]);
      $display("[tile_buffer] of them behind the first write of a cleared word: colour %0d, depth %0d, stencil %0d",
               disjoint_cleared[COLOR], disjoint_cleared[DEPTH], disjoint_cleared[STENCIL]);
      for (int kind = 0; kind < KINDS; kind++) begin
        if ((disjoint_writes[kind] == 0) || (disjoint_cleared[kind] == 0))
          report_error($sformatf("no disjoint write pair of kind %0d behind a cleared word", kind));
      end
    end
    if ((store_denied == 0) || (load_denied == 0) || (mirror_reads == 0) || (second_denied == 0))
      report_error("no port conflict was reached");
    if (second_reads == 0) report_error("no second store read was granted");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "failed");
    end
  end

endmodule
