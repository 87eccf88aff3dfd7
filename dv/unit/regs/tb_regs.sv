module tb_regs;

  localparam int NS = 4;
  localparam int NP = 16;
  localparam int OCC_W = 15;

  // u_dut runs away from the defaults with the maintenance engine present.
  // u_build is the shipped configuration, which has no engine.
  localparam int P_BUILD = 1;
  localparam int P_ROWS = 128;
  localparam int P_MSHRS = 16;
  localparam int P_WBTS = 8;
  localparam int P_RETRY = 4;
  localparam int P_ROW_W = 7;
  localparam int BUILD_ROW_W = 10;
  localparam logic [31:0] BUILD_DEFAULT_VALUE = 32'h204040A0;

  typedef enum {
    RO,
    RW,
    W1C,
    CLR
  } access_t;

  typedef struct {
    string           name;
    logic [11:0]     addr;
    access_t access;
    logic [31:0]     reset_value;
    logic [31:0]     write_mask;   // bits that hold a written value
  } reg_entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;

  // DUT SIGNALS
  logic apb_psel;
  int target = 0;  // 0 selects u_dut, 1 selects u_build
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  logic blk_init_done;
  logic kc_epoch;
  logic key_ready;
  logic st_transition;
  logic [NS*11-1:0] sl_reloc_ptr;
  logic [NS-1:0] sl_loss;
  logic [31:0] st_epoch_count;
  logic st_epoch_done;
  logic mnt_done;
  logic [NS-1:0] mnt_slice_done;
  logic mnt_wb_error;
  logic [NS-1:0] ev_hit_valid;
  logic [NS*4-1:0] ev_hit_part;
  logic [NS-1:0] ev_miss_valid;
  logic [NS*4-1:0] ev_miss_part;
  logic [NS*NP*OCC_W-1:0] occ;
  logic [NS-1:0] ev_tecc_valid;
  logic [NS-1:0] ev_tecc_uncorr;
  logic [NS*2-1:0] ev_tecc_array;
  logic [NS*16-1:0] ev_tecc_loc;
  logic [NS-1:0] ev_tecc_line_valid;
  logic [NS*34-1:0] ev_tecc_line;
  logic [NS*8-1:0] ev_tecc_syndrome;
  logic [NS-1:0] ev_ecc_valid;  // data channel
  logic [NS-1:0] ev_ecc_uncorr;
  logic [NS*2-1:0] ev_ecc_array;
  logic [NS*16-1:0] ev_ecc_loc;
  logic [NS-1:0] ev_ecc_line_valid;
  logic [NS*34-1:0] ev_ecc_line;
  logic [NS*8-1:0] ev_ecc_syndrome;
  logic [NS-1:0] ev_ecc_refetch;
  logic [NS-1:0] ev_refetch_err;
  logic [NS-1:0] ev_wb_err;
  logic [NS-1:0] ev_poison_ovf;
  logic [NS-1:0] ev_fill_loss;
  wire cfg_rekey_en;
  wire [15:0] cfg_reloc_period;
  wire [NP*8-1:0] cfg_part_weight;
  wire [NP*OCC_W-1:0] cfg_part_cap_slice;
  wire [NS-1:0] cfg_loss_clear;
  wire mnt_valid;
  wire [1:0] mnt_op;
  wire [1:0] mnt_scope;
  wire [3:0] mnt_part;
  wire [33:0] mnt_lo;
  wire [33:0] mnt_hi;
  wire irq;
  wire [31:0] build_prdata;
  wire build_pready;
  wire build_pslverr;
  wire [15:0] build_reloc_period;
  wire [NP*8-1:0] build_part_weight;
  wire [NP*OCC_W-1:0] build_part_cap_slice;
  wire build_rekey_en;
  wire [NS-1:0] build_loss_clear;
  wire build_mnt_valid;
  wire [1:0] build_mnt_op;
  wire [1:0] build_mnt_scope;
  wire [3:0] build_mnt_part;
  wire [33:0] build_mnt_lo;
  wire [33:0] build_mnt_hi;
  wire build_irq;
  wire dut_psel = apb_psel && target == 0;
  wire build_psel = apb_psel && target == 1;

  bslc_regs #(
      .BUILD      (P_BUILD),
      .ROWS       (P_ROWS),
      .MSHRS      (P_MSHRS),
      .WBTS       (P_WBTS),
      .RETRY_DEPTH(P_RETRY)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (dut_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .blk_init_done     (blk_init_done),
      .kc_epoch          (kc_epoch),
      .key_ready         (key_ready),
      .st_transition     (st_transition),
      .sl_reloc_ptr      (sl_reloc_ptr),
      .sl_loss           (sl_loss),
      .st_epoch_count    (st_epoch_count),
      .st_epoch_done     (st_epoch_done),
      .sl_mnt_done       (mnt_slice_done | {NS{mnt_done}}),
      .sl_mnt_wb_err     ({NS{mnt_wb_error}}),
      .ev_hit_valid      (ev_hit_valid),
      .ev_hit_part       (ev_hit_part),
      .ev_miss_valid     (ev_miss_valid),
      .ev_miss_part      (ev_miss_part),
      .occ               (occ),
      .ev_tecc_valid     (ev_tecc_valid),
      .ev_tecc_uncorr    (ev_tecc_uncorr),
      .ev_tecc_array     (ev_tecc_array),
      .ev_tecc_loc       (ev_tecc_loc),
      .ev_tecc_line_valid(ev_tecc_line_valid),
      .ev_tecc_line      (ev_tecc_line),
      .ev_tecc_syndrome  (ev_tecc_syndrome),
      .ev_decc_valid     (ev_ecc_valid),
      .ev_decc_uncorr    (ev_ecc_uncorr),
      .ev_decc_array     (ev_ecc_array),
      .ev_decc_loc       (ev_ecc_loc),
      .ev_decc_line_valid(ev_ecc_line_valid),
      .ev_decc_line      (ev_ecc_line),
      .ev_decc_syndrome  (ev_ecc_syndrome),
      .ev_decc_refetch   (ev_ecc_refetch),
      .ev_refetch_err    (ev_refetch_err),
      .ev_wb_err         (ev_wb_err),
      .ev_poison_ovf     (ev_poison_ovf),
      .ev_fill_loss      (ev_fill_loss),
      .cfg_rekey_en      (cfg_rekey_en),
      .cfg_reloc_period  (cfg_reloc_period),
      .cfg_part_weight   (cfg_part_weight),
      .cfg_part_cap_slice(cfg_part_cap_slice),
      .cfg_loss_clear    (cfg_loss_clear),
      .mnt_valid         (mnt_valid),
      .mnt_op            (mnt_op),
      .mnt_scope         (mnt_scope),
      .mnt_part          (mnt_part),
      .mnt_lo            (mnt_lo),
      .mnt_hi            (mnt_hi),
      .irq               (irq)
  );

  bslc_regs u_build (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (build_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_prdata        (build_prdata),
      .apb_pready        (build_pready),
      .apb_pslverr       (build_pslverr),
      .blk_init_done     (blk_init_done),
      .kc_epoch          (kc_epoch),
      .key_ready         (key_ready),
      .st_transition     (st_transition),
      .sl_reloc_ptr      (sl_reloc_ptr),
      .sl_loss           (sl_loss),
      .st_epoch_count    (st_epoch_count),
      .st_epoch_done     (st_epoch_done),
      .sl_mnt_done       (mnt_slice_done | {NS{mnt_done}}),
      .sl_mnt_wb_err     ({NS{mnt_wb_error}}),
      .ev_hit_valid      (ev_hit_valid),
      .ev_hit_part       (ev_hit_part),
      .ev_miss_valid     (ev_miss_valid),
      .ev_miss_part      (ev_miss_part),
      .occ               (occ),
      .ev_tecc_valid     (ev_tecc_valid),
      .ev_tecc_uncorr    (ev_tecc_uncorr),
      .ev_tecc_array     (ev_tecc_array),
      .ev_tecc_loc       (ev_tecc_loc),
      .ev_tecc_line_valid(ev_tecc_line_valid),
      .ev_tecc_line      (ev_tecc_line),
      .ev_tecc_syndrome  (ev_tecc_syndrome),
      .ev_decc_valid     (ev_ecc_valid),
      .ev_decc_uncorr    (ev_ecc_uncorr),
      .ev_decc_array     (ev_ecc_array),
      .ev_decc_loc       (ev_ecc_loc),
      .ev_decc_line_valid(ev_ecc_line_valid),
      .ev_decc_line      (ev_ecc_line),
      .ev_decc_syndrome  (ev_ecc_syndrome),
      .ev_decc_refetch   (ev_ecc_refetch),
      .ev_refetch_err    (ev_refetch_err),
      .ev_wb_err         (ev_wb_err),
      .ev_poison_ovf     (ev_poison_ovf),
      .ev_fill_loss      (ev_fill_loss),
      .cfg_rekey_en      (build_rekey_en),
      .cfg_reloc_period  (build_reloc_period),
      .cfg_part_weight   (build_part_weight),
      .cfg_part_cap_slice(build_part_cap_slice),
      .cfg_loss_clear    (build_loss_clear),
      .mnt_valid         (build_mnt_valid),
      .mnt_op            (build_mnt_op),
      .mnt_scope         (build_mnt_scope),
      .mnt_part          (build_mnt_part),
      .mnt_lo            (build_mnt_lo),
      .mnt_hi            (build_mnt_hi),
      .irq               (build_irq)
  );

  // ECC_LOC AND SYNDROME AS THE REGISTER SHOWS THEM
  // A slice sends a tag location as {bank, row} with a row_w-bit row, a data
  // location as {beat, entry} with the beat in bit 14, and a reverse-pointer
  // location as the entry in [13:0].
  function automatic logic [31:0] spec_loc(input logic [1:0] array, input logic [15:0] loc,
                                           input int row_w);
    logic [9:0] row;
    logic [4:0] bank;
    row  = 10'(loc & ((16'h1 << row_w) - 16'h1));
    bank = 5'(loc >> row_w);
    case (array)
      2'd0: return {17'd0, bank, row};
      2'd1: return {17'd0, loc[14], loc[13:0]};
      2'd2: return {18'd0, loc[13:0]};
      default: return 32'd0;
    endcase
  endfunction

  // ECC_INFO from its fields
  function automatic logic [31:0] ecc_info(input logic [7:0] syndrome, input logic overflow,
                                           input logic line_valid, input logic [1:0] slice,
                                           input logic [1:0] array, input logic uncorr);
    return {16'd0, syndrome, overflow, line_valid, slice, array, uncorr, 1'b1};
  endfunction

  function automatic logic [7:0] spec_syndrome(input logic [1:0] array, input logic [7:0] syn);
    case (array)
      2'd0: return {1'b0, syn[6:0]};
      2'd1: return syn;
      2'd2: return {2'b00, syn[5:0]};
      default: return 8'd0;
    endcase
  endfunction

  // REFERENCE TABLE
  reg_entry_t table_regs[$];

  function automatic void add(string name, logic [11:0] addr, access_t access,
                              logic [31:0] reset_value, logic [31:0] write_mask);
    reg_entry_t e;
    e.name = name;
    e.addr = addr;
    e.access = access;
    e.reset_value = reset_value;
    e.write_mask = write_mask;
    table_regs.push_back(e);
  endfunction

  function automatic logic [31:0] build_value();
    return (32'(P_RETRY) << 24) | (32'(P_WBTS) << 16) | (32'(P_MSHRS) << 8) |
        (32'($clog2(P_ROWS)) << 4) | 32'(P_BUILD);
  endfunction

  function automatic void build_table();
    add("ID", 12'h000, RO, 32'h42534C43, 32'h0);
    add("BUILD", 12'h004, RO, build_value(), 32'h0);
    add("CTRL", 12'h008, RW, 32'h0, 32'h0000_0001);
    add("STATUS", 12'h00C, RO, 32'h0, 32'h0);
    add("RELOC_PERIOD", 12'h010, RW, 32'd64, 32'h0000_FFFF);
    add("RELOC_PTR", 12'h014, RO, 32'h0, 32'h0);
    add("EPOCH_COUNT", 12'h018, RO, 32'h0, 32'h0);
    add("LOSS", 12'h01C, W1C, 32'h0, 32'h0);
    add("IRQ_STATUS", 12'h020, W1C, 32'h0, 32'h0);
    add("IRQ_ENABLE", 12'h024, RW, 32'h0, 32'h0000_007F);
    add("MNT_CTRL", 12'h030, RW, 32'h0, 32'h0000_0F1E);
    add("MNT_STATUS", 12'h034, RO, 32'h0, 32'h0);
    add("MNT_LO_L", 12'h038, RW, 32'h0, 32'hFFFF_FFC0);
    add("MNT_LO_H", 12'h03C, RW, 32'h0, 32'h0000_00FF);
    add("MNT_HI_L", 12'h040, RW, 32'h0, 32'hFFFF_FFC0);
    add("MNT_HI_H", 12'h044, RW, 32'h0, 32'h0000_00FF);
    add("ECC_CORR", 12'h050, RO, 32'h0, 32'h0);
    add("ECC_UNCORR", 12'h054, RO, 32'h0, 32'h0);
    add("ECC_INFO", 12'h058, CLR, 32'h0, 32'h0);
    add("ECC_LOC", 12'h05C, RO, 32'h0, 32'h0);
    add("ECC_ADDR_L", 12'h060, RO, 32'h0, 32'h0);
    add("ECC_ADDR_H", 12'h064, RO, 32'h0, 32'h0);
    for (int p = 0; p < NP; p++) begin
      add($sformatf("PART_WEIGHT%0d", p), 12'h100 + 12'(4 * p), RW, 32'd1, 32'h0000_00FF);
      add($sformatf("PART_CAP%0d", p), 12'h140 + 12'(4 * p), RW, 32'd65536, 32'h0001_FFFF);
      add($sformatf("PART_HIT%0d", p), 12'h200 + 12'(16 * p), RO, 32'h0, 32'h0);
      add($sformatf("PART_MISS%0d", p), 12'h204 + 12'(16 * p), RO, 32'h0, 32'h0);
      add($sformatf("PART_OCC%0d", p), 12'h208 + 12'(16 * p), RO, 32'h0, 32'h0);
    end
  endfunction

  function automatic int find(logic [11:0] addr);
    foreach (table_regs[i]) if (table_regs[i].addr == addr) return i;
    return -1;
  endfunction

  // APB MASTER
  function automatic logic sel_pready();
    return (target == 0) ? apb_pready : build_pready;
  endfunction

  bit apb_chain;  // the next setup phase follows this access phase at once
  bit apb_held;  // the last transfer left PSEL high for the next setup phase

  task automatic apb_xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    if (!apb_held) @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= write ? wdata : 32'h0;
    apb_pstrb <= write ? strb : 4'h0;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(negedge clk);
    // The unit has no wait states outside reset.
    if (sel_pready() !== 1'b1 && rst_n) begin
      $error("PREADY low at %h", addr);
      errors++;
    end
    while (sel_pready() !== 1'b1) @(negedge clk);
    rdata = (target == 0) ? apb_prdata : build_prdata;
    err   = (target == 0) ? apb_pslverr : build_pslverr;
    @(posedge clk);
    apb_held = apb_chain;
    if (!apb_chain) apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic expect_err = 1'b0,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic err;
    apb_xfer(1'b1, addr, data, strb, unused, err);
    if (err !== expect_err) begin
      $error("write %h: PSLVERR %b, expected %b", addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data,
                    input logic expect_err = 1'b0);
    logic err;
    apb_xfer(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err !== expect_err) begin
      $error("read %h: PSLVERR %b, expected %b", addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic expect_rd(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] got;
    rd(addr, got);
    if (got !== want) begin
      $error("%s: %h reads %h, expected %h", what, addr, got, want);
      errors++;
    end
  endtask

  // EVENT DRIVERS
  task automatic pulse_events(input logic [NS-1:0] hit_v, input logic [NS*4-1:0] hit_p,
                              input logic [NS-1:0] miss_v, input logic [NS*4-1:0] miss_p);
    @(posedge clk);
    ev_hit_valid  <= hit_v;
    ev_hit_part   <= hit_p;
    ev_miss_valid <= miss_v;
    ev_miss_part  <= miss_p;
    @(posedge clk);
    ev_hit_valid  <= '0;
    ev_miss_valid <= '0;
  endtask

  task automatic pulse_ecc(input logic [NS-1:0] valid, input logic [NS-1:0] uncorr,
                           input logic [NS*2-1:0] array, input logic [NS*16-1:0] loc,
                           input logic [NS-1:0] line_valid, input logic [NS*34-1:0] line,
                           input logic [NS*8-1:0] syndrome);
    @(posedge clk);
    ev_ecc_valid      <= valid;
    ev_ecc_uncorr     <= uncorr;
    ev_ecc_array      <= array;
    ev_ecc_loc        <= loc;
    ev_ecc_line_valid <= line_valid;
    ev_ecc_line       <= line;
    ev_ecc_syndrome   <= syndrome;
    @(posedge clk);
    ev_ecc_valid <= '0;
  endtask

  task automatic settle();
    repeat (4) @(posedge clk);
  endtask

  // TESTS
  task automatic test_reset_values();
    foreach (table_regs[i])
      expect_rd(table_regs[i].addr, table_regs[i].reset_value, {"reset ", table_regs[i].name});
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[$] = '{
        12'h028,
        12'h02C,
        12'h048,
        12'h04C,
        12'h068,
        12'h0FC,
        12'h180,
        12'h1FC,
        12'h20C,
        12'h2FC,
        12'h300,
        12'h400,
        12'hFFC,
        12'h002,
        12'h009,
        12'h101,
        12'h203
    };
    logic [31:0] data;
    foreach (holes[i]) begin
      rd(holes[i], data, 1'b1);
      wr(holes[i], $urandom(), 1'b1);
    end
    // unaligned addresses inside mapped registers are refused too
    foreach (table_regs[i]) begin
      rd(table_regs[i].addr | 12'h1, data, 1'b1);
    end
    // nothing changed
    test_reset_values();
  endtask

  task automatic test_read_only();
    foreach (table_regs[i]) begin
      if (table_regs[i].access == RO) begin
        wr(table_regs[i].addr, 32'hFFFF_FFFF, 1'b1);
      end
    end
    test_reset_values();
  endtask

  task automatic test_read_write();
    logic [31:0] value[$];
    foreach (table_regs[i]) begin
      logic [31:0] v;
      v = $urandom();
      // START is covered by the maintenance test
      if (table_regs[i].addr == 12'h030) v[0] = 1'b0;
      value.push_back(v);
      if (table_regs[i].access == RW) wr(table_regs[i].addr, v);
    end
    foreach (table_regs[i]) begin
      if (table_regs[i].access == RW) begin
        expect_rd(table_regs[i].addr, value[i] & table_regs[i].write_mask, {
                  "write ", table_regs[i].name});
      end
    end

    // byte strobes: only the strobed bytes change
    foreach (table_regs[i]) begin
      if (table_regs[i].access == RW) begin
        logic [31:0] old_value;
        logic [31:0] new_value;
        logic [ 3:0] strb;
        logic [31:0] bytes;
        old_value = value[i] & table_regs[i].write_mask;
        new_value = $urandom();
        if (table_regs[i].addr == 12'h030) new_value[0] = 1'b0;
        strb  = 4'($urandom());
        bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        wr(table_regs[i].addr, new_value, 1'b0, strb);
        expect_rd(table_regs[i].addr,
                  ((old_value & ~bytes) | (new_value & bytes)) & table_regs[i].write_mask, {
                  "strobe ", table_regs[i].name});
      end
    end
  endtask

  // BACK-TO-BACK TRANSFERS
  task automatic b2b_xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [31:0] want, input logic want_err, input string what);
    logic [31:0] data;
    logic err;
    apb_xfer(write, addr, wdata, write ? 4'hF : 4'h0, data, err);
    if (data !== want || err !== want_err) begin
      $error("%s: %h returns %h with PSLVERR %b, expected %h with %b", what, addr, data, err, want,
             want_err);
      errors++;
    end
  endtask

  task automatic test_back_to_back();
    logic [31:0] value[$];
    int rw[$];
    foreach (table_regs[i]) begin
      // START is covered by the maintenance test
      if (table_regs[i].access == RW && table_regs[i].addr != 12'h030) rw.push_back(i);
    end
    apb_chain = 1'b1;

    // each write followed at once by a read of the same register
    foreach (rw[k]) begin
      logic [31:0] v;
      v = $urandom();
      value.push_back(v);
      b2b_xfer(1'b1, table_regs[rw[k]].addr, v, 32'h0, 1'b0, {"chained write ",
               table_regs[rw[k]].name});
      b2b_xfer(1'b0, table_regs[rw[k]].addr, 32'h0, v & table_regs[rw[k]].write_mask, 1'b0, {
               "read after chained write ", table_regs[rw[k]].name});
    end

    // refused accesses in the chain
    b2b_xfer(1'b1, 12'h000, 32'hFFFF_FFFF, 32'h0, 1'b1, "chained write of ID");
    b2b_xfer(1'b0, 12'h009, 32'h0, 32'h0, 1'b1, "chained unaligned read");
    b2b_xfer(1'b1, 12'h009, 32'hFFFF_FFFF, 32'h0, 1'b1, "chained unaligned write");
    b2b_xfer(1'b0, 12'h000, 32'h0, 32'h42534C43, 1'b0, "chained read of ID");

    // reads in reverse order, the last one closing the chain
    for (int k = rw.size() - 1; k >= 0; k--) begin
      if (k == 0) apb_chain = 1'b0;
      b2b_xfer(1'b0, table_regs[rw[k]].addr, 32'h0, value[k] & table_regs[rw[k]].write_mask, 1'b0,
               {"chained read ", table_regs[rw[k]].name});
    end
  endtask

  task automatic test_config_outputs();
    logic [31:0] data;
    for (int p = 0; p < NP; p++) begin
      wr(12'h100 + 12'(4 * p), 32'(p * 7 + 3));
      wr(12'h140 + 12'(4 * p), 32'(p * 4099 + 5));
    end
    wr(12'h008, 32'h1);
    wr(12'h010, 32'h1234);
    settle();
    for (int p = 0; p < NP; p++) begin
      if (cfg_part_weight[p*8+:8] !== 8'(p * 7 + 3)) begin
        $error("cfg_part_weight[%0d] = %0d", p, cfg_part_weight[p*8+:8]);
        errors++;
      end
      if (cfg_part_cap_slice[p*OCC_W+:OCC_W] !== 15'((p * 4099 + 5) >> 2)) begin
        $error("cfg_part_cap_slice[%0d] = %0d, expected %0d", p,
               cfg_part_cap_slice[p*OCC_W+:OCC_W], (p * 4099 + 5) >> 2);
        errors++;
      end
    end
    // the largest cap still fits a slice share
    wr(12'h140, 32'h1_FFFF);
    settle();
    if (cfg_part_cap_slice[OCC_W-1:0] !== 15'h7FFF) begin
      $error("cap 0x1FFFF gives slice share %h", cfg_part_cap_slice[OCC_W-1:0]);
      errors++;
    end
    wr(12'h140, 32'd65536);
    settle();
    if (cfg_part_cap_slice[OCC_W-1:0] !== 15'd16384) begin
      $error("cap 65536 gives slice share %0d", cfg_part_cap_slice[OCC_W-1:0]);
      errors++;
    end
    if (cfg_rekey_en !== 1'b1 || cfg_reloc_period !== 16'h1234) begin
      $error("CTRL or RELOC_PERIOD not driven to the slices");
      errors++;
    end
    // a relocation period of 0 is used as 1 and still reads 0
    wr(12'h010, 32'h0);
    settle();
    expect_rd(12'h010, 32'h0, "RELOC_PERIOD 0");
    if (cfg_reloc_period !== 16'd1) begin
      $error("RELOC_PERIOD 0 sends %0d to the slices", cfg_reloc_period);
      errors++;
    end
    wr(12'h010, 32'h1);
    settle();
    if (cfg_reloc_period !== 16'd1) begin
      $error("RELOC_PERIOD 1 sends %0d to the slices", cfg_reloc_period);
      errors++;
    end
  endtask

  function automatic logic [10:0] lowest_ptr(input logic [NS*11-1:0] ptrs);
    logic [10:0] low;
    low = ptrs[10:0];
    for (int s = 1; s < NS; s++) if (ptrs[s*11+:11] < low) low = ptrs[s*11+:11];
    return low;
  endfunction

  task automatic test_status();
    for (int n = 0; n < 40; n++) begin
      logic [31:0] want;
      @(posedge clk);
      blk_init_done  <= $urandom_range(1);
      kc_epoch       <= $urandom_range(1);
      key_ready      <= $urandom_range(1);
      st_transition  <= $urandom_range(1);
      for (int s = 0; s < NS; s++) sl_reloc_ptr[s*11+:11] <= 11'($urandom_range(P_ROWS));
      st_epoch_count <= $urandom();
      @(posedge clk);
      want = {27'd0, key_ready, 1'b0, st_transition, kc_epoch, blk_init_done};
      expect_rd(12'h00C, want, "STATUS");
      // the lowest pointer shows only during a transition
      expect_rd(12'h014, st_transition ? {21'd0, lowest_ptr(sl_reloc_ptr)} : 32'h0, "RELOC_PTR");
      expect_rd(12'h018, st_epoch_count, "EPOCH_COUNT");
      expect_rd(12'h034, 32'h0, "MNT_STATUS idle");
    end
    // each slice in turn holds the lowest pointer
    @(posedge clk);
    st_transition <= 1'b1;
    for (int s = 0; s < NS; s++) begin
      @(posedge clk);
      sl_reloc_ptr <= {NS{11'h7FF}};
      sl_reloc_ptr[s*11+:11] <= 11'(s + 1);
      @(posedge clk);
      expect_rd(12'h014, 32'(s + 1), $sformatf("RELOC_PTR held by slice %0d", s));
    end
    @(posedge clk);
    sl_reloc_ptr <= {NS{11'h7FF}};
    @(posedge clk);
    expect_rd(12'h014, 32'h7FF, "RELOC_PTR at the top of its field");
    @(posedge clk);
    st_transition <= 1'b0;
    @(posedge clk);
    expect_rd(12'h014, 32'h0, "RELOC_PTR outside a transition");
    @(posedge clk);
    sl_reloc_ptr <= '0;
  endtask

  // MNT_STATUS bits as the register shows them
  function automatic logic [31:0] mnt_status(input logic busy, input logic done,
                                             input logic rejected, input logic wb_error,
                                             input logic [3:0] slice_done);
    return {24'd0, slice_done, wb_error, rejected, done, busy};
  endfunction

  // Writes MNT_CTRL and counts the maintenance requests that follow.
  task automatic mnt_write(input logic [31:0] value, output int requests, output logic [1:0] op,
                           output logic [1:0] scope, output logic [3:0] part);
    requests = 0;
    op = 'x;
    scope = 'x;
    part = 'x;
    fork
      wr(12'h030, value);
      repeat (6) begin
        @(posedge clk);
        if ((target == 0) ? mnt_valid : build_mnt_valid) begin
          requests++;
          op    = (target == 0) ? mnt_op : build_mnt_op;
          scope = (target == 0) ? mnt_scope : build_mnt_scope;
          part  = (target == 0) ? mnt_part : build_mnt_part;
        end
      end
    join
  endtask

  task automatic pulse_mnt_done();
    @(posedge clk);
    mnt_done <= 1'b1;
    @(posedge clk);
    mnt_done <= 1'b0;
    settle();
  endtask

  task automatic test_maintenance();
    int n;
    logic [1:0] op;
    logic [1:0] scope;
    logic [3:0] part;
    wr(12'h038, 32'hDEAD_BEEF);
    wr(12'h03C, 32'h0000_00A5);
    wr(12'h040, 32'h1234_5678);
    wr(12'h044, 32'h0000_005A);
    settle();
    if (mnt_lo !== {8'hA5, 26'(32'hDEAD_BEEF >> 6)} || mnt_hi !== {8'h5A, 26'(32'h1234_5678 >> 6)}) begin
      $error("maintenance range %h..%h", mnt_lo, mnt_hi);
      errors++;
    end
    wr(12'h020, 32'h7F);

    // accepted start: clean-invalidate, whole cache, partition 11
    mnt_write(32'h0000_0B17, n, op, scope, part);
    if (n != 1 || op !== 2'd3 || scope !== 2'd2 || part !== 4'd11) begin
      $error("accepted START gave %0d requests, fields %0d %0d %0d", n, op, scope, part);
      errors++;
    end
    expect_rd(12'h030, 32'h0000_0B16, "MNT_CTRL after START");
    expect_rd(12'h034, mnt_status(1, 0, 0, 0, 4'h0), "MNT_STATUS busy");
    expect_rd(12'h00C, {27'd0, key_ready, 1'b1, st_transition, kc_epoch, blk_init_done},
              "STATUS.MNT_BUSY");

    // a start while one runs is refused and leaves MNT_CTRL alone
    mnt_write(32'h0000_0203, n, op, scope, part);
    if (n != 0) begin
      $error("START while busy gave a request");
      errors++;
    end
    expect_rd(12'h030, 32'h0000_0B16, "MNT_CTRL after a refused START");
    expect_rd(12'h034, mnt_status(1, 0, 1, 0, 4'h0), "MNT_STATUS refused while busy");

    // slice completion and a clean error collect while busy
    @(posedge clk);
    mnt_slice_done <= 4'b0101;
    @(posedge clk);
    mnt_slice_done <= 4'b0000;
    mnt_wb_error   <= 1'b1;
    @(posedge clk);
    mnt_wb_error   <= 1'b0;
    mnt_slice_done <= 4'b1000;
    @(posedge clk);
    mnt_slice_done <= 4'b0000;
    settle();
    expect_rd(12'h034, mnt_status(1, 0, 1, 1, 4'b1101), "MNT_STATUS slices and error");
    expect_rd(12'h020, 32'h0, "IRQ_STATUS before completion");

    // completion drops BUSY, sets DONE and the interrupt bit
    @(posedge clk);
    mnt_slice_done <= 4'b0010;
    @(posedge clk);
    mnt_slice_done <= 4'b0000;
    pulse_mnt_done();
    expect_rd(12'h034, mnt_status(0, 1, 1, 1, 4'hF), "MNT_STATUS done");
    expect_rd(12'h00C, {27'd0, key_ready, 1'b0, st_transition, kc_epoch, blk_init_done},
              "STATUS after completion");
    expect_rd(12'h020, 32'h1 << 2, "IRQ_STATUS maintenance done");
    wr(12'h020, 32'h4);

    // an accepted start clears the results of the last one
    mnt_write(32'h0000_0003, n, op, scope, part);
    if (n != 1 || op !== 2'd1 || scope !== 2'd0 || part !== 4'd0) begin
      $error("second START gave %0d requests, fields %0d %0d %0d", n, op, scope, part);
      errors++;
    end
    expect_rd(12'h034, mnt_status(1, 0, 0, 0, 4'h0), "MNT_STATUS after a new START");
    pulse_mnt_done();
    expect_rd(12'h034, mnt_status(0, 1, 0, 0, 4'hF), "MNT_STATUS second done");

    // OP 0 and SCOPE 3 are refused and keep DONE
    mnt_write(32'h0000_0A11, n, op, scope, part);
    if (n != 0) begin
      $error("START with OP 0 gave a request");
      errors++;
    end
    expect_rd(12'h030, 32'h0000_0002, "MNT_CTRL after OP 0");
    expect_rd(12'h034, mnt_status(0, 1, 1, 0, 4'hF), "MNT_STATUS after OP 0");
    mnt_write(32'h0000_051D, n, op, scope, part);
    if (n != 0) begin
      $error("START with SCOPE 3 gave a request");
      errors++;
    end
    expect_rd(12'h030, 32'h0000_0002, "MNT_CTRL after SCOPE 3");
    expect_rd(12'h034, mnt_status(0, 1, 1, 0, 4'hF), "MNT_STATUS after SCOPE 3");

    // a write without START stores the fields and keeps the status
    mnt_write(32'h0000_FF1C, n, op, scope, part);
    if (n != 0) begin
      $error("MNT_CTRL write without START gave a request");
      errors++;
    end
    expect_rd(12'h030, 32'h0000_0F1C, "MNT_CTRL without START");
    expect_rd(12'h034, mnt_status(0, 1, 1, 0, 4'hF), "MNT_STATUS without START");

    // engine reports while idle change nothing
    wr(12'h020, 32'h7F);
    @(posedge clk);
    mnt_slice_done <= 4'hF;
    mnt_wb_error   <= 1'b1;
    @(posedge clk);
    mnt_slice_done <= 4'h0;
    mnt_wb_error   <= 1'b0;
    pulse_mnt_done();
    expect_rd(12'h034, mnt_status(0, 1, 1, 0, 4'hF), "MNT_STATUS after idle reports");
    expect_rd(12'h020, 32'h0, "IRQ_STATUS after an idle done");

    // every OP and SCOPE from idle
    for (int value = 0; value < 16; value++) begin
      logic [1:0] want_op;
      logic [1:0] want_scope;
      logic accept;
      want_op = 2'(value);
      want_scope = 2'(value >> 2);
      accept = (want_op != 2'd0) && (want_scope != 2'd3);
      mnt_write({27'd0, want_scope, want_op, 1'b1}, n, op, scope, part);
      if (n != int'(accept) || (accept && (op !== want_op || scope !== want_scope))) begin
        $error("OP %0d SCOPE %0d gave %0d requests", want_op, want_scope, n);
        errors++;
      end
      expect_rd(12'h034, accept ? mnt_status(1, 0, 0, 0, 4'h0) : mnt_status(0, 1, 1, 0, 4'hF),
                $sformatf("MNT_STATUS for OP %0d SCOPE %0d", want_op, want_scope));
      if (accept) begin
        pulse_mnt_done();
        // leave REJECTED set again so each case starts from the same status
        mnt_write(32'h0000_0001, n, op, scope, part);
      end
    end
    wr(12'h030, 32'h0);
    wr(12'h020, 32'h7F);
  endtask

  // The shipped build with default parameters.
  task automatic test_build();
    target = 1;
    expect_rd(12'h004, BUILD_DEFAULT_VALUE, "BUILD of the full-size skewed build");
    expect_rd(12'h034, 32'h0, "build MNT_STATUS reset");
    wr(12'h030, 32'h0000_0B16);
    expect_rd(12'h030, 32'h0000_0B16, "build MNT_CTRL fields without START");
    expect_rd(12'h034, 32'h0, "build MNT_STATUS after a write without START");

    // a relocation period of 0 is used as 1 and still reads 0
    wr(12'h010, 32'h0);
    settle();
    expect_rd(12'h010, 32'h0, "build RELOC_PERIOD 0");
    if (build_reloc_period !== 16'd1) begin
      $error("build RELOC_PERIOD 0 sends %0d", build_reloc_period);
      errors++;
    end
    wr(12'h010, 32'd64);

    // tag location at full size
    wr(12'h058, 32'h0);
    pulse_ecc(4'b0001, 4'b0000, 8'b00, {48'd0, 16'((9 << BUILD_ROW_W) | 10'h3FF)}, 4'b0001,
              136'h1_2345_6789, {24'd0, 8'hFF});
    settle();
    expect_rd(12'h05C, (32'd9 << 10) | 32'h3FF, "build ECC_LOC tag");
    expect_rd(12'h058, ecc_info(8'h7F, 1'b0, 1'b1, 2'd0, 2'd0, 1'b0), "build ECC_INFO tag");
    wr(12'h058, 32'h0);
    target = 0;
  endtask

  // Each bit of IRQ_STATUS from one of its sources. Variants name the source
  // where a bit has several.
  task automatic raise_irq(input int bit_index, input int variant = 0);
    int s;
    s = $urandom_range(NS - 1);
    // completion counts only for an accepted operation
    if (bit_index == 2) wr(12'h030, 32'h0000_0003);
    @(posedge clk);
    case (bit_index)
      0: begin
        case (variant)
          0: begin
            ev_ecc_valid[s]  <= 1'b1;
            ev_ecc_uncorr[s] <= 1'b1;
          end
          1: begin
            ev_tecc_valid[s]  <= 1'b1;
            ev_tecc_uncorr[s] <= 1'b1;
          end
          2: ev_refetch_err[s] <= 1'b1;
          default: sl_loss[s] <= 1'b1;
        endcase
      end
      1: ev_wb_err[s] <= 1'b1;
      2: mnt_done <= 1'b1;
      3: ev_poison_ovf[s] <= 1'b1;
      4: ev_fill_loss[s] <= 1'b1;
      5: begin
        case (variant)
          0: ev_ecc_valid[s] <= 1'b1;
          1: ev_tecc_valid[s] <= 1'b1;
          default: begin
            ev_ecc_valid[s]   <= 1'b1;
            ev_ecc_uncorr[s]  <= 1'b1;
            ev_ecc_refetch[s] <= 1'b1;
          end
        endcase
      end
      6: st_epoch_done <= 1'b1;
      default: ;
    endcase
    @(posedge clk);
    ev_ecc_valid   <= '0;
    ev_ecc_uncorr  <= '0;
    ev_ecc_refetch <= '0;
    ev_tecc_valid  <= '0;
    ev_tecc_uncorr <= '0;
    ev_refetch_err <= '0;
    ev_wb_err      <= '0;
    mnt_done       <= 1'b0;
    ev_poison_ovf  <= '0;
    ev_fill_loss   <= '0;
    st_epoch_done  <= 1'b0;
  endtask

  // The flag falls without touching the interrupt.
  task automatic drop_loss();
    @(posedge clk);
    sl_loss <= '0;
    settle();
  endtask

  task automatic test_interrupts();
    logic [6:0] enable;
    wr(12'h058, 32'h0);
    wr(12'h024, 32'h0);
    for (int n = 0; n < 12; n++) begin
      int b;
      int variant;
      b = (n < 4) ? 0 : (n < 8) ? n - 3 : (n < 11) ? 5 : 6;
      variant = (n < 4) ? n : (n >= 8 && n < 11) ? n - 8 : 0;
      raise_irq(b, variant);
      settle();
      expect_rd(12'h020, 32'h1 << b, $sformatf("IRQ_STATUS bit %0d from source %0d", b, variant));
      if (irq !== 1'b0) begin
        $error("irq with every source disabled");
        errors++;
      end
      wr(12'h024, 32'h1 << b);
      settle();
      if (irq !== 1'b1) begin
        $error("irq low with bit %0d set and enabled", b);
        errors++;
      end
      wr(12'h024, ~(32'h1 << b));
      settle();
      if (irq !== 1'b0) begin
        $error("irq high with only bit %0d set, which is masked", b);
        errors++;
      end
      wr(12'h020, 32'h1 << b);
      expect_rd(12'h020, 32'h0, "IRQ_STATUS after W1C");
      settle();
      if (irq !== 1'b0) begin
        $error("irq high after the W1C of bit %0d", b);
        errors++;
      end
      wr(12'h024, 32'h0);
      if (b == 0 && variant == 3) drop_loss();
    end

    // the epoch-done pulse shows in the status in the cycle after it
    @(posedge clk);
    st_epoch_done <= 1'b1;
    @(posedge clk);
    st_epoch_done <= 1'b0;
    @(negedge clk);
    if (u_dut.u_irq.irq_status_q !== 7'h40) begin
      $error("IRQ_STATUS %h in the cycle after the epoch-done pulse", u_dut.u_irq.irq_status_q);
      errors++;
    end
    wr(12'h020, 32'h40);

    // W1C clears only the ones written
    for (int b = 0; b < 7; b++) raise_irq(b);
    settle();
    expect_rd(12'h020, 32'h7F, "IRQ_STATUS all set");
    wr(12'h020, 32'h55);
    expect_rd(12'h020, 32'h2A, "IRQ_STATUS after partial W1C");
    // a W1C with the byte strobe off clears nothing
    wr(12'h020, 32'hFF, 1'b0, 4'b1110);
    expect_rd(12'h020, 32'h2A, "IRQ_STATUS after unstrobed W1C");
    enable = 7'h08;
    wr(12'h024, 32'(enable));
    settle();
    if (irq !== 1'b1) begin
      $error("irq low with WB_ERR set and enabled");
      errors++;
    end
    wr(12'h020, 32'h7F);
    settle();
    if (irq !== 1'b0) begin
      $error("irq stays high after every bit is cleared");
      errors++;
    end

    // an event that arrives in the cycle of its clear keeps the bit set
    raise_irq(1);
    settle();
    fork
      wr(12'h020, 32'h2);
      begin
        @(posedge clk);  // setup phase starts at this edge
        ev_wb_err <= 4'b0001;
        @(posedge clk);
        ev_wb_err <= '0;
      end
    join
    settle();
    expect_rd(12'h020, 32'h2, "IRQ_STATUS event during clear");
    wr(12'h020, 32'h7F);
    wr(12'h024, 32'h0);
  endtask

  task automatic test_counters();
    longint hits[NP];
    longint misses[NP];
    int occ_sum[NP];
    for (int p = 0; p < NP; p++) begin
      hits[p]   = 0;
      misses[p] = 0;
    end
    for (int n = 0; n < 400; n++) begin
      logic [  NS-1:0] hv;
      logic [  NS-1:0] mv;
      logic [NS*4-1:0] hp;
      logic [NS*4-1:0] mp;
      hv = 4'($urandom());
      mv = 4'($urandom());
      // often crowd every slice onto one partition to exercise the adders
      hp = (n % 3 == 0) ? {4{4'(n)}} : 16'($urandom());
      mp = (n % 5 == 0) ? {4{4'(n + 1)}} : 16'($urandom());
      for (int s = 0; s < NS; s++) begin
        if (hv[s]) hits[hp[s*4+:4]]++;
        if (mv[s]) misses[mp[s*4+:4]]++;
      end
      @(posedge clk);
      ev_hit_valid  <= hv;
      ev_hit_part   <= hp;
      ev_miss_valid <= mv;
      ev_miss_part  <= mp;
    end
    @(posedge clk);
    ev_hit_valid  <= '0;
    ev_miss_valid <= '0;
    for (int p = 0; p < NP; p++) occ_sum[p] = 0;
    for (int s = 0; s < NS; s++) begin
      for (int p = 0; p < NP; p++) begin
        int v;
        v = (p == 5) ? 16384 : $urandom_range(16384);
        occ[(s*NP+p)*OCC_W+:OCC_W] = 15'(v);
        occ_sum[p] += v;
      end
    end
    settle();
    for (int p = 0; p < NP; p++) begin
      expect_rd(12'h200 + 12'(16 * p), 32'(hits[p]), $sformatf("PART_HIT%0d", p));
      expect_rd(12'h204 + 12'(16 * p), 32'(misses[p]), $sformatf("PART_MISS%0d", p));
      expect_rd(12'h208 + 12'(16 * p), 32'(occ_sum[p]), $sformatf("PART_OCC%0d", p));
    end

    // 32-bit wrap, from a counter value placed near the top
    @(posedge clk);
    u_dut.u_cnt.cnt_hit_q[3]  = 32'hFFFF_FFFE;
    u_dut.u_cnt.cnt_miss_q[9] = 32'hFFFF_FFFF;
    pulse_events(4'b1111, {4{4'd3}}, 4'b0011, {4{4'd9}});
    settle();
    expect_rd(12'h230, 32'h2, "PART_HIT3 wrap");
    expect_rd(12'h294, 32'h1, "PART_MISS9 wrap");
  endtask

  task automatic test_ecc_log();
    logic [NS*34-1:0] lines;
    logic [NS*16-1:0] locs;
    logic [ NS*8-1:0] syns;
    logic [ NS*2-1:0] arrays;
    for (int s = 0; s < NS; s++) begin
      lines[s*34+:34] = {2'($urandom()), $urandom()};
      locs[s*16+:16]  = 16'($urandom());
      syns[s*8+:8]    = 8'($urandom());
      arrays[s*2+:2]  = 2'(s % 3);
    end
    wr(12'h058, 32'h0);
    expect_rd(12'h058, 32'h0, "ECC_INFO cleared");

    // first error: slice 2, uncorrectable, reverse-pointer array, with a line address
    pulse_ecc(4'b0100, 4'b0100, arrays, locs, 4'b0100, lines, syns);
    settle();
    expect_rd(12'h054, 32'd1, "ECC_UNCORR one");
    expect_rd(12'h050, 32'd0, "ECC_CORR none");
    expect_rd(12'h058, ecc_info(
              spec_syndrome(arrays[2*2+:2], syns[2*8+:8]), 1'b0, 1'b1, 2'd2, arrays[2*2+:2], 1'b1),
              "ECC_INFO first");
    expect_rd(12'h05C, spec_loc(arrays[2*2+:2], locs[2*16+:16], P_ROW_W), "ECC_LOC first");
    expect_rd(12'h060, {lines[2*34+:26], 6'd0}, "ECC_ADDR_L first");
    expect_rd(12'h064, {24'd0, lines[2*34+26+:8]}, "ECC_ADDR_H first");

    // a second error keeps the capture and sets overflow
    pulse_ecc(4'b0001, 4'b0000, arrays, locs, 4'b0000, lines, syns);
    settle();
    expect_rd(12'h050, 32'd1, "ECC_CORR one");
    expect_rd(12'h058, ecc_info(
              spec_syndrome(arrays[2*2+:2], syns[2*8+:8]), 1'b1, 1'b1, 2'd2, arrays[2*2+:2], 1'b1),
              "ECC_INFO overflow");

    // any write clears the log and both counts
    wr(12'h058, 32'h0, 1'b0, 4'h0);
    foreach (table_regs[i]) begin
      if (table_regs[i].addr >= 12'h050 && table_regs[i].addr <= 12'h064) begin
        expect_rd(table_regs[i].addr, 32'h0, {"cleared ", table_regs[i].name});
      end
    end

    // several slices at once: the uncorrectable one is captured, overflow set, all counted
    pulse_ecc(4'b1011, 4'b1000, arrays, locs, 4'b0000, lines, syns);
    settle();
    expect_rd(12'h050, 32'd2, "ECC_CORR three slices");
    expect_rd(12'h054, 32'd1, "ECC_UNCORR three slices");
    expect_rd(12'h058, ecc_info(
              spec_syndrome(arrays[3*2+:2], syns[3*8+:8]), 1'b1, 1'b0, 2'd3, arrays[3*2+:2], 1'b1),
              "ECC_INFO three slices");
    expect_rd(12'h05C, spec_loc(arrays[3*2+:2], locs[3*16+:16], P_ROW_W), "ECC_LOC three slices");
    expect_rd(12'h060, 32'h0, "ECC_ADDR_L without a line");
    wr(12'h058, 32'h0);

    // several correctable ones: the lowest slice is captured
    pulse_ecc(4'b1010, 4'b0000, arrays, locs, 4'b0010, lines, syns);
    settle();
    expect_rd(12'h050, 32'd2, "ECC_CORR two slices");
    expect_rd(12'h058, ecc_info(
              spec_syndrome(arrays[1*2+:2], syns[1*8+:8]), 1'b1, 1'b1, 2'd1, arrays[1*2+:2], 1'b0),
              "ECC_INFO two slices");
    expect_rd(12'h060, {lines[1*34+:26], 6'd0}, "ECC_ADDR_L two slices");
    wr(12'h058, 32'h0);

    // seven errors at once, then more before the clear
    pulse_ecc(4'b1011, 4'b1011, arrays, locs, 4'b0000, lines, syns);
    pulse_ecc(4'b1111, 4'b0000, arrays, locs, 4'b0000, lines, syns);
    settle();
    expect_rd(12'h050, 32'd4, "ECC_CORR after seven");
    expect_rd(12'h054, 32'd3, "ECC_UNCORR after seven");

    // an event in the cycle of the clear lands in the fresh log
    fork
      wr(12'h058, 32'h1);
      begin
        @(posedge clk);
        @(posedge clk);  // access phase; the input register puts the event in this cycle
        ev_ecc_valid <= 4'b0000;
      end
      begin
        @(posedge clk);
        ev_ecc_valid      <= 4'b1000;
        ev_ecc_uncorr     <= 4'b0000;
        ev_ecc_array      <= arrays;
        ev_ecc_loc        <= locs;
        ev_ecc_line_valid <= 4'b1000;
        ev_ecc_line       <= lines;
        ev_ecc_syndrome   <= syns;
      end
    join
    @(posedge clk);
    ev_ecc_valid <= '0;
    settle();
    expect_rd(12'h050, 32'd1, "ECC_CORR event during clear");
    expect_rd(12'h054, 32'd0, "ECC_UNCORR event during clear");
    expect_rd(12'h058, ecc_info(
              spec_syndrome(arrays[3*2+:2], syns[3*8+:8]), 1'b0, 1'b1, 2'd3, arrays[3*2+:2], 1'b0),
              "ECC_INFO event during clear");

    // counts saturate
    @(posedge clk);
    u_dut.u_ecc.ecc_corr_count_q = 32'hFFFF_FFFE;
    pulse_ecc(4'b1111, 4'b0000, arrays, locs, 4'b0000, lines, syns);
    settle();
    expect_rd(12'h050, 32'hFFFF_FFFF, "ECC_CORR saturates");
    pulse_ecc(4'b0001, 4'b0000, arrays, locs, 4'b0000, lines, syns);
    settle();
    expect_rd(12'h050, 32'hFFFF_FFFF, "ECC_CORR stays saturated");
    @(posedge clk);
    u_dut.u_ecc.ecc_uncorr_count_q = 32'hFFFF_FFFE;
    pulse_ecc(4'b1111, 4'b1111, arrays, locs, 4'b0000, lines, syns);
    settle();
    expect_rd(12'h054, 32'hFFFF_FFFF, "ECC_UNCORR saturates");
    pulse_ecc(4'b0001, 4'b0001, arrays, locs, 4'b0000, lines, syns);
    settle();
    expect_rd(12'h054, 32'hFFFF_FFFF, "ECC_UNCORR stays saturated");
    wr(12'h058, 32'h0);
    wr(12'h020, 32'h7F);
  endtask

  // One error per array with the layouts written out by hand, at the reduced
  // row count of u_dut.
  task automatic ecc_loc_case(input logic [1:0] array, input logic [15:0] loc,
                              input logic [7:0] syndrome, input logic [31:0] want_loc,
                              input logic [7:0] want_syndrome, input string what);
    wr(12'h058, 32'h0);
    pulse_ecc(4'b0010, 4'b0010, {4{array}}, {4{loc}}, 4'b0000, '0, {4{syndrome}});
    settle();
    expect_rd(12'h05C, want_loc, {"ECC_LOC ", what});
    expect_rd(12'h058, ecc_info(want_syndrome, 1'b0, 1'b0, 2'd1, array, 1'b1), {"ECC_INFO ", what});
  endtask

  task automatic test_ecc_loc();
    // tag: bank 13, row 0x55 of a 7-bit row
    ecc_loc_case(2'd0, 16'((13 << P_ROW_W) | 16'h55), 8'hFF, 32'h0000_3455, 8'h7F, "tag bank 13");
    // tag: bank 23 (skew 1, way 11), the last row
    ecc_loc_case(2'd0, 16'((23 << P_ROW_W) | 16'h7F), 8'h2A, 32'h0000_5C7F, 8'h2A, "tag bank 23");
    // data: beat 1 of entry 0x2ABC, bit 15 of the event is not shown
    ecc_loc_case(2'd1, 16'hEABC, 8'hC3, 32'h0000_6ABC, 8'hC3, "data beat 1");
    ecc_loc_case(2'd1, 16'h1FFF, 8'h01, 32'h0000_1FFF, 8'h01, "data beat 0");
    // reverse pointer: entry only, six syndrome bits
    ecc_loc_case(2'd2, 16'hFFFF, 8'hFF, 32'h0000_3FFF, 8'h3F, "reverse pointer");
    wr(12'h058, 32'h0);
    wr(12'h020, 32'h7F);
  endtask

  // A refetched clean line counts as uncorrectable and sets ECC_CORR status.
  // A failed refetch sets ECC_UNCORR status and counts nothing more.
  task automatic test_refetch_status();
    logic [31:0] corr_before;
    logic [31:0] uncorr_before;
    wr(12'h058, 32'h0);
    wr(12'h020, 32'h7F);
    rd(12'h050, corr_before);
    rd(12'h054, uncorr_before);

    @(posedge clk);
    ev_ecc_valid   <= 4'b0010;
    ev_ecc_uncorr  <= 4'b0010;
    ev_ecc_array   <= {4{2'd1}};
    ev_ecc_refetch <= 4'b0010;
    @(posedge clk);
    ev_ecc_valid   <= '0;
    ev_ecc_uncorr  <= '0;
    ev_ecc_refetch <= '0;
    settle();
    expect_rd(12'h020, 32'h1 << 5, "IRQ_STATUS after a refetched clean line");
    expect_rd(12'h054, uncorr_before + 32'd1, "ECC_UNCORR after a refetched clean line");
    expect_rd(12'h050, corr_before, "ECC_CORR after a refetched clean line");
    wr(12'h020, 32'h7F);

    @(posedge clk);
    ev_refetch_err <= 4'b1000;
    @(posedge clk);
    ev_refetch_err <= '0;
    settle();
    expect_rd(12'h020, 32'h1, "IRQ_STATUS after a failed refetch");
    expect_rd(12'h054, uncorr_before + 32'd1, "ECC_UNCORR after a failed refetch");
    wr(12'h020, 32'h7F);

    // a refetch in slice 0 beside a lost line in slice 2 sets both bits
    @(posedge clk);
    ev_ecc_valid   <= 4'b0101;
    ev_ecc_uncorr  <= 4'b0101;
    ev_ecc_refetch <= 4'b0001;
    @(posedge clk);
    ev_ecc_valid   <= '0;
    ev_ecc_uncorr  <= '0;
    ev_ecc_refetch <= '0;
    ev_ecc_array   <= '0;
    settle();
    expect_rd(12'h020, 32'h21, "IRQ_STATUS after a refetch and a loss together");
    expect_rd(12'h054, uncorr_before + 32'd3, "ECC_UNCORR after a refetch and a loss together");
    wr(12'h058, 32'h0);
    wr(12'h020, 32'h7F);
  endtask

  // LOSS: live flags, one-cycle clear pulses and the interrupt on a rising flag.
  int loss_pulses;
  logic [NS-1:0] loss_pulse_bits;

  always @(posedge clk) begin
    if (!rst_n) begin
      loss_pulses = 0;
      loss_pulse_bits = '0;
    end else if (cfg_loss_clear !== '0) begin
      loss_pulses++;
      loss_pulse_bits = loss_pulse_bits | cfg_loss_clear;
    end
    if (rst_n && build_loss_clear !== '0) begin
      $error("cfg_loss_clear of the build instance pulsed without a write to it");
      errors++;
    end
  end

  task automatic expect_loss_pulse(input logic [NS-1:0] want, input string what);
    settle();
    if ((want == 0 && loss_pulses != 0) || (want != 0 && (loss_pulses != 1 || loss_pulse_bits !== want))) begin
      $error("%s: %0d clear pulses with bits %b, expected %b", what, loss_pulses, loss_pulse_bits, want);
      errors++;
    end
    loss_pulses = 0;
    loss_pulse_bits = '0;
  endtask

  task automatic test_loss();
    wr(12'h020, 32'h7F);
    loss_pulses = 0;
    loss_pulse_bits = '0;

    // the register shows the slice flags as they are
    for (int n = 0; n < 16; n++) begin
      @(posedge clk);
      sl_loss <= 4'(n);
      @(posedge clk);
      expect_rd(12'h01C, 32'(n), $sformatf("LOSS with flags %b", 4'(n)));
    end
    expect_loss_pulse(4'b0000, "reads");

    // a write of ones pulses the clear of exactly those slices for one cycle
    for (int n = 1; n < 16; n++) begin
      wr(12'h01C, 32'(n) | 32'hFFFF_FFF0);
      expect_loss_pulse(4'(n), $sformatf("W1C %b", 4'(n)));
    end
    wr(12'h01C, 32'h0);
    expect_loss_pulse(4'b0000, "W1C of zeros");
    wr(12'h01C, 32'hF, 1'b0, 4'b1110);
    expect_loss_pulse(4'b0000, "W1C without the low byte strobe");

    // rising flags set ECC_UNCORR, a flag that stays high does not set it again
    @(posedge clk);
    sl_loss <= 4'b0000;
    settle();
    wr(12'h020, 32'h7F);
    @(posedge clk);
    sl_loss <= 4'b0100;
    settle();
    expect_rd(12'h020, 32'h1, "IRQ_STATUS after a loss flag rose");
    wr(12'h020, 32'h1);
    repeat (10) @(posedge clk);
    expect_rd(12'h020, 32'h0, "IRQ_STATUS while the flag stays high");
    @(posedge clk);
    sl_loss <= 4'b0110;
    settle();
    expect_rd(12'h020, 32'h1, "IRQ_STATUS after a second slice rose");
    wr(12'h020, 32'h1);
    @(posedge clk);
    sl_loss <= 4'b0010;
    settle();
    expect_rd(12'h020, 32'h0, "IRQ_STATUS after a flag fell");
    @(posedge clk);
    sl_loss <= 4'b0110;
    settle();
    expect_rd(12'h020, 32'h1, "IRQ_STATUS after a flag rose again");
    expect_rd(12'h054, 32'h0, "ECC_UNCORR does not count a loss flag");
    wr(12'h020, 32'h7F);
    @(posedge clk);
    sl_loss <= 4'b0000;
    settle();
    expect_loss_pulse(4'b0000, "flag changes");
  endtask

  // ECC LOG REFERENCE MODEL
  // Priority: uncorrectable first, then the lower slice, then the data side.
  typedef struct {
    logic [NS-1:0]    valid;
    logic [NS-1:0]    uncorr;
    logic [NS-1:0]    refetch;
    logic [NS*2-1:0]  array;
    logic [NS*16-1:0] loc;
    logic [NS-1:0]    line_valid;
    logic [NS*34-1:0] line;
    logic [NS*8-1:0]  syndrome;
  } ecc_chan_t;

  longint m_corr;
  longint m_uncorr;
  logic m_cap_valid;
  logic [31:0] m_info;
  logic [31:0] m_loc;
  logic [33:0] m_line;
  logic [6:0] m_irq;

  function automatic void model_ecc_clear();
    m_corr = 0;
    m_uncorr = 0;
    m_cap_valid = 1'b0;
    m_info = 0;
    m_loc = 0;
    m_line = 0;
  endfunction

  function automatic void model_ecc_apply(input ecc_chan_t tag_side, input ecc_chan_t data_side);
    int found;
    bit taken;
    found = 0;
    for (int s = 0; s < NS; s++) begin
      if (data_side.valid[s]) begin
        found++;
        if (data_side.uncorr[s]) m_uncorr++;
        else m_corr++;
        if (data_side.uncorr[s] && !data_side.refetch[s]) m_irq[0] = 1'b1;
        else m_irq[5] = 1'b1;
      end
      if (tag_side.valid[s]) begin
        found++;
        if (tag_side.uncorr[s]) m_uncorr++;
        else m_corr++;
        if (tag_side.uncorr[s]) m_irq[0] = 1'b1;
        else m_irq[5] = 1'b1;
      end
    end
    if (m_corr > 32'hFFFF_FFFF) m_corr = 32'hFFFF_FFFF;
    if (m_uncorr > 32'hFFFF_FFFF) m_uncorr = 32'hFFFF_FFFF;
    if (found == 0) return;
    if (m_cap_valid || found > 1) m_info[7] = 1'b1;
    if (m_cap_valid) return;
    taken = 1'b0;
    for (int pass = 0; pass < 2 && !taken; pass++) begin
      for (int c = 0; c < 2 * NS && !taken; c++) begin
        ecc_chan_t ch;
        int s;
        s  = c / 2;
        ch = (c % 2 == 0) ? data_side : tag_side;
        if (ch.valid[s] && (pass == 1 || ch.uncorr[s])) begin
          logic [1:0] array;
          array = ch.array[s*2+:2];
          m_cap_valid = 1'b1;
          m_info = ecc_info(spec_syndrome(array, ch.syndrome[s*8+:8]), m_info[7], ch.line_valid[s],
                            2'(s), array, ch.uncorr[s]);
          m_loc = spec_loc(array, ch.loc[s*16+:16], P_ROW_W);
          m_line = ch.line_valid[s] ? ch.line[s*34+:34] : 34'd0;
          taken = 1'b1;
        end
      end
    end
  endfunction

  function automatic ecc_chan_t random_chan(input bit data_side, input int density);
    ecc_chan_t ch;
    for (int s = 0; s < NS; s++) begin
      ch.valid[s] = ($urandom_range(99) < density);
      ch.uncorr[s] = $urandom_range(1);
      ch.refetch[s] = data_side && ch.uncorr[s] && $urandom_range(1);
      ch.array[s*2+:2] = data_side ? 2'd1 : ($urandom_range(3) == 0 ? 2'd2 : 2'd0);
      ch.loc[s*16+:16] = 16'($urandom());
      ch.line_valid[s] = $urandom_range(1);
      ch.line[s*34+:34] = {2'($urandom()), $urandom()};
      ch.syndrome[s*8+:8] = 8'($urandom());
    end
    return ch;
  endfunction

  task automatic drive_ecc(input ecc_chan_t tag_side, input ecc_chan_t data_side);
    @(posedge clk);
    ev_tecc_valid      <= tag_side.valid;
    ev_tecc_uncorr     <= tag_side.uncorr;
    ev_tecc_array      <= tag_side.array;
    ev_tecc_loc        <= tag_side.loc;
    ev_tecc_line_valid <= tag_side.line_valid;
    ev_tecc_line       <= tag_side.line;
    ev_tecc_syndrome   <= tag_side.syndrome;
    ev_ecc_valid       <= data_side.valid;
    ev_ecc_uncorr      <= data_side.uncorr;
    ev_ecc_refetch     <= data_side.refetch;
    ev_ecc_array       <= data_side.array;
    ev_ecc_loc         <= data_side.loc;
    ev_ecc_line_valid  <= data_side.line_valid;
    ev_ecc_line        <= data_side.line;
    ev_ecc_syndrome    <= data_side.syndrome;
  endtask

  task automatic idle_ecc();
    @(posedge clk);
    ev_tecc_valid  <= '0;
    ev_tecc_uncorr <= '0;
    ev_ecc_valid   <= '0;
    ev_ecc_uncorr  <= '0;
    ev_ecc_refetch <= '0;
  endtask

  task automatic compare_ecc(input string what);
    expect_rd(12'h050, 32'(m_corr), {"ECC_CORR ", what});
    expect_rd(12'h054, 32'(m_uncorr), {"ECC_UNCORR ", what});
    expect_rd(12'h058, m_info, {"ECC_INFO ", what});
    expect_rd(12'h05C, m_loc, {"ECC_LOC ", what});
    expect_rd(12'h060, {m_line[25:0], 6'd0}, {"ECC_ADDR_L ", what});
    expect_rd(12'h064, {24'd0, m_line[33:26]}, {"ECC_ADDR_H ", what});
    expect_rd(12'h020, {25'd0, m_irq}, {"IRQ_STATUS ", what});
  endtask

  // Both channels of every slice, alone, together and in bursts of cycles.
  task automatic test_ecc_channels();
    ecc_chan_t none;
    ecc_chan_t tag_side;
    ecc_chan_t data_side;
    none = random_chan(1'b0, 0);
    wr(12'h058, 32'h0);
    wr(12'h020, 32'h7F);
    model_ecc_clear();
    m_irq = '0;

    // one channel of one slice at a time
    for (int c = 0; c < 2 * NS; c++) begin
      tag_side  = none;
      data_side = none;
      if (c % 2) begin
        tag_side = random_chan(1'b0, 100);
        tag_side.valid = 4'(1 << (c / 2));
      end else begin
        data_side = random_chan(1'b1, 100);
        data_side.valid = 4'(1 << (c / 2));
      end
      drive_ecc(tag_side, data_side);
      idle_ecc();
      model_ecc_apply(tag_side, data_side);
      settle();
      compare_ecc($sformatf("channel %0d alone", c));
      wr(12'h058, 32'h0);
      wr(12'h020, 32'h7F);
      model_ecc_clear();
      m_irq = '0;
    end

    // tag and data side of one slice in one cycle count twice
    tag_side = random_chan(1'b0, 100);
    data_side = random_chan(1'b1, 100);
    tag_side.valid = 4'b0100;
    tag_side.uncorr = 4'b0100;
    data_side.valid = 4'b0100;
    data_side.uncorr = 4'b0000;
    drive_ecc(tag_side, data_side);
    idle_ecc();
    model_ecc_apply(tag_side, data_side);
    settle();
    compare_ecc("both sides of slice 2");
    if (m_uncorr != 1 || m_corr != 1 || m_info[3:2] != tag_side.array[5:4])
      $fatal(1, "reference model: both sides of slice 2");

    // every channel at once, all eight counted
    tag_side = random_chan(1'b0, 100);
    data_side = random_chan(1'b1, 100);
    drive_ecc(tag_side, data_side);
    idle_ecc();
    model_ecc_apply(tag_side, data_side);
    settle();
    compare_ecc("eight channels");

    // random events, some in consecutive cycles, with clears between
    for (int n = 0; n < 400; n++) begin
      int burst;
      if (n % 25 == 0) begin
        wr(12'h058, 32'h0, 1'b0, 4'($urandom()));
        wr(12'h020, 32'h7F);
        model_ecc_clear();
        m_irq = '0;
      end
      burst = $urandom_range(1, 3);
      for (int k = 0; k < burst; k++) begin
        tag_side  = random_chan(1'b0, 30);
        data_side = random_chan(1'b1, 30);
        drive_ecc(tag_side, data_side);
        model_ecc_apply(tag_side, data_side);
      end
      idle_ecc();
      settle();
      compare_ecc($sformatf("random step %0d", n));
    end

    // counts saturate when eight errors arrive near the top
    @(posedge clk);
    u_dut.u_ecc.ecc_corr_count_q = 32'hFFFF_FFFA;
    u_dut.u_ecc.ecc_uncorr_count_q = 32'hFFFF_FFFC;
    m_corr = 32'hFFFF_FFFA;
    m_uncorr = 32'hFFFF_FFFC;
    tag_side = random_chan(1'b0, 100);
    data_side = random_chan(1'b1, 100);
    tag_side.uncorr = 4'b0000;
    data_side.uncorr = 4'b0011;
    data_side.refetch = 4'b0000;
    drive_ecc(tag_side, data_side);
    idle_ecc();
    model_ecc_apply(tag_side, data_side);
    settle();
    compare_ecc("saturation");
    if (m_corr != 32'hFFFF_FFFF || m_uncorr != 32'hFFFF_FFFE)
      $fatal(1, "reference model: saturation");
    wr(12'h058, 32'h0);
    wr(12'h020, 32'h7F);
  endtask

  // MAIN SEQUENCE
  // Inputs get their idle values after time 0, so every combinational block
  // of the unit sees an event.
  initial begin
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    blk_init_done = 1'b0;
    kc_epoch = 1'b0;
    key_ready = 1'b0;
    st_transition = 1'b0;
    sl_reloc_ptr = '0;
    sl_loss = '0;
    st_epoch_count = '0;
    st_epoch_done = 1'b0;
    mnt_done = 1'b0;
    mnt_slice_done = '0;
    mnt_wb_error = 1'b0;
    ev_hit_valid = '0;
    ev_hit_part = '0;
    ev_miss_valid = '0;
    ev_miss_part = '0;
    occ = '0;
    ev_tecc_valid = '0;
    ev_tecc_uncorr = '0;
    ev_tecc_array = '0;
    ev_tecc_loc = '0;
    ev_tecc_line_valid = '0;
    ev_tecc_line = '0;
    ev_tecc_syndrome = '0;
    ev_ecc_valid = '0;
    ev_ecc_uncorr = '0;
    ev_ecc_array = '0;
    ev_ecc_loc = '0;
    ev_ecc_line_valid = '0;
    ev_ecc_line = '0;
    ev_ecc_syndrome = '0;
    ev_ecc_refetch = '0;
    ev_refetch_err = '0;
    ev_wb_err = '0;
    ev_poison_ovf = '0;
    ev_fill_loss = '0;
  end

  initial begin
    build_table();
    repeat (3) @(posedge clk);
    if (apb_pready !== 1'b0 || apb_pslverr !== 1'b0 || irq !== 1'b0 || mnt_valid !== 1'b0 ||
        build_pready !== 1'b0 || build_pslverr !== 1'b0 || build_irq !== 1'b0 ||
        build_mnt_valid !== 1'b0) begin
      $error("outputs active in reset");
      errors++;
    end

    // a transfer started in reset waits for its release and then completes
    fork
      begin
        logic [31:0] data;
        logic err;
        apb_xfer(1'b0, 12'h000, 32'h0, 4'h0, data, err);
        if (data !== 32'h42534C43 || err) begin
          $error("read held through reset returned %h", data);
          errors++;
        end
        apb_xfer(1'b1, 12'h010, 32'h0000_0777, 4'hF, data, err);
        if (err) begin
          $error("write after reset failed");
          errors++;
        end
      end
      begin
        repeat (6) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    expect_rd(12'h010, 32'h0000_0777, "RELOC_PERIOD written after reset");
    wr(12'h010, 32'd64);
    repeat (3) @(posedge clk);
    test_reset_values();
    test_unmapped();
    test_read_only();
    test_read_write();
    test_back_to_back();
    test_config_outputs();
    test_status();
    test_maintenance();
    test_interrupts();
    test_counters();
    test_ecc_log();
    test_ecc_loc();
    test_refetch_status();
    test_loss();
    test_ecc_channels();
    test_build();
    $display("checked %0d registers", table_regs.size());
    if (u_dut.u_regs_chk.fails != 0 || u_build.u_regs_chk.fails != 0) begin
      $error("register checker failed");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED tb_regs");
    else $fatal(1, "TEST FAILED tb_regs with %0d errors", errors);
    $finish;
  end

  initial begin
    #5_000_000;
    $fatal(1, "tb_regs watchdog");
  end

endmodule
