// Next beat address of an AXI burst inside its 4 KB page.
module bslc_port_walk (
    input  [11:0] walk_addr,
    input  [ 3:0] walk_len,         // WRAP lengths fit in four bits
    input  [ 2:0] walk_size,
    input  [ 1:0] walk_burst,
    output [11:0] walk_next,
    output        walk_line_change
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_axi.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The AXI rules keep an INCR burst inside its page, so only the low twelve
  // address bits move.
  wire [11:0] walk_bytes = 12'd1 << walk_size;
  wire [11:0] walk_align_mask = ~(walk_bytes - 12'd1);
  wire [11:0] walk_incr = (walk_addr & walk_align_mask) + walk_bytes;

  // WRAP window of (len + 1) beats
  wire [11:0] walk_wrap_bytes = {7'd0, {1'b0, walk_len} + 5'd1} << walk_size;
  wire [11:0] walk_wrap_mask = walk_wrap_bytes - 12'd1;
  wire [11:0] walk_wrap = (walk_addr & ~walk_wrap_mask) | (walk_incr & walk_wrap_mask);

  reg  [11:0] walk_next_mux;

  always @(*) begin
    case (walk_burst)
      BSLC_BURST_FIXED: walk_next_mux = walk_addr;
      BSLC_BURST_WRAP:  walk_next_mux = walk_wrap;
      default:          walk_next_mux = walk_incr;
    endcase
  end

  assign walk_next        = walk_next_mux;
  assign walk_line_change = walk_next_mux[11:6] != walk_addr[11:6];

endmodule
