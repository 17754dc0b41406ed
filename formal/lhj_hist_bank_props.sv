// Counter bank properties

`include "lhj_assert.svh"

module lhj_hist_bank_props
  import lhj_pkg::*;
#(
    parameter int unsigned ROWS = 512,
    parameter int unsigned AMOUNT_W = 4,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic                         rmw_valid_i,
    input logic          [   ROW_W-1:0] rmw_row_i,
    input logic          [AMOUNT_W-1:0] rmw_amount_i,
    input logic                         rmw_write_i,
    input logic                         rmw_bound_i,
    input logic                         rmw_valid_o,
    input cursor_entry_t                rmw_base_o,
    input logic          [   LEN_W-1:0] rmw_next_o,
    input logic                         busy_o,

    input logic                      read_i,
    input logic          [ROW_W-1:0] raddr_i,
    input cursor_entry_t             rdata_o,
    input logic                      write_i,
    input logic          [ROW_W-1:0] waddr_i,
    input cursor_entry_t             wdata_i,

    input logic                      ram_write,
    input logic          [ROW_W-1:0] ram_waddr,
    input cursor_entry_t             ram_wdata,
    input cursor_entry_t             ram_rdata
);

  localparam int unsigned STAGES = 3;

  logic [ROW_W-1:0] watched_row;
  logic [STAGES-1:0] stage_valid_q;
  logic [STAGES-1:0][ROW_W-1:0] stage_row_q;
  logic [STAGES-1:0][AMOUNT_W-1:0] stage_amount_q;
  logic [STAGES-1:0] stage_write_q;
  logic [STAGES-1:0] stage_bound_q;
  logic [1:0] read_valid_q;
  cursor_entry_t [1:0] read_expected_q;
  logic [1:0] read_known_q;
  logic known_q;
  cursor_entry_t entry_q;
  logic [LEN_W-1:0] take;
  logic rmw_watched;
  logic rmw_in_flight;
  logic rmw_behind_write;
  logic stored_known_q;
  cursor_entry_t stored_q;
  logic ram_read_watched;
  logic [1:0] ram_read_q;
  cursor_entry_t [1:0] ram_read_entry_q;

  // Pick the row to shadow
  // The proof lets the solver choose a row after each reset, and the
  // simulation shadows row 0, which every job with any partition bits uses.
`ifdef FORMAL
  logic [ROW_W-1:0] row_choice;
  logic [ROW_W-1:0] watched_row_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) watched_row_q <= row_choice;
  end

  assign watched_row = watched_row_q;
