module bslc_key_bfm (
    input  logic         clk,
    input  logic         rst_n,
    output logic         key_valid,
    output logic [127:0] key_data,
    input  logic         key_ready
);
  import bslc_tb_pkg::*;

  int delay_cycles = 20;       // from reset release to the first offer
  bit [127:0] offer [$];       // keys to offer, in order
  int wait_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid  <= 1'b0;
      wait_count <= 0;
    end else begin
      if (key_valid && key_ready) begin
        slot_key[keys_taken.size() % 2] = key_data;
        keys_taken.push_back(key_data);
        void'(offer.pop_front());
        key_valid  <= 1'b0;
        wait_count <= 0;
      end else if (!key_valid) begin
        if (offer.size() > 0 && wait_count >= delay_cycles) begin
          key_valid <= 1'b1;
          key_data  <= offer[0];
        end else begin
          wait_count <= wait_count + 1;
        end
      end
    end
  end

endmodule
