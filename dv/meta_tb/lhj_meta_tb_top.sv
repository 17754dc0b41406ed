// Metadata unit testbench top

module lhj_meta_tb_top
  import lhj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job fields
    input logic [PART_BITS_W-1:0] part_bits_i,
    input logic [     ADDR_W-1:0] meta_addr_i,
    input logic [            2:0] page_size_i,

    // Counts and end offsets
    input  logic              offset_phase_start_i,
    input  logic [       3:0] offset_phase_i,
    input  logic              offset_abort_i,
    output logic              offset_done_o,
    output logic              offset_idle_o,
    output logic              offset_req_valid_o,
    input  logic              offset_req_ready_i,
    output logic [PART_W-1:0] offset_req_part_o,
    input  logic              offset_rsp_valid_i,
    output logic              offset_rsp_ready_o,
    input  logic [ LEN_W-1:0] offset_rsp_i,
    output logic              offset_wr_valid_o,
    input  logic              offset_wr_ready_i,
    output logic [ADDR_W-1:0] offset_wr_addr_o,
    output logic [      63:0] offset_wr_strb_o,
    output logic [LINE_W-1:0] offset_wr_data_o,
    input  logic              offset_writes_idle_i,

    // Page headers and directory
    input  logic                     page_phase_start_i,
    input  logic [              3:0] page_phase_i,
    input  logic                     page_abort_i,
    output logic                     page_done_o,
    output logic                     page_idle_o,
    output logic                     state_req_valid_o,
    input  logic                     state_req_ready_i,
    output logic [       PART_W-1:0] state_req_part_o,
    input  logic                     state_rsp_valid_i,
    output logic                     state_rsp_ready_o,
    input  logic                     state_has_page_i,
    input  logic [  PAGE_ADDR_W-1:0] state_page_i,
    input  logic [  PAGE_LINE_W-1:0] state_line_i,
    input  logic [  PAGE_ADDR_W-1:0] state_first_i,
    input  logic [      CHAIN_W-1:0] state_pages_i,
    input  logic [PAGE_TUPLES_W-1:0] state_page_tuples_i,
    input  logic [        LEN_W-1:0] state_tuples_i,
    input  logic                     close_valid_i,
    output logic                     close_ready_o,
    input  logic [  PAGE_ADDR_W-1:0] close_page_i,
    input  logic [  PAGE_ADDR_W-1:0] close_next_i,
    input  logic [PAGE_TUPLES_W-1:0] close_tuples_i,
    input  logic [       PART_W-1:0] close_part_i,
    input  logic                     line_valid_i,
    input  logic                     line_ready_i,
    output logic                     hold_lines_o,
    output logic                     page_wr_valid_o,
    input  logic                     page_wr_ready_i,
    output logic [       ADDR_W-1:0] page_wr_addr_o,
    output logic [             63:0] page_wr_strb_o,
    output logic [       LINE_W-1:0] page_wr_data_o,
    input  logic                     page_writes_idle_i,
    output logic [              4:0] close_count_o
);

  job_cfg_t     cfg;
  meta_wr_t     offset_wr;
  meta_wr_t     page_wr;
  page_report_t state_rsp;
  page_close_t  page_close;

  // Build the job fields that the units read
  always_comb begin
    cfg = '0;
    cfg.part_bits = part_bits_i;
    cfg.meta_addr = meta_addr_i;
    cfg.page_size = page_size_e'(page_size_i);
  end

  assign state_rsp.has_page = state_has_page_i;
  assign state_rsp.state.page = state_page_i;
  assign state_rsp.state.line = state_line_i;
  assign state_rsp.state.first = state_first_i;
  assign state_rsp.state.pages = state_pages_i;
  assign state_rsp.state.page_tuples = state_page_tuples_i;
  assign state_rsp.state.tuples = state_tuples_i;
  assign page_close.page = close_page_i;
  assign page_close.next = close_next_i;
  assign page_close.tuples = close_tuples_i;
  assign page_close.part = close_part_i;

  lhj_meta u_meta (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .phase_i           (phase_e'(offset_phase_i)),
      .phase_start_i     (offset_phase_start_i),
      .abort_i           (offset_abort_i),
      .done_o            (offset_done_o),
      .idle_o            (offset_idle_o),
      .offset_req_valid_o(offset_req_valid_o),
      .offset_req_ready_i(offset_req_ready_i),
      .offset_req_part_o (offset_req_part_o),
      .offset_rsp_valid_i(offset_rsp_valid_i),
      .offset_rsp_ready_o(offset_rsp_ready_o),
      .offset_rsp_i      (offset_rsp_i),
      .meta_wr_valid_o   (offset_wr_valid_o),
      .meta_wr_ready_i   (offset_wr_ready_i),
      .meta_wr_o         (offset_wr),
      .writes_idle_i     (offset_writes_idle_i)
  );

  assign offset_wr_addr_o = offset_wr.addr;
  assign offset_wr_strb_o = offset_wr.strb;
  assign offset_wr_data_o = offset_wr.data;

  lhj_meta_page u_meta_page (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .phase_i          (phase_e'(page_phase_i)),
      .phase_start_i    (page_phase_start_i),
      .abort_i          (page_abort_i),
      .done_o           (page_done_o),
      .idle_o           (page_idle_o),
      .state_req_valid_o(state_req_valid_o),
      .state_req_ready_i(state_req_ready_i),
      .state_req_part_o (state_req_part_o),
      .state_rsp_valid_i(state_rsp_valid_i),
      .state_rsp_ready_o(state_rsp_ready_o),
      .state_rsp_i      (state_rsp),
      .close_valid_i    (close_valid_i),
      .close_ready_o    (close_ready_o),
      .close_i          (page_close),
      .line_valid_i     (line_valid_i),
      .line_ready_i     (line_ready_i),
      .hold_lines_o     (hold_lines_o),
      .meta_wr_valid_o  (page_wr_valid_o),
      .meta_wr_ready_i  (page_wr_ready_i),
      .meta_wr_o        (page_wr),
      .writes_idle_i    (page_writes_idle_i)
  );

  assign page_wr_addr_o = page_wr.addr;
  assign page_wr_strb_o = page_wr.strb;
  assign page_wr_data_o = page_wr.data;

  // Show the closed-page queue's occupancy, which the bench prints and bounds
  assign close_count_o  = u_meta_page.close_count;

endmodule
