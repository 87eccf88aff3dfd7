// Read transaction table, same-ID ordering and R beat scheduling.
module bslc_port_rd_ctl (
    input clk,
    input rst_n,
    input blk_init_done,

    // upstream AR
    input  [ 7:0] s_axi_arid,
    input  [11:0] s_axi_araddr,   // offset in the 4 KB page
    input  [ 7:0] s_axi_arlen,
    input  [ 2:0] s_axi_arsize,
    input  [ 1:0] s_axi_arburst,
    input  [ 3:0] s_axi_arcache,
    input         s_axi_arvalid,
    output        s_axi_arready,

    // accepted AR toward the splitter
    output       rdc_ar_push,
    output [4:0] rdc_ar_txn,
    output       rdc_ar_pass,
    input        split_ar_full,

    // reservation from the splitter
    input       split_rsv_valid,
    input [4:0] split_rsv_txn,
    input [6:0] split_rsv_base,

    // fill state of the ROB and the pass-through buffer
    input         rob_lfill_valid,
    input [  6:0] rob_lfill_slot,
    input [127:0] rob_filled,
    input         ptb_bfill_valid,
    input [  6:0] ptb_bfill_slot,
    input         ptb_bfill_half,
    input [255:0] ptb_filled,

    // beat issue toward the buffers
    input         rob_iss_credit,
    output        rdc_iss_valid,
    output        rdc_iss_pass,
    output [ 6:0] rdc_iss_slot,
    output        rdc_iss_col,
    output [ 7:0] rdc_iss_id,
    output        rdc_iss_last,
    output [31:0] rdc_iss_lanes,
    output        rdc_iss_drain,

    // R completion on the bus
    input r_last_done
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_axi.vh"
  `include "bslc_port_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = PORT_RD_TXNS;

  integer i;

  // OUTSTANDING COUNT
  localparam [PORT_RD_CNT_W-1:0] RD_LIMIT = BSLC_MAX_RD_OUT;

  // READY is gated by a local copy of init done so that it leaves a flop.
  reg                      rdc_open_q;
  reg  [PORT_RD_CNT_W-1:0] rdc_count_q;

  wire                     rdc_ar_ready = rdc_open_q && (rdc_count_q < RD_LIMIT) && !split_ar_full;
  wire                     rdc_accept = s_axi_arvalid && rdc_ar_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdc_open_q  <= 1'b0;
      rdc_count_q <= {PORT_RD_CNT_W{1'b0}};
    end else begin
      rdc_open_q <= blk_init_done;
      case ({
        rdc_accept, r_last_done
      })
        2'b10:   rdc_count_q <= rdc_count_q + 1'b1;
        2'b01:   rdc_count_q <= rdc_count_q - 1'b1;
        default: rdc_count_q <= rdc_count_q;
      endcase
    end
  end

  // TRANSACTION TABLE
  reg [N-1:0] tbl_valid_q;
  reg [N-1:0] tbl_reserved_q;
  reg [N-1:0] tbl_pass_q;
  reg [N-1:0] tbl_has_prev_q;
  reg [N-1:0] tbl_tail_q;
  reg [N-1:0] tbl_ready_q;
  reg [N-1:0] tbl_half_q;
  reg [  7:0] tbl_id_q       [0:N-1];
  reg [  4:0] tbl_prev_q     [0:N-1];
  reg [ 11:0] tbl_addr_q     [0:N-1];
  reg [  7:0] tbl_left_q     [0:N-1];
  reg [  3:0] tbl_len_q      [0:N-1];  // WRAP length
  reg [  2:0] tbl_size_q     [0:N-1];
  reg [  1:0] tbl_burst_q    [0:N-1];
  reg [  6:0] tbl_slot_q     [0:N-1];

  // free entry, lowest first
  reg [  4:0] tbl_free_idx;

  always @(*) begin
    tbl_free_idx = 5'd0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (!tbl_valid_q[i]) begin
        tbl_free_idx = i[4:0];
      end
    end
  end

  // tail of the same ID
  reg [N-1:0] tbl_id_match;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      tbl_id_match[i] = tbl_valid_q[i] && tbl_tail_q[i] && (tbl_id_q[i] == s_axi_arid);
    end
  end

  // PREDECESSOR LINK
  // The match vector of an accepted read is registered flat, and the entry's
  // predecessor index and flag are written from it one cycle later, which
  // keeps the ID compare off the long cone of the ARID port. Nothing reads
  // them that early, because only a reserved entry is arbitrated and the
  // splitter reserves an entry two cycles after acceptance at the earliest.
  // Only the tail of an ID matches, so the vector is zero or one-hot.
  reg         link_valid_q;
  reg [  4:0] link_idx_q;
  reg [N-1:0] link_match_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= rdc_accept;
    end
  end

  always @(posedge clk) begin
    if (rdc_accept) begin
      link_idx_q   <= tbl_free_idx;
      link_match_q <= tbl_id_match;
    end
  end

  wire ar_pass = !s_axi_arcache[BSLC_CACHE_MODIFIABLE] ||
      (s_axi_arcache[BSLC_CACHE_WALLOC:BSLC_CACHE_RALLOC] == 2'b00);

  // CURRENT AND NEXT TRANSACTION
  reg cur_valid_q;
  reg [4:0] cur_idx_q;
  reg cur_fresh_q;  // next beat opens a ROB line
  reg cur_pass_q;
  reg [7:0] cur_id_q;
  reg [11:0] cur_addr_q;
  reg [7:0] cur_left_q;
  reg [3:0] cur_len_q;
  reg [2:0] cur_size_q;
  reg [1:0] cur_burst_q;
  reg [6:0] cur_slot_q;
  reg cur_half_q;
  reg next_valid_q;
  reg [4:0] next_idx_q;
  reg next_pass_q;
  reg [7:0] next_id_q;
  reg [11:0] next_addr_q;
  reg [7:0] next_left_q;
  reg [3:0] next_len_q;
  reg [2:0] next_size_q;
  reg [1:0] next_burst_q;
  reg [6:0] next_slot_q;
  reg next_half_q;

  // BEAT ISSUE
  // The fill state of the current line comes from a flop that follows the
  // buffers, because a lookup by cur_slot_q ahead of the issue decision was
  // the longest path of the port.
  reg cur_ready_q;
  wire cur_ready_now = cur_ready_q;
  wire cur_issue = cur_valid_q && cur_ready_now && rob_iss_credit;
  wire cur_last = cur_left_q == 8'd0;

  wire [11:0] cur_walk_next;
  wire cur_walk_change;

  bslc_port_walk u_walk (
      .walk_addr       (cur_addr_q),
      .walk_len        (cur_len_q),
      .walk_size       (cur_size_q),
      .walk_burst      (cur_burst_q),
      .walk_next       (cur_walk_next),
      .walk_line_change(cur_walk_change)
  );

  wire cur_end_line = cur_last || (cur_pass_q ? cur_half_q : cur_walk_change);
  wire cur_retire = cur_issue && cur_last;

  // lanes of a cacheable beat
  wire [4:0] lane_lo = cur_addr_q[4:0];
  wire [4:0] lane_size_mask = (cur_size_q >= 3'd5) ? 5'h1f : ((5'd1 << cur_size_q) - 5'd1);
  wire [4:0] lane_hi = cur_addr_q[4:0] | lane_size_mask;
  wire [31:0] lane_ge = ~((32'd1 << lane_lo) - 32'd1);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] lane_le_wide = (33'd2 << lane_hi) - 33'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] lane_mask = cur_pass_q ? 32'hffff_ffff : (lane_ge & lane_le_wide[31:0]);

  // SWITCHING
  // The current transaction gives way only at a line boundary, and only when
  // its next line has not arrived while another one is ready.
  wire cur_swap = cur_valid_q && cur_fresh_q && !cur_ready_now && next_valid_q;
  wire cur_open = !cur_valid_q || cur_retire;
  wire cur_take_next = (cur_open || cur_swap) && next_valid_q;

  // PASS-THROUGH ORDER
  // Pass-through reads complete in acceptance order. Each one waits for the
  // pass-through read accepted before it, as a same-ID read waits for its
  // predecessor, but it may already be picked as next while that read is
  // current. Its beats arrive only after all of the older read's beats, so
  // the older read never has to give way to it.
  reg pt_tail_valid_q;  // a pass-through read has not retired
  reg [4:0] pt_tail_q;  // the youngest one
  reg [N-1:0] tbl_pt_wait_q;
  reg [4:0] tbl_pt_prev_q[0:N-1];
  reg [N-1:0] pt_prev_current_q;  // the read ahead of the entry is current

  wire pt_tail_retire = cur_retire && cur_pass_q && (cur_idx_q == pt_tail_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_tail_valid_q <= 1'b0;
      pt_tail_q       <= 5'd0;
    end else if (rdc_accept && ar_pass) begin
      pt_tail_valid_q <= 1'b1;
      pt_tail_q       <= tbl_free_idx;
    end else if (pt_tail_retire) begin
      pt_tail_valid_q <= 1'b0;
    end
  end

  // The current and next entries are also held one-hot, so that the
  // candidate set is built from flops without an index compare.
  reg [N-1:0] cur_sel_q;
  reg [N-1:0] next_sel_q;
  reg [N-1:0] arb_base;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      arb_base[i] = tbl_valid_q[i] && tbl_reserved_q[i] && !tbl_has_prev_q[i] && !cur_sel_q[i] &&
          !next_sel_q[i] && (!tbl_pt_wait_q[i] || pt_prev_current_q[i]);
    end
  end

  wire [N-1:0] arb_ready = arb_base & tbl_ready_q;
  wire         arb_any_ready = |arb_ready;
  wire         arb_for_cur = cur_open && !next_valid_q;
  wire         cur_take_arb = arb_for_cur && (|arb_base);
  wire         next_fill = !cur_take_arb && arb_any_ready && (!next_valid_q || cur_take_next);

  // ARBITRATION FROM FLOPS
  // The request set is chosen from flops alone, so the late load decision
  // only advances the pointer. It differs from the ready set only when nothing
  // is ready, and then only an open current slot with no next entry takes it.
  wire [N-1:0] arb_pool = arb_any_ready ? arb_ready : arb_base;

  // CLASS TURNS
  // Cacheable and pass-through reads take turns whenever both classes have a
  // candidate. A pass-through stream therefore cannot hold R while a ROB line
  // waits, nor the reverse. The cacheable class picks round-robin.
  reg          arb_last_pass_q;
  wire         arb_ready_pass = |(arb_ready & tbl_pass_q);
  wire         arb_ready_cache = |(arb_ready & ~tbl_pass_q);
  wire         arb_base_pass = |(arb_base & tbl_pass_q);
  wire         arb_base_cache = |(arb_base & ~tbl_pass_q);
  wire         arb_pool_pass = arb_any_ready ? arb_ready_pass : arb_base_pass;
  wire         arb_pool_cache = arb_any_ready ? arb_ready_cache : arb_base_cache;
  wire         arb_pick_pass = arb_pool_pass && (!arb_last_pass_q || !arb_pool_cache);
  wire [N-1:0] arb_req_pass = arb_pool & tbl_pass_q;
  wire [N-1:0] arb_req_cache = arb_pool & ~tbl_pass_q;

  // ROUND-ROBIN PICK
  // The lowest request at or above the pointer wins, else the lowest of all.
  // Both searches run in groups of eight, because a carry-based one-hot pick
  // over 32 entries ripples.
  function [4:0] lowest_index;
    input [N-1:0] bits;
    reg [3:0] group_any;
    reg [11:0] group_low;
    reg [1:0] group_pick;
    integer gidx;
    integer bidx;
    begin
      group_low = 12'd0;
      for (gidx = 0; gidx < 4; gidx = gidx + 1) begin
        group_any[gidx] = |bits[8*gidx+:8];
        for (bidx = 7; bidx >= 0; bidx = bidx - 1) begin
          if (bits[8*gidx+bidx]) group_low[3*gidx+:3] = bidx[2:0];
        end
      end
      group_pick = 2'd0;
      for (gidx = 3; gidx >= 0; gidx = gidx - 1) begin
        if (group_any[gidx]) group_pick = gidx[1:0];
      end
      lowest_index = {group_pick, group_low[3*group_pick+:3]};
    end
  endfunction

  // A pass-through request has a single bit, so the pointer only serves the
  // cacheable class. Both picks run in parallel with the class choice, which
  // only steers the result.
  reg [N-1:0] arb_mask_q;  // at or above the next requester in turn
  reg [N-1:0] arb_mask_next;
  wire [N-1:0] arb_req_masked = arb_req_cache & arb_mask_q;
  wire [4:0] arb_masked_idx = lowest_index(arb_req_masked);
  wire [4:0] arb_wrap_idx = lowest_index(arb_req_cache);
  wire [4:0] arb_cache_idx = (|arb_req_masked) ? arb_masked_idx : arb_wrap_idx;
  wire [4:0] arb_pass_idx = lowest_index(arb_req_pass);
  wire [4:0] arb_idx = arb_pick_pass ? arb_pass_idx : arb_cache_idx;
  wire arb_any = arb_pool_pass || arb_pool_cache;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      arb_mask_next[i] = (i[4:0] > arb_cache_idx);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask_q      <= {N{1'b1}};
      arb_last_pass_q <= 1'b0;
    end else if ((cur_take_arb || next_fill) && arb_any) begin
      arb_last_pass_q <= arb_pick_pass;
      if (!arb_pick_pass) begin
        arb_mask_q <= arb_mask_next;
      end
    end
  end

  // granted entry
  wire        arb_pass = tbl_pass_q[arb_idx];
  wire [ 7:0] arb_id = tbl_id_q[arb_idx];
  wire [11:0] arb_addr = tbl_addr_q[arb_idx];
  wire [ 7:0] arb_left = tbl_left_q[arb_idx];
  wire [ 3:0] arb_len = tbl_len_q[arb_idx];
  wire [ 2:0] arb_size = tbl_size_q[arb_idx];
  wire [ 1:0] arb_burst = tbl_burst_q[arb_idx];
  wire [ 6:0] arb_slot = tbl_slot_q[arb_idx];
  wire        arb_half = tbl_half_q[arb_idx];

  wire        cur_load = cur_take_next || cur_take_arb;
  wire [N-1:0] arb_sel = {{(N - 1) {1'b0}}, 1'b1} << arb_idx;

  // CURRENT ENTRY NEXT CYCLE
  // The pass-through wait of every entry is matched against the entry that
  // will be current in the next cycle and registered.
  reg          cur_next_pass;
  reg  [  4:0] cur_next_idx;
  reg  [N-1:0] pt_prev_next_current;

  always @(*) begin
    if (cur_take_next) begin
      cur_next_pass = next_pass_q;
      cur_next_idx  = next_idx_q;
    end else if (cur_take_arb) begin
      cur_next_pass = arb_pass;
      cur_next_idx  = arb_idx;
    end else begin
      cur_next_pass = cur_valid_q && !cur_retire && cur_pass_q;
      cur_next_idx  = cur_idx_q;
    end
  end

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      pt_prev_next_current[i] = cur_next_pass &&
          (cur_next_idx == ((rdc_accept && (tbl_free_idx == i[4:0])) ? pt_tail_q : tbl_pt_prev_q[i]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_prev_current_q <= {N{1'b0}};
    end else begin
      pt_prev_current_q <= pt_prev_next_current;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q  <= 1'b0;
      cur_fresh_q  <= 1'b0;
      cur_sel_q    <= {N{1'b0}};
      next_valid_q <= 1'b0;
      next_sel_q   <= {N{1'b0}};
    end else begin
      if (cur_load) begin
        cur_valid_q <= 1'b1;
        cur_fresh_q <= 1'b1;
        cur_sel_q   <= cur_take_next ? next_sel_q : arb_sel;
      end else if (cur_retire) begin
        cur_valid_q <= 1'b0;
        cur_sel_q   <= {N{1'b0}};
      end else if (cur_issue) begin
        cur_fresh_q <= cur_end_line;
      end
      if (next_fill) begin
        next_valid_q <= 1'b1;
        next_sel_q   <= arb_sel;
      end else if (cur_take_next) begin
        next_valid_q <= 1'b0;
        next_sel_q   <= {N{1'b0}};
      end
    end
  end

  // The next entry is copied out of the table when it is picked. Its fields
  // cannot change while it waits, because only the current entry is written
  // back and a reservation comes before any pick.
  always @(posedge clk) begin
    if (cur_take_next) begin
      cur_idx_q   <= next_idx_q;
      cur_pass_q  <= next_pass_q;
      cur_id_q    <= next_id_q;
      cur_addr_q  <= next_addr_q;
      cur_left_q  <= next_left_q;
      cur_len_q   <= next_len_q;
      cur_size_q  <= next_size_q;
      cur_burst_q <= next_burst_q;
      cur_slot_q  <= next_slot_q;
      cur_half_q  <= next_half_q;
    end else if (cur_take_arb) begin
      cur_idx_q   <= arb_idx;
      cur_pass_q  <= arb_pass;
      cur_id_q    <= arb_id;
      cur_addr_q  <= arb_addr;
      cur_left_q  <= arb_left;
      cur_len_q   <= arb_len;
      cur_size_q  <= arb_size;
      cur_burst_q <= arb_burst;
      cur_slot_q  <= arb_slot;
      cur_half_q  <= arb_half;
    end else if (cur_issue) begin
      cur_addr_q <= cur_walk_next;
      cur_left_q <= cur_left_q - 8'd1;
      cur_half_q <= !cur_half_q;
      if (cur_end_line) begin
        cur_slot_q <= cur_slot_q + 7'd1;
      end
    end
    if (next_fill) begin
      next_idx_q   <= arb_idx;
      next_pass_q  <= arb_pass;
      next_id_q    <= arb_id;
      next_addr_q  <= arb_addr;
      next_left_q  <= arb_left;
      next_len_q   <= arb_len;
      next_size_q  <= arb_size;
      next_burst_q <= arb_burst;
      next_slot_q  <= arb_slot;
      next_half_q  <= arb_half;
    end
  end

  // TABLE UPDATE
  reg [N-1:0] tbl_fill_hit;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      tbl_fill_hit[i] = tbl_pass_q[i] ?
          (ptb_bfill_valid && (tbl_slot_q[i] == ptb_bfill_slot) && (tbl_half_q[i] == ptb_bfill_half)) :
          (rob_lfill_valid && (tbl_slot_q[i] == rob_lfill_slot));
    end
  end

  // the swapped-out transaction saves its walker
  wire swap_fill_hit = (!cur_pass_q && rob_lfill_valid && (rob_lfill_slot == cur_slot_q)) ||
      (cur_pass_q && ptb_bfill_valid && (ptb_bfill_slot == cur_slot_q) &&
       (ptb_bfill_half == cur_half_q));

  // CURRENT LINE READINESS
  // A table entry's ready bit tracks the line at its own slot, so a loaded
  // entry brings its state along. An issue that leaves the line looks up the
  // slot or half line after it, and a fill in this cycle counts at once.
  wire [N-1:0] tbl_ready_now = tbl_ready_q | tbl_fill_hit;
  wire [6:0] cur_adv_slot = cur_slot_q + 7'd1;
  wire [7:0] cur_adv_beat = {cur_slot_q, cur_half_q} + 8'd1;
  wire cur_adv_rob = rob_filled[cur_adv_slot] ||
      (rob_lfill_valid && (rob_lfill_slot == cur_adv_slot));
  wire cur_adv_ptb = ptb_filled[cur_adv_beat] ||
      (ptb_bfill_valid && ({ptb_bfill_slot, ptb_bfill_half} == cur_adv_beat));
  wire cur_advance = cur_issue && (cur_pass_q || cur_end_line);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_ready_q <= 1'b0;
    end else if (cur_take_next) begin
      cur_ready_q <= tbl_ready_now[next_idx_q];
    end else if (cur_take_arb) begin
      cur_ready_q <= tbl_ready_now[arb_idx];
    end else if (cur_advance) begin
      cur_ready_q <= cur_pass_q ? cur_adv_ptb : cur_adv_rob;
    end else begin
      cur_ready_q <= cur_ready_q || swap_fill_hit;
    end
  end

  // A predecessor that retired in the cycle of acceptance is no longer
  // valid, and one that retires now clears the link as it is written.
  reg [4:0] link_prev_idx;

  always @(*) begin
    link_prev_idx = 5'd0;
    for (i = 0; i < N; i = i + 1) begin
      link_prev_idx = link_prev_idx | ({5{link_match_q[i]}} & i[4:0]);
    end
  end

  wire [N-1:0] link_live = link_match_q & tbl_valid_q & ~(cur_sel_q & {N{cur_retire}});
  wire link_has_prev = |link_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_q    <= {N{1'b0}};
      tbl_reserved_q <= {N{1'b0}};
      tbl_has_prev_q <= {N{1'b0}};
      tbl_pt_wait_q  <= {N{1'b0}};
      tbl_tail_q     <= {N{1'b0}};
      tbl_ready_q    <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if (tbl_fill_hit[i]) begin
          tbl_ready_q[i] <= 1'b1;
        end
        if (cur_retire && (tbl_prev_q[i] == cur_idx_q)) begin
          tbl_has_prev_q[i] <= 1'b0;
        end
        if (cur_retire && (tbl_pt_prev_q[i] == cur_idx_q)) begin
          tbl_pt_wait_q[i] <= 1'b0;
        end
        if (rdc_accept && tbl_id_match[i]) begin
          tbl_tail_q[i] <= 1'b0;
        end
      end
      if (cur_swap) begin
        tbl_ready_q[cur_idx_q] <= swap_fill_hit;
      end
      if (split_rsv_valid) begin
        tbl_reserved_q[split_rsv_txn] <= 1'b1;
        tbl_ready_q[split_rsv_txn]    <= 1'b0;
      end
      if (cur_retire) begin
        tbl_valid_q[cur_idx_q]    <= 1'b0;
        tbl_reserved_q[cur_idx_q] <= 1'b0;
        tbl_tail_q[cur_idx_q]     <= 1'b0;
      end
      if (rdc_accept) begin
        tbl_valid_q[tbl_free_idx] <= 1'b1;
        tbl_reserved_q[tbl_free_idx] <= 1'b0;
        tbl_tail_q[tbl_free_idx] <= 1'b1;
        tbl_ready_q[tbl_free_idx] <= 1'b0;
        tbl_pt_wait_q[tbl_free_idx] <= ar_pass && pt_tail_valid_q && !pt_tail_retire;
      end
      if (link_valid_q) begin
        tbl_has_prev_q[link_idx_q] <= link_has_prev;
      end
    end
  end

  always @(posedge clk) begin
    if (cur_swap) begin
      tbl_addr_q[cur_idx_q] <= cur_addr_q;
      tbl_left_q[cur_idx_q] <= cur_left_q;
      tbl_slot_q[cur_idx_q] <= cur_slot_q;
      tbl_half_q[cur_idx_q] <= cur_half_q;
    end
    if (split_rsv_valid) begin
      tbl_slot_q[split_rsv_txn] <= split_rsv_base;
    end
    if (link_valid_q) begin
      tbl_prev_q[link_idx_q] <= link_prev_idx;
    end
    if (rdc_accept) begin
      tbl_id_q[tbl_free_idx]    <= s_axi_arid;
      tbl_pt_prev_q[tbl_free_idx] <= pt_tail_q;
      tbl_pass_q[tbl_free_idx]  <= ar_pass;
      tbl_addr_q[tbl_free_idx]  <= s_axi_araddr;
      tbl_left_q[tbl_free_idx]  <= s_axi_arlen;
      tbl_len_q[tbl_free_idx]   <= s_axi_arlen[3:0];
      tbl_size_q[tbl_free_idx]  <= s_axi_arsize;
      tbl_burst_q[tbl_free_idx] <= s_axi_arburst;
      tbl_half_q[tbl_free_idx]  <= 1'b0;
    end
  end

  // OUTPUTS
  assign s_axi_arready = rdc_ar_ready;
  assign rdc_ar_push   = rdc_accept;
  assign rdc_ar_txn    = tbl_free_idx;
  assign rdc_ar_pass   = ar_pass;
  assign rdc_iss_valid = cur_issue;
  assign rdc_iss_pass  = cur_pass_q;
  assign rdc_iss_slot  = cur_slot_q;
  assign rdc_iss_col   = cur_pass_q ? cur_half_q : cur_addr_q[5];
  assign rdc_iss_id    = cur_id_q;
  assign rdc_iss_last  = cur_last;
  assign rdc_iss_lanes = lane_mask;
  assign rdc_iss_drain = cur_end_line;

endmodule
