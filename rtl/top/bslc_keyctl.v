// Key port intake and block initialization status.
module bslc_keyctl (
    clk,
    rst_n,
    key_valid,
    key_data,
    key_ready,
    sl_init_done,
    kc_key_valid,
    kc_key_slot,
    kc_key,
    kc_epoch,
    blk_init_done
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  input key_valid;
  input [BSLC_KEY_W-1:0] key_data;
  output key_ready;

  input [BSLC_NUM_SLICES-1:0] sl_init_done;
  output kc_key_valid;
  output kc_key_slot;
  output [BSLC_KEY_W-1:0] kc_key;
  output kc_epoch;
  output blk_init_done;

  // KEY INTAKE
  // Ready is a flop that rises only after reset is released. The build has no
  // relocation engine, so the port stays closed after the first key.
  reg                   kc_ready_q;
  reg                   kc_first_taken_q;
  reg                   kc_key_valid_q;
  reg  [BSLC_KEY_W-1:0] kc_key_q;
  reg                   kc_init_done_q;

  wire                  kc_take = key_valid && kc_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kc_ready_q       <= 1'b0;
      kc_first_taken_q <= 1'b0;
      kc_key_valid_q   <= 1'b0;
      kc_init_done_q   <= 1'b0;
    end else begin
      kc_ready_q       <= !kc_first_taken_q && !kc_take;
      kc_first_taken_q <= kc_first_taken_q || kc_take;
      kc_key_valid_q   <= kc_take;
      kc_init_done_q   <= kc_first_taken_q && (&sl_init_done);
    end
  end

  always @(posedge clk) begin
    if (kc_take) begin
      kc_key_q <= key_data;
    end
  end

  // EPOCH
  // Without transitions the current slot stays A, and the first key loads it.
  localparam KC_SLOT_A = 1'b0;

  assign key_ready     = kc_ready_q;
  assign kc_key_valid  = kc_key_valid_q;
  assign kc_key_slot   = KC_SLOT_A;
  assign kc_key        = kc_key_q;
  assign kc_epoch      = KC_SLOT_A;
  assign blk_init_done = kc_init_done_q;

endmodule
