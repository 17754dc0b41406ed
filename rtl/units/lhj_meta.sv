// Metadata and completion

`include "lhj_assert.svh"

module lhj_meta
  import lhj_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,

    // Job control
    input  job_cfg_t          cfg_i,
    input  phase_e            phase_i,
    input  logic              phase_start_i,
    input  logic              abort_i,
    output logic              done_o,
    output logic              idle_o,

    // End offsets from hist
    output logic              offset_req_valid_o,
    input  logic              offset_req_ready_i,
    output logic [PART_W-1:0] offset_req_part_o,
    input  logic              offset_rsp_valid_i,
    output logic              offset_rsp_ready_o,
    input  logic [LEN_W-1:0]  offset_rsp_i,

    // Writes through flush
    output logic              meta_wr_valid_o,
    input  logic              meta_wr_ready_i,
    output meta_wr_t          meta_wr_o,
    input  logic              writes_idle_i
);

endmodule
