// Build unit types

package lhj_bp_build_pkg;

  import lhj_bp_pkg::*;

  // Link rows held while their links come in, one per link bank
  localparam int unsigned LINK_WINDOW = NODE_BANKS;

  // Head updates waiting for one head bank
  localparam int unsigned HEAD_QUEUE_DEPTH = 8;

  // Head update of one bucket from one beat
  // The oldest new node takes the bucket's old head as its link, and the newest
  // becomes the head.
  typedef struct packed {
    logic [HEAD_ROW_W-1:0] row;
    logic                  has_node;
    logic                  tail;
    logic [NODE_W-1:0]     first;
    logic [NODE_W-1:0]     newest;
  } head_update_t;

  // Link of one node
  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [NODE_W-1:0] link;
  } node_link_t;

endpackage
