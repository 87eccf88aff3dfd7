// Cover points of the data side: error answers by source, poisoned victims and the interlocks.
`include "bslc_cover.svh"

module bslc_cover_sdat (
    input logic       clk,
    input logic       rst_n,
    input logic       live3,
    input logic       s3_fill,
    input logic       s3_fill_err,
    input logic       s3_rd,
    input logic       s3_merge,
    input logic       s3_swap_merge,
    input logic       s3_rderr,
    input logic       s3_victim,
    input logic       s3_double_any,
    input logic       s3_rmw_bad,
    input logic       swap_merge_bad,
    input logic       drop_valid
);

  localparam string COVER_UNIT = "sdat";

  // ERROR ANSWERS
  `BSLC_COVER(err_fill_response, live3 && s3_fill && s3_fill_err)
  `BSLC_COVER(err_read_uncorrectable, live3 && s3_rd && s3_double_any)
  `BSLC_COVER(err_partial_write_poisoned_word, live3 && s3_merge && s3_rmw_bad)
  `BSLC_COVER(err_merge_in_motion_poisoned_word, live3 && s3_swap_merge && swap_merge_bad)
  `BSLC_COVER(err_control_answer, live3 && s3_rderr)

  // CORNER CASES AND REVIEW FINDINGS
  `BSLC_COVER(corner_dirty_victim_uncorrectable, drop_valid)
  `BSLC_COVER(bu5_dirty_victim_read, live3 && s3_victim)

endmodule

module bslc_cover_sdat_ack (
    input logic       clk,
    input logic       rst_n,
    input logic       wb_ack_valid,
    input logic [1:0] wb_ack_resp
);

  localparam string COVER_UNIT = "sdat";

  `BSLC_COVER(err_write_around_response, wb_ack_valid && wb_ack_resp[1])

endmodule

module bslc_cover_sdat_issue (
    input logic clk,
    input logic rst_n,
    input logic dq_head_valid,
    input logic hd_merge,
    input logic lock_any,
    input logic hold
);

  localparam string COVER_UNIT = "sdat_issue";

  `BSLC_COVER(op2_merge_behind_same_location, dq_head_valid && hd_merge && lock_any)
  `BSLC_COVER(le3_hold_for_refetch, dq_head_valid && hold)

endmodule

module bslc_cover_sdat_swap (
    input logic clk,
    input logic rst_n,
    input logic dest_write,
    input logic poisoned_load
);

  localparam string COVER_UNIT = "sdat_swap";

  `BSLC_COVER(bu2_destination_write_issued, dest_write)
  `BSLC_COVER(le2_poisoned_word_moved, poisoned_load)

endmodule

// BINDS
// A name that the bound unit does not declare would become an undriven
// implicit net, so implicit nets are off here.
`default_nettype none

bind bslc_sdat bslc_cover_sdat u_cover_sdat (
    .clk           (clk),
    .rst_n         (rst_n),
    .live3         (u_retire.live3),
    .s3_fill       (u_retire.s3_fill),
    .s3_fill_err   (u_retire.s3_fill_err),
    .s3_rd         (u_retire.s3_rd),
    .s3_merge      (u_retire.s3_merge),
    .s3_swap_merge (u_retire.s3_swap_merge),
    .s3_rderr      (u_retire.s3_rderr),
    .s3_victim     (u_retire.s3_victim),
    .s3_double_any (u_retire.s3_double_any),
    .s3_rmw_bad    (u_retire.s3_rmw_bad),
    .swap_merge_bad(swap_merge_bad),
    .drop_valid    (drop_valid)
);

bind bslc_sdat bslc_cover_sdat_ack u_cover_sdat_ack (
    .clk         (clk),
    .rst_n       (rst_n),
    .wb_ack_valid(wb_ack_valid),
    .wb_ack_resp (wb_ack_resp)
);

bind bslc_sdat_issue bslc_cover_sdat_issue u_cover_issue (
    .clk          (clk),
    .rst_n        (rst_n),
    .dq_head_valid(dq_head_valid),
    .hd_merge     (hd_merge),
    .lock_any     (lock_any),
    .hold         (hold)
);

`default_nettype wire
