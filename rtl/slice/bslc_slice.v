// One cache slice: tag control and data side behind the crossbar and one downstream master.
module bslc_slice #(
    parameter BUILD       = 0,
    parameter SLICE       = 0,
    parameter ROWS        = 1024,
    parameter MSHRS       = 64,
    parameter WBTS        = 64,
    parameter RETRY_DEPTH = 32
) (
    input clk,
    input rst_n,

    // crossbar requests
    input          xsl_req_valid,
    input  [ 47:0] xsl_req,
    input  [511:0] xsl_wdata,
    input  [ 63:0] xsl_wmask,
    output         sl_req_credit,
    output         sl_wd_credit,

    // crossbar responses
    output         sl_rsp_valid,
    output [ 10:0] sl_rsp_meta,
    output [511:0] sl_rsp_data,
    input          sl_rsp_ready,
    output         sl_ack_valid,
    output [ 10:0] sl_ack_meta,

    // downstream master
    output         sl_m_awvalid,
    input          sl_m_awready,
    output [  7:0] sl_m_awid,
    output [ 39:0] sl_m_awaddr,
    output [  7:0] sl_m_awlen,
    output [  2:0] sl_m_awsize,
    output [  1:0] sl_m_awburst,
    output         sl_m_awlock,
    output [  3:0] sl_m_awcache,
    output [  2:0] sl_m_awprot,
    output [  3:0] sl_m_awqos,
    output         sl_m_wvalid,
    input          sl_m_wready,
    output [255:0] sl_m_wdata,
    output [ 31:0] sl_m_wstrb,
    output         sl_m_wlast,
    input          sl_m_bvalid,
    output         sl_m_bready,
    input  [  7:0] sl_m_bid,
    input  [  1:0] sl_m_bresp,
    output         sl_m_arvalid,
    input          sl_m_arready,
    output [  7:0] sl_m_arid,
    output [ 39:0] sl_m_araddr,
    output [  7:0] sl_m_arlen,
    output [  2:0] sl_m_arsize,
    output [  1:0] sl_m_arburst,
    output         sl_m_arlock,
    output [  3:0] sl_m_arcache,
    output [  2:0] sl_m_arprot,
    output [  3:0] sl_m_arqos,
    input          sl_m_rvalid,
    output         sl_m_rready,
    input  [  7:0] sl_m_rid,
    input  [255:0] sl_m_rdata,
    input  [  1:0] sl_m_rresp,
    input          sl_m_rlast,

    // keys and initialization
    input          kc_key_valid,
    input          kc_key_slot,
    input  [127:0] kc_key,
    input          kc_epoch,
    input          kc_trans_active,
    input          blk_init_done,
    output         sl_init_done,

    // relocation status
    output        sl_reloc_done,
    output [10:0] sl_reloc_ptr,
    output        sl_reloc_busy,
    output        sl_loss,

    // configuration
    // Key control refuses keys while rekeying is off, so the slice ignores it.
    /* verilator lint_off UNUSEDSIGNAL */
    input             cfg_rekey_en,
    /* verilator lint_on UNUSEDSIGNAL */
    input [     15:0] cfg_reloc_period,
    input [16*15-1:0] cfg_part_cap_slice,
    input             cfg_loss_clear,

    // events
    output             ev_hit_valid,
    output [      3:0] ev_hit_part,
    output             ev_miss_valid,
    output [      3:0] ev_miss_part,
    output [16*15-1:0] occ,
    output             ev_tecc_valid,
    output             ev_tecc_uncorr,
    output [      1:0] ev_tecc_array,
    output [     15:0] ev_tecc_loc,
    output             ev_tecc_line_valid,
    output [     33:0] ev_tecc_line,
    output [      7:0] ev_tecc_syndrome,
    output             ev_decc_valid,
    output             ev_decc_uncorr,
    output [      1:0] ev_decc_array,
    output [     15:0] ev_decc_loc,
    output             ev_decc_line_valid,
    output [     33:0] ev_decc_line,
    output [      7:0] ev_decc_syndrome,
    output             ev_decc_refetch,
    output             ev_refetch_err,
    output             ev_wb_err,
    output             ev_poison_ovf,
    output             ev_fill_loss,

    // maintenance
    input         mnt_valid,
    input  [ 1:0] mnt_op,
    input  [ 1:0] mnt_scope,
    input  [ 3:0] mnt_part,
    input  [33:0] mnt_lo,
    input  [33:0] mnt_hi,
    output        sl_mnt_done,
    output        sl_mnt_wb_err
);

  // CONTROL TO DATA
  wire [        4:0] sdat_in_wslot;
  wire               sctl_dop_valid;
  wire [        3:0] sctl_dop_kind;
  wire [       13:0] sctl_dop_loc;
  wire [       13:0] sctl_dop_loc2;
  wire [        3:0] sctl_dop_trk;
  wire [        4:0] sctl_dop_wslot;
  wire [        1:0] sctl_dop_port;
  wire [        6:0] sctl_dop_token;
  wire [        5:0] sctl_dop_mshr;
  wire [       31:0] sctl_dop_tag;
  wire               sctl_dop_dirty;
  wire [        3:0] sctl_dop_part;
  wire [        1:0] sctl_dop_resp;
  wire               sctl_dop_write;
  wire               sdat_dop_credit;
  wire               sctl_fetch_valid;
  wire [        5:0] sctl_fetch_mshr;
  wire [       31:0] sctl_fetch_tag;
  wire [       13:0] sctl_fetch_loc;
  wire               sctl_fetch_install;
  wire               sctl_fetch_fwd;
  wire [        1:0] sctl_fetch_port;
  wire [        6:0] sctl_fetch_token;
  wire               sctl_fetch_merge;
  wire [        3:0] sctl_fetch_part;
  wire               sdat_mshr_done;
  wire [        5:0] sdat_mshr_done_idx;
  wire [        1:0] sdat_mshr_done_resp;
  wire               sdat_wbt_credit;
  wire [   WBTS-1:0] sdat_wbt_valid;
  wire [WBTS*32-1:0] sdat_wbt_tag;
  wire               sdat_poison_add;
  wire [       31:0] sdat_poison_tag;
  wire               sdat_reloc_done;
  wire [        3:0] sdat_reloc_done_idx;
  wire [   WBTS-1:0] sdat_wbt_redirty;
  wire               sctl_wbt_release;
  wire [        5:0] sctl_wbt_release_idx;
  wire               sdat_mnt_wb_done;
  wire               sdat_mnt_wb_keep;
  wire [       31:0] sdat_mnt_wb_tag;
  wire               sdat_mnt_wb_drop;
  wire               sdat_victim_retire;

  // The control side needs only to know whether a write covers the whole line.
  wire               sl_wfull = &xsl_wmask;

  // TAG CONTROL
  // The decoupled file list defines BSLC_DECOUPLED. The two controls share
  // one instance name, which a generate block would hide behind its own
  // scope, and the testbench reaches the arrays by that name.
