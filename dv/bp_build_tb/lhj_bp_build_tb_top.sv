// Build and table testbench top

module lhj_bp_build_tb_top
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Build phase
    input  logic                      start_i,
    input  logic [               2:0] size_i,
    input  logic [TABLE_NUMBER_W-1:0] table_number_i,
    input  logic                      abort_i,
    output logic                      done_o,
    output logic                      idle_o,

    // Bucket beats
    input  logic                           beat_valid_i,
    output logic                           beat_ready_o,
    input  logic [LANES-1:0][  LANE_W-1:0] beat_data_i,
    input  logic [LANES-1:0]               beat_lane_valid_i,
    input  logic [LANES-1:0]               beat_tuple_start_i,
    input  logic [LANES-1:0][BUCKET_W-1:0] beat_bucket_i,
    input  logic                           beat_last_i,

    // Sweep
    input  logic sweep_start_i,
    output logic sweep_done_o,

    // Probe side reads
    input  logic [TABLE_BANKS-1:0]                   probe_head_valid_i,
    input  logic [TABLE_BANKS-1:0][  HEAD_ROW_W-1:0] probe_head_row_i,
    input  logic [ NODE_BANKS-1:0]                   node_read_valid_i,
    input  logic [ NODE_BANKS-1:0][  NODE_ROW_W-1:0] node_read_row_i,
    output logic [TABLE_BANKS-1:0][HEAD_ENTRY_W-1:0] head_rdata_o,
    output logic [ NODE_BANKS-1:0][       ROW_W-1:0] node_rdata_o,
    output logic [ NODE_BANKS-1:0][  LINK_ROW_W-1:0] link_rdata_o,

    // Head port activity, for the bank checks of the bench
    output logic [TABLE_BANKS-1:0] head_valid_o,
    output logic [TABLE_BANKS-1:0] head_write_o
);

  bucket_beat_t beat;
  head_req_t [TABLE_BANKS-1:0] head_req;
  head_entry_t [TABLE_BANKS-1:0] head_rdata;
  logic [NODE_BANKS-1:0] node_write_valid;
  node_write_t [NODE_BANKS-1:0] node_write;
  logic [NODE_BANKS-1:0] link_write_valid;
  link_write_t [NODE_BANKS-1:0] link_write;

  assign beat.data = beat_data_i;
  assign beat.lane_valid = beat_lane_valid_i;
  assign beat.tuple_start = beat_tuple_start_i;
  assign beat.part = beat_bucket_i;
  assign beat.last = beat_last_i;

  lhj_bp_build u_build (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .size_i            (tuple_size_e'(size_i)),
      .table_number_i    (table_number_i),
      .abort_i           (abort_i),
      .done_o            (done_o),
      .idle_o            (idle_o),
      .beat_valid_i      (beat_valid_i),
      .beat_ready_o      (beat_ready_o),
      .beat_i            (beat),
      .head_valid_o      (head_valid_o),
      .head_req_o        (head_req),
      .head_rdata_i      (head_rdata),
      .node_write_valid_o(node_write_valid),
      .node_write_o      (node_write),
      .link_write_valid_o(link_write_valid),
      .link_write_o      (link_write)
  );

  lhj_bp_table u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sweep_start_i     (sweep_start_i),
      .sweep_done_o      (sweep_done_o),
      .build_head_valid_i(head_valid_o),
      .build_head_req_i  (head_req),
      .node_write_valid_i(node_write_valid),
      .node_write_i      (node_write),
      .link_write_valid_i(link_write_valid),
      .link_write_i      (link_write),
      .probe_head_valid_i(probe_head_valid_i),
      .probe_head_row_i  (probe_head_row_i),
      .node_read_valid_i (node_read_valid_i),
      .node_read_row_i   (node_read_row_i),
      .head_rdata_o      (head_rdata),
      .node_rdata_o      (node_rdata_o),
      .link_rdata_o      (link_rdata_o)
  );

  assign head_rdata_o = head_rdata;

  always_comb begin
    for (int unsigned bank = 0; bank < TABLE_BANKS; bank++) begin
      head_write_o[bank] = head_valid_o[bank] && head_req[bank].write;
    end
  end

endmodule
