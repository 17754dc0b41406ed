// Head read-modify-write of one bank

`include "lhj_assert.svh"

module lhj_bp_build_bank
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
  import lhj_bp_build_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = HEAD_QUEUE_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      clear_i,
    input  logic [TABLE_NUMBER_W-1:0] table_number_i,
    output logic                      idle_o,

    // Updates of this bank from one beat, in lane order
    input  logic         [LANES-1:0] update_valid_i,
    input  head_update_t [LANES-1:0] update_i,
    output logic                     update_ready_o,

    // Head bank port
    output logic        head_valid_o,
    output head_req_t   head_req_o,
    input  head_entry_t head_rdata_i,

    // Link of the oldest new node of each update
    output logic       link_valid_o,
    output node_link_t link_o
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    head_update_t update;
    logic         forward;
  } access_t;

  logic queue_valid;
  logic pop;
  head_update_t queue_head;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  // Read issued, read in flight, data back
  logic read_valid_q;
  logic flight_valid_q;
  logic write_valid_q;
  access_t read_q;
  access_t flight_q;
  access_t write_q;

  head_entry_t stored;
  // The old head's number is replaced, so only its flags and node are read.
  // verilator lint_off UNUSEDSIGNAL
  head_entry_t old_entry;
  // verilator lint_on UNUSEDSIGNAL
  head_entry_t new_entry;
  head_entry_t last_entry_q;
  logic link_valid_q;
  node_link_t link_q;

  lhj_mwq #(
      .data_t(head_update_t),
      .PUSH  (LANES),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (update_valid_i),
      .in_data_i  (update_i),
      .in_ready_o (update_ready_o),
      .out_valid_o(queue_valid),
      .out_ready_i(pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // Issue a read unless the port is due for a write in the next cycle
  // A write falls two cycles after its read, so the port is busy next cycle
  // exactly when a read is in flight now. The clear is left out of the pop,
  // because the queue and the read stages clear anyway, and it keeps the
  // phase start and abort off the queue's count and ready.
  assign pop = queue_valid && !flight_valid_q;

  // Pipeline the accesses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      flight_valid_q <= 1'b0;
      write_valid_q  <= 1'b0;
    end else if (clear_i) begin
      read_valid_q   <= 1'b0;
      flight_valid_q <= 1'b0;
      write_valid_q  <= 1'b0;
    end else begin
      read_valid_q   <= pop;
      flight_valid_q <= read_valid_q;
      write_valid_q  <= flight_valid_q;
    end
  end

  // Mark a read of the same row as the one before it
  // That row is written one cycle after this read, so the new head is taken
  // from the earlier update instead of the table.
  always_ff @(posedge clk_i) begin
    if (pop) begin
      read_q.update  <= queue_head;
      read_q.forward <= read_valid_q && (read_q.update.row == queue_head.row);
    end
    flight_q <= read_q;
    write_q  <= flight_q;
  end

  // Merge the update into the old head
  // An entry of another table number reads as an empty bucket.
  assign stored = (head_rdata_i.number == table_number_i) ? head_rdata_i : '0;
  assign old_entry = write_q.forward ? last_entry_q : stored;

  always_comb begin
    new_entry.number = table_number_i;
    new_entry.flag = old_entry.flag || write_q.update.tail;
    new_entry.has_node = old_entry.has_node || write_q.update.has_node;
    new_entry.node = write_q.update.has_node ? write_q.update.newest : old_entry.node;
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_q) last_entry_q <= new_entry;
  end

  // Drive the bank port
  assign head_valid_o = read_valid_q || write_valid_q;

  always_comb begin
    head_req_o = '0;
    if (write_valid_q) begin
      head_req_o.write = 1'b1;
      head_req_o.row   = write_q.update.row;
      head_req_o.entry = new_entry;
    end else begin
      head_req_o.row = read_q.update.row;
    end
  end

  // Link the oldest new node to the old head, or to itself in an empty bucket
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= write_valid_q && write_q.update.has_node && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_q) begin
      link_q.node <= write_q.update.first;
      link_q.link <= old_entry.has_node ? old_entry.node : write_q.update.first;
    end
  end

  assign link_valid_o = link_valid_q;
  assign link_o = link_q;
  assign idle_o = !queue_valid && !read_valid_q && !flight_valid_q && !write_valid_q && !link_valid_q;

  `LHJ_ASSERT(ReadOrWrite_A, !(read_valid_q && write_valid_q))
  `LHJ_ASSERT(ForwardOnlyAfterRead_A, pop && !read_valid_q |=> !read_q.forward)
  `LHJ_ASSERT(QueueCount_A, queue_valid == (queue_count != '0))
  `LHJ_ASSERT_KNOWN(WriteKnown_A, write_valid_q, new_entry)
  `LHJ_COVER(Forward_C, write_valid_q && write_q.forward)

endmodule
