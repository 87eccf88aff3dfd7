module bslc_key_bfm (
    input  logic         clk,
    input  logic         rst_n,
    output logic         key_valid,
    output logic [127:0] key_data,
    input  logic         key_ready
);
  import bslc_tb_pkg::*;

  int delay_cycles = 20;       // from reset release, or from the last handshake, to the next offer
  bit [127:0] offer [$];       // keys to offer, in order
  bit endless;                 // offer a fresh random key whenever the list is empty
  bit hold;                    // keep VALID high across a handshake when another key is ready
  int wait_count;
  longint unsigned offered;    // cycles with VALID high and READY low

  function automatic bit have_key();
    if (offer.size() == 0 && endless) offer.push_back({$urandom, $urandom, $urandom, $urandom});
    return offer.size() > 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid  <= 1'b0;
      wait_count <= 0;
    end else begin
      if (key_valid && !key_ready) offered++;
      if (key_valid && key_ready) begin
        slot_key[keys_taken.size() % 2] = key_data;
        keys_taken.push_back(key_data);
        void'(offer.pop_front());
        wait_count <= 0;
        if (hold && have_key()) begin
          key_data <= offer[0];
        end else begin
          key_valid <= 1'b0;
        end
      end else if (!key_valid) begin
        if (wait_count >= delay_cycles && have_key()) begin
          key_valid <= 1'b1;
          key_data  <= offer[0];
        end else begin
          wait_count <= wait_count + 1;
        end
      end
    end
  end

endmodule
