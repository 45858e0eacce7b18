// Table descriptor checks at the top level, included in tb_qae_top

qae_ref_pkg::qae_ref_model table_check_model = new();

typedef tb_pred_t pred_list_t[$];

// Key column 0, u32 column 1, then a nullable i32 column 2 and a u16 column 3
function automatic qae_table wide_table(string name, int unsigned rows);
  qae_table  t;
  qae_column extra;
  t = key_table(name, rows, TypeU64, 4, 0);
  extra = new(TypeI32, 4, 1'b1);
  for (int unsigned r = 0; r < rows; r++)
    extra.push(128'($urandom) & 128'hFFFF_FFFF, $urandom_range(3, 0) == 0);
  t.cols.push_back(extra);
  extra = new(TypeU16, 2, 1'b0);
  for (int unsigned r = 0; r < rows; r++) extra.push(128'($urandom_range(65535, 0)));
  t.cols.push_back(extra);
  return t;
endfunction

function automatic tb_pred_t column_pred(int unsigned col, bit side,
                                        pred_op_e op = PredNotNull, bit [63:0] constant = '0);
  tb_pred_t pred;
  pred.col = col;
  pred.side = side;
  pred.op = op;
  pred.constant = constant;
  return pred;
endfunction

// Predicates as the engine finds them in memory
function automatic pred_list_t pred_block(qae_sub sub);
  pred_list_t list;
  for (int i = 0; i < int'(sub.desc.pred_count); i++) begin
    bit [63:0] word;
    word = mem.read64(sub.desc.pred_addr + 16 * longint'(i));
    list.push_back(column_pred(int'(word[3:0]), word[4], pred_op_e'(word[7:5]),
                               mem.read64(sub.desc.pred_addr + 16 * longint'(i) + 8)));
  end
  return list;
endfunction

// The model's checks 1 to 5 and its table descriptor checks, on the
// descriptor, predicate block and table descriptors in memory. The sort
// conditions at the end of check 6 are left to the model's run.
function automatic void model_checks(qae_sub sub, output bit [7:0] code, output bit [63:0] detail);
  pred_list_t preds;
  preds = pred_block(sub);
  table_check_model.check_desc(sub.desc, code, detail);
  if (code == ErrNone)
    table_check_model.check_table(sub.desc, fw.read_table_desc(sub.build_td), 1'b0, preds, code,
                                  detail);
  if (code == ErrNone && sub.desc.opcode != 4'(OpSort))
    table_check_model.check_table(sub.desc, fw.read_table_desc(sub.probe_td), 1'b1, preds, code,
                                  detail);
endfunction

// A failed check 6 reads the predicate block once and the probe table
// descriptor only after the build table passed. It reads no page, writes
// nothing, leaves every counter at zero and halts the queue.
task automatic expect_table_failure(qae_sub sub, bit [7:0] code, bit [63:0] detail, string what);
  if (!sub.done) qae_fail($sformatf("%s: no completion", what));
  if (sub.cpl.status != code || sub.cpl.err_detail != detail)
    qae_fail($sformatf(
             "%s: status %0d detail 0x%0x, the model says status %0d detail 0x%0x",
             what,
             sub.cpl.status,
             sub.cpl.err_detail,
             code,
             detail
             ));
  if (sub.cpl.rows_in != 0 || sub.cpl.rows_out != 0 || sub.cpl.parts_spilled != 0 ||
      sub.cpl.bytes_read != 0 || sub.cpl.bytes_written != 0)
    qae_fail($sformatf(
             "%s: counters in %0d out %0d parts %0d read %0d written %0d, expected zero",
             what,
             sub.cpl.rows_in,
             sub.cpl.rows_out,
             sub.cpl.parts_spilled,
             sub.cpl.bytes_read,
             sub.cpl.bytes_written
             ));

  if (sub.desc.pred_count != 0 && mem.lines_read(sub.desc.pred_addr, sub.desc.pred_addr + 64) != 1)
    qae_fail($sformatf("%s: predicate block read %0d times", what,
                       mem.lines_read(sub.desc.pred_addr, sub.desc.pred_addr + 64)));
  if (sub.probe_td != 0 && detail < 256 && mem.lines_read(sub.probe_td, sub.probe_td + 256) != 0)
    qae_fail($sformatf("%s: probe table descriptor read after the build table failed", what));

  // No page, at the stream addresses placed or written into the descriptors
  for (int side = 0; side < 2; side++) begin
    qae_table        t;
    table_desc_t     td;
    longint unsigned td_addr;
    t = (side == 0) ? sub.job.build : sub.job.probe;
    td_addr = (side == 0) ? sub.build_td : sub.probe_td;
    if (t == null) continue;
    td = fw.read_table_desc(td_addr);
    foreach (t.cols[c]) begin
      longint unsigned lo;
      lo = t.cols[c].stream_addr;
      if (mem.lines_read(lo, lo + t.cols[c].stream_bytes) != 0)
        qae_fail($sformatf("%s: %s column %0d page read", what, t.name, c));
      if (c < int'(td.num_cols) && mem.lines_read(td.col[c].addr, td.col[c].addr + td.col[c].bytes)
          != 0)
        qae_fail($sformatf("%s: %s column %0d read at its descriptor address", what, t.name, c));
    end
  end
  if (mem.lines_written(sub.out_base, sub.out_base + 64 * longint'(sub.out_lines)) != 0)
    qae_fail($sformatf("%s: output written", what));
  if (sub.scratch_lines != 0 &&
      mem.lines_written(sub.scratch_base, sub.scratch_base + 64 * longint'(sub.scratch_lines)) != 0)
    qae_fail($sformatf("%s: scratch written", what));

  expect_halted(sub.q, 1'b1, what);
  check_queue_regs(sub);
  expect_head(sub.q, fw.tail[sub.q], what);
  fw.clear_halt(sub.q);
  expect_halted(sub.q, 1'b0, {what, " after the clear"});
endtask

// One case: the job, its faults, and the outcome that the specification
// gives for it
task automatic table_case(int number, output qae_sub sub, output string name,
                          output bit [7:0] code, output bit [63:0] detail, output bit last);
  qae_job      job;
  table_desc_t td;
  code = ErrNone;
  detail = 0;
  last = 1'b0;
  name = "";

  job = join_job(OpJoinInner, wide_table("build", 8), wide_table("probe", 8));
  case (number)
    0: job.pred = '{column_pred(5, 0)};
    1: job.pred = '{column_pred(2, 0), column_pred(4, 1)};
    2: begin
      job.fmt = 1;
      job.payload_en = 1'b1;
      job.payload_col = 6;
      job.pred = '{column_pred(4, 0)};
    end
    3: job.pred = '{column_pred(0, 0), column_pred(7, 0), column_pred(5, 0)};
    4, 6, 9, 10: job.pred = '{column_pred(3, 0)};
    5: begin
      job.probe = key_table("probe", 8, TypeU64, 4, 0);
      job.pred = '{column_pred(3, 0, PredLe, 64'd40000)};
    end
    7: job.pred = '{column_pred(2, 1)};
    8: job.pred = '{column_pred(1, 0), column_pred(3, 0), column_pred(2, 0)};
    11: job.pred = '{column_pred(3, 1, PredLe, 64'd50000)};
    12, 15: begin
      job.fmt = 1;
      job.payload_en = 1'b1;
      job.payload_col = 2;
    end
    13: begin
      job.payload_en = 1'b1;
      job.payload_col = 2;
    end
    14: begin
      job.fmt = 1;
      job.payload_en = 1'b1;
      job.payload_col = 2;
      job.pred = '{column_pred(3, 0)};
    end
    16: begin
      job.fmt = 1;
      job.payload_en = 1'b0;
      job.payload_col = 12;
    end
    17: begin
      job.fmt = 1;
      job.payload_en = 1'b0;
      job.payload_col = 2;
    end
    18, 22: begin
      job.fmt = 1;
      job.payload_en = 1'b1;
      job.payload_col = (number == 18) ? 1 : 2;
    end
    24, 25, 26: begin
      job = join_job(OpSort, wide_table("input", 8), null);
      if (number == 24) job.pred = '{column_pred(3, 0)};
      if (number == 25) begin
        job.payload_en  = 1'b1;
        job.payload_col = 1;
      end
    end
    default: ;
  endcase
  sub = fw.prepare(job);

  case (number)
    // Predicate column beyond the count
    0: begin
      name = "build predicate column 5 of 4";
      code = ErrTableDesc;
      detail = 5;
    end
    1: begin
      name = "probe predicate column 4 of 4";
      code = ErrTableDesc;
      detail = 256 + 4;
    end
    2: begin
      name = "payload column 6 before predicate column 4";
      code = ErrTableDesc;
      detail = 6;
    end
    3: begin
      name = "predicate columns 7 and 5 in predicate order";
      code = ErrTableDesc;
      detail = 7;
    end
    4: begin
      name = "predicate column 3 of 3 before stream address";
      td = fw.read_table_desc(sub.build_td);
      td.num_cols = 3;
      td.col[0].addr += 8;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 3;
    end
    5: name = "build predicate on a column the probe table lacks";

    // Predicate column of an invalid type
    6: begin
      name = "build predicate column of type 11";
      td = fw.read_table_desc(sub.build_td);
      td.col[3].col_type = 4'd11;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 3;
    end
    7: begin
      name = "probe predicate column of type 15";
      td = fw.read_table_desc(sub.probe_td);
      td.col[2].col_type = 4'd15;
      fw.write_table_desc(sub.probe_td, td);
      code = ErrTableDesc;
      detail = 256 + 2;
    end
    8: begin
      name = "first predicate of an invalid type";
      td = fw.read_table_desc(sub.build_td);
      td.col[2].col_type = 4'd12;
      td.col[3].col_type = 4'd10;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 3;
    end
    9: begin
      name = "predicate type before key type";
      td = fw.read_table_desc(sub.build_td);
      td.col[3].col_type = 4'd13;
      td.col[0].col_type = 4'(TypeI64);
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 3;
    end
    10: begin
      name = "row count before predicate type";
      td = fw.read_table_desc(sub.build_td);
      td.col[3].col_type = 4'd10;
      td.col[1].rows += 1;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 1;
    end
    11: begin
      name = "type 14 on a column that only the other side's predicate names";
      td = fw.read_table_desc(sub.build_td);
      td.col[3].col_type = 4'd14;
      fw.write_table_desc(sub.build_td, td);
    end

    // Payload column of an invalid type
    12: begin
      name = "payload column of type 10";
      td = fw.read_table_desc(sub.build_td);
      td.col[2].col_type = 4'd10;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 2;
    end
    13: begin
      name = "payload column of type 15 in format 0";
      td = fw.read_table_desc(sub.build_td);
      td.col[2].col_type = 4'd15;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 2;
    end
    14: begin
      name = "payload type before predicate type";
      td = fw.read_table_desc(sub.build_td);
      td.col[2].col_type = 4'd10;
      td.col[3].col_type = 4'd11;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 2;
    end
    15: begin
      name = "payload type before key type";
      td = fw.read_table_desc(sub.build_td);
      td.col[2].col_type = 4'd12;
      td.col[0].col_type = 4'(TypeI8);
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 2;
    end
    16: name = "payload_en clear with payload column 12 of 4";
    17: begin
      name = "payload_en clear with a payload column of type 13";
      td = fw.read_table_desc(sub.build_td);
      td.col[2].col_type = 4'd13;
      fw.write_table_desc(sub.build_td, td);
    end
    18: begin
      name = "probe column of type 11 at the payload index";
      td = fw.read_table_desc(sub.probe_td);
      td.col[1].col_type = 4'd11;
      fw.write_table_desc(sub.probe_td, td);
    end

    // Stream address, then row count
    19: begin
      name = "row count of column 0, stream address of column 2";
      td = fw.read_table_desc(sub.build_td);
      td.col[0].rows += 1;
      td.col[2].addr += 16;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 2;
    end
    20: begin
      name = "stream address of column 0, row count of column 2";
      td = fw.read_table_desc(sub.build_td);
      td.col[0].addr += 8;
      td.col[2].rows -= 1;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 0;
    end
    21: begin
      name = "probe row count of column 1, stream address of column 3";
      td = fw.read_table_desc(sub.probe_td);
      td.col[1].rows += 3;
      td.col[3].addr += 32;
      fw.write_table_desc(sub.probe_td, td);
      code = ErrTableDesc;
      detail = 256 + 3;
    end
    22: begin
      name = "row count before payload type";
      td = fw.read_table_desc(sub.build_td);
      td.col[1].rows += 3;
      td.col[2].col_type = 4'd10;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 1;
    end
    23: begin
      name = "faulty entry past the column count";
      td = fw.read_table_desc(sub.build_td);
      td.col[4].addr = td.col[3].addr + 4;
      td.col[4].col_type = 4'd15;
      td.col[4].rows = td.rows + 5;
      td.col[4].bytes = td.col[3].bytes;
      fw.write_table_desc(sub.build_td, td);
    end

    // Sort input table
    24: begin
      name = "sort predicate column of type 12";
      td = fw.read_table_desc(sub.build_td);
      td.col[3].col_type = 4'd12;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 3;
    end
    25: begin
      name = "sort payload column of type 11";
      td = fw.read_table_desc(sub.build_td);
      td.col[1].col_type = 4'd11;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 1;
    end
    26: begin
      name = "sort row count of column 0, stream address of column 1";
      td = fw.read_table_desc(sub.build_td);
      td.col[0].rows -= 1;
      td.col[1].addr += 8;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 1;
      last = 1'b1;
    end
    default: qae_fail($sformatf("table case %0d", number));
  endcase
endtask

task automatic sys_desc_check6();
  table_check_model.sort_built = 1'b1;
  table_check_model.topk_built = 1'b1;
  fw.init();
  for (int number = 0;; number++) begin
    qae_sub    sub;
    string     name;
    string     what;
    bit [ 7:0] code;
    bit [63:0] detail;
    bit [ 7:0] model_code;
    bit [63:0] model_detail;
    bit        last;
    int        q;
    int        ring_index;

    table_case(number, sub, name, code, detail, last);
    what = $sformatf("case %0d (%s)", number, name);

    // The model must give the specification's outcome before it judges the engine
    model_checks(sub, model_code, model_detail);
    if (model_code != code || model_detail != detail)
      qae_fail($sformatf(
               "%s: the model says status %0d detail 0x%0x, the specification %0d 0x%0x",
               what,
               model_code,
               model_detail,
               code,
               detail
               ));

    q = number % NumQueues;
    $display("[%0d] table check %s on queue %0d", mem.cycle, what, q);
    fw.place(q, sub, ring_index);
    fw.wait_sub(sub);
    if (code == ErrNone) check_ok(sub, table_check_model.run(sub.job));
    else expect_table_failure(sub, code, detail, what);
    if (last) break;
  end
endtask

task automatic run_check_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "sys_desc_check6": if (TestGroups[4]) sys_desc_check6(); else known = 1'b0;
    default:           known = 1'b0;
  endcase
endtask
