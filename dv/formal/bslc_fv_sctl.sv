module bslc_fv_sctl #(
    parameter int ROWS        = 2,
    parameter int MSHRS       = 2,
    parameter int WBTS        = 2,
    parameter int RETRY_DEPTH = 2
) (
    input logic clk,

    // key port and the other slices
    input logic         key_valid,
    input logic [127:0] key_data,
    input logic         cfg_rekey_en,
    input logic [  2:0] other_init_done,
    input logic [  2:0] other_reloc_done,

    // crossbar
    input logic        xsl_req_valid,
    input logic [47:0] xsl_req,
    input logic        xsl_wfull,
    input logic [ 4:0] sdat_in_wslot,

    // configuration
    input logic [     15:0] cfg_reloc_period,
    input logic [16*15-1:0] cfg_part_cap_slice,
    input logic             cfg_loss_clear,

    // data side
    input logic               sdat_dop_credit,
    input logic               sdat_mshr_done,
    input logic [        5:0] sdat_mshr_done_idx,
    input logic [        1:0] sdat_mshr_done_resp,
    input logic               sdat_wbt_credit,
    input logic [   WBTS-1:0] sdat_wbt_valid,
    input logic [WBTS*32-1:0] sdat_wbt_tag,
    input logic               sdat_poison_add,
    input logic [       31:0] sdat_poison_tag,
    input logic               sdat_victim_retire,
    input logic               sdat_reloc_done,
    input logic [        3:0] sdat_reloc_done_idx,
    input logic               sdat_wbt_b,      // a writeback B frees a tracker
    input logic [        5:0] sdat_wbt_b_idx,

    // maintenance sequencer
    input logic        mnt_valid,
    input logic [ 1:0] mnt_op,
    input logic [ 1:0] mnt_scope,
    input logic [ 3:0] mnt_part,
    input logic [33:0] mnt_lo,
    input logic [33:0] mnt_hi
);

  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"

  // RESET
  // One reset at the start of every trace.
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // KEY CONTROL
  logic         kc_key_valid;
  logic         kc_key_slot;
  logic [127:0] kc_key;
  logic         kc_epoch;
  logic         kc_trans_active;
  logic         blk_init_done;
  logic         sl_init_done;
  logic         sl_reloc_done;
  logic [ 31:0] kc_epoch_count;
  logic         kc_epoch_done;
  logic         key_ready;

  bslc_keyctl u_keyctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .key_valid      (key_valid),
      .key_data       (key_data),
      .key_ready      (key_ready),
      .cfg_rekey_en   (cfg_rekey_en),
      .sl_init_done   ({other_init_done, sl_init_done}),
      .sl_reloc_done  ({other_reloc_done, sl_reloc_done}),
      .kc_key_valid   (kc_key_valid),
      .kc_key_slot    (kc_key_slot),
      .kc_key         (kc_key),
      .kc_epoch       (kc_epoch),
      .kc_trans_active(kc_trans_active),
      .kc_epoch_count (kc_epoch_count),
      .kc_epoch_done  (kc_epoch_done),
      .blk_init_done  (blk_init_done)
  );

  // SLICE CONTROL
  logic        sl_req_credit;
  logic        sctl_dop_valid;
  logic [ 3:0] sctl_dop_kind;
  logic [13:0] sctl_dop_loc;
  logic [13:0] sctl_dop_loc2;
  logic [ 3:0] sctl_dop_trk;
  logic [ 4:0] sctl_dop_wslot;
  logic [ 1:0] sctl_dop_port;
  logic [ 6:0] sctl_dop_token;
  logic [ 5:0] sctl_dop_mshr;
  logic [31:0] sctl_dop_tag;
  logic        sctl_dop_dirty;
  logic [ 3:0] sctl_dop_part;
  logic [ 1:0] sctl_dop_resp;
  logic        sctl_dop_write;
  logic        sctl_fetch_valid;
  logic [ 5:0] sctl_fetch_mshr;
  logic [31:0] sctl_fetch_tag;
  logic [13:0] sctl_fetch_loc;
  logic        sctl_fetch_install;
  logic        sctl_fetch_fwd;
  logic [ 1:0] sctl_fetch_port;
  logic [ 6:0] sctl_fetch_token;
  logic        sctl_fetch_merge;
  logic [ 3:0] sctl_fetch_part;
  logic        sctl_wbt_release;
  logic [ 5:0] sctl_wbt_release_idx;
  logic [10:0] sl_reloc_ptr;
  logic        sl_reloc_busy;
  logic        sl_loss;
  logic        sl_mnt_done;
  logic        env_mnt_wb_done;
  logic        env_mnt_wb_keep;
  logic [31:0] env_mnt_wb_tag;

