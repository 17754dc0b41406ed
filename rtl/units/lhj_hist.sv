// Counters, offsets and cursors

`include "lhj_assert.svh"

module lhj_hist
  import lhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONTIGUOUS,
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    // verilator lint_off UNUSEDSIGNAL
    // Only the partition bits, tuple size, page size and output address are used here.
    input  job_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  phase_e   phase_i,
    input  logic     phase_start_i,
    input  logic     abort_i,
    output logic     clear_done_o,
    output logic     count_done_o,
    output logic     prefix_done_o,
    output logic     idle_o,

    // Beats with partitions, histogram pass or paged scatter pass
    input  logic       part_valid_i,
    output logic       part_ready_o,
    input  part_beat_t part_i,

    // Beats to fill, paged build
    output logic       fill_beat_valid_o,
    input  logic       fill_beat_ready_i,
    output part_beat_t fill_beat_o,

    // First fill slots to fill
    output logic       slot_init_valid_o,
    input  logic       slot_init_ready_i,
    output slot_init_t slot_init_o,

    // Line addresses for flush
    input  logic                   addr_req_valid_i,
    output logic                   addr_req_ready_o,
    input  addr_req_t              addr_req_i,
    output logic                   addr_rsp_valid_o,
    input  logic                   addr_rsp_ready_i,
    output logic      [ADDR_W-1:0] addr_rsp_o,
    output logic      [ SLOTS-1:0] addr_rsp_keep_o,

    // End offsets for meta
    input  logic              meta_req_valid_i,
    output logic              meta_req_ready_o,
    input  logic [PART_W-1:0] meta_req_part_i,
    output logic              meta_rsp_valid_o,
    input  logic              meta_rsp_ready_i,
    output logic [ LEN_W-1:0] meta_rsp_offset_o,

    // Page chains for meta, paged build
    input  logic                      state_req_valid_i,
    output logic                      state_req_ready_o,
    input  logic         [PART_W-1:0] state_req_part_i,
    output logic                      state_rsp_valid_o,
    input  logic                      state_rsp_ready_i,
    output page_report_t              state_rsp_o,

    // Closed pages to meta, paged build
    output logic        close_valid_o,
    input  logic        close_ready_i,
    output page_close_t close_o,

    // Free-page ring, paged build
    input  logic                     page_push_i,
    input  page_t                    page_push_page_i,
    input  logic                     page_discard_i,
    output logic                     page_dropped_o,
    output logic  [PAGE_COUNT_W-1:0] page_count_o,
    output logic                     page_head_valid_o,
    output page_t                    page_head_o,
    output logic                     page_mismatch_o
);

  logic drop;
  logic meta_enable;
  logic clear_done_q;
  logic units_idle;

  // Decode the phase
  assign drop = (phase_i == PHASE_ABORT);
  assign meta_enable = (phase_i == PHASE_META);

  // Count, prefix and cursors in the contiguous build
  if (BUILD == BUILD_CONTIGUOUS) begin : gen_contiguous
    localparam int unsigned ROWS = (1 << PARTITION_BITS_MAX) / BANKS;
    localparam int unsigned ROW_W = $clog2(ROWS);
    localparam int unsigned AMOUNT_W = 4;

    logic                                       addr_enable;
    logic          [  PART_W-1:0]               last_part;

    // Clear walk
    logic                                       clearing_q;
    logic          [   ROW_W-1:0]               clear_row_q;

    // Units
    logic          [   BANKS-1:0]               increment_valid;
    logic          [   BANKS-1:0][   ROW_W-1:0] increment_row;
    logic          [   BANKS-1:0][AMOUNT_W-1:0] increment_amount;
    logic                                       count_idle;
    logic                                       prefix_read;
    logic          [  PART_W-1:0]               prefix_read_part;
    logic                                       prefix_write;
    logic          [  PART_W-1:0]               prefix_write_part;
    cursor_entry_t                              prefix_entry;
    logic                                       prefix_idle;
    logic                                       cursor_valid;
    logic          [  PART_W-1:0]               cursor_part;
    logic          [AMOUNT_W-1:0]               cursor_amount;
    logic                                       cursor_write;
    logic                                       cursor_idle;

    // Banks
    logic          [  BANK_W-1:0]               cursor_bank;
    logic          [  BANK_W-1:0]               prefix_read_bank;
    logic          [  BANK_W-1:0]               prefix_write_bank;
    logic          [   BANKS-1:0]               cursor_hit;
    logic          [   BANKS-1:0]               bank_busy;
    logic          [   BANKS-1:0]               bank_rmw_valid;
    logic          [   BANKS-1:0]               bank_base_valid;
    cursor_entry_t [   BANKS-1:0]               bank_base;
    logic          [   BANKS-1:0][   LEN_W-1:0] bank_next;
    cursor_entry_t [   BANKS-1:0]               bank_rdata;
    logic          [   BANKS-1:0][   LEN_W-1:0] bank_count;

    assign addr_enable = phase_i inside {PHASE_SCATTER, PHASE_DRAIN, PHASE_SETTLE};
    assign last_part   = ~(PART_W'('1) << cfg_i.part_bits);

    // Zero one row of every bank per cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clearing_q   <= 1'b0;
        clear_row_q  <= '0;
        clear_done_q <= 1'b0;
      end else if (abort_i) begin
        clearing_q   <= 1'b0;
        clear_row_q  <= '0;
        clear_done_q <= 1'b0;
      end else begin
        clear_done_q <= 1'b0;
        if (phase_start_i && phase_i == PHASE_CLEAR) begin
          clearing_q  <= 1'b1;
          clear_row_q <= '0;
        end else if (clearing_q) begin
          clear_row_q <= clear_row_q + 1'b1;
          if (clear_row_q == ROW_W'(last_part >> BANK_W)) begin
            clearing_q   <= 1'b0;
            clear_done_q <= 1'b1;
          end
        end
      end
    end

    // Count tuples per partition
    lhj_hist_count #(
        .ROW_W   (ROW_W),
        .AMOUNT_W(AMOUNT_W)
    ) u_count (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .clear_i           (abort_i),
        .drop_i            (drop),
        .part_valid_i      (part_valid_i),
        .part_ready_o      (part_ready_o),
        .part_i            (part_i),
        .increment_valid_o (increment_valid),
        .increment_row_o   (increment_row),
        .increment_amount_o(increment_amount),
        .banks_busy_i      (|bank_busy),
        .done_o            (count_done_o),
        .idle_o            (count_idle)
    );

    // Turn counts into start offsets
    lhj_hist_prefix #(
        .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
    ) u_prefix (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          (abort_i),
        .start_i          (phase_start_i && phase_i == PHASE_PREFIX),
        .last_part_i      (last_part),
        .tuple_size_i     (cfg_i.tuple_size),
        .read_o           (prefix_read),
        .read_part_o      (prefix_read_part),
        .count_i          (bank_count),
        .write_o          (prefix_write),
        .write_part_o     (prefix_write_part),
        .write_entry_o    (prefix_entry),
        .slot_init_valid_o(slot_init_valid_o),
        .slot_init_ready_i(slot_init_ready_i),
        .slot_init_o      (slot_init_o),
        .done_o           (prefix_done_o),
        .idle_o           (prefix_idle)
    );

    // Serve line addresses and end offsets
    lhj_hist_cursor #(
        .AMOUNT_W(AMOUNT_W)
    ) u_cursor (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          (abort_i),
        .drop_i           (drop),
        .addr_enable_i    (addr_enable),
        .meta_enable_i    (meta_enable),
        .out_line_i       (cfg_i.out_addr[ADDR_W-1:LINE_ADDR_LSB]),
        .tuple_size_i     (cfg_i.tuple_size),
        .addr_req_valid_i (addr_req_valid_i),
        .addr_req_ready_o (addr_req_ready_o),
        .addr_req_i       (addr_req_i),
        .addr_rsp_valid_o (addr_rsp_valid_o),
        .addr_rsp_ready_i (addr_rsp_ready_i),
        .addr_rsp_o       (addr_rsp_o),
        .addr_rsp_keep_o  (addr_rsp_keep_o),
        .meta_req_valid_i (meta_req_valid_i),
        .meta_req_ready_o (meta_req_ready_o),
        .meta_req_part_i  (meta_req_part_i),
        .meta_rsp_valid_o (meta_rsp_valid_o),
        .meta_rsp_ready_i (meta_rsp_ready_i),
        .meta_rsp_offset_o(meta_rsp_offset_o),
        .rmw_valid_o      (cursor_valid),
        .rmw_part_o       (cursor_part),
        .rmw_bank_o       (cursor_bank),
        .rmw_amount_o     (cursor_amount),
        .rmw_write_o      (cursor_write),
        .base_i           (bank_base),
        .next_i           (bank_next),
        .idle_o           (cursor_idle)
    );

    // Steer each user to its bank
    assign prefix_read_bank  = part_bank(prefix_read_part);
    assign prefix_write_bank = part_bank(prefix_write_part);

    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
      logic prefix_read_hit;
      logic prefix_write_hit;

      assign cursor_hit[bank] = cursor_valid && (cursor_bank == BANK_W'(bank));
      assign prefix_read_hit = prefix_read && (prefix_read_bank == BANK_W'(bank));
      assign prefix_write_hit = prefix_write && (prefix_write_bank == BANK_W'(bank));
      assign bank_rmw_valid[bank] = increment_valid[bank] || cursor_hit[bank];
      assign bank_count[bank] = bank_rdata[bank].cursor;

      lhj_hist_bank #(
          .ROWS    (ROWS),
          .AMOUNT_W(AMOUNT_W)
      ) u_bank (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .clear_i(abort_i),
          .rmw_valid_i(bank_rmw_valid[bank]),
          .rmw_row_i(increment_valid[bank] ? increment_row[bank] : ROW_W'(cursor_part >> BANK_W)),
          .rmw_amount_i(increment_valid[bank] ? increment_amount[bank] : cursor_amount),
          .rmw_write_i(increment_valid[bank] || cursor_write),
          .rmw_bound_i(!increment_valid[bank]),
          .rmw_valid_o(bank_base_valid[bank]),
          .rmw_base_o(bank_base[bank]),
          .rmw_next_o(bank_next[bank]),
          .busy_o(bank_busy[bank]),
          .read_i(prefix_read_hit),
          .raddr_i(ROW_W'(prefix_read_part >> BANK_W)),
          .rdata_o(bank_rdata[bank]),
          .write_i(clearing_q || prefix_write_hit),
          .waddr_i(clearing_q ? clear_row_q : ROW_W'(prefix_write_part >> BANK_W)),
          .wdata_i(clearing_q ? '0 : prefix_entry)
      );
    end

    // Tie off the page ports
    assign fill_beat_valid_o = 1'b0;
    assign fill_beat_o = '0;
    assign state_req_ready_o = 1'b1;
    assign state_rsp_valid_o = 1'b0;
    assign state_rsp_o = '0;
    assign close_valid_o = 1'b0;
    assign close_o = '0;
    assign page_dropped_o = 1'b0;
    assign page_count_o = '0;
    assign page_head_valid_o = 1'b0;
    assign page_head_o = '0;
    assign page_mismatch_o = 1'b0;

    logic unused_page_inputs;
    assign unused_page_inputs = ^{fill_beat_ready_i, state_req_valid_i, state_req_part_i,
                                  state_rsp_ready_i, close_ready_i, page_push_i, page_push_page_i,
                                  page_discard_i};

    assign units_idle = !clearing_q && count_idle && prefix_idle && cursor_idle
        && (bank_busy == '0);

    `LHJ_ASSERT(OneRmwUser_A, (increment_valid & cursor_hit) == '0)
    `LHJ_ASSERT(OneWriteUser_A, !(clearing_q && prefix_write))
    `LHJ_ASSERT(CountOnlyInHist_A,
                increment_valid != '0 |-> phase_i inside {PHASE_HIST, PHASE_ABORT})
    `LHJ_ASSERT(RowsNeeded_A, clearing_q |-> 32'(last_part) < (1 << PARTITION_BITS_MAX))
    `LHJ_ASSERT(OneCursorBank_A, phase_i != PHASE_HIST |-> $onehot0(bank_base_valid))
  end else begin : gen_paged
    localparam int unsigned FILL_QUEUE_DEPTH = 2;
    localparam int unsigned FILL_QUEUE_COUNT_W = $clog2(FILL_QUEUE_DEPTH + 1);

    // Free-page ring, page chains and closed pages
    logic ring_take;
    logic page_idle;
    logic [FILL_QUEUE_COUNT_W-1:0] fill_queue_count;

    // Pulse the clear a cycle after it starts, because the chains forget every page at once
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clear_done_q <= 1'b0;
      end else if (abort_i) begin
        clear_done_q <= 1'b0;
      end else begin
        clear_done_q <= phase_start_i && (phase_i == PHASE_CLEAR);
      end
    end

    // Queue the beats of the pass into fill
    lhj_fifo #(
        .data_t(part_beat_t),
        .DEPTH (FILL_QUEUE_DEPTH)
    ) u_fill_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (abort_i),
        .in_valid_i (part_valid_i),
        .in_ready_o (part_ready_o),
        .in_data_i  (part_i),
        .out_valid_o(fill_beat_valid_o),
        .out_ready_i(fill_beat_ready_i),
        .out_data_o (fill_beat_o),
        .count_o    (fill_queue_count)
    );

    lhj_hist_page_ring u_ring (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (page_push_i),
        .push_page_i (page_push_page_i),
        .dropped_o   (page_dropped_o),
        .discard_i   (page_discard_i),
        .head_valid_o(page_head_valid_o),
        .head_o      (page_head_o),
        .take_i      (ring_take),
        .count_o     (page_count_o)
    );

    lhj_hist_page #(
        .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
    ) u_page (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          (abort_i || (phase_start_i && phase_i == PHASE_CLEAR)),
        .drop_i           (drop),
        .addr_enable_i    (phase_i inside {PHASE_SCATTER, PHASE_DRAIN, PHASE_SETTLE}),
        .meta_enable_i    (meta_enable),
        .page_size_i      (cfg_i.page_size),
        .tuple_size_i     (cfg_i.tuple_size),
        .addr_req_valid_i (addr_req_valid_i),
        .addr_req_ready_o (addr_req_ready_o),
        .addr_req_i       (addr_req_i),
        .addr_rsp_valid_o (addr_rsp_valid_o),
        .addr_rsp_ready_i (addr_rsp_ready_i),
        .addr_rsp_o       (addr_rsp_o),
        .state_req_valid_i(state_req_valid_i),
        .state_req_ready_o(state_req_ready_o),
        .state_req_part_i (state_req_part_i),
        .state_rsp_valid_o(state_rsp_valid_o),
        .state_rsp_ready_i(state_rsp_ready_i),
        .state_rsp_o      (state_rsp_o),
        .head_valid_i     (page_head_valid_o),
        .head_i           (page_head_o),
        .take_o           (ring_take),
        .close_valid_o    (close_valid_o),
        .close_ready_i    (close_ready_i),
        .close_o          (close_o),
        .mismatch_o       (page_mismatch_o),
        .idle_o           (page_idle)
    );

    // Keep every slot of a page line
    assign addr_rsp_keep_o = '1;

    // Tie off the counting pass, the prefix and the end offsets
    assign count_done_o = 1'b0;
    assign prefix_done_o = 1'b0;
    assign slot_init_valid_o = 1'b0;
    assign slot_init_o = '0;
    assign meta_req_ready_o = 1'b1;
    assign meta_rsp_valid_o = 1'b0;
    assign meta_rsp_offset_o = '0;

    logic unused_count_inputs;
    assign unused_count_inputs = ^{slot_init_ready_i, meta_req_valid_i, meta_req_part_i,
                                   meta_rsp_ready_i};

    assign units_idle = page_idle && (fill_queue_count == '0);

    `LHJ_ASSERT(OnlyInScatter_A, part_valid_i |-> phase_i inside {PHASE_SCATTER, PHASE_ABORT})
    `LHJ_ASSERT(NoOffsetRequest_A, !meta_req_valid_i)
  end

  assign clear_done_o = clear_done_q;
  assign idle_o = !clear_done_q && units_idle;

  `LHJ_ASSERT(ClearDonePulse_A, clear_done_q |=> !clear_done_q)

  // Check parameters
  if (PARTITION_BITS_MAX < 4 || PARTITION_BITS_MAX > PART_BITS_LIMIT) begin : gen_bits_check
    $fatal(1, "lhj_hist: PARTITION_BITS_MAX must be 4 to PART_BITS_LIMIT");
  end

endmodule