`ifdef BSLC_DECOUPLED
  bslc_sctl_dec #(
      .BUILD      (BUILD),
      .SLICE      (SLICE),
      .ROWS       (ROWS),
      .MSHRS      (MSHRS),
      .WBTS       (WBTS),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_sctl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .xsl_req_valid         (xsl_req_valid),
      .xsl_req               (xsl_req),
      .xsl_wfull             (sl_wfull),
      .sdat_in_wslot         (sdat_in_wslot),
      .sl_req_credit         (sl_req_credit),
      .kc_key_valid          (kc_key_valid),
      .kc_key_slot           (kc_key_slot),
      .kc_key                (kc_key),
      .kc_epoch              (kc_epoch),
      .kc_trans_active       (kc_trans_active),
      .blk_init_done         (blk_init_done),
      .sl_init_done          (sl_init_done),
      .sl_reloc_done         (sl_reloc_done),
      .sl_reloc_ptr          (sl_reloc_ptr),
      .sl_reloc_busy         (sl_reloc_busy),
      .sl_loss               (sl_loss),
      .cfg_reloc_period      (cfg_reloc_period),
      .cfg_part_cap_slice    (cfg_part_cap_slice),
      .cfg_loss_clear        (cfg_loss_clear),
      .sctl_dop_valid        (sctl_dop_valid),
      .sctl_dop_kind         (sctl_dop_kind),
      .sctl_dop_loc          (sctl_dop_loc),
      .sctl_dop_loc2         (sctl_dop_loc2),
      .sctl_dop_trk          (sctl_dop_trk),
      .sctl_dop_wslot        (sctl_dop_wslot),
      .sctl_dop_port         (sctl_dop_port),
      .sctl_dop_token        (sctl_dop_token),
      .sctl_dop_mshr         (sctl_dop_mshr),
      .sctl_dop_tag          (sctl_dop_tag),
      .sctl_dop_dirty        (sctl_dop_dirty),
      .sctl_dop_part         (sctl_dop_part),
      .sctl_dop_resp         (sctl_dop_resp),
      .sctl_dop_write        (sctl_dop_write),
      .sdat_dop_credit       (sdat_dop_credit),
      .sctl_fetch_valid      (sctl_fetch_valid),
      .sctl_fetch_mshr       (sctl_fetch_mshr),
      .sctl_fetch_tag        (sctl_fetch_tag),
      .sctl_fetch_loc        (sctl_fetch_loc),
      .sctl_fetch_install    (sctl_fetch_install),
      .sctl_fetch_fwd        (sctl_fetch_fwd),
      .sctl_fetch_port       (sctl_fetch_port),
      .sctl_fetch_token      (sctl_fetch_token),
      .sctl_fetch_merge      (sctl_fetch_merge),
      .sctl_fetch_part       (sctl_fetch_part),
      .sdat_mshr_done        (sdat_mshr_done),
      .sdat_mshr_done_idx    (sdat_mshr_done_idx),
      .sdat_mshr_done_resp   (sdat_mshr_done_resp),
      .sdat_wbt_credit       (sdat_wbt_credit),
      .sdat_wbt_valid        (sdat_wbt_valid),
      .sdat_wbt_tag          (sdat_wbt_tag),
      .sdat_victim_retire    (sdat_victim_retire),
      .sdat_poison_add       (sdat_poison_add),
      .sdat_poison_tag       (sdat_poison_tag),
      .sdat_reloc_done       (sdat_reloc_done),
      .sdat_reloc_done_idx   (sdat_reloc_done_idx),
      .sdat_wbt_redirty      (sdat_wbt_redirty),
      .sctl_wbt_release      (sctl_wbt_release),
      .sctl_wbt_release_idx  (sctl_wbt_release_idx),
      .sdat_mnt_wb_done      (sdat_mnt_wb_done),
      .sdat_mnt_wb_keep      (sdat_mnt_wb_keep),
      .sdat_mnt_wb_tag       (sdat_mnt_wb_tag),
      .sdat_mnt_wb_drop      (sdat_mnt_wb_drop),
      .mnt_valid             (mnt_valid),
      .mnt_op                (mnt_op),
      .mnt_scope             (mnt_scope),
      .mnt_part              (mnt_part),
      .mnt_lo                (mnt_lo),
      .mnt_hi                (mnt_hi),
      .sl_mnt_done           (sl_mnt_done),
      .sctl_ev_hit_valid     (ev_hit_valid),
      .sctl_ev_hit_part      (ev_hit_part),
      .sctl_ev_miss_valid    (ev_miss_valid),
      .sctl_ev_miss_part     (ev_miss_part),
      .occ                   (occ),
      .sctl_ev_tecc_valid     (ev_tecc_valid),
      .sctl_ev_tecc_uncorr    (ev_tecc_uncorr),
      .sctl_ev_tecc_array     (ev_tecc_array),
      .sctl_ev_tecc_loc       (ev_tecc_loc),
      .sctl_ev_tecc_line_valid(ev_tecc_line_valid),
      .sctl_ev_tecc_line      (ev_tecc_line),
      .sctl_ev_tecc_syndrome  (ev_tecc_syndrome),
      .sctl_ev_poison_ovf    (ev_poison_ovf)
  );

`else
  bslc_sctl #(
      .BUILD      (BUILD),
      .SLICE      (SLICE),
      .ROWS       (ROWS),
      .MSHRS      (MSHRS),
      .WBTS       (WBTS),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_sctl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .xsl_req_valid         (xsl_req_valid),
      .xsl_req               (xsl_req),
      .xsl_wfull             (sl_wfull),
      .sdat_in_wslot         (sdat_in_wslot),
      .sl_req_credit         (sl_req_credit),
      .kc_key_valid          (kc_key_valid),
      .kc_key_slot           (kc_key_slot),
      .kc_key                (kc_key),
      .kc_epoch              (kc_epoch),
      .kc_trans_active       (kc_trans_active),
      .blk_init_done         (blk_init_done),
      .sl_init_done          (sl_init_done),
      .sl_reloc_done         (sl_reloc_done),
      .sl_reloc_ptr          (sl_reloc_ptr),
      .sl_reloc_busy         (sl_reloc_busy),
      .sl_loss               (sl_loss),
      .cfg_reloc_period      (cfg_reloc_period),
      .cfg_part_cap_slice    (cfg_part_cap_slice),
      .cfg_loss_clear        (cfg_loss_clear),
      .sctl_dop_valid        (sctl_dop_valid),
      .sctl_dop_kind         (sctl_dop_kind),
      .sctl_dop_loc          (sctl_dop_loc),
      .sctl_dop_loc2         (sctl_dop_loc2),
      .sctl_dop_trk          (sctl_dop_trk),
      .sctl_dop_wslot        (sctl_dop_wslot),
      .sctl_dop_port         (sctl_dop_port),
      .sctl_dop_token        (sctl_dop_token),
      .sctl_dop_mshr         (sctl_dop_mshr),
      .sctl_dop_tag          (sctl_dop_tag),
      .sctl_dop_dirty        (sctl_dop_dirty),
      .sctl_dop_part         (sctl_dop_part),
      .sctl_dop_resp         (sctl_dop_resp),
      .sctl_dop_write        (sctl_dop_write),
      .sdat_dop_credit       (sdat_dop_credit),
      .sctl_fetch_valid      (sctl_fetch_valid),
      .sctl_fetch_mshr       (sctl_fetch_mshr),
      .sctl_fetch_tag        (sctl_fetch_tag),
      .sctl_fetch_loc        (sctl_fetch_loc),
      .sctl_fetch_install    (sctl_fetch_install),
      .sctl_fetch_fwd        (sctl_fetch_fwd),
      .sctl_fetch_port       (sctl_fetch_port),
      .sctl_fetch_token      (sctl_fetch_token),
      .sctl_fetch_merge      (sctl_fetch_merge),
      .sctl_fetch_part       (sctl_fetch_part),
      .sdat_mshr_done        (sdat_mshr_done),
      .sdat_mshr_done_idx    (sdat_mshr_done_idx),
      .sdat_mshr_done_resp   (sdat_mshr_done_resp),
      .sdat_wbt_credit       (sdat_wbt_credit),
      .sdat_wbt_valid        (sdat_wbt_valid),
      .sdat_wbt_tag          (sdat_wbt_tag),
      .sdat_victim_retire    (sdat_victim_retire),
      .sdat_poison_add       (sdat_poison_add),
      .sdat_poison_tag       (sdat_poison_tag),
      .sdat_reloc_done       (sdat_reloc_done),
      .sdat_reloc_done_idx   (sdat_reloc_done_idx),
      .sdat_wbt_redirty      (sdat_wbt_redirty),
      .sctl_wbt_release      (sctl_wbt_release),
      .sctl_wbt_release_idx  (sctl_wbt_release_idx),
      .sdat_mnt_wb_done      (sdat_mnt_wb_done),
      .sdat_mnt_wb_keep      (sdat_mnt_wb_keep),
      .sdat_mnt_wb_tag       (sdat_mnt_wb_tag),
      .sdat_mnt_wb_drop      (sdat_mnt_wb_drop),
      .mnt_valid             (mnt_valid),
      .mnt_op                (mnt_op),
      .mnt_scope             (mnt_scope),
      .mnt_part              (mnt_part),
      .mnt_lo                (mnt_lo),
      .mnt_hi                (mnt_hi),
      .sl_mnt_done           (sl_mnt_done),
      .sctl_ev_hit_valid     (ev_hit_valid),
      .sctl_ev_hit_part      (ev_hit_part),
      .sctl_ev_miss_valid    (ev_miss_valid),
      .sctl_ev_miss_part     (ev_miss_part),
      .occ                   (occ),
      .sctl_ev_tecc_valid     (ev_tecc_valid),
      .sctl_ev_tecc_uncorr    (ev_tecc_uncorr),
      .sctl_ev_tecc_array     (ev_tecc_array),
      .sctl_ev_tecc_loc       (ev_tecc_loc),
      .sctl_ev_tecc_line_valid(ev_tecc_line_valid),
      .sctl_ev_tecc_line      (ev_tecc_line),
      .sctl_ev_tecc_syndrome  (ev_tecc_syndrome),
      .sctl_ev_poison_ovf    (ev_poison_ovf)
  );

