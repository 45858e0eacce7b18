// Predicate and Bloom filter jobs, checked against the reference model

// Random join jobs with the Bloom filter on. The filter never changes a
// result, so the reference model of the plain job is the expectation.
task automatic filter_top_bloom(int unsigned jobs, int unsigned max_rows);
  for (int i = 0; i < int'(jobs); i++) begin
    qae_job job = join_test_random_job(max_rows);
    job.bloom = 1'b1;
    join_test_run(
        $sformatf(
        "bloom job %0d (op %0d, %0d/%0d rows)", i, job.op, job.build.rows(), job.probe.rows()),
        job);
  end
endtask

// Rows of one table that pass the predicates of its side, and their row IDs
function automatic qae_table filter_top_keep(qae_table table_h, pred_entry_t preds[$], bit side,
                                             ref int unsigned kept[$]);
  qae_table out = new(table_h.name);
  foreach (table_h.cols[c]) begin
    qae_column col = new(table_h.cols[c].col_type, table_h.cols[c].width, table_h.cols[c].nullable);
    out.cols.push_back(col);
  end
  for (int unsigned r = 0; r < table_h.rows(); r++) begin
    bit pass = 1'b1;
    foreach (preds[p]) begin
      qae_column col;
      if (preds[p].side != side) continue;
      col = table_h.cols[preds[p].col];
      if (!qae_filter_model_pkg::pred_holds(
              col.col_type, pred_op_e'(preds[p].op), preds[p].constant, col.value[r], col.is_null[r]
          ))
        pass = 1'b0;
    end
    if (!pass) continue;
    kept.push_back(r);
    foreach (table_h.cols[c])
    out.cols[c].push(table_h.cols[c].value[r], table_h.cols[c].is_null[r]);
  end
  return out;
endfunction

// A constant of the column's type, half of the time one of its own values
function automatic bit [63:0] filter_top_constant(qae_column col);
  bit [127:0] v;
  if (col.value.size() == 0 || $urandom_range(2, 0) == 0)
    return {$urandom(), $urandom()} >> $urandom_range(63, 0);
  v = col.value[$urandom_range(col.value.size()-1, 0)];
  case (col.col_type)
    TypeI8:  return 64'($signed(v[7:0]));
    TypeI16: return 64'($signed(v[15:0]));
    TypeI32: return 64'($signed(v[31:0]));
    default: return v[63:0];
  endcase
endfunction

function automatic qae_job filter_top_copy(qae_job job);
  qae_job c = new();
  c.op = job.op;
  c.fmt = job.fmt;
  c.bloom = job.bloom;
  c.capacity = job.capacity;
  c.key_cols = job.key_cols;
  c.build_key_col = job.build_key_col;
  c.probe_key_col = job.probe_key_col;
  c.key_type = job.key_type;
  c.key_width = job.key_width;
  c.desc = job.desc;
  c.nulls_last = job.nulls_last;
  c.payload_en = job.payload_en;
  c.payload_col = job.payload_col;
  c.page_rows = job.page_rows;
  c.enc_mode = job.enc_mode;
  return c;
endfunction

// One job with predicates. The expectation is the reference model's result
// of the job on the tables that the predicates leave, with row IDs mapped
// back, and counters of the whole tables plus one stream per predicate.
task automatic filter_top_pred_job(string what, qae_job job, pred_entry_t preds[$]);
  qae_ref_pkg::qae_ref_model         model = join_test_model;
  qae_job                            kept_job = filter_top_copy(job);
  int unsigned                       build_rows                      [$];
  int unsigned                       probe_rows                      [$];
  int unsigned                       build_cols                      [$];
  int unsigned                       probe_cols                      [$];
  qae_result                         kept_res;
  qae_result                         whole;
  qae_result                         want;
  qae_result                         got;
  qae_sub                            sub;
  bit                        [511:0] block;
  longint unsigned                   block_addr;
  int                                ring_index;
  cpl_rec_t                          cpl;
  int unsigned                       q = join_test_queue;
  qae_result                         no_oracles                      [$];

  kept_job.build = filter_top_keep(job.build, preds, 1'b0, build_rows);
  kept_job.probe = filter_top_keep(job.probe, preds, 1'b1, probe_rows);
  kept_res = model.run(kept_job);
  job.out_lines = int'((longint'(kept_res.rec.size()) * qae_ref_pkg::record_bytes(job) + 63) / 64) +
      1;

  sub = fw.prepare(job);
  block = {
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom(),
    $urandom()
  };
  foreach (preds[p]) block[128*p+:128] = preds[p];
  block_addr = fw.alloc(64);
  mem.write_line(block_addr, block);
  sub.desc.pred_addr  = block_addr;
  sub.desc.pred_count = 3'(preds.size());
  fw.place(int'(q), sub, ring_index);
  fw.wait_completion(int'(q), ring_index, cpl);
  fw.read_results(job, cpl, got);
  join_test_jobs++;

  // Streams are placed now
  whole = model.run(job);
  foreach (preds[p]) begin
    if (preds[p].side) probe_cols.push_back(preds[p].col);
    else build_cols.push_back(preds[p].col);
  end
  want = new();
  want.status = kept_res.status;
  want.err_detail = kept_res.err_detail;
  want.rows_in = whole.rows_in;
  want.rows_out = kept_res.rows_out;
  want.bytes_read = whole.bytes_read + model.column_lines_bytes(job.build, build_cols) +
      model.column_lines_bytes(job.probe, probe_cols);
  want.bytes_written = kept_res.bytes_written;
  foreach (kept_res.rec[i]) begin
    tb_res_t r = kept_res.rec[i];
    if (r.probe_row != NullRowId) r.probe_row = probe_rows[r.probe_row];
    if (r.build_row != NullRowId) r.build_row = build_rows[r.build_row];
    want.rec.push_back(r);
  end
  join_test_compare(what, job, got, want, no_oracles);
  if (got.status != ErrNone) fw.clear_halt(int'(q));
  $display("%s: queue %0d status %0d, %0d of %0d build and %0d of %0d probe rows kept, %0d records",
           what, q, got.status, build_rows.size(), job.build.rows(), probe_rows.size(),
           job.probe.rows(), got.rows_out);
  join_test_queue = (join_test_queue + 1) % NumQueues;
endtask

// Random join jobs with one to four predicates on any column of either table
task automatic filter_top_pred(int unsigned jobs, int unsigned max_rows);
  opcode_e ops[6] = '{
      OpJoinInner,
      OpJoinLeftOuter,
      OpJoinRightOuter,
      OpJoinFullOuter,
      OpJoinSemi,
      OpJoinAnti
  };
  for (int i = 0; i < int'(jobs); i++) begin
    qae_job      job = join_test_random_job(max_rows);
    pred_entry_t preds                                [$];
    int unsigned count = $urandom_range(MaxPreds, 1);
    if (job.op == OpJoinNotIn) begin
      job.op  = ops[$urandom_range(5, 0)];
      job.fmt = qae_ref_pkg::is_probe_only_op(job.op) ? 0 : $urandom_range(1, 0);
    end
    job.bloom = $urandom_range(1, 0);
    for (int p = 0; p < int'(count); p++) begin
      pred_entry_t e = '0;
      qae_table    t;
      e.side = $urandom_range(1, 0);
      t = e.side ? job.probe : job.build;
      e.col = 4'($urandom_range(t.cols.size() - 1, 0));
      e.op = 3'($urandom_range(7, 0));
      e.constant = filter_top_constant(t.cols[e.col]);
      preds.push_back(e);
    end
    filter_top_pred_job(
        $sformatf(
        "predicate job %0d (op %0d, %0d predicates, bloom %0d)", i, job.op, count, job.bloom), job,
        preds);
  end
endtask

// The uniform probe target with the Bloom filter on
task automatic filter_top_perf_bloom(output real probe_rate);
  bit     [63:0] build_keys [$];
  bit     [63:0] probe_keys [$];
  bit            no_nulls   [$];
  bit            used       [bit [63:0]];
  real           build_rate;
  qae_job        job;

  for (int i = 0; i < int'(TableEntries / 2); i++) begin
    build_keys.push_back(join_test_unique(used));
    probe_keys.push_back(build_keys[i]);
    probe_keys.push_back(build_keys[i]);
  end
  join_test_shuffle(probe_keys);
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, no_nulls);
  job.bloom = 1'b1;
  job.page_rows = 4096;
  join_perf_start();
  join_test_run("uniform probe with bloom", job);
  probe_rate = join_perf_rate(JoinPerfProbe);
  build_rate = join_perf_rate(JoinPerfBuild);
  $display("PERF build_uniform_bloom %0.3f target none", build_rate);
endtask

task automatic run_filter_test(string name);
  real probe_rate;
  case (name)
    "filter_top_bloom": begin
      fw.init();
      filter_top_bloom(10, 600);
    end
    "filter_top_pred": begin
      fw.init();
      filter_top_pred(12, 600);
    end
    "perf_probe_uniform_bloom": begin
      join_perf_setup();
      filter_top_perf_bloom(probe_rate);
      join_perf_print("probe_uniform_bloom", probe_rate, ">=", 3.6);
      if (join_test_errors == 0 && probe_rate < 3.6)
        qae_fail($sformatf("%s: results correct, figure below its target", name));
    end
    default: qae_fail($sformatf("unknown test %s", name));
  endcase
  join_perf_armed = 1'b0;
  if (join_test_errors != 0)
    qae_fail($sformatf(
             "%s: %0d check(s) failed over %0d job(s)", name, join_test_errors, join_test_jobs));
  if (join_test_jobs == 0) qae_fail($sformatf("%s ran no job", name));
  $display("%s: %0d job(s) checked", name, join_test_jobs);
endtask
