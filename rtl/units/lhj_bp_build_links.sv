// Link row gathering

`include "lhj_assert.svh"

module lhj_bp_build_links
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
  import lhj_bp_build_pkg::*;
#(
    parameter int unsigned SOURCES = TABLE_BANKS + LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                           clear_i,
    input  tuple_size_e                    size_i,
    input  logic        [NODE_COUNT_W-1:0] node_count_i,
    input  logic                           inputs_done_i,
    output logic                           done_o,

    // Links as they are found, in any order
    input logic       [SOURCES-1:0] link_valid_i,
    input node_link_t [SOURCES-1:0] link_i,

    // Next link row to write, which bounds the nodes that may be allocated
    output logic [NODE_COUNT_W-1:0] next_row_o,

    output logic        [NODE_BANKS-1:0] link_write_valid_o,
    output link_write_t [NODE_BANKS-1:0] link_write_o
);

  logic [LINK_WINDOW-1:0][NODES_PER_ROW_MAX-1:0][NODE_W-1:0] links_q;
  logic [LINK_WINDOW-1:0][NODES_PER_ROW_MAX-1:0] present_q;
  logic [LINK_WINDOW-1:0][NODES_PER_ROW_MAX-1:0] arrive;
  logic [SOURCES-1:0][NODE_BANK_W-1:0] source_bank;
  logic [SOURCES-1:0][2:0] source_slot;

  logic [1:0] row_shift;
  logic [NODES_PER_ROW_MAX-1:0] row_mask;
  logic [NODE_COUNT_W-1:0] full_rows;
  logic [NODE_COUNT_W-1:0] rows_needed;
  logic [2:0] tail_nodes;
  logic [NODE_COUNT_W-1:0] next_row_q;
  logic [NODE_BANK_W-1:0] next_bank;
  logic [NODES_PER_ROW_MAX-1:0] needed;
  logic retire;

  logic out_valid_q;
  logic [NODE_BANK_W-1:0] out_bank_q;
  link_write_t out_q;

  // Place each link in the window
  // Row r of the node store is held in window entry r mod 16, which is also
  // its link bank.
  assign row_shift = 2'(3 - size_i[1:0]);

  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      source_bank[source] = node_bank(link_i[source].node, size_i);
      source_slot[source] = node_slot(link_i[source].node, size_i);
    end
  end

  always_comb begin
    arrive = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (link_valid_i[source]) arrive[source_bank[source]][source_slot[source]] = 1'b1;
    end
  end

  // Find the next row to write and the nodes it needs
  // A row is written once all its nodes are allocated and linked. The last
  // row of a phase may be partly filled, and is written once the inputs end.
  assign row_mask = NODES_PER_ROW_MAX'((1 << (NODES_PER_ROW_MAX >> size_i[1:0])) - 1);
  assign full_rows = node_count_i >> row_shift;
  assign tail_nodes = 3'(node_count_i) & 3'((NODES_PER_ROW_MAX >> size_i[1:0]) - 1);
  assign rows_needed = full_rows + NODE_COUNT_W'(tail_nodes != '0);
  assign next_bank = next_row_q[NODE_BANK_W-1:0];

  always_comb begin
    needed = '0;
    if (next_row_q < full_rows) begin
      needed = row_mask;
    end else if (inputs_done_i && (next_row_q == full_rows) && (tail_nodes != '0)) begin
      needed = NODES_PER_ROW_MAX'((1 << tail_nodes) - 1);
    end
  end

  assign retire = (needed != '0) && ((present_q[next_bank] & needed) == needed);

  // Collect links and free the written row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q  <= '0;
      next_row_q <= '0;
    end else if (clear_i) begin
      present_q  <= '0;
      next_row_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < LINK_WINDOW; bank++) begin
        if (retire && (next_bank == NODE_BANK_W'(bank))) begin
          present_q[bank] <= arrive[bank];
        end else begin
          present_q[bank] <= present_q[bank] | arrive[bank];
        end
      end
      if (retire) next_row_q <= next_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (link_valid_i[source]) begin
        links_q[source_bank[source]][source_slot[source]] <= link_i[source].link;
      end
    end
  end

  // Write the row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= retire && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire) begin
      out_bank_q  <= next_bank;
      out_q.row   <= next_row_q[NODE_BANK_W+:NODE_ROW_W];
      out_q.links <= links_q[next_bank];
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NODE_BANKS; bank++) begin
      link_write_valid_o[bank] = out_valid_q && (out_bank_q == NODE_BANK_W'(bank));
      link_write_o[bank] = out_q;
    end
  end

  assign next_row_o = next_row_q;
  assign done_o = inputs_done_i && (next_row_q == rows_needed) && !out_valid_q;

`ifndef SYNTHESIS
  logic [LINK_WINDOW-1:0][NODES_PER_ROW_MAX-1:0] repeat_hits;

  always_comb begin
    repeat_hits = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      for (int unsigned other = 0; other < source; other++) begin
        if (link_valid_i[source] && link_valid_i[other] &&
            (source_bank[source] == source_bank[other]) &&
            (source_slot[source] == source_slot[other])) begin
          repeat_hits[source_bank[source]][source_slot[source]] = 1'b1;
        end
      end
    end
  end
`endif

  `LHJ_ASSERT(OneLinkPerNode_A, (arrive & present_q) == '0)
  `LHJ_ASSERT(OneSourcePerNode_A, repeat_hits == '0)
  `LHJ_ASSERT(RowsInOrder_A, next_row_q <= rows_needed)
  `LHJ_ASSERT_KNOWN(LinkValidKnown_A, 1'b1, link_valid_i)

endmodule
