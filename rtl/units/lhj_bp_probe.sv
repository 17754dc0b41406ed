// Probe contexts and chain walk

`include "lhj_assert.svh"

module lhj_bp_probe
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
  import lhj_bp_probe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Phase control
    input  logic                             start_i,
    input  tuple_size_e                      build_size_i,
    input  tuple_size_e                      probe_size_i,
    input  key_width_e                       key_width_i,
    input  logic        [TABLE_NUMBER_W-1:0] table_number_i,
    input  logic                             abort_i,
    output logic                             done_o,
    output logic                             idle_o,

    // Probe beats
    input  logic         beat_valid_i,
    output logic         beat_ready_o,
    input  bucket_beat_t beat_i,

    // Head table reads
    output logic        [TABLE_BANKS-1:0]                 head_read_valid_o,
    output logic        [TABLE_BANKS-1:0][HEAD_ROW_W-1:0] head_read_row_o,
    input  head_entry_t [TABLE_BANKS-1:0]                 head_rdata_i,

    // Node and link reads
    output logic [NODE_BANKS-1:0]                 node_read_valid_o,
    output logic [NODE_BANKS-1:0][NODE_ROW_W-1:0] node_read_row_o,
    input  logic [NODE_BANKS-1:0][     ROW_W-1:0] node_rdata_i,
    input  logic [NODE_BANKS-1:0][LINK_ROW_W-1:0] link_rdata_i,

    // Tokens to emit
    output logic   [TOKEN_PORTS-1:0] token_valid_o,
    input  logic   [TOKEN_PORTS-1:0] token_ready_i,
    output token_t [TOKEN_PORTS-1:0] token_o,

    // Context reads and returns from emit
    input  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_read_i,
    output logic [TOKEN_PORTS-1:0][    ROW_W-1:0] context_tuple_o,
    input  logic [TOKEN_PORTS-1:0]                context_free_valid_i,
    input  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_free_i
);

  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = CONTEXTS / GROUPS;
  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned START_W = $clog2(LANES);
  localparam int unsigned COLUMNS = ROW_W / LANE_W;
  localparam int unsigned TOKEN_PUSH = SLOTS_PER_CYCLE + 1;
  localparam int unsigned TOKEN_QUEUE_DEPTH = 8;
  localparam int unsigned TOKEN_COUNT_W = $clog2(TOKEN_QUEUE_DEPTH + 1);

  // A walk holds back its latest match until it knows whether another
  // follows, so that most walks end with a MATCH marked last and need no
  // RETIRE token. Each port has this many held tuples.
  localparam int unsigned HOLD_ENTRIES = 8;
  localparam int unsigned HOLD_W = $clog2(HOLD_ENTRIES);

  // Hops stop issuing for a port once its token queue holds this many
  localparam int unsigned PORT_OPEN_LIMIT = 4;

  typedef struct packed {
    logic [CONTEXT_W-1:0] context_id;
    token_kind_e          kind;
    logic                 last;
    logic [ROW_W/2-1:0]   low;
  } token_low_t;

  // Job settings
  tuple_size_e probe_size_q;
  tuple_size_e build_size_q;
  key_width_e key_width_q;
  logic [TABLE_NUMBER_W-1:0] table_number_q;

  // Beat stage
  logic in_valid_q;
  bucket_beat_t in_beat_q;
  logic in_take;
  logic in_consume;
  logic last_taken_q;
  logic wide;
  logic wide_second;
  logic [LANES-1:0] tuple_valid;
  logic [COUNT_W-1:0] tuple_count;
  logic [LANES-1:0][CONTEXT_W-1:0] tuple_context;
  logic [CONTEXT_W-1:0] wide_context_q;
  logic [BUCKET_W-1:0] wide_bucket_q;

  // Free contexts and allocation candidates
  logic [GROUPS-1:0] candidate_valid_q;
  logic [GROUPS-1:0] candidate_valid_d;
  logic [GROUPS-1:0][CONTEXT_W-1:0] candidate_q;
  logic [GROUPS-1:0][CONTEXT_W-1:0] candidate_d;
  logic [GROUPS-1:0][COUNT_W-1:0] candidate_rank;
  logic [COUNT_W-1:0] candidate_count;
  logic [GROUPS-1:0] candidate_used;
  logic [CONTEXTS-1:0] candidate_mask;
  logic [CONTEXTS-1:0] allocate_mask;
  logic contexts_ok;
  logic all_free;

  // Head lookups
  logic [LANES-1:0] head_push;
  logic [LANES-1:0][CONTEXT_W-1:0] head_push_context;
  logic [LANES-1:0][BUCKET_W-1:0] head_push_bucket;
  logic heads_ok;
  logic [TABLE_BANKS-1:0] head_bank_ready;
  logic [SLOTS_PER_CYCLE-1:0] entry_valid;
  logic [SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] entry_context;
  head_entry_t [SLOTS_PER_CYCLE-1:0] entry;

  // Context state
  logic [CONTEXTS-1:0][NODE_W-1:0] context_node;
  logic [CONTEXTS-1:0][NODE_BANK_W-1:0] context_bank;
  logic [CONTEXTS-1:0] free;
  logic [CONTEXTS-1:0] hop_wait;
  logic [CONTEXTS-1:0] hop_busy;
  logic [CONTEXTS-1:0] signal_pending;
  logic [CONTEXTS-1:0] signal_defer;
  logic [CONTEXTS-1:0] signal_last;
  logic [CONTEXTS-1:0] hop_issue_mask;

  // Hops
  logic [CONTEXTS-1:0] hop_taken;
  logic [SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] key_read;
  logic [SLOTS_PER_CYCLE-1:0][LANE_W-1:0] key;

  // Result stage
  logic [SLOTS_PER_CYCLE-1:0] result_valid_q;
  logic [SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] result_context_q;
  logic [SLOTS_PER_CYCLE-1:0] result_match_q;
  logic [SLOTS_PER_CYCLE-1:0] result_end_q;
  logic [SLOTS_PER_CYCLE-1:0][NODE_W-1:0] result_next_q;
  logic [SLOTS_PER_CYCLE-1:0][ROW_W-1:0] result_tuple_q;
  logic [SLOTS_PER_CYCLE-1:0] result_held;

  // Held matches
  logic [CONTEXTS-1:0] held_match;
  logic [CONTEXTS-1:0] held_last;
  logic [CONTEXTS-1:0][HOLD_W-1:0] held_entry;
  logic [SLOTS_PER_CYCLE-1:0] hold_request;
  logic [SLOTS_PER_CYCLE-1:0] hold_grant;
  logic [SLOTS_PER_CYCLE-1:0][HOLD_W-1:0] hold_grant_entry;
  logic [SLOTS_PER_CYCLE-1:0] hold_write;
  logic [SLOTS_PER_CYCLE-1:0][HOLD_W-1:0] hold_write_entry;
  logic [SLOTS_PER_CYCLE-1:0] hold_slot_release;
  logic [SLOTS_PER_CYCLE-1:0] result_port;
  logic [SLOTS_PER_CYCLE-1:0][HOLD_W-1:0] result_entry;
  logic [SLOTS_PER_CYCLE-1:0][ROW_W-1:0] held_slot_tuple;
  logic [TOKEN_PORTS-1:0] hold_port_release;
  logic [TOKEN_PORTS-1:0][HOLD_W-1:0] hold_port_entry;
  logic [TOKEN_PORTS-1:0][ROW_W-1:0] held_port_tuple;
  logic hold_empty;

  // Tokens
  logic [SLOTS_PER_CYCLE-1:0] slot_push;
  logic [SLOTS_PER_CYCLE-1:0] slot_push_held;
  logic [SLOTS_PER_CYCLE-1:0] slot_push_last;
  logic [SLOTS_PER_CYCLE-1:0] slot_accepted;
  logic [TOKEN_PORTS-1:0][TOKEN_PUSH-1:0] token_push;
  token_t [TOKEN_PORTS-1:0][TOKEN_PUSH-1:0] token_in;
  logic [TOKEN_PORTS-1:0] token_queue_ready;
  logic [TOKEN_PORTS-1:0][TOKEN_COUNT_W-1:0] token_count;
  logic [TOKEN_PORTS-1:0] port_open;
  context_pick_t [TOKEN_PORTS-1:0] signal_pick;
  context_pick_t [TOKEN_PORTS-1:0] release_pick;
  logic [TOKEN_PORTS-1:0] side_accepted;
  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] side_pointer_q;

  // Context store ports
  logic [COLUMNS-1:0] store_write_valid;
  logic [COLUMNS-1:0][CONTEXT_W-1:0] store_write_context;
  logic [COLUMNS-1:0][LANE_W-1:0] store_write_data;
  logic [LANES-1:0] start_valid;
  logic [LANES-1:0][START_W-1:0] start_lane;
  logic [LANES-1:0][LANE_W-1:0] start_key;

  // Register the job settings
  // They are stable from the take of the job, long before the first beat,
  // so a copy here keeps the wires from the sequencer off the beat path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_size_q <= TUPLE_8;
      build_size_q <= TUPLE_8;
      key_width_q <= KEY_32;
      table_number_q <= '0;
    end else begin
      probe_size_q <= probe_size_i;
      build_size_q <= build_size_i;
      key_width_q <= key_width_i;
      table_number_q <= table_number_i;
    end
  end

  // Take beats, and drop them while aborting
  assign beat_ready_o = abort_i || !in_valid_q || in_consume;
  assign in_take = beat_valid_i && beat_ready_o && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= 1'b0;
      last_taken_q <= 1'b0;
    end else if (abort_i || start_i) begin
      in_valid_q   <= 1'b0;
      last_taken_q <= 1'b0;
    end else begin
      if (in_take) begin
        in_valid_q <= 1'b1;
      end else if (in_consume) begin
        in_valid_q <= 1'b0;
      end
      if (in_take && beat_i.last) begin
        last_taken_q <= 1'b1;
      end else if (done_o) begin
        last_taken_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) in_beat_q <= beat_i;
  end

  // Find the tuples that start in the beat
  // A 64-byte tuple takes its context with its first beat and goes to the
  // head table with its second, so emit never reads a half-written tuple.
  assign wide = (probe_size_q == TUPLE_64);
  assign wide_second = wide && !in_beat_q.tuple_start[0];

  always_comb begin
    tuple_count = '0;
    for (int unsigned tuple = 0; tuple < LANES; tuple++) begin
      automatic int unsigned lane = tuple << probe_size_q[1:0];
      automatic logic [START_W-1:0] start = START_W'(lane);
      tuple_valid[tuple] = (lane < LANES) && in_beat_q.lane_valid[start] &&
          in_beat_q.tuple_start[start];
      tuple_count = tuple_count + COUNT_W'(tuple_valid[tuple]);
    end
  end

  // Rank the allocation candidates
  always_comb begin
    candidate_count = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      candidate_rank[group] = candidate_count;
      candidate_count = candidate_count + COUNT_W'(candidate_valid_q[group]);
    end
  end

  // Give tuple j the j-th valid candidate
  always_comb begin
    for (int unsigned tuple = 0; tuple < LANES; tuple++) begin
      tuple_context[tuple] = '0;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        if (candidate_valid_q[group] && (candidate_rank[group] == COUNT_W'(tuple))) begin
          tuple_context[tuple] = candidate_q[group];
        end
      end
    end
  end

  assign contexts_ok = wide_second || (tuple_count <= candidate_count);

  // Route each tuple to its head bank queue
  always_comb begin
    head_push = '0;
    head_push_context = '0;
    head_push_bucket = '0;
    if (wide) begin
      head_push[0] = wide_second;
      head_push_context[0] = wide_context_q;
      head_push_bucket[0] = wide_bucket_q;
    end else begin
      for (int unsigned tuple = 0; tuple < LANES; tuple++) begin
        head_push[tuple] = tuple_valid[tuple];
        head_push_context[tuple] = tuple_context[tuple];
        head_push_bucket[tuple] = in_beat_q.part[(tuple<<probe_size_q[1:0])%LANES];
      end
    end
  end

  always_comb begin
    heads_ok = 1'b1;
    for (int unsigned tuple = 0; tuple < LANES; tuple++) begin
      if (head_push[tuple] && !head_bank_ready[head_bank(head_push_bucket[tuple])]) begin
        heads_ok = 1'b0;
      end
    end
  end

  assign in_consume = in_valid_q && !abort_i && contexts_ok && heads_ok;

  // Remember the context of a 64-byte tuple for its second beat
  always_ff @(posedge clk_i) begin
    if (in_consume && wide && !wide_second) begin
      wide_context_q <= tuple_context[0];
      wide_bucket_q  <= in_beat_q.part[0];
    end
  end

  // Write the beat into the context store
  always_comb begin
    for (int unsigned column = 0; column < COLUMNS; column++) begin
      automatic int unsigned lane = column % LANES;
      store_write_data[column] = in_beat_q.data[lane];
      if (column < LANES) begin
        store_write_valid[column]   = in_consume && !wide_second && in_beat_q.lane_valid[lane];
        store_write_context[column] = tuple_context[(lane>>probe_size_q[1:0])%LANES];
      end else begin
        store_write_valid[column]   = in_consume && wide_second && in_beat_q.lane_valid[lane];
        store_write_context[column] = wide_context_q;
      end
    end
    for (int unsigned tuple = 0; tuple < LANES; tuple++) begin
      automatic int unsigned lane = (tuple << probe_size_q[1:0]) % LANES;
      start_valid[tuple] = in_consume && !wide_second && tuple_valid[tuple];
      start_lane[tuple]  = START_W'(lane);
      start_key[tuple]   = in_beat_q.data[lane];
    end
  end

  lhj_bp_probe_store #(
      .KEY_READS(SLOTS_PER_CYCLE)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .probe_size_i   (probe_size_q),
      .write_valid_i  (store_write_valid),
      .write_context_i(store_write_context),
      .write_data_i   (store_write_data),
      .start_valid_i  (start_valid),
      .start_context_i(tuple_context),
      .start_lane_i   (start_lane),
      .start_key_i    (start_key),
      .key_read_i     (key_read),
      .key_o          (key),
      .tuple_read_i   (context_read_i),
      .tuple_o        (context_tuple_o)
  );

  // Refill the allocation candidates
  // Group g holds the contexts whose low bits are g, so a candidate is found
  // by a 16-bit search and taken out of the free set while it waits.
  always_comb begin
    candidate_valid_d = candidate_valid_q;
    candidate_d = candidate_q;
    candidate_used = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      candidate_used[group] = in_consume && !wide_second && candidate_valid_q[group] &&
          (candidate_rank[group] < tuple_count);
      if (!candidate_valid_q[group] || candidate_used[group]) begin
        candidate_valid_d[group] = 1'b0;
        for (int index = GROUP_SIZE - 1; index >= 0; index--) begin
          if (free[index*GROUPS+group]) begin
            candidate_valid_d[group] = 1'b1;
            candidate_d[group] = CONTEXT_W'(index * GROUPS + group);
          end
        end
      end
    end
  end

  always_comb begin
    candidate_mask = '0;
    allocate_mask  = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (candidate_valid_q[group]) candidate_mask[candidate_q[group]] = 1'b1;
      if (candidate_used[group]) allocate_mask[candidate_q[group]] = 1'b1;
    end
  end

  assign all_free = &(free | candidate_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= '0;
      candidate_q <= '0;
    end else if (abort_i) begin
      candidate_valid_q <= '0;
      candidate_q <= '0;
    end else begin
      candidate_valid_q <= candidate_valid_d;
      candidate_q <= candidate_d;
    end
  end

  lhj_bp_probe_head u_head (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort_i),
      .push_i           (head_push & {LANES{in_consume}}),
      .push_context_i   (head_push_context),
      .push_bucket_i    (head_push_bucket),
      .bank_ready_o     (head_bank_ready),
      .head_read_valid_o(head_read_valid_o),
      .head_read_row_o  (head_read_row_o),
      .head_rdata_i     (head_rdata_i),
      .entry_valid_o    (entry_valid),
      .entry_context_o  (entry_context),
      .entry_o          (entry)
  );

  // Hold back contexts of a port whose token queue is filling
  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      port_open[port] = (token_count[port] < TOKEN_COUNT_W'(PORT_OPEN_LIMIT));
    end
  end

  lhj_bp_probe_hop #(
      .HOLD_W(HOLD_W)
  ) u_hop (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .abort_i            (abort_i),
      .build_size_i       (build_size_q),
      .key_width_i        (key_width_q),
      .wait_i             (hop_wait),
      .bank_i             (context_bank),
      .node_i             (context_node),
      .port_open_i        (port_open),
      .taken_o            (hop_taken),
      .issue_o            (hop_issue_mask),
      .held_i             (held_match),
      .held_entry_i       (held_entry),
      .node_read_valid_o  (node_read_valid_o),
      .node_read_row_o    (node_read_row_o),
      .node_rdata_i       (node_rdata_i),
      .link_rdata_i       (link_rdata_i),
      .key_read_o         (key_read),
      .key_i              (key),
      .result_valid_o     (result_valid_q),
      .result_context_o   (result_context_q),
      .result_match_o     (result_match_q),
      .result_end_o       (result_end_q),
      .result_next_o      (result_next_q),
      .result_tuple_o     (result_tuple_q),
      .result_held_o      (result_held),
      .result_held_entry_o(result_entry)
  );

  // Decide what each hop result sends
  // A match is held when an entry is free and the chain goes on. A result of
  // a context that holds a match sends the held tuple first, marked last at
  // the chain end.
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      result_port[slot] = result_context_q[slot][0];
      hold_request[slot] = result_valid_q[slot] && result_match_q[slot] && !result_held[slot] &&
          !result_end_q[slot];
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      automatic logic held = result_held[slot];
      automatic logic match = result_match_q[slot];
      automatic logic chain_end = result_end_q[slot];
      slot_push_held[slot] = held;
      slot_push[slot] = result_valid_q[slot] &&
          ((match && !held && !hold_grant[slot]) || (held && (match || chain_end)));
      slot_push_last[slot] = held ? (!match && chain_end) : chain_end;
      slot_accepted[slot] = !slot_push[slot] || token_queue_ready[result_port[slot]];
      hold_write[slot] = result_valid_q[slot] && match && slot_accepted[slot] &&
          (held || hold_grant[slot]);
      hold_write_entry[slot] = held ? result_entry[slot] : hold_grant_entry[slot];
      hold_slot_release[slot] = result_valid_q[slot] && held && !match && chain_end &&
          slot_accepted[slot];
    end
  end

  lhj_bp_probe_hold #(
      .SLOTS_PER_CYCLE(SLOTS_PER_CYCLE),
      .ENTRIES        (HOLD_ENTRIES)
  ) u_hold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (abort_i),
      .request_i     (hold_request),
      .request_port_i(result_port),
      .grant_o       (hold_grant),
      .grant_entry_o (hold_grant_entry),
      .write_i       (hold_write),
      .write_port_i  (result_port),
      .write_entry_i (hold_write_entry),
      .write_tuple_i (result_tuple_q),
      .slot_release_i(hold_slot_release),
      .slot_port_i   (result_port),
      .slot_entry_i  (result_entry),
      .port_release_i(hold_port_release),
      .port_entry_i  (hold_port_entry),
      .slot_tuple_o  (held_slot_tuple),
      .port_tuple_o  (held_port_tuple),
      .empty_o       (hold_empty)
  );

  // Pick the side token of each port
  // The side token releases a held last match, or else sends a DEFER or RETIRE.
  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      automatic logic [CONTEXTS-1:0] parity = {(CONTEXTS / 2) {(port == 0) ? 2'b01 : 2'b10}};
      release_pick[port] = pick_context(held_match & held_last & parity, side_pointer_q[port]);
      signal_pick[port] = pick_context(signal_pending & parity, side_pointer_q[port]);
      hold_port_entry[port] = held_entry[release_pick[port].index];
    end
  end

  // Offer tokens, hop results first and then the side token
  always_comb begin
    token_push = '0;
    token_in = '0;
    hold_port_release = '0;
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
        token_push[port][slot] = slot_push[slot] && (result_port[slot] == 1'(port));
        token_in[port][slot] = '{
            context_id: result_context_q[slot],
            kind: TOKEN_MATCH,
            last: slot_push_last[slot],
            build_tuple: slot_push_held[slot] ? held_slot_tuple[slot] : result_tuple_q[slot]
        };
      end
      token_push[port][SLOTS_PER_CYCLE] = (release_pick[port].found || signal_pick[port].found) &&
          !abort_i;
      side_accepted[port] = token_push[port][SLOTS_PER_CYCLE] && token_queue_ready[port];
      if (release_pick[port].found) begin
        hold_port_release[port] = side_accepted[port];
        token_in[port][SLOTS_PER_CYCLE] = '{
            context_id: release_pick[port].index,
            kind: TOKEN_MATCH,
            last: 1'b1,
            build_tuple: held_port_tuple[port]
        };
      end else begin
        token_in[port][SLOTS_PER_CYCLE] = '{
            context_id: signal_pick[port].index,
            kind: signal_defer[signal_pick[port].index] ? TOKEN_DEFER : TOKEN_RETIRE,
            last: signal_last[signal_pick[port].index],
            build_tuple: '0
        };
      end
    end
  end

  // Queue tokens per port
  // Each token is split over two queues that move together, so that no queue
  // array passes the 4,096-bit flop limit.
  for (genvar port = 0; port < TOKEN_PORTS; port++) begin : gen_token_queue
    token_low_t [TOKEN_PUSH-1:0] low_in;
    logic [TOKEN_PUSH-1:0][ROW_W/2-1:0] high_in;
    token_low_t low_out;
    logic [ROW_W/2-1:0] high_out;

    for (genvar push = 0; push < TOKEN_PUSH; push++) begin : gen_split
      assign low_in[push] = '{
              context_id: token_in[port][push].context_id,
              kind: token_in[port][push].kind,
              last: token_in[port][push].last,
              low: token_in[port][push].build_tuple[ROW_W/2-1:0]
          };
      assign high_in[push] = token_in[port][push].build_tuple[ROW_W-1:ROW_W/2];
    end

    lhj_mwq #(
        .data_t(token_low_t),
        .PUSH  (TOKEN_PUSH),
        .DEPTH (TOKEN_QUEUE_DEPTH)
    ) u_low_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (abort_i),
        .in_valid_i (token_push[port]),
        .in_data_i  (low_in),
        .in_ready_o (token_queue_ready[port]),
        .out_valid_o(token_valid_o[port]),
        .out_ready_i(token_ready_i[port]),
        .out_data_o (low_out),
        .count_o    (token_count[port])
    );

    lhj_mwq #(
        .data_t(logic [ROW_W/2-1:0]),
        .PUSH  (TOKEN_PUSH),
        .DEPTH (TOKEN_QUEUE_DEPTH)
    ) u_high_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (abort_i),
        .in_valid_i (token_push[port]),
        .in_data_i  (high_in),
        .in_ready_o (),
        .out_valid_o(),
        .out_ready_i(token_ready_i[port]),
        .out_data_o (high_out),
        .count_o    ()
    );

    assign token_o[port] = '{
            context_id: low_out.context_id,
            kind: low_out.kind,
            last: low_out.last,
            build_tuple: {high_out, low_out.low}
        };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_pointer_q <= '0;
    end else begin
      for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
        if (side_accepted[port]) begin
          side_pointer_q[port] <= token_in[port][SLOTS_PER_CYCLE].context_id;
        end
      end
    end
  end

  lhj_bp_probe_context #(
      .GROUPS(GROUPS),
      .HOLD_W(HOLD_W)
  ) u_context (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .abort_i               (abort_i),
      .build_size_i          (build_size_q),
      .table_number_i        (table_number_q),
      .candidate_valid_i     (candidate_valid_q),
      .candidate_i           (candidate_q),
      .candidate_used_i      (candidate_used),
      .candidate_next_valid_i(candidate_valid_d),
      .candidate_next_i      (candidate_d),
      .return_valid_i        (context_free_valid_i),
      .return_context_i      (context_free_i),
      .entry_valid_i         (entry_valid),
      .entry_context_i       (entry_context),
      .entry_i               (entry),
      .side_accepted_i       (side_accepted),
      .release_pick_i        (release_pick),
      .signal_pick_i         (signal_pick),
      .hop_taken_i           (hop_taken),
      .hop_issue_i           (hop_issue_mask),
      .result_valid_i        (result_valid_q),
      .result_context_i      (result_context_q),
      .result_held_i         (result_held),
      .result_match_i        (result_match_q),
      .result_end_i          (result_end_q),
      .result_next_i         (result_next_q),
      .slot_push_i           (slot_push),
      .slot_accepted_i       (slot_accepted),
      .hold_grant_i          (hold_grant),
      .hold_grant_entry_i    (hold_grant_entry),
      .free_o                (free),
      .hop_wait_o            (hop_wait),
      .hop_busy_o            (hop_busy),
      .signal_o              (signal_pending),
      .signal_defer_o        (signal_defer),
      .signal_last_o         (signal_last),
      .held_o                (held_match),
      .held_last_o           (held_last),
      .held_entry_o          (held_entry),
      .node_o                (context_node),
      .bank_o                (context_bank)
  );

  // Report the end of the phase
  assign done_o = last_taken_q && !in_valid_q && all_free && !abort_i;
  assign idle_o = !in_valid_q && all_free;

  // Assertions
  `LHJ_ASSERT(AllocateCandidate_A, (allocate_mask & ~candidate_mask) == '0)
  `LHJ_ASSERT(AllocateClean_A,
              (allocate_mask & (hop_wait | hop_busy | signal_pending | held_match | free)) == '0)
  `LHJ_ASSERT(HoldsEmptyWhenIdle_A, idle_o |-> hold_empty)
  `LHJ_ASSERT(CandidateNotFree_A, (candidate_mask & free) == '0)
  `LHJ_ASSERT(BeatKnown_A, beat_valid_i |-> !$isunknown(beat_i.lane_valid))
  `LHJ_ASSERT(WideFirstHalfNotLast_A, in_consume && wide && !wide_second |-> !in_beat_q.last)

  for (genvar port = 0; port < TOKEN_PORTS; port++) begin : gen_token_check
    `LHJ_ASSERT(TokenHeld_A,
                token_valid_o[port] && !token_ready_i[port] && !abort_i
                |=> abort_i || (token_valid_o[port] && $stable(
                    token_o[port]
                )))
    `LHJ_ASSERT(TokenOnItsPort_A, token_valid_o[port] |-> token_o[port].context_id[0] == 1'(port))
    `LHJ_ASSERT_KNOWN(TokenKnown_A, token_valid_o[port], token_o[port].context_id)
  end

  for (genvar slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin : gen_held_check
    `LHJ_ASSERT(HeldLookupCurrent_A,
                result_valid_q[slot] |-> result_held[slot] == held_match[result_context_q[slot]] &&
                (!result_held[slot] || result_entry[slot] == held_entry[result_context_q[slot]]))
  end

  `LHJ_COVER(MatchReplayed_C,
             result_valid_q[0] && result_match_q[0] && !token_queue_ready[result_context_q[0][0]])
  `LHJ_COVER(PoolEmpty_C, in_valid_q && !contexts_ok)

endmodule
