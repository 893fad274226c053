// Store read ports

module bkn_resolve_store_ports
  import bkn_pkg::*;
  import bkn_tile_buffer_pkg::*;
#(
    localparam int unsigned ENGINES = STORE_CHANNELS,
    localparam int unsigned PAIR    = 2,
    localparam int unsigned GROUPS  = 2,
    localparam int unsigned READERS = GROUPS * PAIR
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic          [ENGINES-1:0]             i_start,
    input  logic          [ENGINES-1:0][ GROUPS-1:0] i_pair,
    input  logic          [ENGINES-1:0]             i_second,
    input  logic          [ENGINES-1:0][READERS-1:0] i_color_rd_en,
    output logic          [ENGINES-1:0][READERS-1:0] o_color_rd_grant,
    input  color_addr_t   [ENGINES-1:0][READERS-1:0] i_color_rd_addr,
    output ram_word_t     [ENGINES-1:0][READERS-1:0] o_color_rd_data,
    input  logic          [ENGINES-1:0][READERS-1:0] i_depth_rd_en,
    output logic          [ENGINES-1:0][READERS-1:0] o_depth_rd_grant,
    input  depth_addr_t   [ENGINES-1:0][READERS-1:0] i_depth_rd_addr,
    output ram_word_t     [ENGINES-1:0][READERS-1:0] o_depth_rd_data,
    input  logic          [ENGINES-1:0][   PAIR-1:0] i_stencil_rd_en,
    output logic          [ENGINES-1:0][   PAIR-1:0] o_stencil_rd_grant,
    input  stencil_addr_t [ENGINES-1:0][   PAIR-1:0] i_stencil_rd_addr,
    output ram_word_t     [ENGINES-1:0][   PAIR-1:0] o_stencil_rd_data,
    output logic          [  LANES-1:0]             o_store_color_rd_en,
    input  logic          [  LANES-1:0]             i_store_color_rd_grant,
    output color_addr_t   [  LANES-1:0]             o_store_color_rd_addr,
    input  ram_word_t     [  LANES-1:0]             i_store_color_rd_data,
    output logic          [  LANES-1:0]             o_store_color2_rd_en,
    input  logic          [  LANES-1:0]             i_store_color2_rd_grant,
    output color_addr_t   [  LANES-1:0]             o_store_color2_rd_addr,
    input  ram_word_t     [  LANES-1:0]             i_store_color2_rd_data,
    output logic          [  LANES-1:0]             o_store_depth_rd_en,
    input  logic          [  LANES-1:0]             i_store_depth_rd_grant,
    output depth_addr_t   [  LANES-1:0]             o_store_depth_rd_addr,
    input  ram_word_t     [  LANES-1:0]             i_store_depth_rd_data,
    output logic          [  LANES-1:0]             o_store_stencil_rd_en,
    input  logic          [  LANES-1:0]             i_store_stencil_rd_grant,
    output stencil_addr_t [  LANES-1:0]             o_store_stencil_rd_addr,
    input  ram_word_t     [  LANES-1:0]             i_store_stencil_rd_data
);

  localparam int unsigned PAIRS = LANES / PAIR;

  // A beat reads one pair of lanes, lanes 0 and 1 or 2 and 3, and an engine reads with two
  // groups of two readers: group 0 reads the beats of half 0, and group 1 the beats of half 1 on
  // the other pair, or the second word of a step pair of group 0. Each lane has two colour store
  // ports. Engine 0 takes the first port of a pair whenever it reads there, and engine 1 the
  // second, so both engines read at once where their words lie in different parts, as they do in
  // different slots. Otherwise engine 1 waits, which lets it fall one tile behind engine 0 and
  // then read beside it. A port that no primary read takes serves a second word. The depth and
  // stencil store ports have one reader per pair, the pair's owner first, and the owner changes
  // whenever it starts a burst.
  logic [ENGINES-1:0][GROUPS-1:0] pair_r;
  logic [ENGINES-1:0][GROUPS-1:0] second_used;
  logic [ENGINES-1:0][GROUPS-1:0] second_used_r;

  // Port users of each pair
  typedef struct packed {
    logic valid;
    logic engine;
    logic group;
  } port_user_t;

  logic       [PAIRS-1:0] pair_owner_r;
  port_user_t [PAIRS-1:0] first_user;
  port_user_t [PAIRS-1:0] second_user;
  port_user_t [PAIRS-1:0] ds_user;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      port_user_t [ENGINES-1:0] primary;
      port_user_t [ENGINES-1:0] secondary;
      port_user_t [ENGINES-1:0] ds;
      logic                     owner;
      for (int engine = 0; engine < ENGINES; engine++) begin
        logic [GROUPS-1:0] color_wants;
        logic [GROUPS-1:0] ds_wants;
        for (int group = 0; group < GROUPS; group++) begin
          color_wants[group] = (i_color_rd_en[engine][PAIR*group+:PAIR] != '0)
              && (i_pair[engine][group] == 1'(pair));
          ds_wants[group] = ((i_depth_rd_en[engine][PAIR*group+:PAIR] != '0)
              || ((group == 0) && (i_stencil_rd_en[engine] != '0)))
              && (i_pair[engine][group] == 1'(pair));
        end
        primary[engine] = '{valid: 1'b0, engine: 1'(engine), group: 1'b0};
        if (color_wants[0]) primary[engine].valid = 1'b1;
        else if (color_wants[1] && !i_second[engine]) primary[engine] = '{1'b1, 1'(engine), 1'b1};
        secondary[engine] = '{valid: color_wants[1] && i_second[engine], engine: 1'(engine),
                              group: 1'b1};
        ds[engine] = '{valid: ds_wants != '0, engine: 1'(engine), group: !ds_wants[0]};
      end

      // Give the first port to engine 0, the second to engine 1 or to a second word
      first_user[pair] = primary[0].valid ? primary[0] : primary[1];
      second_user[pair] = '0;
      if (primary[0].valid && primary[1].valid) second_user[pair] = primary[1];
      else if (primary[0].valid && secondary[0].valid) second_user[pair] = secondary[0];
      else if (primary[1].valid && secondary[1].valid) second_user[pair] = secondary[1];

      owner = pair_owner_r[pair];
      ds_user[pair] = ds[owner].valid ? ds[owner] : ds[!owner];
    end
  end

  // Route the requests of each port's user to the lanes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      port_user_t first;
      port_user_t second;
      port_user_t ds;
      int unsigned first_reader;
      int unsigned second_reader;
      int unsigned ds_reader;
      first = first_user[lane/PAIR];
      second = second_user[lane/PAIR];
      ds = ds_user[lane/PAIR];
      first_reader = PAIR * int'(first.group) + lane % PAIR;
      second_reader = PAIR * int'(second.group) + lane % PAIR;
      ds_reader = PAIR * int'(ds.group) + lane % PAIR;
      o_store_color_rd_en[lane] = first.valid && i_color_rd_en[first.engine][first_reader];
      o_store_color_rd_addr[lane] = i_color_rd_addr[first.engine][first_reader];
      o_store_color2_rd_en[lane] = second.valid && i_color_rd_en[second.engine][second_reader];
      o_store_color2_rd_addr[lane] = i_color_rd_addr[second.engine][second_reader];
      o_store_depth_rd_en[lane] = ds.valid && i_depth_rd_en[ds.engine][ds_reader];
      o_store_depth_rd_addr[lane] = i_depth_rd_addr[ds.engine][ds_reader];
      o_store_stencil_rd_en[lane] = ds.valid && !ds.group
          && i_stencil_rd_en[ds.engine][lane%PAIR];
      o_store_stencil_rd_addr[lane] = i_stencil_rd_addr[ds.engine][lane%PAIR];
    end
  end

  // Return grants now and data a clock later, from the port each group used
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      for (int group = 0; group < GROUPS; group++) begin
        logic       pair;
        logic       on_first;
        logic       on_second;
        logic       on_ds;
        pair = i_pair[engine][group];
        on_first = first_user[pair].valid && (first_user[pair].engine == 1'(engine))
            && (first_user[pair].group == 1'(group));
        on_second = second_user[pair].valid && (second_user[pair].engine == 1'(engine))
            && (second_user[pair].group == 1'(group));
        on_ds = ds_user[pair].valid && (ds_user[pair].engine == 1'(engine))
            && (ds_user[pair].group == 1'(group));
        second_used[engine][group] = on_second;
        for (int lane = 0; lane < PAIR; lane++) begin
          logic [1:0] physical;
          logic [1:0] captured;
          physical = {pair, 1'(lane)};
          captured = {pair_r[engine][group], 1'(lane)};
          o_color_rd_grant[engine][PAIR*group+lane] = (on_first && i_store_color_rd_grant[physical])
              || (on_second && i_store_color2_rd_grant[physical]);
          o_depth_rd_grant[engine][PAIR*group+lane] = on_ds && i_store_depth_rd_grant[physical];
          o_color_rd_data[engine][PAIR*group+lane] = second_used_r[engine][group]
              ? i_store_color2_rd_data[captured] : i_store_color_rd_data[captured];
          o_depth_rd_data[engine][PAIR*group+lane] = i_store_depth_rd_data[captured];
          if (group == 0) begin
            o_stencil_rd_grant[engine][lane] = on_ds && i_store_stencil_rd_grant[physical];
            o_stencil_rd_data[engine][lane] = i_store_stencil_rd_data[captured];
          end
        end
      end
    end
  end

  // Pass the depth and stencil ports of a pair on when their owner starts a burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_owner_r <= '0;
    end else begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (i_start[pair_owner_r[pair]]) pair_owner_r[pair] <= !pair_owner_r[pair];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r <= i_pair;
    second_used_r <= second_used;
  end

endmodule
