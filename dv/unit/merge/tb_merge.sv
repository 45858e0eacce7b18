// Unit testbench of qae_merge with a read-client memory model and its own sort

// The model mixes 32- and 64-bit integer arithmetic, and it updates its own
// state with blocking assignments because tasks called at the clock edge read
// it back at once
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
module tb_merge;
  import qae_pkg::*;

  localparam int unsigned Ways = MergeWays;

  // Loop bound that Verilator cannot unroll, which keeps the model small
  int unsigned ways;

  // A record as key (big-endian number) and row ID. The merge orders by key,
  // and equal keys by run index and then by place in the run, which we call
  // the rank of a record.
  typedef logic [159:0] order_t;
  typedef logic [159:0] rank_t;

  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic clk;
  logic flush;
  logic abort;
  logic start;
  merge_cfg_t cfg;
  merge_run_t [Ways-1:0] table_runs;
  logic rd_req_valid;
  logic rd_req_ready;
  rd_req_t rd_req;
  logic rd_data_valid;
  logic rd_data_ready;
  rd_data_t rd_data;
  logic out_valid;
  logic out_ready;
  sort_beat_t out;
  logic busy;
  logic err;

  // Sorted output through the result writer, row IDs only
  logic sink_out;
  logic merge_ready;
  logic out_start;
  out_cfg_t out_cfg;
  logic wr_req_valid;
  logic wr_req_ready;
  wr_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready;
  wr_data_t wr_data;
  logic out_done;
  logic out_err;
  logic [63:0] out_rows;
  logic out_res_ready;
  logic out_ready_sort;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  qae_merge #(
      .Ways(Ways)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .abort_i        (abort),
      .start_i        (start),
      .cfg_i          (cfg),
      .run_table_i    (table_runs),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_ready_o(rd_data_ready),
      .rd_data_i      (rd_data),
      .out_valid_o    (out_valid),
      .out_ready_i    (merge_ready),
      .out_o          (out),
      .busy_o         (busy),
      .err_o          (err)
  );

  qae_out u_out (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .start_i        (out_start),
      .cfg_i          (out_cfg),
      .res_valid_i    (1'b0),
      .res_ready_o    (out_res_ready),
      .res_i          ('0),
      .sort_valid_i   (out_valid && sink_out),
      .sort_ready_o   (out_ready_sort),
      .sort_i         (out),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready),
      .wr_req_o       (wr_req),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o      (wr_data),
      .done_o         (out_done),
      .err_o          (out_err),
      .rows_o         (out_rows)
  );

  assign merge_ready = sink_out ? out_ready_sort : out_ready;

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

  // Every record of a job is rebuilt from its order, so payload and the
  // reserved word are functions of the row ID that the model recomputes
  function automatic sort_rec_t record_of(order_t o);
    sort_rec_t r;
    for (int b = 0; b < 16; b++) r.key_bytes[8*b+:8] = o[159-8*b-:8];
    r.row_id  = o[31:0];
    r.rsvd    = ~o[31:0] ^ 32'h5A5A_0F0F;
    r.payload = {o[31:0] * 32'h9E37_79B9, o[31:0] ^ 32'hC001_D00D};
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Job data and the reference sort
  // ---------------------------------------------------------------------------

  order_t run_data[Ways][$];
  longint unsigned run_base[Ways];
  order_t expected[$];
  rank_t rank_of_row[int unsigned];
  bit [511:0] mem[longint unsigned];
  int unsigned line_reads[longint unsigned];
  longint unsigned total_lines;

  // Output seen by the monitor
  longint unsigned got;
  bit got_eos;
  bit seen_row[int unsigned];
  rank_t last_rank;
  longint unsigned first_cycle;
  longint unsigned eos_cycle;
  bit pool_empty_seen;

  task automatic write_record(longint unsigned addr, order_t o);
    longint unsigned line;
    bit [511:0] data;
    line = addr >> 6;
    data = mem.exists(line) ? mem[line] : {16{$urandom()}};
    data[256*addr[5]+:256] = record_of(o);
    mem[line] = data;
  endtask

  // Records with unique row IDs and keys of the given kind, dealt to runs of
  // the given lengths and sorted within each run
  task automatic make_runs(int unsigned lengths[$], int unsigned key_kind);
    int unsigned n;
    int unsigned ids[$];
    bit [31:0] mask;
    bit [127:0] few[4];
    bit [63:0] upper;
    order_t all[$];
    int unsigned k;

    n = 0;
    foreach (lengths[i]) n += lengths[i];
    for (int unsigned i = 0; i < n; i++) ids.push_back(i);
    ids.shuffle();
    mask   = $urandom();
    few[0] = '0;
    few[1] = '1;
    few[2] = {$urandom(), $urandom(), $urandom(), $urandom()};
    few[3] = few[2] ^ 128'h1;
    upper  = {$urandom(), $urandom()};
    for (int unsigned i = 0; i < n; i++) begin
      order_t o;
      case (key_kind)
        0: o[159:32] = {$urandom(), $urandom(), $urandom(), $urandom()};
        1: o[159:32] = few[$urandom_range(3)];
        2: o[159:32] = {upper, $urandom(), 32'($urandom_range(3))};
        default: o[159:32] = few[2];
      endcase
      o[31:0] = ids[i] ^ mask;
      all.push_back(o);
    end

    k = 0;
    for (int r = 0; r < ways; r++) begin
      run_data[r].delete();
      if (r < lengths.size()) begin
        for (int unsigned i = 0; i < lengths[r]; i++) run_data[r].push_back(all[k+i]);
        k += lengths[r];
        // Skewed runs: every run above all runs before it, or all runs taking
        // turns in streaks of 50 keys
        if (key_kind == 4) begin
          foreach (run_data[r][i]) run_data[r][i][159:32] = 128'((longint'(r) << 20) + i);
        end else if (key_kind == 5) begin
          foreach (run_data[r][i])
          run_data[r][i][159:32] = 128'(((longint'(i) / 50) * ways + r) * 50 + i % 50);
        end else if (key_kind == 6) begin
          // Stacked runs behind an upper key slice that every run shares
          foreach (run_data[r][i]) run_data[r][i][159:32] = {upper, 64'((longint'(r) << 20) + i)};
        end
        run_data[r].sort();
      end
    end
    // Stable sort by key over the runs in run order
    begin
      logic [319:0] ranked[$];
      rank_of_row.delete();
      for (int r = 0; r < ways; r++) begin
        foreach (run_data[r][i]) begin
          rank_t rank;
          rank = {run_data[r][i][159:32], 8'(r), 24'(i)};
          rank_of_row[run_data[r][i][31:0]] = rank;
          ranked.push_back({rank, run_data[r][i]});
        end
      end
      ranked.sort();
      expected.delete();
      foreach (ranked[i]) expected.push_back(ranked[i][159:0]);
    end
  endtask

  // Lays the runs out from base, back to back or at their own bases
  task automatic place_runs(longint unsigned base, bit spread);
    longint unsigned addr;
    mem.delete();
    line_reads.delete();
    total_lines = 0;
    addr = base;
    for (int r = 0; r < ways; r++) begin
      if (spread) addr += 64 * $urandom_range(70);
      run_base[r] = addr;
      foreach (run_data[r][i]) write_record(addr + 32 * i, run_data[r][i]);
      for (int unsigned l = 0; l < (run_data[r].size() + 1) / 2; l++) line_reads[(addr>>6)+l] = 0;
      total_lines += (run_data[r].size() + 1) / 2;
      addr += 64 * ((run_data[r].size() + 1) / 2);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Read client model: latency with jitter, whole bursts in random order with
  // gaps, as qae_axi returns them to an unordered client. With +in_order the
  // bursts come back in request order.
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned line;
    int unsigned beats;
    logic [RdTagW-1:0] tag;
    longint unsigned due;
  } read_t;

  read_t reads[$];
  int unsigned read_beat;
  int read_cur;
  int unsigned latency;
  int unsigned jitter;
  bit in_order;
  int unsigned req_pct;
  int unsigned gap_pct;
  int unsigned out_pct;
  longint unsigned err_line;
  bit stopped;
  bit stop_held;

  task automatic take_request(rd_req_t r);
    read_t rd;
    if (r.addr[5:0] != 0) fail($sformatf("read at %h not line aligned", r.addr));
    if (r.addr[11:6] + r.len > 63) fail($sformatf("read at %h of %0d lines crosses 4 KB", r.addr,
                                                  r.len + 1));
    if (stopped && !stop_held) fail("read request after the abort");
    stop_held = 1'b0;
    rd.line = r.addr >> 6;
    rd.beats = r.len + 1;
    rd.tag = r.tag;
    rd.due = cycle + latency + $urandom_range(jitter);
    for (int unsigned b = 0; b < rd.beats; b++) begin
      if (!line_reads.exists(rd.line + b))
        fail($sformatf("read of line %h, which holds no run record", rd.line + b));
      if (line_reads[rd.line+b] != 0) fail($sformatf("line %h read twice", rd.line + b));
      line_reads[rd.line+b] = 1;
    end
    reads.push_back(rd);
    checks++;
  endtask

  task automatic next_data();
    rd_data_valid <= 1'b0;
    if (read_cur < 0) begin
      int due[$];
      foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
      if (due.size() != 0) read_cur = in_order ? due[0] : due[$urandom_range(due.size() - 1)];
    end
    if (read_cur >= 0 && !coin(gap_pct)) begin
      rd_data_valid <= 1'b1;
      rd_data.data  <= mem[reads[read_cur].line+read_beat];
      rd_data.tag   <= reads[read_cur].tag;
      rd_data.last  <= read_beat + 1 == reads[read_cur].beats;
      rd_data.err   <= reads[read_cur].line + read_beat == err_line;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output monitor: ordered, and exactly the model's sort
  // ---------------------------------------------------------------------------

  task automatic take_beat(sort_beat_t b);
    if (got_eos) fail("output after the eos");
    if (b.valid == 2'b10 || (b.valid == 2'b00 && !b.eos)) fail($sformatf("lanes %b", b.valid));
    for (int l = 0; l < 2; l++) begin
      if (b.valid[l]) begin
        order_t o;
        o = order_of(b.rec[l]);
        if (!rank_of_row.exists(o[31:0]))
          fail($sformatf("not a permutation: row %h is no input record", o[31:0]));
        if (got != 0 && rank_of_row[o[31:0]] <= last_rank)
          fail($sformatf("not ordered: record %0d (row %h) after rank %h", got, o[31:0], last_rank));
        if (seen_row.exists(o[31:0]))
          fail($sformatf("not a permutation: row %h emitted twice", o[31:0]));
        if (got >= expected.size())
          fail($sformatf(
               "not a permutation: record %0d beyond the %0d expected", got, expected.size()));
        if (b.rec[l] !== record_of(expected[got]))
          fail($sformatf(
               "record %0d is row %h key %h, model has row %h key %h",
               got,
               o[31:0],
               o[159:32],
               expected[got][31:0],
               expected[got][159:32]
               ));
        seen_row[o[31:0]] = 1'b1;
        last_rank = rank_of_row[o[31:0]];
        got++;
        checks++;
      end
    end
    if (b.eos) begin
      got_eos   = 1'b1;
      eos_cycle = cycle;
    end
  endtask

  always @(posedge clk) begin
    // Only the blocks kept back for runs that hold none are left in a half
    if (rst_n && (u_dut.u_fetch.free_count[0] <= u_dut.u_fetch.empties_q[0] + 2 ||
                  u_dut.u_fetch.free_count[1] <= u_dut.u_fetch.empties_q[1] + 2))
      pool_empty_seen = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog at %0d cycles", cycle));

    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      out_ready     <= 1'b0;
      wr_req_ready  <= 1'b0;
      reads.delete();
      read_beat = 0;
      read_cur  = -1;
    end else begin
      if (flush) begin
        reads.delete();
        read_beat = 0;
        read_cur  = -1;
        rd_data_valid <= 1'b0;
      end else begin
        if (rd_req_valid && rd_req_ready) take_request(rd_req);
        if (!stopped && (abort || (err && !start))) begin
          stopped   = 1'b1;
          stop_held = rd_req_valid && !rd_req_ready;
        end
        if (rd_data_valid && rd_data_ready) begin
          if (read_beat + 1 == reads[read_cur].beats) begin
            reads.delete(read_cur);
            read_beat = 0;
            read_cur  = -1;
          end else begin
            read_beat++;
          end
        end
        if (!rd_data_valid || rd_data_ready) next_data();
      end
      if (out_valid && merge_ready && !flush) take_beat(out);
      rd_req_ready <= coin(req_pct);
      out_ready    <= coin(out_pct);
      wr_req_ready <= coin(out_pct);
    end
  end

  // Row-ID records written by the result writer
  longint unsigned out_base;
  longint unsigned written;
  wr_req_t wr_pend[$];
  int unsigned wr_beat;

  int unsigned out_dones;

  always @(posedge clk) begin
    if (out_done) out_dones++;
    if (!rst_n || flush) begin
      wr_pend.delete();
      wr_beat = 0;
      wr_data_ready <= 1'b0;
    end else begin
      if (wr_req_valid && wr_req_ready) wr_pend.push_back(wr_req);
      if (wr_data_valid && wr_data_ready) begin
        if (wr_pend.size() == 0) fail("write data taken without a request");
        for (int w = 0; w < 16; w++) begin
          if (wr_data.strb[4*w]) begin
            longint unsigned index;
            index = (wr_pend[0].addr + 64 * wr_beat + 4 * w - out_base) / 4;
            if (index >= expected.size()) fail($sformatf("row ID written at index %0d", index));
            if (wr_data.data[32*w+:32] !== expected[index][31:0])
              fail($sformatf(
                   "row ID %0d written as %h, model has %h",
                   index,
                   wr_data.data[32*w+:32],
                   expected[index][31:0]
                   ));
            written++;
          end
        end
        if (wr_data.last) begin
          void'(wr_pend.pop_front());
          wr_beat = 0;
        end else begin
          wr_beat++;
        end
      end
      wr_data_ready <= coin(out_pct) && wr_pend.size() != 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  typedef struct {
    bit use_table;
    int unsigned run_records;
    bit topk_en;
    int unsigned topk;
  } job_t;

  task automatic start_job(job_t j);
    longint unsigned total;
    merge_run_t [Ways-1:0] runs;
    int unsigned count;
    total = expected.size();
    if (j.topk_en && j.topk < total) expected = expected[0:j.topk-1];
    if (j.topk_en && j.topk == 0) expected.delete();
    got = 0;
    got_eos = 1'b0;
    seen_row.delete();
    err_line  = '1;
    written   = 0;
    out_dones = 0;
    @(posedge clk);
    cfg.use_table <= j.use_table;
    cfg.base <= AxiAddrW'(run_base[0]);
    cfg.run_records <= j.run_records;
    count = 0;
    for (int r = 0; r < ways; r++) begin
      runs[r].base = AxiAddrW'(run_base[r]);
      runs[r].records = run_data[r].size();
      if (run_data[r].size() != 0) count = r + 1;
    end
    table_runs <= runs;
    cfg.run_count <= count;
    cfg.records <= total;
    cfg.topk_en <= j.topk_en;
    cfg.topk <= j.topk;
    out_cfg.sort_job <= 1'b1;
    out_cfg.sort_fmt <= SortFmtRowId;
    out_cfg.fmt <= FmtPair;
    out_cfg.base <= AxiAddrW'(out_base);
    out_cfg.limit_bytes <= 48'h100_0000;
    start <= 1'b1;
    out_start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    out_start <= 1'b0;
    stopped = 1'b0;
  endtask

  // Run count of a table job counts up to the last non-empty run
  task automatic finish_job(bit expect_eos);
    while (busy || (expect_eos && !got_eos)) @(posedge clk);
    repeat (4) @(posedge clk);
    if (expect_eos) begin
      if (!got_eos) fail("no eos");
      if (got != expected.size())
        fail($sformatf("not a permutation: %0d records out, model has %0d", got, expected.size()));
      foreach (expected[i])
      if (!seen_row.exists(expected[i][31:0]))
        fail($sformatf("not a permutation: row %h missing", expected[i][31:0]));
    end
    if (reads.size() != 0) fail("reads outstanding after busy fell");
    if (rd_req_valid) fail("read request after busy fell");
    checks++;
  endtask

  task automatic run_case(int unsigned lengths[$], int unsigned key_kind, job_t j);
    make_runs(lengths, key_kind);
    place_runs(64 * longint'($urandom_range(1 << 20)), j.use_table);
    start_job(j);
    finish_job(1'b1);
    if (!j.topk_en) begin
      foreach (line_reads[l])
      if (line_reads[l] == 0) fail($sformatf("line %h of a run never read", l));
    end
    if (err) fail("err_o without a read error");
  endtask

  function automatic job_t plain(int unsigned run_records);
    job_t j;
    j.use_table = 1'b0;
    j.run_records = run_records;
    j.topk_en = 1'b0;
    j.topk = 0;
    return j;
  endfunction

  // Uniform runs of run_records, the last one holding the rest. Runs grow
  // when the unit has fewer ways than the case needs.
  function automatic void uniform(int unsigned n, ref int unsigned run_records,
                                  ref int unsigned lengths[$]);
    if (n > Ways * run_records) run_records = 2 * ((n + 2 * Ways - 1) / (2 * Ways));
    lengths.delete();
    while (n != 0) begin
      lengths.push_back(n < run_records ? n : run_records);
      n -= lengths[$];
    end
  endfunction

  task automatic test_random();
    int unsigned lengths[$];
    for (int c = 0; c < 6; c++) begin
      int unsigned size;
      size = 2 * $urandom_range(60, 8);
      uniform($urandom_range(size * 8, size * 2), size, lengths);
      run_case(lengths, c % 3 == 2 ? 2 : 0, plain(size));
    end
  endtask

  // One run supplies long stretches of the output, so its records fill the
  // windows on its path and hold its ring while its leaf waits for more
  task automatic test_skew();
    int unsigned lengths[$];
    longint unsigned start_cycle;
    int unsigned n;
    for (int c = 0; c < 3; c++) begin
      lengths.delete();
      case (c)
        0: for (int r = 0; r < ways; r++) lengths.push_back(400);
        1: lengths = '{3000, 3000};
        default: for (int r = 0; r < ways; r++) lengths.push_back(96);
      endcase
      n = 0;
      foreach (lengths[i]) n += lengths[i];
      start_cycle = cycle;
      run_case(lengths, c == 0 ? 4 : 5, plain(c == 1 ? 3000 : lengths[0]));
      $display("skew case %0d: %0d records in %0d cycles", c, n, cycle - start_cycle);
    end
  endtask

  task automatic test_dup_keys();
    int unsigned lengths[$];
    int unsigned size;
    size = 64;
    uniform(900, size, lengths);
    run_case(lengths, 1, plain(size));
    size = 40;
    uniform(301, size, lengths);
    run_case(lengths, 3, plain(size));
  endtask

  task automatic test_one_run();
    int unsigned lengths[$];
    lengths = '{500};
    run_case(lengths, 0, plain(512));
    lengths = '{1};
    run_case(lengths, 0, plain(2));
    lengths = '{2};
    run_case(lengths, 1, plain(2));
  endtask

  task automatic test_64_runs();
    int unsigned lengths[$];
    int unsigned size;
    size = 48;
    uniform(Ways * 48, size, lengths);
    run_case(lengths, 0, plain(size));
    size = 20;
    uniform(Ways * 20 - 7, size, lengths);
    run_case(lengths, 1, plain(size));
  endtask

  task automatic test_uneven();
    int unsigned lengths[$];
    job_t j;
    j = plain(0);
    j.use_table = 1'b1;
    for (int c = 0; c < 4; c++) begin
      lengths.delete();
      for (int r = 0; r < (c == 3 ? Ways : $urandom_range(Ways, 3)); r++)
      lengths.push_back(coin(15) ? 0 : coin(20) ? $urandom_range(3, 1) : $urandom_range(150));
      run_case(lengths, c % 2, j);
    end
  endtask

  task automatic test_topk();
    int unsigned lengths[$];
    job_t j;
    int unsigned ks[5] = '{0, 1, 37, 700, 5000};
    int unsigned size;
    foreach (ks[i]) begin
      size = 100;
      uniform(1600, size, lengths);
      j = plain(size);
      j.topk_en = 1'b1;
      j.topk = ks[i];
      run_case(lengths, i % 2, j);
    end
    // K of exactly the input
    j.topk = 1600;
    run_case(lengths, 0, j);
  endtask

  // Abort or read error in mid-stream: no request after it, the output is a
  // prefix of the model's, and busy falls once every read has returned
  task automatic test_stop(bit by_error);
    int unsigned lengths[$];
    int unsigned size;
    for (int c = 0; c < 6; c++) begin
      size = 100;
      uniform(1200, size, lengths);
      make_runs(lengths, 0);
      place_runs(64 * longint'($urandom_range(1 << 20)), 1'b0);
      start_job(plain(size));
      if (by_error) begin
        longint unsigned l;
        int unsigned r;
        r = $urandom_range(lengths.size() - 1);
        l = (run_base[r] >> 6) + $urandom_range((lengths[r] - 1) / 2);
        err_line = l;
        while (!err) @(posedge clk);
      end else begin
        repeat ($urandom_range(900, 20)) @(posedge clk);
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
      end
      while (busy) @(posedge clk);
      if (reads.size() != 0) fail("reads outstanding after busy fell");
      if (got_eos && got != expected.size()) fail("eos after a stop with records missing");
      if (by_error && !err) fail("err_o not held after the read error");
      checks++;
      // A clean job at once, so the pool is reset while the last beats of the
      // stopped job are only just in
      test_one_job();
    end
  endtask

  // Pool cases: every run waiting while a half of the pool is handed out,
  // runs that end inside a burst, equal keys and equal forecasts
  task automatic test_pool();
    int unsigned lengths[$];
    job_t j;
    longint unsigned start_cycle;
    pool_empty_seen = 1'b0;
    for (int r = 0; r < ways; r++) lengths.push_back(100);
    run_case(lengths, 0, plain(100));
    if (!pool_empty_seen) fail("no half of the pool was ever handed out down to its reserve");
    run_case(lengths, 3, plain(100));
    lengths.delete();
    for (int r = 0; r < ways; r++) lengths.push_back(r % 4 == 0 ? 1 : 2 * $urandom_range(40) + 1);
    j = plain(0);
    j.use_table = 1'b1;
    run_case(lengths, 1, j);
    lengths.delete();
    for (int r = 0; r < ways; r++) lengths.push_back(200);
    start_cycle = cycle;
    run_case(lengths, 6, plain(200));
    $display("stacked runs with a shared upper slice: %0d records in %0d cycles", 200 * ways,
             cycle - start_cycle);
  endtask

  task automatic test_one_job();
    int unsigned lengths[$];
    int unsigned size;
    size = 64;
    uniform(700, size, lengths);
    run_case(lengths, 0, plain(size));
  endtask

  // Flush or reset in mid-stream, then a clean job
  task automatic test_flush();
    int unsigned lengths[$];
    int unsigned size;
    for (int c = 0; c < 8; c++) begin
      size = 100;
      uniform(1200, size, lengths);
      make_runs(lengths, 0);
      place_runs(64 * longint'($urandom_range(1 << 20)), 1'b0);
      start_job(plain(size));
      repeat ($urandom_range(1200, 5)) @(posedge clk);
      if (c % 2 == 0) begin
        flush <= 1'b1;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        flush <= 1'b0;
        @(posedge clk);
      end else begin
        #2 rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        if (rd_req_valid || out_valid || rd_data_ready) fail("ports active in reset");
        rst_n <= 1'b1;
        @(posedge clk);
        if (rd_data_ready) fail("read data taken in the first cycle after reset");
      end
      if (busy) fail("busy after flush or reset");
      test_one_job();
    end
  endtask

  task automatic test_perf();
    int unsigned lengths[$];
    int unsigned run_records;
    real rate;
    if (!$value$plusargs("run_records=%d", run_records)) run_records = RunRecords;
    sink_out = 1'b1;
    uniform(Ways * run_records, run_records, lengths);
    if (lengths.size() != Ways) fail("the performance case must fill every way");
    make_runs(lengths, 0);
    place_runs(64 * longint'($urandom_range(1 << 20)), 1'b0);
    start_job(plain(run_records));
    first_cycle = cycle;
    finish_job(1'b1);
    while (out_dones == 0) @(posedge clk);
    if (written != expected.size())
      fail($sformatf("%0d row IDs written, model has %0d", written, expected.size()));
    if (out_rows != 64'(expected.size())) fail("rows_o of the result writer is wrong");
    rate = real'(expected.size()) / real'(eos_cycle - first_cycle + 1);
    $display("PERF perf_merge_64 %0.3f target >= 1.8", rate);
    $display("%0d runs of %0d records, %0d cycles from start to eos", lengths.size(), run_records,
             eos_cycle - first_cycle + 1);
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "merge_random";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 200;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = latency / 2;
    in_order = $test$plusargs("in_order");
    if (!$value$plusargs("ways=%d", ways) || ways > Ways) ways = Ways;
    void'($urandom(seed));
    req_pct = 90;
    out_pct = 90;
    rst_n = 1'b0;
    flush = 1'b0;
    abort = 1'b0;
    start = 1'b0;
    out_start = 1'b0;
    cfg = '0;
    out_cfg = '0;
    table_runs = '0;
    sink_out = 1'b0;
    out_base = 64'h4000_0000;
    cycle = 0;
    checks = 0;
    read_beat = 0;
    read_cur = -1;
    err_line = '1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "merge_random": test_random();
      "merge_dup_keys": test_dup_keys();
      "merge_skew": test_skew();
      "merge_pool": test_pool();
      "merge_one_run": test_one_run();
      "merge_64_runs": test_64_runs();
      "merge_uneven": test_uneven();
      "merge_topk": test_topk();
      "merge_abort": test_stop(1'b0);
      "merge_read_err": test_stop(1'b1);
      "merge_flush": test_flush();
      "perf_merge_64": test_perf();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (checks == 0) fail("no checks ran");
    $display("%s: %0d checks, %0d cycles", test, checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