`ifdef BSLC_DECOUPLED
  localparam int BUILD = BSLC_BUILD_DECOUPLED;
  bslc_sctl_dec #(
`else
  localparam int BUILD = BSLC_BUILD_SKEWED;
  bslc_sctl #(
`endif
      .BUILD      (BUILD),
      .ROWS       (ROWS),
      .MSHRS      (MSHRS),
      .WBTS       (WBTS),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_sctl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .xsl_req_valid          (xsl_req_valid),
      .xsl_req                (xsl_req),
      .xsl_wfull              (xsl_wfull),
      .sdat_in_wslot          (sdat_in_wslot),
      .sl_req_credit          (sl_req_credit),
      .kc_key_valid           (kc_key_valid),
      .kc_key_slot            (kc_key_slot),
      .kc_key                 (kc_key),
      .kc_epoch               (kc_epoch),
      .kc_trans_active        (kc_trans_active),
      .blk_init_done          (blk_init_done),
      .sl_init_done           (sl_init_done),
      .sl_reloc_done          (sl_reloc_done),
      .sl_reloc_ptr           (sl_reloc_ptr),
      .sl_reloc_busy          (sl_reloc_busy),
      .sl_loss                (sl_loss),
      .cfg_reloc_period       (cfg_reloc_period),
      .cfg_part_cap_slice     (cfg_part_cap_slice),
      .cfg_loss_clear         (cfg_loss_clear),
      .sctl_dop_valid         (sctl_dop_valid),
      .sctl_dop_kind          (sctl_dop_kind),
      .sctl_dop_loc           (sctl_dop_loc),
      .sctl_dop_loc2          (sctl_dop_loc2),
      .sctl_dop_trk           (sctl_dop_trk),
      .sctl_dop_wslot         (sctl_dop_wslot),
      .sctl_dop_port          (sctl_dop_port),
      .sctl_dop_token         (sctl_dop_token),
      .sctl_dop_mshr          (sctl_dop_mshr),
      .sctl_dop_tag           (sctl_dop_tag),
      .sctl_dop_dirty         (sctl_dop_dirty),
      .sctl_dop_part          (sctl_dop_part),
      .sctl_dop_resp          (sctl_dop_resp),
      .sctl_dop_write         (sctl_dop_write),
      .sdat_dop_credit        (sdat_dop_credit),
      .sctl_fetch_valid       (sctl_fetch_valid),
      .sctl_fetch_mshr        (sctl_fetch_mshr),
      .sctl_fetch_tag         (sctl_fetch_tag),
      .sctl_fetch_loc         (sctl_fetch_loc),
      .sctl_fetch_install     (sctl_fetch_install),
      .sctl_fetch_fwd         (sctl_fetch_fwd),
      .sctl_fetch_port        (sctl_fetch_port),
      .sctl_fetch_token       (sctl_fetch_token),
      .sctl_fetch_merge       (sctl_fetch_merge),
      .sctl_fetch_part        (sctl_fetch_part),
      .sdat_mshr_done         (sdat_mshr_done),
      .sdat_mshr_done_idx     (sdat_mshr_done_idx),
      .sdat_mshr_done_resp    (sdat_mshr_done_resp),
      .sdat_wbt_credit        (sdat_wbt_credit),
      .sdat_wbt_valid         (sdat_wbt_valid),
      .sdat_wbt_tag           (sdat_wbt_tag),
      .sdat_victim_retire     (sdat_victim_retire),
      .sdat_poison_add        (sdat_poison_add),
      .sdat_poison_tag        (sdat_poison_tag),
      .sdat_reloc_done        (sdat_reloc_done),
      .sdat_reloc_done_idx    (sdat_reloc_done_idx),
      .sdat_wbt_redirty       ({WBTS{1'b0}}),
      .sctl_wbt_release       (sctl_wbt_release),
      .sctl_wbt_release_idx   (sctl_wbt_release_idx),
      .sdat_mnt_wb_done       (env_mnt_wb_done),
      .sdat_mnt_wb_keep       (env_mnt_wb_keep),
      .sdat_mnt_wb_tag        (env_mnt_wb_tag),
      .sdat_mnt_wb_drop       (1'b0),
      .mnt_valid              (mnt_valid),
      .mnt_op                 (mnt_op),
      .mnt_scope              (mnt_scope),
      .mnt_part               (mnt_part),
      .mnt_lo                 (mnt_lo),
      .mnt_hi                 (mnt_hi),
      .sl_mnt_done            (sl_mnt_done),
      .sctl_ev_hit_valid      (),
      .sctl_ev_hit_part       (),
      .sctl_ev_miss_valid     (),
      .sctl_ev_miss_part      (),
      .occ                    (),
      .sctl_ev_tecc_valid     (),
      .sctl_ev_tecc_uncorr    (),
      .sctl_ev_tecc_array     (),
      .sctl_ev_tecc_loc       (),
      .sctl_ev_tecc_line_valid(),
      .sctl_ev_tecc_line      (),
      .sctl_ev_tecc_syndrome  (),
      .sctl_ev_poison_ovf     ()
  );

  // ENVIRONMENT STATE
  // The data side takes a writeback tracker for a victim read or a write
  // around, and every victim read it is given retires later.
  wire env_victim_read = sctl_dop_valid && sctl_dop_kind == SCTL_DOP_VICTIM_RD;
  wire env_wbt_alloc = env_victim_read || (sctl_dop_valid && sctl_dop_kind == SCTL_DOP_WR_AROUND);

  localparam int REQ_CREDITS = BSLC_SLICE_REQ_DEPTH;

  logic [ 4:0] env_req_credits;
  logic [ 5:0] env_dop_outstanding;
  logic [ 6:0] env_wbt_used;
  logic [ 6:0] env_victim_reads;
  logic [63:0] env_fetched;  // a fetch left for this MSHR and its fill has not completed
  logic [15:0] env_reloc_period_q;
  logic [16*15-1:0] env_part_cap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      env_req_credits     <= 5'(REQ_CREDITS);
      env_dop_outstanding <= 6'd0;
      env_wbt_used        <= 7'd0;
      env_victim_reads    <= 7'd0;
      env_fetched         <= 64'd0;
    end else begin
      env_req_credits <= env_req_credits - 5'(xsl_req_valid) + 5'(sl_req_credit);
      env_dop_outstanding <= env_dop_outstanding + 6'(sctl_dop_valid) - 6'(sdat_dop_credit);
      env_wbt_used <= env_wbt_used + 7'(env_wbt_alloc) - 7'(sdat_wbt_credit);
      env_victim_reads <= env_victim_reads + 7'(env_victim_read) - 7'(sdat_victim_retire);
      if (sdat_mshr_done) env_fetched[sdat_mshr_done_idx] <= 1'b0;
      if (sctl_fetch_valid) env_fetched[sctl_fetch_mshr] <= 1'b1;
    end
    env_reloc_period_q <= cfg_reloc_period;
    env_part_cap_q     <= cfg_part_cap_slice;
  end

  // WRITEBACK TRACKERS OF THE DATA SIDE
  // A victim read or a write around takes the lowest free tracker with the
  // line of its op, as the writeback buffer does. A B frees any busy tracker
  // and its credit pulse follows in the next cycle. The write-out of a
  // failed fill, which takes the tracker that control holds back, is left
  // out.
  logic [WBTS-1:0] env_wbt_valid_q;
  logic [WBTS-1:0] env_wbt_mnt_q;  // a maintenance writeback
  logic [WBTS-1:0] env_wbt_keep_q;  // a clean, whose line stays resident
  logic [    31:0] env_wbt_tag_q    [WBTS];
  logic            env_wbt_credit_q;
  logic [     5:0] env_wbt_low;

  always_comb begin
    env_wbt_low = 6'd0;
    for (int t = WBTS - 1; t >= 0; t--) begin
      if (!env_wbt_valid_q[t]) env_wbt_low = 6'(t);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      env_wbt_valid_q  <= '0;
      env_wbt_credit_q <= 1'b0;
    end else begin
      env_wbt_credit_q <= sdat_wbt_b;
      for (int t = 0; t < WBTS; t++) begin
        if (sdat_wbt_b && sdat_wbt_b_idx == 6'(t)) env_wbt_valid_q[t] <= 1'b0;
        if (env_wbt_alloc && env_wbt_low == 6'(t)) begin
          env_wbt_valid_q[t] <= 1'b1;
          env_wbt_mnt_q[t]   <= env_victim_read && sctl_dop_trk[0];
          env_wbt_keep_q[t]  <= env_victim_read && sctl_dop_trk[1];
          env_wbt_tag_q[t]   <= sctl_dop_tag;
        end
      end
    end
  end

  // The B of a maintenance writeback reports it to the engine. Every B is
  // OKAY and no victim read is dropped, so no clean fails.
  assign env_mnt_wb_done = sdat_wbt_b && env_wbt_mnt_q[sdat_wbt_b_idx];
  assign env_mnt_wb_keep = env_wbt_keep_q[sdat_wbt_b_idx];
  assign env_mnt_wb_tag  = env_wbt_tag_q[sdat_wbt_b_idx];

  // MAINTENANCE SEQUENCER
  // A new operation is sent one cycle after a start is accepted, and a start
  // is accepted only once the last operation has finished.
  logic env_mnt_busy_q;
  logic env_mnt_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      env_mnt_busy_q <= 1'b0;
      env_mnt_done_q <= 1'b0;
    end else begin
      env_mnt_done_q <= sl_mnt_done;
      if (mnt_valid) env_mnt_busy_q <= 1'b1;
      else if (sl_mnt_done) env_mnt_busy_q <= 1'b0;
    end
  end

  // ENVIRONMENT ASSUMPTIONS
  // The crossbar sends only on a credit and only after block initialization,
  // with a read or a write, and the full-line flag only on a write.
  wire [1:0] env_req_op = xsl_req[BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W];

  always_comb begin
    if (rst_n) begin
      assume (!xsl_req_valid || (env_req_credits != 5'd0 && blk_init_done));
      assume (env_req_op == BSLC_OP_READ || env_req_op == BSLC_OP_WRITE);
      assume (!xsl_wfull || env_req_op == BSLC_OP_WRITE);

      // Four line addresses are enough to meet on every row, line and lock,
      // and they keep the IDF inputs small.
      a_four_lines : assume (xsl_req[BSLC_REQ_TAG_LSB+2+:BSLC_TAG_W-2] == '0);

      // The data side frees only queue entries it was given.
      assume (!sdat_dop_credit || env_dop_outstanding != 6'd0);

      // A fill completes only for an MSHR whose fetch it received.
      assume (!sdat_mshr_done || (32'(sdat_mshr_done_idx) < MSHRS &&
                                  env_fetched[sdat_mshr_done_idx]));

      // The data side frees only trackers it took and retires only victim
      // reads it was given.
      assume (!sdat_wbt_credit || env_wbt_used != 7'd0);

`ifndef FV_MNT
      // Maintenance stays idle unless a run defines FV_MNT.
      assume (!mnt_valid);
