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

  // Pick the first context at or after start, wrapping around
  function automatic context_pick_t pick_context(logic [CONTEXTS-1:0] request,
                                                 logic [CONTEXT_W-1:0] start);
    logic [CONTEXTS-1:0] upper;
    context_pick_t pick;
    upper = request & ~((CONTEXTS'(1) << start) - CONTEXTS'(1));
    pick  = '0;
    for (int index = CONTEXTS - 1; index >= 0; index--) begin
      if (request[index]) pick = '{found: 1'b1, index: CONTEXT_W'(index)};
    end
    for (int index = CONTEXTS - 1; index >= 0; index--) begin
      if (upper[index]) pick = '{found: 1'b1, index: CONTEXT_W'(index)};
    end
    return pick;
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
