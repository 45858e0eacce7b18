// Top-level testbench: engine, host memory model and firmware model
`timescale 1ns / 1ps

module tb_qae_top;
  import qae_pkg::*;
  import qae_tb_pkg::*;
  import qae_env_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  // Cycles after the rise of rst_ni in which the ports stay quiet
  localparam int unsigned SyncCycles = 2;

  logic                clk;
  logic                rst_n;
  logic                irq;

  logic [  AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic                awvalid;
  logic                awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [  AxiIdW-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [  AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic                arvalid;
  logic                arready;
  logic [  AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  qae_axil_if u_axil (
      .clk_i (clk),
      .rst_ni(rst_n),
      .irq_i (irq)
  );

  qae_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (u_axil.awaddr),
      .s_axil_awvalid_i(u_axil.awvalid),
      .s_axil_awready_o(u_axil.awready),
      .s_axil_wdata_i  (u_axil.wdata),
      .s_axil_wstrb_i  (u_axil.wstrb),
      .s_axil_wvalid_i (u_axil.wvalid),
      .s_axil_wready_o (u_axil.wready),
      .s_axil_bresp_o  (u_axil.bresp),
      .s_axil_bvalid_o (u_axil.bvalid),
      .s_axil_bready_i (u_axil.bready),
      .s_axil_araddr_i (u_axil.araddr),
      .s_axil_arvalid_i(u_axil.arvalid),
      .s_axil_arready_o(u_axil.arready),
      .s_axil_rdata_o  (u_axil.rdata),
      .s_axil_rresp_o  (u_axil.rresp),
      .s_axil_rvalid_o (u_axil.rvalid),
      .s_axil_rready_i (u_axil.rready),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .irq_o           (irq)
  );

  qae_axi_mem u_mem (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .axi_awid_i   (awid),
      .axi_awaddr_i (awaddr),
      .axi_awlen_i  (awlen),
      .axi_awsize_i (awsize),
      .axi_awburst_i(awburst),
      .axi_awcache_i(awcache),
      .axi_awprot_i (awprot),
      .axi_awvalid_i(awvalid),
      .axi_awready_o(awready),
      .axi_wdata_i  (wdata),
      .axi_wstrb_i  (wstrb),
      .axi_wlast_i  (wlast),
      .axi_wvalid_i (wvalid),
      .axi_wready_o (wready),
      .axi_bid_o    (bid),
      .axi_bresp_o  (bresp),
      .axi_bvalid_o (bvalid),
      .axi_bready_i (bready),
      .axi_arid_i   (arid),
      .axi_araddr_i (araddr),
      .axi_arlen_i  (arlen),
      .axi_arsize_i (arsize),
      .axi_arburst_i(arburst),
      .axi_arcache_i(arcache),
      .axi_arprot_i (arprot),
      .axi_arvalid_i(arvalid),
      .axi_arready_o(arready),
      .axi_rid_o    (rid),
      .axi_rdata_o  (rdata),
      .axi_rresp_o  (rresp),
      .axi_rlast_o  (rlast),
      .axi_rvalid_o (rvalid),
      .axi_rready_i (rready)
  );

  qae_mem_store    mem;
  qae_fw           fw;
  string           test_name;
  int unsigned     seed;
  longint unsigned max_cycles;
  longint unsigned cycle;
  int unsigned     since_reset;
  int unsigned     resets;
  bit              verbose;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles != 0 && cycle >= max_cycles)
      qae_fail($sformatf("watchdog: %0d cycles in %s", max_cycles, test_name));
  end

  // Clock gates held open
  // +gates_open forces both gate enables of qae_top_gates high, so that a run can be
  // compared port by port (+port_trace=FILE) with one in which the gates work.
  initial begin
    if ($test$plusargs("gates_open")) begin
      force u_dut.u_gates.sort_clk_en = 1'b1;
      force u_dut.u_gates.spill_clk_en = 1'b1;
    end
  end

  // Port trace
  // One line per cycle with every port of the engine, the engine's outputs
  // before its inputs, sampled at the rising edge.
  int              port_trace_fd;
  string           port_trace_name;

  function automatic bit [63:0] fold512(logic [511:0] value);
    bit [63:0] folded = '0;
    for (int i = 0; i < 8; i++) folded ^= value[64*i+:64];
    return folded;
  endfunction

  initial begin
    port_trace_fd = 0;
    if ($value$plusargs("port_trace=%s", port_trace_name))
      port_trace_fd = $fopen(port_trace_name, "w");
  end

  always @(posedge clk) begin
    if (port_trace_fd != 0)
      $fdisplay(
          port_trace_fd,
          "%0d out ar %b %h %h %h aw %b %h %h %h w %b %b %h %h r %b b %b axil %b %b %b %b %b %h %h irq %b | in rst %b ar %b aw %b w %b r %b %h %b %h %h b %b %h %h axil %b %b %b %b %b %h %h %h",
          cycle,
          arvalid,
          arid,
          araddr,
          arlen,
          awvalid,
          awid,
          awaddr,
          awlen,
          wvalid,
          wlast,
          wstrb,
          fold512(wdata),
          rready,
          bready,
          u_axil.awready,
          u_axil.wready,
          u_axil.bvalid,
          u_axil.arready,
          u_axil.rvalid,
          u_axil.bresp,
          u_axil.rdata,
          irq,
          rst_n,
          arready,
          awready,
          wready,
          rvalid,
          rid,
          rlast,
          rresp,
          fold512(rdata),
          bvalid,
          bid,
          bresp,
          u_axil.awvalid,
          u_axil.wvalid,
          u_axil.bready,
          u_axil.arvalid,
          u_axil.rready,
          u_axil.awaddr,
          u_axil.wdata,
          u_axil.araddr
      );
  end

  // No port takes a transfer while the block is in reset or in the
  // synchronizer cycles after it. The first violation of each reset is shown
  // with the signal values, and a summary follows when rst_ni rises. The test
  // fails at its end, so the rest of it still runs.
  string           reset_violation = "";
  int unsigned     reset_edges;
  int unsigned     reset_bad_edges;
  longint unsigned reset_bad_last;
  bit              reset_shown;

  function automatic bit check_quiet(string when);
    string problem;
    problem = "";
    if (u_axil.awready !== 1'b0 || u_axil.wready !== 1'b0 || u_axil.arready !== 1'b0)
      problem = $sformatf(
          "AXI4-Lite ready not low %s (awready %b wready %b arready %b)",
          when,
          u_axil.awready,
          u_axil.wready,
          u_axil.arready
      );
    if (arvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 || rready !== 1'b0 || bready !== 1'b0)
      problem = {
        problem,
        (problem == "") ? "" : ", ",
        $sformatf(
            "AXI4 master not quiet %s (arvalid %b awvalid %b wvalid %b rready %b bready %b)",
            when,
            arvalid,
            awvalid,
            wvalid,
            rready,
            bready
        )
      };
    if (problem == "") return 1'b1;
    if (!reset_shown) begin
      reset_shown = 1'b1;
      $display("CHECK FAILED: reset %0d: %s at %0t", resets, problem, $time);
      if (reset_violation == "")
        reset_violation = $sformatf("reset %0d: %s at %0t", resets, problem, $time);
    end
    return 1'b0;
  endfunction

  // The power-up reset is checked from its second clock edge. Flops start
  // from random values, and one whose reset net starts low sees no falling
  // edge in simulation, so it takes its reset value only at the first clock.
  // Resets in later traffic are checked from 1 ns after rst_ni falls.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges++;
      if ((resets > 1 || reset_edges > 1) && !check_quiet("at a clock edge in reset")) begin
        reset_bad_edges++;
        reset_bad_last = cycle;
      end
    end else if (since_reset < SyncCycles) begin
      void'(check_quiet("in the synchronizer cycles after reset"));
    end
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  always @(negedge rst_n) begin
    resets++;
    reset_edges = 0;
    reset_bad_edges = 0;
    reset_shown = 1'b0;
    #1;
    if (!rst_n && resets > 1) void'(check_quiet("1 ns after rst_ni fell"));
  end

  always @(posedge rst_n) begin
    if (reset_bad_edges != 0)
      $display(
          "CHECK FAILED: reset %0d: ports active at %0d of %0d clock edges in reset, the last in cycle %0d",
          resets,
          reset_bad_edges,
          reset_edges,
          reset_bad_last
      );
  end

  // Asserts rst_ni at a random point of the cycle, holds it, and releases it
  // on a falling clock edge. The caller may present a register access right
  // after this returns, which lands in the first cycle after reset.
  task automatic apply_reset(int unsigned hold_cycles);
    repeat ($urandom_range(2 * HalfPeriod - 1, 1)) #1;
    rst_n = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // A build can leave out groups of tests, one bit of QAE_TEST_GROUPS for each,
  // and CI builds them all. Groups 5 to 8 hold the join, performance, feature
  // and sort tests, group 9 the system tests of the settled interface rules,
  // and group 10 the predicate and Bloom filter smoke tests.
`ifdef QAE_TEST_GROUPS
  localparam bit [10:0] TestGroups = `QAE_TEST_GROUPS;
`else
  localparam bit [10:0] TestGroups = '1;
