// Write-combining fill

`include "lhj_assert.svh"

module lhj_fill
  import lhj_pkg::*;
  import lhj_fill_pkg::*;
#(
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    // verilator lint_off UNUSEDSIGNAL
    // Fill needs only the partition bits of the job configuration.
    input  job_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  phase_e   phase_i,
    input  logic     phase_start_i,
    input  logic     abort_i,
    output logic     clear_done_o,
    output logic     scatter_done_o,
    output logic     drain_done_o,
    output logic     idle_o,

    // Beats with partitions, scatter pass
    input  logic       part_valid_i,
    output logic       part_ready_o,
    input  part_beat_t part_i,

    // First fill slots from the prefix
    input  logic       slot_init_valid_i,
    output logic       slot_init_ready_o,
    input  slot_init_t slot_init_i,

    // Lines to flush
    output logic  line_valid_o,
    input  logic  line_ready_i,
    output line_t line_o
);

  localparam int unsigned ROW_W = PARTITION_BITS_MAX - BANK_W;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned PARTS = 1 << PARTITION_BITS_MAX;
  localparam int unsigned RING_SHIFT_W = $clog2(ROW_W + 1);
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic flush;
  logic drop;

  // Ring geometry
  logic [PART_BITS_W-1:0] bits_above_bank;
  logic [RING_SHIFT_W-1:0] ring_shift_q;
  logic [ROW_W-1:0] ring_mask_q;
  logic [ROW_W-1:0] last_row_q;

  // State writes outside the scatter pass
  logic clear_busy_q;
  logic [ROW_W-1:0] clear_row_q;
  logic clear_done_q;
  logic init_valid_q;
  slot_init_t init_q;
  logic [BANK_W-1:0] init_bank_q;
  logic [BANKS-1:0] state_write;
  logic [ROW_W-1:0] state_write_index;
  fill_state_t state_write_data;
  logic state_write_hold;

  // Dispatch
  logic [BANKS-1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic [BANKS-1:0][LANES-1:0] push_valid;
  fill_entry_t [LANES-1:0] push_entry;
  logic last_push;
  logic dispatch_busy;
  logic last_seen_q;
  logic scatter_done_q;

  // Banks
  logic [BANKS-1:0] bank_busy;
  logic [BANKS-1:0] grant;
  logic [BANKS-1:0] line_read;
  logic [ROW_W-1:0] line_read_row;
  logic line_read_head;
  logic [ROW_W-1:0] line_read_index;
  logic [BANKS-1:0][SLOTS-1:0][LANE_W-1:0] line_rdata;
  logic [BANKS-1:0] event_valid;
  logic [BANKS-1:0] event_ready;
  line_event_t [BANKS-1:0] bank_event;
  logic [BANKS-1:0][ROWS-1:0] bank_held;
  logic [BANKS-1:0][ROWS-1:0] bank_nonempty;
  logic [ROWS-1:0][BANKS-1:0] held_by_part;
  logic [ROWS-1:0][BANKS-1:0] nonempty_by_part;
  logic [BANKS-1:0] drain_read;
  logic [ROW_W-1:0] drain_read_index;
  fill_state_t [BANKS-1:0] state_rdata;

  // Drain and read-out
  logic drain_start;
  logic drain_busy;
  logic drain_valid;
  logic drain_ready;
  line_event_t drain_event;
  logic readout_busy;
  logic drain_active_q;
  logic drain_done_q;

  // Clear on a new job or an abort
  assign flush = abort_i || (phase_start_i && (phase_i == PHASE_CLEAR));
  assign drop = abort_i || (phase_i == PHASE_ABORT);

  // Size each partition's ring from the job's bits
  assign bits_above_bank = (cfg_i.part_bits > PART_BITS_W'(BANK_W)) ?
      cfg_i.part_bits - PART_BITS_W'(BANK_W) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_shift_q <= '0;
      ring_mask_q  <= '0;
      last_row_q   <= '0;
    end else begin
      automatic
      logic [PART_BITS_W-1:0]
      above = (32'(bits_above_bank) > ROW_W) ? PART_BITS_W'(ROW_W) : bits_above_bank;
      ring_shift_q <= RING_SHIFT_W'(PART_BITS_W'(ROW_W) - above);
      ring_mask_q  <= {ROW_W{1'b1}} >> above;
      last_row_q   <= ~({ROW_W{1'b1}} << above);
    end
  end

  // Write the initial state of every row in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_busy_q <= 1'b0;
      clear_row_q  <= '0;
      clear_done_q <= 1'b0;
    end else begin
      clear_done_q <= 1'b0;
      if (abort_i) begin
        clear_busy_q <= 1'b0;
      end else if (phase_start_i && (phase_i == PHASE_CLEAR)) begin
        clear_busy_q <= 1'b1;
        clear_row_q  <= '0;
      end else if (clear_busy_q) begin
        clear_row_q <= clear_row_q + 1'b1;
        if (clear_row_q == last_row_q) begin
          clear_busy_q <= 1'b0;
          clear_done_q <= 1'b1;
        end
      end
    end
  end

  // Register each first slot before its state write
  assign slot_init_ready_o = 1'b1;

  // Reset the first slot too, because the paged build never loads it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_valid_q <= 1'b0;
      init_q <= '0;
      init_bank_q <= '0;
    end else begin
      init_valid_q <= slot_init_valid_i && !drop && (phase_i == PHASE_PREFIX);
      if (slot_init_valid_i) begin
        init_q <= slot_init_i;
        init_bank_q <= part_bank(slot_init_i.part);
      end
    end
  end

  always_comb begin
    state_write = '0;
    state_write_index = clear_row_q;
    state_write_data = '0;
    state_write_hold = 1'b0;
    if (clear_busy_q) begin
      state_write = '1;
    end else if (init_valid_q) begin
      state_write[init_bank_q] = 1'b1;
      state_write_index = init_q.part[BANK_W+:ROW_W];
      state_write_data.next_slot = init_q.slot;
      state_write_data.line_start = init_q.slot;
      state_write_hold = init_q.hold;
    end
  end

  lhj_fill_dispatch #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dispatch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .drop_i       (drop),
      .accept_all_i (phase_i == PHASE_ABORT),
      .part_valid_i (part_valid_i),
      .part_ready_o (part_ready_o),
      .part_i       (part_i),
      .queue_count_i(queue_count),
      .push_valid_o (push_valid),
      .push_entry_o (push_entry),
      .last_push_o  (last_push),
      .busy_o       (dispatch_busy)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    lhj_fill_bank #(
        .PARTITION_BITS_MAX(PARTITION_BITS_MAX),
        .QUEUE_DEPTH       (QUEUE_DEPTH)
    ) u_bank (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .flush_i            (flush),
        .ring_shift_i       (ring_shift_q),
        .ring_mask_i        (ring_mask_q),
        .push_valid_i       (push_valid[bank]),
        .push_entry_i       (push_entry),
        .queue_count_o      (queue_count[bank]),
        .state_write_i      (state_write[bank]),
        .state_write_index_i(state_write_index),
        .state_write_data_i (state_write_data),
        .state_write_hold_i (state_write_hold),
        .state_read_i       (drain_read[bank]),
        .state_read_index_i (drain_read_index),
        .state_rdata_o      (state_rdata[bank]),
        .grant_i            (grant[bank]),
        .line_read_i        (line_read[bank]),
        .line_read_row_i    (line_read_row),
        .line_read_head_i   (line_read_head),
        .line_read_index_i  (line_read_index),
        .line_rdata_o       (line_rdata[bank]),
        .event_valid_o      (event_valid[bank]),
        .event_ready_i      (event_ready[bank]),
        .event_o            (bank_event[bank]),
        .held_o             (bank_held[bank]),
        .nonempty_o         (bank_nonempty[bank]),
        .busy_o             (bank_busy[bank])
    );
  end

  // Report the scatter end once the last beat is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seen_q <= 1'b0;
      scatter_done_q <= 1'b0;
    end else begin
      scatter_done_q <= 1'b0;
      if (flush) begin
        last_seen_q <= 1'b0;
      end else if (last_push) begin
        last_seen_q <= 1'b1;
      end else if (last_seen_q && !dispatch_busy && (bank_busy == '0)) begin
        last_seen_q <= 1'b0;
        scatter_done_q <= 1'b1;
      end
    end
  end

  // Order the held and non-empty bits by partition
  // The bank of partition 8 * row + low is low XOR the fold of the row, a constant for each bit,
  // so the reordering is wiring only.
  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      for (int unsigned low = 0; low < BANKS; low++) begin
        automatic logic [BANK_W-1:0] bank = part_bank(PART_W'(row * BANKS + low));
        held_by_part[row][low] = bank_held[bank][row];
        nonempty_by_part[row][low] = bank_nonempty[bank][row];
      end
    end
  end

  assign drain_start = phase_start_i && (phase_i == PHASE_DRAIN) && !abort_i;

  lhj_fill_drain #(
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
  ) u_drain (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .start_i           (drain_start),
      .part_bits_i       (cfg_i.part_bits),
      .ring_shift_i      (ring_shift_q),
      .ring_mask_i       (ring_mask_q),
      .held_i            (PARTS'(held_by_part)),
      .nonempty_i        (PARTS'(nonempty_by_part)),
      .state_read_o      (drain_read),
      .state_read_index_o(drain_read_index),
      .state_rdata_i     (state_rdata),
      .event_valid_o     (drain_valid),
      .event_ready_i     (drain_ready),
      .event_o           (drain_event),
      .busy_o            (drain_busy)
  );

  lhj_fill_readout #(
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
  ) u_readout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .event_valid_i(event_valid),
      .event_ready_o(event_ready),
      .event_i      (bank_event),
      .drain_valid_i(drain_valid),
      .drain_ready_o(drain_ready),
      .drain_i      (drain_event),
      .grant_o      (grant),
      .read_o       (line_read),
      .read_row_o   (line_read_row),
      .read_head_o  (line_read_head),
      .read_index_o (line_read_index),
      .rdata_i      (line_rdata),
      .line_valid_o (line_valid_o),
      .line_ready_i (line_ready_i),
      .line_o       (line_o),
      .busy_o       (readout_busy)
  );

  // Report the drain end once every line has left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q <= 1'b0;
      drain_done_q   <= 1'b0;
    end else begin
      drain_done_q <= 1'b0;
      if (flush) begin
        drain_active_q <= 1'b0;
      end else if (drain_start) begin
        drain_active_q <= 1'b1;
      end else if (drain_active_q && !drain_busy && !readout_busy && (event_valid == '0)) begin
        drain_active_q <= 1'b0;
        drain_done_q   <= 1'b1;
      end
    end
  end

  assign clear_done_o = clear_done_q;
  assign scatter_done_o = scatter_done_q;
  assign drain_done_o = drain_done_q;
  assign idle_o = !clear_busy_q && !init_valid_q && !dispatch_busy && (bank_busy == '0)
      && (event_valid == '0) && !drain_busy && !readout_busy && !drain_active_q;

  `LHJ_ASSERT_HANDSHAKE(SlotInitHandshake_A, slot_init_valid_i, slot_init_ready_o, slot_init_i)
  `LHJ_ASSERT(SlotInitInPrefix_A, slot_init_valid_i && !drop |-> phase_i == PHASE_PREFIX)
  `LHJ_ASSERT(OneStateWriteSource_A, !(clear_busy_q && init_valid_q))
  `LHJ_ASSERT(HeadsDrained_A, drain_done_q |-> held_by_part == '0)
  `LHJ_ASSERT(DrainAfterScatter_A, drain_read != '0 |-> !dispatch_busy && bank_busy == '0)
  `LHJ_ASSERT(
      BitsInRange_A,
      phase_i inside {PHASE_CLEAR, PHASE_PREFIX, PHASE_SCATTER, PHASE_DRAIN} |-> cfg_i.part_bits <= PART_BITS_W'(PARTITION_BITS_MAX))

endmodule
