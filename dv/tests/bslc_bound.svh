// PER-REQUEST COMPLETION BOUND
// The Completion bound section of the specification gives a figure for each
// request from the counts seen while it is open: the older requests of its
// port in its direction, the requests that share its lines, the largest
// partition weight and the latency of the memory model. Counted cycles leave
// out those in which the port holds a response against its master, and for
// writes those in which the master holds back W data.
localparam int BOUND_Q = 16;
localparam int BOUND_PP = 16;
localparam int BOUND_PASS_PICK = 1;  // a pass request is registered a cycle ahead of S0
localparam int BOUND_RETRY_DEPTH = 32;
localparam int BOUND_REP_LIMIT = 4;     // repeats for tag errors before exclusions
localparam int BOUND_REP_BANKS = 24;    // banks of a lookup, the larger build
localparam int BOUND_CHECK_EVERY = 64;

int bound_weight [16] = '{default: 1};   // PART_WEIGHT as last written, 0 counting as 1
longint unsigned bound_stall_rd [PORTS];  // cycles not counted for reads, per port
longint unsigned bound_stall_wr [PORTS];
longint unsigned bound_base [int];        // stall count of the port when first seen
int bound_lat_max;                        // largest latency the memory model was given
int bound_checked;
int bound_fired;
longint unsigned bound_oldest;            // most counted cycles seen on one request

function automatic int bound_weight_max();
  int w;
  w = 1;
  foreach (bound_weight[p]) if (bound_weight[p] > w) w = bound_weight[p];
  return w;
endfunction

function automatic int bound_latency();
  int l;
  int hold;
  hold = 0;
  foreach (dn_b_delay[la]) if (dn_b_delay[la] > hold) hold = dn_b_delay[la];
  l = 0;
  for (int m = 0; m < SLICES; m++) begin
    if (dn_rd_lat[m] > l) l = dn_rd_lat[m];
    if (dn_wr_lat[m] > l) l = dn_wr_lat[m];
  end
  foreach (dn_rd_lat_line[la, k]) if (dn_rd_lat_line[la][k] > l) l = dn_rd_lat_line[la][k];
  // held responses are known only once they are sent
  if (dn_lat_seen > l + hold) l = dn_lat_seen - hold;
  // the two beats of a line, interleaving and one READY stall of the model
  l = l + dn_jitter + hold + 2 + BOUND_Q;
  if (l > bound_lat_max) bound_lat_max = l;
  return bound_lat_max;
endfunction

