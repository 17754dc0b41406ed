// Result and deferred streams

`include "lhj_assert.svh"

module lhj_bp_emit
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input  bp_job_t   job_i,
    input  bp_round_t round_i,
    input  logic      job_start_i,
    input  logic      round_start_i,
    input  logic      abort_i,
    output logic      idle_o,

    // Tokens from probe
    input  logic   [TOKEN_PORTS-1:0] token_valid_i,
    output logic   [TOKEN_PORTS-1:0] token_ready_o,
    input  token_t [TOKEN_PORTS-1:0] token_i,

    // Context reads and returns
    output logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_read_o,
    input  logic [TOKEN_PORTS-1:0][    ROW_W-1:0] context_tuple_i,
    output logic [TOKEN_PORTS-1:0]                context_free_valid_o,
    output logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_free_o,

    // Stream ends and counts
    input  logic                         close_i,
    input  stream_e                      close_stream_i,
    output logic                         close_done_o,
    output logic    [RESULT_COUNT_W-1:0] result_count_o,
    output logic    [         LEN_W-1:0] deferred_count_o,

    // Lines to the write manager
    output logic     line_valid_o,
    input  logic     line_ready_i,
    output wr_line_t line_o
);

  localparam int unsigned ITEM_W = 2 * ROW_W;
  localparam int unsigned ITEM_DEPTH = 4;
  localparam int unsigned ITEM_COUNT_W = $clog2(ITEM_DEPTH + 1);
  localparam int unsigned STREAMS = 2;
  localparam int unsigned COUNT_HALF_W = RESULT_COUNT_W / 2;
  localparam int unsigned RESULT = int'(STREAM_RESULT);
  localparam int unsigned DEFERRED = int'(STREAM_DEFERRED);

  // Record or deferred tuple on its way to a stream
  typedef struct packed {
    stream_e           stream;
    logic [ITEM_W-1:0] data;
  } item_t;

  // Job settings
  tuple_size_e build_size_q;
  tuple_size_e probe_size_q;
  logic [2:0] record_shift_q;
  logic [SLOT_W:0] result_lanes;
  logic [SLOT_W:0] deferred_lanes;
  logic record_two_lines;

  // Token stage
  logic running_q;
  logic [TOKEN_PORTS-1:0] token_fire;
  logic [TOKEN_PORTS-1:0] stage_valid_q;
  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] stage_context_q;
  token_kind_e [TOKEN_PORTS-1:0] stage_kind_q;
  logic [TOKEN_PORTS-1:0] stage_last_q;
  logic [TOKEN_PORTS-1:0][ROW_W-1:0] stage_build_q;

  // Item queues
  typedef struct packed {
    stream_e           stream;
    logic [LINE_W-1:0] data;
  } item_low_t;

  item_t [TOKEN_PORTS-1:0] item_in;
  logic [TOKEN_PORTS-1:0] item_push;
  logic [TOKEN_PORTS-1:0] item_ready;
  logic [TOKEN_PORTS-1:0] item_valid;
  logic [TOKEN_PORTS-1:0] item_pop;
  item_t [TOKEN_PORTS-1:0] item_head;
  item_low_t [TOKEN_PORTS-1:0] item_low;
  logic [TOKEN_PORTS-1:0][LINE_W-1:0] item_high;
  logic [TOKEN_PORTS-1:0] item_high_ready;
  logic [TOKEN_PORTS-1:0] item_high_valid;
  logic [TOKEN_PORTS-1:0][ITEM_COUNT_W-1:0] item_high_count;
  logic [TOKEN_PORTS-1:0][ITEM_COUNT_W-1:0] item_count;

  // Selection
  logic first_q;
  logic [TOKEN_PORTS-1:0] half_q;
  logic [TOKEN_PORTS-1:0] half_d;
  logic [ADDR_W-1:0] remaining_q;
  logic [1:0] written_q;
  logic remaining_high_zero;
  logic remaining_zero;
  logic remaining_one;
  logic [1:0] written;
  logic [1:0] taken_results;
  logic [1:0] taken_deferred;
  logic [SLOT_W:0] result_used;
  logic [SLOT_W:0] deferred_used;
  logic half_busy;
  logic [TOKEN_PORTS-1:0] result_first;
  logic [TOKEN_PORTS-1:0] result_second;
  logic [TOKEN_PORTS-1:0] result_upper;
  logic [TOKEN_PORTS-1:0] deferred_first;
  logic [TOKEN_PORTS-1:0] deferred_second;
  logic [STREAMS-1:0] stream_open;
  logic [STREAMS-1:0] chunk_valid;
  logic [STREAMS-1:0][SLOT_W:0] chunk_lanes;
  logic [STREAMS-1:0][SLOTS-1:0][LANE_W-1:0] chunk_data;
  logic [1:0] taken_results_q;
  logic [1:0] taken_deferred_q;
  logic [COUNT_HALF_W-1:0] result_low_q;
  logic [COUNT_HALF_W:0] result_low_next;
  logic result_carry_q;
  logic [COUNT_HALF_W-1:0] result_high_q;
  logic [RESULT_COUNT_W-1:0] result_count;
  logic [LEN_W-1:0] deferred_count_q;

  // Stream ends
  logic drained;
  logic [STREAMS-1:0] close_pending_q;
  logic [STREAMS-1:0] close_ready;
  logic [STREAMS-1:0] close_fire;
  logic close_done_q;

  // Line output
  logic [STREAMS-1:0] pack_start;
  logic [STREAMS-1:0][ADDR_W-1:0] pack_base;
  logic [STREAMS-1:0] pack_valid;
  logic [STREAMS-1:0] pack_ready;
  logic [STREAMS-1:0] pack_idle;
  wr_line_t [STREAMS-1:0] pack_line;
  logic line_load;
  logic pick_deferred;
  logic last_deferred_q;
  logic line_valid_q;
  wr_line_t line_q;

  // Inputs and queue status left unused
  logic unused_inputs;
  logic unused_queue_status;

  // Keep the lanes of a tuple and clear the rest
  function automatic logic [ROW_W-1:0] tuple_mask(logic [1:0] size);
    logic [ROW_W-1:0] mask;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      mask[slot*LANE_W+:LANE_W] = {LANE_W{slot < (1 << size)}};
    end
    return mask;
  endfunction

  // Check that more lanes still fit in this cycle's line
  function automatic logic fits_line(logic [SLOT_W:0] used, logic [SLOT_W:0] lanes);
    return ({1'b0, used} + {1'b0, lanes}) <= (SLOT_W + 2)'(SLOTS);
  endfunction

  // Latch the job settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_size_q   <= TUPLE_8;
      probe_size_q   <= TUPLE_8;
      record_shift_q <= 3'd1;
    end else if (job_start_i) begin
      build_size_q   <= job_i.build_size;
      probe_size_q   <= job_i.probe_size;
      record_shift_q <= record_log2_lanes(job_i.build_size, job_i.probe_size);
    end
  end

  assign result_lanes = (record_shift_q >= 3'd3) ? (SLOT_W + 1)'(SLOTS)
      : (SLOT_W + 1)'(1 << record_shift_q);
  assign deferred_lanes = (SLOT_W + 1)'(1 << probe_size_q[1:0]);
  assign record_two_lines = (record_shift_q == 3'd4);

  // Hold the token ports off in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // Take tokens
  // A token is taken only while its queue has room for it and for the token
  // already in the stage, because the context tuple arrives a cycle after the
  // take and cannot wait.
  for (genvar port = 0; port < TOKEN_PORTS; port++) begin : gen_intake
    assign token_ready_o[port] = running_q && !abort_i
        && ((32'(item_count[port]) + 32'(stage_valid_q[port])) <= (ITEM_DEPTH - 2));
    assign token_fire[port] = token_valid_i[port] && token_ready_o[port];
    assign context_read_o[port] = token_i[port].context_id;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q[port] <= 1'b0;
        stage_context_q[port] <= '0;
        stage_kind_q[port] <= TOKEN_RETIRE;
        stage_last_q[port] <= 1'b0;
      end else begin
        stage_valid_q[port] <= token_fire[port];
        if (token_fire[port]) begin
          stage_context_q[port] <= token_i[port].context_id;
          stage_kind_q[port] <= token_i[port].kind;
          stage_last_q[port] <= token_i[port].last;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (token_fire[port]) stage_build_q[port] <= token_i[port].build_tuple;
    end

    // Join the build tuple to the probe tuple
    always_comb begin
      logic [ROW_W-1:0] probe_tuple;
      probe_tuple = context_tuple_i[port] & tuple_mask(probe_size_q[1:0]);
      if (stage_kind_q[port] == TOKEN_DEFER) begin
        item_in[port].stream = STREAM_DEFERRED;
        item_in[port].data   = ITEM_W'(probe_tuple);
      end else begin
        item_in[port].stream = STREAM_RESULT;
        item_in[port].data = ITEM_W'(stage_build_q[port] & tuple_mask(build_size_q[1:0])) |
            (ITEM_W'(probe_tuple) << (LANE_W << build_size_q[1:0]));
      end
    end
    assign item_push[port] = stage_valid_q[port] && (stage_kind_q[port] != TOKEN_RETIRE)
        && !abort_i;

    // Return the context after its last token
    // On abort no context is returned, because probe frees its whole pool
    // while abort is high and a return here would free a context twice.
    assign context_free_valid_o[port] = stage_valid_q[port] && stage_last_q[port] && !abort_i;
    assign context_free_o[port] = stage_context_q[port];

    // Queue the item in two halves
    // The whole item would make an array of 4,100 bits, just over the limit
    // for flip-flop arrays, so the upper half of the record has a queue of its
    // own that moves in step with the lower one.
    lhj_fifo #(
        .data_t(item_low_t),
        .DEPTH (ITEM_DEPTH)
    ) u_items_low (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (abort_i),
        .in_valid_i (item_push[port]),
        .in_ready_o (item_ready[port]),
        .in_data_i  ({item_in[port].stream, item_in[port].data[LINE_W-1:0]}),
        .out_valid_o(item_valid[port]),
        .out_ready_i(item_pop[port]),
        .out_data_o (item_low[port]),
        .count_o    (item_count[port])
    );

    lhj_fifo #(
        .data_t(logic [LINE_W-1:0]),
        .DEPTH (ITEM_DEPTH)
    ) u_items_high (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (abort_i),
        .in_valid_i (item_push[port]),
        .in_ready_o (item_high_ready[port]),
        .in_data_i  (item_in[port].data[ITEM_W-1:LINE_W]),
        .out_valid_o(item_high_valid[port]),
        .out_ready_i(item_pop[port]),
        .out_data_o (item_high[port]),
        .count_o    (item_high_count[port])
    );

    assign item_head[port] = {item_low[port].stream, item_high[port], item_low[port].data};
  end

  // Compare the capacity left ahead of the selection
  // The register still holds the results written in the cycle before, so the
  // capacity left is remaining_q - written_q, which is never negative.
  assign remaining_high_zero = (remaining_q[ADDR_W-1:2] == '0);
  assign remaining_zero = remaining_high_zero && (remaining_q[1:0] == written_q);
  assign remaining_one = remaining_high_zero && (remaining_q[1:0] == written_q + 2'd1);

  // Number and place the items of this cycle
  // The two ports take turns at going first. Results are numbered in the order
  // they are taken, and once the capacity is used up they are counted and
  // dropped. A two-line record sends one line a cycle and stays at the head of
  // its queue until its second line has gone, with no other result between.
  always_comb begin
    logic port;
    result_used = '0;
    deferred_used = '0;
    result_first = '0;
    result_second = '0;
    result_upper = '0;
    deferred_first = '0;
    deferred_second = '0;
    written = '0;
    taken_results = '0;
    taken_deferred = '0;
    item_pop = '0;
    half_d = half_q;
    half_busy = |half_q;
    for (int unsigned order = 0; order < TOKEN_PORTS; order++) begin
      port = (order == 0) ? first_q : !first_q;
      if (item_valid[port]) begin
        if (item_head[port].stream == STREAM_DEFERRED) begin
          if (stream_open[DEFERRED] && fits_line(deferred_used, deferred_lanes)) begin
            deferred_first[port] = (deferred_used == '0);
            deferred_second[port] = (deferred_used != '0);
            deferred_used = deferred_used + deferred_lanes;
            taken_deferred = taken_deferred + 2'd1;
            item_pop[port] = 1'b1;
          end
        end else if (half_q[port]) begin
          if (stream_open[RESULT] && (result_used == '0)) begin
            result_upper[port] = 1'b1;
            result_used = (SLOT_W + 1)'(SLOTS);
            half_d[port] = 1'b0;
            item_pop[port] = 1'b1;
          end
        end else if (!half_busy) begin
          if (written == '0 ? remaining_zero : (remaining_zero || remaining_one)) begin
            taken_results  = taken_results + 2'd1;
            item_pop[port] = 1'b1;
          end else if (stream_open[RESULT] && fits_line(result_used, result_lanes)) begin
            result_first[port] = (result_used == '0);
            result_second[port] = (result_used != '0);
            result_used = result_used + result_lanes;
            written = written + 2'd1;
            taken_results = taken_results + 2'd1;
            if (record_two_lines) begin
              half_d[port] = 1'b1;
              half_busy = 1'b1;
            end else begin
              item_pop[port] = 1'b1;
            end
          end
        end
      end
    end
    chunk_valid[RESULT]   = (result_used != '0);
    chunk_valid[DEFERRED] = (deferred_used != '0);
    chunk_lanes[RESULT]   = result_used;
    chunk_lanes[DEFERRED] = deferred_used;
  end

  // Assemble the chunks
  // Items of one stream have one size, so a second item always lands right
  // after the first. Its shift is set by the job alone and is formed beside
  // the selection rather than after it, to keep it off the long path.
  always_comb begin
    logic [LINE_W-1:0] lower;
    chunk_data = '0;
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      lower = item_head[port].data[LINE_W-1:0];
      chunk_data[RESULT] = chunk_data[RESULT]
          | ({LINE_W{result_first[port]}} & lower)
          | ({LINE_W{result_second[port]}} & (lower << (LANE_W * result_lanes)))
          | ({LINE_W{result_upper[port]}} & item_head[port].data[ITEM_W-1:LINE_W]);
      chunk_data[DEFERRED] = chunk_data[DEFERRED]
          | ({LINE_W{deferred_first[port]}} & lower)
          | ({LINE_W{deferred_second[port]}} & (lower << (LANE_W * deferred_lanes)));
    end
  end

  // Count results and deferred tuples
  // The counts of this cycle arrive late from the selection, so they are
  // registered first and added a cycle later. The result count adds its
  // carry into the upper half one more cycle later, because 64 bits do not
  // add in one cycle. The counts are read only after the close, long after
  // they have settled.
  assign result_low_next = {1'b0, result_low_q} + (COUNT_HALF_W + 1)'(taken_results_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      half_q <= '0;
      remaining_q <= '0;
      written_q <= '0;
      taken_results_q <= '0;
      taken_deferred_q <= '0;
      result_low_q <= '0;
      result_carry_q <= 1'b0;
      result_high_q <= '0;
      deferred_count_q <= '0;
    end else begin
      first_q <= !first_q;
      half_q  <= abort_i ? '0 : half_d;
      if (job_start_i) begin
        remaining_q <= job_i.out_capacity >> (record_log2_lanes(
            job_i.build_size, job_i.probe_size
        ) + 3'd3);
        written_q <= '0;
        taken_results_q <= '0;
        result_low_q <= '0;
        result_carry_q <= 1'b0;
        result_high_q <= '0;
      end else begin
        remaining_q <= remaining_q - ADDR_W'(written_q);
        written_q <= written;
        taken_results_q <= taken_results;
        result_low_q <= result_low_next[COUNT_HALF_W-1:0];
        result_carry_q <= result_low_next[COUNT_HALF_W];
        result_high_q <= result_high_q + COUNT_HALF_W'(result_carry_q);
      end
      if (round_start_i) begin
        taken_deferred_q <= '0;
        deferred_count_q <= '0;
      end else begin
        taken_deferred_q <= taken_deferred;
        deferred_count_q <= deferred_count_q + LEN_W'(taken_deferred_q);
      end
    end
  end

  assign result_count = {result_high_q, result_low_q};
  assign result_count_o = result_count;
  assign deferred_count_o = deferred_count_q;

  // Pack each stream into lines
  assign pack_start[RESULT] = job_start_i;
  assign pack_base[RESULT] = job_i.out_addr;
  assign pack_start[DEFERRED] = round_start_i;
  assign pack_base[DEFERRED] = round_i.defer_addr;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : gen_pack
    lhj_bp_emit_pack #(
        .STREAM(stream_e'(stream))
    ) u_pack (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (abort_i),
        .start_i      (pack_start[stream]),
        .base_addr_i  (pack_base[stream]),
        .chunk_valid_i(chunk_valid[stream]),
        .chunk_lanes_i(chunk_lanes[stream]),
        .chunk_data_i (chunk_data[stream]),
        .open_o       (stream_open[stream]),
        .close_i      (close_fire[stream]),
        .close_ready_o(close_ready[stream]),
        .line_valid_o (pack_valid[stream]),
        .line_ready_i (pack_ready[stream]),
        .line_o       (pack_line[stream]),
        .idle_o       (pack_idle[stream])
    );
  end

  // Close a stream once every token before the close has left the queues
  assign drained = (stage_valid_q == '0) && (item_valid == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_pending_q <= '0;
    end else if (abort_i) begin
      close_pending_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        if (close_i && (int'(close_stream_i) == stream)) close_pending_q[stream] <= 1'b1;
        else if (close_fire[stream]) close_pending_q[stream] <= 1'b0;
      end
    end
  end

  assign close_fire = close_pending_q & close_ready & {STREAMS{drained && !abort_i}};

  // Send lines, alternating between the streams
  // A line already presented stays until it is taken, even through an abort,
  // to keep the handshake.
  assign line_load = !line_valid_q || line_ready_i;
  assign pick_deferred = pack_valid[DEFERRED] && (!pack_valid[RESULT] || !last_deferred_q);
  assign pack_ready[RESULT] = line_load && !abort_i && pack_valid[RESULT] && !pick_deferred;
  assign pack_ready[DEFERRED] = line_load && !abort_i && pick_deferred;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
      last_deferred_q <= 1'b0;
      close_done_q <= 1'b0;
    end else begin
      if (line_load) line_valid_q <= (pack_ready != '0);
      if (pack_ready != '0) last_deferred_q <= pick_deferred;
      close_done_q <= line_valid_q && line_ready_i && line_q.close && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_ready != '0) line_q <= pick_deferred ? pack_line[DEFERRED] : pack_line[RESULT];
  end

  assign line_valid_o = line_valid_q;
  assign line_o = line_q;
  assign close_done_o = close_done_q;
  assign unused_inputs = ^{job_i, round_i, build_size_q[2], probe_size_q[2]};
  assign unused_queue_status = ^{item_ready, item_high_ready, item_high_valid, item_high_count};

  // Report idle
  // A partial line waiting for its close is not work in flight, because the
  // result stream stays open from round to round.
  assign idle_o = drained && (&pack_idle) && !line_valid_q && (close_pending_q == '0);

  // Assertions
`ifndef SYNTHESIS
  logic [TOKEN_PORTS-1:0][CONTEXTS-1:0] context_live_q;
  logic [STREAMS-1:0] order_seen_q;
  logic [STREAMS-1:0][ADDR_W-1:0] order_addr_q;
  logic [ADDR_W-1:0] limit_q;
  logic line_fire;
  logic [RESULT_COUNT_W-1:0] written_records;
  logic [RESULT_COUNT_W-1:0] result_end;
  logic [RESULT_COUNT_W-1:0] capacity_end;
  logic [RESULT_COUNT_W-1:0] deferred_end;
  logic [RESULT_COUNT_W-1:0] line_end;
  logic [6:0] granule;
  logic [TOKEN_PORTS-1:0] token_parity_ok;
  logic [TOKEN_PORTS-1:0] return_ok;
  logic [TOKEN_PORTS-1:0] item_room_ok;
  logic [TOKEN_PORTS-1:0] token_stalled_q;
  token_t [TOKEN_PORTS-1:0] token_stalled_data_q;
  logic [TOKEN_PORTS-1:0] token_held_ok;
  logic result_line;
  logic inside_results;
  logic inside_capacity;
  logic inside_deferred;

  // Track contexts taken and not yet returned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_live_q <= '0;
    end else if (abort_i) begin
      context_live_q <= '0;
    end else begin
      for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
        if (context_free_valid_o[port]) context_live_q[port][context_free_o[port]] <= 1'b0;
        if (token_fire[port]) context_live_q[port][token_i[port].context_id] <= 1'b1;
      end
    end
  end

  // Keep each stalled token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_stalled_q <= '0;
    end else begin
      token_stalled_q <= token_valid_i & ~token_ready_o & {TOKEN_PORTS{!abort_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    token_stalled_data_q <= token_i;
  end

  // Track the last line address of each stream
  assign line_fire = line_valid_o && line_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_seen_q <= '0;
      order_addr_q <= '0;
      limit_q <= '0;
    end else begin
      if (job_start_i) begin
        limit_q <= job_i.out_capacity >>
            (record_log2_lanes(job_i.build_size, job_i.probe_size) + 3'd3);
      end
      if (abort_i) begin
        order_seen_q <= '0;
      end else if (line_fire) begin
        order_seen_q[line_o.stream] <= !line_o.close;
        order_addr_q[line_o.stream] <= line_o.addr;
      end
    end
  end

  // Find the end of the bytes written so far
  always_comb begin
    written_records = RESULT_COUNT_W'(limit_q);
    if (result_count < written_records) written_records = result_count;
    result_end = RESULT_COUNT_W'(job_i.out_addr) + (written_records << (record_shift_q + 3'd3));
    capacity_end = RESULT_COUNT_W'(job_i.out_addr)
        + (RESULT_COUNT_W'(limit_q) << (record_shift_q + 3'd3));
    deferred_end = RESULT_COUNT_W'(round_i.defer_addr)
        + (RESULT_COUNT_W'(deferred_count_q) << ({1'b0, probe_size_q[1:0]} + 3'd3));
    line_end = RESULT_COUNT_W'(line_o.addr) + RESULT_COUNT_W'($countones(line_o.strb));
    result_line = (line_o.stream == STREAM_RESULT);
    inside_results = (RESULT_COUNT_W'(line_o.addr) >= RESULT_COUNT_W'(job_i.out_addr))
        && (line_end <= result_end);
    inside_capacity = (line_end <= capacity_end);
    inside_deferred = (RESULT_COUNT_W'(line_o.addr) >= RESULT_COUNT_W'(round_i.defer_addr))
        && (line_end <= deferred_end);
    if (line_o.stream == STREAM_RESULT) begin
      granule = (record_shift_q >= 3'd3) ? 7'(LINE_BYTES) : 7'(8 << record_shift_q);
    end else begin
      granule = 7'(8 << probe_size_q[1:0]);
    end
  end

  // Check each port
  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      token_parity_ok[port] = !token_valid_i[port] || (token_i[port].context_id[0] == 1'(port));
      return_ok[port] = !context_free_valid_o[port] || context_live_q[port][context_free_o[port]];
      item_room_ok[port] = !item_push[port] || (item_ready[port] && item_high_ready[port]);
      token_held_ok[port] = !token_stalled_q[port] || abort_i
          || (token_valid_i[port] && (token_i[port] == token_stalled_data_q[port]));
    end
  end

  `LHJ_ASSERT(TokenOnOwnPort_A, &token_parity_ok)
  `LHJ_ASSERT(ReturnOnce_A, &return_ok)
  `LHJ_ASSERT(ItemHasRoom_A, &item_room_ok)
  `LHJ_ASSERT(ItemHalvesInStep_A,
              (item_high_count == item_count) && (item_high_valid == item_valid))
  `LHJ_ASSERT(TokenHeld_A, &token_held_ok)
  `LHJ_ASSERT_KNOWN(TokenValidKnown_A, 1'b1, token_valid_i)
  `LHJ_ASSERT(NoReturnInAbort_A, abort_i |-> (context_free_valid_o == '0))
  `LHJ_ASSERT_HANDSHAKE(LineHandshake_A, line_valid_o, line_ready_i, line_o)
  `LHJ_ASSERT_KNOWN(LineKnown_A, line_valid_o, line_o)
  `LHJ_ASSERT(
      LineOrder_A,
      line_fire && order_seen_q[line_o.stream] |-> line_o.addr > order_addr_q[line_o.stream])
  `LHJ_ASSERT(LineAligned_A, line_valid_o |-> (line_o.addr[LINE_ADDR_LSB-1:0] == '0))
  `LHJ_ASSERT(LineNotEmpty_A, line_valid_o && !line_o.close |-> (line_o.strb != '0))
  `LHJ_ASSERT(StrobePrefix_A, line_valid_o |-> ((line_o.strb & (line_o.strb + 1'b1)) == '0))
  `LHJ_ASSERT(StrobeWholeItems_A, line_valid_o |-> (($countones(line_o.strb) % granule) == 0))
  `LHJ_ASSERT(StrobeInsideResults_A, line_fire && !abort_i && result_line |-> inside_results)
  `LHJ_ASSERT(NoRecordPastCapacity_A, line_fire && !abort_i && result_line |-> inside_capacity)
  `LHJ_ASSERT(StrobeInsideDeferred_A, line_fire && !abort_i && !result_line |-> inside_deferred)
  `LHJ_ASSERT(CloseWhenIdleStream_A, close_i |-> !close_pending_q[close_stream_i])
  `LHJ_ASSERT(HalfOnOnePort_A, !(&half_q))
  `LHJ_ASSERT(WrittenWithinCapacity_A, ADDR_W'(written_q) <= remaining_q)
  `LHJ_ASSERT(
      CountsSettledAtClose_A,
      close_done_o |-> (taken_results_q == '0) && (taken_deferred_q == '0) && !result_carry_q)
  `LHJ_ASSERT_KNOWN(CloseKnown_A, 1'b1, close_i)

  // Cover points
  `LHJ_COVER(BothPortsTake_C, &token_fire)
  `LHJ_COVER(TokenStalled_C, (token_valid_i != '0) && (token_ready_o == '0) && !abort_i)
  `LHJ_COVER(TwoResultsInChunk_C, (result_first != '0) && (result_second != '0))
  `LHJ_COVER(TwoDeferredInChunk_C, (deferred_first != '0) && (deferred_second != '0))
  `LHJ_COVER(SecondHalfSent_C, result_upper != '0)
  `LHJ_COVER(ResultDropped_C, taken_results > written)
  `LHJ_COVER(ResultWrittenAndDropped_C, (written == 2'd1) && (taken_results == 2'd2))
  `LHJ_COVER(BothStreamsWaiting_C, &pack_valid)
  `LHJ_COVER(EmptyCloseLine_C, line_fire && line_o.close && (line_o.strb == '0))
  `LHJ_COVER(PartialCloseLine_C, line_fire && line_o.close && (line_o.strb != '0))
  `LHJ_COVER(LineHeldInAbort_C, abort_i && line_valid_o && !line_ready_i)
  `LHJ_COVER(LastTokenInAbort_C, abort_i && (stage_valid_q & stage_last_q) != '0)

  // Record sizes of 16, 32, 64 and 128 bytes
  `LHJ_COVER(Record16_C, (taken_results != '0) && (record_shift_q == 3'd1))
  `LHJ_COVER(Record32_C, (taken_results != '0) && (record_shift_q == 3'd2))
  `LHJ_COVER(Record64_C, (taken_results != '0) && (record_shift_q == 3'd3))
  `LHJ_COVER(Record128_C, (taken_results != '0) && (record_shift_q == 3'd4))
`endif

endmodule
