// Slice of a line address, the XOR fold of its 2-bit groups.
module bslc_port_hash (
    input  [33:0] hash_la,
    output [ 1:0] hash_slice
);

  integer i;
  reg [1:0] hash_fold;

  always @(*) begin
    hash_fold = 2'b00;
    for (i = 0; i < 17; i = i + 1) begin
      hash_fold = hash_fold ^ hash_la[2*i+:2];
    end
  end

  assign hash_slice = hash_fold;

endmodule
