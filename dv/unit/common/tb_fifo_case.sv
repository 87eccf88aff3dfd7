module tb_fifo_case #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int CountW = $clog2(DEPTH + 1);

  logic              rst_n;
  logic              push;
  logic [ WIDTH-1:0] push_data;
  logic              pop;
  wire  [ WIDTH-1:0] pop_data;
  wire               empty;
  wire               full;
  wire  [CountW-1:0] count;

  bslc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // MODEL
  logic [WIDTH-1:0] model[$];
  int compares = 0;
  int full_seen = 0;
  int refill_seen = 0;
  int resets_seen = 0;

  task automatic compare();
    if (empty !== (model.size() == 0) || full !== (model.size() == DEPTH) ||
        count !== CountW'(model.size())) begin
      errors++;
      $error("%m: empty %b full %b count %0d, model holds %0d", empty, full, count, model.size());
    end
    if (model.size() != 0 && pop_data !== model[0]) begin
      errors++;
      $error("%m: pop_data %h, expected %h", pop_data, model[0]);
    end
    compares++;
  endtask

  // TRAFFIC
  // Phases lean towards filling, draining or neither, so both ends are hit often.
  initial begin
    int   push_percent;
    int   pop_percent;
    logic do_push;
    logic do_pop;
    done = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int t = 0; t < CYCLES; t++) begin
      @(negedge clk);
      compare();
      if (t % 200 == 0) begin
        push_percent = $urandom_range(90, 10);
        pop_percent  = $urandom_range(90, 10);
      end
      if (t % 4999 == 4998) begin
        rst_n = 1'b0;
        model.delete();
        resets_seen++;
        push = 1'b0;
        pop  = 1'b0;
        @(negedge clk);
        compare();
        rst_n = 1'b1;
        continue;
      end
      do_pop  = (model.size() != 0) && ($urandom_range(99) < pop_percent);
      do_push = ((model.size() < DEPTH) || do_pop) && ($urandom_range(99) < push_percent);
      if (do_push && do_pop && model.size() == DEPTH) refill_seen++;
      if (model.size() == DEPTH) full_seen++;
      push = do_push;
      pop = do_pop;
      push_data = WIDTH'({$urandom(), $urandom()});
      if (do_pop) void'(model.pop_front());
      if (do_push) model.push_back(push_data);
    end
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
    compare();
    if (full_seen == 0 || refill_seen == 0 || resets_seen == 0) begin
      errors++;
      $error("%m: coverage missed: full %0d, push on full with pop %0d, resets %0d", full_seen,
             refill_seen, resets_seen);
    end
    $display("%m: WIDTH %0d DEPTH %0d, %0d compares, full %0d, refill %0d", WIDTH, DEPTH, compares,
             full_seen, refill_seen);
    done = 1'b1;
  end

endmodule
