// Owner records and occupancy counters: a flipped record bit is rebuilt from the tag owner and logged.
module tb_sctl_occ;

  localparam int BANKS = 4;
  localparam int ROWS = 16;
  localparam int ROW_W = 4;
  localparam int OWN_W = 5;
  localparam int OCC_W = 15;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   init_busy = 1'b0;
  logic [      ROW_W-1:0] init_row = '0;
  logic                   rec_re_s5 = 1'b0;
  logic [BANKS*ROW_W-1:0] rec_rows_s5 = '0;
  logic                   rec_valid_s7 = 1'b0;
  logic [BANKS*ROW_W-1:0] rec_rows_s7 = '0;
  logic [BANKS*OWN_W-1:0] tag_owner_s7 = '0;
  logic [BANKS*OWN_W-1:0] rec_owner_s7;
  logic [      BANKS-1:0] occ_we = '0;
  logic [BANKS*ROW_W-1:0] occ_waddr = '0;
  logic [BANKS*OWN_W-1:0] occ_old = '0;
  logic [BANKS*OWN_W-1:0] occ_new = '0;
  logic [BANKS*ROW_W-1:0] rec_rows_s8 = '0;
  logic                   tag_err_s8 = 1'b0;
  logic                   rec_err_valid;
  logic [            4:0] rec_err_bank;
  logic [      ROW_W-1:0] rec_err_row;
  logic [    16*OCC_W-1:0] occ;

  int errors = 0;
  int reports = 0;

  always #5 clk = ~clk;

  bslc_sctl_occ #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .ROW_W(ROW_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_busy    (init_busy),
      .init_row     (init_row),
      .rec_re_s5    (rec_re_s5),
      .rec_rows_s5  (rec_rows_s5),
      .rec_valid_s7 (rec_valid_s7),
      .rec_rows_s7  (rec_rows_s7),
      .tag_owner_s7 (tag_owner_s7),
      .rec_owner_s7 (rec_owner_s7),
      .occ_we       (occ_we),
      .occ_waddr    (occ_waddr),
      .occ_old      (occ_old),
      .occ_new      (occ_new),
      .rec_rows_s8  (rec_rows_s8),
      .tag_err_s8   (tag_err_s8),
      .rec_err_valid(rec_err_valid),
      .rec_err_bank (rec_err_bank),
      .rec_err_row  (rec_err_row),
      .occ          (occ)
  );

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  function automatic logic [5:0] record(logic [4:0] owner);
    return {^owner, owner};
  endfunction

  function automatic int count(int part);
    return int'(occ[OCC_W*part+:OCC_W]);
  endfunction

  // One tag write at S8 in bank b, row r, with the owner the op saw.
  task automatic write(int b, int r, logic [4:0] old_owner, logic [4:0] new_owner);
    @(negedge clk);
    occ_we = '0;
    occ_we[b] = 1'b1;
    occ_waddr[ROW_W*b+:ROW_W] = ROW_W'(r);
    occ_old[OWN_W*b+:OWN_W] = old_owner;
    occ_new[OWN_W*b+:OWN_W] = new_owner;
    @(negedge clk);
    occ_we = '0;
  endtask

  // One op reading row r of every bank, with the stored tag owners given.
  // Returns the owner the op would use in bank b.
  task automatic read(int r, logic [BANKS*OWN_W-1:0] tag_owners, int b, output logic [4:0] seen);
    @(negedge clk);
    rec_re_s5 = 1'b1;
    for (int i = 0; i < BANKS; i++) rec_rows_s5[ROW_W*i+:ROW_W] = ROW_W'(r);
    @(negedge clk);
    rec_re_s5 = 1'b0;
    @(negedge clk);
    rec_valid_s7 = 1'b1;
    rec_rows_s7  = rec_rows_s5;
    tag_owner_s7 = tag_owners;
    #1 seen = rec_owner_s7[OWN_W*b+:OWN_W];
    @(negedge clk);
    rec_valid_s7 = 1'b0;
    rec_rows_s8  = rec_rows_s7;
    if (rec_err_valid) begin
      reports++;
      if (rec_err_bank != 5'(b) || rec_err_row != ROW_W'(r))
        fail($sformatf("record error reported at bank %0d row %0d", rec_err_bank, rec_err_row));
    end
    @(negedge clk);
  endtask

  initial begin
    logic [4:0] seen;
    logic [BANKS*OWN_W-1:0] owners;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    // Tag clear after reset
    @(negedge clk);
    init_busy = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      init_row = ROW_W'(r);
      @(negedge clk);
    end
    init_busy = 1'b0;

    // Install a line of partition 5 at bank 1, row 3
    write(1, 3, 5'd0, {1'b1, 4'd5});
    if (count(5) != 1) fail($sformatf("partition 5 counts %0d after the fill", count(5)));
    if (dut.g_bank[1].u_owner_ram.mem[3] !== record({1'b1, 4'd5})) fail("record not written");

    // A clean read reports nothing
    owners = '0;
    owners[OWN_W*1+:OWN_W] = {1'b1, 4'd5};
    read(3, owners, 1, seen);
    if (seen !== {1'b1, 4'd5}) fail($sformatf("owner %b seen on a good record", seen));
    if (reports != 0) fail("a good record was reported");

    // Flip a partition bit of the record by backdoor
    dut.g_bank[1].u_owner_ram.mem[3] = dut.g_bank[1].u_owner_ram.mem[3] ^ 6'b000100;
    read(3, owners, 1, seen);
    if (seen !== {1'b1, 4'd5}) fail($sformatf("owner %b seen on a failed record", seen));
    if (reports != 1) fail($sformatf("%0d reports of one flipped record", reports));
    if (dut.g_bank[1].u_owner_ram.mem[3] !== record({1'b1, 4'd5}))
      fail($sformatf("record %b not rebuilt", dut.g_bank[1].u_owner_ram.mem[3]));

    // A later read finds the rebuilt record
    read(3, owners, 1, seen);
    if (reports != 1) fail("the rebuilt record was reported again");

    // A flip found with a tag error is not written alone
    dut.g_bank[1].u_owner_ram.mem[3] = dut.g_bank[1].u_owner_ram.mem[3] ^ 6'b010000;
    fork
      read(3, owners, 1, seen);
      begin
        repeat (4) @(negedge clk);
        tag_err_s8 = 1'b1;
        @(negedge clk);
        tag_err_s8 = 1'b0;
      end
    join
    if (seen !== {1'b1, 4'd5}) fail($sformatf("owner %b seen beside a tag error", seen));
    if (dut.g_bank[1].u_owner_ram.mem[3] === record({1'b1, 4'd5}))
      fail("the record was written alone beside a tag error");
    read(3, owners, 1, seen);
    if (dut.g_bank[1].u_owner_ram.mem[3] !== record({1'b1, 4'd5}))
      fail("the record was not rebuilt by the next op");

    // Evict the line with the owner the op used
    dut.g_bank[1].u_owner_ram.mem[3] = dut.g_bank[1].u_owner_ram.mem[3] ^ 6'b000001;
    read(3, owners, 1, seen);
    write(1, 3, seen, 5'd0);
    for (int p = 0; p < 16; p++)
    if (count(p) != 0) fail($sformatf("partition %0d counts %0d after the eviction", p, count(p)));

    $display("record reports %0d", reports);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
