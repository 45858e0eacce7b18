// Random tests of the library modules against simple reference models
module tb_qae_lib;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned DefaultMaxCycles = 300000;
  localparam int unsigned TrafficCycles = 100000;

  logic clk;
  logic rst_n;
  string test_name;
  int unsigned max_cycles;
  longint unsigned cycle;
  int unsigned blocks_done;
  event go_fifo;
  event go_arb;
  event go_ram_1p;
  event go_ram_1r1w;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= longint'(max_cycles)) begin
      fail($sformatf("watchdog after %0d cycles", cycle));
    end
  end

  // Random value below limit
  function automatic int unsigned pick(int unsigned limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic bit chance(int unsigned percent);
    return pick(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // FIFO: every depth against a queue, random valid, ready and flush
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [11:0] tag;
    logic [3:0]  kind;
  } item_t;

  localparam int unsigned NumFifos = 5;
  localparam int unsigned FifoDepths[NumFifos] = '{2, 3, 4, 7, 16};

  for (genvar f = 0; f < NumFifos; f++) begin : g_fifo
    localparam int unsigned Depth = FifoDepths[f];
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic flush;
    logic in_valid;
    logic in_ready;
    item_t in_data;
    logic out_valid;
    logic out_ready;
    item_t out_data;
    logic [CountW-1:0] count;

    qae_fifo #(
        .T(item_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .flush_i(flush),
        .in_valid_i(in_valid),
        .in_ready_o(in_ready),
        .in_data_i(in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o(out_data),
        .count_o(count)
    );

    initial begin
      item_t model[$];
      bit last_push;
      bit last_pop;
      bit last_flush;
      item_t last_data;
      int unsigned valid_percent;
      int unsigned ready_percent;
      int unsigned pushes;
      int unsigned pops;
      int unsigned flushes;

      flush = 1'b0;
      in_valid = 1'b0;
      in_data = '0;
      out_ready = 1'b0;
      last_push = 1'b0;
      last_pop = 1'b0;
      last_flush = 1'b0;
      last_data = '0;
      pushes = 0;
      pops = 0;
      flushes = 0;
      valid_percent = 50;
      ready_percent = 50;

      @go_fifo;
      for (int unsigned n = 0; n < TrafficCycles; n++) begin
        @(negedge clk);

        // Apply the last edge to the model
        if (last_flush) begin
          model.delete();
        end else begin
          if (last_pop) begin
            void'(model.pop_front());
          end
          if (last_push) begin
            model.push_back(last_data);
          end
        end

        // Compare
        if (count != CountW'(model.size())) begin
          fail($sformatf("fifo depth %0d: count %0d, model %0d", Depth, count, model.size()));
        end
        if (out_valid != (model.size() != 0)) begin
          fail($sformatf(
               "fifo depth %0d: out_valid %0b with %0d entries", Depth, out_valid, model.size()));
        end
        if (in_ready != (model.size() < Depth)) begin
          fail($sformatf(
               "fifo depth %0d: in_ready %0b with %0d entries", Depth, in_ready, model.size()));
        end
        if (out_valid && out_data != model[0]) begin
          fail($sformatf("fifo depth %0d: head %h, model %h", Depth, out_data, model[0]));
        end

        // Change the traffic mix now and then
        if (n % 500 == 0) begin
          valid_percent = 10 + pick(91);
          ready_percent = 10 + pick(91);
        end

        // Next inputs
        in_valid = chance(valid_percent);
        in_data = item_t'($urandom());
        out_ready = chance(ready_percent);
        flush = pick(200) == 0;

        last_push = in_valid && in_ready;
        last_pop = out_valid && out_ready;
        last_flush = flush;
        last_data = in_data;
        pushes += 32'(last_push && !flush);
        pops += 32'(last_pop && !flush);
        flushes += 32'(flush && model.size() != 0);
      end

      if (pushes < TrafficCycles / 10 || pops < TrafficCycles / 10 || flushes == 0) begin
        fail($sformatf(
             "fifo depth %0d: weak traffic, %0d pushes, %0d pops, %0d flushes",
             Depth,
             pushes,
             pops,
             flushes
             ));
      end
      $display("fifo depth %0d: %0d pushes, %0d pops, %0d flushes", Depth, pushes, pops, flushes);
      blocks_done++;
    end
  end

  // ---------------------------------------------------------------------------
  // Arbiter: exact grant against a pointer model, and the fairness bound
  // ---------------------------------------------------------------------------

  localparam int unsigned NumArbs = 3;
  localparam int unsigned ArbSizes[NumArbs] = '{2, 5, 8};

  for (genvar a = 0; a < NumArbs; a++) begin : g_arb
    localparam int unsigned N = ArbSizes[a];
    localparam int unsigned IdxW = $clog2(N);

    logic [N-1:0] req;
    logic advance;
    logic [N-1:0] gnt;
    logic [IdxW-1:0] gnt_idx;

    qae_rr_arb #(
        .N(N)
    ) u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .req_i(req),
        .advance_i(advance),
        .gnt_o(gnt),
        .gnt_idx_o(gnt_idx)
    );

    initial begin
      int unsigned pointer;
      int unsigned expected;
      int unsigned waited[N];
      int unsigned worst_wait;
      int unsigned taken;
      bit held_mode;

      expected = N;
      req = '0;
      advance = 1'b0;
      pointer = 0;
      worst_wait = 0;
      taken = 0;
      held_mode = 1'b1;
      for (int unsigned i = 0; i < N; i++) begin
        waited[i] = 0;
      end

      @go_arb;
      for (int unsigned n = 0; n < TrafficCycles; n++) begin
        @(negedge clk);

        // Requests stay up until taken in held mode, and are random otherwise
        if (advance && expected != N) begin
          pointer = (expected + 1) % N;
          if (held_mode) begin
            req[expected] = 1'b0;
          end
        end
        if (n % 1000 == 0) begin
          held_mode = !held_mode;
          for (int unsigned i = 0; i < N; i++) begin
            waited[i] = 0;
          end
        end
        for (int unsigned i = 0; i < N; i++) begin
          if (!held_mode || !req[i]) begin
            req[i] = chance(held_mode ? 30 : 50);
          end
        end
        advance = chance(70);
        #0.1;

        // Reference grant
        expected = N;
        for (int unsigned k = 0; k < N; k++) begin
          if (expected == N && req[(pointer+k)%N]) begin
            expected = (pointer + k) % N;
          end
        end
        if (expected == N) begin
          if (gnt != '0) begin
            fail($sformatf("arb %0d: grant %b without request", N, gnt));
          end
        end else if (gnt != N'(1) << expected || gnt_idx != IdxW'(expected)) begin
          fail($sformatf(
               "arb %0d: req %b pointer %0d, grant %b index %0d, expected %0d",
               N,
               req,
               pointer,
               gnt,
               gnt_idx,
               expected
               ));
        end

        // Fairness bound of held requests
        if (advance && expected != N) begin
          taken++;
          for (int unsigned i = 0; i < N; i++) begin
            if (i == expected || !held_mode) begin
              waited[i] = 0;
            end else if (req[i]) begin
              waited[i]++;
              if (waited[i] > worst_wait) begin
                worst_wait = waited[i];
              end
              if (waited[i] > N - 1) begin
                fail($sformatf("arb %0d: requester %0d passed over %0d times", N, i, waited[i]));
              end
            end
          end
        end
      end

      if (taken < TrafficCycles / 4 || worst_wait != N - 1) begin
        fail($sformatf(
             "arb %0d: weak traffic, %0d grants taken, worst wait %0d", N, taken, worst_wait));
      end
      $display("arb %0d: %0d grants taken, worst wait %0d", N, taken, worst_wait);
      advance = 1'b0;
      req = '0;
      blocks_done++;
    end
  end

  // ---------------------------------------------------------------------------
  // Single-port RAMs against an associative array
  // ---------------------------------------------------------------------------

  // The macro models hold their read data, and only the behavioural models
  // scramble it
`ifdef QAE_SYNTH_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  // A narrow RAM's noise is often zero, so held words are allowed up to twice
  // the chance of a zero word
  function automatic void check_scrambled(string kind, int unsigned depth, int unsigned width,
                                          int unsigned checked, int unsigned held);
    int unsigned limit;
    limit = 2 * checked / (1 << (width < 8 ? width : 8)) + 10;
    if (checked < TrafficCycles / 100) begin
      fail($sformatf(
           "%s %0dx%0d: only %0d cycles without a read checked", kind, depth, width, checked));
    end
    if (held > limit) begin
      fail($sformatf(
           "%s %0dx%0d: read data held in %0d of %0d cycles without a read",
           kind,
           depth,
           width,
           held,
           checked
           ));
    end
  endfunction

  localparam int unsigned NumRams1p = 6;
  localparam int unsigned Ram1pWidths[NumRams1p] = '{8, 32, 40, 16, 300, 64};
  localparam int unsigned Ram1pDepths[NumRams1p] = '{16, 256, 300, 1000, 64, 2048};

  for (genvar r = 0; r < NumRams1p; r++) begin : g_ram_1p
    localparam int unsigned Width = Ram1pWidths[r];
    localparam int unsigned Depth = Ram1pDepths[r];
    localparam int unsigned AddrW = $clog2(Depth);
    localparam bit Scrambled = !MacroBuild || Width * Depth <= qae_lib_pkg::MaxFlopBits;

    logic req;
    logic we;
    logic [AddrW-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;

    qae_ram_1p #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i(clk),
        .req_i(req),
        .we_i(we),
        .addr_i(addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    // Macro tiling in use
`ifdef QAE_SYNTH_MACROS
    if (Width * Depth > qae_lib_pkg::MaxFlopBits) begin : g_tiling
      initial begin
        $display("ram_1p %0dx%0d: %0d x %0d macros of shape %0d", Depth, Width,
                 u_dut.g_macro.DepthTiles, u_dut.g_macro.WidthTiles, u_dut.g_macro.Shape);
      end
    end
`endif

    // Padding above Width is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    function automatic logic [Width-1:0] random_word();
      logic [(Width+31)/32*32-1:0] word;
      for (int unsigned i = 0; i < (Width + 31) / 32; i++) begin
        word[i*32+:32] = $urandom();
      end
      return Width'(word);
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    initial begin
      logic [Width-1:0] model[int];
      bit check_next;
      int unsigned check_addr;
      int unsigned window;
      int unsigned reads_checked;
      int unsigned writes;
      bit after_read;
      logic [Width-1:0] last_read;
      int unsigned idle_checked;
      int unsigned idle_held;

      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      check_next = 1'b0;
      check_addr = 0;
      reads_checked = 0;
      writes = 0;
      window = Depth;
      after_read = 1'b0;
      last_read = '0;
      idle_checked = 0;
      idle_held = 0;

      @go_ram_1p;
      for (int unsigned n = 0; n < TrafficCycles; n++) begin
        @(negedge clk);

        // Read data of the previous cycle
        if (check_next && rdata != model[check_addr]) begin
          fail($sformatf(
               "ram_1p %0dx%0d: address %0d read %h, model %h",
               Depth,
               Width,
               check_addr,
               rdata,
               model[check_addr]
               ));
        end
        reads_checked += 32'(check_next);

        // Read data after a read is scrambled until the next read
        if (Scrambled && after_read && !(req && !we)) begin
          idle_checked++;
          idle_held += 32'(rdata == last_read);
        end
        if (req && !we) begin
          after_read = check_next;
          last_read  = rdata;
        end

        // Next access, sometimes in a small window to reread recent writes
        if (n % 400 == 0) begin
          window = chance(50) ? 8 : Depth;
        end
        req = chance(80);
        we = chance(50);
        addr = AddrW'((pick(window) + (n / 400) * 8) % Depth);
        wdata = random_word();
        check_next = req && !we && model.exists(int'(addr));
        check_addr = int'(addr);
        if (req && we) begin
          model[int'(addr)] = wdata;
          writes++;
        end
      end

      if (reads_checked < TrafficCycles / 10) begin
        fail($sformatf("ram_1p %0dx%0d: only %0d reads checked", Depth, Width, reads_checked));
      end
      if (Scrambled) check_scrambled("ram_1p", Depth, Width, idle_checked, idle_held);
      $display("ram_1p %0dx%0d: %0d writes, %0d reads checked, read data held in %0d of %0d",
               Depth, Width, writes, reads_checked, idle_held, idle_checked);
      req = 1'b0;
      blocks_done++;
    end
  end

  // ---------------------------------------------------------------------------
  // Read/write RAMs against an associative array
  // ---------------------------------------------------------------------------

  localparam int unsigned NumRams1r1w = 7;
  localparam int unsigned Ram1r1wWidths[NumRams1r1w] = '{8, 4, 12, 100, 64, 46, 512};
  localparam int unsigned Ram1r1wDepths[NumRams1r1w] = '{16, 2048, 1000, 200, 256, 96, 256};

  for (genvar r = 0; r < NumRams1r1w; r++) begin : g_ram_1r1w
    localparam int unsigned Width = Ram1r1wWidths[r];
    localparam int unsigned Depth = Ram1r1wDepths[r];
    localparam int unsigned AddrW = $clog2(Depth);
    localparam bit Scrambled = !MacroBuild || Width * Depth <= qae_lib_pkg::MaxFlopBits;

    logic re;
    logic [AddrW-1:0] raddr;
    logic [Width-1:0] rdata;
    logic we;
    logic [AddrW-1:0] waddr;
    logic [Width-1:0] wdata;

    qae_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i(clk),
        .re_i(re),
        .raddr_i(raddr),
        .rdata_o(rdata),
        .we_i(we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );

`ifdef QAE_SYNTH_MACROS
    if (Width * Depth > qae_lib_pkg::MaxFlopBits) begin : g_tiling
      initial begin
        $display("ram_1r1w %0dx%0d: %0d x %0d macros of shape %0d, %0d words a row", Depth, Width,
                 u_dut.g_macro.DepthTiles, u_dut.g_macro.WidthTiles, u_dut.g_macro.Shape,
                 u_dut.g_macro.Fold);
      end
    end
`endif

    // Padding above Width is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    function automatic logic [Width-1:0] random_word();
      logic [(Width+31)/32*32-1:0] word;
      for (int unsigned i = 0; i < (Width + 31) / 32; i++) begin
        word[i*32+:32] = $urandom();
      end
      return Width'(word);
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    initial begin
      logic [Width-1:0] model[int];
      bit check_next;
      logic [Width-1:0] expected;
      int unsigned check_addr;
      int unsigned window;
      int unsigned base;
      int unsigned reads_checked;
      int unsigned same_row_reads;
      int unsigned collisions;
      bit after_read;
      logic [Width-1:0] last_read;
      int unsigned idle_checked;
      int unsigned idle_held;

      re = 1'b0;
      we = 1'b0;
      raddr = '0;
      waddr = '0;
      wdata = '0;
      check_next = 1'b0;
      check_addr = 0;
      expected = '0;
      reads_checked = 0;
      same_row_reads = 0;
      collisions = 0;
      window = Depth;
      base = 0;
      after_read = 1'b0;
      last_read = '0;
      idle_checked = 0;
      idle_held = 0;

      @go_ram_1r1w;
      for (int unsigned n = 0; n < TrafficCycles; n++) begin
        @(negedge clk);

        if (check_next && rdata != expected) begin
          fail($sformatf(
               "ram_1r1w %0dx%0d: address %0d read %h, model %h",
               Depth,
               Width,
               check_addr,
               rdata,
               expected
               ));
        end
        reads_checked += 32'(check_next);

        // Read data after a read is scrambled until the next read
        if (Scrambled && after_read && !re) begin
          idle_checked++;
          idle_held += 32'(rdata == last_read);
        end
        if (re) begin
          after_read = check_next;
          last_read  = rdata;
        end

        // Small windows make reads meet writes to neighbouring words
        if (n % 400 == 0) begin
          window = chance(60) ? 16 : Depth;
          base   = pick(Depth);
        end
        re = chance(70);
        we = chance(60);
        raddr = AddrW'((base + pick(window)) % Depth);
        waddr = AddrW'((base + pick(window)) % Depth);
        wdata = random_word();

        // A read of the word written in the same cycle is undefined
        check_next = re && model.exists(int'(raddr)) && !(we && waddr == raddr);
        check_addr = int'(raddr);
        if (check_next) begin
          expected = model[int'(raddr)];
        end
        collisions += 32'(re && we && waddr == raddr);
        same_row_reads += 32'(check_next && we && (int'(waddr) >> 4) == (int'(raddr) >> 4));
        if (we) begin
          model[int'(waddr)] = wdata;
        end
      end

      if (reads_checked < TrafficCycles / 10 || collisions == 0 || same_row_reads == 0) begin
        fail($sformatf(
             "ram_1r1w %0dx%0d: weak traffic, %0d reads, %0d collisions",
             Depth,
             Width,
             reads_checked,
             collisions
             ));
      end
      if (Scrambled) check_scrambled("ram_1r1w", Depth, Width, idle_checked, idle_held);
      $display("ram_1r1w %0dx%0d: %0d reads checked, %0d beside a write, %0d collisions", Depth,
               Width, reads_checked, same_row_reads, collisions);
      $display("ram_1r1w %0dx%0d: read data held in %0d of %0d cycles without a read", Depth,
               Width, idle_held, idle_checked);
      re = 1'b0;
      we = 1'b0;
      blocks_done++;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset synchronizer: asynchronous assert, release on the second edge
  // ---------------------------------------------------------------------------

  logic sync_rst_in_n;
  logic sync_rst_out_n;

  qae_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(sync_rst_in_n),
      .rst_no(sync_rst_out_n)
  );

  task automatic run_rst_sync();
    int unsigned edges_high;
    int unsigned releases;
    releases   = 0;
    edges_high = 0;
    for (int unsigned n = 0; n < 2000; n++) begin
      // Change the input at a random point of the cycle
      @(posedge clk);
      edges_high = sync_rst_in_n ? edges_high + 1 : 0;
      #0.05;
      if (sync_rst_out_n != (edges_high >= 2)) begin
        fail($sformatf(
             "rst_sync: output %0b after %0d edges out of reset", sync_rst_out_n, edges_high));
      end
      #0.1;
      repeat (pick(180)) #0.01;
      if (chance(sync_rst_in_n ? 15 : 40)) begin
        releases += 32'(!sync_rst_in_n);
        sync_rst_in_n = !sync_rst_in_n;
        #0.01;
        if (!sync_rst_in_n && sync_rst_out_n) begin
          fail("rst_sync: output not asserted at once");
        end
      end
    end
    if (releases < 50) begin
      fail($sformatf("rst_sync: only %0d releases", releases));
    end
    $display("rst_sync: %0d releases", releases);
  endtask

  // ---------------------------------------------------------------------------
  // Clock gate: one gated edge per enabled cycle and none otherwise
  // ---------------------------------------------------------------------------

  logic gate_en;
  logic gate_test_en;
  logic gated_clk;
  int unsigned gated_edges;

  qae_clk_gate u_clk_gate (
      .clk_i(clk),
      .en_i(gate_en),
      .test_en_i(gate_test_en),
      .clk_o(gated_clk)
  );

  // Clock rises at odd nanoseconds
  always @(posedge gated_clk) begin
    gated_edges <= gated_edges + 1;
    if (longint'($realtime * 1000.0) % 2000 != 1000) begin
      fail($sformatf("clk_gate: gated edge at %t, away from a clock edge", $realtime));
    end
  end

  task automatic run_clk_gate();
    int unsigned expected;
    int unsigned enabled;
    expected = gated_edges;
    enabled  = 0;
    for (int unsigned n = 0; n < 4000; n++) begin
      @(posedge clk);
      if (gate_en || gate_test_en) begin
        expected++;
      end
      #0.05;
      if (gated_edges != expected) begin
        fail($sformatf("clk_gate: %0d gated edges, expected %0d", gated_edges, expected));
      end

      // Changes in the high phase must not pass before the next low phase
      #0.1;
      repeat (pick(80)) #0.01;
      gate_en = chance(50);
      gate_test_en = chance(10);
      @(negedge clk);
      #0.1;
      repeat (pick(80)) #0.01;
      if (chance(50)) begin
        gate_en = chance(50);
      end
      enabled += 32'(gate_en || gate_test_en);
    end
    if (enabled < 1000 || enabled > 3000) begin
      fail("clk_gate: weak enable pattern");
    end
    $display("clk_gate: %0d enabled cycles of 4000", enabled);
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  task automatic wait_blocks(int unsigned count);
    while (blocks_done < count) begin
      @(posedge clk);
    end
  endtask

  initial begin
    cycle = 0;
    blocks_done = 0;
    gated_edges = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = DefaultMaxCycles;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      fail("no +test= given");
    end

    // Resets fall after time zero so that the asynchronous edge is seen
    rst_n = 1'b1;
    sync_rst_in_n = 1'b1;
    gate_en = 1'b0;
    gate_test_en = 1'b0;
    #0.5;
    rst_n = 1'b0;
    sync_rst_in_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "fifo": begin
        ->go_fifo;
        wait_blocks(NumFifos);
      end
      "arb": begin
        ->go_arb;
        wait_blocks(NumArbs);
      end
      "ram_1p": begin
        ->go_ram_1p;
        wait_blocks(NumRams1p);
      end
      "ram_1r1w": begin
        ->go_ram_1r1w;
        wait_blocks(NumRams1r1w);
      end
      "rst_sync": run_rst_sync();
      "clk_gate": run_clk_gate();
      default: fail({"unknown test ", test_name});
    endcase

    $display("TEST PASSED");
    $finish;
  end

endmodule
