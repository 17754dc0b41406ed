// Counters, offsets and cursors

`include "lhj_assert.svh"

module lhj_hist
  import lhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONTIGUOUS,
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT
) (
    input  logic              clk_i,
    input  logic              rst_ni,

    // Job control
    input  job_cfg_t          cfg_i,
    input  phase_e            phase_i,
    input  logic              phase_start_i,
    input  logic              abort_i,
    output logic              clear_done_o,
    output logic              count_done_o,
    output logic              prefix_done_o,
    output logic              idle_o,

    // Beats with partitions, histogram pass
    input  logic              part_valid_i,
    output logic              part_ready_o,
    input  part_beat_t        part_i,

    // First fill slots to fill
    output logic              slot_init_valid_o,
    input  logic              slot_init_ready_i,
    output slot_init_t        slot_init_o,

    // Line addresses for flush
    input  logic              addr_req_valid_i,
    output logic              addr_req_ready_o,
    input  addr_req_t         addr_req_i,
    output logic              addr_rsp_valid_o,
    input  logic              addr_rsp_ready_i,
    output logic [ADDR_W-1:0] addr_rsp_o,

    // End offsets for meta
    input  logic              meta_req_valid_i,
    output logic              meta_req_ready_o,
    input  logic [PART_W-1:0] meta_req_part_i,
    output logic              meta_rsp_valid_o,
    input  logic              meta_rsp_ready_i,
    output logic [LEN_W-1:0]  meta_rsp_offset_o
);

endmodule
