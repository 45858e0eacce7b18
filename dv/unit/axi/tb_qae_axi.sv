// Unit testbench of qae_axi

// Testbench state is updated in a fixed order within one edge, and its
// variables start from their declared values
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb_qae_axi;
  import qae_pkg::*;
  import qae_axi_tb_pkg::*;
  import qae_env_pkg::qae_mem_store;

  // ---------------------------------------------------------------------------
  // Clock, reset and the engine
  // ---------------------------------------------------------------------------

  // Reset starts high so that its first fall is an edge for the flops
  logic clk = 1'b0;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */

  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  logic abort;
  logic cnt_clear;
  logic [63:0] bytes_rd;
  logic [63:0] bytes_wr;
  logic [63:0] bytes_out;

  logic [NumRdClients-1:0] rd_req_valid;
  logic [NumRdClients-1:0] rd_req_ready;
  rd_req_t [NumRdClients-1:0] rd_req;
  logic [NumRdClients-1:0] rd_data_valid;
  logic [NumRdClients-1:0] rd_data_ready;
  rd_data_t [NumRdClients-1:0] rd_data;
  logic [NumRdClients-1:0] rd_idle;

  logic [NumWrClients-1:0] wr_req_valid;
  logic [NumWrClients-1:0] wr_req_ready;
  wr_req_t [NumWrClients-1:0] wr_req;
  logic [NumWrClients-1:0] wr_data_valid;
  logic [NumWrClients-1:0] wr_data_ready;
  wr_data_t [NumWrClients-1:0] wr_data;
  logic [NumWrClients-1:0] wr_idle;

  logic rd_err_valid;
  logic [RdClientW-1:0] rd_err_client;
  axi_err_t rd_err;
  logic wr_err_valid;
  logic [WrClientW-1:0] wr_err_client;
  axi_err_t wr_err;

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

  qae_axi dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .abort_i        (abort),
      .cnt_clear_i    (cnt_clear),
      .bytes_rd_o     (bytes_rd),
      .bytes_wr_o     (bytes_wr),
      .bytes_out_o    (bytes_out),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready),
      .rd_data_o      (rd_data),
      .rd_idle_o      (rd_idle),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_idle_o      (wr_idle),
      .rd_err_valid_o (rd_err_valid),
      .rd_err_client_o(rd_err_client),
      .rd_err_o       (rd_err),
      .wr_err_valid_o (wr_err_valid),
      .wr_err_client_o(wr_err_client),
      .wr_err_o       (wr_err),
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

  qae_axi_mem mem (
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
  // Test state
  // ---------------------------------------------------------------------------

  qae_mem_store store;
  string test_name;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 400000;
  int unsigned checks = 0;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endfunction

  function automatic void check(bit cond, string msg);
    checks++;
    if (!cond) fail(msg);
  endfunction

  // Read requests as accepted by the engine
  typedef struct {
    int              client;
    longint unsigned addr;
    int unsigned     beats;
    logic [7:0]      tag;
    bit              dropped;
    longint unsigned drop_cycle;
    longint unsigned accept_cycle;
  } rd_rec_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    logic [7:0]      tag;
  } rd_cmd_t;

  rd_rec_t rd_recs[$];
  rd_cmd_t rd_plan[NumRdClients][$];
  int rd_expect[NumRdClients][$];
  int unsigned rd_expect_beat[NumRdClients];
  int rd_open[NumRdClients];
  int rd_line_owner[longint unsigned];
  int unsigned rd_gap_pct[NumRdClients];
  int unsigned rd_ready_pct[NumRdClients];
  longint unsigned rd_job_beats = 0;
  longint unsigned rd_beats_total = 0;
  longint unsigned rd_first_valid_cycle = 0;
  longint unsigned rd_last_beat_cycle = 0;

  // Write requests as accepted by the engine
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    line_t           data[4];
    strb_t           strb[4];
  } wr_cmd_t;

  typedef struct {
    int              client;
    wr_cmd_t         cmd;
    bit              discarded;
    longint unsigned accept_cycle;
  } wr_rec_t;

  wr_rec_t wr_recs[$];
  wr_cmd_t wr_plan[NumWrClients][$];
  wr_cmd_t wr_data_plan[NumWrClients][$];
  int unsigned wr_data_beat[NumWrClients];
  int wr_line_owner[longint unsigned];
  int unsigned wr_gap_pct[NumWrClients];
  int unsigned wr_data_gap_pct[NumWrClients];
  int wr_pieces_out[NumWrClients];
  longint unsigned w_first_cycle = 0;
  longint unsigned w_last_cycle = 0;
  longint unsigned w_window_ready = 0;
  longint unsigned w_window_beats = 0;
  longint unsigned w_ready_at_last = 0;
  bit w_started = 1'b0;

  // Abort bookkeeping
  bit aborted = 1'b0;
  bit abort_ar_valid = 1'b0;
  longint unsigned abort_ar_addr = 0;
  longint unsigned mem_cycle_at_abort = 0;
  int wr_recs_counted = 0;
  bit wr_partial_at_abort = 1'b0;
  int wr_committed[int];
  int wr_discard_candidates = 0;

  // Error reports seen
  typedef struct {
    int              client;
    longint unsigned addr;
    logic [1:0]      resp;
    logic [7:0]      tag;
  } err_seen_t;

  err_seen_t rd_err_seen[$];
  logic [NumRdClients-1:0] rd_idle_prev = '1;
  logic [NumWrClients-1:0] wr_idle_prev = '1;
  err_seen_t wr_err_seen[$];

  // Memory regions of the tests, each line used by one request only
  longint unsigned next_region = 64'h0000_1000_0000;

  function automatic longint unsigned take_region(longint unsigned bytes);
    longint unsigned base = next_region;
    next_region += (bytes + 64'hFFF) & ~64'hFFF;
    next_region += 64'h1000;
    return base;
  endfunction

  // ---------------------------------------------------------------------------
  // Planning helpers
  // ---------------------------------------------------------------------------

  function automatic void plan_read(int unsigned client, longint unsigned addr, int unsigned beats,
                                    logic [7:0] tag);
    int unsigned to_page_end = (4096 - (addr & 64'hFFF)) / 64;
    if (client >= NumRdClients) fail($sformatf("no read client %0d", client));
    // An unordered client cuts its own reads at 4 KB, as the merge prefetch does
    if (qae_axi_pkg::RdUnordered[client] && beats > to_page_end) begin
      rd_plan[client].push_back('{addr: addr, beats: to_page_end, tag: tag});
      rd_plan[client].push_back('{addr: addr + 64 * to_page_end, beats: beats - to_page_end,
                                  tag: tag});
    end else begin
      rd_plan[client].push_back('{addr: addr, beats: beats, tag: tag});
    end
  endfunction

  function automatic wr_cmd_t make_write(longint unsigned addr, int unsigned beats, bit full_strb);
    wr_cmd_t cmd;
    cmd.addr  = addr;
    cmd.beats = beats;
    for (int b = 0; b < 4; b++) begin
      for (int w = 0; w < AxiDataW / 32; w++) cmd.data[b][w*32+:32] = $urandom;
      cmd.strb[b] = full_strb ? '1 : {$urandom, $urandom};
    end
    return cmd;
  endfunction

  function automatic void plan_write(int unsigned client, longint unsigned addr, int unsigned beats,
                                     bit full_strb);
    wr_cmd_t cmd = make_write(addr, beats, full_strb);
    if (client >= NumWrClients) fail($sformatf("no write client %0d", client));
    wr_plan[client].push_back(cmd);
    wr_data_plan[client].push_back(cmd);
  endfunction

  function automatic bit plans_empty();
    for (int c = 0; c < NumRdClients; c++) if (rd_plan[c].size() != 0) return 1'b0;
    for (int c = 0; c < NumWrClients; c++) begin
      if (wr_plan[c].size() != 0 || wr_data_plan[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit traffic_done();
    if (!plans_empty()) return 1'b0;
    for (int c = 0; c < NumRdClients; c++) if (rd_expect[c].size() != 0) return 1'b0;
    if (mem.rd_q.size() != 0 || mem.wr_q.size() != 0 || mem.aw_q.size() != 0) return 1'b0;
    if (rd_idle != '1 || wr_idle != '1) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void set_client_rates(int unsigned req_gap, int unsigned ready,
                                           int unsigned data_gap);
    for (int c = 0; c < NumRdClients; c++) begin
      rd_gap_pct[c]   = req_gap;
      rd_ready_pct[c] = ready;
    end
    for (int c = 0; c < NumWrClients; c++) begin
      wr_gap_pct[c]      = req_gap;
      wr_data_gap_pct[c] = data_gap;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Client drivers and the scoreboard, all at one edge in a fixed order
  // ---------------------------------------------------------------------------

  function automatic void rd_accept(int client);
    rd_cmd_t cmd = rd_plan[client].pop_front();
    rd_rec_t rec;
    rec.client = client;
    rec.addr = cmd.addr;
    rec.beats = cmd.beats;
    rec.tag = cmd.tag;
    rec.dropped = 1'b0;
    rec.accept_cycle = cycle;
    rd_recs.push_back(rec);
    for (int b = 0; b < cmd.beats; b++) begin
      longint unsigned line = (cmd.addr >> 6) + b;
      if (rd_line_owner.exists(line)) fail($sformatf("test reuses read line %h", line));
      rd_line_owner[line] = rd_recs.size() - 1;
    end
    rd_expect[client].push_back(rd_recs.size() - 1);
  endfunction

  // Ordered clients get their reads in request order. An unordered client gets
  // each read's beats back to back, reads in any order, so a read is found by
  // its tag and the data of its first line.
  function automatic void rd_deliver(int client, rd_data_t beat);
    int idx;
    int position;
    longint unsigned line;
    logic expect_err;
    if (rd_expect[client].size() == 0)
      fail($sformatf("client %0d got a beat it never asked for", client));
    position = 0;
    if (qae_axi_pkg::RdUnordered[client]) begin
      if (rd_open[client] < 0) begin
        foreach (rd_expect[client][i]) begin
          int candidate = rd_expect[client][i];
          if (rd_open[client] < 0 && beat.tag == rd_recs[candidate].tag &&
              beat.data == store.background_line(rd_recs[candidate].addr))
            rd_open[client] = i;
        end
        if (rd_open[client] < 0)
          fail($sformatf("client %0d got a beat that starts none of its reads", client));
      end
      position = rd_open[client];
    end
    idx  = rd_expect[client][position];
    line = (rd_recs[idx].addr >> 6) + rd_expect_beat[client];
    if (!store.rd_resp_sent.exists(line))
      fail($sformatf("client %0d got line %h before memory sent it", client, line));
    expect_err = (store.rd_resp_sent[line] != AxiRespOkay);
    check(beat.data == store.background_line(line << 6),
          $sformatf("client %0d line %h data mismatch", client, line));
    check(beat.tag == rd_recs[idx].tag, $sformatf(
          "client %0d line %h tag %0d, expected %0d", client, line, beat.tag, rd_recs[idx].tag));
    check(beat.last == (rd_expect_beat[client] + 1 == rd_recs[idx].beats), $sformatf(
          "client %0d line %h last flag", client, line));
    check(beat.err == expect_err, $sformatf(
          "client %0d line %h err flag %0d", client, line, beat.err));
    rd_expect_beat[client]++;
    rd_beats_total++;
    rd_last_beat_cycle = cycle;
    if (client != RdCmd) rd_job_beats++;
    if (rd_expect_beat[client] == rd_recs[idx].beats) begin
      rd_expect[client].delete(position);
      rd_expect_beat[client] = 0;
      rd_open[client] = -1;
    end
  endfunction

  function automatic void wr_accept(int client);
    wr_cmd_t cmd = wr_plan[client].pop_front();
    wr_rec_t rec;
    rec.client = client;
    rec.cmd = cmd;
    rec.discarded = 1'b0;
    rec.accept_cycle = cycle;
    wr_recs.push_back(rec);
    for (int b = 0; b < cmd.beats; b++) begin
      longint unsigned line = (cmd.addr >> 6) + b;
      if (wr_line_owner.exists(line)) fail($sformatf("test reuses write line %h", line));
      wr_line_owner[line] = wr_recs.size() - 1;
    end
    begin
      piece_t pieces[$];
      split_request(cmd.addr, cmd.beats, pieces);
      wr_pieces_out[client] += pieces.size();
    end
  endfunction

  // Abort as the command unit does it: every job client is flushed too
  function automatic void apply_abort();
    aborted = 1'b1;
    abort_ar_valid = arvalid;
    abort_ar_addr = araddr;
    for (int c = 0; c < NumRdClients; c++) begin
      if (c == RdCmd) continue;
      foreach (rd_expect[c][i]) begin
        rd_recs[rd_expect[c][i]].dropped = 1'b1;
        rd_recs[rd_expect[c][i]].drop_cycle = mem_cycle_at_abort;
      end
      rd_expect[c].delete();
      rd_expect_beat[c] = 0;
      rd_open[c] = -1;
      rd_plan[c].delete();
    end
    wr_partial_at_abort = 1'b0;
    for (int c = 0; c < NumWrClients; c++) begin
      if (c == WrCmd) continue;
      if (wr_data_beat[c] != 0) wr_partial_at_abort = 1'b1;
      wr_plan[c].delete();
      wr_data_plan[c].delete();
      wr_data_beat[c] = 0;
    end

    // Job writes with no AW piece out are discarded, except the one on AW now
    foreach (wr_recs[i]) begin
      bit issued = 1'b0;
      if (wr_recs[i].client == WrCmd) continue;
      foreach (store.aw_log[k]) begin
        if (store.aw_log[k].addr == wr_recs[i].cmd.addr) issued = 1'b1;
      end
      if (awvalid && awaddr == wr_recs[i].cmd.addr) issued = 1'b1;
      if (!issued) begin
        wr_recs[i].discarded = 1'b1;
        wr_discard_candidates++;
        begin
          piece_t pieces[$];
          split_request(wr_recs[i].cmd.addr, wr_recs[i].cmd.beats, pieces);
          wr_pieces_out[wr_recs[i].client] -= pieces.size();
        end
      end
    end
  endfunction

  int unsigned b_log_seen = 0;
  // Checks of the state before this edge, run ahead of the drivers
  function automatic void idle_checks();
    while (b_log_seen < store.b_log.size()) begin
      int owner = wr_owner_client(store.b_log[b_log_seen].addr);
      if (owner < 0) fail($sformatf("B for %h that nobody wrote", store.b_log[b_log_seen].addr));
      wr_pieces_out[owner]--;
      b_log_seen++;
    end

    // Idle only when nothing of the client is left in flight
    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_idle[c]) begin
        check(rd_expect[c].size() == 0, $sformatf("read client %0d idle with reads pending", c));
        foreach (mem.rd_q[i]) begin
          if (rd_owner_client(mem.rd_q[i].addr) == c) begin
            fail($sformatf(
                 "read client %0d idle while burst %h is outstanding", c, mem.rd_q[i].addr));
          end
        end
      end
    end
    for (int c = 0; c < NumWrClients; c++) begin
      if (wr_idle[c]) begin
        check(wr_pieces_out[c] <= 0, $sformatf(
              "write client %0d idle with %0d pieces pending", c, wr_pieces_out[c]));
      end
    end
  endfunction


  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid  <= '0;
      rd_data_ready <= '0;
      wr_req_valid  <= '0;
      wr_data_valid <= '0;
    end else begin
      if (rst_q) idle_checks();

      // Read data
      for (int c = 0; c < NumRdClients; c++) begin
        if (rd_data_valid[c] && rd_data_ready[c]) rd_deliver(c, rd_data[c]);
      end
      if (rd_data_valid != '0 && !$onehot(rd_data_valid)) fail("two read clients valid at once");

      // Read and write requests taken
      for (int c = 0; c < NumRdClients; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) rd_accept(c);
      end
      for (int c = 0; c < NumWrClients; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) wr_accept(c);
        if (wr_data_valid[c] && wr_data_ready[c]) begin
          wr_data_beat[c]++;
          if (wr_data_beat[c] == wr_data_plan[c][0].beats) begin
            void'(wr_data_plan[c].pop_front());
            wr_data_beat[c] = 0;
          end
        end
      end

      // Error reports, never later than the client's idle
      if (rd_err_valid) begin
        check(!rd_idle_prev[rd_err_client], $sformatf(
              "read error report after client %0d went idle", rd_err_client));
        rd_err_seen.push_back('{client: rd_err_client, addr: rd_err.addr, resp: rd_err.resp,
                              tag: rd_err.tag});
      end
      if (wr_err_valid) begin
        check(!wr_idle_prev[wr_err_client], $sformatf(
              "write error report after client %0d went idle", wr_err_client));
        wr_err_seen.push_back('{client: wr_err_client, addr: wr_err.addr, resp: wr_err.resp,
                              tag: wr_err.tag});
      end

      if (abort) apply_abort();
      rd_idle_prev = rd_idle;
      wr_idle_prev = wr_idle;

      // Present the next requests
      for (int c = 0; c < NumRdClients; c++) begin
        if (!(rd_req_valid[c] && !rd_req_ready[c])) begin
          if (rd_plan[c].size() != 0 && !pct_hit(rd_gap_pct[c])) begin
            rd_req_valid[c] <= 1'b1;
            rd_req[c].addr  <= rd_plan[c][0].addr;
            rd_req[c].len   <= 2'(rd_plan[c][0].beats - 1);
            rd_req[c].tag   <= rd_plan[c][0].tag;
            if (rd_first_valid_cycle == 0) rd_first_valid_cycle = cycle;
          end else begin
            rd_req_valid[c] <= 1'b0;
          end
        end
        if (abort && c != RdCmd) rd_req_valid[c] <= 1'b0;
        rd_data_ready[c] <= pct_hit(rd_ready_pct[c]);
      end
      for (int c = 0; c < NumWrClients; c++) begin
        if (!(wr_req_valid[c] && !wr_req_ready[c]) || (abort && c != WrCmd)) begin
          if (wr_plan[c].size() != 0 && !pct_hit(wr_gap_pct[c])) begin
            wr_req_valid[c] <= 1'b1;
            wr_req[c].addr  <= wr_plan[c][0].addr;
            wr_req[c].len   <= 2'(wr_plan[c][0].beats - 1);
          end else begin
            wr_req_valid[c] <= 1'b0;
          end
        end
        if (!(wr_data_valid[c] && !wr_data_ready[c]) || (abort && c != WrCmd)) begin
          if (wr_data_plan[c].size() != 0 && !pct_hit(wr_data_gap_pct[c])) begin
            wr_data_valid[c] <= 1'b1;
            wr_data[c].data  <= wr_data_plan[c][0].data[wr_data_beat[c]];
            wr_data[c].strb  <= wr_data_plan[c][0].strb[wr_data_beat[c]];
            wr_data[c].last  <= (wr_data_beat[c] + 1 == wr_data_plan[c][0].beats);
          end else begin
            wr_data_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks every cycle
  // ---------------------------------------------------------------------------

  logic rst_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_q <= 1'b0;
    end else begin
      rst_q <= 1'b1;
    end
  end

  function automatic bit ports_closed();
    return !(arvalid || awvalid || wvalid || rready || bready || rd_req_ready != '0
             || wr_req_ready != '0 || wr_data_ready != '0 || rd_data_valid != '0);
  endfunction

  function automatic int rd_owner_client(longint unsigned addr);
    longint unsigned line = addr >> 6;
    if (!rd_line_owner.exists(line)) return -1;
    return rd_recs[rd_line_owner[line]].client;
  endfunction

  function automatic int wr_owner_client(longint unsigned addr);
    longint unsigned line = addr >> 6;
    if (!wr_line_owner.exists(line)) return -1;
    return wr_recs[wr_line_owner[line]].client;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", max_cycles));

    // Closed in reset and in the first cycle after it
    if (!rst_n || !rst_q) begin
      check(ports_closed(), "a port is open in reset or in the first cycle after it");
    end

    if (rst_n && rst_q) begin
      // Write port usage for the write figure
      if (wvalid && wready) begin
        if (!w_started) begin
          w_started = 1'b1;
          w_first_cycle = cycle;
        end
        w_last_cycle = cycle;
        w_window_beats++;
        w_window_ready++;
      end else if (w_started && wready) w_window_ready++;
      if (wvalid && wready) w_ready_at_last = w_window_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // End-of-test checks
  // ---------------------------------------------------------------------------

  function automatic void final_checks();
    err_seen_t rd_reports[$] = rd_err_seen;
    err_seen_t wr_reports[$] = wr_err_seen;
    piece_t pieces[$];
    int ar_seen[longint unsigned];
    int aw_seen[longint unsigned];
    longint unsigned exp_bytes_wr = 0;
    longint unsigned exp_bytes_out = 0;

    // Every read burst on AR is a piece of an accepted request, issued once
    foreach (store.ar_log[i]) begin
      longint unsigned addr = store.ar_log[i].addr;
      if (ar_seen.exists(addr)) fail($sformatf("AR at %h issued twice", addr));
      ar_seen[addr] = store.ar_log[i].beats;
    end
    foreach (rd_recs[i]) begin
      split_request(rd_recs[i].addr, rd_recs[i].beats, pieces);
      foreach (pieces[p]) begin
        if (ar_seen.exists(pieces[p].addr)) begin
          check(ar_seen[pieces[p].addr] == pieces[p].beats, $sformatf(
                "AR at %h has %0d beats, expected %0d",
                pieces[p].addr,
                ar_seen[pieces[p].addr],
                pieces[p].beats
                ));
          ar_seen.delete(pieces[p].addr);
        end else if (!rd_recs[i].dropped) begin
          fail($sformatf(
               "read piece %h of client %0d never issued", pieces[p].addr, rd_recs[i].client));
        end
      end
    end
    if (ar_seen.size() != 0) fail("AR bursts that match no requested piece");

    // Dropped reads are not issued after the abort, except the AR on the bus then
    foreach (store.ar_log[i]) begin
      longint unsigned line = store.ar_log[i].addr >> 6;
      if (aborted && rd_recs[rd_line_owner[line]].dropped) begin
        if (store.ar_log[i].cycle > mem_cycle_at_abort
            && !(abort_ar_valid && abort_ar_addr == store.ar_log[i].addr)) begin
          fail($sformatf("dropped read %h issued after the abort", store.ar_log[i].addr));
        end
      end
    end

    // Every write piece once, and the memory image
    foreach (store.aw_log[i]) begin
      longint unsigned addr = store.aw_log[i].addr;
      if (aw_seen.exists(addr)) fail($sformatf("AW at %h issued twice", addr));
      aw_seen[addr] = store.aw_log[i].beats;
    end
    foreach (wr_recs[i]) begin
      wr_cmd_t cmd = wr_recs[i].cmd;
      split_request(cmd.addr, cmd.beats, pieces);
      foreach (pieces[p]) begin
        if (wr_recs[i].discarded) begin
          check(!aw_seen.exists(pieces[p].addr), $sformatf(
                "discarded write %h was issued", pieces[p].addr));
        end else begin
          check(aw_seen.exists(pieces[p].addr), $sformatf(
                "write piece %h never issued", pieces[p].addr));
          check(aw_seen[pieces[p].addr] == pieces[p].beats, $sformatf(
                "AW at %h beat count", pieces[p].addr));
          aw_seen.delete(pieces[p].addr);
        end
      end
      for (int b = 0; b < cmd.beats; b++) begin
        longint unsigned line = (cmd.addr >> 6) + b;
        bit errored = 1'b0;
        foreach (store.wr_err_log[e]) begin
          if (line >= (store.wr_err_log[e].addr >> 6)
              && line < (store.wr_err_log[e].addr >> 6) + store.wr_err_log[e].beats)
            errored = 1'b1;
        end
        if (wr_recs[i].discarded || errored) begin
          check(!store.line_stored.exists(line), $sformatf(
                "line %h written though discarded or failed", line));
        end else begin
          check(store.line_stored.exists(line) && store.line_stored[line] == 1, $sformatf(
                "line %h not written exactly once", line));
          check(store.read_line(line << 6) ==
                merge(store.background_line(line << 6), cmd.data[b], cmd.strb[b]), $sformatf(
                "line %h holds the wrong bytes", line));
        end
        if (!wr_recs[i].discarded && wr_recs[i].client != WrCmd && i >= wr_recs_counted) begin
          exp_bytes_wr += $countones(cmd.strb[b]);
          if (wr_recs[i].client == WrOut) exp_bytes_out += $countones(cmd.strb[b]);
        end
      end
    end
    if (aw_seen.size() != 0) fail("AW bursts that match no accepted write");
    foreach (store.line_stored[line]) begin
      if (!wr_line_owner.exists(line)) fail($sformatf("line %h written but never requested", line));
    end

    // Read error reports: one per failed burst that was not dropped
    foreach (store.rd_err_log[e]) begin
      longint unsigned addr = store.rd_err_log[e].addr;
      int idx = rd_line_owner[addr>>6];
      int found = -1;
      // A failed burst of a dropped read is reported only when its last beat
      // came in at least two cycles before the abort
      bit expect_report = !rd_recs[idx].dropped || (store.rd_done_cycle.exists(
          addr
      ) && store.rd_done_cycle[addr] < rd_recs[idx].drop_cycle);
      foreach (rd_reports[s]) if (rd_reports[s].addr == addr) found = s;
      if (found < 0) begin
        if (expect_report) fail($sformatf("no read error report for burst %h", addr));
      end else begin
        if (!expect_report) fail($sformatf("read error report for dropped burst %h", addr));
        check(rd_reports[found].client == rd_recs[idx].client, $sformatf(
              "read error %h client", addr));
        check(rd_reports[found].resp == store.rd_err_log[e].resp, $sformatf(
              "read error %h response", addr));
        check(rd_reports[found].tag == rd_recs[idx].tag, $sformatf("read error %h tag", addr));
        rd_reports.delete(found);
      end
    end
    if (rd_reports.size() != 0)
      fail($sformatf("read error report for %h without a failed burst", rd_reports[0].addr));

    // Write error reports: one per failed piece
    foreach (store.wr_err_log[e]) begin
      longint unsigned addr = store.wr_err_log[e].addr;
      int found = -1;
      foreach (wr_reports[s]) if (wr_reports[s].addr == addr) found = s;
      if (found < 0) fail($sformatf("no write error report for piece %h", addr));
      check(wr_reports[found].client == wr_owner_client(addr), $sformatf(
            "write error %h client", addr));
      check(wr_reports[found].resp == store.wr_err_log[e].resp, $sformatf(
            "write error %h response", addr));
      check(wr_reports[found].tag == '0, $sformatf("write error %h tag", addr));
      wr_reports.delete(found);
    end
    if (wr_reports.size() != 0)
      fail($sformatf("write error report for %h without a failed piece", wr_reports[0].addr));

    // Byte counters
    check(bytes_rd == 64 * rd_job_beats, $sformatf(
          "bytes_rd %0d, expected %0d", bytes_rd, 64 * rd_job_beats));
    check(bytes_wr == exp_bytes_wr, $sformatf("bytes_wr %0d, expected %0d", bytes_wr, exp_bytes_wr
          ));
    check(bytes_out == exp_bytes_out, $sformatf(
          "bytes_out %0d, expected %0d", bytes_out, exp_bytes_out));
    check(rd_idle == '1 && wr_idle == '1, "not idle at the end");
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencing helpers
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    while (!traffic_done()) @(posedge clk);
    wait_cycles(8);
    if (!traffic_done()) fail("traffic restarted after the drain");
  endtask

  task automatic do_reset(int unsigned cycles_low);
    // Assert between edges, as an asynchronous reset does
    #3;
    rst_n = 1'b0;
    repeat (cycles_low) @(posedge clk);
    @(negedge clk);
    @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic pulse_abort();
    @(negedge clk);
    abort = 1'b1;
    mem_cycle_at_abort = mem.cycle;
    @(negedge clk);
    abort = 1'b0;
  endtask

  task automatic clear_counters();
    @(negedge clk);
    cnt_clear = 1'b1;
    @(negedge clk);
    cnt_clear = 1'b0;
    rd_job_beats = 0;
    wr_recs_counted = wr_recs.size();
  endtask

  function automatic void clear_scoreboard();
    rd_recs.delete();
    wr_recs.delete();
    rd_line_owner.delete();
    wr_line_owner.delete();
    rd_err_seen.delete();
    wr_err_seen.delete();
    for (int c = 0; c < NumRdClients; c++) begin
      rd_plan[c].delete();
      rd_expect[c].delete();
      rd_expect_beat[c] = 0;
      rd_open[c] = -1;
    end
    for (int c = 0; c < NumWrClients; c++) begin
      wr_plan[c].delete();
      wr_data_plan[c].delete();
      wr_data_beat[c]  = 0;
      wr_pieces_out[c] = 0;
    end
    store.ar_log.delete();
    store.aw_log.delete();
    store.b_log.delete();
    store.rd_err_log.delete();
    store.wr_err_log.delete();
    store.line_stored.delete();
    store.rd_resp_sent.delete();
    store.rd_done_cycle.delete();
    store.line_data.delete();
    b_log_seen = 0;
    rd_job_beats = 0;
    wr_recs_counted = 0;
  endfunction

  // Random reads in private regions, some of them across a 4 KB boundary
  function automatic void plan_random_reads(int client, int unsigned count);
    longint unsigned base = take_region(count * 512 + 4096) + 64 * 7;
    for (int unsigned k = 0; k < count; k++) begin
      longint unsigned addr = base + 512 * k + 64 * $urandom_range(4);
      plan_read(client, addr, $urandom_range(4, 1), 8'($urandom));
    end
  endfunction

  function automatic void plan_random_writes(int client, int unsigned count);
    longint unsigned base = take_region(count * 512 + 4096) + 64 * 5;
    for (int unsigned k = 0; k < count; k++) begin
      longint unsigned addr = base + 512 * k + 64 * $urandom_range(4);
      plan_write(client, addr, $urandom_range(4, 1), $urandom_range(1));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Out-of-order and interleaved read data on every client, with writes beside
  task automatic test_ooo();
    store.rd_latency = 60;
    store.reorder = 1'b1;
    store.interleave = 1'b1;
    set_client_rates(20, 70, 20);
    for (int c = 0; c < NumRdClients; c++) plan_random_reads(c, 1000);
    for (int c = 0; c < NumWrClients; c++) plan_random_writes(c, 400);
    drain();
  endtask

  // Every length at every line around a 4 KB boundary, reads and writes
  task automatic test_split();
    store.rd_latency = 20;
    store.wr_latency = 20;
    set_client_rates(0, 90, 10);
    for (int c = 0; c < NumRdClients; c++) begin
      for (int beats = 1; beats <= 4; beats++) begin
        for (int line = 58; line <= 65; line++) begin
          longint unsigned page = take_region(8192);
          plan_read(c, page + 64 * line, beats, 8'(beats * 16 + line));
        end
      end
    end
    for (int c = 0; c < NumWrClients; c++) begin
      for (int beats = 1; beats <= 4; beats++) begin
        for (int line = 58; line <= 65; line++) begin
          longint unsigned page = take_region(8192);
          plan_write(c, page + 64 * line, beats, c != WrPart);
        end
      end
    end
    drain();
    begin
      int split_reads = 0;
      int split_writes = 0;
      foreach (store.ar_log[i]) begin
        longint unsigned addr = store.ar_log[i].addr;
        if (addr % 4096 == 0 && rd_recs[rd_line_owner[addr>>6]].addr != addr) split_reads++;
      end
      foreach (store.aw_log[i]) begin
        longint unsigned addr = store.aw_log[i].addr;
        if (addr % 4096 == 0 && wr_recs[wr_line_owner[addr>>6]].cmd.addr != addr) split_writes++;
      end
      // Per client: beats 2 to 4 from lines 61..63 cross (3 + 2 + 1 cases).
      // An unordered client cuts its reads itself, so the engine splits none.
      check(split_reads == (NumRdClients - $countones(qae_axi_pkg::RdUnordered)) * 6, $sformatf(
            "%0d split reads", split_reads));
      check(split_writes == NumWrClients * 6, $sformatf("%0d split writes", split_writes));
    end
  endtask

  // Heavy backpressure on every channel and every client
  task automatic test_backpressure();
    store.rd_latency = 40;
    store.wr_latency = 40;
    store.ar_ready_pct = 30;
    store.aw_ready_pct = 30;
    store.w_ready_pct = 40;
    store.r_valid_pct = 50;
    store.b_valid_pct = 50;
    set_client_rates(40, 25, 50);
    for (int c = 0; c < NumRdClients; c++) plan_random_reads(c, 400);
    for (int c = 0; c < NumWrClients; c++) plan_random_writes(c, 200);
    drain();

    // Counters restart from a clear while idle
    clear_counters();
    for (int c = 0; c < NumRdClients; c++) plan_random_reads(c, 40);
    for (int c = 0; c < NumWrClients; c++) plan_random_writes(c, 20);
    drain();
  endtask

  // Failed read bursts by address range and by count
  task automatic test_rd_err();
    int count_rule;
    longint unsigned slv_base = take_region(NumRdClients * 16384);
    longint unsigned dec_base = take_region(4096);
    store.rd_latency = 40;
    set_client_rates(10, 80, 10);

    // Each client streams over a SLVERR window that starts on a 4 KB
    // boundary and ends two lines into a burst
    for (int c = 0; c < NumRdClients; c++) begin
      longint unsigned region = slv_base + c * 16384;
      store.add_error(region + 4096, region + 8192 + 128, 1'b0, AxiRespSlvErr);
      for (int k = 0; k < 24; k++) plan_read(c, region + 4096 - 448 + 256 * k, 4, 8'(k));
    end
    store.add_error(dec_base + 64 * 3, dec_base + 64 * 9, 1'b0, AxiRespDecErr);
    for (int k = 0; k < 6; k++)
      plan_read(RdSpill, dec_base + 64 * 16 + 128 * k - 64 * 13, 2, 8'(100 + k));
    drain();
    check(store.rd_err_log.size() > 20, "too few failed read bursts");

    // A failed read that is the client's only one
    for (int c = 0; c < NumRdClients; c++) begin
      plan_read(c, dec_base + 64 * 40 + 256 * c, 2, 8'(200 + c));
      store.add_error(dec_base + 64 * 40 + 256 * c, dec_base + 64 * 41 + 256 * c, 1'b0,
                      AxiRespSlvErr);
      drain();
    end

    // Count based: the next bursts fail with DECERR
    store.add_error(0, 64'hFFFF_FFFF_FFFF, 1'b0, AxiRespDecErr, 7);
    count_rule = store.err_rules.size() - 1;
    for (int c = 0; c < NumRdClients; c++) plan_random_reads(c, 10);
    drain();
    check(store.err_rule_left(count_rule) == 0, "count-based read errors not all used");
  endtask

  // Failed write pieces by address range and by count
  task automatic test_wr_err();
    int count_rule;
    longint unsigned base = take_region(64 * 1024);
    store.wr_latency = 40;
    set_client_rates(10, 80, 10);
    store.add_error(base + 4096, base + 4096 + 64 * 10, 1'b1, AxiRespSlvErr);
    store.add_error(base + 8192, base + 8192 + 64 * 10, 1'b1, AxiRespDecErr);
    for (int c = 0; c < NumWrClients; c++) begin
      for (int k = 0; k < 12; k++) begin
        plan_write(c, base + 4096 - 64 * 5 + c * 4096 + 192 * k, 3, 1'b0);
      end
    end
    drain();
    check(store.wr_err_log.size() >= 6, "too few failed write pieces");

    // A failed write that is the client's only one, so the report races idle
    base = take_region(NumWrClients * 4096);
    for (int c = 0; c < NumWrClients; c++) begin
      plan_write(c, base + 4096 + 64 * 12, 1, 1'b1);
      store.add_error(base + 4096 + 64 * 12, base + 4096 + 64 * 13, 1'b1, AxiRespDecErr);
      drain();
      base += 4096;
    end

    store.add_error(0, 64'hFFFF_FFFF_FFFF, 1'b1, AxiRespSlvErr, 5);
    count_rule = store.err_rules.size() - 1;
    for (int c = 0; c < NumWrClients; c++) plan_random_writes(c, 10);
    drain();
    check(store.err_rule_left(count_rule) == 0, "count-based write errors not all used");
  endtask

  function automatic bit write_half_taken();
    for (int c = 0; c < NumWrClients; c++) begin
      if (c != WrCmd && wr_data_beat[c] != 0 && !wr_data_valid[c]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Abort with reads outstanding and writes buffered, once before any data
  // has returned and once with job data queued inside the engine
  task automatic test_abort();
    int dropped;
    int dropped_out;
    store.rd_latency   = 300;
    store.wr_latency   = 50;
    store.aw_ready_pct = 3;
    set_client_rates(0, 90, 0);
    for (int c = 0; c < NumRdClients; c++) plan_random_reads(c, 60);
    for (int c = 0; c < NumWrClients; c++) plan_random_writes(c, 20);
    wait_cycles(150);
    pulse_abort();
    dropped = 0;
    dropped_out = 0;
    foreach (rd_recs[i]) if (rd_recs[i].dropped) dropped++;
    foreach (mem.rd_q[i]) begin
      if (rd_recs[rd_line_owner[mem.rd_q[i].addr>>6]].dropped) dropped_out++;
    end
    check(dropped > RdSlots / 4, $sformatf("only %0d reads dropped", dropped));
    check(dropped_out > 0, "no dropped read was outstanding at the memory");
    check(wr_discard_candidates > 0, "no buffered write was left to discard");
    wr_discard_candidates = 0;
    store.aw_ready_pct = 90;

    // A new job starts while the dropped reads are still out
    wait_cycles(10);
    check(mem.rd_q.size() != 0, "dropped reads returned too early for this test");
    for (int c = 0; c < NumRdClients; c++) plan_random_reads(c, 30);
    for (int c = 0; c < NumWrClients; c++) plan_random_writes(c, 10);
    drain();
    final_checks();

    // Job clients stop taking data, so beats wait in the output queue and
    // the reorder buffer when the abort comes. Write clients stop inside a
    // burst.
    store.rd_latency = 60;
    set_client_rates(0, 90, 70);
    for (int c = 0; c < NumRdClients; c++) begin
      longint unsigned lo = next_region;
      plan_random_reads(c, 80);
      // Every RdSpill burst fails, some before the abort and some after it
      if (c == RdSpill) begin
        store.add_error(lo, next_region, 1'b0, AxiRespSlvErr);
      end
    end
    for (int c = 0; c < NumWrClients; c++) plan_random_writes(c, 40);
    wait_cycles(120);
    for (int c = 0; c < NumRdClients; c++) if (c != RdCmd) rd_ready_pct[c] = 0;
    for (
        int k = 0;
        k < 500 && (rd_data_valid & ~rd_data_ready & ~(NumRdClients'(1) << RdCmd)) == '0;
        k++
    ) begin
      @(posedge clk);
    end
    wait_cycles(10);
    check((rd_data_valid & ~(NumRdClients'(1) << RdCmd)) != '0,
          "no job read data waiting at the abort");
    // Freeze the write clients inside a burst, judged at the falling edge
    // when the client outputs have settled
    for (int attempt = 0; attempt < 50; attempt++) begin
      wr_data_gap_pct[WrOut]  = 100;
      wr_data_gap_pct[WrPart] = 100;
      wait_cycles(3);
      @(negedge clk);
      if (write_half_taken()) break;
      wr_data_gap_pct[WrOut]  = 70;
      wr_data_gap_pct[WrPart] = 70;
      for (int k = 0; k < 200 && wr_data_beat[WrOut] == 0 && wr_data_beat[WrPart] == 0; k++) begin
        @(posedge clk);
      end
    end
    pulse_abort();
    check(wr_partial_at_abort, "no half-taken write burst at the abort");
    set_client_rates(0, 90, 30);
    wait_cycles(5);
    for (int c = 0; c < NumRdClients; c++) plan_random_reads(c, 20);
    for (int c = 0; c < NumWrClients; c++) plan_random_writes(c, 20);
    drain();
    final_checks();

    // AWREADY returns in the abort cycle while a full job slot waits behind
    // the AW register, so the slot would be issued in that very cycle
    store.aw_ready_pct = 0;
    set_client_rates(0, 100, 0);
    plan_random_writes(WrOut, 3);
    wait_cycles(40);
    check(awvalid && !awready, "no write waiting on AW");
    @(negedge clk);
    store.aw_ready_pct = 100;
    pulse_abort();
    check(wr_discard_candidates > 0, "no full slot behind the AW register");
    drain();
  endtask

  // Reset in mid-traffic, then a request in the first cycle after it
  task automatic test_reset();
    store.rd_latency = 80;
    store.wr_latency = 40;
    set_client_rates(10, 80, 10);
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < NumRdClients; c++) plan_random_reads(c, 40);
      for (int c = 0; c < NumWrClients; c++) plan_random_writes(c, 15);
      wait_cycles(100 + 37 * round);
      do_reset(3 + round);
      clear_scoreboard();

      // Requests valid in the cycle reset is released
      begin
        longint unsigned rd_base = take_region(4096);
        longint unsigned wr_base = take_region(4096);
        wr_cmd_t cmd = make_write(wr_base + 64 * 62, 4, 1'b0);
        rd_plan[RdPagedec].push_back('{addr: rd_base + 64 * 61, beats: 4, tag: 8'h5A});
        wr_plan[WrOut].push_back(cmd);
        wr_data_plan[WrOut].push_back(cmd);
        rd_req_valid[RdPagedec] = 1'b1;
        rd_req[RdPagedec].addr = rd_base + 64 * 61;
        rd_req[RdPagedec].len = 2'd3;
        rd_req[RdPagedec].tag = 8'h5A;
        wr_req_valid[WrOut] = 1'b1;
        wr_req[WrOut].addr = cmd.addr;
        wr_req[WrOut].len = 2'd3;
        wr_data_valid[WrOut] = 1'b1;
        wr_data[WrOut].data = cmd.data[0];
        wr_data[WrOut].strb = cmd.strb[0];
        wr_data[WrOut].last = 1'b0;
      end
      check(bytes_rd == 0 && bytes_wr == 0 && bytes_out == 0, "byte counters not cleared by reset");
      wait_cycles(2);
      for (int c = 0; c < NumRdClients; c++) plan_random_reads(c, 20);
      drain();
      final_checks();
    end
  endtask

  // One client streaming back-to-back four-beat reads
  task automatic test_perf_rd(bit streams64);
    int unsigned requests = 2048;
    real rate;
    store.rd_latency = 200;
    store.ar_ready_pct = 90;
    store.aw_ready_pct = 90;
    store.w_ready_pct = 90;
    store.r_valid_pct = 100;
    store.b_valid_pct = 100;
    set_client_rates(0, 100, 0);
    if (!streams64) begin
      // Starts one line into a page, so every sixteenth request is split
      longint unsigned base = take_region(requests * 256 + 4096) + 64;
      for (int unsigned k = 0; k < requests; k++) plan_read(RdPagedec, base + 256 * k, 4, 8'(k));
    end else begin
      longint unsigned base[64];
      for (int s = 0; s < 64; s++) base[s] = take_region(requests / 64 * 256) + 64 * (s % 4);
      for (int unsigned k = 0; k < requests; k++) begin
        plan_read(RdMerge, base[k%64] + 256 * (k / 64), 4, 8'(k % 64));
      end
    end
    drain();
    rate = real'(rd_beats_total) / real'(rd_last_beat_cycle - rd_first_valid_cycle + 1);
    $display("PERF %s %0.3f target >= 0.90", test_name, rate);
    check(rate >= 0.90, $sformatf("read rate %0.3f below 0.90", rate));
  endtask

  // One client writing back-to-back four-beat bursts, measured over the
  // cycles in which WREADY was offered
  task automatic test_perf_wr();
    int unsigned requests = 2048;
    real rate;
    longint unsigned base = take_region(requests * 256 + 4096) + 64 * 2;
    store.wr_latency = 200;
    store.ar_ready_pct = 90;
    store.aw_ready_pct = 90;
    store.w_ready_pct = 90;
    store.r_valid_pct = 100;
    store.b_valid_pct = 100;
    set_client_rates(0, 100, 0);
    for (int unsigned k = 0; k < requests; k++) plan_write(WrPart, base + 256 * k, 4, 1'b1);
    drain();
    rate = real'(w_window_beats) / real'(w_ready_at_last);
    $display("%s: %0d W beats in %0d cycles, WREADY offered in %0d of them", test_name,
             w_window_beats, w_last_cycle - w_first_cycle + 1, w_ready_at_last);
    $display("PERF %s %0.3f target >= 0.90", test_name, rate);
    check(rate >= 0.90, $sformatf("write rate %0.3f below 0.90", rate));
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  // A build can leave out groups of tests, one bit of QAE_TEST_GROUPS for each.
  // The tests that are compiled in all land in one C++ coroutine, which g++
  // needs minutes per megabyte to compile, so CI builds the groups apart.
`ifdef QAE_TEST_GROUPS
  localparam bit [3:0] TestGroups = `QAE_TEST_GROUPS;
`else
  localparam bit [3:0] TestGroups = '1;
`endif

`define TB_AXI_TEST(group, call) \
  if (TestGroups[group]) call; \
  else fail({test_name, " is not compiled into this build"});

  initial begin
    automatic int unsigned seed = 1;
    abort = 1'b0;
    cnt_clear = 1'b0;
    rd_req_valid = '0;
    rd_req = '0;
    foreach (rd_open[c]) rd_open[c] = -1;
    rd_data_ready = '0;
    wr_req_valid = '0;
    wr_req = '0;
    wr_data_valid = '0;
    wr_data = '0;
    set_client_rates(0, 100, 0);
    store = new();
    store.unique_write_ids = 1'b1;
    store.beat_errors = 1'b1;
    mem.store = store;
    if (!$value$plusargs("test=%s", test_name)) test_name = "axi_ooo";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    wait_cycles(3);
    do_reset(2);
    wait_cycles(2);

    case (test_name)
      "axi_ooo": `TB_AXI_TEST(1, test_ooo())
      "axi_split": `TB_AXI_TEST(2, test_split())
      "axi_backpressure": `TB_AXI_TEST(2, test_backpressure())
      "axi_rd_err": `TB_AXI_TEST(2, test_rd_err())
      "axi_wr_err": `TB_AXI_TEST(3, test_wr_err())
      "axi_abort": `TB_AXI_TEST(0, test_abort())
      "axi_reset": `TB_AXI_TEST(1, test_reset())
      "perf_axi_rd_single": `TB_AXI_TEST(3, test_perf_rd(1'b0))
      "perf_axi_rd_64streams": `TB_AXI_TEST(3, test_perf_rd(1'b1))
      "perf_axi_wr": `TB_AXI_TEST(3, test_perf_wr())
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (test_name != "axi_reset") final_checks();
    check(checks > 0, "no check ran");
    $display("%s: %0d checks, %0d read beats, %0d write beats", test_name, checks, rd_beats_total,
             store.w_beats);
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
