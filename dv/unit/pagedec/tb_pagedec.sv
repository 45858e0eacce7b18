// Unit testbench of the page decoder
`include "qae_assert.svh"

module tb_pagedec;
  import qae_pkg::*;
  import qae_pagedec_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic             clk;
  logic             rst_n;
  logic             flush;
  logic             start;
  scan_cfg_t        cfg;
  logic             rd_req_valid;
  logic             rd_req_ready;
  rd_req_t          rd_req;
  logic             rd_data_valid;
  logic             rd_data_ready;
  rd_data_t         rd_data;
  logic             row_valid;
  logic             row_ready;
  row_beat_t        row;
  logic      [ 2:0] rows_cnt;
  logic             done;
  logic             err;
  logic      [63:0] err_detail;

  qae_pagedec u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .start_i        (start),
      .cfg_i          (cfg),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_ready_o(rd_data_ready),
      .rd_data_i      (rd_data),
      .row_valid_o    (row_valid),
      .row_ready_i    (row_ready),
      .row_o          (row),
      .rows_o         (rows_cnt),
      .done_o         (done),
      .err_o          (err),
      .err_detail_o   (err_detail)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Knobs, watchdog and failure reporting
  // ---------------------------------------------------------------------------

  string           test_name;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 2_000_000;
  int unsigned     lat_min = 5;
  int unsigned     lat_max = 60;
  int unsigned     gap_pct = 10;
  int unsigned     req_stall_pct = 10;
  int unsigned     row_stall_pct = 20;

  task automatic fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "%s", msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", cycle));
  end

  // ---------------------------------------------------------------------------
  // Memory and read client responder: in order, random latency and gaps
  // ---------------------------------------------------------------------------

  bit [511:0] mem[longint unsigned];

  typedef struct {
    longint unsigned due;
    longint unsigned line;
    bit [7:0]        tag;
    bit              last;
  } beat_t;

  beat_t           pend                 [$];
  longint unsigned last_due = 0;
  longint unsigned beats_requested = 0;
  longint unsigned stream_lo            [$];
  longint unsigned stream_hi            [$];
  longint unsigned lines_seen           [longint unsigned];
  bit              bitmap_lines         [longint unsigned];
  longint unsigned refetch_beats = 0;
  longint unsigned refetch_expected = 0;

  // Bitmap words from this word of a page on are read a second time
  localparam int unsigned RingWords = 64;

  function automatic bit [511:0] mem_line(longint unsigned line);
    bit [511:0] d;
    if (mem.exists(line)) return mem[line];
    for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom();
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_data       <= '0;
      pend.delete();
      last_due = 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        longint unsigned due;
        if (rd_req.addr[5:0] != 0) fail("read request not 64-byte aligned");
        due = cycle + longint'($urandom_range(lat_max, lat_min));
        if (due < last_due) due = last_due;
        for (int i = 0; i <= int'(rd_req.len); i++) begin
          beat_t b;
          b.due  = due;
          b.line = longint'(rd_req.addr[AxiAddrW-1:6]) + longint'(i);
          b.tag  = rd_req.tag;
          b.last = (i == int'(rd_req.len));
          pend.push_back(b);
          // Bitmap words may be read a second time under the refetch tag
          if (rd_req.tag[3:0] == 4'hF) begin
            if (!bitmap_lines.exists(b.line)) begin
              fail($sformatf("line 0x%0h read again, but it holds no late bitmap word", b.line << 6
                   ));
            end
            refetch_beats++;
            continue;
          end
          if (lines_seen.exists(b.line)) fail($sformatf("line 0x%0h read twice", b.line << 6));
          begin
            bit inside_stream;
            inside_stream = 1'b0;
            foreach (stream_lo[k]) begin
              if (b.line >= stream_lo[k] && b.line < stream_hi[k]) inside_stream = 1'b1;
            end
            if (!inside_stream) fail($sformatf("line 0x%0h is outside every stream", b.line << 6));
          end
          lines_seen[b.line] = 1;
        end
        last_due = due;
        if (rd_req.tag[3:0] != 4'hF) beats_requested += longint'(rd_req.len) + 1;
      end
      rd_req_ready <= ($urandom_range(99, 0) >= req_stall_pct);
      if (pend.size() != 0 && pend[0].due <= cycle && ($urandom_range(99, 0) >= gap_pct)) begin
        rd_data_valid <= 1'b1;
        rd_data.data  <= mem_line(pend[0].line);
        rd_data.tag   <= pend[0].tag;
        rd_data.last  <= pend[0].last;
        rd_data.err   <= 1'b0;
        void'(pend.pop_front());
      end else begin
        rd_data_valid <= 1'b0;
      end
      if (rd_data_valid && !rd_data_ready) fail("rd_data_ready low");
    end
  end

  // ---------------------------------------------------------------------------
  // Row scoreboard
  // ---------------------------------------------------------------------------

  pd_table         cur;
  bit              active = 1'b0;
  bit              err_job = 1'b0;
  int unsigned     check_limit = 0;
  int unsigned     next_row = 0;
  bit              got_eos = 1'b0;
  int unsigned     done_pulses = 0;
  bit              quiet_after_err = 1'b0;
  longint unsigned rows_counted = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      row_ready <= ($urandom_range(99, 0) >= row_stall_pct);
      if (done) done_pulses++;
      rows_counted += longint'(rows_cnt);
      // A beat shown before the error may still go, nothing after it
      if (active && err && !row_valid) quiet_after_err = 1'b1;
      if (active && quiet_after_err && row_valid) fail("row output after a format error");
      if (row_valid && row_ready && active) begin
        int unsigned nvalid;
        nvalid = 0;
        if (!(row.valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111})) begin
          fail($sformatf("lanes not packed: %b", row.valid));
        end
        if (got_eos) fail("beat after eos");
        for (int r = 0; r < Lanes; r++) begin
          if (row.valid[r]) begin
            nvalid++;
            if (row.row[r].row_id != row_id_t'(next_row)) begin
              fail($sformatf("row id %0d, expected %0d", row.row[r].row_id, next_row));
            end
            if (next_row < check_limit) check_row(row.row[r], next_row);
            next_row++;
          end
        end
        if (rows_cnt != 3'(nvalid)) fail($sformatf("rows_o %0d for %0d rows", rows_cnt, nvalid));
        if (nvalid == 0 && !row.eos) fail("empty beat without eos");
        if (row.eos) begin
          got_eos = 1'b1;
          if (err_job) fail("eos on a job with a format error");
          if (next_row != cur.rows)
            fail($sformatf("eos after %0d of %0d rows", next_row, cur.rows));
          if (!done) fail("done_o not with the eos beat");
        end else if (done) begin
          fail("done_o without eos");
        end
      end else if (done) begin
        fail("done_o without a taken beat");
      end
    end
  end

  task automatic check_row(row_t r, int unsigned id);
    for (int c = 0; c < MaxCols; c++) begin
      val_t exp_v;
      bit   exp_n;
      exp_v = '0;
      exp_n = 1'b0;
      if (c < cur.cols.size()) begin
        exp_n = cur.cols[c].is_null[id];
        exp_v = exp_n ? '0 : cur.cols[c].value[id];
      end
      if (r.is_null[c] !== exp_n || r.value[c] !== exp_v) begin
        fail($sformatf(
             "row %0d slot %0d: got null %0b value %h, expected null %0b value %h",
             id,
             c,
             r.is_null[c],
             r.value[c],
             exp_n,
             exp_v
             ));
      end
    end
  endtask

  // Event trace for debugging, enabled with +trace
  bit trace = 1'b0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_dut.u_parse.desc_push_o != 0) begin
        $display(
            "%0d desc lane%b slot %0d mode %0d param %0d count %0d words %0d start %0d lines %0d quad %0d page %0d",
            cycle, u_dut.u_parse.desc_push_o, u_dut.u_parse.desc_o.slot, u_dut.u_parse.desc_o.mode,
            u_dut.u_parse.desc_o.param, u_dut.u_parse.desc_o.count, u_dut.u_parse.desc_o.words,
            u_dut.u_parse.desc_o.start, u_dut.u_parse.desc_o.lines, u_dut.u_parse.desc_o.quad,
            u_dut.u_parse.desc_o.page);
      end
      if (u_dut.u_parse.line_push_o != 0)
        $display("%0d line push %b", cycle, u_dut.u_parse.line_push_o);
      if (u_dut.u_parse.null_push_o)
        $display(
            "%0d null slot %0d run %0b count %0d",
            cycle,
            u_dut.u_parse.null_slot_o,
            u_dut.u_parse.null_o.is_run,
            u_dut.u_parse.null_o.count
        );
      for (int l = 0; l < 2; l++) begin
        if (u_dut.lane_wr_valid[l] && u_dut.lane_wr_ready[l]) begin
          $display("%0d lane%0d write slot %0d quad %0d count %0d v0 %h", cycle, l,
                   u_dut.lane_wr[l].slot, u_dut.lane_wr[l].quad, u_dut.lane_wr[l].count,
                   u_dut.lane_wr[l].value[0]);
        end
      end
      if (!u_dut.u_check.err_q && (u_dut.u_check.c1_bad || u_dut.u_check.bm_bad)) begin
        $display("%0d format check: slot %0d page %0d", cycle, u_dut.u_check.c1_loc.slot,
                 u_dut.u_check.c1_loc.page);
      end
      for (int l = 0; l < 2; l++) begin
        if (u_dut.lane_err[l] && !u_dut.err_q) $display("%0d lane %0d error", cycle, l);
      end
      if (row_valid && row_ready)
        $display(
            "%0d beat valid %b first id %0d eos %0b", cycle, row.valid, row.row[0].row_id, row.eos
        );
    end
  end

  // Parser cycle statistics, enabled with +pstat
  longint unsigned st_desc, st_switch, st_blocked, st_fwd, st_nowin, st_cycles, st_lane_stall;
  always @(posedge clk) begin
    if (active && $test$plusargs("pstat")) begin
      st_cycles++;
      if (u_dut.u_parse.desc_push_o != 0) st_desc++;
      if (u_dut.u_parse.do_switch) st_switch++;
      if (u_dut.u_parse.fwd_q) st_fwd++;
      if (u_dut.u_parse.wcnt_q == 0) st_nowin++;
      if (u_dut.u_parse.blocked && u_dut.u_parse.desc_push_o == 0 && !u_dut.u_parse.fwd_q)
        st_blocked++;
      if (u_dut.lane_wr_valid != 0 && (u_dut.lane_wr_valid & ~u_dut.lane_wr_ready) != 0)
        st_lane_stall++;
    end
  end

  function automatic void print_pstat();
    if ($test$plusargs("pstat")) begin
      $display("pstat cycles %0d desc %0d switch %0d blocked %0d fwd %0d nowin %0d lane_stall %0d",
               st_cycles, st_desc, st_switch, st_blocked, st_fwd, st_nowin, st_lane_stall);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  longint unsigned next_addr = 64'h10_0000;

  task automatic place(pd_table t);
    mem.delete();
    lines_seen.delete();
    foreach (t.cols[c]) begin
      pd_col col;
      int unsigned nwords;
      int unsigned lines;
      col = t.cols[c];
      next_addr += 64 * $urandom_range(3, 0);
      col.addr = next_addr;
      nwords = col.words.size();
      lines = (nwords + 7) / 8;
      for (int unsigned l = 0; l < lines + 2; l++) begin
        bit [511:0] d;
        for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom();
        for (int unsigned i = 0; i < 8; i++) begin
          if (l * 8 + i < nwords) d[64*i+:64] = col.words[l*8+i];
        end
        mem[(col.addr>>6)+longint'(l)] = d;
      end
      next_addr += 64 * (longint'(lines) + 2);
      if (next_addr > 64'h4000_0000) next_addr = 64'h10_0000;
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Load a table and arm the scoreboard; the caller pulses start
  task automatic begin_job(pd_table t, output int err_col);
    err_col = -1;
    foreach (t.cols[c]) if (t.cols[c].inject != InjNone) err_col = c;
    place(t);
    @(negedge clk);
    cur = t;
    cfg = t.cfg();
    err_job = (err_col >= 0);
    $display("job: %0d columns, %0d rows%s", t.cols.size(), t.rows,
             err_job ? {", error ", t.cols[err_col].inject.name()} : "");
    check_limit = t.rows;
    if (err_job && t.cols[err_col].expect_page() < t.cols[err_col].page_first.size()) begin
      check_limit = t.cols[err_col].page_first[t.cols[err_col].expect_page()];
    end
    next_row = 0;
    got_eos = 1'b0;
    done_pulses = 0;
    rows_counted = 0;
    quiet_after_err = 1'b0;
    beats_requested = 0;
    refetch_beats = 0;
    refetch_expected = 0;
    stream_lo.delete();
    stream_hi.delete();
    bitmap_lines.delete();
    foreach (t.cols[c]) begin
      stream_lo.push_back(t.cols[c].addr >> 6);
      stream_hi.push_back((t.cols[c].addr + longint'(t.cols[c].bytes) + 63) >> 6);
      foreach (t.cols[c].page_word[p]) begin
        int unsigned w0;
        w0 = t.cols[c].page_word[p];
        if (w0 < t.cols[c].words.size() && t.cols[c].words[w0][24]) begin
          bit page_lines[longint unsigned];
          for (int unsigned i = RingWords; i < (t.cols[c].page_rows[p] + 63) / 64; i++) begin
            page_lines[(t.cols[c].addr+8*longint'(w0+2+i))>>6] = 1'b1;
          end
          foreach (page_lines[l]) bitmap_lines[l] = 1'b1;
          refetch_expected += page_lines.size();
        end
      end
    end
    active = 1'b1;
  endtask

  // Wait for the end of a table; with an injected error, check the report and flush
  task automatic finish_job(pd_table t, int err_col, output longint unsigned cycles_taken);
    longint unsigned t0;
    t0 = cycle;
    if (!err_job) begin
      while (!got_eos) begin
        @(negedge clk);
        if (err) fail($sformatf("unexpected format error, detail %h", err_detail));
      end
      cycles_taken = cycle - t0;
      wait_cycles(3);
      if (done_pulses != 1) fail($sformatf("%0d done pulses", done_pulses));
      if (rows_counted != longint'(t.rows)) begin
        fail($sformatf("rows_o counted %0d of %0d", rows_counted, t.rows));
      end
      // Every line of every stream was read
      begin
        longint unsigned lines;
        lines = 0;
        foreach (stream_lo[k]) lines += stream_hi[k] - stream_lo[k];
        if (beats_requested != lines) begin
          fail($sformatf("%0d lines read for %0d stream lines", beats_requested, lines));
        end
        if (refetch_beats != refetch_expected) begin
          fail($sformatf(
               "%0d bitmap lines read again, expected %0d", refetch_beats, refetch_expected));
        end
      end
    end else begin
      longint unsigned exp;
      exp = {16'd0, 32'(t.cols[err_col].expect_page()), 12'd0, 4'(err_col)};
      while (!err) @(negedge clk);
      cycles_taken = cycle - t0;
      if (err_detail != exp) begin
        fail($sformatf("%s: detail %h, expected %h", t.cols[err_col].inject.name(), err_detail, exp
             ));
      end
      wait_cycles($urandom_range(40, 1));
      if (!err) fail("err_o not sticky");
      if (done_pulses != 0) fail("done after a format error");
      flush_unit($urandom_range(3, 1));
      if (err) fail("err_o not cleared by flush");
    end
    active = 1'b0;
    @(negedge clk);
  endtask

  task automatic run_job(pd_table t, output longint unsigned cycles_taken);
    int err_col;
    begin_job(t, err_col);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    finish_job(t, err_col, cycles_taken);
  endtask

  task automatic flush_unit(int n);
    @(negedge clk);
    flush = 1'b1;
    repeat (n) @(negedge clk);
    flush = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Table builders
  // ---------------------------------------------------------------------------

  col_type_e all_types[10] = '{
      TypeI8,
      TypeI16,
      TypeI32,
      TypeI64,
      TypeU8,
      TypeU16,
      TypeU32,
      TypeU64,
      TypeF64,
      TypeBytes
  };

  function automatic pd_col random_col(int unsigned rows, bit allow_nulls = 1'b1);
    pd_col c;
    col_type_e t;
    t = all_types[$urandom_range(9, 0)];
    c = new(t, $urandom_range(15, 0), allow_nulls && ($urandom_range(1, 0) != 0));
    c.generate_rows(rows, gen_e'($urandom_range(4, 0)), ($urandom_range(1, 0
                    ) != 0) ? 0 : $urandom_range(60, 0));
    c.mode = enc_mode_e'($urandom_range(4, 0));
    c.bitmap_always = $urandom_range(3, 0) == 0;
    case ($urandom_range(
        3, 0
    ))
      0: c.split_pages(1, 40);
      1: c.split_pages(100, 700);
      default: c.split_pages(20, 300);
    endcase
    return c;
  endfunction

  function automatic pd_table random_table(int unsigned ncols, int unsigned rows);
    pd_table t;
    t = new();
    t.rows = rows;
    for (int i = 0; i < ncols; i++) t.cols.push_back(random_col(rows));
    foreach (t.cols[i]) t.cols[i].encode();
    return t;
  endfunction

  task automatic run_random(int unsigned ncols, int unsigned jobs, int unsigned max_rows);
    longint unsigned cyc;
    for (int j = 0; j < jobs; j++) begin
      pd_table t;
      t = random_table(ncols, $urandom_range(max_rows, 1));
      run_job(t, cyc);
    end
  endtask

  // Every type and width with every encoder mode
  task automatic test_types_modes();
    pd_col cols[$];
    longint unsigned cyc;
    int unsigned mode_total[3] = '{0, 0, 0};
    foreach (all_types[i]) begin
      int unsigned widths;
      widths = (all_types[i] == TypeBytes) ? 16 : 1;
      for (int unsigned wm = 0; wm < widths; wm++) begin
        for (int m = 0; m < 5; m++) begin
          pd_col c;
          gen_e  g;
          c = new(all_types[i], wm, m == 4);
          case (enc_mode_e'(m))
            EncPackedMin: g = GenNarrow;
            EncPackedFull: g = GenUniform;
            EncConst: g = GenRuns;
            EncRice: g = GenWalk;
            default: g = GenMixed;
          endcase
          c.mode = enc_mode_e'(m);
          cols.push_back(c);
        end
      end
    end
    while (cols.size() != 0) begin
      pd_table t;
      int unsigned rows;
      t = new();
      rows = $urandom_range(400, 150);
      t.rows = rows;
      for (int i = 0; i < MaxCols && cols.size() != 0; i++) begin
        pd_col c;
        gen_e  g;
        c = cols.pop_front();
        case (c.mode)
          EncPackedMin: g = GenNarrow;
          EncPackedFull: g = GenUniform;
          EncConst: g = GenRuns;
          EncRice: g = GenWalk;
          default: g = GenMixed;
        endcase
        c.generate_rows(rows, g, c.nullable ? 15 : 0);
        c.split_pages(30, 200);
        c.encode();
        for (int k = 0; k < 3; k++) mode_total[k] += c.mode_count[k];
        if (c.mode == EncConst && c.w <= 64 && c.mode_count[1] == 0) fail("no constant block made");
        if (c.mode == EncRice && c.w <= 64 && c.mode_count[2] == 0) fail("no Rice block made");
        t.cols.push_back(c);
      end
      run_job(t, cyc);
    end
    $display("blocks: %0d bit-packed, %0d constant, %0d Rice", mode_total[0], mode_total[1],
             mode_total[2]);
  endtask

  // Nulls: pages without nulls, with nulls, all null, and bitmaps with no null
  task automatic test_nulls();
    longint unsigned cyc;
    for (int j = 0; j < 12; j++) begin
      pd_table t;
      int unsigned rows;
      rows = $urandom_range(1500, 200);
      t = new();
      t.rows = rows;
      for (int i = 0; i < 4; i++) begin
        pd_col c;
        c = new(all_types[$urandom_range(9, 0)], $urandom_range(15, 0), 1'b1);
        c.generate_rows(rows, GenMixed, (i == 0) ? 0 : $urandom_range(90, 5));
        c.split_pages(16, 130);
        begin
          int unsigned r;
          r = 0;
          foreach (c.page_rows[p]) begin
            case ($urandom_range(
                3, 0
            ))
              0: c.set_null_rows(r, c.page_rows[p]);
              1: for (int unsigned k = r; k < r + c.page_rows[p]; k++) c.is_null[k] = 1'b0;
              default: ;
            endcase
            r += c.page_rows[p];
          end
        end
        c.bitmap_always = (i == 3);
        c.mode = enc_mode_e'($urandom_range(4, 0));
        c.encode();
        t.cols.push_back(c);
      end
      run_job(t, cyc);
    end
  endtask

  // Many one-to-eight row pages, then one large page
  task automatic test_pages(bit big);
    longint unsigned cyc;
    for (int j = 0; j < 3; j++) begin
      pd_table t;
      int unsigned rows;
      rows = big ? $urandom_range(30000, 20000) : $urandom_range(600, 100);
      t = new();
      t.rows = rows;
      for (int i = 0; i < (big ? 2 : 3); i++) begin
        pd_col c;
        c = random_col(rows);
        c.page_rows.delete();
        if (big) c.page_rows.push_back(rows);
        else c.split_pages(1, 8);
        c.encode();
        t.cols.push_back(c);
      end
      run_job(t, cyc);
    end
    // Largest page with a bitmap: 1,024 bitmap words ahead of its values, far
    // more than a null ring holds
    if (big) begin
      pd_table t;
      t = new();
      t.rows = 65535;
      for (int i = 0; i < 2; i++) begin
        pd_col c;
        c = new((i == 0) ? TypeU32 : TypeI16, 0, 1'b1);
        c.generate_rows(t.rows, GenMixed, 30);
        c.page_rows.push_back(t.rows);
        c.encode();
        t.cols.push_back(c);
      end
      run_job(t, cyc);
      if (refetch_beats == 0) fail("no bitmap word of the 65,535-row pages was read again");
    end
  endtask

  // Nullable columns with pages of up to 9,000 rows, so that a null ring
  // holds only part of a bitmap and the rest is read again
  function automatic pd_table big_null_table(int unsigned ncols, int unsigned rows);
    pd_table t;
    t = new();
    t.rows = rows;
    for (int i = 0; i < int'(ncols); i++) begin
      pd_col c;
      c = new(all_types[$urandom_range(9, 0)], $urandom_range(15, 0), 1'b1);
      c.generate_rows(rows, GenMixed, $urandom_range(60, 1));
      c.split_pages(1500, 9000);
      if ($urandom_range(3, 0) == 0) c.set_null_rows(0, $urandom_range(3000, 1));
      c.bitmap_always = $urandom_range(1, 0) != 0;
      c.mode = enc_mode_e'($urandom_range(4, 0));
      c.encode();
      t.cols.push_back(c);
    end
    return t;
  endfunction

  task automatic test_nulls_large();
    longint unsigned cyc;
    longint unsigned refetched;
    refetched = 0;
    for (int j = 0; j < 6; j++) begin
      run_job(big_null_table($urandom_range(4, 1), $urandom_range(20000, 3000)), cyc);
      refetched += refetch_beats;
    end
    $display("bitmap lines read again: %0d", refetched);
    if (refetched == 0) fail("no bitmap word was read again");
  endtask

  // Flush while bitmap words are being read again, then a new table
  task automatic test_nulls_flush();
    longint unsigned cyc;
    for (int j = 0; j < 6; j++) begin
      pd_table t;
      int err_col;
      t = big_null_table($urandom_range(3, 1), $urandom_range(12000, 4000));
      begin_job(t, err_col);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      begin
        int unsigned stop_at;
        stop_at = $urandom_range(t.rows * 3 / 4, 1000);
        while (next_row < stop_at) @(negedge clk);
        wait_cycles($urandom_range(3, 0));
      end
      active = 1'b0;
      @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      if (row_valid || rd_req_valid) fail("output valid during flush");
      t = big_null_table($urandom_range(3, 1), $urandom_range(6000, 1));
      begin_job(t, err_col);
      flush = 1'b0;
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      finish_job(t, err_col, cyc);
    end
  endtask

  task automatic test_zero_rows();
    longint unsigned cyc;
    for (int n = 0; n <= 3; n++) begin
      pd_table t;
      t = new();
      t.rows = 0;
      for (int i = 0; i < n; i++) begin
        pd_col c;
        c = random_col(0);
        c.encode();
        t.cols.push_back(c);
      end
      run_job(t, cyc);
    end
  endtask

  // Flush in the middle of a table, then a new table from the start
  task automatic test_flush_restart();
    longint unsigned cyc;
    for (int j = 0; j < 6; j++) begin
      pd_table t;
      int err_col;
      t = random_table($urandom_range(9, 1), $urandom_range(3000, 500));
      begin_job(t, err_col);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      begin
        int unsigned stop_at;
        stop_at = $urandom_range(t.rows / 2, 0);
        while (next_row < stop_at) @(negedge clk);
        wait_cycles($urandom_range(3, 0));
      end
      if (got_eos) fail("table finished before the flush");
      active = 1'b0;
      @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      if (row_valid || rd_req_valid) fail("output valid during flush");
      // The next start comes in the first cycle after the flush
      t = random_table($urandom_range(9, 1), $urandom_range(2000, 1));
      begin_job(t, err_col);
      flush = 1'b0;
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      finish_job(t, err_col, cyc);
    end
  endtask

  // Rice blocks with long code words: a fixed k per column and quotients of
  // up to 16, so groups reach 304 bits (k = 59 or 60). Other columns of the
  // table share the lanes with their own modes, and pages end inside groups.
  task automatic test_rice_long();
    longint unsigned cyc;
    int unsigned ks[8] = '{0, 5, 31, 58, 59, 60, 62, 63};
    int unsigned long_blocks = 0;
    for (int j = 0; j < 8; j++) begin
      pd_table t;
      int unsigned ncols;
      t = new();
      t.rows = $urandom_range(1200, 200);
      ncols = $urandom_range(4, 1);
      for (int i = 0; i < int'(ncols); i++) begin
        pd_col c;
        if (i == 0 || $urandom_range(1, 0) == 0) begin
          int unsigned k;
          val_t cur;
          c = new(($urandom_range(1, 0) == 0) ? TypeU64 : TypeI64, 0, 1'b0);
          k = ks[$urandom_range(7, 0)];
          c.fixed_k = int'(k);
          cur = rand_val(64);
          for (int unsigned r = 0; r < t.rows; r++) begin
            val_t q_max;
            val_t q;
            val_t m;
            val_t d;
            q_max = wmask(64) >> k;
            if (q_max > 16) q_max = 16;
            q = ($urandom_range(1, 0) == 0) ? q_max : val_t'($urandom_range(int'(q_max), 0));
            m = ((q << k) | (rand_val(64) & wmask(k))) & wmask(64);
            if ((m >> k) > 16) m = val_t'(16) << k;
            d = ((m >> 1) ^ (m[0] ? wmask(64) : '0)) & wmask(64);
            cur = (cur + d) & wmask(64);
            c.value.push_back(cur);
            c.is_null.push_back(1'b0);
          end
          c.mode = EncRice;
        end else begin
          c = random_col(t.rows);
        end
        c.split_pages(20, 300);
        c.encode();
        if (c.fixed_k >= 0) begin
          if (c.mode_count[2] == 0) fail("no Rice block made");
          if (c.fixed_k >= 58) long_blocks += c.mode_count[2];
        end
        t.cols.push_back(c);
      end
      run_job(t, cyc);
    end
    $display("Rice blocks with k of 58 and up: %0d", long_blocks);
  endtask

  // Reset in the middle of a table, and a start in the first cycle after it
  task automatic test_reset();
    longint unsigned cyc;
    for (int j = 0; j < 6; j++) begin
      pd_table t;
      int err_col;
      t = random_table($urandom_range(9, 1), $urandom_range(3000, 500));
      begin_job(t, err_col);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      begin
        int unsigned stop_at;
        stop_at = $urandom_range(t.rows / 2, 0);
        while (next_row < stop_at) @(negedge clk);
        wait_cycles($urandom_range(3, 0));
      end
      active = 1'b0;
      @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(4, 1)) @(negedge clk);
      if (row_valid || rd_req_valid || err) fail("outputs active in reset");
      t = random_table($urandom_range(9, 1), $urandom_range(2000, 1));
      begin_job(t, err_col);
      rst_n = 1'b1;
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      finish_job(t, err_col, cyc);
    end
  endtask

  // Throughput at 200 cycles of memory latency: one or two bit-packed
  // columns, or one column of Rice blocks only
  task automatic test_perf(string name, int unsigned ncols, bit rice);
    pd_table t;
    longint unsigned cyc;
    real rate;
    t = new();
    t.rows = 40000;
    for (int i = 0; i < ncols; i++) begin
      pd_col c;
      c = new(TypeU64, 0, 1'b0);
      if (rice) c.generate_rows(t.rows, GenWalk, 0);
      else c.generate_rows(t.rows, (ncols == 1) ? GenUniform : GenNarrow, 0);
      if (ncols > 1) begin
        foreach (c.value[r]) c.value[r] = c.value[r] & wmask(32);
      end
      c.mode = rice ? EncRice : EncPackedMin;
      c.page_rows.delete();
      for (int r = 0; r < int'(t.rows); r += 1024)
      c.page_rows.push_back((t.rows - r > 1024) ? 1024 : t.rows - r);
      c.encode();
      t.cols.push_back(c);
    end
    lat_min = 200;
    lat_max = 200;
    gap_pct = 0;
    req_stall_pct = 0;
    row_stall_pct = 0;
    run_job(t, cyc);
    if (rice && (t.cols[0].mode_count[0] != 0 || t.cols[0].mode_count[1] != 0))
      fail("a block of the Rice table is not Rice-coded");
    rate = real'(t.rows) / real'(cyc);
    $display("PERF %s %0.3f target >= 3.6", name, rate);
    print_pstat();
    if (rate < 3.6) fail($sformatf("%s rate %0.3f below 3.6", name, rate));
  endtask

  // Rate across page ends that leave the value count off a multiple of four:
  // one u64 column in pages of 4,095 rows or of 1 to 4,096 rows, without and
  // with nulls. A beat carries four rows whatever the page ends, so the table
  // may take rows / 4 cycles, plus 250 for the start (200 of memory latency and
  // the pipeline) and 4 at each page end (its header, and one beat each for a
  // partial last quad and a partial last bitmap word, with a cycle to spare).
  // The parser takes one bitmap word per cycle before the page's first block
  // and runs only a value store ahead of the rows, so we also allow one cycle
  // per bitmap word.
  task automatic test_perf_pages();
    localparam int unsigned StartCycles = 250;
    localparam int unsigned PageCycles = 4;
    lat_min = 200;
    lat_max = 200;
    gap_pct = 0;
    req_stall_pct = 0;
    row_stall_pct = 0;
    for (int j = 0; j < 4; j++) begin
      pd_table t;
      pd_col c;
      longint unsigned cyc;
      longint unsigned allowed;
      int unsigned bitmap_words;
      real rate;
      real floor_rate;
      bit nulls;
      bit random_pages;
      string name;
      nulls = j[0];
      random_pages = j[1];
      name = {test_name, random_pages ? "_random" : "_4095", nulls ? "_nulls" : ""};
      t = new();
      t.rows = 32760;
      c = new(TypeU64, 0, nulls);
      c.generate_rows(t.rows, GenUniform, nulls ? 30 : 0);
      c.mode = EncPackedMin;
      if (random_pages) begin
        c.split_pages(1, 4096);
      end else begin
        c.page_rows.delete();
        for (int unsigned r = 0; r < t.rows; r += 4095) c.page_rows.push_back(4095);
      end
      c.encode();
      t.cols.push_back(c);
      run_job(t, cyc);
      bitmap_words = 0;
      foreach (c.page_word[p]) begin
        if (c.words[c.page_word[p]][24]) bitmap_words += (c.page_rows[p] + 63) / 64;
      end
      allowed = longint'(t.rows / 4 + StartCycles + PageCycles * c.page_rows.size() + bitmap_words);
      rate = real'(t.rows) / real'(cyc);
      floor_rate = real'(t.rows) / real'(allowed);
      $display("%s: %0d pages, %0d bitmap words, %0d cycles, at most %0d", name,
               c.page_rows.size(), bitmap_words, cyc, allowed);
      $display("PERF %s %0.3f target >= %0.3f", name, rate, floor_rate);
      if (cyc > allowed) begin
        fail($sformatf("%s: %0d cycles for %0d rows, at most %0d", name, cyc, t.rows, allowed));
      end
    end
  endtask

  // One page format error in one column of a table
  task automatic test_error(inj_e kind);
    longint unsigned cyc;
    for (int j = 0; j < 8; j++) begin
      pd_table t;
      int unsigned rows;
      int unsigned ncols;
      int unsigned bad;
      pd_col c;
      ncols = (kind inside {InjRowsShort, InjRowsLong}) ? 1 : $urandom_range(4, 1);
      bad = $urandom_range(ncols - 1, 0);
      rows = $urandom_range(900, 200);
      t = new();
      t.rows = rows;
      for (int i = 0; i < int'(ncols); i++) begin
        if (i == int'(bad)) begin
          col_type_e ty;
          int unsigned wm;
          bit nl;
          gen_e g;
          ty = all_types[$urandom_range(9, 0)];
          wm = $urandom_range(15, 0);
          nl = 1'b0;
          g  = GenMixed;
          case (kind)
            InjWidth: ty = TypeBytes;
            InjConstWide, InjRiceWide: begin
              ty = TypeBytes;
              wm = $urandom_range(15, 8);
            end
            InjKGeW, InjPayloadRice: if (ty == TypeBytes) wm = $urandom_range(7, 0);
            // A walk with k = 16 has no quotient above 16, so the block is Rice
            InjRiceShort, InjRiceLong: begin
              ty = ($urandom_range(1, 0) == 0) ? TypeU32 : TypeI64;
              g  = GenWalk;
            end
            InjQuotient: begin
              ty = TypeU8;
              g  = GenUniform;
            end
            InjValuesBitmap: nl = 1'b1;
            default: ;
          endcase
          c = new(ty, wm, nl);
          c.generate_rows(rows, g, nl ? 20 : 0);
          c.split_pages(30, 120);
          c.inject = kind;
          c.inject_page = $urandom_range(c.page_rows.size() - 1, 0);
          // A quotient needs a code word, so a block of at least two values
          while (kind == InjQuotient && c.page_rows[c.inject_page] < 2) begin
            c.inject_page = $urandom_range(c.page_rows.size() - 1, 0);
          end
          if (kind == InjPayloadRice || kind == InjKGeW) c.mode = EncRice;
          if (kind == InjPayloadPacked) c.mode = EncPackedMin;
          if (kind == InjQuotient) c.fixed_k = 0;
          if (kind inside {InjRiceShort, InjRiceLong}) begin
            c.mode = EncRice;
            c.fixed_k = 16;
          end
          if (kind == InjValuesBitmap) c.bitmap_always = 1'b1;
        end else begin
          c = random_col(rows);
        end
        c.encode();
        t.cols.push_back(c);
      end
      run_job(t, cyc);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    longint unsigned mc;
    // Reset falls before the first clock edge, so the asynchronous reset acts
    // whatever value the random initial state gave it
    rst_n = 1'b1;
    #0.25 rst_n = 1'b0;
    flush = 1'b0;
    start = 1'b0;
    cfg = '0;
    row_ready = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cols_1";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("max_cycles=%d", mc)) max_cycles = mc;
    trace = $test$plusargs("trace");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test_name)
      "types_modes": test_types_modes();
      "cols_1": run_random(1, 30, 3000);
      "cols_2": run_random(2, 25, 3000);
      "cols_5": run_random(5, 15, 2000);
      "cols_9": run_random(9, 12, 1500);
      "nulls": test_nulls();
      "nulls_large": test_nulls_large();
      "nulls_flush": test_nulls_flush();
      "small_pages": test_pages(1'b0);
      "large_page": test_pages(1'b1);
      "zero_rows": test_zero_rows();
      "flush_restart": test_flush_restart();
      "reset_restart": test_reset();
      "rice_long": test_rice_long();
      "perf_pagedec_1col": test_perf(test_name, 1, 1'b0);
      "perf_pagedec_2col": test_perf(test_name, 2, 1'b0);
      "perf_pagedec_rice1": test_perf(test_name, 1, 1'b1);
      "perf_pagedec_pages": test_perf_pages();
      default: begin
        inj_e kind;
        bit   found;
        found = 1'b0;
        for (int k = 0; k < int'(InjNone); k++) begin
          kind = inj_e'(k);
          if (test_name == {"err_", kind.name().substr(3, kind.name().len() - 1).tolower()}) begin
            found = 1'b1;
          end
          if (found) break;
        end
        if (!found) fail({"unknown test ", test_name});
        test_error(kind);
      end
    endcase
    wait_cycles(10);
    $display("TEST PASSED");
    $finish;
  end

endmodule
