// Unit testbench of the value store of one page decoder column
`include "qae_assert.svh"

module tb_pagedec_store;
  import qae_pkg::*;
  import qae_pagedec_pkg::*;

  localparam int unsigned CountW = $clog2(HeadValues + 1);

  // A row assembler waiting for values that are written in order must see
  // four of them (or all there are) at the head within this many cycles
  localparam int unsigned StarveCycles = 16;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                            clk;
  logic                            rst_n;
  logic                            clear;
  logic                            resv;
  logic   [       2:0]             resv_quads;
  logic   [ QuadW-1:0]             resv_ptr;
  logic                            space;
  logic                            wr;
  logic   [ QuadW-1:0]             wr_quad;
  logic   [       1:0]             wr_rot;
  logic   [       2:0]             wr_count;
  logic   [ Lanes-1:0][ValueW-1:0] wr_value;
  logic   [ Lanes-1:0]             null_bits;
  value_t [ Lanes-1:0]             row_value;
  logic   [CountW-1:0]             head_count;
  logic   [       2:0]             pop;

  qae_pagedec_store u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .resv_i      (resv),
      .resv_quads_i(resv_quads),
      .resv_ptr_o  (resv_ptr),
      .space_o     (space),
      .wr_i        (wr),
      .wr_quad_i   (wr_quad),
      .wr_rot_i    (wr_rot),
      .wr_count_i  (wr_count),
      .wr_value_i  (wr_value),
      .null_bits_i (null_bits),
      .row_value_o (row_value),
      .head_count_o(head_count),
      .pop_i       (pop)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Knobs, watchdog and failure reporting
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned min_values;
    int unsigned max_values;
    int unsigned full_pct;
    int unsigned resv_stall_pct;
    int unsigned wr_delay_max;
    bit          wr_in_order;
    int unsigned null_pct;
    int unsigned pop_stall_pct;
    int unsigned short_pct;
    // Lanes write each quad in the cycle after its reservation, and the row
    // assembler takes four non-null rows whenever the head has them
    bit          paced;
  } knobs_t;

  string           test_name;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 1_000_000;
  bit              trace;
  knobs_t          knobs;

  function automatic void fail(string msg);
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $fatal(1, "%s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", cycle));
  end

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic value_t rand_value();
    value_t v;
    for (int i = 0; i < ValueW / 32; i++) v[32*i+:32] = $urandom();
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned              seq;
    longint unsigned              due;
    logic [QuadW-1:0]             quad;
    logic [1:0]                   rot;
    logic [2:0]                   count;
    logic [Lanes-1:0][ValueW-1:0] value;
  } quad_job_t;

  // Values reserved and not yet popped, oldest first
  value_t                      expected                [$];

  // Value count and write flag of each reserved quad with a value not yet
  // popped, oldest first, and the sequence number of the oldest
  int unsigned                 quad_count              [$];
  bit                          quad_written            [$];
  longint unsigned             front_seq = 0;
  longint unsigned             next_seq = 0;
  int unsigned                 front_taken;

  // Quads reserved and not yet written by a lane
  quad_job_t                   jobs                    [$];

  // Parser state of the column
  logic            [      1:0] value_mod;
  bit                          ptr_known;
  logic            [QuadW-1:0] next_ptr;
  int unsigned                 plan                    [$];
  longint unsigned             plan_values;

  // Head state of the last cycle
  bit                          last_known;
  int unsigned                 last_head;
  int unsigned                 last_pop;
  int unsigned                 starve;

  // Statistics
  longint unsigned             blocks_reserved = 0;
  longint unsigned             values_popped = 0;
  longint unsigned             out_of_order_writes = 0;
  longint unsigned             full_cycles = 0;
  longint unsigned             short_heads = 0;
  longint unsigned             clears = 0;
  longint unsigned             resets = 0;
  longint                      first_resv_cycle = -1;
  longint                      last_pop_cycle = -1;
  longint unsigned             rows_taken = 0;
  longint unsigned             rows_at_last_pop = 0;

  // A paced beat keeps its null bits until it is taken
  bit                          beat_held = 1'b0;
  logic            [Lanes-1:0] held_nulls;

  function automatic void wipe();
    expected.delete();
    quad_count.delete();
    quad_written.delete();
    jobs.delete();
    plan.delete();
    plan_values = 0;
    front_seq   = next_seq;
    front_taken = 0;
    value_mod   = '0;
    ptr_known   = 1'b0;
    last_known  = 1'b0;
    starve      = 0;
    beat_held   = 1'b0;
  endfunction

  // Values at the front whose quads are all written
  function automatic int unsigned ready_values();
    int unsigned n;
    n = 0;
    foreach (quad_count[i]) begin
      if (!quad_written[i]) break;
      n += quad_count[i];
    end
    return (n == 0) ? 0 : n - front_taken;
  endfunction

  function automatic void model_pop(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      void'(expected.pop_front());
      front_taken++;
      if (front_taken == quad_count[0]) begin
        void'(quad_count.pop_front());
        void'(quad_written.pop_front());
        front_seq++;
        front_taken = 0;
      end
    end
  endfunction

  // Block reservation by the parser
  function automatic void reserve(int unsigned n);
    int unsigned quads;
    value_t      v     [$];

    quads = (n + 3) / 4;
    if (ptr_known && resv_ptr !== next_ptr) begin
      fail($sformatf("resv_ptr_o %0d, expected %0d after the last block", resv_ptr, next_ptr));
    end
    for (int unsigned i = 0; i < n; i++) v.push_back(rand_value());

    for (int unsigned j = 0; j < quads; j++) begin
      quad_job_t job;
      job.seq   = next_seq++;
      job.due   = cycle + 1 + (knobs.paced ? 0 : $urandom_range(knobs.wr_delay_max, 0));
      job.quad  = resv_ptr + QuadW'(j);
      job.rot   = value_mod;
      job.count = 3'((n - 4 * j > 4) ? 4 : n - 4 * j);
      for (int p = 0; p < Lanes; p++) job.value[p] = rand_value();
      for (int unsigned k = 0; k < job.count; k++) job.value[2'(k+value_mod)] = v[4*j+k];
      jobs.push_back(job);
      quad_count.push_back(job.count);
      quad_written.push_back(1'b0);
    end

    foreach (v[i]) expected.push_back(v[i]);
    resv       = 1'b1;
    resv_quads = 3'(quads);
    value_mod  = value_mod + 2'(n);
    next_ptr   = resv_ptr + QuadW'(quads);
    ptr_known  = 1'b1;
    blocks_reserved++;
    if (first_resv_cycle < 0) first_resv_cycle = longint'(cycle);
  endfunction

  // Quad write by a lane
  function automatic void write_quad();
    int pick;
    int eligible[$];

    pick = -1;
    if (knobs.wr_in_order || knobs.paced) begin
      if (jobs.size() != 0 && jobs[0].due <= cycle) pick = 0;
    end else begin
      foreach (jobs[i]) if (jobs[i].due <= cycle) eligible.push_back(i);
      if (eligible.size() != 0) pick = eligible[$urandom_range(eligible.size()-1, 0)];
    end
    if (pick < 0) return;

    wr       = 1'b1;
    wr_quad  = jobs[pick].quad;
    wr_rot   = jobs[pick].rot;
    wr_count = jobs[pick].count;
    wr_value = jobs[pick].value;
    if (jobs[pick].seq != front_seq && !quad_written[jobs[pick].seq-front_seq-1]) begin
      out_of_order_writes++;
    end
    quad_written[jobs[pick].seq-front_seq] = 1'b1;
    jobs.delete(pick);
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle of the parser, the lanes and the row assembler
  // ---------------------------------------------------------------------------

  task automatic step(bit clear_now);
    int unsigned                 take;
    longint unsigned             avail;
    int unsigned                 values;
    int unsigned                 rank;
    int unsigned                 head;
    int unsigned                 have;
    int unsigned                 want;
    logic            [Lanes-1:0] mask;
    bit                          stall;

    @(negedge clk);

    // Idle inputs carry noise
    clear      = clear_now;
    resv       = 1'b0;
    resv_quads = 3'($urandom_range(7, 0));
    wr         = 1'b0;
    wr_quad    = QuadW'($urandom());
    wr_rot     = 2'($urandom());
    wr_count   = 3'($urandom());
    for (int p = 0; p < Lanes; p++) wr_value[p] = rand_value();
    pop   = '0;

    // Beat of the row assembler, never asking for more values than the
    // stream holds
    avail = longint'(expected.size()) + plan_values;
    if (knobs.paced) begin
      take  = 4;
      stall = 1'b0;
      if (!beat_held) begin
        for (int r = 0; r < Lanes; r++) held_nulls[r] = chance(knobs.null_pct);
      end
      null_bits = held_nulls;
    end else begin
      take = chance(knobs.short_pct) ? $urandom_range(3, 1) : 4;
      for (int r = 0; r < Lanes; r++) null_bits[r] = chance(knobs.null_pct);
      stall = chance(knobs.pop_stall_pct);
    end
    values = 0;
    for (int r = 0; r < Lanes; r++) begin
      if (r < int'(take) && !null_bits[r]) begin
        if (values == avail) null_bits[r] = 1'b1;
        else values++;
      end
    end
    #0.2;
    head = int'(head_count);

    if (!rst_n) begin
      if (head != 0) fail($sformatf("head_count_o %0d in reset", head));
      return;
    end

    // Head against the model
    have = ready_values();
    if (head > HeadValues) fail($sformatf("head_count_o %0d above %0d", head, HeadValues));
    if (head > have) begin
      fail($sformatf("head_count_o %0d, but only %0d values are written in order", head, have));
    end
    if (last_known && head + last_pop < last_head) begin
      fail($sformatf("head_count_o fell from %0d to %0d with %0d popped", last_head, head, last_pop
           ));
    end
    rank = 0;
    for (int r = 0; r < Lanes; r++) begin
      if (!null_bits[r]) begin
        if (rank < head && row_value[r] !== expected[rank]) begin
          fail($sformatf(
               "row %0d (value %0d of %0d at the head, nulls %b): %h, expected %h",
               r,
               rank,
               head,
               null_bits,
               row_value[r],
               expected[rank]
               ));
        end
        rank++;
      end
    end
    want = (have < 4) ? have : 4;
    if (head < want) begin
      starve++;
      short_heads++;
    end else begin
      starve = 0;
    end
    if (starve > StarveCycles) begin
      fail($sformatf(
           "head_count_o %0d for %0d cycles with %0d values written in order", head, starve, have));
    end

    // Pop
    mask = Lanes'((1 << take) - 1);
    beat_held = stall || head < values;
    if (!beat_held) begin
      pop = 3'(values);
      model_pop(values);
      values_popped += values;
      rows_taken += take;
      if (values != 0) begin
        last_pop_cycle   = longint'(cycle);
        rows_at_last_pop = rows_taken;
      end
    end
    last_head  = head;
    last_pop   = int'(pop);
    last_known = 1'b1;

    // Reservation and quad write
    if (!space) full_cycles++;
    if (plan.size() != 0 && space && (knobs.paced || !chance(knobs.resv_stall_pct))) begin
      plan_values -= plan[0];
      reserve(plan.pop_front());
    end
    write_quad();

    if (trace) begin
      $display("%0d: head %0d have %0d nulls %b pop %0d resv %0d/%0d space %0d wr %0d q%0d", cycle,
               head, have, null_bits & mask, pop, resv, resv_quads, space, wr, wr_quad);
    end
    if (clear_now) wipe();
  endtask

  // ---------------------------------------------------------------------------
  // Streams, clear and reset
  // ---------------------------------------------------------------------------

  function automatic int unsigned block_size();
    if (chance(knobs.full_pct)) return 16;
    return $urandom_range(knobs.max_values, knobs.min_values);
  endfunction

  task automatic do_clear();
    int unsigned n;
    n = $urandom_range(3, 1);
    for (int unsigned i = 0; i < n; i++) step(1'b1);
    clears++;
  endtask

  // Reset is asserted and released between clock edges
  task automatic do_reset();
    int unsigned n;
    n = $urandom_range(4, 1);
    @(posedge clk);
    #0.3 rst_n = 1'b0;
    wipe();
    repeat (n) step(1'b0);
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    resets++;
  endtask

  // A stream of blocks, cut by a clear or a reset after cut steps when cut is
  // not negative. The next stream starts in the first cycle after the cut.
  task automatic run_stream(longint unsigned total, int cut, bit cut_reset);
    longint unsigned sum;
    int              steps;

    sum = 0;
    while (sum < total) begin
      int unsigned n;
      n = block_size();
      if (sum + n > total) n = int'(total - sum);
      plan.push_back(n);
      sum += n;
    end
    plan_values = total;

    steps = 0;
    while (plan.size() != 0 || jobs.size() != 0 || expected.size() != 0) begin
      if (steps == cut) begin
        if (cut_reset) do_reset();
        else do_clear();
        return;
      end
      step(1'b0);
      steps++;
    end

    // An empty store shows no value
    repeat (4) step(1'b0);
  endtask

  function automatic knobs_t random_knobs(bit fill);
    knobs_t k;
    int unsigned max_values[3] = '{4, 16, 16};
    int unsigned full_pct[3] = '{0, 30, 80};
    int unsigned resv_stall_pct[3] = '{0, 10, 50};
    int unsigned wr_delay_max[4] = '{0, 3, 20, 60};
    int unsigned null_pct[4] = '{0, 10, 50, 90};
    int unsigned pop_stall_pct[3] = '{0, 5, 30};
    int unsigned fill_stall_pct[3] = '{50, 80, 95};

    k.min_values = 1;
    k.max_values = max_values[$urandom_range(2, 0)];
    k.full_pct = full_pct[$urandom_range(2, 0)];
    k.resv_stall_pct = fill ? 0 : resv_stall_pct[$urandom_range(2, 0)];
    k.wr_delay_max = wr_delay_max[$urandom_range(3, 0)];
    k.wr_in_order = chance(30);
    k.null_pct = null_pct[$urandom_range(3, 0)];
    k.pop_stall_pct = fill ? fill_stall_pct[$urandom_range(2, 0)] :
        pop_stall_pct[$urandom_range(2, 0)];
    k.short_pct = chance(50) ? 10 : 0;
    k.paced = 1'b0;
    return k;
  endfunction

  // Random streams, a quarter cut by a clear and a tenth by a reset. With
  // fill the row assembler stalls most of the time, so the store runs full.
  task automatic test_random(int unsigned streams, bit fill);
    for (int unsigned s = 0; s < streams; s++) begin
      int unsigned pick;
      knobs = random_knobs(fill);
      pick  = $urandom_range(99, 0);
      if (pick < 25) run_stream($urandom_range(2000, 1), $urandom_range(600, 0), 1'b0);
      else if (pick < 35) run_stream($urandom_range(2000, 1), $urandom_range(600, 0), 1'b1);
      else run_stream($urandom_range(2000, 1), -1, 1'b0);
    end
    if (clears == 0 || resets == 0) fail("no stream was cut by a clear and by a reset");
    if (out_of_order_writes == 0) fail("no quad was written out of order");
    if (fill && full_cycles == 0) fail("space_o never fell");
  endtask

  // Sixteen pages of 4,095 values in blocks of 16
  function automatic void pages_4095(output int unsigned blocks[$]);
    blocks = {};
    for (int p = 0; p < 16; p++) begin
      for (int b = 0; b < 255; b++) blocks.push_back(16);
      blocks.push_back(15);
    end
  endfunction

  // Paced stream of the given blocks. The lanes write one quad a cycle, so the
  // store can deliver at most the stream's values per quad, and four a cycle.
  // Without null rows the rate is counted in values, with them in rows.
  task automatic test_perf(string name, int unsigned blocks[$], int unsigned null_pct, real target);
    longint unsigned total;
    longint unsigned quads;
    longint unsigned cycles;
    real             rate;
    real             bound;

    knobs = '0;
    knobs.paced = 1'b1;
    knobs.null_pct = null_pct;
    total = 0;
    quads = 0;
    foreach (blocks[i]) begin
      total += blocks[i];
      quads += (blocks[i] + 3) / 4;
    end
    bound = real'(total) / real'(quads);
    if (bound > 4.0) bound = 4.0;

    plan = blocks;
    plan_values = total;
    first_resv_cycle = -1;
    rows_taken = 0;
    while (plan.size() != 0 || jobs.size() != 0 || expected.size() != 0) step(1'b0);
    repeat (4) step(1'b0);

    cycles = last_pop_cycle - first_resv_cycle + 1;
    rate   = real'((null_pct == 0) ? total : rows_at_last_pop) / real'(cycles);
    $display("%s: %0d values in %0d quads and %0d rows over %0d cycles", name, total, quads,
             rows_at_last_pop, cycles);
    $display("%s: the lanes allow %0.3f values a cycle", name, bound);
    $display("PERF %s %0.3f target >= %0.2f", name, rate, target);
    if (rate < target) fail($sformatf("%s rate %0.3f below %0.2f", name, rate, target));
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned     seed;
    longint unsigned mc;
    int unsigned     blocks[$];

    // Reset falls before the first clock edge, so the asynchronous reset acts
    // whatever value the random initial state gave it
    rst_n = 1'b1;
    #0.25 rst_n = 1'b0;
    clear      = 1'b0;
    resv       = 1'b0;
    resv_quads = '0;
    wr         = 1'b0;
    wr_quad    = '0;
    wr_rot     = '0;
    wr_count   = '0;
    wr_value   = '0;
    null_bits  = '0;
    pop        = '0;
    knobs      = '0;
    wipe();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("max_cycles=%d", mc)) max_cycles = mc;
    trace = $test$plusargs("trace");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": test_random(300, 1'b0);
      "fill":   test_random(150, 1'b1);

      // Pages of 4,095 values in blocks of 16, so the value count before a
      // page runs through every residue mod 4. The lanes allow 4,095 values
      // in 1,024 cycles, and 3.9 leaves 2.5% for filling and draining.
      "perf_pages": begin
        pages_4095(blocks);
        test_perf("perf_pagedec_store_pages", blocks, 0, 3.9);
      end

      // The same pages with 30% null rows. A beat then needs 2.8 values on
      // average and never more than the four that the lanes write a cycle, so
      // the store should hold no beat, and 3.9 rows a cycle leaves 2.5%.
      "perf_nulls": begin
        pages_4095(blocks);
        test_perf("perf_pagedec_store_nulls", blocks, 30, 3.9);
      end

      // Blocks of 15, 13, 3 and 16 values repeated hold 47 values in 13
      // quads, so the lanes allow 3.615 values a cycle, and 3.5 leaves 3%
      "perf_blocks": begin
        for (int i = 0; i < 1400; i++) begin
          blocks.push_back(15);
          blocks.push_back(13);
          blocks.push_back(3);
          blocks.push_back(16);
        end
        test_perf("perf_pagedec_store_blocks", blocks, 0, 3.5);
      end
      default: fail({"unknown test ", test_name});
    endcase

    $display("%0d blocks, %0d values, %0d quads written out of order, %0d clears, %0d resets",
             blocks_reserved, values_popped, out_of_order_writes, clears, resets);
    $display("%0d cycles with space_o low, %0d with fewer than four values at the head",
             full_cycles, short_heads);
    $display("tb_pagedec_store: %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
