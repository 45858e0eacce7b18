// Join and performance tests of the top level

// Rows accepted at the hash table input, per phase
localparam bit JoinPerfBuild = 1'b0;
localparam bit JoinPerfProbe = 1'b1;

longint unsigned join_perf_clock;
longint unsigned join_perf_rows         [2];
longint unsigned join_perf_first        [2];
longint unsigned join_perf_last         [2];
bit              join_perf_seen         [2];
bit              join_perf_armed = 1'b0;

// The rate counts every cycle from the first to the last transfer of a
// phase, so stalls inside the phase lower it and idle time around it does not.
always @(posedge clk) begin
  join_perf_clock <= join_perf_clock + 1;
  if (join_perf_armed && rst_n && u_dut.key_valid && u_dut.key_ready &&
      u_dut.hash_phase inside {PhaseBuild, PhaseProbe}) begin
    bit phase;
    phase = (u_dut.hash_phase == PhaseProbe);
    join_perf_rows[phase] <= join_perf_rows[phase] + longint'($countones(u_dut.key.valid));
    if (!join_perf_seen[phase]) join_perf_first[phase] <= join_perf_clock;
    join_perf_seen[phase] <= 1'b1;
    join_perf_last[phase] <= join_perf_clock;
  end
end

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

qae_ref_pkg::qae_ref_model join_test_model = new();

function automatic void join_test_error(string what);
  join_test_errors++;
  $display("JOIN CHECK FAILED: %s", what);
endfunction

// Compares the engine's outcome with the reference model and any oracle files.
// Records are only compared when the job succeeded or overflowed its output
// region, and after an overflow the records written must be a sub-multiset.
function automatic void join_test_compare(string what, qae_job job, qae_result got_raw,
                                          qae_result ref_raw, qae_result oracles[$]);
  qae_ref_pkg::qae_ref_model model = join_test_model;
  qae_result                 got = model.canon(job, got_raw);
  qae_result                 want = model.canon(job, ref_raw);
  string                     why;

  if (got.status != want.status ||
      (want.status != ErrOutOverflow && got.err_detail != want.err_detail)) begin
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
    if (got.rows_in != want.rows_in || got.rows_out != want.rows_out ||
        got.bytes_read != want.bytes_read || got.bytes_written != want.bytes_written)
      join_test_error($sformatf(
                      "%s: rows in/out %0d/%0d, bytes read/written %0d/%0d, expected %0d/%0d, %0d/%0d",
                      what,
                      got.rows_in,
                      got.rows_out,
                      got.bytes_read,
                      got.bytes_written,
                      want.rows_in,
                      want.rows_out,
                      want.bytes_read,
                      want.bytes_written
                      ));
    if (!model.same_multiset(got, want, why))
      join_test_error($sformatf("%s: against the reference model, %s", what, why));
  end else if (want.status == ErrOutOverflow) begin
    if (got.rows_out != want.rows_out)
      join_test_error(
          $sformatf("%s: overflow wrote %0d records, %0d fit", what, got.rows_out, want.rows_out));
    if (!model.sub_multiset(got, want, why))
      join_test_error($sformatf("%s: records after overflow, %s", what, why));
  end

  foreach (oracles[i]) begin
    qae_result oracle = model.canon(job, oracles[i]);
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
      if (oracle.rows_in != got.rows_in || oracle.rows_out != got.rows_out)
        join_test_error($sformatf(
                        "%s: rows in/out %0d/%0d, oracle %0d says %0d/%0d",
                        what,
                        got.rows_in,
                        got.rows_out,
                        i,
                        oracle.rows_in,
                        oracle.rows_out
                        ));
      if (!model.same_multiset(got, oracle, why))
        join_test_error($sformatf("%s: against oracle %0d, %s", what, i, why));
    end else if (got.status == ErrOutOverflow) begin
      if (!model.sub_multiset(got, oracle, why))
        join_test_error($sformatf("%s: records after overflow against oracle %0d, %s", what, i, why
                        ));
    end
  end
endfunction

