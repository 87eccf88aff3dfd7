// One top per port unit test.
`timescale 1ns / 1ps

module tb_port_basic;
  tb_bslc_port #(.TEST("basic")) u_tb ();
endmodule

module tb_port_bursts;
  tb_bslc_port #(.TEST("bursts")) u_tb ();
endmodule

module tb_port_split_order;
  tb_bslc_port #(.TEST("split_order")) u_tb ();
endmodule

module tb_port_pass_mix;
  tb_bslc_port #(.TEST("pass_mix")) u_tb ();
endmodule

module tb_port_pass_long;
  tb_bslc_port #(.TEST("pass_long")) u_tb ();
endmodule

module tb_port_pass_stream;
  tb_bslc_port #(.TEST("pass_stream")) u_tb ();
endmodule

module tb_port_backpressure;
  tb_bslc_port #(.TEST("backpressure")) u_tb ();
endmodule

module tb_port_errors;
  tb_bslc_port #(.TEST("errors")) u_tb ();
endmodule

module tb_port_fixed_long;
  tb_bslc_port #(.TEST("fixed_long")) u_tb ();
endmodule

module tb_port_limits;
  tb_bslc_port #(.TEST("limits")) u_tb ();
endmodule

module tb_port_perf;
  tb_bslc_port #(.TEST("perf")) u_tb ();
endmodule

module tb_port_reset_mid;
  tb_bslc_port #(.TEST("reset_mid")) u_tb ();
endmodule
