// Random pick of one set bit of a candidate vector, with one-hot counts and a scaled-pick table.
module bslc_sctl_dec_rank #(
    parameter N       = 24,
    parameter COUNT_W = 5
) (
    input  [            N-1:0] cand,
    input  [(N+1)*COUNT_W-1:0] pick_table,  // entry c: rank picked among c candidates
    output [      COUNT_W-1:0] count,
    output [            N-1:0] pick_vec
);

  // Counts are kept one-hot, so every sum is an AND-OR of two one-hot codes
  // and no carry chain lies between the candidates and the pick. N must be
  // a multiple of the group size.
  localparam GROUP = 4;
  localparam GROUPS = N / GROUP;
  localparam VALUES = N + 1;

  integer g;
  integer i;
  integer j;
  integer k;
  integer d;

  // Sum of two one-hot counts, cut to VALUES codes.
  function [VALUES-1:0] add_onehot;
    input [VALUES-1:0] a;
    input [VALUES-1:0] b;
    integer x;
    integer y;
    begin
      add_onehot = {VALUES{1'b0}};
      for (x = 0; x < VALUES; x = x + 1) begin
        for (y = 0; x + y < VALUES; y = y + 1) begin
          add_onehot[x+y] = add_onehot[x+y] | (a[x] & b[y]);
        end
      end
    end
  endfunction

  // GROUP COUNTS AND LOCAL RANKS
  reg [VALUES-1:0] group_count[0:GROUPS-1];
  reg [ GROUP-1:0] local_rank [     0:N-1];
  reg [VALUES-1:0] running;
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      running = {{(VALUES - 1) {1'b0}}, 1'b1};
      for (i = 0; i < GROUP; i = i + 1) begin
        local_rank[GROUP*g+i] = running[GROUP-1:0];
        if (cand[GROUP*g+i]) begin
          running = running << 1;
        end
      end
      group_count[g] = running;
    end
  end

  // GROUP OFFSETS
  // An in-place prefix over the groups, log2(GROUPS) sums deep. Each level
  // walks down so that it reads the previous level's values.
  reg [VALUES-1:0] prefix[0:GROUPS-1];
  reg [VALUES-1:0] offset[0:GROUPS-1];
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      prefix[g] = group_count[g];
    end
    for (d = 1; d < GROUPS; d = d * 2) begin
      for (g = GROUPS - 1; g >= 0; g = g - 1) begin
        if (g >= d) begin
          prefix[g] = add_onehot(prefix[g], prefix[g-d]);
        end
      end
    end
    offset[0] = {{(VALUES - 1) {1'b0}}, 1'b1};
    for (g = 1; g < GROUPS; g = g + 1) begin
      offset[g] = prefix[g-1];
    end
  end

  // PICKED RANK
  // The table is decoded to one-hot from the random byte alone, ahead of
  // the count that selects its entry.
  wire [VALUES-1:0] count_onehot = prefix[GROUPS-1];

  reg [N-1:0] pick_rank;
  reg [COUNT_W-1:0] count_c;
  always @* begin
    pick_rank = {N{1'b0}};
    count_c   = {COUNT_W{1'b0}};
    for (i = 0; i < VALUES; i = i + 1) begin
      for (k = 0; k < N; k = k + 1) begin
        if (count_onehot[i] && (pick_table[COUNT_W*i+:COUNT_W] == k[COUNT_W-1:0])) begin
          pick_rank[k] = 1'b1;
        end
      end
      if (count_onehot[i]) begin
        count_c = count_c | i[COUNT_W-1:0];
      end
    end
  end

  // RANK COMPARE
  // Each group finds how far the picked rank lies above its offset, and a
  // candidate is picked when its local rank is that distance.
  reg [GROUP-1:0] group_hit[0:GROUPS-1];
  reg [N-1:0] pick_vec_c;
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (j = 0; j < GROUP; j = j + 1) begin
        group_hit[g][j] = 1'b0;
        for (k = 0; k + j < N; k = k + 1) begin
          group_hit[g][j] = group_hit[g][j] | (offset[g][k] & pick_rank[k+j]);
        end
      end
    end
    for (i = 0; i < N; i = i + 1) begin
      pick_vec_c[i] = cand[i] && |(local_rank[i] & group_hit[i/GROUP]);
    end
  end

  assign count    = count_c;
  assign pick_vec = pick_vec_c;

endmodule
