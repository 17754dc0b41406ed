// Engine job and round sequencer

`include "lhj_assert.svh"

module lhj_bp_ctrl_seq
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter int unsigned TABLE_NUMBERS = (2 ** TABLE_NUMBER_W) - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Engine control
    input logic enable_i,
    input logic abort_request_i,

    // Descriptor ring
    input  logic                                   ring_empty_i,
    output logic                                   ring_read_o,
    input  logic                                   ring_grant_i,
    input  logic [DESC_WORDS-1:0][AXIL_DATA_W-1:0] ring_desc_i,

    // Completion queue
    input  logic    cpl_room_i,
    output logic    cpl_push_o,
    output bp_cpl_t cpl_o,

    // Job control
    output bp_job_t   job_o,
    output bp_round_t round_o,
    output bp_phase_e phase_o,
    output logic      phase_start_o,
    output logic      abort_o,
    output bp_read_t  read_o,
    output logic      busy_o,
    output logic      sweeping_o,

    // Table sweep
    output logic sweep_start_o,
    input  logic sweep_done_i,

    // Phase ends
    input logic build_done_i,
    input logic probe_done_i,

    // Stream ends and counts
    output logic                         close_o,
    output stream_e                      close_stream_o,
    input  logic                         close_done_i,
    input  logic    [RESULT_COUNT_W-1:0] result_count_i,
    input  logic    [         LEN_W-1:0] deferred_count_i,
    input  logic                         wr_idle_i,
    input  logic                         units_idle_i,

    // Errors
    input logic rd_error_i,
    input logic chain_error_i,
    input logic wr_error_i
);

  // Descriptor words
  localparam int unsigned WORD_BUILD_LO = 0;
  localparam int unsigned WORD_BUILD_HI = 1;
  localparam int unsigned WORD_PROBE_LO = 2;
  localparam int unsigned WORD_PROBE_HI = 3;
  localparam int unsigned WORD_BUILD_COUNT = 4;
  localparam int unsigned WORD_PROBE_COUNT = 5;
  localparam int unsigned WORD_FORMAT = 6;
  localparam int unsigned WORD_HASH_LO = 7;
  localparam int unsigned WORD_HASH_HI = 8;
  localparam int unsigned WORD_OUT_LO = 9;
  localparam int unsigned WORD_OUT_HI = 10;
  localparam int unsigned WORD_CAPACITY_LO = 11;
  localparam int unsigned WORD_CAPACITY_HI = 12;
  localparam int unsigned WORD_OVF_LO = 13;
  localparam int unsigned WORD_OVF_HI = 14;
  localparam int unsigned WORD_OVF_LENGTH = 15;
  localparam int unsigned ADDR_HI_W = ADDR_W - AXIL_DATA_W;
  localparam int unsigned UPPER_LSB = 16;

  // Format word fields
  localparam int unsigned FORMAT_BUILD_SIZE_LSB = 0;
  localparam int unsigned FORMAT_PROBE_SIZE_LSB = 4;
  localparam int unsigned FORMAT_KEY_BIT = 8;
  localparam int unsigned FORMAT_MODE_BIT = 9;
  localparam int unsigned FORMAT_BUILD_LAYOUT_BIT = 10;
  localparam int unsigned FORMAT_PROBE_LAYOUT_BIT = 11;
  localparam int unsigned FORMAT_BITS_LSB = 16;
  localparam int unsigned FORMAT_SHIFT_LSB = 24;
  localparam int unsigned FORMAT_IRQ_BIT = 31;
  localparam int unsigned CODE_W = 3;

  // Fetch timing: RAM read latency, then one cycle to load the job registers
  localparam int unsigned RAM_LATENCY = 2;

  // Units report idle from registers, so an idle seen once may be stale.
  localparam int unsigned ABORT_IDLE_CYCLES = 2;
  localparam int unsigned IDLE_RUN_W = $clog2(ABORT_IDLE_CYCLES + 1);

  // A round's build reads start 262,144 bytes apart, whatever the tuple size.
  localparam int unsigned ROUND_STRIDE_SHIFT = $clog2(NODE_STORE_BYTES);
  localparam int unsigned STRIDE_ADDR_W = ADDR_W - ROUND_STRIDE_SHIFT;
  localparam int unsigned ROUNDS_W = 32;

  bp_phase_e                       phase_q;
  bp_phase_e                       phase_d;
  logic                            phase_start_q;
  logic                            abort_q;
  logic                            job_q;
  bp_job_t                         job_fields_q;
  bp_status_e                      status_q;
  bp_status_e                      status_d;

  // Fetch and validation
  logic                            read_sent_q;
  logic       [   RAM_LATENCY-1:0] fetch_pipe_q;
  logic                            load_job;
  logic                            check_start_q;
  logic                            check_done;
  bp_status_e                      check_status;
  logic                            check_empty;
  logic       [        ADDR_W-1:0] region_addr;
  logic       [        ADDR_W-1:0] records_fit;

  // Rounds
  logic       [TABLE_NUMBER_W-1:0] table_number_q;
  logic                            number_wraps;
  logic                            round_begin;
  logic                            first_round_q;
  bp_round_t                       round_q;
  logic       [      ROUNDS_W-1:0] rounds_q;
  logic       [ STRIDE_ADDR_W-1:0] next_stride_q;
  logic       [         LEN_W-1:0] next_left_q;
  logic                            next_last_q;
  logic       [         LEN_W-1:0] deferred_q;
  logic       [        ADDR_W-1:0] region_addr_q;
  logic       [        ADDR_W-1:0] records_fit_q;
  bp_read_t                        read_q;
  bp_read_t                        build_read;
  bp_read_t                        probe_read;
  logic                            next_round;

  // Phase ends
  logic                            sweep_busy_q;
  logic                            close_seen_q;
  logic                            stream_done;
  logic                            work_phase;
  logic                            job_error;
  bp_status_e                      error_status;
  logic       [    IDLE_RUN_W-1:0] idle_run_q;
  logic                            abort_done;
  logic                            ending;
  logic                            result_over_q;
  logic       [RESULT_COUNT_W-1:0] count_q;

  // Aborts from CONTROL
  logic                            abortable_q;
  logic                            abort_hit;
  logic                            abort_now;
  logic                            abort_pending_q;
  logic                            abort_seen;

  // Unpack a descriptor into the job
  function automatic bp_job_t desc_to_job(logic [DESC_WORDS-1:0][AXIL_DATA_W-1:0] words);
    bp_job_t job;
    logic [AXIL_DATA_W-1:0] format;
    format = words[WORD_FORMAT];
    job.build_addr = {words[WORD_BUILD_HI][ADDR_HI_W-1:0], words[WORD_BUILD_LO]};
    job.probe_addr = {words[WORD_PROBE_HI][ADDR_HI_W-1:0], words[WORD_PROBE_LO]};
    job.build_count = words[WORD_BUILD_COUNT];
    job.probe_count = words[WORD_PROBE_COUNT];
    job.build_size = tuple_size_e'(format[FORMAT_BUILD_SIZE_LSB+:CODE_W]);
    job.probe_size = tuple_size_e'(format[FORMAT_PROBE_SIZE_LSB+:CODE_W]);
    job.key_width = key_width_e'(format[FORMAT_KEY_BIT]);
    job.mode = hash_mode_e'(format[FORMAT_MODE_BIT]);
    job.build_layout = layout_e'(format[FORMAT_BUILD_LAYOUT_BIT]);
    job.probe_layout = layout_e'(format[FORMAT_PROBE_LAYOUT_BIT]);
    job.bucket_bits = format[FORMAT_BITS_LSB+:BUCKET_BITS_W];
    job.shift = format[FORMAT_SHIFT_LSB+:SHIFT_W];
    job.irq_en = format[FORMAT_IRQ_BIT];
    job.hash_const = {words[WORD_HASH_HI], words[WORD_HASH_LO]};
    job.out_addr = {words[WORD_OUT_HI][ADDR_HI_W-1:0], words[WORD_OUT_LO]};
    job.tag = words[WORD_OUT_HI][UPPER_LSB+:TAG_W];
    job.out_capacity = {words[WORD_CAPACITY_HI][ADDR_HI_W-1:0], words[WORD_CAPACITY_LO]};
    job.ovf_addr = {words[WORD_OVF_HI][ADDR_HI_W-1:0], words[WORD_OVF_LO]};
    job.ovf_length = {words[WORD_OVF_HI][UPPER_LSB+:ADDR_HI_W], words[WORD_OVF_LENGTH]};
    return job;
  endfunction

  // Read the descriptor once per job
  assign ring_read_o = (phase_q == BP_PHASE_FETCH) && !read_sent_q;
  assign load_job = fetch_pipe_q[RAM_LATENCY-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_sent_q   <= 1'b0;
      fetch_pipe_q  <= '0;
      check_start_q <= 1'b0;
    end else begin
      read_sent_q   <= (phase_q == BP_PHASE_FETCH) && (read_sent_q || ring_grant_i);
      fetch_pipe_q  <= {fetch_pipe_q[RAM_LATENCY-2:0], ring_grant_i};
      check_start_q <= load_job;
    end
  end

  // Load the job registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_fields_q <= '0;
    end else if (load_job) begin
      job_fields_q <= desc_to_job(ring_desc_i);
    end
  end

  lhj_bp_ctrl_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (check_start_q),
      .job_i        (job_fields_q),
      .done_o       (check_done),
      .status_o     (check_status),
      .empty_o      (check_empty),
      .region_addr_o(region_addr),
      .records_fit_o(records_fit)
  );

  // Take the first error of a job that may touch memory
  // A read error wins over a chain error and both over a write error.
  assign work_phase = job_q && (phase_q inside {BP_PHASE_SWEEP, BP_PHASE_BUILD, BP_PHASE_PROBE,
                                                BP_PHASE_SETTLE, BP_PHASE_FINISH});
  assign job_error = work_phase && (rd_error_i || chain_error_i || wr_error_i);

  always_comb begin
    error_status = BP_STATUS_WRITE_ERROR;
    if (rd_error_i) begin
      error_status = BP_STATUS_READ_ERROR;
    end else if (chain_error_i) begin
      error_status = BP_STATUS_CHAIN_ERROR;
    end
  end

  // Follow the table sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_busy_q <= 1'b0;
    end else if (sweep_start_o) begin
      sweep_busy_q <= 1'b1;
    end else if (sweep_done_i) begin
      sweep_busy_q <= 1'b0;
    end
  end

  // Count idle cycles in the abort
  // The count stops at its last value, because an abort that waits for a
  // sweep stays idle for longer, and a count that wrapped would hold the post
  // back by up to three cycles after the sweep ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_run_q <= '0;
    end else if (phase_q != BP_PHASE_ABORT || !units_idle_i) begin
      idle_run_q <= '0;
    end else if (idle_run_q != IDLE_RUN_W'(ABORT_IDLE_CYCLES - 1)) begin
      idle_run_q <= idle_run_q + 1'b1;
    end
  end

  // An abort that meets a running sweep waits for it, so that the table never
  // holds a half-swept mix of numbers when the next round starts.
  assign abort_done = units_idle_i && (idle_run_q == IDLE_RUN_W'(ABORT_IDLE_CYCLES - 1)) &&
      !sweep_busy_q;

  // Wait for the close line and then for the write manager to drain
  // The idle flag is looked at only from the cycle after the close is accepted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_seen_q <= 1'b0;
    end else begin
      close_seen_q <= (phase_q inside {BP_PHASE_SETTLE, BP_PHASE_FINISH}) && !phase_start_q &&
          (close_seen_q || close_done_i);
    end
  end

  assign stream_done = close_seen_q && wr_idle_i && !phase_start_q;

  // Accept an abort only for a job that ran in the cycle of the write
  // The request is a cycle old, so a job that posted in the write's cycle is
  // gone and one taken in it had not started. A job that ends in the cycle of
  // the request posts as usual.
  assign ending = (phase_q == BP_PHASE_FINISH) && stream_done;
  assign abort_hit = abort_request_i && abortable_q;
  assign abort_now = abort_hit && work_phase && !ending;
  assign abort_seen = abort_hit || abort_pending_q;

  // Hold an abort of the fetch and validation until validation decides
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abortable_q <= 1'b0;
      abort_pending_q <= 1'b0;
    end else begin
      abortable_q <= job_q && (phase_q != BP_PHASE_POST);
      abort_pending_q <= (phase_q inside {BP_PHASE_FETCH, BP_PHASE_VALIDATE}) && abort_seen;
    end
  end

  // Start a round with the next table number, sweeping first when none is left
  assign number_wraps = (32'(table_number_q) >= TABLE_NUMBERS);
  assign next_round   = !round_q.last_round && (deferred_count_i != '0);

  // Step through the phases
  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      BP_PHASE_SWEEP: begin
        if (sweep_done_i) phase_d = job_q ? BP_PHASE_BUILD : BP_PHASE_IDLE;
      end
      BP_PHASE_IDLE: begin
        if (enable_i && !ring_empty_i && cpl_room_i) phase_d = BP_PHASE_FETCH;
      end
      BP_PHASE_FETCH: begin
        if (load_job) phase_d = BP_PHASE_VALIDATE;
      end
      BP_PHASE_VALIDATE: begin
        if (check_done) begin
          if (check_status != BP_STATUS_OK) begin
            phase_d = BP_PHASE_POST;
          end else if (check_empty) begin
            phase_d = abort_pending_q ? BP_PHASE_ABORT : BP_PHASE_POST;
          end else if (abort_seen) begin
            phase_d = BP_PHASE_ABORT;
          end else begin
            phase_d = number_wraps ? BP_PHASE_SWEEP : BP_PHASE_BUILD;
          end
        end
      end
      BP_PHASE_BUILD: begin
        if (build_done_i) phase_d = BP_PHASE_PROBE;
      end
      BP_PHASE_PROBE: begin
        if (probe_done_i) phase_d = BP_PHASE_SETTLE;
      end
      BP_PHASE_SETTLE: begin
        if (stream_done) begin
          if (!next_round) begin
            phase_d = BP_PHASE_FINISH;
          end else begin
            phase_d = number_wraps ? BP_PHASE_SWEEP : BP_PHASE_BUILD;
          end
        end
      end
      BP_PHASE_FINISH: begin
        if (stream_done) phase_d = BP_PHASE_POST;
      end
      BP_PHASE_ABORT: begin
        if (abort_done) phase_d = BP_PHASE_POST;
      end
      BP_PHASE_POST: begin
        phase_d = BP_PHASE_IDLE;
      end
      default: begin
        phase_d = BP_PHASE_IDLE;
      end
    endcase
    if (job_error || abort_now) phase_d = BP_PHASE_ABORT;
  end

  // Record the job status
  // An error response in the cycle the abort arrives came after the write, so
  // the abort wins it.
  always_comb begin
    status_d = status_q;
    if (phase_q == BP_PHASE_VALIDATE && check_done) begin
      status_d = check_status;
      if (check_status == BP_STATUS_OK && (check_empty ? abort_pending_q : abort_seen)) begin
        status_d = BP_STATUS_ABORTED;
      end
    end else if (abort_now) begin
      status_d = BP_STATUS_ABORTED;
    end else if (job_error) begin
      status_d = error_status;
    end else if (ending && result_over_q) begin
      status_d = BP_STATUS_OUTPUT_FULL;
    end
  end

  // The sweep phase starts with the reset, so its start flag resets high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= BP_PHASE_SWEEP;
      phase_start_q <= 1'b1;
      abort_q <= 1'b0;
      job_q <= 1'b0;
      status_q <= BP_STATUS_OK;
    end else begin
      phase_q <= phase_d;
      phase_start_q <= (phase_d != phase_q);
      abort_q <= (phase_d == BP_PHASE_ABORT);
      status_q <= status_d;
      if (phase_q == BP_PHASE_IDLE && phase_d == BP_PHASE_FETCH) begin
        job_q <= 1'b1;
      end else if (cpl_push_o) begin
        job_q <= 1'b0;
      end
    end
  end

  // Withhold the start of a phase that an abort meets in its first cycle
  assign phase_o = phase_q;
  assign phase_start_o = phase_start_q && !abort_o;
  assign abort_o = abort_q || abort_now;
  assign busy_o = job_q;
  assign sweeping_o = (phase_q == BP_PHASE_SWEEP) || sweep_busy_q;
  assign sweep_start_o = phase_start_o && (phase_q == BP_PHASE_SWEEP);
  assign close_o = phase_start_o && (phase_q inside {BP_PHASE_SETTLE, BP_PHASE_FINISH});
  assign close_stream_o = (phase_q == BP_PHASE_SETTLE) ? STREAM_DEFERRED : STREAM_RESULT;
  assign job_o = job_fields_q;

  // Keep the results of validation for the rounds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_addr_q <= '0;
      records_fit_q <= '0;
    end else if (check_done) begin
      region_addr_q <= region_addr;
      records_fit_q <= records_fit;
    end
  end

  // Number the tables
  // The sweep leaves every entry at number 0, so the first round after it takes 1.
  assign round_begin = (phase_d == BP_PHASE_BUILD) && (phase_q != BP_PHASE_BUILD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_number_q <= '0;
    end else if (round_begin) begin
      table_number_q <= (phase_q == BP_PHASE_SWEEP) ? TABLE_NUMBER_W'(1) : table_number_q + 1'b1;
    end else if (sweep_done_i) begin
      table_number_q <= '0;
    end
  end

  // Build read of the coming round
  // Round r reads from tuple r*C, which lies r * 262,144 bytes on in a dense
  // source whatever the tuple size, so the address steps by a constant.
  always_comb begin
    build_read = '0;
    build_read.addr = job_fields_q.build_addr;
    if (job_fields_q.build_layout == LAYOUT_DENSE) begin
      build_read.addr[ADDR_W-1:ROUND_STRIDE_SHIFT] = next_stride_q;
    end
    build_read.tuples = next_left_q;
    build_read.size   = job_fields_q.build_size;
    build_read.chain  = (job_fields_q.build_layout == LAYOUT_CHAIN);
    build_read.resume = (job_fields_q.build_layout == LAYOUT_CHAIN) && !first_round_q;
    build_read.build  = 1'b1;
  end

  // Probe read: the probe source in round 0, the last round's deferred list after it
  // Round r writes region r & 1 and reads region (r - 1) & 1.
  always_comb begin
    probe_read = '0;
    probe_read.size = job_fields_q.probe_size;
    if (round_q.round == '0) begin
      probe_read.addr   = job_fields_q.probe_addr;
      probe_read.tuples = job_fields_q.probe_count;
      probe_read.chain  = (job_fields_q.probe_layout == LAYOUT_CHAIN);
    end else begin
      probe_read.addr   = round_q.round[0] ? job_fields_q.ovf_addr : region_addr_q;
      probe_read.tuples = deferred_q;
    end
  end

  // Advance the round registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_round_q <= 1'b1;
      round_q <= '0;
      rounds_q <= '0;
      next_stride_q <= '0;
      next_left_q <= '0;
      next_last_q <= 1'b0;
      deferred_q <= '0;
      read_q <= '0;
    end else begin
      next_last_q <= (next_left_q <= LEN_W'(node_capacity(job_fields_q.build_size)));
      if (check_start_q) begin
        first_round_q <= 1'b1;
        rounds_q <= '0;
        next_stride_q <= job_fields_q.build_addr[ADDR_W-1:ROUND_STRIDE_SHIFT];
        next_left_q <= job_fields_q.build_count;
        deferred_q <= '0;
      end
      if (round_begin) begin
        first_round_q <= 1'b0;
        round_q.round <= first_round_q ? '0 : round_q.round + 1'b1;
        round_q.table_number <= (phase_q == BP_PHASE_SWEEP) ? TABLE_NUMBER_W'(1) :
            table_number_q + 1'b1;
        round_q.defer_addr <= (first_round_q || round_q.round[0]) ?
            job_fields_q.ovf_addr : region_addr_q;
        round_q.last_round <= next_last_q;
        next_stride_q <= next_stride_q + 1'b1;
        next_left_q <= next_left_q - LEN_W'(node_capacity(job_fields_q.build_size));
        read_q <= build_read;
      end
      if (phase_start_o && phase_q == BP_PHASE_BUILD) rounds_q <= rounds_q + 1'b1;
      if (phase_q == BP_PHASE_BUILD && phase_d == BP_PHASE_PROBE) read_q <= probe_read;
      if (phase_q == BP_PHASE_SETTLE && stream_done) deferred_q <= deferred_count_i;
    end
  end

  assign round_o = round_q;
  assign read_o  = read_q;

  // Compare the result count with the capacity once the result stream is closed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_over_q <= 1'b0;
      count_q <= '0;
    end else begin
      result_over_q <= (result_count_i > RESULT_COUNT_W'(records_fit_q));
      if (check_start_q) begin
        count_q <= '0;
      end else if (ending) begin
        count_q <= result_count_i;
      end
    end
  end

  // Post the completion record
  assign cpl_push_o = (phase_q == BP_PHASE_POST);

  always_comb begin
    cpl_o = '0;
    cpl_o.tag = job_fields_q.tag;
    cpl_o.status = status_q;
    cpl_o.rounds = rounds_q;
    cpl_o.count = (status_q inside {BP_STATUS_OK, BP_STATUS_OUTPUT_FULL}) ? count_q : '0;
  end

  // Phases
  `LHJ_ASSERT(StartOnEntry_A, phase_q != $past(phase_q) |-> phase_start_q)
  `LHJ_ASSERT(AbortInAbort_A, abort_q == (phase_q == BP_PHASE_ABORT))
  `LHJ_ASSERT(PhaseKnown_A, phase_q <= BP_PHASE_POST)
  `LHJ_ASSERT(
      JobStable_A,
      phase_q inside {BP_PHASE_BUILD, BP_PHASE_PROBE, BP_PHASE_SETTLE, BP_PHASE_FINISH, BP_PHASE_POST} |-> $stable
      (job_fields_q))
  `LHJ_ASSERT(RoundStable_A, phase_q inside {BP_PHASE_PROBE, BP_PHASE_SETTLE} |-> $stable(round_q))
  `LHJ_ASSERT(NumberNotZero_A,
              phase_q inside {BP_PHASE_BUILD, BP_PHASE_PROBE} |-> round_q.table_number != '0)
  `LHJ_ASSERT(NoWorkInSweep_A, sweep_busy_q |-> !(phase_q inside {BP_PHASE_BUILD, BP_PHASE_PROBE}))
  `LHJ_ASSERT(
      ReadHasTuples_A,
      phase_start_o && phase_q inside {BP_PHASE_BUILD, BP_PHASE_PROBE} |-> read_o.tuples != '0)
  `LHJ_ASSERT(NoTakeBeforeSweep_A, phase_q == BP_PHASE_FETCH |-> !sweep_busy_q)

  // Fetch and post
  `LHJ_ASSERT(OneReadPerJob_A, ring_grant_i |-> ring_read_o)
  `LHJ_ASSERT(NoTakeWhileDisabled_A, $rose(job_q) |-> $past(enable_i))
  `LHJ_ASSERT(IdleOnlyAfterPost_A, $fell(job_q) |-> $past(cpl_push_o))
  `LHJ_ASSERT(PostWithRoom_A, cpl_push_o |-> cpl_room_i)
  `LHJ_ASSERT(
      ErrorCountZero_A,
      cpl_push_o && !(status_q inside {BP_STATUS_OK, BP_STATUS_OUTPUT_FULL}) |-> cpl_o.count == '0)
  `LHJ_COVER(EmptyJob_C, cpl_push_o && status_q == BP_STATUS_OK && rounds_q == '0)
  `LHJ_COVER(SweepInJob_C, sweep_start_o && job_q)
  `LHJ_COVER(ThreeRounds_C, round_begin && round_q.round == ROUND_W'(1) && !first_round_q)
  `LHJ_COVER(TableWrap_C, round_begin && (phase_q == BP_PHASE_SWEEP) && job_q)

  // Completion statuses
  `LHJ_COVER(StatusOk_C, cpl_push_o && (status_q == BP_STATUS_OK))
  `LHJ_COVER(StatusBadBits_C, cpl_push_o && (status_q == BP_STATUS_BAD_BITS))
  `LHJ_COVER(StatusBadTuple_C, cpl_push_o && (status_q == BP_STATUS_BAD_TUPLE))
  `LHJ_COVER(StatusBadPage_C, cpl_push_o && (status_q == BP_STATUS_BAD_PAGE))
  `LHJ_COVER(StatusBadOutAddr_C, cpl_push_o && (status_q == BP_STATUS_BAD_OUT_ADDR))
  `LHJ_COVER(StatusBadOvfAddr_C, cpl_push_o && (status_q == BP_STATUS_BAD_OVF_ADDR))
  `LHJ_COVER(StatusBadHash_C, cpl_push_o && (status_q == BP_STATUS_BAD_HASH))
  `LHJ_COVER(StatusBadRange_C, cpl_push_o && (status_q == BP_STATUS_BAD_RANGE))
  `LHJ_COVER(StatusBadOverflow_C, cpl_push_o && (status_q == BP_STATUS_BAD_OVERFLOW))
  `LHJ_COVER(StatusReadError_C, cpl_push_o && (status_q == BP_STATUS_READ_ERROR))
  `LHJ_COVER(StatusWriteError_C, cpl_push_o && (status_q == BP_STATUS_WRITE_ERROR))
  `LHJ_COVER(StatusAborted_C, cpl_push_o && (status_q == BP_STATUS_ABORTED))
  `LHJ_COVER(StatusChainError_C, cpl_push_o && (status_q == BP_STATUS_CHAIN_ERROR))
  `LHJ_COVER(StatusOutputFull_C, cpl_push_o && (status_q == BP_STATUS_OUTPUT_FULL))

  // Aborts
  `LHJ_ASSERT(AbortStopsWork_A,
              abort_now |=> phase_q == BP_PHASE_ABORT && status_q == BP_STATUS_ABORTED)
  `LHJ_ASSERT(AbortKeepsError_A, abort_hit && phase_q == BP_PHASE_ABORT |=> $stable(status_q))
  `LHJ_ASSERT(NoAbortWithoutJob_A, abort_o |-> job_q)
  `LHJ_COVER(AbortInFetch_C, abort_hit && phase_q == BP_PHASE_FETCH)
  `LHJ_COVER(AbortMeetsError_C, abort_now && job_error)
  `LHJ_COVER(AbortMeetsEnd_C, abort_hit && ending)
  `LHJ_COVER(AbortInSweep_C, abort_now && phase_q == BP_PHASE_SWEEP)

endmodule
