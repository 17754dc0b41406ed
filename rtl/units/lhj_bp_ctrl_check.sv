// Descriptor validation

`include "lhj_assert.svh"

module lhj_bp_ctrl_check
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job registers, loaded in the start cycle and stable after it
    input logic    start_i,
    input bp_job_t job_i,

    // Result, three cycles after the start
    output logic                    done_o,
    output bp_status_e              status_o,
    output logic                    empty_o,
    output logic       [ADDR_W-1:0] region_addr_o,
    output logic       [ADDR_W-1:0] records_fit_o
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned END_W = ADDR_W + 1;
  localparam int unsigned END_LOW_W = ADDR_W / 2;
  localparam int unsigned END_HIGH_W = END_W - END_LOW_W;
  localparam int unsigned LANE_SHIFT = $clog2(LANE_BYTES);
  localparam int unsigned LINE_SHIFT = $clog2(LINE_BYTES);
  localparam int unsigned PAGE_ALIGN_W = 12;
  localparam int unsigned REGION_LINES_W = LEN_W + 1;

  // Ranges checked against 2^48, and the base of overflow region 1
  localparam int unsigned SUMS = 5;
  localparam int unsigned SUM_BUILD = 0;
  localparam int unsigned SUM_PROBE = 1;
  localparam int unsigned SUM_OUT = 2;
  localparam int unsigned SUM_OVF = 3;
  localparam int unsigned SUM_REGION = 4;

  logic       [          STAGES-1:0]                pipe_q;

  // First stage
  logic       [           END_W-1:0]                build_bytes;
  logic       [           END_W-1:0]                probe_bytes;
  logic       [  REGION_LINES_W-1:0]                region_lines;
  logic       [                 2:0]                probe_spare_shift;
  logic       [           LEN_W-1:0]                probe_spare_mask;
  logic       [           END_W-1:0]                build_bytes_q;
  logic       [           END_W-1:0]                probe_bytes_q;
  logic       [  REGION_LINES_W-1:0]                region_lines_q;
  logic                                             over_capacity_q;
  bp_status_e                                       field_status_q;
  bp_status_e                                       field_status;
  logic       [          ADDR_W-1:0]                records_fit_q;

  // Second and third stages
  logic       [            SUMS-1:0][   ADDR_W-1:0] sum_base;
  logic       [            SUMS-1:0][    END_W-1:0] sum_bytes;
  logic       [            SUMS-1:0]                sum_used;
  logic       [            SUMS-1:0]                low_carry_q;
  logic       [            SUMS-1:0]                low_nonzero_q;
  logic       [            SUMS-1:0][END_LOW_W-1:0] low_sum_q;
  logic       [            SUMS-1:0]                range_over_q;
  logic       [ADDR_W-END_LOW_W-1:0]                region_high_q;
  logic                                             overflow_short_q;

  // Check the fields that need no arithmetic, in priority order
  // A four-bit field cannot pass the limit of 15, so only zero fails.
  always_comb begin
    field_status = BP_STATUS_OK;
    if (job_i.bucket_bits == '0) begin
      field_status = BP_STATUS_BAD_BITS;
    end else if (job_i.build_size > TUPLE_64 || job_i.probe_size > TUPLE_64) begin
      field_status = BP_STATUS_BAD_TUPLE;
    end else if ((job_i.build_layout == LAYOUT_CHAIN &&
                  job_i.build_addr[PAGE_ALIGN_W-1:0] != '0) ||
                 (job_i.probe_layout == LAYOUT_CHAIN &&
                  job_i.probe_addr[PAGE_ALIGN_W-1:0] != '0)) begin
      field_status = BP_STATUS_BAD_PAGE;
    end else if (job_i.out_addr[LINE_ADDR_LSB-1:0] != '0) begin
      field_status = BP_STATUS_BAD_OUT_ADDR;
    end else if (job_i.ovf_addr[LINE_ADDR_LSB-1:0] != '0) begin
      field_status = BP_STATUS_BAD_OVF_ADDR;
    end else if (job_i.mode == MODE_HASH && !job_i.hash_const[0]) begin
      field_status = BP_STATUS_BAD_HASH;
    end
  end

  // Size the ranges by shifts
  // Size codes above 3 fail the field checks, so only their low two bits count.
  assign build_bytes = (END_W'(job_i.build_count) << LANE_SHIFT) << job_i.build_size[1:0];
  assign probe_bytes = (END_W'(job_i.probe_count) << LANE_SHIFT) << job_i.probe_size[1:0];

  // Round the probe side up to whole lines
  // A line holds 8 >> code probe tuples, so the tuples beyond whole lines are
  // the count's low 3 - code bits.
  assign probe_spare_shift = 3'd3 - {1'b0, job_i.probe_size[1:0]};
  assign probe_spare_mask = ~(LEN_W'('1) << probe_spare_shift);
  assign region_lines = REGION_LINES_W'(job_i.probe_count >> probe_spare_shift) +
      REGION_LINES_W'((job_i.probe_count & probe_spare_mask) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_bytes_q   <= '0;
      probe_bytes_q   <= '0;
      region_lines_q  <= '0;
      over_capacity_q <= 1'b0;
      field_status_q  <= BP_STATUS_OK;
      records_fit_q   <= '0;
    end else if (start_i) begin
      build_bytes_q <= build_bytes;
      probe_bytes_q <= probe_bytes;
      region_lines_q <= region_lines;
      over_capacity_q <= job_i.build_count > LEN_W'(node_capacity(job_i.build_size));
      field_status_q <= field_status;
      records_fit_q <= job_i.out_capacity >> (LANE_SHIFT + 32'(record_log2_lanes(
          job_i.build_size, job_i.probe_size
      )));
    end
  end

  // Gather the sums
  assign sum_base[SUM_BUILD] = job_i.build_addr;
  assign sum_base[SUM_PROBE] = job_i.probe_addr;
  assign sum_base[SUM_OUT] = job_i.out_addr;
  assign sum_base[SUM_OVF] = job_i.ovf_addr;
  assign sum_base[SUM_REGION] = job_i.ovf_addr;
  assign sum_bytes[SUM_BUILD] = build_bytes_q;
  assign sum_bytes[SUM_PROBE] = probe_bytes_q;
  assign sum_bytes[SUM_OUT] = END_W'(job_i.out_capacity);
  assign sum_bytes[SUM_OVF] = END_W'(job_i.ovf_length);
  assign sum_bytes[SUM_REGION] = END_W'(region_lines_q) << LINE_SHIFT;
  assign sum_used = {
    1'b0, 1'b1, 1'b1, job_i.probe_layout == LAYOUT_DENSE, job_i.build_layout == LAYOUT_DENSE
  };

  // Add each sum in two cycles, the low half first
  // A range may end exactly at 2^48, so only an end with a lower bit set fails.
  for (genvar sum = 0; sum < SUMS; sum++) begin : gen_sum
    logic [END_LOW_W:0] low_sum;
    logic [END_HIGH_W-1:0] high_sum;

    assign low_sum = {1'b0, sum_base[sum][END_LOW_W-1:0]} + {1'b0, sum_bytes[sum][END_LOW_W-1:0]};
    assign high_sum = END_HIGH_W'(sum_base[sum][ADDR_W-1:END_LOW_W]) +
        sum_bytes[sum][END_W-1:END_LOW_W] + END_HIGH_W'(low_carry_q[sum]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_carry_q[sum]   <= 1'b0;
        low_nonzero_q[sum] <= 1'b0;
        low_sum_q[sum]     <= '0;
        range_over_q[sum]  <= 1'b0;
      end else begin
        if (pipe_q[0]) begin
          low_carry_q[sum]   <= low_sum[END_LOW_W];
          low_nonzero_q[sum] <= (low_sum[END_LOW_W-1:0] != '0);
          low_sum_q[sum]     <= low_sum[END_LOW_W-1:0];
        end
        if (pipe_q[1]) begin
          range_over_q[sum] <= sum_used[sum] && high_sum[END_HIGH_W-1] &&
              (low_nonzero_q[sum] || high_sum[END_HIGH_W-2:0] != '0);
        end
      end
    end

    `LHJ_COVER(EndsAtLimit_C,
               pipe_q[1] && sum_used[sum] && high_sum[END_HIGH_W-1] &&
               !low_nonzero_q[sum] && high_sum[END_HIGH_W-2:0] == '0)

    if (sum == SUM_REGION) begin : gen_region
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          region_high_q <= '0;
        end else if (pipe_q[1]) begin
          region_high_q <= high_sum[ADDR_W-END_LOW_W-1:0];
        end
      end
    end
  end

  // Compare the overflow area with two regions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_short_q <= 1'b0;
    end else if (pipe_q[0]) begin
      overflow_short_q <= over_capacity_q &&
          (END_W'(job_i.ovf_length) < (END_W'(region_lines_q) << (LINE_SHIFT + 1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else begin
      pipe_q <= {pipe_q[STAGES-2:0], start_i};
    end
  end

  // Report the first failing check
  always_comb begin
    status_o = field_status_q;
    if (field_status_q == BP_STATUS_OK) begin
      if (range_over_q != '0) begin
        status_o = BP_STATUS_BAD_RANGE;
      end else if (overflow_short_q) begin
        status_o = BP_STATUS_BAD_OVERFLOW;
      end
    end
  end

  assign done_o = pipe_q[STAGES-1];
  assign empty_o = (build_bytes_q == '0) || (probe_bytes_q == '0);
  assign region_addr_o = {region_high_q, low_sum_q[SUM_REGION]};
  assign records_fit_o = records_fit_q;

  `LHJ_ASSERT(StableJob_A, pipe_q != '0 |-> $stable(job_i))
  `LHJ_ASSERT(OneCheckAtATime_A, start_i |-> pipe_q == '0)

endmodule
