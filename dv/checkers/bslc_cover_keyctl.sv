// Cover point of the epoch counter wrap, also bound in the key control unit bench.
`include "bslc_cover.svh"

module bslc_cover_epoch (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] count
);

  localparam string COVER_UNIT = "keyctl";

  logic [31:0] count_q;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) count_q <= '0;
    else count_q <= count;

  `BSLC_COVER(epoch_counter_wrap, count_q == 32'hFFFF_FFFF && count == 32'd0)

endmodule

// BINDS
// A name that the bound unit does not declare would become an undriven
// implicit net, so implicit nets are off here.
`default_nettype none

bind bslc_keyctl bslc_cover_epoch u_cover_epoch (
    .clk  (clk),
    .rst_n(rst_n),
    .count(kc_epoch_count_q)
);

`default_nettype wire
