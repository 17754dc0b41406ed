// Engine write manager

`include "lhj_assert.svh"

module lhj_bp_wr
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    // Sixteen slots of 512 bytes last 256 cycles at 32 bytes a cycle, while a
    // write takes about 150 from AW to B against a 120-cycle memory.
    parameter int unsigned SLOT_COUNT = BP_WR_OUTSTANDING
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input  logic abort_i,
    output logic error_o,
    output logic idle_o,

    // Lines from emit
    input  logic     line_valid_i,
    output logic     line_ready_o,
    input  wr_line_t line_i,

    // AXI4 write address
    output logic [BP_WR_ID_W-1:0] m_axi_awid_o,
    output logic [    ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,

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
    output logic                  m_axi_bready_o
);

  localparam int unsigned STREAMS = 2;

  // Stage two 512-byte blocks per stream
  // A block leaves only when it is full or its stream closed, so the next
  // block must be able to fill behind it while its beats go out. With less,
  // emit would stall for every burst and the port would idle between blocks.
  localparam int unsigned STAGE_LINES = 16;
  localparam int unsigned STAGE_INDEX_W = $clog2(STAGE_LINES);
  localparam int unsigned STAGE_ROWS = STREAMS * STAGE_LINES;
  localparam int unsigned STAGE_ROW_W = $clog2(STAGE_ROWS);
  localparam int unsigned STAGE_WIDTH = LINE_BYTES + LINE_W;
  localparam int unsigned BURST_LEN_W = $clog2(BP_WR_BURST_BEATS);

  localparam int unsigned BEAT_ADDR_LSB = $clog2(STRB_W);
  localparam int unsigned BLOCK_ADDR_LSB = $clog2(BP_WR_BURST_BEATS * STRB_W);

  // Four beats cover the RAM latency at one beat a cycle
  localparam int unsigned RAM_LATENCY = 2;
  localparam int unsigned BEAT_QUEUE_DEPTH = 4;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_QUEUE_DEPTH + 1);

  typedef logic [STAGE_INDEX_W-1:0] stage_index_t;

  // Burst whose AW is presented and whose beats are still to be read
  typedef struct packed {
    stream_e                stream;
    stage_index_t           entry;
    logic                   upper;
    logic [BURST_LEN_W-1:0] len;
  } burst_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } w_beat_t;

  // Reset release
  logic active_q;

  // Intake
  logic line_fire;
  logic line_keep;
  logic line_low;
  logic line_high;
  logic [STREAMS-1:0] stream_line_valid;
  logic [STREAMS-1:0] stream_ready;
  logic [STREAMS-1:0] stream_idle;
  stage_index_t stream_write_index[STREAMS];

  // Staging RAM
  logic stage_write;
  logic [STAGE_ROW_W-1:0] stage_waddr;
  logic stage_read;
  logic [STAGE_ROW_W-1:0] stage_raddr;
  logic [STAGE_WIDTH-1:0] stage_rdata;

  // Bursts offered by the streams
  logic [STREAMS-1:0] offer_valid;
  stage_index_t offer_entry[STREAMS];
  logic [ADDR_W-1:0] offer_addr[STREAMS];
  logic [BURST_LEN_W-1:0] offer_len[STREAMS];
  logic [STREAMS-1:0] offer_upper;
  logic [STREAMS-1:0] offer_take;
  logic prefer_q;
  logic pick;

  // Write slots
  logic [SLOT_COUNT-1:0] slot_free_q;
  logic [BP_WR_ID_W-1:0] slot_pick;
  logic b_fire;

  // Write address channel
  logic aw_load;
  logic aw_valid_q;
  logic [BP_WR_ID_W-1:0] aw_id_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic [BURST_LEN_W-1:0] aw_len_q;

  // Burst queue
  burst_t burst_in;
  logic burst_queue_ready;
  logic burst_queue_valid;
  burst_t burst_head;
  logic [$clog2(SLOT_COUNT+1)-1:0] burst_queue_count;

  // Beat reader
  logic read_busy_q;
  burst_t read_q;
  burst_t read_current;
  logic read_step;
  logic read_last;
  logic read_line_end;
  logic [RAM_LATENCY-1:0] read_valid_q;
  logic [RAM_LATENCY-1:0] read_upper_q;
  logic [RAM_LATENCY-1:0] read_last_q;
  logic [STREAMS-1:0] line_done;

  // Beat queue and W register
  logic beat_upper;
  w_beat_t beat_in;
  logic beat_queue_ready;
  logic beat_queue_valid;
  w_beat_t beat_head;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic beat_credit;
  logic w_load;
  logic w_valid_q;
  w_beat_t w_q;

  // Inputs left unused
  logic unused_inputs;

  // Lowest set bit as an index
  function automatic logic [BP_WR_ID_W-1:0] first_free(logic [SLOT_COUNT-1:0] free);
    logic [BP_WR_ID_W-1:0] index;
    index = '0;
    for (int slot = SLOT_COUNT - 1; slot >= 0; slot--) begin
      if (free[slot]) index = BP_WR_ID_W'(slot);
    end
    return index;
  endfunction

  // Track reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Accept lines
  // Ready follows the stream of the line offered, so a full or closed stream
  // holds back only its own lines. Lines taken during an abort are dropped,
  // and a line without a strobed byte is only kept for its close.
  assign line_ready_o = active_q && stream_ready[line_i.stream];
  assign line_fire = line_valid_i && line_ready_o;
  assign line_keep = line_fire && !abort_i;
  assign line_low = |line_i.strb[STRB_W-1:0];
  assign line_high = |line_i.strb[LINE_BYTES-1:STRB_W];

  // Stage each stream
  for (genvar stream = 0; stream < STREAMS; stream++) begin : gen_stream
    assign stream_line_valid[stream] = line_keep && (line_i.stream == stream_e'(stream));

    lhj_bp_wr_stream #(
        .LINES(STAGE_LINES)
    ) u_stream (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .abort_i      (abort_i),
        .line_valid_i (stream_line_valid[stream]),
        .line_number_i(line_i.addr[ADDR_W-1:LINE_ADDR_LSB]),
        .line_low_i   (line_low),
        .line_high_i  (line_high),
        .line_close_i (line_i.close),
        .ready_o      (stream_ready[stream]),
        .write_index_o(stream_write_index[stream]),
        .idle_o       (stream_idle[stream]),
        .burst_valid_o(offer_valid[stream]),
        .burst_entry_o(offer_entry[stream]),
        .burst_addr_o (offer_addr[stream]),
        .burst_len_o  (offer_len[stream]),
        .burst_upper_o(offer_upper[stream]),
        .burst_take_i (offer_take[stream]),
        .line_done_i  (line_done[stream])
    );
  end

  // Write lines into the staging RAM
  assign stage_write = line_keep && (line_low || line_high);
  assign stage_waddr = {line_i.stream, stream_write_index[line_i.stream]};

  lhj_ram_1r1w #(
      .WIDTH(STAGE_WIDTH),
      .DEPTH(STAGE_ROWS)
  ) u_stage_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (stage_read),
      .raddr_i(stage_raddr),
      .rdata_o(stage_rdata),
      .write_i(stage_write),
      .waddr_i(stage_waddr),
      .wmask_i(1'b1),
      .wdata_i({line_i.strb, line_i.data})
  );

  // Pick a stream, alternating when both offer
  assign pick = offer_valid[prefer_q] ? prefer_q : !prefer_q;

  // Load an AW once a slot is free and the register is empty or leaving
  assign slot_pick = first_free(slot_free_q);
  assign aw_load = (offer_valid != '0) && (slot_free_q != '0) && (!aw_valid_q || m_axi_awready_i)
      && burst_queue_ready && !abort_i;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : gen_take
    assign offer_take[stream] = aw_load && (pick == 1'(stream));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_q <= 1'b0;
    end else if (aw_load) begin
      prefer_q <= !pick;
    end
  end

  // Drive the AW register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_id_q <= slot_pick;
      aw_addr_q <= offer_addr[pick];
      aw_len_q <= offer_len[pick];
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = aw_id_q;
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = AXI_LEN_W'(aw_len_q);
  assign m_axi_awsize_o = AXI_SIZE_32B;
  assign m_axi_awburst_o = AXI_BURST_INCR;

  // Take a slot on AW and return it on B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
    end else begin
      if (aw_load) slot_free_q[slot_pick] <= 1'b0;
      if (b_fire) slot_free_q[m_axi_bid_i] <= 1'b1;
    end
  end

  // Queue bursts for the beat reader in AW order
  // Every queued burst holds a slot, so the queue never fills.
  assign burst_in = '{
          stream: stream_e'(pick),
          entry: offer_entry[pick],
          upper: offer_upper[pick],
          len: offer_len[pick]
      };

  lhj_fifo #(
      .data_t(burst_t),
      .DEPTH (SLOT_COUNT)
  ) u_burst_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (aw_load),
      .in_ready_o (burst_queue_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_queue_valid),
      .out_ready_i(read_step && !read_busy_q),
      .out_data_o (burst_head),
      .count_o    (burst_queue_count)
  );

  // Read one beat a cycle while the beat queue has room for it
  // The reader starts on the queue head directly, so bursts follow each other
  // without a gap.
  assign read_current = read_busy_q ? read_q : burst_head;
  assign beat_credit = 32'(beat_count) + $countones(read_valid_q) < BEAT_QUEUE_DEPTH;
  assign read_step = (read_busy_q || burst_queue_valid) && beat_credit;
  assign read_last = (read_current.len == '0);
  assign read_line_end = read_current.upper || read_last;
  assign stage_read = read_step;
  assign stage_raddr = {read_current.stream, read_current.entry};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      read_q <= '0;
    end else if (read_step) begin
      read_busy_q <= !read_last;
      read_q.stream <= read_current.stream;
      read_q.entry <= read_current.entry + stage_index_t'(read_line_end);
      read_q.upper <= !read_line_end;
      read_q.len <= read_current.len - 1'b1;
    end
  end

  // Free each line once its last beat is read
  for (genvar stream = 0; stream < STREAMS; stream++) begin : gen_done
    assign line_done[stream] = read_step && read_line_end &&
        (read_current.stream == stream_e'(stream));
  end

  // Follow reads through the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_upper_q <= '0;
      read_last_q  <= '0;
    end else begin
      read_valid_q <= {read_valid_q[RAM_LATENCY-2:0], read_step};
      read_upper_q <= {read_upper_q[RAM_LATENCY-2:0], read_current.upper};
      read_last_q  <= {read_last_q[RAM_LATENCY-2:0], read_last};
    end
  end

  // Queue the beats
  assign beat_upper = read_upper_q[RAM_LATENCY-1];
  assign beat_in.data = beat_upper ? stage_rdata[DATA_W+:DATA_W] : stage_rdata[0+:DATA_W];
  assign beat_in.strb = beat_upper ? stage_rdata[LINE_W+STRB_W+:STRB_W] :
      stage_rdata[LINE_W+:STRB_W];
  assign beat_in.last = read_last_q[RAM_LATENCY-1];

  lhj_fifo #(
      .data_t(w_beat_t),
      .DEPTH (BEAT_QUEUE_DEPTH)
  ) u_beat_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (read_valid_q[RAM_LATENCY-1]),
      .in_ready_o (beat_queue_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_queue_valid),
      .out_ready_i(w_load),
      .out_data_o (beat_head),
      .count_o    (beat_count)
  );

  // Drive the W register
  assign w_load = beat_queue_valid && (!w_valid_q || m_axi_wready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
    end else if (m_axi_wready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) w_q <= beat_head;
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o = w_q.data;
  assign m_axi_wstrb_o = w_q.strb;
  assign m_axi_wlast_o = w_q.last;

  // Accept every B response and flag errors
  assign m_axi_bready_o = active_q;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign error_o = b_fire && (m_axi_bresp_i != AXI_RESP_OKAY);

  // Report idle from registers
  // Lines of an open stream that wait for their block to fill may stay staged.
  // The result stream stays open from round to round, and the sequencer waits
  // for idle at the end of each round.
  assign idle_o = (stream_idle == '1) && !aw_valid_q && !burst_queue_valid && !read_busy_q
      && (read_valid_q == '0) && !beat_queue_valid && !w_valid_q && (slot_free_q == '1);

  // Sink the line offset and queue status that only assertions use
  assign unused_inputs = ^{line_i.addr[LINE_ADDR_LSB-1:0], burst_queue_count, beat_queue_ready};

`ifndef SYNTHESIS
  // Keep the length of every presented AW until its last W beat
  localparam int unsigned CHECK_PTR_W = $clog2(SLOT_COUNT) + 1;
  logic [BURST_LEN_W-1:0] check_len_q[SLOT_COUNT];
  logic [CHECK_PTR_W-1:0] check_head_q;
  logic [CHECK_PTR_W-1:0] check_tail_q;
  logic [BURST_LEN_W-1:0] check_beat_q;
  logic w_fire;

  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_head_q <= '0;
      check_tail_q <= '0;
      check_beat_q <= '0;
    end else begin
      if (aw_load) begin
        check_len_q[check_tail_q[CHECK_PTR_W-2:0]] <= offer_len[pick];
        check_tail_q <= check_tail_q + 1'b1;
      end
      if (w_fire) begin
        check_beat_q <= m_axi_wlast_o ? '0 : check_beat_q + 1'b1;
        if (m_axi_wlast_o) check_head_q <= check_head_q + 1'b1;
      end
    end
  end

  `LHJ_ASSERT(WAfterAw_A, m_axi_wvalid_o |-> check_head_q != check_tail_q)
  `LHJ_ASSERT(
      WCountPerAw_A,
      w_fire |-> m_axi_wlast_o == (check_beat_q == check_len_q[check_head_q[CHECK_PTR_W-2:0]]))
