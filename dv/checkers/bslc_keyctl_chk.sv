module bslc_keyctl_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         key_valid,
    input logic [127:0] key_data,
    input logic         key_ready,
    input logic         cfg_rekey_en,
    input logic [3:0]   sl_init_done,
    input logic [3:0]   sl_reloc_done,
    input logic         kc_key_valid,
    input logic         kc_key_slot,
    input logic [127:0] kc_key,
    input logic         kc_epoch,
    input logic         kc_trans_active,
    input logic [31:0]  kc_epoch_count,
    input logic         kc_epoch_done,
    input logic         blk_init_done
);

  int fails;

  // KEY HANDSHAKE AND LOAD
  a_load_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   key_valid && key_ready |=> kc_key_valid && kc_key == $past(key_data))
  else begin
    fails++;
    $error("a_load_after_take");
  end
  a_load_only_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kc_key_valid |-> $past(key_valid && key_ready))
  else begin
    fails++;
    $error("a_load_only_after_take");
  end
  a_first_key_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kc_key_valid && !blk_init_done |-> kc_key_slot == 1'b0 && kc_epoch == 1'b0)
  else begin
    fails++;
    $error("a_first_key_slot_a");
  end
  a_next_key_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kc_key_valid && blk_init_done |-> kc_key_slot != kc_epoch)
  else begin
    fails++;
    $error("a_next_key_slot");
  end

  // TRANSITION
  a_trans_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kc_key_valid && blk_init_done |=> kc_trans_active)
  else begin
    fails++;
    $error("a_trans_after_load");
  end
  a_trans_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(kc_trans_active) |-> $past(kc_key_valid && blk_init_done))
  else begin
    fails++;
    $error("a_trans_start");
  end
  a_no_ready_in_transition :
  assert property (@(posedge clk) disable iff (!rst_n) kc_trans_active |-> !key_ready)
  else begin
    fails++;
    $error("a_no_ready_in_transition");
  end
  a_no_ready_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n) kc_key_valid |-> !key_ready)
  else begin
    fails++;
    $error("a_no_ready_while_loading");
  end
  a_end_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kc_epoch_done == (kc_trans_active && (&sl_reloc_done)))
  else begin
    fails++;
    $error("a_end_rule");
  end
  a_end_effects :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kc_epoch_done |=> !kc_trans_active && kc_epoch != $past(kc_epoch) &&
                   kc_epoch_count == $past(kc_epoch_count) + 32'd1)
  else begin
    fails++;
    $error("a_end_effects");
  end
  a_epoch_only_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $changed(kc_epoch) || $changed(kc_epoch_count) |-> $past(kc_epoch_done))
  else begin
    fails++;
    $error("a_epoch_only_at_end");
  end
  // A slice must drop its done before the next transition starts, or the
  // done of the last transition would end the new one at once.
  a_no_stale_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(kc_trans_active) |-> sl_reloc_done == '0)
  else begin
    fails++;
    $error("a_no_stale_done");
  end
  a_trans_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kc_trans_active && !kc_epoch_done |=> kc_trans_active)
  else begin
    fails++;
    $error("a_trans_held");
  end

  // INITIALIZATION
  a_init_needs_key :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(blk_init_done) |-> $past(&sl_init_done))
  else begin
    fails++;
    $error("a_init_needs_key");
  end

endmodule

`default_nettype none

bind bslc_keyctl bslc_keyctl_chk u_keyctl_chk (.*);

`default_nettype wire
