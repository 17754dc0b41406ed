// Probe unit package

package lhj_bp_probe_pkg;

  import lhj_bp_pkg::*;

  // Hop and head slots
  // Slot k serves the banks whose number is k mod 4, so the four slots of a
  // cycle always read four distinct banks.
  localparam int unsigned SLOTS_PER_CYCLE = 4;
  localparam int unsigned SLOT_BANKS = NODE_BANKS / SLOTS_PER_CYCLE;
  localparam int unsigned SELECT_W = $clog2(SLOT_BANKS);

  typedef struct packed {
    logic found;
    logic [CONTEXT_W-1:0] index;
  } context_pick_t;

  typedef struct packed {
    logic found;
    logic [SELECT_W-1:0] index;
  } select_pick_t;

  // Find the first set bit of eight
  function automatic logic [3:0] first_of_eight(logic [7:0] bits);
    logic [3:0] first;
    first = '0;
    for (int index = 7; index >= 0; index--) begin
      if (bits[index]) first = {1'b1, 3'(index)};
    end
    return first;
  endfunction

  // Find the first set bit of 64 in two levels of eight
  function automatic context_pick_t first_context(logic [CONTEXTS-1:0] request);
    logic [7:0] group_any;
    logic [7:0][2:0] group_first;
    logic [3:0] group;
    logic [3:0] first;
    for (int unsigned index = 0; index < 8; index++) begin
      first = first_of_eight(request[index*8+:8]);
      group_any[index] = first[3];
      group_first[index] = first[2:0];
    end
    group = first_of_eight(group_any);
    return '{found: group[3], index: {group[2:0], group_first[group[2:0]]}};
  endfunction

  // Pick the first context after the last one picked, wrapping around
  // Both searches run side by side and the one above the last pick wins, to
  // keep the search of 64 contexts well within a clock.
  function automatic context_pick_t pick_context(logic [CONTEXTS-1:0] request,
                                                 logic [CONTEXT_W-1:0] last);
    logic [CONTEXTS-1:0] upper;
    context_pick_t upper_pick;
    context_pick_t any_pick;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      upper[index] = request[index] && (CONTEXT_W'(index) > last);
    end
    upper_pick = first_context(upper);
    any_pick   = first_context(request);
    return upper_pick.found ? upper_pick : any_pick;
  endfunction

  // Pick the first bank of a slot at or after start, wrapping around
  function automatic select_pick_t pick_select(logic [SLOT_BANKS-1:0] request,
                                               logic [SELECT_W-1:0] start);
    select_pick_t pick;
    pick = '0;
    for (int offset = SLOT_BANKS - 1; offset >= 0; offset--) begin
      if (request[SELECT_W'(offset)+start]) begin
        pick = '{found: 1'b1, index: SELECT_W'(offset) + start};
      end
    end
    return pick;
  endfunction

endpackage
