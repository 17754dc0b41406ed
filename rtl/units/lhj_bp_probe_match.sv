// Probe hop compare

module lhj_bp_probe_match
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input  tuple_size_e                  build_size_i,
    input  key_width_e                   key_width_i,
    input  logic        [    NODE_W-1:0] node_i,
    input  logic        [    LANE_W-1:0] key_i,
    input  logic        [     ROW_W-1:0] row_i,
    input  logic        [LINK_ROW_W-1:0] links_i,
    output logic                         match_o,
    output logic                         end_o,
    output logic        [    NODE_W-1:0] next_o,
    output logic        [     ROW_W-1:0] build_tuple_o
);

  localparam int unsigned ROW_LANES = ROW_W / LANE_W;
  localparam int unsigned OFFSET_W = $clog2(ROW_LANES);

  logic [2:0] slot;
  logic [OFFSET_W-1:0] offset;
  logic [ROW_LANES-1:0][LANE_W-1:0] row_lanes;
  logic [LANE_W-1:0] build_key;
  int unsigned tuple_lanes;

  // Place the node in its row
  assign slot = node_slot(node_i, build_size_i);
  assign offset = OFFSET_W'(slot << build_size_i[1:0]);
  assign tuple_lanes = 1 << build_size_i[1:0];

  // Select the build tuple
  assign row_lanes = row_i;

  always_comb begin
    build_tuple_o = '0;
    for (int unsigned lane = 0; lane < ROW_LANES; lane++) begin
      automatic logic [OFFSET_W-1:0] source = OFFSET_W'(lane) + offset;
      if (lane < tuple_lanes) begin
        build_tuple_o[lane*LANE_W+:LANE_W] = row_lanes[source];
      end
    end
  end

  // Compare keys, zero-extended from 32 bits
  assign build_key = build_tuple_o[LANE_W-1:0];
  always_comb begin
    if (key_width_i == KEY_64) begin
      match_o = (build_key == key_i);
    end else begin
      match_o = (build_key[31:0] == key_i[31:0]);
    end
  end

  // Follow the link, which points back at its own node at the chain end
  assign next_o = links_i[slot*NODE_W+:NODE_W];
  assign end_o  = (next_o == node_i);

endmodule
