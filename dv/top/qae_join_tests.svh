// Join and performance tests of the top level

task automatic join_perf_start();
  @(posedge clk);
  for (int p = 0; p < 2; p++) begin
    join_perf_rows[p]  = 0;
    join_perf_first[p] = 0;
    join_perf_last[p]  = 0;
    join_perf_seen[p]  = 1'b0;
  end
  join_perf_armed = 1'b1;
endtask

function automatic real join_perf_rate(bit phase);
  longint unsigned cycles = join_perf_last[phase] - join_perf_first[phase] + 1;
  if (!join_perf_seen[phase]) return 0.0;
  $display("%s phase: %0d rows over %0d cycles", (phase == JoinPerfProbe) ? "probe" : "build",
           join_perf_rows[phase], cycles);
  return real'(join_perf_rows[phase]) / real'(cycles);
endfunction

// ---------------------------------------------------------------------------
// Checking one job
// ---------------------------------------------------------------------------

int unsigned               join_test_errors = 0;
int unsigned               join_test_jobs = 0;
int unsigned               join_test_queue = 0;
string                     join_test_cases = "build/cases";
// Probe rows of one segment of a chunked join, as the cases were generated
int unsigned               join_bitmap_rows = qae_pkg::ChunkBitmapRows;

qae_ref_pkg::qae_ref_model join_test_model = new();

function automatic void join_test_error(string what);
  join_test_errors++;
  $display("JOIN CHECK FAILED: %s", what);
endfunction

// Counters of a finished job. rows_in and rows_out are exact. bytes_read is
// a lower bound where the model says so (grace joins, top-K sorts), and
// parts_spilled lies in the model's range. The scratch share of a grace
// join's bytes_written is checked against the memory model afterwards.
function automatic void join_test_counters(string what, qae_result got, qae_result want,
                                           string source);
  bit bad;
  bad = got.rows_in != want.rows_in || got.rows_out != want.rows_out ||
      got.parts_spilled < want.parts_least || got.parts_spilled > want.parts_spilled;
  if (want.read_at_least) bad |= got.bytes_read < want.bytes_read;
  else bad |= got.bytes_read != want.bytes_read;
  if (!want.grace) bad |= got.bytes_written != want.bytes_written;
  if (bad)
    join_test_error($sformatf(
                    "%s: rows in/out %0d/%0d, bytes read/written %0d/%0d, parts %0d, %s says %0d/%0d, %s%0d/%s, %0d to %0d",
                    what,
                    got.rows_in,
                    got.rows_out,
                    got.bytes_read,
                    got.bytes_written,
                    got.parts_spilled,
                    source,
                    want.rows_in,
                    want.rows_out,
                    want.read_at_least ? "at least " : "",
                    want.bytes_read,
                    want.grace ? "free" : $sformatf("%0d", want.bytes_written),
                    want.parts_least,
                    want.parts_spilled
                    ));
endfunction

