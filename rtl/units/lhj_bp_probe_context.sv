// Probe context state

`include "lhj_assert.svh"

module lhj_bp_probe_context
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
  import lhj_bp_probe_pkg::*;
#(
    parameter int unsigned GROUPS = 4,
    parameter int unsigned HOLD_W = 3
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             abort_i,
    input tuple_size_e                      build_size_i,
    input logic        [TABLE_NUMBER_W-1:0] table_number_i,

    // Allocation candidates, as registered and as found for the next cycle
    input logic [GROUPS-1:0]                candidate_valid_i,
    input logic [GROUPS-1:0][CONTEXT_W-1:0] candidate_i,
    input logic [GROUPS-1:0]                candidate_used_i,
    input logic [GROUPS-1:0]                candidate_next_valid_i,
    input logic [GROUPS-1:0][CONTEXT_W-1:0] candidate_next_i,

    // Contexts returned by emit
    input logic [TOKEN_PORTS-1:0]                return_valid_i,
    input logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] return_context_i,

    // Head entries of the head slots
    input logic        [SLOTS_PER_CYCLE-1:0]                entry_valid_i,
    input logic        [SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] entry_context_i,
    input head_entry_t [SLOTS_PER_CYCLE-1:0]                entry_i,

    // Side tokens taken by the token queues
    input logic          [TOKEN_PORTS-1:0] side_accepted_i,
    input context_pick_t [TOKEN_PORTS-1:0] release_pick_i,
    input context_pick_t [TOKEN_PORTS-1:0] signal_pick_i,

    // Hops handed to the banks and issued
    input logic [CONTEXTS-1:0] hop_taken_i,
    input logic [CONTEXTS-1:0] hop_issue_i,

    // Hop results and what the token queues and hold buffers made of them
    input logic [SLOTS_PER_CYCLE-1:0]                result_valid_i,
    input logic [SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] result_context_i,
    input logic [SLOTS_PER_CYCLE-1:0]                result_held_i,
    input logic [SLOTS_PER_CYCLE-1:0]                result_match_i,
    input logic [SLOTS_PER_CYCLE-1:0]                result_end_i,
    input logic [SLOTS_PER_CYCLE-1:0][   NODE_W-1:0] result_next_i,
    input logic [SLOTS_PER_CYCLE-1:0]                slot_push_i,
    input logic [SLOTS_PER_CYCLE-1:0]                slot_accepted_i,
    input logic [SLOTS_PER_CYCLE-1:0]                hold_grant_i,
    input logic [SLOTS_PER_CYCLE-1:0][   HOLD_W-1:0] hold_grant_entry_i,

    // State of every context
    output logic [CONTEXTS-1:0]                  free_o,
    output logic [CONTEXTS-1:0]                  hop_wait_o,
    output logic [CONTEXTS-1:0]                  hop_busy_o,
    output logic [CONTEXTS-1:0]                  signal_o,
    output logic [CONTEXTS-1:0]                  signal_defer_o,
    output logic [CONTEXTS-1:0]                  signal_last_o,
    output logic [CONTEXTS-1:0]                  held_o,
    output logic [CONTEXTS-1:0]                  held_last_o,
    output logic [CONTEXTS-1:0][     HOLD_W-1:0] held_entry_o,
    output logic [CONTEXTS-1:0][     NODE_W-1:0] node_o,
    output logic [CONTEXTS-1:0][NODE_BANK_W-1:0] bank_o
);

  logic [CONTEXTS-1:0][NODE_W-1:0] context_node_q;
  logic [CONTEXTS-1:0][NODE_W-1:0] context_node_d;
  logic [CONTEXTS-1:0][NODE_BANK_W-1:0] context_bank_q;
  logic [CONTEXTS-1:0][NODE_BANK_W-1:0] context_bank_d;
  logic [CONTEXTS-1:0] free_q;
  logic [CONTEXTS-1:0] free_d;
  logic [CONTEXTS-1:0] hop_wait_q;
  logic [CONTEXTS-1:0] hop_wait_d;
  logic [CONTEXTS-1:0] hop_busy_q;
  logic [CONTEXTS-1:0] hop_busy_d;
  logic [CONTEXTS-1:0] signal_q;
  logic [CONTEXTS-1:0] signal_d;
  logic [CONTEXTS-1:0] signal_defer_q;
  logic [CONTEXTS-1:0] signal_defer_d;
  logic [CONTEXTS-1:0] signal_last_q;
  logic [CONTEXTS-1:0] signal_last_d;
  logic [CONTEXTS-1:0] sent_q;
  logic [CONTEXTS-1:0] sent_d;
  logic [CONTEXTS-1:0] held_q;
  logic [CONTEXTS-1:0] held_d;
  logic [CONTEXTS-1:0] held_last_q;
  logic [CONTEXTS-1:0] held_last_d;
  logic [CONTEXTS-1:0][HOLD_W-1:0] held_entry_q;
  logic [CONTEXTS-1:0][HOLD_W-1:0] held_entry_d;
  logic [CONTEXTS-1:0] self_free;
  logic [CONTEXTS-1:0] emit_free;

  // Update the contexts
  // Every event below touches a context in a different state, so no two of
  // them meet on one context in a cycle.
  always_comb begin
    free_d = free_q;
    hop_wait_d = hop_wait_q;
    hop_busy_d = hop_busy_q;
    signal_d = signal_q;
    signal_defer_d = signal_defer_q;
    signal_last_d = signal_last_q;
    sent_d = sent_q;
    held_d = held_q;
    held_last_d = held_last_q;
    held_entry_d = held_entry_q;
    context_node_d = context_node_q;
    context_bank_d = context_bank_q;
    self_free = '0;
    emit_free = '0;

    // Take candidates out of the free set and clear new contexts
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (candidate_next_valid_i[group] && (!candidate_valid_i[group] || candidate_used_i[group])) begin
        free_d[candidate_next_i[group]] = 1'b0;
      end
      if (candidate_used_i[group]) sent_d[candidate_i[group]] = 1'b0;
    end

    // Return contexts from emit
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      if (return_valid_i[port]) emit_free[return_context_i[port]] = 1'b1;
    end

    // Act on head entries
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      automatic logic [CONTEXT_W-1:0] context_id = entry_context_i[slot];
      automatic logic current = (entry_i[slot].number == table_number_i);
      automatic logic flag = current && entry_i[slot].flag;
      automatic logic has_node = current && entry_i[slot].has_node;
      if (entry_valid_i[slot]) begin
        context_node_d[context_id] = entry_i[slot].node;
        context_bank_d[context_id] = node_bank(entry_i[slot].node, build_size_i);
        if (flag) begin
          signal_d[context_id] = 1'b1;
          signal_defer_d[context_id] = 1'b1;
          signal_last_d[context_id] = !has_node;
        end else if (has_node) begin
          hop_wait_d[context_id] = 1'b1;
        end else begin
          self_free[context_id] = 1'b1;
        end
      end
    end

    // Send side tokens, and walk on after a DEFER
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      if (side_accepted_i[port] && release_pick_i[port].found) begin
        held_d[release_pick_i[port].index] = 1'b0;
      end else if (side_accepted_i[port]) begin
        automatic logic [CONTEXT_W-1:0] context_id = signal_pick_i[port].index;
        signal_d[context_id] = 1'b0;
        sent_d[context_id]   = 1'b1;
        if (signal_defer_q[context_id] && !signal_last_q[context_id]) begin
          hop_wait_d[context_id] = 1'b1;
        end
      end
    end

    // Hand waiting contexts to their banks and mark hops in flight
    hop_wait_d = hop_wait_d & ~hop_taken_i;
    hop_busy_d = hop_busy_d | hop_issue_i;

    // Act on hop results
    // A result whose token does not fit is read again later from the same
    // node, so no token is lost and the order of a context's tokens holds.
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      automatic logic [CONTEXT_W-1:0] context_id = result_context_i[slot];
      automatic logic held = result_held_i[slot];
      automatic logic match = result_match_i[slot];
      automatic logic chain_end = result_end_i[slot];
      if (result_valid_i[slot]) begin
        hop_busy_d[context_id] = 1'b0;
        if (!slot_accepted_i[slot]) begin
          hop_wait_d[context_id] = 1'b1;
        end else begin
          if (slot_push_i[slot]) sent_d[context_id] = 1'b1;
          if (match && !held && hold_grant_i[slot]) begin
            held_d[context_id] = 1'b1;
            held_last_d[context_id] = 1'b0;
            held_entry_d[context_id] = hold_grant_entry_i[slot];
          end
          if (held && !match && chain_end) held_d[context_id] = 1'b0;
          if (held && match && chain_end) held_last_d[context_id] = 1'b1;
          if (!chain_end) begin
            context_node_d[context_id] = result_next_i[slot];
            context_bank_d[context_id] = node_bank(result_next_i[slot], build_size_i);
            hop_wait_d[context_id] = 1'b1;
          end else if (!match && !held && sent_q[context_id]) begin
            signal_d[context_id] = 1'b1;
            signal_defer_d[context_id] = 1'b0;
            signal_last_d[context_id] = 1'b1;
          end else if (!match && !held) begin
            self_free[context_id] = 1'b1;
          end
        end
      end
    end

    free_d = free_d | self_free | emit_free;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      hop_wait_q <= '0;
      hop_busy_q <= '0;
      signal_q <= '0;
      signal_defer_q <= '0;
      signal_last_q <= '0;
      sent_q <= '0;
      held_q <= '0;
      held_last_q <= '0;
      held_entry_q <= '0;
      context_node_q <= '0;
      context_bank_q <= '0;
    end else if (abort_i) begin
      free_q <= '1;
      hop_wait_q <= '0;
      hop_busy_q <= '0;
      signal_q <= '0;
      sent_q <= '0;
      held_q <= '0;
    end else begin
      free_q <= free_d;
      hop_wait_q <= hop_wait_d;
      hop_busy_q <= hop_busy_d;
      signal_q <= signal_d;
      signal_defer_q <= signal_defer_d;
      signal_last_q <= signal_last_d;
      sent_q <= sent_d;
      held_q <= held_d;
      held_last_q <= held_last_d;
      held_entry_q <= held_entry_d;
      context_node_q <= context_node_d;
      context_bank_q <= context_bank_d;
    end
  end

  assign free_o = free_q;
  assign hop_wait_o = hop_wait_q;
  assign hop_busy_o = hop_busy_q;
  assign signal_o = signal_q;
  assign signal_defer_o = signal_defer_q;
  assign signal_last_o = signal_last_q;
  assign held_o = held_q;
  assign held_last_o = held_last_q;
  assign held_entry_o = held_entry_q;
  assign node_o = context_node_q;
  assign bank_o = context_bank_q;

  // Assertions
  logic [CONTEXTS-1:0] candidate_mask;
  logic [CONTEXTS-1:0] owned;

  always_comb begin
    candidate_mask = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (candidate_valid_i[group]) candidate_mask[candidate_i[group]] = 1'b1;
    end
  end

  assign owned = ~free_q & ~candidate_mask;

  `LHJ_ASSERT(EmitFreesOwned_A, !abort_i |-> (emit_free & ~owned) == '0)
  `LHJ_ASSERT(SelfFreesOwned_A, !abort_i |-> (self_free & ~owned) == '0)
  `LHJ_ASSERT(OneFreePerContext_A, !abort_i |-> (self_free & emit_free) == '0)
  `LHJ_ASSERT(OneHopPerContext_A, (hop_issue_i & hop_busy_q) == '0)
  `LHJ_ASSERT(HopOfOwnedContext_A, (hop_issue_i & ~owned) == '0)

endmodule
