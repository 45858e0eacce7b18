// Self-test of the join reference model against hand-worked cases and the oracles
// Descriptor structs and file fields are read in part on purpose.
/* verilator lint_off UNUSEDSIGNAL */
module tb_qae_ref;
  import qae_pkg::*;
  import qae_tb_pkg::*;
  import qae_ref_pkg::*;
  import qae_ref_case_pkg::*;

  localparam bit [31:0] N = NullRowId;

  logic         clk;
  longint       cycles;
  longint       max_cycles = 100_000;
  int unsigned  errors = 0;
  int unsigned  checks = 0;
  string        test_name = "";
  string        case_root = "build/cases";

  qae_ref_model model = new();

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles >= max_cycles) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycles);
        $fatal(1, "watchdog");
      end
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("check failed: %s", what);
    end
  endfunction

  // Table and job builders
  function automatic qae_column int_column(col_type_e col_type, longint values[$], bit nulls[$]);
    qae_column col = new(col_type, 8, 1'b0);
    foreach (values[i]) begin
      bit is_null = (i < nulls.size()) ? nulls[i] : 1'b0;
      col.nullable |= is_null;
      col.push(128'(values[i]) & ((128'd1 << type_value_bits(col_type, 8)) - 1), is_null);
    end
    return col;
  endfunction

  function automatic qae_job one_key_job(
      opcode_e op, int unsigned fmt, col_type_e key_type, longint build_keys[$], bit build_nulls[$],
      longint probe_keys[$], bit probe_nulls[$], longint payloads[$] = {});
    qae_job job = new();
    bit     none        [$];
    job.op = op;
    job.fmt = fmt;
    job.key_cols = 1;
    job.key_type[0] = key_type;
    job.key_width[0] = 8;
    job.build = new("build");
    job.probe = new("probe");
    job.build.cols.push_back(int_column(key_type, build_keys, build_nulls));
    job.probe.cols.push_back(int_column(key_type, probe_keys, probe_nulls));
    if (payloads.size() != 0) begin
      job.payload_en  = 1'b1;
      job.payload_col = 1;
      job.build.cols.push_back(int_column(TypeU64, payloads, none));
    end
    return job;
  endfunction

  function automatic qae_result records(bit [31:0] triples[$]);
    qae_result res = new();
    for (int i = 0; i + 2 < triples.size(); i += 3) begin
      tb_res_t rec;
      rec.probe_row = triples[i];
      rec.build_row = triples[i+1];
      rec.payload   = 64'(triples[i+2]);
      res.rec.push_back(rec);
    end
    return res;
  endfunction

  function automatic void check_job(string what, qae_job job, bit [7:0] status, bit [63:0] detail,
                                    bit [31:0] triples[$] = {});
    qae_result got = model.run(job);
    string     why;
    check(got.status == status && got.err_detail == detail, $sformatf(
          "%s: status %0d detail %0h, expected %0d %0h",
          what,
          got.status,
          got.err_detail,
          status,
          detail
          ));
    if (status == ErrNone) begin
      bit same = model.same_multiset(got, records(triples), why);
      check(same, {what, ": ", why});
      check(got.rows_out == 64'(triples.size() / 3), $sformatf(
            "%s: rows_out %0d", what, got.rows_out));
    end
  endfunction

  // CRC-32C
  function automatic void push_text(ref byte unsigned data[$], input string text);
    for (int i = 0; i < text.len(); i++) data.push_back(text[i]);
  endfunction

  task automatic test_crc();
    byte unsigned data[$];
    bit [KeyW-1:0] key;
    push_text(data, "123456789");
    check(crc32c(data) == 32'hE306_9283, $sformatf("check value %h", crc32c(data)));
    data = {};
    check(crc32c(data) == 32'h0, "empty input");
    // 32 zero bytes, a published CRC-32C test vector
    repeat (32) data.push_back(8'h00);
    check(crc32c(data) == 32'h8A91_36AA, $sformatf("32 zero bytes %h", crc32c(data)));
    data = {};
    repeat (32) data.push_back(8'hFF);
    check(crc32c(data) == 32'h62A8_AB43, $sformatf("32 0xFF bytes %h", crc32c(data)));
    // Byte 0 of the key is hashed first
    key = '0;
    key[KeyW-1-:72] = {"123456789"};
    data = {};
    push_text(data, "123456789");
    repeat (7) data.push_back(8'h00);
    check(key_hash(key) == crc32c(data), "key byte order");
  endtask

  // Normalization
  task automatic test_keynorm();
    qae_job               job;
    qae_column            col;
    bit        [KeyW-1:0] key;
    bit                   key_null;
    bit                   ok;

    check(norm_column(TypeI8, 8, 128'hFF) == 128'h7F, "i8 -1");
    check(norm_column(TypeI8, 8, 128'h80) == 128'h00, "i8 -128");
    check(norm_column(TypeI32, 8, 128'd5) == 128'h8000_0005, "i32 5");
    check(norm_column(TypeI64, 8, 128'hFFFF_FFFF_FFFF_FFFE) == 128'h7FFF_FFFF_FFFF_FFFE, "i64 -2");
    check(norm_column(TypeU16, 8, 128'h1234) == 128'h1234, "u16");
    check(norm_column(TypeU64, 8, 128'h8000_0000_0000_0001) == 128'h8000_0000_0000_0001, "u64");
    check(norm_column(TypeF64, 8, 128'h0) == 128'h8000_0000_0000_0000, "+0.0");
    check(norm_column(TypeF64, 8, 128'h8000_0000_0000_0000) == 128'h8000_0000_0000_0000, "-0.0");
    check(norm_column(TypeF64, 8, 128'h3FF0_0000_0000_0000) == 128'hBFF0_0000_0000_0000, "1.0");
    check(norm_column(TypeF64, 8, 128'hBFF0_0000_0000_0000) == 128'h400F_FFFF_FFFF_FFFF, "-1.0");
    check(norm_column(TypeF64, 8, 128'h7FF0_0000_0000_0000) == 128'hFFF0_0000_0000_0000, "+inf");
    check(norm_column(TypeF64, 8, 128'hFFF0_0000_0000_0000) == 128'h000F_FFFF_FFFF_FFFF, "-inf");
    check(norm_column(TypeF64, 8, 128'h7FF8_0000_0000_0000) == 128'hFFF8_0000_0000_0000, "NaN");
    check(norm_column(TypeF64, 8, 128'hFFF0_0000_0000_0001) == 128'hFFF8_0000_0000_0000,
          "negative signaling NaN");
    check(norm_column(TypeF64, 8, 128'h7FFF_FFFF_FFFF_FFFF) == 128'hFFF8_0000_0000_0000,
          "NaN all ones");
    check(norm_column(TypeBytes, 3, 128'hAB_CDEF) == 128'hAB_CDEF, "bytes 3");
    check(norm_column(TypeBytes, 16, '1) == '1, "bytes 16");

    // Order: -inf < -1 < 0 < 1 < inf < NaN
    check(norm_column(TypeF64, 8, 128'hFFF0_0000_0000_0000) < norm_column(
          TypeF64, 8, 128'hBFF0_0000_0000_0000) && norm_column(TypeF64, 8, 128'hBFF0_0000_0000_0000
          ) < norm_column(TypeF64, 8, 128'h0) && norm_column(TypeF64, 8, 128'h0) < norm_column(
          TypeF64, 8, 128'h3FF0_0000_0000_0000) && norm_column(TypeF64, 8, 128'h3FF0_0000_0000_0000
          ) < norm_column(TypeF64, 8, 128'h7FF0_0000_0000_0000) && norm_column(
          TypeF64, 8, 128'h7FF0_0000_0000_0000) < norm_column(TypeF64, 8, 128'h7FF0_0000_0000_0001),
          "double order");

    // Packing: i16 -2, u8 7, bytes 2 0x0102
    job = new();
    job.key_cols = 3;
    job.key_type[0] = TypeI16;
    job.key_type[1] = TypeU8;
    job.key_type[2] = TypeBytes;
    job.key_width[0] = 8;
    job.key_width[1] = 8;
    job.key_width[2] = 2;
    job.build = new("build");
    col = new(TypeI16, 8, 1'b1);
    col.push(128'hFFFE);
    col.push(128'h0, 1'b1);
    job.build.cols.push_back(col);
    col = new(TypeU8, 8, 1'b0);
    col.push(128'h07);
    col.push(128'h07);
    job.build.cols.push_back(col);
    col = new(TypeBytes, 2, 1'b0);
    col.push(128'h0102);
    col.push(128'h0102);
    job.build.cols.push_back(col);
    job.build_key_col[0] = 0;
    job.build_key_col[1] = 1;
    job.build_key_col[2] = 2;
    join_key(job, 1'b0, 0, key, key_null);
    check(key == 128'h7FFE_0701_0200_0000_0000_0000_0000_0000 && !key_null, $sformatf(
          "packed key %h", key));
    join_key(job, 1'b0, 1, key, key_null);
    check(key == '0 && key_null, "null in one column");

    // Sort keys: null bytes, direction
    job.desc[0] = 1'b0;
    job.nulls_last[0] = 1'b0;
    ok = sort_key(job, 0, key);
    check(ok && key == 128'h01_7FFE_07_0102_0000_0000_0000_0000_0000, $sformatf(
          "sort key asc nulls first %h", key));
    ok = sort_key(job, 1, key);
    check(ok && key == 128'h00_0000_07_0102_0000_0000_0000_0000_0000, $sformatf(
          "sort key null first %h", key));
    job.nulls_last[0] = 1'b1;
    ok = sort_key(job, 1, key);
    check(ok && key == 128'h01_0000_07_0102_0000_0000_0000_0000_0000, $sformatf(
          "sort key null last %h", key));
    job.desc[0] = 1'b1;
    ok = sort_key(job, 0, key);
    check(ok && key == 128'h00_8001_07_0102_0000_0000_0000_0000_0000, $sformatf(
          "sort key desc %h", key));
    ok = sort_key(job, 1, key);
    check(ok && key == 128'h01_FFFF_07_0102_0000_0000_0000_0000_0000, $sformatf(
          "sort key desc null last %h", key));
    job.desc[2] = 1'b1;
    ok = sort_key(job, 0, key);
    check(ok && key == 128'h00_8001_07_FEFD_0000_0000_0000_0000_0000, $sformatf(
          "sort key desc bytes %h", key));
    job.key_width[2] = 13;
    check(!sort_key(job, 0, key), "sort key of 17 bytes");
  endtask

  // Descriptor checks 1 to 6
  task automatic check_desc_case(string what, job_desc_t d, bit [7:0] status, bit [63:0] detail);
    bit [ 7:0] got_status;
    bit [63:0] got_detail;
    model.check_desc(d, got_status, got_detail);
    check(got_status == status && got_detail == detail, $sformatf(
          "%s: %0d/%0h, expected %0d/%0h", what, got_status, got_detail, status, detail));
  endtask

  task automatic check_table_case(string what, job_desc_t d, table_desc_t build_t,
                                  table_desc_t probe_t, bit [7:0] status, bit [63:0] detail,
                                  tb_pred_t pred[$] = {});
    bit [ 7:0] got_status;
    bit [63:0] got_detail;
    model.check_table(d, build_t, 1'b0, pred, got_status, got_detail);
    if (got_status == ErrNone) model.check_table(d, probe_t, 1'b1, pred, got_status, got_detail);
    check(got_status == status && got_detail == detail, $sformatf(
          "%s: %0d/%0h, expected %0d/%0h", what, got_status, got_detail, status, detail));
  endtask

  task automatic test_checks();
    job_desc_t base, d;
    table_desc_t bt, pt, t;

    base = '0;
    base.opcode = 4'(OpJoinInner);
    base.build_table = 48'h1000;
    base.probe_table = 48'h2000;
    base.out_base = 48'h4000;
    base.out_lines = 32'd4;
    base.key_type[0] = 4'(TypeU64);
    base.build_key_col[0] = 4'd0;
    base.probe_key_col[0] = 4'd1;
    check_desc_case("good", base, ErrNone, 0);

    // 1
    d = base;
    d.opcode = 4'd7;
    check_desc_case("opcode 7", d, ErrOpcode, 7);
    d.opcode = 4'd15;
    d.pred_count = 3'd1;
    check_desc_case("opcode 15 before predicates", d, ErrOpcode, 15);
    d = base;
    d.fmt = 2'd2;
    check_desc_case("inner fmt 2", d, ErrOpcode, 'h102);
    d.opcode = 4'(OpJoinSemi);
    d.fmt = 2'd1;
    check_desc_case("semi fmt 1", d, ErrOpcode, 'h101);
    d.opcode = 4'(OpJoinNotIn);
    d.fmt = 2'd0;
    check_desc_case("not in fmt 0", d, ErrNone, 0);
    d.opcode = 4'(OpSort);
    d.fmt = 2'd3;
    check_desc_case("sort fmt 3", d, ErrOpcode, 'h103);

    // 2
    d.fmt = 2'd2;
    check_desc_case("sort", d, ErrUnsupported, 0);
    d = base;
    d.pred_count = 3'd5;
    check_desc_case("more than four predicates", d, ErrUnsupported, 7);
    d = base;
    d.topk = 32'd10;
    check_desc_case("topk", d, ErrUnsupported, 7);

    // 3
    d = base;
    d.build_table = 48'h1008;
    d.out_base = 48'h4004;
    check_desc_case("build table", d, ErrAlign, 1);
    d = base;
    d.probe_table = 48'h2020;
    check_desc_case("probe table", d, ErrAlign, 2);
    d = base;
    d.out_base = 48'h4001;
    d.out_lines = 0;
    check_desc_case("out base before region", d, ErrAlign, 3);
    d = base;
    d.scratch_base = 48'h8010;
    check_desc_case("scratch base unused", d, ErrNone, 0);
    d.scratch_lines = 32'd1;
    check_desc_case("scratch base", d, ErrAlign, 5);

    // 4
    d = base;
    d.out_lines = 0;
    check_desc_case("empty output", d, ErrRegion, 3);
    d = base;
    d.capacity = 16'(TableEntries + 1);
    check_desc_case("capacity above table", d, ErrRegion, 0);
    d.capacity = 16'(TableEntries);
    check_desc_case("capacity of the table", d, ErrNone, 0);

    // 5
    d = base;
    d.key_cols_m1 = 2'd1;
    d.key_type[1] = 4'd10;
    check_desc_case("type 10", d, ErrKey, 1);
    d.key_type[1] = 4'd15;
    d.key_type[0] = 4'd12;
    check_desc_case("first bad column", d, ErrKey, 0);
    d = base;
    d.key_cols_m1 = 2'd2;
    d.key_type[1] = 4'(TypeU64);
    d.key_type[2] = 4'(TypeBytes);
    d.key_width_m1[2] = 4'd0;
    check_desc_case("17 bytes", d, ErrKey, 4);
    d.key_type[0] = 4'(TypeU32);
    d.key_width_m1[2] = 4'd3;
    check_desc_case("16 bytes", d, ErrNone, 0);
    d = base;
    d.opcode = 4'(OpJoinNotIn);
    d.key_cols_m1 = 2'd1;
    d.key_type[1] = 4'(TypeU8);
    check_desc_case("not in two columns", d, ErrNotIn, 0);

    // 6
    bt = '0;
    bt.rows = 32'd100;
    bt.num_cols = 4'd3;
    for (int c = 0; c < 3; c++) begin
      bt.col[c].addr = 48'h10000 + 48'(c * 'h1000);
      bt.col[c].col_type = 4'(TypeU64);
      bt.col[c].rows = 32'd100;
    end
    pt = bt;
    pt.rows = 32'd50;
    for (int c = 0; c < 3; c++) pt.col[c].rows = 32'd50;
    d = base;
    d.payload_en = 1'b1;
    d.payload_col = 4'd2;
    check_table_case("good tables", d, bt, pt, ErrNone, 0);
    t = bt;
    t.num_cols = 4'd0;
    check_table_case("no columns", d, t, pt, ErrTableDesc, 15);
    t = pt;
    t.num_cols = 4'd0;
    check_table_case("probe no columns", d, bt, t, ErrTableDesc, 256 + 15);
    t = bt;
    t.num_cols = 4'd2;
    check_table_case("payload beyond count", d, t, pt, ErrTableDesc, 2);
    t = pt;
    t.num_cols = 4'd1;
    check_table_case("probe key beyond count", d, bt, t, ErrTableDesc, 256 + 1);
    t = bt;
    t.col[1].addr = 48'h11020;
    check_table_case("stream address", d, t, pt, ErrTableDesc, 1);
    t = pt;
    t.col[2].rows = 32'd49;
    check_table_case("probe row count", d, bt, t, ErrTableDesc, 256 + 2);
    t = bt;
    t.col[2].col_type = 4'(TypeBytes);
    t.col[2].width_m1 = 4'd8;
    check_table_case("payload of 9 bytes", d, t, pt, ErrTableDesc, 2);
    t.col[2].width_m1 = 4'd7;
    check_table_case("payload of 8 bytes", d, t, pt, ErrNone, 0);
    t = bt;
    t.col[0].col_type = 4'(TypeI64);
    check_table_case("build key type", d, t, pt, ErrKey, 0);
    d.key_cols_m1 = 2'd1;
    d.key_type[1] = 4'(TypeBytes);
    d.key_width_m1[1] = 4'd3;
    d.build_key_col[1] = 4'd1;
    d.probe_key_col[1] = 4'd2;
    t = pt;
    t.col[2].col_type = 4'(TypeBytes);
    t.col[2].width_m1 = 4'd3;
    bt.col[1].col_type = 4'(TypeBytes);
    bt.col[1].width_m1 = 4'd3;
    check_table_case("bytes keys", d, bt, t, ErrNone, 0);
    t.col[2].width_m1 = 4'd4;
    check_table_case("probe key width", d, bt, t, ErrKey, 256 + 1);

    test_table_columns(base);
  endtask

  function automatic tb_pred_t pred_on(int unsigned col, bit side);
    tb_pred_t pred;
    pred.col = col;
    pred.side = side;
    pred.op = PredNotNull;
    pred.constant = '0;
    return pred;
  endfunction

  // Check 6 on predicate columns, payload types and the order of the
  // conditions, on tables of four u64 columns
  task automatic test_table_columns(job_desc_t base);
    job_desc_t d;
    table_desc_t bt, pt, b, p;

    bt = '0;
    bt.rows = 32'd100;
    bt.num_cols = 4'd4;
    for (int c = 0; c < 4; c++) begin
      bt.col[c].addr = 48'h20000 + 48'(c * 'h1000);
      bt.col[c].col_type = 4'(TypeU64);
      bt.col[c].rows = 32'd100;
    end
    pt = bt;
    pt.rows = 32'd50;
    for (int c = 0; c < 4; c++) begin
      pt.col[c].addr = 48'h30000 + 48'(c * 'h1000);
      pt.col[c].rows = 32'd50;
    end
    d = base;
    d.payload_en = 1'b1;
    d.payload_col = 4'd2;
    check_table_case("four columns", d, bt, pt, ErrNone, 0, '{pred_on(3, 0), pred_on(3, 1)});

    // Predicate column beyond the count
    check_table_case("build predicate beyond count", d, bt, pt, ErrTableDesc, 5, '{pred_on(5, 0)});
    check_table_case("probe predicate beyond count", d, bt, pt, ErrTableDesc, 256 + 4,
                     '{pred_on(1, 0), pred_on(4, 1)});
    p = pt;
    p.num_cols = 4'd2;
    check_table_case("build predicate on a column the probe lacks", d, bt, p, ErrNone, 0,
                     '{pred_on(3, 0)});
    check_table_case("predicates in predicate order", d, bt, pt, ErrTableDesc, 7,
                     '{pred_on(0, 0), pred_on(7, 0), pred_on(5, 0)});
    d.payload_col = 4'd6;
    check_table_case("payload before predicate", d, bt, pt, ErrTableDesc, 6, '{pred_on(4, 0)});
    d.payload_en = 1'b0;
    check_table_case("payload beyond count without payload_en", d, bt, pt, ErrNone, 0);
    check_table_case("predicate without payload_en", d, bt, pt, ErrTableDesc, 4, '{pred_on(4, 0)});
    d.payload_en  = 1'b1;
    d.payload_col = 4'd2;
    b = bt;
    b.col[0].addr = 48'h20008;
    check_table_case("predicate count before stream address", d, b, pt, ErrTableDesc, 4,
                     '{pred_on(4, 0)});

    // Predicate column of an invalid type
    b = bt;
    b.col[3].col_type = 4'd11;
    check_table_case("build predicate type 11", d, b, pt, ErrTableDesc, 3, '{pred_on(3, 0)});
    check_table_case("type 11 without a predicate", d, b, pt, ErrNone, 0, '{pred_on(3, 1)});
    p = pt;
    p.col[3].col_type = 4'd15;
    check_table_case("probe predicate type 15", d, bt, p, ErrTableDesc, 256 + 3, '{pred_on(3, 1)});
    d.payload_en = 1'b0;
    b = bt;
    b.col[2].col_type = 4'd12;
    b.col[3].col_type = 4'd10;
    check_table_case("first predicate with an invalid type", d, b, pt, ErrTableDesc, 3,
                     '{pred_on(1, 0), pred_on(3, 0), pred_on(2, 0)});
    d.payload_en = 1'b1;
    b = bt;
    b.col[3].col_type = 4'd13;
    b.col[0].col_type = 4'(TypeI64);
    check_table_case("predicate type before key type", d, b, pt, ErrTableDesc, 3, '{pred_on(3, 0)});
    b = bt;
    b.col[3].col_type = 4'd10;
    b.col[1].rows = 32'd99;
    check_table_case("row count before predicate type", d, b, pt, ErrTableDesc, 1,
                     '{pred_on(3, 0)});

    // Payload column of an invalid type
    b = bt;
    b.col[2].col_type = 4'd10;
    check_table_case("payload type 10", d, b, pt, ErrTableDesc, 2);
    b.col[2].col_type = 4'd15;
    check_table_case("payload type 15", d, b, pt, ErrTableDesc, 2);
    b.col[3].col_type = 4'd11;
    check_table_case("payload type before predicate type", d, b, pt, ErrTableDesc, 2,
                     '{pred_on(3, 0)});
    b = bt;
    b.col[2].col_type = 4'd12;
    b.col[0].col_type = 4'(TypeI8);
    check_table_case("payload type before key type", d, b, pt, ErrTableDesc, 2);
    d.payload_en = 1'b0;
    check_table_case("payload type without payload_en", d, b, pt, ErrKey, 0);
    d.payload_en = 1'b1;
    p = pt;
    p.col[2].col_type = 4'd11;
    check_table_case("probe column at the payload index", d, bt, p, ErrNone, 0);

    // Stream address, then row count
    b = bt;
    b.col[0].rows = 32'd99;
    b.col[2].addr = 48'h22010;
    check_table_case("address above a row count", d, b, pt, ErrTableDesc, 2);
    b = bt;
    b.col[0].addr = 48'h20020;
    b.col[2].rows = 32'd101;
    check_table_case("address below a row count", d, b, pt, ErrTableDesc, 0);
    p = pt;
    p.col[1].rows = 32'd49;
    p.col[3].addr = 48'h33008;
    check_table_case("probe address above a row count", d, bt, p, ErrTableDesc, 256 + 3);
    b = bt;
    b.num_cols = 4'd3;
    b.col[3].addr = 48'h23004;
    b.col[3].rows = 32'd7;
    b.col[3].col_type = 4'd14;
    check_table_case("entry past the count", d, b, pt, ErrNone, 0);
    b = bt;
    b.col[1].rows = 32'd0;
    b.col[2].col_type = 4'd10;
    check_table_case("row count before payload type", d, b, pt, ErrTableDesc, 1);
  endtask

  // Join semantics, worked by hand
  task automatic test_join_hand();
    longint        bk        [$] = '{10, 20, 0, 20, 40};
    bit            bn        [$] = '{0, 0, 1, 0, 0};
    longint        pk        [$] = '{20, 0, 30, 10, 20};
    bit            pn        [$] = '{0, 1, 0, 0, 0};
    longint        pay       [$] = '{100, 200, 300, 400, 500};
    bit     [31:0] inner     [$] = '{0, 1, 200, 0, 3, 400, 3, 0, 100, 4, 1, 200, 4, 3, 400};
    bit     [31:0] left_only [$] = '{1, N, 0, 2, N, 0};
    bit     [31:0] right_only[$] = '{N, 2, 300, N, 4, 500};
    qae_job        job;
    longint        empty     [$];
    bit            no_nulls  [$];

    check_job("inner", one_key_job(OpJoinInner, 1, TypeI32, bk, bn, pk, pn, pay), ErrNone, 0,
              inner);
    check_job("left", one_key_job(OpJoinLeftOuter, 1, TypeI32, bk, bn, pk, pn, pay), ErrNone, 0, {
              inner, left_only});
    check_job("right", one_key_job(OpJoinRightOuter, 1, TypeI32, bk, bn, pk, pn, pay), ErrNone, 0, {
              inner, right_only});
    check_job("full", one_key_job(OpJoinFullOuter, 1, TypeI32, bk, bn, pk, pn, pay), ErrNone, 0, {
              inner, left_only, right_only});
    check_job("inner fmt 0", one_key_job(OpJoinInner, 0, TypeI32, bk, bn, pk, pn, pay), ErrNone, 0,
              '{0, 1, 0, 0, 3, 0, 3, 0, 0, 4, 1, 0, 4, 3, 0});
    check_job("semi", one_key_job(OpJoinSemi, 0, TypeI32, bk, bn, pk, pn), ErrNone, 0,
              '{0, N, 0, 3, N, 0, 4, N, 0});
    check_job("anti", one_key_job(OpJoinAnti, 0, TypeI32, bk, bn, pk, pn), ErrNone, 0,
              '{1, N, 0, 2, N, 0});
    job = one_key_job(OpJoinNotIn, 0, TypeI32, bk, bn, pk, pn);
    check_job("not in, null build key", job, ErrNone, 0);
    check(model.run(job).rows_in == 5, "not in with a null build key reads no probe rows");
    check_job("not in", one_key_job(OpJoinNotIn, 0, TypeI32, '{10, 20, 20, 40}, no_nulls, pk, pn),
              ErrNone, 0, '{2, N, 0});
    check_job("not in, empty build", one_key_job(OpJoinNotIn, 0, TypeI32, empty, no_nulls, pk, pn),
              ErrNone, 0, '{0, N, 0, 1, N, 0, 2, N, 0, 3, N, 0, 4, N, 0});
    check_job("anti, empty build", one_key_job(OpJoinAnti, 0, TypeI32, empty, no_nulls, pk, pn),
              ErrNone, 0, '{0, N, 0, 1, N, 0, 2, N, 0, 3, N, 0, 4, N, 0});
    check_job("right, empty probe", one_key_job(
              OpJoinRightOuter, 0, TypeI32, bk, bn, empty, no_nulls), ErrNone, 0,
              '{N, 0, 0, N, 1, 0, N, 2, 0, N, 3, 0, N, 4, 0});

    // Doubles: -0.0 equals +0.0, NaN payloads are one value, -inf is not +inf
    check_job("doubles", one_key_job(
              OpJoinInner,
              0,
              TypeF64,
              '{
                  64'h0,
                  64'h7FF8_0000_0000_0000,
                  64'hFFF0_0000_0000_0000,
                  64'h3FF8_0000_0000_0000,
                  64'hFFF0_0000_0000_0001
              },
              no_nulls,
              '{
                  64'h8000_0000_0000_0000,
                  64'h7FF0_0000_0000_0001,
                  64'h7FF0_0000_0000_0000,
                  64'h3FF8_0000_0000_0000,
                  64'h0
              },
              '{0, 0, 0, 0, 1}
              ), ErrNone, 0, '{0, 0, 0, 1, 1, 0, 1, 4, 0, 3, 3, 0});
    check_job("doubles not in", one_key_job(
              OpJoinNotIn,
              0,
              TypeF64,
              '{64'h8000_0000_0000_0000, 64'h7FF8_0000_0000_0000},
              no_nulls,
              '{64'h0, 64'hFFF8_0000_0000_0001, 64'h3FF0_0000_0000_0000},
              no_nulls
              ), ErrNone, 0, '{2, N, 0});

    // Signed and unsigned of the same bits are separate key types
    check_job("i8 keys", one_key_job(
              OpJoinInner, 0, TypeI8, '{-1, 1, -128}, no_nulls, '{255, 128, 1}, no_nulls), ErrNone,
              0, '{0, 0, 0, 1, 2, 0, 2, 1, 0});
  endtask

  // Capacity: a key takes one entry and its further rows whole stripes of
  // 1, 2, then 4 entries, so three rows of a key take four entries
  task automatic test_capacity();
    longint a = 'hA, b = 'hB, c = 'hC, d = 'hD, e = 'hE, f = 'hF, g = 'h10, h = 'h11;
    bit     no_nulls[$];
    qae_job job;

    job = one_key_job(OpJoinInner, 0, TypeU32, '{a, a, b, c, d, e, a}, no_nulls, '{a}, no_nulls);
    job.capacity = 5;
    check_job("boundary pair", job, ErrTableFull, 5);
    job = one_key_job(OpJoinInner, 0, TypeU32, '{a, a, a, b, c, d, e, f, g, a}, no_nulls, '{a},
                      no_nulls);
    job.capacity = 8;
    check_job("boundary pair of 8", job, ErrTableFull, 7);
    job = one_key_job(OpJoinInner, 0, TypeU32, '{a, a, a, b, c, d, e, f}, no_nulls, '{a, f, h},
                      no_nulls);
    job.capacity = 9;
    check_job("three rows of a key and five keys in 9", job, ErrNone, 0,
              '{0, 0, 0, 0, 1, 0, 0, 2, 0, 1, 7, 0});
    job = one_key_job(
        OpJoinRightOuter,
        0,
        TypeU32,
        '{a, 0, b, 0, c, d, 0, e},
        '{0, 1, 0, 1, 0, 0, 1, 0},
        '{a},
        no_nulls
    );
    job.capacity = 4;
    check_job("nulls take no entry", job, ErrTableFull, 7);
    job.capacity = 5;
    check_job("nulls take no entry, fits", job, ErrNone, 0,
              '{0, 0, 0, N, 1, 0, N, 2, 0, N, 3, 0, N, 4, 0, N, 5, 0, N, 6, 0, N, 7, 0});
    job = one_key_job(OpJoinAnti, 0, TypeU32, '{a, b}, no_nulls, '{a, c}, no_nulls);
    job.capacity = 1;
    check_job("anti overflows too", job, ErrTableFull, 1);
    job.capacity = 0;
    check_job("capacity zero is the whole table", job, ErrNone, 0, '{1, N, 0});
  endtask

  // Counters
  task automatic test_counters();
    longint    bk      [$] = '{1, 2, 3, 4, 5};
    longint    pk      [$] = '{2, 3, 9, 9, 9};
    bit        no_nulls[$];
    qae_job    job;
    qae_result res;

    job = one_key_job(OpJoinInner, 1, TypeU64, bk, no_nulls, pk, no_nulls, '{7, 7, 7, 7, 7});
    job.build.cols.push_back(int_column(TypeU64, bk, no_nulls));
    job.build.cols[0].stream_addr = 'h1000;
    job.build.cols[0].stream_bytes = 100;
    job.build.cols[1].stream_addr = 'h2000;
    job.build.cols[1].stream_bytes = 64;
    job.build.cols[2].stream_addr = 'h3000;
    job.build.cols[2].stream_bytes = 1000;
    job.probe.cols[0].stream_addr = 'h4000;
    job.probe.cols[0].stream_bytes = 65;
    res = model.run(job);
    check(
        res.rows_in == 10 && res.rows_out == 2 && res.bytes_written == 32 &&
          res.bytes_read == 128 + 64 + 128,
        $sformatf(
        "inner counters %0d %0d %0d %0d",
        res.rows_in,
        res.rows_out,
        res.bytes_read,
        res.bytes_written
        ));
    job.payload_col = 0;
    res = model.run(job);
    check(res.bytes_read == 128 + 128 + 128, $sformatf(
          "payload column is a key column, read twice %0d", res.bytes_read));
    job.payload_en = 1'b0;
    job.fmt = 0;
    job.op = OpJoinSemi;
    res = model.run(job);
    check(res.rows_out == 2 && res.bytes_written == 8, "semi bytes written");
    job.op = OpJoinNotIn;
    job.build.cols[0].is_null[3] = 1'b1;
    res = model.run(job);
    check(res.rows_in == 5 && res.bytes_read == 128 && res.rows_out == 0, $sformatf(
          "not in skips the probe side %0d %0d", res.rows_in, res.bytes_read));

    // NOT IN at capacity 2: key 3 on row 2 finds the table full. A null on
    // row 3 is seen in the histogram pass, which reads the build key again,
    // and a null on row 1 is seen by the build itself.
    model.grace_built = 1'b1;
    job.capacity = 2;
    job.scratch_lines = 64;
    res = model.run(job);
    check(res.status == ErrNone && res.rows_in == 5 && res.rows_out == 0 &&
              res.bytes_read == 256 && res.bytes_written == 0 && res.parts_spilled == 0 &&
              res.parts_least == 0 && !res.grace && !res.read_at_least && !res.scratch_written,
          $sformatf("not in, null after the full row: in %0d out %0d read %0d written %0d parts %0d",
                    res.rows_in, res.rows_out, res.bytes_read, res.bytes_written,
                    res.parts_spilled));
    job.build.cols[0].is_null[3] = 1'b0;
    job.build.cols[0].is_null[1] = 1'b1;
    res = model.run(job);
    check(res.status == ErrNone && res.rows_in == 5 && res.rows_out == 0 &&
              res.bytes_read == 128 && res.bytes_written == 0 && res.parts_spilled == 0 &&
              !res.grace && !res.scratch_written,
          $sformatf("not in, null before the full row: in %0d read %0d written %0d parts %0d",
                    res.rows_in, res.bytes_read, res.bytes_written, res.parts_spilled));
    // Without a scratch region the full table wins over the null key. With
    // the null on row 1 the table fills at row 3, and with it on row 3 at row 2.
    job.scratch_lines = 0;
    res = model.run(job);
    check(res.status == ErrTableFull && res.err_detail == 3, $sformatf(
          "not in, no scratch, null before the full row: status %0d detail %0d", res.status,
          res.err_detail));
    job.build.cols[0].is_null[1] = 1'b0;
    job.build.cols[0].is_null[3] = 1'b1;
    res = model.run(job);
    check(res.status == ErrTableFull && res.err_detail == 2, $sformatf(
          "not in, no scratch, null after the full row: status %0d detail %0d", res.status,
          res.err_detail));
    job.build.cols[0].is_null[3] = 1'b0;
    job.scratch_lines = 64;
    res = model.run(job);
    check(res.status == ErrNone && res.grace && res.rows_in == 10 && res.rows_out == 3,
          $sformatf("not in without a null goes to grace: grace %0d in %0d out %0d", res.grace,
                    res.rows_in, res.rows_out));
    model.grace_built = 1'b0;

    // Output region: as many whole records as fit
    job = one_key_job(
        OpJoinInner,
        1,
        TypeU64,
        '{1, 1, 1, 1, 1, 1, 1, 1, 1},
        no_nulls,
        '{1},
        no_nulls,
        '{1, 2, 3, 4, 5, 6, 7, 8, 9}
    );
    job.out_lines = 2;
    res = model.run(job);
    check(res.status == ErrOutOverflow && res.rows_out == 8 && res.rec.size() == 9,
          "16-byte records in two lines");
    job.out_lines = 3;
    res = model.run(job);
    check(res.status == ErrNone && res.rows_out == 9 && res.bytes_written == 144,
          "nine records in three lines");
  endtask

  // Multiset comparison itself
  task automatic test_multiset();
    qae_result a = records('{1, 2, 3, 1, 2, 3, 4, 5, 6});
    qae_result b = records('{4, 5, 6, 1, 2, 3, 1, 2, 3});
    qae_result c = records('{4, 5, 6, 1, 2, 3});
    string     why;
    check(why == "", "no reason before a compare");
    check(model.same_multiset(a, b, why), "reordered equal");
    check(!model.same_multiset(a, c, why), "lost duplicate detected");
    check(!model.same_multiset(c, a, why), "extra duplicate detected");
    check(model.sub_multiset(c, a, why), "sub-multiset");
    check(!model.sub_multiset(a, c, why), "not a sub-multiset");
  endtask

  // Python vectors: join key, sort key and both hashes
  task automatic test_vectors();
    int    fd;
    string token;
    int    count = 0;
    fd = $fopen({case_root, "/vectors.txt"}, "r");
    if (fd == 0) begin
      check(1'b0, {"cannot open ", case_root, "/vectors.txt (run gen_cases.py)"});
      return;
    end
    void'($fscanf(fd, "%s", token));
    void'($fscanf(fd, "%s", token));
    while ($fscanf(
        fd, "%s", token
    ) == 1 && token == "v") begin
      qae_job job = new();
      int     ncols;
      string  text;
      bit [KeyW-1:0] want_join, want_sort, key;
      bit [31:0] want_hash;
      bit want_null, key_null;
      void'($fscanf(fd, "%d", ncols));
      job.key_cols = ncols;
      job.build = new("build");
      for (int k = 0; k < ncols; k++) begin
        int type_code, width, nullable, desc, nulls_last;
        bit [127:0] raw;
        qae_column col;
        void'($fscanf(fd, "%d %d %s %d %d %d", type_code, width, text, nullable, desc, nulls_last));
        col = new(col_type_e'(type_code), width, nullable != 0);
        if (text == "-") col.push('0, 1'b1);
        else begin
          void'($sscanf(text, "%h", raw));
          col.push(raw);
        end
        job.build.cols.push_back(col);
        job.build_key_col[k] = k;
        job.key_type[k] = col_type_e'(type_code);
        job.key_width[k] = width;
        job.desc[k] = desc != 0;
        job.nulls_last[k] = nulls_last != 0;
      end
      void'($fscanf(fd, "%s", text));
      want_null = (text == "-");
      want_join = '0;
      if (!want_null) void'($sscanf(text, "%h", want_join));
      void'($fscanf(fd, "%h %h", want_sort, want_hash));
      join_key(job, 1'b0, 0, key, key_null);
      check(key == want_join && key_null == want_null, $sformatf(
            "vector %0d join key %h, python %h", count, key, want_join));
      check(key_hash(key) == want_hash, $sformatf(
            "vector %0d hash %h, python %h", count, key_hash(key), want_hash));
      key_null = sort_key(job, 0, key);
      check(key_null && key == want_sort, $sformatf(
            "vector %0d sort key %h, python %h", count, key, want_sort));
      count++;
    end
    $fclose(fd);
    check(count >= 300, $sformatf("only %0d vectors read", count));
  endtask

  // Every generated case against both oracle files
  // Predicates, sorts and the grace flag, worked by hand
  function automatic qae_job sort_job(bit [63:0] values[$], bit nulls[$], bit desc,
                                      bit nulls_last, int unsigned topk);
    qae_job    job = new();
    qae_column col = new(TypeF64, 8, 1'b1);
    foreach (values[i]) col.push(128'(values[i]), nulls[i]);
    job.op = OpSort;
    job.fmt = 2;
    job.key_cols = 1;
    job.key_type[0] = TypeF64;
    job.key_width[0] = 8;
    job.desc[0] = desc;
    job.nulls_last[0] = nulls_last;
    job.topk = topk;
    job.scratch_lines = 64;
    job.build = new("input");
    job.build.cols.push_back(col);
    return job;
  endfunction

  function automatic void check_order(string what, qae_job job, int unsigned order[$]);
    qae_result   got = model.run(job);
    string       seen = "";
    bit          same = (got.status == ErrNone) && (got.srt.size() == order.size());
    foreach (got.srt[i]) begin
      seen = {seen, $sformatf(" %0d", got.srt[i].row_id)};
      if (i < order.size() && got.srt[i].row_id != order[i]) same = 1'b0;
    end
    check(same, $sformatf("%s: status %0d, order%s", what, got.status, seen));
    // Output records and one 32-byte record per row of the single run
    check(got.rows_out == order.size() && got.bytes_written == 36 * order.size(),
          $sformatf("%s: rows_out %0d bytes_written %0d", what, got.rows_out, got.bytes_written));
  endfunction

  task automatic test_features();
    bit [63:0] doubles[$] = '{
        64'h4004_0000_0000_0000,
        64'h8000_0000_0000_0000,
        64'h7FF8_0000_0000_0000,
        64'hFFF0_0000_0000_0000,
        64'h0,
        64'h0,
        64'h7FF0_0000_0000_0000,
        64'hFFF0_0000_0000_0001
    };
    bit nulls[$] = '{0, 0, 0, 0, 1, 0, 0, 0};
    qae_job job;
    tb_pred_t pred;

    // Sorts are rejected until sort is built
    job = sort_job(doubles, nulls, 1'b0, 1'b0, 0);
    check_job("sort, not built", job, ErrUnsupported, 0);
    model.sort_built = 1'b1;
    model.topk_built = 1'b1;
    check_order("sort ascending, nulls first", job, '{4, 3, 1, 5, 0, 6, 2, 7});
    check_order("sort descending, nulls last", sort_job(doubles, nulls, 1'b1, 1'b1, 0),
                '{2, 7, 6, 0, 1, 5, 3, 4});
    check_order("top-3 ascending", sort_job(doubles, nulls, 1'b0, 1'b0, 3), '{4, 3, 1});

    // Predicates: build key above 1, then build key IS NULL
    model.pred_built = 1'b1;
    job = one_key_job(OpJoinInner, 0, TypeI32, '{1, 2, 3, 0}, '{0, 0, 0, 1}, '{1, 2, 3}, '{});
    pred.col = 0;
    pred.side = 1'b0;
    pred.op = PredGt;
    pred.constant = 64'd1;
    job.pred.push_back(pred);
    check_job("inner, build key > 1", job, ErrNone, 0, '{1, 1, 0, 2, 2, 0});
    job.pred[0].op = PredIsNull;
    job.op = OpJoinRightOuter;
    check_job("right outer, build key IS NULL", job, ErrNone, 0, '{NullRowId, 3, 0});
    job.op = OpJoinLeftOuter;
    job.pred[0].side = 1'b1;
    job.pred[0].op = PredNe;
    job.pred[0].constant = 64'd2;
    check_job("left outer, probe key <> 2", job, ErrNone, 0, '{0, 0, 0, 2, 2, 0});
    // A null never passes a comparison, even <>
    job.op = OpJoinRightOuter;
    job.pred[0].side = 1'b0;
    check_job("right outer, build key <> 2", job, ErrNone, 0, '{0, 0, 0, 2, 2, 0});
    // NOT IN: a predicate that drops the null build row leaves a normal NOT IN
    job = one_key_job(OpJoinNotIn, 0, TypeI32, '{1, 5, 0}, '{0, 0, 1}, '{1, 2, 5, 0}, '{0, 0, 0, 1});
    check_job("NOT IN with a null build key", job, ErrNone, 0, '{});
    pred.op = PredNotNull;
    job.pred.push_back(pred);
    check_job("NOT IN, null build row dropped", job, ErrNone, 0, '{1, NullRowId, 0});
    // Signed order and the double rules in comparisons
    job = one_key_job(OpJoinSemi, 0, TypeI8, '{-3, 4}, '{}, '{-3, 4, -3}, '{});
    pred.side = 1'b1;
    pred.op = PredLt;
    pred.constant = 64'hFFFF_FFFF_FFFF_FFFF;
    job.pred.push_back(pred);
    check_job("semi, probe i8 key < -1", job, ErrNone, 0, '{0, NullRowId, 0, 2, NullRowId, 0});

    // Grace: a table of two entries and five keys
    job = one_key_job(OpJoinInner, 0, TypeU64, '{1, 2, 3, 4, 5}, '{}, '{5, 1}, '{});
    job.capacity = 2;
    check_job("capacity 2, no grace", job, ErrTableFull, 2);
    model.grace_built = 1'b1;
    job.scratch_lines = 64;
    check_job("capacity 2, grace", job, ErrNone, 0, '{0, 4, 0, 1, 0, 0});
    check(model.run(job).grace, "grace join not flagged");

    // Grace partitions, hashes worked in Python. Keys 52, 77 and 157 share
    // level-0 partition 0 (level-1 digits 58, 19, 57), 22 and 111 share
    // partition 1, and 1 and 9 sit in partitions 45 and 3.
    job = one_key_job(OpJoinInner, 0, TypeU64, '{52, 77, 157, 22, 111}, '{}, '{52, 22, 9}, '{});
    job.capacity = 2;
    job.scratch_lines = 64;
    check_job("grace, partition 0 split again", job, ErrNone, 0, '{0, 0, 0, 1, 3, 0});
    begin
      qae_result res = model.run(job);
      check(res.parts_spilled == 5 && res.parts_least == 5 && res.rows_in == 8 &&
                res.read_at_least && res.scratch_need == 0,
            $sformatf("grace parts %0d to %0d, rows in %0d, need %0d", res.parts_least,
                      res.parts_spilled, res.rows_in, res.scratch_need));
    end
    // Without a probe row in partition 0 its pair is not joined and not split,
    // unless the join scans for unmatched build rows
    job = one_key_job(OpJoinInner, 0, TypeU64, '{52, 77, 157, 22, 111}, '{}, '{22, 9}, '{});
    job.capacity = 2;
    job.scratch_lines = 64;
    begin
      qae_result res = model.run(job);
      check(res.parts_spilled == 2 && res.parts_least == 2,
            $sformatf("grace, empty probe partition 0: parts %0d to %0d", res.parts_least,
                      res.parts_spilled));
    end
    job.op  = OpJoinFullOuter;
    job.fmt = 1;
    begin
      qae_result res = model.run(job);
      check(res.parts_spilled == 5 && res.parts_least == 5,
            $sformatf("grace, empty probe partition 0, full outer: parts %0d to %0d",
                      res.parts_least, res.parts_spilled));
    end
    // Three rows of one key fit capacity 3 only when the third stripe is cut
    job = one_key_job(OpJoinInner, 0, TypeU64, '{52, 52, 52, 22}, '{}, '{52}, '{});
    job.capacity = 3;
    job.scratch_lines = 64;
    begin
      qae_result res = model.run(job);
      check(res.grace && res.parts_least == 2 && res.parts_spilled == 3,
            $sformatf("grace parts %0d to %0d where the reload order decides", res.parts_least,
                      res.parts_spilled));
    end
    // No second level: three build and three probe regions of 256 bytes
    job = one_key_job(OpJoinInner, 0, TypeU64, '{22, 111, 52, 1}, '{}, '{52, 22, 9}, '{});
    job.capacity = 2;
    job.scratch_lines = 24;
    begin
      qae_result res = model.run(job);
      check(res.grace && res.status == ErrNone && res.parts_spilled == 3 &&
                res.scratch_need == 1536,
            $sformatf("grace parts %0d, scratch need %0d", res.parts_spilled, res.scratch_need));
    end
    job.scratch_lines = 23;
    check(model.run(job).status == ErrScratchOverflow, "grace scratch one line short");
    job.scratch_lines = 11;
    check(model.run(job).status == ErrScratchOverflow, "grace scratch short of the build side");

    // Sort runs: 40 rows, runs of 16, fan-in 2, so runs of 16, 16 and 8, one
    // pass to runs of 32 and 8, and the final merge. Scratch holds the rows
    // twice (40 lines).
    begin
      longint    keys[$];
      bit        none[$];
      qae_result res;
      job = new();
      for (int i = 0; i < 40; i++) keys.push_back(longint'((i * 7) % 40));
      job.op = OpSort;
      job.fmt = 2;
      job.key_cols = 1;
      job.key_type[0] = TypeU64;
      job.key_width[0] = 8;
      job.capacity = 16;
      job.fan_in = 2;
      job.scratch_lines = 40;
      job.build = new("input");
      job.build.cols.push_back(int_column(TypeU64, keys, none));
      res = model.run(job);
      check(res.status == ErrNone && res.srt.size() == 40 &&
                res.bytes_written == 4 * 40 + 32 * 40 + 32 * 40 && res.bytes_read == 64 * 40,
            $sformatf("sort in two passes: status %0d, %0d records, written %0d, run lines read %0d",
                      res.status, res.srt.size(), res.bytes_written, res.bytes_read / 64));
      job.scratch_lines = 39;
      check(model.run(job).status == ErrScratchOverflow, "sort scratch one line short");
      job.fan_in = 3;
      job.scratch_lines = 20;
      res = model.run(job);
      check(res.status == ErrNone && res.bytes_written == 36 * 40 && res.bytes_read == 64 * 20,
            $sformatf("sort in one pass: status %0d, written %0d, run lines read %0d", res.status,
                      res.bytes_written, res.bytes_read / 64));
      job.fan_in = 2;
      job.scratch_lines = 40;
      job.topk = 5;
      res = model.run(job);
      check(res.status == ErrNone && res.srt.size() == 5 &&
                res.bytes_written == 4 * 5 + 32 * 15 + 32 * 10 && res.read_at_least,
            $sformatf("top-5 sort: %0d records, written %0d", res.srt.size(), res.bytes_written));
      job.topk = 0;
      job.capacity = 24;
      check_job("run size 24", job, ErrRegion, 0);
      job.capacity = 8;
      check_job("run size 8", job, ErrRegion, 0);
      job.capacity = RunRecords * 2;
      check_job("run size above the buffer", job, ErrRegion, 0);
    end
    model.grace_built = 1'b0;
    model.sort_built = 1'b0;
    model.topk_built = 1'b0;
    model.pred_built = 1'b0;
  endtask

  task automatic test_cases();
    int fd;
    string name;
    int count = 0;
    qae_ref_case reader = new();
    fd = $fopen({case_root, "/index.txt"}, "r");
    if (fd == 0) begin
      check(1'b0, {"cannot open ", case_root, "/index.txt (run gen_cases.py)"});
      return;
    end
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      qae_job job;
      qae_result got, want;
      string case_name, source, why;
      string dir = {case_root, "/", name};
      @(posedge clk);
      if (!reader.load_case(dir, job, case_name)) begin
        check(1'b0, reader.why);
        continue;
      end
      check(case_name == name, $sformatf("case %s names itself %s", name, case_name));
      // Cases of features not built yet are compared as the finished feature
      model.sort_built = 1'b1;
      model.topk_built = 1'b1;
      model.pred_built = 1'b1;
      model.grace_built = (name.len() > 6 && name.substr(0, 4) == "grace") ||
          (name.len() > 8 && name.substr(0, 7) == "segcase_");
      // Scratch as the top-level tests give a grace join
      if (model.grace_built)
        job.scratch_lines = 2 * (job.build.rows() + job.probe.rows()) + 2 * PartFanout * PartFanout * 4;
      got = model.run(job);
      for (int i = 0; i < 2; i++) begin
        string file = (i == 0) ? "expected_sqlite.txt" : "expected_numpy.txt";
        if (!reader.load_expect({dir, "/", file}, want, source)) begin
          check(1'b0, reader.why);
          continue;
        end
        check(got.status == want.status && got.err_detail == want.err_detail, $sformatf(
              "%s vs %s: status %0d/%0h, oracle %0d/%0h",
              name,
              source,
              got.status,
              got.err_detail,
              want.status,
              want.err_detail
              ));
        if (want.status == ErrNone || want.status == ErrOutOverflow) begin
          bit same;
          check(got.rows_out == want.rows_out && got.rows_in == want.rows_in, $sformatf(
                "%s vs %s: rows in/out %0d/%0d, oracle %0d/%0d",
                name,
                source,
                got.rows_in,
                got.rows_out,
                want.rows_in,
                want.rows_out
                ));
          same = model.same_multiset(got, want, why);
          check(same, $sformatf("%s vs %s: %s", name, source, why));
          same = got.srt.size() == want.srt.size();
          foreach (got.srt[k]) if (k < want.srt.size() && got.srt[k] != want.srt[k]) same = 1'b0;
          check(same, $sformatf("%s vs %s: sort records differ", name, source));
        end
      end
      count++;
    end
    $fclose(fd);
    check(count >= 50, $sformatf("only %0d cases read", count));
    $display("%0d cases compared with both oracles", count);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("cases=%s", case_root));
    @(posedge clk);
    case (test_name)
      "ref_crc": test_crc();
      "ref_keynorm": test_keynorm();
      "ref_checks": test_checks();
      "ref_join_hand": test_join_hand();
      "ref_capacity": test_capacity();
      "ref_counters": test_counters();
      "ref_multiset": test_multiset();
      "ref_vectors": test_vectors();
      "ref_cases": test_cases();
      "ref_features": test_features();
      default: check(1'b0, {"unknown test '", test_name, "'"});
    endcase
    if (errors != 0 || checks == 0) begin
      $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
      $fatal(1, "test failed");
    end
    $display("%0d checks held", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
