// One-port 2048 x 39 macro model

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] memory_q[2048];

  // Write a row
  always_ff @(posedge clk) begin
    if (ce_in && we_in) memory_q[addr_in] <= wd_in;
  end

  // Read a row
  // The output goes unknown after a write or an idle cycle, so that a wrapper
  // which expects it to hold fails in simulation.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
