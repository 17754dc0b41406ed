// Engine read manager

`include "lhj_assert.svh"

module lhj_bp_rd
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read command
    input  logic     start_i,
    input  bp_read_t read_i,
    input  logic     abort_i,
    output logic     error_o,
    output logic     chain_error_o,
    output logic     idle_o,

    // AXI4 read address
    output logic [  RD_ID_W-1:0] m_axi_arid_o,
    output logic [   ADDR_W-1:0] m_axi_araddr_o,
    output logic [AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,

    // AXI4 read data
    input  logic [RD_ID_W-1:0] m_axi_rid_i,
    input  logic [ DATA_W-1:0] m_axi_rdata_i,
    input  logic [        1:0] m_axi_rresp_i,
    input  logic               m_axi_rlast_i,
    input  logic               m_axi_rvalid_i,
    output logic               m_axi_rready_o,

    // Tuple beats
    output logic  beat_valid_o,
    input  logic  beat_ready_i,
    output beat_t beat_o
);

  localparam int unsigned INDEX_W = PAGE_TUPLES_W;
  localparam int unsigned CAPACITY_W = PAGE_TUPLES_W + 1;
  localparam int unsigned PAGE_OFFSET_W = 16;
  localparam int unsigned HEADER_BYTES = 64;
  localparam int unsigned PAGE_CODE_MAX = 4;
  localparam logic [AXI_LEN_W-1:0] HEADER_LEN = AXI_LEN_W'(1);

  // Page header, bytes 0 to 15 of line 0
  typedef struct packed {
    logic [7:0]  size_code;
    logic [7:0]  flags;
    logic [15:0] partition;
    logic [31:0] tuples;
    logic [63:0] next;
  } page_header_t;

  // Read control
  logic read_start;
  logic stopping;
  logic abort_q;
  logic build_q;
  logic [1:0] size_log2_q;
  logic [LEN_W-1:0] remaining_q;
  logic [INDEX_W-1:0] start_index_q;
  logic [PAGE_OFFSET_W-1:0] body_offset_q;
  logic [2:0] resume_shift;
  logic [PAGE_OFFSET_W-1:0] resume_offset;

  // Header requests and beats
  logic [PAGE_ADDR_W-1:0] page_q;
  logic request_q;
  logic request_valid;
  logic request_taken;
  logic await_q;
  logic header_open_q;
  logic header_first_q;
  logic header_accept;
  logic header_capture;
  logic header_error;
  logic body_error;
  logic body_rvalid;
  // verilator lint_off UNUSEDSIGNAL
  // The partition field of the header is not used here.
  page_header_t header;
  // verilator lint_on UNUSEDSIGNAL

  // Captured header
  logic capture_valid_q;
  logic [63:0] next_q;
  logic [31:0] tuples_q;
  logic last_page_q;
  logic [7:0] size_code_q;

  // Checked header
  logic check_valid_q;
  logic [CAPACITY_W-1:0] capacity;
  logic [PAGE_ADDR_W:0] page_end;
  logic code_bad_q;
  logic tuples_over_q;
  logic tuples_low_q;
  logic end_high_q;
  logic next_bad_q;
  logic last_flag_q;
  logic [LEN_W-1:0] avail_q;
  logic [ADDR_W-1:0] body_addr_q;
  logic [PAGE_ADDR_W-1:0] next_page_q;

  // Compared header
  logic compare_valid_q;
  logic compare_first_q;
  logic [LEN_W:0] rest_q;
  logic resume_in_avail_q;
  logic resume_in_rest_q;
  logic bad_q;
  logic next_used_q;

  // Decision
  logic take;
  logic more;
  logic bad;
  logic resume_here;
  logic chain_error_q;

  // Resume point
  logic [NODE_COUNT_W-1:0] to_resume_q;
  logic found_q;
  logic [PAGE_ADDR_W-1:0] record_page_q;
  logic [INDEX_W-1:0] record_index_q;

  // Segments
  logic segment_valid_q;
  logic segment_ready;
  logic [ADDR_W-1:0] segment_addr_q;
  logic [LEN_W-1:0] segment_tuples_q;
  logic segment_last_q;

  // Body reads
  job_cfg_t body_cfg;
  logic body_abort;
  logic body_idle;

  assign read_start = start_i && !abort_i;
  assign stopping   = abort_i || abort_q || error_o || chain_error_o;

  // Track the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      build_q <= 1'b0;
      size_log2_q <= '0;
    end else if (read_start) begin
      abort_q <= 1'b0;
      build_q <= read_i.build;
      size_log2_q <= tuple_log2_lanes(read_i.size);
    end else if (stopping) begin
      abort_q <= 1'b1;
    end
  end

  // Find the first tuple of a resumed page
  assign resume_shift = 3'd3 + 3'(tuple_log2_lanes(read_i.size));
  assign resume_offset = PAGE_OFFSET_W'(HEADER_BYTES) + (PAGE_OFFSET_W'(record_index_q) << resume_shift);

  // Walk the chain
  // Only one header is between its request and its decision, so the page
  // register names both the page being requested and the one being checked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q <= '0;
      start_index_q <= '0;
      body_offset_q <= '0;
      remaining_q <= '0;
    end else if (read_start) begin
      page_q <= read_i.resume ? record_page_q : read_i.addr[ADDR_W-1:PAGE_LSB];
      start_index_q <= read_i.resume ? record_index_q : '0;
      body_offset_q <= read_i.resume ? resume_offset : PAGE_OFFSET_W'(HEADER_BYTES);
      remaining_q <= read_i.tuples;
    end else if (take && more) begin
      page_q <= next_page_q;
      start_index_q <= '0;
      body_offset_q <= PAGE_OFFSET_W'(HEADER_BYTES);
      remaining_q <= rest_q[LEN_W-1:0];
    end
  end

  // Request headers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
      await_q   <= 1'b0;
    end else if (read_start) begin
      request_q <= read_i.chain;
      await_q   <= 1'b0;
    end else if (stopping) begin
      request_q <= 1'b0;
      await_q   <= 1'b0;
    end else begin
      if (request_taken) begin
        request_q <= 1'b0;
        await_q   <= 1'b1;
      end else if (take && more) begin
        request_q <= 1'b1;
      end
      if (header_capture) await_q <= 1'b0;
    end
  end

  // Split the read data between headers and bodies
  assign header_accept = m_axi_rvalid_i && m_axi_rready_o && (m_axi_rid_i == BP_HEADER_ID);
  assign body_rvalid = m_axi_rvalid_i && (m_axi_rid_i != BP_HEADER_ID);
  assign header_error = header_accept && (m_axi_rresp_i != AXI_RESP_OKAY);
  assign error_o = header_error || body_error;
  assign header_capture = header_accept && header_first_q && await_q && !stopping;
  assign header = page_header_t'(m_axi_rdata_i[$bits(page_header_t)-1:0]);

  // Hold the header burst open until its last beat
  // The next page is known from the first beat, but its request waits for the
  // second one, because the interface allows one header read in flight and the
  // fabric can hold the second beat back for many cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_open_q  <= 1'b0;
      header_first_q <= 1'b1;
    end else begin
      if (request_taken) header_open_q <= 1'b1;
      else if (header_accept && m_axi_rlast_i) header_open_q <= 1'b0;
      if (header_accept) header_first_q <= m_axi_rlast_i;
    end
  end

  assign request_valid = request_q && !header_open_q;

  // Capture the header straight from the data channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= header_capture;
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_capture) begin
      next_q <= header.next;
      tuples_q <= header.tuples;
      last_page_q <= header.flags[0];
      size_code_q <= header.size_code;
    end
  end

  // Size the page
  assign capacity = ((CAPACITY_W'(512) << size_code_q[2:0]) >> size_log2_q) -
      (CAPACITY_W'(8) >> size_log2_q);
  assign page_end = (PAGE_ADDR_W + 1)'(page_q) + ((PAGE_ADDR_W + 1)'(1) << size_code_q[2:0]);

  // Check the header fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= capture_valid_q && !stopping;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      code_bad_q <= size_code_q > 8'(PAGE_CODE_MAX);
      tuples_over_q <= (tuples_q[31:CAPACITY_W] != '0) || (tuples_q[CAPACITY_W-1:0] > capacity);
      tuples_low_q <= tuples_q <= 32'(start_index_q);
      end_high_q <= page_end > ((PAGE_ADDR_W + 1)'(1) << PAGE_ADDR_W);
      next_bad_q <= (next_q[PAGE_LSB-1:0] != '0) || (next_q[63:ADDR_W] != '0);
      last_flag_q <= last_page_q;
      avail_q <= tuples_q - 32'(start_index_q);
      body_addr_q <= {page_q, PAGE_LSB'(0)} + ADDR_W'(body_offset_q);
      next_page_q <= next_q[ADDR_W-1:PAGE_LSB];
    end
  end

  // Compare the page with the tuples still owed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else if (stopping) begin
      compare_valid_q <= 1'b0;
    end else if (check_valid_q) begin
      compare_valid_q <= 1'b1;
    end else if (take) begin
      compare_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_first_q <= 1'b0;
    end else begin
      compare_first_q <= check_valid_q && !stopping;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q) begin
      rest_q <= {1'b0, remaining_q} - {1'b0, avail_q};
      resume_in_avail_q <= 32'(to_resume_q) < avail_q;
      resume_in_rest_q <= 32'(to_resume_q) < remaining_q;
      bad_q <= code_bad_q || tuples_over_q || tuples_low_q || end_high_q;
      next_used_q <= next_bad_q || last_flag_q;
    end
  end

  // Take a good page once the segment register is free
  assign take = compare_valid_q && !bad && (!segment_valid_q || segment_ready) && !stopping;
  assign more = !rest_q[LEN_W] && (rest_q[LEN_W-1:0] != '0);
  assign bad = bad_q || (more && next_used_q);
  assign resume_here = build_q && !found_q && (more ? resume_in_avail_q : resume_in_rest_q);

  // Flag a bad page in its first compare cycle
  // The error does not wait for the segment register, so it comes exactly four
  // cycles after the header's first beat and the job stops at a known cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_error_q <= 1'b0;
    end else begin
      chain_error_q <= compare_first_q && bad && !stopping;
    end
  end

  assign chain_error_o = chain_error_q;

  // Record where the next round starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      to_resume_q <= '0;
      found_q <= 1'b0;
      record_page_q <= '0;
      record_index_q <= '0;
    end else if (read_start) begin
      to_resume_q <= node_capacity(read_i.size);
      found_q <= !(read_i.build && read_i.chain);
    end else if (take) begin
      if (resume_here) begin
        found_q <= 1'b1;
        record_page_q <= page_q;
        record_index_q <= start_index_q + INDEX_W'(to_resume_q);
      end else if (more) begin
        to_resume_q <= to_resume_q - NODE_COUNT_W'(avail_q);
      end
    end
  end

  // Hand segments to the body reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_valid_q  <= 1'b0;
      segment_addr_q   <= '0;
      segment_tuples_q <= '0;
      segment_last_q   <= 1'b0;
    end else if (read_start) begin
      segment_valid_q  <= !read_i.chain;
      segment_addr_q   <= read_i.addr;
      segment_tuples_q <= read_i.tuples;
      segment_last_q   <= 1'b1;
    end else if (stopping) begin
      segment_valid_q <= 1'b0;
    end else if (take) begin
      segment_valid_q  <= 1'b1;
      segment_addr_q   <= body_addr_q;
      segment_tuples_q <= more ? avail_q : remaining_q;
      segment_last_q   <= !more;
    end else if (segment_ready) begin
      segment_valid_q <= 1'b0;
    end
  end

  // Body reads
  always_comb begin
    body_cfg = '0;
    body_cfg.tuple_size = read_i.size;
  end

  assign body_abort = abort_i || error_o || chain_error_o;

  lhj_rd #(
      .BODY_SLOTS  (BP_RD_SLOTS),
      .SEGMENT_PORT(1'b1)
  ) u_body (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (body_cfg),
      .phase_i         (PHASE_IDLE),
      .phase_start_i   (start_i),
      .abort_i         (body_abort),
      .error_o         (body_error),
      .idle_o          (body_idle),
      .segment_valid_i (segment_valid_q),
      .segment_ready_o (segment_ready),
      .segment_addr_i  (segment_addr_q),
      .segment_tuples_i(segment_tuples_q),
      .segment_last_i  (segment_last_q),
      .side_valid_i    (request_valid),
      .side_ready_o    (request_taken),
      .side_id_i       (BP_HEADER_ID),
      .side_addr_i     ({page_q, PAGE_LSB'(0)}),
      .side_len_i      (HEADER_LEN),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (body_rvalid),
      .m_axi_rready_o  (m_axi_rready_o),
      .beat_valid_o    (beat_valid_o),
      .beat_ready_i    (beat_ready_i),
      .beat_o          (beat_o)
  );

  assign idle_o = body_idle && !request_q && !await_q && !header_open_q && !capture_valid_q &&
      !check_valid_q && !compare_valid_q && !segment_valid_q && !chain_error_q;

  // Assertions
`ifndef SYNTHESIS
  logic header_in_flight_q;

  // Track a header read from its address handshake to its last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_in_flight_q <= 1'b0;
    end else if (m_axi_arvalid_o && m_axi_arready_i && (m_axi_arid_o == BP_HEADER_ID)) begin
      header_in_flight_q <= 1'b1;
    end else if (header_accept && m_axi_rlast_i) begin
      header_in_flight_q <= 1'b0;
    end
  end
