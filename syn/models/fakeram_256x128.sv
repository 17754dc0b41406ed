// One-port 256 x 128 macro model

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] memory_q[256];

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
