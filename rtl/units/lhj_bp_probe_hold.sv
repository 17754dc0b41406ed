// Probe held match buffers

`include "lhj_assert.svh"

module lhj_bp_probe_hold
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter int unsigned SLOTS_PER_CYCLE = 4,
    parameter int unsigned ENTRIES = 8,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(SLOTS_PER_CYCLE + 1)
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
  logic [TOKEN_PORTS-1:0][ENTRIES-1:0] free_ok_q;
  logic [TOKEN_PORTS-1:0][ENTRIES-1:0] free_ok_d;
  logic [TOKEN_PORTS-1:0][ENTRIES-1:0][ENTRY_W-1:0] free_entry_q;
  logic [TOKEN_PORTS-1:0][ENTRIES-1:0][ENTRY_W-1:0] free_entry_d;
  logic [TOKEN_PORTS-1:0][COUNT_W-1:0] granted_q;
  logic [TOKEN_PORTS-1:0][COUNT_W-1:0] granted_d;
  logic [TOKEN_PORTS-1:0][SLOTS_PER_CYCLE-1:0][ROW_W-1:0] slot_data;
  logic [TOKEN_PORTS-1:0][ROW_W-1:0] port_data;

  // Grant the free entries of a port to its requests in slot order
  // The list is made from the valid bits of the cycle before, so that no
  // count of free entries lies on the path of a grant. The entries granted in
  // that cycle lead the list and are skipped. An entry freed in that cycle
  // can move an entry of the list, so every grant is checked against the
  // valid bits too, and a refused one only costs a held match.
  always_comb begin
    grant_o = '0;
    grant_entry_o = '0;
    granted_d = '0;
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      automatic logic port = request_port_i[slot];
      automatic int unsigned rank = 32'(granted_q[port]);
      for (int unsigned earlier = 0; earlier < slot; earlier++) begin
        if (request_i[earlier] && (request_port_i[earlier] == port)) rank++;
      end
      grant_entry_o[slot] = free_entry_q[port][rank%ENTRIES];
      grant_o[slot] = request_i[slot] && (rank < ENTRIES) && free_ok_q[port][rank%ENTRIES] &&
          !valid_q[port][grant_entry_o[slot]];
      if (grant_o[slot]) granted_d[port] = granted_d[port] + 1'b1;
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

  // List the first free entries of each port for the next cycle
  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      automatic int unsigned seen = 0;
      free_ok_d[port] = '0;
      free_entry_d[port] = '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (!valid_q[port][entry]) begin
          free_ok_d[port][seen] = 1'b1;
          free_entry_d[port][seen] = ENTRY_W'(entry);
          seen++;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      free_ok_q <= '1;
      granted_q <= '0;
      for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
        for (int unsigned rank = 0; rank < ENTRIES; rank++) begin
          free_entry_q[port][rank] <= ENTRY_W'(rank);
        end
      end
    end else if (clear_i) begin
      valid_q   <= '0;
      free_ok_q <= '1;
      granted_q <= '0;
      for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
        for (int unsigned rank = 0; rank < ENTRIES; rank++) begin
          free_entry_q[port][rank] <= ENTRY_W'(rank);
        end
      end
    end else begin
      valid_q <= valid_d;
      free_ok_q <= free_ok_d;
      free_entry_q <= free_entry_d;
      granted_q <= granted_d;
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
    `LHJ_ASSERT(PortReleaseHeld_A,
                port_release_i[port] && !clear_i |-> valid_q[port][port_entry_i[port]])
  end

endmodule
