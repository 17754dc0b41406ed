// Registers, rings and job sequencer

`include "lhj_assert.svh"

module lhj_ctrl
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

    // Job control
    output job_cfg_t cfg_o,
    output phase_e   phase_o,
    output logic     phase_start_o,
    output logic     abort_o,

    // Phase ends
    input logic hist_clear_done_i,
    input logic fill_clear_done_i,
    input logic hist_count_done_i,
    input logic hist_prefix_done_i,
    input logic fill_scatter_done_i,
    input logic fill_drain_done_i,
    input logic flush_lines_empty_i,
    input logic meta_done_i,
    input logic units_idle_i,

    // Errors
    input logic rd_error_i,
    input logic wr_error_i,

    // Free-page ring in hist
    output logic                     page_push_o,
    output page_t                    page_push_page_o,
    output logic                     page_discard_o,
    input  logic                     page_dropped_i,
    input  logic  [PAGE_COUNT_W-1:0] page_count_i,
    input  logic                     page_head_valid_i,
    input  page_t                    page_head_i,
    input  logic                     page_mismatch_i,

    output logic irq_o
);

  localparam int unsigned RING_COUNT_W = $clog2(RING_DEPTH + 1);
  localparam int unsigned CPL_COUNT_W = $clog2(CPL_DEPTH + 1);

  // Staging and commands
  logic [  DESC_WORDS-1:0][AXIL_DATA_W-1:0] staging;
  logic                                     submit;
  logic                                     cpl_pop;
  logic                                     busy;

  // Engine control
  logic                                     enable;
  logic                                     abort_request;

  // Descriptor ring
  logic                                     ring_overflow;
  logic                                     ring_read;
  logic                                     ring_grant;
  logic [  DESC_WORDS-1:0][AXIL_DATA_W-1:0] ring_desc;
  logic [RING_COUNT_W-1:0]                  ring_count;

  // Completion queue
  logic                                     cpl_push;
  logic                                     cpl_room;
  cpl_t                                     cpl_record;
  logic                                     cpl_head_valid;
  cpl_t                                     cpl_head;
  logic [ CPL_COUNT_W-1:0]                  cpl_count;

  // AxPROT carries nothing the registers use.
  logic                                     unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  lhj_ctrl_regs #(
      .BUILD             (BUILD),
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (s_axil_awready_o),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (s_axil_wready_o),
      .s_axil_bresp_o    (s_axil_bresp_o),
      .s_axil_bvalid_o   (s_axil_bvalid_o),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (s_axil_arready_o),
      .s_axil_rdata_o    (s_axil_rdata_o),
      .s_axil_rresp_o    (s_axil_rresp_o),
      .s_axil_rvalid_o   (s_axil_rvalid_o),
      .s_axil_rready_i   (s_axil_rready_i),
      .busy_i            (busy),
      .ring_count_i      (ring_count),
      .cpl_count_i       (cpl_count),
      .cpl_head_valid_i  (cpl_head_valid),
      .cpl_head_i        (cpl_head),
      .completion_event_i(cpl_push && cfg_o.irq_en),
      .error_event_i     (cpl_push && cpl_record.status != STATUS_OK),
      .overflow_event_i  (ring_overflow),
      .page_dropped_i    (page_dropped_i),
      .page_mismatch_i   (page_mismatch_i),
      .page_count_i      (page_count_i),
      .page_head_valid_i (page_head_valid_i),
      .page_head_i       (page_head_i),
      .page_push_o       (page_push_o),
      .page_push_page_o  (page_push_page_o),
      .page_discard_o    (page_discard_o),
      .desc_o            (staging),
      .submit_o          (submit),
      .cpl_pop_o         (cpl_pop),
      .irq_o             (irq_o),
      .enable_o          (enable),
      .abort_request_o   (abort_request)
  );

  lhj_ctrl_ring u_ring (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .submit_i  (submit),
      .desc_i    (staging),
      .overflow_o(ring_overflow),
      .read_i    (ring_read),
      .grant_o   (ring_grant),
      .desc_o    (ring_desc),
      .count_o   (ring_count)
  );

  // Keep completion records in flops
  lhj_fifo #(
      .data_t(cpl_t),
      .DEPTH (CPL_DEPTH)
  ) u_cpl_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (cpl_push),
      .in_ready_o (cpl_room),
      .in_data_i  (cpl_record),
      .out_valid_o(cpl_head_valid),
      .out_ready_i(cpl_pop),
      .out_data_o (cpl_head),
      .count_o    (cpl_count)
  );

  lhj_ctrl_seq #(
      .BUILD             (BUILD),
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
  ) u_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable),
      .abort_request_i    (abort_request),
      .ring_empty_i       (ring_count == '0),
      .ring_read_o        (ring_read),
      .ring_grant_i       (ring_grant),
      .ring_desc_i        (ring_desc),
      .cpl_room_i         (cpl_room),
      .cpl_push_o         (cpl_push),
      .cpl_o              (cpl_record),
      .cfg_o              (cfg_o),
      .phase_o            (phase_o),
      .phase_start_o      (phase_start_o),
      .abort_o            (abort_o),
      .busy_o             (busy),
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

  // Follow a page pushed into an empty ring while the job writes lines
  // A page that the job takes in the first cycle it heads the ring went to a
  // line that was already waiting for it. The take shows as the count falling
  // back to zero after a cycle with the head valid, which a discard never
  // gives, because the ring hides its head while a discard is owed.
`ifndef SYNTHESIS
  localparam int unsigned PUSH_WINDOW = 32;
  localparam int unsigned PUSH_AGE_W = $clog2(PUSH_WINDOW + 1);

  logic                  empty_push;
  logic [PUSH_AGE_W-1:0] push_age_q;
  logic                  push_offered_q;
  logic                  push_taken_q;
  logic                  page_taken;
  logic                  abort_before_q;
  logic                  abort_arrives;

  assign empty_push = page_push_o && (page_count_i == '0) && !abort_o &&
      (phase_o inside {PHASE_SCATTER, PHASE_DRAIN, PHASE_SETTLE});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_age_q <= '0;
      push_offered_q <= 1'b0;
      push_taken_q <= 1'b0;
    end else if (empty_push) begin
      push_age_q <= PUSH_AGE_W'(1);
      push_offered_q <= 1'b0;
      push_taken_q <= 1'b0;
    end else if (push_age_q == PUSH_AGE_W'(PUSH_WINDOW)) begin
      push_age_q   <= '0;
      push_taken_q <= 1'b0;
    end else if (push_age_q != '0) begin
      push_age_q <= push_age_q + 1'b1;
      if (push_age_q == PUSH_AGE_W'(1)) push_offered_q <= page_head_valid_i;
      if (push_age_q == PUSH_AGE_W'(2)) push_taken_q <= page_taken;
    end
  end

  assign page_taken = push_taken_q ||
      ((push_age_q == PUSH_AGE_W'(2)) && push_offered_q && (page_count_i == '0));

  // Note the first cycle of an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_before_q <= 1'b0;
    end else begin
      abort_before_q <= abort_o;
    end
  end

  assign abort_arrives = abort_o && !abort_before_q;
`endif

  `LHJ_ASSERT(NoPostIntoFullQueue_A, cpl_push |-> cpl_count != CPL_COUNT_W'(CPL_DEPTH))
  `LHJ_ASSERT(CplCountInRange_A, cpl_count <= CPL_COUNT_W'(CPL_DEPTH))
  `LHJ_ASSERT(RingCountInRange_A, ring_count <= RING_COUNT_W'(RING_DEPTH))
  `LHJ_COVER(PopMeetsPost_C, cpl_push && cpl_pop && cpl_head_valid)
  `LHJ_COVER(QueueFull_C, cpl_count == CPL_COUNT_W'(CPL_DEPTH))
  `LHJ_COVER(RingFull_C, ring_count == RING_COUNT_W'(RING_DEPTH))
  `LHJ_ASSERT(PageCountInRange_A, page_count_i <= PAGE_COUNT_W'(PAGE_RING_DEPTH))
  `LHJ_ASSERT(PagedPortsQuiet_A, BUILD == BUILD_PAGED || (!page_push_o && !page_discard_o))
  `LHJ_COVER(AbortPagePush_C, abort_arrives && page_taken)

endmodule
