// Fill unit types

package lhj_fill_pkg;

  import lhj_pkg::*;

  // Row index at the largest build
  localparam int unsigned FILL_ROW_W = PART_BITS_LIMIT - BANK_W;
  localparam int unsigned WORD_INDEX_W = $clog2(LANES);

  // Fill state of one partition
  // Once the head line is held in ring buffer 0, the current line starts at slot 0 and
  // line_start keeps the first slot of the head line instead.
  typedef struct packed {
    logic [FILL_ROW_W-1:0] buffer;
    logic [SLOT_W-1:0]     next_slot;
    logic [SLOT_W-1:0]     line_start;
    logic                  held;
  } fill_state_t;

  // Rows of the current ring buffer and of the two after it
  typedef struct packed {
    logic [FILL_ROW_W-1:0] current;
    logic [FILL_ROW_W-1:0] next;
    logic [FILL_ROW_W-1:0] after;
  } ring_rows_t;

  // Bank queue entry, held in two arrays
  typedef struct packed {
    logic [PART_W-1:0]       part;
    logic [WORD_INDEX_W-1:0] last_word;
  } fill_tag_t;

  typedef logic [LANES-1:0][LANE_W-1:0] fill_words_t;

  // Lanes of one partition merged from one beat
  typedef struct packed {
    logic [PART_W-1:0]            part;
    logic [WORD_INDEX_W-1:0]      last_word;
    logic [LANES-1:0][LANE_W-1:0] data;
  } fill_entry_t;

  // Line waiting for read-out
  typedef struct packed {
    logic [PART_W-1:0]     part;
    logic [FILL_ROW_W-1:0] row;
    logic [SLOT_W-1:0]     first_slot;
    logic [SLOT_W-1:0]     last_slot;
    logic                  head;
  } line_event_t;

endpackage
