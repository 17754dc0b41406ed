// One-port RAM wrapper

`include "lhj_assert.svh"

// Read data appears two cycles after the request: one cycle in the array and
// one in the output register, which keeps the macro's clock-to-output time out
// of the logic that follows.
module lhj_ram_1p #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 512,
    parameter int unsigned GRANULE = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned GRANULES = WIDTH / GRANULE
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                req_i,
    input  logic                write_i,
    input  logic [  ADDR_W-1:0] addr_i,
    input  logic [GRANULES-1:0] wmask_i,
    input  logic [   WIDTH-1:0] wdata_i,
    output logic [   WIDTH-1:0] rdata_o
);

`ifdef LHJ_ASAP7_MACROS
  // Arrays above this size map to macros
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_BITS_MAX;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : gen_macros

    // Pick the macro
    // The one-port macros have no write mask, so a granule must cover whole
    // macro columns. Rows of 256 bits use the 64 x 256 macro, or the 256 x 256
    // one when the depth is a multiple of 256. Deep arrays of up to 39 bits use
    // the 2048 x 39 macro, arrays of 65 to 128 bits in multiples of 256 rows
    // the 256 x 128 one, and all others the 256 x 64 one.
    typedef enum int unsigned {
      MACRO_64X256,
      MACRO_256X256,
      MACRO_2048X39,
      MACRO_256X128,
      MACRO_256X64
    } macro_e;

    localparam bit WIDE = (WIDTH % 256 == 0) && (GRANULES == 1 || GRANULE % 256 == 0);
    localparam bit DEEP = (WIDTH <= 39) && (GRANULES == 1) && (DEPTH % 2048 == 0);
    localparam bit MEDIUM = (WIDTH > 64) && (WIDTH <= 128) && (GRANULES == 1) && (DEPTH % 256 == 0);
    localparam macro_e MACRO = WIDE ? ((DEPTH % 256 == 0) ? MACRO_256X256 : MACRO_64X256) :
        DEEP ? MACRO_2048X39 : MEDIUM ? MACRO_256X128 : MACRO_256X64;
    localparam int unsigned MACRO_DEPTH = (MACRO == MACRO_64X256) ? 64 :
        (MACRO == MACRO_2048X39) ? 2048 : 256;
    localparam int unsigned MACRO_WIDTH = (MACRO inside {MACRO_64X256, MACRO_256X256}) ? 256 :
        (MACRO == MACRO_2048X39) ? 39 : (MACRO == MACRO_256X128) ? 128 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMN_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned TILE_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
    localparam int unsigned PADDED_W = COLUMN_TILES * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [TILE_W-1:0] tile;
    logic [COLUMN_TILES-1:0] column_write;
    logic [PADDED_W-1:0] padded_wdata;
    logic [ROW_TILES-1:0][PADDED_W-1:0] tile_rdata;
    // Columns past WIDTH are padding when the width is not a multiple of the macro width.
    // verilator lint_off UNUSEDSIGNAL
    logic [PADDED_W-1:0] read_rdata;
    // verilator lint_on UNUSEDSIGNAL
    logic read_valid_q;
    logic [WIDTH-1:0] rdata_q;

    if (GRANULES > 1 && GRANULE % MACRO_WIDTH != 0) begin : gen_mask_error
      $error("lhj_ram_1p: granule of %0d bits splits a %0d-bit macro column", GRANULE, MACRO_WIDTH);
    end

    // Split the address
    if (ROW_TILES > 1) begin : gen_tiled_addr
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
      assign tile = TILE_W'(addr_i >> MACRO_ADDR_W);
    end else begin : gen_single_addr
      assign macro_addr = MACRO_ADDR_W'(addr_i);
      assign tile = '0;
    end

    // Spread the granule mask over the columns
    for (genvar column = 0; column < COLUMN_TILES; column++) begin : gen_column_write
      assign column_write[column] = wmask_i[(column*MACRO_WIDTH)/GRANULE];
    end

    assign padded_wdata = PADDED_W'(wdata_i);

    // Macro array
    for (genvar row = 0; row < ROW_TILES; row++) begin : gen_row
      for (genvar column = 0; column < COLUMN_TILES; column++) begin : gen_column
        logic enable;

        assign enable = req_i && (tile == TILE_W'(row)) && (!write_i || column_write[column]);

        if (MACRO == MACRO_64X256) begin : gen_wide
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_256X256) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_2048X39) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_256X128) begin : gen_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : gen_narrow
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Track the read in flight
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q <= 1'b0;
      end else begin
        read_valid_q <= req_i && !write_i;
      end
    end

    // Select the tile that was read
    if (ROW_TILES > 1) begin : gen_tile_select
      logic [TILE_W-1:0] read_tile_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !write_i) read_tile_q <= tile;
      end

      assign read_rdata = tile_rdata[read_tile_q];
    end else begin : gen_single_tile
      assign read_rdata = tile_rdata[0];
    end

    // Register the output
    // The register loads only after a read, because the macro output is not
    // defined after a write or an idle cycle and the unit expects the last
    // read data to stay.
    always_ff @(posedge clk_i) begin
      if (read_valid_q) rdata_q <= read_rdata[WIDTH-1:0];
    end

    assign rdata_o = rdata_q;

  end else begin : gen_flops
    logic [WIDTH-1:0] array_q [DEPTH];
    logic [WIDTH-1:0] read_q;
    logic [WIDTH-1:0] rdata_q;

    // Access the array
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (write_i) begin
          for (int unsigned granule = 0; granule < GRANULES; granule++) begin
            if (wmask_i[granule]) begin
              array_q[addr_i][granule*GRANULE+:GRANULE] <= wdata_i[granule*GRANULE+:GRANULE];
            end
          end
        end else begin
          read_q <= array_q[addr_i];
        end
      end
    end

    // Register the output
    always_ff @(posedge clk_i) begin
      rdata_q <= read_q;
    end

    assign rdata_o = rdata_q;
  end

  `LHJ_ASSERT_KNOWN(ReqKnown_A, 1'b1, req_i)
  `LHJ_ASSERT_KNOWN(AddrKnown_A, req_i, addr_i)
  `LHJ_ASSERT(AddrInRange_A, req_i |-> 32'(addr_i) < DEPTH)

endmodule
