// Testbench of the 64-way merge through qae_axi and the shared AXI memory model

// The model updates its own state with blocking assignments at the clock edge
/* verilator lint_off BLKSEQ */
module tb_merge_axi;
  import qae_pkg::*;
  import qae_env_pkg::qae_mem_store;

  localparam int unsigned Ways = MergeWays;
  localparam longint unsigned RunBase = 64'h1000_0000;
  localparam longint unsigned OutBase = 64'h4000_0000;

  typedef logic [159:0] order_t;

  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic clk;
  logic start;
  merge_cfg_t cfg;
  out_cfg_t out_cfg;
  logic merge_valid;
  logic merge_ready;
  sort_beat_t merge_out;
  logic merge_busy;
  logic merge_err;
  logic out_done;
  logic out_err;
  logic [63:0] out_rows;
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_res_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NumRdClients-1:0] rd_req_valid;
  logic [NumRdClients-1:0] rd_req_ready;
  rd_req_t [NumRdClients-1:0] rd_req;
  logic [NumRdClients-1:0] rd_data_valid;
  logic [NumRdClients-1:0] rd_data_ready;
  rd_data_t [NumRdClients-1:0] rd_data;
  logic [NumWrClients-1:0] wr_req_valid;
  logic [NumWrClients-1:0] wr_req_ready;
  wr_req_t [NumWrClients-1:0] wr_req;
  logic [NumWrClients-1:0] wr_data_valid;
  logic [NumWrClients-1:0] wr_data_ready;
  wr_data_t [NumWrClients-1:0] wr_data;

  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Design: merge, result writer and AXI master
  // ---------------------------------------------------------------------------

  qae_merge #(
      .Ways(Ways)
  ) u_merge (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (1'b0),
      .abort_i        (1'b0),
      .start_i        (start),
      .cfg_i          (cfg),
      .run_table_i    ('0),
      .rd_req_valid_o (rd_req_valid[RdMerge]),
      .rd_req_ready_i (rd_req_ready[RdMerge]),
      .rd_req_o       (rd_req[RdMerge]),
      .rd_data_valid_i(rd_data_valid[RdMerge]),
      .rd_data_ready_o(rd_data_ready[RdMerge]),
      .rd_data_i      (rd_data[RdMerge]),
      .out_valid_o    (merge_valid),
      .out_ready_i    (merge_ready),
      .out_o          (merge_out),
      .busy_o         (merge_busy),
      .err_o          (merge_err)
  );

  qae_out u_out (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (1'b0),
      .start_i        (start),
      .cfg_i          (out_cfg),
      .res_valid_i    (1'b0),
      .res_ready_o    (out_res_ready),
      .res_i          ('0),
      .sort_valid_i   (merge_valid),
      .sort_ready_o   (merge_ready),
      .sort_i         (merge_out),
      .wr_req_valid_o (wr_req_valid[WrOut]),
      .wr_req_ready_i (wr_req_ready[WrOut]),
      .wr_req_o       (wr_req[WrOut]),
      .wr_data_valid_o(wr_data_valid[WrOut]),
      .wr_data_ready_i(wr_data_ready[WrOut]),
      .wr_data_o      (wr_data[WrOut]),
      .done_o         (out_done),
      .err_o          (out_err),
      .rows_o         (out_rows)
  );

  // Other clients stay quiet
  for (genvar c = 0; c < NumRdClients; c++) begin : g_rd_idle
    if (c != RdMerge) begin : g_tie
      assign rd_req_valid[c]  = 1'b0;
      assign rd_req[c]        = '0;
      assign rd_data_ready[c] = 1'b1;
    end
  end

  for (genvar c = 0; c < NumWrClients; c++) begin : g_wr_idle
    if (c != WrOut) begin : g_tie
      assign wr_req_valid[c]  = 1'b0;
      assign wr_req[c]        = '0;
      assign wr_data_valid[c] = 1'b0;
      assign wr_data[c]       = '0;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  qae_axi u_axi (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .abort_i        (1'b0),
      .cnt_clear_i    (1'b0),
      .bytes_rd_o     (),
      .bytes_wr_o     (),
      .bytes_out_o    (),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready),
      .rd_data_o      (rd_data),
      .rd_idle_o      (),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_idle_o      (),
      .rd_err_valid_o (),
      .rd_err_client_o(),
      .rd_err_o       (),
      .wr_err_valid_o (),
      .wr_err_client_o(),
      .wr_err_o       (),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

  // ---------------------------------------------------------------------------
  // Runs, the reference sort and the measurement
  // ---------------------------------------------------------------------------

  qae_mem_store store;
  order_t expected[$];
  longint unsigned cycle;
  longint unsigned max_cycles;
  longint unsigned first_w;
  longint unsigned last_w;
  longint unsigned w_beats;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic sort_rec_t record_of(order_t o);
    sort_rec_t r;
    for (int b = 0; b < 16; b++) r.key_bytes[8*b+:8] = o[159-8*b-:8];
    r.row_id  = o[31:0];
    r.rsvd    = '0;
    r.payload = {o[31:0] * 32'h9E37_79B9, o[31:0] ^ 32'hC001_D00D};
    return r;
  endfunction

  // Random keys, unique row IDs, each run sorted and laid out back to back
  task automatic make_runs(int unsigned run_records);
    int unsigned ids[$];
    order_t run[$];
    int unsigned k;
    for (int unsigned i = 0; i < Ways * run_records; i++) ids.push_back(i);
    ids.shuffle();
    expected.delete();
    k = 0;
    for (int unsigned r = 0; r < Ways; r++) begin
      run.delete();
      for (int unsigned i = 0; i < run_records; i++) begin
        order_t o;
        o[159:32] = {$urandom(), $urandom(), $urandom(), $urandom()};
        o[31:0]   = ids[k++];
        run.push_back(o);
      end
      run.sort();
      for (int unsigned i = 0; i < run_records; i += 2) begin
        longint unsigned addr = RunBase + 32 * (longint'(r) * run_records + i);
        store.write_line(addr, {record_of(run[i+1]), record_of(run[i])});
      end
      foreach (run[i]) expected.push_back(run[i]);
    end
    expected.sort();
  endtask

  // Where the R cycles go: beats before the first W beat, cycles in the
  // window with no read burst due in the memory, and the drain after the
  // last R beat
  longint unsigned r_beats;
  longint unsigned r_before_w;
  longint unsigned last_r;
  longint unsigned idle_cycles;
  longint unsigned out_records;
  longint unsigned out_at_last_r;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit due = 1'b0;
      foreach (u_mem.rd_q[i]) if (u_mem.rd_q[i].due <= u_mem.cycle) due = 1'b1;
      if (merge_valid && merge_ready) out_records += $countones(merge_out.valid);
      if (rvalid && rready) begin
        r_beats++;
        last_r = cycle;
        out_at_last_r = out_records;
        if (w_beats == 0) r_before_w++;
      end
      if (w_beats != 0 && !due) idle_cycles++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail($sformatf("watchdog at %0d cycles", cycle));
    if (rst_n && (merge_err || out_err)) fail("error reported by the merge or the result writer");
    if (wvalid && wready) begin
      if (w_beats == 0) first_w = cycle;
      last_w = cycle;
      w_beats++;
    end
  end

  initial begin
    int unsigned seed;
    int unsigned run_records;
    longint unsigned records;
    real rate;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("run_records=%d", run_records)) run_records = RunRecords;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 5000000;
    void'($urandom(seed));
    store = new();
    store.set_timing(200, 90);
    u_mem.store = store;
    records = longint'(Ways) * run_records;
    rst_n = 1'b0;
    start = 1'b0;
    cfg = '0;
    out_cfg = '0;
    cycle = 0;
    w_beats = 0;
    r_beats = 0;
    r_before_w = 0;
    last_r = 0;
    idle_cycles = 0;
    out_records = 0;
    out_at_last_r = 0;
    make_runs(run_records);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    cfg.use_table <= 1'b0;
    cfg.base <= AxiAddrW'(RunBase);
    cfg.run_records <= run_records;
    cfg.records <= 32'(records);
    cfg.run_count <= Ways;
    cfg.topk_en <= 1'b0;
    cfg.topk <= '0;
    out_cfg.sort_job <= 1'b1;
    out_cfg.sort_fmt <= SortFmtRowId;
    out_cfg.fmt <= FmtPair;
    out_cfg.base <= AxiAddrW'(OutBase);
    out_cfg.limit_bytes <= 48'h1000_0000;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    while (!out_done) @(posedge clk);
    while (merge_busy || u_mem.wr_q.size() != 0 || u_mem.aw_q.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);

    // Row IDs in the output region, in sort order
    if (out_rows != 64'(records))
      fail($sformatf("%0d rows written, %0d expected", out_rows, records));
    for (longint unsigned i = 0; i < records; i++) begin
      automatic bit [511:0] line = store.read_line(OutBase + 4 * i);
      if (line[32*(i%16)+:32] !== expected[i][31:0])
        fail($sformatf(
             "row ID %0d is %h, the sort has %h", i, line[32*(i%16)+:32], expected[i][31:0]));
    end

    $display(
        "%0d R beats before the first W beat, %0d cycles after it with no read due, %0d cycles from the last R beat to the last W beat",
        r_before_w, idle_cycles, last_w - last_r);
    $display("%0d records left the merge after the last R beat", records - out_at_last_r);
    rate = real'(records) / real'(last_w - first_w + 1);
    $display("merge through qae_axi: %0d records, %0d W beats over %0d cycles", records, w_beats,
             last_w - first_w + 1);
    $display("PERF perf_merge_axi %0.3f target >= 1.8", rate);
    if (rate < 1.8) fail($sformatf("merge rate %0.3f below 1.8", rate));
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
