module tb_ram_1rw_case #(
    parameter int WIDTH  = 288,
    parameter int DEPTH  = 2048,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int AddrW = $clog2(DEPTH);

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  wire  [WIDTH-1:0] rdata;

  bslc_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // MODEL
  logic [WIDTH-1:0] model[int];
  int written[$];
  logic [1:0] read_pipe;  // read issued one and two cycles ago
  logic [1:0] known_pipe;
  logic [WIDTH-1:0] data_pipe[2];
  logic hold_known;
  logic [WIDTH-1:0] hold_value;
  int reads = 0;
  int writes = 0;
`ifndef SYNTHESIS
  int injections = 0;
`endif

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value = '0;
    repeat ((WIDTH + 31) / 32) value = WIDTH'({value, $urandom()});
    return value;
  endfunction

  function automatic int random_address();
    if ($urandom_range(3) == 0) return $urandom_range(7);
    return $urandom_range(DEPTH - 1);
  endfunction

  initial begin
    int address;
    int choice;
    done = 1'b0;
    errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    read_pipe = '0;
    known_pipe = '0;
    hold_known = 1'b0;
    for (int t = 0; t < CYCLES; t++) begin
      @(negedge clk);

      // CHECK
      if (read_pipe[1]) begin
        hold_known = known_pipe[1];
        hold_value = data_pipe[1];
      end
      if (hold_known && ($isunknown(rdata) || (|(rdata ^ hold_value)))) begin
        errors++;
        $error("%m: cycle %0d rdata %h, expected %h", t, rdata, hold_value);
      end
      read_pipe[1] = read_pipe[0];
      known_pipe[1] = known_pipe[0];
      data_pipe[1] = data_pipe[0];

      // OPERATION: idle, read or write, with a disabled write now and then
      choice = $urandom_range(99);
      en = (choice < 85);
      we = (choice >= 40);
      if (written.size() != 0 && $urandom_range(9) != 0 && !we)
        address = written[$urandom_range(written.size()-1)];
      else address = random_address();
      addr = AddrW'(address);
      wdata = random_word();
      read_pipe[0] = en && !we;
      known_pipe[0] = model.exists(address);
      data_pipe[0] = known_pipe[0] ? model[address] : 'x;
      if (en && !we) reads++;
      if (en && we) begin
        writes++;
        if (!model.exists(address)) written.push_back(address);
        model[address] = wdata;
      end

`ifndef SYNTHESIS
      if (!en && written.size() != 0 && $urandom_range(19) == 0) begin
        address = written[$urandom_range(written.size()-1)];
        if (u_dut.mem[address] !== model[address]) begin
          errors++;
          $error("%m: mem[%0d] %h, expected %h", address, u_dut.mem[address], model[address]);
        end
        model[address] = random_word();
        u_dut.mem[address] = model[address];
        injections++;
      end
`endif
    end
    if (reads == 0 || writes == 0) begin
      errors++;
      $error("%m: coverage missed: %0d reads, %0d writes", reads, writes);
    end
`ifdef SYNTHESIS
    $display("%m: %0d x %0d, %0d reads, %0d writes", DEPTH, WIDTH, reads, writes);
`else
    if (injections == 0) begin
      errors++;
      $error("%m: no injection through mem");
    end
    $display("%m: %0d x %0d, %0d reads, %0d writes, %0d injections", DEPTH, WIDTH, reads, writes,
             injections);
`endif
    done = 1'b1;
  end

`ifdef SYNTHESIS
  if (WIDTH * DEPTH > 4096) begin : g_kind
    initial $display("%m: tiled with macro kind %0d", u_dut.g_macro.KIND);
  end
`endif

endmodule
