// Probe held match buffers

`include "lhj_assert.svh"

module lhj_bp_probe_hold
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter int unsigned SLOTS_PER_CYCLE = 4,
    parameter int unsigned ENTRIES = 8,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned RANK_W = $clog2(SLOTS_PER_CYCLE)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Entries asked for by the hop slots, granted in slot order
    input  logic [SLOTS_PER_CYCLE-1:0]              request_i,
    input  logic [SLOTS_PER_CYCLE-1:0]              request_port_i,
    output logic [SLOTS_PER_CYCLE-1:0]              grant_o,
    output logic [SLOTS_PER_CYCLE-1:0][ENTRY_W-1:0] grant_entry_o,

    // Tuple writes, by new holders and by holders that replace their tuple
    input logic [SLOTS_PER_CYCLE-1:0]              write_i,
    input logic [SLOTS_PER_CYCLE-1:0]              write_port_i,
    input logic [SLOTS_PER_CYCLE-1:0][ENTRY_W-1:0] write_entry_i,
    input logic [SLOTS_PER_CYCLE-1:0][  ROW_W-1:0] write_tuple_i,

    // Releases from the hop slots and from the release path of each port
    input logic [SLOTS_PER_CYCLE-1:0]              slot_release_i,
    input logic [SLOTS_PER_CYCLE-1:0]              slot_port_i,
    input logic [SLOTS_PER_CYCLE-1:0][ENTRY_W-1:0] slot_entry_i,
    input logic [    TOKEN_PORTS-1:0]              port_release_i,
    input logic [    TOKEN_PORTS-1:0][ENTRY_W-1:0] port_entry_i,

    // Held tuples of the entries named above
    output logic [SLOTS_PER_CYCLE-1:0][ROW_W-1:0] slot_tuple_o,
    output logic [    TOKEN_PORTS-1:0][ROW_W-1:0] port_tuple_o,

    output logic empty_o
);

  logic [TOKEN_PORTS-1:0][ENTRIES-1:0] valid_q;
  logic [TOKEN_PORTS-1:0][ENTRIES-1:0] valid_d;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0] offer_valid_q;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0] offer_valid_d;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0][ENTRY_W-1:0] offer_entry_q;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0][ENTRY_W-1:0] offer_entry_d;
  logic [TOKEN_PORTS-1:0][ENTRIES-1:0] offered;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0] spare_valid;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0][ENTRY_W-1:0] spare_entry;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0][RANK_W-1:0] offer_rank;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0] ranked_valid_q;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0] ranked_valid_d;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0][ENTRY_W-1:0] ranked_entry_q;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0][ENTRY_W-1:0] ranked_entry_d;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0] fill_valid;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0][ENTRY_W-1:0] fill_entry;
  logic [SLOTS_PER_CYCLE-1:0][RANK_W-1:0] request_rank;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0][ROW_W-1:0] slot_data;
  logic [TOKEN_PORTS-1:0][ROW_W-1:0] port_data;

  // Rank the valid offers of each port and find the entry that refills each
  // offer, all from the registers
  // An empty offer takes the next spare in the order of the empty ones, and a
  // valid offer the spare after all of those at its own rank, because a
  // cycle's grants take the valid offers of lowest rank.
  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      automatic int unsigned valid_count = 0;
      automatic int unsigned empty_count = 0;
      for (int unsigned offer = 0; offer < SLOTS_PER_CYCLE; offer++) begin
        offer_rank[port][offer] = RANK_W'(valid_count);
        if (offer_valid_q[port][offer]) valid_count++;
        else empty_count++;
      end
      for (int unsigned offer = 0; offer < SLOTS_PER_CYCLE; offer++) begin
        automatic int unsigned spare = 0;
        if (offer_valid_q[port][offer]) spare = empty_count + 32'(offer_rank[port][offer]);
        else spare = 32'(offer) - 32'(offer_rank[port][offer]);
        fill_valid[port][offer] = (spare < SLOTS_PER_CYCLE) &&
            spare_valid[port][spare%SLOTS_PER_CYCLE];
        fill_entry[port][offer] = spare_entry[port][spare%SLOTS_PER_CYCLE];
      end
    end
  end

  // Grant the valid offers of a port to its requests in slot order
  // The offers are also kept in rank order in registers of their own, so a
  // grant costs only the rank of its request among the earlier requests of
  // its port and a select of four.
  // The token queues and the context update wait on it in the same cycle.
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      automatic logic port = request_port_i[slot];
      request_rank[slot] = '0;
      for (int unsigned earlier = 0; earlier < slot; earlier++) begin
        if (request_i[earlier] && (request_port_i[earlier] == port)) request_rank[slot]++;
      end
      grant_entry_o[slot] = ranked_entry_q[port][request_rank[slot]];
      grant_o[slot] = request_i[slot] && ranked_valid_q[port][request_rank[slot]];
    end
  end

  // Update the valid bits
  always_comb begin
    valid_d = valid_q;
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      if (slot_release_i[slot]) valid_d[slot_port_i[slot]][slot_entry_i[slot]] = 1'b0;
      if (grant_o[slot]) valid_d[request_port_i[slot]][grant_entry_o[slot]] = 1'b1;
    end
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      if (port_release_i[port]) valid_d[port][port_entry_i[port]] = 1'b0;
    end
  end

  // Find a spare entry for each offer from the registers alone
  // A spare entry is neither held nor offered, so the spares of a port are
  // distinct from each other and from every offer. An entry released in this
  // cycle becomes a spare in the next.
  always_comb begin
    offered = '0;
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
        if (offer_valid_q[port][slot]) offered[port][offer_entry_q[port][slot]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      automatic int unsigned seen = 0;
      spare_valid[port] = '0;
      spare_entry[port] = '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (!valid_q[port][entry] && !offered[port][entry] && (seen < SLOTS_PER_CYCLE)) begin
          spare_valid[port][seen] = 1'b1;
          spare_entry[port][seen] = ENTRY_W'(entry);
          seen++;
        end
      end
    end
  end

  // Keep each offer until it is granted, then refill it
  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      for (int unsigned offer = 0; offer < SLOTS_PER_CYCLE; offer++) begin
        automatic logic taken = 1'b0;
        automatic logic keep;
        for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
          if (grant_o[slot] && (request_port_i[slot] == 1'(port)) &&
              (request_rank[slot] == offer_rank[port][offer])) begin
            taken = 1'b1;
          end
        end
        keep = offer_valid_q[port][offer] && !taken;
        offer_valid_d[port][offer] = keep || fill_valid[port][offer];
        offer_entry_d[port][offer] = keep ? offer_entry_q[port][offer] : fill_entry[port][offer];
      end
    end
  end

  // Rank the offers of the next cycle
  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      automatic int unsigned valid_count = 0;
      ranked_valid_d[port] = '0;
      ranked_entry_d[port] = '0;
      for (int unsigned offer = 0; offer < SLOTS_PER_CYCLE; offer++) begin
        if (offer_valid_d[port][offer]) begin
          ranked_valid_d[port][valid_count] = 1'b1;
          ranked_entry_d[port][valid_count] = offer_entry_d[port][offer];
          valid_count++;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      offer_valid_q <= '1;
      ranked_valid_q <= '1;
      for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
        for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
          offer_entry_q[port][slot]  <= ENTRY_W'(slot);
          ranked_entry_q[port][slot] <= ENTRY_W'(slot);
        end
      end
    end else if (clear_i) begin
      valid_q <= '0;
      offer_valid_q <= '1;
      ranked_valid_q <= '1;
      for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
        for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
          offer_entry_q[port][slot]  <= ENTRY_W'(slot);
          ranked_entry_q[port][slot] <= ENTRY_W'(slot);
        end
      end
    end else begin
      valid_q <= valid_d;
      offer_valid_q <= offer_valid_d;
      offer_entry_q <= offer_entry_d;
      ranked_valid_q <= ranked_valid_d;
      ranked_entry_q <= ranked_entry_d;
    end
  end

  // Keep the tuples of each port in an array of their own
  for (genvar port = 0; port < TOKEN_PORTS; port++) begin : gen_port
    logic [ROW_W-1:0] tuple_q[ENTRIES];

    always_ff @(posedge clk_i) begin
      for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
        if (write_i[slot] && (write_port_i[slot] == 1'(port))) begin
          tuple_q[write_entry_i[slot]] <= write_tuple_i[slot];
        end
      end
    end

    for (genvar slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin : gen_slot
      assign slot_data[port][slot] = tuple_q[slot_entry_i[slot]];
    end
    assign port_data[port] = tuple_q[port_entry_i[port]];
  end

  // Read held tuples
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      slot_tuple_o[slot] = slot_data[slot_port_i[slot]][slot];
    end
  end
  assign port_tuple_o = port_data;

  assign empty_o = (valid_q == '0);

  // Check that only held entries are released and only free ones granted
  for (genvar slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin : gen_check
    `LHJ_ASSERT(ReleaseHeld_A,
                slot_release_i[slot] && !clear_i |-> valid_q[slot_port_i[slot]][slot_entry_i[slot]])
    `LHJ_ASSERT(GrantFree_A, grant_o[slot] |-> !valid_q[request_port_i[slot]][grant_entry_o[slot]])
    `LHJ_ASSERT(WriteHeldOrGranted_A,
                write_i[slot] && !clear_i |-> valid_q[write_port_i[slot]][write_entry_i[slot]] ||
                grant_o[slot])
  end
  for (genvar first = 0; first < SLOTS_PER_CYCLE; first++) begin : gen_grant_check
    for (genvar second = first + 1; second < SLOTS_PER_CYCLE; second++) begin : gen_pair
      `LHJ_ASSERT(DistinctGrants_A,
                  grant_o[first] && grant_o[second] &&
                  (request_port_i[first] == request_port_i[second])
                  |-> grant_entry_o[first] != grant_entry_o[second])
    end
  end
  for (genvar port = 0; port < TOKEN_PORTS; port++) begin : gen_port_check
    for (genvar slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin : gen_offer_check
      `LHJ_ASSERT(OfferFree_A,
                  offer_valid_q[port][slot] |-> !valid_q[port][offer_entry_q[port][slot]])
    end
    `LHJ_ASSERT(PortReleaseHeld_A,
                port_release_i[port] && !clear_i |-> valid_q[port][port_entry_i[port]])
  end

endmodule
