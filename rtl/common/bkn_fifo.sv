// Synchronous FIFO

module bkn_fifo #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push_valid,
    output logic                   o_push_ready,
    input  logic [      WIDTH-1:0] i_push_data,
    output logic                   o_pop_valid,
    input  logic                   i_pop_ready,
    output logic [      WIDTH-1:0] o_pop_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int INDEX_WIDTH = $clog2(DEPTH);
  // A word through the RAM stays three clocks, so shallow FIFOs keep registers to run at full rate
  localparam bit USE_RAM = ((WIDTH * DEPTH) > 4096) && (DEPTH >= 8);

  if (DEPTH < 2) begin : g_depth_check
    $error("bkn_fifo: DEPTH must be at least 2");
  end

  logic push;
  logic pop;
  assign push = i_push_valid & o_push_ready;
  assign pop  = o_pop_valid & i_pop_ready;

  if (!USE_RAM) begin : g_registers
    logic [WIDTH-1:0] entries[DEPTH];
    logic [INDEX_WIDTH-1:0] write_index_r;
    logic [INDEX_WIDTH-1:0] read_index_r;
    logic [COUNT_WIDTH-1:0] count_r;

    // Handshake outputs stay low while in reset
    assign o_push_ready = i_rst_n & (count_r != COUNT_WIDTH'(DEPTH));
    assign o_pop_valid  = i_rst_n & (count_r != '0);
    assign o_pop_data   = entries[read_index_r];
    assign o_count      = count_r;

    // Store pushed words
    always_ff @(posedge i_clk) begin
      if (push) begin
        entries[write_index_r] <= i_push_data;
      end
    end

    // Advance indices, wrapping by compare
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_index_r <= '0;
        read_index_r  <= '0;
        count_r       <= '0;
      end else begin
        if (push) begin
          write_index_r <= (write_index_r == INDEX_WIDTH'(DEPTH - 1)) ? '0 : write_index_r + 1'b1;
        end
        if (pop) begin
          read_index_r <= (read_index_r == INDEX_WIDTH'(DEPTH - 1)) ? '0 : read_index_r + 1'b1;
        end
        count_r <= count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
      end
    end

`ifdef BKN_ASSERT
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
    else $error("bkn_fifo: count %0d above depth", count_r);
`endif

  end else begin : g_ram
    logic [INDEX_WIDTH-1:0] write_index_r;
    logic [INDEX_WIDTH-1:0] read_index_r;
    logic [COUNT_WIDTH-1:0] stored_r;
    logic                   pending_r;
    logic [      WIDTH-1:0] ram_data;
    logic [      WIDTH-1:0] queue_r       [2];
    logic                   head_r;
    logic [            1:0] queued_r;
    logic [COUNT_WIDTH-1:0] count;
    logic                   bypass;
    logic                   ram_write;
    logic                   ram_read;
    logic                   enqueue;
    logic [      WIDTH-1:0] enqueue_data;

    // Count RAM words, the read in flight and the output queue
    assign count = stored_r + COUNT_WIDTH'(pending_r) + COUNT_WIDTH'(queued_r);
    assign o_push_ready = i_rst_n & (count != COUNT_WIDTH'(DEPTH));
    assign o_pop_valid = i_rst_n & (queued_r != 2'd0);
    assign o_pop_data = queue_r[head_r];
    assign o_count = count;

    // Bypass the RAM when it holds nothing older and the queue has room
    assign bypass = push & (stored_r == '0) & ~pending_r & ((queued_r != 2'd2) | pop);
    assign ram_write = push & ~bypass;

    // Read ahead while the queue can take the word arriving next clock
    assign ram_read = i_rst_n & (stored_r != '0) & ((queued_r + 2'(pending_r) - 2'(pop)) < 2'd2);

    bkn_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (ram_read),
        .i_rd_addr(read_index_r),
        .o_rd_data(ram_data),
        .i_wr_en  (ram_write),
        .i_wr_addr(write_index_r),
        .i_wr_data(i_push_data)
    );

    // Fill the output queue from the RAM or the bypass
    assign enqueue      = pending_r | bypass;
    assign enqueue_data = pending_r ? ram_data : i_push_data;

    always_ff @(posedge i_clk) begin
      if (enqueue) begin
        queue_r[head_r^queued_r[0]] <= enqueue_data;
      end
    end

    // Track pointers, counts and the queue head
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_index_r <= '0;
        read_index_r  <= '0;
        stored_r      <= '0;
        pending_r     <= 1'b0;
        head_r        <= 1'b0;
        queued_r      <= 2'd0;
      end else begin
        if (ram_write) begin
          write_index_r <= (write_index_r == INDEX_WIDTH'(DEPTH - 1)) ? '0 : write_index_r + 1'b1;
        end
        if (ram_read) begin
          read_index_r <= (read_index_r == INDEX_WIDTH'(DEPTH - 1)) ? '0 : read_index_r + 1'b1;
        end
        stored_r  <= stored_r + COUNT_WIDTH'(ram_write) - COUNT_WIDTH'(ram_read);
        pending_r <= ram_read;
        if (pop) begin
          head_r <= ~head_r;
        end
        queued_r <= queued_r + 2'(enqueue) - 2'(pop);
      end
    end

`ifdef BKN_ASSERT
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= DEPTH)
    else $error("bkn_fifo: count %0d above depth", count);

    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) enqueue |-> (queued_r != 2'd2) || pop)
    else $error("bkn_fifo: output queue overrun");

    a_single_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pending_r && bypass))
    else $error("bkn_fifo: RAM word and bypass word in one clock");
`endif

  end

`ifdef BKN_ASSERT
  logic push_stall;
  logic pop_stall;
  assign push_stall = i_push_valid & ~o_push_ready;
  assign pop_stall  = o_pop_valid & ~i_pop_ready;

  a_push_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_stall |=> i_push_valid)
  else $error("bkn_fifo: push withdrawn while not ready");

  a_push_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_stall |=> $stable(i_push_data))
  else $error("bkn_fifo: push data changed while not ready");

  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_stall |=> o_pop_valid)
  else $error("bkn_fifo: pop word withdrawn while not taken");

  a_pop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_stall |=> $stable(o_pop_data))
  else $error("bkn_fifo: pop data changed while not taken");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (32'(o_count) < DEPTH))
  else $error("bkn_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (o_count != '0))
  else $error("bkn_fifo: pop from an empty FIFO");
`endif

endmodule
