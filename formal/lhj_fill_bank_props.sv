// Fill bank properties

`include "lhj_assert.svh"

module lhj_fill_bank_props
  import lhj_pkg::*;
  import lhj_fill_pkg::*;
#(
    parameter  int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT,
    localparam int unsigned ROW_W              = PARTITION_BITS_MAX - BANK_W,
    localparam int unsigned ROWS               = 1 << ROW_W,
    localparam int unsigned RING_SHIFT_W       = $clog2(ROW_W + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic [RING_SHIFT_W-1:0] ring_shift_i,
    input logic [       ROW_W-1:0] ring_mask_i,

    input logic        [LANES-1:0] push_valid_i,
    input fill_entry_t [LANES-1:0] push_entry_i,
    input logic                    queue_ready,

    input logic                    state_write_i,
    input logic        [ROW_W-1:0] state_write_index_i,
    input fill_state_t             state_write_data_i,
    input logic                    state_read_i,

    input logic             grant_i,
    input logic             line_read_i,
    input logic [ROW_W-1:0] line_read_row_i,
    input logic             line_read_head_i,
    input logic [ROW_W-1:0] line_read_index_i,

    input logic        event_valid_o,
    input logic        event_ready_i,
    input line_event_t event_o,
    input logic        busy_o,

    input logic                                head_ready,
    input logic        [ROW_W-1:0]             head_index,
    input fill_state_t                         state,
    input logic                                e2_valid_q,
    input logic        [ROW_W-1:0]             e2_index_q,
    input fill_state_t                         e2_state_q,
    input logic        [ROW_W-1:0]             e2_row_q,
    input logic        [ROW_W-1:0]             e2_row_next_q,
    input logic        [SLOTS-1:0]             e2_write_q,
    input logic        [SLOTS-1:0]             e2_spill_q,
    input logic        [SLOTS-1:0][LANE_W-1:0] e2_data_q,
    input logic                                e2_complete_q,
    input logic                                e2_hold_q
);

  // Size the word counts for the proof's short queue or the full one
`ifdef FORMAL
  localparam int unsigned COUNT_W = 6;
