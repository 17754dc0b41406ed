// Head table, node store and links

`include "lhj_assert.svh"

module lhj_bp_table
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sweep
    input  logic sweep_start_i,
    output logic sweep_done_o,

    // Build side
    input logic        [TABLE_BANKS-1:0] build_head_valid_i,
    input head_req_t   [TABLE_BANKS-1:0] build_head_req_i,
    input logic        [ NODE_BANKS-1:0] node_write_valid_i,
    input node_write_t [ NODE_BANKS-1:0] node_write_i,
    input logic        [ NODE_BANKS-1:0] link_write_valid_i,
    input link_write_t [ NODE_BANKS-1:0] link_write_i,

    // Probe side
    input logic [TABLE_BANKS-1:0]                 probe_head_valid_i,
    input logic [TABLE_BANKS-1:0][HEAD_ROW_W-1:0] probe_head_row_i,
    input logic [ NODE_BANKS-1:0]                 node_read_valid_i,
    input logic [ NODE_BANKS-1:0][NODE_ROW_W-1:0] node_read_row_i,

    // Read data
    output head_entry_t [TABLE_BANKS-1:0]                 head_rdata_o,
    output logic        [ NODE_BANKS-1:0][     ROW_W-1:0] node_rdata_o,
    output logic        [ NODE_BANKS-1:0][LINK_ROW_W-1:0] link_rdata_o
);

endmodule
