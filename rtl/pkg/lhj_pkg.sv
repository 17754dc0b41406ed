// Lomma-HJP package

package lhj_pkg;

  // AXI widths
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned RD_ID_W = 4;
  localparam int unsigned WR_ID_W = 6;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXI_LEN_W = 8;

  // AXI constants
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // Read bursts
  localparam int unsigned RD_BURST_BEATS = 16;
  localparam int unsigned RD_OUTSTANDING = 16;

  // Write credits
  localparam int unsigned WR_OUTSTANDING = 64;

  // Lanes and lines
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned LANE_BYTES = LANE_W / 8;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned LINE_BYTES = SLOTS * LANE_BYTES;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned LINE_ADDR_LSB = 6;

  // Partitions and banks
  localparam int unsigned PART_BITS_LIMIT = 12;
  localparam int unsigned PART_W = PART_BITS_LIMIT;
  localparam int unsigned PART_BITS_W = 4;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned SHIFT_W = 6;

  // Job fields
  localparam int unsigned LEN_W = 32;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned DESC_WORDS = 16;
  localparam int unsigned DESC_W = DESC_WORDS * AXIL_DATA_W;
  localparam int unsigned RING_DEPTH = 64;
  localparam int unsigned CPL_DEPTH = 64;

  typedef enum logic {
    BUILD_CONTIGUOUS = 1'b0,
    BUILD_PAGED      = 1'b1
  } build_e;

  typedef enum logic [2:0] {
    TUPLE_8  = 3'd0,
    TUPLE_16 = 3'd1,
    TUPLE_32 = 3'd2,
    TUPLE_64 = 3'd3
  } tuple_size_e;

  typedef enum logic {
    KEY_32 = 1'b0,
    KEY_64 = 1'b1
  } key_width_e;

  typedef enum logic {
    MODE_RADIX = 1'b0,
    MODE_HASH  = 1'b1
  } hash_mode_e;

  typedef enum logic [2:0] {
    PAGE_4K  = 3'd0,
    PAGE_8K  = 3'd1,
    PAGE_16K = 3'd2,
    PAGE_32K = 3'd3,
    PAGE_64K = 3'd4
  } page_size_e;

  typedef enum logic [7:0] {
    STATUS_OK            = 8'h00,
    STATUS_BAD_BITS      = 8'h01,
    STATUS_BAD_TUPLE     = 8'h02,
    STATUS_BAD_PAGE      = 8'h03,
    STATUS_BAD_OUT_ADDR  = 8'h04,
    STATUS_BAD_META_ADDR = 8'h05,
    STATUS_BAD_HASH      = 8'h06,
    STATUS_BAD_RANGE     = 8'h07,
    STATUS_READ_ERROR    = 8'h10,
    STATUS_WRITE_ERROR   = 8'h11,
    STATUS_ABORTED       = 8'h12
  } status_e;

  // Free-page ring and page chains
  localparam int unsigned PAGE_RING_DEPTH = 256;
  localparam int unsigned PAGE_COUNT_W = $clog2(PAGE_RING_DEPTH + 1);
  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned PAGE_ADDR_W = ADDR_W - PAGE_LSB;
  localparam int unsigned PAGE_CODE_W = 3;
  localparam int unsigned PAGE_LINE_W = 11;
  localparam int unsigned PAGE_TUPLES_W = 13;
  localparam int unsigned CHAIN_W = 32;

  // Stored page count of one partition
  // A partition of 2^32 - 1 tuples of 64 bytes in 4 KB pages takes fewer than 2^27 pages.
  localparam int unsigned CHAIN_PAGES_W = 28;

  // Job sequencer phases
  typedef enum logic [3:0] {
    PHASE_IDLE     = 4'd0,
    PHASE_FETCH    = 4'd1,
    PHASE_VALIDATE = 4'd2,
    PHASE_CLEAR    = 4'd3,
    PHASE_HIST     = 4'd4,
    PHASE_PREFIX   = 4'd5,
    PHASE_SCATTER  = 4'd6,
    PHASE_DRAIN    = 4'd7,
    PHASE_SETTLE   = 4'd8,
    PHASE_META     = 4'd9,
    PHASE_ABORT    = 4'd10,
    PHASE_POST     = 4'd11
  } phase_e;

  // Job configuration, stable for the whole job
  typedef struct packed {
    logic [ADDR_W-1:0]      in_addr;
    logic [ADDR_W-1:0]      out_addr;
    logic [ADDR_W-1:0]      meta_addr;
    logic [LEN_W-1:0]       length;
    tuple_size_e            tuple_size;
    key_width_e             key_width;
    hash_mode_e             mode;
    logic [PART_BITS_W-1:0] part_bits;
    logic [SHIFT_W-1:0]     shift;
    logic [63:0]            hash_const;
    page_size_e             page_size;
    logic [TAG_W-1:0]       tag;
    logic                   irq_en;
  } job_cfg_t;

  // Realigned input beat
  typedef struct packed {
    logic [LANES-1:0][LANE_W-1:0] data;
    logic [LANES-1:0]             lane_valid;
    logic [LANES-1:0]             tuple_start;
    logic                         last;
  } beat_t;

  // Beat with a partition per lane
  typedef struct packed {
    logic [LANES-1:0][LANE_W-1:0] data;
    logic [LANES-1:0]             lane_valid;
    logic [LANES-1:0]             tuple_start;
    logic [LANES-1:0][PART_W-1:0] part;
    logic                         last;
  } part_beat_t;

  // Line handed from fill to flush, slots first_slot..last_slot valid
  typedef struct packed {
    logic [PART_W-1:0]            part;
    logic [SLOT_W-1:0]            first_slot;
    logic [SLOT_W-1:0]            last_slot;
    logic                         head;
    logic [SLOTS-1:0][LANE_W-1:0] data;
  } line_t;

  // Line address request from flush to hist
  typedef struct packed {
    logic [PART_W-1:0] part;
    logic [3:0]        tuples;
    logic              head;
  } addr_req_t;

  // First fill slot from the prefix to fill, and whether its head line is held
  typedef struct packed {
    logic [PART_W-1:0] part;
    logic [SLOT_W-1:0] slot;
    logic              hold;
  } slot_init_t;

  // Counter bank entry of the contiguous build
  // The limit is the end of the partition's range in the count pass, and the cursor never
  // passes it in the scatter pass.
  typedef struct packed {
    logic [LEN_W-1:0] limit;
    logic [LEN_W-1:0] cursor;
  } cursor_entry_t;

  // Metadata line write
  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_W-1:0]     data;
  } meta_wr_t;

  // Free page as pushed, with a size code that may be out of range
  typedef struct packed {
    logic [PAGE_ADDR_W-1:0] addr;
    logic [PAGE_CODE_W-1:0] size;
  } page_t;

  // Page chain of one partition, line 0 of a page being its header
  typedef struct packed {
    logic [PAGE_ADDR_W-1:0]   page;
    logic [PAGE_LINE_W-1:0]   line;
    logic [PAGE_ADDR_W-1:0]   first;
    logic [CHAIN_W-1:0]       pages;
    logic [PAGE_TUPLES_W-1:0] page_tuples;
    logic [LEN_W-1:0]         tuples;
  } page_state_t;

  // Fields of a page chain that every line updates
  typedef struct packed {
    logic [PAGE_ADDR_W-1:0]   page;
    logic [PAGE_LINE_W-1:0]   line;
    logic [PAGE_TUPLES_W-1:0] page_tuples;
  } page_line_t;

  // Fields of a page chain written once a page
  typedef struct packed {
    logic [PAGE_ADDR_W-1:0]   first;
    logic [CHAIN_PAGES_W-1:0] pages;
  } page_chain_t;

  // Page taken by a partition, first of its chain or not
  typedef struct packed {
    logic [PART_W-1:0]      part;
    logic                   first;
    logic [PAGE_ADDR_W-1:0] page;
  } page_take_t;

  // Page chain as meta reads it
  typedef struct packed {
    logic        has_page;
    page_state_t state;
  } page_report_t;

  // Full page left for the next one of its chain
  typedef struct packed {
    logic [PAGE_ADDR_W-1:0]   page;
    logic [PAGE_ADDR_W-1:0]   next;
    logic [PAGE_TUPLES_W-1:0] tuples;
    logic [PART_W-1:0]        part;
  } page_close_t;

  // Completion record
  typedef struct packed {
    logic [LEN_W-1:0] count;
    logic [7:0]       reserved;
    status_e          status;
    logic [TAG_W-1:0] tag;
  } cpl_t;

  // Tuple size in bytes as a shift of 8
  // The top bit of the size code is zero once a job has passed validation.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] tuple_log2_lanes(tuple_size_e size);
    return size[1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bank of a partition, all its bit groups folded together
  // The row is the partition above the bank bits, so the bank and row still name one partition
  // and eight consecutive partitions still fill eight banks. Skewed hash keys whose hot
  // partitions agree in their low bits no longer meet in one bank.
  localparam int unsigned BANK_GROUPS = (PART_W + BANK_W - 1) / BANK_W;

  function automatic logic [BANK_W-1:0] part_bank(logic [PART_W-1:0] part);
    logic [BANK_GROUPS*BANK_W-1:0] padded;
    logic [BANK_W-1:0] bank;
    padded = (BANK_GROUPS * BANK_W)'(part);
    bank   = '0;
    for (int unsigned group = 0; group < BANK_GROUPS; group++) begin
      bank = bank ^ padded[group*BANK_W+:BANK_W];
    end
    return bank;
  endfunction

endpackage
