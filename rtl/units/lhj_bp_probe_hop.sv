// Probe chain hops

`include "lhj_assert.svh"

module lhj_bp_probe_hop
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
  import lhj_bp_probe_pkg::*;
#(
    parameter int unsigned HOLD_W = 3
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        abort_i,
    input tuple_size_e build_size_i,
    input key_width_e  key_width_i,

    // Contexts waiting for a hop, with the node and bank of their next hop
    input  logic [   CONTEXTS-1:0]                  wait_i,
    input  logic [   CONTEXTS-1:0][NODE_BANK_W-1:0] bank_i,
    input  logic [   CONTEXTS-1:0][     NODE_W-1:0] node_i,
    input  logic [TOKEN_PORTS-1:0]                  port_open_i,
    output logic [   CONTEXTS-1:0]                  taken_o,
    output logic [   CONTEXTS-1:0]                  issue_o,

    // Held matches of the contexts, looked up a cycle before the result
    input logic [CONTEXTS-1:0]             held_i,
    input logic [CONTEXTS-1:0][HOLD_W-1:0] held_entry_i,

    // Node and link reads
    output logic [NODE_BANKS-1:0]                 node_read_valid_o,
    output logic [NODE_BANKS-1:0][NODE_ROW_W-1:0] node_read_row_o,
    input  logic [NODE_BANKS-1:0][     ROW_W-1:0] node_rdata_i,
    input  logic [NODE_BANKS-1:0][LINK_ROW_W-1:0] link_rdata_i,

    // Probe keys from the context store, a cycle after the read
    output logic [SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] key_read_o,
    input  logic [SLOTS_PER_CYCLE-1:0][   LANE_W-1:0] key_i,

    // Hop results
    output logic [SLOTS_PER_CYCLE-1:0]                result_valid_o,
    output logic [SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] result_context_o,
    output logic [SLOTS_PER_CYCLE-1:0]                result_match_o,
    output logic [SLOTS_PER_CYCLE-1:0]                result_end_o,
    output logic [SLOTS_PER_CYCLE-1:0][   NODE_W-1:0] result_next_o,
    output logic [SLOTS_PER_CYCLE-1:0][    ROW_W-1:0] result_tuple_o,
    output logic [SLOTS_PER_CYCLE-1:0]                result_held_o,
    output logic [SLOTS_PER_CYCLE-1:0][   HOLD_W-1:0] result_held_entry_o
);

  localparam int unsigned STAGES = 3;

  // Bank candidates and slot issue
  logic [NODE_BANKS-1:0] bank_valid_q;
  logic [NODE_BANKS-1:0] bank_valid_d;
  logic [NODE_BANKS-1:0][CONTEXT_W-1:0] bank_context_q;
  logic [NODE_BANKS-1:0][CONTEXT_W-1:0] bank_context_d;
  logic [NODE_BANKS-1:0][CONTEXT_W-1:0] bank_pointer_q;
  logic [NODE_BANKS-1:0][CONTEXT_W-1:0] bank_pointer_d;
  logic [NODE_BANKS-1:0] bank_pop;
  logic [CONTEXTS-1:0] taken;
  logic [CONTEXTS-1:0] taken_q;
  logic [SLOTS_PER_CYCLE-1:0][SELECT_W-1:0] slot_pointer_q;
  logic [SLOTS_PER_CYCLE-1:0] slot_issue;
  logic [SLOTS_PER_CYCLE-1:0][SELECT_W-1:0] slot_select;
  logic [SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] slot_context;

  // Read stages
  logic [STAGES-1:0][SLOTS_PER_CYCLE-1:0] valid_q;
  logic [STAGES-1:0][SLOTS_PER_CYCLE-1:0][SELECT_W-1:0] select_q;
  logic [STAGES-1:0][SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] context_q;
  logic [STAGES-1:0][SLOTS_PER_CYCLE-1:0][NODE_W-1:0] node_q;
  logic [SLOTS_PER_CYCLE-1:0][LANE_W-1:0] key_q;

  // Compare stage
  logic [SLOTS_PER_CYCLE-1:0] compare_valid_q;
  logic [SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] compare_context_q;
  logic [SLOTS_PER_CYCLE-1:0][NODE_W-1:0] compare_node_q;
  logic [SLOTS_PER_CYCLE-1:0][LANE_W-1:0] compare_key_q;
  logic [SLOTS_PER_CYCLE-1:0][ROW_W-1:0] compare_row_q;
  logic [SLOTS_PER_CYCLE-1:0][LINK_ROW_W-1:0] compare_links_q;
  logic [SLOTS_PER_CYCLE-1:0] compare_match;
  logic [SLOTS_PER_CYCLE-1:0] compare_end;
  logic [SLOTS_PER_CYCLE-1:0][NODE_W-1:0] compare_next;
  logic [SLOTS_PER_CYCLE-1:0][ROW_W-1:0] compare_tuple;

  // Refill the bank candidates from the waiting contexts
  // A bank keeps one chosen context ready for its slot, and the waiting
  // contexts of a bank are served in turn from a rotating start, so a long
  // chain gets no more than its share of the bank. A chosen context leaves
  // the waiting set a cycle later, to keep the search off the path into that
  // set, and is masked here for that cycle.
  always_comb begin
    bank_valid_d = bank_valid_q;
    bank_context_d = bank_context_q;
    bank_pointer_d = bank_pointer_q;
    taken = '0;
    for (int unsigned bank = 0; bank < NODE_BANKS; bank++) begin
      if (!bank_valid_q[bank] || bank_pop[bank]) begin
        automatic logic [CONTEXTS-1:0] request;
        automatic context_pick_t pick;
        for (int unsigned context_id = 0; context_id < CONTEXTS; context_id++) begin
          request[context_id] = wait_i[context_id] && !taken_q[context_id] &&
              (bank_i[context_id] == NODE_BANK_W'(bank));
        end
        pick = pick_context(request, bank_pointer_q[bank]);
        bank_valid_d[bank] = pick.found;
        bank_context_d[bank] = pick.index;
        if (pick.found) begin
          bank_pointer_d[bank] = pick.index;
          taken[pick.index] = 1'b1;
        end
      end
    end
  end

  // Fill each slot from its banks in turn, skipping ports whose queue is filling
  always_comb begin
    bank_pop = '0;
    slot_issue = '0;
    slot_select = '0;
    slot_context = '0;
    issue_o = '0;
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      automatic logic [SLOT_BANKS-1:0] request;
      automatic select_pick_t pick;
      for (int unsigned select = 0; select < SLOT_BANKS; select++) begin
        automatic int unsigned bank = select * SLOTS_PER_CYCLE + slot;
        request[select] = bank_valid_q[bank] && port_open_i[bank_context_q[bank][0]];
      end
      pick = pick_select(request, slot_pointer_q[slot]);
      if (pick.found && !abort_i) begin
        slot_issue[slot] = 1'b1;
        slot_select[slot] = pick.index;
        slot_context[slot] = bank_context_q[32'(pick.index)*SLOTS_PER_CYCLE+slot];
        bank_pop[32'(pick.index)*SLOTS_PER_CYCLE+slot] = 1'b1;
        issue_o[slot_context[slot]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_valid_q <= '0;
      bank_context_q <= '0;
      bank_pointer_q <= '0;
      taken_q <= '0;
      slot_pointer_q <= '0;
      valid_q <= '0;
      select_q <= '0;
      context_q <= '0;
      node_q <= '0;
    end else if (abort_i) begin
      bank_valid_q <= '0;
      taken_q <= '0;
      valid_q <= '0;
    end else begin
      taken_q <= taken;
      bank_valid_q <= bank_valid_d;
      bank_context_q <= bank_context_d;
      bank_pointer_q <= bank_pointer_d;
      for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
        valid_q[0][slot] <= slot_issue[slot];
        if (slot_issue[slot]) begin
          slot_pointer_q[slot] <= slot_select[slot] + 1'b1;
          select_q[0][slot] <= slot_select[slot];
          context_q[0][slot] <= slot_context[slot];
          node_q[0][slot] <= node_i[slot_context[slot]];
        end
      end
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        valid_q[stage]   <= valid_q[stage-1];
        select_q[stage]  <= select_q[stage-1];
        context_q[stage] <= context_q[stage-1];
        node_q[stage]    <= node_q[stage-1];
      end
    end
  end

  // Drive the bank ports and the key reads from the slots
  always_comb begin
    for (int unsigned bank = 0; bank < NODE_BANKS; bank++) begin
      node_read_valid_o[bank] = valid_q[0][bank%SLOTS_PER_CYCLE] &&
          (select_q[0][bank%SLOTS_PER_CYCLE] == SELECT_W'(bank / SLOTS_PER_CYCLE));
      node_read_row_o[bank] = node_row(node_q[0][bank%SLOTS_PER_CYCLE], build_size_i);
    end
  end

  assign key_read_o = context_q[0];
  assign taken_o = taken_q;

  // Capture the probe key a cycle after the request, and the row a cycle later
  always_ff @(posedge clk_i) begin
    key_q <= key_i;
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      automatic int unsigned bank = 32'(select_q[STAGES-1][slot]) * SLOTS_PER_CYCLE + slot;
      compare_context_q[slot] <= context_q[STAGES-1][slot];
      compare_node_q[slot] <= node_q[STAGES-1][slot];
      compare_key_q[slot] <= key_q[slot];
      compare_row_q[slot] <= node_rdata_i[bank];
      compare_links_q[slot] <= link_rdata_i[bank];
    end
  end

  // Compare the node with the probe key
  for (genvar slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin : gen_match
    lhj_bp_probe_match u_match (
        .build_size_i (build_size_i),
        .key_width_i  (key_width_i),
        .node_i       (compare_node_q[slot]),
        .key_i        (compare_key_q[slot]),
        .row_i        (compare_row_q[slot]),
        .links_i      (compare_links_q[slot]),
        .match_o      (compare_match[slot]),
        .end_o        (compare_end[slot]),
        .next_o       (compare_next[slot]),
        .build_tuple_o(compare_tuple[slot])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= '0;
      result_valid_o  <= '0;
    end else if (abort_i) begin
      compare_valid_q <= '0;
      result_valid_o  <= '0;
    end else begin
      compare_valid_q <= valid_q[STAGES-1];
      result_valid_o  <= compare_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    result_context_o <= compare_context_q;
    result_match_o <= compare_match;
    result_end_o <= compare_end;
    result_next_o <= compare_next;
    result_tuple_o <= compare_tuple;
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      result_held_o[slot] <= held_i[compare_context_q[slot]];
      result_held_entry_o[slot] <= held_entry_i[compare_context_q[slot]];
    end
  end

  // Check that the slots of a cycle read distinct banks for distinct contexts
  for (genvar first = 0; first < SLOTS_PER_CYCLE; first++) begin : gen_slot_check
    for (genvar second = first + 1; second < SLOTS_PER_CYCLE; second++) begin : gen_pair
      `LHJ_ASSERT(DistinctSlotBanks_A,
                  valid_q[0][first] && valid_q[0][second]
                  |-> {select_q[0][first], 2'(first)} != {select_q[0][second], 2'(second)})
      `LHJ_ASSERT(
          DistinctSlotContexts_A,
          valid_q[0][first] && valid_q[0][second] |-> context_q[0][first] != context_q[0][second])
    end
  end
  `LHJ_ASSERT(TakenWaiting_A, (taken_o & ~wait_i) == '0)
  `LHJ_COVER(AllSlotsBusy_C, valid_q[0] == '1)

`ifndef SYNTHESIS
  localparam int unsigned LONG_WALK = 16;

  logic [NODE_BANKS-1:0] bank_contended;
  logic [NODE_BANKS-1:0] bank_port_held;
  logic [CONTEXTS-1:0][4:0] walk_hops_q;
  logic [CONTEXTS-1:0] walk_long;

  // Mark banks with a candidate and another waiting context, and candidates
  // whose token port is closed
  for (genvar bank = 0; bank < NODE_BANKS; bank++) begin : gen_bank_cover
    logic [CONTEXTS-1:0] waiting;
    for (genvar context_id = 0; context_id < CONTEXTS; context_id++) begin : gen_waiting
      assign waiting[context_id] = wait_i[context_id] && !taken_q[context_id] &&
          (bank_i[context_id] == NODE_BANK_W'(bank));
    end
    assign bank_contended[bank] = bank_valid_q[bank] && (waiting != '0);
    assign bank_port_held[bank] = bank_valid_q[bank] && !port_open_i[bank_context_q[bank][0]];
  end

  // Count the hops of each walk up to LONG_WALK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_hops_q <= '0;
    end else if (abort_i) begin
      walk_hops_q <= '0;
    end else begin
      for (int unsigned context_id = 0; context_id < CONTEXTS; context_id++) begin
        if (issue_o[context_id] && (walk_hops_q[context_id] < 5'(LONG_WALK))) begin
          walk_hops_q[context_id] <= walk_hops_q[context_id] + 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
        if (result_valid_o[slot] && result_end_o[slot]) begin
          walk_hops_q[result_context_o[slot]] <= '0;
        end
      end
    end
  end

  for (genvar context_id = 0; context_id < CONTEXTS; context_id++) begin : gen_walk_cover
    assign walk_long[context_id] = (walk_hops_q[context_id] == 5'(LONG_WALK));
  end
`endif

  `LHJ_COVER(BankConflict_C, bank_contended != '0)
  `LHJ_COVER(EmitHoldsHop_C, (bank_port_held != '0) && (slot_issue != '0))
  `LHJ_COVER(LongWalk_C, walk_long != '0)

endmodule