// The scratch share of bytes_written is every byte the job strobed into its
// scratch region, as the memory model saw it, in whole lines, and a job that
// spills reads its scratch lines back on top of its table lines. The bound of
// one region holds for a grace join only, because the extra passes of a sort
// write the two halves of its region again.
function automatic void join_test_scratch(string what, qae_sub sub, qae_result got,
                                          qae_result want);
  longint unsigned share;
  longint unsigned strobed;
  longint unsigned lines_back;
  if (got.status != ErrNone) return;
  strobed = (sub.scratch_watch < 0) ? 0 : mem.watches[sub.scratch_watch].w_bytes;
  if (!want.scratch_written) begin
    if (sub.job.op != OpSort && strobed != 0)
      join_test_error($sformatf("%s: %0d bytes strobed into scratch by a join that spills nothing",
                                what, strobed));
    return;
  end
  share = got.bytes_written - got.rows_out * sub.rec_bytes;
  lines_back = mem.lines_read(sub.scratch_base, sub.scratch_base + 64 * longint'(sub.scratch_lines));
  if (got.bytes_written < got.rows_out * sub.rec_bytes || share == 0 ||
      (want.grace && (share % 64 != 0 || share > 64 * longint'(sub.scratch_lines))))
    join_test_error($sformatf(
                    "%s: bytes_written %0d leaves %0d bytes of scratch beside %0d records, region %0d lines",
                    what, got.bytes_written, share, got.rows_out, sub.scratch_lines));
  if (share != strobed)
    join_test_error($sformatf("%s: bytes_written counts %0d scratch bytes, %0d were strobed", what,
                              share, strobed));
  if (want.read_at_least && got.bytes_read < want.bytes_read + 64 * longint'(lines_back))
    join_test_error($sformatf("%s: bytes_read %0d below the %0d table bytes and %0d scratch lines read",
                              what, got.bytes_read, want.bytes_read, lines_back));
endfunction

function automatic string sort_text(tb_sort_t rec);
  return $sformatf("(row %0h, key %032h, payload %0h)", rec.row_id, rec.key, rec.payload);
endfunction

// The two invariants of a sort, from the input table alone: the output is a
// permutation of the rows that pass the predicates (top-K: of the K first of
// them, no row left out ordering before a row that is in), and it is
// ordered by normalized key and then row ID
function automatic void sort_invariants(string what, qae_job job, qae_result got);
  bit          seen      [int unsigned];
  bit [127:0]  key_of    [int unsigned];
  int unsigned kept = 0;
  bit [127:0]  key;
  int unsigned bad_order = 0;
  int unsigned bad_rows = 0;
  int unsigned expected_count;

  for (int unsigned r = 0; r < job.build.rows(); r++) begin
    if (!qae_ref_pkg::row_passes(job, 1'b0, r)) continue;
    void'(qae_ref_pkg::sort_key(job, r, key));
    key_of[r] = key;
    kept++;
  end
  expected_count = (job.topk != 0 && job.topk < kept) ? job.topk : kept;
  if (got.status == ErrOutOverflow) expected_count = got.srt.size();
  if (got.srt.size() != expected_count)
    join_test_error($sformatf("%s: sort wrote %0d records, the input holds %0d to write", what,
                              got.srt.size(), expected_count));
  foreach (got.srt[i]) begin
    int unsigned row = got.srt[i].row_id;
    if (!key_of.exists(row) || seen.exists(row)) begin
      if (bad_rows == 0)
        join_test_error($sformatf("%s: record %0d names row %0h, %s", what, i, row,
                                  key_of.exists(row) ? "a second time" : "not an input row"));
      bad_rows++;
      continue;
    end
    seen[row] = 1'b1;
    if (i > 0 && key_of.exists(got.srt[i-1].row_id)) begin
      tb_sort_t previous;
      tb_sort_t current;
      previous.key = key_of[got.srt[i-1].row_id];
      previous.row_id = got.srt[i-1].row_id;
      current.key = key_of[row];
      current.row_id = row;
      if (!qae_ref_pkg::sort_before(previous, current)) begin
        if (bad_order == 0)
          join_test_error($sformatf("%s: record %0d %s does not order after %s", what, i,
                                    sort_text(current), sort_text(previous)));
        bad_order++;
      end
    end
  end
  // Rows left out by top-K order after the last row written
  if (bad_rows == 0 && got.srt.size() != 0 && got.srt.size() < kept) begin
    tb_sort_t last;
    last.key = key_of[got.srt[got.srt.size()-1].row_id];
    last.row_id = got.srt[got.srt.size()-1].row_id;
    foreach (key_of[r]) begin
      tb_sort_t other;
      if (seen.exists(r)) continue;
      other.key = key_of[r];
      other.row_id = r;
      if (qae_ref_pkg::sort_before(other, last)) begin
        join_test_error($sformatf("%s: row %0h was left out but orders before the last row written",
                                  what, r));
        break;
      end
    end
  end
  if (bad_order > 1 || bad_rows > 1)
    join_test_error($sformatf("%s: %0d records out of order, %0d bad rows", what, bad_order,
                              bad_rows));
endfunction

// Sort records as a sequence, a prefix after an output overflow
function automatic void sort_compare(string what, qae_result got, qae_result want, string source,
                                     bit prefix);
  int unsigned n = got.srt.size();
  if (!prefix && n != want.srt.size()) begin
    join_test_error($sformatf("%s: %0d sort records, %s has %0d", what, n, source, want.srt.size()));
    return;
  end
  if (n > want.srt.size()) n = want.srt.size();
  for (int unsigned i = 0; i < n; i++) begin
    if (got.srt[i] != want.srt[i]) begin
      join_test_error($sformatf("%s: sort record %0d is %s, %s has %s", what, i,
                                sort_text(got.srt[i]), source, sort_text(want.srt[i])));
      return;
    end
  end
endfunction

// Compares the engine's outcome with the reference model and any oracle files.
// Records are only compared when the job succeeded or overflowed its output
// region, and after an overflow the records written must be a sub-multiset
// (a prefix for a sort).
function automatic void join_test_compare(string what, qae_job job, qae_result got_raw,
                                          qae_result ref_raw, qae_result oracles[$]);
  qae_ref_pkg::qae_ref_model model = join_test_model;
  qae_result                 got = model.canon(job, got_raw);
  qae_result                 want = model.canon(job, ref_raw);
  bit                        is_sort = (job.op == OpSort);
  string                     why;

  if (got.status != want.status ||
      (want.status != ErrOutOverflow && !want.detail_free && got.err_detail != want.err_detail)) begin
    join_test_error($sformatf(
                    "%s: status %0d detail 0x%0h, expected %0d detail 0x%0h",
                    what,
                    got.status,
                    got.err_detail,
                    want.status,
                    want.err_detail
                    ));
    return;
  end

  if (want.status == ErrNone) begin
    join_test_counters(what, got, want, "the model");
    if (is_sort) begin
      sort_invariants(what, job, got);
      sort_compare(what, got, want, "the model", 1'b0);
    end else if (!model.same_multiset(got, want, why)) begin
      join_test_error($sformatf("%s: against the reference model, %s", what, why));
    end
  end else if (want.status == ErrOutOverflow) begin
    // The data path runs to its end, so every counter is the finished job's
    // with only the records that fit
    join_test_counters(what, got, want, "the model");
    if (is_sort) begin
      sort_invariants(what, job, got);
      sort_compare(what, got, want, "the model", 1'b1);
    end else if (!model.sub_multiset(got, want, why)) begin
      join_test_error($sformatf("%s: records after overflow, %s", what, why));
    end
  end

  foreach (oracles[i]) begin
    qae_result oracle = model.canon(job, oracles[i]);
    string     source = $sformatf("oracle %0d", i);
    if (oracle.status != got.status) begin
      join_test_error($sformatf(
                      "%s: status %0d, oracle %0d says %0d", what, got.status, i, oracle.status));
      continue;
    end
    if (got.status == ErrTableFull && oracle.err_detail != got.err_detail)
      join_test_error(
          $sformatf(
          "%s: detail 0x%0h, oracle %0d says 0x%0h", what, got.err_detail, i, oracle.err_detail));
    if (got.status == ErrNone) begin
      if (oracle.rows_out != got.rows_out || oracle.rows_in != got.rows_in)
        join_test_error($sformatf(
                        "%s: rows in/out %0d/%0d, oracle %0d says %0d/%0d",
                        what,
                        got.rows_in,
                        got.rows_out,
                        i,
                        oracle.rows_in,
                        oracle.rows_out
                        ));
      if (is_sort) sort_compare(what, got, oracle, source, 1'b0);
      else if (!model.same_multiset(got, oracle, why))
        join_test_error($sformatf("%s: against oracle %0d, %s", what, i, why));
    end else if (got.status == ErrOutOverflow) begin
      if (is_sort) sort_compare(what, got, oracle, source, 1'b1);
      else if (!model.sub_multiset(got, oracle, why))
        join_test_error($sformatf("%s: records after overflow against oracle %0d, %s", what, i, why
                        ));
    end
  end
endfunction

// Runs one job on the next queue and checks it. The output region is sized
// from the expected result, so a large job does not get a worst-case region.
task automatic join_test_run(string what, qae_job job, qae_result oracles[$] = {});
  qae_result got;
  join_test_run_got(what, job, got, oracles);
endtask

task automatic join_test_run_got(string what, qae_job job, output qae_result got,
                                 input qae_result oracles[$] = {});
  qae_ref_pkg::qae_ref_model model = join_test_model;
  qae_result                 expected;
  qae_result                 regs;
  int unsigned               q = join_test_queue;
  longint unsigned           started;

  // The firmware's default scratch region of a sort, known to the model
  if (job.op == OpSort && job.scratch_lines == 0) job.scratch_lines = job.build.rows() + 256;
  expected = model.run(job);
  if (job.out_lines == 0 && expected.status == ErrNone)
    job.out_lines = int'((longint'(expected.rec.size() + expected.srt.size()) *
                          qae_ref_pkg::record_bytes(job) + 63) / 64) + 1;

  started = join_perf_clock;
  fw.run_job(int'(q), job, got);
  join_test_jobs++;

  // Streams are placed by the firmware model, so byte counts are known now
  expected = model.run(job);
  join_test_compare(what, job, got, expected, oracles);
  join_test_scratch(what, fw.find_job(job), got, expected);

  fw.status(int'(q), regs);
  if (regs.status != got.status || regs.err_detail != got.err_detail ||
      regs.rows_in != got.rows_in || regs.rows_out != got.rows_out ||
      regs.bytes_read != got.bytes_read || regs.bytes_written != got.bytes_written ||
      regs.parts_spilled != got.parts_spilled)
    join_test_error($sformatf("%s: queue %0d registers differ from the completion", what, q));
  if (got.status != ErrNone) fw.clear_halt(int'(q));

  $display("%s: queue %0d status %0d, %0d rows in, %0d records, %0d cycles", what, q, got.status,
           got.rows_in, got.rows_out, join_perf_clock - started);
  join_test_queue = (join_test_queue + 1) % NumQueues;
endtask

// For the system tests: the features a test expects, the failures so far,
// regions sized before a job is placed by hand, and the check of a job that
// completed
function automatic void join_test_features(bit grace, bit sort);
  join_test_model.grace_built = grace;
  join_test_model.sort_built  = sort;
  join_test_model.topk_built  = sort;
endfunction

function automatic int unsigned join_test_failures();
  return join_test_errors;
endfunction

function automatic void join_test_size(qae_job job);
  qae_result expected;
  if (job.op == OpSort && job.scratch_lines == 0) job.scratch_lines = job.build.rows() + 256;
  if (job.op != OpSort && job.capacity != 0 && job.scratch_lines == 0) join_test_give_scratch(job);
  expected = join_test_model.run(job);
  if (job.out_lines == 0 && expected.status == ErrNone)
    job.out_lines = int'((longint'(expected.rec.size() + expected.srt.size()) *
                          qae_ref_pkg::record_bytes(job) + 63) / 64) + 1;
endfunction

function automatic void join_test_check_sub(string what, qae_sub sub);
  qae_result got = new();
  qae_result want;
  qae_result no_oracles[$];
  fw.fill_result(sub, got);
  fw.read_records(sub, sub.cpl.rows_out, got);
  fw.check_writes(sub, sub.cpl.rows_out);
  want = join_test_model.run(sub.job);
  join_test_compare(what, sub.job, got, want, no_oracles);
  join_test_scratch(what, sub, got, want);
  join_test_jobs++;
endfunction

// ---------------------------------------------------------------------------
// Cases generated by the oracles
// ---------------------------------------------------------------------------

// Probe rows in the level-1 partition of the build side's most frequent
// key, which is the probe partition of a chunked join
function automatic longint unsigned join_test_hot_partition(qae_job job);
  int unsigned     rows_of[bit [KeyW-1:0]];
  bit [KeyW-1:0]   key;
  bit [KeyW-1:0]   hot;
  bit              key_null;
  int unsigned     most = 0;
  longint unsigned count = 0;
  for (int unsigned r = 0; r < job.build.rows(); r++) begin
    if (!qae_ref_pkg::row_passes(job, 1'b0, r)) continue;
    qae_ref_pkg::join_key(job, 1'b0, r, key, key_null);
    if (key_null) continue;
    rows_of[key] = rows_of.exists(key) ? rows_of[key] + 1 : 1;
    if (rows_of[key] > most) begin
      most = rows_of[key];
      hot  = key;
    end
  end
  if (most == 0) return 0;
  for (int unsigned r = 0; r < job.probe.rows(); r++) begin
    if (!qae_ref_pkg::row_passes(job, 1'b1, r)) continue;
    qae_ref_pkg::join_key(job, 1'b1, r, key, key_null);
    if (key_null) continue;
    if (qae_ref_pkg::key_hash(key) >> 20 == qae_ref_pkg::key_hash(hot) >> 20) count++;
  end
  return count;
endfunction

// Runs every case whose name starts with the prefix. With part_least set,
// the probe partition of the hot key must hold part_least to part_most rows,
// so that a case generated for another bitmap size fails here.
task automatic join_test_cases_run(string prefix, longint unsigned part_least = 0,
                                   longint unsigned part_most = 0);
  qae_ref_case_pkg::qae_ref_case reader = new();
  int                            fd;
  string                         name;
  int                            count = 0;

  fd = $fopen({join_test_cases, "/index.txt"}, "r");
  if (fd == 0) begin
    join_test_error({"cannot open ", join_test_cases, "/index.txt, run dv/oracle/gen_cases.py"});
    return;
  end
  while ($fscanf(
      fd, "%s", name
  ) == 1) begin
    qae_job    job;
    qae_result oracles                            [$];
    string     dir = {join_test_cases, "/", name};
    string     case_name;
    if (name.len() < prefix.len() || name.substr(0, prefix.len() - 1) != prefix) continue;
    if (!reader.load_case(dir, job, case_name) || case_name != name) begin
      join_test_error($sformatf("case %s: %s", name, reader.why));
      continue;
    end
    for (int i = 0; i < 2; i++) begin
      qae_result oracle;
      string     source;
      if (!reader.load_expect(
              {dir, "/", (i == 0) ? "expected_sqlite.txt" : "expected_numpy.txt"}, oracle, source
          ) || source != ((i == 0) ? "sqlite3" : "numpy")) begin
        join_test_error($sformatf("case %s: %s", name, reader.why));
        continue;
      end
      oracles.push_back(oracle);
    end
    if (oracles.size() != 2) continue;
    if (part_least != 0) begin
      longint unsigned rows = join_test_hot_partition(job);
      if (rows < part_least || rows > part_most) begin
        join_test_error($sformatf("case %s: %0d probe rows in the hot partition, not %0d to %0d",
                                  name, rows, part_least, part_most));
        continue;
      end
    end
    if (job.capacity != 0 && join_test_model.grace_built) join_test_give_scratch(job);
    join_test_run(name, job, oracles);
    count++;
  end
  $fclose(fd);
  if (count == 0) join_test_error($sformatf("no case named %s* in %s", prefix, join_test_cases));
endtask

// ---------------------------------------------------------------------------
// Tables generated here
// ---------------------------------------------------------------------------

// 64-bit keys that are unique within one call's table
function automatic bit [63:0] join_test_unique(ref bit used[bit [63:0]]);
  bit [63:0] value;
  do value = {$urandom(), $urandom()}; while (used.exists(value));
  used[value] = 1'b1;
  return value;
endfunction

function automatic qae_job join_test_u64_job(opcode_e op, bit [63:0] build_keys[$],
                                             bit build_nulls[$], bit [63:0] probe_keys[$],
                                             bit probe_nulls[$]);
  qae_job    job = new();
  qae_column col;
  job.op = op;
  job.key_cols = 1;
  job.key_type[0] = TypeU64;
  job.key_width[0] = 8;
  job.build_key_col[0] = 0;
  job.probe_key_col[0] = 0;
  job.build = new("build");
  job.probe = new("probe");
  col = new(TypeU64, 8, build_nulls.size() != 0);
  foreach (build_keys[i]) col.push(128'(build_keys[i]), (i < build_nulls.size()) && build_nulls[i]);
  job.build.cols.push_back(col);
  col = new(TypeU64, 8, probe_nulls.size() != 0);
  foreach (probe_keys[i]) col.push(128'(probe_keys[i]), (i < probe_nulls.size()) && probe_nulls[i]);
  job.probe.cols.push_back(col);
  return job;
endfunction

function automatic void join_test_shuffle(ref bit [63:0] keys[$]);
  for (int i = keys.size() - 1; i > 0; i--) begin
    int        j = $urandom_range(i, 0);
    bit [63:0] swap = keys[i];
    keys[i] = keys[j];
    keys[j] = swap;
  end
endfunction

// One key on every entry of the table: a single chain
task automatic join_test_single_key();
  bit     [63:0] build_keys                     [$];
  bit     [63:0] probe_keys                     [$];
  bit            no_nulls                       [$];
  bit            probe_nulls                    [$];
  qae_job        job;
  bit     [63:0] hot = {$urandom(), $urandom()};

  repeat (TableEntries) build_keys.push_back(hot);
  probe_keys = '{hot, hot ^ 64'd1, 64'd0};
  probe_nulls = '{1'b0, 1'b0, 1'b1};
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, probe_nulls);
  job.page_rows = 4096;
  join_test_run("single key chain, inner", job);

  // Nothing matches, so the scan emits the whole chain
  probe_keys = '{hot ^ 64'd2, 64'd0};
  probe_nulls = '{1'b0, 1'b1};
  job = join_test_u64_job(OpJoinFullOuter, build_keys, no_nulls, probe_keys, probe_nulls);
  job.page_rows = 4096;
  join_test_run("single key chain, full outer", job);
endtask

// Every key twice fills the table exactly
task automatic join_test_twice_full();
  bit     [63:0] build_keys[$];
  bit     [63:0] probe_keys[$];
  bit            no_nulls  [$];
  bit            used      [bit [63:0]];
  qae_job        job;

  for (int i = 0; i < int'(TableEntries / 2); i++) begin
    bit [63:0] key = join_test_unique(used);
    build_keys.push_back(key);
    build_keys.push_back(key);
    probe_keys.push_back(key);
  end
  join_test_shuffle(build_keys);
  join_test_shuffle(probe_keys);
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, no_nulls);
  job.page_rows = 4096;
  join_test_run("every key twice, full table", job);
endtask

// Overflow on the last insert of a build that fills the whole table
task automatic join_test_last_insert();
  bit     [63:0] build_keys [$];
  bit     [63:0] probe_keys [$];
  bit            build_nulls[$];
  bit            no_nulls   [$];
  bit            used       [bit [63:0]];
  qae_job        job;

  // Null rows take no entry, so the failing row is the last one
  for (int i = 0; i < int'(TableEntries) + 1; i++) begin
    if (i % 97 == 13) begin
      build_keys.push_back(64'd0);
      build_nulls.push_back(1'b1);
    end
    build_keys.push_back(join_test_unique(used));
    build_nulls.push_back(1'b0);
  end
  probe_keys = '{build_keys[0], build_keys[5]};
  job = join_test_u64_job(OpJoinLeftOuter, build_keys, build_nulls, probe_keys, no_nulls);
  job.page_rows = 4096;
  join_test_run("table full on the last insert", job);

  // The same build fits when its last row is dropped
  void'(build_keys.pop_back());
  void'(build_nulls.pop_back());
  job = join_test_u64_job(OpJoinLeftOuter, build_keys, build_nulls, probe_keys, no_nulls);
  job.page_rows = 4096;
  join_test_run("table exactly full", job);
endtask

// Random values from a small domain, so that keys meet
function automatic bit [127:0] join_test_value(col_type_e col_type, int unsigned width,
                                               int unsigned domain, bit [127:0] salt);
  bit [63:0] doubles[10] = '{
      64'h0,
      64'h8000_0000_0000_0000,
      64'h7FF8_0000_0000_0000,
      64'hFFF0_0000_0000_0001,
      64'h7FF0_0000_0000_0000,
      64'hFFF0_0000_0000_0000,
      64'h3FF8_0000_0000_0000,
      64'hC002_0000_0000_0000,
      64'h0000_0000_0000_0001,
      64'h7FEF_FFFF_FFFF_FFFF
  };
  int unsigned bits = qae_ref_pkg::type_value_bits(col_type, width);
  bit [127:0] value;
  if (col_type == TypeF64) begin
    value = 128'(doubles[$urandom_range(9, 0)]);
    // Other NaN payloads of the same key
    if (value == 128'h7FF8_0000_0000_0000 && $urandom_range(1, 0) == 1)
      value = {64'd0, $urandom_range(1, 0) == 1, 11'h7FF, 20'($urandom()) | 20'd1, 32'($urandom())};
    return value;
  end
  value = 128'($urandom_range(domain - 1, 0)) ^ salt;
  if (col_type == TypeBytes) bits = 8 * width;
  return value & qae_ref_pkg::width_mask(bits);
endfunction

function automatic qae_job join_test_random_job(int unsigned max_rows, int op_choice = -1);
  qae_job job = new();
  col_type_e types[10] = '{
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
  opcode_e ops[7] = '{
      OpJoinInner,
      OpJoinLeftOuter,
      OpJoinRightOuter,
      OpJoinFullOuter,
      OpJoinSemi,
      OpJoinAnti,
      OpJoinNotIn
  };
  int unsigned key_bytes = 0;
  int unsigned domain = $urandom_range(64, 2);
  int unsigned build_rows = $urandom_range(max_rows, 0);
  int unsigned probe_rows = $urandom_range(max_rows, 1);
  int unsigned build_null_pct = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(20, 1);
  int unsigned probe_null_pct = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(20, 1);
  bit [127:0] salt[MaxKeyCols];
  qae_table tables[2];

  job.op = (op_choice < 0) ? ops[$urandom_range(6, 0)] : opcode_e'(op_choice);
  job.fmt = (qae_ref_pkg::is_probe_only_op(job.op)) ? 0 : $urandom_range(1, 0);
  job.key_cols = (job.op == OpJoinNotIn) ? 1 : $urandom_range(4, 1);
  for (int k = 0; k < int'(job.key_cols); k++) begin
    do begin
      job.key_type[k]  = types[$urandom_range(9, 0)];
      job.key_width[k] = (job.key_type[k] == TypeBytes) ? $urandom_range(16, 1) : 8;
    end while (key_bytes + qae_ref_pkg::column_key_bytes(
        job.key_type[k], job.key_width[k]
    ) > KeyBytes - (job.key_cols - 1 - k));
    key_bytes += qae_ref_pkg::column_key_bytes(job.key_type[k], job.key_width[k]);
    salt[k] = {$urandom(), $urandom(), $urandom(), $urandom()};
  end
  job.payload_en = $urandom_range(3, 0) != 0;
  job.page_rows  = $urandom_range(3, 0) == 0 ? $urandom_range(64, 1) : $urandom_range(1024, 65);
  job.enc_mode   = $urandom_range(3, 0) == 0 ? int'($urandom_range(2, 0)) : -1;

  // Key columns, then payload and a filler, in a random order per table
  for (int t = 0; t < 2; t++) begin
    int unsigned rows = (t == 0) ? build_rows : probe_rows;
    int unsigned null_pct = (t == 0) ? build_null_pct : probe_null_pct;
    qae_column   cols                                                  [$];
    int          order                                                 [$];
    tables[t] = new((t == 0) ? "build" : "probe");
    for (int k = 0; k < int'(job.key_cols); k++) begin
      qae_column col = new(job.key_type[k], job.key_width[k], null_pct != 0);
      for (int r = 0; r < int'(rows); r++)
      col.push(join_test_value(job.key_type[k], job.key_width[k], domain, salt[k]), $urandom_range(
               99, 0) < null_pct);
      cols.push_back(col);
    end
    if (t == 0 && job.payload_en) begin
      col_type_e   payload_type = types[$urandom_range(9, 0)];
      int unsigned width = (payload_type == TypeBytes) ? $urandom_range(8, 1) : 8;
      qae_column   col = new(payload_type, width, $urandom_range(1, 0) == 1);
      for (int r = 0; r < int'(rows); r++)
      col.push(join_test_value(payload_type, width, 1 << 16, 128'({$urandom(), $urandom()})),
               col.nullable && $urandom_range(9, 0) == 0);
      cols.push_back(col);
    end
    begin
      qae_column col = new(TypeU32, 4, 1'b0);
      for (int r = 0; r < int'(rows); r++) col.push(128'($urandom()));
      cols.push_back(col);
    end
    foreach (cols[i]) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      tables[t].cols.push_back(cols[order[i]]);
      if (order[i] < int'(job.key_cols)) begin
        if (t == 0) job.build_key_col[order[i]] = i;
        else job.probe_key_col[order[i]] = i;
      end else if (t == 0 && job.payload_en && order[i] == int'(job.key_cols)) begin
        job.payload_col = i;
      end
    end
  end
  job.build = tables[0];
  job.probe = tables[1];
  return job;
endfunction

task automatic join_test_random(int unsigned jobs, int unsigned max_rows);
  for (int i = 0; i < int'(jobs); i++) begin
    qae_job job = join_test_random_job(max_rows);
    join_test_run($sformatf(
                  "random job %0d (op %0d, %0d key columns, %0d/%0d rows)",
                  i,
                  job.op,
                  job.key_cols,
                  job.build.rows(),
                  job.probe.rows()
                  ), job);
  end
endtask

// width_m1 of columns that are not bytes is ignored wherever it is written:
// job descriptor, table descriptors and page headers
task automatic join_test_width_fields(int unsigned jobs, int unsigned max_rows);
  for (int i = 0; i < int'(jobs); i++) begin
    qae_job job = join_test_random_job(max_rows);
    int unsigned set = 0;
    for (int k = 0; k < MaxKeyCols; k++) begin
      job.key_width_field[k] = 4'($urandom_range(15, 1));
      if (k < int'(job.key_cols) && job.key_type[k] != TypeBytes) set++;
    end
    foreach (job.build.cols[c]) job.build.cols[c].width_field = 4'($urandom_range(15, 1));
    foreach (job.probe.cols[c]) job.probe.cols[c].width_field = 4'($urandom_range(15, 1));
    join_test_run($sformatf(
                  "width fields %0d (op %0d, %0d key columns, %0d not bytes)",
                  i,
                  job.op,
                  job.key_cols,
                  set
                  ), job);
  end
endtask

// ---------------------------------------------------------------------------
// Predicates, Bloom filter, grace joins and sorts
// ---------------------------------------------------------------------------

localparam opcode_e JoinOps[7] = '{
    OpJoinInner,
    OpJoinLeftOuter,
    OpJoinRightOuter,
    OpJoinFullOuter,
    OpJoinSemi,
    OpJoinAnti,
    OpJoinNotIn
};

// One to four predicates on random columns of either table. Constants are
// mostly values of the column, so that equality and the bounds bite.
function automatic void join_test_add_preds(qae_job job, bit sort_only = 1'b0);
  int unsigned count = $urandom_range(MaxPreds, 1);
  job.pred.delete();
  for (int i = 0; i < int'(count); i++) begin
    tb_pred_t  pred;
    qae_table  table_h;
    qae_column col;
    pred.side = sort_only ? 1'b0 : 1'($urandom_range(1, 0));
    table_h = pred.side ? job.probe : job.build;
    if (table_h.rows() == 0) begin
      pred.side = 1'b0;
      table_h = job.build;
    end
    pred.col = $urandom_range(table_h.cols.size() - 1, 0);
    col = table_h.cols[pred.col];
    pred.op = pred_op_e'($urandom_range(7, 0));
    if (table_h.rows() != 0 && $urandom_range(3, 0) != 0)
      pred.constant = 64'(col.value[$urandom_range(table_h.rows() - 1, 0)]);
    else pred.constant = {$urandom(), $urandom()};
    job.pred.push_back(pred);
  end
endfunction

// Every join type with predicates on both tables
task automatic join_test_preds(int unsigned per_op, int unsigned max_rows);
  join_test_model.pred_built = 1'b1;
  foreach (JoinOps[o]) begin
    for (int i = 0; i < int'(per_op); i++) begin
      qae_job job = join_test_random_job(max_rows, int'(JoinOps[o]));
      join_test_add_preds(job);
      join_test_run($sformatf("predicates, op %0d, %0d predicates, job %0d", job.op,
                              job.pred.size(), i), job);
    end
  end
endtask

// The same job with the Bloom filter off and on gives the same records
task automatic join_test_bloom(int unsigned per_op, int unsigned max_rows);
  string why;
  foreach (JoinOps[o]) begin
    for (int i = 0; i < int'(per_op); i++) begin
      qae_job    job = join_test_random_job(max_rows, int'(JoinOps[o]));
      qae_result off;
      qae_result on;
      job.bloom = 1'b0;
      join_test_run_got($sformatf("bloom off, op %0d, job %0d", job.op, i), job, off);
      job.bloom = 1'b1;
      job.tag = '0;
      join_test_run_got($sformatf("bloom on, op %0d, job %0d", job.op, i), job, on);
      if (off.status != on.status ||
          !join_test_model.same_multiset(join_test_model.canon(job, on),
                                         join_test_model.canon(job, off), why))
        join_test_error($sformatf("op %0d job %0d: bloom on differs from bloom off, %s", job.op,
                                  i, why));
    end
  end
endtask

// Table entries a build side needs: one per distinct key and whole stripes
// of 1, 2 and then 4 entries for its further rows
function automatic int unsigned join_test_entries(qae_job job);
  int unsigned rows_of[bit [KeyW-1:0]];
  int unsigned total = 0;
  for (int unsigned r = 0; r < job.build.rows(); r++) begin
    bit [KeyW-1:0] key;
    bit            key_null;
    if (!qae_ref_pkg::row_passes(job, 1'b0, r)) continue;
    qae_ref_pkg::join_key(job, 1'b0, r, key, key_null);
    if (key_null) continue;
    if (rows_of.exists(key)) rows_of[key]++;
    else rows_of[key] = 1;
  end
  foreach (rows_of[key]) begin
    int unsigned taken = 1;
    int unsigned stripe = 1;
    while (taken < rows_of[key]) begin
      taken += stripe;
      stripe = (stripe == 1 && taken == 2) ? 2 : 4;
    end
    total += taken;
  end
  return total;
endfunction

// u64 keys with duplicates, a hot key and nulls on both sides, and a probe
// side that half matches
function automatic qae_job join_test_grace_job(opcode_e op, int unsigned build_rows,
                                               int unsigned probe_rows, int unsigned null_pct);
  bit     [63:0] build_keys [$];
  bit     [63:0] probe_keys [$];
  bit            build_nulls[$];
  bit            probe_nulls[$];
  bit     [63:0] distinct   [$];
  bit            used       [bit [63:0]];
  qae_job        job;
  qae_column     payload;

  distinct.push_back(join_test_unique(used));
  for (int i = 0; i < int'(build_rows); i++) begin
    int unsigned pick = $urandom_range(99, 0);
    if (pick < 10) build_keys.push_back(distinct[0]);
    else if (pick < 40 && distinct.size() > 1)
      build_keys.push_back(distinct[$urandom_range(distinct.size() - 1, 1)]);
    else begin
      distinct.push_back(join_test_unique(used));
      build_keys.push_back(distinct[distinct.size()-1]);
    end
    build_nulls.push_back($urandom_range(99, 0) < null_pct);
  end
  for (int i = 0; i < int'(probe_rows); i++) begin
    if ($urandom_range(1, 0) == 0) probe_keys.push_back(distinct[$urandom_range(distinct.size() - 1, 0)]);
    else probe_keys.push_back(join_test_unique(used));
    probe_nulls.push_back($urandom_range(99, 0) < null_pct);
  end
  job = join_test_u64_job(op, build_keys, build_nulls, probe_keys, probe_nulls);
  job.fmt = qae_ref_pkg::is_probe_only_op(op) ? 0 : 1;
  job.payload_en = 1'b1;
  payload = new(TypeU64, 8, 1'b0);
  foreach (build_keys[i]) payload.push(128'({$urandom(), $urandom()}));
  job.build.cols.push_back(payload);
  job.payload_col = 1;
  job.page_rows = 512;
  return job;
endfunction

// Scratch large enough for any partitioning of both sides
function automatic void join_test_give_scratch(qae_job job);
  int unsigned rows = job.build.rows() + ((job.probe == null) ? 0 : job.probe.rows());
  job.scratch_lines = 2 * rows + 2 * PartFanout * PartFanout * 4;
endfunction

// Build sides of several times the table capacity, every join type
task automatic join_test_grace(int unsigned times, int unsigned capacity, bit bloom);
  join_test_model.grace_built = 1'b1;
  foreach (JoinOps[o]) begin
    qae_job job = join_test_grace_job(JoinOps[o], times * capacity, times * capacity, 5);
    // NOT IN with a null build key returns nothing, so one job runs without
    if (JoinOps[o] == OpJoinNotIn) begin
      for (int r = 0; r < int'(job.build.rows()); r++) job.build.cols[0].is_null[r] = 1'b0;
      job.build.cols[0].nullable = 1'b0;
    end
    job.capacity = capacity;
    job.bloom = bloom;
    join_test_give_scratch(job);
    join_test_run($sformatf("grace join %0dx capacity %0d, op %0d, bloom %0d, %0d entries needed",
                            times, capacity, job.op, bloom, join_test_entries(job)), job);
  end
endtask

// Overflow on the last insert, null-key build rows right after the overflow
// row, and NOT IN with a null build key in a spilled part or in the table
task automatic join_test_grace_edges();
  join_test_model.grace_built = 1'b1;
  foreach (JoinOps[o]) begin
    qae_job    job = join_test_grace_job(JoinOps[o], 300, 300, 0);
    bit [63:0] fresh;
    bit        taken;
    // A new key on the last row, so exactly that insert finds the table full
    do begin
      fresh = {$urandom(), $urandom()};
      taken = 1'b0;
      foreach (job.build.cols[0].value[r]) if (job.build.cols[0].value[r] == 128'(fresh)) taken = 1'b1;
    end while (taken);
    job.build.cols[0].push(128'(fresh));
    job.build.cols[1].push(128'({$urandom(), $urandom()}));
    job.capacity = join_test_entries(job) - 1;
    join_test_give_scratch(job);
    join_test_run($sformatf("grace join, full on the last insert, op %0d", job.op), job);
  end
  for (int variant = 0; variant < 2; variant++) begin
    opcode_e       op = (variant == 0) ? OpJoinRightOuter : OpJoinFullOuter;
    qae_job        job = join_test_grace_job(op, 400, 300, 0);
    qae_job        prefix;
    int unsigned   boundary;
    // The capacity is the entries of the first 200 rows, so row 200 or the
    // first row after it that needs an entry overflows. Three null-key rows
    // follow it directly.
    prefix = join_test_grace_job(op, 0, 0, 0);
    for (int r = 0; r < 200; r++) begin
      prefix.build.cols[0].push(job.build.cols[0].value[r]);
      prefix.build.cols[1].push(job.build.cols[1].value[r]);
    end
    job.capacity = join_test_entries(prefix);
    boundary = join_test_model.first_full_row(job, job.capacity);
    job.build.cols[0].nullable = 1'b1;
    for (int r = boundary + 1; r < int'(boundary) + 4 && r < int'(job.build.rows()); r++)
      job.build.cols[0].is_null[r] = 1'b1;
    join_test_give_scratch(job);
    join_test_run($sformatf("grace join, null build keys after overflow row %0d, op %0d",
                            boundary, job.op), job);
  end
  for (int variant = 0; variant < 2; variant++) begin
    qae_job job = join_test_grace_job(OpJoinNotIn, 640, 200, 0);
    job.capacity = 64;
    job.build.cols[0].nullable = 1'b1;
    // A null key deep in the spilled part, or none at all
    if (variant == 0) job.build.cols[0].is_null[600] = 1'b1;
    join_test_give_scratch(job);
    join_test_run($sformatf("grace NOT IN, %s null build key in a spilled part",
                            (variant == 0) ? "a" : "no"), job);
  end
  begin
    qae_job job = join_test_grace_job(OpJoinNotIn, 640, 200, 0);
    int     boundary;
    job.capacity = 64;
    boundary = join_test_model.first_full_row(job, job.capacity);
    job.build.cols[0].nullable = 1'b1;
    job.build.cols[0].is_null[boundary / 2] = 1'b1;
    join_test_give_scratch(job);
    join_test_run($sformatf("grace NOT IN, null build key on row %0d before the full row %0d",
                            boundary / 2, join_test_model.first_full_row(job, job.capacity)), job);
  end
endtask

// One key on 32,768 build rows. Level 0 and level 1 each give the key a
// single partition, so it is joined in chunks. The first build overflows a
// capacity of 8,192, the second a full table on its last insert.
task automatic join_test_grace_hot();
  bit     [63:0] build_keys [$];
  bit     [63:0] probe_keys [$];
  bit            probe_nulls[$];
  bit            no_nulls   [$];
  bit     [63:0] hot = {$urandom(), $urandom()};
  qae_job        job;
  opcode_e       ops[4] = '{OpJoinInner, OpJoinFullOuter, OpJoinSemi, OpJoinAnti};

  join_test_model.grace_built = 1'b1;
  repeat (TableEntries) build_keys.push_back(hot);
  probe_keys  = '{hot, hot ^ 64'd1, hot, 64'd0};
  probe_nulls = '{1'b0, 1'b0, 1'b0, 1'b1};
  foreach (ops[o]) begin
    job = join_test_u64_job(ops[o], build_keys, no_nulls, probe_keys, probe_nulls);
    job.capacity = TableEntries / 4;
    job.page_rows = 4096;
    join_test_give_scratch(job);
    join_test_run($sformatf("one key on %0d rows, capacity %0d, op %0d", build_keys.size(),
                            job.capacity, job.op), job);
  end

  // Nothing matches, so every chunk's scan emits its rows
  job = join_test_u64_job(OpJoinRightOuter, build_keys, no_nulls, '{hot ^ 64'd2}, no_nulls);
  job.capacity = TableEntries / 4;
  job.page_rows = 4096;
  join_test_give_scratch(job);
  join_test_run("one key, capacity a quarter, right outer without a match", job);

  build_keys.push_back(hot);
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, '{hot ^ 64'd1, hot}, no_nulls);
  job.page_rows = 4096;
  join_test_give_scratch(job);
  join_test_run("one key on a full table plus one row", job);
endtask

// The boundary pair of the design review: at capacity 8, rows A A A B C D E
// fill the table and leave room in the stripe of A. The next two rows, a new
// key F and a younger A, arrive together. F finds the table full, and the
// younger A must go to the partitions with it, as must G after them.
task automatic join_test_grace_boundary();
  bit [63:0] keys[8];
  bit        used[bit [63:0]];
  join_test_model.grace_built = 1'b1;
  foreach (keys[i]) keys[i] = join_test_unique(used);
  foreach (JoinOps[o]) begin
    bit [63:0] build_keys[$] = '{keys[0], keys[0], keys[0], keys[1], keys[2], keys[3], keys[4],
                                 keys[5], keys[0], keys[6]};
    bit [63:0] probe_keys[$] = '{keys[0], keys[6], keys[5], keys[7], 64'd0, keys[0]};
    bit        probe_nulls[$] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0};
    bit        no_nulls[$];
    qae_job    job = join_test_u64_job(JoinOps[o], build_keys, no_nulls, probe_keys, probe_nulls);
    qae_column payload = new(TypeU64, 8, 1'b0);
    foreach (build_keys[i]) payload.push(128'(64'h100 + i));
    job.build.cols.push_back(payload);
    job.payload_en = 1'b1;
    job.payload_col = 1;
    job.fmt = qae_ref_pkg::is_probe_only_op(job.op) ? 0 : 1;
    job.capacity = 8;
    job.page_rows = 3;
    join_test_give_scratch(job);
    if (join_test_model.first_full_row(job, 8) != 7)
      join_test_error($sformatf("boundary pair: the table fills at row %0d, not row 7",
                                join_test_model.first_full_row(job, 8)));
    join_test_run($sformatf("boundary pair at capacity 8, op %0d", job.op), job);
  end
endtask

// The scratch region a grace join needs is the sum of its level-0 regions
// on both sides, each 28 bytes a record plus 12 a group rounded up to 256
// bytes. The exact size must do, and one line less must end the job with
// ERR_SCRATCH_OVERFLOW.
task automatic join_test_grace_scratch();
  opcode_e ops[3] = '{OpJoinInner, OpJoinFullOuter, OpJoinAnti};
  join_test_model.grace_built = 1'b1;
  foreach (ops[o]) begin
    for (int short_by = 0; short_by < 2; short_by++) begin
      qae_job    job = join_test_grace_job(ops[o], 600, 400, 3);
      qae_result want;
      job.capacity = 256;
      join_test_give_scratch(job);
      want = join_test_model.run(job);
      if (!want.grace || want.scratch_need == 0) begin
        join_test_error($sformatf("scratch need, op %0d: the model cannot size this job", job.op));
        continue;
      end
      job.scratch_lines = int'(want.scratch_need / 64) - short_by;
      join_test_run($sformatf("grace join, scratch of %0d lines for a need of %0d bytes, op %0d",
                              job.scratch_lines, want.scratch_need, job.op), job);
    end
  end
endtask

// Nullable pages of more than 4,096 rows: the lines with bitmap words 64 and
// up are read twice and counted twice in bytes_read. The build key is also
// the payload column, so its stream is read twice over.
task automatic join_test_long_bitmap();
  opcode_e ops[3] = '{OpJoinInner, OpJoinLeftOuter, OpJoinRightOuter};
  foreach (ops[o]) begin
    bit     [63:0] build_keys [$];
    bit     [63:0] probe_keys [$];
    bit            build_nulls[$];
    bit            probe_nulls[$];
    qae_job        job;
    for (int i = 0; i < 9000; i++) begin
      build_keys.push_back(64'($urandom_range(20000, 0)));
      build_nulls.push_back($urandom_range(9, 0) == 0);
    end
    for (int i = 0; i < 12000; i++) begin
      probe_keys.push_back(64'($urandom_range(20000, 0)));
      probe_nulls.push_back($urandom_range(9, 0) == 0);
    end
    job = join_test_u64_job(ops[o], build_keys, build_nulls, probe_keys, probe_nulls);
    job.payload_en = 1'b1;
    job.payload_col = 0;
    job.fmt = 1;
    job.page_rows = (o == 0) ? 12000 : 5000 + 1000 * o;
    join_test_run($sformatf("nullable pages of %0d rows, op %0d", job.page_rows, job.op), job);
  end
endtask

// A build side of 100,000 rows on the full table, with duplicates, a hot key
// and nulls
task automatic join_test_grace_large();
  qae_job job = join_test_grace_job(OpJoinFullOuter, 100_000, 40_000, 2);
  join_test_model.grace_built = 1'b1;
  job.page_rows = 4096;
  join_test_give_scratch(job);
  join_test_run("grace join of 100,000 build rows on the full table, full outer", job);
endtask

// A random sort job: one to four key columns of any type within 16 bytes
// counting null bytes, per-column direction and null placement, payload,
// format and top-K drawn at random
function automatic qae_job join_test_sort_job(int unsigned rows, int unsigned domain,
                                              int fmt = -1, int topk = -1);
  col_type_e types[10] = '{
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
  qae_job      job = new();
  int unsigned key_bytes = 0;
  int unsigned null_pct = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(25, 1);
  qae_column   cols[$];
  int          order[$];
  bit [127:0]  salt;

  job.op = OpSort;
  job.fmt = (fmt < 0) ? $urandom_range(2, 0) : fmt;
  job.topk = (topk < 0) ? (($urandom_range(2, 0) == 0) ? $urandom_range(rows + 5, 1) : 0) : topk;
  job.key_cols = $urandom_range(4, 1);
  for (int k = 0; k < int'(job.key_cols); k++) begin
    bit nullable;
    int unsigned bytes;
    do begin
      job.key_type[k]  = types[$urandom_range(9, 0)];
      job.key_width[k] = (job.key_type[k] == TypeBytes) ? $urandom_range(8, 1) : 8;
      nullable = (null_pct != 0) && $urandom_range(1, 0) == 1;
      bytes = qae_ref_pkg::column_key_bytes(job.key_type[k], job.key_width[k]) + nullable;
    end while (key_bytes + bytes > KeyBytes - 2 * (job.key_cols - 1 - k));
    key_bytes += bytes;
    job.desc[k] = 1'($urandom_range(1, 0));
    job.nulls_last[k] = 1'($urandom_range(1, 0));
    salt = {$urandom(), $urandom(), $urandom(), $urandom()};
    begin
      qae_column col = new(job.key_type[k], job.key_width[k], nullable);
      for (int r = 0; r < int'(rows); r++)
        col.push(join_test_value(job.key_type[k], job.key_width[k], domain, salt),
                 nullable && $urandom_range(99, 0) < null_pct);
      cols.push_back(col);
    end
  end
  job.payload_en = $urandom_range(3, 0) != 0;
  begin
    qae_column col = new(TypeU64, 8, 1'b1);
    for (int r = 0; r < int'(rows); r++) col.push(128'({$urandom(), $urandom()}), $urandom_range(9, 0) == 0);
    cols.push_back(col);
  end
  foreach (cols[i]) order.push_back(i);
  order.shuffle();
  job.build = new("input");
  foreach (order[i]) begin
    job.build.cols.push_back(cols[order[i]]);
    if (order[i] < int'(job.key_cols)) job.build_key_col[order[i]] = i;
    else job.payload_col = i;
  end
  job.probe = null;
  job.page_rows = $urandom_range(3, 0) == 0 ? $urandom_range(64, 1) : $urandom_range(2048, 65);
  return job;
endfunction

task automatic join_test_sorts(int unsigned jobs, int unsigned rows, int unsigned domain,
                               int fmt = -1, int topk = -1, bit preds = 1'b0);
  join_test_model.sort_built = 1'b1;
  join_test_model.topk_built = 1'b1;
  join_test_model.pred_built = 1'b1;
  for (int i = 0; i < int'(jobs); i++) begin
    qae_job job = join_test_sort_job(rows, domain, fmt, topk);
    if (preds) join_test_add_preds(job, 1'b1);
    join_test_run($sformatf("sort %0d (%0d key columns, fmt %0d, top-K %0d, %0d rows, %0d predicates)",
                            i, job.key_cols, job.fmt, job.topk, rows, job.pred.size()), job);
  end
endtask

// Doubles only: -0.0 and +0.0 tie and keep input order, every NaN sorts as
// one value above +infinity, in both directions and with nulls
task automatic join_test_sort_f64();
  join_test_model.sort_built = 1'b1;
  for (int variant = 0; variant < 4; variant++) begin
    qae_job    job = new();
    qae_column col = new(TypeF64, 8, variant >= 2);
    job.op = OpSort;
    job.fmt = 0;
    job.key_cols = 1;
    job.key_type[0] = TypeF64;
    job.key_width[0] = 8;
    job.desc[0] = variant[0];
    job.nulls_last[0] = variant[0];
    for (int r = 0; r < 400; r++)
      col.push(join_test_value(TypeF64, 8, 0, '0), variant >= 2 && $urandom_range(9, 0) == 0);
    job.build = new("input");
    job.build.cols.push_back(col);
    job.probe = null;
    job.page_rows = 100;
    join_test_run($sformatf("sort of doubles, desc %0d, nulls %s", job.desc[0],
                            (variant >= 2) ? "present" : "absent"), job);
  end
endtask

// Null key columns in a sort: nullable columns with and without nulls, all
// four direction and placement choices, the full record with its null bytes
task automatic join_test_sort_nulls();
  join_test_model.sort_built = 1'b1;
  for (int variant = 0; variant < 8; variant++) begin
    qae_job    job = new();
    qae_column first = new(TypeI32, 4, 1'b1);
    qae_column second = new(TypeU16, 2, variant >= 4);
    job.op = OpSort;
    job.fmt = 0;
    job.key_cols = 2;
    job.key_type = '{TypeI32, TypeU16, TypeU64, TypeU64};
    job.key_width = '{4, 2, 8, 8};
    job.build_key_col = '{0, 1, 0, 0};
    job.desc[0] = variant[0];
    job.nulls_last[0] = variant[1];
    job.desc[1] = variant[1];
    job.nulls_last[1] = variant[0];
    for (int r = 0; r < 300; r++) begin
      first.push(128'(32'($urandom_range(20, 0) - 10)), $urandom_range(4, 0) == 0);
      second.push(128'($urandom_range(5, 0)), variant >= 4 && $urandom_range(4, 0) == 0);
    end
    job.build = new("input");
    job.build.cols.push_back(first);
    job.build.cols.push_back(second);
    job.probe = null;
    job.page_rows = 70;
    join_test_run($sformatf("sort with null keys, variant %0d", variant), job);
  end
endtask

// A job that failed its checks or its scratch sizing read no page and wrote
// nothing
function automatic void join_test_untouched(string what, qae_job job);
  qae_sub sub = fw.find_job(job);
  foreach (job.build.cols[c]) begin
    qae_column col = job.build.cols[c];
    if (col.stream_bytes != 0 &&
        mem.lines_read(col.stream_addr, col.stream_addr + longint'(col.stream_bytes)) != 0)
      join_test_error($sformatf("%s: column %0d was read", what, c));
  end
  if (mem.lines_written(sub.out_base, sub.out_base + 64 * longint'(sub.out_lines)) != 0 ||
      (sub.scratch_lines != 0 &&
       mem.lines_written(sub.scratch_base, sub.scratch_base + 64 * longint'(sub.scratch_lines)) != 0))
    join_test_error($sformatf("%s: the job wrote to its regions", what));
endfunction

// Sorts over many runs with the run size and fan-in of the descriptor: 64
// runs in one pass, 65 runs in two, and fan-ins of 8 and 2 over three passes
task automatic join_test_sort_fan_in();
  int unsigned rows[5] = '{1024, 1040, 1040, 150, 2100};
  int unsigned run_size[5] = '{16, 16, 16, 32, 16};
  int unsigned fan_in[5] = '{0, 0, 8, 2, 0};
  join_test_model.sort_built = 1'b1;
  foreach (rows[i]) begin
    qae_job job = join_test_sort_job(rows[i], 300, -1, 0);
    job.capacity = run_size[i];
    job.fan_in = fan_in[i];
    join_test_run($sformatf("sort of %0d rows in runs of %0d, fan-in %0d, %0d key columns, fmt %0d",
                            rows[i], run_size[i], fan_in[i], job.key_cols, job.fmt), job);
  end
endtask

// Top-K across runs and passes: 300 rows in runs of 16 at fan-in 4 (19 runs,
// then 5, then the final merge). Top-K of 1, below one run, across runs,
// one short of the rows, the rows, and zero for no limit.
task automatic join_test_sort_topk_runs();
  int unsigned limits[6] = '{1, 5, 40, 299, 300, 0};
  join_test_model.sort_built = 1'b1;
  join_test_model.topk_built = 1'b1;
  foreach (limits[i]) begin
    qae_job job = join_test_sort_job(300, 60, -1, int'(limits[i]));
    job.capacity = 16;
    job.fan_in = 4;
    join_test_run($sformatf("top-%0d of 300 rows in runs of 16, fan-in 4", limits[i]), job);
  end
endtask

function automatic qae_job join_test_sort_column(qae_column col, int unsigned fmt, bit desc,
                                                 bit nulls_last);
  qae_job    job = new();
  qae_column payload = new(TypeU32, 4, 1'b0);
  job.op = OpSort;
  job.fmt = fmt;
  job.key_cols = 1;
  job.key_type[0] = col.col_type;
  job.key_width[0] = col.width;
  job.build_key_col[0] = 1;
  job.desc[0] = desc;
  job.nulls_last[0] = nulls_last;
  job.payload_en = 1'b1;
  job.payload_col = 0;
  for (int r = 0; r < col.value.size(); r++) payload.push(128'($urandom()));
  job.build = new("input");
  job.build.cols.push_back(payload);
  job.build.cols.push_back(col);
  job.probe = null;
  job.page_rows = 200;
  return job;
endfunction

// Many equal keys across runs keep input order, one row, exactly one run
// and one row more, and doubles with -0.0, +0.0, NaN and nulls in every
// direction and placement across runs
task automatic join_test_sort_edges();
  qae_job job;
  join_test_model.sort_built = 1'b1;
  for (int fmt = 0; fmt < 3; fmt++) begin
    qae_column col = new(TypeU8, 1, 1'b1);
    for (int r = 0; r < 3000; r++) col.push(128'($urandom_range(2, 0)), $urandom_range(9, 0) == 0);
    job = join_test_sort_column(col, fmt, fmt == 1, fmt != 0);
    job.capacity = 64;
    join_test_run($sformatf("3,000 rows of three keys in runs of 64, fmt %0d", fmt), job);
  end

  begin
    qae_column col = new(TypeI64, 8, 1'b0);
    col.push(128'(64'hFFFF_FFFF_FFFF_FFF0));
    job = join_test_sort_column(col, 0, 1'b0, 1'b0);
    join_test_run("sort of one row", job);
  end

  for (int extra = 0; extra < 2; extra++) begin
    qae_column col = new(TypeI32, 4, 1'b0);
    for (int r = 0; r < 256 + extra; r++) col.push(128'($urandom()));
    job = join_test_sort_column(col, 2, 1'b1, 1'b0);
    job.capacity = 256;
    join_test_run($sformatf("sort of %0d rows in runs of 256", 256 + extra), job);
  end

  for (int variant = 0; variant < 4; variant++) begin
    qae_column col = new(TypeF64, 8, 1'b1);
    for (int r = 0; r < 600; r++)
      col.push(join_test_value(TypeF64, 8, 0, '0), $urandom_range(9, 0) == 0);
    job = join_test_sort_column(col, 0, variant[0], variant[1]);
    job.capacity = 16;
    job.fan_in = 8;
    join_test_run($sformatf("doubles in runs of 16, desc %0d, nulls last %0d", variant[0],
                            variant[1]), job);
  end
endtask

// Run sizes outside the powers of two from 16 to the run buffer end the job
// with ERR_REGION before anything is read. A scratch region one line short of
// the rows (one merge pass) or of twice the rows (more passes) ends it with
// ERR_SCRATCH_OVERFLOW before any page is read or any line written.
task automatic join_test_sort_region();
  int unsigned bad[4] = '{24, 8, 2 * RunRecords, 1000};
  qae_job      job;
  join_test_model.sort_built = 1'b1;
  foreach (bad[i]) begin
    job = join_test_sort_job(100, 50, -1, 0);
    job.capacity = bad[i];
    join_test_run($sformatf("sort with run size %0d", bad[i]), job);
    join_test_untouched($sformatf("run size %0d", bad[i]), job);
  end
  job = join_test_sort_job(500, 50, -1, 0);
  job.capacity = RunRecords;
  join_test_run($sformatf("sort with run size %0d", RunRecords), job);

  for (int variant = 0; variant < 4; variant++) begin
    int unsigned rows = (variant < 2) ? 999 : 1000;
    int unsigned fan_in = variant[0] ? 8 : 16;
    int unsigned lines = (rows + 1) / 2 * (variant[0] ? 2 : 1);
    for (int short_by = 0; short_by < 2; short_by++) begin
      string what;
      job = join_test_sort_job(rows, 200, -1, 0);
      job.capacity = 64;
      job.fan_in = fan_in;
      job.scratch_lines = lines - short_by;
      what = $sformatf("sort of %0d rows in 16 runs, fan-in %0d, scratch of %0d lines", rows,
                       fan_in, job.scratch_lines);
      join_test_run(what, job);
      if (short_by != 0) join_test_untouched(what, job);
    end
  end
endtask

// The firmware example: 500,000 rows, key i32 in column 4 descending with
// nulls last, then u64 in column 8, with (row ID, payload) output
task automatic join_test_sort_large();
  qae_job job = new();
  join_test_model.sort_built = 1'b1;
  job.op = OpSort;
  job.fmt = 1;
  job.key_cols = 2;
  job.key_type = '{TypeI32, TypeU64, TypeU64, TypeU64};
  job.key_width = '{4, 8, 8, 8};
  job.build_key_col = '{4, 8, 0, 0};
  job.desc = '{1'b1, 1'b0, 1'b0, 1'b0};
  job.nulls_last = '{1'b1, 1'b0, 1'b0, 1'b0};
  job.payload_en = 1'b1;
  job.payload_col = 0;
  job.build = new("input");
  for (int c = 0; c < 9; c++) begin
    qae_column col;
    if (c == 0) col = new(TypeU64, 8, 1'b0);
    else if (c == 4) col = new(TypeI32, 4, 1'b1);
    else if (c == 8) col = new(TypeU64, 8, 1'b0);
    else col = new(TypeU8, 1, 1'b0);
    for (int r = 0; r < 500_000; r++) begin
      if (c == 0) col.push(128'({$urandom(), $urandom()}));
      else if (c == 4) col.push(128'($urandom_range(50_000, 0) - 25_000), $urandom_range(19, 0) == 0);
      else if (c == 8) col.push(128'({$urandom(), $urandom()}));
      else col.push(128'(c));
    end
    job.build.cols.push_back(col);
  end
  job.probe = null;
  job.page_rows = 8192;
  join_test_run("sort of 500,000 rows, i32 column 4 descending nulls last, u64 column 8", job);
endtask

// ---------------------------------------------------------------------------
// Performance
// ---------------------------------------------------------------------------

// NOT IN with no scratch region and a table that fills: ERR_TABLE_FULL with
// the boundary row, for a null build key before the boundary row and after it
task automatic join_test_notin_full();
  int unsigned null_rows[2] = '{5, 30};
  join_test_model.grace_built = 1'b1;
  foreach (null_rows[n]) begin
    bit     [63:0] build_keys [$];
    bit     [63:0] probe_keys [$];
    bit            build_nulls[$];
    bit            no_nulls   [$];
    bit            used       [bit [63:0]];
    qae_job        job;
    int            full_row;

    for (int r = 0; r < 40; r++) begin
      build_keys.push_back(join_test_unique(used));
      build_nulls.push_back(r == int'(null_rows[n]));
    end
    probe_keys = '{build_keys[0], build_keys[20], join_test_unique(used)};
    job = join_test_u64_job(OpJoinNotIn, build_keys, build_nulls, probe_keys, no_nulls);
    job.capacity = 16;
    job.page_rows = 7;
    job.scratch_lines = 0;
    full_row = join_test_model.first_full_row(job, 16);
    if (full_row < 0 || (full_row < int'(null_rows[n])) == (n == 0))
      join_test_error($sformatf("NOT IN boundary: the table fills at row %0d with the null on row %0d",
                                full_row, null_rows[n]));
    join_test_run($sformatf("NOT IN, no scratch, null build key on row %0d, table full at row %0d",
                            null_rows[n], full_row), job);
  end
endtask

// Page blocks of every bit-packed width and every Rice parameter. Each block
// of 16 values has its own shape: values below 2^d for width d with the
// exact choice, and steps of -2^k under forced Rice, which makes every
// difference map to 2^(k+1) - 1 so that k is the cheapest parameter.
task automatic join_test_page_codes();
  for (int round = 0; round < 2; round++) begin
    bit     [63:0] build_keys[$];
    bit     [63:0] probe_keys[$];
    bit            no_nulls  [$];
    qae_job        job;
    int unsigned   shapes = (round == 0) ? 65 : 64;

    for (int shape = 0; shape < int'(shapes); shape++) begin
      bit [63:0] start = {1'b1, 31'($urandom()), $urandom()};
      for (int i = 0; i < 16; i++) begin
        bit [63:0] value;
        if (round == 0) begin
          value = {$urandom(), $urandom()};
          if (shape < 64) value &= (64'd1 << shape) - 1;
          if (shape > 0) value |= 64'd1 << (shape - 1);
        end else begin
          value = start - 64'(i) * (64'd1 << shape);
        end
        build_keys.push_back(value);
        if (i % 5 == 0) probe_keys.push_back(value);
      end
    end
    // Equal values of a wide depth make constant blocks
    repeat (16) build_keys.push_back(64'h0123_4567_89AB_CDEF);
    probe_keys.push_back(64'h0123_4567_89AB_CDEF);
    probe_keys.push_back(64'hFFFF_0000_FFFF_0000);
    job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, no_nulls);
    job.page_rows = 256;
    job.enc_mode = (round == 0) ? -1 : 2;
    join_test_run($sformatf("page blocks of every %s", (round == 0) ? "bit width" : "Rice parameter"),
                  job);
  end
endtask

// Spilled groups of every bit-packed width and Rice parameter. Every build
// key lies in level-0 partition 0, so a group holds 16 build rows in row
// order, and the payload of each group takes its own shape as in
// join_test_page_codes. The last group has three rows whose payload steps
// make k = 62 cheaper than k = 61 and than packing.
task automatic join_test_spill_codes();
  bit     [63:0] build_keys[$];
  bit     [63:0] probe_keys[$];
  bit     [63:0] payloads  [$];
  bit            no_nulls  [$];
  bit            used      [bit [63:0]];
  qae_job        job;
  qae_column     payload;
  bit     [63:0] start;

  join_test_model.grace_built = 1'b1;
  while (build_keys.size() < 16 * (65 + 62 + 1) + 3) begin
    bit [63:0] key = join_test_unique(used);
    if (qae_ref_pkg::key_hash({key, 64'd0}) >> 26 == 0) build_keys.push_back(key);
  end
  for (int shape = 0; shape < 65; shape++) begin
    for (int i = 0; i < 16; i++) begin
      bit [63:0] value = {$urandom(), $urandom()};
      if (shape < 64) value &= (64'd1 << shape) - 1;
      if (shape > 0) value |= 64'd1 << (shape - 1);
      payloads.push_back(value);
    end
  end
  for (int k = 0; k < 62; k++) begin
    start = {1'b1, 31'($urandom()), $urandom()};
    for (int i = 0; i < 16; i++) payloads.push_back(start - 64'(i) * (64'd1 << k));
  end
  repeat (16) payloads.push_back(64'hFEDC_BA98_7654_3210);
  start = {1'b1, 31'($urandom()), $urandom()};
  payloads.push_back(start);
  payloads.push_back(start + 64'h3000_0000_0000_0000);
  payloads.push_back(start + 64'h4000_0000_0000_0000);

  for (int i = 0; i < int'(build_keys.size()); i += 7) probe_keys.push_back(build_keys[i]);
  repeat (50) probe_keys.push_back(join_test_unique(used));
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, no_nulls);
  payload = new(TypeU64, 8, 1'b0);
  foreach (payloads[i]) payload.push(128'(payloads[i]));
  job.build.cols.push_back(payload);
  job.payload_en = 1'b1;
  job.payload_col = 1;
  job.fmt = 1;
  job.capacity = 256;
  job.page_rows = 512;
  join_test_give_scratch(job);
  join_test_run($sformatf("spilled groups of every shape, %0d build rows in one partition",
                          build_keys.size()), job);
endtask

function automatic void join_perf_print(string name, real value, string op, real target);
  $display("PERF %s %0.3f target %s %0.3f", name, value, op, target);
endfunction

// Half the table of unique keys, every key probed twice, 8-byte results
function automatic qae_job join_perf_uniform_job();
  bit [63:0] build_keys[$];
  bit [63:0] probe_keys[$];
  bit        no_nulls  [$];
  bit        used      [bit [63:0]];

  for (int i = 0; i < int'(TableEntries / 2); i++) begin
    build_keys.push_back(join_test_unique(used));
    probe_keys.push_back(build_keys[i]);
    probe_keys.push_back(build_keys[i]);
  end
  join_test_shuffle(probe_keys);
  return join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, no_nulls);
endfunction

task automatic join_perf_uniform(output real probe_rate, output real build_rate,
                                 input bit bloom = 1'b0);
  qae_job job = join_perf_uniform_job();

  job.page_rows = 4096;
  job.bloom = bloom;
  join_perf_start();
  join_test_run(bloom ? "uniform probe, bloom on" : "uniform probe", job);
  probe_rate = join_perf_rate(JoinPerfProbe);
  build_rate = join_perf_rate(JoinPerfBuild);
endtask

// The uniform probe on pages of page_rows rows, or of sizes drawn from 1 to
// page_rows. The window runs from the cycle in which the first line of the
// probe column can arrive (its AR plus the read latency) to the last result
// beat, so unlike the hash-input figure of join_perf_uniform it includes the
// decode latency at its start and the result write at its end.
task automatic join_perf_pages(input int unsigned page_rows, input bit random_rows,
                               output real rate, output bit measured);
  qae_job          job = join_perf_uniform_job();
  qae_sub          sub;
  qae_result       got;
  longint unsigned first_line;
  longint unsigned start = 0;
  longint unsigned last_beat = 0;
  bit              found = 1'b0;
  string           what;

  job.page_rows = page_rows;
  job.page_rows_random = random_rows;
  job.enc_mode = 0;
  join_perf_start();
  what = random_rows ? $sformatf("probe, pages of 1 to %0d rows", page_rows) :
      $sformatf("probe, pages of %0d rows", page_rows);
  join_test_run_got(what, job, got);
  sub = fw.find_job(job);
  measured = 1'b0;
  rate = 0.0;
  if (got.status != ErrNone || got.rows_out != job.probe.rows() || sub.out_watch < 0) return;

  // First AR over the probe column
  first_line = job.probe.cols[0].stream_addr >> 6;
  foreach (mem.ar_log[i]) begin
    longint unsigned line = mem.ar_log[i].addr >> 6;
    if (first_line >= line && first_line < line + longint'(mem.ar_log[i].beats)) begin
      start = mem.ar_log[i].cycle + longint'(mem.rd_latency);
      found = 1'b1;
      break;
    end
  end

  foreach (mem.watches[sub.out_watch].w_cycle[i])
    if (mem.watches[sub.out_watch].w_cycle[i] > last_beat)
      last_beat = mem.watches[sub.out_watch].w_cycle[i];
  if (!found || last_beat < start) return;
  rate = real'(job.probe.rows()) / real'(last_beat - start + 1);
  measured = 1'b1;
  $display("probe pages: %0d probes from cycle %0d to the last result beat in cycle %0d",
           job.probe.rows(), start, last_beat);
  $display("PERF probe_pages_hash_input %0.3f target none", join_perf_rate(JoinPerfProbe));
endtask

// One key on 10% of the build rows, every distinct key probed twice
task automatic join_perf_skewed(output real probe_rate, output real build_rate);
  bit          [63:0] build_keys              [$];
  bit          [63:0] probe_keys              [$];
  bit          [63:0] distinct                [$];
  bit                 no_nulls                [$];
  bit                 used                    [bit [63:0]];
  int unsigned        rows = TableEntries / 2;
  int unsigned        hot_rows = rows / 10;
  qae_job             job;

  distinct.push_back(join_test_unique(used));
  repeat (hot_rows) build_keys.push_back(distinct[0]);
  while (build_keys.size() < rows) begin
    distinct.push_back(join_test_unique(used));
    build_keys.push_back(distinct[distinct.size()-1]);
  end
  join_test_shuffle(build_keys);
  foreach (distinct[i]) begin
    probe_keys.push_back(distinct[i]);
    probe_keys.push_back(distinct[i]);
  end
  join_test_shuffle(probe_keys);
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, no_nulls);
  job.page_rows = 4096;
  join_perf_start();
  join_test_run("skewed probe", job);
  probe_rate = join_perf_rate(JoinPerfProbe);
  build_rate = join_perf_rate(JoinPerfBuild);
endtask

// W beats into a watched range: the span of the first run of beats (a gap
// of more than gap_cycles ends it), the beats in it and the cycles in which
// WREADY was offered over that span
function automatic bit join_perf_w_span(int watch, longint unsigned gap_cycles,
                                        output longint unsigned beats,
                                        output longint unsigned cycles,
                                        output longint unsigned offered);
  int unsigned n = mem.watches[watch].w_cycle.size();
  int unsigned last = 0;
  beats = 0;
  cycles = 0;
  offered = 0;
  if (n == 0) return 1'b0;
  while (last + 1 < n &&
         mem.watches[watch].w_cycle[last+1] - mem.watches[watch].w_cycle[last] <= gap_cycles)
    last++;
  beats   = last + 1;
  cycles  = mem.watches[watch].w_cycle[last] - mem.watches[watch].w_cycle[0] + 1;
  offered = mem.watches[watch].w_offered[last] - mem.watches[watch].w_offered[0] + 1;
  return 1'b1;
endfunction

// A probe of the one key of 32,768 build rows: results per cycle from the
// first output beat to the last
task automatic join_perf_chain(output real rate, output bit measured);
  bit              [63:0] build_keys[$];
  bit                     no_nulls  [$];
  bit              [63:0] hot = {$urandom(), $urandom()};
  qae_job                 job;
  qae_sub                 sub;
  qae_result              got;
  longint unsigned        beats;
  longint unsigned        cycles;
  longint unsigned        offered;

  repeat (TableEntries) build_keys.push_back(hot);
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, '{hot}, no_nulls);
  job.page_rows = 4096;
  job.out_lines = TableEntries * 8 / 64 + 1;
  join_test_run_got("chain probe", job, got);
  sub = fw.find_job(job);
  measured = 1'b0;
  rate = 0.0;
  if (got.status != ErrNone || got.rows_out != TableEntries) return;
  if (!join_perf_w_span(sub.out_watch, 100000, beats, cycles, offered)) return;
  rate = real'(got.rows_out) / real'(cycles);
  measured = 1'b1;
  $display("chain probe: %0d results in %0d W beats over %0d cycles", got.rows_out, beats, cycles);
endtask

// Partition write bandwidth in the scatter of a grace join: random 8-byte
// keys with 8-byte payloads, twice the table on the build side. The first
// run of W beats into scratch is the build side's scatter. The probe side
// is large enough that its histogram pass alone outlasts the 2,000-cycle gap
// that ends the window, because with a small probe side the window could run
// on into the probe side's scatter.
task automatic join_perf_part_write(output real bandwidth, output bit measured,
                                    input bit random_rows = 1'b0);
  bit              [63:0] build_keys[$];
  bit              [63:0] probe_keys[$];
  bit                     no_nulls  [$];
  bit                     used      [bit [63:0]];
  qae_job                 job;
  qae_sub                 sub;
  qae_result              got;
  qae_column              payload;
  longint unsigned        beats;
  longint unsigned        cycles;
  longint unsigned        offered;

  join_test_model.grace_built = 1'b1;
  for (int i = 0; i < 2 * int'(TableEntries); i++) build_keys.push_back(join_test_unique(used));
  for (int i = 0; i < 16384; i++) probe_keys.push_back(build_keys[$urandom_range(build_keys.size() - 1, 0)]);
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, no_nulls);
  payload = new(TypeU64, 8, 1'b0);
  foreach (build_keys[i]) payload.push(128'({$urandom(), $urandom()}));
  job.build.cols.push_back(payload);
  job.payload_en = 1'b1;
  job.payload_col = 1;
  job.fmt = 1;
  job.page_rows = 4096;
  job.page_rows_random = random_rows;
  join_test_give_scratch(job);
  join_test_run_got(random_rows ? "partition write, pages of 1 to 4096 rows" : "partition write",
                    job, got);
  sub = fw.find_job(job);
  measured = 1'b0;
  bandwidth = 0.0;
  if (got.status != ErrNone || sub.scratch_watch < 0) return;
  if (!join_perf_w_span(sub.scratch_watch, 2000, beats, cycles, offered)) return;
  bandwidth = real'(beats) / real'(offered);
  measured = 1'b1;
  $display("partition write: %0d W beats, %0d cycles with WREADY offered, %0d cycles", beats,
           offered, cycles);
endtask

// Partition writes of a grace join of 32,768 build rows at capacity 4,096 and
// 2,048 probe rows, on pages of page_rows rows or of 1 to page_rows. We set bit
// 63 of every key and payload so that every block and every spilled key or
// payload field packs at exactly 64 bits.
task automatic join_perf_part_pages(input int unsigned page_rows, input bit random_rows,
                                    output real bandwidth, output bit measured);
  localparam int unsigned BuildRows = 32768;
  localparam int unsigned ProbeRows = 2048;
  bit              [63:0] build_keys      [$];
  bit              [63:0] probe_keys      [$];
  bit                     no_nulls        [$];
  bit                     used            [bit [63:0]];
  longint unsigned        part_rows       [2][PartFanout] = '{default: 0};
  longint unsigned        bound           [2];
  longint unsigned        least           [2];
  qae_job                 job;
  qae_sub                 sub;
  qae_result              got;
  qae_column              payload;
  longint unsigned        beats;
  longint unsigned        cycles;
  longint unsigned        offered;
  longint unsigned        after;
  longint unsigned        probe_data = 0;
  longint unsigned        first_line;
  string                  what;

  join_test_model.grace_built = 1'b1;
  while (build_keys.size() < BuildRows) begin
    bit [63:0] key = {1'b1, 31'($urandom()), $urandom()};
    if (used.exists(key)) continue;
    used[key] = 1'b1;
    build_keys.push_back(key);
  end
  repeat (ProbeRows) probe_keys.push_back(build_keys[$urandom_range(BuildRows - 1, 0)]);
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, no_nulls);
  payload = new(TypeU64, 8, 1'b0);
  repeat (BuildRows) payload.push(128'({1'b1, 31'($urandom()), $urandom()}));
  job.build.cols.push_back(payload);
  job.payload_en = 1'b1;
  job.payload_col = 1;
  job.fmt = 1;
  job.capacity = 4096;
  job.page_rows = page_rows;
  job.page_rows_random = random_rows;
  job.enc_mode = 0;
  join_test_give_scratch(job);

  what = random_rows ? $sformatf("partition write, %0d build rows, pages of 1 to %0d rows",
                                 BuildRows, page_rows) :
      $sformatf("partition write, %0d build rows, pages of %0d rows", BuildRows, page_rows);
  join_test_run_got(what, job, got);
  sub = fw.find_job(job);
  measured = 1'b0;
  bandwidth = 0.0;
  if (got.status != ErrNone || sub.scratch_watch < 0) return;
  if (!join_perf_w_span(sub.scratch_watch, 150, beats, cycles, offered)) return;
  after = longint'(mem.watches[sub.scratch_watch].w_cycle.size()) - beats;

  // Lines of each side's scatter
  for (int side = 0; side < 2; side++) begin
    for (int unsigned r = 0; r < (side ? ProbeRows : BuildRows); r++) begin
      bit [KeyW-1:0] key;
      bit            key_null;
      qae_ref_pkg::join_key(job, side[0], r, key, key_null);
      part_rows[side][qae_ref_pkg::key_hash(key) >> 26]++;
    end
    bound[side] = 0;
    foreach (part_rows[side][p])
      bound[side] += join_test_model.region_bytes(part_rows[side][p]) / 64;
  end
  least[0] = BuildRows * 16 / 64;
  least[1] = ProbeRows * 8 / 64;

  // First data of the probe table
  first_line = job.probe.cols[0].stream_addr >> 6;
  foreach (mem.ar_log[i]) begin
    longint unsigned line = mem.ar_log[i].addr >> 6;
    if (first_line >= line && first_line < line + longint'(mem.ar_log[i].beats)) begin
      probe_data = mem.ar_log[i].cycle + longint'(mem.rd_latency);
      break;
    end
  end

  // The window must be the build scatter alone. A spilled key takes 8 bytes and
  // a build payload 8 more, no side exceeds its regions, and a probe record
  // cannot be written before the probe table is read. A stall of over 150
  // cycles inside the scatter or a short probe histogram pass fails here.
  if (beats < least[0] || beats > bound[0] || after < least[1] || after > bound[1] ||
      probe_data == 0 || mem.watches[sub.scratch_watch].w_cycle[beats] <= probe_data) begin
    join_test_error($sformatf(
                    "%s: the window of %0d W beats, %0d after it, is not the build scatter (%0d to %0d build lines, %0d to %0d probe lines, first probe data in cycle %0d)",
                    what, beats, after, least[0], bound[0], least[1], bound[1], probe_data));
    return;
  end
  bandwidth = real'(beats) / real'(offered);
  measured = 1'b1;
  $display("partition write: %0d of %0d W beats in the build scatter, %0d cycles with WREADY offered, %0d cycles",
           beats, beats + after, offered, cycles);
endtask

// Final 64-way merge of random runs with row-ID output: records per cycle
// from the first output beat to the last
task automatic join_perf_merge(output real rate, output bit measured);
  qae_job          job = new();
  qae_column       col = new(TypeU64, 8, 1'b0);
  qae_sub          sub;
  qae_result       got;
  longint unsigned beats;
  longint unsigned cycles;
  longint unsigned offered;

  join_test_model.sort_built = 1'b1;
  job.op = OpSort;
  job.fmt = 2;
  job.key_cols = 1;
  job.key_type[0] = TypeU64;
  job.key_width[0] = 8;
  for (int r = 0; r < int'(MergeWays * RunRecords); r++) col.push(128'({$urandom(), $urandom()}));
  job.build = new("input");
  job.build.cols.push_back(col);
  job.probe = null;
  job.page_rows = 8192;
  join_test_run_got("merge", job, got);
  sub = fw.find_job(job);
  measured = 1'b0;
  rate = 0.0;
  if (got.status != ErrNone) return;
  if (!join_perf_w_span(sub.out_watch, 100000, beats, cycles, offered)) return;
  rate = real'(got.rows_out) / real'(cycles);
  measured = 1'b1;
  $display("merge: %0d records in %0d W beats over %0d cycles", got.rows_out, beats, cycles);
endtask

// Ordered input: 64 runs of 512 records that lie one above the other, or
// that take turns in streaks of 50 keys. Records per cycle over the output's
// W beats, as in join_perf_merge.
task automatic join_perf_merge_ordered(input bit streaks, output real rate, output bit measured);
  localparam int unsigned RunSize = 512;
  localparam int unsigned Streak = 50;
  qae_job          job = new();
  qae_column       col = new(TypeU64, 8, 1'b0);
  qae_sub          sub;
  qae_result       got;
  longint unsigned beats;
  longint unsigned cycles;
  longint unsigned offered;

  join_test_model.sort_built = 1'b1;
  job.op = OpSort;
  job.fmt = 2;
  job.key_cols = 1;
  job.key_type[0] = TypeU64;
  job.key_width[0] = 8;
  job.capacity = RunSize;
  for (int unsigned g = 0; g < MergeWays * RunSize; g++) begin
    int unsigned run = g / RunSize;
    int unsigned pos = g % RunSize;
    if (streaks) col.push(128'((pos / Streak) * MergeWays * Streak + run * Streak + pos % Streak));
    else col.push(128'(g));
  end
  job.build = new("input");
  job.build.cols.push_back(col);
  job.probe = null;
  job.page_rows = 4096;
  join_test_run_got(streaks ? "merge of runs in streaks" : "merge of stacked runs", job, got);
  sub = fw.find_job(job);
  measured = 1'b0;
  rate = 0.0;
  if (got.status != ErrNone) return;
  if (!join_perf_w_span(sub.out_watch, 100000, beats, cycles, offered)) return;
  rate = real'(got.rows_out) / real'(cycles);
  measured = 1'b1;
  $display("merge %s: %0d records in %0d W beats over %0d cycles", streaks ? "in streaks" : "stacked",
           got.rows_out, beats, cycles);
endtask

task automatic join_perf_setup();
  mem.set_timing(200, 90);
  fw.watch_writes = 1'b1;
  fw.init();
endtask

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------

task automatic run_join_test(string name, qae_fw fw_h, qae_mem_store mem_h, output bit known);
  real probe_rate, build_rate, skewed_probe, skewed_build;
  bit perf_missed = 1'b0;
  bit measured;

  known = 1'b1;
  void'($value$plusargs("cases=%s", join_test_cases));
  void'($value$plusargs("bitmap_rows=%d", join_bitmap_rows));
  if (fw_h != fw || mem_h != mem) qae_fail("join tests expect the harness's firmware and memory");

  if (name.substr(0, 4) == "perf_" && !TestGroups[6]) begin
    known = 1'b0;
  end else if (name.substr(0, 4) == "perf_") begin
    join_perf_setup();
    case (name)
      "perf_probe_uniform": begin
        join_perf_uniform(probe_rate, build_rate);
        join_perf_print("probe_uniform", probe_rate, ">=", 3.6);
        $display("PERF build_uniform %0.3f target none", build_rate);
        perf_missed = probe_rate < 3.6;
      end
      "perf_probe_skewed": begin
        join_perf_uniform(probe_rate, build_rate);
        join_perf_skewed(skewed_probe, skewed_build);
        join_perf_print("probe_uniform", probe_rate, ">=", 3.6);
        join_perf_print("probe_skewed", skewed_probe, ">", probe_rate / 2.0);
        $display("PERF build_skewed %0.3f target none", skewed_build);
        perf_missed = !(skewed_probe > probe_rate / 2.0);
      end
      "perf_probe_chain": begin
        join_perf_chain(probe_rate, measured);
        if (measured) join_perf_print("perf_probe_chain", probe_rate, ">=", 3.6);
        else join_test_error("perf_probe_chain: no figure, the chain probe did not finish correctly");
        perf_missed = measured && probe_rate < 3.6;
      end
      "perf_probe_bloom": begin
        join_perf_uniform(probe_rate, build_rate, 1'b1);
        join_perf_print("perf_probe_bloom", probe_rate, ">=", 3.6);
        perf_missed = probe_rate < 3.6;
      end
      "perf_part_write": begin
        join_perf_part_write(probe_rate, measured);
        if (measured) join_perf_print("perf_part_write", probe_rate, ">=", 0.90);
        else join_test_error("perf_part_write: no figure, the grace join wrote no partitions");
        perf_missed = measured && probe_rate < 0.90;
      end
      "perf_probe_pages", "perf_probe_pages_4095": begin
        // Only the ready signals are deasserted at random, as the stated
        // target has it, so RVALID is offered whenever a beat is due.
        mem.set_timing(200, 90, 100);
        if (name == "perf_probe_pages") join_perf_pages(4096, 1'b1, probe_rate, measured);
        else join_perf_pages(4095, 1'b0, probe_rate, measured);
        if (measured) join_perf_print(name, probe_rate, ">=", 3.6);
        else join_test_error($sformatf("%s: no figure, the probe did not finish correctly", name));
        perf_missed = measured && probe_rate < 3.6;
      end
      "perf_part_write_pages": begin
        join_perf_part_write(probe_rate, measured, 1'b1);
        if (measured) join_perf_print("perf_part_write_pages", probe_rate, ">=", 0.90);
        else
          join_test_error("perf_part_write_pages: no figure, the grace join wrote no partitions");
        perf_missed = measured && probe_rate < 0.90;
      end
      "perf_part_write_pages_4096", "perf_part_write_pages_4095", "perf_part_write_pages_2047",
          "perf_part_write_pages_random_1", "perf_part_write_pages_random_2",
          "perf_part_write_pages_random_3": begin
        bit random_rows = name.len() > 22 && name.substr(22, 27) == "random";
        int unsigned page_rows = random_rows ? 4096 : name.substr(22, 25).atoi();
        join_perf_part_pages(page_rows, random_rows, probe_rate, measured);
        if (measured) join_perf_print(name, probe_rate, ">=", 0.90);
        else join_test_error($sformatf("%s: no figure for the build scatter", name));
        perf_missed = measured && probe_rate < 0.90;
      end
      "perf_merge_rate": begin
        // The merge target is stated for 10% ready deassertion alone. Gaps in
        // RVALID on top of it would cap the read side at exactly 0.9 lines,
        // or 1.8 records, per cycle, so this test offers RVALID every cycle.
        mem.set_timing(200, 90, 100);
        join_perf_merge(probe_rate, measured);
        if (measured) join_perf_print("perf_merge_rate", probe_rate, ">=", 1.8);
        else join_test_error("perf_merge_rate: no figure, the sort did not finish correctly");
        perf_missed = measured && probe_rate < 1.8;
      end
      "perf_merge_ordered": begin
        real streak_rate;
        bit  streak_measured;
        // Read timing of perf_merge_rate
        mem.set_timing(200, 90, 100);
        join_perf_merge_ordered(1'b0, probe_rate, measured);
        join_perf_merge_ordered(1'b1, streak_rate, streak_measured);
        if (measured) join_perf_print("perf_merge_stacked", probe_rate, ">=", 0.9);
        else join_test_error("perf_merge_ordered: no figure for the stacked runs");
        if (streak_measured) join_perf_print("perf_merge_streaks", streak_rate, ">=", 0.9);
        else join_test_error("perf_merge_ordered: no figure for the runs in streaks");
        perf_missed = (measured && probe_rate < 0.9) || (streak_measured && streak_rate < 0.9);
      end
      "perf_build_single": begin
        bit     [63:0] build_keys                     [$];
        bit     [63:0] hot = {$urandom(), $urandom()};
        bit            no_nulls                       [$];
        qae_job        job;
        repeat (TableEntries) build_keys.push_back(hot);
        job = join_test_u64_job(OpJoinSemi, build_keys, no_nulls, '{hot, hot ^ 64'd1}, no_nulls);
        job.page_rows = 4096;
        join_perf_start();
        join_test_run("single key build", job);
        build_rate = join_perf_rate(JoinPerfBuild);
        join_perf_print("build_single", build_rate, ">=", 1.8);
        perf_missed = build_rate < 1.8;
      end
      default: known = 1'b0;
    endcase
  end else begin
    fw.init();
    case (name)
      "join_single_key_chain": if (TestGroups[5]) join_test_single_key(); else known = 1'b0;
      "join_every_key_twice_full": if (TestGroups[5]) join_test_twice_full(); else known = 1'b0;
      "join_last_insert_full": if (TestGroups[5]) join_test_last_insert(); else known = 1'b0;
      "join_random_large": if (TestGroups[5]) join_test_random(2, 4000); else known = 1'b0;
      "join_width_m1": if (TestGroups[7]) join_test_width_fields(12, 300); else known = 1'b0;
      "join_pred": if (TestGroups[7]) join_test_preds(2, 300); else known = 1'b0;
      "join_bloom": if (TestGroups[7]) join_test_bloom(2, 400); else known = 1'b0;
      "join_grace_2x": if (TestGroups[7]) join_test_grace(2, 256, 1'b0); else known = 1'b0;
      "join_grace_10x": if (TestGroups[7]) join_test_grace(10, 64, 1'b0); else known = 1'b0;
      "join_grace_bloom": if (TestGroups[7]) join_test_grace(4, 128, 1'b1); else known = 1'b0;
      "join_grace_edges": if (TestGroups[7]) join_test_grace_edges(); else known = 1'b0;
      "join_grace_hot": if (TestGroups[7]) join_test_grace_hot(); else known = 1'b0;
      "join_grace_boundary": if (TestGroups[7]) join_test_grace_boundary(); else known = 1'b0;
      "join_grace_scratch": if (TestGroups[7]) join_test_grace_scratch(); else known = 1'b0;
      "join_grace_large": if (TestGroups[7]) join_test_grace_large(); else known = 1'b0;
      "join_long_bitmap": if (TestGroups[7]) join_test_long_bitmap(); else known = 1'b0;
      "join_notin_full": if (TestGroups[7]) join_test_notin_full(); else known = 1'b0;
      "join_page_codes": if (TestGroups[5]) join_test_page_codes(); else known = 1'b0;
      "join_spill_codes": if (TestGroups[7]) join_test_spill_codes(); else known = 1'b0;
      "sort_fan_in": if (TestGroups[8]) join_test_sort_fan_in(); else known = 1'b0;
      "sort_topk_runs": if (TestGroups[8]) join_test_sort_topk_runs(); else known = 1'b0;
      "sort_edges": if (TestGroups[8]) join_test_sort_edges(); else known = 1'b0;
      "sort_region": if (TestGroups[8]) join_test_sort_region(); else known = 1'b0;
      "sort_large": if (TestGroups[8]) join_test_sort_large(); else known = 1'b0;
      "sort_random": if (TestGroups[8]) join_test_sorts(10, 500, 40); else known = 1'b0;
      "sort_formats": if (TestGroups[8]) for (int fmt = 0; fmt < 3; fmt++) join_test_sorts(3, 300, 50, fmt, 0); else known = 1'b0;
      "sort_topk": if (TestGroups[8]) begin
        int limits[6] = '{1, 7, 100, 599, 600, 1000};
        foreach (limits[i]) join_test_sorts(1, 600, 30, -1, limits[i]);
      end else known = 1'b0;
      "sort_f64": if (TestGroups[8]) join_test_sort_f64(); else known = 1'b0;
      "sort_nulls": if (TestGroups[8]) join_test_sort_nulls(); else known = 1'b0;
      "sort_pred": if (TestGroups[8]) join_test_sorts(6, 400, 30, -1, 0, 1'b1); else known = 1'b0;
      "sort_runs": if (TestGroups[8]) join_test_sorts(2, 3 * RunRecords + 100, 1000, 2, 0); else known = 1'b0;
      "sort_oracle": if (TestGroups[8]) begin
        join_test_model.sort_built = 1'b1;
        join_test_model.topk_built = 1'b1;
        join_test_model.pred_built = 1'b1;
        join_test_cases_run("sort_");
      end else known = 1'b0;
      "join_predcase": if (TestGroups[7]) begin
        join_test_model.pred_built = 1'b1;
        join_test_cases_run("predcase_");
      end else known = 1'b0;
      "join_gracecase": if (TestGroups[7]) begin
        join_test_model.grace_built = 1'b1;
        join_test_cases_run("gracecase_");
      end else known = 1'b0;
      "join_grace_f64": if (TestGroups[7]) begin
        join_test_model.grace_built = 1'b1;
        join_test_cases_run("gracef64_");
      end else known = 1'b0;
      "join_segcase_at": if (TestGroups[7]) begin
        join_test_model.grace_built = 1'b1;
        join_test_cases_run("segcase_at_", join_bitmap_rows, join_bitmap_rows);
      end else known = 1'b0;
      "join_segcase_past": if (TestGroups[7]) begin
        join_test_model.grace_built = 1'b1;
        join_test_cases_run("segcase_past_", join_bitmap_rows + 1, join_bitmap_rows + 1);
      end else known = 1'b0;
      "join_segcase_many": if (TestGroups[7]) begin
        join_test_model.grace_built = 1'b1;
        join_test_cases_run("segcase_many_", 2 * join_bitmap_rows + 1, 3 * join_bitmap_rows);
      end else known = 1'b0;
      "join_segcase_four": if (TestGroups[7]) begin
        join_test_model.grace_built = 1'b1;
        join_test_cases_run("segcase_four_", 3 * join_bitmap_rows + 1, 5 * join_bitmap_rows);
      end else known = 1'b0;
      default: begin
        // join_random_<n> differ by seed only, and join_<prefix> runs the
        // generated cases whose names start with the prefix
        if (!TestGroups[5]) known = 1'b0;
        else if (name.len() > 12 && name.substr(0, 11) == "join_random_") join_test_random(8, 600);
        else if (name.len() > 5) join_test_cases_run(name.substr(5, name.len() - 1));
        else known = 1'b0;
      end
    endcase
  end

  join_perf_armed = 1'b0;
  if (!known) return;
  if (join_test_errors != 0)
    qae_fail($sformatf(
             "%s: %0d check(s) failed over %0d job(s)", name, join_test_errors, join_test_jobs));
  if (join_test_jobs == 0) qae_fail($sformatf("%s ran no job", name));
  if (perf_missed) qae_fail($sformatf("%s: results correct, figure below its target", name));
  $display("%s: %0d job(s) checked", name, join_test_jobs);
endtask
