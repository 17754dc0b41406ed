// Probe head lookups

`include "lhj_assert.svh"

module lhj_bp_probe_head
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
  import lhj_bp_probe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Lookups of the tuples of one beat
    input  logic [      LANES-1:0]                push_i,
    input  logic [      LANES-1:0][CONTEXT_W-1:0] push_context_i,
    input  logic [      LANES-1:0][ BUCKET_W-1:0] push_bucket_i,
    output logic [TABLE_BANKS-1:0]                bank_ready_o,

    // Head table reads
    output logic        [TABLE_BANKS-1:0]                 head_read_valid_o,
    output logic        [TABLE_BANKS-1:0][HEAD_ROW_W-1:0] head_read_row_o,
    input  head_entry_t [TABLE_BANKS-1:0]                 head_rdata_i,

    // Entries read, one cycle after they arrive
    output logic        [SLOTS_PER_CYCLE-1:0]                entry_valid_o,
    output logic        [SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] entry_context_o,
    output head_entry_t [SLOTS_PER_CYCLE-1:0]                entry_o
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned STAGES = 3;

  typedef struct packed {
    logic [CONTEXT_W-1:0]  context_id;
    logic [HEAD_ROW_W-1:0] row;
  } request_t;

  logic [TABLE_BANKS-1:0][LANES-1:0] queue_push;
  request_t [TABLE_BANKS-1:0][LANES-1:0] queue_in;
  logic [TABLE_BANKS-1:0] queue_valid;
  logic [TABLE_BANKS-1:0] queue_pop;
  request_t [TABLE_BANKS-1:0] queue_out;
  logic [STAGES-1:0][SLOTS_PER_CYCLE-1:0] valid_q;
  logic [STAGES-1:0][SLOTS_PER_CYCLE-1:0][SELECT_W-1:0] select_q;
  logic [STAGES-1:0][SLOTS_PER_CYCLE-1:0][CONTEXT_W-1:0] context_q;
  logic [SLOTS_PER_CYCLE-1:0][HEAD_ROW_W-1:0] row_q;
  logic [SLOTS_PER_CYCLE-1:0][SELECT_W-1:0] pointer_q;

  // Route each lookup to its bank queue
  always_comb begin
    for (int unsigned bank = 0; bank < TABLE_BANKS; bank++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        queue_push[bank][lane] = push_i[lane] &&
            (head_bank(push_bucket_i[lane]) == TABLE_BANK_W'(bank));
        queue_in[bank][lane] = '{
            context_id: push_context_i[lane],
            row: head_row(push_bucket_i[lane])
        };
      end
    end
  end

  for (genvar bank = 0; bank < TABLE_BANKS; bank++) begin : gen_queue
    lhj_mwq #(
        .data_t(request_t),
        .PUSH  (LANES),
        .DEPTH (QUEUE_DEPTH)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (abort_i),
        .in_valid_i (queue_push[bank]),
        .in_data_i  (queue_in[bank]),
        .in_ready_o (bank_ready_o[bank]),
        .out_valid_o(queue_valid[bank]),
        .out_ready_i(queue_pop[bank]),
        .out_data_o (queue_out[bank]),
        .count_o    ()
    );

    `LHJ_ASSERT(PushWhenReady_A, queue_push[bank] != '0 |-> bank_ready_o[bank])
  end

  // Fill the slots from their banks in turn
  always_comb begin
    queue_pop = '0;
    for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
      automatic logic [SLOT_BANKS-1:0] request;
      automatic select_pick_t pick;
      for (int unsigned select = 0; select < SLOT_BANKS; select++) begin
        request[select] = queue_valid[select*SLOTS_PER_CYCLE+slot];
      end
      pick = pick_select(request, pointer_q[slot]);
      if (pick.found && !abort_i) begin
        queue_pop[32'(pick.index)*SLOTS_PER_CYCLE+slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      select_q <= '0;
      context_q <= '0;
      row_q <= '0;
      pointer_q <= '0;
      entry_valid_o <= '0;
      entry_context_o <= '0;
      entry_o <= '0;
    end else if (abort_i) begin
      valid_q <= '0;
      entry_valid_o <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
        automatic logic popped = 1'b0;
        for (int unsigned select = 0; select < SLOT_BANKS; select++) begin
          automatic int unsigned bank = select * SLOTS_PER_CYCLE + slot;
          if (queue_pop[bank]) begin
            popped = 1'b1;
            select_q[0][slot] <= SELECT_W'(select);
            context_q[0][slot] <= queue_out[bank].context_id;
            row_q[slot] <= queue_out[bank].row;
            pointer_q[slot] <= SELECT_W'(select + 1);
          end
        end
        valid_q[0][slot] <= popped;
      end
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        valid_q[stage]   <= valid_q[stage-1];
        select_q[stage]  <= select_q[stage-1];
        context_q[stage] <= context_q[stage-1];
      end

      // Capture the entry two cycles after the request
      for (int unsigned slot = 0; slot < SLOTS_PER_CYCLE; slot++) begin
        entry_valid_o[slot] <= valid_q[STAGES-1][slot];
        entry_context_o[slot] <= context_q[STAGES-1][slot];
        entry_o[slot] <= head_rdata_i[32'(select_q[STAGES-1][slot])*SLOTS_PER_CYCLE+slot];
      end
    end
  end

  // Drive the bank ports from the slots
  always_comb begin
    for (int unsigned bank = 0; bank < TABLE_BANKS; bank++) begin
      head_read_valid_o[bank] = valid_q[0][bank%SLOTS_PER_CYCLE] &&
          (select_q[0][bank%SLOTS_PER_CYCLE] == SELECT_W'(bank / SLOTS_PER_CYCLE));
      head_read_row_o[bank] = row_q[bank%SLOTS_PER_CYCLE];
    end
  end

endmodule
