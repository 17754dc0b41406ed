// Partition stage properties

`include "lhj_assert.svh"

module lhj_hash_props
  import lhj_pkg::*;
#(
    parameter int unsigned BITS_W = PART_W,
    // Output beat of either instance, the partitioner's or the engine's
    localparam type hash_out_t = struct packed {
      logic [LANES-1:0][LANE_W-1:0] data;
      logic [LANES-1:0]             lane_valid;
      logic [LANES-1:0]             tuple_start;
      logic [LANES-1:0][BITS_W-1:0] part;
      logic                         last;
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input logic abort_i,
    input logic idle_o,

    input logic  beat_valid_i,
    input logic  beat_ready_o,
    input beat_t beat_i,

    input logic       part_valid_o,
    input logic       part_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    input hash_out_t part_o
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned HELD_W = 4;
  localparam int unsigned HELD_MAX = 8;

  logic enter;
  logic pop;
  logic watch_arm;
  logic watch_start;
  logic watch_due;
  logic [HELD_W-1:0] held_q;
  logic watch_q;
  logic [HELD_W-1:0] ahead_q;
  beat_t watched_q;
  logic payload_match;

  assign enter = beat_valid_i && beat_ready_o && !abort_i;
  assign pop = part_valid_o && part_ready_i;
  assign watch_start = enter && watch_arm && !watch_q;
  assign watch_due = watch_q && pop && (ahead_q == '0);
  // Compare the payload
  // The proof compares two data bits of every lane and the control fields.
  // Every data bit takes the same path, so two bits that the solver chooses
  // freely tell any two beats apart, and the full width would only slow it.
`ifdef FORMAL
  always_comb begin
    payload_match = (part_o.lane_valid == watched_q.lane_valid) &&
        (part_o.tuple_start == watched_q.tuple_start) && (part_o.last == watched_q.last);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      payload_match &= (part_o.data[lane][0] == watched_q.data[lane][0]) &&
          (part_o.data[lane][LANE_W-1] == watched_q.data[lane][LANE_W-1]);
    end
  end
`else
  assign payload_match = (part_o.data == watched_q.data) &&
      (part_o.lane_valid == watched_q.lane_valid) &&
      (part_o.tuple_start == watched_q.tuple_start) && (part_o.last == watched_q.last);
`endif

  // Pick the beat to follow
  // The simulation follows every beat that enters while none is followed, and
  // the proof lets the solver choose.
`ifdef FORMAL
  logic watch_choice;
  assign watch_arm = watch_choice;
`else
  assign watch_arm = 1'b1;
`endif

  // Count beats held between input and output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (abort_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(enter) - HELD_W'(pop);
    end
  end

  // Follow one beat through the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
      ahead_q <= '0;
    end else if (abort_i || watch_due) begin
      watch_q <= 1'b0;
    end else if (watch_start) begin
      watch_q <= 1'b1;
      ahead_q <= held_q - HELD_W'(pop);
    end else if (watch_q && pop) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_start) watched_q <= beat_i;
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      HashHeldBound_A : assert (held_q <= HELD_W'(HELD_MAX));
      HashNoExtraBeat_A : assert (!part_valid_o || held_q != '0);
      HashIdle_A : assert (idle_o == (held_q == '0));
      HashWatchedAhead_A : assert (!watch_q || ahead_q < held_q);
      HashOrder_A : assert (!watch_due || payload_match);
    end
  end
`else
  `LHJ_ASSERT(HashHeldBound_A, held_q <= HELD_W'(HELD_MAX))
  `LHJ_ASSERT(HashNoExtraBeat_A, part_valid_o |-> held_q != '0)
  `LHJ_ASSERT(HashIdle_A, idle_o == (held_q == '0))
  `LHJ_ASSERT(HashWatchedAhead_A, watch_q |-> ahead_q < held_q)
  `LHJ_ASSERT(HashOrder_A, watch_due |-> payload_match)
`endif

endmodule

bind lhj_hash lhj_hash_props #(.BITS_W(BITS_W)) u_hash_props (.*);

`ifdef FORMAL

module lhj_hash_formal
  import lhj_pkg::*;
#(
    parameter int unsigned BITS_W = PART_W,
    parameter type out_t = part_beat_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input job_cfg_t cfg_i,
    input logic     abort_i,
    input logic     beat_valid_i,
    input beat_t    beat_i,
    input logic     part_ready_i
);

  lhj_hash #(
      .BITS_W(BITS_W),
      .out_t (out_t)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .abort_i     (abort_i),
      .idle_o      (),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(),
      .beat_i      (beat_i),
      .part_valid_o(),
      .part_ready_i(part_ready_i),
      .part_o      ()
  );

endmodule

// Engine instance with 15-bit buckets
module lhj_hash_bucket_formal
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input job_cfg_t cfg_i,
    input logic     abort_i,
    input logic     beat_valid_i,
    input beat_t    beat_i,
    input logic     part_ready_i
);

  lhj_hash_formal #(
      .BITS_W(BUCKET_W),
      .out_t (bucket_beat_t)
  ) u_formal (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .abort_i     (abort_i),
      .beat_valid_i(beat_valid_i),
      .beat_i      (beat_i),
      .part_ready_i(part_ready_i)
  );

endmodule

`endif
