// Probe context properties

`include "lhj_assert.svh"

module lhj_bp_probe_props
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic abort_i,
    input logic done_o,

    input logic   [TOKEN_PORTS-1:0] token_valid_o,
    input logic   [TOKEN_PORTS-1:0] token_ready_i,
    input token_t [TOKEN_PORTS-1:0] token_o,

    input logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_read_i,
    input logic [TOKEN_PORTS-1:0][    ROW_W-1:0] context_tuple_o,
    input logic [TOKEN_PORTS-1:0]                context_free_valid_i,
    input logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_free_i,

    // Tuple writes into the context store
    input logic [ROW_W/LANE_W-1:0]                store_write_valid,
    input logic [ROW_W/LANE_W-1:0][CONTEXT_W-1:0] store_write_context
);

  localparam int unsigned COLUMNS = ROW_W / LANE_W;

  logic [TOKEN_PORTS-1:0] token_fire;
  logic [CONTEXTS-1:0] sent_q;
  logic [CONTEXTS-1:0] last_sent_q;
  logic [CONTEXTS-1:0][ROW_W-1:0] tuple_q;
  logic [CONTEXTS-1:0] captured_q;
  logic [CONTEXTS-1:0] capture;
  logic [CONTEXTS-1:0] release_mask;
  logic [TOKEN_PORTS-1:0] read_q;
  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] read_context_q;
  logic [TOKEN_PORTS-1:0] port_ok;
  logic [TOKEN_PORTS-1:0] after_last_ok;
  logic [TOKEN_PORTS-1:0] tuple_ok;
  logic [TOKEN_PORTS-1:0] return_ok;
  logic [COLUMNS-1:0] write_ok;

  assign token_fire = token_valid_o & token_ready_i;

  // Follow every context from its first token to its return
  // A context is owned once it has sent a token, and its last token ends what
  // it may send. Probe frees every context on an abort.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      last_sent_q <= '0;
    end else if (abort_i) begin
      sent_q <= '0;
      last_sent_q <= '0;
    end else begin
      for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
        if (context_free_valid_i[port]) begin
          sent_q[context_free_i[port]] <= 1'b0;
          last_sent_q[context_free_i[port]] <= 1'b0;
        end
        if (token_fire[port]) begin
          sent_q[token_o[port].context_id] <= 1'b1;
          if (token_o[port].last) last_sent_q[token_o[port].context_id] <= 1'b1;
        end
      end
    end
  end

  // Keep the tuple first read for each context that has sent a token
  // Emit may read a context at any time until it returns it, so every read of
  // an owned context is compared, whatever its timing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
        read_q[port] <= sent_q[context_read_i[port]] && !abort_i;
      end
    end
  end

  // A return on one port wins over a capture of the same context on the other
  always_comb begin
    capture = '0;
    release_mask = '0;
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      if (read_q[port] && sent_q[read_context_q[port]]) capture[read_context_q[port]] = 1'b1;
      if (context_free_valid_i[port]) release_mask[context_free_i[port]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= '0;
    end else if (abort_i) begin
      captured_q <= '0;
    end else begin
      captured_q <= (captured_q | capture) & ~release_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      read_context_q[port] <= context_read_i[port];
      if (read_q[port] && !captured_q[read_context_q[port]]) begin
        tuple_q[read_context_q[port]] <= context_tuple_o[port];
      end
    end
  end

  // Check each port and each store column
  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      port_ok[port] = !token_valid_o[port] || (token_o[port].context_id[0] == 1'(port));
      after_last_ok[port] = !token_fire[port] || !last_sent_q[token_o[port].context_id];
      tuple_ok[port] = !read_q[port] || !captured_q[read_context_q[port]]
          || (context_tuple_o[port] == tuple_q[read_context_q[port]]);
      return_ok[port] = !context_free_valid_i[port] || last_sent_q[context_free_i[port]];
    end
    for (int unsigned column = 0; column < COLUMNS; column++) begin
      write_ok[column] = !store_write_valid[column] || !sent_q[store_write_context[column]];
    end
  end

  `LHJ_ASSERT(ProbeTokenPort_A, &port_ok)
  `LHJ_ASSERT(ProbeNoTokenAfterLast_A, &after_last_ok)
  `LHJ_ASSERT(ProbeTupleKept_A, &tuple_ok)
  `LHJ_ASSERT(ProbeNoWriteOwned_A, &write_ok)
  `LHJ_ASSERT(ProbeReturnAfterLast_A, &return_ok)
  `LHJ_ASSERT(ProbeDoneNoneOwned_A, done_o |-> sent_q == '0)

endmodule

bind lhj_bp_probe lhj_bp_probe_props u_probe_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .abort_i            (abort_i),
    .done_o             (done_o),
    .token_valid_o      (token_valid_o),
    .token_ready_i      (token_ready_i),
    .token_o            (token_o),
    .context_read_i     (context_read_i),
    .context_tuple_o    (context_tuple_o),
    .context_free_valid_i(context_free_valid_i),
    .context_free_i     (context_free_i),
    .store_write_valid  (store_write_valid),
    .store_write_context(store_write_context)
);