`endif

      // A legal operation on the four lines, once the last one is done. An
      // address range of four lines is walked by address, and the other
      // scopes walk the arrays.
      assume (!mnt_valid || (!env_mnt_busy_q && !sl_mnt_done && !env_mnt_done_q));
      assume (!mnt_valid || (mnt_op != 2'd0 && mnt_scope != 2'd3));
      assume (!mnt_valid || (mnt_lo[33:4] == '0 && mnt_hi[33:4] == '0));

      // The trackers that control sees are those of the model above.
      assume (!sdat_wbt_b || (32'(sdat_wbt_b_idx) < WBTS && env_wbt_valid_q[sdat_wbt_b_idx] &&
                              !(env_wbt_alloc && env_wbt_low == sdat_wbt_b_idx)));
      assume (sdat_wbt_credit == env_wbt_credit_q);
      assume (sdat_wbt_valid == env_wbt_valid_q);
      for (int t = 0; t < WBTS; t++) begin
        assume (!env_wbt_valid_q[t] || sdat_wbt_tag[32*t+:32] == env_wbt_tag_q[t]);
      end

      // Control holds a tracker back for the write-out, so a commit always
      // finds one free.
      a_env_wbt_room : assert (!env_wbt_alloc || !(&env_wbt_valid_q));
      assume (!sdat_victim_retire || env_victim_reads != 7'd0);

`ifdef BSLC_DECOUPLED
      // Nothing moves on the data side in this build.
      assume (!sdat_reloc_done);
