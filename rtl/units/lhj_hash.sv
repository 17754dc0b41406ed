// Partition numbers

`include "lhj_assert.svh"

module lhj_hash
  import lhj_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,

    // Job control
    input  job_cfg_t   cfg_i,
    input  logic       abort_i,
    output logic       idle_o,

    // Tuple beats in
    input  logic       beat_valid_i,
    output logic       beat_ready_o,
    input  beat_t      beat_i,

    // Beats with partitions out
    output logic       part_valid_o,
    input  logic       part_ready_i,
    output part_beat_t part_o
);

endmodule