`endif

  `LHJ_ASSERT_HANDSHAKE(ArStable_A, m_axi_arvalid_o, m_axi_arready_i, m_axi_araddr_o)
  `LHJ_ASSERT(ArIdStable_A, m_axi_arvalid_o && !m_axi_arready_i |=> $stable(m_axi_arid_o))
  `LHJ_ASSERT(ArLenStable_A, m_axi_arvalid_o && !m_axi_arready_i |=> $stable(m_axi_arlen_o))
  `LHJ_ASSERT(
      HeaderAligned_A,
      m_axi_arvalid_o && (m_axi_arid_o == BP_HEADER_ID) |-> (m_axi_araddr_o[PAGE_LSB-1:0] == '0) && (m_axi_arlen_o == HEADER_LEN))
  `LHJ_ASSERT(HeaderBeatOwed_A, header_accept |-> header_open_q)
  `LHJ_ASSERT(HeaderOneInFlight_A,
              m_axi_arvalid_o && (m_axi_arid_o == BP_HEADER_ID) |-> !header_in_flight_q)
  `LHJ_ASSERT(ChainErrorTime_A, chain_error_o |-> $past(header_capture, 4))
  `LHJ_ASSERT(ChainErrorFirstCompare_A, compare_first_q |-> $past(header_capture, 3))
  `LHJ_ASSERT(ChainErrorOnBadPage_A, compare_first_q && bad && !stopping |=> chain_error_o)
  `LHJ_ASSERT(BadPageNotHeld_A, compare_valid_q && bad |-> compare_first_q || stopping)
  `LHJ_ASSERT(OneHeaderAwaited_A,
              await_q |-> !request_q && !capture_valid_q && !check_valid_q && !compare_valid_q)
  `LHJ_ASSERT(ChainErrorPulse_A, chain_error_o |=> !chain_error_o)
  `LHJ_ASSERT(StartTuples_A, start_i |-> read_i.tuples != '0)
  `LHJ_ASSERT(StartWhenIdle_A, start_i |-> idle_o)
  `LHJ_ASSERT(NoArAfterStop_A, stopping |=> !$rose(m_axi_arvalid_o))
  `LHJ_ASSERT_KNOWN(ChainErrorKnown_A, 1'b1, chain_error_o)

endmodule
