// List reader chunk chains of one list kind

module bkn_list_reader_chain
  import bkn_pkg::*;
  import bkn_list_reader_pkg::*;
#(
    parameter int unsigned CONTEXTS = 16,
    parameter int unsigned SEGMENTS = 64,
    parameter int unsigned SEGMENT_CAP = 8,
    localparam int unsigned SEGMENT_INDEX_WIDTH = $clog2(SEGMENTS)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // List of a context: first chunk and entry count
    input  logic                                   i_start_valid,
    input  context_t                               i_start_context,
    input  chunk_t                                 i_start_chunk,
    input  count_t                                 i_start_count,
    // Chunk read, taken in the clock of the grant
    output logic                                   o_request_valid,
    input  logic                                   i_request_grant,
    output context_t                               o_request_context,
    output logic         [SEGMENT_INDEX_WIDTH-1:0] o_request_segment,
    output chunk_t                                 o_request_chunk,
    // Chunk data in request order
    input  logic                                   i_data_valid,
    input  context_t                               i_data_context,
    input  logic         [SEGMENT_INDEX_WIDTH-1:0] i_data_segment,
    input  logic         [                    1:0] i_data_beat,
    input  axi_data_t                              i_data,
    // Ordering base of the context whose entries are being keyed
    output context_t                               o_key_context,
    input  unit_t                                  i_key_start,
    input  unit_t                                  i_key_units,
    // Head entry of every context in list order, then its end
    output logic         [           CONTEXTS-1:0] o_head_valid,
    output logic         [           CONTEXTS-1:0] o_head_end,
    output keyed_entry_t [           CONTEXTS-1:0] o_head,
    input  logic                                   i_head_pop,
    input  context_t                               i_head_pop_context
);

  localparam int unsigned CONTEXT_INDEX_WIDTH = $clog2(CONTEXTS);
  localparam int unsigned WORDS = SEGMENTS * CHUNK_BEATS;
  localparam int unsigned WORD_ADDR_WIDTH = $clog2(WORDS);
  localparam int unsigned CAP_WIDTH = $clog2(SEGMENT_CAP + 1);
  localparam int unsigned FREE_WIDTH = $clog2(SEGMENTS + 1);
  // Keep a segment for every context that holds none, so that every open tile can fetch
  localparam int unsigned RESERVE = CONTEXTS - 1;

  if (CONTEXTS > MAX_CONTEXTS || (CONTEXTS & (CONTEXTS - 1)) != 0 || CONTEXTS < 2) begin : g_context_check
    $error("bkn_list_reader_chain: CONTEXTS must be a power of two from 2 to MAX_CONTEXTS");
  end
  if (SEGMENTS > MAX_SEGMENTS || (SEGMENTS & (SEGMENTS - 1)) != 0 || SEGMENTS <= RESERVE + 1)
  begin : g_segment_check
    $error("bkn_list_reader_chain: SEGMENTS must be a power of two above the contexts");
  end

  typedef logic [CONTEXT_INDEX_WIDTH-1:0] index_t;
  typedef logic [SEGMENT_INDEX_WIDTH-1:0] seg_t;
  typedef logic [CAP_WIDTH-1:0] held_t;

  // Keyed word of a chunk
  typedef struct packed {
    logic [3:0]                      entries;
    logic                            last;
    keyed_entry_t [WORD_ENTRIES-1:0] entry;
  } word_t;

  // -------------------------------------------------------------------------
  // Walk state per context

  logic [CONTEXTS-1:0] started_r, inflight_r;
  count_t [CONTEXTS-1:0] fetch_left_r, seq_left_r;
  logic [CONTEXTS-1:0][1:0] seq_word_r;
  chunk_t [CONTEXTS-1:0] pointer_r;
  seg_t [CONTEXTS-1:0] queue_head_r, queue_tail_r;
  held_t [CONTEXTS-1:0] held_r;

  // Segments: one chunk image each
  logic [SEGMENTS-1:0] free_r;
  logic [SEGMENTS-1:0][2:0] beats_r;
  seg_t [SEGMENTS-1:0] next_r;
  logic [FREE_WIDTH-1:0] free_count_r;

  // Head word of each context
  logic [CONTEXTS-1:0] word_valid_r, word_pending_r;
  word_t [CONTEXTS-1:0] word_r;
  logic [CONTEXTS-1:0][3:0] index_r;

  // -------------------------------------------------------------------------
  // Chunk request: round robin over the contexts with chunks still to fetch

  logic [CONTEXTS-1:0] eligible;
  index_t pick_context;
  logic pick_valid;
  seg_t free_segment;
  logic grant;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      eligible[c] = started_r[c] && fetch_left_r[c] != '0 && !inflight_r[c] &&
          32'(held_r[c]) < SEGMENT_CAP && free_count_r != '0 &&
          (held_r[c] == '0 || 32'(free_count_r) > RESERVE);
    end
    free_segment = '0;
    for (int s = SEGMENTS - 1; s >= 0; s--) begin
      if (free_r[s]) free_segment = seg_t'(s);
    end
  end

  bkn_arb_rr #(
      .N(CONTEXTS)
  ) u_fetch_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (eligible),
      .i_accept     (grant),
      // verilator lint_off PINCONNECTEMPTY
      // The index alone selects the context
      .o_grant      (),
      // verilator lint_on PINCONNECTEMPTY
      .o_grant_index(pick_context)
  );

  assign pick_valid        = eligible != '0;
  assign grant             = i_request_grant && pick_valid;
  assign o_request_valid   = pick_valid;
  assign o_request_context = context_t'(pick_context);
  assign o_request_segment = free_segment;
  assign o_request_chunk   = pointer_r[pick_context];

  // -------------------------------------------------------------------------
  // Word reads: one a clock, round robin over the contexts whose head word is empty

  logic [CONTEXTS-1:0] read_ready;
  index_t read_context;
  logic read_issue, read_list_last, read_word_last, read_free;
  logic [3:0] read_entries;
  seg_t read_segment;

  // The last word of a chunk holds seven entries and the next pointer. A word is read only
  // once it has arrived, and the last word of a chunk only once the whole chunk has, so that
  // no beat of the old chunk lands in the segment's next use.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      count_t capacity;
      logic whole;
      capacity = (seq_word_r[c] == 2'd3) ? count_t'(WORD_ENTRIES - 1) : count_t'(WORD_ENTRIES);
      whole = seq_word_r[c] == 2'd3 || seq_left_r[c] <= capacity;
      read_ready[c] = started_r[c] && !word_valid_r[c] && !word_pending_r[c] && (seq_left_r[c] == '0 ||
          (held_r[c] != '0 && (whole ? beats_r[queue_head_r[c]] == 3'(CHUNK_BEATS) :
                                       beats_r[queue_head_r[c]] > 3'(seq_word_r[c]))));
    end
  end

  bkn_arb_rr #(
      .N(CONTEXTS)
  ) u_read_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (read_ready),
      .i_accept     (read_issue),
      // verilator lint_off PINCONNECTEMPTY
      // The index alone selects the context
      .o_grant      (),
      // verilator lint_on PINCONNECTEMPTY
      .o_grant_index(read_context)
  );

  always_comb begin
    count_t capacity;
    capacity       = (seq_word_r[read_context] == 2'd3) ? count_t'(WORD_ENTRIES - 1) : count_t'(WORD_ENTRIES);
    read_entries   = (seq_left_r[read_context] < capacity) ? 4'(seq_left_r[read_context]) : 4'(capacity);
    read_list_last = seq_left_r[read_context] <= capacity;
    read_word_last = seq_word_r[read_context] == 2'd3;
  end

  assign read_issue   = read_ready != '0;
  assign read_segment = queue_head_r[read_context];
  assign read_free    = read_issue && seq_left_r[read_context] != '0 && (read_word_last || read_list_last);

  axi_data_t ram_data;

  bkn_ram_1r1w #(
      .WIDTH($bits(axi_data_t)),
      .DEPTH(WORDS)
  ) u_words (
      .i_clk    (i_clk),
      .i_rd_en  (read_issue && seq_left_r[read_context] != '0),
      .i_rd_addr(WORD_ADDR_WIDTH'({read_segment, seq_word_r[read_context]})),
      .o_rd_data(ram_data),
      .i_wr_en  (i_data_valid),
      .i_wr_addr(WORD_ADDR_WIDTH'({i_data_segment, i_data_beat})),
      .i_wr_data(i_data)
  );

  // Hold the RAM word for a clock, then key its entries into the context's head word
  logic read1_valid_r, read2_valid_r;
  index_t read1_context_r, read2_context_r;
  logic [3:0] read1_entries_r, read2_entries_r;
  logic read1_last_r, read2_last_r;
  axi_data_t word_data_r;
  word_t keyed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read1_valid_r <= 1'b0;
      read2_valid_r <= 1'b0;
    end else begin
      read1_valid_r <= read_issue;
      read2_valid_r <= read1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read1_context_r <= read_context;
    read1_entries_r <= read_entries;
    read1_last_r    <= read_list_last;
    read2_context_r <= read1_context_r;
    read2_entries_r <= read1_entries_r;
    read2_last_r    <= read1_last_r;
    word_data_r     <= ram_data;
  end

  assign o_key_context = context_t'(read2_context_r);

  always_comb begin
    keyed         = '0;
    keyed.entries = read2_entries_r;
    keyed.last    = read2_last_r;
    for (int i = 0; i < WORD_ENTRIES; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // Entry flags are 0 in this format
      list_entry_t raw;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [BLOCK_INDEX_WIDTH:0] difference;
      raw        = word_data_r[32*i+:32];
      difference = {1'b0, raw.block} - (BLOCK_INDEX_WIDTH + 1)'(i_key_start);
      if (difference[BLOCK_INDEX_WIDTH])
        difference = difference + (BLOCK_INDEX_WIDTH + 1)'(i_key_units);
      keyed.entry[i].distance = block_t'(difference);
      keyed.entry[i].block    = raw.block;
      keyed.entry[i].slot     = raw.slot;
    end
  end

  // -------------------------------------------------------------------------
  // Head entries

  index_t pop_context;
  logic pop_end, pop_word;

  assign pop_context = index_t'(i_head_pop_context);
  assign pop_end     = o_head_end[pop_context];
  assign pop_word    = i_head_pop && (pop_end ||
      (index_r[pop_context] + 1'b1 == word_r[pop_context].entries && !word_r[pop_context].last));

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      o_head_valid[c] = word_valid_r[c];
      o_head_end[c]   = word_r[c].last && index_r[c] == word_r[c].entries;
      o_head[c]       = word_r[c].entry[index_r[c][2:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r   <= '0;
      word_pending_r <= '0;
    end else begin
      if (read_issue) word_pending_r[read_context] <= 1'b1;
      if (read2_valid_r) begin
        word_pending_r[read2_context_r] <= 1'b0;
        word_valid_r[read2_context_r]   <= 1'b1;
      end
      if (pop_word) word_valid_r[pop_context] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read2_valid_r) begin
      word_r[read2_context_r]  <= keyed;
      index_r[read2_context_r] <= '0;
    end
    if (i_head_pop && !pop_word) index_r[pop_context] <= index_r[pop_context] + 1'b1;
  end

  // -------------------------------------------------------------------------
  // State updates

  index_t data_context, start_context;
  assign data_context  = index_t'(i_data_context);
  assign start_context = index_t'(i_start_context);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r    <= '0;
      inflight_r   <= '0;
      held_r       <= '0;
      free_r       <= '1;
      free_count_r <= FREE_WIDTH'(SEGMENTS);
    end else begin
      free_count_r <= free_count_r - FREE_WIDTH'(grant) + FREE_WIDTH'(read_free);

      // Take a segment for a chunk read and queue it behind the context's others
      if (grant) begin
        inflight_r[pick_context] <= 1'b1;
        free_r[free_segment]     <= 1'b0;
      end

      // Give a segment back once its last word has been read
      if (read_free) free_r[read_segment] <= 1'b1;

      for (int c = 0; c < CONTEXTS; c++) begin
        logic add, remove;
        add    = grant && pick_context == index_t'(c);
        remove = read_free && read_context == index_t'(c);
        held_r[c] <= held_r[c] + held_t'(add) - held_t'(remove);
      end

      if (i_data_valid && i_data_beat == 2'd3) inflight_r[data_context] <= 1'b0;

      // A context is done with its chunks once its last word is read
      if (read_issue && read_list_last) started_r[read_context] <= 1'b0;
      if (i_start_valid) begin
        started_r[start_context]  <= 1'b1;
        inflight_r[start_context] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_valid) begin
      seq_left_r[start_context]   <= i_start_count;
      seq_word_r[start_context]   <= '0;
      fetch_left_r[start_context] <= i_start_count;
      pointer_r[start_context]    <= i_start_chunk;
    end

    if (read_issue && seq_left_r[read_context] != '0) begin
      seq_left_r[read_context] <= seq_left_r[read_context] - count_t'(read_entries);
      seq_word_r[read_context] <= seq_word_r[read_context] + 1'b1;
    end

    if (grant) begin
      count_t taken;
      taken = (fetch_left_r[pick_context] < count_t'(ENTRIES_PER_CHUNK)) ? fetch_left_r[pick_context] :
          count_t'(ENTRIES_PER_CHUNK);
      fetch_left_r[pick_context] <= fetch_left_r[pick_context] - taken;
      beats_r[free_segment]      <= '0;
    end

    if (i_data_valid) begin
      beats_r[i_data_segment] <= beats_r[i_data_segment] + 1'b1;
      if (i_data_beat == 2'd3) pointer_r[data_context] <= i_data[AXI_DATA_WIDTH-32+:CHUNK_WIDTH];
    end

    // Queue links: a grant appends, a freed segment leaves from the head
    for (int c = 0; c < CONTEXTS; c++) begin
      logic add, remove;
      add    = grant && pick_context == index_t'(c);
      remove = read_free && read_context == index_t'(c);
      if (add) begin
        queue_tail_r[c] <= free_segment;
        if (held_r[c] != '0) next_r[queue_tail_r[c]] <= free_segment;
      end
      if (remove) begin
        queue_head_r[c] <= next_r[queue_head_r[c]];
        if (held_r[c] == held_t'(1) && add) queue_head_r[c] <= free_segment;
      end else if (add && held_r[c] == '0) begin
        queue_head_r[c] <= free_segment;
      end
    end
  end

`ifdef BKN_ASSERT
  // A list is started only on an idle context
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> !started_r[start_context] && held_r[start_context] == '0 &&
      !word_valid_r[start_context] && !word_pending_r[start_context]);

  // A segment in use never takes a fifth beat
  a_beats_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_valid |-> !free_r[i_data_segment] && beats_r[i_data_segment] < 3'(CHUNK_BEATS));

  // Chunk data arrives only for a read in flight, and its pointer leads on while entries remain
  a_data_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> inflight_r[data_context]);
  a_pointer_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_valid && i_data_beat == 2'd3 && fetch_left_r[data_context] != '0 |-> i_data[AXI_DATA_WIDTH-1]);

  // Free count matches the free bits
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_count_r) == 32'($countones(
      free_r
  )));

  // A granted segment was free, and only a waiting head is popped
  a_grant_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> free_r[free_segment]);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> word_valid_r[pop_context]);

  // Entries of a word are in key order
  for (genvar i = 0; i + 1 < WORD_ENTRIES; i++) begin : g_order
    a_word_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read2_valid_r && 32'(i + 1) < 32'(keyed.entries) |->
        {keyed.entry[i].distance, keyed.entry[i].slot} < {keyed.entry[i+1].distance, keyed.entry[i+1].slot});
  end
`endif

endmodule
