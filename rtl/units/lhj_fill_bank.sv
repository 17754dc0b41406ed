// Fill bank

`include "lhj_assert.svh"

module lhj_fill_bank
  import lhj_pkg::*;
  import lhj_fill_pkg::*;
#(
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT,
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter int unsigned EVENT_DEPTH = 4,
    localparam int unsigned ROW_W = PARTITION_BITS_MAX - BANK_W,
    localparam int unsigned ROWS = 1 << ROW_W,
    localparam int unsigned RING_SHIFT_W = $clog2(ROW_W + 1),
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Ring of each partition
    input logic [RING_SHIFT_W-1:0] ring_shift_i,
    input logic [       ROW_W-1:0] ring_mask_i,

    // Entries from dispatch
    input  logic        [        LANES-1:0] push_valid_i,
    input  fill_entry_t [        LANES-1:0] push_entry_i,
    output logic        [QUEUE_COUNT_W-1:0] queue_count_o,

    // Fill state outside the scatter pass
    input  logic                    state_write_i,
    input  logic        [ROW_W-1:0] state_write_index_i,
    input  fill_state_t             state_write_data_i,
    input  logic                    state_write_hold_i,
    input  logic                    state_read_i,
    input  logic        [ROW_W-1:0] state_read_index_i,
    output fill_state_t             state_rdata_o,

    // Line read-out
    input  logic                         grant_i,
    input  logic                         line_read_i,
    input  logic [ROW_W-1:0]             line_read_row_i,
    input  logic                         line_read_head_i,
    input  logic [ROW_W-1:0]             line_read_index_i,
    output logic [SLOTS-1:0][LANE_W-1:0] line_rdata_o,

    // Completed lines
    output logic        event_valid_o,
    input  logic        event_ready_i,
    output line_event_t event_o,

    output logic [ROWS-1:0] held_o,
    output logic [ROWS-1:0] nonempty_o,
    output logic            busy_o
);

  localparam int unsigned WINDOW = 4;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);

  // Bank queue
  fill_tag_t [LANES-1:0] push_tag;
  fill_words_t [LANES-1:0] push_words;
  logic queue_ready;
  logic queue_valid;
  fill_tag_t queue_tag;
  logic words_valid;
  fill_words_t queue_words;
  logic [QUEUE_COUNT_W-1:0] words_count;
  fill_entry_t queue_entry;
  logic [ROW_W-1:0] queue_index;
  logic alloc;

  // Window of entries with their fill state
  logic [WINDOW_W-1:0] head_q;
  logic [WINDOW_W-1:0] tail_q;
  logic [WINDOW_W:0] window_count_q;
  logic [WINDOW-1:0] known_q;
  logic [WINDOW-1:0] known_d;
  fill_state_t [WINDOW-1:0] window_state_q;
  fill_state_t [WINDOW-1:0] window_state_d;
  fill_entry_t [WINDOW-1:0] window_entry_q;
  fill_entry_t [WINDOW-1:0] window_entry_d;
  logic [WINDOW-1:0][ROW_W-1:0] window_base_q;
  logic [WINDOW-1:0][ROW_W-1:0] window_base_d;
  ring_rows_t [WINDOW-1:0] window_rows_q;
  ring_rows_t [WINDOW-1:0] window_rows_d;
  logic [WINDOW-1:0] window_pending_q;
  logic [WINDOW-1:0] window_pending_d;
  logic [WINDOW-1:0] window_next_pending_q;
  logic [WINDOW-1:0] window_next_pending_d;
  logic write_pending;
  logic write_next_pending;
  logic [1:0] arrive_valid_q;
  logic [1:0][WINDOW_W-1:0] arrive_slot_q;
  fill_state_t state_rdata;

  // Head entry
  fill_entry_t head_entry;
  logic [ROW_W-1:0] head_index;
  logic [ROW_W-1:0] head_base;
  logic head_ready;
  logic bypass;
  fill_state_t state;
  ring_rows_t rows;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] row_next;
  logic [ROW_W-1:0] row_after;
  logic row_pending;
  logic next_pending;
  logic [SLOT_W-1:0] line_first;
  logic next_same;
  logic [SLOT_W:0] line_end;
  logic completes;
  logic hold;
  logic crosses;
  logic split;
  logic spill;
  logic event_room;
  logic go;
  logic [SLOTS-1:0] first_columns;
  logic [SLOTS-1:0] spill_columns;
  fill_state_t state_next;
  logic pair_held;
  logic [ROW_W-1:0] buffer_after_next;
  ring_rows_t rows_next;
  fill_entry_t remainder;

  // Pending buffers
  logic [ROWS-1:0] pending_q;
  logic [ROWS-1:0] pending_d;
  logic [ROWS-1:0] nonempty_q;
  logic [ROWS-1:0] held_q;
  logic [ROWS-1:0] hold_q;

  // Write stage
  logic e2_valid_q;
  logic [ROW_W-1:0] e2_index_q;
  fill_state_t e2_state_q;
  ring_rows_t e2_rows_q;
  logic e2_pending_q;
  logic e2_next_pending_q;
  logic [ROW_W-1:0] e2_row_q;
  logic [ROW_W-1:0] e2_row_next_q;
  logic [SLOTS-1:0] e2_write_q;
  logic [SLOTS-1:0] e2_spill_q;
  logic [SLOTS-1:0][LANE_W-1:0] e2_data_q;
  logic e2_complete_q;
  logic e2_hold_q;
  logic e2_nonempty_q;
  line_event_t e2_event_q;

  logic event_in_ready;
  logic [EVENT_COUNT_W-1:0] event_count;

  // Step to the next ring buffer, past buffer 0 while it holds the head
  function automatic logic [ROW_W-1:0] ring_step(logic [ROW_W-1:0] buffer, logic held,
                                                 logic [ROW_W-1:0] mask);
    return ((buffer + 1'b1) & mask) | ROW_W'(held && (buffer == mask));
  endfunction

  // Find the rows of a ring buffer and of the two buffers after it
  function automatic ring_rows_t ring_rows(logic [ROW_W-1:0] base, logic [ROW_W-1:0] buffer,
                                           logic held, logic [ROW_W-1:0] mask);
    logic [ROW_W-1:0] current;
    logic [ROW_W-1:0] next;
    logic [ROW_W-1:0] after;
    current = buffer & mask;
    next = ring_step(current, held, mask);
    after = ring_step(next, held, mask);
    ring_rows.current = FILL_ROW_W'(base | current);
    ring_rows.next = FILL_ROW_W'(base | next);
    ring_rows.after = FILL_ROW_W'(base | after);
  endfunction

  // Queue the lanes apart from their partitions
  // The whole entry, 16 x 270 bits, is above the limit for an array in flops, and no RAM
  // macro takes four writes a cycle. The two queues push and pop together.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      push_tag[lane].part = push_entry_i[lane].part;
      push_tag[lane].last_word = push_entry_i[lane].last_word;
      push_words[lane] = push_entry_i[lane].data;
    end
  end

  lhj_mwq #(
      .data_t(fill_tag_t),
      .PUSH  (LANES),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (push_valid_i),
      .in_data_i  (push_tag),
      .in_ready_o (queue_ready),
      .out_valid_o(queue_valid),
      .out_ready_i(alloc),
      .out_data_o (queue_tag),
      .count_o    (queue_count_o)
  );

  lhj_mwq #(
      .data_t(fill_words_t),
      .PUSH  (LANES),
      .DEPTH (QUEUE_DEPTH)
  ) u_words (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (push_valid_i),
      .in_data_i  (push_words),
      .in_ready_o (),
      .out_valid_o(words_valid),
      .out_ready_i(alloc),
      .out_data_o (queue_words),
      .count_o    (words_count)
  );

  assign queue_entry.part = queue_tag.part;
  assign queue_entry.last_word = queue_tag.last_word;
  assign queue_entry.data = queue_words;

  // Allocate a window slot and read the state
  assign queue_index = queue_entry.part[BANK_W+:ROW_W];
  assign alloc = queue_valid && (window_count_q < (WINDOW_W + 1)'(WINDOW)) && !state_read_i;

  lhj_ram_1r1w #(
      .WIDTH($bits(fill_state_t)),
      .DEPTH(ROWS)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (alloc || state_read_i),
      .raddr_i(state_read_i ? state_read_index_i : queue_index),
      .rdata_o(state_rdata),
      .write_i(e2_valid_q || state_write_i),
      .waddr_i(state_write_i ? state_write_index_i : e2_index_q),
      .wmask_i(1'b1),
      .wdata_i(state_write_i ? state_write_data_i : e2_state_q)
  );

  assign state_rdata_o = state_rdata;

  // Take the head's state, or the state being written now, which the stored copy lacks
  // The rows and their pending bits come with the state, looked up a cycle early, so that
  // no row lookup lies between the state and the write decision.
  assign head_entry = window_entry_q[head_q];
  assign head_index = head_entry.part[BANK_W+:ROW_W];
  assign head_base = window_base_q[head_q];
  assign head_ready = (window_count_q != '0) && known_q[head_q];
  assign bypass = e2_valid_q && (e2_index_q == head_index);
  assign state = bypass ? e2_state_q : window_state_q[head_q];
  assign rows = bypass ? e2_rows_q : window_rows_q[head_q];
  assign row_pending = bypass ? e2_pending_q : window_pending_q[head_q];
  assign next_pending = bypass ? e2_next_pending_q : window_next_pending_q[head_q];
  assign row = ROW_W'(rows.current);
  assign row_next = ROW_W'(rows.next);
  assign row_after = ROW_W'(rows.after);

  // Place the entry in its line
  assign line_first = state.held ? '0 : state.line_start;
  assign line_end = {1'b0, state.next_slot} + (SLOT_W + 1)'(head_entry.last_word) + 1'b1;
  assign completes = line_end[SLOT_W];
  assign crosses = completes && (line_end[SLOT_W-1:0] != '0);

  // Hold a completed head line when the prefix asked for it and the ring has another buffer
  // The hold bit is read by the head's partition beside the state bypass, so that it stays off
  // the path through the slot add.
  assign hold = completes && !state.held && hold_q[head_index] && (state.line_start != '0)
      && (ring_mask_i != '0);

  // Split at the line end when the next buffer is the same or pending
  assign next_same = (ring_mask_i == '0) || (state.held && (ring_mask_i == ROW_W'(1)));
  assign split = crosses && (next_same || next_pending);
  assign spill = crosses && !split;
  assign event_room = (32'(event_count) + 32'(e2_valid_q && e2_complete_q)) < EVENT_DEPTH;
  assign go = head_ready && !grant_i && !row_pending && (!completes || event_room);

  // Select the columns of each row
  always_comb begin
    for (int unsigned column = 0; column < SLOTS; column++) begin
      first_columns[column] = ((SLOT_W + 1)'(column) >= {1'b0, state.next_slot})
          && ((SLOT_W + 1)'(column) < line_end);
      spill_columns[column] = spill && ((SLOT_W + 1)'(column + SLOTS) < line_end);
    end
  end

  // Compute the state after the write
  always_comb begin
    state_next = state;
    state_next.next_slot = split ? '0 : line_end[SLOT_W-1:0];
    if (completes) begin
      state_next.buffer = FILL_ROW_W'(row_next & ring_mask_i);
      state_next.line_start = (state.held || hold) ? state.line_start : '0;
      state_next.held = state.held || hold;
    end
  end

  // Move the rows one buffer on after a completed line
  // A ring of two buffers with a held head stays in buffer 1.
  assign pair_held = (state.held || hold) && (ring_mask_i == ROW_W'(1));
  assign buffer_after_next = ring_step(row_after & ring_mask_i, state.held || hold, ring_mask_i);

  always_comb begin
    rows_next = rows;
    if (completes) begin
      rows_next.current = rows.next;
      rows_next.next = pair_held ? rows.next : rows.after;
      rows_next.after = pair_held ? rows.next : FILL_ROW_W'(head_base | buffer_after_next);
    end
  end

  // Keep the words past the line end
  always_comb begin
    automatic logic [WORD_INDEX_W-1:0] written = WORD_INDEX_W'(SLOTS - state.next_slot);
    remainder = head_entry;
    remainder.last_word = head_entry.last_word - written;
    for (int unsigned word = 0; word < LANES; word++) begin
      remainder.data[word] = head_entry.data[WORD_INDEX_W'(word+written)];
    end
  end

  // Update the window
  always_comb begin
    known_d = known_q;
    window_state_d = window_state_q;
    window_entry_d = window_entry_q;
    window_base_d = window_base_q;

    // Take read data unless a write has already supplied the state
    if (arrive_valid_q[1] && !known_q[arrive_slot_q[1]]) begin
      known_d[arrive_slot_q[1]] = 1'b1;
      window_state_d[arrive_slot_q[1]] = state_rdata;
    end

    // Copy every state write into the entries of its partition
    // A waiting entry therefore never holds a stale state, however long it waits.
    for (int unsigned slot = 0; slot < WINDOW; slot++) begin
      if (e2_valid_q && (window_entry_q[slot].part[BANK_W+:ROW_W] == e2_index_q)) begin
        known_d[slot] = 1'b1;
        window_state_d[slot] = e2_state_q;
      end
    end

    // Keep the rest of a split entry at the head
    if (go && split) window_entry_d[head_q] = remainder;

    // Allocate behind the tail
    if (alloc) begin
      known_d[tail_q] = e2_valid_q && (queue_index == e2_index_q);
      window_state_d[tail_q] = e2_state_q;
      window_entry_d[tail_q] = queue_entry;
      window_base_d[tail_q] = queue_index << ring_shift_i;
    end
  end

  // Mark pending buffers
  always_comb begin
    pending_d = pending_q;
    if (line_read_i) pending_d[line_read_row_i] = 1'b0;
    if (e2_valid_q && e2_complete_q) pending_d[e2_row_q] = 1'b1;
  end

  // Find the rows of every window entry for the next cycle and look up their pending bits
  // The lookups take only rows that are known early, the stored ones or those of arriving
  // state, and the write stage's rows have lookups of their own. The allocation then picks
  // between results rather than between indexes. The line that the head completes now is
  // left out, because an entry of its partition reaches the head through the bypass.
  always_comb begin
    write_pending = pending_d[ROW_W'(e2_rows_q.current)];
    write_next_pending = pending_d[ROW_W'(e2_rows_q.next)];
    for (int unsigned slot = 0; slot < WINDOW; slot++) begin
      automatic ring_rows_t own_rows = window_rows_q[slot];
      automatic
      logic
      written = (e2_valid_q
          && (window_entry_q[slot].part[BANK_W+:ROW_W] == e2_index_q))
          || (alloc && (tail_q == WINDOW_W'(slot)));
      if (arrive_valid_q[1] && !known_q[slot] && (arrive_slot_q[1] == WINDOW_W'(slot))) begin
        own_rows = ring_rows(window_base_q[slot], ROW_W'(state_rdata.buffer), state_rdata.held,
                             ring_mask_i);
      end
      window_rows_d[slot] = written ? e2_rows_q : own_rows;
      window_pending_d[slot] = written ? write_pending : pending_d[ROW_W'(own_rows.current)];
      window_next_pending_d[slot] = written ? write_next_pending : pending_d[ROW_W'(own_rows.next)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      window_count_q <= '0;
      known_q <= '0;
      arrive_valid_q <= '0;
      arrive_slot_q <= '0;
    end else if (flush_i) begin
      head_q <= '0;
      tail_q <= '0;
      window_count_q <= '0;
      known_q <= '0;
      arrive_valid_q <= '0;
      arrive_slot_q <= '0;
    end else begin
      if (go && !split) head_q <= head_q + 1'b1;
      if (alloc) tail_q <= tail_q + 1'b1;
      window_count_q <= window_count_q + (WINDOW_W + 1)'(alloc) - (WINDOW_W + 1)'(go && !split);
      known_q <= known_d;
      arrive_valid_q <= {arrive_valid_q[0], alloc};
      arrive_slot_q <= {arrive_slot_q[0], tail_q};
    end
  end

  always_ff @(posedge clk_i) begin
    window_state_q <= window_state_d;
    window_entry_q <= window_entry_d;
    window_base_q <= window_base_d;
    window_rows_q <= window_rows_d;
    window_pending_q <= window_pending_d;
    window_next_pending_q <= window_next_pending_d;
  end

  // Register the write
  // The hold flag is reset because the paged build never holds a head, and an unreset register
  // that only ever loads zero would be taken as a constant of unknown power-up value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      e2_hold_q  <= 1'b0;
    end else if (flush_i) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= go;
      if (go) e2_hold_q <= hold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      e2_index_q <= head_index;
      e2_state_q <= state_next;
      e2_rows_q <= rows_next;
      e2_pending_q <= completes && (pending_d[row_next] || (!hold && (row_next == row)));
      e2_next_pending_q <= completes ? pending_d[row_after] || (!hold && (row_after == row))
          : pending_d[row_next];
      e2_row_q <= row;
      e2_row_next_q <= row_next;
      e2_write_q <= first_columns | spill_columns;
      e2_spill_q <= spill_columns;
      e2_complete_q <= completes && !hold;
      e2_nonempty_q <= (state_next.next_slot != (state_next.held ? '0 : state_next.line_start));
      e2_event_q.part <= head_entry.part;
      e2_event_q.row <= rows.current;
      e2_event_q.first_slot <= line_first;
      e2_event_q.last_slot <= SLOT_W'(SLOTS - 1);
      e2_event_q.head <= 1'b0;
      for (int unsigned column = 0; column < SLOTS; column++) begin
        e2_data_q[column] <= head_entry.data[WORD_INDEX_W'(column-state.next_slot)];
      end
    end
  end

  // Write the columns, or read a line for flush
  for (genvar column = 0; column < SLOTS; column++) begin : gen_column
    lhj_ram_1p #(
        .WIDTH(LANE_W),
        .DEPTH(ROWS)
    ) u_column (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (line_read_i || (e2_valid_q && e2_write_q[column])),
        .write_i(!line_read_i),
        .addr_i (line_read_i ? line_read_row_i : (e2_spill_q[column] ? e2_row_next_q : e2_row_q)),
        .wmask_i(1'b1),
        .wdata_i(e2_data_q[column]),
        .rdata_o(line_rdata_o[column])
    );
  end

  // Track pending buffers, held heads, heads to hold and non-empty partitions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      nonempty_q <= '0;
      held_q     <= '0;
      hold_q     <= '0;
    end else if (flush_i) begin
      pending_q  <= '0;
      nonempty_q <= '0;
      held_q     <= '0;
      hold_q     <= '0;
    end else begin
      pending_q <= pending_d;
      if (e2_valid_q) nonempty_q[e2_index_q] <= e2_nonempty_q;
      if (line_read_i && line_read_head_i) held_q[line_read_index_i] <= 1'b0;
      if (e2_valid_q && e2_hold_q) held_q[e2_index_q] <= 1'b1;
      if (state_write_i) hold_q[state_write_index_i] <= state_write_hold_i;
    end
  end

  assign held_o = held_q;
  assign nonempty_o = nonempty_q;

  lhj_fifo #(
      .data_t(line_event_t),
      .DEPTH (EVENT_DEPTH)
  ) u_events (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (e2_valid_q && e2_complete_q),
      .in_ready_o (event_in_ready),
      .in_data_i  (e2_event_q),
      .out_valid_o(event_valid_o),
      .out_ready_i(event_ready_i),
      .out_data_o (event_o),
      .count_o    (event_count)
  );

  assign busy_o = (queue_count_o != '0) || (window_count_q != '0) || e2_valid_q;

`ifndef SYNTHESIS
  logic [ROWS-1:0] pending_view;

  // Add the line completing in the write stage to the pending bits
  always_comb begin
    pending_view = pending_q;
    if (e2_valid_q && e2_complete_q) pending_view[e2_row_q] = 1'b1;
  end

  // Tell whether a row is the held head buffer of its partition
  function automatic logic held_row(logic [ROW_W-1:0] row_index);
    return held_q[row_index>>ring_shift_i] && ((row_index & ring_mask_i) == '0);
  endfunction
`endif

  `LHJ_ASSERT(RowsMatchState_A, head_ready |-> rows == ring_rows(head_base, ROW_W'(state.buffer),
                                                                 state.held, ring_mask_i))
  `LHJ_ASSERT(RowPendingExact_A, head_ready |-> row_pending == pending_view[row])
  `LHJ_ASSERT(NextPendingExact_A,
              head_ready && !next_same |-> next_pending == pending_view[row_next])
  `LHJ_ASSERT(NoWriteToPendingRow_A,
              e2_valid_q && (e2_write_q & ~e2_spill_q) != '0 |-> !pending_q[e2_row_q])
  `LHJ_ASSERT(NoSpillToPendingRow_A, e2_valid_q && e2_spill_q != '0 |-> !pending_q[e2_row_next_q])
  `LHJ_ASSERT(NoWriteToHeldRow_A, e2_valid_q && (e2_write_q & ~e2_spill_q) != '0 |-> !held_row(
                                  e2_row_q))
  `LHJ_ASSERT(NoSpillToHeldRow_A, e2_valid_q && e2_spill_q != '0 |-> !held_row(e2_row_next_q))
  `LHJ_ASSERT(HoldInFirstBuffer_A, e2_valid_q && e2_hold_q |-> (e2_row_q & ring_mask_i) == '0)
  `LHJ_ASSERT(HoldOnce_A, e2_valid_q && e2_hold_q |-> !held_q[e2_index_q])
  `LHJ_ASSERT(HeldReadOnce_A, line_read_i && line_read_head_i |-> held_q[line_read_index_i])
  `LHJ_ASSERT(HeldRowRead_A, line_read_i && line_read_head_i |-> held_row(line_read_row_i))
  `LHJ_ASSERT(SpillToOtherRow_A, e2_valid_q && e2_spill_q != '0 |-> e2_row_next_q != e2_row_q)
  `LHJ_ASSERT(OneWritePerColumn_A, go |-> (first_columns & spill_columns) == '0)
  `LHJ_ASSERT(ReadOrWrite_A, !(line_read_i && e2_valid_q))
  `LHJ_ASSERT(OneStateWriter_A, !(state_write_i && e2_valid_q))
  `LHJ_ASSERT(OneStateReader_A, !(state_read_i && window_count_q != '0))
  `LHJ_ASSERT(EventFits_A, e2_valid_q && e2_complete_q |-> event_in_ready)
  `LHJ_ASSERT(QueueReady_A, push_valid_i != '0 |-> queue_ready)
  `LHJ_ASSERT(QueuesInStep_A, words_valid == queue_valid && words_count == queue_count_o)
  `LHJ_ASSERT(WindowInRange_A, window_count_q <= (WINDOW_W + 1)'(WINDOW))
  `LHJ_ASSERT(EventHandshake_A,
              event_valid_o && !event_ready_i && !flush_i |=> event_valid_o && $stable(event_o))

endmodule
