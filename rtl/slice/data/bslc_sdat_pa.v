// Line-aligned physical address of a slice-local tag.
module bslc_sdat_pa #(
    parameter SLICE = 0
) (
    input  [31:0] tag,
    output [39:0] addr,
    output [33:0] line
);

  // LOW LINE BITS FROM THE SLICE HASH
  reg [1:0] fold;
  integer i;
  always @(*) begin
    fold = SLICE[1:0];
    for (i = 0; i < 16; i = i + 1) begin
      fold = fold ^ tag[2*i+:2];
    end
  end

  assign line = {tag, fold};
  assign addr = {tag, fold, 6'b0};

endmodule