`endif

  // DATA SIDE
  bslc_sdat #(
      .BUILD(BUILD),
      .SLICE(SLICE),
      .ROWS (ROWS),
      .MSHRS(MSHRS),
      .WBTS (WBTS)
  ) u_sdat (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .xsl_req_valid         (xsl_req_valid),
      .xsl_req               (xsl_req),
      .xsl_wdata             (xsl_wdata),
      .xsl_wmask             (xsl_wmask),
      .sdat_in_wslot         (sdat_in_wslot),
      .sl_wd_credit          (sl_wd_credit),
      .sctl_dop_valid        (sctl_dop_valid),
      .sctl_dop_kind         (sctl_dop_kind),
      .sctl_dop_loc          (sctl_dop_loc),
      .sctl_dop_loc2         (sctl_dop_loc2),
      .sctl_dop_trk          (sctl_dop_trk),
      .sctl_dop_wslot        (sctl_dop_wslot),
      .sctl_dop_port         (sctl_dop_port),
      .sctl_dop_token        (sctl_dop_token),
      .sctl_dop_mshr         (sctl_dop_mshr),
      .sctl_dop_tag          (sctl_dop_tag),
      .sctl_dop_dirty        (sctl_dop_dirty),
      .sctl_dop_part         (sctl_dop_part),
      .sctl_dop_resp         (sctl_dop_resp),
      .sctl_dop_write        (sctl_dop_write),
      .sdat_dop_credit       (sdat_dop_credit),
      .sctl_fetch_valid      (sctl_fetch_valid),
      .sctl_fetch_mshr       (sctl_fetch_mshr),
      .sctl_fetch_tag        (sctl_fetch_tag),
      .sctl_fetch_loc        (sctl_fetch_loc),
      .sctl_fetch_install    (sctl_fetch_install),
      .sctl_fetch_fwd        (sctl_fetch_fwd),
      .sctl_fetch_port       (sctl_fetch_port),
      .sctl_fetch_token      (sctl_fetch_token),
      .sctl_fetch_merge      (sctl_fetch_merge),
      .sctl_fetch_part       (sctl_fetch_part),
      .sdat_mshr_done        (sdat_mshr_done),
      .sdat_mshr_done_idx    (sdat_mshr_done_idx),
      .sdat_mshr_done_resp   (sdat_mshr_done_resp),
      .sdat_wbt_credit       (sdat_wbt_credit),
      .sdat_wbt_valid        (sdat_wbt_valid),
      .sdat_wbt_tag          (sdat_wbt_tag),
      .sdat_poison_add       (sdat_poison_add),
      .sdat_poison_tag       (sdat_poison_tag),
      .sdat_victim_retire    (sdat_victim_retire),
      .sdat_reloc_done       (sdat_reloc_done),
      .sdat_reloc_done_idx   (sdat_reloc_done_idx),
      .sdat_wbt_redirty      (sdat_wbt_redirty),
      .sctl_wbt_release      (sctl_wbt_release),
      .sctl_wbt_release_idx  (sctl_wbt_release_idx),
      .sdat_mnt_wb_done      (sdat_mnt_wb_done),
      .sdat_mnt_wb_keep      (sdat_mnt_wb_keep),
      .sdat_mnt_wb_tag       (sdat_mnt_wb_tag),
      .sdat_mnt_wb_drop      (sdat_mnt_wb_drop),
      .sdat_mnt_wb_err       (sl_mnt_wb_err),
      .sl_rsp_valid          (sl_rsp_valid),
      .sl_rsp_meta           (sl_rsp_meta),
      .sl_rsp_data           (sl_rsp_data),
      .sl_rsp_ready          (sl_rsp_ready),
      .sl_ack_valid          (sl_ack_valid),
      .sl_ack_meta           (sl_ack_meta),
      .sdat_ev_ecc_valid     (ev_decc_valid),
      .sdat_ev_ecc_uncorr    (ev_decc_uncorr),
      .sdat_ev_ecc_array     (ev_decc_array),
      .sdat_ev_ecc_loc       (ev_decc_loc),
      .sdat_ev_ecc_line_valid(ev_decc_line_valid),
      .sdat_ev_ecc_line      (ev_decc_line),
      .sdat_ev_ecc_syndrome  (ev_decc_syndrome),
      .sdat_ev_ecc_refetch   (ev_decc_refetch),
      .sdat_ev_refetch_err   (ev_refetch_err),
      .sdat_ev_wb_err        (ev_wb_err),
      .sdat_ev_fill_loss     (ev_fill_loss),
      .sl_m_awvalid          (sl_m_awvalid),
      .sl_m_awready          (sl_m_awready),
      .sl_m_awid             (sl_m_awid),
      .sl_m_awaddr           (sl_m_awaddr),
      .sl_m_awlen            (sl_m_awlen),
      .sl_m_awsize           (sl_m_awsize),
      .sl_m_awburst          (sl_m_awburst),
      .sl_m_awlock           (sl_m_awlock),
      .sl_m_awcache          (sl_m_awcache),
      .sl_m_awprot           (sl_m_awprot),
      .sl_m_awqos            (sl_m_awqos),
      .sl_m_wvalid           (sl_m_wvalid),
      .sl_m_wready           (sl_m_wready),
      .sl_m_wdata            (sl_m_wdata),
      .sl_m_wstrb            (sl_m_wstrb),
      .sl_m_wlast            (sl_m_wlast),
      .sl_m_bvalid           (sl_m_bvalid),
      .sl_m_bready           (sl_m_bready),
      .sl_m_bid              (sl_m_bid),
      .sl_m_bresp            (sl_m_bresp),
      .sl_m_arvalid          (sl_m_arvalid),
      .sl_m_arready          (sl_m_arready),
      .sl_m_arid             (sl_m_arid),
      .sl_m_araddr           (sl_m_araddr),
      .sl_m_arlen            (sl_m_arlen),
      .sl_m_arsize           (sl_m_arsize),
      .sl_m_arburst          (sl_m_arburst),
      .sl_m_arlock           (sl_m_arlock),
      .sl_m_arcache          (sl_m_arcache),
      .sl_m_arprot           (sl_m_arprot),
      .sl_m_arqos            (sl_m_arqos),
      .sl_m_rvalid           (sl_m_rvalid),
      .sl_m_rready           (sl_m_rready),
      .sl_m_rid              (sl_m_rid),
      .sl_m_rdata            (sl_m_rdata),
      .sl_m_rresp            (sl_m_rresp),
      .sl_m_rlast            (sl_m_rlast)
  );

endmodule
