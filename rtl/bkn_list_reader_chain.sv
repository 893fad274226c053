// List reader chunk chains of one list kind

module bkn_list_reader_chain
  import bkn_pkg::*;
  import bkn_list_reader_pkg::*;
#(
    parameter int unsigned CONTEXTS = 16,
    parameter int unsigned SEGMENTS = 64,
    parameter int unsigned SEGMENT_CAP = 8,
    parameter int unsigned SEGMENT_RESERVE = 2,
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
    // Entries of each context in list order, then its end
    output logic                                   o_head_valid,
    output logic                                   o_head_end,
    output context_t                               o_head_context,
    output keyed_entry_t                           o_head,
    input  logic                                   i_head_pop
);

  localparam int unsigned CONTEXT_INDEX_WIDTH = $clog2(CONTEXTS);
  localparam int unsigned WORDS = SEGMENTS * CHUNK_BEATS;
  localparam int unsigned WORD_ADDR_WIDTH = $clog2(WORDS);
  localparam int unsigned CAP_WIDTH = $clog2(SEGMENT_CAP + 1);
  localparam int unsigned FREE_WIDTH = $clog2(SEGMENTS + 1);
  localparam int unsigned WORD_QUEUE = 4;
  localparam int unsigned CREDIT_WIDTH = $clog2(WORD_QUEUE + 1);

  if (CONTEXTS > MAX_CONTEXTS || (CONTEXTS & (CONTEXTS - 1)) != 0 || CONTEXTS < 2) begin : g_context_check
    $error("bkn_list_reader_chain: CONTEXTS must be a power of two from 2 to MAX_CONTEXTS");
  end
  if (SEGMENTS > MAX_SEGMENTS || (SEGMENTS & (SEGMENTS - 1)) != 0 || SEGMENTS <= SEGMENT_RESERVE + 1)
  begin : g_segment_check
    $error("bkn_list_reader_chain: SEGMENTS must be a power of two above the reserve");
  end

  typedef logic [CONTEXT_INDEX_WIDTH-1:0] index_t;
  typedef logic [SEGMENT_INDEX_WIDTH-1:0] seg_t;
  typedef logic [CAP_WIDTH-1:0] held_t;

  // Word of a chunk on its way to the merge
  typedef struct packed {
    context_t                        tile_context;
    logic [3:0]                      entries;
    logic                            last;
    keyed_entry_t [WORD_ENTRIES-1:0] entry;
  } word_t;

  // -------------------------------------------------------------------------
  // Walk state per context

  logic [CONTEXTS-1:0] started_r, inflight_r;
  count_t [CONTEXTS-1:0] count_r, fetch_left_r;
  chunk_t [CONTEXTS-1:0] pointer_r;
  seg_t [CONTEXTS-1:0] queue_head_r, queue_tail_r;
  held_t [CONTEXTS-1:0] held_r;

  // Segments: one chunk image each
  logic [SEGMENTS-1:0] free_r;
  logic [SEGMENTS-1:0][2:0] beats_r;
  seg_t [SEGMENTS-1:0] next_r;
  logic [FREE_WIDTH-1:0] free_count_r;

  // Sequencer position
  index_t seq_context_r;
  logic seq_open_r;
  count_t seq_left_r;
  logic [1:0] seq_word_r;

  // -------------------------------------------------------------------------
  // Chunk request: oldest context first, counted from the sequencer

  logic [CONTEXTS-1:0] eligible;
  index_t pick_context;
  logic pick_valid;
  seg_t free_segment;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      eligible[c] = started_r[c] && fetch_left_r[c] != '0 && !inflight_r[c] &&
          32'(held_r[c]) < SEGMENT_CAP && free_count_r != '0 &&
          (index_t'(c) == seq_context_r || 32'(free_count_r) > SEGMENT_RESERVE);
    end
    pick_valid   = 1'b0;
    pick_context = '0;
    for (int k = CONTEXTS - 1; k >= 0; k--) begin
      index_t c;
      c = seq_context_r + index_t'(k);
      if (eligible[c]) begin
        pick_valid   = 1'b1;
        pick_context = c;
      end
    end
    free_segment = '0;
    for (int s = SEGMENTS - 1; s >= 0; s--) begin
      if (free_r[s]) free_segment = seg_t'(s);
    end
  end

  assign o_request_valid   = pick_valid;
  assign o_request_context = context_t'(pick_context);
  assign o_request_segment = free_segment;
  assign o_request_chunk   = pointer_r[pick_context];

  // -------------------------------------------------------------------------
  // Sequencer: read each context's words in list order

  logic [CREDIT_WIDTH-1:0] queue_count;
  logic read1_valid_r, read2_valid_r;
  word_t read1_r, read2_r;
  axi_data_t ram_data;
  seg_t seq_segment;
  logic seq_ready, seq_issue, seq_word_last, seq_list_last, seq_free;
  logic [3:0] seq_entries;

  // The last word of a chunk holds seven entries and the next pointer
  always_comb begin
    count_t word_capacity;
    word_capacity = (seq_word_r == 2'd3) ? count_t'(WORD_ENTRIES - 1) : count_t'(WORD_ENTRIES);
    seq_entries   = (seq_left_r < word_capacity) ? 4'(seq_left_r) : 4'(word_capacity);
    seq_list_last = seq_left_r <= word_capacity;
    seq_word_last = seq_word_r == 2'd3;
  end

  // A segment is given back with its last word read, and only once its whole chunk has arrived,
  // so that no beat of the old chunk lands in the segment's next use
  assign seq_segment = queue_head_r[seq_context_r];
  assign seq_ready = seq_open_r && (seq_left_r == '0 || (held_r[seq_context_r] != '0 &&
      ((seq_word_last || seq_list_last) ? beats_r[seq_segment] == 3'(CHUNK_BEATS) :
                                          beats_r[seq_segment] > 3'(seq_word_r))));
  assign seq_issue = seq_ready &&
      (32'(queue_count) + 32'(read1_valid_r) + 32'(read2_valid_r)) < WORD_QUEUE;
  assign seq_free = seq_issue && seq_left_r != '0 && (seq_word_last || seq_list_last);

  bkn_ram_1r1w #(
      .WIDTH($bits(axi_data_t)),
      .DEPTH(WORDS)
  ) u_words (
      .i_clk    (i_clk),
      .i_rd_en  (seq_issue && seq_left_r != '0),
      .i_rd_addr(WORD_ADDR_WIDTH'({seq_segment, seq_word_r})),
      .o_rd_data(ram_data),
      .i_wr_en  (i_data_valid),
      .i_wr_addr(WORD_ADDR_WIDTH'({i_data_segment, i_data_beat})),
      .i_wr_data(i_data)
  );

  // Hold the RAM word for a clock, then key its entries
  axi_data_t word_data_r;
  word_t keyed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read1_valid_r <= 1'b0;
      read2_valid_r <= 1'b0;
    end else begin
      read1_valid_r <= seq_issue;
      read2_valid_r <= read1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_issue) begin
      read1_r              <= '0;
      read1_r.tile_context <= context_t'(seq_context_r);
      read1_r.entries      <= seq_entries;
      read1_r.last         <= seq_list_last;
    end
    read2_r     <= read1_r;
    word_data_r <= ram_data;
  end

  assign o_key_context = read2_r.tile_context;

  always_comb begin
    keyed = read2_r;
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

  // Words waiting for the merge
  logic word_valid, word_pop;
  word_t word;

  bkn_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(WORD_QUEUE)
  ) u_word_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(read2_valid_r),
      /* verilator lint_off PINCONNECTEMPTY */
      // Credits taken at the read keep a place for every word
      .o_push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_push_data (keyed),
      .o_pop_valid (word_valid),
      .i_pop_ready (word_pop),
      .o_pop_data  (word),
      .o_count     (queue_count)
  );

  // -------------------------------------------------------------------------
  // Entries one at a time

  logic [3:0] index_r;

  assign o_head_valid = word_valid;
  assign o_head_end = word.last && index_r == word.entries;
  assign o_head_context = word.tile_context;
  assign o_head = word.entry[index_r[2:0]];
  assign word_pop = i_head_pop && (o_head_end || (index_r + 1'b1 == word.entries && !word.last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
    end else if (i_head_pop) begin
      index_r <= word_pop ? '0 : index_r + 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // State updates

  index_t grant_context, data_context, start_context;
  assign grant_context = pick_context;
  assign data_context  = index_t'(i_data_context);
  assign start_context = index_t'(i_start_context);

  logic grant;
  assign grant = i_request_grant && pick_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r     <= '0;
      inflight_r    <= '0;
      held_r        <= '0;
      free_r        <= '1;
      free_count_r  <= FREE_WIDTH'(SEGMENTS);
      seq_context_r <= '0;
      seq_open_r    <= 1'b0;
    end else begin
      free_count_r <= free_count_r - FREE_WIDTH'(grant) + FREE_WIDTH'(seq_free);

      // Take a segment for a chunk read and queue it behind the context's others
      if (grant) begin
        inflight_r[grant_context] <= 1'b1;
        free_r[free_segment]      <= 1'b0;
      end

      // Give a segment back once its last word has been read
      if (seq_free) free_r[seq_segment] <= 1'b1;

      for (int c = 0; c < CONTEXTS; c++) begin
        logic add, remove;
        add    = grant && grant_context == index_t'(c);
        remove = seq_free && seq_context_r == index_t'(c);
        held_r[c] <= held_r[c] + held_t'(add) - held_t'(remove);
      end

      if (i_data_valid && i_data_beat == 2'd3) inflight_r[data_context] <= 1'b0;

      if (i_start_valid) begin
        started_r[start_context]  <= 1'b1;
        inflight_r[start_context] <= 1'b0;
      end

      // Walk the sequencer from context to context
      if (!seq_open_r) begin
        if (started_r[seq_context_r]) seq_open_r <= 1'b1;
      end else if (seq_issue && seq_list_last) begin
        seq_open_r               <= 1'b0;
        started_r[seq_context_r] <= 1'b0;
        seq_context_r            <= seq_context_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!seq_open_r) begin
      seq_left_r <= count_r[seq_context_r];
      seq_word_r <= '0;
    end else if (seq_issue) begin
      seq_left_r <= seq_left_r - count_t'(seq_entries);
      seq_word_r <= seq_word_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_valid) begin
      count_r[start_context]      <= i_start_count;
      fetch_left_r[start_context] <= i_start_count;
      pointer_r[start_context]    <= i_start_chunk;
    end

    if (grant) begin
      count_t taken;
      taken = (fetch_left_r[grant_context] < count_t'(ENTRIES_PER_CHUNK)) ? fetch_left_r[grant_context] :
          count_t'(ENTRIES_PER_CHUNK);
      fetch_left_r[grant_context] <= fetch_left_r[grant_context] - taken;
      beats_r[free_segment]       <= '0;
    end

    if (i_data_valid) begin
      beats_r[i_data_segment] <= beats_r[i_data_segment] + 1'b1;
      if (i_data_beat == 2'd3) pointer_r[data_context] <= i_data[AXI_DATA_WIDTH-32+:CHUNK_WIDTH];
    end

    // Queue links: a grant appends, a freed segment leaves from the head
    for (int c = 0; c < CONTEXTS; c++) begin
      logic add, remove;
      add    = grant && grant_context == index_t'(c);
      remove = seq_free && seq_context_r == index_t'(c);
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
  // A list is started only on an idle context, and with a chunk when it has entries
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> !started_r[start_context] && held_r[start_context] == '0);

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

  // The word queue never overflows
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read2_valid_r |-> 32'(queue_count) < WORD_QUEUE);

  // A granted segment was free
  a_grant_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> free_r[free_segment]);

  // Entries of a word are in key order
  a_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_valid && !o_head_end && index_r + 1'b1 < word.entries |->
      {word.entry[index_r[2:0]].distance, word.entry[index_r[2:0]].slot} <
      {word.entry[3'(index_r + 1'b1)].distance, word.entry[3'(index_r + 1'b1)].slot});
`endif

endmodule
