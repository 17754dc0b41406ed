// Probe contexts and chain walk

`include "lhj_assert.svh"

module lhj_bp_probe
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Phase control
    input  logic                      start_i,
    input  tuple_size_e               build_size_i,
    input  tuple_size_e               probe_size_i,
    input  key_width_e                key_width_i,
    input  logic [TABLE_NUMBER_W-1:0] table_number_i,
    input  logic                      abort_i,
    output logic                      done_o,
    output logic                      idle_o,

    // Probe beats
    input  logic         beat_valid_i,
    output logic         beat_ready_o,
    input  bucket_beat_t beat_i,

    // Head table reads
    output logic        [TABLE_BANKS-1:0]                 head_read_valid_o,
    output logic        [TABLE_BANKS-1:0][HEAD_ROW_W-1:0] head_read_row_o,
    input  head_entry_t [TABLE_BANKS-1:0]                 head_rdata_i,

    // Node and link reads
    output logic [NODE_BANKS-1:0]                 node_read_valid_o,
    output logic [NODE_BANKS-1:0][NODE_ROW_W-1:0] node_read_row_o,
    input  logic [NODE_BANKS-1:0][     ROW_W-1:0] node_rdata_i,
    input  logic [NODE_BANKS-1:0][LINK_ROW_W-1:0] link_rdata_i,

    // Tokens to emit
    output logic   [TOKEN_PORTS-1:0] token_valid_o,
    input  logic   [TOKEN_PORTS-1:0] token_ready_i,
    output token_t [TOKEN_PORTS-1:0] token_o,

    // Context reads and returns from emit
    input  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_read_i,
    output logic [TOKEN_PORTS-1:0][    ROW_W-1:0] context_tuple_o,
    input  logic [TOKEN_PORTS-1:0]                context_free_valid_i,
    input  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_free_i
);

endmodule
