// Unit testbench of qae_bloom against a bit-array model of the filter
module tb_bloom;
  import qae_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Hashes = 3;
  localparam int unsigned BlockBits = 64;
  localparam int unsigned Blocks = BloomBits / BlockBits;
  localparam int unsigned FullKeys = 32768;
  localparam int unsigned OutsideKeys = 131072;
  localparam real SigmaMargin = 4.0;

  logic clk;
  logic rst_n;
  logic flush;
  logic clear;
  logic ready;
  bloom_cfg_t cfg;
  logic in_valid;
  logic in_ready;
  key_beat_t in_beat;
  logic out_valid;
  logic out_ready;
  key_beat_t out_beat;

  string test_name;
  longint unsigned max_cycles;
  longint unsigned cycle;
  int unsigned checked_rows;
  int unsigned checked_streams;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  qae_bloom u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .clear_i    (clear),
      .ready_o    (ready),
      .cfg_i      (cfg),
      .key_valid_i(in_valid),
      .key_ready_o(in_ready),
      .key_i      (in_beat),
      .key_valid_o(out_valid),
      .key_ready_i(out_ready),
      .key_o      (out_beat)
  );

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog at %0d cycles", cycle));
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Model: CRC-32C of the key bytes and the filter as a plain bit array
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] crc32c(logic [KeyW-1:0] key, logic [31:0] seed);
    logic [31:0] crc;
    crc = seed;
    for (int b = KeyBytes - 1; b >= 0; b--) begin
      crc ^= 32'(key[8*b+:8]);
      for (int i = 0; i < 8; i++) crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return ~crc;
  endfunction

  bit model_bits[BloomBits];

  // Bit i of the key: word from the top bits of hash, bit from hash bits
  // [6i+5:6i]
  function automatic int unsigned bit_index(key_rec_t rec, int unsigned i);
    int unsigned word;
    word = rec.hash / (32'h1 << (32 - $clog2(Blocks)));
    return word * BlockBits + (rec.hash / (32'h1 << (6 * i))) % 64;
  endfunction

  function automatic void model_clear();
    foreach (model_bits[i]) model_bits[i] = 1'b0;
  endfunction

  function automatic void model_set(key_rec_t rec);
    for (int unsigned i = 0; i < Hashes; i++) model_bits[bit_index(rec, i)] = 1'b1;
  endfunction

  function automatic bit model_miss(key_rec_t rec);
    for (int unsigned i = 0; i < Hashes; i++) begin
      if (!model_bits[bit_index(rec, i)]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic key_rec_t make_rec(logic [KeyW-1:0] key, bit key_null, row_id_t row_id);
    key_rec_t r;
    r.key = key_null ? '0 : key;
    r.key_null = key_null;
    r.hash = crc32c(r.key, HashSeed);
    r.bloom_miss = 1'b0;
    r.row_id = row_id;
    r.payload = {$urandom(), $urandom()};
    return r;
  endfunction

  function automatic logic [KeyW-1:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------

  int unsigned in_pct;
  int unsigned out_pct;
  int unsigned full_lanes_pct;
  longint unsigned first_accept;
  longint unsigned last_accept;
  int unsigned rows_accepted;
  int unsigned misses;

  // Beats of the given records, lanes packed from lane 0, eos on the last
  function automatic void make_beats(key_rec_t recs[$], ref key_beat_t beats[$]);
    key_beat_t   b;
    int unsigned next;
    int unsigned lanes;
    beats.delete();
    next = 0;
    do begin
      b = '0;
      lanes = chance(full_lanes_pct) ? Lanes : $urandom_range(Lanes, 1);
      for (int unsigned l = 0; l < lanes && next < recs.size(); l++) begin
        b.rec[l]   = recs[next];
        b.valid[l] = 1'b1;
        next++;
      end
      b.eos = (next == recs.size());
      beats.push_back(b);
    end while (next < recs.size());
  endfunction

  // Sends one stream and checks every record against the expected one
  task automatic run_stream(bloom_cfg_t mode, key_rec_t recs[$], int unsigned flush_after = 0);
    key_beat_t beats[$];
    key_rec_t expected[$];
    key_rec_t exp;
    int unsigned sent;
    bit pending;
    bit done;

    @(negedge clk);
    cfg = mode;
    make_beats(recs, beats);
    foreach (recs[i]) begin
      exp = recs[i];
      if (mode.test && !exp.key_null) exp.bloom_miss = model_miss(exp);
      expected.push_back(exp);
    end
    if (mode.set) begin
      foreach (recs[i]) if (!recs[i].key_null) model_set(recs[i]);
    end

    sent = 0;
    pending = 1'b0;
    done = 1'b0;
    while (!done) begin
      @(negedge clk);
      if (!pending) begin
        in_valid = (sent < beats.size()) && chance(in_pct);
        if (in_valid) in_beat = beats[sent];
      end
      out_ready = chance(out_pct);
      if (flush_after != 0 && sent >= flush_after) begin
        flush = 1'b1;
        in_valid = 1'b0;
        @(negedge clk);
        flush = 1'b0;
        return;
      end
      #1;
      if (in_valid && in_ready) begin
        if (sent == 0) first_accept = cycle;
        last_accept = cycle;
        for (int unsigned l = 0; l < Lanes; l++) rows_accepted += int'(in_beat.valid[l]);
        sent++;
        pending = 1'b0;
      end else begin
        pending = in_valid;
      end
      if (out_valid && out_ready) begin
        for (int unsigned l = 0; l < Lanes; l++) begin
          if (out_beat.valid[l]) begin
            if (l > 0 && !out_beat.valid[l-1]) fail("output lanes not packed");
            if (expected.size() == 0) fail($sformatf("extra row %0d", out_beat.rec[l].row_id));
            exp = expected.pop_front();
            if (out_beat.rec[l] !== exp) begin
              fail($sformatf(
                   "row %0d out (miss %0b), row %0d expected (miss %0b)",
                   out_beat.rec[l].row_id,
                   out_beat.rec[l].bloom_miss,
                   exp.row_id,
                   exp.bloom_miss
                   ));
            end
            misses += int'(exp.bloom_miss);
            checked_rows++;
          end
        end
        if (out_beat.eos) begin
          if (expected.size() != 0) fail($sformatf("eos with %0d rows missing", expected.size()));
          done = 1'b1;
        end
      end
    end
    in_valid = 1'b0;
    checked_streams++;
  endtask

  // Start of a job: clear, and nothing enters before ready
  task automatic clear_filter();
    int unsigned waited;
    @(negedge clk);
    clear = 1'b1;
    in_valid = 1'b1;
    in_beat = '0;
    in_beat.eos = 1'b1;
    @(negedge clk);
    clear  = 1'b0;
    waited = 0;
    while (!ready) begin
      #1;
      if (in_ready) fail("input taken while the filter clears");
      @(negedge clk);
      waited++;
    end
    in_valid = 1'b0;
    if (waited < BloomBits / 1024 - 1) fail($sformatf("clear took only %0d cycles", waited));
    model_clear();
  endtask

  function automatic void random_keys(int unsigned rows, int unsigned null_pct,
                                      ref logic [KeyW-1:0] keys[$], ref key_rec_t recs[$]);
    recs.delete();
    for (int unsigned r = 0; r < rows; r++) begin
      logic [KeyW-1:0] key;
      key = (keys.size() != 0 && chance(20)) ? keys[$urandom_range(keys.size()-1)] : random_key();
      keys.push_back(key);
      recs.push_back(make_rec(key, chance(null_pct), row_id_t'(r)));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  localparam bloom_cfg_t ModeSet = '{set: 1'b1, test: 1'b0};
  localparam bloom_cfg_t ModeTest = '{set: 1'b0, test: 1'b1};
  localparam bloom_cfg_t ModePass = '{set: 1'b0, test: 1'b0};

  // Jobs of build, probe and scan-like pass streams, exact per row
  task automatic test_jobs(int unsigned jobs);
    logic [KeyW-1:0] keys[$];
    key_rec_t build[$];
    key_rec_t probe[$];
    for (int unsigned j = 0; j < jobs; j++) begin
      in_pct = $urandom_range(100, 30);
      out_pct = $urandom_range(100, 20);
      full_lanes_pct = $urandom_range(100);
      keys.delete();
      clear_filter();
      random_keys($urandom_range(3000), 10, keys, build);
      run_stream(ModeSet, build);
      random_keys($urandom_range(3000, 1), 10, keys, probe);
      run_stream(ModeTest, probe);
      random_keys($urandom_range(200, 1), 10, keys, probe);
      run_stream(ModePass, probe);
    end
  endtask

  // Flush in mid-stream, then a clean job
  task automatic test_flush();
    logic [KeyW-1:0] keys[$];
    key_rec_t build[$];
    key_rec_t probe[$];
    for (int unsigned j = 0; j < 10; j++) begin
      keys.delete();
      clear_filter();
      random_keys(400, 5, keys, build);
      run_stream(chance(50) ? ModeSet : ModeTest, build, $urandom_range(60, 1));
      clear_filter();
      random_keys($urandom_range(500, 1), 5, keys, build);
      run_stream(ModeSet, build);
      random_keys($urandom_range(500, 1), 5, keys, probe);
      run_stream(ModeTest, probe);
    end
  endtask

  // Expected false positive rate of 64-bit blocks with Poisson block loads
  function automatic real blocked_theory(int unsigned keys);
    real load;
    real weight;
    real sum;
    load = real'(keys) / real'(Blocks);
    weight = $exp(-load);
    sum = 0.0;
    for (int unsigned n = 0; n < 400; n++) begin
      if (n > 0) weight = weight * load / real'(n);
      sum += weight * ((1.0 - ((1.0 - 1.0 / BlockBits) ** (Hashes * n))) ** Hashes);
    end
    return sum;
  endfunction

  // Members never miss. Keys outside the build side give the false positive
  // rate, which must stay within SigmaMargin standard deviations of the
  // expectation of this layout.
  task automatic test_false_positives();
    logic [KeyW-1:0] keys[$];
    key_rec_t build[$];
    key_rec_t probe[$];
    real classic;
    real blocked;
    real measured;
    real sigma;
    int unsigned positives;
    in_pct = 100;
    out_pct = 100;
    full_lanes_pct = 100;
    clear_filter();
    for (int unsigned r = 0; r < FullKeys; r++) begin
      keys.push_back(random_key());
      build.push_back(make_rec(keys[r], 1'b0, row_id_t'(r)));
    end
    run_stream(ModeSet, build);
    begin
      int unsigned ones;
      ones = 0;
      foreach (model_bits[i]) ones += int'(model_bits[i]);
      $display("bloom: %0d of %0d bits set", ones, BloomBits);
    end
    misses = 0;
    run_stream(ModeTest, build);
    if (misses != 0) fail($sformatf("%0d false negatives", misses));

    for (int unsigned r = 0; r < OutsideKeys; r++) probe.push_back(make_rec(random_key(), 1'b0, r));
    misses = 0;
    run_stream(ModeTest, probe);
    positives = OutsideKeys - misses;
    measured = real'(positives) / real'(OutsideKeys);
    classic = (1.0 - $exp(-real'(Hashes) * real'(FullKeys) / real'(BloomBits))) ** Hashes;
    blocked = blocked_theory(FullKeys);
    sigma = $sqrt(blocked * (1.0 - blocked) / real'(OutsideKeys));
    $display("bloom: %0d build keys, %0d of %0d outside keys pass", FullKeys, positives,
             OutsideKeys);
    $display(
        "bloom: false positive rate measured %0.5f, (1-e^(-kn/m))^k %0.5f, 64-bit blocks %0.5f",
        measured, classic, blocked);
    $display("bloom: margin %0.1f sigma = %0.5f, limit %0.5f", SigmaMargin, SigmaMargin * sigma,
             blocked + SigmaMargin * sigma);
    if (measured > blocked + SigmaMargin * sigma) begin
      fail($sformatf(
           "false positive rate %0.5f above %0.5f", measured, blocked + SigmaMargin * sigma));
    end
  endtask

  // Tests per cycle with four full lanes of uniform keys, then sets
  task automatic test_rate();
    logic [KeyW-1:0] keys[$];
    key_rec_t build[$];
    key_rec_t probe[$];
    real test_rate;
    real set_rate;
    in_pct = 100;
    out_pct = 100;
    full_lanes_pct = 100;
    clear_filter();
    random_keys(16384, 0, keys, build);
    rows_accepted = 0;
    run_stream(ModeSet, build);
    set_rate = real'(rows_accepted) / real'(last_accept - first_accept + 1);
    random_keys(40000, 0, keys, probe);
    rows_accepted = 0;
    run_stream(ModeTest, probe);
    test_rate = real'(rows_accepted) / real'(last_accept - first_accept + 1);
    $display("PERF perf_bloom_set_rate %0.3f target >= 2.0", set_rate);
    $display("PERF perf_bloom_test_rate %0.3f target >= 3.6", test_rate);
    if (set_rate < 2.0) fail($sformatf("set rate %0.3f below 2", set_rate));
    if (test_rate < 3.6) fail($sformatf("test rate %0.3f below 3.6", test_rate));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bloom_jobs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($urandom(seed));

    cycle = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    clear = 1'b0;
    cfg = '0;
    in_valid = 1'b0;
    in_beat = '0;
    out_ready = 1'b0;
    in_pct = 80;
    out_pct = 70;
    full_lanes_pct = 70;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    unique case (test_name)
      "bloom_jobs": test_jobs(12);
      "bloom_flush": test_flush();
      "bloom_false_positives": test_false_positives();
      "perf_bloom_rate": test_rate();
      default: fail({"unknown test ", test_name});
    endcase

    if (checked_streams == 0) fail("no stream was checked");
    $display("%0d streams, %0d rows checked", checked_streams, checked_rows);
    $display("TEST PASSED");
    $finish;
  end

endmodule
