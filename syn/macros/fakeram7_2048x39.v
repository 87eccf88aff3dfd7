// Simulation model of the 2048 x 39 single-port platform SRAM.
module fakeram7_2048x39 (
    output reg [38:0] rd_out,
    input      [10:0] addr_in,
    input             we_in,
    input      [38:0] wd_in,
    input             clk,
    input             ce_in
);

  reg [38:0] mem[0:2047];

  // The output is unknown after a write or an idle cycle, so a wrapper that
  // samples it then shows up in simulation.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {39{1'bx}};
    end
  end

endmodule
