// System tests of aborts and memory errors while a grace join partitions, included in tb_qae_top

// Phases of a grace join as the memory port shows them. The build table is
// read by the build, again by the histogram and again by the scatter, the
// probe table once by its histogram and once by its scatter, and the reload
// reads the scratch region.
typedef enum int {
  GraceBuild,
  GraceHistogram,
  GraceBuildScatter,
  GraceProbeHistogram,
  GraceProbeScatter,
  GraceReload,
  GracePhases
} grace_phase_e;

localparam int PartAbortPoints = 4;
localparam int PartWriteRounds = 12;

function automatic string grace_phase_name(int phase);
  case (phase)
    GraceBuild:          return "build";
    GraceHistogram:      return "histogram";
    GraceBuildScatter:   return "build scatter";
    GraceProbeHistogram: return "probe histogram";
    GraceProbeScatter:   return "probe scatter";
    GraceReload:         return "reload";
    default:             return "before the build";
  endcase
endfunction

function automatic string join_name(opcode_e op);
  case (op)
    OpJoinInner:      return "inner join";
    OpJoinLeftOuter:  return "left outer join";
    OpJoinRightOuter: return "right outer join";
    OpJoinFullOuter:  return "full outer join";
    OpJoinSemi:       return "left semi join";
    OpJoinAnti:       return "left anti join";
    default:          return "NOT IN join";
  endcase
endfunction

function automatic qae_job part_stop_job(opcode_e op, int unsigned build_rows,
                                         int unsigned probe_rows, int unsigned capacity,
                                         int unsigned scratch_lines);
  qae_job job = join_test_grace_job(op, build_rows, probe_rows, 5);
  job.capacity = capacity;
  job.scratch_lines = scratch_lines;
  join_test_size(job);
  return job;
endfunction

// Fixed 20-cycle latency, in order, every ready high
function automatic void part_stop_timing(int unsigned w_ready_pct = 100);
  mem.set_timing(20, 100, 100);
  mem.w_ready_pct = w_ready_pct;
  mem.reorder = 1'b0;
  mem.interleave = 1'b0;
endfunction

function automatic bit burst_covers(mem_burst_log_t burst, longint unsigned addr);
  return addr >= burst.addr && addr < burst.addr + 64 * longint'(burst.beats);
endfunction

function automatic bit burst_in_scratch(mem_burst_log_t burst, qae_sub sub);
  return burst.addr < sub.scratch_base + 64 * longint'(sub.scratch_lines) &&
      burst.addr + 64 * longint'(burst.beats) > sub.scratch_base;
endfunction

// First cycle of every phase that the job's reads show from cycle from on,
// zero for a phase not seen
function automatic void grace_phase_starts(qae_sub sub, longint unsigned from,
                                           output longint unsigned starts[GracePhases]);
  longint unsigned build_line;
  longint unsigned probe_line;
  int              build_reads = 0;
  int              probe_reads = 0;
  build_line = sub.job.build.cols[sub.job.build_key_col[0]].stream_addr & ~64'h3F;
  probe_line = sub.job.probe.cols[sub.job.probe_key_col[0]].stream_addr & ~64'h3F;
  foreach (starts[p]) starts[p] = 0;
  foreach (mem.ar_log[i]) begin
    if (mem.ar_log[i].cycle < from) continue;
    if (burst_covers(mem.ar_log[i], build_line) && build_reads < 3) begin
      starts[GraceBuild+build_reads] = mem.ar_log[i].cycle;
      build_reads++;
    end
    if (burst_covers(mem.ar_log[i], probe_line) && probe_reads < 2) begin
      starts[GraceProbeHistogram+probe_reads] = mem.ar_log[i].cycle;
      probe_reads++;
    end
    if (burst_in_scratch(mem.ar_log[i], sub) && starts[GraceReload] == 0)
      starts[GraceReload] = mem.ar_log[i].cycle;
  end
endfunction

