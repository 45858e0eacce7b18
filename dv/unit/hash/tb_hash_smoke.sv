// Build, probe and scan of qae_hash against an associative-array model
module tb_hash_smoke;
  import qae_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  typedef enum int {
    JoinInner,
    JoinLeft,
    JoinRight,
    JoinFull,
    JoinSemi,
    JoinAnti,
    JoinNotIn
  } join_e;

  string              test_name;
  int unsigned        seed;
  int unsigned        max_cycles;
  int unsigned        build_count;
  int unsigned        probe_count;
  int unsigned        key_pool;
  int unsigned        miss_pct;
  int unsigned        null_pct;
  int unsigned        hash_bits;
  int unsigned        capacity;
  int unsigned        ready_pct;
  int unsigned        valid_pct;
  int unsigned        hot_pct;
  int unsigned        bloom_pct;
  int unsigned        full_beats;
  int unsigned        min_rate_x100;
  int unsigned        build_rate_x100;
  int unsigned        chain_rate_x100;
  join_e              join_type;
  bit                 random_beats;
  bit                 unique_keys;
  bit                 probe_each;
  string              directed;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic               clk;
  logic               rst_n;
  logic               flush;
  logic               clear;
  logic               ready;
  logic               start;
  phase_e             phase;
  hash_cfg_t          cfg;
  logic               key_valid;
  logic               key_ready;
  key_beat_t          key;
  logic               res_valid;
  logic               res_ready;
  res_beat_t          res;
  logic               done;
  logic               full;
  row_id_t            full_row;
  logic        [31:0] build_rows;
  logic               build_null;

  qae_hash u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .clear_i     (clear),
      .ready_o     (ready),
      .start_i     (start),
      .phase_i     (phase),
      .cfg_i       (cfg),
      .key_valid_i (key_valid),
      .key_ready_o (key_ready),
      .key_i       (key),
      .res_valid_o (res_valid),
      .res_ready_i (res_ready),
      .res_o       (res),
      .done_o      (done),
      .full_o      (full),
      .full_row_o  (full_row),
      .build_rows_o(build_rows),
      .build_null_o(build_null)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", cycle));
  end

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [127:0] key;
    bit         is_null;
    bit         miss;
    bit [31:0]  row;
    bit [63:0]  payload;
  } row_t;

  row_t         build_q [$];
  row_t         probe_q [$];
  bit   [127:0] pool    [$];
  bit   [127:0] hot_key;

  function automatic bit [31:0] hash_of(bit [127:0] k);
    bit [63:0] x;
    x = k[63:0] ^ (k[127:64] * 64'h9E37_79B9_7F4A_7C15);
    x = x ^ (x >> 31);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 29);
    if (hash_bits >= 32) return x[31:0];
    return x[31:0] & ((32'd1 << hash_bits) - 1);
  endfunction

  function automatic bit [127:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic bit [127:0] pick_key(bit allow_miss);
    if (hot_pct != 0 && ($urandom_range(99) < hot_pct)) return hot_key;
    if (allow_miss && ($urandom_range(99) < miss_pct)) return random_key();
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  // Capacity 8: A A A take four entries (key, stripes of one and two with a
  // free entry), B to E take the rest. H then needs an entry and fails, and
  // the A behind it, which would fit, must be squashed. With gap set the two
  // rows fall in different commit pairs.
  task automatic make_boundary_rows(bit gap);
    bit [127:0] k[8];
    int unsigned order[$];
    foreach (k[i]) k[i] = random_key();
    order = '{0, 0, 0, 1, 2, 3, 4};
    if (gap) order.push_back(1);
    order.push_back(7);
    order.push_back(0);
    order.push_back(0);
    order.push_back(5);
    foreach (order[i]) begin
      row_t r;
      r.is_null = 1'b0;
      r.miss = 1'b0;
      r.key = k[order[i]];
      r.row = 32'h0010_0000 + i;
      r.payload = {$urandom(), $urandom()};
      build_q.push_back(r);
    end
    pool = '{k[0], k[1], k[5], k[7]};
    for (int unsigned i = 0; i < 16; i++) begin
      row_t r;
      r.is_null = 1'b0;
      r.miss = 1'b0;
      r.key = pool[i%4];
      r.row = 32'h0200_0000 + i;
      r.payload = '0;
      probe_q.push_back(r);
    end
  endtask

  task automatic make_rows();
    if (directed == "boundary" || directed == "boundary_gap") begin
      make_boundary_rows(directed == "boundary_gap");
      return;
    end
    for (int unsigned i = 0; i < key_pool; i++) pool.push_back(random_key());
    hot_key = random_key();
    for (int unsigned i = 0; i < build_count; i++) begin
      row_t r;
      // NOT IN never probes after a null build key, so its build side has none
      r.is_null = (join_type != JoinNotIn) && ($urandom_range(99) < null_pct);
      r.key = r.is_null ? '0 : pick_key(1'b0);
      r.miss = $urandom_range(99) < bloom_pct;
      // Each pool key once, then the hot key, as the throughput setups ask
      if (unique_keys && !r.is_null) begin
        r.key = (i < key_pool) ? pool[i] : hot_key;
      end
      r.row = 32'h0010_0000 + i;
      r.payload = {$urandom(), $urandom()};
      build_q.push_back(r);
    end
    // Every distinct key once, in random order
    if (probe_each) begin
      bit [127:0] keys[$];
      keys = pool;
      if (build_count > key_pool) keys.push_back(hot_key);
      keys.shuffle();
      probe_count = keys.size();
      foreach (keys[i]) begin
        row_t r;
        r.is_null = 1'b0;
        r.miss = 1'b0;
        r.key = keys[i];
        r.row = 32'h0200_0000 + i;
        r.payload = '0;
        probe_q.push_back(r);
      end
      return;
    end
    for (int unsigned i = 0; i < probe_count; i++) begin
      row_t r;
      r.is_null = $urandom_range(99) < null_pct;
      r.key = r.is_null ? '0 : pick_key(1'b1);
      // A flagged row may carry a build key, which shows whether it reached the table
      r.miss = $urandom_range(99) < bloom_pct;
      r.row = 32'h0200_0000 + i;
      r.payload = '0;
      probe_q.push_back(r);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // Committed build rows per key, in input order
  int unsigned key_rows       [bit [127:0]] [$];
  bit          key_matched    [bit [127:0]];
  int          exp_full_row;
  int unsigned exp_build_rows;
  bit          exp_build_null;
  int unsigned committed;

  task automatic model_build();
    int unsigned used;
    int unsigned size [bit [127:0]];
    int unsigned fill [bit [127:0]];
    used = 0;
    exp_full_row = -1;
    exp_build_rows = 0;
    exp_build_null = 0;
    committed = 0;
    foreach (build_q[i]) begin
      row_t r;
      r = build_q[i];
      if (r.is_null) begin
        exp_build_null = 1;
      end else if (!key_rows.exists(r.key)) begin
        if (used + 1 > capacity) begin
          exp_full_row = i;
          break;
        end
        used++;
        size[r.key] = 0;
        fill[r.key] = 0;
        key_rows[r.key].push_back(i);
        exp_build_rows++;
      end else if (size[r.key] != 0 && fill[r.key] < size[r.key]) begin
        fill[r.key]++;
        key_rows[r.key].push_back(i);
        exp_build_rows++;
      end else begin
        int unsigned want;
        want = (size[r.key] == 0) ? 1 : (size[r.key] == 1) ? 2 : 4;
        if (used == capacity) begin
          exp_full_row = i;
          break;
        end
        if (want > capacity - used) want = capacity - used;
        used += want;
        size[r.key] = want;
        fill[r.key] = 1;
        key_rows[r.key].push_back(i);
        exp_build_rows++;
      end
      committed = i + 1;
    end
    if (exp_full_row < 0) committed = build_q.size();
  endtask

  // Expected results as counts of "probe build payload" strings
  int unsigned expected[string];
  int unsigned semi_expected[int unsigned];

  function automatic string res_key(bit [31:0] p, bit [31:0] b, bit [63:0] pay);
    return $sformatf("%08x %08x %016x", p, b, pay);
  endfunction

  function automatic void expect_res(bit [31:0] p, bit [31:0] b, bit [63:0] pay);
    string k;
    k = res_key(p, b, pay);
    if (expected.exists(k)) expected[k]++;
    else expected[k] = 1;
  endfunction

  function automatic void model_build_results();
    expected.delete();
    if (!cfg.emit_null_build) return;
    for (int unsigned i = 0; i < committed; i++) begin
      if (build_q[i].is_null) expect_res(NullRowId, build_q[i].row, build_q[i].payload);
    end
  endfunction

  function automatic void model_probe_results();
    expected.delete();
    semi_expected.delete();
    foreach (probe_q[i]) begin
      row_t p;
      p = probe_q[i];
      if (p.is_null) begin
        if (cfg.keep_null_probe) expect_res(p.row, NullRowId, '0);
      end else if (p.miss) begin
        if (cfg.emit_unmatched_probe) expect_res(p.row, NullRowId, '0);
      end else if (key_rows.exists(p.key)) begin
        if (cfg.set_match_bits) key_matched[p.key] = 1;
        if (cfg.first_match_only) begin
          semi_expected[p.row] = 1;
        end else if (cfg.emit_match) begin
          foreach (key_rows[p.key][j]) begin
            row_t b;
            b = build_q[key_rows[p.key][j]];
            expect_res(p.row, b.row, b.payload);
          end
        end
      end else if (cfg.emit_unmatched_probe) begin
        expect_res(p.row, NullRowId, '0);
      end
    end
  endfunction

  function automatic void model_scan_results();
    expected.delete();
    foreach (key_rows[k]) begin
      if (cfg.scan_unmatched_only && key_matched.exists(k)) continue;
      foreach (key_rows[k][j]) begin
        row_t b;
        b = build_q[key_rows[k][j]];
        expect_res(NullRowId, b.row, b.payload);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Result collection
  // ---------------------------------------------------------------------------

  join_res_t       got_q           [$];
  bit              got_eos;
  longint unsigned first_res_cycle;
  longint unsigned last_res_cycle;
  longint unsigned ready_cycles;
  longint unsigned first_res_ready;
  longint unsigned last_res_ready;

  always @(posedge clk) begin
    if (res_ready) ready_cycles <= ready_cycles + 1;
  end

  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready && !flush) begin
      if (res.valid != '0) begin
        if (got_q.size() == 0) begin
          first_res_cycle = cycle;
          first_res_ready = ready_cycles;
        end
        last_res_cycle = cycle;
        last_res_ready = ready_cycles;
      end
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (res.valid[i]) got_q.push_back(res.res[i]);
      end
      if (res.eos) got_eos = 1'b1;
    end
  end

  always @(negedge clk) begin
    res_ready <= ($urandom_range(99) < ready_pct);
  end

  // Multiset compare; semi joins accept any one matching build row
  task automatic check_results(string what, bit ordered);
    int unsigned got        [string];
    int unsigned last_probe;
    bit          have_last;
    have_last = 0;
    foreach (got_q[i]) begin
      join_res_t r;
      string k;
      r = got_q[i];
      if (ordered && r.probe_row != NullRowId) begin
        if (have_last && r.probe_row < last_probe) begin
          fail($sformatf("%s: probe %08x after %08x", what, r.probe_row, last_probe));
        end
        last_probe = r.probe_row;
        have_last  = 1;
      end
      if (cfg.first_match_only && r.build_row != NullRowId && r.probe_row != NullRowId) begin
        int unsigned idx;
        bit ok;
        idx = r.probe_row - 32'h0200_0000;
        ok  = semi_expected.exists(r.probe_row) && semi_expected[r.probe_row] == 1;
        if (ok) begin
          ok = 0;
          foreach (key_rows[probe_q[idx].key][j]) begin
            row_t b;
            b = build_q[key_rows[probe_q[idx].key][j]];
            if (b.row == r.build_row && b.payload == r.payload) ok = 1;
          end
        end
        if (!ok)
          fail($sformatf(
               "%s: unexpected semi result %s", what, res_key(r.probe_row, r.build_row, r.payload)
               ));
        semi_expected[r.probe_row] = 2;
        continue;
      end
      k = res_key(r.probe_row, r.build_row, r.payload);
      if (got.exists(k)) got[k]++;
      else got[k] = 1;
    end
    foreach (semi_expected[p]) begin
      if (semi_expected[p] != 2) fail($sformatf("%s: probe %08x has no semi result", what, p));
    end
    foreach (expected[k]) begin
      if (!got.exists(k) || got[k] != expected[k]) begin
        fail($sformatf(
             "%s: %s expected %0d times, got %0d", what, k, expected[k], got.exists(k) ? got[k] : 0
             ));
      end
    end
    foreach (got[k]) begin
      if (!expected.exists(k)) fail($sformatf("%s: unexpected result %s", what, k));
    end
    $display("%s: %0d results checked", what, got_q.size());
  endtask

  // ---------------------------------------------------------------------------
  // Clear
  // ---------------------------------------------------------------------------

  // Clear and wait until the unit is ready again
  task automatic run_clear(string what);
    longint unsigned t0;
    @(negedge clk);
    clear = 1'b1;
    t0 = cycle;
    @(negedge clk);
    clear = 1'b0;
    while (!ready) @(negedge clk);
    $display("%s: ready after %0d cycles", what, cycle - t0);
  endtask

  // After a clear, a scan of every key finds nothing, within max_empty
  // cycles when that is given
  task automatic run_empty_checks();
    int unsigned     max_empty;
    longint unsigned cycles;
    row_t            none      [$];
    if (!$value$plusargs("max_empty=%d", max_empty)) max_empty = 0;
    run_clear("clear of the built table");

    cfg.scan_unmatched_only = 1'b0;
    run_phase(PhaseScan, none, cycles);
    $display("scan of the cleared table: %0d results in %0d cycles", got_q.size(), cycles);
    if (got_q.size() != 0) fail("scan of the cleared table returned results");
    if (max_empty != 0 && cycles > max_empty) begin
      fail($sformatf("empty scan took %0d cycles, limit %0d", cycles, max_empty));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic run_phase(phase_e ph, ref row_t rows[$], output longint unsigned cycles);
    int unsigned     i;
    longint unsigned t0;
    got_q.delete();
    got_eos = 0;
    @(negedge clk);
    phase = ph;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    t0 = cycle;
    i = 0;
    while (1) begin
      int unsigned n;
      key_beat_t   beat;
      if (ph == PhaseScan) break;
      n = full_beats ? 4 : $urandom_range(1, 4);
      if (rows.size() - i < n) n = rows.size() - i;
      beat = '0;
      for (int unsigned j = 0; j < n; j++) begin
        row_t r;
        r = rows[i+j];
        beat.valid[j] = 1'b1;
        beat.rec[j].key = r.key;
        beat.rec[j].key_null = r.is_null;
        beat.rec[j].bloom_miss = r.miss;
        beat.rec[j].hash = hash_of(r.key);
        beat.rec[j].row_id = r.row;
        beat.rec[j].payload = r.payload;
      end
      beat.eos = (i + n == rows.size());
      while (random_beats && $urandom_range(99) >= valid_pct) @(negedge clk);
      key = beat;
      key_valid = 1'b1;
      do @(posedge clk); while (!key_ready);
      @(negedge clk);
      key_valid = 1'b0;
      key = '0;
      i += n;
      if (beat.eos) break;
    end
    while (!got_eos) @(negedge clk);
    cycles = cycle - t0;
  endtask

  // ---------------------------------------------------------------------------
  // Flush and reset in mid-traffic
  // ---------------------------------------------------------------------------

  string disrupt;

  // Drives rows for a fixed number of cycles, then stops in mid-phase
  task automatic cut_phase(phase_e ph, int unsigned at);
    int unsigned i;
    bit          key_ready_seen;
    key_ready_seen = 1'b1;
    @(negedge clk);
    phase = ph;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    i = 0;
    for (int unsigned c = 0; c < at; c++) begin
      key_beat_t   beat;
      int unsigned n;
      int unsigned total;
      total = (ph == PhaseBuild) ? build_q.size() : probe_q.size();
      beat = '0;
      n = 4;
      if (total - i < n) n = total - i;
      for (int unsigned j = 0; j < n; j++) begin
        row_t r;
        r = (ph == PhaseBuild) ? build_q[i+j] : probe_q[i+j];
        beat.valid[j] = 1'b1;
        beat.rec[j].key = r.key;
        beat.rec[j].key_null = r.is_null;
        beat.rec[j].bloom_miss = r.miss;
        beat.rec[j].hash = hash_of(r.key);
        beat.rec[j].row_id = r.row;
        beat.rec[j].payload = r.payload;
      end
      // A beat offered and not taken stays until taken or until the cut
      if (!key_valid || key_ready_seen) begin
        key = beat;
        key_valid = n != 0;
      end
      @(posedge clk);
      key_ready_seen = key_ready;
      if (key_valid && key_ready) i += n;
      @(negedge clk);
      if (key_ready_seen) key_valid = 1'b0;
    end
    // The stream is dropped in the cycle the flush or reset starts
    if (disrupt == "reset") begin
      rst_n = 1'b0;
      key_valid = 1'b0;
      key = '0;
      repeat (3) @(negedge clk);
      if (res_valid) fail("result valid in reset");
      rst_n = 1'b1;
    end else begin
      flush = 1'b1;
      // A flushed unit takes every key beat and offers no result
      repeat (3) begin
        @(posedge clk);
        if (!key_ready) fail("key_ready low during flush");
        if (res_valid) fail("result valid during flush");
        @(negedge clk);
        key_valid = 1'b1;
        key = '0;
        key.valid = 4'b0001;
      end
      key_valid = 1'b0;
      key = '0;
      flush = 1'b0;
    end
    @(negedge clk);
  endtask

  task automatic disrupted_run(int unsigned at);
    longint unsigned cycles;
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    while (!ready) @(negedge clk);
    if ($test$plusargs("disrupt_probe")) begin
      run_phase(PhaseBuild, build_q, cycles);
      cut_phase(PhaseProbe, at);
    end else begin
      cut_phase(PhaseBuild, at);
    end
    if (!ready) fail("not ready in the cycle after the flush or reset");
    $display("%s after %0d cycles, rerun", disrupt, at);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    longint unsigned cycles;
    row_t            none   [$];

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("build=%d", build_count)) build_count = 300;
    if (!$value$plusargs("probe=%d", probe_count)) probe_count = 300;
    if (!$value$plusargs("pool=%d", key_pool)) key_pool = 150;
    if (!$value$plusargs("miss=%d", miss_pct)) miss_pct = 30;
    if (!$value$plusargs("nulls=%d", null_pct)) null_pct = 0;
    if (!$value$plusargs("hash_bits=%d", hash_bits)) hash_bits = 32;
    if (!$value$plusargs("capacity=%d", capacity)) capacity = TableEntries;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 100;
    if (!$value$plusargs("hot=%d", hot_pct)) hot_pct = 0;
    if (!$value$plusargs("bloom=%d", bloom_pct)) bloom_pct = 0;
    if (!$value$plusargs("min_rate=%d", min_rate_x100)) min_rate_x100 = 0;
    if (!$value$plusargs("min_build_rate=%d", build_rate_x100)) build_rate_x100 = 0;
    if (!$value$plusargs("min_chain_rate=%d", chain_rate_x100)) chain_rate_x100 = 0;
    full_beats  = $test$plusargs("full_beats");
    unique_keys = $test$plusargs("unique");
    probe_each  = $test$plusargs("probe_each");
    if (!$value$plusargs("directed=%s", directed)) directed = "";
    random_beats = valid_pct < 100;
    begin
      string j;
      if (!$value$plusargs("join=%s", j)) j = "inner";
      case (j)
        "left":  join_type = JoinLeft;
        "right": join_type = JoinRight;
        "full":  join_type = JoinFull;
        "semi":  join_type = JoinSemi;
        "anti":  join_type = JoinAnti;
        "notin": join_type = JoinNotIn;
        default: join_type = JoinInner;
      endcase
    end
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    cycle = 0;
    ready_cycles = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    phase = PhaseIdle;
    key_valid = 1'b0;
    key = '0;
    cfg = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    make_rows();

    cfg.capacity = (EntryIdxW + 1)'(capacity);
    unique case (join_type)
      JoinInner: cfg.emit_match = 1'b1;
      JoinLeft: begin
        cfg.emit_match = 1'b1;
        cfg.emit_unmatched_probe = 1'b1;
        cfg.keep_null_probe = 1'b1;
      end
      JoinRight: begin
        cfg.emit_match = 1'b1;
        cfg.set_match_bits = 1'b1;
        cfg.emit_null_build = 1'b1;
      end
      JoinFull: begin
        cfg.emit_match = 1'b1;
        cfg.emit_unmatched_probe = 1'b1;
        cfg.keep_null_probe = 1'b1;
        cfg.set_match_bits = 1'b1;
        cfg.emit_null_build = 1'b1;
      end
      JoinSemi:  cfg.first_match_only = 1'b1;
      // Null probe rows are kept only when the build side is empty
      JoinNotIn: begin
        cfg.emit_unmatched_probe = 1'b1;
        cfg.keep_null_probe = build_q.size() == 0;
      end
      default: begin
        cfg.emit_unmatched_probe = 1'b1;
        cfg.keep_null_probe = 1'b1;
      end
    endcase

    // A job cut short by a flush or a reset, in the build or the probe phase
    if ($value$plusargs("disrupt=%s", disrupt)) begin
      int unsigned at;
      if (!$value$plusargs("disrupt_at=%d", at)) at = 40;
      disrupted_run(at);
    end

    // Clear
    run_clear("first clear");

    // Build
    model_build();
    model_build_results();
    run_phase(PhaseBuild, build_q, cycles);
    $display("build: %0d rows in %0d cycles (%0d.%02d rows per cycle)", build_q.size(), cycles,
             (build_q.size() * 100 / cycles) / 100, (build_q.size() * 100 / cycles) % 100);
    check_results("build", 1'b0);
    if (full) $display("build: table full at row %08x, %0d rows inserted", full_row, build_rows);
    if ((exp_full_row >= 0) != full)
      fail($sformatf("full %0d, expected %0d", full, exp_full_row >= 0));
    if (exp_full_row >= 0 && full_row != build_q[exp_full_row].row) begin
      fail($sformatf("full row %08x, expected %08x", full_row, build_q[exp_full_row].row));
    end
    if (build_rows != exp_build_rows)
      fail($sformatf("build rows %0d, expected %0d", build_rows, exp_build_rows));
    if (build_null != exp_build_null) fail("build null flag");
    if (build_rate_x100 != 0) begin
      $display("PERF %s_build_rows_per_cycle %0d.%02d target >= %0d.%02d", test_name,
               (build_q.size() * 100 / cycles) / 100, (build_q.size() * 100 / cycles) % 100,
               build_rate_x100 / 100, build_rate_x100 % 100);
    end
    if (build_rate_x100 != 0 && build_q.size() * 100 < build_rate_x100 * cycles) begin
      fail($sformatf("build rate below %0d/100 rows per cycle", build_rate_x100));
    end

    // Probe
    if (probe_count != 0) begin
      model_probe_results();
      run_phase(PhaseProbe, probe_q, cycles);
      $display("probe: %0d rows in %0d cycles (%0d.%02d probes per cycle)", probe_q.size(), cycles,
               (probe_q.size() * 100 / cycles) / 100, (probe_q.size() * 100 / cycles) % 100);
      check_results("probe", 1'b1);
      if (min_rate_x100 != 0) begin
        $display("PERF %s_probes_per_cycle %0d.%02d target >= %0d.%02d", test_name,
                 (probe_q.size() * 100 / cycles) / 100, (probe_q.size() * 100 / cycles) % 100,
                 min_rate_x100 / 100, min_rate_x100 % 100);
      end
      if (min_rate_x100 != 0 && probe_q.size() * 100 < min_rate_x100 * cycles) begin
        fail($sformatf("probe rate below %0d/100 per cycle", min_rate_x100));
      end

      // Results per cycle from the first result beat to the last
      if (chain_rate_x100 != 0) begin
        longint unsigned span;
        longint unsigned rate_x1000;
        span = last_res_cycle - first_res_cycle + 1;
        rate_x1000 = got_q.size() * 1000 / span;
        $display("chain: %0d results in %0d cycles, %0d of them with the result port ready",
                 got_q.size(), span, last_res_ready - first_res_ready + 1);
        $display("PERF %s %0d.%03d target >= %0d.%02d", test_name, rate_x1000 / 1000,
                 rate_x1000 % 1000, chain_rate_x100 / 100, chain_rate_x100 % 100);
        if (rate_x1000 < chain_rate_x100 * 10) begin
          fail($sformatf(
               "%0d results in %0d cycles, below %0d/100 per cycle",
               got_q.size(),
               span,
               chain_rate_x100
               ));
        end
      end
    end

    // Scan
    if (join_type inside {JoinRight, JoinFull} || $test$plusargs("scan")) begin
      cfg.scan_unmatched_only = join_type inside {JoinRight, JoinFull};
      model_scan_results();
      run_phase(PhaseScan, none, cycles);
      $display("scan: %0d cycles", cycles);
      check_results("scan", 1'b0);
    end

    if ($test$plusargs("reclear")) run_empty_checks();

    repeat (10) @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