`else
  assign watched_row = '0;
`endif

  // Follow each request to its base three cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (clear_i) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], rmw_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_row_q <= {stage_row_q[STAGES-2:0], rmw_row_i};
    stage_amount_q <= {stage_amount_q[STAGES-2:0], rmw_amount_i};
    stage_write_q <= {stage_write_q[STAGES-2:0], rmw_write_i};
    stage_bound_q <= {stage_bound_q[STAGES-2:0], rmw_bound_i};
  end

  assign rmw_watched = stage_valid_q[STAGES-1] && (stage_row_q[STAGES-1] == watched_row);
  assign rmw_in_flight = rmw_valid_i || (stage_valid_q[STAGES-2:0] != '0)
      || (stage_valid_q[STAGES-1] && stage_write_q[STAGES-1]);
  assign rmw_behind_write = rmw_valid_i && stage_valid_q[0] && stage_write_q[0]
      && (rmw_row_i == stage_row_q[0]);

  // Clip a bounded amount to the room left below the limit of the watched row
  always_comb begin
    take = LEN_W'(stage_amount_q[STAGES-1]);
    if (stage_bound_q[STAGES-1] && entry_q.limit - entry_q.cursor < take)
      take = entry_q.limit - entry_q.cursor;
  end

  // Follow the watched row in request order
  // A plain write sets the entry, and the row is known from the first one on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= 1'b0;
      entry_q <= '0;
    end else if (write_i && (waddr_i == watched_row)) begin
      known_q <= 1'b1;
      entry_q <= wdata_i;
    end else if (rmw_watched && stage_write_q[STAGES-1]) begin
      entry_q.cursor <= entry_q.cursor + take;
    end
  end

  // Follow the watched row of the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_known_q <= 1'b0;
    end else if (ram_write && (ram_waddr == watched_row)) begin
      stored_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_write && (ram_waddr == watched_row)) stored_q <= ram_wdata;
  end

  // Note each RAM read of the watched row and the entry it must return
  assign ram_read_watched = (rmw_valid_i && (rmw_row_i == watched_row))
      || (read_i && (raddr_i == watched_row));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_read_q <= '0;
    end else begin
      ram_read_q <= {ram_read_q[0], ram_read_watched && stored_known_q};
    end
  end

  always_ff @(posedge clk_i) begin
    ram_read_entry_q <= {ram_read_entry_q[0], stored_q};
  end

  // Expect a plain read to return the count of its request cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0], read_i && (raddr_i == watched_row)};
    end
  end

  always_ff @(posedge clk_i) begin
    read_expected_q <= {read_expected_q[0], entry_q};
    read_known_q <= {read_known_q[0], known_q};
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model the users in lhj_hist
  // Plain writes come from the clear walk and the prefix pass, while no
  // read-modify-write is in flight. Bounded requests come only from the cursor
  // lookup of the scatter pass and unbounded ones only from the count pass, and
  // the two passes never overlap, so a request right behind a write to its row
  // has the bound flag of that write. The bank sums the two amounts under one
  // bound in that case (NearSameBound_A).
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      HistBankEnvOneReader_M : assume (!(rmw_valid_i && read_i));
      HistBankEnvWriteAlone_M : assume (!write_i || !rmw_in_flight);
      HistBankEnvSameBound_M : assume (!rmw_behind_write || rmw_bound_i == stage_bound_q[0]);
    end
  end

  // Model the RAM for the watched row
  // The proof cuts the RAM read data free, and a read of the watched row
  // returns two cycles later the entry the row held when the read was issued.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      HistBankEnvRam_M : assume (!ram_read_q[1] || ram_rdata == ram_read_entry_q[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      HistBankValid_A : assert (rmw_valid_o == stage_valid_q[STAGES-1]);
      HistBankCount_A : assert (!(rmw_watched && known_q) || rmw_base_o == entry_q);
      HistBankNext_A : assert (!(rmw_watched && known_q) || rmw_next_o == entry_q.cursor + take);
      HistBankStored_A : assert (!known_q || (stored_known_q && stored_q == entry_q));
      HistBankRead_A :
      assert (!(read_valid_q[1] && read_known_q[1]) || rdata_o == read_expected_q[1]);
      HistBankBusy_A : assert (busy_o == (stage_valid_q != '0));
    end
  end
`else
  `LHJ_ASSERT(HistBankEnvOneReader_M, !(rmw_valid_i && read_i))
  `LHJ_ASSERT(HistBankEnvWriteAlone_M, write_i |-> !rmw_in_flight)
  `LHJ_ASSERT(HistBankEnvSameBound_M, rmw_behind_write |-> rmw_bound_i == stage_bound_q[0])
  `LHJ_ASSERT(HistBankEnvRam_M, ram_read_q[1] |-> ram_rdata == ram_read_entry_q[1])
  `LHJ_ASSERT(HistBankValid_A, rmw_valid_o == stage_valid_q[STAGES-1])
  `LHJ_ASSERT(HistBankCount_A, rmw_watched && known_q |-> rmw_base_o == entry_q)
  `LHJ_ASSERT(HistBankNext_A, rmw_watched && known_q |-> rmw_next_o == entry_q.cursor + take)
  `LHJ_ASSERT(HistBankStored_A, known_q |-> stored_known_q && stored_q == entry_q)
  `LHJ_ASSERT(HistBankRead_A, read_valid_q[1] && read_known_q[1] |-> rdata_o == read_expected_q[1])
  `LHJ_ASSERT(HistBankBusy_A, busy_o == (stage_valid_q != '0))
`endif

endmodule

bind lhj_hist_bank lhj_hist_bank_props #(
    .ROWS    (ROWS),
    .AMOUNT_W(AMOUNT_W)
) u_hist_bank_props (.*);

`ifdef FORMAL

module lhj_hist_bank_formal
  import lhj_pkg::*;
#(
    parameter int unsigned ROWS = 2,
    parameter int unsigned AMOUNT_W = 4,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         clear_i,
    input logic                         rmw_valid_i,
    input logic          [   ROW_W-1:0] rmw_row_i,
    input logic          [AMOUNT_W-1:0] rmw_amount_i,
    input logic                         rmw_write_i,
    input logic                         rmw_bound_i,
    input logic                         read_i,
    input logic          [   ROW_W-1:0] raddr_i,
    input logic                         write_i,
    input logic          [   ROW_W-1:0] waddr_i,
    input cursor_entry_t                wdata_i
);

  lhj_hist_bank #(
      .ROWS    (ROWS),
      .AMOUNT_W(AMOUNT_W)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .rmw_valid_i (rmw_valid_i),
      .rmw_row_i   (rmw_row_i),
      .rmw_amount_i(rmw_amount_i),
      .rmw_write_i (rmw_write_i),
      .rmw_bound_i (rmw_bound_i),
      .rmw_valid_o (),
      .rmw_base_o  (),
      .rmw_next_o  (),
      .busy_o      (),
      .read_i      (read_i),
      .raddr_i     (raddr_i),
      .rdata_o     (),
      .write_i     (write_i),
      .waddr_i     (waddr_i),
      .wdata_i     (wdata_i)
  );

endmodule

`endif