`else
      // A tracker is released only after its destination pass.
      assume (!sdat_reloc_done || u_sctl.u_reloc.trk_moved_q[sdat_reloc_done_idx]);
`endif
    end
  end

  // Configuration is set before traffic and then held, and a slice that has
  // cleared its tags stays initialized.
  logic [2:0] env_other_init_q;

  always_ff @(posedge clk) begin
    env_other_init_q <= rst_n ? other_init_done : 3'd0;
    if (rst_n) begin
      assume ((other_init_done & env_other_init_q) == env_other_init_q);
      assume (cfg_reloc_period == env_reloc_period_q);
      assume (cfg_part_cap_slice == env_part_cap_q);
    end
  end

  // REACH
  // The cover runs show that each state the lock, tracker and residency
  // checks guard is reached within the depth of the proof.
  wire [MSHRS-1:0] fv_mshr_busy = u_sctl.u_mshr.mshr_valid_q & u_sctl.u_mshr.mshr_install_q;
  wire fv_mshr_pair_row = (&fv_mshr_busy) &&
      (u_sctl.u_mshr.mshr_line_q[0] != u_sctl.u_mshr.mshr_line_q[1]) &&
      (u_sctl.u_mshr.mshr_row_q[0] == u_sctl.u_mshr.mshr_row_q[1]);

  always_comb begin
    if (rst_n) begin
      c_mshr_pair_row : cover (fv_mshr_pair_row);
      c_capture_takes : cover (u_sctl.u_reloc.cap_commit_s8 && u_sctl.u_reloc.cap_vec_s8 != '0);
      c_move_commit : cover (u_sctl.u_reloc.move_commit_s8 && !u_sctl.u_reloc.move_fail_s8);
      c_mnt_locked :
      cover (u_sctl.u_core.u_mnt.res_valid && u_sctl.u_core.u_mnt.res_again &&
             u_sctl.u_core.u_mnt.res_kind != SCTL_PASS_REDIRTY);
`ifdef BSLC_DECOUPLED
      c_mshr_busy : cover (|fv_mshr_busy);
      c_motion_write : cover (u_sctl.u_reloc.motion_wr_s8);
      c_capture_drop : cover (u_sctl.u_reloc.cap_abandon_s8);
      c_evict_pass : cover (u_sctl.u_mshr.mshr_evict_done);
      c_draw_held : cover (u_sctl.u_draw.cand_valid_q && u_sctl.u_draw.cand_held_c);
`else
      c_swap_write : cover (u_sctl.u_reloc.swap_wr_s8);
`endif
    end
  end

`ifndef BSLC_DECOUPLED
  // STAGES
  // Way points on the road to a row capture. A staged run keeps one of these
  // and drops the other covers, and its trace gives the state that the next
  // run starts from.
  localparam int ROW_W = $clog2(ROWS);

  logic [15:0] fv_row_valid;  // valid entry at the relocation row, per bank

  for (genvar b = 0; b < 16; b++) begin : g_fv_bank
    assign fv_row_valid[b] =
        u_sctl.g_bank[b].u_tag_ram.mem[u_sctl.u_reloc.reloc_ptr_q[ROW_W-1:0]][BSLC_TE_VALID_BIT];
  end

  wire fv_trk_free = u_sctl.u_reloc.trk_busy_q == 16'd0;

  wire fv_stage_stop = u_sctl.u_reloc.reloc_stop_q && fv_trk_free && fv_row_valid != '0;
  wire fv_stage_capture = u_sctl.u_reloc.reloc_take && u_sctl.u_reloc.reloc_capture &&
      fv_row_valid != '0;

  // A bit-level BMC engine has no cover mode, so a staged run of one finds
  // its way point as the counterexample to an assertion that it is never
  // reached. Only those runs define FV_REACH.
  always_comb begin
    if (rst_n) begin
`ifdef FV_REACH
      // The staged runs also relocate a row per access and send no request
      // once the stop has risen, which shortens their search and leaves the
      // retry FIFO room for the runs from their states. Those runs drop both
      // assumptions again.
      s_stage_period : assume (cfg_reloc_period == 16'd1);
      s_stage_quiet : assume (!(xsl_req_valid && u_sctl.u_reloc.reloc_stop_q));

      r_stage_stop : assert (!fv_stage_stop);
      r_stage_capture : assert (!fv_stage_capture);
      r_capture_takes : assert (!(u_sctl.u_reloc.cap_commit_s8 && u_sctl.u_reloc.cap_vec_s8 != '0));
      r_move_commit : assert (!(u_sctl.u_reloc.move_commit_s8 && !u_sctl.u_reloc.move_fail_s8));
      r_swap_write : assert (!u_sctl.u_reloc.swap_wr_s8);
`endif
      c_stage_stop : cover (fv_stage_stop);
      c_stage_capture : cover (fv_stage_capture);
    end
  end
`endif

endmodule
