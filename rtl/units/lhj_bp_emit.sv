// Result and deferred streams

`include "lhj_assert.svh"

module lhj_bp_emit
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input  bp_job_t   job_i,
    input  bp_round_t round_i,
    input  logic      job_start_i,
    input  logic      round_start_i,
    input  logic      abort_i,
    output logic      idle_o,

    // Tokens from probe
    input  logic   [TOKEN_PORTS-1:0] token_valid_i,
    output logic   [TOKEN_PORTS-1:0] token_ready_o,
    input  token_t [TOKEN_PORTS-1:0] token_i,

    // Context reads and returns
    output logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_read_o,
    input  logic [TOKEN_PORTS-1:0][    ROW_W-1:0] context_tuple_i,
    output logic [TOKEN_PORTS-1:0]                context_free_valid_o,
    output logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_free_o,

    // Stream ends and counts
    input  logic                      close_i,
    input  stream_e                   close_stream_i,
    output logic                      close_done_o,
    output logic [RESULT_COUNT_W-1:0] result_count_o,
    output logic [         LEN_W-1:0] deferred_count_o,

    // Lines to the write manager
    output logic     line_valid_o,
    input  logic     line_ready_i,
    output wr_line_t line_o
);

endmodule
