// Drain order properties

`include "lhj_assert.svh"

module lhj_fill_drain_props
  import lhj_pkg::*;
  import lhj_fill_pkg::*;
#(
    parameter  int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT,
    localparam int unsigned PARTS              = 1 << PARTITION_BITS_MAX,
    localparam int unsigned CHUNK              = (PARTS < 32) ? PARTS : 32,
    localparam int unsigned CHUNK_W            = $clog2(CHUNK),
    localparam int unsigned CHUNKS             = PARTS / CHUNK,
    localparam int unsigned CHUNK_INDEX_W      = (CHUNKS > 1) ? $clog2(CHUNKS) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic start_i,

    input logic [PART_BITS_W-1:0] part_bits_i,
    input logic [      PARTS-1:0] held_i,
    input logic [      PARTS-1:0] nonempty_i,

    input logic event_valid_o,
    input logic busy_o,

    input logic                     walking_q,
    input logic                     issue,
    input logic [CHUNK_INDEX_W-1:0] word_chunk_q,
    input logic [      CHUNK_W-1:0] found_index,
    input logic                     found_head
);

  localparam int unsigned KEY_W = PARTITION_BITS_MAX + 1;
  localparam int unsigned PART_INDEX_W = PARTITION_BITS_MAX;

  // Watch one partition in the proof and every partition in simulation
`ifdef FORMAL
  localparam int unsigned WATCHERS = 1;
`else
  localparam int unsigned WATCHERS = PARTS;
`endif

  logic fire;
  logic [PART_INDEX_W-1:0] part;
  logic [KEY_W-1:0] key;
  logic [PARTS-1:0] bits_mask;
  logic active_q;
  logic [PART_BITS_W-1:0] bits_q;
  logic any_issued_q;
  logic [KEY_W-1:0] last_key_q;

  logic [WATCHERS-1:0][PART_INDEX_W-1:0] watch_part;
  logic [WATCHERS-1:0] expected_held_q;
  logic [WATCHERS-1:0] expected_partial_q;
  logic [WATCHERS-1:0] issued_held_q;
  logic [WATCHERS-1:0] issued_partial_q;

  // Summaries over the watched partitions
  logic env_stable;
  logic fire_expected;
  logic fire_once;
  logic complete;

  // Order the lines that the walk issues by partition, the head first
  assign fire = issue;
  assign part = PART_INDEX_W'({word_chunk_q, found_index});
  assign key  = {part, !found_head};

  // Mark the partitions that the job's bits reach
