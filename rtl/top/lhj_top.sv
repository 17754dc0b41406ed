// Lomma-HJP top level

`include "lhj_assert.svh"

module lhj_top
  import lhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONTIGUOUS,
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite write address
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,

    // AXI4-Lite write data
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [            3:0] s_axil_wstrb_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,

    // AXI4-Lite write response
    output logic [1:0] s_axil_bresp_o,
    output logic       s_axil_bvalid_o,
    input  logic       s_axil_bready_i,

    // AXI4-Lite read address
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,

    // AXI4-Lite read data
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,

    // AXI4 read address
    output logic [  RD_ID_W-1:0] m_axi_arid_o,
    output logic [   ADDR_W-1:0] m_axi_araddr_o,
    output logic [AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,

    // AXI4 read data
    input  logic [RD_ID_W-1:0] m_axi_rid_i,
    input  logic [ DATA_W-1:0] m_axi_rdata_i,
    input  logic [        1:0] m_axi_rresp_i,
    input  logic               m_axi_rlast_i,
    input  logic               m_axi_rvalid_i,
    output logic               m_axi_rready_o,

    // AXI4 write address
    output logic [  WR_ID_W-1:0] m_axi_awid_o,
    output logic [   ADDR_W-1:0] m_axi_awaddr_o,
    output logic [AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [          2:0] m_axi_awsize_o,
    output logic [          1:0] m_axi_awburst_o,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,

    // AXI4 write data
    output logic [DATA_W-1:0] m_axi_wdata_o,
    output logic [STRB_W-1:0] m_axi_wstrb_o,
    output logic              m_axi_wlast_o,
    output logic              m_axi_wvalid_o,
    input  logic              m_axi_wready_i,

    // AXI4 write response
    input  logic [WR_ID_W-1:0] m_axi_bid_i,
    input  logic [        1:0] m_axi_bresp_i,
    input  logic               m_axi_bvalid_i,
    output logic               m_axi_bready_o,

    output logic irq_o
);

  logic rst_n;

  // Job control
  job_cfg_t cfg;
  phase_e phase;
  logic phase_start;
  logic ctrl_abort;
  logic abort;

  // Phase ends and errors
  logic hist_clear_done;
  logic fill_clear_done;
  logic hist_count_done;
  logic hist_prefix_done;
  logic fill_scatter_done;
  logic fill_drain_done;
  logic flush_lines_empty;
  logic meta_done;
  logic rd_error;
  logic wr_error;
  logic rd_idle;
  logic hash_idle;
  logic hist_idle;
  logic fill_idle;
  logic flush_idle;
  logic meta_idle;

  // Data path
  logic beat_valid;
  logic beat_ready;
  beat_t beat;
  logic part_valid;
  logic part_ready;
  part_beat_t part_beat;
  logic hist_part_ready;
  logic fill_part_ready;
  logic to_hist;
  logic paged_fill_valid;
  part_beat_t paged_fill_beat;
  logic fill_part_valid;
  part_beat_t fill_part;
  logic slot_init_valid;
  logic slot_init_ready;
  slot_init_t slot_init;
  logic line_valid;
  logic line_ready;
  line_t line;
  logic addr_req_valid;
  logic addr_req_ready;
  addr_req_t addr_req;
  logic addr_rsp_valid;
  logic addr_rsp_ready;
  logic [ADDR_W-1:0] addr_rsp;
  logic [SLOTS-1:0] addr_rsp_keep;
  logic offset_req_valid;
  logic offset_req_ready;
  logic [PART_W-1:0] offset_req_part;
  logic offset_rsp_valid;
  logic offset_rsp_ready;
  logic [LEN_W-1:0] offset_rsp;
  logic meta_wr_valid;
  logic meta_wr_ready;
  meta_wr_t meta_wr;
  logic hold_lines;
  logic flush_line_valid;
  logic flush_line_ready;

  // Free-page ring and page chains
  logic page_push;
  page_t page_push_page;
  logic page_discard;
  logic page_dropped;
  logic [PAGE_COUNT_W-1:0] page_count;
  logic page_head_valid;
  page_t page_head;
  logic page_mismatch;
  logic state_req_valid;
  logic state_req_ready;
  logic [PART_W-1:0] state_req_part;
  logic state_rsp_valid;
  logic state_rsp_ready;
  page_report_t state_rsp;
  logic close_valid;
  logic close_ready;
  page_close_t page_close;

  // Synchronize the reset release
  lhj_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  // Stop new requests in the cycle an error response is accepted
  assign abort = ctrl_abort || rd_error || wr_error;

  lhj_ctrl #(
      .BUILD             (BUILD),
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .s_axil_awaddr_i(s_axil_awaddr_i),
      .s_axil_awprot_i(s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i(s_axil_wdata_i),
      .s_axil_wstrb_i(s_axil_wstrb_i),
      .s_axil_wvalid_i(s_axil_wvalid_i),
      .s_axil_wready_o(s_axil_wready_o),
      .s_axil_bresp_o(s_axil_bresp_o),
      .s_axil_bvalid_o(s_axil_bvalid_o),
      .s_axil_bready_i(s_axil_bready_i),
      .s_axil_araddr_i(s_axil_araddr_i),
      .s_axil_arprot_i(s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o(s_axil_rdata_o),
      .s_axil_rresp_o(s_axil_rresp_o),
      .s_axil_rvalid_o(s_axil_rvalid_o),
      .s_axil_rready_i(s_axil_rready_i),
      .cfg_o(cfg),
      .phase_o(phase),
      .phase_start_o(phase_start),
      .abort_o(ctrl_abort),
      .hist_clear_done_i(hist_clear_done),
      .fill_clear_done_i(fill_clear_done),
      .hist_count_done_i(hist_count_done),
      .hist_prefix_done_i(hist_prefix_done),
      .fill_scatter_done_i(fill_scatter_done),
      .fill_drain_done_i(fill_drain_done),
      .flush_lines_empty_i(flush_lines_empty),
      .meta_done_i(meta_done),
      .units_idle_i(rd_idle && hash_idle && hist_idle && fill_idle && flush_idle && meta_idle),
      .rd_error_i(rd_error),
      .wr_error_i(wr_error),
      .page_push_o(page_push),
      .page_push_page_o(page_push_page),
      .page_discard_o(page_discard),
      .page_dropped_i(page_dropped),
      .page_count_i(page_count),
      .page_head_valid_i(page_head_valid),
      .page_head_i(page_head),
      .page_mismatch_i(page_mismatch),
      .irq_o(irq_o)
  );

  lhj_rd u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .phase_i         (phase),
      .phase_start_i   (phase_start),
      .abort_i         (abort),
      .error_o         (rd_error),
      .idle_o          (rd_idle),
      .segment_valid_i (1'b0),
      .segment_ready_o (),
      .segment_addr_i  ('0),
      .segment_tuples_i('0),
      .segment_last_i  (1'b0),
      .side_valid_i    (1'b0),
      .side_ready_o    (),
      .side_id_i       ('0),
      .side_addr_i     ('0),
      .side_len_i      ('0),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .beat_valid_o    (beat_valid),
      .beat_ready_i    (beat_ready),
      .beat_o          (beat)
  );

  lhj_hash u_hash (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .abort_i     (abort),
      .idle_o      (hash_idle),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .part_valid_o(part_valid),
      .part_ready_i(part_ready),
      .part_o      (part_beat)
  );

  // Steer partitioned beats to the counters or to fill, through hist in the paged build
  assign to_hist = (BUILD == BUILD_PAGED) || (phase == PHASE_HIST);
  assign part_ready = to_hist ? hist_part_ready : fill_part_ready;
  assign fill_part_valid = (BUILD == BUILD_PAGED) ? paged_fill_valid : (part_valid && !to_hist);
  assign fill_part = (BUILD == BUILD_PAGED) ? paged_fill_beat : part_beat;

  lhj_hist #(
      .BUILD             (BUILD),
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
  ) u_hist (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .phase_i          (phase),
      .phase_start_i    (phase_start),
      .abort_i          (abort),
      .clear_done_o     (hist_clear_done),
      .count_done_o     (hist_count_done),
      .prefix_done_o    (hist_prefix_done),
      .idle_o           (hist_idle),
      .part_valid_i     (part_valid && to_hist),
      .part_ready_o     (hist_part_ready),
      .part_i           (part_beat),
      .fill_beat_valid_o(paged_fill_valid),
      .fill_beat_ready_i(fill_part_ready),
      .fill_beat_o      (paged_fill_beat),
      .slot_init_valid_o(slot_init_valid),
      .slot_init_ready_i(slot_init_ready),
      .slot_init_o      (slot_init),
      .addr_req_valid_i (addr_req_valid),
      .addr_req_ready_o (addr_req_ready),
      .addr_req_i       (addr_req),
      .addr_rsp_valid_o (addr_rsp_valid),
      .addr_rsp_ready_i (addr_rsp_ready),
      .addr_rsp_o       (addr_rsp),
      .addr_rsp_keep_o  (addr_rsp_keep),
      .meta_req_valid_i (offset_req_valid),
      .meta_req_ready_o (offset_req_ready),
      .meta_req_part_i  (offset_req_part),
      .meta_rsp_valid_o (offset_rsp_valid),
      .meta_rsp_ready_i (offset_rsp_ready),
      .meta_rsp_offset_o(offset_rsp),
      .state_req_valid_i(state_req_valid),
      .state_req_ready_o(state_req_ready),
      .state_req_part_i (state_req_part),
      .state_rsp_valid_o(state_rsp_valid),
      .state_rsp_ready_i(state_rsp_ready),
      .state_rsp_o      (state_rsp),
      .close_valid_o    (close_valid),
      .close_ready_i    (close_ready),
      .close_o          (page_close),
      .page_push_i      (page_push),
      .page_push_page_i (page_push_page),
      .page_discard_i   (page_discard),
      .page_dropped_o   (page_dropped),
      .page_count_o     (page_count),
      .page_head_valid_o(page_head_valid),
      .page_head_o      (page_head),
      .page_mismatch_o  (page_mismatch)
  );

  lhj_fill #(
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
  ) u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .phase_i          (phase),
      .phase_start_i    (phase_start),
      .abort_i          (abort),
      .clear_done_o     (fill_clear_done),
      .scatter_done_o   (fill_scatter_done),
      .drain_done_o     (fill_drain_done),
      .idle_o           (fill_idle),
      .part_valid_i     (fill_part_valid),
      .part_ready_o     (fill_part_ready),
      .part_i           (fill_part),
      .slot_init_valid_i(slot_init_valid),
      .slot_init_ready_o(slot_init_ready),
      .slot_init_i      (slot_init),
      .line_valid_o     (line_valid),
      .line_ready_i     (line_ready),
      .line_o           (line)
  );

  // Let a waiting page header into flush ahead of lines
  assign flush_line_valid = line_valid && !hold_lines;
  assign line_ready = flush_line_ready && !hold_lines;

  lhj_flush u_flush (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .phase_i         (phase),
      .abort_i         (abort),
      .error_o         (wr_error),
      .lines_empty_o   (flush_lines_empty),
      .idle_o          (flush_idle),
      .line_valid_i    (flush_line_valid),
      .line_ready_o    (flush_line_ready),
      .line_i          (line),
      .addr_req_valid_o(addr_req_valid),
      .addr_req_ready_i(addr_req_ready),
      .addr_req_o      (addr_req),
      .addr_rsp_valid_i(addr_rsp_valid),
      .addr_rsp_ready_o(addr_rsp_ready),
      .addr_rsp_i      (addr_rsp),
      .addr_rsp_keep_i (addr_rsp_keep),
      .meta_wr_valid_i (meta_wr_valid),
      .meta_wr_ready_o (meta_wr_ready),
      .meta_wr_i       (meta_wr),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o)
  );

  // Write headers and the directory, or counts and end offsets
  if (BUILD == BUILD_PAGED) begin : gen_paged_meta
    lhj_meta_page u_meta (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .cfg_i            (cfg),
        .phase_i          (phase),
        .phase_start_i    (phase_start),
        .abort_i          (abort),
        .done_o           (meta_done),
        .idle_o           (meta_idle),
        .state_req_valid_o(state_req_valid),
        .state_req_ready_i(state_req_ready),
        .state_req_part_o (state_req_part),
        .state_rsp_valid_i(state_rsp_valid),
        .state_rsp_ready_o(state_rsp_ready),
        .state_rsp_i      (state_rsp),
        .close_valid_i    (close_valid),
        .close_ready_o    (close_ready),
        .close_i          (page_close),
        .line_valid_i     (line_valid),
        .line_ready_i     (flush_line_ready),
        .hold_lines_o     (hold_lines),
        .meta_wr_valid_o  (meta_wr_valid),
        .meta_wr_ready_i  (meta_wr_ready),
        .meta_wr_o        (meta_wr),
        .writes_idle_i    (flush_idle)
    );

    assign offset_req_valid = 1'b0;
    assign offset_req_part  = '0;
    assign offset_rsp_ready = 1'b1;

    logic unused_offsets;
    assign unused_offsets = ^{offset_req_ready, offset_rsp_valid, offset_rsp};
  end else begin : gen_contiguous_meta
    lhj_meta u_meta (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .cfg_i             (cfg),
        .phase_i           (phase),
        .phase_start_i     (phase_start),
        .abort_i           (abort),
        .done_o            (meta_done),
        .idle_o            (meta_idle),
        .offset_req_valid_o(offset_req_valid),
        .offset_req_ready_i(offset_req_ready),
        .offset_req_part_o (offset_req_part),
        .offset_rsp_valid_i(offset_rsp_valid),
        .offset_rsp_ready_o(offset_rsp_ready),
        .offset_rsp_i      (offset_rsp),
        .meta_wr_valid_o   (meta_wr_valid),
        .meta_wr_ready_i   (meta_wr_ready),
        .meta_wr_o         (meta_wr),
        .writes_idle_i     (flush_idle)
    );

    assign state_req_valid = 1'b0;
    assign state_req_part = '0;
    assign state_rsp_ready = 1'b1;
    assign close_ready = 1'b1;
    assign hold_lines = 1'b0;

    logic unused_pages;
    assign unused_pages = ^{state_req_ready, state_rsp_valid, state_rsp, close_valid, page_close};
  end

  `LHJ_ASSERT(OnePassConsumer_A,
              part_valid |-> phase inside {PHASE_HIST, PHASE_SCATTER, PHASE_ABORT}, clk_i, rst_n)

endmodule
