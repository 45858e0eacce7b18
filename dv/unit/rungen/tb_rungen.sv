// Unit testbench of qae_rungen with a write-client model and its own sort

// The model mixes 32- and 64-bit integer arithmetic, and it updates its own
// state with blocking assignments because tasks called at the clock edge read
// it back at once
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
module tb_rungen;
  import qae_pkg::*;

  // Sort order of a record: key as a big-endian number, then row ID
  typedef logic [159:0] order_t;

  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic clk;
  logic flush;
  logic abort;
  logic start;
  rungen_cfg_t cfg;
  logic key_valid;
  logic key_ready;
  key_beat_t key;
  logic wr_req_valid;
  logic wr_req_ready;
  wr_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready;
  wr_data_t wr_data;
  logic done;
  logic busy;
  logic [31:0] records;
  logic [31:0] runs;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  qae_rungen u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .abort_i        (abort),
      .start_i        (start),
      .cfg_i          (cfg),
      .key_valid_i    (key_valid),
      .key_ready_o    (key_ready),
      .key_i          (key),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready),
      .wr_req_o       (wr_req),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o      (wr_data),
      .done_o         (done),
      .busy_o         (busy),
      .records_o      (records),
      .runs_o         (runs)
  );

  // ---------------------------------------------------------------------------
  // Checks and watchdog
  // ---------------------------------------------------------------------------

  longint unsigned cycle;
  longint unsigned max_cycles;
  int unsigned checks;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic bit coin(int unsigned pct = 50);
    return $urandom_range(99) < pct;
  endfunction

  function automatic order_t order_of(sort_rec_t r);
    order_t o;
    for (int b = 0; b < 16; b++) o[159-8*b-:8] = r.key_bytes[8*b+:8];
    o[31:0] = r.row_id;
    return o;
  endfunction

  function automatic logic [63:0] payload_of(logic [31:0] row);
    return {row * 32'h9E37_79B9, row ^ 32'hC001_D00D};
  endfunction

  // The record as memory must hold it, built byte by byte from the key
  function automatic sort_rec_t record_of(order_t o);
    sort_rec_t r;
    for (int b = 0; b < 16; b++) r.key_bytes[8*b+:8] = o[159-8*b-:8];
    r.row_id  = o[31:0];
    r.rsvd    = '0;
    r.payload = payload_of(o[31:0]);
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Job data
  // ---------------------------------------------------------------------------

  order_t input_data[$];
  longint unsigned base;
  int unsigned run_records;
  bit topk_en;
  int unsigned topk;

  // Records with unique row IDs and keys of the given kind. Row IDs rise
  // with gaps like filtered rows, or come in random order.
  task automatic make_input(int unsigned n, int unsigned key_kind, bit shuffle_rows);
    bit [127:0] few[3];
    int unsigned row;
    int unsigned ids[$];
    input_data.delete();
    few[0] = {$urandom(), $urandom(), $urandom(), $urandom()};
    few[1] = few[0] + 128'd1;
    few[2] = '1;
    row = $urandom_range(1000);
    for (int unsigned i = 0; i < n; i++) begin
      ids.push_back(row);
      row += 1 + (coin(20) ? $urandom_range(5) : 0);
    end
    if (shuffle_rows) ids.shuffle();
    for (int unsigned i = 0; i < n; i++) begin
      order_t o;
      case (key_kind)
        0: o[159:32] = {$urandom(), $urandom(), $urandom(), $urandom()};
        1: o[159:32] = few[$urandom_range(2)];
        2: o[159:32] = {few[0][127:32], 32'($urandom_range(3))};
        4: o[159:32] = {few[0][127:32], 32'(n - i)};
        default: o[159:32] = few[0];
      endcase
      o[31:0] = ids[i];
      input_data.push_back(o);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Input driver: beats of one to four packed lanes, eos on the last beat
  // ---------------------------------------------------------------------------

  bit driving;
  bit full_beats;
  bit extra_eos;
  int unsigned gap_pct;
  int unsigned next_in;
  int unsigned beat_lanes;

  task automatic next_beat();
    int unsigned left;
    int unsigned lanes;
    key_beat_t   b;
    key_valid <= 1'b0;
    if (!driving || coin(gap_pct)) return;
    left  = input_data.size() - next_in;
    lanes = left < 4 ? left : 4;
    if (!full_beats && lanes > 1) lanes = $urandom_range(lanes, 1);
    b = '0;
    for (int unsigned l = 0; l < lanes; l++) begin
      order_t o;
      o = input_data[next_in+l];
      b.valid[l] = 1'b1;
      b.rec[l].key = o[159:32];
      b.rec[l].row_id = o[31:0];
      b.rec[l].payload = payload_of(o[31:0]);
      b.rec[l].hash = $urandom();
    end
    b.eos = lanes == left && !(extra_eos && lanes != 0);
    beat_lanes = lanes;
    key_valid <= 1'b1;
    key <= b;
  endtask

  always @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      key_valid <= 1'b0;
      driving = 1'b0;
    end else begin
      if (key_valid && key_ready) begin
        next_in += beat_lanes;
        if (key.eos) driving = 1'b0;
      end
      if (!key_valid || key_ready) next_beat();
    end
  end

  // ---------------------------------------------------------------------------
  // Write client model: checks the burst rules and keeps every record written
  // ---------------------------------------------------------------------------

  int unsigned ready_pct;
  wr_req_t reqs[$];
  wr_data_t beats[$];
  int unsigned beat_in_burst;
  sort_rec_t mem[longint unsigned];
  longint unsigned written;

  task automatic take_request(wr_req_t r);
    if (r.addr[5:0] != 0) fail($sformatf("write at %h not line aligned", r.addr));
    if (r.addr[11:6] + r.len > 63)
      fail($sformatf("burst at %h of %0d beats crosses 4 KB", r.addr, r.len + 1));
    reqs.push_back(r);
    checks++;
  endtask

  task automatic retire_beats();
    while (reqs.size() != 0 && beats.size() != 0) begin
      wr_data_t d;
      longint unsigned line;
      d = beats.pop_front();
      line = (reqs[0].addr >> 6) + beat_in_burst;
      if (d.strb != '1 && d.strb != {{32{1'b0}}, {32{1'b1}}})
        fail($sformatf("strobes %h at line %h", d.strb, line));
      if (d.last != (beat_in_burst == reqs[0].len))
        fail($sformatf(
             "last %0d on beat %0d of a %0d-beat burst", d.last, beat_in_burst, reqs[0].len + 1));
      for (int h = 0; h < 2; h++) begin
        if (d.strb[32*h]) begin
          longint unsigned slot;
          slot = 2 * line + h;
          if (mem.exists(slot)) fail($sformatf("record at %h written twice", slot * 32));
          mem[slot] = d.data[256*h+:256];
          written++;
        end
      end
      if (d.last) begin
        void'(reqs.pop_front());
        beat_in_burst = 0;
      end else begin
        beat_in_burst++;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog at %0d cycles", cycle));
    if (!rst_n || flush || abort) begin
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      reqs.delete();
      beats.delete();
      beat_in_burst = 0;
    end else begin
      if (wr_req_valid && wr_req_ready) take_request(wr_req);
      if (wr_data_valid && wr_data_ready) beats.push_back(wr_data);
      retire_beats();
      wr_req_ready  <= coin(ready_pct);
      wr_data_ready <= coin(ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference runs and the checks of a finished job
  // ---------------------------------------------------------------------------

  int unsigned dones;
  always @(posedge clk) begin
    if (rst_n && done) dones++;
  end

  task automatic check_job();
    int unsigned n;
    int unsigned run_count;
    longint unsigned expected_written;
    n = input_data.size();
    run_count = (n + run_records - 1) / run_records;
    expected_written = 0;
    if (records != n) fail($sformatf("records_o %0d, model %0d", records, n));
    if (runs != run_count) fail($sformatf("runs_o %0d, model %0d", runs, run_count));
    for (int unsigned r = 0; r < run_count; r++) begin
      order_t slice[$];
      order_t sorted[$];
      order_t got[$];
      bit in_slice[order_t];
      int unsigned kept;
      for (int unsigned i = r * run_records; i < n && i < (r + 1) * run_records; i++) begin
        slice.push_back(input_data[i]);
        in_slice[input_data[i]] = 1'b1;
      end
      sorted = slice;
      sorted.sort();
      kept = (topk_en && topk < slice.size()) ? topk : slice.size();
      expected_written += kept;

      for (int unsigned i = 0; i < kept; i++) begin
        longint unsigned slot;
        slot = (base >> 5) + r * run_records + i;
        if (!mem.exists(slot))
          fail($sformatf("run %0d record %0d at %h not written", r, i, slot * 32));
        got.push_back(order_of(mem[slot]));

        // Ordered
        if (i > 0 && got[i] <= got[i-1])
          fail($sformatf(
               "run %0d not ordered at record %0d (row %h after row %h)",
               r,
               i,
               got[i][31:0],
               got[i-1][31:0]
               ));

        // A permutation of the slice, or its first K records
        if (!in_slice.exists(got[i]))
          fail($sformatf(
               "run %0d record %0d (row %h) is not from its input slice", r, i, got[i][31:0]));
        in_slice.delete(got[i]);
        if (mem[slot] !== record_of(sorted[i]))
          fail($sformatf(
               "run %0d record %0d is row %h key %h, model has row %h key %h",
               r,
               i,
               got[i][31:0],
               got[i][159:32],
               sorted[i][31:0],
               sorted[i][159:32]
               ));
        checks++;
      end
      foreach (in_slice[o]) begin
        if (kept != 0 && o < got[kept-1]) fail($sformatf("run %0d lost row %h", r, o[31:0]));
      end
      if (!topk_en && in_slice.size() != 0)
        fail($sformatf("run %0d lost %0d records", r, in_slice.size()));
    end
    if (written != expected_written)
      fail($sformatf("%0d records written, model %0d", written, expected_written));
    checks++;
  endtask

  // Pairs, cycles with a pair in progress and input stalls, per merge level
  localparam int unsigned Levels = qae_rungen_pkg::Levels;
  longint unsigned level_pairs[Levels];
  longint unsigned level_busy[Levels];
  longint unsigned level_stall[Levels];
  longint unsigned level_gap[Levels];
  longint unsigned level_wait[Levels];
  longint unsigned level_idle_read[Levels];

  for (genvar l = 0; l < Levels; l++) begin : g_level_stats
    always @(posedge clk) begin
      if (u_dut.g_level[l].u_level.start != 0) level_pairs[l]++;
      if (u_dut.g_level[l].u_level.active_q != 0) level_busy[l]++;
      if (u_dut.g_level[l].u_level.in_valid_i && !u_dut.g_level[l].u_level.in_ready_o)
        level_stall[l]++;
      if (u_dut.g_level[l].u_level.active_q != 0 && !u_dut.g_level[l].u_level.out_valid_o &&
          u_dut.g_level[l].u_level.out_ready_i)
        level_gap[l]++;
      if (u_dut.g_level[l].u_level.active_q != 0 &&
          !u_dut.g_level[l].u_level.active_q[u_dut.g_level[l].u_level.out_turn_q])
        level_wait[l]++;
      if (u_dut.g_level[l].u_level.active_q != 0 && u_dut.g_level[l].u_level.read == 0)
        level_idle_read[l]++;
    end
  end

  // Cycle in which the last record of the job was taken
  longint unsigned last_take_cycle;

  always @(posedge clk) begin
    if (key_valid && key_ready && key.eos) last_take_cycle = cycle;
  end

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  longint unsigned start_cycle;
  longint unsigned done_cycle;

  task automatic launch(int unsigned r, bit k_en, int unsigned k, longint unsigned at);
    run_records = r;
    topk_en = k_en;
    topk = k;
    base = at;
    mem.delete();
    written = 0;
    next_in = 0;
    dones   = 0;
    @(posedge clk);
    start <= 1'b1;
    cfg.base <= at;
    cfg.run_records <= r;
    cfg.topk_en <= k_en;
    cfg.topk <= k;
    @(posedge clk);
    start <= 1'b0;
    start_cycle = cycle;
    driving = 1'b1;
  endtask

  task automatic run_job(int unsigned n, int unsigned r, bit k_en = 1'b0, int unsigned k = 0,
                         int unsigned key_kind = 0, bit shuffle_rows = 1'b0);
    longint unsigned at;
    make_input(n, key_kind, shuffle_rows);
    at = {$urandom_range(3), $urandom()} & 48'hFFFF_FFFF_FFC0;
    if (coin(30)) at = 48'h0F_FFFF_F000 - 64 * $urandom_range(100);
    launch(r, k_en, k, at);
    while (!done) @(posedge clk);
    done_cycle = cycle;
    repeat (3) @(posedge clk);
    if (dones != 1) fail($sformatf("done pulsed %0d times", dones));
    if (busy) fail("busy after done");
    if (reqs.size() != 0 || beats.size() != 0) fail("write left over after done");
    check_job();
    $display("job: %0d records, runs of %0d, top-K %0d/%0d, %0d cycles", n, r, k_en, k,
             done_cycle - start_cycle);
  endtask

  function automatic int unsigned run_size();
    return 16 << $urandom_range($clog2(RunRecords / 16));
  endfunction

  task automatic test_random();
    for (int j = 0; j < 8; j++) begin
      int unsigned r;
      r = run_size();
      run_job($urandom_range(3 * r + 20, 1), r, 1'b0, 0, j % 3 == 2 ? 2 : 0, j % 2 == 1);
    end
  endtask

  task automatic test_dup_keys();
    run_job(700, 256, 1'b0, 0, 1);
    run_job(301, 64, 1'b0, 0, 3);
    run_job(333, 128, 1'b0, 0, 3, 1'b1);
  endtask

  task automatic test_small();
    int unsigned sizes[] = '{1, 2, 3, 15, 16, 17, 31, 32, 33};
    foreach (sizes[i]) run_job(sizes[i], 16 << (i % 3));
    input_data.delete();
    launch(64, 1'b0, 0, 48'h1000);
    while (!done) @(posedge clk);
    repeat (3) @(posedge clk);
    if (dones != 1) fail($sformatf("empty job: done pulsed %0d times", dones));
    if (written != 0 || runs != 0 || records != 0) fail("empty job wrote or counted something");
    checks++;
  endtask

  task automatic test_one_run();
    run_job(RunRecords, RunRecords);
    run_job(64, 64);
    run_job(16, 16);
  endtask

  task automatic test_short_last();
    run_job(5 * 64 + 37, 64);
    run_job(3 * 128 + 1, 128);
    run_job(7 * 16 + 15, 16);
    run_job(2 * 512 + 255, 512);
  endtask

  task automatic test_topk();
    run_job(3 * 64 + 20, 64, 1'b1, 0);
    run_job(3 * 64 + 20, 64, 1'b1, 1);
    run_job(3 * 64 + 20, 64, 1'b1, 5);
    run_job(3 * 64 + 20, 64, 1'b1, 37);
    run_job(3 * 64 + 20, 64, 1'b1, 63);
    run_job(3 * 64 + 20, 64, 1'b1, 64);
    run_job(3 * 64 + 20, 64, 1'b1, 1000);
    run_job(900, 256, 1'b1, 21, 1);
  endtask

  task automatic test_gaps();
    full_beats = 1'b0;
    gap_pct = 40;
    extra_eos = 1'b1;
    run_job(1000, 128);

    // Sparse beats, so the empty eos beat comes after the last records have
    // left the intake stage
    gap_pct = 90;
    run_job(40, 32);
    run_job(37, 64);
    gap_pct   = 40;
    extra_eos = 1'b0;
    run_job(517, 32, 1'b0, 0, 0, 1'b1);
    ready_pct = 50;
    run_job(800, 256);
  endtask

  // A flush, an abort or a reset in mid-job, then a clean job
  task automatic test_stop();
    for (int j = 0; j < 6; j++) begin
      int unsigned r;
      r = run_size();
      make_input(2000, 0, 1'b0);
      launch(r, 1'b0, 0, 48'h2_0000);
      repeat ($urandom_range(1800, 5)) @(posedge clk);
      case (j % 3)
        0: flush <= 1'b1;
        1: abort <= 1'b1;
        default: rst_n <= 1'b0;
      endcase
      @(posedge clk);
      flush <= 1'b0;
      abort <= 1'b0;
      rst_n <= 1'b1;
      for (int c = 0; c < 30; c++) begin
        @(posedge clk);
        if (busy || wr_req_valid || wr_data_valid || key_ready || done)
          fail($sformatf("unit active %0d cycles after the stop", c));
      end
      checks++;
      run_job(300 + $urandom_range(500), r);
    end
  endtask

  // The rate is that of the sort input: records over the cycles from the
  // start to the eos beat being taken. Write ready stays high, because the
  // write port takes two records per cycle at most, so with 10% backpressure
  // it caps any unit at 1.8, and because the last run can only be written
  // after its last record has arrived, which start-to-done would count too.
  task automatic test_perf();
    real rate;
    full_beats = 1'b1;
    gap_pct = 0;
    ready_pct = 100;
    run_job(4 * RunRecords, RunRecords, 1'b0, 0, 0, 1'b1);
    rate = real'(input_data.size()) / real'(last_take_cycle + 1 - start_cycle);
    for (int l = 0; l < Levels; l++)
      $display(
          "level %0d: %0d pairs, %0d cycles with a pair open, %0d input stalls, %0d output gaps, %0d waits for the next pair, %0d cycles without a read",
          l,
          level_pairs[l],
          level_busy[l],
          level_stall[l],
          level_gap[l],
          level_wait[l],
          level_idle_read[l]
      );
    $display("input taken in %0d cycles, done %0d cycles later", last_take_cycle + 1 - start_cycle,
             done_cycle - last_take_cycle - 1);
    $display("PERF perf_rungen %0.3f target >= 2", rate);

    // For comparison only: the same job from start to done with write ready
    // low 10% of the time
    ready_pct = 90;
    run_job(4 * RunRecords, RunRecords, 1'b0, 0, 0, 1'b1);
    $display("start to done with write ready low 10%%: %0.3f records per cycle",
             real'(input_data.size()) / real'(done_cycle - start_cycle));
    if (rate < 2.0) fail($sformatf("run generation at %0.3f records per cycle, below 2", rate));
  endtask

  // Sorted input makes every merge take all of A before any of B, so every
  // pair ends on B while A already holds the next pair
  task automatic test_perf_sorted();
    real rate;
    string order;
    longint unsigned stall_before[Levels];
    longint unsigned gap_before[Levels];
    full_beats = 1'b1;
    gap_pct = 0;
    ready_pct = 100;
    for (int unsigned kind = 3; kind <= 4; kind++) begin
      order = kind == 3 ? "ascending" : "descending";
      stall_before = level_stall;
      gap_before = level_gap;
      run_job(4 * RunRecords, RunRecords, 1'b0, 0, kind, 1'b0);
      rate = real'(input_data.size()) / real'(last_take_cycle + 1 - start_cycle);
      for (int l = 0; l < Levels; l++)
      $display(
          "%s level %0d: %0d input stalls, %0d output gaps",
          order,
          l,
          level_stall[l] - stall_before[l],
          level_gap[l] - gap_before[l]
      );
      $display("PERF perf_rungen_%s %0.3f target >= 2", order, rate);
      if (rate < 2.0)
        fail($sformatf("run generation of %s keys at %0.3f records per cycle, below 2", order, rate
             ));
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "rungen_random";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ready_pct = 90;
    gap_pct = 10;
    full_beats = 1'b0;
    extra_eos = 1'b0;
    driving = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    abort = 1'b0;
    start = 1'b0;
    cfg = '0;
    key = '0;
    cycle = 0;
    checks = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "rungen_random": test_random();
      "rungen_dup_keys": test_dup_keys();
      "rungen_small": test_small();
      "rungen_one_run": test_one_run();
      "rungen_short_last": test_short_last();
      "rungen_topk": test_topk();
      "rungen_gaps": test_gaps();
      "rungen_stop": test_stop();
      "perf_rungen": test_perf();
      "perf_rungen_sorted": test_perf_sorted();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (checks == 0) fail("no checks ran");
    $display("%s: %0d checks, %0d cycles", test, checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
