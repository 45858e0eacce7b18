// Unit testbench of qae_cmd with a fake memory and fake data path units
module tb_cmd;
  import qae_pkg::*;

  // Clock, reset, watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  longint unsigned max_cycles = 400000;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  int errors = 0;
  string test_name;

  task automatic fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1);
  endtask

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic [AxilAddrW-1:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [AxilDataW-1:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [AxilAddrW-1:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [AxilDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;
  logic irq;

  logic rd_req_valid;
  logic rd_req_ready = 1'b0;
  rd_req_t rd_req;
  logic rd_data_valid = 1'b0;
  logic rd_data_ready;
  rd_data_t rd_data = '0;
  logic wr_req_valid;
  logic wr_req_ready = 1'b0;
  wr_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready = 1'b0;
  wr_data_t wr_data;
  logic [NumRdClients-1:0] rd_idle;
  logic [NumWrClients-1:0] wr_idle;
  logic rd_err_valid = 1'b0;
  logic [RdClientW-1:0] rd_err_client = '0;
  axi_err_t rd_err = '0;
  logic wr_err_valid = 1'b0;
  logic [WrClientW-1:0] wr_err_client = '0;
  axi_err_t wr_err = '0;
  logic axi_abort;
  logic cnt_clear;
  logic [63:0] bytes_rd = '0;
  logic [63:0] bytes_wr = '0;
  logic flush;
  logic pd_start;
  scan_cfg_t pd_cfg;
  logic pd_done = 1'b0;
  logic pd_err = 1'b0;
  logic [63:0] pd_err_detail = '0;
  logic [2:0] pd_rows = '0;
  filter_cfg_t filter_cfg;
  keynorm_cfg_t kn_cfg;
  logic bloom_clear;
  bloom_cfg_t bloom_cfg;
  logic hash_clear;
  logic hash_ready = 1'b1;
  logic hash_start;
  phase_e hash_phase;
  hash_cfg_t hash_cfg;
  logic hash_done = 1'b0;
  logic hash_full = 1'b0;
  row_id_t hash_full_row = '0;
  logic [31:0] hash_build_rows = '0;
  logic hash_build_null = 1'b0;
  logic out_start;
  out_cfg_t out_cfg;
  logic out_done = 1'b0;
  logic out_err = 1'b0;
  logic [63:0] out_rows = '0;
  logic [63:0] bytes_out;

  // The result writer's bytes at qae_axi, for the records of the job's format
  function automatic int unsigned out_record_shift(out_cfg_t cfg);
    if (cfg.sort_job) return (cfg.sort_fmt == SortFmtRowId) ? 2 : (cfg.sort_fmt == SortFmtRowPay) ? 4 : 5;
    return (cfg.fmt == FmtRowId) ? 2 : (cfg.fmt == FmtPairPay) ? 4 : 3;
  endfunction

  assign bytes_out = out_rows << out_record_shift(out_cfg);

  qae_cmd u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_axil_awaddr_i  (awaddr),
      .s_axil_awvalid_i (awvalid),
      .s_axil_awready_o (awready),
      .s_axil_wdata_i   (wdata),
      .s_axil_wstrb_i   (wstrb),
      .s_axil_wvalid_i  (wvalid),
      .s_axil_wready_o  (wready),
      .s_axil_bresp_o   (bresp),
      .s_axil_bvalid_o  (bvalid),
      .s_axil_bready_i  (bready),
      .s_axil_araddr_i  (araddr),
      .s_axil_arvalid_i (arvalid),
      .s_axil_arready_o (arready),
      .s_axil_rdata_o   (rdata),
      .s_axil_rresp_o   (rresp),
      .s_axil_rvalid_o  (rvalid),
      .s_axil_rready_i  (rready),
      .irq_o            (irq),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_data_valid_i  (rd_data_valid),
      .rd_data_ready_o  (rd_data_ready),
      .rd_data_i        (rd_data),
      .wr_req_valid_o   (wr_req_valid),
      .wr_req_ready_i   (wr_req_ready),
      .wr_req_o         (wr_req),
      .wr_data_valid_o  (wr_data_valid),
      .wr_data_ready_i  (wr_data_ready),
      .wr_data_o        (wr_data),
      .rd_idle_i        (rd_idle),
      .wr_idle_i        (wr_idle),
      .rd_err_valid_i   (rd_err_valid),
      .rd_err_client_i  (rd_err_client),
      .rd_err_i         (rd_err),
      .wr_err_valid_i   (wr_err_valid),
      .wr_err_client_i  (wr_err_client),
      .wr_err_i         (wr_err),
      .axi_abort_o      (axi_abort),
      .cnt_clear_o      (cnt_clear),
      .bytes_rd_i       (bytes_rd),
      .bytes_wr_i       (bytes_wr),
      .bytes_out_i      (bytes_out),
      .flush_o          (flush),
      .pd_start_o       (pd_start),
      .pd_cfg_o         (pd_cfg),
      .pd_done_i        (pd_done),
      .pd_err_i         (pd_err),
      .pd_err_detail_i  (pd_err_detail),
      .pd_rows_i        (pd_rows),
      .filter_cfg_o     (filter_cfg),
      .kn_cfg_o         (kn_cfg),
      .bloom_clear_o    (bloom_clear),
      .bloom_ready_i    (hash_ready),
      .bloom_cfg_o      (bloom_cfg),
      .hash_clear_o     (hash_clear),
      .hash_ready_i     (hash_ready),
      .hash_start_o     (hash_start),
      .hash_phase_o     (hash_phase),
      .hash_cfg_o       (hash_cfg),
      .hash_done_i      (hash_done),
      .hash_full_i      (hash_full),
      .hash_full_row_i  (hash_full_row),
      .hash_build_rows_i(hash_build_rows),
      .hash_build_null_i(hash_build_null),
      .out_start_o      (out_start),
      .out_cfg_o        (out_cfg),
      .out_done_i       (out_done),
      .out_err_i        (out_err),
      .out_rows_i       (out_rows),
      // The data path model runs no sort and never fills the table, so the
      // sort and grace ports stay idle
      /* verilator lint_off PINCONNECTEMPTY */
      .sort_start_o       (),
      .sort_desc_o        (),
      .sort_done_i        (1'b0),
      .part_cmd_valid_o   (),
      .part_cmd_ready_i   (1'b0),
      .part_cmd_o         (),
      .part_done_i        (1'b0),
      .part_status_i      (ErrNone),
      .part_alloc_end_i   ('0),
      .dir_req_o          (),
      .dir_level_o        (),
      .dir_side_o         (),
      .dir_part_o         (),
      .dir_valid_i        (1'b0),
      .dir_src_i          ('0),
      .reload_start_o     (),
      .reload_add_o       (),
      .reload_more_o      (),
      .reload_src_o       (),
      .reload_add_ready_i (1'b0),
      .reload_done_i      (1'b0),
      .reload_busy_i      (1'b0),
      .reload_err_i       (1'b0),
      .route_part_source_o(),
      .route_hash_reload_o(),
      .route_seek_o       (),
      .route_emit_o       (),
      .route_side_o       (),
      .route_skip_o       (),
      .route_skip_row_o   (),
      .null_seen_i        (1'b0),
      .chunk_bitmap_o     (),
      .chunk_first_o      (),
      .chunk_last_o       (),
      .chunk_emit_match_o (),
      .chunk_emit_unmatched_o(),
      .chunk_segment_row_o(),
      .chunk_probe_rows_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Memory: 64-byte lines, error lines for reads and writes
  // ---------------------------------------------------------------------------

  bit [511:0] mem[longint unsigned];
  bit [1:0] rd_fail[longint unsigned];
  bit [1:0] wr_fail[longint unsigned];
  int unsigned mem_latency_max = 40;

  function automatic bit [511:0] line_read(longint unsigned line);
    return mem.exists(line) ? mem[line] : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // RdCmd responder: in order, random latency and gaps, error report before
  // or after the data
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    bit [RdTagW-1:0] tag;
    longint unsigned due;
  } rd_job_t;

  rd_job_t rd_q[$];
  int unsigned rd_beat = 0;
  bit rd_report_pending = 1'b0;
  bit force_rd_err = 1'b0;
  bit force_wr_err = 1'b0;
  axi_err_t rd_report;
  int unsigned rd_report_delay = 0;
  longint unsigned rd_reqs = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_q.delete();
      rd_beat = 0;
    end else begin
      rd_req_ready <= ($urandom_range(0, 99) < 70);
      if (rd_req_valid && rd_req_ready) begin
        rd_job_t j;
        if (rd_req.addr[5:0] != 0) fail("RdCmd request not 64-byte aligned");
        j.addr  = rd_req.addr;
        j.beats = rd_req.len + 1;
        j.tag   = rd_req.tag;
        j.due   = cycle + $urandom_range(3, mem_latency_max);
        rd_q.push_back(j);
        rd_reqs++;
      end

      // Error report of a failed request, at a random point
      rd_err_valid <= 1'b0;
      if (force_rd_err && !rd_report_pending) begin
        // Job client read error from the fake qae_axi
        force_rd_err = 1'b0;
        rd_err_valid <= 1'b1;
        rd_err_client <= RdClientW'(RdPagedec);
        rd_err.addr <= 48'h1234_5678_9AC0;
        rd_err.resp <= 2'b11;
        rd_err.tag <= 8'h5;
      end else if (rd_report_pending) begin
        if (rd_report_delay == 0) begin
          rd_err_valid <= 1'b1;
          rd_err_client <= RdClientW'(RdCmd);
          rd_err <= rd_report;
          rd_report_pending = 1'b0;
        end else begin
          rd_report_delay--;
        end
      end

      rd_data_valid <= 1'b0;
      if (rd_q.size() > 0 && cycle >= rd_q[0].due && $urandom_range(0, 99) < 80) begin
        longint unsigned line;
        bit bad;
        line = (rd_q[0].addr >> 6) + rd_beat;
        bad  = 1'b0;
        for (int b = rd_q[0].beats - 1; b >= 0; b--) begin
          if (rd_fail.exists((rd_q[0].addr >> 6) + b)) begin
            bad = 1'b1;
            rd_report.resp = rd_fail[(rd_q[0].addr>>6)+b];
          end
        end
        if (bad && rd_beat == 0) begin
          rd_report_pending = 1'b1;
          rd_report.addr = rd_q[0].addr;
          rd_report.tag = rd_q[0].tag;
          rd_report_delay = $urandom_range(0, 8);
        end
        rd_data_valid <= 1'b1;
        rd_data.data  <= line_read(line);
        rd_data.tag   <= rd_q[0].tag;
        rd_data.err   <= rd_fail.exists(line);
        rd_data.last  <= (rd_beat + 1 == rd_q[0].beats);
        rd_beat++;
        if (rd_beat == rd_q[0].beats) begin
          rd_beat = 0;
          void'(rd_q.pop_front());
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rd_data_valid && !rd_data_ready) fail("RdCmd data ready low");
  end

  // ---------------------------------------------------------------------------
  // WrCmd responder: one beat per request, B after a random latency, idle
  // low from acceptance to B, error report up to two cycles after idle rises
  // ---------------------------------------------------------------------------

  bit wr_have_req = 1'b0;
  bit wr_have_data = 1'b0;
  wr_req_t wr_req_held;
  wr_data_t wr_data_held;
  int wr_outstanding = 0;
  longint unsigned wr_b_due = 0;
  bit wr_b_pending = 1'b0;
  bit [1:0] wr_b_resp;
  longint unsigned wr_b_addr;
  int wr_err_delay = -1;
  int unsigned cpl_writes = 0;
  bit wrout_busy_model;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_have_req = 1'b0;
      wr_have_data = 1'b0;
      wr_outstanding = 0;
      wr_b_pending = 1'b0;
      wr_err_delay = -1;
    end else begin
      wr_req_ready  <= ($urandom_range(0, 99) < 60);
      wr_data_ready <= ($urandom_range(0, 99) < 60);
      if (wr_req_valid && wr_req_ready) begin
        if (wr_have_req) fail("second WrCmd request before the first completed");
        wr_have_req = 1'b1;
        wr_req_held = wr_req;
        wr_outstanding = 1;
        if (wr_req.len != 0) fail("completion write longer than one beat");
        if (wrout_busy_model) fail("completion write while WrOut writes are outstanding");
      end
      if (wr_data_valid && wr_data_ready) begin
        if (wr_have_data) fail("second WrCmd data beat");
        wr_have_data   = 1'b1;
        wr_data_held   = wr_data;
        wr_outstanding = 1;
        if (!wr_data.last || wr_data.strb != '1) fail("completion beat not full");
      end
      if (wr_have_req && wr_have_data && !wr_b_pending) begin
        wr_b_pending = 1'b1;
        wr_b_due = cycle + $urandom_range(4, mem_latency_max);
      end
      wr_err_valid <= 1'b0;
      if (force_wr_err && wr_err_delay != 0) begin
        force_wr_err = 1'b0;
        wr_err_valid  <= 1'b1;
        wr_err_client <= WrClientW'(WrOut);
        wr_err.addr   <= 48'h0000_7777_0040;
        wr_err.resp   <= 2'b10;
      end else if (wr_err_delay == 0) begin
        wr_err_valid <= 1'b1;
        wr_err_client <= WrClientW'(WrCmd);
        wr_err.addr <= wr_b_addr;
        wr_err.resp <= wr_b_resp;
        wr_err.tag <= '0;
        wr_err_delay = -1;
      end else if (wr_err_delay > 0) begin
        wr_err_delay--;
      end
      if (wr_b_pending && cycle >= wr_b_due) begin
        longint unsigned line;
        line = wr_req_held.addr >> 6;
        if (wr_fail.exists(line)) begin
          wr_b_resp = wr_fail[line];
          wr_b_addr = wr_req_held.addr;
          wr_err_delay = $urandom_range(0, 2);
        end else begin
          mem[line] = wr_data_held.data;
        end
        cpl_writes++;
        wr_b_pending = 1'b0;
        wr_have_req = 1'b0;
        wr_have_data = 1'b0;
        wr_outstanding = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fake data path. The scenario of a phase comes from the bytes field of the
  // table's first key column.
  // ---------------------------------------------------------------------------

  localparam bit [31:0] ScPdErr = 32'h1;
  localparam bit [31:0] ScFull = 32'h2;
  localparam bit [31:0] ScOutErr = 32'h4;
  localparam bit [31:0] ScNull = 32'h8;
  localparam bit [31:0] ScSlow = 32'h100;
  localparam bit [31:0] ScRdErr = 32'h200;
  localparam bit [31:0] ScWrErr = 32'h400;
  localparam bit [31:0] ScDrain = 32'h800;
  localparam row_id_t FullRow = 32'd77;

  int pd_left = 0;
  bit pd_busy = 1'b0;
  bit pd_stuck = 1'b0;
  bit [31:0] pd_code = 0;
  int pd_total = 0;
  int pd_emitted = 0;
  int pd_slow = 0;
  int hash_clear_left = 0;
  bit hash_busy = 1'b0;
  phase_e hash_cur;
  int hash_wait = 0;
  bit hash_pd_seen = 1'b0;
  bit [31:0] build_code = 0;
  int build_rows_seen = 0;
  int eos_due[$];
  phase_e eos_phase[$];
  bit [31:0] eos_code[$];
  int out_busy_left = 0;
  int flush_idle_left = 0;
  int probe_rows_phase = 0;
  bit flush_seen = 1'b0;
  int phase_starts = 0;

  // Expected hash configuration of the running job, set by the test
  hash_cfg_t exp_hash_cfg_probe;
  hash_cfg_t exp_hash_cfg_build;
  bit check_cfg = 1'b0;
  bit expect_no_probe = 1'b0;
  int exp_payload_slot = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      pd_busy = 1'b0;
      pd_done <= 1'b0;
      pd_err <= 1'b0;
      pd_rows <= '0;
      hash_ready <= 1'b1;
      hash_done <= 1'b0;
      hash_busy = 1'b0;
      out_done <= 1'b0;
      out_err  <= 1'b0;
      out_rows <= '0;
      eos_due.delete();
      eos_phase.delete();
      eos_code.delete();
    end else begin
      pd_done   <= 1'b0;
      pd_rows   <= '0;
      hash_done <= 1'b0;
      out_done  <= 1'b0;

      if (flush) begin
        // Flush: every unit drops its work, outstanding transfers drain later
        if (!flush_seen) flush_idle_left = $urandom_range(0, 30);
        flush_seen = 1'b1;
        pd_busy = 1'b0;
        pd_stuck = 1'b0;
        pd_err <= 1'b0;
        hash_busy = 1'b0;
        hash_clear_left = 0;
        hash_ready <= 1'b1;
        eos_due.delete();
        eos_phase.delete();
        eos_code.delete();
        if (pd_start || hash_start) fail("unit started during flush");
      end else begin
        flush_seen = 1'b0;
      end
      if (flush_idle_left > 0) flush_idle_left--;

      // Hash clear
      if (hash_clear) begin
        hash_clear_left = 60;
        hash_ready <= 1'b0;
        hash_full <= 1'b0;
        hash_build_rows <= '0;
        hash_build_null <= 1'b0;
      end else if (hash_clear_left > 0) begin
        hash_clear_left--;
        if (hash_clear_left == 0) hash_ready <= 1'b1;
      end

      // Pagedec
      if (pd_start) begin
        if (!hash_ready || hash_clear_left != 0) fail("pagedec started before the table was clear");
        if (pd_busy) fail("pagedec started while busy");
        pd_busy  = 1'b1;
        pd_stuck = 1'b0;
        pd_err <= 1'b0;
        pd_left = pd_cfg.rows;
        pd_total = pd_cfg.rows;
        pd_emitted = 0;
        pd_code = pd_cfg.col[0].bytes;
        pd_slow = (pd_code & ScSlow) ? 3000 : 0;
        phase_starts++;
      end else if (pd_busy && !pd_stuck) begin
        if (pd_slow > 0) begin
          pd_slow--;
        end else if (pd_left > 0) begin
          int n;
          n = $urandom_range(0, 4);
          if (n > pd_left) n = pd_left;
          pd_rows <= 3'(n);
          pd_left -= n;
          pd_emitted += n;
          if ((pd_code & ScPdErr) && pd_emitted * 2 >= pd_total) begin
            pd_err <= 1'b1;
            pd_err_detail <= {
              16'hABCD, 16'd0, 16'(pd_code >> 16), 12'hFFF, 4'((pd_code >> 4) & 4'hF)
            };
            pd_stuck = 1'b1;
          end
          if ((pd_code & ScRdErr) && pd_emitted * 2 >= pd_total && !rd_err_valid) begin
            // Job client read error, reported straight from the fake qae_axi
            force_rd_err = 1'b1;
          end
        end else begin
          pd_done <= 1'b1;
          pd_busy = 1'b0;
          hash_pd_seen = 1'b1;
        end
      end

      // Hash phases
      if (hash_start) begin
        if (hash_busy) fail("hash started while busy");
        hash_busy = 1'b1;
        hash_cur  = hash_phase;
        hash_wait = 3;
        if (!pd_start && hash_phase != PhaseScan) fail("build or probe started without pagedec");
        if (hash_phase == PhaseBuild) begin
          hash_pd_seen = 1'b0;
          build_code = pd_cfg.col[0].bytes;
          build_rows_seen = pd_cfg.rows;
          if (check_cfg && hash_cfg != exp_hash_cfg_build) fail("hash configuration of build");
          if (check_cfg && kn_cfg.payload_en != (exp_payload_slot >= 0))
            fail("keynorm payload_en of build");
          if (check_cfg && exp_payload_slot >= 0 && pd_cfg.num_cols != exp_payload_slot + 1)
            fail("build column count");
        end else if (hash_phase == PhaseProbe) begin
          hash_pd_seen = 1'b0;
          probe_rows_phase = pd_cfg.rows;
          if (expect_no_probe) fail("probe phase after a null build key under NOT IN");
          if (check_cfg && hash_cfg != exp_hash_cfg_probe) fail("hash configuration of probe");
          if (kn_cfg.payload_en) fail("payload enabled on the probe side");
        end else begin
          hash_wait = 20;
        end
        out_busy_left = 1000000;
      end else if (hash_busy) begin
        if (hash_cur == PhaseScan || hash_pd_seen) begin
          if (hash_wait > 0) begin
            hash_wait--;
          end else begin
            hash_done <= 1'b1;
            hash_busy = 1'b0;
            if (hash_cur == PhaseBuild) begin
              hash_build_null <= (build_code & ScNull) != 0;
              hash_build_rows <= (build_code & ScNull) ? build_rows_seen - 1 : build_rows_seen;
              if (build_code & ScFull) begin
                hash_full <= 1'b1;
                hash_full_row <= FullRow;
              end
            end
            eos_due.push_back(4);
            eos_phase.push_back(hash_cur);
            eos_code.push_back(pd_code);
          end
        end
      end

      // Out: a done pulse a few cycles after each phase's eos, writes
      // outstanding for a while after it
      foreach (eos_due[i]) eos_due[i]--;
      if (eos_due.size() > 0 && eos_due[0] <= 0) begin
        phase_e ph;
        bit [31:0] code;
        void'(eos_due.pop_front());
        ph   = eos_phase.pop_front();
        code = eos_code.pop_front();
        out_done <= 1'b1;
        if (ph == PhaseProbe) out_rows <= out_rows + 64'(probe_rows_phase);
        if (ph == PhaseScan) out_rows <= out_rows + 64'd3;
        out_busy_left = (ph == PhaseProbe && (code & ScDrain)) ? 3000 : 12;
        if (ph == PhaseProbe && (code & ScOutErr)) out_err <= 1'b1;
        if (ph == PhaseProbe && (code & ScWrErr)) force_wr_err = 1'b1;
      end else if (out_busy_left > 0 && out_busy_left < 1000000) begin
        out_busy_left--;
      end
      if (flush) out_busy_left = 0;

      if (out_start) begin
        out_rows <= '0;
        out_err  <= 1'b0;
      end
    end
  end


  // Idle signals and byte counters of the fake qae_axi
  always_comb begin
    rd_idle = '1;
    wr_idle = '1;
    rd_idle[RdPagedec] = !pd_busy && (flush_idle_left == 0);
    wr_idle[WrOut] = (out_busy_left == 0) && (flush_idle_left == 0);
    wr_idle[WrCmd] = (wr_outstanding == 0);
  end
  assign wrout_busy_model = !wr_idle[WrOut];

  // Both counters start from bytes_base, which a test sets near a carry
  longint unsigned bytes_base = 0;

  always @(posedge clk) begin
    if (!rst_n || cnt_clear) begin
      bytes_rd <= bytes_base;
      bytes_wr <= bytes_base;
    end else begin
      bytes_rd <= bytes_rd + 64'(pd_rows) * 8;
      if (out_done) bytes_wr <= bytes_base + out_rows * 8;
    end
  end

  // Protocol checks of the flush sequence
  int abort_pulses = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_abort) begin
        abort_pulses++;
        if (!flush) fail("axi_abort outside a flush");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite master
  // ---------------------------------------------------------------------------

  task automatic axil_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    int aw_delay;
    int w_delay;
    bit aw_done;
    bit w_done;
    aw_delay = $urandom_range(0, 3);
    w_delay  = $urandom_range(0, 3);
    aw_done  = 1'b0;
    w_done   = 1'b0;
    while (!aw_done || !w_done) begin
      if (!aw_done && aw_delay == 0) begin
        awvalid <= 1'b1;
        awaddr  <= addr;
      end
      if (!w_done && w_delay == 0) begin
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
      end
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
    end
    bready <= 1'b1;
    do @(posedge clk); while (!(bvalid && bready));
    if (bresp != AxiRespOkay) fail("write response not OKAY");
    bready <= 1'b0;
  endtask

  task automatic axil_read(bit [11:0] addr, output bit [31:0] data);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!(arvalid && arready));
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!(rvalid && rready));
    data = rdata;
    if (rresp != AxiRespOkay) fail("read response not OKAY");
    rready <= 1'b0;
  endtask

  task automatic expect_reg(bit [11:0] addr, bit [31:0] value, string what);
    bit [31:0] got;
    axil_read(addr, got);
    if (got !== value) begin
      $display("  %s: register 0x%03h read 0x%08h, expected 0x%08h", what, addr, got, value);
      fail(what);
    end
  endtask

  function automatic bit [11:0] qreg(int q, bit [6:0] off);
    return 12'(RegQueueBase + q * QueueStride + off);
  endfunction

  // ---------------------------------------------------------------------------
  // Firmware model
  // ---------------------------------------------------------------------------

  localparam longint unsigned RingArea = 64'h0000_1000_0000;
  localparam longint unsigned RingStride = 64'h0000_0010_0000;
  localparam longint unsigned CplArea = 64'h0000_2000_0000;
  localparam longint unsigned TableArea = 64'h0000_3000_0000;
  localparam longint unsigned OutArea = 64'h0000_4000_0000;

  int ring_log2 = 4;
  int cpl_log2 = 6;
  int unsigned tail_sw[NumQueues];
  int unsigned cpl_head_sw = 0;
  int unsigned next_table = 0;

  typedef struct {
    int q;
    int idx;
    bit [31:0] tag;
    bit [7:0] status;
    bit [63:0] detail;
    bit check_counters;
    longint unsigned rows_in;
    longint unsigned rows_out;
  } exp_cpl_t;

  cpl_rec_t got_cpl[$];

  task automatic fw_init(int cpl_size_log2 = 6);
    cpl_log2 = cpl_size_log2;
    axil_write(RegCtrl, 0);
    axil_write(RegCplBaseLo, 32'(CplArea));
    axil_write(RegCplBaseHi, 32'(CplArea >> 32));
    axil_write(RegCplSize, 32'(cpl_log2));
    axil_write(RegIrqEnable, 32'h3);
    cpl_head_sw = 0;
    for (int q = 0; q < NumQueues; q++) begin
      axil_write(qreg(q, QRegCtrl), 0);
      axil_write(qreg(q, QRegBaseLo), 32'(RingArea + q * RingStride));
      axil_write(qreg(q, QRegBaseHi), 32'((RingArea + q * RingStride) >> 32));
      axil_write(qreg(q, QRegSize), 32'(ring_log2));
      axil_write(qreg(q, QRegWeight), 1);
      axil_write(qreg(q, QRegCtrl), 1);
      tail_sw[q] = 0;
    end
  endtask

  // Table descriptor with two columns: u64 key and u32 payload
  function automatic longint unsigned make_table(int rows, bit [31:0] code, int cols = 2,
                                                 bit misalign = 0, bit bad_rows = 0,
                                                 col_type_e key_type = TypeU64);
    table_desc_t t;
    longint unsigned addr;
    t = '0;
    t.rows = rows;
    t.num_cols = 4'(cols);
    for (int c = 0; c < cols; c++) begin
      t.col[c].addr = 48'(TableArea + 64'h100000 + c * 64'h1000);
      t.col[c].col_type = (c == 0) ? 4'(key_type) : 4'(TypeU32);
      t.col[c].width_m1 = 4'd0;
      t.col[c].nullable = 1'b1;
      t.col[c].bytes = (c == 0) ? code : 32'd4096;
      t.col[c].rows = rows;
    end
    if (misalign && cols > 1) t.col[1].addr[3] = 1'b1;
    if (bad_rows && cols > 1) t.col[1].rows = rows + 1;
    addr = TableArea + 256 * next_table;
    next_table++;
    for (int b = 0; b < 4; b++) mem[(addr>>6)+b] = t[512*b+:512];
    return addr;
  endfunction

  function automatic job_desc_t make_desc(opcode_e op, bit [31:0] tag, longint unsigned build,
                                          longint unsigned probe, bit payload = 1'b1);
    job_desc_t d;
    d = '0;
    d.opcode = 4'(op);
    d.fmt = (op inside {OpJoinSemi, OpJoinAnti, OpJoinNotIn}) ? 2'd0 : 2'(payload);
    d.tag = tag;
    d.build_table = 48'(build);
    d.probe_table = 48'(probe);
    d.out_base = 48'(OutArea);
    d.out_lines = 32'd1024;
    d.key_type[0] = 4'(TypeU64);
    d.build_key_col[0] = 4'd0;
    d.probe_key_col[0] = 4'd0;
    d.payload_en = payload;
    d.payload_col = 4'd1;
    return d;
  endfunction

  task automatic fw_submit(int q, job_desc_t d, output int idx, input bit ring_doorbell = 1'b1);
    longint unsigned addr;
    idx = tail_sw[q];
    addr = RingArea + q * RingStride + 64 * tail_sw[q];
    mem[addr>>6] = d;
    tail_sw[q] = (tail_sw[q] + 1) % (1 << ring_log2);
    if (ring_doorbell) axil_write(qreg(q, QRegTail), tail_sw[q]);
  endtask

  // Collects completions until n more have arrived
  task automatic fw_collect(int n, int max_wait = 300000);
    bit [31:0] tail;
    int got;
    longint unsigned start;
    got   = 0;
    start = cycle;
    while (got < n) begin
      axil_read(RegCplTail, tail);
      while (cpl_head_sw != tail) begin
        cpl_rec_t r;
        r = mem[(CplArea>>6)+cpl_head_sw];
        got_cpl.push_back(r);
        got++;
        cpl_head_sw = (cpl_head_sw + 1) % (1 << cpl_log2);
        axil_write(RegCplHead, cpl_head_sw);
      end
      if (cycle - start > max_wait) fail("completions did not arrive");
      repeat ($urandom_range(5, 40)) @(posedge clk);
    end
  endtask

  task automatic check_cpl(cpl_rec_t r, exp_cpl_t e, string what);
    if (r.queue_id != 3'(e.q) || r.ring_index != 16'(e.idx) || r.tag != e.tag
        || r.status != e.status || r.err_detail != e.detail) begin
      $display("  %s: got q%0d idx %0d tag %h status %0d detail %h", what, r.queue_id,
               r.ring_index, r.tag, r.status, r.err_detail);
      $display("  %s: exp q%0d idx %0d tag %h status %0d detail %h", what, e.q, e.idx, e.tag,
               e.status, e.detail);
      fail(what);
    end
    if (r.rsvd0 != 0 || r.rsvd4 != 0 || r.rsvd7 != 0 || r.parts_spilled != 0)
      fail({what, ": reserved fields"});
    if (e.check_counters) begin
      if (r.rows_in != e.rows_in || r.rows_out != e.rows_out
          || r.bytes_read != e.rows_in * 8 || r.bytes_written != e.rows_out * 8) begin
        $display("  %s: rows in %0d out %0d bytes %0d %0d, exp rows in %0d out %0d", what,
                 r.rows_in, r.rows_out, r.bytes_read, r.bytes_written, e.rows_in, e.rows_out);
        fail({what, ": counters"});
      end
    end
  endtask

  function automatic exp_cpl_t ok_job(int q, int idx, bit [31:0] tag, int build_rows,
                                      int probe_rows, opcode_e op = OpJoinInner);
    exp_cpl_t e;
    e.q = q;
    e.idx = idx;
    e.tag = tag;
    e.status = ErrNone;
    e.detail = '0;
    e.check_counters = 1'b1;
    e.rows_in = build_rows + probe_rows;
    e.rows_out = probe_rows + ((op inside {OpJoinRightOuter, OpJoinFullOuter}) ? 3 : 0);
    return e;
  endfunction

  function automatic exp_cpl_t err_job(int q, int idx, bit [31:0] tag, err_code_e code,
                                       bit [63:0] detail);
    exp_cpl_t e;
    e.q = q;
    e.idx = idx;
    e.tag = tag;
    e.status = code;
    e.detail = detail;
    e.check_counters = 1'b0;
    return e;
  endfunction

  task automatic enable_engine();
    axil_write(RegCtrl, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Reset values and access rules of the registers
  task automatic test_regs();
    bit [31:0] v;
    expect_reg(RegId, EngineId, "ID");
    expect_reg(RegConfig, {EngineVersion, 4'(NumQueues - 1), 3'd0, Reduced, 3'd0, 5'(EntryIdxW)},
               "CONFIG");
    expect_reg(RegCtrl, 0, "CTRL reset");
    expect_reg(RegStatus, 0, "STATUS reset");
    expect_reg(RegIrqStatus, 0, "IRQ_STATUS reset");
    expect_reg(RegCplSize, 0, "CPL_SIZE reset");
    for (int q = 0; q < NumQueues; q++) begin
      expect_reg(qreg(q, QRegWeight), 1, "WEIGHT reset");
      expect_reg(qreg(q, QRegHead), 0, "HEAD reset");
      expect_reg(qreg(q, QRegStatus), 0, "QSTATUS reset");
    end

    // Base registers keep bits [5:0] at zero and [47:32] in BASE_HI
    axil_write(qreg(3, QRegBaseLo), 32'hFFFF_FFFF);
    expect_reg(qreg(3, QRegBaseLo), 32'hFFFF_FFC0, "BASE_LO low bits");
    axil_write(qreg(3, QRegBaseHi), 32'hFFFF_FFFF);
    expect_reg(qreg(3, QRegBaseHi), 32'h0000_FFFF, "BASE_HI width");

    // SIZE from 1 to 16 only, TAIL modulo the size
    axil_write(qreg(3, QRegSize), 0);
    expect_reg(qreg(3, QRegSize), 0, "SIZE zero ignored");
    axil_write(qreg(3, QRegSize), 3);
    expect_reg(qreg(3, QRegSize), 3, "SIZE");
    axil_write(qreg(3, QRegSize), 17);
    expect_reg(qreg(3, QRegSize), 3, "SIZE 17 ignored");
    axil_write(qreg(3, QRegTail), 13);
    expect_reg(qreg(3, QRegTail), 5, "TAIL modulo");
    axil_write(qreg(3, QRegSize), 16);
    expect_reg(qreg(3, QRegTail), 0, "SIZE write clears TAIL");
    axil_write(qreg(3, QRegTail), 32'h0001_FFFF);
    expect_reg(qreg(3, QRegTail), 32'h0000_FFFF, "TAIL 16 bits");

    // Partial strobes are ignored
    axil_write(qreg(2, QRegWeight), 7, 4'b0111);
    expect_reg(qreg(2, QRegWeight), 1, "partial strobe ignored");
    axil_write(qreg(2, QRegWeight), 32'h1FF);
    expect_reg(qreg(2, QRegWeight), 32'hFF, "WEIGHT width");

    // Read-only registers, unmapped addresses, bits [1:0] of the address
    axil_write(qreg(2, QRegHead), 5);
    expect_reg(qreg(2, QRegHead), 0, "HEAD read-only");
    axil_write(RegId, 0);
    expect_reg(RegId, EngineId, "ID read-only");
    expect_reg(12'h018, 0, "unmapped global");
    expect_reg(12'h500, 0, "unmapped above queues");
    expect_reg(qreg(1, 7'h2C), 0, "unmapped queue offset");
    expect_reg(12'h003, EngineId, "address bits [1:0] ignored");

    // Ring changes only while the queue is disabled
    axil_write(qreg(4, QRegSize), 2);
    axil_write(qreg(4, QRegCtrl), 1);
    axil_write(qreg(4, QRegSize), 5);
    expect_reg(qreg(4, QRegSize), 2, "SIZE ignored while enabled");
    axil_write(qreg(4, QRegBaseLo), 32'h40);
    expect_reg(qreg(4, QRegBaseLo), 0, "BASE ignored while enabled");
    expect_reg(qreg(4, QRegCtrl), 1, "CTRL enable");
    expect_reg(qreg(4, QRegStatus), 32'h4, "QSTATUS enabled");
    axil_write(qreg(4, QRegCtrl), 32'h7);
    expect_reg(qreg(4, QRegCtrl), 1, "CTRL abort and clear read as zero");

    // Completion ring changes only while the engine is disabled
    axil_write(RegCplSize, 4);
    axil_write(RegCplHead, 21);
    expect_reg(RegCplHead, 5, "CPL_HEAD modulo");
    axil_write(RegCtrl, 1);
    axil_write(RegCplSize, 6);
    expect_reg(RegCplSize, 4, "CPL_SIZE ignored while enabled");
    expect_reg(RegStatus, 32'h20, "STATUS enable");
    axil_write(RegCtrl, 0);
    axil_write(RegCplSize, 6);
    expect_reg(RegCplSize, 6, "CPL_SIZE");
    expect_reg(RegCplHead, 0, "CPL_SIZE clears CPL_HEAD");

    // Interrupt follows CPL_TAIL != CPL_HEAD
    axil_write(RegIrqEnable, 1);
    axil_write(RegCplHead, 3);
    repeat (3) @(posedge clk);
    if (!irq) fail("irq with TAIL != HEAD");
    expect_reg(RegIrqStatus, 1, "IRQ_STATUS completion");
    axil_write(RegIrqEnable, 0);
    repeat (3) @(posedge clk);
    if (irq) fail("irq while disabled");
    axil_write(RegCplHead, 0);
    expect_reg(RegIrqStatus, 0, "IRQ_STATUS clear");

    // A read and a write accepted in one cycle: the read sees the old value
    axil_write(qreg(6, QRegWeight), 9);
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= qreg(6, QRegWeight);
    wvalid  <= 1'b1;
    wdata   <= 32'd33;
    wstrb   <= 4'hF;
    arvalid <= 1'b1;
    araddr  <= qreg(6, QRegWeight);
    @(posedge clk);
    while (!(awready && wready && arready)) @(posedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b1;
    bready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    if (rdata != 32'd9) fail("read in the cycle of a write did not return the old value");
    rready <= 1'b0;
    while (!bvalid) @(posedge clk);
    @(posedge clk);
    bready <= 1'b0;
    expect_reg(qreg(6, QRegWeight), 33, "write after the simultaneous read");
  endtask

  // Weighted round robin across eight busy queues
  task automatic test_wrr();
    int weight[NumQueues] = '{1, 2, 3, 1, 4, 2, 1, 3};
    int jobs[NumQueues] = '{5, 4, 9, 3, 8, 2, 4, 7};
    int left[NumQueues];
    int idx_exp[NumQueues];
    exp_cpl_t expq[$];
    int total;
    int idx;
    longint unsigned t;
    ring_log2 = 4;
    fw_init();
    total = 0;
    for (int q = 0; q < NumQueues; q++) begin
      axil_write(qreg(q, QRegWeight), weight[q]);
      for (int j = 0; j < jobs[q]; j++) begin
        int rows_b;
        int rows_p;
        rows_b = $urandom_range(0, 40);
        rows_p = $urandom_range(0, 40);
        t = make_table(rows_b, 0);
        fw_submit(q, make_desc(OpJoinInner, {8'(q), 24'(j)}, t, make_table(rows_p, 0)), idx);
      end
      left[q] = jobs[q];
      idx_exp[q] = 0;
      total += jobs[q];
    end

    // Rounds: each queue in index order takes up to its weight
    while (expq.size() < total) begin
      for (int q = 0; q < NumQueues; q++) begin
        for (int k = 0; k < weight[q] && left[q] > 0; k++) begin
          expq.push_back(ok_job(q, idx_exp[q], {8'(q), 24'(idx_exp[q])}, 0, 0));
          left[q]--;
          idx_exp[q]++;
        end
      end
    end

    enable_engine();
    fw_collect(total);
    for (int i = 0; i < total; i++) begin
      expq[i].check_counters = 1'b0;
      check_cpl(got_cpl[i], expq[i], $sformatf("WRR completion %0d", i));
      if (got_cpl[i].rows_in != got_cpl[i].bytes_read / 8) fail("rows_in and bytes_read disagree");
    end
    for (int q = 0; q < NumQueues; q++) begin
      expect_reg(qreg(q, QRegHead), jobs[q] % (1 << ring_log2), "HEAD after WRR");
      expect_reg(qreg(q, QRegStatus), 32'h4, "QSTATUS after WRR");
    end
  endtask

  // Counters, join types, hash and keynorm configuration
  function automatic hash_cfg_t exp_cfg(opcode_e op, bit probe, bit build_empty, int cap);
    hash_cfg_t c;
    c = '0;
    c.capacity = (cap == 0) ? (EntryIdxW + 1)'(TableEntries) : (EntryIdxW + 1)'(cap);
    case (op)
      OpJoinInner: c.emit_match = 1;
      OpJoinLeftOuter: begin
        c.emit_match = 1;
        c.emit_unmatched_probe = 1;
        c.keep_null_probe = 1;
      end
      OpJoinRightOuter: begin
        c.emit_match = 1;
        c.set_match_bits = 1;
        c.emit_null_build = 1;
        c.scan_unmatched_only = 1;
      end
      OpJoinFullOuter: begin
        c.emit_match = 1;
        c.emit_unmatched_probe = 1;
        c.keep_null_probe = 1;
        c.set_match_bits = 1;
        c.emit_null_build = 1;
        c.scan_unmatched_only = 1;
      end
      OpJoinSemi: c.first_match_only = 1;
      OpJoinAnti: begin
        c.emit_unmatched_probe = 1;
        c.keep_null_probe = 1;
      end
      OpJoinNotIn: begin
        c.emit_unmatched_probe = 1;
        c.keep_null_probe = probe && build_empty;
      end
      default: ;
    endcase
    return c;
  endfunction

  task automatic run_one(int q, job_desc_t d, exp_cpl_t e, string what);
    int idx;
    fw_submit(q, d, idx);
    e.idx = idx;
    fw_collect(1);
    check_cpl(got_cpl[$], e, what);
  endtask

  task automatic test_jobs();
    opcode_e ops[7] = '{
        OpJoinInner,
        OpJoinLeftOuter,
        OpJoinRightOuter,
        OpJoinFullOuter,
        OpJoinSemi,
        OpJoinAnti,
        OpJoinNotIn
    };
    fw_init();
    enable_engine();
    check_cfg = 1'b1;
    foreach (ops[i]) begin
      job_desc_t d;
      int rb;
      int rp;
      rb = $urandom_range(1, 50);
      rp = $urandom_range(1, 50);
      d = make_desc(
          ops[i],
          32'h100 + i,
          make_table(
              rb, 0
          ),
          make_table(
              rp, 0
          ),
          !(ops[i] inside {OpJoinSemi, OpJoinAnti, OpJoinNotIn})
      );
      d.capacity = 16'(i * 100);
      exp_hash_cfg_build = exp_cfg(ops[i], 0, 0, i * 100);
      exp_hash_cfg_probe = exp_cfg(ops[i], 1, 0, i * 100);
      exp_payload_slot = d.payload_en ? 1 : -1;
      run_one(i % NumQueues, d, ok_job(i % NumQueues, 0, 32'h100 + i, rb, rp, ops[i]), $sformatf(
              "join type %0d", ops[i]));
      if (out_cfg.fmt != ((ops[i] inside {OpJoinSemi, OpJoinAnti, OpJoinNotIn}) ? FmtRowId : out_fmt_e'(d.fmt)))
        fail("output format");
      if (out_cfg.base != 48'(OutArea) || out_cfg.limit_bytes != 48'(1024 * 64))
        fail("output region");
    end

    // NOT IN with an empty build side keeps null probe keys
    begin
      job_desc_t d;
      int rp;
      rp = $urandom_range(1, 50);
      d = make_desc(OpJoinNotIn, 32'h200, make_table(0, 0), make_table(rp, 0), 0);
      exp_hash_cfg_build = exp_cfg(OpJoinNotIn, 0, 1, 0);
      exp_hash_cfg_probe = exp_cfg(OpJoinNotIn, 1, 1, 0);
      exp_payload_slot = -1;
      run_one(1, d, ok_job(1, 0, 32'h200, 0, rp), "NOT IN empty build");
    end

    // NOT IN with a null build key has no probe phase
    begin
      job_desc_t d;
      exp_cpl_t e;
      int rb;
      rb = $urandom_range(2, 50);
      d = make_desc(OpJoinNotIn, 32'h201, make_table(rb, ScNull), make_table(33, 0), 0);
      exp_hash_cfg_build = exp_cfg(OpJoinNotIn, 0, 0, 0);
      expect_no_probe = 1'b1;
      e = ok_job(2, 0, 32'h201, rb, 0);
      run_one(2, d, e, "NOT IN null build");
      expect_no_probe = 1'b0;
    end
    check_cfg = 1'b0;

    // Per-queue status registers equal the completion
    begin
      cpl_rec_t r;
      bit [31:0] lo;
      bit [31:0] hi;
      r = got_cpl[$];
      axil_read(qreg(2, QRegRowsInLo), lo);
      axil_read(qreg(2, QRegRowsInHi), hi);
      if ({hi, lo} != r.rows_in) fail("ROWS_IN register");
      axil_read(qreg(2, QRegBytesRdLo), lo);
      if (lo != r.bytes_read[31:0]) fail("BYTES_RD register");
      expect_reg(qreg(2, QRegTag), 32'h201, "TAG register");
      expect_reg(qreg(2, QRegStatus), 32'h4, "QSTATUS after success");
    end
  endtask

  // Checks 1 to 6 with their code and detail
  task automatic reject_case(job_desc_t d, err_code_e code, bit [63:0] detail, string what);
    int q;
    int idx;
    bit [31:0] head_before;
    q = 5;
    axil_read(qreg(q, QRegHead), head_before);
    fw_submit(q, d, idx);
    fw_collect(1);
    check_cpl(got_cpl[$], err_job(q, idx, d.tag, code, detail), what);
    expect_reg(qreg(q, QRegHead), (head_before + 1) % (1 << ring_log2), {what, ": HEAD advanced"});
    expect_reg(qreg(q, QRegStatus), {16'd0, 8'(code), 8'h5}, {what, ": halted"});
    expect_reg(qreg(q, QRegErrLo), detail[31:0], {what, ": ERR_LO"});
    axil_write(qreg(q, QRegCtrl), 32'h5);
    expect_reg(qreg(q, QRegStatus), {16'd0, 8'(code), 8'h4}, {what, ": halt cleared"});
  endtask

  // The cases are queued and run from one loop, so the test program holds one
  // copy of reject_case instead of one per case.
  typedef struct {
    job_desc_t desc;
    err_code_e code;
    bit [63:0] detail;
    string     what;
  } reject_t;

  reject_t rejects[$];

  function automatic void add_reject(job_desc_t desc, err_code_e code, bit [63:0] detail,
                                     string what);
    rejects.push_back('{desc, code, detail, what});
  endfunction

  task automatic test_checks();
    job_desc_t d;
    longint unsigned b;
    longint unsigned p;
    fw_init();
    enable_engine();
    b = make_table(10, 0);
    p = make_table(10, 0);

    d = make_desc(OpJoinInner, 1, b, p);
    d.opcode = 4'd7;
    add_reject(d, ErrOpcode, 7, "check 1 opcode");
    d = make_desc(OpJoinInner, 2, b, p);
    d.fmt = 2'd2;
    add_reject(d, ErrOpcode, 64'h102, "check 1 fmt of a join");
    d = make_desc(OpJoinSemi, 3, b, p, 0);
    d.fmt = 2'd1;
    add_reject(d, ErrOpcode, 64'h101, "check 1 fmt of semi");
    d = make_desc(OpSort, 4, b, p);
    d.fmt = 2'd3;
    add_reject(d, ErrOpcode, 64'h103, "check 1 fmt of sort");
    d = make_desc(OpSort, 5, b, p);
    d.fmt = 2'd2;
    d.capacity = 16'd24;
    add_reject(d, ErrRegion, 0, "check 4 sort run size");
    d = make_desc(OpJoinInner, 6, b, p);
    d.pred_count = 3'd5;
    add_reject(d, ErrUnsupported, 7, "check 2 more than four predicates");
    d = make_desc(OpJoinInner, 7, b, p);
    d.topk = 32'd5;
    add_reject(d, ErrUnsupported, 7, "check 2 topk");
    d = make_desc(OpJoinInner, 8, b + 8, p + 8);
    add_reject(d, ErrAlign, 1, "check 3 build");
    d = make_desc(OpJoinInner, 9, b, p + 16);
    d.out_base[4] = 1'b1;
    add_reject(d, ErrAlign, 2, "check 3 probe");
    d = make_desc(OpJoinInner, 10, b, p);
    d.out_base[5] = 1'b1;
    d.scratch_base[0] = 1'b1;
    d.scratch_lines = 1;
    add_reject(d, ErrAlign, 3, "check 3 out");
    d = make_desc(OpJoinInner, 11, b, p);
    d.scratch_base[0] = 1'b1;
    d.scratch_lines = 1;
    add_reject(d, ErrAlign, 5, "check 3 scratch");
    d = make_desc(OpJoinInner, 11, b, p);
    d.pred_count = 3'd1;
    d.pred_addr[3] = 1'b1;
    add_reject(d, ErrAlign, 6, "check 3 predicate block");
    d = make_desc(OpJoinInner, 12, b, p);
    d.out_lines = 0;
    d.capacity = 16'hFFFF;
    add_reject(d, ErrRegion, 3, "check 4 out_lines");
    d = make_desc(OpJoinInner, 13, b, p);
    d.capacity = 16'(TableEntries + 1);
    add_reject(d, ErrRegion, 0, "check 4 capacity");
    d = make_desc(OpJoinInner, 14, b, p);
    d.key_cols_m1 = 2'd2;
    d.key_type[1] = 4'd8;
    d.key_type[2] = 4'd12;
    add_reject(d, ErrKey, 2, "check 5 key type");
    d = make_desc(OpJoinInner, 15, b, p);
    d.key_cols_m1 = 2'd2;
    d.key_type[1] = 4'(TypeBytes);
    d.key_width_m1[1] = 4'd7;
    d.key_type[2] = 4'(TypeU8);
    add_reject(d, ErrKey, 4, "check 5 key width");
    d = make_desc(OpJoinNotIn, 16, b, p, 0);
    d.key_cols_m1 = 2'd1;
    d.key_type[1] = 4'(TypeU8);
    add_reject(d, ErrNotIn, 0, "check 5 NOT IN");

    // Check 6, after the job started
    d = make_desc(OpJoinInner, 20, make_table(10, 0, 0), p);
    add_reject(d, ErrTableDesc, 15, "check 6 column count");
    d = make_desc(OpJoinInner, 21, b, p);
    d.payload_col = 4'd2;
    add_reject(d, ErrTableDesc, 2, "check 6 payload index");
    d = make_desc(OpJoinInner, 22, b, p);
    d.probe_key_col[0] = 4'd3;
    add_reject(d, ErrTableDesc, 256 + 3, "check 6 probe key index");
    d = make_desc(OpJoinInner, 23, make_table(10, 0, 2, 1), p);
    add_reject(d, ErrTableDesc, 1, "check 6 alignment");
    d = make_desc(OpJoinInner, 24, b, make_table(10, 0, 2, 0, 1));
    add_reject(d, ErrTableDesc, 256 + 1, "check 6 rows");
    d = make_desc(OpJoinInner, 25, b, make_table(10, 0, 2, 0, 0, TypeI64));
    add_reject(d, ErrKey, 256, "check 6 probe key type");
    d = make_desc(OpJoinInner, 26, make_table(10, 0, 2, 1, 1, TypeF64), p);
    add_reject(d, ErrTableDesc, 1, "check 6 order: alignment before rows and type");

    foreach (rejects[i]) begin
      reject_case(rejects[i].desc, rejects[i].code, rejects[i].detail, rejects[i].what);
    end
    rejects.delete();

    // A good job still runs afterwards
    d = make_desc(OpJoinInner, 30, b, p);
    run_one(5, d, ok_job(5, 0, 30, 10, 10), "good job after rejects");
  endtask

  // Misaligned columns in two beats of one table descriptor (columns 2 and 5),
  // where the detail must name the lowest. A wider table first runs a plain job.
  task automatic test_align_lowest();
    job_desc_t d;
    table_desc_t t;
    longint unsigned two_beats;
    longint unsigned good;
    fw_init();
    enable_engine();
    good = make_table(10, 0);
    d = make_desc(OpJoinInner, 39, make_table(10, 0, 4), good);
    run_one(5, d, ok_job(5, 0, 39, 10, 10), "four-column build table");

    two_beats = make_table(10, 0, 7);
    for (int b = 0; b < 4; b++) t[512*b+:512] = mem[(two_beats>>6)+b];
    t.col[2].addr[3] = 1'b1;
    t.col[5].addr[4] = 1'b1;
    for (int b = 0; b < 4; b++) mem[(two_beats>>6)+b] = t[512*b+:512];
    d = make_desc(OpJoinInner, 40, two_beats, good);
    reject_case(d, ErrTableDesc, 2, "build table misaligned in two beats");
    d = make_desc(OpJoinInner, 41, good, two_beats);
    reject_case(d, ErrTableDesc, 256 + 2, "probe table misaligned in two beats");

    d = make_desc(OpJoinInner, 42, good, good);
    run_one(5, d, ok_job(5, 0, 42, 10, 10), "good job after the rejects");
  endtask

  // Errors of a running job
  task automatic test_errors();
    job_desc_t d;
    longint unsigned p;
    fw_init();
    enable_engine();
    p = make_table(20, 0);

    // Page format error on the build side, slot 1 is the payload column
    d = make_desc(OpJoinInner, 40, make_table(20, ScPdErr | (1 << 4) | (32'h2A << 16)), p);
    run_one(0, d, err_job(0, 0, 40, ErrPageFormat, {16'd0, 32'h2A, 16'h0001}), "page error build");
    if (abort_pulses == 0) fail("no axi_abort in the flush");
    axil_write(qreg(0, QRegCtrl), 32'h5);

    // Page format error on the probe side, slot 0 is probe key column 0
    d = make_desc(OpJoinInner, 41, make_table(20, 0), make_table(20, ScPdErr | (32'h3 << 16)));
    run_one(0, d, err_job(0, 0, 41, ErrPageFormat, {16'd0, 32'h3, 16'h0100}), "page error probe");
    axil_write(qreg(0, QRegCtrl), 32'h5);

    // Table full at the end of the build
    d = make_desc(OpJoinInner, 42, make_table(20, ScFull), p);
    run_one(1, d, err_job(1, 0, 42, ErrTableFull, 64'(FullRow)), "table full");

    // Output overflow lets the job finish
    d = make_desc(OpJoinInner, 43, make_table(20, 0), make_table(25, ScOutErr));
    begin
      exp_cpl_t e;
      e = ok_job(2, 0, 43, 20, 25);
      e.status = ErrOutOverflow;
      run_one(2, d, e, "output overflow");
    end

    // Read error of a job client
    d = make_desc(OpJoinInner, 44, make_table(20, ScRdErr), p);
    run_one(3, d, err_job(3, 0, 44, ErrReadResp, {14'd0, 2'b11, 48'h1234_5678_9AC0}), "read error");

    // Write error of WrOut
    d = make_desc(OpJoinInner, 45, make_table(20, 0), make_table(20, ScWrErr));
    run_one(4, d, err_job(4, 0, 45, ErrWriteResp, {14'd0, 2'b10, 48'h0000_7777_0040}),
            "write error");

    // Read error on a table descriptor
    begin
      longint unsigned t;
      t = make_table(20, 0);
      rd_fail[(t>>6)+2] = 2'b11;
      d = make_desc(OpJoinInner, 46, t, p);
      run_one(6, d, err_job(6, 0, 46, ErrReadResp, {14'd0, 2'b11, 48'(t)}), "table read error");
    end

    // Bad ring base: descriptor fetch error on queue 7 while queue 0 runs
    begin
      int idx;
      int idx0;
      int n;
      axil_write(qreg(0, QRegCtrl), 32'h5);
      rd_fail[(RingArea+7*RingStride)>>6] = 2'b10;
      fw_submit(7, make_desc(OpJoinInner, 47, make_table(5, 0), p), idx, 1'b0);
      fw_submit(7, make_desc(OpJoinInner, 48, make_table(5, 0), p), idx, 1'b1);
      idx0 = tail_sw[0];
      for (int j = 0; j < 3; j++)
      fw_submit(0, make_desc(OpJoinInner, 50 + j, make_table(5, 0), p), idx);
      fw_collect(4);
      n = 0;
      for (int i = 0; i < 4; i++) begin
        cpl_rec_t r;
        r = got_cpl[got_cpl.size()-4+i];
        if (r.queue_id == 7) begin
          check_cpl(r, err_job(7, 0, 0, ErrDescFetch, {14'd0, 2'b10, 48'(RingArea + 7 * RingStride)}
                    ), "fetch error");
        end else begin
          check_cpl(r, ok_job(0, idx0 + n, 50 + n, 5, 20), "other queue during a fetch error");
          n++;
        end
      end
      expect_reg(qreg(7, QRegHead), 1, "HEAD after a fetch error");
      expect_reg(qreg(7, QRegStatus), {16'd0, 8'(ErrDescFetch), 8'h5}, "queue 7 halted");
      axil_write(qreg(7, QRegCtrl), 32'h5);
      fw_collect(1);
      check_cpl(got_cpl[$], ok_job(7, 1, 48, 5, 20), "queue 7 after the clear");
    end
  endtask

  // Abort in every phase, and an abort of a queue without a job
  task automatic test_abort();
    job_desc_t d;
    int idx;
    fw_init();
    enable_engine();
    for (int when = 0; when < 4; when++) begin
      bit [31:0] st;
      int wait_cycles;
      string state;
      // 0: table reads, 1: build, 2: probe, 3: waiting for output writes
      d = make_desc(
          OpJoinInner,
          32'h60 + when,
          make_table(
              30, (when == 1) ? ScSlow : 0
          ),
          make_table(
              30, (when == 2) ? ScSlow : (when == 3) ? ScDrain : 0)
      );
      mem_latency_max = (when == 0) ? 400 : 40;
      fw_submit(3, d, idx);
      do axil_read(qreg(3, QRegStatus), st); while (!st[1]);
      wait_cycles = (when == 0) ? 0 : (when == 1) ? 600 : 1300;
      repeat (wait_cycles) @(posedge clk);
      axil_read(qreg(3, QRegStatus), st);
      if (!st[1]) fail($sformatf("job not running before abort %0d", when));
      expect_reg(RegStatus, 32'h27, "STATUS of a running job of queue 3");
      // White-box look at the sequencer, only to confirm the phase under test
      state = u_dut.u_seq.state_q.name();
      $display("  abort %0d in %s", when, state);
      case (when)
        0: if (!(state inside {"SeqInit", "SeqTblBuild", "SeqTblProbe"})) fail("abort 0 phase");
        1: if (state != "SeqBuild") fail("abort 1 phase");
        2: if (state != "SeqProbe") fail("abort 2 phase");
        default: if (state != "SeqDrain") fail("abort 3 phase");
      endcase
      axil_write(qreg(3, QRegCtrl), 32'h3);
      fw_collect(1);
      check_cpl(got_cpl[$], err_job(3, idx, 32'h60 + when, ErrAborted, 0), $sformatf(
                "abort %0d", when));
      axil_write(qreg(3, QRegCtrl), 32'h5);
    end
    mem_latency_max = 40;

    // Abort of an idle queue has no effect
    axil_write(qreg(4, QRegCtrl), 32'h3);
    repeat (20) @(posedge clk);
    expect_reg(qreg(4, QRegStatus), 32'h4, "abort of an idle queue");
    run_one(4, make_desc(OpJoinInner, 32'h70, make_table(3, 0), make_table(4, 0)), ok_job(
            4, 0, 32'h70, 3, 4), "job after an idle abort");
    if (got_cpl.size() != 5) fail("extra completions after aborts");
  endtask

  // Completion write error: device fault, nothing starts until FAULT_CLEAR
  task automatic test_fault();
    int idx;
    bit [31:0] v;
    fw_init();
    enable_engine();
    wr_fail[CplArea>>6] = 2'b10;
    fw_submit(2, make_desc(OpJoinInner, 32'h80, make_table(5, 0), make_table(5, 0)), idx);
    fw_submit(2, make_desc(OpJoinInner, 32'h81, make_table(5, 0), make_table(5, 0)), idx);
    fw_submit(6, make_desc(OpJoinInner, 32'h82, make_table(5, 0), make_table(5, 0)), idx);
    do begin
      repeat (50) @(posedge clk);
      axil_read(RegFaultStatus, v);
    end while (!v[0]);
    if (v != {16'd0, 10'd0, 2'b10, 3'd2, 1'b1}) fail($sformatf("FAULT_STATUS %h", v));
    expect_reg(RegFaultTag, 32'h80, "FAULT_TAG");
    expect_reg(RegIrqStatus, 2, "IRQ_STATUS fault");
    expect_reg(RegCplTail, 0, "CPL_TAIL held on a fault");
    if (!irq) fail("no fault interrupt");
    repeat (2000) @(posedge clk);
    expect_reg(RegCplTail, 0, "no completion during the fault");
    expect_reg(qreg(2, QRegHead), 1, "no job started during the fault");
    expect_reg(qreg(2, QRegStatus), 32'h4, "lost completion does not halt");
    wr_fail.delete();

    // A clear with bit 0 low does nothing
    axil_write(RegFaultClear, 0);
    expect_reg(RegIrqStatus, 2, "fault kept");
    axil_write(RegFaultClear, 1);
    expect_reg(RegIrqStatus, 0, "fault cleared");
    fw_collect(2);
    // Queue 6 was granted after the first job of queue 2 (weight 1)
    check_cpl(got_cpl[0], ok_job(6, 0, 32'h82, 5, 5), "first job after the fault");
    check_cpl(got_cpl[1], ok_job(2, 1, 32'h81, 5, 5), "second job after the fault");

    // Lost completion of a rejected descriptor: HEAD still moves past it once
    begin
      job_desc_t d;
      bit [31:0] tail;
      axil_read(RegCplTail, tail);
      wr_fail[(CplArea>>6)+tail] = 2'b11;
      d = make_desc(OpJoinInner, 32'h83, make_table(5, 0), make_table(5, 0));
      d.opcode = 4'd9;
      fw_submit(4, d, idx);
      do begin
        repeat (50) @(posedge clk);
        axil_read(RegFaultStatus, v);
      end while (!v[0]);
      if (v != {16'(idx), 10'd0, 2'b11, 3'd4, 1'b1})
        fail($sformatf("FAULT_STATUS of a reject %h", v));
      expect_reg(qreg(4, QRegHead), 1, "HEAD after a lost reject completion");
      expect_reg(qreg(4, QRegStatus), {16'd0, 8'(ErrOpcode), 8'h5}, "reject halts its queue");
      wr_fail.delete();
      axil_write(RegFaultClear, 1);
      axil_write(qreg(4, QRegCtrl), 32'h5);
      run_one(4, make_desc(OpJoinInner, 32'h84, make_table(5, 0), make_table(5, 0)), ok_job(
              4, 1, 32'h84, 5, 5), "job after a lost reject completion");
      if (got_cpl.size() != 3) fail("lost record was retried");
    end
  endtask

  // Full completion ring: jobs wait for CPL_HEAD
  task automatic test_cpl_full();
    int idx;
    bit [31:0] v;
    fw_init(1);
    enable_engine();
    for (int j = 0; j < 3; j++)
      fw_submit(1, make_desc(OpJoinInner, 32'h90 + j, make_table(4, 0), make_table(4, 0)), idx);
    // A bad descriptor on another queue also waits for a free slot
    begin
      job_desc_t d;
      d = make_desc(OpJoinInner, 32'h9F, make_table(4, 0), make_table(4, 0));
      d.opcode = 4'hF;
      fw_submit(5, d, idx);
    end
    repeat (3000) @(posedge clk);
    expect_reg(RegCplTail, 1, "one record in a two-entry ring");
    expect_reg(qreg(1, QRegHead), 1, "second job waits for a slot");
    fw_collect(4);
    for (int i = 0; i < 4; i++) begin
      if (got_cpl[i].tag == 32'h9F) begin
        if (got_cpl[i].status != ErrOpcode) fail("reject status in a full ring");
      end else if (got_cpl[i].status != ErrNone) begin
        fail("job status in a full ring");
      end
    end
  endtask

  // Halt, disable and ring change of a queue with a prefetched descriptor
  task automatic test_prefetch();
    int idx;
    fw_init();
    axil_write(qreg(2, QRegWeight), 2);
    // Job A fails at the end of its build, job B is prefetched meanwhile
    fw_submit(2, make_desc(OpJoinInner, 32'hA0, make_table(30, ScFull | ScSlow), make_table(3, 0)),
              idx);
    fw_submit(2, make_desc(OpJoinInner, 32'hA1, make_table(3, 0), make_table(3, 0)), idx);
    fw_submit(5, make_desc(OpJoinInner, 32'hA5, make_table(3, 0), make_table(3, 0)), idx);
    enable_engine();
    fw_collect(2);
    check_cpl(got_cpl[0], err_job(2, 0, 32'hA0, ErrTableFull, 64'(FullRow)), "job A fails");
    check_cpl(got_cpl[1], ok_job(5, 0, 32'hA5, 3, 3), "queue 5 runs while 2 is halted");
    expect_reg(qreg(2, QRegHead), 1, "prefetch of B left HEAD alone");
    axil_write(qreg(2, QRegCtrl), 32'h5);
    fw_collect(1);
    check_cpl(got_cpl[2], ok_job(2, 1, 32'hA1, 3, 3), "job B after the clear");

    // Disable while a descriptor waits, then move the ring
    axil_write(RegCtrl, 0);
    fw_submit(2, make_desc(OpJoinInner, 32'hA2, make_table(3, 0), make_table(3, 0)), idx);
    axil_write(RegCtrl, 1);
    axil_write(qreg(2, QRegCtrl), 0);
    repeat (200) @(posedge clk);
    expect_reg(qreg(2, QRegHead), 2, "disable keeps HEAD");
    axil_write(qreg(2, QRegSize), 3);
    expect_reg(qreg(2, QRegSize), 3, "ring change while disabled");
    tail_sw[2] = 0;
    ring_log2  = 3;
    axil_write(qreg(2, QRegCtrl), 1);
    fw_submit(2, make_desc(OpJoinInner, 32'hA3, make_table(3, 0), make_table(3, 0)), idx);
    fw_collect(1);
    check_cpl(got_cpl[3], ok_job(2, 0, 32'hA3, 3, 3), "job on the new ring");

    // TAIL moved back onto HEAD while the descriptor waits behind a long job
    begin
      bit [31:0] st;
      fw_submit(1, make_desc(OpJoinInner, 32'hA6, make_table(20, ScSlow), make_table(3, 0)), idx);
      do axil_read(qreg(1, QRegStatus), st); while (!st[1]);
      fw_submit(2, make_desc(OpJoinInner, 32'hA7, make_table(3, 0), make_table(3, 0)), idx);
      repeat (300) @(posedge clk);
      axil_write(qreg(2, QRegTail), 1);
      fw_collect(1);
      check_cpl(got_cpl[4], ok_job(1, 0, 32'hA6, 20, 3), "long job");
      repeat (500) @(posedge clk);
      expect_reg(qreg(2, QRegHead), 1, "retracted descriptor did not start");
      expect_reg(RegCplTail, 5, "no completion for a retracted descriptor");
      axil_write(qreg(2, QRegTail), 2);
      fw_collect(1);
      check_cpl(got_cpl[5], ok_job(2, 1, 32'hA7, 3, 3), "descriptor after the doorbell again");
    end
    ring_log2 = 4;
  endtask

  // A prefetch of the running job's queue that fails its checks completes
  // after that job, and a failing job drops it until the halt is cleared
  task automatic test_cpl_order();
    int idx_a;
    int idx_b;
    int idx_c;
    int idx_other;
    int position_a;
    int position_b;
    job_desc_t bad;
    fw_init();
    axil_write(qreg(3, QRegWeight), 4);
    for (int variant = 0; variant < 2; variant++) begin
      string what;
      int start_count;
      what = variant ? "failing job" : "passing job";
      start_count = got_cpl.size();
      axil_write(RegCtrl, 0);
      fw_submit(3, make_desc(OpJoinInner, 32'hC0, make_table(20, variant ? (ScFull | ScSlow) : ScSlow),
                             make_table(3, 0)), idx_a);
      bad = make_desc(OpJoinInner, 32'hC1, make_table(3, 0), make_table(3, 0));
      bad.opcode = 4'hF;
      fw_submit(3, bad, idx_b);
      fw_submit(3, make_desc(OpJoinInner, 32'hC2, make_table(3, 0), make_table(3, 0)), idx_c);
      // A rejection of another queue is free to pass the running job
      bad.tag = 32'hC6;
      fw_submit(6, bad, idx_other);
      enable_engine();

      fw_collect(variant ? 2 : 3);
      position_a = -1;
      position_b = -1;
      for (int i = start_count; i < got_cpl.size(); i++) begin
        if (got_cpl[i].tag == 32'hC0) position_a = i;
        if (got_cpl[i].tag == 32'hC1) position_b = i;
      end
      if (position_a < 0) fail({what, ": no completion of job A"});
      if (variant == 0) begin
        check_cpl(got_cpl[position_a], ok_job(3, idx_a, 32'hC0, 20, 3), {what, ": job A"});
        if (position_b < 0) fail({what, ": no completion of descriptor B"});
        check_cpl(got_cpl[position_b], err_job(3, idx_b, 32'hC1, ErrOpcode, 64'hF),
                  {what, ": descriptor B"});
        if (position_b < position_a) fail({what, ": B completed before A"});
      end else begin
        check_cpl(got_cpl[position_a], err_job(3, idx_a, 32'hC0, ErrTableFull, 64'(FullRow)),
                  {what, ": job A"});
        if (position_b >= 0) fail({what, ": B completed while A failed"});
        repeat (2000) @(posedge clk);
        expect_reg(qreg(3, QRegHead), idx_b, {what, ": B dropped by the halt"});
        axil_write(qreg(3, QRegCtrl), 32'h5);
        fw_collect(1);
        check_cpl(got_cpl[$], err_job(3, idx_b, 32'hC1, ErrOpcode, 64'hF),
                  {what, ": B after the clear"});
      end

      // The queue halts on B, so C waits for the clear
      repeat (2000) @(posedge clk);
      expect_reg(qreg(3, QRegHead), idx_c, {what, ": HEAD at C"});
      axil_write(qreg(3, QRegCtrl), 32'h5);
      fw_collect(1);
      check_cpl(got_cpl[$], ok_job(3, idx_c, 32'hC2, 3, 3), {what, ": job C"});
      axil_write(qreg(6, QRegCtrl), 32'h5);
    end
  endtask

  // Reset in the middle of a job, then a register access right after it
  task automatic test_reset();
    int idx;
    fw_init();
    enable_engine();
    fw_submit(0, make_desc(OpJoinInner, 32'hB0, make_table(40, ScSlow), make_table(3, 0)), idx);
    repeat (700) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    if (awready || wready || arready) fail("AXI4-Lite ready during reset");
    repeat (3) @(posedge clk);
    rd_q.delete();
    mem.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    if (awready || wready || arready) fail("ready in the first cycle after reset");
    expect_reg(RegId, EngineId, "first access after reset");
    expect_reg(RegCtrl, 0, "CTRL after reset");
    expect_reg(qreg(0, QRegHead), 0, "HEAD after reset");
    fw_init();
    enable_engine();
    run_one(0, make_desc(OpJoinInner, 32'hB1, make_table(4, 0), make_table(5, 0)), ok_job(
            0, 0, 32'hB1, 4, 5), "job after reset");
  endtask

  // Split reads of 64-bit registers across a carry of the low word
  task automatic test_split_read();
    localparam int Q = 3;
    longint unsigned base[3] = '{
        64'h0000_0000_FFFF_FF00,
        64'h0000_0000_FFFF_FFF8,
        64'h0000_0001_FFFF_FFF8
    };
    longint unsigned rd[3];
    longint unsigned wr[3];
    int idx;

    fw_init();
    enable_engine();

    // Byte counts of three jobs, the last two past a carry. We compute them
    // from the fake qae_axi, which starts both counters at bytes_base.
    foreach (base[j]) begin
      int rb;
      int rp;
      exp_cpl_t e;
      rb = $urandom_range(1, 10);
      rp = $urandom_range(1, 10);
      rd[j] = base[j] + 64'(rb + rp) * 8;
      wr[j] = base[j] + 64'(rp) * 8;
      if (j == 0) begin
        bytes_base = base[j];
        e = ok_job(Q, 0, 32'h300, rb, rp);
        e.check_counters = 1'b0;
        run_one(Q, make_desc(OpJoinInner, 32'h300, make_table(rb, 0), make_table(rp, 0)), e,
                "split read job 0");
      end else begin
        // Low word of the previous job, then its completion, then the high word
        bit [ 6:0] lo_off;
        bit [31:0] old_high;
        lo_off   = (j == 1) ? QRegBytesRdLo : QRegBytesWrLo;
        old_high = (j == 1) ? rd[j-1][63:32] : wr[j-1][63:32];
        expect_reg(qreg(Q, lo_off), (j == 1) ? rd[j-1][31:0] : wr[j-1][31:0],
                   "low word before the carry");
        bytes_base = base[j];
        fw_submit(Q, make_desc(OpJoinInner, 32'h300 + j, make_table(rb, 0), make_table(rp, 0)),
                  idx);
        fw_collect(1);
        if (got_cpl[$].bytes_read != rd[j] || got_cpl[$].bytes_written != wr[j])
          fail("completion byte counts");
        expect_reg(qreg(Q, lo_off + 7'd4), old_high, "held high word after a completion");
        expect_reg(qreg(Q, lo_off + 7'd4), (j == 1) ? rd[j][63:32] : wr[j][63:32],
                   "live high word once the held one is read");
      end
    end

    // Each low-word read replaces the held word, which belongs to one queue and value
    expect_reg(qreg(Q, QRegBytesWrLo), wr[2][31:0], "BYTES_WR low");
    expect_reg(qreg(Q, QRegBytesRdLo), rd[2][31:0], "BYTES_RD low");
    expect_reg(qreg(Q, QRegBytesWrHi), wr[2][63:32], "BYTES_WR high after another low read");
    expect_reg(qreg(Q + 1, QRegBytesRdHi), 0, "high word of another queue");
    expect_reg(qreg(Q, QRegTag), 32'h302, "TAG between the halves");
    expect_reg(qreg(Q, QRegBytesRdHi), rd[2][63:32], "BYTES_RD high");
    expect_reg(qreg(Q, QRegRowsInLo), 32'((rd[2] - base[2]) / 8), "ROWS_IN low");
    expect_reg(qreg(Q, QRegRowsInHi), 0, "ROWS_IN high");
    expect_reg(qreg(Q, QRegErrLo), 0, "ERR low");
    expect_reg(qreg(Q, QRegErrHi), 0, "ERR high");
    bytes_base = 0;
  endtask

  // A build can leave out groups of tests, one bit of QAE_TEST_GROUPS for each.
  // The tests that are compiled in all land in one C++ coroutine, which g++
  // needs minutes per megabyte to compile, so CI builds the groups apart.
`ifdef QAE_TEST_GROUPS
  localparam bit [3:0] TestGroups = `QAE_TEST_GROUPS;
`else
  localparam bit [3:0] TestGroups = '1;
`endif

  `define TB_CMD_TEST(group, call) \
  if (TestGroups[group]) call; \
  else fail({test_name, " is not compiled into this build"});

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cmd_regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    repeat ($urandom_range(2, 10)) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "cmd_regs": `TB_CMD_TEST(0, test_regs())
      "cmd_wrr": `TB_CMD_TEST(1, test_wrr())
      "cmd_jobs": `TB_CMD_TEST(2, test_jobs())
      "cmd_checks": `TB_CMD_TEST(1, test_checks())
      "cmd_align_lowest": `TB_CMD_TEST(1, test_align_lowest())
      "cmd_errors": `TB_CMD_TEST(0, test_errors())
      "cmd_abort": `TB_CMD_TEST(3, test_abort())
      "cmd_fault": `TB_CMD_TEST(1, test_fault())
      "cmd_cpl_full": `TB_CMD_TEST(1, test_cpl_full())
      "cmd_prefetch": `TB_CMD_TEST(2, test_prefetch())
      "cmd_cpl_order": `TB_CMD_TEST(2, test_cpl_order())
      "cmd_reset": `TB_CMD_TEST(3, test_reset())
      "cmd_split_read": `TB_CMD_TEST(3, test_split_read())
      default: fail({"unknown test ", test_name});
    endcase
    repeat (10) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
