// Closed-page queue properties

`include "lhj_assert.svh"

module lhj_meta_page_props
  import lhj_pkg::*;
#(
    parameter  int unsigned CLOSE_DEPTH   = 16,
    parameter  int unsigned CLOSE_BOUND   = 8,
    localparam int unsigned CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     close_valid_i,
    input logic                     close_ready_o,
    input logic [CLOSE_COUNT_W-1:0] close_count
);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CloseNeverRefused_A : assert (!close_valid_i || close_ready_o);
      CloseQueueBound_A : assert (32'(close_count) <= CLOSE_BOUND);
`ifdef LHJ_META_PAGE_REACH
      CloseQueueHalf_C : cover (32'(close_count) >= CLOSE_DEPTH / 2);
`endif
    end
  end
`else
  `LHJ_ASSERT(CloseNeverRefused_A, close_valid_i |-> close_ready_o)
  `LHJ_ASSERT(CloseQueueBound_A, 32'(close_count) <= CLOSE_BOUND)
`endif

endmodule

bind lhj_meta_page lhj_meta_page_props #(.CLOSE_DEPTH(CLOSE_DEPTH)) u_meta_page_props (.*);

`ifdef FORMAL

// Flush and hist as the top level connects them
// Flush holds at most eight staged entries, lines and page writes together. A line enters only
// while the hold is low and flush has room. A page write enters only while flush has room and no
// line is presented. Hist closes at most one page for each staged line, at any time after the line
// entered, and flush may end any number of staged entries that have their address, in any order.
module lhj_meta_page_formal
  import lhj_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              fill_valid_i,
    input logic              go_i,
    input logic              closes_i,
    input logic        [3:0] retire_lines_i,
    input logic        [3:0] retire_page_writes_i,
    input page_close_t       close_i,
    input logic        [2:0] page_size_i
);

  localparam int unsigned STAGE_DEPTH = 8;
  localparam int unsigned STAGE_COUNT_W = 5;

  logic     [STAGE_COUNT_W-1:0] waiting_q;
  logic     [STAGE_COUNT_W-1:0] addressed_q;
  logic     [STAGE_COUNT_W-1:0] page_writes_q;
  logic     [STAGE_COUNT_W-1:0] staged;
  logic                         stalled_q;
  logic                         started_q = 1'b0;

  job_cfg_t                     cfg;
  logic                         hold;
  logic                         flush_ready;
  logic                         presented;
  logic                         line_fire;
  logic                         write_valid;
  logic                         write_ready;
  logic                         write_fire;
  logic                         go;
  logic                         close_valid;
  logic     [STAGE_COUNT_W-1:0] retire_lines;
  logic     [STAGE_COUNT_W-1:0] retire_page_writes;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  always_comb begin
    cfg = '0;
    cfg.page_size = page_size_e'(page_size_i);
  end

  assign staged = waiting_q + addressed_q + page_writes_q;
  assign flush_ready = staged < STAGE_COUNT_W'(STAGE_DEPTH);
  assign presented = fill_valid_i && !hold;
  assign line_fire = presented && flush_ready;
  assign write_ready = flush_ready && !presented;
  assign write_fire = write_valid && write_ready;
  assign go = go_i && (waiting_q != '0);
  assign close_valid = go && closes_i;
  assign retire_lines = (STAGE_COUNT_W'(retire_lines_i) > addressed_q) ? addressed_q
      : STAGE_COUNT_W'(retire_lines_i);
  assign retire_page_writes = (STAGE_COUNT_W'(retire_page_writes_i) > page_writes_q) ? page_writes_q
      : STAGE_COUNT_W'(retire_page_writes_i);

  // Count staged entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      addressed_q <= '0;
      page_writes_q <= '0;
      stalled_q <= 1'b0;
    end else begin
      waiting_q <= waiting_q + STAGE_COUNT_W'(line_fire) - STAGE_COUNT_W'(go);
      addressed_q <= addressed_q + STAGE_COUNT_W'(go) - retire_lines;
      page_writes_q <= page_writes_q + STAGE_COUNT_W'(write_fire) - retire_page_writes;
      stalled_q <= fill_valid_i && !(flush_ready && !hold);
    end
  end

  // Fill keeps a line valid until it is taken
  always_comb begin
    if (started_q && rst_ni && stalled_q) MetaPageEnvLineKept_M : assume (fill_valid_i);
  end

  lhj_meta_page u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .phase_i          (PHASE_SCATTER),
      .phase_start_i    (1'b0),
      .abort_i          (1'b0),
      .done_o           (),
      .idle_o           (),
      .state_req_valid_o(),
      .state_req_ready_i(1'b0),
      .state_req_part_o (),
      .state_rsp_valid_i(1'b0),
      .state_rsp_ready_o(),
      .state_rsp_i      ('0),
      .close_valid_i    (close_valid),
      .close_ready_o    (),
      .close_i          (close_i),
      .line_valid_i     (fill_valid_i),
      .line_ready_i     (flush_ready),
      .hold_lines_o     (hold),
      .meta_wr_valid_o  (write_valid),
      .meta_wr_ready_i  (write_ready),
      .meta_wr_o        (),
      .writes_idle_i    (staged == '0)
  );

  // Flush never holds more than its staging ring
  always_ff @(posedge clk_i) begin
    if (rst_ni) FlushStageBound_A : assert (staged <= STAGE_COUNT_W'(STAGE_DEPTH));
  end

endmodule

`endif
