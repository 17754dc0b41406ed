// Job sequencer properties

`include "lhj_assert.svh"

module lhj_ctrl_seq_props
  import lhj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic abort_request_i,

    input logic ring_read_o,
    input logic ring_grant_i,

    input logic cpl_room_i,
    input logic cpl_push_o,
    input cpl_t cpl_o,

    input phase_e phase_o,
    input logic   phase_start_q,
    input logic   busy_q,
    input logic   abortable_q,
    input logic   hist_clear_done_i,
    input logic   fill_clear_done_i,
    input logic   units_idle_i,
    input logic   rd_error_i,
    input logic   wr_error_i
);

  localparam int unsigned ABORT_BOUND = 16;
  localparam int unsigned SINCE_W = $clog2(ABORT_BOUND + 1) + 1;

  logic job_open_q;
  logic running;
  logic running_q;
  logic error_taken;
  logic abort_taken;
  logic abort_asked_q;
  logic waiting_q;
  logic [SINCE_W-1:0] since_q;
  logic [SINCE_W-1:0] since_next;
  logic read_held_q;
  logic in_clear_q;
  logic hist_cleared_q;
  logic fill_cleared_q;
  logic clear_left;

  // Pair each descriptor taken with its completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
    end else if (ring_grant_i) begin
      job_open_q <= 1'b1;
    end else if (cpl_push_o) begin
      job_open_q <= 1'b0;
    end
  end

  // A job runs from the cycle it is taken to the cycle it posts
  // The abort request arrives a cycle after its write handshake, so it counts
  // when a job ran in the cycle before.
  assign running = job_open_q || ring_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= running;
    end
  end

  // Find the aborts of a running job
  assign error_taken = (rd_error_i || wr_error_i) && job_open_q &&
      (phase_o inside {PHASE_CLEAR, PHASE_HIST, PHASE_PREFIX, PHASE_SCATTER, PHASE_DRAIN,
                       PHASE_SETTLE, PHASE_META});
  assign abort_taken = abort_request_i && running_q && job_open_q;

  // Count the cycles since the later of the abort and the last busy cycle
  // The abort request is a cycle old, so its count starts at one.
  always_comb begin
    if (!units_idle_i || error_taken) begin
      since_next = '0;
    end else if (abort_taken) begin
      since_next = SINCE_W'(1);
    end else if (since_q != '1) begin
      since_next = since_q + 1'b1;
    end else begin
      since_next = since_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      abort_asked_q <= 1'b0;
      since_q <= '0;
    end else begin
      waiting_q <= (waiting_q || error_taken || abort_taken) && !cpl_push_o;
      abort_asked_q <= (abort_asked_q || abort_taken) && !cpl_push_o;
      since_q <= since_next;
    end
  end

  // Note a ring read that waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_held_q <= 1'b0;
    end else begin
      read_held_q <= ring_read_o && !ring_grant_i;
    end
  end

  // Remember the clear pulses of the clear phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_clear_q <= 1'b0;
      hist_cleared_q <= 1'b0;
      fill_cleared_q <= 1'b0;
    end else begin
      in_clear_q <= (phase_o == PHASE_CLEAR);
      hist_cleared_q <= (phase_o == PHASE_CLEAR) && (hist_cleared_q || hist_clear_done_i);
      fill_cleared_q <= (phase_o == PHASE_CLEAR) && (fill_cleared_q || fill_clear_done_i);
    end
  end

  assign clear_left = in_clear_q && !(phase_o inside {PHASE_CLEAR, PHASE_ABORT});

  // Mark the first cycle of a fetch, the only one in which busy_q and abortable_q differ
  logic fetch_start;
  assign fetch_start = phase_start_q && (phase_o == PHASE_FETCH);

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model the ring, the completion queue and the register file
  // The ring holds a read off only in the cycle of a submit, and no ABORT
  // write can complete in that cycle, because the submit's own write still
  // holds the write channel.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CtrlEnvGrantOnRead_M : assume (!ring_grant_i || ring_read_o);
      CtrlEnvGrantWait_M : assume (!read_held_q || ring_grant_i);
      CtrlEnvRoomKept_M : assume (!job_open_q || cpl_room_i);
      CtrlEnvAbortNotHeld_M : assume (!abort_request_i || !read_held_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CtrlTakeOne_A : assert (!ring_grant_i || !job_open_q);
      CtrlPostOne_A : assert (!cpl_push_o || job_open_q);
      CtrlClearBoth_A : assert (!clear_left || (hist_cleared_q && fill_cleared_q));
      CtrlAbortBound_A : assert (!waiting_q || since_q < SINCE_W'(ABORT_BOUND));
      CtrlAbortedAsked_A :
      assert (!cpl_push_o || cpl_o.status != STATUS_ABORTED || abort_asked_q || abort_taken);
      CtrlAbortableBusy_A : assert (abortable_q == (busy_q && !fetch_start));
      CtrlAbortableDiffers_C : cover (abortable_q != busy_q);
    end
  end
`else
  `LHJ_ASSERT(CtrlEnvGrantOnRead_M, ring_grant_i |-> ring_read_o)
  `LHJ_ASSERT(CtrlEnvGrantWait_M, read_held_q |-> ring_grant_i)
  `LHJ_ASSERT(CtrlEnvRoomKept_M, job_open_q |-> cpl_room_i)
  `LHJ_ASSERT(CtrlEnvAbortNotHeld_M, abort_request_i |-> !read_held_q)
  `LHJ_ASSERT(CtrlTakeOne_A, ring_grant_i |-> !job_open_q)
  `LHJ_ASSERT(CtrlPostOne_A, cpl_push_o |-> job_open_q)
  `LHJ_ASSERT(CtrlClearBoth_A, clear_left |-> hist_cleared_q && fill_cleared_q)
  `LHJ_ASSERT(CtrlAbortBound_A, waiting_q |-> since_q < SINCE_W'(ABORT_BOUND))
  `LHJ_ASSERT(CtrlAbortedAsked_A,
              cpl_push_o && cpl_o.status == STATUS_ABORTED |-> abort_asked_q || abort_taken)
  `LHJ_ASSERT(CtrlAbortableBusy_A, abortable_q == (busy_q && !fetch_start))
`endif

endmodule

bind lhj_ctrl_seq lhj_ctrl_seq_props u_ctrl_seq_props (.*);

`ifdef FORMAL

module lhj_ctrl_seq_formal
  import lhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONTIGUOUS
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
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
    input logic                                   wr_error_i
);

  lhj_ctrl_seq #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .abort_request_i    (abort_request_i),
      .ring_empty_i       (ring_empty_i),
      .ring_read_o        (),
      .ring_grant_i       (ring_grant_i),
      .ring_desc_i        (ring_desc_i),
      .cpl_room_i         (cpl_room_i),
      .cpl_push_o         (),
      .cpl_o              (),
      .cfg_o              (),
      .phase_o            (),
      .phase_start_o      (),
      .abort_o            (),
      .busy_o             (),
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

`endif