`endif

  // Check AXI handshakes
  `LHJ_ASSERT_HANDSHAKE(AwStable_A, m_axi_awvalid_o, m_axi_awready_i,
                        {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
                         m_axi_awburst_o})
  `LHJ_ASSERT_HANDSHAKE(WStable_A, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                    m_axi_wlast_o})
  `LHJ_ASSERT(BReadyOutOfReset_A, $past(rst_ni) |-> m_axi_bready_o)
  `LHJ_ASSERT_KNOWN(AwValidKnown_A, 1'b1, m_axi_awvalid_o)
  `LHJ_ASSERT_KNOWN(AwKnown_A, m_axi_awvalid_o, {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o})
  `LHJ_ASSERT_KNOWN(WValidKnown_A, 1'b1, m_axi_wvalid_o)
  `LHJ_ASSERT_KNOWN(WKnown_A, m_axi_wvalid_o, {m_axi_wstrb_o, m_axi_wlast_o})
  `LHJ_ASSERT_KNOWN(BKnown_A, m_axi_bvalid_i, {m_axi_bid_i, m_axi_bresp_i})
  `LHJ_ASSERT_KNOWN(LineKnown_A, line_valid_i, {line_i.stream, line_i.close, line_i.addr,
                                                line_i.strb})

  // Check the abort
  `LHJ_ASSERT(NoNewAwInAbort_A,
              abort_i && !(m_axi_awvalid_o && !m_axi_awready_i) |=> !m_axi_awvalid_o)

  // Check slot ownership
  `LHJ_ASSERT(SlotPickFree_A, aw_load |-> slot_free_q[slot_pick])
  `LHJ_ASSERT(AwHoldsSlot_A, m_axi_awvalid_o |-> !slot_free_q[m_axi_awid_o])
  `LHJ_ASSERT(BForBusySlot_A, b_fire |-> !slot_free_q[m_axi_bid_i])
  `LHJ_ASSERT(BurstQueueRoom_A, aw_load |-> burst_queue_ready)
  `LHJ_ASSERT(BeatQueueRoom_A, read_valid_q[RAM_LATENCY-1] |-> beat_queue_ready)

  // Check that idle means every write is answered and none can start
  `LHJ_ASSERT(IdleSettled_A, idle_o |-> (slot_free_q == '1) && (offer_valid == '0))

  // Check bursts and beats
  `LHJ_ASSERT(WStrobeNonZero_A, m_axi_wvalid_o |-> m_axi_wstrb_o != '0)
  `LHJ_ASSERT(AwInBlock_A,
              m_axi_awvalid_o |-> m_axi_awaddr_o[BLOCK_ADDR_LSB-1:BEAT_ADDR_LSB] <= ~aw_len_q)
  `LHJ_ASSERT(LineAligned_A, line_valid_i |-> line_i.addr[LINE_ADDR_LSB-1:0] == '0)

  // Cover corner cases
  `LHJ_COVER(AllSlotsBusy_C, slot_free_q == '0)
  `LHJ_COVER(ErrorResponse_C, error_o)
  `LHJ_COVER(AbortWithAwHeld_C, abort_i && m_axi_awvalid_o && !m_axi_awready_i)
  `LHJ_COVER(BackToBackBursts_C, read_step && read_last ##1 read_step)
  `LHJ_COVER(EmptyClose_C, line_fire && line_i.close && !line_low && !line_high)

endmodule