`ifdef FORMAL
  always_comb begin
    bits_mask = '0;
    for (int unsigned index = 0; index < PARTS; index++) begin
      bits_mask[index] = (index >> part_bits_i) == 0;
    end
  end
`else
  assign bits_mask = ~({PARTS{1'b1}} << (32'd1 << part_bits_i));
`endif

`ifdef FORMAL
  logic [PART_INDEX_W-1:0] watch_choice_q;

  // Keep the solver's partition, its initial value, for the whole run
  always_ff @(posedge clk_i) watch_choice_q <= watch_choice_q;

  assign watch_part[0] = watch_choice_q;
`endif

  // Follow each drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      bits_q <= '0;
      any_issued_q <= 1'b0;
      last_key_q <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      any_issued_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      bits_q <= part_bits_i;
      any_issued_q <= 1'b0;
    end else begin
      if (active_q && !busy_o) active_q <= 1'b0;
      if (fire) begin
        any_issued_q <= 1'b1;
        last_key_q   <= key;
      end
    end
  end

`ifdef FORMAL
  // Record what each drain owes the watched partitions and what it has issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_held_q <= '0;
      expected_partial_q <= '0;
      issued_held_q <= '0;
      issued_partial_q <= '0;
    end else if (flush_i) begin
      issued_held_q <= '0;
      issued_partial_q <= '0;
    end else begin
      for (int unsigned watcher = 0; watcher < WATCHERS; watcher++) begin
        if (start_i) begin
          expected_held_q[watcher] <= held_i[watch_part[watcher]];
          expected_partial_q[watcher] <= nonempty_i[watch_part[watcher]];
          issued_held_q[watcher] <= 1'b0;
          issued_partial_q[watcher] <= 1'b0;
        end else if (fire && (part == watch_part[watcher])) begin
          if (found_head) issued_held_q[watcher] <= 1'b1;
          else issued_partial_q[watcher] <= 1'b1;
        end
      end
    end
  end

  // Compare each watched partition with the lines issued
  // A held bit may fall once its head has left the drain.
  always_comb begin
    env_stable = 1'b1;
    fire_expected = 1'b1;
    fire_once = 1'b1;
    complete = 1'b1;
    for (int unsigned watcher = 0; watcher < WATCHERS; watcher++) begin
      automatic logic [PART_INDEX_W-1:0] index = watch_part[watcher];
      if (nonempty_i[index] != expected_partial_q[watcher]) env_stable = 1'b0;
      if (held_i[index] && !expected_held_q[watcher]) env_stable = 1'b0;
      if (!held_i[index] && expected_held_q[watcher] && !issued_held_q[watcher]) env_stable = 1'b0;
      if (fire && (part == index)) begin
        if (found_head ? !expected_held_q[watcher] : !expected_partial_q[watcher]) begin
          fire_expected = 1'b0;
        end
        if (found_head ? issued_held_q[watcher] : issued_partial_q[watcher]) fire_once = 1'b0;
      end
      if ((issued_held_q[watcher] != expected_held_q[watcher])
          || (issued_partial_q[watcher] != expected_partial_q[watcher])) begin
        complete = 1'b0;
      end
    end
  end

`else
  // Follow every partition with vector operations, so the check costs the
  // simulation a few words per cycle rather than a loop over the partitions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_held_q <= '0;
      expected_partial_q <= '0;
      issued_held_q <= '0;
      issued_partial_q <= '0;
    end else if (flush_i) begin
      issued_held_q <= '0;
      issued_partial_q <= '0;
    end else if (start_i) begin
      expected_held_q <= held_i;
      expected_partial_q <= nonempty_i;
      issued_held_q <= '0;
      issued_partial_q <= '0;
    end else if (fire) begin
      if (found_head) issued_held_q[part] <= 1'b1;
      else issued_partial_q[part] <= 1'b1;
    end
  end

  // Compare the partitions with the lines issued
  // A held bit may fall once its head has left the drain.
  assign env_stable = (nonempty_i == expected_partial_q) && ((held_i & ~expected_held_q) == '0)
      && ((~held_i & expected_held_q & ~issued_held_q) == '0);
  assign fire_expected = !fire || (found_head ? expected_held_q[part] : expected_partial_q[part]);
  assign fire_once = !fire || !(found_head ? issued_held_q[part] : issued_partial_q[part]);
  assign complete = (issued_held_q == expected_held_q) && (issued_partial_q == expected_partial_q);
`endif

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model the banks and the sequencer
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FillDrainEnvStartIdle_M : assume (!start_i || !busy_o);
      FillDrainEnvBits_M :
      assume (!start_i || ((part_bits_i <= PART_BITS_W'(PARTITION_BITS_MAX))
          && ((held_i | nonempty_i) & ~bits_mask) == '0));
      FillDrainEnvStable_M :
      assume (!active_q || flush_i || ((part_bits_i == bits_q) && env_stable));
    end
  end

  // Check the lines issued in one proof and the end of the drain in another
`ifdef LHJ_FILL_DRAIN_ORDER
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FillDrainInDrain_A : assert (!event_valid_o || active_q);
      FillDrainExpected_A : assert (!fire || fire_expected);
      FillDrainOnce_A : assert (!fire || fire_once);
      FillDrainOrder_A : assert (!fire || !any_issued_q || key > last_key_q);
    end
  end
`endif

`ifdef LHJ_FILL_DRAIN_COMPLETE
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FillDrainComplete_A : assert (!active_q || walking_q || complete);
    end
  end
`endif
`else
  `LHJ_ASSERT(FillDrainEnvStartIdle_M, start_i |-> !busy_o)
  `LHJ_ASSERT(
      FillDrainEnvBits_M,
      start_i |-> (part_bits_i <= PART_BITS_W'(PARTITION_BITS_MAX)) && ((held_i | nonempty_i) & ~bits_mask) == '0)
  `LHJ_ASSERT(FillDrainEnvStable_M, active_q && !flush_i |-> (part_bits_i == bits_q) && env_stable)
  `LHJ_ASSERT(FillDrainInDrain_A, event_valid_o |-> active_q)
  `LHJ_ASSERT(FillDrainExpected_A, fire |-> fire_expected)
  `LHJ_ASSERT(FillDrainOnce_A, fire |-> fire_once)
  `LHJ_ASSERT(FillDrainOrder_A, fire && any_issued_q |-> key > last_key_q)
  `LHJ_ASSERT(FillDrainComplete_A, active_q && !walking_q |-> complete)
`endif

endmodule

bind lhj_fill_drain lhj_fill_drain_props #(
    .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
) u_drain_props (.*);

`ifdef FORMAL

module lhj_fill_drain_formal
  import lhj_pkg::*;
  import lhj_fill_pkg::*;
#(
    parameter  int unsigned PARTITION_BITS_MAX = 4,
    parameter  int unsigned DRAIN_DEPTH        = 2,
    parameter  int unsigned OUT_DEPTH          = 2,
    localparam int unsigned ROW_W              = PARTITION_BITS_MAX - BANK_W,
    localparam int unsigned PARTS              = 1 << PARTITION_BITS_MAX,
    localparam int unsigned RING_SHIFT_W       = $clog2(ROW_W + 1)
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  flush_i,
    input logic                                                  start_i,
    input logic        [ PART_BITS_W-1:0]                        part_bits_i,
    input logic        [RING_SHIFT_W-1:0]                        ring_shift_i,
    input logic        [       ROW_W-1:0]                        ring_mask_i,
    input logic        [       PARTS-1:0]                        held_i,
    input logic        [       PARTS-1:0]                        nonempty_i,
    input fill_state_t [       BANKS-1:0]                        state_rdata_i,
    input logic        [       BANKS-1:0]                        event_valid_i,
    input line_event_t [       BANKS-1:0]                        event_i,
    input logic        [       BANKS-1:0][SLOTS-1:0][LANE_W-1:0] rdata_i,
    input logic                                                  line_ready_i
);

  logic drain_valid;
  logic drain_ready;
  line_event_t drain_event;

  lhj_fill_drain #(
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX),
      .DRAIN_DEPTH       (DRAIN_DEPTH)
  ) u_drain (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .start_i           (start_i),
      .part_bits_i       (part_bits_i),
      .ring_shift_i      (ring_shift_i),
      .ring_mask_i       (ring_mask_i),
      .held_i            (held_i),
      .nonempty_i        (nonempty_i),
      .state_read_o      (),
      .state_read_index_o(),
      .state_rdata_i     (state_rdata_i),
      .event_valid_o     (drain_valid),
      .event_ready_i     (drain_ready),
      .event_o           (drain_event),
      .busy_o            ()
  );

  lhj_fill_readout #(
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX),
      .OUT_DEPTH         (OUT_DEPTH)
  ) u_readout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .event_valid_i(event_valid_i),
      .event_ready_o(),
      .event_i      (event_i),
      .drain_valid_i(drain_valid),
      .drain_ready_o(drain_ready),
      .drain_i      (drain_event),
      .grant_o      (),
      .read_o       (),
      .read_row_o   (),
      .read_head_o  (),
      .read_index_o (),
      .rdata_i      (rdata_i),
      .line_valid_o (),
      .line_ready_i (line_ready_i),
      .line_o       (),
      .busy_o       ()
  );

endmodule

`endif
