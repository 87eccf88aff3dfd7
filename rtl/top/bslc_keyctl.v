// Key port intake, block initialization and rekey transition control.
module bslc_keyctl (
    clk,
    rst_n,
    key_valid,
    key_data,
    key_ready,
    cfg_rekey_en,
    sl_init_done,
    sl_reloc_done,
    kc_key_valid,
    kc_key_slot,
    kc_key,
    kc_epoch,
    kc_trans_active,
    kc_epoch_count,
    kc_epoch_done,
    blk_init_done
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = 32;
  localparam KC_SLOT_A = 1'b0;

  input clk;
  input rst_n;

  input key_valid;
  input [BSLC_KEY_W-1:0] key_data;
  output key_ready;

  input cfg_rekey_en;
  input [BSLC_NUM_SLICES-1:0] sl_init_done;
  input [BSLC_NUM_SLICES-1:0] sl_reloc_done;
  output kc_key_valid;
  output kc_key_slot;
  output [BSLC_KEY_W-1:0] kc_key;
  output kc_epoch;
  output kc_trans_active;
  output [CNT_W-1:0] kc_epoch_count;
  output kc_epoch_done;
  output blk_init_done;

  // STATE
  reg kc_ready_q;
  reg kc_first_taken_q;
  reg kc_key_valid_q;
  reg kc_key_slot_q;
  reg kc_rekey_q;  // the key being loaded starts a transition
  reg kc_trans_q;
  reg kc_epoch_q;
  reg [CNT_W-1:0] kc_epoch_count_q;
  reg kc_init_done_q;
  reg [BSLC_KEY_W-1:0] kc_key_q;

  // KEY INTAKE
  wire kc_take = key_valid && kc_ready_q;
  wire kc_rekey_take = kc_take && kc_first_taken_q;

  // TRANSITION END
  // Every slice reports done from a flop that also requires the transition,
  // so the first cycle of a transition never sees a stale done.
  wire kc_trans_end = kc_trans_q && (&sl_reloc_done);

  // The port reopens only after the key in flight is loaded and its
  // transition has ended, so one key at most is ever pending.
  wire kc_settled = !kc_take && !kc_key_valid_q && !kc_trans_q;
  wire kc_ready_next = kc_first_taken_q ? (kc_settled && kc_init_done_q && cfg_rekey_en) : !kc_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kc_ready_q       <= 1'b0;
      kc_first_taken_q <= 1'b0;
      kc_key_valid_q   <= 1'b0;
      kc_key_slot_q    <= KC_SLOT_A;
      kc_rekey_q       <= 1'b0;
      kc_init_done_q   <= 1'b0;
    end else begin
      kc_ready_q       <= kc_ready_next;
      kc_first_taken_q <= kc_first_taken_q || kc_take;
      kc_key_valid_q   <= kc_take;
      kc_rekey_q       <= kc_rekey_take;
      kc_init_done_q   <= kc_first_taken_q && (&sl_init_done);
      if (kc_take) begin
        kc_key_slot_q <= kc_first_taken_q ? !kc_epoch_q : KC_SLOT_A;
      end
    end
  end

  // Key data is a datapath register and is loaded only at a handshake.
  always @(posedge clk) begin
    if (kc_take) begin
      kc_key_q <= key_data;
    end
  end

  // EPOCH AND TRANSITION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kc_trans_q       <= 1'b0;
      kc_epoch_q       <= KC_SLOT_A;
      kc_epoch_count_q <= {CNT_W{1'b0}};
    end else begin
      if (kc_rekey_q) begin
        kc_trans_q <= 1'b1;
      end else if (kc_trans_end) begin
        kc_trans_q <= 1'b0;
      end
      if (kc_trans_end) begin
        kc_epoch_q       <= !kc_epoch_q;
        kc_epoch_count_q <= kc_epoch_count_q + {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // OUTPUTS
  assign key_ready       = kc_ready_q;
  assign kc_key_valid    = kc_key_valid_q;
  assign kc_key_slot     = kc_key_slot_q;
  assign kc_key          = kc_key_q;
  assign kc_epoch        = kc_epoch_q;
  assign kc_trans_active = kc_trans_q;
  assign kc_epoch_count  = kc_epoch_count_q;
  assign kc_epoch_done   = kc_trans_end;
  assign blk_init_done   = kc_init_done_q;

endmodule
