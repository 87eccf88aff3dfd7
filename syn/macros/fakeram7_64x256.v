// Simulation model of the 64 x 256 single-port platform SRAM.
module fakeram7_64x256 (
    output reg [255:0] rd_out,
    input      [  5:0] addr_in,
    input              we_in,
    input      [255:0] wd_in,
    input              clk,
    input              ce_in
);

  reg [255:0] mem[0:63];

  // The output is unknown after a write or an idle cycle, so a wrapper that
  // samples it then shows up in simulation.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {256{1'bx}};
    end
  end

endmodule
