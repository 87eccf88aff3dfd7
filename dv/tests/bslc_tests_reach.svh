// RELOC_PERIOD AT 0, FFFF AND 1 IN ONE TRANSITION
// The transition starts with RELOC_PERIOD 0, which acts as 1, so each access
// owes a row. At FFFF a few hundred accesses owe none and every pointer stays
// where it was. At 1 the transition is driven to its end, so the pointers come
// back to 0 from the last row. rekey_period_max takes a whole period of
// accesses at FFFF instead.
task automatic t_reach_period();
  bit [31:0] v;
  start_block();
  rk_setup(0);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  rk_advance(4'hF, 5);
  rk_check_regs("period 0");

  apb_wr(RK_RELOC_PERIOD, 32'hFFFF);
  apb_rd(RK_RELOC_PERIOD, v);
  if (v != 32'hFFFF) fail($sformatf("RELOC_PERIOD %08x, written FFFF", v));
  for (int m = 0; m < SLICES; m++) rk_access(m, 200);
  wait_reloc_quiet();
  if (!in_transition) fail("the transition ended with RELOC_PERIOD FFFF");
  foreach (reloc_ptr[m])
    if (reloc_ptr[m] != 5)
      fail($sformatf("period FFFF: slice %0d at pointer %0d after 200 accesses, expected 5", m,
                     reloc_ptr[m]));
  rk_check_regs("period FFFF");
  residency_walk();

  apb_wr(RK_RELOC_PERIOD, 32'd1);
  rk_finish(1);
  wait_cycles(20);
  rk_check_regs("after the transition");
  if (epochs_done != 1) fail($sformatf("%0d transitions finished, expected 1", epochs_done));
  finish_test("reach_period");
endtask

// DISPATCH
task automatic run_test_reach(string name, output bit found);
  found = 1;
  case (name)
    "reach_period": t_reach_period();
    default: found = 0;
  endcase
endtask
