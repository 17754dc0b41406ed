// Engine control

`include "lhj_assert.svh"

module lhj_bp_ctrl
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

    // Job control
    output bp_job_t   job_o,
    output bp_round_t round_o,
    output bp_phase_e phase_o,
    output logic      phase_start_o,
    output logic      abort_o,
    output bp_read_t  read_o,

    // Table sweep
    output logic sweep_start_o,
    input  logic sweep_done_i,

    // Phase ends
    input logic build_done_i,
    input logic probe_done_i,

    // Stream ends and counts
    output logic                         close_o,
    output stream_e                      close_stream_o,
    input  logic                         close_done_i,
    input  logic    [RESULT_COUNT_W-1:0] result_count_i,
    input  logic    [         LEN_W-1:0] deferred_count_i,
    input  logic                         wr_idle_i,
    input  logic                         units_idle_i,

    // Errors
    input logic rd_error_i,
    input logic chain_error_i,
    input logic wr_error_i,

    output logic irq_o
);

  localparam int unsigned RING_COUNT_W = $clog2(RING_DEPTH + 1);
  localparam int unsigned CPL_COUNT_W = $clog2(CPL_DEPTH + 1);

  // Staging and commands
  logic    [  DESC_WORDS-1:0][AXIL_DATA_W-1:0] staging;
  logic                                        submit;
  logic                                        cpl_pop;
  logic                                        busy;
  logic                                        sweeping;

  // Engine control
  logic                                        enable;
  logic                                        abort_request;

  // Descriptor ring
  logic                                        ring_overflow;
  logic                                        ring_read;
  logic                                        ring_grant;
  logic    [  DESC_WORDS-1:0][AXIL_DATA_W-1:0] ring_desc;
  logic    [RING_COUNT_W-1:0]                  ring_count;

  // Completion queue
  logic                                        cpl_push;
  logic                                        cpl_room;
  bp_cpl_t                                     cpl_record;
  logic                                        cpl_head_valid;
  bp_cpl_t                                     cpl_head;
  logic    [ CPL_COUNT_W-1:0]                  cpl_count;

  // AxPROT carries nothing the registers use.
  logic                                        unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  lhj_bp_ctrl_regs u_regs (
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
      .sweeping_i        (sweeping),
      .ring_count_i      (ring_count),
      .cpl_count_i       (cpl_count),
      .cpl_head_valid_i  (cpl_head_valid),
      .cpl_head_i        (cpl_head),
      .completion_event_i(cpl_push && job_o.irq_en),
      .error_event_i     (cpl_push && cpl_record.status != BP_STATUS_OK),
      .overflow_event_i  (ring_overflow),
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

  lhj_bp_ctrl_cpl u_cpl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (cpl_push),
      .record_i    (cpl_record),
      .room_o      (cpl_room),
      .pop_i       (cpl_pop),
      .head_valid_o(cpl_head_valid),
      .head_o      (cpl_head),
      .count_o     (cpl_count)
  );

  lhj_bp_ctrl_seq #(
      .TABLE_NUMBERS(TABLE_NUMBERS)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable),
      .abort_request_i (abort_request),
      .ring_empty_i    (ring_count == '0),
      .ring_read_o     (ring_read),
      .ring_grant_i    (ring_grant),
      .ring_desc_i     (ring_desc),
      .cpl_room_i      (cpl_room),
      .cpl_push_o      (cpl_push),
      .cpl_o           (cpl_record),
      .job_o           (job_o),
      .round_o         (round_o),
      .phase_o         (phase_o),
      .phase_start_o   (phase_start_o),
      .abort_o         (abort_o),
      .read_o          (read_o),
      .busy_o          (busy),
      .sweeping_o      (sweeping),
      .sweep_start_o   (sweep_start_o),
      .sweep_done_i    (sweep_done_i),
      .build_done_i    (build_done_i),
      .probe_done_i    (probe_done_i),
      .close_o         (close_o),
      .close_stream_o  (close_stream_o),
      .close_done_i    (close_done_i),
      .result_count_i  (result_count_i),
      .deferred_count_i(deferred_count_i),
      .wr_idle_i       (wr_idle_i),
      .units_idle_i    (units_idle_i),
      .rd_error_i      (rd_error_i),
      .chain_error_i   (chain_error_i),
      .wr_error_i      (wr_error_i)
  );

  `LHJ_ASSERT(NoPostIntoFullQueue_A, cpl_push |-> cpl_count != CPL_COUNT_W'(CPL_DEPTH))
  `LHJ_ASSERT(RingCountInRange_A, ring_count <= RING_COUNT_W'(RING_DEPTH))
  `LHJ_COVER(PopMeetsPost_C, cpl_push && cpl_pop && cpl_head_valid)
  `LHJ_COVER(QueueFull_C, cpl_count == CPL_COUNT_W'(CPL_DEPTH))
  `LHJ_COVER(RingFull_C, ring_count == RING_COUNT_W'(RING_DEPTH))

endmodule
