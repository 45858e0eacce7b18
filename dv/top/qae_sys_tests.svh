// System tests of the command path, included in tb_qae_top
// Ring indices returned by the firmware model are not needed everywhere.
/* verilator lint_off UNUSEDSIGNAL */

// ---------------------------------------------------------------------------
// Tables, jobs and the expected outcome of a join
// ---------------------------------------------------------------------------

// Key column 0 and a u32 payload column 1. Signed keys are spread around zero.
function automatic qae_table key_table(string name, int unsigned rows, col_type_e key_type,
                                       int unsigned key_range, int null_pct,
                                       int unsigned width = 8);
  qae_table    t;
  qae_column   key;
  qae_column   payload;
  int unsigned bits;
  t = new(name);
  key = new(key_type, width, null_pct > 0);
  payload = new(TypeU32, 4, 1'b0);
  bits = qae_page_enc::width_bits(key_type, width);
  for (int unsigned r = 0; r < rows; r++) begin
    bit [127:0] v;
    v = 128'($urandom_range(key_range - 1, 0));
    if (qae_ref_pkg::type_is_signed(key_type)) v = v - 128'(key_range / 2);
    key.push(v & qae_page_enc::mask(bits), $urandom_range(99, 0) < null_pct);
    payload.push(128'($urandom));
  end
  t.cols.push_back(key);
  t.cols.push_back(payload);
  return t;
endfunction

function automatic qae_job join_job(opcode_e op, qae_table build, qae_table probe,
                                    int unsigned fmt = 0);
  qae_job job;
  job = new();
  job.op = op;
  job.fmt = fmt;
  job.build = build;
  job.probe = probe;
  job.key_cols = 1;
  job.build_key_col[0] = 0;
  job.probe_key_col[0] = 0;
  job.key_type[0] = build.cols[0].col_type;
  job.key_width[0] = build.cols[0].width;
  job.payload_en = fmt == 1;
  job.payload_col = 1;
  return job;
endfunction

function automatic qae_job small_job(int unsigned build_rows = 8, int unsigned probe_rows = 8,
                                     int unsigned key_range = 6);
  return join_job(
      OpJoinInner,
      key_table(
          "build", build_rows, TypeU64, key_range, 0
      ),
      key_table(
          "probe", probe_rows, TypeU64, key_range, 0)
  );
endfunction

function automatic bit key_null(qae_job job, bit probe_side, int unsigned row);
  qae_table t;
  t = probe_side ? job.probe : job.build;
  for (int k = 0; k < int'(job.key_cols); k++)
  if (t.cols[probe_side?job.probe_key_col[k] : job.build_key_col[k]].is_null[row]) return 1'b1;
  return 1'b0;
endfunction

// Integer and bytes keys compare by their raw bits
function automatic bit keys_equal(qae_job job, int unsigned probe_row, int unsigned build_row);
  if (key_null(job, 1'b1, probe_row) || key_null(job, 1'b0, build_row)) return 1'b0;
  for (int k = 0; k < int'(job.key_cols); k++)
  if (job.probe.cols[job.probe_key_col[k]].value[probe_row] !=
        job.build.cols[job.build_key_col[k]].value[build_row])
    return 1'b0;
  return 1'b1;
endfunction

function automatic longint unsigned stream_lines_bytes(qae_table t, int unsigned cols[$]);
  longint unsigned total;
  int unsigned     seen  [int unsigned];
  total = 0;
  foreach (cols[i]) begin
    if (seen.exists(cols[i])) continue;
    seen[cols[i]] = 1;
    total += 64 * ((longint'(t.cols[cols[i]].stream_bytes) + 63) / 64);
  end
  return total;
endfunction

function automatic tb_res_t record(qae_job job, bit [31:0] probe_row, bit [31:0] build_row);
  tb_res_t r;
  r.probe_row = probe_row;
  r.build_row = build_row;
  r.payload   = '0;
  if (job.op inside {OpJoinSemi, OpJoinAnti, OpJoinNotIn}) r.build_row = NullRowId;
  else if (job.fmt == 1 && build_row != NullRowId && job.payload_en &&
           !job.build.cols[job.payload_col].is_null[build_row])
    r.payload = 64'(job.build.cols[job.payload_col].value[build_row]);
  return r;
endfunction

// Expected outcome by the relational definition, row pair by row pair. It
// needs the stream lengths, so it runs after the job was prepared.
function automatic qae_result expect_join(qae_job job);
  qae_result   res;
  int unsigned build_rows;
  int unsigned probe_rows;
  bit          build_hit  [$];
  bit          build_null;
  bit          probe_read;
  int unsigned build_cols [$];
  int unsigned probe_cols [$];

  res = new();
  build_rows = job.build.rows();
  probe_rows = job.probe.rows();
  build_null = 1'b0;
  for (int unsigned b = 0; b < build_rows; b++) begin
    build_hit.push_back(1'b0);
    if (key_null(job, 1'b0, b)) build_null = 1'b1;
  end
  probe_read = !(job.op == OpJoinNotIn && build_null);

  if (probe_read) begin
    for (int unsigned p = 0; p < probe_rows; p++) begin
      bit matched;
      matched = 1'b0;
      for (int unsigned b = 0; b < build_rows; b++) begin
        if (!keys_equal(job, p, b)) continue;
        matched = 1'b1;
        build_hit[b] = 1'b1;
        if (job.op inside {OpJoinInner, OpJoinLeftOuter, OpJoinRightOuter, OpJoinFullOuter})
          res.rec.push_back(record(job, p, b));
      end
      case (job.op)
        OpJoinLeftOuter, OpJoinFullOuter:
        if (!matched) res.rec.push_back(record(job, p, NullRowId));
        OpJoinSemi: if (matched) res.rec.push_back(record(job, p, NullRowId));
        OpJoinAnti: if (!matched) res.rec.push_back(record(job, p, NullRowId));
        OpJoinNotIn:
        if (build_rows == 0 || (!matched && !key_null(job, 1'b1, p)))
          res.rec.push_back(record(job, p, NullRowId));
        default: ;
      endcase
    end
  end
  if (job.op inside {OpJoinRightOuter, OpJoinFullOuter})
    for (int unsigned b = 0; b < build_rows; b++)
    if (!build_hit[b]) res.rec.push_back(record(job, NullRowId, b));

  for (int k = 0; k < int'(job.key_cols); k++) begin
    build_cols.push_back(job.build_key_col[k]);
    probe_cols.push_back(job.probe_key_col[k]);
  end
  if (job.payload_en) build_cols.push_back(job.payload_col);
  res.rows_in = build_rows + (probe_read ? probe_rows : 0);
  res.bytes_read = stream_lines_bytes(job.build, build_cols) +
      (probe_read ? stream_lines_bytes(job.probe, probe_cols) : 0);
  res.rows_out = res.rec.size();
  res.bytes_written = res.rows_out * record_bytes(job.op, job.fmt);
  return res;
endfunction

function automatic string res_text(tb_res_t r);
  return $sformatf("(probe %0d, build %0d, payload 0x%0x)", $signed(r.probe_row),
                   $signed(r.build_row), r.payload);
endfunction

function automatic void compare_records(string what, qae_result got, qae_result want);
  bit [127:0] a[$];
  bit [127:0] b[$];
  foreach (got.rec[i]) a.push_back(got.rec[i]);
  foreach (want.rec[i]) b.push_back(want.rec[i]);
  a.sort();
  b.sort();
  if (a.size() != b.size())
    qae_fail($sformatf("%s: %0d records, expected %0d", what, a.size(), b.size()));
  foreach (a[i])
  if (a[i] != b[i])
    qae_fail($sformatf(
             "%s: record %s where %s was expected (sorted position %0d)",
             what,
             res_text(
                 tb_res_t'(a[i])
             ),
             res_text(
                 tb_res_t'(b[i])
             ),
             i
             ));
endfunction

// Completion of a successful job against the expectation
task automatic check_ok(qae_sub sub, qae_result want, bit check_regs = 1'b1);
  qae_result got;
  string     what;
  what = $sformatf("queue %0d index %0d tag 0x%0x", sub.q, sub.idx, sub.desc.tag);
  if (!sub.done) qae_fail($sformatf("%s: no completion", what));
  if (sub.cpl.status != ErrNone)
    qae_fail($sformatf(
             "%s: status %0d detail 0x%0x, expected OK", what, sub.cpl.status, sub.cpl.err_detail));
  if (sub.cpl.err_detail != 0)
    qae_fail($sformatf("%s: detail 0x%0x on OK", what, sub.cpl.err_detail));
  if (sub.cpl.rows_in != want.rows_in)
    qae_fail($sformatf("%s: rows_in %0d, expected %0d", what, sub.cpl.rows_in, want.rows_in));
  if (sub.cpl.rows_out != want.rows_out)
    qae_fail($sformatf("%s: rows_out %0d, expected %0d", what, sub.cpl.rows_out, want.rows_out));
  if (sub.cpl.bytes_read != want.bytes_read)
    qae_fail($sformatf("%s: bytes_read %0d, expected %0d", what, sub.cpl.bytes_read, want.bytes_read
             ));
  if (sub.cpl.bytes_written != want.bytes_written)
    qae_fail($sformatf(
             "%s: bytes_written %0d, expected %0d", what, sub.cpl.bytes_written, want.bytes_written
             ));
  if (sub.cpl.parts_spilled != 0)
    qae_fail($sformatf("%s: parts_spilled %0d", what, sub.cpl.parts_spilled));
  got = new();
  fw.read_records(sub, sub.cpl.rows_out, got);
  fw.check_writes(sub, sub.cpl.rows_out);
  compare_records(what, got, want);
  if (check_regs) check_queue_regs(sub);
endtask

// The per-queue status registers hold the values of the queue's last
// completion
task automatic check_queue_regs(qae_sub sub);
  qae_result st;
  bit [31:0] value;
  fw.status(sub.q, st);
  if (st.status != sub.cpl.status || st.err_detail != sub.cpl.err_detail ||
      st.rows_in != sub.cpl.rows_in || st.rows_out != sub.cpl.rows_out ||
      st.bytes_read != sub.cpl.bytes_read || st.bytes_written != sub.cpl.bytes_written)
    qae_fail($sformatf(
             "queue %0d registers (status %0d detail 0x%0x in %0d out %0d rd %0d wr %0d) differ from its completion",
             sub.q,
             st.status,
             st.err_detail,
             st.rows_in,
             st.rows_out,
             st.bytes_read,
             st.bytes_written
             ));
  fw.reg_read(fw.queue_reg(sub.q, QRegTag), value);
  if (value != sub.cpl.tag)
    qae_fail($sformatf("queue %0d TAG 0x%0x, expected 0x%0x", sub.q, value, sub.cpl.tag));
  fw.reg_read(fw.queue_reg(sub.q, QRegParts), value);
  if (value != sub.cpl.parts_spilled) qae_fail($sformatf("queue %0d PARTS %0d", sub.q, value));
endtask

task automatic check_error(qae_sub sub, int unsigned code, bit [63:0] detail, string what);
  if (!sub.done) qae_fail($sformatf("%s: no completion", what));
  if (sub.cpl.status != code || sub.cpl.err_detail != detail)
    qae_fail($sformatf(
             "%s: status %0d detail 0x%0x, expected status %0d detail 0x%0x",
             what,
             sub.cpl.status,
             sub.cpl.err_detail,
             code,
             detail
             ));
endtask

// QSTATUS bits: [0] halted, [1] running, [2] enabled
task automatic read_qstatus(int q, output bit [31:0] value);
  fw.reg_read(fw.queue_reg(q, QRegStatus), value);
endtask

task automatic expect_halted(int q, bit halted, string what);
  bit [31:0] value;
  read_qstatus(q, value);
  if (value[0] != halted) qae_fail($sformatf("%s: queue %0d halted bit %0d", what, q, value[0]));
endtask

task automatic expect_reg(int unsigned addr, bit [31:0] want, string what, bit [31:0] mask = '1);
  bit [31:0] value;
  fw.reg_read(addr, value);
  if ((value & mask) != (want & mask))
    qae_fail(
        $sformatf(
        "%s: register 0x%03x reads 0x%08x, expected 0x%08x", what, addr, value & mask, want & mask
        ));
endtask

task automatic expect_head(int q, int unsigned want, string what);
  expect_reg(fw.queue_reg(q, QRegHead), want, what, 32'hFFFF);
endtask

typedef qae_sub sub_list_t[$];

function automatic sub_list_t only(qae_sub sub);
  sub_list_t list;
  list.push_back(sub);
  return list;
endfunction

function automatic sub_list_t none();
  sub_list_t list;
  return list;
endfunction

task automatic wait_all(qae_sub subs[$], input int limit = 2_000_000);
  foreach (subs[i]) fw.wait_sub(subs[i], limit);
endtask

// Keeps reading the completion ring for a while and checks that the given
// submissions stay without a completion
task automatic expect_quiet(qae_sub subs[$], int unsigned cycles, string what);
  repeat (cycles / 200) begin
    fw.wait_cycles(200);
    fw.drain();
  end
  foreach (subs[i])
    if (subs[i].done)
      qae_fail($sformatf(
               "%s: queue %0d index %0d completed (status %0d)",
               what,
               subs[i].q,
               subs[i].idx,
               subs[i].cpl.status
               ));
endtask

task automatic wait_watch(int watch, int unsigned limit, string what, bit data = 1'b0);
  longint unsigned start;
  start = mem.cycle;
  while (data ? !mem.watches[watch].data_seen : !mem.watches[watch].hit) begin
    if (mem.cycle - start > limit) qae_fail($sformatf("%s: traffic never seen", what));
    @(posedge clk);
  end
endtask

// Address and response of the first injected error in [lo, hi)
function automatic bit [63:0] hit_detail(longint unsigned lo, longint unsigned hi, bit is_write,
                                         output bit found);
  found = 1'b0;
  foreach (mem.err_hits[i]) begin
    if (mem.err_hits[i].is_write == is_write && mem.err_hits[i].addr + 256 > lo &&
        mem.err_hits[i].addr < hi) begin
      found = 1'b1;
      return {14'd0, mem.err_hits[i].resp, mem.err_hits[i].addr[47:0]};
    end
  end
  return '0;
endfunction

// A read error detail names one of the bursts that failed
function automatic void check_read_error(qae_sub sub, longint unsigned lo, longint unsigned hi,
                                         string what);
  bit ok;
  if (sub.cpl.status != ErrReadResp)
    qae_fail($sformatf(
             "%s: status %0d detail 0x%0x, expected ERR_READ_RESP",
             what,
             sub.cpl.status,
             sub.cpl.err_detail
             ));
  ok = 1'b0;
  foreach (mem.err_hits[i]) begin
    if (!mem.err_hits[i].is_write && mem.err_hits[i].addr < hi && mem.err_hits[i].addr + 256 > lo &&
        sub.cpl.err_detail == {14'd0, mem.err_hits[i].resp, mem.err_hits[i].addr[47:0]})
      ok = 1'b1;
  end
  if (!ok) qae_fail($sformatf("%s: detail 0x%0x names no failed burst", what, sub.cpl.err_detail));
endfunction

task automatic set_weight(int q, int unsigned weight);
  fw.reg_write(fw.queue_reg(q, QRegWeight), weight);
endtask

task automatic engine_enable(bit on);
  fw.reg_write(RegCtrl, {31'd0, on});
endtask

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------

task automatic sys_regs();
  bit [31:0] config_value;
  bit [31:0] value;
  int unsigned unmapped[$];
  int unsigned read_only[$];
  int unsigned same_cycle;

  // Reset values
  config_value = {EngineVersion, 4'(NumQueues - 1), 3'd0, Reduced, 3'd0, 5'(EntryIdxW)};
  expect_reg(RegId, EngineId, "ID");
  expect_reg(RegConfig, config_value, "CONFIG");
  begin
    int unsigned zero_regs[$];
    zero_regs = '{
        RegCtrl,
        RegStatus,
        RegIrqEnable,
        RegIrqStatus,
        RegCplBaseLo,
        RegCplBaseHi,
        RegCplSize,
        RegCplTail,
        RegCplHead,
        RegFaultStatus,
        RegFaultTag
    };
    foreach (zero_regs[i]) expect_reg(zero_regs[i], 0, "reset value");
  end
  for (int q = 0; q < NumQueues; q++) begin
    int unsigned offsets[$];
    offsets = '{
        QRegBaseLo,
        QRegBaseHi,
        QRegSize,
        QRegTail,
        QRegHead,
        QRegCtrl,
        QRegStatus,
        QRegErrLo,
        QRegErrHi,
        QRegTag,
        QRegRowsInLo,
        QRegRowsInHi,
        QRegRowsOutLo,
        QRegRowsOutHi,
        QRegParts,
        QRegBytesRdLo,
        QRegBytesRdHi,
        QRegBytesWrLo,
        QRegBytesWrHi
    };
    foreach (offsets[i])
    expect_reg(fw.queue_reg(q, 7'(offsets[i])), 0, $sformatf("queue %0d reset", q));
    expect_reg(fw.queue_reg(q, QRegWeight), 1, $sformatf("queue %0d WEIGHT reset", q));
  end
  if (irq !== 1'b0) qae_fail("irq_o not low after reset");

  // Read-only registers ignore writes
  read_only = '{RegId, RegConfig, RegStatus, RegIrqStatus, RegCplTail, RegFaultStatus, RegFaultTag};
  for (int q = 0; q < NumQueues; q += 3) begin
    int unsigned offsets[$];
    offsets = '{
        QRegHead,
        QRegStatus,
        QRegErrLo,
        QRegErrHi,
        QRegTag,
        QRegRowsInLo,
        QRegRowsInHi,
        QRegRowsOutLo,
        QRegRowsOutHi,
        QRegParts,
        QRegBytesRdLo,
        QRegBytesRdHi,
        QRegBytesWrLo,
        QRegBytesWrHi
    };
    foreach (offsets[i]) read_only.push_back(fw.queue_reg(q, 7'(offsets[i])));
  end
  foreach (read_only[i]) fw.reg_write(read_only[i], 32'hFFFF_FFFF);
  expect_reg(RegId, EngineId, "ID after write");
  expect_reg(RegConfig, config_value, "CONFIG after write");
  for (int i = 2; i < read_only.size(); i++) expect_reg(read_only[i], 0, "read-only after write");
  if (irq !== 1'b0) qae_fail("irq_o raised by writes to read-only registers");

  // Unmapped addresses read zero and ignore writes
  unmapped = '{
      12'h018,
      12'h01C,
      12'h034,
      12'h03C,
      12'h04C,
      12'h07C,
      12'h0FC,
      12'h500,
      12'h7F0,
      12'hFFC
  };
  for (int q = 0; q < NumQueues; q += 5) begin
    unmapped.push_back(fw.queue_reg(q, 7'h2C));
    unmapped.push_back(fw.queue_reg(q, 7'h44));
    unmapped.push_back(fw.queue_reg(q, 7'h58));
    unmapped.push_back(fw.queue_reg(q, 7'h7C));
  end
  foreach (unmapped[i]) fw.reg_write(unmapped[i], 32'hFFFF_FFFF);
  foreach (unmapped[i]) expect_reg(unmapped[i], 0, "unmapped");

  // Address bits [1:0] are ignored
  for (int unsigned low = 1; low < 4; low++)
    expect_reg(RegId + low, EngineId, "ID at an unaligned address");
  fw.reg_write(RegIrqEnable + 2, 32'h1);
  expect_reg(RegIrqEnable, 32'h1, "IRQ_ENABLE written at offset 2", 32'h3);

  // A write without every strobe set is ignored
  begin
    bit [3:0] strobes[$];
    strobes = '{4'b0000, 4'b0001, 4'b1110, 4'b0111, 4'b1000};
    foreach (strobes[i]) fw.reg_write(RegIrqEnable, 32'h2, strobes[i]);
    expect_reg(RegIrqEnable, 32'h1, "IRQ_ENABLE after partial strobes", 32'h3);
    foreach (strobes[i]) fw.reg_write(RegCplBaseLo, 32'h0000_1240, strobes[i]);
    expect_reg(RegCplBaseLo, 0, "CPL_BASE_LO after partial strobes");
  end
  fw.reg_write(RegIrqEnable, 32'h0);

  // Read-write fields
  fw.reg_write(RegCplBaseLo, 32'hFFFF_FFFF);
  expect_reg(RegCplBaseLo, 32'hFFFF_FFC0, "CPL_BASE_LO");
  fw.reg_write(RegCplBaseHi, 32'h0000_BEEF);
  expect_reg(RegCplBaseHi, 32'h0000_BEEF, "CPL_BASE_HI", 32'hFFFF);
  begin
    int unsigned sizes[$];
    sizes = '{1, 16, 7};
    foreach (sizes[i]) begin
      fw.reg_write(RegCplSize, sizes[i]);
      expect_reg(RegCplSize, sizes[i], "CPL_SIZE", 32'h1F);
    end
  end
  fw.reg_write(RegCplSize, 0);
  expect_reg(RegCplSize, 7, "CPL_SIZE after writing 0", 32'h1F);
  fw.reg_write(RegCplSize, 17);
  expect_reg(RegCplSize, 7, "CPL_SIZE after writing 17", 32'h1F);
  fw.reg_write(RegCplHead, 5);
  expect_reg(RegCplHead, 5, "CPL_HEAD", 32'hFFFF);
  expect_reg(RegIrqStatus, 1, "IRQ_STATUS with CPL_HEAD apart from CPL_TAIL", 32'h3);
  fw.reg_write(RegIrqEnable, 32'h1);
  fw.wait_cycles(4);
  if (irq !== 1'b1)
    qae_fail("irq_o low while CPL_HEAD differs from CPL_TAIL and IRQ_ENABLE[0] is set");
  fw.reg_write(RegCplSize, 6);
  expect_reg(RegCplHead, 0, "CPL_HEAD after a CPL_SIZE write", 32'hFFFF);
  expect_reg(RegCplTail, 0, "CPL_TAIL after a CPL_SIZE write", 32'hFFFF);
  fw.wait_cycles(4);
  if (irq !== 1'b0) qae_fail("irq_o high with an empty completion ring");
  fw.reg_write(RegIrqEnable, 32'h0);

  // Ring registers are locked while the engine is enabled
  fw.reg_write(RegCplBaseLo, 32'h0001_0000);
  engine_enable(1'b1);
  expect_reg(RegCtrl, 1, "CTRL", 32'h1);
  expect_reg(RegStatus, 32'h20, "STATUS with the engine enabled", 32'h3F);
  fw.reg_write(RegCplBaseLo, 32'h0002_0000);
  fw.reg_write(RegCplBaseHi, 32'h0000_0001);
  fw.reg_write(RegCplSize, 3);
  expect_reg(RegCplBaseLo, 32'h0001_0000, "CPL_BASE_LO written while enabled");
  expect_reg(RegCplBaseHi, 32'h0000_BEEF, "CPL_BASE_HI written while enabled", 32'hFFFF);
  expect_reg(RegCplSize, 6, "CPL_SIZE written while enabled", 32'h1F);
  engine_enable(1'b0);
  expect_reg(RegStatus, 0, "STATUS with the engine disabled", 32'h3F);

  // Queue registers, with the engine disabled so nothing is fetched
  for (int q = 0; q < NumQueues; q++) begin
    string what;
    what = $sformatf("queue %0d", q);
    fw.reg_write(fw.queue_reg(q, QRegBaseLo), 32'hFFFF_FFFF);
    expect_reg(fw.queue_reg(q, QRegBaseLo), 32'hFFFF_FFC0, {what, " BASE_LO"});
    fw.reg_write(fw.queue_reg(q, QRegBaseHi), 32'h1230 + q);
    expect_reg(fw.queue_reg(q, QRegBaseHi), 32'h1230 + q, {what, " BASE_HI"}, 32'hFFFF);
    fw.reg_write(fw.queue_reg(q, QRegSize), 3);
    expect_reg(fw.queue_reg(q, QRegSize), 3, {what, " SIZE"}, 32'h1F);
    fw.reg_write(fw.queue_reg(q, QRegSize), 0);
    fw.reg_write(fw.queue_reg(q, QRegSize), 20);
    expect_reg(fw.queue_reg(q, QRegSize), 3, {what, " SIZE after 0 and 20"}, 32'h1F);
    fw.reg_write(fw.queue_reg(q, QRegTail), 5);
    expect_reg(fw.queue_reg(q, QRegTail), 5, {what, " TAIL"}, 32'hFFFF);
    fw.reg_write(fw.queue_reg(q, QRegSize), 3);
    expect_reg(fw.queue_reg(q, QRegTail), 0, {what, " TAIL after a SIZE write"}, 32'hFFFF);
    expect_reg(fw.queue_reg(q, QRegHead), 0, {what, " HEAD after a SIZE write"}, 32'hFFFF);
    fw.reg_write(fw.queue_reg(q, QRegWeight), 32'h0000_0055 + q);
    expect_reg(fw.queue_reg(q, QRegWeight), 32'h55 + q, {what, " WEIGHT"}, 32'hFF);
    fw.reg_write(fw.queue_reg(q, QRegCtrl), 32'h7);
    expect_reg(fw.queue_reg(q, QRegCtrl), 32'h1, {what, " CTRL reads back enable only"}, 32'h7);
    expect_reg(fw.queue_reg(q, QRegStatus), 32'h4, {what, " QSTATUS enabled, idle, not halted"},
               32'hFFFF);
    fw.reg_write(fw.queue_reg(q, QRegBaseLo), 32'h0000_4000);
    fw.reg_write(fw.queue_reg(q, QRegSize), 5);
    expect_reg(fw.queue_reg(q, QRegBaseLo), 32'hFFFF_FFC0, {what, " BASE_LO written while enabled"
               });
    expect_reg(fw.queue_reg(q, QRegSize), 3, {what, " SIZE written while enabled"}, 32'h1F);
    fw.reg_write(fw.queue_reg(q, QRegCtrl), 32'h0);
    expect_reg(fw.queue_reg(q, QRegStatus), 32'h0, {what, " QSTATUS disabled"}, 32'hFFFF);
    fw.reg_write(fw.queue_reg(q, QRegWeight), 32'h1);
  end
  if (irq !== 1'b0) qae_fail("irq_o raised by queue register writes");

  // A read and a write accepted together: the read sees the old value
  same_cycle = 0;
  u_axil.skew_max = 0;
  for (int i = 0; i < 40; i++) begin
    bit              [31:0] old_value;
    bit              [31:0] new_value;
    bit              [31:0] seen;
    bit                     read_ok;
    bit                     write_ok;
    longint unsigned        write_cycle;
    old_value = 32'h40 * (i % 2);
    new_value = 32'h40 * ((i + 1) % 2);
    fw.reg_write(RegCplBaseLo, old_value);
    fork
      u_axil.write(RegCplBaseLo, new_value, 4'hF, write_ok);
      u_axil.read(RegCplBaseLo, seen, read_ok);
    join
    if (!read_ok || !write_ok) qae_fail("simultaneous register access failed");
    write_cycle = (u_axil.aw_accept_cycle > u_axil.w_accept_cycle) ? u_axil.aw_accept_cycle :
                  u_axil.w_accept_cycle;
    if (u_axil.ar_accept_cycle <= write_cycle && seen != old_value)
      qae_fail($sformatf(
               "read accepted in cycle %0d with the write in %0d returned 0x%0x, expected 0x%0x",
               u_axil.ar_accept_cycle,
               write_cycle,
               seen,
               old_value
               ));
    if (seen != old_value && seen != new_value)
      qae_fail($sformatf("simultaneous read returned 0x%0x", seen));
    if (u_axil.ar_accept_cycle == write_cycle) same_cycle++;
    expect_reg(RegCplBaseLo, new_value, "after simultaneous access");
  end
  u_axil.skew_max = 3;
  $display("sys_regs: %0d reads accepted in the cycle of a write", same_cycle);
endtask

// ---------------------------------------------------------------------------
// Inner join end to end
// ---------------------------------------------------------------------------

task automatic sys_join();
  qae_job    jobs       [$];
  qae_sub    subs       [$];
  qae_result want       [$];
  int        ring_index;

  fw.init();

  // u64 keys with nulls, 8-byte results
  jobs.push_back(
      join_job(
      OpJoinInner, key_table("b0", 40, TypeU64, 16, 10), key_table("p0", 60, TypeU64, 20, 10)));
  // i32 keys over several pages, payload results, forced block modes
  jobs.push_back(join_job(
                 OpJoinInner,
                 key_table(
                     "b1", 100, TypeI32, 40, 5, 4
                 ),
                 key_table(
                     "p1", 150, TypeI32, 50, 5, 4
                 ),
                 1
                 ));
  jobs[1].page_rows = 16;
  jobs[1].enc_mode  = 2;
  // two key columns, u16 and three-byte bytes
  begin
    qae_job    job;
    qae_table  build;
    qae_table  probe;
    qae_column second;
    build  = key_table("b2", 64, TypeU16, 4, 0, 2);
    probe  = key_table("p2", 64, TypeU16, 4, 0, 2);
    second = new(TypeBytes, 3, 1'b1);
    for (int r = 0; r < 64; r++)
    second.push(128'($urandom_range(3, 0)) << 8, $urandom_range(9, 0) == 0);
    build.cols.push_back(second);
    second = new(TypeBytes, 3, 1'b0);
    for (int r = 0; r < 64; r++) second.push(128'($urandom_range(3, 0)) << 8);
    probe.cols.insert(0, second);
    job = join_job(OpJoinInner, build, probe, 1);
    job.key_cols = 2;
    job.build_key_col[0] = 0;
    job.build_key_col[1] = 2;
    job.probe_key_col[0] = 1;
    job.probe_key_col[1] = 0;
    job.key_type[1] = TypeBytes;
    job.key_width[1] = 3;
    job.page_rows = 20;
    job.enc_mode = 0;
    jobs.push_back(job);
  end

  foreach (jobs[i]) begin
    qae_sub sub;
    sub = fw.prepare(jobs[i]);
    want.push_back(expect_join(jobs[i]));
    fw.place(i, sub, ring_index);
    subs.push_back(sub);
  end
  foreach (subs[i]) begin
    fw.wait_sub(subs[i]);
    check_ok(subs[i], want[i]);
  end
  expect_reg(RegCplTail, 3, "CPL_TAIL after three jobs", 32'hFFFF);
  for (int q = 0; q < 3; q++) expect_head(q, 1, "HEAD after one job");
endtask

// ---------------------------------------------------------------------------
// Weighted round robin across eight busy queues
// ---------------------------------------------------------------------------

task automatic sys_wrr();
  int unsigned weights       [NumQueues];
  int unsigned jobs_per_queue[NumQueues];
  int          expected_q    [        $];
  qae_sub      subs          [        $];
  qae_result   want          [        $];
  int          ring_index;
  int unsigned total;

  weights = '{1, 2, 3, 1, 4, 0, 2, 1};
  jobs_per_queue = '{3, 5, 6, 2, 8, 3, 4, 1};
  fw.init();
  engine_enable(1'b0);
  for (int q = 0; q < NumQueues; q++) set_weight(q, weights[q]);

  // Every ring is filled before the engine is enabled
  total = 0;
  for (int q = 0; q < NumQueues; q++) begin
    for (int j = 0; j < int'(jobs_per_queue[q]); j++) begin
      qae_sub sub;
      sub = fw.prepare(small_job(4, 4, 4));
      want.push_back(expect_join(sub.job));
      fw.place(q, sub, ring_index);
      subs.push_back(sub);
    end
    total += jobs_per_queue[q];
  end

  // Order by the scheduling rules from the reset state of the pointer
  begin
    qae_ref_pkg::qae_wrr_model wrr;
    wrr = new();
    wrr.order(weights, jobs_per_queue, expected_q);
  end

  engine_enable(1'b1);
  wait_all(subs);
  foreach (subs[i]) check_ok(subs[i], want[i], 1'b0);
  if (fw.cpl_log.size() != total)
    qae_fail($sformatf("%0d completions for %0d jobs", fw.cpl_log.size(), total));
  foreach (expected_q[i]) begin
    if (fw.cpl_log[i].queue_id != expected_q[i]) begin
      string order;
      order = "";
      foreach (fw.cpl_log[j]) order = {order, $sformatf("%0d", fw.cpl_log[j].queue_id)};
      qae_fail($sformatf(
               "job %0d came from queue %0d, expected %0d (order %s)",
               i,
               fw.cpl_log[i].queue_id,
               expected_q[i],
               order
               ));
    end
  end
  // Within a queue, ring order
  for (int q = 0; q < NumQueues; q++) begin
    int next;
    next = 0;
    foreach (fw.cpl_log[i]) begin
      if (fw.cpl_log[i].queue_id != q) continue;
      if (fw.cpl_log[i].ring_index != next)
        qae_fail($sformatf("queue %0d ran index %0d before %0d", q, fw.cpl_log[i].ring_index, next
                 ));
      next++;
    end
    expect_head(q, jobs_per_queue[q], "HEAD after the round robin");
  end
endtask

// ---------------------------------------------------------------------------
// Descriptor fetch error on one queue while others run (review row 6)
// ---------------------------------------------------------------------------

task automatic sys_bad_ring();
  qae_sub          good       [$];
  qae_result       want       [$];
  qae_sub          bad;
  qae_sub          retry;
  int              ring_index;
  longint unsigned bad_addr;
  int              queues     [$];

  fw.init();
  engine_enable(1'b0);
  mem.add_error(fw.ring_base[5], fw.ring_base[5] + 64 * 64, 1'b0, AxiRespDecErr);
  queues = '{0, 2, 5, 7, 0, 2, 7};
  foreach (queues[i]) begin
    qae_sub sub;
    sub = fw.prepare(small_job(16, 16, 8));
    if (queues[i] == 5) begin
      fw.place(5, sub, ring_index);
      bad = sub;
    end else begin
      want.push_back(expect_join(sub.job));
      fw.place(queues[i], sub, ring_index);
      good.push_back(sub);
    end
  end
  engine_enable(1'b1);
  wait_all(good);
  fw.wait_sub(bad);
  foreach (good[i]) check_ok(good[i], want[i], 1'b0);
  bad_addr = fw.ring_base[5] + 64 * longint'(bad.idx);
  check_error(bad, ErrDescFetch, {14'd0, AxiRespDecErr, bad_addr[47:0]}, "fetch from a bad ring");
  if (bad.cpl.tag != 0 || bad.cpl.queue_id != 5 || bad.cpl.ring_index != bad.idx)
    qae_fail("fetch error completion names the wrong descriptor");
  expect_halted(5, 1'b1, "after the fetch error");
  expect_head(5, bad.idx + 1, "HEAD past a descriptor that could not be fetched");
  begin
    int others[$];
    others = '{0, 2, 7};
    foreach (others[i]) expect_halted(others[i], 1'b0, "other queues");
  end

  // After the clear the queue runs again from the next entry
  mem.clear_errors();
  retry = fw.prepare(small_job(16, 16, 8));
  fw.place(5, retry, ring_index);
  expect_quiet(only(retry), 2000, "halted queue");
  fw.clear_halt(5);
  fw.wait_sub(retry);
  check_ok(retry, expect_join(retry.job));
  expect_halted(5, 1'b0, "after the clear");
endtask

// ---------------------------------------------------------------------------
// SLVERR on a completion write (review row 7)
// ---------------------------------------------------------------------------

task automatic sys_cpl_fault();
  qae_sub                 first;
  qae_sub                 lost;
  qae_sub                 later      [$];
  qae_result              want       [$];
  int                     ring_index;
  longint unsigned        slot_addr;
  bit              [31:0] value;
  longint unsigned        start;

  fw.init(4);
  first = fw.prepare(small_job());
  fw.place(0, first, ring_index);
  fw.wait_sub(first);
  check_ok(first, expect_join(first.job));

  // The next completion lands in slot 1 and fails
  slot_addr = fw.cpl_base + 64;
  mem.add_error(slot_addr, slot_addr + 64, 1'b1, AxiRespSlvErr, 1);
  lost = fw.prepare(small_job());
  lost.job.tag = 32'hFA17_0001;
  lost.desc.tag = lost.job.tag;
  fw.place(1, lost, ring_index);
  start = mem.cycle;
  while (mem.err_hits.size() == 0) begin
    if (mem.cycle - start > 200_000) qae_fail("completion write never issued");
    @(posedge clk);
  end
  fw.wait_cycles(mem.rd_latency + 100);

  expect_reg(RegFaultStatus, {16'(lost.idx), 10'd0, AxiRespSlvErr, 3'd1, 1'b1}, "FAULT_STATUS");
  expect_reg(RegFaultTag, lost.desc.tag, "FAULT_TAG");
  expect_reg(RegIrqStatus, 32'h2, "IRQ_STATUS with a fault", 32'h3);
  expect_reg(RegStatus, 32'h30, "STATUS fault and enable bits", 32'h31);
  expect_reg(RegCplTail, 1, "CPL_TAIL after a lost completion", 32'hFFFF);
  if (irq !== 1'b1) qae_fail("irq_o low with a fault latched and IRQ_ENABLE[1] set");
  fw.reg_write(RegIrqEnable, 32'h1);
  fw.wait_cycles(4);
  if (irq !== 1'b0)
    qae_fail("irq_o high with only the fault cause pending and IRQ_ENABLE[1] clear");
  fw.reg_write(RegIrqEnable, 32'h3);
  expect_halted(1, 1'b0, "queue of the lost completion");
  fw.drain();
  if (lost.done) qae_fail("the failed completion record appeared in the ring");
  lost.lost = 1'b1;

  // Nothing is fetched or started while the fault is latched
  for (int i = 0; i < 3; i++) begin
    qae_sub sub;
    sub = fw.prepare(small_job());
    want.push_back(expect_join(sub.job));
    fw.place((i == 0) ? 2 : (i == 1) ? 1 : 6, sub, ring_index);
    later.push_back(sub);
  end
  expect_quiet(later, 4000, "device fault latched");
  foreach (later[i])
    if (mem.lines_read(
            fw.ring_base[later[i].q] + 64 * longint'(later[i].idx),
            fw.ring_base[later[i].q] + 64 * longint'(later[i].idx) + 64
        ) != 0)
      qae_fail($sformatf("descriptor of queue %0d fetched during a device fault", later[i].q));
  expect_reg(RegCplTail, 1, "CPL_TAIL during the fault", 32'hFFFF);
  if (mem.line_writes[slot_addr>>6] != 1) qae_fail("completion write was retried");

  // Clear and recover: the next completions use slot 1 onward
  fw.reg_write(RegFaultClear, 32'h1);
  expect_reg(RegFaultStatus, 0, "FAULT_STATUS after the clear", 32'h1);
  expect_reg(RegIrqStatus, 0, "IRQ_STATUS after the clear", 32'h2);
  wait_all(later);
  foreach (later[i]) check_ok(later[i], want[i], 1'b0);
  if (fw.cpl_log.size() != 4) qae_fail($sformatf("%0d completions, expected 4", fw.cpl_log.size()));
  expect_reg(RegCplTail, 4, "CPL_TAIL after recovery", 32'hFFFF);
  expect_reg(RegStatus, 32'h20, "STATUS after recovery", 32'h31);
endtask

// ---------------------------------------------------------------------------
// Abort in every phase
// ---------------------------------------------------------------------------

// Counters of a job that a stop ended, from the reference model and from the
// bytes that the write watches saw in the output region and, for a job with
// scratch memory, in its scratch region
task automatic check_stop_counters(qae_sub sub, int out_watch, int unsigned code, string what,
                                   int scratch_watch = -1);
  qae_ref_pkg::qae_ref_model model = new();
  qae_result                 limit;
  qae_result                 got;
  longint unsigned           strobed;
  string                     why;
  model.grace_built = 1'b1;
  model.sort_built  = 1'b1;
  model.topk_built  = 1'b1;
  limit = model.stop(sub.job, 8'(code), 64'd0, 1'b0);
  got = new();
  fw.fill_result(sub, got);
  strobed = mem.watches[out_watch].w_bytes;
  if (scratch_watch >= 0) strobed += mem.watches[scratch_watch].w_bytes;
  if (!model.check_stop(limit, got, mem.watches[out_watch].w_bytes / sub.rec_bytes, strobed, why))
    qae_fail($sformatf("%s: counters after the stop, %s", what, why));
  check_queue_regs(sub);
endtask

// The write watch of the output region must be set before the job can write,
// so a caller that lets the job run first passes its own.
task automatic abort_when(qae_sub sub, int watch, string phase, bit must_abort,
                          int out_watch = -1);
  string what;
  what = $sformatf("abort %s", phase);
  if (out_watch < 0)
    out_watch = mem.add_watch(sub.out_base, sub.out_base + 64 * longint'(sub.out_lines), 1'b1);
  wait_watch(watch, 400_000, what);
  fw.abort(sub.q);
  fw.wait_sub(sub);
  if (sub.cpl.status == ErrAborted) begin
    check_stop_counters(sub, out_watch, ErrAborted, what);
    expect_halted(sub.q, 1'b1, what);
    fw.clear_halt(sub.q);
  end else if (must_abort || sub.cpl.status != ErrNone) begin
    qae_fail($sformatf(
             "%s: status %0d detail 0x%0x, expected ERR_ABORTED",
             what,
             sub.cpl.status,
             sub.cpl.err_detail
             ));
  end else begin
    check_ok(sub, expect_join(sub.job), 1'b0);
  end
  if (mem.writes_outside.size() != 0) qae_fail($sformatf("%s: write outside the regions", what));
endtask

task automatic sys_abort();
  qae_sub      sub;
  qae_sub      other;
  qae_sub      after;
  qae_job      job;
  int          ring_index;
  int          build_watch;
  int          probe_watch;
  int          out_watch;
  qae_column   key;
  int unsigned late_ok;

  fw.init();
  late_ok = 0;

  // Before the start: an idle queue and a queue whose job waits
  fw.abort(4);
  engine_enable(1'b0);
  sub = fw.prepare(small_job());
  fw.place(3, sub, ring_index);
  fw.abort(3);
  engine_enable(1'b1);
  fw.wait_sub(sub);
  check_ok(sub, expect_join(sub.job));
  expect_halted(3, 1'b0, "abort before the start");
  expect_halted(4, 1'b0, "abort of an idle queue");

  // During the build, with another queue's descriptor waiting
  job = small_job(4000, 64, 3000);
  sub = fw.prepare(job);
  build_watch = mem.add_watch(
      job.build.cols[0].stream_addr,
      job.build.cols[0].stream_addr + job.build.cols[0].stream_bytes,
      1'b0
  );
  probe_watch = mem.add_watch(
      job.probe.cols[0].stream_addr,
      job.probe.cols[0].stream_addr + job.probe.cols[0].stream_bytes,
      1'b0
  );
  other = fw.prepare(small_job());
  fw.place(1, sub, ring_index);
  fw.place(6, other, ring_index);
  abort_when(sub, build_watch, "during the build", 1'b1);
  if (mem.watches[probe_watch].hit) qae_fail("probe side read after an abort during the build");
  fw.wait_sub(other);
  check_ok(other, expect_join(other.job));
  after = fw.prepare(small_job(32, 32, 8));
  fw.place(1, after, ring_index);
  fw.wait_sub(after);
  check_ok(after, expect_join(after.job));

  // During the probe
  job = small_job(100, 4000, 200);
  sub = fw.prepare(job);
  probe_watch = mem.add_watch(
      job.probe.cols[0].stream_addr,
      job.probe.cols[0].stream_addr + job.probe.cols[0].stream_bytes,
      1'b0
  );
  fw.place(2, sub, ring_index);
  abort_when(sub, probe_watch, "during the probe", 1'b1);

  // While results are written: 4,000 probe rows with four matches each
  job = small_job(200, 4000, 50);
  key = job.build.cols[0];
  for (int r = 0; r < 200; r++) key.value[r] = 128'(r % 50);
  sub = fw.prepare(job);
  out_watch = mem.add_watch(sub.out_base, sub.out_base + 64 * longint'(sub.out_lines), 1'b1);
  fw.place(2, sub, ring_index);
  abort_when(sub, out_watch, "while writing results", 1'b1);

  // Swept from the probe to past the end of a small job: either outcome,
  // one completion
  for (int i = 0; i < 12; i++) begin
    int unsigned delay;
    delay = mem.rd_latency + 120 * i;
    job = small_job(16, 16, 8);
    sub = fw.prepare(job);
    probe_watch = mem.add_watch(
        job.probe.cols[0].stream_addr,
        job.probe.cols[0].stream_addr + job.probe.cols[0].stream_bytes,
        1'b0
    );
    out_watch = mem.add_watch(sub.out_base, sub.out_base + 64 * longint'(sub.out_lines), 1'b1);
    fw.place(5, sub, ring_index);
    wait_watch(probe_watch, 400_000, "late abort");
    fw.wait_cycles(delay);
    abort_when(sub, probe_watch, $sformatf("%0d cycles after the probe started", delay), 1'b0,
               out_watch);
    if (sub.cpl.status == ErrNone) late_ok++;
  end
  $display("sys_abort: %0d of 12 late aborts found the job finished", late_ok);
  expect_quiet(none(), 2000, "after the aborts");
  after = fw.prepare(small_job(32, 32, 8));
  fw.place(5, after, ring_index);
  fw.wait_sub(after);
  check_ok(after, expect_join(after.job));
endtask

// ---------------------------------------------------------------------------
// Full completion ring
// ---------------------------------------------------------------------------

task automatic sys_cpl_full();
  qae_sub                 subs         [$];
  qae_result              want         [$];
  int                     ring_index;
  int                     fourth_watch;
  bit              [31:0] value;
  longint unsigned        start;

  fw.auto_drain = 1'b0;
  fw.init(2);
  for (int i = 0; i < 5; i++) begin
    qae_sub sub;
    sub = fw.prepare(small_job());
    want.push_back(expect_join(sub.job));
    fw.place(0, sub, ring_index);
    subs.push_back(sub);
  end
  fourth_watch = mem.add_watch(subs[3].job.build.cols[0].stream_addr,
                               subs[3].job.build.cols[0].stream_addr + 64, 1'b0);

  // Three records fill a ring of four
  start = mem.cycle;
  do begin
    fw.wait_cycles(100);
    fw.reg_read(RegCplTail, value);
    if (mem.cycle - start > 400_000) qae_fail("three completions never arrived");
  end while (value[15:0] != 3);
  fw.wait_cycles(4000);
  expect_reg(RegCplTail, 3, "CPL_TAIL with a full ring", 32'hFFFF);
  expect_head(0, 3, "HEAD while the ring is full");
  expect_reg(RegStatus, 0, "STATUS running bit while the ring is full", 32'h1);
  if (mem.watches[fourth_watch].hit) qae_fail("fourth job read its table while the ring was full");
  expect_reg(RegIrqStatus, 1, "IRQ_STATUS with records waiting", 32'h1);
  if (irq !== 1'b1) qae_fail("irq_o low with records waiting");

  // One slot freed, one more job
  for (int i = 0; i < 1; i++) fw.take_cpl(i, fw.read_cpl(i));
  fw.reg_write(RegCplHead, 1);
  start = mem.cycle;
  do begin
    fw.wait_cycles(100);
    fw.reg_read(RegCplTail, value);
    if (mem.cycle - start > 400_000) qae_fail("fourth completion never arrived");
  end while (value[15:0] != 0);
  fw.wait_cycles(4000);
  expect_reg(RegCplTail, 0, "CPL_TAIL after the wrap", 32'hFFFF);
  expect_head(0, 4, "HEAD with the fifth job waiting");

  // The rest
  for (int i = 1; i < 4; i++) fw.take_cpl(i, fw.read_cpl(i));
  fw.reg_write(RegCplHead, 0);
  fw.wait_cycles(4);
  if (irq !== 1'b0) qae_fail("irq_o high with the ring read");
  start = mem.cycle;
  do begin
    fw.wait_cycles(100);
    fw.reg_read(RegCplTail, value);
    if (mem.cycle - start > 400_000) qae_fail("fifth completion never arrived");
  end while (value[15:0] != 1);
  fw.take_cpl(0, fw.read_cpl(0));
  fw.reg_write(RegCplHead, 1);
  foreach (subs[i]) check_ok(subs[i], want[i], 1'b0);
  foreach (fw.cpl_log[i])
    if (fw.cpl_log[i].ring_index != i) qae_fail("completions out of ring order");
  fw.cpl_head   = 1;
  fw.auto_drain = 1'b1;
endtask

// ---------------------------------------------------------------------------
// Requests that meet on one register
// ---------------------------------------------------------------------------

task automatic sys_race();
  int ring_index;

  fw.init();
  // A doorbell swept across the cycle in which HEAD advances for the job
  // before it
  for (int offset = 0; offset < 32; offset++) begin
    qae_sub first;
    qae_sub second;
    int     desc_watch;
    first  = fw.prepare(small_job(4, 4, 4));
    second = fw.prepare(small_job(4, 4, 4));
    fw.place(3, first, ring_index, 1'b0);
    desc_watch = mem.add_watch(
        fw.ring_base[3] + 64 * longint'(first.idx),
        fw.ring_base[3] + 64 * longint'(first.idx) + 64,
        1'b0
    );
    fw.ring_doorbell(3);
    fw.place(3, second, ring_index, 1'b0);
    wait_watch(desc_watch, 100_000, "descriptor fetch", 1'b1);
    fw.wait_cycles(offset);
    fw.ring_doorbell(3);
    fw.wait_sub(first);
    fw.wait_sub(second);
    check_ok(first, expect_join(first.job), 1'b0);
    check_ok(second, expect_join(second.job));
    expect_head(3, fw.tail[3], "HEAD after the doorbell race");
  end

  // CPL_HEAD written across the cycle in which CPL_TAIL advances. One
  // record stays unread between rounds, so the head write always moves.
  fw.auto_drain = 1'b0;
  begin
    qae_sub                 sub;
    int unsigned            head;
    int unsigned            size;
    bit              [31:0] value;
    longint unsigned        start;
    size = 1 << fw.cpl_log2;
    fw.drain();
    head = fw.cpl_head;
    sub  = fw.prepare(small_job(4, 4, 4));
    fw.place(4, sub, ring_index);
    start = mem.cycle;
    do begin
      fw.wait_cycles(50);
      fw.reg_read(RegCplTail, value);
      if (mem.cycle - start > 200_000) qae_fail("completion never arrived");
    end while (value[15:0] == head);
    fw.take_cpl(head, fw.read_cpl(head));
    check_ok(sub, expect_join(sub.job), 1'b0);
    for (int offset = 0; offset < 16; offset++) begin
      int          cpl_watch;
      int unsigned next;
      next = (head + 1) % size;
      sub = fw.prepare(small_job(4, 4, 4));
      cpl_watch = mem.add_watch(fw.cpl_base + 64 * longint'(next),
                                fw.cpl_base + 64 * longint'(next) + 64, 1'b1);
      fw.place(4, sub, ring_index);
      wait_watch(cpl_watch, 200_000, "completion write");
      fw.wait_cycles(mem.rd_latency + offset - 6);
      fw.reg_write(RegCplHead, next);
      fw.wait_cycles(mem.rd_latency + 200);
      expect_reg(RegCplTail, (next + 1) % size, "CPL_TAIL after the race", 32'hFFFF);
      expect_reg(RegCplHead, next, "CPL_HEAD after the race", 32'hFFFF);
      expect_reg(RegIrqStatus, 1, "IRQ_STATUS with one record left", 32'h1);
      if (irq !== 1'b1) qae_fail("irq_o low with one record left");
      fw.take_cpl(next, fw.read_cpl(next));
      check_ok(sub, expect_join(sub.job), 1'b0);
      head = next;
    end
    head = (head + 1) % size;
    fw.reg_write(RegCplHead, head);
    fw.cpl_head = head;
  end
  fw.auto_drain = 1'b1;
endtask

// ---------------------------------------------------------------------------
// SLVERR on a page read with the other seven queues busy
// ---------------------------------------------------------------------------

task automatic sys_page_err();
  qae_sub          subs       [NumQueues];
  qae_result       want       [NumQueues];
  qae_sub          retry;
  int              ring_index;
  int              out_watch;
  longint unsigned lo;
  longint unsigned hi;

  fw.init();
  engine_enable(1'b0);
  for (int q = 0; q < NumQueues; q++) begin
    subs[q] = fw.prepare(small_job(200, 300, 64));
    want[q] = expect_join(subs[q].job);
    fw.place(q, subs[q], ring_index);
  end
  lo = subs[4].job.probe.cols[0].stream_addr;
  hi = lo + subs[4].job.probe.cols[0].stream_bytes;
  mem.add_error(lo, hi, 1'b0, AxiRespSlvErr);
  out_watch = mem.add_watch(
      subs[4].out_base, subs[4].out_base + 64 * longint'(subs[4].out_lines), 1'b1
  );
  engine_enable(1'b1);
  for (int q = 0; q < NumQueues; q++) fw.wait_sub(subs[q]);
  for (int q = 0; q < NumQueues; q++) begin
    if (q == 4) continue;
    check_ok(subs[q], want[q], 1'b0);
    expect_halted(q, 1'b0, "queue beside the failing one");
  end
  check_read_error(subs[4], lo, hi, "SLVERR on a probe page");
  check_stop_counters(subs[4], out_watch, ErrReadResp, "SLVERR on a probe page");
  expect_halted(4, 1'b1, "queue with the page error");

  // The same job again after the clear
  mem.clear_errors();
  fw.clear_halt(4);
  retry = fw.prepare(subs[4].job);
  fw.place(4, retry, ring_index);
  fw.wait_sub(retry);
  check_ok(retry, expect_join(retry.job));
endtask

// ---------------------------------------------------------------------------
// Descriptor checks
// ---------------------------------------------------------------------------

// One descriptor case: a change to a valid small job and the outcome
task automatic desc_case(int number, int q, output int unsigned code, output bit [63:0] detail,
                         output qae_sub sub, output string name, output bit started,
                         output bit last);
  qae_job      job;
  table_desc_t td;
  int          ring_index;
  job = small_job(8, 8, 4);
  code = ErrNone;
  detail = 0;
  started = 1'b0;
  last = 1'b0;
  name = "";
  case (number)
    // Check 5 needs its job shaped first
    21, 24: begin
      job.key_cols = 2;
      job.build.cols.push_back(job.build.cols[0]);
      job.probe.cols.push_back(job.probe.cols[0]);
      job.build_key_col[1] = 2;
      job.probe_key_col[1] = 2;
      job.key_type[1] = TypeU64;
    end
    22: begin
      job.key_cols = 3;
      for (int k = 1; k < 3; k++) begin
        job.build_key_col[k] = 0;
        job.probe_key_col[k] = 0;
        job.key_type[k] = TypeU64;
      end
    end
    23: begin
      job = join_job(
          OpJoinInner,
          key_table(
              "b", 8, TypeBytes, 4, 0, 16
          ),
          key_table(
              "p", 8, TypeBytes, 4, 0, 16)
      );
      job.key_cols = 2;
      job.build_key_col[1] = 1;
      job.probe_key_col[1] = 1;
      job.key_type[1] = TypeU32;
      job.build.cols[1].width = 4;
      job.probe.cols[1].width = 4;
    end
    38: begin
      qae_column wide;
      wide = new(TypeBytes, 9, 1'b0);
      for (int r = 0; r < 8; r++) wide.push(128'($urandom));
      job.build.cols.push_back(wide);
      job.payload_en = 1'b1;
      job.payload_col = 2;
      job.fmt = 1;
    end
    41: begin
      job = join_job(OpJoinInner, key_table("b", 8, TypeBytes, 4, 0, 4),
                     key_table("p", 8, TypeBytes, 4, 0, 4));
    end
    42: begin
      job.key_cols = 2;
      job.build.cols.push_back(job.build.cols[0]);
      job.probe.cols.push_back(job.probe.cols[0]);
      job.build_key_col[1] = 2;
      job.probe_key_col[1] = 2;
      job.key_type[1] = TypeU64;
    end
    default: ;
  endcase
  sub = fw.prepare(job);

  case (number)
    // Check 1
    0: begin
      name = "opcode 7";
      sub.desc.opcode = 4'd7;
      code = ErrOpcode;
      detail = 7;
    end
    1: begin
      name = "opcode 15";
      sub.desc.opcode = 4'd15;
      code = ErrOpcode;
      detail = 15;
    end
    2: begin
      name = "inner join format 2";
      sub.desc.fmt = 2;
      code = ErrOpcode;
      detail = 'h102;
    end
    3: begin
      name = "left outer format 3";
      sub.desc.opcode = OpJoinLeftOuter;
      sub.desc.fmt = 3;
      code = ErrOpcode;
      detail = 'h103;
    end
    4: begin
      name = "semi join format 1";
      sub.desc.opcode = OpJoinSemi;
      sub.desc.fmt = 1;
      code = ErrOpcode;
      detail = 'h101;
    end
    5: begin
      name = "NOT IN format 2";
      sub.desc.opcode = OpJoinNotIn;
      sub.desc.fmt = 2;
      code = ErrOpcode;
      detail = 'h102;
    end
    6: begin
      name = "sort format 3";
      sub.desc.opcode = OpSort;
      sub.desc.fmt = 3;
      code = ErrOpcode;
      detail = 'h103;
    end
    // Check 2
    7: begin
      name = "sort run size not a power of two";
      sub.desc.opcode = OpSort;
      sub.desc.capacity = 16'd24;
      code = ErrRegion;
      detail = 0;
    end
    8: begin
      name = "more than four predicates";
      sub.desc.pred_count = 5;
      code = ErrUnsupported;
      detail = 7;
    end
    9: begin
      name = "top-K on a join";
      sub.desc.topk = 5;
      code = ErrUnsupported;
      detail = 7;
    end
    10: begin
      name = "sort fan-in of one";
      sub.desc.opcode = OpSort;
      sub.desc.fmt = 2;
      sub.desc.fan_in = 8'd1;
      code = ErrRegion;
      detail = 0;
    end
    // Check 3
    11: begin
      name = "build table misaligned";
      sub.desc.build_table += 8;
      code   = ErrAlign;
      detail = 1;
    end
    12: begin
      name = "probe table misaligned";
      sub.desc.probe_table += 32;
      code   = ErrAlign;
      detail = 2;
    end
    13: begin
      name = "output misaligned";
      sub.desc.out_base += 16;
      code   = ErrAlign;
      detail = 3;
    end
    14: begin
      name = "scratch misaligned";
      sub.desc.scratch_lines = 4;
      sub.desc.scratch_base = 48'h10;
      code = ErrAlign;
      detail = 5;
    end
    15: begin
      name = "scratch misaligned but empty";
      sub.desc.scratch_base = 48'h10;
    end
    // Check 4
    16: begin
      name = "no output lines";
      sub.desc.out_lines = 0;
      code = ErrRegion;
      detail = 3;
    end
    17: begin
      name = "capacity above the table";
      sub.desc.capacity = 16'(TableEntries + 1);
      code = ErrRegion;
      detail = 0;
    end
    18: begin
      name = "capacity of the whole table";
      sub.desc.capacity = 16'(TableEntries);
    end
    // Check 5
    19: begin
      name = "key type 10";
      sub.desc.key_type[0] = 4'd10;
      code = ErrKey;
      detail = 0;
    end
    20: begin
      name = "key type 15";
      sub.desc.key_type[0] = 4'd15;
      code = ErrKey;
      detail = 0;
    end
    21: begin
      name = "second key type 12";
      sub.desc.key_type[1] = 4'd12;
      code = ErrKey;
      detail = 1;
    end
    22: begin
      name   = "24-byte key";
      code   = ErrKey;
      detail = 4;
    end
    23: begin
      name   = "20-byte key";
      code   = ErrKey;
      detail = 4;
    end
    24: begin
      name = "NOT IN with two key columns";
      sub.desc.opcode = OpJoinNotIn;
      code = ErrNotIn;
      detail = 0;
    end
    // Order of the checks
    25: begin
      name = "opcode before alignment";
      sub.desc.opcode = 4'd9;
      sub.desc.out_base += 8;
      code   = ErrOpcode;
      detail = 9;
    end
    26: begin
      name = "predicate count before alignment";
      sub.desc.pred_count = 5;
      sub.desc.build_table += 8;
      code   = ErrUnsupported;
      detail = 7;
    end
    27: begin
      name = "alignment before region";
      sub.desc.out_base += 8;
      sub.desc.out_lines = 0;
      code = ErrAlign;
      detail = 3;
    end
    28: begin
      name = "region before key";
      sub.desc.out_lines = 0;
      sub.desc.key_type[0] = 4'd11;
      code = ErrRegion;
      detail = 3;
    end
    // Check 6
    29: begin
      name = "build table descriptor read error";
      mem.add_error(sub.build_td, sub.build_td + 256, 1'b0, AxiRespSlvErr, 1);
      code = ErrReadResp;
      started = 1'b1;
    end
    30: begin
      name = "probe table descriptor read error";
      mem.add_error(sub.probe_td, sub.probe_td + 256, 1'b0, AxiRespDecErr, 1);
      code = ErrReadResp;
      started = 1'b1;
    end
    31: begin
      name = "build table without columns";
      td = fw.read_table_desc(sub.build_td);
      td.num_cols = 0;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 15;
      started = 1'b1;
    end
    32: begin
      name = "probe table without columns";
      td = fw.read_table_desc(sub.probe_td);
      td.num_cols = 0;
      fw.write_table_desc(sub.probe_td, td);
      code = ErrTableDesc;
      detail = 256 + 15;
      started = 1'b1;
    end
    33: begin
      name = "build key column 5 of 2";
      sub.desc.build_key_col[0] = 5;
      code = ErrTableDesc;
      detail = 5;
      started = 1'b1;
    end
    34: begin
      name = "probe key column 2 of 2";
      sub.desc.probe_key_col[0] = 2;
      code = ErrTableDesc;
      detail = 256 + 2;
      started = 1'b1;
    end
    35: begin
      name = "payload column 3 of 2";
      sub.desc.payload_en = 1;
      sub.desc.payload_col = 3;
      code = ErrTableDesc;
      detail = 3;
      started = 1'b1;
    end
    36: begin
      name = "build key stream misaligned";
      td   = fw.read_table_desc(sub.build_td);
      td.col[0].addr += 8;
      fw.write_table_desc(sub.build_td, td);
      code = ErrTableDesc;
      detail = 0;
      started = 1'b1;
    end
    37: begin
      name = "probe key column rows";
      td   = fw.read_table_desc(sub.probe_td);
      td.col[0].rows += 1;
      fw.write_table_desc(sub.probe_td, td);
      code = ErrTableDesc;
      detail = 256;
      started = 1'b1;
    end
    38: begin
      name = "nine-byte payload";
      code = ErrTableDesc;
      detail = 2;
      started = 1'b1;
    end
    39: begin
      name = "build key type differs";
      td = fw.read_table_desc(sub.build_td);
      td.col[0].col_type = TypeU32;
      fw.write_table_desc(sub.build_td, td);
      code = ErrKey;
      detail = 0;
      started = 1'b1;
    end
    40: begin
      name = "probe key type differs";
      td = fw.read_table_desc(sub.probe_td);
      td.col[0].col_type = TypeI64;
      fw.write_table_desc(sub.probe_td, td);
      code = ErrKey;
      detail = 256;
      started = 1'b1;
    end
    41: begin
      name = "bytes key width differs";
      sub.desc.key_width_m1[0] = 4;
      code = ErrKey;
      detail = 0;
      started = 1'b1;
    end
    42: begin
      name = "second probe key type differs";
      td = fw.read_table_desc(sub.probe_td);
      td.col[2].col_type = TypeF64;
      fw.write_table_desc(sub.probe_td, td);
      code = ErrKey;
      detail = 257;
      started = 1'b1;
    end
    43: begin
      name = "build checked before probe";
      td = fw.read_table_desc(sub.build_td);
      td.num_cols = 0;
      fw.write_table_desc(sub.build_td, td);
      td = fw.read_table_desc(sub.probe_td);
      td.col[0].col_type = TypeU8;
      fw.write_table_desc(sub.probe_td, td);
      code = ErrTableDesc;
      detail = 15;
      started = 1'b1;
      last = 1'b1;
    end
    default: qae_fail($sformatf("descriptor case %0d", number));
  endcase
  fw.place(q, sub, ring_index);
endtask

task automatic sys_desc_checks();
  fw.init();
  for (int number = 0;; number++) begin
    int unsigned        code;
    bit          [63:0] detail;
    qae_sub             sub;
    string              name;
    bit                 started;
    bit                 last;
    int                 q;
    string              what;

    q = number % NumQueues;
    desc_case(number, q, code, detail, sub, name, started, last);
    what = $sformatf("case %0d (%s)", number, name);
    $display("[%0d] descriptor %s on queue %0d", mem.cycle, what, q);
    fw.wait_sub(sub);
    if (code == ErrNone) begin
      check_ok(sub, expect_join(sub.job));
    end else begin
      if (code == ErrReadResp) begin
        bit found;
        longint unsigned td_addr;
        td_addr = (number == 29) ? sub.build_td : sub.probe_td;
        detail  = hit_detail(td_addr, td_addr + 256, 1'b0, found);
        if (!found) qae_fail($sformatf("%s: injected error never hit", what));
      end
      check_error(sub, code, detail, what);
      if (sub.cpl.rows_out != 0 || sub.cpl.bytes_written != 0)
        qae_fail($sformatf(
                 "%s: rows_out %0d bytes_written %0d", what, sub.cpl.rows_out, sub.cpl.bytes_written
                 ));
      if (mem.lines_written(sub.out_base, sub.out_base + 64 * longint'(sub.out_lines)) != 0)
        qae_fail($sformatf("%s: output written", what));
      if (!started && mem.lines_read(
              sub.build_td, sub.build_td + 256
          ) + mem.lines_read(
              sub.probe_td, sub.probe_td + 256
          ) != 0)
        qae_fail($sformatf("%s: table descriptors read for a rejected descriptor", what));
      expect_halted(q, 1'b1, what);
      check_queue_regs(sub);
      expect_head(q, fw.tail[q], what);
      mem.clear_errors();
      fw.clear_halt(q);
      expect_halted(q, 1'b0, {what, " after the clear"});
    end
    if (last) break;
  end
endtask

// ---------------------------------------------------------------------------
// Reset in mid-traffic
// ---------------------------------------------------------------------------

task automatic sys_reset();
  for (int round = 0; round < 3; round++) begin
    qae_sub        subs       [$];
    qae_sub        sub;
    int            ring_index;
    bit     [31:0] id_value;
    bit            read_ok;
    bit            write_ok;

    fw.reset_state();
    fw.init();
    for (int q = 0; q < 4; q++) begin
      for (int j = 0; j < 2; j++) begin
        sub = fw.prepare(small_job(600, 600, 300));
        fw.place(q * 2, sub, ring_index);
        subs.push_back(sub);
      end
    end
    fw.wait_cycles($urandom_range(6000, 300));
    apply_reset($urandom_range(30, 3));

    // Register accesses presented in the first cycle after reset
    fork
      u_axil.read(RegId, id_value, read_ok);
      u_axil.write(fw.queue_reg(3, QRegWeight), 32'd5, 4'hF, write_ok);
    join
    if (!read_ok || !write_ok) qae_fail("register access right after reset failed");
    if (id_value != EngineId) qae_fail($sformatf("ID reads 0x%0x right after reset", id_value));
    expect_reg(fw.queue_reg(3, QRegWeight), 5, "WEIGHT written right after reset", 32'hFF);
    expect_reg(RegCtrl, 0, "CTRL after reset");
    expect_reg(RegCplTail, 0, "CPL_TAIL after reset");
    expect_reg(RegCplSize, 0, "CPL_SIZE after reset");
    for (int q = 0; q < NumQueues; q += 2) begin
      expect_reg(fw.queue_reg(q, QRegTail), 0, "TAIL after reset");
      expect_reg(fw.queue_reg(q, QRegHead), 0, "HEAD after reset");
      expect_reg(fw.queue_reg(q, QRegStatus), 0, "QSTATUS after reset");
    end
    if (irq !== 1'b0) qae_fail("irq_o high after reset");

    // A job on rings laid out afresh, with keys the old job left in the table
    fw.reset_state();
    fw.ring_base[0] = fw.alloc(64 * 64, 4096);
    fw.init();
    sub = fw.prepare(small_job(300, 300, 300));
    fw.place(0, sub, ring_index);
    fw.wait_sub(sub);
    check_ok(sub, expect_join(sub.job));
  end
endtask

// ---------------------------------------------------------------------------
// Second review: halted queue with a prefetched descriptor (case 2)
// ---------------------------------------------------------------------------

task automatic sys_halt_prefetch();
  fw.init();
  for (int variant = 0; variant < 2; variant++) begin
    qae_sub          a;
    qae_sub          b;
    qae_sub          c;
    qae_sub          d;
    int              ring_index;
    longint unsigned lo;
    longint unsigned hi;
    string           what;

    what = (variant == 0) ? "job A fails on a page read" : "job A is rejected";
    engine_enable(1'b0);
    set_weight(2, 2);
    a  = fw.prepare(small_job(300, 300, 100));
    b  = fw.prepare(small_job(16, 16, 8));
    c  = fw.prepare(small_job(16, 16, 8));
    d  = fw.prepare(small_job(16, 16, 8));
    lo = a.job.build.cols[0].stream_addr;
    hi = lo + a.job.build.cols[0].stream_bytes;
    if (variant == 0) mem.add_error(lo, hi, 1'b0, AxiRespSlvErr);
    else a.desc.opcode = 4'd7;
    fw.place(2, a, ring_index);
    fw.place(2, b, ring_index);
    fw.place(5, c, ring_index);
    fw.place(5, d, ring_index);
    engine_enable(1'b1);
    fw.wait_sub(a);
    fw.wait_sub(c);
    fw.wait_sub(d);
    if (variant == 0) check_read_error(a, lo, hi, what);
    else check_error(a, ErrOpcode, 7, what);
    check_ok(c, expect_join(c.job), 1'b0);
    check_ok(d, expect_join(d.job));
    expect_quiet(only(b), 3000, what);
    expect_halted(2, 1'b1, what);
    expect_head(2, b.idx, {what, ": HEAD at job B"});
    mem.clear_errors();
    fw.clear_halt(2);
    fw.wait_sub(b);
    check_ok(b, expect_join(b.job));
    expect_quiet(none(), 2000, what);
    if (b.ncpl != 1 || a.ncpl != 1)
      qae_fail($sformatf("%s: completions A %0d B %0d", what, a.ncpl, b.ncpl));
  end
endtask

// ---------------------------------------------------------------------------
// Second review: a rejected descriptor leaves the ring (case 3)
// ---------------------------------------------------------------------------

task automatic sys_reject_ring();
  qae_sub          subs        [$];
  qae_result       want        [$];
  int              ring_index;
  int              table_watch;
  longint unsigned addr;

  fw.init();
  engine_enable(1'b0);
  for (int i = 0; i < 7; i++) begin
    qae_sub sub;
    sub = fw.prepare(small_job(16, 16, 8));
    if (i == 5) sub.desc.out_base += 8;
    want.push_back(expect_join(sub.job));
    fw.place(1, sub, ring_index);
    subs.push_back(sub);
  end
  table_watch = mem.add_watch(subs[5].build_td, subs[5].build_td + 256, 1'b0);
  engine_enable(1'b1);
  for (int i = 0; i < 6; i++) fw.wait_sub(subs[i]);
  for (int i = 0; i < 5; i++) check_ok(subs[i], want[i], 1'b0);
  check_error(subs[5], ErrAlign, 3, "entry 5");
  expect_head(1, 6, "HEAD past the rejected entry");
  expect_halted(1, 1'b1, "after the rejected entry");
  expect_quiet(only(subs[6]), 3000, "entry 6 before the clear");
  fw.clear_halt(1);
  fw.wait_sub(subs[6]);
  check_ok(subs[6], want[6]);
  expect_quiet(none(), 3000, "after entry 6");
  if (subs[5].ncpl != 1) qae_fail("entry 5 completed twice");
  if (mem.watches[table_watch].hit) qae_fail("entry 5 ran");

  // Same with a descriptor whose fetch fails once
  subs.delete();
  want.delete();
  engine_enable(1'b0);
  for (int i = 0; i < 2; i++) begin
    qae_sub sub;
    sub = fw.prepare(small_job(16, 16, 8));
    want.push_back(expect_join(sub.job));
    fw.place(1, sub, ring_index);
    subs.push_back(sub);
  end
  addr = fw.ring_base[1] + 64 * longint'(subs[0].idx);
  mem.add_error(addr, addr + 64, 1'b0, AxiRespDecErr, 1);
  table_watch = mem.add_watch(subs[0].build_td, subs[0].build_td + 256, 1'b0);
  engine_enable(1'b1);
  fw.wait_sub(subs[0]);
  check_error(subs[0], ErrDescFetch, {14'd0, AxiRespDecErr, addr[47:0]}, "entry 7");
  expect_head(1, subs[1].idx, "HEAD past the entry that could not be fetched");
  expect_quiet(only(subs[1]), 3000, "entry 8 before the clear");
  fw.clear_halt(1);
  fw.wait_sub(subs[1]);
  check_ok(subs[1], want[1]);
  expect_quiet(none(), 3000, "after entry 8");
  if (mem.watches[table_watch].hit) qae_fail("the entry whose fetch failed ran");
  if (subs[0].ncpl != 1) qae_fail("the entry whose fetch failed completed twice");
endtask

// ---------------------------------------------------------------------------
// Scheduler pointer after a reset
// ---------------------------------------------------------------------------

// Completion queues in ring order from the given log position on
function automatic string queue_order_text(int from);
  string text = "";
  for (int i = from; i < fw.cpl_log.size(); i++) text = {text, $sformatf(" %0d", fw.cpl_log[i].queue_id)};
  return text;
endfunction

task automatic expect_queue_order(int from, int want[$], string what);
  if (fw.cpl_log.size() - from != want.size())
    qae_fail($sformatf("%s: %0d completions, expected %0d", what, fw.cpl_log.size() - from,
                       want.size()));
  foreach (want[i])
    if (int'(fw.cpl_log[from+i].queue_id) != want[i]) begin
      string expected = "";
      foreach (want[j]) expected = {expected, $sformatf(" %0d", want[j])};
      qae_fail($sformatf("%s: queues%s, expected%s", what, queue_order_text(from), expected));
    end
endtask

task automatic sys_wrr_reset();
  int unsigned               weights[NumQueues];
  int unsigned               jobs   [NumQueues];
  int                        want   [$];
  qae_sub                    subs   [$];
  qae_ref_pkg::qae_wrr_model wrr;
  int                        ring_index;
  int                        from;

  wrr = new();
  fw.init();

  // Leave the pointer on queue 6 with one of its three grants unused
  weights = '{1, 1, 1, 1, 1, 1, 3, 1};
  set_weight(6, 3);
  for (int j = 0; j < 2; j++) begin
    qae_sub sub = fw.prepare(small_job(8, 8, 6));
    fw.place(6, sub, ring_index);
    subs.push_back(sub);
  end
  wait_all(subs);
  foreach (subs[i]) check_ok(subs[i], expect_join(subs[i].job), 1'b0);
  jobs = '{0, 0, 0, 0, 0, 0, 2, 0};
  wrr.order(weights, jobs, want);

  // Without a reset the idle pointer keeps its place and grant count
  for (int round = 0; round < 2; round++) begin
    int queues[$] = '{6, 7, 2};
    subs.delete();
    if (round == 1) begin
      apply_reset($urandom_range(20, 3));
      fw.reset_state();
      fw.init();
      set_weight(6, 3);
      wrr.reset();
    end
    engine_enable(1'b0);
    foreach (queues[i]) begin
      qae_sub sub = fw.prepare(small_job(8, 8, 6));
      fw.place(queues[i], sub, ring_index);
      subs.push_back(sub);
    end
    jobs = '{0, 0, 1, 0, 0, 0, 1, 1};
    wrr.order(weights, jobs, want);
    from = fw.cpl_log.size();
    engine_enable(1'b1);
    wait_all(subs);
    foreach (subs[i]) check_ok(subs[i], expect_join(subs[i].job), 1'b0);
    expect_queue_order(from, want, (round == 0) ? "idle engine" : "after a reset");
    $display("sys_wrr_reset: %s, queues%s", (round == 0) ? "idle engine" : "after a reset",
             queue_order_text(from));
  end
endtask

// ---------------------------------------------------------------------------
// Reserved register bits
// ---------------------------------------------------------------------------

// Writes value with every reserved bit set and expects the named fields back.
// The abort and clear bits of a queue's CTRL and the bit of FAULT_CLEAR act
// when written, so they are left to the value.
task automatic write_with_reserved(int unsigned addr, bit [31:0] value, bit [31:0] want,
                                   string what);
  bit [31:0] mask = qae_ref_pkg::reg_named_mask(addr);
  bit [31:0] action = '0;
  if (addr == RegFaultClear) action = 32'h1;
  else if (addr >= RegQueueBase && (addr - RegQueueBase) % QueueStride == QRegCtrl)
    action = 32'h6;
  fw.reg_write(addr, value | ~(mask | action));
  expect_reg(addr, want & mask, what);
endtask

task automatic sys_reserved_bits();
  qae_sub    sub;
  int        ring_index;
  bit [31:0] value;

  // Engine disabled and queues disabled, so nothing is fetched
  write_with_reserved(RegCtrl, 32'h0, 32'h0, "CTRL with reserved bits");
  write_with_reserved(RegIrqEnable, 32'h0, 32'h0, "IRQ_ENABLE with reserved bits");
  write_with_reserved(RegCplBaseLo, 32'h0012_3440, 32'h0012_3440, "CPL_BASE_LO");
  write_with_reserved(RegCplBaseHi, 32'h0000_7A01, 32'h0000_7A01, "CPL_BASE_HI");
  write_with_reserved(RegCplSize, 32'h0000_0005, 32'h5, "CPL_SIZE");
  write_with_reserved(RegCplHead, 32'h0000_0003, 32'h3, "CPL_HEAD");
  write_with_reserved(RegFaultClear, 32'h0000_0000, 32'h0, "FAULT_CLEAR");
  expect_reg(RegIrqStatus, 32'h1, "IRQ_STATUS with CPL_HEAD apart from CPL_TAIL");
  fw.wait_cycles(4);
  if (irq !== 1'b0) qae_fail("irq_o high with only reserved bits of IRQ_ENABLE written");
  for (int q = 0; q < NumQueues; q++) begin
    string what = $sformatf("queue %0d", q);
    write_with_reserved(fw.queue_reg(q, QRegBaseLo), 32'h0004_5680, 32'h0004_5680,
                        {what, " BASE_LO"});
    write_with_reserved(fw.queue_reg(q, QRegBaseHi), 32'h0000_1200 + q, 32'h1200 + q,
                        {what, " BASE_HI"});
    write_with_reserved(fw.queue_reg(q, QRegSize), 32'h0000_0004, 32'h4, {what, " SIZE"});
    write_with_reserved(fw.queue_reg(q, QRegTail), 32'h0000_0003, 32'h3, {what, " TAIL"});
    write_with_reserved(fw.queue_reg(q, QRegWeight), 32'h0000_0007, 32'h7, {what, " WEIGHT"});
    write_with_reserved(fw.queue_reg(q, QRegCtrl), 32'h0000_0000, 32'h0, {what, " CTRL"});
    expect_reg(fw.queue_reg(q, QRegStatus), 32'h0, {what, " QSTATUS, nothing fetched"});
    expect_reg(fw.queue_reg(q, QRegHead), 32'h0, {what, " HEAD, nothing fetched"});
  end
  expect_reg(RegStatus, 32'h0, "STATUS with only reserved bits of CTRL written");

  // Read-only registers read zero in their reserved bits
  begin
    int unsigned addrs[$] = '{RegConfig, RegStatus, RegIrqStatus, RegCplTail, RegFaultStatus};
    foreach (addrs[i]) begin
      fw.reg_read(addrs[i], value);
      if ((value & ~qae_ref_pkg::reg_named_mask(addrs[i])) != 0)
        qae_fail($sformatf("register 0x%03x reads 0x%08x with reserved bits set", addrs[i],
                           value));
    end
  end

  // A working setup, then a job whose queue CTRL is rewritten with reserved
  // bits while it runs. It must neither abort nor clear anything.
  fw.reset_state();
  fw.init();
  write_with_reserved(RegCtrl, 32'h1, 32'h1, "CTRL enable with reserved bits");
  write_with_reserved(fw.queue_reg(2, QRegWeight), 32'h2, 32'h2, "WEIGHT of a live queue");
  sub = fw.prepare(small_job(3000, 3000, 500));
  fw.place(2, sub, ring_index);
  for (int i = 0; i < 20; i++) begin
    fw.wait_cycles($urandom_range(400, 50));
    fw.reg_write(fw.queue_reg(2, QRegCtrl), 32'hFFFF_FFF9);
    read_qstatus(2, value);
    if ((value & ~qae_ref_pkg::reg_named_mask(fw.queue_reg(2, QRegStatus))) != 0)
      qae_fail($sformatf("QSTATUS reads 0x%08x with reserved bits set", value));
  end
  fw.wait_sub(sub);
  check_ok(sub, expect_join(sub.job));
  expect_reg(fw.queue_reg(2, QRegCtrl), 32'h1, "queue CTRL after the writes");
  expect_halted(2, 1'b0, "queue CTRL written with reserved bits");

  // A failed job, whose QSTATUS and CTRL then read with reserved bits clear
  sub = fw.prepare(small_job(8, 8, 6));
  sub.desc.opcode = 4'd9;
  fw.place(2, sub, ring_index);
  fw.wait_sub(sub);
  check_error(sub, ErrOpcode, 9, "opcode 9");
  read_qstatus(2, value);
  if ((value & ~qae_ref_pkg::reg_named_mask(fw.queue_reg(2, QRegStatus))) != 0)
    qae_fail($sformatf("QSTATUS of a halted queue reads 0x%08x", value));
  // Reserved bits alone must not clear the halt
  fw.reg_write(fw.queue_reg(2, QRegCtrl), 32'hFFFF_FFF9);
  expect_halted(2, 1'b1, "halt after CTRL with reserved bits only");
  fw.clear_halt(2);
  expect_halted(2, 1'b0, "halt after the clear bit");
endtask

// ---------------------------------------------------------------------------
// Completion order within a queue
// ---------------------------------------------------------------------------

function automatic int cpl_position(qae_sub sub);
  foreach (fw.cpl_log[i])
    if (int'(fw.cpl_log[i].queue_id) == sub.q && fw.cpl_log[i].ring_index == sub.idx) return i;
  return -1;
endfunction

task automatic sys_cpl_order();
  fw.init();
  for (int variant = 0; variant < 3; variant++) begin
    qae_sub          a;
    qae_sub          b;
    qae_sub          c;
    int              ring_index;
    int              b_watch;
    longint unsigned slot;
    longint unsigned lo;
    longint unsigned hi;
    string           what;

    what = (variant == 0) ? "prefetch rejected by its checks" :
           (variant == 1) ? "prefetch fetch fails" : "running job fails, prefetch rejected";
    engine_enable(1'b0);
    set_weight(3, 4);
    a = fw.prepare(small_job(4000, 4000, 1500));
    b = fw.prepare(small_job(16, 16, 8));
    c = fw.prepare(small_job(16, 16, 8));
    if (variant != 1) b.desc.opcode = 4'd7;
    fw.place(3, a, ring_index);
    fw.place(3, b, ring_index);
    fw.place(3, c, ring_index);
    slot = fw.ring_base[3] + 64 * longint'(b.idx);
    if (variant == 1) mem.add_error(slot, slot + 64, 1'b0, AxiRespDecErr, 1);
    lo = a.job.build.cols[0].stream_addr;
    hi = lo + a.job.build.cols[0].stream_bytes;
    if (variant == 2) mem.add_error(lo, hi, 1'b0, AxiRespSlvErr);
    b_watch = mem.add_watch(slot, slot + 64, 1'b0);
    engine_enable(1'b1);

    fw.wait_sub(a);
    if (variant == 2) begin
      check_read_error(a, lo, hi, what);
      // The halt drops the prefetch, so B waits for the clear
      expect_quiet(only(b), 3000, what);
      mem.clear_errors();
      fw.clear_halt(3);
    end else begin
      check_ok(a, expect_join(a.job), 1'b0);
    end
    fw.wait_sub(b);
    if (variant == 1) check_error(b, ErrDescFetch, {14'd0, AxiRespDecErr, slot[47:0]}, what);
    else check_error(b, ErrOpcode, 7, what);
    $display("sys_cpl_order: %s, descriptor B first read in cycle %0d, A completed in cycle %0d",
             what, mem.watches[b_watch].first_cycle, a.cpl_cycle);
    if (cpl_position(b) < cpl_position(a))
      qae_fail($sformatf("%s: B completed in slot %0d before A in slot %0d", what,
                         cpl_position(b), cpl_position(a)));
    expect_quiet(only(c), 3000, {what, ": C while the queue is halted"});
    expect_halted(3, 1'b1, what);
    expect_head(3, c.idx, {what, ": HEAD at C"});
    fw.clear_halt(3);
    fw.wait_sub(c);
    check_ok(c, expect_join(c.job));
    expect_quiet(none(), 2000, what);
    if (a.ncpl != 1 || b.ncpl != 1 || c.ncpl != 1)
      qae_fail($sformatf("%s: completions A %0d B %0d C %0d", what, a.ncpl, b.ncpl, c.ncpl));
    if (cpl_position(c) < cpl_position(b)) qae_fail($sformatf("%s: C completed before B", what));
  end
endtask

// ---------------------------------------------------------------------------
// Errors, aborts and resets in the middle of a spill or a merge
// ---------------------------------------------------------------------------

// A grace join that spills both sides at level 0, and a sort of several
// runs, with regions sized from the reference model
function automatic qae_job spill_job(opcode_e op, int unsigned build_rows, int unsigned capacity);
  qae_job job = join_test_grace_job(op, build_rows, build_rows * 2 / 3, 4);
  job.capacity = capacity;
  join_test_size(job);
  return job;
endfunction

function automatic qae_job sort_runs_job(int unsigned rows, int unsigned run_size);
  qae_job job = join_test_sort_job(rows, 400, -1, 0);
  job.capacity = run_size;
  join_test_size(job);
  return job;
endfunction

// The error detail names one of the failed bursts in [lo, hi)
function automatic void check_resp_error(qae_sub sub, bit is_write, longint unsigned lo,
                                         longint unsigned hi, string what);
  bit ok = 1'b0;
  if (sub.cpl.status != (is_write ? ErrWriteResp : ErrReadResp))
    qae_fail($sformatf("%s: status %0d detail 0x%0x, expected %s", what, sub.cpl.status,
                       sub.cpl.err_detail, is_write ? "ERR_WRITE_RESP" : "ERR_READ_RESP"));
  foreach (mem.err_hits[i])
    if (mem.err_hits[i].is_write == is_write && mem.err_hits[i].addr < hi &&
        mem.err_hits[i].addr + 256 > lo &&
        sub.cpl.err_detail == {14'd0, mem.err_hits[i].resp, mem.err_hits[i].addr[47:0]})
      ok = 1'b1;
  if (!ok) qae_fail($sformatf("%s: detail 0x%0x names no failed burst", what, sub.cpl.err_detail));
endfunction

// Waits for traffic into a watched range, and fails at once when the job
// completes first
task automatic wait_traffic(int watch, qae_sub sub, int unsigned limit, string what);
  int unsigned polls = 0;
  while (!mem.watches[watch].hit) begin
    if (polls > limit) qae_fail($sformatf("%s: traffic never seen", what));
    if (polls % 200 == 0) fw.drain();
    if (sub.done)
      qae_fail($sformatf("%s: the job completed with status %0d detail 0x%0x before the traffic",
                         what, sub.cpl.status, sub.cpl.err_detail));
    polls++;
    @(posedge clk);
  end
endtask

function automatic void check_models(string what);
  if (join_test_failures() != 0)
    qae_fail($sformatf("%s: %0d check(s) against the reference model failed", what,
                       join_test_failures()));
endfunction

// SLVERR on a write into scratch memory (round 0) and on a read from it
// (round 1) while one job waits on every queue. The job that spills or
// merges on queue 3 ends with the error, naming a failed burst, and halts.
// The seven plain joins beside it are correct and their queues stay
// unhalted. After the clear the same job runs correctly on queue 3.
task automatic scratch_error(bit sort);
  string what;
  for (int round = 0; round < 2; round++) begin
    qae_sub          subs[NumQueues];
    qae_result       want[NumQueues];
    qae_sub          retry;
    int              ring_index;
    int              out_watch;
    int              scratch_watch;
    longint unsigned lo;
    longint unsigned hi;
    what = $sformatf("SLVERR on a %s %s", sort ? "run" : "partition",
                     (round == 0) ? "write" : "read");
    fw.init();
    engine_enable(1'b0);
    for (int q = 0; q < NumQueues; q++) begin
      if (q == 3) subs[q] = fw.prepare(sort ? sort_runs_job(3000, 256) :
                                       spill_job(OpJoinFullOuter, 1500, 256));
      else subs[q] = fw.prepare(small_job(200, 300, 64));
      if (q != 3) want[q] = expect_join(subs[q].job);
      fw.place(q, subs[q], ring_index);
    end
    lo = subs[3].scratch_base;
    hi = lo + 64 * longint'(subs[3].scratch_lines);
    mem.add_error(lo, hi, round == 0, AxiRespSlvErr, 1);
    out_watch = mem.add_watch(
        subs[3].out_base, subs[3].out_base + 64 * longint'(subs[3].out_lines), 1'b1
    );
    scratch_watch = mem.add_watch(lo, hi, 1'b1);
    engine_enable(1'b1);
    for (int q = 0; q < NumQueues; q++) fw.wait_sub(subs[q], 4_000_000);
    for (int q = 0; q < NumQueues; q++) begin
      if (q == 3) continue;
      check_ok(subs[q], want[q], 1'b0);
      expect_halted(q, 1'b0, {what, ": a queue beside the failing one"});
    end
    check_resp_error(subs[3], round == 0, lo, hi, what);
    check_stop_counters(subs[3], out_watch, subs[3].cpl.status, what, scratch_watch);
    expect_halted(3, 1'b1, what);

    mem.clear_errors();
    fw.clear_halt(3);
    subs[3].job.tag = '0;
    retry = fw.prepare(subs[3].job);
    fw.place(3, retry, ring_index);
    fw.wait_sub(retry, 4_000_000);
    join_test_check_sub({what, ", the same job after the clear"}, retry);
    check_queue_regs(retry);
  end
  check_models(what);
endtask

task automatic sys_spill_err();
  join_test_features(1'b1, 1'b0);
  scratch_error(1'b0);
endtask

task automatic sys_run_err();
  join_test_features(1'b0, 1'b1);
  scratch_error(1'b1);
endtask

// Register accesses in the first cycle after a reset, and the registers
// that reset clears
task automatic first_cycle_access(string what);
  bit [31:0] id_value;
  bit        read_ok;
  bit        write_ok;
  fork
    u_axil.read(RegId, id_value, read_ok);
    u_axil.write(fw.queue_reg(5, QRegWeight), 32'd3, 4'hF, write_ok);
  join
  if (!read_ok || !write_ok) qae_fail({what, ": register access right after reset failed"});
  if (id_value != EngineId) qae_fail($sformatf("%s: ID reads 0x%0x right after reset", what, id_value));
  expect_reg(fw.queue_reg(5, QRegWeight), 3, {what, ": WEIGHT written right after reset"}, 32'hFF);
  expect_reg(RegCtrl, 0, {what, ": CTRL after reset"});
  expect_reg(RegCplTail, 0, {what, ": CPL_TAIL after reset"});
  for (int q = 0; q < NumQueues; q++) begin
    expect_reg(fw.queue_reg(q, QRegStatus), 0, {what, ": QSTATUS after reset"});
    expect_reg(fw.queue_reg(q, QRegHead), 0, {what, ": HEAD after reset"});
  end
  if (irq !== 1'b0) qae_fail({what, ": irq_o high after reset"});
endtask

// Reset while a grace join writes its partitions, at the first partition
// burst and a random time after it. A register access lands in the first
// cycle after the reset, and the same join then runs correctly.
task automatic sys_spill_reset();
  join_test_features(1'b1, 1'b0);
  for (int round = 0; round < 2; round++) begin
    qae_sub sub;
    qae_sub beside;
    int     ring_index;
    string  what = $sformatf("reset in a spill, round %0d", round);

    fw.reset_state();
    fw.init();
    sub = fw.prepare(spill_job(OpJoinLeftOuter, 4000, 512));
    beside = fw.prepare(small_job(300, 300, 100));
    fw.place(2, sub, ring_index);
    fw.place(6, beside, ring_index);
    wait_traffic(sub.scratch_watch, sub, 2_000_000, what);
    if (round == 1) fw.wait_cycles($urandom_range(400, 20));
    apply_reset($urandom_range(20, 3));
    first_cycle_access(what);

    fw.reset_state();
    fw.init();
    sub.job.tag = '0;
    sub = fw.prepare(sub.job);
    fw.place(2, sub, ring_index);
    fw.wait_sub(sub, 4_000_000);
    join_test_check_sub({what, ", the join again"}, sub);
    check_queue_regs(sub);
  end
  check_models("sys_spill_reset");
endtask

// Abort of a sort in its merge, with a join waiting on another queue, then a
// reset in the merge of the same sort with an access in the first cycle
// after it. The sort runs correctly after each.
task automatic sys_merge_abort();
  qae_job job;
  qae_sub sub;
  qae_sub beside;
  int     ring_index;
  int     merge_reads;

  join_test_features(1'b0, 1'b1);
  job = sort_runs_job(20_000, 1024);
  fw.init();
  sub = fw.prepare(job);
  merge_reads = mem.add_watch(sub.scratch_base, sub.scratch_base + 64 * longint'(sub.scratch_lines),
                              1'b0);
  beside = fw.prepare(small_job(300, 300, 100));
  fw.place(4, sub, ring_index);
  fw.place(1, beside, ring_index);
  wait_traffic(merge_reads, sub, 3_000_000, "abort in a merge");
  fw.abort(4);
  fw.wait_sub(sub, 2_000_000);
  if (sub.cpl.status != ErrAborted)
    qae_fail($sformatf("abort in a merge: status %0d detail 0x%0x, expected ERR_ABORTED",
                       sub.cpl.status, sub.cpl.err_detail));
  expect_halted(4, 1'b1, "abort in a merge");
  fw.wait_sub(beside);
  check_ok(beside, expect_join(beside.job));
  fw.clear_halt(4);
  job.tag = '0;
  sub = fw.prepare(job);
  fw.place(4, sub, ring_index);
  fw.wait_sub(sub, 4_000_000);
  join_test_check_sub("the sort after the abort", sub);

  job.tag = '0;
  sub = fw.prepare(job);
  merge_reads = mem.add_watch(sub.scratch_base, sub.scratch_base + 64 * longint'(sub.scratch_lines),
                              1'b0);
  fw.place(0, sub, ring_index);
  wait_traffic(merge_reads, sub, 3_000_000, "reset in a merge");
  fw.wait_cycles($urandom_range(300, 1));
  apply_reset($urandom_range(20, 3));
  first_cycle_access("reset in a merge");
  fw.reset_state();
  fw.init();
  job.tag = '0;
  sub = fw.prepare(job);
  fw.place(0, sub, ring_index);
  fw.wait_sub(sub, 4_000_000);
  join_test_check_sub("the sort after the reset", sub);
  check_queue_regs(sub);
  check_models("sys_merge_abort");
endtask

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------

// Abort or reset while one phase of a job moves its stream, for every phase
// of the cover points. The phase is taken from the stream times kept for
// those points. After the abort or the reset the same job runs again and is
// checked against the reference model.
function automatic qae_job phase_job(int phase);
  qae_job job;
  case (phase)
    CoverPhaseScan: begin
      bit [63:0] build_keys[$];
      bit [63:0] probe_keys[$];
      bit        no_nulls  [$];
      bit        used      [bit [63:0]];
      repeat (3000) build_keys.push_back(join_test_unique(used));
      for (int i = 0; i < 20; i++) probe_keys.push_back(build_keys[i*7]);
      job = join_test_u64_job(OpJoinRightOuter, build_keys, no_nulls, probe_keys, no_nulls);
      join_test_size(job);
    end
    CoverPhasePart, CoverPhaseReload: job = spill_job(OpJoinLeftOuter, 4000, 512);
    CoverPhaseRungen, CoverPhaseMerge: job = sort_runs_job(3000, 256);
    default: begin
      job = small_job(3000, 3000, 2000);
      join_test_size(job);
    end
  endcase
  return job;
endfunction

task automatic phase_wait(int phase, longint unsigned since, string what);
  longint unsigned limit = cycle + 3_000_000;
  while (!(cover_phase_last[phase] > since && cycle - cover_phase_last[phase] <= 2)) begin
    if (cycle > limit) qae_fail({what, ": the phase was never seen"});
    @(posedge clk);
  end
endtask

task automatic sys_phase_stop(bit reset);
  join_test_features(1'b1, 1'b1);
  join_test_model.pred_built = 1'b1;
  for (int phase = 0; phase < CoverPhases; phase++) begin
    qae_sub sub;
    qae_job job;
    int     ring_index;
    int     q = phase % NumQueues;
    string  what = $sformatf("%s in phase %0d", reset ? "reset" : "abort", phase);

    fw.reset_state();
    fw.init();
    job = phase_job(phase);
    sub = fw.prepare(job);
    fw.place(q, sub, ring_index);
    phase_wait(phase, cycle, what);
    if (reset) begin
      apply_reset($urandom_range(20, 3));
      first_cycle_access(what);
    end else begin
      fw.abort(q);
      fw.wait_sub(sub, 4_000_000);
      if (sub.cpl.status == ErrAborted) begin
        expect_halted(q, 1'b1, what);
        fw.clear_halt(q);
      end else if (sub.cpl.status == ErrNone) begin
        $display("%s: the job ended before the abort", what);
        join_test_check_sub(what, sub);
      end else begin
        qae_fail($sformatf("%s: status %0d detail 0x%0x, expected ERR_ABORTED", what,
                           sub.cpl.status, sub.cpl.err_detail));
      end
    end

    fw.reset_state();
    fw.init();
    job.tag = '0;
    sub = fw.prepare(job);
    fw.place(q, sub, ring_index);
    fw.wait_sub(sub, 4_000_000);
    join_test_check_sub({what, ", the job again"}, sub);
    check_queue_regs(sub);
  end
  check_models(reset ? "sys_phase_reset" : "sys_phase_abort");
endtask

task automatic run_sys_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "sys_regs":          if (TestGroups[1]) sys_regs(); else known = 1'b0;
    "sys_join":          if (TestGroups[1]) sys_join(); else known = 1'b0;
    "sys_wrr":           if (TestGroups[2]) sys_wrr(); else known = 1'b0;
    "sys_bad_ring":      if (TestGroups[3]) sys_bad_ring(); else known = 1'b0;
    "sys_cpl_fault":     if (TestGroups[3]) sys_cpl_fault(); else known = 1'b0;
    "sys_abort":         if (TestGroups[0]) sys_abort(); else known = 1'b0;
    "sys_cpl_full":      if (TestGroups[1]) sys_cpl_full(); else known = 1'b0;
    "sys_race":          if (TestGroups[1]) sys_race(); else known = 1'b0;
    "sys_page_err":      if (TestGroups[4]) sys_page_err(); else known = 1'b0;
    "sys_desc_checks":   if (TestGroups[4]) sys_desc_checks(); else known = 1'b0;
    "sys_reset":         if (TestGroups[4]) sys_reset(); else known = 1'b0;
    "sys_halt_prefetch": if (TestGroups[3]) sys_halt_prefetch(); else known = 1'b0;
    "sys_reject_ring":   if (TestGroups[2]) sys_reject_ring(); else known = 1'b0;
    "sys_wrr_reset":     if (TestGroups[9]) sys_wrr_reset(); else known = 1'b0;
    "sys_reserved_bits": if (TestGroups[9]) sys_reserved_bits(); else known = 1'b0;
    "sys_cpl_order":     if (TestGroups[9]) sys_cpl_order(); else known = 1'b0;
    "sys_spill_err":     if (TestGroups[9]) sys_spill_err(); else known = 1'b0;
    "sys_run_err":       if (TestGroups[9]) sys_run_err(); else known = 1'b0;
    "sys_spill_reset":   if (TestGroups[9]) sys_spill_reset(); else known = 1'b0;
    "sys_merge_abort":   if (TestGroups[9]) sys_merge_abort(); else known = 1'b0;
    "sys_phase_abort":   if (TestGroups[9]) sys_phase_stop(1'b0); else known = 1'b0;
    "sys_phase_reset":   if (TestGroups[9]) sys_phase_stop(1'b1); else known = 1'b0;
    default:             known = 1'b0;
  endcase
endtask
