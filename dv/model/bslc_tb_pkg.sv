package bslc_tb_pkg;

  // GEOMETRY
  localparam int PORTS = 4;
  localparam int SLICES = 4;
  localparam int BANKS = 16;            // data entries per slice are BANKS * ROWS in both builds
  localparam int DEC_SKEWS = 2;
  localparam int DEC_WAYS = 12;
  localparam int DEC_BANKS = DEC_SKEWS * DEC_WAYS;
  localparam int LINE_BYTES = 64;
  localparam int BEAT_BYTES = 32;
  localparam int ROW_FIELD_W = 10;
  localparam int COL_CHECK_LSB = 256;

  // TAG AND REVERSE-POINTER WORDS
  // Tag words are held at the decoupled width in both builds. The skewed
  // word leaves bits 59 to 46 zero.
  localparam int TE_TAG_LSB = 0;
  localparam int TE_PART_LSB = 32;
  localparam int TE_EPOCH_BIT = 36;
  localparam int TE_DIRTY_BIT = 37;
  localparam int TE_VALID_BIT = 38;
  localparam int TE_FPTR_LSB = 39;
  localparam int TE_FPTR_W = 14;
  localparam int TE_WORD_SKEW_W = 46;
  localparam int TE_WORD_DEC_W = 60;
  localparam int RP_WAY_LSB = 0;
  localparam int RP_ROW_LSB = 4;
  localparam int RP_SKEW_BIT = 14;
  localparam int RP_VALID_BIT = 15;
  localparam int RP_WORD_W = 22;

  typedef bit [TE_WORD_DEC_W-1:0] tag_word_t;
  typedef bit [RP_WORD_W-1:0] rp_word_t;

  // The testbench top sets this once at time zero from its BUILD parameter.
  bit dec_build;

  localparam bit [1:0] FIXED = 2'd0;
  localparam bit [1:0] INCR = 2'd1;
  localparam bit [1:0] WRAP = 2'd2;
  localparam bit [1:0] OKAY = 2'd0;
  localparam bit [1:0] SLVERR = 2'd2;
  localparam bit [1:0] DECERR = 2'd3;

  // AxCACHE encodings used by the tests
  localparam bit [3:0] CACHE_WBACK = 4'b1111;      // read and write allocate
  localparam bit [3:0] CACHE_NOALLOC = 4'b0011;    // Normal non-cacheable bufferable
  localparam bit [3:0] CACHE_DEVICE = 4'b0001;
  localparam bit [3:0] CACHE_RALLOC = 4'b0111;     // read allocate only
  localparam bit [3:0] CACHE_WALLOC = 4'b1011;     // write allocate only
  localparam bit [3:0] CACHE_NONE_ALLOC = 4'b0010; // modifiable, no allocate hint

  localparam bit [7:0] MID_REFETCH = 8'h40;
  localparam bit [7:0] MID_ERROUT = 8'h41;
  localparam bit [7:0] MID_PASS = 8'h80;

  // EXPECTED RESPONSE MODES
  localparam int EXP_DEFAULT = 0;
  localparam int EXP_ANY = 1;
  localparam int EXP_EXACT = 2;

  typedef bit [39:0] addr_t;
  typedef bit [33:0] la_t;

  // Loop bounds held in variables, so that Verilator keeps the large loops
  // rolled instead of unrolling them into one huge function.
  int loop_line_bytes = LINE_BYTES;
  int loop_beat_bytes = BEAT_BYTES;
  int loop_nibbles = 8;
  int loop_rounds = 6;
  int loop_pairs = 16;

  // SIMULATION STATE
  longint unsigned cycle;
  longint unsigned request_bound = 42312048;   // completion bound of one request
  int unsigned progress_bound = 4096;          // counted cycles without a handshake
  int unsigned quiet_cycles;
  bit progress_barked;
  int unsigned errors;
  bit verbose;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // IDF
  localparam bit [3:0] SBOX [16] = '{4'hC, 4'h5, 4'h6, 4'hB, 4'h9, 4'h0, 4'hA, 4'hD,
                                     4'h3, 4'hE, 4'hF, 4'h8, 4'h4, 4'h7, 4'h1, 4'h2};
  localparam bit [31:0] RC [6] = '{32'h243F6A88, 32'h85A308D3, 32'h13198A2E,
                                   32'h03707344, 32'hA4093822, 32'h299F31D0};

  function automatic bit [31:0] rotl(bit [31:0] x, int n);
    return (x << n) | (x >> (32 - n));
  endfunction

  function automatic bit [31:0] idf_f(bit [31:0] x, bit [31:0] k);
    bit [31:0] u;
    bit [31:0] s;
    u = x ^ k;
    for (int n = 0; n < loop_nibbles; n++) s[4*n+:4] = SBOX[u[4*n+:4]];
    return s ^ rotl(s, 5) ^ rotl(s, 17);
  endfunction

  function automatic bit [63:0] idf_lane(bit [127:0] key, bit [1:0] lane, bit [31:0] tag);
    bit [31:0] l;
    bit [31:0] r;
    bit [31:0] t;
    bit [31:0] w [4];
    for (int j = 0; j < 4; j++) w[j] = key[32*j+:32];
    l = {30'b0, lane};
    r = tag;
    for (int i = 0; i < loop_rounds; i++) begin
      t = l ^ idf_f(r, w[i%4] ^ rotl(w[(i+1)%4], 13) ^ RC[i]);
      l = r;
      r = t;
    end
    return {l, r};
  endfunction

  function automatic bit [191:0] idf_concat(bit [127:0] key, bit [31:0] tag);
    return {idf_lane(key, 2, tag), idf_lane(key, 1, tag), idf_lane(key, 0, tag)};
  endfunction

  // Bank b of the decoupled build is way b % 12 of skew b / 12, and skew s
  // takes row field s of lane 0, which is field s of the skewed concatenation.
  function automatic int idf_row(bit [127:0] key, bit [31:0] tag, int bank, int rows);
    bit [191:0] c;
    bit [63:0] o;
    if (dec_build) begin
      o = idf_lane(key, 0, tag);
      return int'(o[ROW_FIELD_W*(bank/DEC_WAYS)+:ROW_FIELD_W]) & (rows - 1);
    end
    c = idf_concat(key, tag);
    return int'(c[ROW_FIELD_W*bank+:ROW_FIELD_W]) & (rows - 1);
  endfunction

  // ADDRESS MAPPING
  function automatic bit [1:0] fold_high(la_t la);
    bit [1:0] f;
    f = 0;
    for (int i = 1; i <= loop_pairs; i++) f ^= la[2*i+:2];
    return f;
  endfunction

  function automatic int slice_of(la_t la);
    return int'(fold_high(la) ^ la[1:0]);
  endfunction

  function automatic bit [31:0] tag_of(la_t la);
    return la[33:2];
  endfunction

  function automatic la_t la_of(int slice, bit [31:0] tag);
    la_t la;
    la = {tag, 2'b00};
    la[1:0] = fold_high(la) ^ slice[1:0];
    return la;
  endfunction

  function automatic addr_t pa_of(la_t la);
    return {la, 6'b0};
  endfunction

  // KEYS TAKEN BY THE BLOCK, SLOT = COUNT MOD 2
  bit [127:0] keys_taken [$];
  bit [127:0] slot_key [2];

  // BACKING MEMORY
  bit [511:0] mem_img [la_t];
  bit [511:0] base_img [la_t];   // memory snapshot at the last reset of the block
  bit base_from_snapshot;

  function automatic bit [7:0] init_byte(addr_t a);
    bit [63:0] h;
    h = {24'h9E3779, a} * 64'hBF58476D1CE4E5B9;
    h = h ^ (h >> 29);
    return h[7:0] ^ h[39:32];
  endfunction

  function automatic bit [511:0] init_line(la_t la);
    bit [511:0] v;
    for (int b = 0; b < loop_line_bytes; b++) v[8*b+:8] = init_byte({la, b[5:0]});
    return v;
  endfunction

  function automatic bit [511:0] mem_line(la_t la);
    if (mem_img.exists(la)) return mem_img[la];
    return init_line(la);
  endfunction

  function automatic bit [7:0] base_byte(addr_t a);
    la_t la;
    la = a[39:6];
    if (base_from_snapshot) begin
      if (base_img.exists(la)) return base_img[la][8*a[5:0]+:8];
    end
    return init_byte(a);
  endfunction

  // AXI BEAT ADDRESSING
  function automatic addr_t beat_addr(addr_t addr, bit [2:0] size, bit [7:0] len, bit [1:0] burst,
                                      int beat);
    addr_t nbytes;
    addr_t aligned;
    addr_t wrap_bytes;
    addr_t lower;
    nbytes = addr_t'(1) << size;
    aligned = addr & ~(nbytes - 1);
    if (beat == 0 || burst == FIXED) return addr;
    if (burst == WRAP) begin
      wrap_bytes = nbytes * (addr_t'(len) + 1);
      lower = addr & ~(wrap_bytes - 1);
      return lower + ((aligned - lower + addr_t'(beat) * nbytes) % wrap_bytes);
    end
    return aligned + addr_t'(beat) * nbytes;
  endfunction

  // byte lanes written or read by one beat
  function automatic bit [31:0] beat_lanes(addr_t addr, bit [2:0] size, bit [7:0] len,
                                           bit [1:0] burst, int beat);
    addr_t a;
    addr_t nbytes;
    addr_t top;
    bit [31:0] m;
    a = beat_addr(addr, size, len, burst, beat);
    nbytes = addr_t'(1) << size;
    top = (a & ~(nbytes - 1)) + nbytes;
    m = 0;
    for (addr_t x = a; x < top; x++) m[x[4:0]] = 1'b1;
    return m;
  endfunction

  // TRANSACTIONS
  typedef struct {
    int port;
    bit write;
    bit [7:0] id;
    addr_t addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [3:0] cache;
    bit [3:0] user;
    bit [2:0] prot;
    bit [3:0] qos;
    bit lock;
    bit no_check;               // the test checks the data itself
    longint unsigned t_issue;
    longint unsigned t_addr;
    longint unsigned t_first;
    longint unsigned t_data;    // first R beat
    longint unsigned t_done;
    bit accepted;
    bit done;
    bit barked;
    int beats;                  // R beats received or W beats sent
    bit [1:0] resp;
    int exp_mode;
    bit [1:0] exp_resp;
  } txn_t;

  txn_t txn [int];
  bit [255:0] wdata [int][$];
  bit [31:0] wstrb [int][$];
  bit [255:0] rdata [int][$];
  bit [1:0] rresp [int][$];
  int next_serial = 1;

  // per port command queues, written by the tests and drained by the BFMs
  int ar_q [PORTS][$];
  int aw_q [PORTS][$];
  int w_q [PORTS][$];
  int rd_out [PORTS][bit [7:0]][$];
  int wr_out [PORTS][bit [7:0]][$];
  int live [int];              // accepted and not complete
  int pending_cmds;
  int open_rd [PORTS];
  int open_wr [PORTS];
  int line_open [PORTS];       // read whose line request is part sent
  int dn_open [SLICES];        // downstream transactions not yet answered

  // BFM knobs
  int rready_pct [PORTS] = '{100, 100, 100, 100};
  int bready_pct [PORTS] = '{100, 100, 100, 100};
  int ar_gap_max [PORTS] = '{0, 0, 0, 0};
  int aw_gap_max [PORTS] = '{0, 0, 0, 0};
  int w_gap_max [PORTS] = '{0, 0, 0, 0};
  int max_rd_out [PORTS] = '{64, 64, 64, 64};
  int max_wr_out [PORTS] = '{64, 64, 64, 64};
  int rd_inflight [PORTS];
  int wr_inflight [PORTS];
  longint unsigned r_beats [PORTS];

  // lines where an error response is allowed, and lines whose data the tests gave up
  bit err_ok [la_t];
  bit lost [la_t];
  bit no_alloc [la_t];        // must not be resident at the end

  // BYTE HISTORY
  typedef struct {
    int serial;
    bit [7:0] val;
    longint unsigned t_start;
  } hent_t;
  hent_t hist [addr_t][$];
  longint unsigned min_open_ar;

  function automatic void model_reset();
    hist.delete();
    live.delete();
    for (int p = 0; p < PORTS; p++) begin
      ar_q[p].delete();
      aw_q[p].delete();
      w_q[p].delete();
      rd_out[p].delete();
      wr_out[p].delete();
      rd_inflight[p] = 0;
      wr_inflight[p] = 0;
      open_rd[p] = 0;
      open_wr[p] = 0;
      line_open[p] = 0;
    end
    foreach (txn[s]) if (!txn[s].done) txn[s].done = 1'b1;
    base_img = mem_img;
    base_from_snapshot = 1'b1;
    pending_cmds = 0;
  endfunction

  function automatic bit cacheable(bit [3:0] cache);
    return cache[1] && cache[3:2] != 2'b00;
  endfunction

  function automatic longint unsigned t_done_of(int serial);
    if (serial == 0) return 0;
    if (!txn[serial].done) return 64'hFFFF_FFFF_FFFF_FFFF;
    return txn[serial].t_done;
  endfunction

  function automatic bit orders(int later, int earlier);
    // a completed OKAY write that started after the earlier one completed, or a
    // same-ID successor from the same port, overwrites it
    if (later == 0 || later == earlier) return 0;
    if (!txn[later].done || txn[later].resp != OKAY) return 0;
    if (earlier == 0) return 1;
    if (txn[later].t_first > t_done_of(earlier)) return 1;
    if (txn[later].port == txn[earlier].port && later > earlier &&
        (txn[later].id == txn[earlier].id ||
         (cacheable(txn[later].cache) && cacheable(txn[earlier].cache))))
      return 1;
    return 0;
  endfunction

  function automatic bit superseded(addr_t a, int idx, longint unsigned ta);
    int s;
    s = hist[a][idx].serial;
    for (int j = 0; j < hist[a].size(); j++) begin
      int s2;
      s2 = hist[a][j].serial;
      if (j != idx && orders(s2, s) && txn[s2].t_done < ta) return 1;
    end
    return 0;
  endfunction

  function automatic void prune(addr_t a);
    if (!hist.exists(a)) return;
    for (int i = hist[a].size() - 1; i >= 0; i--)
      if (superseded(a, i, min_open_ar)) hist[a].delete(i);
  endfunction

  function automatic void hist_touch(addr_t a);
    hent_t e;
    if (hist.exists(a)) return;
    e.serial = 0;
    e.val = base_byte(a);
    e.t_start = 0;
    hist[a].push_back(e);
  endfunction

  // byte value allowed for a read accepted at ta whose beat came back at tr
  hent_t last_cands [$];        // candidates of the last byte_ok call

  function automatic bit byte_ok(addr_t a, bit [7:0] v, longint unsigned ta, longint unsigned tr,
                                 output string seen);
    bit ok;
    seen = "";
    last_cands.delete();
    // the allowed values are written out for a failure only, because every
    // byte of every beat comes through here
    if (!hist.exists(a)) begin
      ok = v == base_byte(a);
      if (!ok) seen = $sformatf("%02x", base_byte(a));
      return ok;
    end
    prune(a);
    ok = 0;
    for (int i = 0; i < hist[a].size(); i++) begin
      if (hist[a][i].t_start > tr) continue;
      if (superseded(a, i, ta)) continue;
      last_cands.push_back(hist[a][i]);
      if (hist[a][i].val == v) ok = 1;
    end
    if (!ok)
      foreach (last_cands[i])
        seen = {seen, $sformatf("%02x/%0d ", last_cands[i].val, last_cands[i].serial)};
    return ok;
  endfunction

  // LINE ATOMICITY
  // Where a byte has exactly two candidate values and one write is known to
  // take effect after the other, the read shows the later write or not. Within
  // one line request a cacheable read must not show a cacheable line write for
  // some bytes and hide it for others.
  bit [1:0] atom [int][la_t][int];

  // write e took effect before write w could
  function automatic bit precedes(int e, int w);
    if (w == 0) return 0;
    if (e == 0) return 1;
    if (txn[e].done && txn[e].t_done < txn[w].t_first) return 1;
    return txn[e].port == txn[w].port && e < w &&
           (txn[e].id == txn[w].id || (cacheable(txn[e].cache) && cacheable(txn[w].cache)));
  endfunction

  function automatic void atom_note(int s, addr_t a, bit [7:0] v);
    int newer;
    int w;
    if (last_cands.size() != 2 || last_cands[0].val == last_cands[1].val) return;
    if (precedes(last_cands[0].serial, last_cands[1].serial)) newer = 1;
    else if (precedes(last_cands[1].serial, last_cands[0].serial)) newer = 0;
    else return;
    w = last_cands[newer].serial;
    if (w == 0 || !cacheable(txn[w].cache) || !cacheable(txn[s].cache)) return;
    if (!atom.exists(s) || !atom[s].exists(a[39:6]) || !atom[s][a[39:6]].exists(w))
      atom[s][a[39:6]][w] = 2'b00;
    atom[s][a[39:6]][w] |= (v == last_cands[newer].val) ? 2'b01 : 2'b10;
  endfunction

  function automatic void atom_check(int s);
    bit [1:0] seen [la_t][int];
    if (!atom.exists(s)) return;
    seen = atom[s];
    foreach (seen[la, w])
      if (seen[la][w] == 2'b11)
        fail($sformatf("read serial %0d shows line write %0d in part of line %09x", s, w, la));
    atom.delete(s);
  endfunction

  function automatic bit line_err_ok(addr_t addr, bit [7:0] len, bit [2:0] size);
    la_t first;
    la_t last;
    first = addr[39:6];
    last = (addr + ((addr_t'(len) + 1) << size) - 1) >> 6;
    for (la_t la = first; la <= last; la++) if (err_ok.exists(la) || lost.exists(la)) return 1;
    return 0;
  endfunction

  function automatic void check_resp(int s, bit [1:0] resp, string what);
    case (txn[s].exp_mode)
      EXP_ANY: ;
      EXP_EXACT:
        if (resp != txn[s].exp_resp)
          fail($sformatf("%s serial %0d port %0d id %02x addr %010x: resp %0d, expected %0d", what,
                         s, txn[s].port, txn[s].id, txn[s].addr, resp, txn[s].exp_resp));
      default:
        if (resp != OKAY && !line_err_ok(txn[s].addr, txn[s].len, txn[s].size))
          fail($sformatf("%s serial %0d port %0d id %02x addr %010x: unexpected resp %0d", what, s,
                         txn[s].port, txn[s].id, txn[s].addr, resp));
    endcase
  endfunction

  // TRANSITION STATE
  // The transition monitor of the testbench keeps these from the test-visible
  // signals after checking them against the Key port and Rows rules.
  bit cur_slot;                              // slot of the current key
  bit in_transition;
  int reloc_ptr [SLICES];                    // pointer P of each slice
  bit [SLICES-1:0] reloc_busy;
  int epochs_done;                           // transitions finished since reset
  bit key_pending;                           // a new key is in and its transition has not begun
  bit rekey_en;                              // CTRL.REKEY_EN as last written
  int reloc_period = 64;                     // RELOC_PERIOD as last written

  // Cacheable line requests accepted per slice. A transition owes one row per
  // period of them, counted from its start. Requests still open at the start
  // may reach the slice before or after it, so they widen the bound.
  longint unsigned slice_access [SLICES];
  longint unsigned access_base [SLICES];
  longint unsigned open_at_start [SLICES];
  int rows_base [SLICES];
  int rows_base_hi [SLICES];                 // upper bound of the rows owed at the last period change
  int period_base [SLICES];
  bit period_moved;                          // RELOC_PERIOD written during the transition

  function automatic int line_count(int s, int slice);
    la_t la;
    la_t prev;
    int n;
    n = 0;
    for (int k = 0; k <= int'(txn[s].len); k++) begin
      la = beat_addr(txn[s].addr, txn[s].size, txn[s].len, txn[s].burst, k) >> 6;
      if ((k == 0 || la != prev) && slice_of(la) == slice) n++;
      prev = la;
    end
    return n;
  endfunction

  function automatic void count_access(int s);
    if (!cacheable(txn[s].cache)) return;
    for (int m = 0; m < SLICES; m++) slice_access[m] += longint'(line_count(s, m));
  endfunction

  function automatic int period_of(int value);
    return value[15:0] == 0 ? 1 : int'(value[15:0]);
  endfunction

  // rows a slice owes since the transition began, at least (upper 0) or at most (upper 1)
  function automatic int rows_owed(int slice, bit upper, int rows);
    longint unsigned n;
    longint unsigned owed;
    n = slice_access[slice] - access_base[slice];
    if (upper) n += open_at_start[slice];
    owed = longint'(upper ? rows_base_hi[slice] : rows_base[slice]) + n / longint'(period_base[slice]);
    // the design may keep the part of a period counted before a change
    if (upper && period_moved) owed++;
    if (owed > longint'(rows)) owed = rows;
    return int'(owed);
  endfunction

  function automatic void transition_begins();
    for (int m = 0; m < SLICES; m++) begin
      access_base[m] = slice_access[m];
      open_at_start[m] = 0;
      rows_base[m] = 0;
      rows_base_hi[m] = 0;
      period_base[m] = period_of(reloc_period);
    end
    foreach (live[s])
      if (cacheable(txn[s].cache))
        for (int m = 0; m < SLICES; m++) open_at_start[m] += longint'(line_count(s, m));
    period_moved = 0;
  endfunction

  // a new period counts from the accesses after the write
  function automatic void period_written(int value, int rows);
    reloc_period = value;
    if (!in_transition) return;
    for (int m = 0; m < SLICES; m++) begin
      rows_base_hi[m] = rows_owed(m, 1, rows);
      rows_base[m] = rows_owed(m, 0, rows);
      access_base[m] = slice_access[m];
      period_base[m] = period_of(value);
    end
    period_moved = 1;
  endfunction

  function automatic void transition_reset();
    cur_slot = 0;
    in_transition = 0;
    reloc_busy = 0;
    epochs_done = 0;
    key_pending = 0;
    rekey_en = 0;
    reloc_period = 64;
    period_moved = 0;
    for (int m = 0; m < SLICES; m++) begin
      reloc_ptr[m] = 0;
      period_base[m] = 1;
    end
  endfunction

  // Rows section rule for a valid entry of tag t in bank b, row r, epoch e; empty when accepted
  function automatic string row_rule(bit [31:0] tag, int bank, int row, bit epoch, int ptr,
                                     int rows);
    int own;
    int old_row;
    if (!in_transition && epoch != cur_slot)
      return $sformatf("epoch %0d outside a transition, current slot %0d", epoch, cur_slot);
    own = idf_row(slot_key[epoch], tag, bank, rows);
    if (own != row) return $sformatf("its epoch %0d key gives row %0d", epoch, own);
    if (!in_transition) return "";
    if (epoch == cur_slot) begin
      if (row < ptr) return $sformatf("current-slot entry below the pointer %0d", ptr);
      return "";
    end
    old_row = idf_row(slot_key[cur_slot], tag, bank, rows);
    if (old_row >= ptr)
      return $sformatf("next-slot entry whose current-key row %0d is not below the pointer %0d",
                       old_row, ptr);
    return "";
  endfunction

  // row that a lookup of the tag uses in a bank for pointer ptr
  function automatic int lookup_row(bit [31:0] tag, int bank, int ptr, int rows);
    int old_row;
    old_row = idf_row(slot_key[cur_slot], tag, bank, rows);
    if (!in_transition || old_row >= ptr) return old_row;
    return idf_row(slot_key[!cur_slot], tag, bank, rows);
  endfunction

  // MODEL HOOKS CALLED BY THE BFMS

  function automatic void on_ar(int s);
    open_rd[txn[s].port]++;
    if (open_rd[txn[s].port] > 32)
      fail($sformatf("port %0d accepted a read with 32 outstanding", txn[s].port));
    if (verbose)
      $display("[%0d] port %0d AR id %02x serial %0d addr %010x len %0d size %0d burst %0d cache %0h",
               cycle, txn[s].port, txn[s].id, s, txn[s].addr, txn[s].len, txn[s].size,
               txn[s].burst, txn[s].cache);
    txn[s].accepted = 1;
    txn[s].t_addr = cycle;
    txn[s].t_first = cycle;
    count_access(s);
    rd_out[txn[s].port][txn[s].id].push_back(s);
    live[s] = 1;
  endfunction

  function automatic void on_r(int port, bit [7:0] id, bit [255:0] data, bit [1:0] resp, bit last);
    int s;
    int beat;
    bit [31:0] lanes;
    addr_t a;
    addr_t base;
    string seen;
    r_beats[port]++;
    if (!rd_out[port].exists(id) || rd_out[port][id].size() == 0) begin
      fail($sformatf("port %0d R beat with id %02x and no read outstanding", port, id));
      return;
    end
    s = rd_out[port][id][0];
    beat = txn[s].beats;

    // the beats of one line request are never split by another ID
    if (line_open[port] != 0 && line_open[port] != s)
      fail($sformatf("port %0d id %02x serial %0d beat %0d inside the line request of serial %0d",
                     port, id, s, beat, line_open[port]));
    if (cacheable(txn[s].cache) && beat < int'(txn[s].len) &&
        beat_addr(txn[s].addr, txn[s].size, txn[s].len, txn[s].burst, beat + 1) >> 6 ==
        beat_addr(txn[s].addr, txn[s].size, txn[s].len, txn[s].burst, beat) >> 6)
      line_open[port] = s;
    else line_open[port] = 0;
    if (verbose)
      $display("[%0d] port %0d R id %02x serial %0d beat %0d resp %0d data %064x", cycle, port, id,
               s, beat, resp, data);
    if (beat == 0) txn[s].t_data = cycle;
    rdata[s].push_back(data);
    rresp[s].push_back(resp);
    if (resp > txn[s].resp) txn[s].resp = resp;
    if (last != (beat == int'(txn[s].len)))
      fail($sformatf("port %0d id %02x serial %0d: RLAST %0d on beat %0d of %0d", port, id, s,
                     last, beat, txn[s].len + 1));
    if (resp == OKAY && !txn[s].no_check && !lost.exists(txn[s].addr[39:6])) begin
      lanes = beat_lanes(txn[s].addr, txn[s].size, txn[s].len, txn[s].burst, beat);
      base = beat_addr(txn[s].addr, txn[s].size, txn[s].len, txn[s].burst, beat) & ~addr_t'(31);
      for (int b = 0; b < loop_beat_bytes; b++) begin
        if (!lanes[b]) continue;
        a = base + addr_t'(b);
        if (lost.exists(a[39:6])) continue;
        if (!byte_ok(a, data[8*b+:8], txn[s].t_addr, cycle, seen)) begin
          fail($sformatf("port %0d id %02x serial %0d beat %0d: byte %010x read %02x, allowed %s",
                         port, id, s, beat, a, data[8*b+:8], seen));
          break;
        end
        atom_note(s, a, data[8*b+:8]);
      end
    end
    txn[s].beats++;
    if (last || txn[s].beats > int'(txn[s].len)) begin
      txn[s].done = 1;
      txn[s].t_done = cycle;
      void'(rd_out[port][id].pop_front());
      live.delete(s);
      pending_cmds--;
      open_rd[port]--;
      rd_inflight[port]--;
      atom_check(s);
      check_resp(s, txn[s].resp, "read");
    end
  endfunction

  function automatic void on_aw(int s);
    open_wr[txn[s].port]++;
    if (open_wr[txn[s].port] > 16)
      fail($sformatf("port %0d accepted a write with 16 outstanding", txn[s].port));
    if (verbose)
      $display("[%0d] port %0d AW id %02x serial %0d addr %010x len %0d size %0d burst %0d cache %0h",
               cycle, txn[s].port, txn[s].id, s, txn[s].addr, txn[s].len, txn[s].size,
               txn[s].burst, txn[s].cache);
    txn[s].accepted = 1;
    txn[s].t_addr = cycle;
    if (txn[s].beats == 0) txn[s].t_first = cycle;
    count_access(s);
    wr_out[txn[s].port][txn[s].id].push_back(s);
    live[s] = 1;
  endfunction

  function automatic void on_w(int s, int beat);
    bit [31:0] lanes;
    addr_t base;
    addr_t a;
    hent_t e;
    if (beat == 0 && !txn[s].accepted) txn[s].t_first = cycle;
    lanes = beat_lanes(txn[s].addr, txn[s].size, txn[s].len, txn[s].burst, beat) & wstrb[s][beat];
    base = beat_addr(txn[s].addr, txn[s].size, txn[s].len, txn[s].burst, beat) & ~addr_t'(31);
    for (int b = 0; b < loop_beat_bytes; b++) begin
      if (!lanes[b]) continue;
      a = base + addr_t'(b);
      hist_touch(a);
      // a FIXED burst writes one byte again, and its later beat wins
      if (hist[a][$].serial == s) begin
        hist[a][$].val = wdata[s][beat][8*b+:8];
        continue;
      end
      e.serial = s;
      e.val = wdata[s][beat][8*b+:8];
      e.t_start = cycle;
      hist[a].push_back(e);
    end
    txn[s].beats++;
  endfunction

  function automatic void on_b(int port, bit [7:0] id, bit [1:0] resp);
    int s;
    if (!wr_out[port].exists(id) || wr_out[port][id].size() == 0) begin
      fail($sformatf("port %0d B with id %02x and no write outstanding", port, id));
      return;
    end
    s = wr_out[port][id].pop_front();
    if (txn[s].beats != int'(txn[s].len) + 1)
      fail($sformatf("port %0d id %02x serial %0d: B after %0d of %0d W beats", port, id, s,
                     txn[s].beats, txn[s].len + 1));
    txn[s].resp = resp;
    txn[s].done = 1;
    txn[s].t_done = cycle;
    live.delete(s);
    pending_cmds--;
    open_wr[port]--;
    wr_inflight[port]--;
    check_resp(s, resp, "write");
  endfunction

  // once per cycle: handshake is any upstream R or B or downstream transfer, and
  // stalled is a cycle that the completion bound does not count
  function automatic void model_tick(bit handshake, bit stalled, bit [PORTS-1:0] wvalid);
    longint unsigned m;
    bit starved;
    starved = 0;
    for (int p = 0; p < PORTS; p++)
      if (w_q[p].size() > 0 && txn[w_q[p][0]].accepted && !wvalid[p]) starved = 1;
    if (live.size() == 0 || handshake) quiet_cycles = 0;
    else if (!stalled && !starved) quiet_cycles++;
    if (quiet_cycles > progress_bound && !progress_barked) begin
      progress_barked = 1;
      fail($sformatf("progress watchdog: %0d requests open and no handshake for %0d counted cycles",
                     live.size(), progress_bound));
      foreach (live[s])
        $display("  open serial %0d port %0d %s id %02x addr %010x len %0d size %0d burst %0d cache %0h since %0d, %0d beats",
                 s, txn[s].port, txn[s].write ? "write" : "read", txn[s].id, txn[s].addr, txn[s].len,
                 txn[s].size, txn[s].burst, txn[s].cache, txn[s].t_addr, txn[s].beats);
    end
    m = cycle;
    foreach (live[s]) begin
      if (!txn[s].write && txn[s].t_addr < m) m = txn[s].t_addr;
      if (!txn[s].barked && cycle - txn[s].t_addr > request_bound) begin
        txn[s].barked = 1;
        fail($sformatf("watchdog: serial %0d port %0d %s id %02x addr %010x open for %0d cycles",
                       s, txn[s].port, txn[s].write ? "write" : "read", txn[s].id, txn[s].addr,
                       cycle - txn[s].t_addr));
      end
    end
    min_open_ar = m;
  endfunction

  // COMMANDS
  function automatic int new_txn(int port, bit write, bit [7:0] id, addr_t addr, int len, int size,
                                 bit [1:0] burst, bit [3:0] cache, bit [3:0] user);
    int s;
    txn_t t;
    s = next_serial++;
    // keep INCR bursts inside their 4 KiB page by moving the start down
    if (burst == INCR) begin
      addr_t bytes;
      addr_t start;
      bytes = addr_t'(len + 1) << size;
      start = addr & ~((addr_t'(1) << size) - 1);
      if ((start >> 12) != ((start + bytes - 1) >> 12)) addr = ((start | 40'hFFF) + 1) - bytes;
    end
    t = '{default: 0};
    t.port = port;
    t.write = write;
    t.id = id;
    t.addr = addr;
    t.len = len[7:0];
    t.size = size[2:0];
    t.burst = burst;
    t.cache = cache;
    t.user = user;
    t.t_issue = cycle;
    txn[s] = t;
    pending_cmds++;
    return s;
  endfunction

  function automatic int rd(int port, bit [7:0] id, addr_t addr, int len = 0, int size = 5,
                            bit [1:0] burst = INCR, bit [3:0] cache = CACHE_WBACK,
                            bit [3:0] user = 0);
    int s;
    s = new_txn(port, 0, id, addr, len, size, burst, cache, user);
    ar_q[port].push_back(s);
    return s;
  endfunction

  // strb_mode 0: every lane of the beat, 1: random subset, 2: given in wstrb by the caller
  function automatic int wr(int port, bit [7:0] id, addr_t addr, int len = 0, int size = 5,
                            bit [1:0] burst = INCR, bit [3:0] cache = CACHE_WBACK,
                            bit [3:0] user = 0, int strb_mode = 0);
    int s;
    bit [255:0] d;
    s = new_txn(port, 1, id, addr, len, size, burst, cache, user);
    for (int k = 0; k <= len; k++) begin
      for (int j = 0; j < 8; j++) d[32*j+:32] = $urandom;
      wdata[s].push_back(d);
      if (strb_mode == 1) wstrb[s].push_back($urandom);
      else wstrb[s].push_back(32'hFFFF_FFFF);
    end
    aw_q[port].push_back(s);
    w_q[port].push_back(s);
    return s;
  endfunction

  function automatic void expect_resp(int s, bit [1:0] resp);
    txn[s].exp_mode = EXP_EXACT;
    txn[s].exp_resp = resp;
  endfunction

  function automatic bit all_done();
    for (int p = 0; p < PORTS; p++)
      if (ar_q[p].size() || aw_q[p].size() || w_q[p].size()) return 0;
    for (int m = 0; m < SLICES; m++) if (dn_open[m] != 0) return 0;
    return live.size() == 0 && pending_cmds == 0;
  endfunction

  function automatic bit [511:0] read_line_data(int s);
    bit [511:0] v;
    v = {rdata[s][1], rdata[s][0]};
    return v;
  endfunction

  // final value of one byte, after all traffic
  function automatic bit final_ok(addr_t a, bit [7:0] v, output string seen);
    return byte_ok(a, v, cycle + 1, cycle + 1, seen);
  endfunction

  // DOWNSTREAM MEMORY KNOBS
  int dn_rd_lat [SLICES] = '{100, 100, 100, 100};
  int dn_wr_lat [SLICES] = '{100, 100, 100, 100};
  int dn_jitter = 0;
  int dn_ar_ready_pct = 100;
  int dn_aw_ready_pct = 100;
  int dn_w_ready_pct = 100;
  int dn_rd_err_pct = 0;
  int dn_wr_err_pct = 0;
  bit [1:0] dn_rd_err [la_t];    // injected read response per line
  bit [1:0] dn_wr_err [la_t];
  int dn_rd_err_count [la_t];    // remaining injections, 0 = every time
  int dn_wr_err_count [la_t];
  bit [1:0] dn_rd_beat_err [la_t][$];  // per-beat codes of the next read of the line
  int dn_b_delay [la_t];         // extra cycles before the B of a write of the line
  int dn_b_lat [la_t];           // cycles from WLAST to the B of a write of the line, for dn_wr_lat
  int dn_rd_lat_line [la_t][$];  // latency of the next reads of a line, the last one kept
  bit dn_rd_hold [la_t];         // no read of the line starts its R beats while set
  bit dn_b_hold [la_t];          // no B of a write of the line is sent while set
  int dn_lat_seen;               // longest response time given, holds included
  bit dn_strict = 1;             // no overlapping downstream line accesses from the slices
  bit dn_open_check = 1;         // fail a slice read or write of a line whose slice write is open
  bit dn_reorder;                // answer reads and later writes of a line ahead of its open write
  longint unsigned dn_reordered [SLICES];   // reads and writes answered ahead of an open write
  longint unsigned dn_r_busy [SLICES];
  longint unsigned dn_ar_count [SLICES];
  longint unsigned dn_aw_count [SLICES];
  longint unsigned dn_err_given;

  typedef struct {
    int master;
    bit write;
    bit [7:0] id;
    addr_t addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [3:0] cache;
    bit [2:0] prot;
    bit lock;
    bit [3:0] qos;
    longint unsigned t;
  } dn_req_t;
  dn_req_t dn_log [$];
  dn_req_t dn_b_log [$];         // B responses, t is the cycle BVALID rises
  bit dn_log_en;
  longint unsigned dn_fill_done [la_t];   // cycle of the last R beat of a slice read

  function automatic bit [1:0] dn_pick_err(bit write, la_t la);
    bit [1:0] e;
    e = OKAY;
    if (!write && dn_rd_err.exists(la)) begin
      e = dn_rd_err[la];
      if (dn_rd_err_count.exists(la) && dn_rd_err_count[la] > 0) begin
        dn_rd_err_count[la]--;
        if (dn_rd_err_count[la] == 0) dn_rd_err.delete(la);
      end
    end else if (write && dn_wr_err.exists(la)) begin
      e = dn_wr_err[la];
      if (dn_wr_err_count.exists(la) && dn_wr_err_count[la] > 0) begin
        dn_wr_err_count[la]--;
        if (dn_wr_err_count[la] == 0) dn_wr_err.delete(la);
      end
    end else if (!write && dn_rd_err_pct > 0 && $urandom_range(99) < dn_rd_err_pct) begin
      e = $urandom_range(1) ? SLVERR : DECERR;
      err_ok[la] = 1;
    end else if (write && dn_wr_err_pct > 0 && $urandom_range(99) < dn_wr_err_pct) begin
      e = $urandom_range(1) ? SLVERR : DECERR;
      err_ok[la] = 1;
      lost[la] = 1;
    end
    if (e != OKAY) dn_err_given++;
    return e;
  endfunction

endpackage
