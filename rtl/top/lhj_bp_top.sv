// Build-and-probe engine top level

`include "lhj_assert.svh"

module lhj_bp_top
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter int unsigned TABLE_NUMBERS = (2 ** TABLE_NUMBER_W) - 1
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
    output logic [ BP_WR_ID_W-1:0] m_axi_awid_o,
    output logic [     ADDR_W-1:0] m_axi_awaddr_o,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [            2:0] m_axi_awsize_o,
    output logic [            1:0] m_axi_awburst_o,
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,

    // AXI4 write data
    output logic [DATA_W-1:0] m_axi_wdata_o,
    output logic [STRB_W-1:0] m_axi_wstrb_o,
    output logic              m_axi_wlast_o,
    output logic              m_axi_wvalid_o,
    input  logic              m_axi_wready_i,

    // AXI4 write response
    input  logic [BP_WR_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,

    output logic irq_o
);

  logic rst_n;

  // Job control
  bp_job_t job;
  bp_round_t round;
  bp_phase_e phase;
  logic phase_start;
  logic ctrl_abort;
  logic abort;
  bp_read_t read_cmd;
  logic read_start;
  logic build_start;
  logic probe_start;
  logic job_start;
  job_cfg_t hash_cfg;

  // Phase ends, errors and idle
  logic sweep_start;
  logic sweep_done;
  logic build_done;
  logic probe_done;
  logic close;
  stream_e close_stream;
  logic close_done;
  logic [RESULT_COUNT_W-1:0] result_count;
  logic [LEN_W-1:0] deferred_count;
  logic rd_error;
  logic chain_error;
  logic wr_error;
  logic rd_idle;
  logic hash_idle;
  logic build_idle;
  logic probe_idle;
  logic emit_idle;
  logic wr_idle;
  logic units_idle;

  // Data path
  logic beat_valid;
  logic beat_ready;
  beat_t beat;
  logic bucket_valid;
  logic bucket_ready;
  bucket_beat_t bucket_beat;
  logic to_probe;
  logic build_beat_ready;
  logic probe_beat_ready;

  // Head table
  logic [TABLE_BANKS-1:0] build_head_valid;
  head_req_t [TABLE_BANKS-1:0] build_head_req;
  logic [TABLE_BANKS-1:0] probe_head_valid;
  logic [TABLE_BANKS-1:0][HEAD_ROW_W-1:0] probe_head_row;
  head_entry_t [TABLE_BANKS-1:0] head_rdata;

  // Node store and links
  logic [NODE_BANKS-1:0] node_write_valid;
  node_write_t [NODE_BANKS-1:0] node_write;
  logic [NODE_BANKS-1:0] link_write_valid;
  link_write_t [NODE_BANKS-1:0] link_write;
  logic [NODE_BANKS-1:0] node_read_valid;
  logic [NODE_BANKS-1:0][NODE_ROW_W-1:0] node_read_row;
  logic [NODE_BANKS-1:0][ROW_W-1:0] node_rdata;
  logic [NODE_BANKS-1:0][LINK_ROW_W-1:0] link_rdata;

  // Tokens and contexts
  logic [TOKEN_PORTS-1:0] token_valid;
  logic [TOKEN_PORTS-1:0] token_ready;
  token_t [TOKEN_PORTS-1:0] token;
  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_read;
  logic [TOKEN_PORTS-1:0][ROW_W-1:0] context_tuple;
  logic [TOKEN_PORTS-1:0] context_free_valid;
  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_free;

  // Lines to the write manager
  logic line_valid;
  logic line_ready;
  wr_line_t line;

  // Synchronize the reset release
  lhj_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  // Stop new requests in the cycle an error response is accepted
  assign abort = ctrl_abort || rd_error || chain_error || wr_error;

  // Start the units of each phase
  assign read_start = phase_start && (phase inside {BP_PHASE_BUILD, BP_PHASE_PROBE});
  assign build_start = phase_start && (phase == BP_PHASE_BUILD);
  assign probe_start = phase_start && (phase == BP_PHASE_PROBE);
  assign job_start = build_start && (round.round == '0);
  assign units_idle = rd_idle && hash_idle && build_idle && probe_idle && emit_idle && wr_idle;

  lhj_bp_ctrl #(
      .TABLE_NUMBERS(TABLE_NUMBERS)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .job_o           (job),
      .round_o         (round),
      .phase_o         (phase),
      .phase_start_o   (phase_start),
      .abort_o         (ctrl_abort),
      .read_o          (read_cmd),
      .sweep_start_o   (sweep_start),
      .sweep_done_i    (sweep_done),
      .build_done_i    (build_done),
      .probe_done_i    (probe_done),
      .close_o         (close),
      .close_stream_o  (close_stream),
      .close_done_i    (close_done),
      .result_count_i  (result_count),
      .deferred_count_i(deferred_count),
      .wr_idle_i       (wr_idle),
      .units_idle_i    (units_idle),
      .rd_error_i      (rd_error),
      .chain_error_i   (chain_error),
      .wr_error_i      (wr_error),
      .irq_o           (irq_o)
  );

  lhj_bp_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (read_start),
      .read_i         (read_cmd),
      .abort_i        (abort),
      .error_o        (rd_error),
      .chain_error_o  (chain_error),
      .idle_o         (rd_idle),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_o         (beat)
  );

  // Give the hash the bucket settings and the tuple size of the side being read
  always_comb begin
    hash_cfg = '0;
    hash_cfg.tuple_size = (phase == BP_PHASE_PROBE) ? job.probe_size : job.build_size;
    hash_cfg.key_width = job.key_width;
    hash_cfg.mode = job.mode;
    hash_cfg.part_bits = job.bucket_bits;
    hash_cfg.shift = job.shift;
    hash_cfg.hash_const = job.hash_const;
  end

  lhj_hash #(
      .BITS_W(BUCKET_W),
      .out_t (bucket_beat_t)
  ) u_hash (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg_i       (hash_cfg),
      .abort_i     (abort),
      .idle_o      (hash_idle),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .part_valid_o(bucket_valid),
      .part_ready_i(bucket_ready),
      .part_o      (bucket_beat)
  );

  // Send the beats of the probe phase to probe and all others to build
  assign to_probe = (phase == BP_PHASE_PROBE);
  assign bucket_ready = to_probe ? probe_beat_ready : build_beat_ready;

  lhj_bp_build u_build (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .start_i           (build_start),
      .size_i            (job.build_size),
      .table_number_i    (round.table_number),
      .abort_i           (ctrl_abort),
      .done_o            (build_done),
      .idle_o            (build_idle),
      .beat_valid_i      (bucket_valid && !to_probe),
      .beat_ready_o      (build_beat_ready),
      .beat_i            (bucket_beat),
      .head_valid_o      (build_head_valid),
      .head_req_o        (build_head_req),
      .head_rdata_i      (head_rdata),
      .node_write_valid_o(node_write_valid),
      .node_write_o      (node_write),
      .link_write_valid_o(link_write_valid),
      .link_write_o      (link_write)
  );

  lhj_bp_table u_table (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .sweep_start_i       (sweep_start),
      .sweep_done_o        (sweep_done),
      .build_head_valid_i  (build_head_valid),
      .build_head_req_i    (build_head_req),
      .node_write_valid_i  (node_write_valid),
      .node_write_i        (node_write),
      .link_write_valid_i  (link_write_valid),
      .link_write_i        (link_write),
      .probe_head_valid_i  (probe_head_valid),
      .probe_head_row_i    (probe_head_row),
      .node_read_valid_i   (node_read_valid),
      .node_read_row_i     (node_read_row),
      .head_rdata_o        (head_rdata),
      .node_rdata_o        (node_rdata),
      .link_rdata_o        (link_rdata)
  );

  lhj_bp_probe u_probe (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .start_i             (probe_start),
      .build_size_i        (job.build_size),
      .probe_size_i        (job.probe_size),
      .key_width_i         (job.key_width),
      .table_number_i      (round.table_number),
      .abort_i             (ctrl_abort),
      .done_o              (probe_done),
      .idle_o              (probe_idle),
      .beat_valid_i        (bucket_valid && to_probe),
      .beat_ready_o        (probe_beat_ready),
      .beat_i              (bucket_beat),
      .head_read_valid_o   (probe_head_valid),
      .head_read_row_o     (probe_head_row),
      .head_rdata_i        (head_rdata),
      .node_read_valid_o   (node_read_valid),
      .node_read_row_o     (node_read_row),
      .node_rdata_i        (node_rdata),
      .link_rdata_i        (link_rdata),
      .token_valid_o       (token_valid),
      .token_ready_i       (token_ready),
      .token_o             (token),
      .context_read_i      (context_read),
      .context_tuple_o     (context_tuple),
      .context_free_valid_i(context_free_valid),
      .context_free_i      (context_free)
  );

  lhj_bp_emit u_emit (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .job_i               (job),
      .round_i             (round),
      .job_start_i         (job_start),
      .round_start_i       (probe_start),
      .abort_i             (ctrl_abort),
      .idle_o              (emit_idle),
      .token_valid_i       (token_valid),
      .token_ready_o       (token_ready),
      .token_i             (token),
      .context_read_o      (context_read),
      .context_tuple_i     (context_tuple),
      .context_free_valid_o(context_free_valid),
      .context_free_o      (context_free),
      .close_i             (close),
      .close_stream_i      (close_stream),
      .close_done_o        (close_done),
      .result_count_o      (result_count),
      .deferred_count_o    (deferred_count),
      .line_valid_o        (line_valid),
      .line_ready_i        (line_ready),
      .line_o              (line)
  );

  lhj_bp_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .abort_i        (abort),
      .error_o        (wr_error),
      .idle_o         (wr_idle),
      .line_valid_i   (line_valid),
      .line_ready_o   (line_ready),
      .line_i         (line),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o)
  );

  // Assertions
  `LHJ_ASSERT(OneOwnerOfTable_A,
              !((build_head_valid != '0) && ((probe_head_valid != '0) || (node_read_valid != '0))),
              clk_i, rst_n)
  `LHJ_ASSERT(BeatsInRunningPhase_A,
              bucket_valid |-> phase inside {BP_PHASE_BUILD, BP_PHASE_PROBE, BP_PHASE_ABORT}, clk_i,
              rst_n)

endmodule
