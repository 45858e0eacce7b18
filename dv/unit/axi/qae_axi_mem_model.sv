// Behavioural AXI4 memory of the qae_axi unit testbench

// Model state is updated in a fixed order within one edge, and its settings
// start from their declared values
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module qae_axi_mem_model
  import qae_pkg::*;
  import qae_axi_tb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [  AxiIdW-1:0] awid_i,
    input  logic [AxiAddrW-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic [         3:0] awcache_i,
    input  logic [         2:0] awprot_i,
    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [AxiDataW-1:0] wdata_i,
    input  logic [AxiStrbW-1:0] wstrb_i,
    input  logic                wlast_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    output logic [  AxiIdW-1:0] bid_o,
    output logic [         1:0] bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i,
    input  logic [  AxiIdW-1:0] arid_i,
    input  logic [AxiAddrW-1:0] araddr_i,
    input  logic [         7:0] arlen_i,
    input  logic [         2:0] arsize_i,
    input  logic [         1:0] arburst_i,
    input  logic [         3:0] arcache_i,
    input  logic [         2:0] arprot_i,
    input  logic                arvalid_i,
    output logic                arready_o,
    output logic [  AxiIdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,
    output logic                rvalid_o,
    input  logic                rready_i
);

  // Settings, changed by the tests between phases
  int unsigned rd_latency = 200;
  int unsigned wr_latency = 200;
  int unsigned ar_stall_pct = 10;
  int unsigned aw_stall_pct = 10;
  int unsigned w_stall_pct = 10;
  int unsigned r_gap_pct = 10;
  int unsigned b_gap_pct = 10;
  bit reorder = 1'b1;
  bit interleave = 1'b1;

  // Error injection
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0]      resp;
    bit              write;
  } err_range_t;

  err_range_t err_ranges[$];
  int unsigned rd_err_count = 0;
  logic [1:0] rd_err_count_resp = AxiRespSlvErr;
  int unsigned wr_err_count = 0;
  logic [1:0] wr_err_count_resp = AxiRespSlvErr;

  // Storage and what happened to it
  line_t lines[longint unsigned];
  int unsigned write_count[longint unsigned];
  logic [1:0] rd_resp_sent[longint unsigned];
  longint unsigned rd_done_cycle[longint unsigned];

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    logic [1:0]      resp;
    longint unsigned time_cycle;
  } burst_log_t;

  burst_log_t ar_log[$];
  burst_log_t aw_log[$];
  burst_log_t rd_err_log[$];
  burst_log_t wr_err_log[$];
  burst_log_t b_log[$];

  longint unsigned cycle = 0;
  longint unsigned r_beats = 0;
  longint unsigned w_beats = 0;
  longint unsigned wready_cycles = 0;
  int unsigned errors = 0;

  // Outstanding bursts
  typedef struct {
    int unsigned     serial;
    logic [5:0]      id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    logic [1:0]      resp[4];
    longint unsigned ready_cycle;
  } rd_burst_t;

  typedef struct {
    logic [5:0]      id;
    longint unsigned addr;
    int unsigned     beats;
    logic [1:0]      resp;
  } aw_entry_t;

  typedef struct {
    line_t       data[4];
    strb_t       strb[4];
    int unsigned beats;
  } w_burst_t;

  typedef struct {
    logic [5:0]      id;
    logic [1:0]      resp;
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned ready_cycle;
  } b_entry_t;

  rd_burst_t rd_out[$];
  aw_entry_t aw_q[$];
  w_burst_t w_done[$];
  w_burst_t w_cur;
  b_entry_t b_out[$];
  bit [63:0] rd_ids;
  bit [63:0] wr_ids;
  int unsigned serial = 0;
  int unsigned r_serial;
  bit r_active;
  int unsigned b_index;

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED: memory model: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endfunction

  function automatic line_t line_data(longint unsigned line);
    return lines.exists(line) ? lines[line] : pattern(line);
  endfunction

  function automatic logic [1:0] range_resp(longint unsigned addr, bit write);
    foreach (err_ranges[i]) begin
      if (err_ranges[i].write == write && addr >= err_ranges[i].lo && addr < err_ranges[i].hi) begin
        return err_ranges[i].resp;
      end
    end
    return AxiRespOkay;
  endfunction

  // Bursts not yet fully returned, for the idle checks
  function automatic bit rd_outstanding(longint unsigned lo, longint unsigned hi);
    foreach (rd_out[i]) begin
      if (rd_out[i].addr >= lo && rd_out[i].addr < hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned rd_outstanding_count();
    return rd_out.size();
  endfunction

  function automatic void clear_state();
    rd_out.delete();
    aw_q.delete();
    w_done.delete();
    w_cur.beats = 0;
    b_out.delete();
    rd_ids   = '0;
    wr_ids   = '0;
    r_active = 1'b0;
  endfunction

  function automatic void check_addr(string channel, logic [AxiAddrW-1:0] addr, logic [7:0] len,
                                     logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                     logic [2:0] prot);
    if (size != 3'd6) fail($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", channel, burst));
    if (cache != 4'b0011 || prot != 3'b000) fail($sformatf("%s cache or prot", channel));
    if (len > 3) fail($sformatf("%s len %0d", channel, len));
    if (addr[5:0] != 0) fail($sformatf("%s address %h not line aligned", channel, addr));
    if ((addr % 4096) + 64 * (len + 1) > 4096) begin
      fail($sformatf("%s burst at %h len %0d crosses 4 KB", channel, addr, len));
    end
  endfunction

  // Payload hold checks on the master's channels
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic [AxiIdW+AxiAddrW+7:0] ar_hold_q;
  logic [AxiIdW+AxiAddrW+7:0] aw_hold_q;
  logic [AxiDataW+AxiStrbW:0] w_hold_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      cycle++;

      // Valid must be held with a stable payload until ready
      if (ar_wait_q && (!arvalid_i || ar_hold_q != {arid_i, araddr_i, arlen_i}))
        fail("AR dropped or changed");
      if (aw_wait_q && (!awvalid_i || aw_hold_q != {awid_i, awaddr_i, awlen_i}))
        fail("AW dropped or changed");
      if (w_wait_q && (!wvalid_i || w_hold_q != {wdata_i, wstrb_i, wlast_i}))
        fail("W dropped or changed");
      ar_wait_q <= arvalid_i && !arready_o;
      aw_wait_q <= awvalid_i && !awready_o;
      w_wait_q  <= wvalid_i && !wready_o;
      ar_hold_q <= {arid_i, araddr_i, arlen_i};
      aw_hold_q <= {awid_i, awaddr_i, awlen_i};
      w_hold_q  <= {wdata_i, wstrb_i, wlast_i};

      // AR
      if (arvalid_i && arready_o) begin
        rd_burst_t burst;
        bit count_err;
        check_addr("AR", araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i);
        if (rd_ids[arid_i]) fail($sformatf("AR ID %0d already outstanding", arid_i));
        rd_ids[arid_i] = 1'b1;
        burst.serial = serial++;
        burst.id = arid_i;
        burst.addr = araddr_i;
        burst.beats = arlen_i + 1;
        burst.sent = 0;
        burst.ready_cycle = cycle + rd_latency;
        count_err = (rd_err_count != 0);
        if (count_err) rd_err_count--;
        for (int b = 0; b < 4; b++) begin
          burst.resp[b] = count_err ? rd_err_count_resp : range_resp(burst.addr + 64 * b, 1'b0);
        end
        rd_out.push_back(burst);
        ar_log.push_back('{addr: burst.addr, beats: burst.beats, resp: AxiRespOkay,
                         time_cycle: cycle});
        begin
          automatic logic [1:0] first_err = AxiRespOkay;
          for (int b = 0; b < burst.beats; b++) begin
            if (first_err == AxiRespOkay && burst.resp[b] != AxiRespOkay) first_err = burst.resp[b];
          end
          if (first_err != AxiRespOkay) begin
            rd_err_log.push_back('{addr: burst.addr, beats: burst.beats, resp: first_err,
                                 time_cycle: cycle});
          end
        end
      end
      arready_o <= !pct_hit(ar_stall_pct);

      // R
      if (rvalid_o && rready_i) begin
        automatic int idx = -1;
        foreach (rd_out[i]) if (rd_out[i].serial == r_serial) idx = i;
        if (idx < 0) fail("R beat of an unknown burst");
        rd_resp_sent[(rd_out[idx].addr>>6)+rd_out[idx].sent] = rresp_o;
        rd_out[idx].sent++;
        r_beats++;
        if (rd_out[idx].sent == rd_out[idx].beats) begin
          rd_done_cycle[rd_out[idx].addr] = cycle;
          rd_ids[rd_out[idx].id] = 1'b0;
          rd_out.delete(idx);
          r_active = 1'b0;
        end
      end
      if (!rvalid_o || rready_i) begin
        automatic int pick = -1;
        automatic int ready_count = 0;
        if (!pct_hit(r_gap_pct)) begin
          // Finish the open burst when interleaving is off
          if (!interleave && r_active) begin
            foreach (rd_out[i]) if (rd_out[i].serial == r_serial) pick = i;
          end else begin
            foreach (rd_out[i]) begin
              if (rd_out[i].ready_cycle <= cycle) begin
                ready_count++;
                if (pick < 0 || (reorder && $urandom_range(ready_count - 1) == 0)) pick = i;
              end
            end
          end
        end
        if (pick >= 0) begin
          automatic longint unsigned line = (rd_out[pick].addr >> 6) + rd_out[pick].sent;
          r_serial = rd_out[pick].serial;
          r_active = 1'b1;
          rvalid_o <= 1'b1;
          rid_o    <= rd_out[pick].id;
          rdata_o  <= line_data(line);
          rresp_o  <= rd_out[pick].resp[rd_out[pick].sent];
          rlast_o  <= (rd_out[pick].sent + 1 == rd_out[pick].beats);
        end else begin
          rvalid_o <= 1'b0;
          rdata_o  <= 'x;
          rid_o    <= 'x;
        end
      end

      // AW and W
      if (awvalid_i && awready_o) begin
        aw_entry_t entry;
        bit count_err;
        check_addr("AW", awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i);
        if (wr_ids[awid_i]) fail($sformatf("AW ID %0d already outstanding", awid_i));
        wr_ids[awid_i] = 1'b1;
        entry.id = awid_i;
        entry.addr = awaddr_i;
        entry.beats = awlen_i + 1;
        count_err = (wr_err_count != 0);
        if (count_err) wr_err_count--;
        entry.resp = count_err ? wr_err_count_resp : AxiRespOkay;
        for (int b = 0; b < entry.beats && entry.resp == AxiRespOkay; b++) begin
          entry.resp = range_resp(entry.addr + 64 * b, 1'b1);
        end
        aw_q.push_back(entry);
        aw_log.push_back('{addr: entry.addr, beats: entry.beats, resp: entry.resp,
                         time_cycle: cycle});
      end
      if (wready_o) wready_cycles++;
      if (wvalid_i && wready_o) begin
        if (w_cur.beats == 4) fail("W burst longer than four beats");
        w_cur.data[w_cur.beats] = wdata_i;
        w_cur.strb[w_cur.beats] = wstrb_i;
        w_cur.beats++;
        w_beats++;
        if (wlast_i) begin
          w_done.push_back(w_cur);
          w_cur.beats = 0;
        end
      end
      while (aw_q.size() != 0 && w_done.size() != 0) begin
        automatic aw_entry_t entry = aw_q.pop_front();
        automatic w_burst_t  wb = w_done.pop_front();
        if (wb.beats != entry.beats) begin
          fail($sformatf(
               "AW at %h has %0d beats but W brought %0d", entry.addr, entry.beats, wb.beats));
        end
        if (entry.resp == AxiRespOkay) begin
          for (int b = 0; b < entry.beats; b++) begin
            automatic longint unsigned line = (entry.addr >> 6) + b;
            lines[line] = merge(line_data(line), wb.data[b], wb.strb[b]);
            if (write_count.exists(line)) write_count[line]++;
            else write_count[line] = 1;
          end
        end else begin
          wr_err_log.push_back('{addr: entry.addr, beats: entry.beats, resp: entry.resp,
                               time_cycle: cycle});
        end
        b_out.push_back('{id: entry.id, resp: entry.resp, addr: entry.addr, beats: entry.beats,
                        ready_cycle: cycle + wr_latency});
      end
      awready_o <= !pct_hit(aw_stall_pct);
      wready_o  <= !pct_hit(w_stall_pct);

      // B
      if (bvalid_o && bready_i) begin
        wr_ids[b_out[b_index].id] = 1'b0;
        b_log.push_back('{addr: b_out[b_index].addr, beats: b_out[b_index].beats,
                        resp: b_out[b_index].resp, time_cycle: cycle});
        b_out.delete(b_index);
      end
      if (!bvalid_o || bready_i) begin
        automatic int pick = -1;
        automatic int ready_count = 0;
        if (!pct_hit(b_gap_pct)) begin
          foreach (b_out[i]) begin
            if (b_out[i].ready_cycle <= cycle) begin
              ready_count++;
              if (pick < 0 || (reorder && $urandom_range(ready_count - 1) == 0)) pick = i;
            end
          end
        end
        if (pick >= 0) begin
          b_index = pick;
          bvalid_o <= 1'b1;
          bid_o    <= b_out[pick].id;
          bresp_o  <= b_out[pick].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
