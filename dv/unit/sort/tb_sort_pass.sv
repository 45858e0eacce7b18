// Unit testbench of the merge passes of a sort, with a scratch memory model

// The model mixes 32- and 64-bit integer arithmetic and updates its state with
// blocking assignments, because tasks called at the clock edge read it back
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
module tb_sort_pass;
  import qae_pkg::*;
  import qae_sort_pkg::*;

  typedef logic [159:0] order_t;

  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic clk;
  logic flush;
  logic start;
  sort_cfg_t cfg;
  logic gen_done;
  logic [31:0] gen_runs;
  logic [31:0] gen_records;
  logic wr_idle;
  logic rd_req_valid;
  logic rd_req_ready;
  rd_req_t rd_req;
  logic rd_data_valid;
  logic rd_data_ready;
  rd_data_t rd_data;
  logic wr_req_valid;
  logic wr_req_ready;
  wr_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready;
  wr_data_t wr_data;
  logic out_valid;
  logic out_ready;
  sort_beat_t out;
  logic done;
  logic busy;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  qae_sort_pass u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .start_i        (start),
      .cfg_i          (cfg),
      .gen_done_i     (gen_done),
      .gen_runs_i     (gen_runs),
      .gen_records_i  (gen_records),
      .wr_idle_i      (wr_idle),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_ready_o(rd_data_ready),
      .rd_data_i      (rd_data),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready),
      .wr_req_o       (wr_req),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o      (wr_data),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_o          (out),
      .done_o         (done),
      .busy_o         (busy)
  );

  // ---------------------------------------------------------------------------
  // Checks and helpers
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

  // Payload and the reserved word follow from the row ID
  function automatic sort_rec_t record_of(order_t o);
    sort_rec_t r;
    for (int b = 0; b < 16; b++) r.key_bytes[8*b+:8] = o[159-8*b-:8];
    r.row_id  = o[31:0];
    r.rsvd    = o[31:0] ^ 32'h3C3C_A5A5;
    r.payload = {o[31:0] * 32'h9E37_79B9, ~o[31:0]};
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Scratch memory: run data, lines with a write in flight, read counts
  // ---------------------------------------------------------------------------

  bit [511:0] mem[longint unsigned];
  bit write_open[longint unsigned];
  longint unsigned region_lo;
  longint unsigned region_hi;
  longint unsigned lines_read;
  longint unsigned bytes_written;
  order_t expected[$];

  // Read client: requests in order, data after a latency with gaps
  typedef struct {
    longint unsigned line;
    int unsigned beats;
    logic [RdTagW-1:0] tag;
    longint unsigned due;
  } read_t;

  read_t reads[$];
  int unsigned read_beat;
  int unsigned latency;
  int unsigned ready_pct;
  int unsigned gap_pct;
  longint unsigned err_line;
  bit err_sent;

  task automatic take_read(rd_req_t r);
    read_t rd;
    if (r.addr[5:0] != 0) fail($sformatf("read at %h not line aligned", r.addr));
    rd.line  = r.addr >> 6;
    rd.beats = r.len + 1;
    rd.tag   = r.tag;
    rd.due   = cycle + latency;
    for (int unsigned b = 0; b < rd.beats; b++) begin
      longint unsigned line = rd.line + b;
      if (line < region_lo || line >= region_hi)
        fail($sformatf("read of line %h outside scratch", line));
      if (!mem.exists(line)) fail($sformatf("read of line %h, never written", line));
      if (write_open.exists(line))
        fail($sformatf("read of line %h before its write was acknowledged", line));
    end
    lines_read += rd.beats;
    reads.push_back(rd);
    checks++;
  endtask

  task automatic next_data();
    rd_data_valid <= 1'b0;
    if (reads.size() != 0 && reads[0].due <= cycle && !coin(gap_pct)) begin
      rd_data_valid <= 1'b1;
      rd_data.data  <= mem[reads[0].line+read_beat];
      rd_data.tag   <= reads[0].tag;
      rd_data.last  <= read_beat + 1 == reads[0].beats;
      rd_data.err   <= reads[0].line + read_beat == err_line;
      if (reads[0].line + read_beat == err_line) err_sent = 1'b1;
    end
  endtask

  // Write client: data only for an accepted request, a response some cycles
  // after the last beat, idle when nothing is queued or unanswered
  typedef struct {
    longint unsigned line;
    int unsigned beats;
  } write_t;

  typedef struct {
    longint unsigned due;
    longint unsigned line;
    int unsigned beats;
  } ack_t;

  write_t writes[$];
  int unsigned write_beat;
  ack_t acks[$];

  task automatic take_beat_in(wr_data_t d);
    longint unsigned line;
    bit [511:0] data;
    if (writes.size() == 0) fail("write data before its request");
    line = writes[0].line + write_beat;
    if (line < region_lo || line >= region_hi)
      fail($sformatf("write of line %h outside scratch", line));
    if (d.strb != '1 && d.strb != 64'h0000_0000_FFFF_FFFF)
      fail($sformatf("write strobes %h", d.strb));
    if (d.last != (write_beat + 1 == writes[0].beats)) fail("write last misplaced");
    data = mem.exists(line) ? mem[line] : '0;
    for (int b = 0; b < 64; b++) begin
      if (d.strb[b]) begin
        data[8*b+:8] = d.data[8*b+:8];
        bytes_written++;
      end
    end
    mem[line] = data;
    write_open[line] = 1'b1;
    if (d.last) begin
      ack_t a;
      a.due   = cycle + latency / 2 + $urandom_range(20);
      a.line  = writes[0].line;
      a.beats = writes[0].beats;
      acks.push_back(a);
      void'(writes.pop_front());
      write_beat = 0;
    end else begin
      write_beat++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------

  longint unsigned got;
  bit got_eos;
  order_t last_order;
  int unsigned dones;

  task automatic take_out(sort_beat_t b);
    if (got_eos) fail("output after the eos");
    if (b.valid == 2'b10 || (b.valid == 2'b00 && !b.eos)) fail($sformatf("lanes %b", b.valid));
    for (int l = 0; l < 2; l++) begin
      if (b.valid[l]) begin
        order_t o;
        o = order_of(b.rec[l]);
        if (got != 0 && o <= last_order)
          fail($sformatf("not ordered: record %0d after row %h", got, last_order[31:0]));
        if (got >= expected.size())
          fail($sformatf("record %0d beyond the %0d expected", got, expected.size()));
        if (b.rec[l] !== record_of(expected[got]))
          fail($sformatf(
               "record %0d is row %h key %h, model has row %h key %h",
               got,
               o[31:0],
               o[159:32],
               expected[got][31:0],
               expected[got][159:32]
               ));
        last_order = o;
        got++;
        checks++;
      end
    end
    if (b.eos) got_eos = 1'b1;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog at %0d cycles", cycle));

    if (!rst_n || flush) begin
      rd_req_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      out_ready     <= 1'b0;
      reads.delete();
      writes.delete();
      read_beat  = 0;
      write_beat = 0;
    end else begin
      if (rd_req_valid && rd_req_ready) take_read(rd_req);
      if (rd_data_valid && rd_data_ready) begin
        if (read_beat + 1 == reads[0].beats) begin
          void'(reads.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if (!rd_data_valid || rd_data_ready) next_data();

      if (wr_req_valid && wr_req_ready) begin
        write_t w;
        if (wr_req.addr[5:0] != 0) fail("write not line aligned");
        w.line  = wr_req.addr >> 6;
        w.beats = wr_req.len + 1;
        writes.push_back(w);
      end
      if (wr_data_valid && wr_data_ready) take_beat_in(wr_data);

      if (out_valid && out_ready) take_out(out);
      if (done) dones++;

      rd_req_ready  <= coin(ready_pct);
      wr_req_ready  <= coin(ready_pct) && writes.size() < 2;
      wr_data_ready <= coin(ready_pct) && writes.size() != 0;
      out_ready     <= coin(ready_pct);
    end

    // Responses of the writes
    while (acks.size() != 0 && acks[0].due <= cycle) begin
      automatic ack_t a = acks.pop_front();
      for (int unsigned b = 0; b < a.beats; b++) write_open.delete(a.line + b);
    end
    wr_idle <= writes.size() == 0 && acks.size() == 0 && !(wr_req_valid && wr_req_ready);
  end

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned records;
    int unsigned run_records;
    int unsigned fan_in;
    int unsigned topk;
    int unsigned key_kind;
    longint unsigned base;
    int unsigned flush_at;
    bit read_err;
    bit zero_k;
  } job_t;

  // Runs as run generation leaves them: run r holds input records r * S to
  // r * S + S - 1 sorted, cut at K, at base + r * S * 32
  task automatic lay_runs(job_t j, output int unsigned runs, output longint unsigned expect_reads,
                          output longint unsigned expect_written);
    order_t all[$];
    order_t run[$];
    bit [127:0] few[4];
    bit [31:0] row;
    int unsigned lengths[$];
    int unsigned fan_in;
    longint unsigned scratch_lines;

    mem.delete();
    write_open.delete();
    acks.delete();
    few[0] = '0;
    few[1] = '1;
    few[2] = {$urandom(), $urandom(), $urandom(), $urandom()};
    few[3] = few[2] ^ 128'h100;
    // Row IDs rise with gaps in input order, as the page decoder numbers rows,
    // so the stable order is key, then row ID
    row    = $urandom() >> 2;
    for (int unsigned i = 0; i < j.records; i++) begin
      order_t o;
      unique case (j.key_kind)
        0: o[159:32] = {$urandom(), $urandom(), $urandom(), $urandom()};
        1: o[159:32] = few[$urandom_range(3)];
        default: o[159:32] = few[2];
      endcase
      o[31:0] = row;
      row += 1 + $urandom_range(2);
      all.push_back(o);
    end

    runs = (j.records + j.run_records - 1) / j.run_records;
    for (int unsigned r = 0; r < runs; r++) begin
      run.delete();
      for (int unsigned i = r * j.run_records; i < j.records && i < (r + 1) * j.run_records; i++)
      run.push_back(all[i]);
      run.sort();
      if (j.topk != 0 && run.size() > j.topk) run = run[0:j.topk-1];
      foreach (run[i]) begin
        longint unsigned addr = j.base + 32 * (longint'(r) * j.run_records + i);
        bit [511:0] data = mem.exists(addr >> 6) ? mem[addr>>6] : {16{$urandom()}};
        data[256*addr[5]+:256] = record_of(run[i]);
        mem[addr>>6] = data;
      end
    end

    expected = all;
    expected.sort();
    if (j.topk != 0 && expected.size() > j.topk) expected = expected[0:j.topk-1];

    // Lines every pass reads, from the run lengths pass by pass
    fan_in = j.fan_in == 0 ? MergeWays : j.fan_in;
    for (int unsigned r = 0; r < runs; r++) begin
      int unsigned natural = (j.records - r * j.run_records < j.run_records) ?
          j.records - r * j.run_records : j.run_records;
      lengths.push_back((j.topk != 0 && natural > j.topk) ? j.topk : natural);
    end
    expect_reads   = 0;
    expect_written = 0;
    while (1) begin
      int unsigned next[$];
      foreach (lengths[r]) expect_reads += (lengths[r] + 1) / 2;
      if (lengths.size() <= fan_in) break;
      for (int unsigned g = 0; g < lengths.size(); g += fan_in) begin
        int unsigned sum = 0;
        for (int unsigned r = g; r < g + fan_in && r < lengths.size(); r++) sum += lengths[r];
        next.push_back((j.topk != 0 && sum > j.topk) ? j.topk : sum);
        expect_written += 32 * next[$];
      end
      lengths = next;
    end
    if (j.zero_k) begin
      expect_reads   = 0;
      expect_written = 0;
      expected.delete();
    end

    scratch_lines = 2 * ((j.records + 1) / 2) + $urandom_range(3);
    region_lo = j.base >> 6;
    region_hi = region_lo + scratch_lines;
    cfg.base = j.base;
    cfg.half_lines = scratch_lines / 2;
    cfg.run_records = j.run_records;
    cfg.fan_in = FanInW'(fan_in);
    cfg.topk_en = j.topk != 0 || j.zero_k;
    cfg.topk = j.topk;
  endtask

  task automatic run_job(job_t j, string what);
    int unsigned runs;
    longint unsigned expect_reads;
    longint unsigned expect_written;
    lay_runs(j, runs, expect_reads, expect_written);
    got = 0;
    got_eos = 1'b0;
    dones = 0;
    lines_read = 0;
    bytes_written = 0;
    err_sent = 1'b0;
    err_line = '1;

    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat ($urandom_range(40, 2)) @(posedge clk);
    gen_runs    <= runs;
    gen_records <= j.records;
    gen_done    <= 1'b1;
    @(posedge clk);
    gen_done <= 1'b0;

    if (j.read_err) begin
      // An error on a line some pass reads, then the flush of the job
      while (lines_read < expect_reads / 2 + 1 && !got_eos) @(posedge clk);
      err_line = reads.size() != 0 ? reads[$].line : '1;
      repeat (latency + 200) @(posedge clk);
      if (err_sent && got_eos) fail($sformatf("%s: eos after a read error", what));
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      @(posedge clk);
      if (busy) fail($sformatf("%s: busy after the flush", what));
      $display("%s: read error %0s, %0d records out before the flush", what,
               err_sent ? "sent" : "not reached", got);
      return;
    end
    if (j.flush_at != 0) begin
      repeat (j.flush_at) @(posedge clk);
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      @(posedge clk);
      if (busy) fail($sformatf("%s: busy after the flush", what));
      $display("%s: flushed at cycle %0d with %0d records out", what, j.flush_at, got);
      return;
    end

    while (dones == 0) @(posedge clk);
    if (!got_eos) fail($sformatf("%s: done before the eos", what));
    if (got != expected.size())
      fail($sformatf("%s: %0d records out, model has %0d", what, got, expected.size()));
    if ((j.topk == 0 || j.zero_k) && lines_read != expect_reads)
      fail($sformatf("%s: %0d lines read, the passes need %0d", what, lines_read, expect_reads));
    if (bytes_written != expect_written)
      fail($sformatf(
           "%s: %0d bytes written to runs, the passes need %0d", what, bytes_written, expect_written
           ));
    repeat (3) @(posedge clk);
    if (busy || dones != 1) fail($sformatf("%s: busy %0d, %0d done pulses", what, busy, dones));
    $display("%s: %0d records, %0d runs, %0d lines read, %0d bytes written to runs", what,
             j.records, runs, lines_read, bytes_written);
  endtask

  function automatic job_t job(int unsigned records, int unsigned run_records, int unsigned fan_in,
                               int unsigned topk = 0, int unsigned key_kind = 0);
    job_t j;
    j.records = records;
    j.run_records = run_records;
    j.fan_in = fan_in;
    j.topk = topk;
    j.key_kind = key_kind;
    j.base = coin() ? 64 * longint'($urandom_range(4096)) : (longint'(1) << 27) -
        64 * longint'($urandom_range(3000, 1));
    j.flush_at = 0;
    j.read_err = 1'b0;
    j.zero_k = 1'b0;
    return j;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  initial begin
    string test;
    int unsigned seed;
    job_t j;
    if (!$value$plusargs("test=%s", test)) test = "sort_pass_multi";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    max_cycles = 5_000_000;
    latency = 40;
    ready_pct = 90;
    gap_pct = 20;
    cycle = 0;
    checks = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    start = 1'b0;
    cfg = '0;
    gen_done = 1'b0;
    gen_runs = '0;
    gen_records = '0;
    wr_idle = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test)
      "sort_pass_final": begin
        run_job(job(500, 64, 8), "eight runs, one pass");
        run_job(job(64, 16, 4), "exactly the fan-in");
        run_job(job(1, 16, 2), "one record");
        run_job(job(0, 16, 2), "no records");
        run_job(job(17, 16, 0), "short second run, fan-in field zero");
      end
      "sort_pass_multi": begin
        run_job(job(300, 16, 2), "fan-in 2, five passes");
        run_job(job(1000, 32, 3, 0, 1), "fan-in 3, four key values");
        run_job(job(777, 16, 5, 0, 2), "fan-in 5, one key");
        run_job(job(16 * 8 * 8 + 3, 16, 8), "fan-in 8, one record over two passes");
        run_job(job(2049, 64, 7), "fan-in 7, odd count");
        run_job(job(4 * 16 + 1, 16, 4), "fan-in 4, one extra run of one record");
      end
      "sort_pass_topk": begin
        run_job(job(600, 16, 3, 1), "K 1");
        run_job(job(600, 16, 3, 7), "K 7 below the run size");
        run_job(job(600, 16, 2, 33), "K 33 across runs");
        run_job(job(600, 32, 4, 600), "K equal to the input");
        run_job(job(600, 16, 3, 5000), "K above the input");
        run_job(job(600, 16, 3, 0), "no K, for the read count");
        j = job(600, 16, 2, 0);
        j.zero_k = 1'b1;
        run_job(j, "K 0");
      end
      "sort_pass_flush": begin
        for (int i = 0; i < 6; i++) begin
          j = job(900, 16, 3);
          j.flush_at = $urandom_range(4000, 60);
          run_job(j, $sformatf("flush %0d", i));
          run_job(job(200, 16, 2), $sformatf("clean job after flush %0d", i));
        end
      end
      "sort_pass_read_err": begin
        for (int i = 0; i < 4; i++) begin
          j = job(700, 16, 2);
          j.read_err = 1'b1;
          run_job(j, $sformatf("read error %0d", i));
          run_job(job(300, 16, 3), $sformatf("clean job after read error %0d", i));
        end
      end
      "sort_pass_carry": begin
        // The second half of scratch starts past a 128 MB line boundary
        for (int i = 0; i < 4; i++) begin
          j = job(600 + 200 * i, 16, 3);
          j.base = (longint'(1) << 27) - 64 * longint'(40 + 60 * i);
          run_job(j, $sformatf("second half past the boundary %0d", i));
        end
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    $display("%s: %0d checks", test, checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
