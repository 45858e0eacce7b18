// System tests for the cover points that the last full run missed, included in tb_qae_top

// Doorbells written back to back on queue 3 while 48 small jobs start there.
// Most writes repeat the current tail and every eighth one adds a new
// descriptor, so a TAIL write lands in the cycle of some job starts. Every
// job must run once with a correct result, and HEAD must end at TAIL.
task automatic sys_tail_race();
  localparam int Queue = 3;
  localparam int Jobs = 48;
  qae_sub          subs       [$];
  qae_result       want       [$];
  int              ring_index;
  int unsigned     writes;
  longint unsigned start;
  bit              all_done;

  fw.init();
  start  = mem.cycle;
  writes = 0;
  do begin
    if (subs.size() < Jobs && writes % 8 == 0) begin
      qae_sub sub;
      sub = fw.prepare(small_job(4 + subs.size() % 5, 4 + subs.size() % 3, 4));
      want.push_back(expect_join(sub.job));
      fw.place(Queue, sub, ring_index, 1'b0);
      subs.push_back(sub);
    end
    fw.ring_doorbell(Queue);
    writes++;
    if (writes % 16 == 0) fw.drain();
    all_done = subs.size() == Jobs;
    foreach (subs[i]) if (!subs[i].done) all_done = 1'b0;
    if (mem.cycle - start > 1_500_000) qae_fail("jobs missing under back-to-back doorbells");
  end while (!all_done);

  foreach (subs[i]) check_ok(subs[i], want[i], 1'b0);
  check_queue_regs(subs[Jobs-1]);
  expect_head(Queue, fw.tail[Queue], "HEAD after the doorbell writes");
  if (fw.cpl_log.size() != Jobs)
    qae_fail($sformatf("%0d completion records for %0d jobs", fw.cpl_log.size(), Jobs));
  $display("TAIL written %0d times while %0d jobs ran", writes, Jobs);
endtask

// Bit-packed blocks of every width from 50 to 58 in the build key column. Values
// swing between the bottom and the top of their width, so every Rice option
// costs more than packing and the exact choice must pack. The test reads the
// block headers back, so a change of the encoder cannot hide the case.
task automatic sys_page_depth();
  bit     [63:0] build_keys[$];
  bit     [63:0] probe_keys[$];
  bit            no_nulls  [$];
  bit            seen      [int unsigned];
  qae_job        job;

  join_test_features(1'b0, 1'b0);
  fw.init();
  for (int unsigned depth = 50; depth <= 58; depth++) begin
    for (int block = 0; block < 4; block++) begin
      for (int i = 0; i < 16; i++) begin
        bit [63:0] low = 64'h1 << (depth - 1);
        bit [63:0] noise = 64'($urandom_range(32'hFFFF, 0)) << 8 | 64'(block * 16 + i);
        bit [63:0] value = (i % 2 == 0) ? (low | noise) : (((low << 1) - 1) ^ noise);
        build_keys.push_back(value);
        if (i % 3 == 0) probe_keys.push_back(value);
      end
    end
  end
  repeat (20) probe_keys.push_back({$urandom(), $urandom()} | 64'h1);
  job = join_test_u64_job(OpJoinInner, build_keys, no_nulls, probe_keys, no_nulls);
  job.page_rows = 256;
  join_test_run("page blocks of widths 50 to 58", job);

  foreach (job.build.cols[c]) begin
    longint unsigned pos = job.build.cols[c].stream_addr;
    longint unsigned stop = pos + job.build.cols[c].stream_bytes;
    while (pos + 16 <= stop) begin
      bit [63:0] head = mem.read64(pos);
      bit [63:0] size = mem.read64(pos + 8);
      longint unsigned at = pos + 16;
      if (head[15:0] != 16'h5150 || size[31:0] < 16) qae_fail("build key stream lost its pages");
      if (head[24]) at += 8 * ((longint'(head[47:32]) + 63) / 64);
      for (int b = 0; b < int'((head[63:48] + 15) / 16); b++) begin
        bit [63:0] block = mem.read64(at);
        if (block[1:0] == 2'd0) seen[block[9:2]] = 1'b1;
        at += 8 + 8 * longint'(block[31:16]);
      end
      pos += size[31:0];
    end
  end
  for (int unsigned depth = 50; depth <= 58; depth++)
    if (!seen.exists(depth)) qae_fail($sformatf("no bit-packed build block of width %0d", depth));
  check_models("page blocks of widths 50 to 58");
endtask

// A full outer grace join with half of its keys null on both sides, under a
// write channel that is ready on 4% of cycles. Partition writes and the null
// rows that the grace emitter writes as unmatched meet in the same writer,
// so the emitter must wait for it. The result must match the reference
// model.
task automatic sys_grace_write_stall();
  qae_sub sub;
  qae_job job;
  int     ring_index;

  join_test_features(1'b1, 1'b0);
  fw.init();
  job = join_test_grace_job(OpJoinFullOuter, 900, 1200, 50);
  job.capacity = 128;
  join_test_size(job);
  mem.w_ready_pct = 4;
  sub = fw.prepare(job);
  fw.place(2, sub, ring_index);
  fw.wait_sub(sub, 4_000_000);
  mem.w_ready_pct = 90;
  if (sub.cpl.parts_spilled == 0) qae_fail("the join never partitioned its build side");
  join_test_check_sub("full outer grace join under write backpressure", sub);
  check_queue_regs(sub);
  check_models("grace join under write backpressure");
endtask

// A sort of 1,500 rows in runs of 256 with 32-byte output records, while
// WREADY is high on 5% of cycles, so the final merge produces lines faster
// than they leave. The output must be ordered, a permutation of the input
// and equal to the reference model.
task automatic sys_sort_out_stall();
  qae_job job;

  join_test_features(1'b1, 1'b1);
  fw.init();
  job = join_test_sort_job(1500, 400, 0, 0);
  job.capacity = 256;
  mem.w_ready_pct = 5;
  join_test_run("sort under write backpressure", job);
  mem.w_ready_pct = 90;
  check_models("sort under write backpressure");
endtask

// Every build and probe key lies in level-0 partition 0, so one partition
// takes the whole scatter and fills a 256-byte buffer every few cycles. With
// WREADY on 3% of cycles the drain falls behind, all 16 spare buffers wait,
// and the packer's output must stall. The partition then splits at level 1.
// The result must match the reference model.
task automatic sys_spill_code_stall();
  bit        [63:0] build_keys [$];
  bit        [63:0] probe_keys [$];
  bit               no_nulls   [$];
  bit               used       [bit [63:0]];
  qae_sub           sub;
  qae_job           job;
  qae_column        payload;
  int               ring_index;

  join_test_features(1'b1, 1'b0);
  fw.init();
  while (build_keys.size() < 1200) begin
    bit [63:0] key = join_test_unique(used);
    if (qae_ref_pkg::key_hash({key, 64'd0}) >> 26 == 0) build_keys.push_back(key);
  end
  for (int i = 0; i < 1200; i += 3) probe_keys.push_back(build_keys[i]);
  while (probe_keys.size() < 600) begin
    bit [63:0] key = join_test_unique(used);
    if (qae_ref_pkg::key_hash({key, 64'd0}) >> 26 == 0) probe_keys.push_back(key);
  end
  job = join_test_u64_job(OpJoinLeftOuter, build_keys, no_nulls, probe_keys, no_nulls);
  payload = new(TypeU64, 8, 1'b0);
  foreach (build_keys[i]) payload.push(128'({$urandom(), $urandom()}));
  job.build.cols.push_back(payload);
  job.payload_en = 1'b1;
  job.payload_col = 1;
  job.fmt = 1;
  job.capacity = 128;
  job.page_rows = 512;
  join_test_size(job);

  mem.w_ready_pct = 3;
  sub = fw.prepare(job);
  fw.place(5, sub, ring_index);
  fw.wait_sub(sub, 4_000_000);
  mem.w_ready_pct = 90;
  if (sub.cpl.parts_spilled == 0) qae_fail("the join never partitioned its build side");
  join_test_check_sub("grace join of one partition under write backpressure", sub);
  check_queue_regs(sub);
  check_models("grace join of one partition under write backpressure");
endtask

task automatic run_closure_test(string name, output bit known);
  known = 1'b1;
  if (!TestGroups[9]) begin
    known = 1'b0;
    return;
  end
  case (name)
    "sys_tail_race":         sys_tail_race();
    "sys_page_depth":        sys_page_depth();
    "sys_grace_write_stall": sys_grace_write_stall();
    "sys_sort_out_stall":    sys_sort_out_stall();
    "sys_spill_code_stall":  sys_spill_code_stall();
    default:                 known = 1'b0;
  endcase
endtask
