// 1R1W RAM wrapper

`include "lhj_assert.svh"

// Read data appears two cycles after the read request. A read in the same cycle
// as a write to the same row returns the old contents, so a unit that needs the
// new value forwards it itself.
module lhj_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned GRANULE = WIDTH,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned GRANULES = WIDTH / GRANULE
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                read_i,
    input  logic [  ADDR_W-1:0] raddr_i,
    output logic [   WIDTH-1:0] rdata_o,
    input  logic                write_i,
    input  logic [  ADDR_W-1:0] waddr_i,
    input  logic [GRANULES-1:0] wmask_i,
    input  logic [   WIDTH-1:0] wdata_i
);

`ifdef LHJ_ASAP7_MACROS
  // Arrays above this size map to macros
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_BITS_MAX;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : gen_macros

    // Fold narrow rows into the 128 x 64 register file
    // Rows of up to 32 bits share a macro row, so that fill state and counters
    // fill the macro width. The bit write mask keeps the other rows intact.
    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned FOLD = (WIDTH <= MACRO_WIDTH / 2) ? MACRO_WIDTH >> $clog2(WIDTH) : 1;
    localparam int unsigned FOLD_W = $clog2(FOLD);
    localparam int unsigned LANE_W = (FOLD > 1) ? MACRO_WIDTH / FOLD : WIDTH;
    localparam int unsigned LINES = (DEPTH + FOLD - 1) / FOLD;
    localparam int unsigned LINE_W = (LINES > 1) ? $clog2(LINES) : 1;
    localparam int unsigned ROW_TILES = (LINES + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMN_TILES = (FOLD * LANE_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned TILE_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
    localparam int unsigned LANE_INDEX_W = (FOLD > 1) ? FOLD_W : 1;
    localparam int unsigned PADDED_W = COLUMN_TILES * MACRO_WIDTH;

    logic write_valid_q;
    logic [ADDR_W-1:0] write_addr_q;
    logic [WIDTH-1:0] write_data_q;
    logic [WIDTH-1:0] held_bits;
    logic [LINE_W-1:0] read_line;
    logic [LINE_W-1:0] write_line;
    logic [TILE_W-1:0] read_tile;
    logic [TILE_W-1:0] write_tile;
    logic [PADDED_W-1:0] macro_wdata;
    logic [PADDED_W-1:0] macro_wmask;
    logic [ROW_TILES-1:0][PADDED_W-1:0] tile_rdata;
    logic [PADDED_W-1:0] line_rdata;
    logic [FOLD-1:0][LANE_W-1:0] line_lanes;
    logic [WIDTH-1:0] lane_rdata;
    logic bypass;
    logic read_valid_q;
    logic [WIDTH-1:0] bypass_bits_q;
    logic [WIDTH-1:0] bypass_data_q;
    logic [WIDTH-1:0] rdata_q;

    // Hold each write for one cycle
    // The macro leaves a read of a row that is written in the same cycle
    // undefined. Writing one cycle late and forwarding that write to a read of
    // the same row gives the old contents to a read that meets a new write.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_valid_q <= 1'b0;
      end else begin
        write_valid_q <= write_i && (wmask_i != '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        write_addr_q <= waddr_i;
        write_data_q <= wdata_i;
      end
    end

    // Hold the mask only where a row has several granules
    if (GRANULES > 1) begin : gen_held_mask
      logic [WIDTH-1:0] write_bits;
      logic [WIDTH-1:0] held_bits_q;

      for (genvar granule = 0; granule < GRANULES; granule++) begin : gen_write_bits
        assign write_bits[granule*GRANULE+:GRANULE] = {GRANULE{wmask_i[granule]}};
      end

      always_ff @(posedge clk_i) begin
        if (write_i) held_bits_q <= write_bits;
      end

      assign held_bits = held_bits_q;
    end else begin : gen_full_row
      assign held_bits = '1;
    end

    // Split the addresses
    if (FOLD > 1) begin : gen_fold
      assign read_line  = LINE_W'(raddr_i >> FOLD_W);
      assign write_line = LINE_W'(write_addr_q >> FOLD_W);
    end else begin : gen_no_fold
      assign read_line  = LINE_W'(raddr_i);
      assign write_line = LINE_W'(write_addr_q);
    end

    if (ROW_TILES > 1) begin : gen_tiled_line
      assign read_tile  = TILE_W'(read_line >> MACRO_ADDR_W);
      assign write_tile = TILE_W'(write_line >> MACRO_ADDR_W);
    end else begin : gen_single_line
      assign read_tile  = '0;
      assign write_tile = '0;
    end

    // Place the write in its lane
    always_comb begin
      macro_wdata = '0;
      for (int unsigned lane = 0; lane < FOLD; lane++) begin
        macro_wdata[lane*LANE_W+:WIDTH] = write_data_q;
      end
    end

    // Register the folded mask bit by bit
    // One lane-select flop would drive every mask pin of its lane in every row
    // tile, which missed the clock at synthesis, so each mask bit gets its own
    // flop loaded with the held write.
    if (FOLD > 1) begin : gen_lane_mask
      logic [LANE_INDEX_W-1:0] next_lane;
      logic [WIDTH-1:0] next_bits;
      logic [PADDED_W-1:0] macro_wmask_q;

      assign next_lane = waddr_i[FOLD_W-1:0];
      if (GRANULES > 1) begin : gen_granule_bits
        for (genvar granule = 0; granule < GRANULES; granule++) begin : gen_bits
          assign next_bits[granule*GRANULE+:GRANULE] = {GRANULE{wmask_i[granule]}};
        end
      end else begin : gen_row_bits
        assign next_bits = '1;
      end

      always_ff @(posedge clk_i) begin
        if (write_i) begin
          macro_wmask_q <= '0;
          for (int unsigned lane = 0; lane < FOLD; lane++) begin
            if (LANE_INDEX_W'(lane) == next_lane) macro_wmask_q[lane*LANE_W+:WIDTH] <= next_bits;
          end
        end
      end

      assign macro_wmask = macro_wmask_q;
    end else begin : gen_row_mask
      always_comb begin
        macro_wmask = '0;
        macro_wmask[WIDTH-1:0] = held_bits;
      end
    end

    // Macro array
    for (genvar row = 0; row < ROW_TILES; row++) begin : gen_row
      for (genvar column = 0; column < COLUMN_TILES; column++) begin : gen_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (read_i && (read_tile == TILE_W'(row))),
            .raddr_in (MACRO_ADDR_W'(read_line)),
            .rdata_out(tile_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (write_valid_q && (write_tile == TILE_W'(row))),
            .waddr_in (MACRO_ADDR_W'(write_line)),
            .wdata_in (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (macro_wmask[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Forward the held write to a read of the same row
    assign bypass = write_valid_q && (raddr_i == write_addr_q);

    // Track the read in flight
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q <= 1'b0;
      end else begin
        read_valid_q <= read_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        bypass_bits_q <= bypass ? held_bits : '0;
        bypass_data_q <= write_data_q;
      end
    end

    // Select the lane and merge the forwarded bits
    if (ROW_TILES > 1) begin : gen_tile_select
      logic [TILE_W-1:0] read_tile_q;

      always_ff @(posedge clk_i) begin
        if (read_i) read_tile_q <= read_tile;
      end

      assign line_rdata = tile_rdata[read_tile_q];
    end else begin : gen_single_tile
      assign line_rdata = tile_rdata[0];
    end

    for (genvar lane = 0; lane < FOLD; lane++) begin : gen_lanes
      assign line_lanes[lane] = line_rdata[lane*LANE_W+:LANE_W];
    end

    if (FOLD > 1) begin : gen_lane_select
      logic [LANE_INDEX_W-1:0] read_lane_q;

      always_ff @(posedge clk_i) begin
        if (read_i) read_lane_q <= raddr_i[FOLD_W-1:0];
      end

      assign lane_rdata = line_lanes[read_lane_q][WIDTH-1:0];
    end else begin : gen_single_lane
      assign lane_rdata = line_lanes[0][WIDTH-1:0];
    end

    // Register the output
    // The register loads only after a read, because the macro output is not
    // defined on an idle cycle and the unit expects the last read data to stay.
    always_ff @(posedge clk_i) begin
      if (read_valid_q) rdata_q <= (lane_rdata & ~bypass_bits_q) | (bypass_data_q & bypass_bits_q);
    end

    assign rdata_o = rdata_q;

  end else begin : gen_flops
    // Rows up to the next power of two keep every read address inside the
    // array. Only the DEPTH rows below are ever written (WriteInRange_A).
    logic [WIDTH-1:0] array_q [1 << ADDR_W];
    logic [WIDTH-1:0] read_q;
    logic [WIDTH-1:0] rdata_q;

    // Write port
    always_ff @(posedge clk_i) begin
      if (write_i) begin
        for (int unsigned granule = 0; granule < GRANULES; granule++) begin
          if (wmask_i[granule]) begin
            array_q[waddr_i][granule*GRANULE+:GRANULE] <= wdata_i[granule*GRANULE+:GRANULE];
          end
        end
      end
    end

    // Read port
    always_ff @(posedge clk_i) begin
      if (read_i) read_q <= array_q[raddr_i];
    end

    // Register the output
    always_ff @(posedge clk_i) begin
      rdata_q <= read_q;
    end

    assign rdata_o = rdata_q;
  end

  `LHJ_ASSERT_KNOWN(ReadKnown_A, 1'b1, read_i)
  `LHJ_ASSERT_KNOWN(WriteKnown_A, 1'b1, write_i)
  `LHJ_ASSERT(ReadInRange_A, read_i |-> 32'(raddr_i) < DEPTH)
  `LHJ_ASSERT(WriteInRange_A, write_i |-> 32'(waddr_i) < DEPTH)

endmodule
