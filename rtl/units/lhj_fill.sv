// Write-combining fill

`include "lhj_assert.svh"

module lhj_fill
  import lhj_pkg::*;
#(
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT
) (
    input  logic       clk_i,
    input  logic       rst_ni,

    // Job control
    input  job_cfg_t   cfg_i,
    input  phase_e     phase_i,
    input  logic       phase_start_i,
    input  logic       abort_i,
    output logic       clear_done_o,
    output logic       scatter_done_o,
    output logic       drain_done_o,
    output logic       idle_o,

    // Beats with partitions, scatter pass
    input  logic       part_valid_i,
    output logic       part_ready_o,
    input  part_beat_t part_i,

    // First fill slots from the prefix
    input  logic       slot_init_valid_i,
    output logic       slot_init_ready_o,
    input  slot_init_t slot_init_i,

    // Lines to flush
    output logic       line_valid_o,
    input  logic       line_ready_i,
    output line_t      line_o
);

endmodule
