// Bucket chain build

`include "lhj_assert.svh"

module lhj_bp_build
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Phase control
    input  logic                      start_i,
    input  tuple_size_e               size_i,
    input  logic [TABLE_NUMBER_W-1:0] table_number_i,
    input  logic                      abort_i,
    output logic                      done_o,
    output logic                      idle_o,

    // Build beats
    input  logic         beat_valid_i,
    output logic         beat_ready_o,
    input  bucket_beat_t beat_i,

    // Head table
    output logic        [TABLE_BANKS-1:0] head_valid_o,
    output head_req_t   [TABLE_BANKS-1:0] head_req_o,
    input  head_entry_t [TABLE_BANKS-1:0] head_rdata_i,

    // Node store and links
    output logic        [NODE_BANKS-1:0] node_write_valid_o,
    output node_write_t [NODE_BANKS-1:0] node_write_o,
    output logic        [NODE_BANKS-1:0] link_write_valid_o,
    output link_write_t [NODE_BANKS-1:0] link_write_o
);

endmodule
