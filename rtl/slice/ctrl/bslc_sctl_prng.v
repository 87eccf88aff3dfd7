// Keyed random source for victim selection, a counter through the IDF cipher.
module bslc_sctl_prng #(
    parameter BITS = 4
) (
    input clk,
    input rst_n,

    input  [   127:0] prng_key,
    input             prng_run,
    output [BITS-1:0] prng_bits
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_idf.vh"
  /* verilator lint_on UNUSEDPARAM */

  // COUNTER
  // The block is the IDF block of lane 3 with the counter's low word as the
  // tag and its upper bits above the lane number. The counter is kept in two
  // halves with a registered carry, because the run enable arrives late and
  // would otherwise ripple through all 62 bits. The carry flag is set exactly
  // when the low half is all ones, so the halves step as one 62-bit count.
  localparam LOW_W = 32;
  localparam HIGH_W = 30;

  reg  [ LOW_W-1:0] prng_low_q;
  reg  [HIGH_W-1:0] prng_high_q;
  reg               prng_carry_q;  // low half is all ones
  reg  [  BITS-1:0] prng_bits_q;
  wire              prng_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      63:0] prng_out_block;  // only the low BITS are drawn
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prng_low_q   <= {LOW_W{1'b0}};
      prng_high_q  <= {HIGH_W{1'b0}};
      prng_carry_q <= 1'b0;
      prng_bits_q  <= {BITS{1'b0}};
    end else begin
      if (prng_run) begin
        prng_low_q   <= prng_low_q + 1'b1;
        prng_carry_q <= (prng_low_q == {{(LOW_W - 1) {1'b1}}, 1'b0});
      end
      if (prng_run && prng_carry_q) begin
        prng_high_q <= prng_high_q + 1'b1;
      end
      if (prng_out_valid) begin
        prng_bits_q <= prng_out_block[BITS-1:0];
      end
    end
  end

  bslc_idf_cipher u_cipher (
      .clk      (clk),
      .rst_n    (rst_n),
      .key      (prng_key),
      .in_valid (prng_run),
      .in_block ({prng_high_q, BSLC_IDF_LANE_PRNG, prng_low_q}),
      .out_valid(prng_out_valid),
      .out_block(prng_out_block)
  );

  assign prng_bits = prng_bits_q;

endmodule
