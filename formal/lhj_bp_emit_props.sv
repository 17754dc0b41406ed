// Emit token properties

`include "lhj_assert.svh"

module lhj_bp_emit_props
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic job_start_i,
    input logic round_start_i,
    input logic abort_i,
    input logic idle_o,

    input logic   [TOKEN_PORTS-1:0] token_valid_i,
    input logic   [TOKEN_PORTS-1:0] token_ready_o,
    input token_t [TOKEN_PORTS-1:0] token_i,

    input logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_read_o,
    input logic [TOKEN_PORTS-1:0]                context_free_valid_o,
    input logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] context_free_o,

    input logic [RESULT_COUNT_W-1:0] result_count_o,
    input logic [         LEN_W-1:0] deferred_count_o
);

  logic [TOKEN_PORTS-1:0] token_fire;
  logic [TOKEN_PORTS-1:0] last_taken_q;
  logic [TOKEN_PORTS-1:0][CONTEXT_W-1:0] last_context_q;
  logic [1:0] match_tokens;
  logic [1:0] defer_tokens;
  logic [RESULT_COUNT_W-1:0] match_count_q;
  logic [LEN_W-1:0] defer_count_q;
  logic result_known_q;
  logic deferred_known_q;
  logic idle_q;
  logic [TOKEN_PORTS-1:0] read_ok;
  logic [TOKEN_PORTS-1:0] return_ok;
  logic [CONTEXTS-1:0] closed_q;
  logic [TOKEN_PORTS-1:0] env_port_ok;
  logic [TOKEN_PORTS-1:0] env_open_ok;
  logic [TOKEN_PORTS-1:0] env_kind_ok;

  assign token_fire = token_valid_i & token_ready_o;

  // Note the last token of a context in the cycle after its take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_taken_q <= '0;
    end else begin
      for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
        last_taken_q[port] <= token_fire[port] && token_i[port].last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      last_context_q[port] <= token_i[port].context_id;
    end
  end

  // Count the MATCH tokens of the job and the DEFER tokens of the round
  // An abort drops the tokens in flight, so the counts are compared only from
  // a start while emit is idle until the next abort.
  always_comb begin
    match_tokens = '0;
    defer_tokens = '0;
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      match_tokens = match_tokens + 2'(token_fire[port] && token_i[port].kind == TOKEN_MATCH);
      defer_tokens = defer_tokens + 2'(token_fire[port] && token_i[port].kind == TOKEN_DEFER);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_count_q <= '0;
      defer_count_q <= '0;
      result_known_q <= 1'b0;
      deferred_known_q <= 1'b0;
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_o;
      if (job_start_i) begin
        match_count_q <= RESULT_COUNT_W'(match_tokens);
        result_known_q <= idle_o && !abort_i;
      end else begin
        match_count_q <= match_count_q + RESULT_COUNT_W'(match_tokens);
        if (abort_i) result_known_q <= 1'b0;
      end
      if (round_start_i) begin
        defer_count_q <= LEN_W'(defer_tokens);
        deferred_known_q <= idle_o && !abort_i;
      end else begin
        defer_count_q <= defer_count_q + LEN_W'(defer_tokens);
        if (abort_i) deferred_known_q <= 1'b0;
      end
    end
  end

  // Check each port
  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      read_ok[port] = !token_fire[port] || (context_read_o[port] == token_i[port].context_id);
      return_ok[port] = abort_i || (context_free_valid_o[port] == last_taken_q[port] &&
          (!context_free_valid_o[port] || context_free_o[port] == last_context_q[port]));
    end
  end

  // Note the contexts between their last token and their return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
    end else if (abort_i) begin
      closed_q <= '0;
    end else begin
      for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
        if (context_free_valid_o[port]) closed_q[context_free_o[port]] <= 1'b0;
        if (token_fire[port] && token_i[port].last) closed_q[token_i[port].context_id] <= 1'b1;
      end
    end
  end

  // Check the tokens that probe sends
  always_comb begin
    for (int unsigned port = 0; port < TOKEN_PORTS; port++) begin
      env_port_ok[port] = !token_valid_i[port] || token_i[port].context_id[0] == 1'(port);
      env_open_ok[port] = !token_valid_i[port] || !closed_q[token_i[port].context_id];
      env_kind_ok[port] = !token_valid_i[port] || token_i[port].kind inside {TOKEN_MATCH, TOKEN_DEFER,
                                                                               TOKEN_RETIRE};
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model probe
  // A token carries a context of its own port and one of the three kinds, and
  // a context sends nothing after its last token until emit returns it.
  always_comb begin
    if (rst_ni) begin
      EmitEnvPort_M : assume (&env_port_ok);
      EmitEnvOpen_M : assume (&env_open_ok);
      EmitEnvKind_M : assume (&env_kind_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      EmitReadAtTake_A : assert (&read_ok);
      EmitReturnAfterLast_A : assert (&return_ok);
`ifdef EMIT_COUNTS
      EmitResultCount_A :
      assert (!(result_known_q && idle_o && idle_q) || result_count_o == match_count_q);
      EmitDeferredCount_A :
      assert (!(deferred_known_q && idle_o && idle_q) || deferred_count_o == defer_count_q);
      EmitCounted_C : cover (result_known_q && idle_o && idle_q && match_count_q > 'd1);
`endif
    end
  end
`else
  `LHJ_ASSERT(EmitEnvPort_M, &env_port_ok)
  `LHJ_ASSERT(EmitEnvOpen_M, &env_open_ok)
  `LHJ_ASSERT(EmitEnvKind_M, &env_kind_ok)
  `LHJ_ASSERT(EmitReadAtTake_A, &read_ok)
  `LHJ_ASSERT(EmitReturnAfterLast_A, &return_ok)
  `LHJ_ASSERT(EmitResultCount_A,
              result_known_q && idle_o && idle_q |-> result_count_o == match_count_q)
  `LHJ_ASSERT(EmitDeferredCount_A,
              deferred_known_q && idle_o && idle_q |-> deferred_count_o == defer_count_q)
`endif

endmodule

bind lhj_bp_emit lhj_bp_emit_props u_emit_props (.*);

`ifdef FORMAL

module lhj_bp_emit_formal
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input bp_job_t                                job_i,
    input bp_round_t                              round_i,
    input logic                                   job_start_i,
    input logic                                   round_start_i,
    input logic                                   abort_i,
    input logic   [TOKEN_PORTS-1:0]               token_valid_i,
    input token_t [TOKEN_PORTS-1:0]               token_i,
    input logic   [TOKEN_PORTS-1:0][ROW_W-1:0]    context_tuple_i,
    input logic                                   close_i,
    input stream_e                                close_stream_i,
    input logic                                   line_ready_i
);

  lhj_bp_emit u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_i               (job_i),
      .round_i             (round_i),
      .job_start_i         (job_start_i),
      .round_start_i       (round_start_i),
      .abort_i             (abort_i),
      .idle_o              (),
      .token_valid_i       (token_valid_i),
      .token_ready_o       (),
      .token_i             (token_i),
      .context_read_o      (),
      .context_tuple_i     (context_tuple_i),
      .context_free_valid_o(),
      .context_free_o      (),
      .close_i             (close_i),
      .close_stream_i      (close_stream_i),
      .close_done_o        (),
      .result_count_o      (),
      .deferred_count_o    (),
      .line_valid_o        (),
      .line_ready_i        (line_ready_i),
      .line_o              ()
  );

endmodule

`endif
