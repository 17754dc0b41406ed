// Head bank properties

`include "lhj_assert.svh"

module lhj_bp_build_bank_props
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
  import lhj_bp_build_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = HEAD_QUEUE_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      clear_i,
    input logic [TABLE_NUMBER_W-1:0] table_number_i,
    input logic                      idle_o,

    input logic         [LANES-1:0] update_valid_i,
    input head_update_t [LANES-1:0] update_i,
    input logic                     update_ready_o,

    input logic        head_valid_o,
    input head_req_t   head_req_o,
    input head_entry_t head_rdata_i,

    input logic       link_valid_o,
    input node_link_t link_o
);

  // Queue, read, flight and write stages, and one spare
  localparam int unsigned PENDING_MAX = QUEUE_DEPTH + 3;
  localparam int unsigned PENDING_W = $clog2(PENDING_MAX + 2);
  localparam int unsigned LANE_INDEX_W = $clog2(LANES);

  logic [HEAD_ROW_W-1:0] watched_row;
  logic [TABLE_NUMBER_W-1:0] number_q;
  logic number_changed;
  logic [LANES-1:0] push_row;
  logic [PENDING_W-1:0] push_count;
  logic [PENDING_W-1:0] pending_q;
  logic write_row;
  logic read_row;
  head_entry_t committed_q;
  head_entry_t visible;
  head_entry_t expected;

  logic watch_arm;
  logic [LANE_INDEX_W-1:0] watch_lane;
  logic [PENDING_W-1:0] watch_before;
  logic watch_start;
  logic watch_q;
  logic [PENDING_W-1:0] ahead_q;
  head_update_t watched_q;
  logic watch_due;
  logic link_due_q;
  node_link_t link_expected_q;

  // Choose the row and the update to follow
  // The proof lets the solver choose both. The simulation follows the row of
  // the first update after each change of table number, when every row is
  // empty, and then every update of that row in turn.
`ifdef FORMAL
  logic [HEAD_ROW_W-1:0] row_choice;
  logic [HEAD_ROW_W-1:0] watched_row_q;
  logic watch_choice;
  logic [LANE_INDEX_W-1:0] lane_choice;
  logic [LANE_INDEX_W-1:0] lane_choice_q;

  // Register the lane choice
  // An undriven choice reaches every reader as a separate undefined value, so
  // a choice read in several places is taken through a register.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) watched_row_q <= row_choice;
    lane_choice_q <= lane_choice;
  end

  assign watched_row = watched_row_q;
  assign watch_arm = watch_choice;
  assign watch_lane = lane_choice_q;
