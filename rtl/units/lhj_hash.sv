// Partition numbers

`include "lhj_assert.svh"

module lhj_hash
  import lhj_pkg::*;
#(
    parameter int unsigned BITS_W = PART_W,
    parameter type out_t = part_beat_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    // verilator lint_off UNUSEDSIGNAL
    // Only the key width, mode, partition bits, shift and constant are used here.
    input  job_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     abort_i,
    output logic     idle_o,

    // Tuple beats in
    input  logic  beat_valid_i,
    output logic  beat_ready_o,
    input  beat_t beat_i,

    // Beats with partitions out
    output logic part_valid_o,
    input  logic part_ready_i,
    output out_t part_o
);

  localparam int unsigned KEY_W = 64;
  localparam int unsigned HALF_W = KEY_W / 2;
  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned ROWS = 7;

  // A credit is held for four cycles from issue to pop, so five entries keep one
  // beat per cycle.
  localparam int unsigned OUT_DEPTH = 5;

  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SOURCE_W = $clog2(LANES + 1);
  localparam logic [SOURCE_W-1:0] SOURCE_CARRY = SOURCE_W'(LANES);

  // Partial products that reach the low 64 bits, named by digit pair
  typedef struct packed {
    logic [DIGIT_W-1:0]   p30;
    logic [DIGIT_W-1:0]   p21;
    logic [DIGIT_W-1:0]   p12;
    logic [DIGIT_W-1:0]   p03;
    logic [2*DIGIT_W-1:0] p20;
    logic [2*DIGIT_W-1:0] p11;
    logic [2*DIGIT_W-1:0] p02;
    logic [2*DIGIT_W-1:0] p10;
    logic [2*DIGIT_W-1:0] p01;
    logic [2*DIGIT_W-1:0] p00;
  } products_t;

  typedef struct packed {
    logic [HALF_W-1:0] sum_high;
    logic [HALF_W-1:0] carry_high;
    logic              carry_low;
    logic [HALF_W-1:0] low;
  } reduced_t;

  // Per-job settings, held in registers near their loads
  typedef struct packed {
    logic [KEY_W-1:0]   multiplier;
    logic               key_high;
    logic [SHIFT_W-1:0] shift;
    logic [BITS_W-1:0]  mask;
  } settings_t;

  typedef struct packed {
    logic [LANES-1:0][LANE_W-1:0] data;
    logic [LANES-1:0]             lane_valid;
    logic [LANES-1:0]             tuple_start;
    logic                         last;
  } pass_t;

  // Carry-save add of three rows
  function automatic logic [2*KEY_W-1:0] csa(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b,
                                             logic [KEY_W-1:0] c);
    logic [KEY_W-1:0] sum;
    logic [KEY_W-1:0] carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return {sum, carry};
  endfunction

  // Add two rows with a parallel-prefix carry network
  function automatic logic [KEY_W-1:0] add(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    logic [KEY_W-1:0] carry_generate;
    logic [KEY_W-1:0] carry_propagate;
    carry_generate  = a & b;
    carry_propagate = a ^ b;
    for (int unsigned span = 1; span < KEY_W; span = span * 2) begin
      carry_generate  = carry_generate | (carry_propagate & (carry_generate << span));
      carry_propagate = carry_propagate & (carry_propagate << span);
    end
    return a ^ b ^ (carry_generate << 1);
  endfunction

  // Multiply two digits
  // Synthesis ends a product written as an operator in a ripple-carry adder,
  // which does not fit the cycle, so the rows, the tree of 4:2 compressors and
  // a prefix adder are written out.
  function automatic logic [2*DIGIT_W-1:0] multiply(logic [DIGIT_W-1:0] a, logic [DIGIT_W-1:0] b);
    logic [DIGIT_W-1:0][KEY_W-1:0] row;
    for (int unsigned index = 0; index < DIGIT_W; index++) begin
      row[index] = b[index] ? KEY_W'(a) << index : '0;
    end
    for (int unsigned count = DIGIT_W; count > 2; count = count / 2) begin
      for (int unsigned group = 0; group < count / 4; group++) begin
        logic [KEY_W-1:0] sum;
        logic [KEY_W-1:0] carry;
        {sum, carry} = csa(row[4*group], row[4*group+1], row[4*group+2]);
        {row[2*group], row[2*group+1]} = csa(sum, carry, row[4*group+3]);
      end
    end
    return (2 * DIGIT_W)'(add(row[0], row[1]));
  endfunction

  logic accept;
  logic enter;
  logic push;
  logic out_room;
  logic pop;
  logic [OUT_COUNT_W-1:0] credit_q;
  logic [OUT_COUNT_W-1:0] out_count;
  settings_t settings_d;
  settings_t settings_q;

  // Stage registers
  logic stage1_valid_q;
  logic stage2_valid_q;
  logic stage3_valid_q;
  pass_t stage1_q;
  pass_t stage2_q;
  pass_t stage3_q;
  products_t [LANES-1:0] products_d;
  products_t [LANES-1:0] products_q;
  reduced_t [LANES-1:0] reduced_d;
  reduced_t [LANES-1:0] reduced_q;
  logic [LANES-1:0][KEY_W-1:0] hashed_d;
  logic [LANES-1:0][KEY_W-1:0] hashed_q;

  // Result
  logic [LANES-1:0][BITS_W-1:0] computed;
  logic [LANES-1:0][SOURCE_W-1:0] source;
  logic [LANES-1:0][BITS_W-1:0] inherited;
  logic [BITS_W-1:0] carry_part_q;
  out_t result;

  // Accept against output credits
  assign beat_ready_o = (credit_q != '0);
  assign accept = beat_valid_i && beat_ready_o;
  assign enter = accept && !abort_i;
  assign push = stage3_valid_q && !abort_i;
  assign pop = part_valid_o && part_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= OUT_COUNT_W'(OUT_DEPTH);
    end else if (abort_i) begin
      credit_q <= OUT_COUNT_W'(OUT_DEPTH);
    end else begin
      credit_q <= credit_q - OUT_COUNT_W'(enter) + OUT_COUNT_W'(pop);
    end
  end

  // Radix mode multiplies by one, so both modes share the pipeline and latency.
  assign settings_d.multiplier = (cfg_i.mode == MODE_HASH) ? cfg_i.hash_const : KEY_W'(1);
  assign settings_d.key_high = (cfg_i.key_width == KEY_64);
  assign settings_d.shift = cfg_i.shift;
  assign settings_d.mask = ~(BITS_W'({BITS_W{1'b1}}) << cfg_i.part_bits);

  // The settings follow the job registers one cycle late. A pass starts several
  // cycles after the job is loaded, and SettingsCurrent_A checks that no beat
  // meets a stale value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_q <= '0;
    end else begin
      settings_q <= settings_d;
    end
  end

  // Form the partial products
  // A 32-bit key clears its upper digits in stage 2, which has time to spare.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [3:0][DIGIT_W-1:0] a;
      logic [3:0][DIGIT_W-1:0] b;
      a = beat_i.data[lane];
      b = settings_q.multiplier;
      products_d[lane].p00 = multiply(a[0], b[0]);
      products_d[lane].p01 = multiply(a[0], b[1]);
      products_d[lane].p10 = multiply(a[1], b[0]);
      products_d[lane].p02 = multiply(a[0], b[2]);
      products_d[lane].p11 = multiply(a[1], b[1]);
      products_d[lane].p20 = multiply(a[2], b[0]);
      products_d[lane].p03 = DIGIT_W'(multiply(a[0], b[3]));
      products_d[lane].p12 = DIGIT_W'(multiply(a[1], b[2]));
      products_d[lane].p21 = DIGIT_W'(multiply(a[2], b[1]));
      products_d[lane].p30 = DIGIT_W'(multiply(a[3], b[0]));
    end
  end

  // Reduce seven rows to two and add the low half
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [ROWS-1:0][KEY_W-1:0] row;
      logic [2*DIGIT_W-1:0] p20;
      logic [DIGIT_W-1:0] p21;
      logic [DIGIT_W-1:0] p30;
      logic [KEY_W-1:0] sum_a;
      logic [KEY_W-1:0] carry_a;
      logic [KEY_W-1:0] sum_b;
      logic [KEY_W-1:0] carry_b;
      logic [KEY_W-1:0] sum_c;
      logic [KEY_W-1:0] carry_c;
      logic [KEY_W-1:0] sum_d;
      logic [KEY_W-1:0] carry_d;
      logic [KEY_W-1:0] sum;
      logic [KEY_W-1:0] carry;
      p20 = settings_q.key_high ? products_q[lane].p20 : '0;
      p21 = settings_q.key_high ? products_q[lane].p21 : '0;
      p30 = settings_q.key_high ? products_q[lane].p30 : '0;
      row[0] = {products_q[lane].p11, products_q[lane].p00};
      row[1] = {products_q[lane].p03, products_q[lane].p01, DIGIT_W'(0)};
      row[2] = {p30, products_q[lane].p10, DIGIT_W'(0)};
      row[3] = {products_q[lane].p02, HALF_W'(0)};
      row[4] = {p20, HALF_W'(0)};
      row[5] = {products_q[lane].p12, (KEY_W - DIGIT_W)'(0)};
      row[6] = {p21, (KEY_W - DIGIT_W)'(0)};
      {sum_a, carry_a} = csa(row[0], row[1], row[2]);
      {sum_b, carry_b} = csa(row[3], row[4], row[5]);
      {sum_c, carry_c} = csa(sum_a, carry_a, sum_b);
      {sum_d, carry_d} = csa(sum_c, carry_c, carry_b);
      {sum, carry} = csa(sum_d, carry_d, row[6]);
      {reduced_d[lane].carry_low, reduced_d[lane].low} = (HALF_W + 1)'(sum[HALF_W-1:0]) +
          (HALF_W + 1)'(carry[HALF_W-1:0]);
      reduced_d[lane].sum_high = sum[KEY_W-1:HALF_W];
      reduced_d[lane].carry_high = carry[KEY_W-1:HALF_W];
    end
  end

  // Add the high half
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      hashed_d[lane][HALF_W-1:0] = reduced_q[lane].low;
      hashed_d[lane][KEY_W-1:HALF_W] = reduced_q[lane].sum_high + reduced_q[lane].carry_high +
          HALF_W'(reduced_q[lane].carry_low);
    end
  end

  // Shift and mask
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      computed[lane] = BITS_W'(hashed_q[lane] >> settings_q.shift) & settings_q.mask;
    end
  end

  // Find the lane each partition comes from
  always_comb begin
    logic [SOURCE_W-1:0] nearest;
    nearest = SOURCE_CARRY;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (stage3_q.tuple_start[lane]) nearest = SOURCE_W'(lane);
      source[lane] = nearest;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      inherited[lane] = carry_part_q;
      for (int unsigned origin = 0; origin <= lane; origin++) begin
        if (source[lane] == SOURCE_W'(origin)) inherited[lane] = computed[origin];
      end
    end
  end

  // Advance the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
    end else if (abort_i) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= enter;
      stage2_valid_q <= stage1_valid_q;
      stage3_valid_q <= stage2_valid_q;
    end
  end

  // The abort only clears the valid bits, which keeps it off the data enables.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage1_q.data <= beat_i.data;
      stage1_q.lane_valid <= beat_i.lane_valid;
      stage1_q.tuple_start <= beat_i.tuple_start;
      stage1_q.last <= beat_i.last;
      products_q <= products_d;
    end
    if (stage1_valid_q) begin
      stage2_q  <= stage1_q;
      reduced_q <= reduced_d;
    end
    if (stage2_valid_q) begin
      stage3_q <= stage2_q;
      hashed_q <= hashed_d;
    end
  end

  // Carry the last partition into the next beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_part_q <= '0;
    end else if (abort_i) begin
      carry_part_q <= '0;
    end else if (push) begin
      carry_part_q <= inherited[LANES-1];
    end
  end

  always_comb begin
    result.data = stage3_q.data;
    result.lane_valid = stage3_q.lane_valid;
    result.tuple_start = stage3_q.tuple_start;
    result.part = inherited;
    result.last = stage3_q.last;
  end

  // Output FIFO
  lhj_fifo #(
      .data_t(out_t),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (push),
      .in_ready_o (out_room),
      .in_data_i  (result),
      .out_valid_o(part_valid_o),
      .out_ready_i(part_ready_i),
      .out_data_o (part_o),
      .count_o    (out_count)
  );

  assign idle_o = !stage1_valid_q && !stage2_valid_q && !stage3_valid_q && !part_valid_o;

  // Assertions
`ifndef SYNTHESIS
  logic [31:0] credit_sum;
  logic beat_stall;
  logic part_stall;
  logic in_flight;

  assign credit_sum = 32'(credit_q) + 32'(out_count) + 32'(stage1_valid_q) +
      32'(stage2_valid_q) + 32'(stage3_valid_q);
  assign beat_stall = beat_valid_i && !beat_ready_o && !abort_i;
  assign part_stall = part_valid_o && !part_ready_i && !abort_i;
  assign in_flight = beat_valid_i || stage1_valid_q || stage2_valid_q || stage3_valid_q;
`endif

  `LHJ_ASSERT(CreditBalance_A, credit_sum == OUT_DEPTH)
  `LHJ_ASSERT(NoPushWhenFull_A, push |-> out_room)
  `LHJ_ASSERT(BeatStable_A, beat_stall |=> beat_valid_i && $stable(beat_i))
  `LHJ_ASSERT(PartStable_A, part_stall |=> part_valid_o && $stable(part_o))
  `LHJ_ASSERT(SettingsCurrent_A, in_flight |-> settings_q == settings_d)
  `LHJ_ASSERT(BitsInRange_A, beat_valid_i |-> cfg_i.part_bits inside {[1 : BITS_W]})
  `LHJ_ASSERT_KNOWN(BeatValidKnown_A, 1'b1, beat_valid_i)
  `LHJ_ASSERT_KNOWN(BeatStartKnown_A, beat_valid_i, beat_i.tuple_start)
  `LHJ_ASSERT_KNOWN(PartKnown_A, part_valid_o, part_o.part[0])

endmodule
