// Unit testbench of qae_filter against the predicate model
module tb_filter;
  import qae_pkg::*;
  import qae_filter_model_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned PerfRows = 40000;
  localparam logic [63:0] F64Special[14] = '{
      64'h0000_0000_0000_0000,
      64'h8000_0000_0000_0000,
      64'h7FF0_0000_0000_0000,
      64'hFFF0_0000_0000_0000,
      64'h7FF8_0000_0000_0000,
      64'h7FF0_0000_0000_0001,
      64'hFFF8_0000_0000_0000,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h0000_0000_0000_0001,
      64'h8000_0000_0000_0001,
      64'h7FEF_FFFF_FFFF_FFFF,
      64'hFFEF_FFFF_FFFF_FFFF,
      64'h3FF0_0000_0000_0000,
      64'hBFF0_0000_0000_0000
  };

  logic clk;
  logic rst_n;
  logic flush;
  filter_cfg_t cfg;
  logic in_valid;
  logic in_ready;
  row_beat_t in_beat;
  logic out_valid;
  logic out_ready;
  row_beat_t out_beat;

  string test_name;
  longint unsigned max_cycles;
  longint unsigned cycle;
  int unsigned checked_rows;
  int unsigned checked_streams;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  qae_filter u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .cfg_i      (cfg),
      .row_valid_i(in_valid),
      .row_ready_o(in_ready),
      .row_i      (in_beat),
      .row_valid_o(out_valid),
      .row_ready_i(out_ready),
      .row_o      (out_beat)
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
  // Columns and values
  // ---------------------------------------------------------------------------

  typedef struct {
    col_type_e   col_type;
    int unsigned bytes;
    bit          nullable;
  } column_t;

  column_t columns[MaxCols];
  int unsigned num_cols;
  int unsigned null_pct;

  localparam col_type_e AllTypes[10] = '{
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

  function automatic int unsigned type_bytes(col_type_e col_type);
    unique case (col_type)
      TypeI8, TypeU8: return 1;
      TypeI16, TypeU16: return 2;
      TypeI32, TypeU32: return 4;
      default: return 8;
    endcase
  endfunction

  function automatic column_t make_column(col_type_e col_type);
    column_t c;
    c.col_type = col_type;
    c.bytes = (col_type == TypeBytes) ? $urandom_range(16, 1) : type_bytes(col_type);
    c.nullable = chance(60);
    return c;
  endfunction

  function automatic logic [ValueW-1:0] random_bits();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Raw column value, zero-extended as qae_pagedec delivers it
  function automatic logic [ValueW-1:0] make_value(column_t c);
    logic [ValueW-1:0] v;
    logic [ValueW-1:0] mask;
    int unsigned pick;
    mask = (c.bytes == 16) ? '1 : ((ValueW'(1) << (8 * c.bytes)) - 1);
    pick = $urandom_range(99);
    if (c.col_type == TypeF64) begin
      if (pick < 35) return ValueW'(F64Special[$urandom_range(13)]);
      if (pick < 65) return ValueW'($realtobits(real'($urandom_range(12)) - 6.0));
      return ValueW'(random_bits());
    end
    if (pick < 30) begin
      // Small magnitudes of either sign
      v = ValueW'($urandom_range(6)) - ValueW'(3);
    end else if (pick < 45) begin
      v = '0;
      v[8*c.bytes-1] = $urandom_range(1);
      if (chance(50)) v = ~v;
      if (chance(50)) v ^= ValueW'(1);
    end else if (pick < 60 && c.bytes > 8) begin
      v = ValueW'({$urandom(), $urandom()});
    end else begin
      v = random_bits();
    end
    return v & mask;
  endfunction

  // The constant is either taken from a value of the column or random
  function automatic logic [63:0] make_constant(column_t c);
    logic [ValueW-1:0] v;
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 20) return {$urandom(), $urandom()};
    if (c.col_type == TypeF64 && pick < 40) return F64Special[$urandom_range(13)];
    v = make_value(c);
    unique case (c.col_type)
      TypeI8:  return 64'($signed(v[7:0]));
      TypeI16: return 64'($signed(v[15:0]));
      TypeI32: return 64'($signed(v[31:0]));
      default: return v[63:0];
    endcase
  endfunction

  function automatic row_t make_row(row_id_t row_id);
    row_t r;
    r = '0;
    r.row_id = row_id;
    for (int unsigned s = 0; s < MaxCols; s++) begin
      r.value[s] = random_bits();
      if (s < num_cols) begin
        r.value[s]   = make_value(columns[s]);
        r.is_null[s] = columns[s].nullable && chance(null_pct);
        if (r.is_null[s] && chance(50)) r.value[s] = '0;
      end
    end
    return r;
  endfunction

  function automatic pred_cfg_t make_pred();
    pred_cfg_t   p;
    int unsigned slot;
    slot = $urandom_range(num_cols - 1);
    p.active = 1'b1;
    p.slot = ColSlotW'(slot);
    p.op = pred_op_e'($urandom_range(7));
    p.col_type = columns[slot].col_type;
    p.constant = make_constant(columns[slot]);
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // One stream through the filter, checked row by row
  // ---------------------------------------------------------------------------

  int unsigned in_pct;
  int unsigned out_pct;
  int unsigned full_lanes_pct;
  longint unsigned first_accept;
  longint unsigned last_accept;
  int unsigned rows_accepted;
  int unsigned beats_out;
  int unsigned full_beats_out;

  task automatic run_stream(int unsigned rows, int unsigned flush_after = 0);
    row_beat_t beats[$];
    row_t expected[$];
    row_beat_t b;
    int unsigned left;
    int unsigned lanes;
    int unsigned next;
    int unsigned sent;
    bit pending;
    bit done;
    row_t exp;

    // Beats, lanes packed from lane 0, eos on the last
    left = rows;
    next = 0;
    do begin
      b = '0;
      lanes = chance(full_lanes_pct) ? Lanes : $urandom_range(Lanes, 1);
      if (lanes > left) lanes = left;
      for (int unsigned l = 0; l < lanes; l++) begin
        b.row[l]   = make_row(row_id_t'(next));
        b.valid[l] = 1'b1;
        if (row_passes(cfg, b.row[l])) expected.push_back(b.row[l]);
        next++;
      end
      left -= lanes;
      b.eos = (left == 0);
      beats.push_back(b);
    end while (left != 0);

    // Lanes of an eos beat may be empty only when the stream is
    if (rows == 0) beats[0].valid = '0;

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
        if (rows_accepted == 0) first_accept = cycle;
        last_accept = cycle;
        for (int unsigned l = 0; l < Lanes; l++) rows_accepted += int'(in_beat.valid[l]);
        sent++;
        pending = 1'b0;
      end else begin
        pending = in_valid;
      end
      if (out_valid && out_ready) begin
        beats_out++;
        if (out_beat.valid == '1) full_beats_out++;
        if (!out_beat.eos && out_beat.valid != '1) fail("a beat before eos is not full");
        for (int unsigned l = 0; l < Lanes; l++) begin
          if (out_beat.valid[l]) begin
            if (l > 0 && !out_beat.valid[l-1]) fail("output lanes not packed");
            if (expected.size() == 0) fail($sformatf("extra row %0d", out_beat.row[l].row_id));
            exp = expected.pop_front();
            if (out_beat.row[l] !== exp) begin
              fail($sformatf("row %0d out, row %0d expected", out_beat.row[l].row_id, exp.row_id));
            end
            checked_rows++;
          end
        end
        if (out_beat.eos) begin
          if (expected.size() != 0) fail($sformatf("eos with %0d rows missing", expected.size()));
          if (sent != beats.size()) fail("eos before the input ended");
          done = 1'b1;
        end
      end
    end
    in_valid = 1'b0;
    checked_streams++;
  endtask

  // New configuration, given the layout its cycle to settle
  task automatic set_config(filter_cfg_t next_cfg);
    @(negedge clk);
    cfg = next_cfg;
    repeat (2) @(negedge clk);
  endtask

  task automatic random_columns();
    num_cols = $urandom_range(MaxCols, 1);
    for (int unsigned s = 0; s < MaxCols; s++)
      columns[s] = make_column(AllTypes[$urandom_range(9)]);
  endtask

  function automatic filter_cfg_t random_cfg(int unsigned preds);
    filter_cfg_t c;
    c = '0;
    for (int unsigned p = 0; p < preds; p++) c.pred[p] = make_pred();
    // A gap between predicates is legal too
    if (preds > 0 && preds < MaxPreds && chance(20)) begin
      c.pred[MaxPreds-1] = c.pred[0];
      c.pred[0] = '0;
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Every operator on every type, one predicate per stream
  task automatic test_types();
    filter_cfg_t c;
    for (int t = 0; t < 10; t++) begin
      for (int op = 0; op < 8; op++) begin
        for (int rep = 0; rep < 3; rep++) begin
          num_cols = 2;
          columns[0] = make_column(AllTypes[t]);
          columns[1] = make_column(AllTypes[$urandom_range(9)]);
          columns[0].nullable = (rep != 0);
          c = '0;
          c.pred[0] = make_pred();
          c.pred[0].slot = '0;
          c.pred[0].col_type = columns[0].col_type;
          c.pred[0].constant = make_constant(columns[0]);
          c.pred[0].op = pred_op_e'(op);
          set_config(c);
          run_stream($urandom_range(60, 1));
        end
      end
    end
  endtask

  // Nothing survives, everything survives, then random mixes
  task automatic test_selectivity();
    filter_cfg_t c;
    for (int rep = 0; rep < 12; rep++) begin
      random_columns();
      columns[0] = make_column(TypeU32);
      columns[0].nullable = 1'b0;
      c = '0;
      c.pred[0].active = 1'b1;
      c.pred[0].col_type = TypeU32;
      c.pred[0].op = (rep % 2 == 0) ? PredIsNull : PredGt;
      c.pred[0].constant = (rep % 2 == 0) ? 64'd0 : 64'hFFFF_FFFF;
      set_config(c);
      run_stream($urandom_range(50, 0));
      c.pred[0].op = (rep % 2 == 0) ? PredNotNull : PredLe;
      set_config(c);
      run_stream($urandom_range(50, 1));
      set_config('0);
      run_stream($urandom_range(50, 1));
    end
  endtask

  task automatic test_random(int unsigned streams);
    for (int unsigned s = 0; s < streams; s++) begin
      random_columns();
      null_pct = $urandom_range(40);
      full_lanes_pct = $urandom_range(100);
      in_pct = $urandom_range(100, 30);
      out_pct = $urandom_range(100, 20);
      set_config(random_cfg($urandom_range(MaxPreds)));
      run_stream($urandom_range(200));
    end
  endtask

  // Flush in mid-stream, then a clean stream must pass unharmed
  task automatic test_flush();
    for (int unsigned rep = 0; rep < 20; rep++) begin
      random_columns();
      set_config(random_cfg($urandom_range(MaxPreds)));
      run_stream(200, $urandom_range(20, 1));
      repeat ($urandom_range(3)) @(negedge clk);
      run_stream($urandom_range(100, 1));
    end
  endtask

  // Rows per cycle at 50% selectivity without backpressure
  task automatic test_perf();
    filter_cfg_t c;
    real rate;
    num_cols   = 3;
    columns[0] = make_column(TypeU64);
    columns[1] = make_column(TypeI32);
    columns[2] = make_column(TypeF64);
    for (int s = 0; s < 3; s++) columns[s].nullable = 1'b0;
    c = '0;
    c.pred[0].active = 1'b1;
    c.pred[0].slot = '0;
    c.pred[0].col_type = TypeU64;
    c.pred[0].op = PredLt;
    c.pred[0].constant = 64'h8000_0000_0000_0000;
    in_pct = 100;
    out_pct = 100;
    full_lanes_pct = 100;
    set_config(c);
    rows_accepted = 0;
    beats_out = 0;
    full_beats_out = 0;
    run_stream(PerfRows);
    rate = real'(rows_accepted) / real'(last_accept - first_accept + 1);
    $display("filter: %0d rows in %0d cycles, %0d of %0d output beats full", rows_accepted,
             last_accept - first_accept + 1, full_beats_out, beats_out);
    $display("PERF perf_filter_rate %0.3f target >= 3.6", rate);
    if (rate < 3.6) fail($sformatf("filter rate %0.3f below 3.6 rows per cycle", rate));
    if (full_beats_out + 1 < beats_out) fail("more than the last output beat is partial");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "filter_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($urandom(seed));

    cycle = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    cfg = '0;
    in_valid = 1'b0;
    in_beat = '0;
    out_ready = 1'b0;
    null_pct = 20;
    in_pct = 80;
    out_pct = 70;
    full_lanes_pct = 70;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    unique case (test_name)
      "filter_types": test_types();
      "filter_selectivity": test_selectivity();
      "filter_random": test_random(400);
      "filter_flush": test_flush();
      "perf_filter_rate": test_perf();
      default: fail({"unknown test ", test_name});
    endcase

    if (checked_streams == 0) fail("no stream was checked");
    $display("%0d streams, %0d rows checked", checked_streams, checked_rows);
    $display("TEST PASSED");
    $finish;
  end

endmodule
