// Engine sequencer properties

`include "lhj_assert.svh"

module lhj_bp_ctrl_seq_props
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic ring_read_o,
    input logic ring_grant_i,

    input logic cpl_room_i,
    input logic cpl_push_o,

    input logic    abort_o,
    input logic    busy_o,
    input logic    sweeping_o,
    input logic    close_o,
    input stream_e close_stream_o,
    input logic    close_done_i,
    input logic    wr_idle_i,
    input logic    units_idle_i
);

  // Cycles from the last response to the completion
  localparam int unsigned POST_BOUND = 2;
  localparam int unsigned SINCE_W = 3;

  logic job_open_q;
  logic closing_q;
  logic answered_q;
  logic aborting_q;
  logic waiting_q;
  logic quiet;
  logic [SINCE_W-1:0] since_q;

  // Open a job on its descriptor and close it on its completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
    end else if (ring_grant_i) begin
      job_open_q <= 1'b1;
    end else if (cpl_push_o) begin
      job_open_q <= 1'b0;
    end
  end

  // Follow the end of the job
  // A job ends either on the answer to the close of its result stream or in
  // an abort, and its last responses are then the write manager's idle, or
  // the idle of the units and the end of a running sweep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closing_q <= 1'b0;
      answered_q <= 1'b0;
      aborting_q <= 1'b0;
    end else if (cpl_push_o) begin
      closing_q <= 1'b0;
      answered_q <= 1'b0;
      aborting_q <= 1'b0;
    end else begin
      if (close_o && close_stream_o == STREAM_RESULT) closing_q <= 1'b1;
      if (closing_q && close_done_i) answered_q <= 1'b1;
      if (abort_o) aborting_q <= 1'b1;
    end
  end

  assign waiting_q = answered_q || aborting_q;
  assign quiet = aborting_q ? (units_idle_i && !sweeping_o) : (wr_idle_i && !close_done_i);

  // Count the quiet cycles since the last response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else if (!waiting_q || !quiet || (abort_o && !aborting_q)) begin
      since_q <= '0;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model the ring and the completion queue
  // Only the sequencer pushes completions, so the room seen at the take lasts.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      SeqEnvGrantOnRead_M : assume (!ring_grant_i || ring_read_o);
      SeqEnvRoomKept_M : assume (!busy_o || cpl_room_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      SeqTakeOne_A : assert (!ring_grant_i || !job_open_q);
      SeqPostOne_A : assert (!cpl_push_o || job_open_q);
      SeqPostBound_A : assert (!waiting_q || cpl_push_o || since_q < SINCE_W'(POST_BOUND));
      SeqBusyOpen_A : assert (busy_o == job_open_q || (busy_o && !job_open_q && ring_read_o));
    end
  end
`else
  `LHJ_ASSERT(SeqEnvGrantOnRead_M, ring_grant_i |-> ring_read_o)
  `LHJ_ASSERT(SeqEnvRoomKept_M, busy_o |-> cpl_room_i)
  `LHJ_ASSERT(SeqTakeOne_A, ring_grant_i |-> !job_open_q)
  `LHJ_ASSERT(SeqPostOne_A, cpl_push_o |-> job_open_q)
  `LHJ_ASSERT(SeqPostBound_A, waiting_q && !cpl_push_o |-> since_q < SINCE_W'(POST_BOUND))
  `LHJ_ASSERT(SeqBusyOpen_A, busy_o == job_open_q || (busy_o && !job_open_q && ring_read_o))
`endif

endmodule

bind lhj_bp_ctrl_seq lhj_bp_ctrl_seq_props u_seq_props (.*);

`ifdef FORMAL

module lhj_bp_ctrl_seq_formal
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter int unsigned TABLE_NUMBERS = 3
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   enable_i,
    input logic                                   abort_request_i,
    input logic                                   ring_empty_i,
    input logic                                   ring_grant_i,
    input logic [DESC_WORDS-1:0][AXIL_DATA_W-1:0] ring_desc_i,
    input logic                                   cpl_room_i,
    input logic                                   sweep_done_i,
    input logic                                   build_done_i,
    input logic                                   probe_done_i,
    input logic                                   close_done_i,
    input logic [RESULT_COUNT_W-1:0]              result_count_i,
    input logic [LEN_W-1:0]                       deferred_count_i,
    input logic                                   wr_idle_i,
    input logic                                   units_idle_i,
    input logic                                   rd_error_i,
    input logic                                   chain_error_i,
    input logic                                   wr_error_i
);

  lhj_bp_ctrl_seq #(
      .TABLE_NUMBERS(TABLE_NUMBERS)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .abort_request_i (abort_request_i),
      .ring_empty_i    (ring_empty_i),
      .ring_read_o     (),
      .ring_grant_i    (ring_grant_i),
      .ring_desc_i     (ring_desc_i),
      .cpl_room_i      (cpl_room_i),
      .cpl_push_o      (),
      .cpl_o           (),
      .job_o           (),
      .round_o         (),
      .phase_o         (),
      .phase_start_o   (),
      .abort_o         (),
      .read_o          (),
      .busy_o          (),
      .sweeping_o      (),
      .sweep_start_o   (),
      .sweep_done_i    (sweep_done_i),
      .build_done_i    (build_done_i),
      .probe_done_i    (probe_done_i),
      .close_o         (),
      .close_stream_o  (),
      .close_done_i    (close_done_i),
      .result_count_i  (result_count_i),
      .deferred_count_i(deferred_count_i),
      .wr_idle_i       (wr_idle_i),
      .units_idle_i    (units_idle_i),
      .rd_error_i      (rd_error_i),
      .chain_error_i   (chain_error_i),
      .wr_error_i      (wr_error_i)
  );

endmodule

`endif
