module fork_copy;
  int polls = 0;

  // A poll forked with join_none reads the flag of its parent task, which the
  // parent clears 55 time units later.
  task automatic poll_until_cleared(output int at_clear, output int seen_by_parent);
    bit running;
    int seen;
    running = 1;
    seen = 0;
    fork
      while (running) begin
        #10;
        polls++;
        seen++;
      end
    join_none
    #55;
    running = 0;
    at_clear = polls;
    #100;
    seen_by_parent = seen;
  endtask

  initial begin
    int at_clear;
    int seen;
    poll_until_cleared(at_clear, seen);
    $display("polls %0d at the clear, %0d 100 units later, %0d seen by the parent", at_clear,
             polls, seen);
    if (polls > at_clear + 1) $fatal(1, "the forked poll did not see its parent clear the flag");
    $display("PASS");
    $finish;
  end
endmodule
