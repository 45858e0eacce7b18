// Unit testbench of qae_out against a write-client model and a memory image

// The model mixes 32- and 64-bit integer arithmetic, and it updates its own
// state with blocking assignments because tasks called at the clock edge read
// it back at once
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
module tb_out;
  import qae_pkg::*;

  // The testbench samples and drives on the clock edge, and only the mid-cycle
  // reset of the flush test uses rst_n asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic clk;
  logic flush;
  logic start;
  out_cfg_t cfg;
  logic res_valid;
  logic res_ready;
  res_beat_t res;
  logic sort_valid;
  logic sort_ready;
  sort_beat_t sort_beat;
  logic req_valid;
  logic req_ready;
  wr_req_t req;
  logic data_valid;
  logic data_ready;
  wr_data_t data;
  logic done;
  logic err;
  logic [63:0] rows;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  qae_out u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .start_i        (start),
      .cfg_i          (cfg),
      .res_valid_i    (res_valid),
      .res_ready_o    (res_ready),
      .res_i          (res),
      .sort_valid_i   (sort_valid),
      .sort_ready_o   (sort_ready),
      .sort_i         (sort_beat),
      .wr_req_valid_o (req_valid),
      .wr_req_ready_i (req_ready),
      .wr_req_o       (req),
      .wr_data_valid_o(data_valid),
      .wr_data_ready_i(data_ready),
      .wr_data_o      (data),
      .done_o         (done),
      .err_o          (err),
      .rows_o         (rows)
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

  // ---------------------------------------------------------------------------
  // Job state and reference
  // ---------------------------------------------------------------------------

  longint unsigned       base;
  longint unsigned       limit;
  int unsigned           rec_bytes;
  longint unsigned       max_records;
  join_res_t             sent          [$];  // records taken by the DUT, in order
  sort_rec_t             sent_sort     [$];  // the same for a sort job
  bit                    sort_job;
  sort_fmt_e             sort_fmt;
  longint unsigned       eos_records   [$];  // records taken before each eos
  int unsigned           dones;
  longint unsigned       bytes_written;
  bit              [7:0] mem           [longint unsigned];

  function automatic int unsigned size_of(out_fmt_e f);
    case (f)
      FmtRowId: return 4;
      FmtPairPay: return 16;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned sort_size_of(sort_fmt_e f);
    case (f)
      SortFmtRowId: return 4;
      SortFmtRowPay: return 16;
      default: return 32;
    endcase
  endfunction

  // Byte i of a record as the specification lays it out
  function automatic bit [7:0] record_byte(join_res_t r, int unsigned i);
    bit [127:0] image;
    image = {r.payload, r.build_row, r.probe_row};
    return image[8*i+:8];
  endfunction

  // Sort records: key bytes 0-15, row ID, reserved, payload; pairs of row ID,
  // zero word and payload; or the row ID alone
  function automatic bit [7:0] sort_byte(sort_rec_t r, int unsigned i);
    bit [255:0] image;
    case (sort_fmt)
      SortFmtRowId: image = 256'(r.row_id);
      SortFmtRowPay: image = 256'({r.payload, 32'h0, r.row_id});
      default: image = {r.payload, r.rsvd, r.row_id, r.key_bytes};
    endcase
    return image[8*i+:8];
  endfunction

  function automatic longint unsigned sent_count();
    return sort_job ? sent_sort.size() : sent.size();
  endfunction

  function automatic bit [7:0] expected_byte(longint unsigned index, int unsigned i);
    return sort_job ? sort_byte(sent_sort[index], i) : record_byte(sent[index], i);
  endfunction

  // ---------------------------------------------------------------------------
  // Stream driver
  // ---------------------------------------------------------------------------

  res_beat_t send_q[$];
  sort_beat_t sort_send_q[$];
  int unsigned valid_pct;
  int unsigned req_pct;
  int unsigned data_pct;
  longint unsigned first_take;
  longint unsigned last_done;

  logic res_taken;
  logic sort_taken;
  assign res_taken  = res_valid && res_ready;
  assign sort_taken = sort_valid && sort_ready;

  // ---------------------------------------------------------------------------
  // Write client model: requests queue up, and data beats go to the oldest
  // ---------------------------------------------------------------------------

  wr_req_t pend_q[$];
  int unsigned beat_idx;

  task automatic write_beat(wr_data_t beat);
    wr_req_t head;
    longint unsigned line;
    longint unsigned addr;
    longint unsigned rel;
    longint unsigned index;
    longint unsigned written;
    head = pend_q[0];
    line = longint'(head.addr) + 64 * beat_idx;
    if (beat.last !== (beat_idx == head.len))
      fail($sformatf("last %b on beat %0d of a %0d-beat burst", beat.last, beat_idx, head.len + 1));
    if (beat.strb == '0) fail("beat without strobes");
    written = sent_count() < max_records ? sent_count() : max_records;
    for (int b = 0; b < 64; b++) begin
      if (beat.strb[b]) begin
        addr = line + b;
        if (addr < base) fail($sformatf("write at %h below the base %h", addr, base));
        rel   = addr - base;
        index = rel / rec_bytes;
        if (index >= written)
          fail($sformatf(
               "write at %h, record %0d, but %0d records were taken (limit %0d)",
               addr,
               index,
               sent_count(),
               max_records
               ));
        if (rel >= limit) fail($sformatf("write at %h outside the region", addr));
        if (mem.exists(addr)) fail($sformatf("byte %h written twice", addr));
        mem[addr] = beat.data[8*b+:8];
        if (mem[addr] !== expected_byte(index, rel % rec_bytes))
          fail($sformatf(
               "byte %h of record %0d is %h, expected %h",
               addr,
               index,
               mem[addr],
               expected_byte(
                   index, rel % rec_bytes
               )
               ));
        bytes_written++;
        checks++;
      end
    end
    if (beat.last) begin
      void'(pend_q.pop_front());
      beat_idx = 0;
    end else begin
      beat_idx++;
    end
  endtask

  task automatic check_request(wr_req_t r);
    longint unsigned addr;
    addr = longint'(r.addr);
    if (addr[5:0] != 0) fail($sformatf("request address %h not line aligned", addr));
    if (addr < base || addr + 64 * (r.len + 1) > base + ((limit + 63) / 64) * 64)
      fail($sformatf("burst %h+%0d outside region %h+%0d", addr, r.len + 1, base, limit));
    // bursts start at the base and every 256 bytes after it, or later in that group
    if ((addr - base) / 256 != (addr + 64 * r.len - base) / 256)
      fail($sformatf("burst %h+%0d crosses a 256-byte group", addr, r.len + 1));
  endtask

  // At each done, every record before its eos is in memory and counted
  task automatic check_done();
    longint unsigned want;
    if (dones >= eos_records.size()) fail("done_o without an eos");
    want = eos_records[dones] < max_records ? eos_records[dones] : max_records;
    if (bytes_written != want * rec_bytes)
      fail($sformatf(
           "done %0d: %0d bytes written, expected %0d", dones, bytes_written, want * rec_bytes));
    if (rows !== 64'(want))
      fail($sformatf("done %0d: rows_o %0d, expected %0d", dones, rows, want));
    if (err !== (eos_records[dones] > max_records))
      fail($sformatf(
           "done %0d: err_o %b after %0d records with room for %0d",
           dones,
           err,
           eos_records[dones],
           max_records
           ));
    dones++;
    checks++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog at %0d cycles", cycle));

    if (!rst_n) begin
      res_valid  <= 1'b0;
      sort_valid <= 1'b0;
      req_ready  <= 1'b0;
      data_ready <= 1'b0;
      pend_q.delete();
      beat_idx = 0;
    end else begin
      // Results
      if (res_taken && !flush) begin
        if (first_take == 0) first_take = cycle;
        for (int l = 0; l < Lanes; l++) if (res.valid[l]) sent.push_back(res.res[l]);
        if (res.eos) eos_records.push_back(sent.size());
      end
      if (res_taken || !res_valid) begin
        if (send_q.size() != 0 && coin(valid_pct)) begin
          res <= send_q.pop_front();
          res_valid <= 1'b1;
        end else begin
          res_valid <= 1'b0;
        end
      end
      if (sort_taken && !flush) begin
        if (first_take == 0) first_take = cycle;
        for (int l = 0; l < SortLanes; l++)
        if (sort_beat.valid[l]) sent_sort.push_back(sort_beat.rec[l]);
        if (sort_beat.eos) eos_records.push_back(sent_sort.size());
      end
      if (sort_taken || !sort_valid) begin
        if (sort_send_q.size() != 0 && coin(valid_pct)) begin
          sort_beat  <= sort_send_q.pop_front();
          sort_valid <= 1'b1;
        end else begin
          sort_valid <= 1'b0;
        end
      end

      // Writes
      if (flush) begin
        if (req_valid || data_valid) fail("write request during flush");
        pend_q.delete();
        beat_idx = 0;
      end else begin
        if (data_valid && data_ready) write_beat(data);
        if (req_valid && req_ready) begin
          check_request(req);
          pend_q.push_back(req);
        end
        if (done) begin
          check_done();
          last_done = cycle;
        end
      end
      req_ready  <= coin(req_pct);
      data_ready <= coin(data_pct) && pend_q.size() != 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int unsigned next_row;

  function automatic join_res_t random_result();
    join_res_t r;
    r.probe_row = coin(10) ? NullRowId : next_row;
    r.build_row = coin(10) ? NullRowId : $urandom();
    r.payload   = {$urandom(), $urandom()};
    next_row++;
    return r;
  endfunction

  function automatic sort_rec_t random_record();
    sort_rec_t r;
    r.key_bytes = {$urandom(), $urandom(), $urandom(), $urandom()};
    r.row_id    = next_row;
    r.rsvd      = $urandom();
    r.payload   = {$urandom(), $urandom()};
    next_row++;
    return r;
  endfunction

  // Sort beats of one or two records ending with an eos
  task automatic queue_sort_phase(int unsigned count, int unsigned full_pct);
    sort_beat_t  beat;
    int unsigned lanes;
    while (count != 0) begin
      beat = '0;
      for (int l = 0; l < SortLanes; l++) beat.rec[l] = random_record();
      lanes = coin(full_pct) ? SortLanes : 1;
      if (lanes > count) lanes = count;
      for (int unsigned l = 0; l < lanes; l++) beat.valid[l] = 1'b1;
      count -= lanes;
      beat.eos = count == 0 && coin(60);
      sort_send_q.push_back(beat);
    end
    if (sort_send_q.size() == 0 || !sort_send_q[$].eos) begin
      beat = '0;
      beat.rec[0] = random_record();
      beat.eos = 1'b1;
      sort_send_q.push_back(beat);
    end
  endtask

  task automatic queue_any_phase(int unsigned count, int unsigned full_pct);
    if (sort_job) queue_sort_phase(count, full_pct);
    else queue_phase(count, full_pct);
  endtask

  // Beats carrying count results and ending with an eos
  task automatic queue_phase(int unsigned count, int unsigned full_pct);
    res_beat_t   beat;
    int unsigned lanes;
    while (count != 0) begin
      beat = '0;
      for (int l = 0; l < Lanes; l++) beat.res[l] = random_result();
      lanes = coin(full_pct) ? Lanes : $urandom_range(Lanes, 1);
      if (lanes > count) lanes = count;
      for (int unsigned l = 0; l < lanes; l++) beat.valid[l] = 1'b1;
      count -= lanes;
      beat.eos = count == 0 && coin(60);
      send_q.push_back(beat);
    end
    if (send_q.size() == 0 || !send_q[$].eos) begin
      beat = '0;
      for (int l = 0; l < Lanes; l++) beat.res[l] = random_result();
      beat.eos = 1'b1;
      send_q.push_back(beat);
    end
  endtask

  task automatic start_job(out_fmt_e f, longint unsigned job_base, longint unsigned job_limit);
    wait_idle();
    base = job_base;
    limit = job_limit;
    rec_bytes = sort_job ? sort_size_of(sort_fmt) : size_of(f);
    max_records = limit / rec_bytes;
    sent.delete();
    sent_sort.delete();
    eos_records.delete();
    dones = 0;
    bytes_written = 0;
    mem.delete();
    @(posedge clk);
    cfg.fmt <= f;
    cfg.sort_job <= sort_job;
    cfg.sort_fmt <= sort_fmt;
    cfg.base <= AxiAddrW'(job_base);
    cfg.limit_bytes <= AxiAddrW'(job_limit);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_idle();
    while (send_q.size() != 0 || res_valid || sort_send_q.size() != 0 || sort_valid ||
           dones < eos_records.size())
      @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  // Everything that fitted is in memory, and nothing else
  task automatic finish_job();
    longint unsigned want;
    wait_idle();
    if (dones != eos_records.size())
      fail($sformatf("%0d done pulses for %0d eos beats", dones, eos_records.size()));
    want = sent_count() < max_records ? sent_count() : max_records;
    if (bytes_written != want * rec_bytes || mem.size() != want * rec_bytes)
      fail($sformatf("%0d bytes written, expected %0d", bytes_written, want * rec_bytes));
    if (err !== (sent_count() > max_records)) fail("err_o wrong at the end of the job");
    if (pend_q.size() != 0) fail("burst left without its data");
    checks++;
  endtask

  function automatic longint unsigned random_base();
    longint unsigned b;
    b = 64'(($urandom() & 32'h00FF_FFFF) << 6);
    if (coin(30)) b = (b & ~64'hFFF) | (64'h1000 - 64 * $urandom_range(8, 1));
    if (coin(10)) b = 48'hFFFF_0000_0000 + b[27:0];
    return b;
  endfunction

  task automatic run_jobs(out_fmt_e f, int unsigned jobs);
    int unsigned phases;
    for (int j = 0; j < jobs; j++) begin
      valid_pct = $urandom_range(100, 30);
      req_pct   = $urandom_range(100, 20);
      data_pct  = $urandom_range(100, 20);
      start_job(f, random_base(), 64'h10_0000);
      phases = $urandom_range(4, 1);
      for (int p = 0; p < phases; p++) queue_any_phase($urandom_range(400), $urandom_range(100));
      finish_job();
    end
  endtask

  task automatic test_overflow();
    out_fmt_e formats[3] = '{FmtPair, FmtPairPay, FmtRowId};
    longint unsigned lim;
    int unsigned n;
    foreach (formats[i]) begin
      for (int c = 0; c < 12; c++) begin
        valid_pct = $urandom_range(100, 50);
        req_pct = $urandom_range(100, 30);
        data_pct = $urandom_range(100, 30);
        // region of whole lines or of any size, results one below to one above it
        lim = 64 * $urandom_range(20, 1);
        if (c >= 9) lim = lim + $urandom_range(63, 1);
        if (c == 11) lim = $urandom_range(size_of(formats[i]) - 1);
        n = lim / size_of(formats[i]);
        start_job(formats[i], random_base(), lim);
        case (c % 3)
          0: queue_phase(n, 50);
          1: queue_phase(n + 1, 50);
          default: queue_phase(n > 0 ? n - 1 : 0, 50);
        endcase
        // later phases after an overflow still end with done
        if (c % 3 == 1) begin
          queue_phase($urandom_range(20), 50);
          queue_phase(0, 50);
        end
        finish_job();
      end
    end
  endtask

  task automatic measure_rate(out_fmt_e f, int unsigned beats, output real rate);
    valid_pct = 100;
    req_pct   = 100;
    data_pct  = 100;
    start_job(f, random_base() & ~64'hFFF, 64'h100_0000);
    first_take = 0;
    queue_phase(beats * Lanes, 100);
    finish_job();
    rate = real'(beats * Lanes) / real'(last_done - first_take + 1);
  endtask

  task automatic test_rate();
    real rate;
    measure_rate(FmtPair, 500, rate);
    if (rate < 3.6) fail($sformatf("8-byte records at %0.2f results per cycle", rate));
    measure_rate(FmtRowId, 500, rate);
    if (rate < 3.6) fail($sformatf("4-byte records at %0.2f results per cycle", rate));
    measure_rate(FmtPairPay, 2000, rate);
    $display("PERF perf_out_rate %0.3f target >= 3.6", rate);
    if (rate < 3.6) fail($sformatf("16-byte records at %0.2f results per cycle", rate));
  endtask

  // Sort records in one format, then regions around the number that fits
  task automatic test_sort(sort_fmt_e f);
    longint unsigned lim;
    int unsigned n;
    sort_job = 1'b1;
    sort_fmt = f;
    run_jobs(FmtPair, 30);
    for (int c = 0; c < 12; c++) begin
      valid_pct = $urandom_range(100, 50);
      req_pct = $urandom_range(100, 30);
      data_pct = $urandom_range(100, 30);
      lim = 64 * $urandom_range(20, 1);
      if (c >= 9) lim = lim + $urandom_range(63, 1);
      n = lim / sort_size_of(f);
      start_job(FmtPair, random_base(), lim);
      case (c % 3)
        0: queue_sort_phase(n, 50);
        1: queue_sort_phase(n + 1, 50);
        default: queue_sort_phase(n > 0 ? n - 1 : 0, 50);
      endcase
      finish_job();
    end
  endtask

  // A join job after sort jobs and the other way round
  task automatic test_sort_mixed();
    for (int j = 0; j < 12; j++) begin
      sort_job = j % 2;
      sort_fmt = sort_fmt_e'(j % 3);
      run_jobs(FmtPairPay, 1);
    end
  endtask

  // Flush or reset in mid-traffic, then a clean job
  task automatic test_flush();
    out_fmt_e formats[3] = '{FmtPair, FmtPairPay, FmtRowId};
    for (int n = 0; n < 48; n++) begin
      valid_pct = 90;
      req_pct   = $urandom_range(100, 30);
      data_pct  = $urandom_range(100, 30);
      start_job(formats[n%3], random_base(), 64'h10_0000);
      queue_phase($urandom_range(600, 100), 60);
      repeat ($urandom_range(60, 2)) @(posedge clk);
      if (n % 2 == 0) begin
        flush <= 1'b1;
        repeat ($urandom_range(4, 1)) @(posedge clk);
        flush <= 1'b0;
      end else begin
        #2 rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        if (res_ready || req_valid || data_valid) fail("ports active in reset");
        rst_n <= 1'b1;
        @(posedge clk);
        if (res_ready) fail("results taken in the first cycle after reset");
      end
      // the abandoned job's results are dropped
      send_q.delete();
      eos_records.delete();
      dones = 0;
      repeat (2) @(posedge clk);
      run_jobs(formats[(n+1)%3], 1);
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "out_pair";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    flush = 1'b0;
    start = 1'b0;
    cfg = '0;
    cycle = 0;
    checks = 0;
    next_row = 0;
    sort_job = 1'b0;
    sort_fmt = SortFmtRecord;
    sort_valid = 1'b0;
    sort_beat = '0;
    valid_pct = 100;
    req_pct = 100;
    data_pct = 100;
    dones = 0;
    beat_idx = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "out_pair": run_jobs(FmtPair, 40);
      "out_pairpay": run_jobs(FmtPairPay, 40);
      "out_rowid": run_jobs(FmtRowId, 40);
      "out_overflow": test_overflow();
      "out_rate": test_rate();
      "out_flush": test_flush();
      "out_sort_record": test_sort(SortFmtRecord);
      "out_sort_rowpay": test_sort(SortFmtRowPay);
      "out_sort_rowid": test_sort(SortFmtRowId);
      "out_sort_mixed": test_sort_mixed();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (checks == 0) fail("no checks ran");
    $display("%s: %0d checks, %0d cycles", test, checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
