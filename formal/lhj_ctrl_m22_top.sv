// Sequencer pair for the M22 equivalence

module lhj_ctrl_m22_top
  import lhj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                   enable_i,
    input logic                                   abort_request_i,
    input logic                                   ring_empty_i,
    input logic                                   ring_grant_i,
    input logic [DESC_WORDS-1:0][AXIL_DATA_W-1:0] ring_desc_i,
    input logic                                   cpl_room_i,
    input logic                                   hist_clear_done_i,
    input logic                                   fill_clear_done_i,
    input logic                                   hist_count_done_i,
    input logic                                   hist_prefix_done_i,
    input logic                                   fill_scatter_done_i,
    input logic                                   fill_drain_done_i,
    input logic                                   flush_lines_empty_i,
    input logic                                   meta_done_i,
    input logic                                   units_idle_i,
    input logic                                   rd_error_i,
    input logic                                   wr_error_i,

    output logic     contiguous_ring_read_o,
    output logic     contiguous_cpl_push_o,
    output cpl_t     contiguous_cpl_o,
    output job_cfg_t contiguous_cfg_o,
    output phase_e   contiguous_phase_o,
    output logic     contiguous_phase_start_o,
    output logic     contiguous_abort_o,
    output logic     contiguous_busy_o,

    output logic     paged_ring_read_o,
    output logic     paged_cpl_push_o,
    output cpl_t     paged_cpl_o,
    output job_cfg_t paged_cfg_o,
    output phase_e   paged_phase_o,
    output logic     paged_phase_start_o,
    output logic     paged_abort_o,
    output logic     paged_busy_o
);

  lhj_ctrl_seq #(
      .BUILD(BUILD_CONTIGUOUS)
  ) u_contiguous (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .abort_request_i    (abort_request_i),
      .ring_empty_i       (ring_empty_i),
      .ring_read_o        (contiguous_ring_read_o),
      .ring_grant_i       (ring_grant_i),
      .ring_desc_i        (ring_desc_i),
      .cpl_room_i         (cpl_room_i),
      .cpl_push_o         (contiguous_cpl_push_o),
      .cpl_o              (contiguous_cpl_o),
      .cfg_o              (contiguous_cfg_o),
      .phase_o            (contiguous_phase_o),
      .phase_start_o      (contiguous_phase_start_o),
      .abort_o            (contiguous_abort_o),
      .busy_o             (contiguous_busy_o),
      .hist_clear_done_i  (hist_clear_done_i),
      .fill_clear_done_i  (fill_clear_done_i),
      .hist_count_done_i  (hist_count_done_i),
      .hist_prefix_done_i (hist_prefix_done_i),
      .fill_scatter_done_i(fill_scatter_done_i),
      .fill_drain_done_i  (fill_drain_done_i),
      .flush_lines_empty_i(flush_lines_empty_i),
      .meta_done_i        (meta_done_i),
      .units_idle_i       (units_idle_i),
      .rd_error_i         (rd_error_i),
      .wr_error_i         (wr_error_i)
  );

  lhj_ctrl_seq #(
      .BUILD(BUILD_PAGED)
  ) u_paged (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .abort_request_i    (abort_request_i),
      .ring_empty_i       (ring_empty_i),
      .ring_read_o        (paged_ring_read_o),
      .ring_grant_i       (ring_grant_i),
      .ring_desc_i        (ring_desc_i),
      .cpl_room_i         (cpl_room_i),
      .cpl_push_o         (paged_cpl_push_o),
      .cpl_o              (paged_cpl_o),
      .cfg_o              (paged_cfg_o),
      .phase_o            (paged_phase_o),
      .phase_start_o      (paged_phase_start_o),
      .abort_o            (paged_abort_o),
      .busy_o             (paged_busy_o),
      .hist_clear_done_i  (hist_clear_done_i),
      .fill_clear_done_i  (fill_clear_done_i),
      .hist_count_done_i  (hist_count_done_i),
      .hist_prefix_done_i (hist_prefix_done_i),
      .fill_scatter_done_i(fill_scatter_done_i),
      .fill_drain_done_i  (fill_drain_done_i),
      .flush_lines_empty_i(flush_lines_empty_i),
      .meta_done_i        (meta_done_i),
      .units_idle_i       (units_idle_i),
      .rd_error_i         (rd_error_i),
      .wr_error_i         (wr_error_i)
  );

endmodule
