// Issue of one op per cycle from the refetch, the fills or the data-op queue head.
module bslc_sdat_issue #(
    parameter SWAPS  = 16,
    parameter SWAP_W = 4,
    parameter DQ_W   = 80,
    parameter PW_W   = 92
) (
    input clk,
    input rst_n,

    // QUEUE HEAD
    input             dq_head_valid,
    input  [DQ_W-1:0] dq_head,
    output            dq_issue,
    output            wdb_rd_en,
    output [     4:0] wdb_rd_slot,

    // FILL CANDIDATE
    input         cand_valid,
    input  [ 5:0] cand_mshr,
    input  [13:0] cand_loc,
    input         cand_fwd,
    input         cand_merge,
    input  [ 1:0] cand_resp,
    output        fill_issue,

    // REFETCH
    input        s3_refetch,
    input        rf_busy,
    input        refill_issue,
    input [13:0] rf_loc,
    input [31:0] rf_tag,
    input        force_dirty,
    input [ 1:0] force_resp,
    input        squash,

    // OPS IN STAGES 1 TO 3
    input            s1_valid,
    input [PW_W-1:0] s1_op,
    input            s2_valid,
    input [PW_W-1:0] s2_op,
    input            s3_valid,
    input [PW_W-1:0] s3_op,

    // RESPONSE AND WRITEBACK ROOM
    input       rsp3,
    input [2:0] rsp_count,
    input       rsp_pop,
    input       ent_valid,
    input [4:0] ent_free_count,
    input       eo_busy,
    input       b_wait,

    // ARRAY PORT AND WRITE QUEUE
    input port_full,
    input wq_queued,
    input wq_head_match,
    input wq_dest_match,
    output ram_read,
    output [13:0] hd_loc,

    // SWAP BUFFER
    input               hd_dest,
    input               hd_dest_open,
    input  [SWAP_W-1:0] hd_dest_idx,
    input               dest_valid,
    input  [      13:0] dest_loc,
    output              dest_write,
    output [ SWAPS-1:0] swap_busy,
    output [ SWAPS-1:0] swap_disarm,
    output              swap_arm,
    output [SWAP_W-1:0] swap_arm_idx,
    output              head_merge,

    // STAGE 0 OP
    output            s0_valid,
    output [PW_W-1:0] s0_op
);

  // verilator lint_off UNUSEDPARAM
  `include "bslc_cfg.vh"
  `include "bslc_sdat_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // STAGE FIELDS
  wire [13:0] s1_loc = s1_op[BSLC_DQ_LOC_LSB+:14];
  wire [13:0] s2_loc = s2_op[BSLC_DQ_LOC_LSB+:14];
  wire [13:0] s3_loc = s3_op[BSLC_DQ_LOC_LSB+:14];
  wire [SWAP_W-1:0] s1_swap_idx = s1_op[BSLC_DQ_TRK_LSB+:SWAP_W];
  wire [SWAP_W-1:0] s2_swap_idx = s2_op[BSLC_DQ_TRK_LSB+:SWAP_W];
  wire [SWAP_W-1:0] s3_swap_idx = s3_op[BSLC_DQ_TRK_LSB+:SWAP_W];
  wire hd_ramrd;
  wire hd_dest_wait;
  wire hd_to_swap;

  assign hd_loc = dq_head[BSLC_DQ_LOC_LSB+:14];

  // ISSUE RESOURCES
  // A blocked write response needs one clock without an acknowledge at stage 3.
  // Issue holds back an acknowledging op only if the two ahead of it both
  // acknowledge, since that is the only case without such a clock coming.
  wire [2:0] rsp_pending = {2'd0, s1_valid && s1_op[BSLC_PW_RSP]} +
                           {2'd0, s2_valid && s2_op[BSLC_PW_RSP]} + {2'd0, rsp3};
  wire       rsp_room = ({1'b0, rsp_count} - {3'd0, rsp_pop} + {1'b0, rsp_pending} + 4'd1) <=
                        BSLC_RSP_DEPTH[3:0];
  wire [2:0] wbe_pending = {2'd0, s1_valid && s1_op[BSLC_PW_WBE]} +
                           {2'd0, s2_valid && s2_op[BSLC_PW_WBE]} + {2'd0, ent_valid};
  wire wbe_room = ent_free_count > {2'd0, wbe_pending};
  wire       eo_in_pipe = (s1_valid && s1_op[BSLC_PW_FILL] && s1_op[BSLC_PW_WBE]) ||
                          (s2_valid && s2_op[BSLC_PW_FILL] && s2_op[BSLC_PW_WBE]) ||
                          (s3_valid && s3_op[BSLC_PW_FILL] && s3_op[BSLC_PW_WBE]);
  wire ack_block = b_wait && s1_valid && s1_op[BSLC_PW_ACK] && s2_valid && s2_op[BSLC_PW_ACK];

  // DATA-OP HEAD DECODE
  wire [3:0] hd_kind = dq_head[BSLC_DQ_KIND_LSB+:4];
  wire hd_rd = hd_kind == BSLC_DOP_RD_HIT;
  wire hd_full = hd_kind == BSLC_DOP_WR_FULL;
  wire hd_merge = hd_kind == BSLC_DOP_WR_MERGE;
  wire hd_victim = hd_kind == BSLC_DOP_VICTIM_RD;
  wire hd_mload = hd_kind == BSLC_DOP_MSHR_LOAD;
  wire hd_around = hd_kind == BSLC_DOP_WR_AROUND;
  wire hd_rderr = hd_kind == BSLC_DOP_RD_ERR;
  wire hd_swap_wr = hd_kind == BSLC_DOP_SWAP_WR;
  wire hd_swap_rd = hd_kind == BSLC_DOP_SWAP_RD;
  wire hd_rderr_wr = hd_rderr && dq_head[BSLC_DQ_WRITE_BIT];
  wire hd_rsp = hd_rd || (hd_rderr && !hd_rderr_wr);
  wire hd_wbe = hd_victim || hd_around;
  wire hd_ack = hd_full || hd_merge || hd_mload || hd_rderr_wr || hd_swap_wr;
  wire hd_wdb = hd_full || hd_merge || hd_mload || hd_around || hd_rderr_wr || hd_swap_wr;

  // WRITES TO A LINE IN MOTION
  // A write that meets a captured line before its source read is merged in
  // place at the source location, which the tracker still locks. It then
  // reads the source itself and is answered as a write out of motion, and
  // the source read that follows takes the merged line.
  wire hd_inplace = hd_merge || hd_swap_wr;

  // PENDING DESTINATIONS
  // A write to a destination whose source read is done goes into the swap
  // entry until the line is taken for its destination write. Any other op on
  // the location waits until the destination write has landed. The
  // destination write lands at once, so a later write is ordered as usual.
  assign hd_to_swap = (hd_full || hd_merge) && hd_dest_open;
  assign hd_ramrd   = (hd_rd || hd_inplace || hd_victim || hd_swap_rd) && !hd_to_swap;
  wire hd_wloc = (hd_full || hd_inplace) && !hd_to_swap;
  assign hd_dest_wait = hd_dest && !hd_to_swap && (hd_ramrd || hd_full);

  // SAME-LOCATION INTERLOCK
  // A correction write-back is known only from stage 4 on. The younger reads
  // issued before that correct the line by themselves, and it still lands
  // ahead of every younger write.
  wire lock_s1 = s1_valid && s1_op[BSLC_PW_WLOC] && s1_loc == hd_loc;
  wire lock_s2 = s2_valid && s2_op[BSLC_PW_WLOC] && s2_loc == hd_loc;
  wire lock_s3 = s3_valid && s3_op[BSLC_PW_WLOC] && s3_loc == hd_loc;
  wire lock_any = lock_s1 || lock_s2 || lock_s3 || wq_head_match;

  // ARRAY AND WRITE-DATA READS
  // The head reads the array and its write-data slot ahead of the issue
  // decision, so the enables come from flops and short compares. A read whose
  // op does not issue is dropped. Three rules keep the port fair. A fill that
  // is sure to issue leaves its cycle to queued writes, and its response room
  // is taken without this cycle's pop to stay on flops. After a dropped read
  // the write queue gets the port, so a blocked head cannot hold queued writes
  // back. A destination write goes ahead of the head, because its swap entry
  // is released only when it lands. The read leaves out the compares against
  // pending destinations, which only hold the issue.
  wire hold = s3_refetch || rf_busy;
  reg read_dropped_q;
  wire [2:0] rsp_held = {2'd0, s1_valid && s1_op[BSLC_PW_RSP]} +
                        {2'd0, s2_valid && s2_op[BSLC_PW_RSP]} +
                        {2'd0, s3_valid && s3_op[BSLC_PW_RSP]};
  wire rsp_room_early = ({1'b0, rsp_count} + {1'b0, rsp_held}) < BSLC_RSP_DEPTH[3:0];
  wire fill_sure = cand_valid && !(cand_resp[1] && cand_merge) && (!cand_fwd || rsp_room_early);
  wire hd_reads = hd_rd || hd_inplace || hd_victim || hd_swap_rd;

  assign ram_read = dq_head_valid && hd_reads && !hold && !fill_sure && !port_full && !lock_any &&
                    !(read_dropped_q && wq_queued) && !dest_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_dropped_q <= 1'b0;
    else read_dropped_q <= ram_read && !dq_issue;
  end

  assign wdb_rd_en   = dq_head_valid && hd_wdb;
  assign wdb_rd_slot = dq_head[BSLC_DQ_WSLOT_LSB+:5];

  // ISSUE SELECT
  // The refetch write goes first, and a fill goes ahead of the queue head.
  wire cand_eo = cand_resp[1] && cand_merge;
  wire       fill_ok = cand_valid && (!cand_fwd || rsp_room) &&
                       (!cand_eo || (wbe_room && !eo_busy && !eo_in_pipe));
  wire dop_ok = dq_head_valid && (!hd_ramrd || ram_read) && !hd_dest_wait &&
                (!hd_rsp || rsp_room) && (!hd_wbe || wbe_room) && (!hd_ack || !ack_block);

  assign fill_issue = !hold && fill_ok;
  assign dq_issue   = !hold && !fill_ok && dop_ok;

  // DESTINATION WRITE
  // The coded line of a finished swap entry is written straight to the array
  // port, beside whatever op issues and ahead of the head's read. It waits
  // while an older write to its location is still in the pipeline or the
  // write queue, and while the write queue must drain. A read in stages 1 to
  // 3 counts as a write, because it may still write back a corrected line.
  wire s1_touch = s1_valid && (s1_op[BSLC_PW_WLOC] || s1_op[BSLC_PW_RAMRD]);
  wire s2_touch = s2_valid && (s2_op[BSLC_PW_WLOC] || s2_op[BSLC_PW_RAMRD]);
  wire s3_touch = s3_valid && (s3_op[BSLC_PW_WLOC] || s3_op[BSLC_PW_RAMRD]);
  wire dest_older = (s1_touch && s1_loc == dest_loc) || (s2_touch && s2_loc == dest_loc) ||
                    (s3_touch && s3_loc == dest_loc) || wq_dest_match;

  assign dest_write = dest_valid && !port_full && !dest_older;

  // STAGE 0 OP
  wire [BSLC_DQ_W-1:0] fill_entry;
  assign fill_entry[BSLC_DQ_KIND_LSB+:4]  = 4'd0;
  assign fill_entry[BSLC_DQ_LOC_LSB+:14]  = cand_loc;
  assign fill_entry[BSLC_DQ_WSLOT_LSB+:5] = 5'd0;
  assign fill_entry[BSLC_DQ_PORT_LSB+:2]  = 2'd0;
  assign fill_entry[BSLC_DQ_TOKEN_LSB+:7] = 7'd0;
  assign fill_entry[BSLC_DQ_MSHR_LSB+:6]  = cand_mshr;
  assign fill_entry[BSLC_DQ_TAG_LSB+:32]  = 32'd0;
  assign fill_entry[BSLC_DQ_DIRTY_BIT]    = 1'b0;
  assign fill_entry[BSLC_DQ_RESP_LSB+:2]  = cand_resp;
  assign fill_entry[BSLC_DQ_TRK_LSB+:6]   = 6'd0;
  assign fill_entry[BSLC_DQ_WRITE_BIT]    = 1'b0;

  wire [BSLC_DQ_W-1:0] refill_entry;
  assign refill_entry[BSLC_DQ_KIND_LSB+:4]  = 4'd0;
  assign refill_entry[BSLC_DQ_LOC_LSB+:14]  = rf_loc;
  assign refill_entry[BSLC_DQ_WSLOT_LSB+:5] = 5'd0;
  assign refill_entry[BSLC_DQ_PORT_LSB+:2]  = 2'd0;
  assign refill_entry[BSLC_DQ_TOKEN_LSB+:7] = 7'd0;
  assign refill_entry[BSLC_DQ_MSHR_LSB+:6]  = 6'd0;
  assign refill_entry[BSLC_DQ_TAG_LSB+:32]  = rf_tag;
  assign refill_entry[BSLC_DQ_DIRTY_BIT]    = 1'b0;
  assign refill_entry[BSLC_DQ_RESP_LSB+:2]  = 2'd0;
  assign refill_entry[BSLC_DQ_TRK_LSB+:6]   = 6'd0;
  assign refill_entry[BSLC_DQ_WRITE_BIT]    = 1'b0;

  reg [BSLC_DQ_W-1:0] dop_entry;
  always @(*) begin
    dop_entry = dq_head;
    dop_entry[BSLC_DQ_DIRTY_BIT] = dq_head[BSLC_DQ_DIRTY_BIT] || force_dirty;
    if (force_dirty) dop_entry[BSLC_DQ_RESP_LSB+:2] = force_resp;
    if (hd_swap_wr) dop_entry[BSLC_DQ_KIND_LSB+:4] = BSLC_DOP_WR_MERGE;
    if (hd_to_swap) dop_entry[BSLC_DQ_TRK_LSB+:6] = {2'd0, hd_dest_idx};
  end

  reg [BSLC_PW_W-1:0] op;
  always @(*) begin
    op = {BSLC_PW_W{1'b0}};
    if (refill_issue) begin
      op[BSLC_DQ_W-1:0]  = refill_entry;
      op[BSLC_PW_REFILL] = 1'b1;
      op[BSLC_PW_WLOC]   = 1'b1;
    end else if (fill_issue) begin
      op[BSLC_DQ_W-1:0] = fill_entry;
      op[BSLC_PW_FILL]  = 1'b1;
      op[BSLC_PW_FWD]   = cand_fwd;
      op[BSLC_PW_MERGE] = cand_merge;
      op[BSLC_PW_WLOC]  = 1'b1;
      op[BSLC_PW_RSP]   = cand_fwd;
      op[BSLC_PW_WBE]   = cand_eo;
    end else begin
      op[BSLC_DQ_W-1:0] = dop_entry;
      op[BSLC_PW_DOP]   = 1'b1;
      op[BSLC_PW_SWAP]  = hd_swap_rd || hd_to_swap;
      op[BSLC_PW_WLOC]  = hd_wloc;
      op[BSLC_PW_RAMRD] = hd_ramrd;
      op[BSLC_PW_RSP]   = hd_rsp;
      op[BSLC_PW_WBE]   = hd_wbe;
      op[BSLC_PW_ACK]   = hd_ack;
      op[BSLC_PW_WDB]   = hd_wdb;
    end
  end

  assign s0_valid = refill_issue || fill_issue || dq_issue;
  assign s0_op    = op;

  // SWAP ENTRY UPDATES
  // An entry with a merge or a source read between issue and stage 3 is not
  // offered for its destination write, so the write takes the finished line.
  // A source read that is squashed stops guarding its destination until it
  // issues again.
  reg [SWAPS-1:0] busy_vec;
  reg [SWAPS-1:0] disarm_vec;

  always @(*) begin
    busy_vec   = {SWAPS{1'b0}};
    disarm_vec = {SWAPS{1'b0}};
    if (dq_issue && hd_to_swap) busy_vec[dop_entry[BSLC_DQ_TRK_LSB+:SWAP_W]] = 1'b1;
    if (s1_valid && s1_op[BSLC_PW_SWAP]) busy_vec[s1_swap_idx] = 1'b1;
    if (s2_valid && s2_op[BSLC_PW_SWAP]) busy_vec[s2_swap_idx] = 1'b1;
    if (s3_valid && s3_op[BSLC_PW_SWAP]) busy_vec[s3_swap_idx] = 1'b1;
    if (squash && s1_valid && s1_op[BSLC_PW_DOP] && s1_op[BSLC_DQ_KIND_LSB+:4] == BSLC_DOP_SWAP_RD)
      disarm_vec[s1_swap_idx] = 1'b1;
    if (squash && s2_valid && s2_op[BSLC_PW_DOP] && s2_op[BSLC_DQ_KIND_LSB+:4] == BSLC_DOP_SWAP_RD)
      disarm_vec[s2_swap_idx] = 1'b1;
    if (squash && s3_op[BSLC_PW_DOP] && s3_op[BSLC_DQ_KIND_LSB+:4] == BSLC_DOP_SWAP_RD)
      disarm_vec[s3_swap_idx] = 1'b1;
  end

  assign swap_busy   = busy_vec;
  assign swap_disarm = disarm_vec;
  assign swap_arm    = dq_issue && hd_swap_rd;
  assign swap_arm_idx = dq_head[BSLC_DQ_TRK_LSB+:SWAP_W];
  assign head_merge  = dq_issue && hd_to_swap;

endmodule
