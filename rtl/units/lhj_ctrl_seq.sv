// Job sequencer

`include "lhj_assert.svh"

module lhj_ctrl_seq
  import lhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONTIGUOUS,
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT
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
    input  logic cpl_room_i,
    output logic cpl_push_o,
    output cpl_t cpl_o,

    // Job control
    output job_cfg_t cfg_o,
    output phase_e   phase_o,
    output logic     phase_start_o,
    output logic     abort_o,
    output logic     busy_o,

    // Phase ends
    input logic hist_clear_done_i,
    input logic fill_clear_done_i,
    input logic hist_count_done_i,
    input logic hist_prefix_done_i,
    input logic fill_scatter_done_i,
    input logic fill_drain_done_i,
    input logic flush_lines_empty_i,
    input logic meta_done_i,
    input logic units_idle_i,

    // Errors
    input logic rd_error_i,
    input logic wr_error_i
);

  // Descriptor words
  localparam int unsigned WORD_IN_LO = 0;
  localparam int unsigned WORD_IN_HI = 1;
  localparam int unsigned WORD_OUT_LO = 2;
  localparam int unsigned WORD_OUT_HI = 3;
  localparam int unsigned WORD_META_LO = 4;
  localparam int unsigned WORD_META_HI = 5;
  localparam int unsigned WORD_LENGTH = 6;
  localparam int unsigned WORD_FORMAT = 7;
  localparam int unsigned WORD_HASH_LO = 8;
  localparam int unsigned WORD_HASH_HI = 9;
  localparam int unsigned WORD_TAG = 10;
  localparam int unsigned ADDR_HI_W = ADDR_W - AXIL_DATA_W;

  // Format word fields
  localparam int unsigned FORMAT_TUPLE_LSB = 0;
  localparam int unsigned FORMAT_KEY_BIT = 4;
  localparam int unsigned FORMAT_MODE_BIT = 5;
  localparam int unsigned FORMAT_BITS_LSB = 8;
  localparam int unsigned FORMAT_SHIFT_LSB = 16;
  localparam int unsigned FORMAT_PAGE_LSB = 24;
  localparam int unsigned FORMAT_IRQ_BIT = 31;
  localparam int unsigned CODE_W = 3;

  // Fetch timing: RAM read latency, one cycle to load the job registers and
  // two to add the range ends
  localparam int unsigned RAM_LATENCY = 2;
  localparam int unsigned LOW_ADD_STAGE = RAM_LATENCY;
  localparam int unsigned FETCH_STAGES = RAM_LATENCY + 2;

  // Range checks
  localparam int unsigned END_W = ADDR_W + 1;
  localparam int unsigned LANE_SHIFT = $clog2(LANE_BYTES);
  localparam int unsigned META_ENTRY_SHIFT = 2;
  localparam int unsigned META_ARRAYS_SHIFT = 1;
  localparam int unsigned DIRECTORY_ENTRY_SHIFT = 4;
  localparam int unsigned RANGES = 3;
  localparam int unsigned RANGE_IN = 0;
  localparam int unsigned RANGE_OUT = 1;
  localparam int unsigned RANGE_META = 2;
  localparam int unsigned END_LOW_W = ADDR_W / 2;
  localparam int unsigned END_HIGH_W = END_W - END_LOW_W;

  // The paged build has no count pass and no output range
  localparam bit PAGED = (BUILD == BUILD_PAGED);

  // Units report idle from registers, so an idle seen once may be stale.
  localparam int unsigned ABORT_IDLE_CYCLES = 2;
  localparam int unsigned IDLE_RUN_W = $clog2(ABORT_IDLE_CYCLES + 1);

  phase_e                      phase_q;
  phase_e                      phase_d;
  logic                        phase_start_q;
  logic                        abort_q;
  logic                        busy_q;
  job_cfg_t                    cfg_q;
  status_e                     status_q;
  status_e                     status_d;
  status_e                     check_status;

  // Fetch
  logic                        read_sent_q;
  logic     [FETCH_STAGES-1:0] fetch_pipe_q;
  logic                        load_cfg;
  logic                        add_low;
  logic                        fetch_done;

  // Validation
  job_cfg_t                    fetched_cfg;
  logic     [       END_W-1:0] data_bytes_q;
  logic     [       END_W-1:0] meta_bytes_q;
  logic     [       END_W-1:0] data_bytes;
  logic     [       END_W-1:0] array_bytes;
  logic     [       END_W-1:0] meta_bytes;
  logic                        zero_length_q;
  logic                        range_bad;

  // Phase ends
  logic                        hist_clear_seen_q;
  logic                        fill_clear_seen_q;
  logic                        clear_done;
  logic                        work_phase;
  logic                        job_error;
  logic     [  IDLE_RUN_W-1:0] idle_run_q;
  logic                        abort_done;

  // Aborts from CONTROL
  logic                        abortable_q;
  logic                        abort_hit;
  logic                        abort_now;
  logic                        abort_pending_q;
  logic                        abort_seen;
  logic                        meta_ending;

  // Unpack a descriptor into the job configuration
  function automatic job_cfg_t desc_to_cfg(logic [DESC_WORDS-1:0][AXIL_DATA_W-1:0] words);
    job_cfg_t cfg;
    logic [AXIL_DATA_W-1:0] format;
    format = words[WORD_FORMAT];
    cfg.in_addr = {words[WORD_IN_HI][ADDR_HI_W-1:0], words[WORD_IN_LO]};
    cfg.out_addr = {words[WORD_OUT_HI][ADDR_HI_W-1:0], words[WORD_OUT_LO]};
    cfg.meta_addr = {words[WORD_META_HI][ADDR_HI_W-1:0], words[WORD_META_LO]};
    cfg.length = words[WORD_LENGTH];
    cfg.tuple_size = tuple_size_e'(format[FORMAT_TUPLE_LSB+:CODE_W]);
    cfg.key_width = key_width_e'(format[FORMAT_KEY_BIT]);
    cfg.mode = hash_mode_e'(format[FORMAT_MODE_BIT]);
    cfg.part_bits = format[FORMAT_BITS_LSB+:PART_BITS_W];
    cfg.shift = format[FORMAT_SHIFT_LSB+:SHIFT_W];
    cfg.page_size = page_size_e'(format[FORMAT_PAGE_LSB+:CODE_W]);
    cfg.irq_en = format[FORMAT_IRQ_BIT];
    cfg.hash_const = {words[WORD_HASH_HI], words[WORD_HASH_LO]};
    cfg.tag = words[WORD_TAG][TAG_W-1:0];
    return cfg;
  endfunction

  // Read the descriptor once per job
  assign ring_read_o = (phase_q == PHASE_FETCH) && !read_sent_q;
  assign load_cfg = fetch_pipe_q[RAM_LATENCY-1];
  assign add_low = fetch_pipe_q[LOW_ADD_STAGE];
  assign fetch_done = fetch_pipe_q[FETCH_STAGES-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_sent_q  <= 1'b0;
      fetch_pipe_q <= '0;
    end else begin
      read_sent_q  <= (phase_q == PHASE_FETCH) && (read_sent_q || ring_grant_i);
      fetch_pipe_q <= {fetch_pipe_q[FETCH_STAGES-2:0], ring_grant_i};
    end
  end

  // Size the ranges from the descriptor as it leaves the ring
  // Tuple size codes above 3 fail earlier, so only the low two bits count here.
  assign fetched_cfg = desc_to_cfg(ring_desc_i);

  always_comb begin
    data_bytes = (END_W'(fetched_cfg.length) << LANE_SHIFT) <<
        tuple_log2_lanes(fetched_cfg.tuple_size);
    array_bytes = END_W'(1) << (META_ENTRY_SHIFT + 32'(fetched_cfg.part_bits));
    if (array_bytes < END_W'(LINE_BYTES)) array_bytes = END_W'(LINE_BYTES);
    meta_bytes = array_bytes << META_ARRAYS_SHIFT;
    if (PAGED) meta_bytes = END_W'(1) << (DIRECTORY_ENTRY_SHIFT + 32'(fetched_cfg.part_bits));
  end

  // Load the job registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      data_bytes_q <= '0;
      meta_bytes_q <= '0;
      zero_length_q <= 1'b0;
    end else if (load_cfg) begin
      cfg_q <= fetched_cfg;
      data_bytes_q <= data_bytes;
      meta_bytes_q <= meta_bytes;
      zero_length_q <= (fetched_cfg.length == '0);
    end
  end

  // Range ends
  logic [RANGES-1:0][ADDR_W-1:0] range_base;
  logic [RANGES-1:0][ END_W-1:0] range_bytes;
  logic [RANGES-1:0]             range_used;
  logic [RANGES-1:0]             low_carry_q;
  logic [RANGES-1:0]             low_nonzero_q;
  logic [RANGES-1:0]             range_over_q;

  // Gather the three ranges
  assign range_base[RANGE_IN] = cfg_q.in_addr;
  assign range_base[RANGE_OUT] = cfg_q.out_addr;
  assign range_base[RANGE_META] = cfg_q.meta_addr;
  assign range_bytes[RANGE_IN] = data_bytes_q;
  assign range_bytes[RANGE_OUT] = data_bytes_q;
  assign range_bytes[RANGE_META] = meta_bytes_q;
  assign range_used = PAGED ? RANGES'(1 << RANGE_IN | 1 << RANGE_META) : '1;

  // Add each range end in two cycles, the low half first
  // A range may end exactly at 2^48, so only an end with a lower bit set fails.
  for (genvar range = 0; range < RANGES; range++) begin : gen_range
    logic [END_LOW_W:0] low_sum;
    logic [END_HIGH_W-1:0] high_sum;

    assign low_sum = {1'b0, range_base[range][END_LOW_W-1:0]} +
        {1'b0, range_bytes[range][END_LOW_W-1:0]};
    assign high_sum = END_HIGH_W'(range_base[range][ADDR_W-1:END_LOW_W]) +
        range_bytes[range][END_W-1:END_LOW_W] + END_HIGH_W'(low_carry_q[range]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_carry_q[range]   <= 1'b0;
        low_nonzero_q[range] <= 1'b0;
        range_over_q[range]  <= 1'b0;
      end else begin
        if (add_low) begin
          low_carry_q[range]   <= low_sum[END_LOW_W];
          low_nonzero_q[range] <= (low_sum[END_LOW_W-1:0] != '0);
        end
        if (fetch_done) begin
          range_over_q[range] <= range_used[range] && high_sum[END_HIGH_W-1] &&
              (low_nonzero_q[range] || high_sum[END_HIGH_W-2:0] != '0);
        end
      end
    end
  end

  assign range_bad = (range_over_q != '0);

  // Check fields in priority order
  always_comb begin
    check_status = STATUS_OK;
    if (cfg_q.part_bits == '0 || 32'(cfg_q.part_bits) > PARTITION_BITS_MAX) begin
      check_status = STATUS_BAD_BITS;
    end else if (cfg_q.tuple_size > TUPLE_64) begin
      check_status = STATUS_BAD_TUPLE;
    end else if (PAGED && cfg_q.page_size > PAGE_64K) begin
      check_status = STATUS_BAD_PAGE;
    end else if (!PAGED && cfg_q.out_addr[LINE_ADDR_LSB-1:0] != '0) begin
      check_status = STATUS_BAD_OUT_ADDR;
    end else if (cfg_q.meta_addr[LINE_ADDR_LSB-1:0] != '0) begin
      check_status = STATUS_BAD_META_ADDR;
    end else if (cfg_q.mode == MODE_HASH && !cfg_q.hash_const[0]) begin
      check_status = STATUS_BAD_HASH;
    end else if (range_bad) begin
      check_status = STATUS_BAD_RANGE;
    end
  end

  // Latch both clear pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_clear_seen_q <= 1'b0;
      fill_clear_seen_q <= 1'b0;
    end else begin
      hist_clear_seen_q <= (phase_q == PHASE_CLEAR) && (hist_clear_seen_q || hist_clear_done_i);
      fill_clear_seen_q <= (phase_q == PHASE_CLEAR) && (fill_clear_seen_q || fill_clear_done_i);
    end
  end

  assign clear_done = (hist_clear_seen_q || hist_clear_done_i) &&
                      (fill_clear_seen_q || fill_clear_done_i);

  // Take the first error response of a job that may touch memory
  assign work_phase = phase_q inside {PHASE_CLEAR, PHASE_HIST, PHASE_PREFIX, PHASE_SCATTER,
                                      PHASE_DRAIN, PHASE_SETTLE, PHASE_META};
  assign job_error = work_phase && (rd_error_i || wr_error_i);

  // Count idle cycles in the abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_run_q <= '0;
    end else if (phase_q != PHASE_ABORT || !units_idle_i) begin
      idle_run_q <= '0;
    end else if (!abort_done) begin
      idle_run_q <= idle_run_q + 1'b1;
    end
  end

  assign abort_done  = units_idle_i && (idle_run_q == IDLE_RUN_W'(ABORT_IDLE_CYCLES - 1));

  // Accept an abort only for a job that ran in the cycle of the write
  // The request is a cycle old, so a job that posted in the write's cycle is
  // gone and one taken in it had not started. A job whose metadata ends in the
  // cycle of the request posts as usual, so that ABORT and CPL_POP written in
  // the same cycle meet the same post.
  assign meta_ending = (phase_q == PHASE_META) && meta_done_i;
  assign abort_hit   = abort_request_i && abortable_q;
  assign abort_now   = abort_hit && work_phase && !meta_ending;
  assign abort_seen  = abort_hit || abort_pending_q;

  // Hold an abort of the fetch until validation decides
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abortable_q <= 1'b0;
      abort_pending_q <= 1'b0;
    end else begin
      abortable_q <= !(phase_q inside {PHASE_IDLE, PHASE_POST});
      abort_pending_q <= (phase_q == PHASE_FETCH) && abort_seen;
    end
  end

  // Step through the phases
  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      PHASE_IDLE: begin
        if (enable_i) begin
          if (!ring_empty_i && cpl_room_i) phase_d = PHASE_FETCH;
        end
      end
      PHASE_FETCH: begin
        if (fetch_done) phase_d = PHASE_VALIDATE;
      end
      PHASE_VALIDATE: begin
        if (check_status != STATUS_OK) begin
          phase_d = PHASE_POST;
        end else if (abort_seen) begin
          phase_d = PHASE_ABORT;
        end else begin
          phase_d = PHASE_CLEAR;
        end
      end
      PHASE_CLEAR: begin
        if (clear_done && PAGED) begin
          phase_d = zero_length_q ? PHASE_DRAIN : PHASE_SCATTER;
        end else if (clear_done) begin
          phase_d = zero_length_q ? PHASE_PREFIX : PHASE_HIST;
        end
      end
      PHASE_HIST: begin
        if (hist_count_done_i) phase_d = PHASE_PREFIX;
      end
      PHASE_PREFIX: begin
        if (hist_prefix_done_i) phase_d = zero_length_q ? PHASE_DRAIN : PHASE_SCATTER;
      end
      PHASE_SCATTER: begin
        if (fill_scatter_done_i) phase_d = PHASE_DRAIN;
      end
      PHASE_DRAIN: begin
        if (fill_drain_done_i) phase_d = PHASE_SETTLE;
      end
      PHASE_SETTLE: begin
        if (flush_lines_empty_i) phase_d = PHASE_META;
      end
      PHASE_META: begin
        if (meta_done_i) phase_d = PHASE_POST;
      end
      PHASE_ABORT: begin
        if (abort_done) phase_d = PHASE_POST;
      end
      PHASE_POST: begin
        phase_d = PHASE_IDLE;
      end
      default: begin
        phase_d = PHASE_IDLE;
      end
    endcase
    if (job_error || abort_now) phase_d = PHASE_ABORT;
  end

  // Record the job status
  // An error response in the cycle the abort arrives came after the write, so
  // the abort wins it.
  always_comb begin
    status_d = status_q;
    if (phase_q == PHASE_VALIDATE) begin
      status_d = (check_status == STATUS_OK && abort_seen) ? STATUS_ABORTED : check_status;
    end else if (abort_now) begin
      status_d = STATUS_ABORTED;
    end else if (job_error) begin
      status_d = rd_error_i ? STATUS_READ_ERROR : STATUS_WRITE_ERROR;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_IDLE;
      phase_start_q <= 1'b0;
      abort_q <= 1'b0;
      busy_q <= 1'b0;
      status_q <= STATUS_OK;
    end else begin
      phase_q <= phase_d;
      phase_start_q <= (phase_d != phase_q);
      abort_q <= (phase_d == PHASE_ABORT);
      busy_q <= (phase_d != PHASE_IDLE);
      status_q <= status_d;
    end
  end

  assign phase_o = phase_q;
  // Withhold the start of a phase that an abort meets in its first cycle, so no
  // unit starts work that the abort has already cancelled
  assign phase_start_o = phase_start_q && !abort_o;
  assign abort_o = abort_q || abort_now;
  assign busy_o = busy_q;
  assign cfg_o = cfg_q;

  // Post the completion record
  assign cpl_push_o = (phase_q == PHASE_POST);

  always_comb begin
    cpl_o = '0;
    cpl_o.tag = cfg_q.tag;
    cpl_o.status = status_q;
    cpl_o.count = (status_q == STATUS_OK) ? cfg_q.length : '0;
  end

  // Phases
  `LHJ_ASSERT(StartOnEntry_A, phase_start_q == (phase_q != $past(phase_q)))
  `LHJ_ASSERT(AbortInAbort_A, abort_q == (phase_q == PHASE_ABORT))
  `LHJ_ASSERT(BusyOutOfIdle_A, busy_q == (phase_q != PHASE_IDLE))
  `LHJ_ASSERT(CfgStable_A, phase_q != PHASE_FETCH |-> $stable(cfg_q))
  `LHJ_ASSERT(PhaseKnown_A, phase_q <= PHASE_POST)
  `LHJ_ASSERT(NoCountPassWhenPaged_A, !PAGED || !(phase_q inside {PHASE_HIST, PHASE_PREFIX}))

  // Fetch and post
  `LHJ_ASSERT(OneReadPerJob_A, ring_grant_i |-> ring_read_o)
  `LHJ_ASSERT(NoTakeWhileDisabled_A, $rose(busy_q) |-> $past(enable_i))
  `LHJ_ASSERT(IdleOnlyAfterPost_A, $fell(busy_q) |-> $past(cpl_push_o))
  `LHJ_ASSERT(PostWithRoom_A, cpl_push_o |-> cpl_room_i)
  `LHJ_ASSERT(ErrorCountZero_A, cpl_push_o && status_q != STATUS_OK |-> cpl_o.count == '0)
  `LHJ_COVER(ZeroLengthJob_C, cpl_push_o && status_q == STATUS_OK && zero_length_q)
  `LHJ_COVER(BothErrors_C, job_error && rd_error_i && wr_error_i)
  `LHJ_COVER(ErrorInMeta_C, job_error && phase_q == PHASE_META)

  // Pair every descriptor read from the ring with one completion, and note
  // whether a job ran in the previous cycle
`ifndef SYNTHESIS
  logic job_open_q;
  logic was_running_q;
  logic abort_ignored;
  logic abort_ended;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
    end else if (ring_grant_i) begin
      job_open_q <= 1'b1;
    end else if (cpl_push_o) begin
      job_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_running_q <= 1'b0;
    end else begin
      was_running_q <= busy_q && !cpl_push_o;
    end
  end

  assign abort_ignored = !abort_o && (phase_d != PHASE_ABORT) && (status_d == status_q);
  assign abort_ended   = (phase_q == PHASE_ABORT) || cpl_push_o;
`endif

  `LHJ_ASSERT(OneJobAtATime_A, ring_grant_i |-> !job_open_q && !cpl_push_o)
  `LHJ_ASSERT(OnePostPerJob_A, cpl_push_o |-> job_open_q)

  // Aborts
  // A job leaves its fetch and validation within FETCH_STAGES + 3 cycles of an abort.
  `LHJ_ASSERT(IdleAbortIgnored_A,
              abort_request_i && !was_running_q |-> abort_ignored ##1 !abort_pending_q)
  `LHJ_ASSERT(AbortStopsWork_A, abort_now |=> phase_q == PHASE_ABORT && status_q == STATUS_ABORTED)
  `LHJ_ASSERT(AbortReachesEnd_A,
              abort_request_i && was_running_q |-> ##[0:FETCH_STAGES+3] abort_ended)
  `LHJ_ASSERT(AbortKeepsError_A, abort_hit && phase_q == PHASE_ABORT |=> $stable(status_q))
  `LHJ_ASSERT(NoCleanJobAfterFetchAbort_A,
              abort_seen && phase_q == PHASE_VALIDATE |=> status_q != STATUS_OK)
  `LHJ_COVER(AbortInFetch_C, abort_hit && phase_q == PHASE_FETCH)
  `LHJ_COVER(AbortMeetsError_C, abort_now && job_error)
  `LHJ_COVER(AbortMeetsMetaDone_C, abort_hit && meta_ending)
  `LHJ_COVER(AbortInPost_C, abort_hit && cpl_push_o)
  `LHJ_COVER(AbortOfBadField_C,
             abort_seen && phase_q == PHASE_VALIDATE && check_status != STATUS_OK)
  `LHJ_COVER(AbortPhaseStart_C, abort_now && phase_start_q)
  `LHJ_COVER(AbortScatterStart_C, abort_now && phase_start_q && phase_q == PHASE_SCATTER)

endmodule
