module tb_ram_1r1w_case #(
    parameter int WIDTH  = 46,
    parameter int DEPTH  = 1024,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int AddrW = $clog2(DEPTH);

  logic             we;
  logic [AddrW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic             re;
  logic [AddrW-1:0] raddr;
  wire  [WIDTH-1:0] rdata;

  bslc_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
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
  int collisions = 0;
`ifndef SYNTHESIS
  int injections = 0;
`endif

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value = '0;
    repeat ((WIDTH + 31) / 32) value = WIDTH'({value, $urandom()});
    return value;
  endfunction

  function automatic int random_address();
    // A small hot set makes reads and writes meet on one address.
    if ($urandom_range(3) == 0) return $urandom_range(7);
    return $urandom_range(DEPTH - 1);
  endfunction

  initial begin
    int address;
    done = 1'b0;
    errors = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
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

      // READ
      re = ($urandom_range(99) < 60);
      if (written.size() != 0 && $urandom_range(9) != 0)
        address = written[$urandom_range(written.size()-1)];
      else address = random_address();
      raddr = AddrW'(address);
      read_pipe[0] = re;
      known_pipe[0] = model.exists(address);
      data_pipe[0] = known_pipe[0] ? model[address] : 'x;
      if (re) reads++;

      // WRITE, whose data a read of the same address in this cycle must not see
      we = ($urandom_range(99) < 50);
      address = ($urandom_range(7) == 0) ? int'(raddr) : random_address();
      waddr = AddrW'(address);
      wdata = random_word();
      if (we) begin
        if (re && waddr == raddr) collisions++;
        if (!model.exists(address)) written.push_back(address);
        model[address] = wdata;
      end

`ifndef SYNTHESIS
      // The testbench reads and injects through the storage array.
      if (!we && written.size() != 0 && $urandom_range(99) == 0) begin
        address = written[$urandom_range(written.size()-1)];
        if (u_dut.mem[address] !== model[address]) begin
          errors++;
          $error("%m: mem[%0d] %h, expected %h", address, u_dut.mem[address], model[address]);
        end
        if (!(re && int'(raddr) == address)) begin
          model[address] = random_word();
          u_dut.mem[address] = model[address];
          injections++;
        end
      end
`endif
    end
    if (reads == 0 || collisions == 0) begin
      errors++;
      $error("%m: coverage missed: %0d reads, %0d same-address read and write", reads, collisions);
    end
`ifdef SYNTHESIS
    $display("%m: %0d x %0d, %0d reads, %0d collisions", DEPTH, WIDTH, reads, collisions);
`else
    if (injections == 0) begin
      errors++;
      $error("%m: no injection through mem");
    end
    $display("%m: %0d x %0d, %0d reads, %0d collisions, %0d injections", DEPTH, WIDTH, reads,
             collisions, injections);
`endif
    done = 1'b1;
  end

`ifdef SYNTHESIS
  if (WIDTH * DEPTH > 4096) begin : g_kind
    initial $display("%m: tiled with macro kind %0d", u_dut.g_macro.KIND);
  end
`endif

endmodule
