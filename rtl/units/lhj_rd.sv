// Read manager

`include "lhj_assert.svh"

module lhj_rd
  import lhj_pkg::*;
#(
    // Body bursts use IDs 0 to BODY_SLOTS-1, one reorder slot each
    parameter int unsigned BODY_SLOTS = RD_OUTSTANDING,
    // Take the stream as segments from the segment port instead of one pass
    // from the job configuration
    parameter bit SEGMENT_PORT = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    // In segment mode phase_start_i starts a stream, phase_i is ignored and
    // only the tuple size of cfg_i is used.
    // verilator lint_off UNUSEDSIGNAL
    input  job_cfg_t cfg_i,
    input  phase_e   phase_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     phase_start_i,
    input  logic     abort_i,
    output logic     error_o,
    output logic     idle_o,

    // Stream segments
    input  logic              segment_valid_i,
    output logic              segment_ready_o,
    input  logic [ADDR_W-1:0] segment_addr_i,
    input  logic [ LEN_W-1:0] segment_tuples_i,
    input  logic              segment_last_i,

    // Side burst outside the reorder buffer
    input  logic                 side_valid_i,
    output logic                 side_ready_o,
    input  logic [  RD_ID_W-1:0] side_id_i,
    input  logic [   ADDR_W-1:0] side_addr_i,
    input  logic [AXI_LEN_W-1:0] side_len_i,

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

    // Tuple beats
    output logic  beat_valid_o,
    input  logic  beat_ready_i,
    output beat_t beat_o
);

  localparam int unsigned OFFSET_W = $clog2(STRB_W);
  localparam int unsigned ROB_SLOT_W = $clog2(BODY_SLOTS);

  localparam int unsigned BEAT_INDEX_W = $clog2(RD_BURST_BEATS);
  localparam int unsigned ROB_ROWS = BODY_SLOTS * RD_BURST_BEATS;
  localparam int unsigned ROW_W = ROB_SLOT_W + BEAT_INDEX_W;
  localparam int unsigned SLOT_ENTRIES = 1 << ROB_SLOT_W;
  localparam int unsigned ROW_ENTRIES = 1 << ROW_W;
  localparam int unsigned LANE_COUNT_W = LEN_W + 3;
  localparam int unsigned BYTES_W = LANE_COUNT_W + $clog2(LANE_BYTES) + 1;
  localparam int unsigned COUNT_W = BYTES_W - OFFSET_W;

  // A credit is held for four cycles from issue to pop, so five entries (the
  // output register and four in the FIFO) keep one beat per cycle.
  localparam int unsigned OUT_DEPTH = 5;
  localparam int unsigned QUEUE_DEPTH = OUT_DEPTH - 1;

  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = 2;

  typedef struct packed {
    logic [LANES-1:0] lane_valid;
    logic [LANES-1:0] tuple_start;
    logic             last;
  } beat_meta_t;

  typedef struct packed {
    logic                produce;
    logic [OFFSET_W-1:0] offset;
    beat_meta_t          meta;
  } item_t;

  // Step a slot number, wrapping after the last body slot
  function automatic logic [ROB_SLOT_W-1:0] next_slot(logic [ROB_SLOT_W-1:0] slot);
    return (slot == ROB_SLOT_W'(BODY_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Pass control
  logic pass_start;
  logic stopping;
  logic abort_q;
  logic running_q;
  logic [1:0] tuple_log2_q;

  // Burst walk
  // The bound properties read the remaining burst beats.
  logic setup;
  // verilator lint_off UNUSEDSIGNAL
  logic [COUNT_W-1:0] ar_left;
  // verilator lint_on UNUSEDSIGNAL
  logic [ROB_SLOT_W-1:0] ar_slot;
  logic [BEAT_INDEX_W-1:0] ar_last_index;
  logic ar_load;

  // Segments waiting for the drain
  logic segment_waiting;
  logic [COUNT_W-1:0] segment_items;
  logic [COUNT_W-1:0] segment_reads;
  logic [OFFSET_W-1:0] segment_offset;
  logic [LANES-1:0] segment_last_lanes;
  logic segment_last;
  logic drain_load;
  logic [OFFSET_W-1:0] drain_offset_q;
  logic [LANES-1:0] last_lanes_q;
  logic drain_last_q;

  // Slot state
  logic [BODY_SLOTS-1:0] slot_busy_q;
  logic [BODY_SLOTS-1:0] slot_pending_q;
  logic [BODY_SLOTS-1:0][BEAT_INDEX_W-1:0] slot_len_q;
  logic [BODY_SLOTS-1:0][BEAT_INDEX_W-1:0] slot_arrived_q;
  logic [ROB_ROWS-1:0] row_valid_q;
  logic [SLOT_ENTRIES-1:0] slot_busy;
  logic [SLOT_ENTRIES-1:0][BEAT_INDEX_W-1:0] slot_len;
  logic [SLOT_ENTRIES-1:0][BEAT_INDEX_W-1:0] slot_arrived;
  logic [ROW_ENTRIES-1:0] row_valid;
  logic ar_slot_busy;

  // Data channel
  logic rready_q;
  logic r_accept;
  logic r_valid_q;
  logic [ROB_SLOT_W-1:0] r_slot_q;
  logic r_last_q;
  logic [DATA_W-1:0] r_data_q;
  logic rob_write;
  logic [ROW_W-1:0] write_row;

  // Drain
  logic [COUNT_W-1:0] items_left_q;
  logic [COUNT_W-1:0] reads_left_q;
  logic [ROB_SLOT_W-1:0] drain_slot_q;
  logic [BEAT_INDEX_W-1:0] drain_index_q;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] next_row;
  logic slot_last;
  logic next_ready;
  logic head_ready_q;
  logic first_item_q;
  logic odd_beat_q;
  logic needs_read;
  logic issue;
  logic read_issue;
  logic slot_done;
  item_t issue_item;
  logic [LANES-1:0] start_lanes;
  logic item1_valid_q;
  logic item2_valid_q;
  item_t item1_q;
  item_t item2_q;
  logic [DATA_W-1:0] rob_rdata;
  logic [DATA_W-1:0] previous_q;

  // Realigner and output
  logic rotate_valid;
  logic [DATA_W-1:0] rotate_data;
  beat_meta_t rotate_meta;
  beat_t out_beat;
  logic out_push;
  logic out_pop;
  logic out_load;
  logic bypass;
  logic queue_push;
  logic queue_room;
  logic queue_valid;
  logic queue_pop;
  beat_t queue_beat;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic beat_valid_q;
  beat_t beat_q;
  logic [OUT_COUNT_W-1:0] credit_q;

  if (SEGMENT_PORT) begin : gen_stream_start
    assign pass_start = phase_start_i && !abort_i;
  end else begin : gen_pass_start
    assign pass_start = phase_start_i && (phase_i inside {PHASE_HIST, PHASE_SCATTER}) &&
        (cfg_i.length != '0) && !abort_i;
  end
  assign stopping = abort_i || abort_q || error_o;

  // Track the pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q   <= 1'b0;
      running_q <= 1'b0;
    end else if (pass_start) begin
      abort_q   <= 1'b0;
      running_q <= 1'b1;
    end else if (stopping) begin
      abort_q   <= 1'b1;
      running_q <= 1'b0;
    end else begin
      if (out_pop && beat_o.last) running_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tuple_log2_q <= '0;
    end else if (pass_start) begin
      tuple_log2_q <= tuple_log2_lanes(cfg_i.tuple_size);
    end
  end

  // Read slot state through views padded to every slot number
  // Slot numbers past the last body slot read as free and empty, so no read
  // passes the end of an array. No burst or beat carries one of them
  // (BodyIdInsideSlots_A, RForBodySlot_A).
  assign slot_busy = SLOT_ENTRIES'(slot_busy_q);
  assign slot_len = (SLOT_ENTRIES * BEAT_INDEX_W)'(slot_len_q);
  assign slot_arrived = (SLOT_ENTRIES * BEAT_INDEX_W)'(slot_arrived_q);
  assign row_valid = ROW_ENTRIES'(row_valid_q);
  assign ar_slot_busy = slot_busy[ar_slot];

  // Walk the segments and present the bursts
  lhj_rd_walk #(
      .BODY_SLOTS  (BODY_SLOTS),
      .SEGMENT_PORT(SEGMENT_PORT)
  ) u_walk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .pass_start_i      (pass_start),
      .stopping_i        (stopping),
      .running_i         (running_q),
      .tuple_log2_i      (tuple_log2_q),
      .segment_valid_i   (segment_valid_i),
      .segment_ready_o   (segment_ready_o),
      .segment_addr_i    (segment_addr_i),
      .segment_tuples_i  (segment_tuples_i),
      .segment_last_i    (segment_last_i),
      .side_valid_i      (side_valid_i),
      .side_ready_o      (side_ready_o),
      .side_id_i         (side_id_i),
      .side_addr_i       (side_addr_i),
      .side_len_i        (side_len_i),
      .ar_slot_busy_i    (ar_slot_busy),
      .ar_load_o         (ar_load),
      .ar_slot_o         (ar_slot),
      .ar_last_index_o   (ar_last_index),
      .ar_left_o         (ar_left),
      .setup_o           (setup),
      .drain_valid_o     (segment_waiting),
      .drain_load_i      (drain_load),
      .drain_items_o     (segment_items),
      .drain_reads_o     (segment_reads),
      .drain_offset_o    (segment_offset),
      .drain_last_lanes_o(segment_last_lanes),
      .drain_last_o      (segment_last),
      .m_axi_arid_o      (m_axi_arid_o),
      .m_axi_araddr_o    (m_axi_araddr_o),
      .m_axi_arlen_o     (m_axi_arlen_o),
      .m_axi_arsize_o    (m_axi_arsize_o),
      .m_axi_arburst_o   (m_axi_arburst_o),
      .m_axi_arvalid_o   (m_axi_arvalid_o),
      .m_axi_arready_i   (m_axi_arready_i)
  );

  // Hold ready high out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = rready_q;
  assign r_accept = m_axi_rvalid_i && rready_q;
  assign error_o = r_accept && (m_axi_rresp_i != AXI_RESP_OKAY);

  // Register the data beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_slot_q  <= '0;
      r_last_q  <= 1'b0;
    end else begin
      r_valid_q <= r_accept;
      if (r_accept) begin
        r_slot_q <= ROB_SLOT_W'(m_axi_rid_i);
        r_last_q <= m_axi_rlast_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_accept) r_data_q <= m_axi_rdata_i;
  end

  // Beats that arrive after an abort are counted and dropped.
  assign write_row = {r_slot_q, slot_arrived[r_slot_q]};
  assign rob_write = r_valid_q && !stopping;

  // Update slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_pending_q <= '0;
      slot_len_q <= '0;
      slot_arrived_q <= '0;
    end else begin
      if (pass_start) begin
        slot_busy_q <= '0;
        slot_arrived_q <= '0;
      end else begin
        if (slot_done) slot_busy_q[drain_slot_q] <= 1'b0;
        if (ar_load) slot_busy_q[ar_slot] <= 1'b1;
        if (r_valid_q) begin
          slot_arrived_q[r_slot_q] <= r_last_q ? '0 : slot_arrived[r_slot_q] + 1'b1;
        end
      end

      if (ar_load) begin
        slot_pending_q[ar_slot] <= 1'b1;
        slot_len_q[ar_slot] <= ar_last_index;
      end
      if (r_valid_q && r_last_q) slot_pending_q[r_slot_q] <= 1'b0;
    end
  end

  // A row is read no earlier than the cycle after its write, because its valid
  // bit rises with the write, so the read-first collision of the RAM never shows.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
    end else if (pass_start || stopping) begin
      row_valid_q <= '0;
    end else begin
      if (read_issue) row_valid_q[read_row] <= 1'b0;
      if (rob_write) row_valid_q[write_row] <= 1'b1;
    end
  end

  // Reorder buffer
  lhj_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(ROB_ROWS)
  ) u_rob (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (read_issue),
      .raddr_i(read_row),
      .rdata_o(rob_rdata),
      .write_i(rob_write),
      .waddr_i(write_row),
      .wmask_i(1'b1),
      .wdata_i(r_data_q)
  );

  // A pass drains one item more than it has output beats. Item j reads memory
  // beat j (while beats remain) and emits output beat j-1 from beats j-1 and j,
  // so the rotator never has to emit two beats for one read.
  assign read_row = {drain_slot_q, drain_index_q};
  assign needs_read = (reads_left_q != '0);
  assign issue = (items_left_q != '0) && !stopping && (!needs_read || head_ready_q) &&
      (first_item_q || (credit_q != '0));
  assign read_issue = issue && needs_read;
  assign slot_last = (drain_index_q == slot_len[drain_slot_q]);
  assign slot_done = read_issue && slot_last;

  // Mark tuple starts
  always_comb begin
    unique case (tuple_log2_q)
      2'd0: start_lanes = 4'b1111;
      2'd1: start_lanes = 4'b0101;
      2'd2: start_lanes = 4'b0001;
      default: start_lanes = {3'b000, !odd_beat_q};
    endcase
  end

  // Describe the item
  always_comb begin
    logic segment_end;
    segment_end = (items_left_q == COUNT_W'(1));
    issue_item.produce = !first_item_q;
    issue_item.offset = drain_offset_q;
    issue_item.meta.last = segment_end && drain_last_q;
    issue_item.meta.lane_valid = segment_end ? last_lanes_q : '1;
    issue_item.meta.tuple_start = start_lanes & issue_item.meta.lane_valid;
  end

  // Start the next segment once the current one has issued every item
  assign drain_load = (items_left_q == '0) && segment_waiting && !stopping && !pass_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_offset_q <= '0;
      last_lanes_q   <= '0;
      drain_last_q   <= 1'b0;
    end else if (drain_load) begin
      drain_offset_q <= segment_offset;
      last_lanes_q   <= segment_last_lanes;
      drain_last_q   <= segment_last;
    end
  end

  // Advance the drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      items_left_q <= '0;
      reads_left_q <= '0;
      drain_slot_q <= '0;
      drain_index_q <= '0;
      first_item_q <= 1'b0;
      odd_beat_q <= 1'b0;
    end else if (pass_start) begin
      items_left_q <= '0;
      reads_left_q <= '0;
      drain_slot_q <= '0;
      drain_index_q <= '0;
      first_item_q <= 1'b1;
      odd_beat_q <= 1'b0;
    end else if (stopping) begin
      items_left_q <= '0;
      reads_left_q <= '0;
    end else if (drain_load) begin
      items_left_q <= segment_items;
      reads_left_q <= segment_reads;
      first_item_q <= 1'b1;
      odd_beat_q   <= 1'b0;
    end else if (issue) begin
      items_left_q <= items_left_q - 1'b1;
      first_item_q <= 1'b0;
      if (!first_item_q) odd_beat_q <= !odd_beat_q;
      if (read_issue) begin
        reads_left_q <= reads_left_q - 1'b1;
        if (slot_done) begin
          drain_slot_q  <= next_slot(drain_slot_q);
          drain_index_q <= '0;
        end else begin
          drain_index_q <= drain_index_q + 1'b1;
        end
      end
    end
  end

  // Find the row that follows the head
  assign next_row = slot_last ? {next_slot(
      drain_slot_q
  ), BEAT_INDEX_W'(0)} : {drain_slot_q, drain_index_q + 1'b1};
  assign next_ready = row_valid[next_row] || (rob_write && (write_row == next_row));

  // The valid bit of the head row is looked up a cycle ahead, so the row lookup
  // stays out of the cycle that decides an issue and steps the drain counters.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ready_q <= 1'b0;
    end else if (pass_start || stopping) begin
      head_ready_q <= 1'b0;
    end else if (read_issue) begin
      head_ready_q <= next_ready;
    end else if (rob_write && (write_row == read_row)) begin
      head_ready_q <= 1'b1;
    end
  end

  // Follow the RAM latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item1_valid_q <= 1'b0;
      item2_valid_q <= 1'b0;
    end else begin
      item1_valid_q <= issue;
      item2_valid_q <= item1_valid_q && !stopping;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) item1_q <= issue_item;
    if (item1_valid_q) item2_q <= item1_q;
    if (item2_valid_q) previous_q <= rob_rdata;
  end

  // Realign
  lhj_rd_rotate #(
      .meta_t(beat_meta_t)
  ) u_rotate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (stopping),
      .in_valid_i (item2_valid_q && item2_q.produce && !stopping),
      .in_low_i   (previous_q),
      .in_high_i  (rob_rdata),
      .offset_i   (item2_q.offset),
      .in_meta_i  (item2_q.meta),
      .out_valid_o(rotate_valid),
      .out_data_o (rotate_data),
      .out_meta_o (rotate_meta)
  );

  always_comb begin
    out_beat.data = rotate_data;
    out_beat.lane_valid = rotate_meta.lane_valid;
    out_beat.tuple_start = rotate_meta.tuple_start;
    out_beat.last = rotate_meta.last;
  end

  // The output register is loaded from the FIFO head, or straight from the
  // rotator while the FIFO is empty, so the register adds no latency.
  assign out_push = rotate_valid && !stopping;
  assign out_pop = beat_valid_q && beat_ready_i;
  assign out_load = !beat_valid_q || beat_ready_i;
  assign bypass = out_load && !queue_valid;
  assign queue_push = out_push && !bypass;
  assign queue_pop = out_load && queue_valid;

  // Output FIFO
  lhj_fifo #(
      .data_t(beat_t),
      .DEPTH (QUEUE_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (stopping),
      .in_valid_i (queue_push),
      .in_ready_o (queue_room),
      .in_data_i  (out_beat),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_beat),
      .count_o    (queue_count)
  );

  // Register the output beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (stopping) begin
      beat_valid_q <= 1'b0;
    end else if (out_load) begin
      beat_valid_q <= queue_valid || out_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && (queue_valid || rotate_valid)) beat_q <= queue_valid ? queue_beat : out_beat;
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;

  // Claim an output entry for every item that will produce a beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= OUT_COUNT_W'(OUT_DEPTH);
    end else if (stopping) begin
      credit_q <= OUT_COUNT_W'(OUT_DEPTH);
    end else begin
      credit_q <= credit_q - OUT_COUNT_W'(issue && !first_item_q) + OUT_COUNT_W'(out_pop);
    end
  end

  assign idle_o = !running_q && !m_axi_arvalid_o && (slot_pending_q == '0) && !r_valid_q &&
      !item1_valid_q && !item2_valid_q && !rotate_valid && !beat_valid_o;

  // Assertions
`ifndef SYNTHESIS
  logic [INFLIGHT_W-1:0] inflight;
  logic [31:0] credit_sum;
  logic beat_stall;
  logic [ROB_ROWS-1:0] busy_rows;
  logic [BODY_SLOTS-1:0] younger_slots;
  logic oldest_last;
  logic body_burst;
  logic drain_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_started_q <= 1'b0;
    end else if (pass_start) begin
      drain_started_q <= 1'b0;
    end else if (drain_load) begin
      drain_started_q <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < ROB_ROWS; row++) begin
      busy_rows[row] = slot_busy_q[row/RD_BURST_BEATS];
    end
  end

  assign inflight = INFLIGHT_W'(item1_valid_q && item1_q.produce) +
      INFLIGHT_W'(item2_valid_q && item2_q.produce) + INFLIGHT_W'(rotate_valid);
  assign credit_sum = 32'(credit_q) + 32'(queue_count) + 32'(beat_valid_q) + 32'(inflight);
  assign beat_stall = beat_valid_o && !beat_ready_i && !stopping;

  // Side bursts carry IDs above the body slots, which the walk asserts.
  assign body_burst = m_axi_arvalid_o && (32'(m_axi_arid_o) < BODY_SLOTS);

  // Find the head burst still owed with every younger burst back
  assign younger_slots = slot_busy_q & ~(BODY_SLOTS'(1) << drain_slot_q);
  assign oldest_last = slot_pending_q[drain_slot_q] && (younger_slots != '0) &&
      ((slot_pending_q & younger_slots) == '0);
`endif

  `LHJ_ASSERT(ArSlotBusy_A, body_burst |-> slot_busy_q[m_axi_arid_o])
  `LHJ_ASSERT(ArSlotPending_A, body_burst |-> slot_pending_q[m_axi_arid_o])
  `LHJ_ASSERT(RreadyOutOfReset_A, $past(rst_ni) |-> m_axi_rready_o)
  `LHJ_ASSERT(RForBodySlot_A, m_axi_rvalid_i |-> 32'(m_axi_rid_i) < BODY_SLOTS)
  `LHJ_ASSERT(RForPendingSlot_A, m_axi_rvalid_i |-> slot_pending_q[m_axi_rid_i])
  `LHJ_ASSERT(RLastAtSlotEnd_A,
              r_valid_q |-> r_last_q == (write_row[BEAT_INDEX_W-1:0] == slot_len_q[r_slot_q]))
  `LHJ_ASSERT(WriteBusySlot_A, rob_write |-> slot_busy_q[r_slot_q])
  `LHJ_ASSERT(WriteFreeRow_A, rob_write |-> !row_valid_q[write_row])
  `LHJ_ASSERT(RowsInBusySlots_A, (row_valid_q & ~busy_rows) == '0)
  `LHJ_ASSERT(ReadBusySlot_A, read_issue |-> slot_busy_q[drain_slot_q])
  `LHJ_ASSERT(HeadReady_A, head_ready_q == row_valid_q[read_row])
  `LHJ_ASSERT(NoIssueInSetup_A, setup && !drain_started_q |-> !issue)
  `LHJ_ASSERT(CreditBalance_A, credit_sum == OUT_DEPTH)
  `LHJ_ASSERT(NoPushWhenFull_A, queue_push |-> queue_room)
  `LHJ_ASSERT(QueueBehindRegister_A, queue_valid |-> beat_valid_q)
  `LHJ_ASSERT(StartWhenIdle_A, pass_start |-> idle_o)
  `LHJ_ASSERT(BeatStable_A, beat_stall |=> beat_valid_o && $stable(beat_o))
  `LHJ_ASSERT_KNOWN(RValidKnown_A, 1'b1, m_axi_rvalid_i)
  `LHJ_ASSERT_KNOWN(RIdKnown_A, m_axi_rvalid_i, m_axi_rid_i)
  `LHJ_ASSERT_KNOWN(BeatLastKnown_A, beat_valid_o, beat_o.last)
  `LHJ_COVER(AbortOldestLast_C, stopping && !abort_q && oldest_last)

endmodule