`endif

`ifdef QAE_JOIN_TESTS
  `include "qae_join_monitor.svh"
`endif

  `include "qae_cover.svh"

  // The tests are methods of a class, because Verilator emits every class
  // method as a C++ function of its own, while it inlines module tasks into
  // their caller. Every test then fits one build and one compile.
  class tb_tests;
    `include "qae_sys_tests.svh"
    `include "qae_check_tests.svh"
`ifdef QAE_JOIN_TESTS
    `include "qae_join_tests.svh"
    `include "qae_filter_tests.svh"
    `include "qae_cover_tests.svh"
    `include "qae_closure_tests.svh"
    `include "qae_part_stop_tests.svh"
`endif
  endclass

  tb_tests tests;

  initial begin
    bit known;
    // A missing test name fails, so that a list line without one cannot pass
    if (!$value$plusargs("test=%s", test_name)) qae_fail("no +test= plusarg given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    cycle = 0;
    since_reset = 0;
    resets = 0;
    reset_shown = 1'b0;
    mem = new();
    u_mem.store = mem;
    fw = new(u_axil, mem);
    fw.verbose = verbose;
    tests = new();
    // A falling edge of rst_ni, so the asynchronous reset takes hold before
    // the first clock edge
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat ($urandom_range(40, 5)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("test %s seed %0d", test_name, seed);

    known = 1'b0;
    if (test_name.substr(0, 3) == "sys_") begin
      tests.run_sys_test(test_name, known);
      if (!known) tests.run_check_test(test_name, known);
`ifdef QAE_JOIN_TESTS
      if (!known) tests.run_cover_test(test_name, known);
      if (!known) tests.run_closure_test(test_name, known);
      if (!known) tests.run_part_stop_test(test_name, known);
`endif
    end else if (test_name.substr(0, 10) == "filter_top_" ||
                 test_name == "perf_probe_uniform_bloom") begin
`ifdef QAE_JOIN_TESTS
      if (TestGroups[10]) begin
        tests.run_filter_test(test_name);
        known = 1'b1;
      end
`else
      qae_fail("filter tests are not compiled in (QAE_JOIN_TESTS)");
`endif
    end else if (test_name.substr(0, 4) == "join_" || test_name.substr(0, 4) == "perf_" ||
                 test_name.substr(0, 4) == "sort_") begin
`ifdef QAE_JOIN_TESTS
      tests.run_join_test(test_name, fw, mem, known);
`else
      qae_fail("join tests are not compiled in (QAE_JOIN_TESTS)");
`endif
    end
    if (!known) qae_fail($sformatf("unknown test %s", test_name));
    if (mem.writes_outside.size() != 0)
      qae_fail($sformatf("write outside every region at 0x%0x", mem.writes_outside[0]));
    if (reset_violation != "") qae_fail(reset_violation);
    $display("%s: %0d cycles, %0d read and %0d write bursts, %0d resets", test_name, cycle,
             mem.rd_bursts, mem.wr_bursts, resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