`else
  logic [HEAD_ROW_W-1:0] watched_row_q;
  logic row_open_q;
  logic [LANE_INDEX_W-1:0] first_lane;

  always_comb begin
    first_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (update_valid_i[lane]) first_lane = LANE_INDEX_W'(lane);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_open_q <= 1'b1;
      watched_row_q <= '0;
    end else if (number_changed) begin
      row_open_q <= 1'b1;
    end else if (row_open_q && update_ready_o && !clear_i && (update_valid_i != '0)) begin
      row_open_q <= 1'b0;
      watched_row_q <= update_i[first_lane].row;
    end
  end

  assign watched_row = (row_open_q && (update_valid_i != '0)) ? update_i[first_lane].row :
      watched_row_q;
  assign watch_arm = 1'b1;
  assign watch_lane = first_lane;
`endif

  // Note a new table number, under which every row reads as empty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_q <= '0;
    end else begin
      number_q <= table_number_i;
    end
  end

  assign number_changed = (table_number_i != number_q);

  // Count the updates of the row that are taken and not yet written
  always_comb begin
    push_count = '0;
    watch_before = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      push_row[lane] = update_valid_i[lane] && update_ready_o && !clear_i &&
          (update_i[lane].row == watched_row);
      watch_before = watch_before + PENDING_W'(push_row[lane] && (LANE_INDEX_W'(lane) < watch_lane));
      push_count = push_count + PENDING_W'(push_row[lane]);
    end
  end

  assign write_row = head_valid_o && head_req_o.write && (head_req_o.row == watched_row);
  assign read_row = head_valid_o && !head_req_o.write && (head_req_o.row == watched_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (clear_i) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + push_count - PENDING_W'(write_row);
    end
  end

  // Keep the entry last written to the row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else if (write_row) begin
      committed_q <= head_req_o.entry;
    end else if (number_changed) begin
      committed_q <= '0;
    end
  end

  assign visible = (committed_q.number == table_number_i) ? committed_q : '0;

  // Follow one update of the row from the queue to its write
  assign watch_start = watch_arm && !watch_q && update_valid_i[watch_lane] && update_ready_o &&
      !clear_i && (update_i[watch_lane].row == watched_row);
  assign watch_due = watch_q && write_row && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
      ahead_q <= '0;
    end else if (clear_i || watch_due) begin
      watch_q <= 1'b0;
    end else if (watch_start) begin
      watch_q <= 1'b1;
      ahead_q <= pending_q + watch_before - PENDING_W'(write_row);
    end else if (watch_q && write_row) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_start) watched_q <= update_i[watch_lane];
  end

  // Merge the followed update into the row's current entry
  always_comb begin
    expected.number = table_number_i;
    expected.flag = visible.flag || watched_q.tail;
    expected.has_node = visible.has_node || watched_q.has_node;
    expected.node = watched_q.has_node ? watched_q.newest : visible.node;
  end

  // Expect the link of its oldest node one cycle after the write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_due_q <= 1'b0;
    end else begin
      link_due_q <= watch_due && watched_q.has_node && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_due) begin
      link_expected_q.node <= watched_q.first;
      link_expected_q.link <= visible.has_node ? visible.node : watched_q.first;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;
  logic write_row_q;
  logic [1:0] read_row_q;
  head_entry_t [1:0] read_entry_q;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model the head RAM for the followed row
  // A read returns two cycles later the entry held when it was issued, so a
  // write in between is not seen and the bank must forward it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q <= '0;
    end else begin
      read_row_q <= {read_row_q[0], read_row};
    end
  end

  always_ff @(posedge clk_i) begin
    read_entry_q <= {read_entry_q[0], committed_q};
  end

  // Note a write of the row in the cycle before, which the next write of it
  // can only see through the forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_row_q <= 1'b0;
    end else begin
      write_row_q <= write_row;
    end
  end

  always_comb begin
    if (rst_ni && read_row_q[1]) begin
      BankEnvRamRow_M : assume (head_rdata_i == read_entry_q[1]);
    end
  end

  // Model the build unit and the sequencer
  // Table numbers start at 1, and a round changes the number only while the
  // bank is idle.
  always_comb begin
    if (rst_ni) begin
      BankEnvNumber_M : assume (table_number_i != '0);
      BankEnvNumberIdle_M : assume (!number_changed || idle_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      BankPendingBound_A : assert (pending_q <= PENDING_W'(PENDING_MAX));
      BankNoStrayWrite_A : assert (!write_row || pending_q != '0);
      BankIdleEmpty_A : assert (!idle_o || pending_q == '0);
      BankWatchAhead_A : assert (!watch_q || ahead_q < pending_q);
      BankWriteMerge_A : assert (!watch_due || head_req_o.entry == expected);
      BankLink_A : assert (!link_due_q || (link_valid_o && link_o == link_expected_q));
      BankForwarded_C : cover (watch_due && write_row_q);
    end
  end
`else
  `LHJ_ASSERT(BankPendingBound_A, pending_q <= PENDING_W'(PENDING_MAX))
  `LHJ_ASSERT(BankNoStrayWrite_A, write_row |-> pending_q != '0)
  `LHJ_ASSERT(BankIdleEmpty_A, idle_o |-> pending_q == '0)
  `LHJ_ASSERT(BankWatchAhead_A, watch_q |-> ahead_q < pending_q)
  `LHJ_ASSERT(BankWriteMerge_A, watch_due |-> head_req_o.entry == expected)
  `LHJ_ASSERT(BankLink_A, link_due_q |-> link_valid_o && link_o == link_expected_q)
  `LHJ_ASSERT(BankNumberIdle_A, number_changed |-> idle_o)
`endif

endmodule

bind lhj_bp_build_bank lhj_bp_build_bank_props #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_bank_props (.*);

`ifdef FORMAL

module lhj_bp_build_bank_formal
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
  import lhj_bp_build_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned ROW_BITS    = 1,
    parameter int unsigned NODE_BITS   = 2
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   clear_i,
    input logic [TABLE_NUMBER_W-1:0]              table_number_i,
    input logic [         LANES-1:0]              update_valid_i,
    input logic [         LANES-1:0][ ROW_BITS-1:0] update_row_i,
    input logic [         LANES-1:0]              update_has_node_i,
    input logic [         LANES-1:0]              update_tail_i,
    input logic [         LANES-1:0][NODE_BITS-1:0] update_first_i,
    input logic [         LANES-1:0][NODE_BITS-1:0] update_newest_i,
    input head_entry_t                            head_rdata_i
);

  head_update_t [LANES-1:0] update;

  // Narrow the rows and node numbers
  // The bank only compares rows and moves node numbers, so a few values of
  // each tell every case apart and keep the state small.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      update[lane].row = HEAD_ROW_W'(update_row_i[lane]);
      update[lane].has_node = update_has_node_i[lane];
      update[lane].tail = update_tail_i[lane];
      update[lane].first = NODE_W'(update_first_i[lane]);
      update[lane].newest = NODE_W'(update_newest_i[lane]);
    end
  end

  lhj_bp_build_bank #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .table_number_i(table_number_i),
      .idle_o        (),
      .update_valid_i(update_valid_i),
      .update_i      (update),
      .update_ready_o(),
      .head_valid_o  (),
      .head_req_o    (),
      .head_rdata_i  (head_rdata_i),
      .link_valid_o  (),
      .link_o        ()
  );

endmodule

`endif
