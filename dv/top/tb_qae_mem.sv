// AXI4 memory model driven by a random master of its own
`timescale 1ns / 1ps

// The R collector keeps its bookkeeping with blocking updates.
/* verilator lint_off BLKSEQ */

module tb_qae_mem;
  import qae_pkg::*;
  import qae_env_pkg::*;

  logic                           clk;
  logic                           rst_n;
  logic            [  AxiIdW-1:0] awid;
  logic            [AxiAddrW-1:0] awaddr;
  logic            [         7:0] awlen;
  logic            [         2:0] awsize;
  logic            [         1:0] awburst;
  logic            [         3:0] awcache;
  logic            [         2:0] awprot;
  logic                           awvalid;
  logic                           awready;
  logic            [AxiDataW-1:0] wdata;
  logic            [AxiStrbW-1:0] wstrb;
  logic                           wlast;
  logic                           wvalid;
  logic                           wready;
  logic            [  AxiIdW-1:0] bid;
  logic            [         1:0] bresp;
  logic                           bvalid;
  logic                           bready;
  logic            [  AxiIdW-1:0] arid;
  logic            [AxiAddrW-1:0] araddr;
  logic            [         7:0] arlen;
  logic            [         2:0] arsize;
  logic            [         1:0] arburst;
  logic            [         3:0] arcache;
  logic            [         2:0] arprot;
  logic                           arvalid;
  logic                           arready;
  logic            [  AxiIdW-1:0] rid;
  logic            [AxiDataW-1:0] rdata;
  logic            [         1:0] rresp;
  logic                           rlast;
  logic                           rvalid;
  logic                           rready;

  qae_mem_store                   mem;
  longint unsigned                cycle;
  longint unsigned                max_cycles;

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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) qae_fail("watchdog");
  end

  // Reference copy of memory kept by this master
  bit              [511:0] shadow        [longint unsigned];

  // Outstanding reads by ID
  longint unsigned         rd_addr       [int];
  int unsigned             rd_len        [int];
  int unsigned             rd_beat       [int];
  longint unsigned         rd_issue_cycle[int];
  bit              [  1:0] rd_expect_resp[int];
  int unsigned             rd_issue_order[$];
  int unsigned             reads_done;
  int unsigned             out_of_order;
  int unsigned             interleaved;
  int                      last_rid;
  bit                      last_was_last;
  longint unsigned         min_latency;
  int unsigned             rready_pct;
  int unsigned             arready_high;
  int unsigned             arready_seen;
  bit                      ignore_r;

  function automatic bit [511:0] expect_line(longint unsigned line_addr);
    if (shadow.exists(line_addr >> 6)) return shadow[line_addr>>6];
    return mem.background_line(line_addr);
  endfunction

  // R channel collector
  always @(posedge clk) begin
    if (rst_n && rvalid && rready && !ignore_r) begin
      int id;
      id = int'(rid);
      if (!rd_addr.exists(id))
        qae_fail($sformatf("R beat for ID %0d with no read outstanding", id));
      if (rresp != rd_expect_resp[id])
        qae_fail($sformatf("R resp %0d for ID %0d, expected %0d", rresp, id, rd_expect_resp[id]));
      if (rdata != expect_line(rd_addr[id] + 64 * longint'(rd_beat[id])))
        qae_fail($sformatf("R data of ID %0d beat %0d at 0x%0x", id, rd_beat[id], rd_addr[id]));
      if (rlast != (rd_beat[id] == rd_len[id]))
        qae_fail($sformatf("RLAST %0d on beat %0d of ID %0d", rlast, rd_beat[id], id));
      if (rd_beat[id] == 0 && cycle - rd_issue_cycle[id] < min_latency)
        min_latency = cycle - rd_issue_cycle[id];
      if (!last_was_last && last_rid != id) interleaved++;
      last_rid = id;
      last_was_last = rlast;
      rd_beat[id]++;
      if (rlast) begin
        if (rd_issue_order[0] != id) out_of_order++;
        foreach (rd_issue_order[i]) begin
          if (rd_issue_order[i] == id) begin
            rd_issue_order.delete(i);
            break;
          end
        end
        rd_addr.delete(id);
        reads_done++;
      end
    end
    if (rst_n) begin
      arready_seen++;
      if (arready) arready_high++;
    end
  end

  always @(negedge clk) rready <= $urandom_range(99, 0) < rready_pct;

  task automatic issue_read(longint unsigned addr, int unsigned len, bit [1:0] resp);
    int id;
    do id = $urandom_range(63, 0); while (rd_addr.exists(id));
    @(negedge clk);
    arid    = AxiIdW'(id);
    araddr  = AxiAddrW'(addr);
    arlen   = 8'(len);
    arsize  = 3'd6;
    arburst = 2'b01;
    arcache = 4'b0011;
    arprot  = 3'd0;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    rd_addr[id] = addr;
    rd_len[id] = len;
    rd_beat[id] = 0;
    rd_issue_cycle[id] = cycle;
    rd_expect_resp[id] = resp;
    rd_issue_order.push_back(id);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  // One write burst. W may lead AW by a few beats, which AXI4 allows.
  task automatic issue_write(longint unsigned addr, int unsigned len, bit [1:0] expect_resp,
                             bit w_first, bit apply);
    bit [511:0] data[4];
    bit [ 63:0] strb[4];
    int         id;
    id = $urandom_range(63, 0);
    for (int i = 0; i <= len; i++) begin
      data[i] = {16{$urandom}};
      strb[i] = {$urandom, $urandom};
      if (i == 0) strb[i] = '1;
    end
    fork
      begin
        if (w_first) repeat (3) @(posedge clk);
        @(negedge clk);
        awid    = AxiIdW'(id);
        awaddr  = AxiAddrW'(addr);
        awlen   = 8'(len);
        awsize  = 3'd6;
        awburst = 2'b01;
        awcache = 4'b0011;
        awprot  = 3'd0;
        awvalid = 1'b1;
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        for (int i = 0; i <= len; i++) begin
          @(negedge clk);
          wdata  = data[i];
          wstrb  = strb[i];
          wlast  = i == len;
          wvalid = 1'b1;
          do @(posedge clk); while (!wready);
        end
        @(negedge clk);
        wvalid = 1'b0;
      end
    join
    @(negedge clk);
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    if (bid != AxiIdW'(id)) qae_fail($sformatf("B ID %0d, expected %0d", bid, id));
    if (bresp != expect_resp) qae_fail($sformatf("B resp %0d, expected %0d", bresp, expect_resp));
    @(negedge clk);
    bready = 1'b0;
    if (apply) begin
      for (int i = 0; i <= len; i++) begin
        bit [511:0] line;
        line = expect_line(addr + 64 * longint'(i));
        for (int b = 0; b < 64; b++) if (strb[i][b]) line[8*b+:8] = data[i][8*b+:8];
        shadow[(addr>>6)+longint'(i)] = line;
      end
    end
    for (int i = 0; i <= len; i++)
      if (mem.read_line(addr + 64 * longint'(i)) != expect_line(addr + 64 * longint'(i)))
        qae_fail($sformatf("memory after write at 0x%0x beat %0d", addr, i));
  endtask

  function automatic longint unsigned random_burst(longint unsigned base, int unsigned span_lines,
                                                   output int unsigned len);
    longint unsigned addr;
    len  = $urandom_range(3, 0);
    addr = base + 64 * longint'($urandom_range(span_lines - 1, 0));
    while ((addr & 64'hFFF) + 64 * longint'(len + 1) > 64'h1000) len--;
    return addr;
  endfunction

  task automatic wait_reads();
    while (rd_addr.num() != 0) @(posedge clk);
  endtask

  task automatic expect_protocol_error(string what, int unsigned errors_before);
    repeat (2) @(posedge clk);
    if (mem.protocol_errors == errors_before) qae_fail($sformatf("illegal %s not reported", what));
  endtask

  initial begin
    int unsigned     seed;
    longint unsigned base;
    int unsigned     len;
    int unsigned     mark;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($urandom(seed));
    cycle = 0;
    min_latency = 64'hFFFF_FFFF;
    last_rid = -1;
    last_was_last = 1'b1;
    rready_pct = 80;
    mem = new();
    u_mem.store = mem;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reads of preloaded lines, up to 64 outstanding, some across 4 KB
    base  = 48'h1234_5600_0000;
    for (int i = 0; i < 512; i++) begin
      bit [511:0] v;
      v = {16{$urandom}};
      mem.write_line(base + 64 * longint'(i), v);
      shadow[(base>>6)+longint'(i)] = v;
    end
    for (int i = 0; i < 300; i++) begin
      longint unsigned addr;
      while (rd_addr.num() >= 60) @(posedge clk);
      addr = random_burst(base - 64 * 32, 512 + 64, len);
      issue_read(addr, len, AxiRespOkay);
    end
    wait_reads();
    if (out_of_order == 0 || interleaved == 0)
      qae_fail($sformatf(
               "no reordering seen (%0d out of order, %0d interleaved)", out_of_order, interleaved
               ));
    if (min_latency < mem.rd_latency)
      qae_fail($sformatf("read returned after %0d cycles", min_latency));
    if (arready_high * 100 < arready_seen * 80 || arready_high * 100 > arready_seen * 97)
      qae_fail($sformatf("ARREADY high %0d of %0d cycles", arready_high, arready_seen));

    // Writes with partial strobes, W before AW on some
    mem.set_timing(30, 90);
    for (int i = 0; i < 60; i++) begin
      longint unsigned addr;
      addr = random_burst(base, 512, len);
      issue_write(addr, len, AxiRespOkay, $urandom_range(1, 0), 1'b1);
    end
    for (int i = 0; i < 100; i++) begin
      longint unsigned addr;
      while (rd_addr.num() >= 60) @(posedge clk);
      addr = random_burst(base, 512, len);
      issue_read(addr, len, AxiRespOkay);
    end
    wait_reads();

    // Injected errors: an errored read still returns every beat, an errored
    // write leaves memory alone, and a count runs out
    mem.add_error(base + 64 * 10, base + 64 * 11, 1'b0, AxiRespSlvErr, 2);
    issue_read(base + 64 * 8, 3, AxiRespSlvErr);
    wait_reads();
    issue_read(base + 64 * 10, 0, AxiRespSlvErr);
    wait_reads();
    issue_read(base + 64 * 10, 1, AxiRespOkay);
    wait_reads();
    mem.add_error(base + 64 * 20, base + 64 * 21, 1'b1, AxiRespDecErr, 1);
    issue_write(base + 64 * 20, 0, AxiRespDecErr, 1'b0, 1'b0);
    issue_write(base + 64 * 20, 0, AxiRespOkay, 1'b0, 1'b1);
    if (mem.err_hits.size() != 3) qae_fail($sformatf("%0d error hits logged", mem.err_hits.size()));
    mem.clear_errors();

    // Outstanding reads are dropped by reset
    mem.set_timing(50, 90);
    for (int i = 0; i < 8; i++) issue_read(base + 64 * 4 * longint'(i), 3, AxiRespOkay);
    @(negedge clk);
    rst_n = 1'b0;
    rd_addr.delete();
    rd_issue_order.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (200) begin
      @(posedge clk);
      if (rvalid) qae_fail("read data returned after reset");
    end

    // Illegal bursts are reported
    mem.expect_protocol_errors = 1'b1;
    u_mem.rules_on = 1'b0;
    ignore_r = 1'b1;
    mark = mem.protocol_errors;
    @(negedge clk);
    arid = 0;
    araddr = base + 64'hFC0;
    arlen = 8'd1;
    arsize = 3'd6;
    arburst = 2'b01;
    arcache = 4'b0011;
    arprot = 3'd0;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    expect_protocol_error("4 KB crossing", mark);
    begin
      logic [7:0] bad_len  [3];
      logic [2:0] bad_size [3];
      logic [1:0] bad_burst[3];
      bad_len   = '{8'd4, 8'd0, 8'd0};
      bad_size  = '{3'd6, 3'd5, 3'd6};
      bad_burst = '{2'b01, 2'b01, 2'b10};
      for (int i = 0; i < 3; i++) begin
        mark = mem.protocol_errors;
        @(negedge clk);
        arid = AxiIdW'(i + 1);
        araddr = base;
        arlen = bad_len[i];
        arsize = bad_size[i];
        arburst = bad_burst[i];
        arvalid = 1'b1;
        do @(posedge clk); while (!arready);
        @(negedge clk);
        arvalid = 1'b0;
        expect_protocol_error($sformatf("AR field set %0d", i), mark);
      end
    end
    mark = mem.protocol_errors;
    @(negedge clk);
    awid = 0;
    awaddr = base;
    awlen = 8'd2;
    awsize = 3'd6;
    awburst = 2'b01;
    awcache = 4'b0011;
    awprot = 3'd0;
    awvalid = 1'b1;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '1;
    wlast   = 1'b1;
    wvalid  = 1'b1;
    do @(posedge clk); while (!wready);
    @(negedge clk);
    wvalid = 1'b0;
    expect_protocol_error("early WLAST", mark);

    $display("mem self-test: %0d reads, %0d out of order, %0d interleaved, minimum latency %0d",
             reads_done, out_of_order, interleaved, min_latency);
    $display("TEST PASSED");
    $finish;
  end

endmodule
