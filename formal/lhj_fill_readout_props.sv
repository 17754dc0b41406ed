// Line queue round-robin properties

`include "lhj_assert.svh"

module lhj_fill_readout_props
  import lhj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic [ BANKS-1:0] event_valid_i,
    input logic              take_bank,
    input logic [BANK_W-1:0] pick_bank
);

  logic [BANKS-1:0][BANK_W:0] passed_q;
  logic passed_bounded;

  // Count the grants that pass over each waiting bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (flush_i || !event_valid_i[bank] || (take_bank && pick_bank == BANK_W'(bank))) begin
          passed_q[bank] <= '0;
        end else if (take_bank) begin
          passed_q[bank] <= passed_q[bank] + 1'b1;
        end
      end
    end
  end

  // Bound every bank at once
  always_comb begin
    passed_bounded = 1'b1;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (passed_q[bank] >= (BANK_W + 1)'(BANKS)) passed_bounded = 1'b0;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FillPassedBound_A : assert (passed_bounded);
    end
  end
`else
  `LHJ_ASSERT(FillPassedBound_A, passed_bounded)
`endif

endmodule

bind lhj_fill_readout lhj_fill_readout_props u_readout_props (.*);

`ifdef FORMAL

module lhj_fill_readout_formal
  import lhj_pkg::*;
  import lhj_fill_pkg::*;
#(
    parameter int unsigned PARTITION_BITS_MAX = 4
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           flush_i,
    input logic        [BANKS-1:0]                        event_valid_i,
    input line_event_t [BANKS-1:0]                        event_i,
    input logic                                           drain_valid_i,
    input line_event_t                                    drain_i,
    input logic        [BANKS-1:0][SLOTS-1:0][LANE_W-1:0] rdata_i,
    input logic                                           line_ready_i
);

  lhj_fill_readout #(
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .event_valid_i(event_valid_i),
      .event_ready_o(),
      .event_i      (event_i),
      .drain_valid_i(drain_valid_i),
      .drain_ready_o(),
      .drain_i      (drain_i),
      .grant_o      (),
      .read_o       (),
      .read_row_o   (),
      .read_head_o  (),
      .read_index_o (),
      .rdata_i      (rdata_i),
      .line_valid_o (),
      .line_ready_i (line_ready_i),
      .line_o       (),
      .busy_o       ()
  );

endmodule

`endif