function automatic int grace_phase_at(longint unsigned starts[GracePhases], longint unsigned at);
  int phase = -1;
  foreach (starts[p]) if (starts[p] != 0 && starts[p] <= at) phase = p;
  return phase;
endfunction

function automatic string grace_starts_text(longint unsigned starts[GracePhases],
                                            longint unsigned from);
  string text = "";
  foreach (starts[p]) begin
    if (p != 0) text = {text, ", "};
    if (starts[p] == 0) text = {text, grace_phase_name(p), " not seen"};
    else text = {text, $sformatf("%s %0d", grace_phase_name(p), starts[p] - from)};
  end
  return text;
endfunction

// Lines of the job's tables and scratch region that its reads asked for
// between two cycles
function automatic longint unsigned lines_requested(qae_sub sub, longint unsigned from,
                                                    longint unsigned to);
  longint unsigned lo[$];
  longint unsigned hi[$];
  longint unsigned lines = 0;
  foreach (sub.job.build.cols[c]) begin
    lo.push_back(sub.job.build.cols[c].stream_addr);
    hi.push_back(sub.job.build.cols[c].stream_addr + sub.job.build.cols[c].stream_bytes);
  end
  foreach (sub.job.probe.cols[c]) begin
    lo.push_back(sub.job.probe.cols[c].stream_addr);
    hi.push_back(sub.job.probe.cols[c].stream_addr + sub.job.probe.cols[c].stream_bytes);
  end
  lo.push_back(sub.scratch_base);
  hi.push_back(sub.scratch_base + 64 * longint'(sub.scratch_lines));
  foreach (mem.ar_log[i]) begin
    if (mem.ar_log[i].cycle < from || mem.ar_log[i].cycle > to) continue;
    for (int beat = 0; beat < int'(mem.ar_log[i].beats); beat++) begin
      longint unsigned line = mem.ar_log[i].addr + 64 * longint'(beat);
      foreach (lo[r]) begin
        if (line < hi[r] && line + 64 > lo[r]) begin
          lines++;
          break;
        end
      end
    end
  end
  return lines;
endfunction

// What a grace join that a stop ended must show: counters within their
// bounds, only results of the finished join in its output region, and its
// queue halted. A grace join splits the build side, then the probe table,
// and then joins the pairs, so rows_in counts every build row once the
// probe table is read and every row of both tables once a pair is
// reloaded.
task automatic check_part_stop(qae_sub sub, int out_watch, longint unsigned from, int phase,
                               string what);
  qae_result       got = new();
  qae_result       want;
  longint unsigned lines;
  longint unsigned tables;
  string           why;

  check_stop_counters(sub, out_watch, sub.cpl.status, what, sub.scratch_watch);
  tables = sub.job.build.rows() + sub.job.probe.rows();
  if (phase >= GraceProbeHistogram && sub.cpl.rows_in < sub.job.build.rows())
    qae_fail($sformatf(
             "%s: rows_in %0d once the probe table was read, %0d build rows",
             what,
             sub.cpl.rows_in,
             sub.job.build.rows()
             ));
  if (phase >= GraceReload && sub.cpl.rows_in != tables)
    qae_fail($sformatf(
             "%s: rows_in %0d once the reload had started, %0d rows in both tables",
             what,
             sub.cpl.rows_in,
             tables
             ));

  lines = lines_requested(sub, from, mem.cycle);
  if (sub.cpl.bytes_read > 64 * lines)
    qae_fail($sformatf(
             "%s: bytes_read %0d above the %0d data-path lines requested",
             what,
             sub.cpl.bytes_read,
             lines
             ));

  fw.read_records(sub, sub.cpl.rows_out, got);
  fw.check_writes(sub, sub.cpl.rows_out);
  want = join_test_model.run(sub.job);
  if (!join_test_model.sub_multiset(
          join_test_model.canon(sub.job, got), join_test_model.canon(sub.job, want), why
      ))
    qae_fail($sformatf("%s: records written before the stop, %s", what, why));

  expect_halted(sub.q, 1'b1, what);
endtask

// One grace join on queue q, with a plain join on another queue and the
// next job of queue q placed behind it once it has started. An abort is
// written abort_after cycles after its doorbell, or an error rule covers
// err_bytes from err_offset of its scratch region. The stopped join is
// checked against the specification, the other two against the reference
// model, and the next job runs only after the halt is cleared.
task automatic part_stop_run(string what, qae_job job, qae_job next_job, int q, int unsigned code,
                             longint unsigned abort_after, longint unsigned err_offset,
                             int unsigned err_bytes, bit is_write, bit [1:0] resp,
                             output qae_sub sub, output int phase);
  qae_sub          next;
  qae_sub          beside;
  int              beside_q;
  int              ring_index;
  int              out_watch;
  int              build_watch;
  longint unsigned err_lo;
  longint unsigned err_hi;
  longint unsigned doorbell;
  longint unsigned stopped;
  longint unsigned seen        [GracePhases];
  qae_column       key;

  beside_q = (q + 3) % NumQueues;
  sub = fw.prepare(job);
  out_watch = mem.add_watch(sub.out_base, sub.out_base + 64 * longint'(sub.out_lines), 1'b1);
  key = job.build.cols[job.build_key_col[0]];
  build_watch = mem.add_watch(key.stream_addr, key.stream_addr + key.stream_bytes, 1'b0);
  err_lo = sub.scratch_base + err_offset;
  err_hi = err_lo + err_bytes;
  if (code != ErrAborted) mem.add_error(err_lo, err_hi, is_write, resp, 1);
  fw.place(q, sub, ring_index);
  doorbell = mem.cycle;

  // Others in line
  wait_watch(build_watch, 200_000, what);
  next = fw.prepare(next_job);
  fw.place(q, next, ring_index);
  beside = fw.prepare(small_job(60, 80, 40));
  fw.place(beside_q, beside, ring_index);

  // Stop
  if (code == ErrAborted) begin
    while (mem.cycle < doorbell + abort_after) @(posedge clk);
    fw.abort(q);
    stopped = mem.cycle;
  end
  fw.wait_sub(sub, 1_000_000);
  mem.clear_errors();
  if (code != ErrAborted) begin
    stopped = 0;
    foreach (mem.err_hits[i])
    if (mem.err_hits[i].cycle >= doorbell && stopped == 0) stopped = mem.err_hits[i].cycle;
    if (stopped == 0) qae_fail($sformatf("%s: no burst met the error rule", what));
    check_resp_error(sub, is_write, err_lo, err_hi, what);
  end

  grace_phase_starts(sub, doorbell, seen);
  phase = grace_phase_at(seen, stopped);
  $display("%s: status %0d in the %s (%s)", what, sub.cpl.status, grace_phase_name(phase),
           grace_starts_text(seen, doorbell));

  if (sub.cpl.status == code) begin
    check_part_stop(sub, out_watch, doorbell, phase, what);
  end else if (code == ErrAborted && sub.cpl.status == ErrNone) begin
    $display("%s: the join finished before the abort", what);
    join_test_check_sub(what, sub);
  end else begin
    qae_fail(
        $sformatf(
        "%s: status %0d detail 0x%0x, expected %0d", what, sub.cpl.status, sub.cpl.err_detail, code
        ));
  end

  // Other queue
  fw.wait_sub(beside, 1_000_000);
  join_test_check_sub({what, ", the join on another queue"}, beside);
  expect_halted(beside_q, 1'b0, {what, ", the queue beside"});

  // Same queue
  if (sub.cpl.status != ErrNone) begin
    if (next.done) qae_fail($sformatf("%s: the next job ran while its queue was halted", what));
    fw.clear_halt(q);
  end
  fw.wait_sub(next, 2_000_000);
  join_test_check_sub({what, ", the next job of the queue"}, next);
  check_queue_regs(next);
  check_models(what);
endtask

// Runs a grace join to its end and returns its phase starts
task automatic part_stop_calibrate(string what, qae_job job, int q, output qae_sub sub,
                                   output longint unsigned doorbell,
                                   output longint unsigned starts[GracePhases]);
  int ring_index;
  sub = fw.prepare(job);
  fw.place(q, sub, ring_index);
  doorbell = mem.cycle;
  fw.wait_sub(sub, 2_000_000);
  join_test_check_sub(what, sub);
  check_models(what);
  if (sub.cpl.parts_spilled == 0) qae_fail($sformatf("%s: the join never partitioned", what));
  grace_phase_starts(sub, doorbell, starts);
  $display("%s: %0d cycles, phases from the doorbell: %s", what, sub.cpl_cycle - doorbell,
           grace_starts_text(starts, doorbell));
endtask

// Aborts at points spread over every partitioning phase of grace joins of
// four types, found from a run of the same join to its end. The phase each
// abort met is taken from the reads of the aborted join itself, and every
// phase from the histogram to the reload must be met at least once.
task automatic sys_part_abort();
  opcode_e ops[4] = '{OpJoinSemi, OpJoinInner, OpJoinLeftOuter, OpJoinFullOuter};
  int unsigned reached[GracePhases];
  int unsigned finished = 0;
  int unsigned aborts = 0;
  string tally = "";

  join_test_features(1'b1, 1'b0);
  fw.init();
  part_stop_timing();
  foreach (reached[p]) reached[p] = 0;

  foreach (ops[o]) begin
    qae_job          job;
    qae_job          next_job;
    qae_sub          sub;
    longint unsigned doorbell;
    longint unsigned starts   [GracePhases];
    longint unsigned offsets  [          $];
    int              q;

    job = part_stop_job(ops[o], 120, 100, 36, 3000);
    next_job = part_stop_job(ops[(o+1)%4], 120, 100, 36, 3000);
    q = 2 * o + 1;
    part_stop_calibrate({join_name(ops[o]), " to its end"}, job, q, sub, doorbell, starts);
    for (int p = GraceHistogram; p < GracePhases; p++) begin
      longint unsigned stop = sub.cpl_cycle;
      if (starts[p] == 0)
        qae_fail($sformatf("%s: no %s in the run to its end", join_name(ops[o]), grace_phase_name(p)
                 ));
      for (int n = p + 1; n < GracePhases; n++) begin
        if (starts[n] != 0) begin
          stop = starts[n];
          break;
        end
      end
      for (int i = 0; i < PartAbortPoints; i++)
      offsets.push_back(
          starts[p] - doorbell + (stop - starts[p]) * (2 * i + 1) / (2 * PartAbortPoints));
    end
    if (ops[o] == OpJoinSemi) offsets.push_back(420);

    foreach (offsets[i]) begin
      int    phase;
      string what;
      what = $sformatf("%s, abort %0d cycles after the doorbell", join_name(ops[o]), offsets[i]);
      job.tag = '0;
      part_stop_run(what, job, next_job, q, ErrAborted, offsets[i], 0, 0, 1'b0, AxiRespOkay, sub,
                    phase);
      if (sub.cpl.status == ErrNone) begin
        finished++;
      end else begin
        aborts++;
        if (phase >= 0) reached[phase]++;
      end
    end
  end

  foreach (reached[p]) tally = {tally, $sformatf(" %s %0d", grace_phase_name(p), reached[p])};
  $display("sys_part_abort: %0d aborts, %0d joins finished first, by phase:%s", aborts, finished,
           tally);
  for (int p = GraceHistogram; p < GracePhases; p++)
    if (reached[p] == 0) qae_fail($sformatf("no abort met the %s", grace_phase_name(p)));
endtask

// SLVERR on one scratch write burst of grace joins of 120 to 250 build rows
// at capacities of 16 to 40, swept over the bursts of a run of the same join
// to its end, and then SLVERR and DECERR on reads of spilled partitions in
// the reload. Every other round holds WREADY low on most cycles.
task automatic sys_part_write_err();
  opcode_e ops[6] = '{
      OpJoinInner,
      OpJoinLeftOuter,
      OpJoinSemi,
      OpJoinFullOuter,
      OpJoinRightOuter,
      OpJoinAnti
  };
  int unsigned reached[GracePhases];
  string tally = "";

  join_test_features(1'b1, 1'b0);
  fw.init();
  foreach (reached[p]) reached[p] = 0;

  for (int round = 0; round < PartWriteRounds + 2; round++) begin
    bit                    is_write;
    opcode_e               op;
    int unsigned           build_rows;
    int unsigned           capacity;
    int                    q;
    qae_job                job;
    qae_job                next_job;
    qae_sub                sub;
    longint unsigned       doorbell;
    longint unsigned       starts     [GracePhases];
    mem_burst_log_t        bursts     [          $];
    int                    pick;
    int                    phase;
    bit              [1:0] resp;
    string                 resp_name;
    string                 direction;
    string                 what;

    is_write = round < PartWriteRounds;
    op = ops[round%6];
    build_rows = 120 + round * 130 / (PartWriteRounds + 1);
    capacity = 16 + (round * 11) % 25;
    q = round % NumQueues;
    part_stop_timing((round % 2 == 0) ? 100 : 20);
    job = part_stop_job(op, build_rows, build_rows * 4 / 5, capacity, 0);
    next_job = part_stop_job(ops[(round+1)%6], 150, 120, 24, 0);
    what = $sformatf("%s, %0d build rows, capacity %0d", join_name(op), build_rows, capacity);
    part_stop_calibrate({what, " to its end"}, job, q, sub, doorbell, starts);

    // Bursts of the run to its end
    if (is_write) begin
      foreach (mem.aw_log[i])
      if (mem.aw_log[i].cycle >= doorbell && burst_in_scratch(mem.aw_log[i], sub))
        bursts.push_back(mem.aw_log[i]);
    end else begin
      foreach (mem.ar_log[i])
      if (mem.ar_log[i].cycle >= doorbell && burst_in_scratch(mem.ar_log[i], sub))
        bursts.push_back(mem.ar_log[i]);
    end
    if (bursts.size() == 0) qae_fail({what, ": no scratch bursts"});
    pick = (round == PartWriteRounds) ? 0 :
        (round == PartWriteRounds + 1) ? bursts.size() / 2 :
        (round * (bursts.size() - 1)) / (PartWriteRounds - 1);
    resp = AxiRespSlvErr;
    resp_name = "SLVERR";
    if (round == PartWriteRounds + 1) begin
      resp = AxiRespDecErr;
      resp_name = "DECERR";
    end
    direction = "write";
    if (!is_write) direction = "read";
    what = $sformatf(
        "%s, %s on scratch %s burst %0d of %0d at offset 0x%0x",
        what,
        resp_name,
        direction,
        pick,
        bursts.size(),
        bursts[pick].addr - sub.scratch_base
    );

    job.tag = '0;
    part_stop_run(what, job, next_job, q, is_write ? ErrWriteResp : ErrReadResp, 0,
                  bursts[pick].addr - sub.scratch_base, 64 * bursts[pick].beats, is_write, resp,
                  sub, phase);
    if (is_write && phase >= 0) reached[phase]++;
  end

  foreach (reached[p]) tally = {tally, $sformatf(" %s %0d", grace_phase_name(p), reached[p])};
  $display("sys_part_write_err: write errors by phase:%s", tally);
  if (reached[GraceBuildScatter] == 0 || reached[GraceProbeScatter] == 0)
    qae_fail("the write errors missed the scatter of one side");
endtask

task automatic run_part_stop_test(string name, output bit known);
  known = 1'b1;
  if (!TestGroups[9]) begin
    known = 1'b0;
    return;
  end
  case (name)
    "sys_part_abort":     sys_part_abort();
    "sys_part_write_err": sys_part_write_err();
    default:              known = 1'b0;
  endcase
endtask
