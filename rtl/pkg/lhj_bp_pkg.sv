// Build-and-probe engine package

package lhj_bp_pkg;

  import lhj_pkg::*;

  // Write manager
  localparam int unsigned BP_WR_ID_W = 4;
  localparam int unsigned BP_WR_OUTSTANDING = 16;
  localparam int unsigned BP_WR_BURST_BEATS = 16;

  // Read manager
  // Body reads use IDs 0 to 14, one burst each, and page headers use ID 15.
  localparam int unsigned BP_RD_SLOTS = 15;
  localparam logic [RD_ID_W-1:0] BP_HEADER_ID = RD_ID_W'(15);

  // Buckets and head table
  localparam int unsigned BUCKET_BITS_LIMIT = 15;
  localparam int unsigned BUCKET_W = 15;
  localparam int unsigned BUCKET_BITS_W = 4;
  localparam int unsigned TABLE_BANKS = 16;
  localparam int unsigned TABLE_BANK_W = 4;
  localparam int unsigned HEAD_ROWS = 2048;
  localparam int unsigned HEAD_ROW_W = 11;
  localparam int unsigned TABLE_NUMBER_W = 22;

  // Node store and link array
  // A row holds 64 bytes of build tuples, so 8, 4, 2 or 1 nodes, and the link
  // row beside it holds one 15-bit link for each of them.
  localparam int unsigned NODE_STORE_BYTES = 262144;
  localparam int unsigned NODE_W = 15;
  localparam int unsigned NODE_COUNT_W = NODE_W + 1;
  localparam int unsigned NODE_BANKS = 16;
  localparam int unsigned NODE_BANK_W = 4;
  localparam int unsigned NODE_ROWS = 256;
  localparam int unsigned NODE_ROW_W = 8;
  localparam int unsigned ROW_BYTES = 64;
  localparam int unsigned ROW_W = ROW_BYTES * 8;
  localparam int unsigned ROW_HALVES = 2;
  localparam int unsigned NODES_PER_ROW_MAX = 8;
  localparam int unsigned LINK_ROW_W = NODES_PER_ROW_MAX * NODE_W;

  // Probe contexts and the token streams to emit
  localparam int unsigned CONTEXTS = 64;
  localparam int unsigned CONTEXT_W = 6;
  localparam int unsigned TOKEN_PORTS = 2;

  // Rounds and counts
  localparam int unsigned ROUND_W = 20;
  localparam int unsigned RESULT_COUNT_W = 64;

  typedef enum logic {
    LAYOUT_DENSE = 1'b0,
    LAYOUT_CHAIN = 1'b1
  } layout_e;

  typedef enum logic [7:0] {
    BP_STATUS_OK            = 8'h00,
    BP_STATUS_BAD_BITS      = 8'h01,
    BP_STATUS_BAD_TUPLE     = 8'h02,
    BP_STATUS_BAD_PAGE      = 8'h03,
    BP_STATUS_BAD_OUT_ADDR  = 8'h04,
    BP_STATUS_BAD_OVF_ADDR  = 8'h05,
    BP_STATUS_BAD_HASH      = 8'h06,
    BP_STATUS_BAD_RANGE     = 8'h07,
    BP_STATUS_BAD_OVERFLOW  = 8'h08,
    BP_STATUS_READ_ERROR    = 8'h10,
    BP_STATUS_WRITE_ERROR   = 8'h11,
    BP_STATUS_ABORTED       = 8'h12,
    BP_STATUS_CHAIN_ERROR   = 8'h13,
    BP_STATUS_OUTPUT_FULL   = 8'h14
  } bp_status_e;

  // Sequencer phases
  typedef enum logic [3:0] {
    BP_PHASE_SWEEP    = 4'd0,
    BP_PHASE_IDLE     = 4'd1,
    BP_PHASE_FETCH    = 4'd2,
    BP_PHASE_VALIDATE = 4'd3,
    BP_PHASE_BUILD    = 4'd4,
    BP_PHASE_PROBE    = 4'd5,
    BP_PHASE_SETTLE   = 4'd6,
    BP_PHASE_FINISH   = 4'd7,
    BP_PHASE_ABORT    = 4'd8,
    BP_PHASE_POST     = 4'd9
  } bp_phase_e;

  // Job, stable from the take to the completion
  typedef struct packed {
    logic [ADDR_W-1:0]        build_addr;
    logic [ADDR_W-1:0]        probe_addr;
    logic [LEN_W-1:0]         build_count;
    logic [LEN_W-1:0]         probe_count;
    tuple_size_e              build_size;
    tuple_size_e              probe_size;
    key_width_e               key_width;
    hash_mode_e               mode;
    layout_e                  build_layout;
    layout_e                  probe_layout;
    logic [BUCKET_BITS_W-1:0] bucket_bits;
    logic [SHIFT_W-1:0]       shift;
    logic [63:0]              hash_const;
    logic [ADDR_W-1:0]        out_addr;
    logic [ADDR_W-1:0]        out_capacity;
    logic [ADDR_W-1:0]        ovf_addr;
    logic [ADDR_W-1:0]        ovf_length;
    logic [TAG_W-1:0]         tag;
    logic                     irq_en;
  } bp_job_t;

  // Round settings from the sequencer, stable for the round
  typedef struct packed {
    logic [ROUND_W-1:0]        round;
    logic [TABLE_NUMBER_W-1:0] table_number;
    logic [ADDR_W-1:0]         defer_addr;
    logic                      last_round;
  } bp_round_t;

  // Read command for one phase
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  tuples;
    tuple_size_e       size;
    logic              chain;
    logic              resume;
    logic              build;
  } bp_read_t;

  // Beat with a bucket per lane
  // The field keeps the name of the partitioner's beat, because the hash unit
  // writes both.
  typedef struct packed {
    logic [LANES-1:0][LANE_W-1:0]   data;
    logic [LANES-1:0]               lane_valid;
    logic [LANES-1:0]               tuple_start;
    logic [LANES-1:0][BUCKET_W-1:0] part;
    logic                           last;
  } bucket_beat_t;

  // Head table entry
  // An entry whose number differs from the current table number reads as an
  // empty bucket with its flag clear.
  typedef struct packed {
    logic [TABLE_NUMBER_W-1:0] number;
    logic                      flag;
    logic                      has_node;
    logic [NODE_W-1:0]         node;
  } head_entry_t;

  localparam int unsigned HEAD_ENTRY_W = $bits(head_entry_t);

  // Head table access of one bank
  typedef struct packed {
    logic                  write;
    logic [HEAD_ROW_W-1:0] row;
    head_entry_t           entry;
  } head_req_t;

  // Node store write of one bank, by 32-byte halves
  typedef struct packed {
    logic [NODE_ROW_W-1:0] row;
    logic [ROW_HALVES-1:0] halves;
    logic [ROW_W-1:0]      data;
  } node_write_t;

  // Link row write of one bank
  typedef struct packed {
    logic [NODE_ROW_W-1:0] row;
    logic [LINK_ROW_W-1:0] links;
  } link_write_t;

  // Token from probe to emit
  // Every token of a context but the last leaves the context in use. Emit
  // returns the context once it has read the probe tuple for the last one.
  typedef enum logic [1:0] {
    TOKEN_MATCH  = 2'd0,
    TOKEN_DEFER  = 2'd1,
    TOKEN_RETIRE = 2'd2
  } token_kind_e;

  typedef struct packed {
    logic [CONTEXT_W-1:0] context_id;
    token_kind_e          kind;
    logic                 last;
    logic [ROW_W-1:0]     build_tuple;
  } token_t;

  // Line from emit to the write manager
  // A line with close set ends its stream, and may carry no bytes.
  typedef enum logic {
    STREAM_RESULT   = 1'b0,
    STREAM_DEFERRED = 1'b1
  } stream_e;

  typedef struct packed {
    stream_e               stream;
    logic                  close;
    logic [ADDR_W-1:0]     addr;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_W-1:0]     data;
  } wr_line_t;

  // Completion record
  typedef struct packed {
    logic [RESULT_COUNT_W-1:0] count;
    logic [31:0]               rounds;
    logic [7:0]                reserved;
    bp_status_e                status;
    logic [TAG_W-1:0]          tag;
  } bp_cpl_t;

  // The top bit of a size code is zero once a job has passed validation, and a
  // bucket or node number is split into fields by the functions below.
  /* verilator lint_off UNUSEDSIGNAL */

  // Node capacity of a round, C = 262,144 / build tuple size
  function automatic logic [NODE_COUNT_W-1:0] node_capacity(tuple_size_e size);
    return NODE_COUNT_W'(NODE_STORE_BYTES >> 3) >> size[1:0];
  endfunction

  // Head table place of a bucket
  function automatic logic [TABLE_BANK_W-1:0] head_bank(logic [BUCKET_W-1:0] bucket);
    return bucket[TABLE_BANK_W-1:0];
  endfunction

  function automatic logic [HEAD_ROW_W-1:0] head_row(logic [BUCKET_W-1:0] bucket);
    return bucket[BUCKET_W-1:TABLE_BANK_W];
  endfunction

  // Node store place of a node
  // Rows of 64 bytes are interleaved over the banks, so a node's bank, row and
  // slot depend on how many nodes share a row.
  function automatic logic [NODE_W-1:0] node_row_global(logic [NODE_W-1:0] node, tuple_size_e size);
    return node >> (3 - size[1:0]);
  endfunction

  function automatic logic [NODE_BANK_W-1:0] node_bank(logic [NODE_W-1:0] node, tuple_size_e size);
    logic [NODE_W-1:0] row;
    row = node_row_global(node, size);
    return row[NODE_BANK_W-1:0];
  endfunction

  function automatic logic [NODE_ROW_W-1:0] node_row(logic [NODE_W-1:0] node, tuple_size_e size);
    logic [NODE_W-1:0] row;
    row = node_row_global(node, size);
    return row[NODE_BANK_W+:NODE_ROW_W];
  endfunction

  function automatic logic [2:0] node_slot(logic [NODE_W-1:0] node, tuple_size_e size);
    return 3'(node & NODE_W'((8 >> size[1:0]) - 1));
  endfunction

  // Record size, 2 * max(build, probe tuple size), as a shift of 8 bytes
  function automatic logic [2:0] record_log2_lanes(tuple_size_e build, tuple_size_e probe);
    return ((build[1:0] > probe[1:0]) ? {1'b0, build[1:0]} : {1'b0, probe[1:0]}) + 3'd1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