// Runs one job on the next queue and checks it. The output region is sized
// from the expected result, so a large job does not get a worst-case region.
task automatic join_test_run(string what, qae_job job, qae_result oracles[$] = {});
  qae_ref_pkg::qae_ref_model model = join_test_model;
  qae_result                 expected;
  qae_result                 got;
  qae_result                 regs;
  int unsigned               q = join_test_queue;
  longint unsigned           started;

  expected = model.run(job);
  if (job.out_lines == 0 && expected.status == ErrNone)
    job.out_lines = int'((longint'(expected.rec.size()) * qae_ref_pkg::record_bytes(
        job
    ) + 63) / 64) + 1;

  started = join_perf_clock;
  fw.run_job(int'(q), job, got);
  join_test_jobs++;

  // Streams are placed by the firmware model, so byte counts are known now
  expected = model.run(job);
  join_test_compare(what, job, got, expected, oracles);

  fw.status(int'(q), regs);
  if (regs.status != got.status || regs.err_detail != got.err_detail ||
      regs.rows_in != got.rows_in || regs.rows_out != got.rows_out ||
      regs.bytes_read != got.bytes_read || regs.bytes_written != got.bytes_written)
    join_test_error($sformatf("%s: queue %0d registers differ from the completion", what, q));
  if (got.status != ErrNone) fw.clear_halt(int'(q));

  $display("%s: queue %0d status %0d, %0d rows in, %0d records, %0d cycles", what, q, got.status,
           got.rows_in, got.rows_out, join_perf_clock - started);
  join_test_queue = (join_test_queue + 1) % NumQueues;
endtask

// ---------------------------------------------------------------------------
// Cases generated by the oracles
// ---------------------------------------------------------------------------

// Runs every case whose name starts with the prefix
task automatic join_test_cases_run(string prefix);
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

function automatic qae_job join_test_random_job(int unsigned max_rows);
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

  job.op = ops[$urandom_range(6, 0)];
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

// ---------------------------------------------------------------------------
// Performance
// ---------------------------------------------------------------------------

function automatic void join_perf_print(string name, real value, string op, real target);
  $display("PERF %s %0.3f target %s %0.3f", name, value, op, target);
endfunction

// Half the table of unique keys, every key probed twice, 8-byte results
task automatic join_perf_uniform(output real probe_rate, output real build_rate);
  bit     [63:0] build_keys[$];
  bit     [63:0] probe_keys[$];
  bit            no_nulls  [$];
  bit            used      [bit [63:0]];
  qae_job        job;

  for (int i = 0; i < int'(TableEntries / 2); i++) begin
    build_keys.push_back(join_test_unique(used));
    probe_keys.push_back(build_keys[i]);
    probe_keys.push_back(build_keys[i]);
  end
  join_test_shuffle(probe_keys);
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, no_nulls);
  job.page_rows = 4096;
  join_perf_start();
  join_test_run("uniform probe", job);
  probe_rate = join_perf_rate(JoinPerfProbe);
  build_rate = join_perf_rate(JoinPerfBuild);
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

task automatic join_perf_setup();
  mem.latency   = 200;
  mem.ready_pct = 90;
  fw.init();
endtask

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------

task automatic run_join_test(string name, qae_fw fw_h, qae_mem_store mem_h, output bit known);
  real probe_rate, build_rate, skewed_probe, skewed_build;
  bit perf_missed = 1'b0;

  known = 1'b1;
  void'($value$plusargs("cases=%s", join_test_cases));
  if (fw_h != fw || mem_h != mem) qae_fail("join tests expect the harness's firmware and memory");

  if (name.substr(0, 4) == "perf_") begin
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
      "join_single_key_chain": join_test_single_key();
      "join_every_key_twice_full": join_test_twice_full();
      "join_last_insert_full": join_test_last_insert();
      "join_random_large": join_test_random(2, 4000);
      default: begin
        // join_random_<n> differ by seed only, and join_<prefix> runs the
        // generated cases whose names start with the prefix
        if (name.len() > 12 && name.substr(0, 11) == "join_random_") join_test_random(8, 600);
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
