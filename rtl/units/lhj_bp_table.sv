// Head table, node store and links

`include "lhj_assert.svh"

module lhj_bp_table
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sweep
    input  logic sweep_start_i,
    output logic sweep_done_o,

    // Build side
    input logic        [TABLE_BANKS-1:0] build_head_valid_i,
    input head_req_t   [TABLE_BANKS-1:0] build_head_req_i,
    input logic        [ NODE_BANKS-1:0] node_write_valid_i,
    input node_write_t [ NODE_BANKS-1:0] node_write_i,
    input logic        [ NODE_BANKS-1:0] link_write_valid_i,
    input link_write_t [ NODE_BANKS-1:0] link_write_i,

    // Probe side
    input logic [TABLE_BANKS-1:0]                 probe_head_valid_i,
    input logic [TABLE_BANKS-1:0][HEAD_ROW_W-1:0] probe_head_row_i,
    input logic [ NODE_BANKS-1:0]                 node_read_valid_i,
    input logic [ NODE_BANKS-1:0][NODE_ROW_W-1:0] node_read_row_i,

    // Read data
    output head_entry_t [TABLE_BANKS-1:0]                 head_rdata_o,
    output logic        [ NODE_BANKS-1:0][     ROW_W-1:0] node_rdata_o,
    output logic        [ NODE_BANKS-1:0][LINK_ROW_W-1:0] link_rdata_o
);

  localparam int unsigned HALF_W = ROW_W / ROW_HALVES;

  logic sweep_active_q;
  logic [HEAD_ROW_W-1:0] sweep_row_q;
  logic sweep_done_q;
  logic sweep_last;

  // Sweep every head row of all banks at once
  assign sweep_last = sweep_active_q && (sweep_row_q == HEAD_ROW_W'(HEAD_ROWS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b0;
      sweep_row_q <= '0;
      sweep_done_q <= 1'b0;
    end else begin
      sweep_done_q <= sweep_last;
      if (sweep_start_i) begin
        sweep_active_q <= 1'b1;
        sweep_row_q <= '0;
      end else if (sweep_last) begin
        sweep_active_q <= 1'b0;
      end else if (sweep_active_q) begin
        sweep_row_q <= sweep_row_q + 1'b1;
      end
    end
  end

  assign sweep_done_o = sweep_done_q;

  for (genvar bank = 0; bank < TABLE_BANKS; bank++) begin : gen_bank
    logic head_req;
    logic head_write;
    logic [HEAD_ROW_W-1:0] head_addr;
    head_entry_t head_wdata;
    logic node_req;
    logic [NODE_ROW_W-1:0] node_addr;
    logic link_req;
    logic [NODE_ROW_W-1:0] link_addr;

    // Select the head access
    always_comb begin
      head_req   = 1'b0;
      head_write = 1'b0;
      head_addr  = probe_head_row_i[bank];
      head_wdata = '0;
      if (sweep_active_q) begin
        head_req   = 1'b1;
        head_write = 1'b1;
        head_addr  = sweep_row_q;
      end else if (build_head_valid_i[bank]) begin
        head_req   = 1'b1;
        head_write = build_head_req_i[bank].write;
        head_addr  = build_head_req_i[bank].row;
        head_wdata = build_head_req_i[bank].entry;
      end else if (probe_head_valid_i[bank]) begin
        head_req = 1'b1;
      end
    end

    lhj_ram_1p #(
        .WIDTH  (HEAD_ENTRY_W),
        .DEPTH  (HEAD_ROWS),
        .GRANULE(HEAD_ENTRY_W)
    ) u_head (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (head_req),
        .write_i(head_write),
        .addr_i (head_addr),
        .wmask_i(1'b1),
        .wdata_i(head_wdata),
        .rdata_o(head_rdata_o[bank])
    );

    // Select the node store access
    // A probe hop reads the node row and its link row in the same cycle.
    assign node_req  = node_write_valid_i[bank] || node_read_valid_i[bank];
    assign node_addr = node_write_valid_i[bank] ? node_write_i[bank].row : node_read_row_i[bank];

    lhj_ram_1p #(
        .WIDTH  (ROW_W),
        .DEPTH  (NODE_ROWS),
        .GRANULE(HALF_W)
    ) u_node (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (node_req),
        .write_i(node_write_valid_i[bank]),
        .addr_i (node_addr),
        .wmask_i(node_write_i[bank].halves),
        .wdata_i(node_write_i[bank].data),
        .rdata_o(node_rdata_o[bank])
    );

    assign link_req  = link_write_valid_i[bank] || node_read_valid_i[bank];
    assign link_addr = link_write_valid_i[bank] ? link_write_i[bank].row : node_read_row_i[bank];

    lhj_ram_1p #(
        .WIDTH  (LINK_ROW_W),
        .DEPTH  (NODE_ROWS),
        .GRANULE(LINK_ROW_W)
    ) u_link (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (link_req),
        .write_i(link_write_valid_i[bank]),
        .addr_i (link_addr),
        .wmask_i(1'b1),
        .wdata_i(link_write_i[bank].links),
        .rdata_o(link_rdata_o[bank])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  logic build_side;
  logic probe_side;
  logic [NODE_BANKS-1:0] halves_missing;

  assign build_side = (build_head_valid_i != '0) || (node_write_valid_i != '0) ||
      (link_write_valid_i != '0);
  assign probe_side = (probe_head_valid_i != '0) || (node_read_valid_i != '0);

  always_comb begin
    for (int unsigned bank = 0; bank < NODE_BANKS; bank++) begin
      halves_missing[bank] = node_write_valid_i[bank] && (node_write_i[bank].halves == '0);
    end
  end
`endif

  `LHJ_ASSERT(OneHeadRequest_A, (build_head_valid_i & probe_head_valid_i) == '0)
  `LHJ_ASSERT(OneNodeRequest_A, (node_write_valid_i & node_read_valid_i) == '0)
  `LHJ_ASSERT(OneLinkRequest_A, (link_write_valid_i & node_read_valid_i) == '0)
  `LHJ_ASSERT(HalvesGiven_A, halves_missing == '0)
  `LHJ_ASSERT(SidesApart_A, !(build_side && probe_side))
  `LHJ_ASSERT(SweepAlone_A, sweep_active_q |-> !build_side && !probe_side)
  `LHJ_ASSERT(SweepNotRestarted_A, sweep_active_q |-> !sweep_start_i)
  `LHJ_ASSERT_KNOWN(ValidKnown_A, 1'b1, {build_head_valid_i, probe_head_valid_i, node_write_valid_i,
                                         link_write_valid_i, node_read_valid_i, sweep_start_i})
  `LHJ_COVER(SweepDone_C, sweep_done_o)

endmodule