`else
  localparam int unsigned COUNT_W = 8;
`endif
  localparam int unsigned COLUMNS_W = $clog2(SLOTS + 1);

  // Shadow of the fill state
  fill_state_t [ROWS-1:0] shadow_q;
  logic [ROWS-1:0] written_q;
  fill_state_t current;

  // Pending, read and held buffers
  logic [ROWS-1:0] pending_q;
  logic [ROWS-1:0] popped_q;
  logic [ROWS-1:0] held_q;
  logic grant_q;
  logic event_fire;
  logic first_held;
  logic spill_held;

  // Ring geometry of the last cycle
  logic [RING_SHIFT_W-1:0] shift_q;
  logic [ROW_W-1:0] mask_q;
  logic quiet;
  logic ring_change;

  // Word accounting
  logic [ROWS-1:0][COUNT_W-1:0] outstanding_q;
  logic [ROWS-1:0][COUNT_W-1:0] pushed;
  logic [LANES-1:0][COUNT_W-1:0] earlier;
  logic [SLOTS-1:0] first_columns;
  logic [SLOTS-1:0] spill_columns;
  logic [COLUMNS_W-1:0] first_count;
  logic [COLUMNS_W-1:0] spill_count;
  logic [COLUMNS_W-1:0] write_count;
  logic [SLOT_W-1:0] first_column;
  logic [SLOT_W-1:0] end_column;
  logic [ROWS-1:0][SLOT_W-1:0] end_q;
  logic push_legal;

  // Watched word
  logic watch_arm;
  logic [$clog2(LANES)-1:0] watch_lane;
  logic [WORD_INDEX_W-1:0] watch_word;
  logic watch_start;
  logic [ROW_W-1:0] start_index;
  logic [COUNT_W-1:0] start_ahead;
  logic watch_q;
  logic [ROW_W-1:0] watch_index_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [LANE_W-1:0] watched_q;
  logic watch_write;
  logic watch_due;
  logic [SLOT_W-1:0] watch_column;
  logic watch_in_mask;
  logic watch_match;

  // Expect the state as the last write leaves it
  assign current = (e2_valid_q && (e2_index_q == head_index)) ? e2_state_q : shadow_q[head_index];

  // Forget the written rows at a flush or a new ring, after which the clear writes every row again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (flush_i || ring_change) begin
      written_q <= '0;
    end else if (state_write_i) begin
      written_q[state_write_index_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_write_i) shadow_q[state_write_index_i] <= state_write_data_i;
    else if (e2_valid_q) shadow_q[e2_index_q] <= e2_state_q;
  end

  // Follow the buffers that complete, leave and are held
  assign event_fire = event_valid_o && event_ready_i;
  assign first_held = held_q[e2_row_q>>ring_shift_i] && ((e2_row_q & ring_mask_i) == '0);
  assign spill_held = held_q[e2_row_next_q>>ring_shift_i] && ((e2_row_next_q & ring_mask_i) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      popped_q <= '0;
      held_q <= '0;
      grant_q <= 1'b0;
    end else if (flush_i) begin
      pending_q <= '0;
      popped_q <= '0;
      held_q <= '0;
      grant_q <= 1'b0;
    end else begin
      grant_q <= grant_i;
      if (line_read_i) begin
        pending_q[line_read_row_i] <= 1'b0;
        popped_q[line_read_row_i]  <= 1'b0;
      end
      if (line_read_i && line_read_head_i) held_q[line_read_index_i] <= 1'b0;
      if (event_fire) popped_q[ROW_W'(event_o.row)] <= 1'b1;
      if (e2_valid_q && e2_complete_q) pending_q[e2_row_q] <= 1'b1;
      if (e2_valid_q && e2_hold_q) held_q[e2_index_q] <= 1'b1;
    end
  end

  // Tell when the bank holds nothing
  assign quiet = !busy_o && !event_valid_o && (pending_q == '0) && (held_q == '0);
  assign ring_change = (ring_shift_i != shift_q) || (ring_mask_i != mask_q);

  // Keep the ring geometry a cycle to see it change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
      mask_q  <= '0;
    end else begin
      shift_q <= ring_shift_i;
      mask_q  <= ring_mask_i;
    end
  end

  // Split the write into the line's columns and the spill
  always_comb begin
    first_columns = e2_write_q & ~e2_spill_q;
    spill_columns = e2_spill_q;
    first_count   = COLUMNS_W'($countones(first_columns));
    spill_count   = COLUMNS_W'($countones(spill_columns));
    write_count   = first_count + spill_count;
    first_column  = '0;
    for (int column = SLOTS - 1; column >= 0; column--) begin
      if (first_columns[column]) first_column = SLOT_W'(column);
    end
    end_column = SLOT_W'(COLUMNS_W'(first_column) + write_count);
  end

`ifdef FORMAL
  // Count the words of each partition pushed and not yet written
  always_comb begin
    pushed = '0;
    earlier = '0;
    push_legal = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [ROW_W-1:0] index;
      index = push_entry_i[lane].part[BANK_W+:ROW_W];
      earlier[lane] = pushed[index];
      if (push_valid_i[lane]) begin
        pushed[index] = pushed[index] + COUNT_W'(push_entry_i[lane].last_word) + 1'b1;
        if ((push_entry_i[lane].part >> PARTITION_BITS_MAX) != '0) push_legal = 1'b0;
        if (32'(index) >= (ROWS >> ring_shift_i)) push_legal = 1'b0;
        if (!written_q[index]) push_legal = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (flush_i) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned index = 0; index < ROWS; index++) begin
        outstanding_q[index] <= outstanding_q[index] + pushed[index]
            - ((e2_valid_q && (e2_index_q == ROW_W'(index))) ? COUNT_W'(write_count) : '0);
      end
    end
  end
`else
  logic [LANES-1:0][ROW_W-1:0] lane_index;
  logic [LANES-1:0][COUNT_W-1:0] lane_words;
  logic [LANES-1:0][COUNT_W-1:0] lane_total;
  logic [LANES-1:0] lane_last;
  logic write_met;

  // Count the words per lane rather than per row, so the simulation does not
  // step through every row of the bank in every cycle
  always_comb begin
    earlier = '0;
    push_legal = 1'b1;
    lane_last = '0;
    write_met = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_index[lane] = push_entry_i[lane].part[BANK_W+:ROW_W];
      lane_words[lane] = push_valid_i[lane] ? COUNT_W'(push_entry_i[lane].last_word) + 1'b1 : '0;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned other = 0; other < lane; other++) begin
        if (lane_index[other] == lane_index[lane]) earlier[lane] = earlier[lane] + lane_words[other];
      end
      lane_total[lane] = earlier[lane] + lane_words[lane];
      if (push_valid_i[lane]) begin
        lane_last[lane] = 1'b1;
        if ((push_entry_i[lane].part >> PARTITION_BITS_MAX) != '0) push_legal = 1'b0;
        if (32'(lane_index[lane]) >= (ROWS >> ring_shift_i)) push_legal = 1'b0;
        if (!written_q[lane_index[lane]]) push_legal = 1'b0;
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned later = lane + 1; later < LANES; later++) begin
        if (push_valid_i[later] && (lane_index[later] == lane_index[lane])) lane_last[lane] = 1'b0;
      end
      if (lane_last[lane] && e2_valid_q && (e2_index_q == lane_index[lane])) write_met = 1'b1;
    end
  end

  // Update only the rows that a push or the write touches
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (flush_i) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane_last[lane]) begin
          outstanding_q[lane_index[lane]] <= outstanding_q[lane_index[lane]] + lane_total[lane]
              - ((e2_valid_q && (e2_index_q == lane_index[lane])) ? COUNT_W'(write_count) : '0);
        end
      end
      if (e2_valid_q && !write_met) begin
        outstanding_q[e2_index_q] <= outstanding_q[e2_index_q] - COUNT_W'(write_count);
      end
    end
  end
`endif


  always_ff @(posedge clk_i) begin
    if (state_write_i) end_q[state_write_index_i] <= state_write_data_i.next_slot;
    else if (e2_valid_q) end_q[e2_index_q] <= end_column;
  end

  // Pick the word to follow
  // The simulation steps through lanes and words from cycle to cycle, and the
  // proof lets the solver choose.
`ifdef FORMAL
  logic watch_choice;
  logic [$clog2(LANES)-1:0] watch_lane_choice;
  logic [WORD_INDEX_W-1:0] watch_word_choice;
  logic [$clog2(LANES)+WORD_INDEX_W:0] choice_q;

  // Register the free choices
  // The tool gives every read of an undriven wire a value of its own, so each
  // choice is read once, by this register.
  always_ff @(posedge clk_i) choice_q <= {watch_choice, watch_lane_choice, watch_word_choice};

  assign {watch_arm, watch_lane, watch_word} = choice_q;
`else
  logic [$clog2(LANES)+WORD_INDEX_W-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) step_q <= '0;
    else step_q <= step_q + 1'b1;
  end

  assign watch_arm = 1'b1;
  assign {watch_lane, watch_word} = step_q;
`endif

  assign watch_start = watch_arm && !watch_q && !flush_i && push_valid_i[watch_lane]
      && queue_ready && (watch_word <= push_entry_i[watch_lane].last_word);
  assign watch_write = watch_q && e2_valid_q && (e2_index_q == watch_index_q);
  assign watch_due = watch_write && (ahead_q < COUNT_W'(write_count));
  assign watch_column = (ahead_q < COUNT_W'(first_count)) ? SLOT_W'(COUNT_W'(first_column) + ahead_q)
      : SLOT_W'(ahead_q - COUNT_W'(first_count));
  assign watch_in_mask = (ahead_q < COUNT_W'(first_count)) ? first_columns[watch_column]
      : spill_columns[watch_column];

  // Compare the word
  // The proof compares bit 0 of the word. Every bit of a word takes the same
  // path, and the solver chooses the bit of every word freely, so a word in
  // the wrong column shows as a mismatch.
`ifdef FORMAL
  assign watch_match = e2_data_q[watch_column][0] == watched_q[0];
`else
  assign watch_match = e2_data_q[watch_column] == watched_q;
`endif

  // Count the words of the partition ahead of the new one
  always_comb begin
    start_index = push_entry_i[watch_lane].part[BANK_W+:ROW_W];
    start_ahead = outstanding_q[start_index] + earlier[watch_lane] + COUNT_W'(watch_word);
    if (e2_valid_q && (e2_index_q == start_index))
      start_ahead = start_ahead - COUNT_W'(write_count);
  end

  // Follow one word from its push to its column write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
      watch_index_q <= '0;
      ahead_q <= '0;
    end else if (flush_i || watch_due) begin
      watch_q <= 1'b0;
    end else if (watch_start) begin
      watch_q <= 1'b1;
      watch_index_q <= start_index;
      ahead_q <= start_ahead;
    end else if (watch_write) begin
      ahead_q <= ahead_q - COUNT_W'(write_count);
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_start) watched_q <= push_entry_i[watch_lane].data[watch_word];
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model dispatch, the state writes and the read-out
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FillBankEnvPush_M : assume (push_valid_i == '0 || (queue_ready && push_legal));
      FillBankEnvRing_M :
      assume ((32'(ring_shift_i) <= ROW_W)
          && (ring_mask_i == ROW_W'((1 << ring_shift_i) - 1))
          && (quiet || !ring_change));
      FillBankEnvStateWrite_M :
      assume (!state_write_i || (quiet && !state_write_data_i.held
          && (state_write_data_i.buffer == '0)
          && (state_write_data_i.next_slot == state_write_data_i.line_start)));
      FillBankEnvStateRead_M : assume (!state_read_i || !busy_o);
      FillBankEnvReadGrant_M : assume (!line_read_i || grant_q);
      FillBankEnvRead_M :
      assume (!line_read_i || line_read_head_i || popped_q[line_read_row_i]
          || (!busy_o && !pending_q[line_read_row_i]));
      FillBankEnvHeadRead_M :
      assume (!line_read_i || !line_read_head_i || (held_q[line_read_index_i]
          && (line_read_row_i == ROW_W'(line_read_index_i << ring_shift_i))));
    end
  end

  // Check the state, the rows and the words in proofs of their own
`ifdef LHJ_FILL_BANK_STATE
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FillStateCurrent_A : assert (!head_ready || !written_q[head_index] || (state == current));
    end
  end
`endif

`ifdef LHJ_FILL_BANK_ROWS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FillNoWritePendingRow_A :
      assert (!e2_valid_q || ((first_columns == '0 || !pending_q[e2_row_q])
          && (spill_columns == '0 || !pending_q[e2_row_next_q])));
      FillNoWriteHeldRow_A :
      assert (!e2_valid_q || ((first_columns == '0 || !first_held)
          && (spill_columns == '0 || !spill_held)));
    end
  end
`endif

`ifdef LHJ_FILL_BANK_WORDS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FillColumnsContiguous_A :
      assert (!e2_valid_q || ((first_columns == SLOTS'(((1 << first_count) - 1) << first_column))
          && (spill_columns == SLOTS'((1 << spill_count) - 1)) && (first_count != '0)));
      FillColumnsContinue_A :
      assert (!e2_valid_q || !written_q[e2_index_q] || (first_column == end_q[e2_index_q]));
      FillNoExtraWord_A :
      assert (!e2_valid_q || (COUNT_W'(write_count) <= outstanding_q[e2_index_q]));
      FillAllWritten_A : assert (busy_o || (outstanding_q == '0));
      FillWordOrder_A : assert (!watch_due || (watch_in_mask && watch_match));
      FillWatchBusy_A : assert (!watch_q || busy_o);
    end
  end
`endif
`else
  `LHJ_ASSERT(FillBankEnvPush_M, push_valid_i != '0 |-> queue_ready && push_legal)
  `LHJ_ASSERT(
      FillBankEnvRing_M,
      (32'(ring_shift_i) <= ROW_W) && (ring_mask_i == ROW_W'((1 << ring_shift_i) - 1)) && (quiet || !ring_change))
  `LHJ_ASSERT(
      FillBankEnvStateWrite_M,
      state_write_i |-> quiet && !state_write_data_i.held && (state_write_data_i.buffer == '0) && (state_write_data_i.next_slot == state_write_data_i.line_start))
  `LHJ_ASSERT(FillBankEnvStateRead_M, state_read_i |-> !busy_o)
  `LHJ_ASSERT(FillBankEnvReadGrant_M, line_read_i |-> grant_q)
  `LHJ_ASSERT(
      FillBankEnvRead_M,
      line_read_i && !line_read_head_i |-> popped_q[line_read_row_i] || (!busy_o && !pending_q[line_read_row_i]))
  `LHJ_ASSERT(
      FillBankEnvHeadRead_M,
      line_read_i && line_read_head_i |-> held_q[line_read_index_i] && (line_read_row_i == ROW_W'(line_read_index_i << ring_shift_i)))
  `LHJ_ASSERT(FillStateCurrent_A, head_ready && written_q[head_index] |-> state == current)
  `LHJ_ASSERT(
      FillNoWritePendingRow_A,
      e2_valid_q |-> (first_columns == '0 || !pending_q[e2_row_q]) && (spill_columns == '0 || !pending_q[e2_row_next_q]))
  `LHJ_ASSERT(
      FillNoWriteHeldRow_A,
      e2_valid_q |-> (first_columns == '0 || !first_held) && (spill_columns == '0 || !spill_held))
  `LHJ_ASSERT(
      FillColumnsContiguous_A,
      e2_valid_q |-> (first_columns == SLOTS'(((1 << first_count) - 1) << first_column)) && (spill_columns == SLOTS'((1 << spill_count) - 1)) && (first_count != '0))
  `LHJ_ASSERT(FillColumnsContinue_A,
              e2_valid_q && written_q[e2_index_q] |-> first_column == end_q[e2_index_q])
  `LHJ_ASSERT(FillNoExtraWord_A, e2_valid_q |-> COUNT_W'(write_count) <= outstanding_q[e2_index_q])
  `LHJ_ASSERT(FillAllWritten_A, !busy_o |-> outstanding_q == '0)
  `LHJ_ASSERT(FillWordOrder_A, watch_due |-> watch_in_mask && watch_match)
  `LHJ_ASSERT(FillWatchBusy_A, watch_q |-> busy_o)
`endif

endmodule

bind lhj_fill_bank lhj_fill_bank_props #(.PARTITION_BITS_MAX(PARTITION_BITS_MAX)) u_bank_props (.*);

`ifdef FORMAL

module lhj_fill_bank_formal
  import lhj_pkg::*;
  import lhj_fill_pkg::*;
#(
    parameter  int unsigned PARTITION_BITS_MAX = 4,
    parameter  int unsigned QUEUE_DEPTH        = 4,
    parameter  int unsigned EVENT_DEPTH        = 2,
    localparam int unsigned ROW_W              = PARTITION_BITS_MAX - BANK_W,
    localparam int unsigned RING_SHIFT_W       = $clog2(ROW_W + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           flush_i,
    input logic        [RING_SHIFT_W-1:0] ring_shift_i,
    input logic        [       ROW_W-1:0] ring_mask_i,
    input logic        [       LANES-1:0] push_valid_i,
    input fill_entry_t [       LANES-1:0] push_entry_i,
    input logic                           state_write_i,
    input logic        [       ROW_W-1:0] state_write_index_i,
    input fill_state_t                    state_write_data_i,
    input logic                           state_write_hold_i,
    input logic                           state_read_i,
    input logic        [       ROW_W-1:0] state_read_index_i,
    input logic                           grant_i,
    input logic                           line_read_i,
    input logic        [       ROW_W-1:0] line_read_row_i,
    input logic                           line_read_head_i,
    input logic        [       ROW_W-1:0] line_read_index_i,
    input logic                           event_ready_i
);

  lhj_fill_bank #(
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX),
      .QUEUE_DEPTH       (QUEUE_DEPTH),
      .EVENT_DEPTH       (EVENT_DEPTH)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .ring_shift_i       (ring_shift_i),
      .ring_mask_i        (ring_mask_i),
      .push_valid_i       (push_valid_i),
      .push_entry_i       (push_entry_i),
      .queue_count_o      (),
      .state_write_i      (state_write_i),
      .state_write_index_i(state_write_index_i),
      .state_write_data_i (state_write_data_i),
      .state_write_hold_i (state_write_hold_i),
      .state_read_i       (state_read_i),
      .state_read_index_i (state_read_index_i),
      .state_rdata_o      (),
      .grant_i            (grant_i),
      .line_read_i        (line_read_i),
      .line_read_row_i    (line_read_row_i),
      .line_read_head_i   (line_read_head_i),
      .line_read_index_i  (line_read_index_i),
      .line_rdata_o       (),
      .event_valid_o      (),
      .event_ready_i      (event_ready_i),
      .event_o            (),
      .held_o             (),
      .nonempty_o         (),
      .busy_o             ()
  );

endmodule

`endif
