// System tests for cover points that the other tests leave, included in tb_qae_top

// A probe page whose first block has mode 3, on queue 4 of eight queues with
// one job each. That job ends with ERR_PAGE_FORMAT naming probe column 0,
// page 0, and halts its queue. The seven joins beside it are correct and
// their queues stay unhalted. After the clear the repaired job runs correctly.
task automatic sys_page_format();
  qae_sub                 subs       [NumQueues];
  qae_result              want       [NumQueues];
  qae_sub                 retry;
  int                     ring_index;
  int                     out_watch;
  longint unsigned        block_at;
  bit              [63:0] head;
  bit              [63:0] block;

  fw.init();
  engine_enable(1'b0);
  for (int q = 0; q < NumQueues; q++) begin
    subs[q] = fw.prepare(small_job(200, 300, 64));
    want[q] = expect_join(subs[q].job);
    fw.place(q, subs[q], ring_index);
  end

  // First block header of the first probe page
  head = mem.read64(subs[4].job.probe.cols[0].stream_addr);
  if (head[15:0] != 16'h5150) qae_fail("probe stream does not start with a page header");
  block_at = subs[4].job.probe.cols[0].stream_addr + 16;
  if (head[24]) block_at += 8 * ((longint'(head[47:32]) + 63) / 64);
  block = mem.read64(block_at);
  mem.write64(block_at, {block[63:2], 2'd3});
  out_watch = mem.add_watch(
      subs[4].out_base, subs[4].out_base + 64 * longint'(subs[4].out_lines), 1'b1
  );

  engine_enable(1'b1);
  for (int q = 0; q < NumQueues; q++) fw.wait_sub(subs[q]);
  for (int q = 0; q < NumQueues; q++) begin
    if (q == 4) continue;
    check_ok(subs[q], want[q], 1'b0);
    expect_halted(q, 1'b0, "queue beside the malformed page");
  end
  check_error(subs[4], ErrPageFormat, 64'h100, "block of mode 3 in probe page 0");
  check_stop_counters(subs[4], out_watch, ErrPageFormat, "block of mode 3 in probe page 0");
  expect_halted(4, 1'b1, "queue with the malformed page");

  mem.write64(block_at, block);
  fw.clear_halt(4);
  retry = fw.prepare(subs[4].job);
  fw.place(4, retry, ring_index);
  fw.wait_sub(retry);
  check_ok(retry, expect_join(retry.job));
endtask

// Thirty-two jobs over the eight queues complete while firmware writes
// CPL_HEAD back to back, rewriting its current value and now and then moving
// it past the new records. A CPL_HEAD write in the cycle CPL_TAIL advances
// must keep both, so every record arrives once and the ring ends empty with
// the interrupt low.
task automatic sys_cpl_head_race();
  qae_sub          subs       [$];
  qae_result       want       [$];
  int              ring_index;
  int unsigned     writes;
  longint unsigned start;
  bit              all_done;

  fw.auto_drain = 1'b0;
  fw.init(6);
  engine_enable(1'b0);
  for (int round = 0; round < 4; round++) begin
    for (int q = 0; q < NumQueues; q++) begin
      qae_sub sub;
      sub = fw.prepare(small_job(8 + 8 * round, 16, 6));
      want.push_back(expect_join(sub.job));
      fw.place(q, sub, ring_index);
      subs.push_back(sub);
    end
  end
  engine_enable(1'b1);

  start  = mem.cycle;
  writes = 0;
  do begin
    if (writes % 16 == 15) fw.drain();
    else fw.reg_write(RegCplHead, fw.cpl_head);
    writes++;
    all_done = 1'b1;
    foreach (subs[i]) if (!subs[i].done) all_done = 1'b0;
    if (mem.cycle - start > 2_000_000) qae_fail("completions missing under CPL_HEAD writes");
  end while (!all_done);

  fw.wait_cycles(200);
  expect_reg(RegCplTail, subs.size(), "CPL_TAIL after every completion", 32'hFFFF);
  expect_reg(RegIrqStatus, 0, "IRQ_STATUS with the ring read", 32'h1);
  if (irq !== 1'b0) qae_fail("irq_o high with the ring read");
  foreach (subs[i]) check_ok(subs[i], want[i], 1'b0);
  if (fw.cpl_log.size() != subs.size())
    qae_fail($sformatf("%0d completion records for %0d jobs", fw.cpl_log.size(), subs.size()));
  $display("CPL_HEAD written %0d times while %0d jobs completed", writes, subs.size());
  fw.auto_drain = 1'b1;
endtask

// A join whose output region holds one line, so it overflows on its first
// results, and whose last probe page then returns SLVERR. The probe key
// stream is about 50 KB, far more than the read slots hold, so its last
// bytes are read long after the first results. The completion
// keeps ERR_OUT_OVERFLOW, the region holds as many whole records as fit and
// nothing was written outside it. A job on another queue is unaffected.
task automatic sys_overflow_then_error();
  qae_sub          sub;
  qae_sub          other;
  qae_result       want;
  qae_result       limit;
  qae_result       got;
  qae_result       want_other;
  qae_job          job;
  int              ring_index;
  int              out_watch;
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned hard_cycle;
  longint unsigned strobed;
  bit              hard_seen;
  string           why;

  fw.init();
  engine_enable(1'b0);
  job = small_job(64, 40_000, 1024);
  job.out_lines = 1;
  sub = fw.prepare(job);
  want = join_test_model.run(job);
  if (want.status != ErrOutOverflow) qae_fail("the model does not overflow one output line");
  fw.place(2, sub, ring_index);
  other = fw.prepare(small_job(200, 300, 64));
  want_other = expect_join(other.job);
  fw.place(5, other, ring_index);

  // The last 256 bytes of the probe key stream
  hi = sub.job.probe.cols[0].stream_addr + sub.job.probe.cols[0].stream_bytes;
  lo = (hi > 256) ? hi - 256 : 0;
  mem.add_error(lo, hi, 1'b0, AxiRespSlvErr);
  out_watch = mem.add_watch(sub.out_base, sub.out_base + 64 * longint'(sub.out_lines), 1'b1);
  engine_enable(1'b1);
  fw.wait_sub(sub);
  fw.wait_sub(other);

  hard_seen = 1'b0;
  foreach (mem.err_hits[i])
    if (!mem.err_hits[i].is_write && mem.err_hits[i].addr < hi && mem.err_hits[i].addr + 256 > lo)
    begin
      if (!hard_seen) hard_cycle = mem.err_hits[i].cycle;
      hard_seen = 1'b1;
    end
  if (!hard_seen) qae_fail("the SLVERR range was never read, so no hard error followed");
  check_error(sub, want.status, want.err_detail, "overflow then SLVERR");

  // The region was full before the SLVERR, so every record that fits was
  // written and rows_out is the model's. The rest are bounds of a stop.
  strobed = mem.watches[out_watch].w_bytes;
  if (mem.watches[out_watch].w_cycle.size() == 0 ||
      mem.watches[out_watch].w_cycle[$] >= hard_cycle || strobed != 64 * longint'(sub.out_lines))
    qae_fail($sformatf("output region not filled before the SLVERR (%0d bytes strobed)", strobed));
  if (sub.cpl.rows_out != want.rows_out)
    qae_fail($sformatf(
             "overflow then SLVERR: rows_out %0d, the model gives %0d",
             sub.cpl.rows_out,
             want.rows_out
             ));
  limit = join_test_model.stop(job, ErrReadResp, 64'd0, 1'b1);
  got   = new();
  fw.fill_result(sub, got);
  if (!join_test_model.check_stop(limit, got, strobed / sub.rec_bytes, strobed, why))
    qae_fail({"overflow then SLVERR: ", why});
  fw.check_writes(sub, sub.cpl.rows_out);
  check_queue_regs(sub);
  expect_halted(2, 1'b1, "queue with the overflow");
  check_ok(other, want_other, 1'b0);
  expect_halted(5, 1'b0, "queue beside the overflow");
  mem.clear_errors();
  fw.clear_halt(2);
endtask

// Joins under a write channel that is ready on 3% of cycles: an inner join
// with many results, and a right outer grace join with null build keys,
// whose null rows leave through the grace emitter while the scatter pass
// writes. Both must match the reference model.
task automatic sys_out_backpressure();
  qae_sub    sub;
  qae_result want;
  int        ring_index;

  join_test_features(1'b1, 1'b0);
  fw.init();
  mem.w_ready_pct = 3;

  sub = fw.prepare(small_job(300, 2000, 40));
  want = expect_join(sub.job);
  fw.place(1, sub, ring_index);
  fw.wait_sub(sub, 4_000_000);
  check_ok(sub, want);

  sub = fw.prepare(spill_job(OpJoinRightOuter, 600, 128));
  fw.place(6, sub, ring_index);
  fw.wait_sub(sub, 8_000_000);
  join_test_check_sub("right outer grace join under write backpressure", sub);
  check_queue_regs(sub);
  check_models("write backpressure");
  mem.w_ready_pct = 90;
endtask

task automatic run_cover_test(string name, output bit known);
  known = 1'b1;
  if (!TestGroups[9]) begin
    known = 1'b0;
    return;
  end
  case (name)
    "sys_page_format":         sys_page_format();
    "sys_cpl_head_race":       sys_cpl_head_race();
    "sys_overflow_then_error": sys_overflow_then_error();
    "sys_out_backpressure":    sys_out_backpressure();
    default:                   known = 1'b0;
  endcase
endtask
