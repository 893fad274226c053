// Quad order links and early credit return

module bkn_quad_order_link
  import bkn_pkg::*;
  import bkn_quad_order_pkg::*;
#(
    parameter int unsigned TAGS = TAGS_PER_LANE,
    parameter int unsigned ADDR_WIDTH = 11,
    localparam int unsigned TAG_BITS = $clog2(TAGS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_issue_valid,
    input  logic [  TAG_BITS-1:0] i_issue_tag,
    input  logic                  i_issue_parked,
    input  logic                  i_issue_linked,
    input  logic [  TAG_BITS-1:0] i_issue_predecessor,
    input  ticket_t               i_issue_ticket,
    input  logic [           1:0] i_issue_targets_m1,
    input  logic [ADDR_WIDTH-1:0] i_issue_addr,
    input  logic                  i_landing_valid,
    input  logic [ADDR_WIDTH-1:0] i_landing_addr,
    input  ticket_t               i_landing_ticket,
    input  logic                  i_retiring_valid,
    input  logic [  TAG_BITS-1:0] i_retiring_tag,
    input  logic                  i_retire_valid,
    input  logic [  TAG_BITS-1:0] i_retire_tag,
    output logic                  o_link_valid,
    output logic [  TAG_BITS-1:0] o_link_tag,
    output ticket_t               o_link_ticket,
    input  logic [  TAG_BITS-1:0] i_detached_tag,
    input  logic [ADDR_WIDTH-1:0] i_detached_addr,
    output logic                  o_detached_live,
    output logic                  o_register_valid,
    output logic [ADDR_WIDTH-1:0] o_register_addr,
    input  ticket_t               i_register_reached,
    output detached_t             o_register,
    output logic                  o_race_valid,
    output logic [  TAG_BITS-1:0] o_race_tag,
    input  logic                  i_wake_valid,
    input  logic [  TAG_BITS-1:0] i_wake_tag,
    input  logic                  i_arrival_valid,
    input  logic [  TAG_BITS-1:0] i_arrival_tag,
    output logic                  o_retire_returned,
    output credit_count_t         o_credit_return
);

  typedef logic [TAG_BITS-1:0] tag_index_t;
  typedef logic [ADDR_WIDTH-1:0] addr_t;

  // Per quad: its successor link, credits, retire and arrival flags, and its registration
  logic       [TAGS-1:0] link_valid_r;
  tag_index_t            link_tag_r      [TAGS];
  ticket_t               link_ticket_r   [TAGS];
  logic       [     2:0] credits_r       [TAGS];
  logic       [TAGS-1:0] retired_r;
  logic       [TAGS-1:0] arrived_r;
  logic       [TAGS-1:0] returned_r;
  logic       [TAGS-1:0] detached_r;
  addr_t                 detached_addr_r [TAGS];

  assign o_link_valid = link_valid_r[i_retiring_tag];
  assign o_link_tag = link_tag_r[i_retiring_tag];
  assign o_link_ticket = link_ticket_r[i_retiring_tag];
  assign o_retire_returned = returned_r[i_retire_tag];

  // A dependent quad links behind its predecessor while that one has not reached the retire stage.
  // Otherwise the clock after its issue tells whether the retire ticket has reached it, and if not,
  // it is registered at its position.
  logic predecessor_gone;
  logic predecessor_soon;
  logic link_new;
  logic unlinked;

  assign predecessor_gone = !i_issue_linked || retired_r[i_issue_predecessor] ||
      (i_retire_valid && (i_retire_tag == i_issue_predecessor));
  assign predecessor_soon = !predecessor_gone && i_retiring_valid && (i_retiring_tag == i_issue_predecessor);
  assign link_new = i_issue_valid && i_issue_parked && !predecessor_gone && !predecessor_soon;
  assign unlinked = i_issue_valid && i_issue_parked && !link_new;

  always_ff @(posedge i_clk) begin
    if (link_new) begin
      link_tag_r[i_issue_predecessor]    <= i_issue_tag;
      link_ticket_r[i_issue_predecessor] <= i_issue_ticket;
    end
    if (i_issue_valid) credits_r[i_issue_tag] <= 3'(i_issue_targets_m1) + 3'd1;
  end

  // Settle an unlinked quad one clock after its issue. The retire ticket reached it in that clock
  // (race), at or before its issue (held), or later, which its registration will show.
  logic       register_r;
  tag_index_t register_tag_r;
  ticket_t    register_ticket_r;
  addr_t      register_addr_r;
  logic       race;
  logic       held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      register_r <= 1'b0;
    end else begin
      register_r <= unlinked;
    end
  end

  always_ff @(posedge i_clk) begin
    register_tag_r    <= i_issue_tag;
    register_ticket_r <= i_issue_ticket;
    register_addr_r   <= i_issue_addr;
  end

  assign race = register_r && i_landing_valid && (i_landing_addr == register_addr_r) &&
      (i_landing_ticket == register_ticket_r);
  assign held = register_r && !race && (i_register_reached == register_ticket_r);
  assign o_register_valid = register_r && !race && !held;
  assign o_register_addr = register_addr_r;
  assign o_register = '{tag: tag_t'(register_tag_r), ticket: register_ticket_r};
  assign o_race_valid = race;
  assign o_race_tag = register_tag_r;

  // A registration of this clock counts at once, for the retire decision that forwards its write
  assign o_detached_live = (detached_r[i_detached_tag] && (detached_addr_r[i_detached_tag] == i_detached_addr)) ||
      (o_register_valid && (register_tag_r == i_detached_tag) && (register_addr_r == i_detached_addr));

  // Give credits back early. From the clock in which the retire ticket reaches a dependent quad, or
  // its issue if that is later, a beat of the quad can park only if it arrives by the next clock,
  // so a quad with no beat in by then gives its credits back two clocks after that clock. A wake
  // is checked from its own clock, and a quad held at its issue from the clock after, one clock
  // less delayed.
  localparam int unsigned CHECK_DELAY = 2;
  localparam int unsigned SOURCES = 2;

  logic       [     SOURCES-1:0]                          check_valid;
  tag_index_t [     SOURCES-1:0]                          check_tag;
  logic       [     SOURCES-1:0][                    2:0] check_credits;
  logic       [ CHECK_DELAY-1:0][SOURCES-1:0]             delay_valid_r;
  tag_index_t [ CHECK_DELAY-1:0][SOURCES-1:0]             delay_tag_r;
  logic       [ CHECK_DELAY-1:0][SOURCES-1:0][       2:0] delay_credits_r;
  logic       [     SOURCES-1:0]                          give_back;

  assign check_valid[0] = i_wake_valid;
  assign check_tag[0] = i_wake_tag;
  assign check_credits[0] = credits_r[i_wake_tag];
  assign check_valid[1] = held;
  assign check_tag[1] = register_tag_r;
  assign check_credits[1] = credits_r[register_tag_r];

  // A held quad's check starts in the second stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_valid_r <= '0;
    end else begin
      delay_valid_r[0] <= {1'b0, check_valid[0]};
      delay_valid_r[1] <= {check_valid[1], delay_valid_r[0][0]};
    end
  end

  always_ff @(posedge i_clk) begin
    delay_tag_r[0]     <= check_tag;
    delay_credits_r[0] <= check_credits;
    delay_tag_r[1]     <= {check_tag[1], delay_tag_r[0][0]};
    delay_credits_r[1] <= {check_credits[1], delay_credits_r[0][0]};
  end

  always_comb begin
    o_credit_return = '0;
    for (int source = 0; source < SOURCES; source++) begin
      give_back[source] = delay_valid_r[CHECK_DELAY-1][source] &&
          !arrived_r[delay_tag_r[CHECK_DELAY-1][source]] &&
          !(i_arrival_valid && (i_arrival_tag == delay_tag_r[CHECK_DELAY-1][source]));
      if (give_back[source]) begin
        o_credit_return = o_credit_return + credit_count_t'(delay_credits_r[CHECK_DELAY-1][source]);
      end
    end
  end

  // Flags. Later writes win: a retire clears a link made in its clock, and an issue starts the tag
  // afresh.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r <= '0;
      retired_r    <= '1;
      arrived_r    <= '0;
      returned_r   <= '0;
      detached_r   <= '0;
    end else begin
      if (link_new) link_valid_r[i_issue_predecessor] <= 1'b1;
      if (i_arrival_valid) arrived_r[i_arrival_tag] <= 1'b1;
      for (int source = 0; source < SOURCES; source++) begin
        if (give_back[source]) returned_r[delay_tag_r[CHECK_DELAY-1][source]] <= 1'b1;
      end
      if (o_register_valid) detached_r[register_tag_r] <= 1'b1;
      if (i_wake_valid) detached_r[i_wake_tag] <= 1'b0;
      if (i_retire_valid) begin
        link_valid_r[i_retire_tag] <= 1'b0;
        retired_r[i_retire_tag]    <= 1'b1;
        detached_r[i_retire_tag]   <= 1'b0;
      end
      if (i_issue_valid) begin
        link_valid_r[i_issue_tag] <= 1'b0;
        retired_r[i_issue_tag]    <= 1'b0;
        arrived_r[i_issue_tag]    <= 1'b0;
        returned_r[i_issue_tag]   <= 1'b0;
        detached_r[i_issue_tag]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_register_valid) detached_addr_r[register_tag_r] <= register_addr_r;
  end

`ifdef BKN_ASSERT
  // A retiring quad is in flight, and a woken quad waits for its ticket
  a_retire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> !retired_r[i_retire_tag]);
  a_wake_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wake_valid |-> !retired_r[i_wake_tag]);

  // A predecessor takes one successor link
  a_link_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_new |-> !link_valid_r[i_issue_predecessor]);

  // A quad gives its credits back once
  for (genvar source = 0; source < SOURCES; source++) begin : g_give_back
    a_give_back_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        give_back[source] |-> !returned_r[delay_tag_r[CHECK_DELAY-1][source]]);
  end
`endif

endmodule