// lock generations on a line: the request itself, one relocation tracker, one
// maintenance step and every other request on the line open with it
function automatic longint unsigned bound_figure(int g, int n, int n_open, int w, int l);
  longint unsigned t_r;
  longint unsigned t_w;
  longint unsigned t_l;
  longint unsigned t_f;
  longint unsigned t_s;
  longint unsigned t_s_open;
  longint unsigned t_x;
  longint unsigned t_e;
  longint unsigned t_c;
  longint unsigned rounds;
  t_r = longint'(MSHRS + 33) * (BOUND_Q + 1) + longint'(l);
  t_w = longint'(WBTS + 17 + 288) * (BOUND_Q + 1) + longint'(l);
  t_l = (t_r > t_w ? t_r : t_w) + 64 + BOUND_PASS_PICK + t_r;
  t_f = longint'(BOUND_REP_LIMIT + BOUND_REP_BANKS) * BOUND_PP;
  t_s = longint'(n) * (t_l + BOUND_PP + t_f);
  t_s_open = longint'(n_open) * (t_l + BOUND_PP + t_f);
  rounds = (16 + 3 * longint'(w) + 15) / 16;
  t_x = rounds * (t_s_open + 2 * BOUND_PP);
  t_e = 128 * 64 + 33 * 256 + 256;
  t_c = 17 * longint'(ROWS);
  return longint'(g) * (t_x + t_s + t_c + t_e);
endfunction

// the figure of the specification at full generality for these parameters
function automatic longint unsigned bound_worst(int w, int l);
  return bound_figure(32, BOUND_RETRY_DEPTH + 28, BOUND_RETRY_DEPTH + 28, w, l);
endfunction

// most requests open together on one line during the life of request s
function automatic void bound_generations(int s, output int n, output int n_open);
  la_t own [$];
  int per_line [la_t];
  line_requests(s, own);
  foreach (txn[k]) begin
    la_t lines[$];
    if (!txn[k].accepted || txn[k].port < 0) continue;
    if (txn[k].t_addr > cycle || (txn[k].done && txn[k].t_done < txn[s].t_addr)) continue;
    if (!cacheable(txn[k].cache)) continue;
    line_requests(k, lines);
    foreach (lines[i]) begin
      if (!per_line.exists(lines[i])) per_line[lines[i]] = 0;
      per_line[lines[i]]++;
    end
  end
  n = 0;
  foreach (own[i]) if (per_line.exists(own[i]) && per_line[own[i]] > n) n = per_line[own[i]];
  n_open = 0;
  foreach (per_line[la]) if (per_line[la] > n_open) n_open = per_line[la];
  if (n > BOUND_RETRY_DEPTH + 26) n = BOUND_RETRY_DEPTH + 26;
  if (n_open > BOUND_RETRY_DEPTH + 26) n_open = BOUND_RETRY_DEPTH + 26;
  n = n + 2;
  n_open = n_open + 2;
endfunction

// older requests of the port in the direction of s that were open at its handshake
function automatic int bound_older_of(int s);
  int n;
  n = 0;
  foreach (txn[k])
    if (k != s && txn[k].accepted && txn[k].port == txn[s].port && txn[k].write == txn[s].write &&
        txn[k].t_addr < txn[s].t_addr && (!txn[k].done || txn[k].t_done > txn[s].t_addr))
      n++;
  return n;
endfunction

// Requests are picked up at the next check after their handshake, so up to
// BOUND_CHECK_EVERY stalled cycles of a request can be counted against it.
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    bound_base.delete();
    bound_weight = '{default: 1};
  end else begin
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
        apb_paddr >= 12'h100 && apb_paddr < 12'h140 && apb_paddr[1:0] == 0 && apb_pstrb[0])
      bound_weight[apb_paddr[5:2]] = apb_pwdata[7:0] == 0 ? 1 : int'(apb_pwdata[7:0]);

    for (int p = 0; p < PORTS; p++) begin
      if (s_axi_rvalid[p] && !s_axi_rready[p]) bound_stall_rd[p]++;
      if ((s_axi_bvalid[p] && !s_axi_bready[p]) ||
          (w_q[p].size() > 0 && txn[w_q[p][0]].accepted && !s_axi_wvalid[p]))
        bound_stall_wr[p]++;
    end

    if (cycle % BOUND_CHECK_EVERY == 0) begin
      int l;
      int w;
      int gone[$];
      longint unsigned floor_figure;
      l = bound_latency();
      w = bound_weight_max();
      floor_figure = bound_figure(1, 3, 3, w, l);
      foreach (bound_base[s]) if (!live.exists(s)) gone.push_back(s);
      foreach (gone[i]) bound_base.delete(gone[i]);
      foreach (live[s]) begin
        longint unsigned counted;
        longint unsigned stalls;
        if (!bound_base.exists(s))
          bound_base[s] = txn[s].write ? bound_stall_wr[txn[s].port] : bound_stall_rd[txn[s].port];
        stalls = (txn[s].write ? bound_stall_wr[txn[s].port] : bound_stall_rd[txn[s].port]) -
                 bound_base[s];
        counted = cycle - txn[s].t_addr - stalls;
        if (counted > bound_oldest) bound_oldest = counted;
        if (counted <= floor_figure || txn[s].barked) continue;
        begin
          int n;
          int n_open;
          int older;
          longint unsigned figure;
          bound_generations(s, n, n_open);
          older = bound_older_of(s);
          figure = bound_figure(1 + older, n, n_open, w, l);
          bound_checked++;
          if (counted > figure) begin
            txn[s].barked = 1;
            bound_fired++;
            fail($sformatf("completion bound: serial %0d port %0d %s id %02x addr %010x open for %0d counted cycles, its bound is %0d (%0d older, %0d and %0d lock generations, weight %0d, latency %0d)",
                           s, txn[s].port, txn[s].write ? "write" : "read", txn[s].id,
                           txn[s].addr, counted, figure, older, n, n_open, w, l));
          end
        end
      end
    end
  end
end

final
  if (bound_oldest > 0)
    $display("completion bound: oldest request %0d counted cycles, lone-request figure %0d, %0d requests past it checked in full",
             bound_oldest, bound_figure(1, 3, 3, bound_weight_max(), bound_lat_max), bound_checked);
