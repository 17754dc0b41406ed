// Probe context store

`include "lhj_assert.svh"

module lhj_bp_probe_store
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter  int unsigned KEY_READS = 4,
    localparam int unsigned COLUMNS   = ROW_W / LANE_W,
    localparam int unsigned START_W   = $clog2(LANES)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input tuple_size_e probe_size_i,

    // Lane writes, column c from beat lane c mod 4
    input logic [COLUMNS-1:0]                write_valid_i,
    input logic [COLUMNS-1:0][CONTEXT_W-1:0] write_context_i,
    input logic [COLUMNS-1:0][   LANE_W-1:0] write_data_i,

    // Tuple starts and keys
    input logic [LANES-1:0]                start_valid_i,
    input logic [LANES-1:0][CONTEXT_W-1:0] start_context_i,
    input logic [LANES-1:0][  START_W-1:0] start_lane_i,
    input logic [LANES-1:0][   LANE_W-1:0] start_key_i,

    // Key reads for the hop slots, data in the next cycle
    input  logic [KEY_READS-1:0][CONTEXT_W-1:0] key_read_i,
    output logic [KEY_READS-1:0][   LANE_W-1:0] key_o,

    // Tuple reads for emit, data in the next cycle
    input  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] tuple_read_i,
    output logic [TOKEN_PORTS-1:0][    ROW_W-1:0] tuple_o
);

  // The store is kept in flops, one array of 64 x 64 bits per beat lane, rather
  // than in the RAM wrappers. A beat writes up to four tuples into four
  // contexts in one cycle, and neither the one-port nor the 1R1W wrapper takes
  // more than one write a cycle. Each array is 4,096 bits, within the flop limit.
  logic [COLUMNS-1:0][TOKEN_PORTS-1:0][LANE_W-1:0] column_data;
  logic [START_W-1:0] start_q[CONTEXTS];
  logic [LANE_W-1:0] key_q[CONTEXTS];
  int unsigned tuple_lanes;

  // Write and read each beat lane column
  for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
    logic [LANE_W-1:0] column_q[CONTEXTS];

    always_ff @(posedge clk_i) begin
      if (write_valid_i[column]) begin
        column_q[write_context_i[column]] <= write_data_i[column];
      end
    end

    for (genvar port = 0; port < TOKEN_PORTS; port++) begin : gen_read
      assign column_data[column][port] = column_q[tuple_read_i[port]];
    end
  end

  // Write starts and keys
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (start_valid_i[lane]) begin
        start_q[start_context_i[lane]] <= start_lane_i[lane];
        key_q[start_context_i[lane]]   <= start_key_i[lane];
      end
    end
  end

  // Read keys
  always_ff @(posedge clk_i) begin
    for (int unsigned read = 0; read < KEY_READS; read++) begin
      key_o[read] <= key_q[key_read_i[read]];
    end
  end

  // Read tuples, rotated to lane 0 and cut to the probe tuple size
  assign tuple_lanes = (probe_size_i == TUPLE_64) ? COLUMNS : 1 << probe_size_i[1:0];

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      automatic logic [START_W-1:0] start = start_q[tuple_read_i[port]];
      for (int unsigned lane = 0; lane < COLUMNS; lane++) begin
        if (lane >= tuple_lanes) begin
          tuple_o[port][lane*LANE_W+:LANE_W] <= '0;
        end else if (lane >= LANES) begin
          tuple_o[port][lane*LANE_W+:LANE_W] <= column_data[lane][port];
        end else begin
          tuple_o[port][lane*LANE_W+:LANE_W] <= column_data[{1'b0, START_W'(lane)+start}][port];
        end
      end
    end
  end

  // Check that no two lanes start the same context
  for (genvar first = 0; first < LANES; first++) begin : gen_start_check
    for (genvar second = first + 1; second < LANES; second++) begin : gen_pair
      `LHJ_ASSERT(DistinctStarts_A,
                  start_valid_i[first] && start_valid_i[second]
                  |-> start_context_i[first] != start_context_i[second])
    end
  end

endmodule
