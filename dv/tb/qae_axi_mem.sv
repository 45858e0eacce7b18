// AXI4 slave memory model of the unit and top-level testbenches
`include "qae_assert.svh"

// The model keeps its queues in one procedural block, where blocking updates
// are intended.
/* verilator lint_off BLKSEQ */

module qae_axi_mem
  import qae_pkg::*;
  import qae_env_pkg::*;
#(
    parameter int unsigned MaxReads = RdSlots
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  AxiIdW-1:0] axi_awid_i,
    input  logic [AxiAddrW-1:0] axi_awaddr_i,
    input  logic [         7:0] axi_awlen_i,
    input  logic [         2:0] axi_awsize_i,
    input  logic [         1:0] axi_awburst_i,
    input  logic [         3:0] axi_awcache_i,
    input  logic [         2:0] axi_awprot_i,
    input  logic                axi_awvalid_i,
    output logic                axi_awready_o,
    input  logic [AxiDataW-1:0] axi_wdata_i,
    input  logic [AxiStrbW-1:0] axi_wstrb_i,
    input  logic                axi_wlast_i,
    input  logic                axi_wvalid_i,
    output logic                axi_wready_o,
    output logic [  AxiIdW-1:0] axi_bid_o,
    output logic [         1:0] axi_bresp_o,
    output logic                axi_bvalid_o,
    input  logic                axi_bready_i,
    input  logic [  AxiIdW-1:0] axi_arid_i,
    input  logic [AxiAddrW-1:0] axi_araddr_i,
    input  logic [         7:0] axi_arlen_i,
    input  logic [         2:0] axi_arsize_i,
    input  logic [         1:0] axi_arburst_i,
    input  logic [         3:0] axi_arcache_i,
    input  logic [         2:0] axi_arprot_i,
    input  logic                axi_arvalid_i,
    output logic                axi_arready_o,
    output logic [  AxiIdW-1:0] axi_rid_o,
    output logic [AxiDataW-1:0] axi_rdata_o,
    output logic [         1:0] axi_rresp_o,
    output logic                axi_rlast_o,
    output logic                axi_rvalid_o,
    input  logic                axi_rready_i
);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] SizeLine = 3'd6;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  typedef struct {
    int unsigned       serial;
    logic [AxiIdW-1:0] id;
    longint unsigned   addr;
    int unsigned       len;
    int unsigned       beat;
    logic [1:0]        resp;
    logic [1:0]        beat_resp[AxiMaxBeats];
    longint unsigned   due;
    longint unsigned   aw_cycle;
    bit [511:0]        data[AxiMaxBeats];
    bit [63:0]         strb[AxiMaxBeats];
  } burst_t;

  typedef struct {
    bit [511:0]      data;
    bit [63:0]       strb;
    bit              last;
    longint unsigned cycle;
    longint unsigned offered;
  } wbeat_t;

  // Set by the testbench before reset ends. The self-test clears
  // rules_on while it offers illegal bursts on purpose.
  qae_mem_store            store;
  bit                      rules_on = 1'b1;

  burst_t                  rd_q            [$];
  burst_t                  aw_q            [$];
  burst_t                  wr_q            [$];
  wbeat_t                  w_q             [$];
  int unsigned             w_beats_open;
  int                      r_cur;
  int                      b_cur;
  int unsigned             serial;
  int unsigned             r_open;
  bit                      r_open_valid;
  longint unsigned         cycle;

  // Handshake stability of the engine's requests
  bit                      ar_wait;
  bit                      aw_wait;
  bit                      w_wait;
  logic            [ 73:0] ar_held;
  logic            [ 73:0] aw_held;
  logic            [576:0] w_held;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic logic [73:0] ar_bits();
    return {
      axi_arid_i,
      axi_araddr_i,
      axi_arlen_i,
      axi_arsize_i,
      axi_arburst_i,
      axi_arcache_i,
      axi_arprot_i
    };
  endfunction

  function automatic logic [73:0] aw_bits();
    return {
      axi_awid_i,
      axi_awaddr_i,
      axi_awlen_i,
      axi_awsize_i,
      axi_awburst_i,
      axi_awcache_i,
      axi_awprot_i
    };
  endfunction

  // Rules every address burst of the engine follows
  function automatic void check_burst(string channel, longint unsigned addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                      logic [2:0] prot);
    if (len > 8'(AxiMaxBeats - 1))
      store.protocol_error($sformatf("%s len %0d above %0d", channel, len, AxiMaxBeats - 1));
    if (size != SizeLine) store.protocol_error($sformatf("%s size %0d", channel, size));
    if (burst != BurstIncr) store.protocol_error($sformatf("%s burst type %0d", channel, burst));
    if (cache != CacheModifiable) store.protocol_error($sformatf("%s cache 0x%0x", channel, cache));
    if (prot != 3'd0) store.protocol_error($sformatf("%s prot %0d", channel, prot));
    if (addr[5:0] != 0)
      store.protocol_error($sformatf("%s address 0x%0x not line aligned", channel, addr));
    if ((addr & 64'hFFF) + 64 * (longint'(len) + 1) > 64'h1000)
      store.protocol_error($sformatf("%s burst at 0x%0x len %0d crosses 4 KB", channel, addr, len));
  endfunction

  task automatic accept_ar();
    burst_t b;
    check_burst("AR", longint'(axi_araddr_i), axi_arlen_i, axi_arsize_i, axi_arburst_i,
                axi_arcache_i, axi_arprot_i);
    foreach (rd_q[i])
      if (rd_q[i].id == axi_arid_i)
        store.protocol_error($sformatf("AR ID %0d reused while outstanding", axi_arid_i));
    if (rd_q.size() >= MaxReads)
      store.protocol_error($sformatf("more than %0d reads outstanding", MaxReads));
    b.serial = serial++;
    b.id = axi_arid_i;
    b.addr = longint'(axi_araddr_i);
    b.len = int'(axi_arlen_i) & 3;
    b.beat = 0;
    b.due = cycle + longint'(store.rd_latency);
    b.aw_cycle = 0;
    b.resp = AxiRespOkay;
    if (store.beat_errors) begin
      for (int i = 0; i <= int'(b.len); i++) begin
        b.beat_resp[i] = store.beat_resp(b.addr + 64 * longint'(i));
        if (b.resp == AxiRespOkay) b.resp = b.beat_resp[i];
      end
    end
    if (b.resp == AxiRespOkay) begin
      b.resp = store.burst_resp(b.addr, 64 * (b.len + 1), 1'b0);
      for (int i = 0; i < AxiMaxBeats; i++) b.beat_resp[i] = b.resp;
    end
    store.note_burst(b.addr, 64 * (b.len + 1), 1'b0);
    store.rd_bursts++;
    store.ar_log.push_back('{b.addr, b.len + 1, AxiRespOkay, cycle});
    if (b.resp != AxiRespOkay) store.rd_err_log.push_back('{b.addr, b.len + 1, b.resp, cycle});
    rd_q.push_back(b);
  endtask

  task automatic accept_aw();
    burst_t b;
    check_burst("AW", longint'(axi_awaddr_i), axi_awlen_i, axi_awsize_i, axi_awburst_i,
                axi_awcache_i, axi_awprot_i);
    if (store.unique_write_ids) begin
      foreach (aw_q[i])
        if (aw_q[i].id == axi_awid_i)
          store.protocol_error($sformatf("AW ID %0d reused while outstanding", axi_awid_i));
      foreach (wr_q[i])
        if (wr_q[i].id == axi_awid_i)
          store.protocol_error($sformatf("AW ID %0d reused while outstanding", axi_awid_i));
    end
    b.serial = serial++;
    b.id = axi_awid_i;
    b.addr = longint'(axi_awaddr_i);
    b.len = int'(axi_awlen_i) & 3;
    b.beat = 0;
    b.due = 0;
    b.aw_cycle = cycle;
    b.resp = AxiRespOkay;
    store.note_burst(b.addr, 64 * (b.len + 1), 1'b1);
    store.wr_bursts++;
    store.aw_log.push_back('{b.addr, b.len + 1, AxiRespOkay, cycle});
    aw_q.push_back(b);
  endtask

  // W beats belong to address bursts in AW order. Where the AW is already
  // known each beat is checked against its length, otherwise the count is
  // checked once both are in.
  task automatic accept_w();
    wbeat_t beat;
    int     owner;
    beat.data = axi_wdata_i;
    beat.strb = axi_wstrb_i;
    beat.last = axi_wlast_i;
    beat.cycle = cycle;
    beat.offered = store.wready_cycles;
    owner = 0;
    foreach (w_q[i]) if (w_q[i].last) owner++;
    if (owner < aw_q.size()) begin
      if (axi_wlast_i != (w_beats_open == aw_q[owner].len))
        store.protocol_error($sformatf(
                             "WLAST %0d on beat %0d of a %0d-beat burst at 0x%0x",
                             axi_wlast_i,
                             w_beats_open,
                             aw_q[owner].len + 1,
                             aw_q[owner].addr
                             ));
    end else if (w_beats_open >= AxiMaxBeats) begin
      store.protocol_error("W burst longer than four beats");
    end
    w_beats_open = axi_wlast_i ? 0 : w_beats_open + 1;
    store.w_beats++;
    w_q.push_back(beat);
  endtask

  // Pairs address bursts with complete data bursts. The data reaches memory
  // when its write response is taken.
  task automatic pair_writes();
    while (aw_q.size() != 0) begin
      int last_at;
      burst_t b;
      last_at = -1;
      foreach (w_q[i]) begin
        if (w_q[i].last) begin
          last_at = i;
          break;
        end
      end
      if (last_at < 0) break;
      b = aw_q.pop_front();
      if (last_at != int'(b.len))
        store.protocol_error($sformatf(
                             "AW at 0x%0x len %0d got %0d W beats", b.addr, b.len, last_at + 1));
      for (int i = 0; i <= last_at; i++) begin
        wbeat_t beat;
        longint unsigned line;
        beat = w_q.pop_front();
        if (i < AxiMaxBeats) begin
          b.data[i] = beat.data;
          b.strb[i] = beat.strb;
        end
        line = (b.addr >> 6) + longint'(i);
        if (beat.strb != 0) store.check_write_beat(line << 6);
        store.note_w_beat(line << 6, beat.cycle, beat.offered, $countones(beat.strb));
        if (store.line_writes.exists(line)) store.line_writes[line]++;
        else store.line_writes[line] = 1;
        store.line_aw_cycle[line] = b.aw_cycle;
      end
      b.resp = store.burst_resp(b.addr, 64 * (b.len + 1), 1'b1);
      b.due  = cycle + longint'(store.wr_latency);
      if (b.resp != AxiRespOkay) store.wr_err_log.push_back('{b.addr, b.len + 1, b.resp, cycle});
      wr_q.push_back(b);
    end
  endtask

  // Index of a burst that is due and the oldest of its ID, or -1. Without
  // reordering it is the oldest burst that is due.
  function automatic int pick(ref burst_t q[$]);
    int candidates[$];
    foreach (q[i]) begin
      bit older;
      if (q[i].due > cycle) continue;
      older = 1'b0;
      for (int j = 0; j < i; j++) if (q[j].id == q[i].id) older = 1'b1;
      if (!older) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (!store.reorder) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  task automatic drive_r();
    axi_rvalid_o <= 1'b0;
    axi_rlast_o  <= 1'b0;
    r_cur = -1;
    if (!chance(store.r_valid_pct)) return;
    if (!store.interleave && r_open_valid) begin
      foreach (rd_q[i]) if (rd_q[i].serial == r_open) r_cur = i;
    end else begin
      r_cur = pick(rd_q);
    end
    if (r_cur < 0) return;
    r_open = rd_q[r_cur].serial;
    r_open_valid = 1'b1;
    axi_rvalid_o <= 1'b1;
    axi_rid_o    <= rd_q[r_cur].id;
    axi_rresp_o  <= rd_q[r_cur].beat_resp[rd_q[r_cur].beat];
    axi_rlast_o  <= rd_q[r_cur].beat == rd_q[r_cur].len;
    axi_rdata_o  <= store.read_line(rd_q[r_cur].addr + 64 * longint'(rd_q[r_cur].beat));
  endtask

  task automatic drive_b();
    axi_bvalid_o <= 1'b0;
    b_cur = -1;
    if (!chance(store.b_valid_pct)) return;
    b_cur = pick(wr_q);
    if (b_cur < 0) return;
    axi_bvalid_o <= 1'b1;
    axi_bid_o    <= wr_q[b_cur].id;
    axi_bresp_o  <= wr_q[b_cur].resp;
  endtask

  task automatic finish_r_beat();
    longint unsigned line;
    line = (rd_q[r_cur].addr >> 6) + longint'(rd_q[r_cur].beat);
    if (store.line_reads.exists(line)) store.line_reads[line]++;
    else store.line_reads[line] = 1;
    store.note_data(line << 6, 1'b0);
    store.rd_resp_sent[line] = rd_q[r_cur].beat_resp[rd_q[r_cur].beat];
    store.r_beats++;
    if (rd_q[r_cur].beat == rd_q[r_cur].len) begin
      store.rd_done_cycle[rd_q[r_cur].addr] = cycle;
      rd_q.delete(r_cur);
      r_open_valid = 1'b0;
    end else begin
      rd_q[r_cur].beat++;
    end
  endtask

  task automatic finish_b();
    burst_t b;
    b = wr_q[b_cur];
    wr_q.delete(b_cur);
    store.b_log.push_back('{b.addr, b.len + 1, b.resp, cycle});
    for (int i = 0; i <= int'(b.len); i++) begin
      longint unsigned line;
      line = (b.addr >> 6) + longint'(i);
      store.line_b_cycle[line] = cycle;
      store.note_data(line << 6, 1'b1);
      if (b.resp == AxiRespOkay) begin
        store.write_strb(line << 6, b.data[i], b.strb[i]);
        if (store.line_stored.exists(line)) store.line_stored[line]++;
        else store.line_stored[line] = 1;
      end
    end
  endtask

  task automatic check_known();
    if ($isunknown({axi_arvalid_i, axi_awvalid_i, axi_wvalid_i, axi_rready_i, axi_bready_i}))
      store.protocol_error("X on a valid or ready of the master");
    if (axi_arvalid_i && $isunknown(ar_bits())) store.protocol_error("X on AR while valid");
    if (axi_awvalid_i && $isunknown(aw_bits())) store.protocol_error("X on AW while valid");
    if (axi_wvalid_i && $isunknown({axi_wstrb_i, axi_wlast_i}))
      store.protocol_error("X on W while valid");
  endtask

  // Valid held until taken, payload unchanged
  task automatic check_stable();
    if (ar_wait && !(axi_arvalid_i && ar_bits() === ar_held))
      store.protocol_error("AR dropped or changed before it was taken");
    if (aw_wait && !(axi_awvalid_i && aw_bits() === aw_held))
      store.protocol_error("AW dropped or changed before it was taken");
    if (w_wait && !(axi_wvalid_i && {axi_wdata_i, axi_wstrb_i, axi_wlast_i} === w_held))
      store.protocol_error("W dropped or changed before it was taken");
    ar_wait = axi_arvalid_i && !axi_arready_o;
    aw_wait = axi_awvalid_i && !axi_awready_o;
    w_wait  = axi_wvalid_i && !axi_wready_o;
    ar_held = ar_bits();
    aw_held = aw_bits();
    w_held  = {axi_wdata_i, axi_wstrb_i, axi_wlast_i};
  endtask

  // A reset of the block resets the interconnect with it, so every
  // outstanding transaction is dropped here.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q.delete();
      aw_q.delete();
      wr_q.delete();
      w_q.delete();
      w_beats_open = 0;
      r_cur        = -1;
      r_open_valid = 1'b0;
      b_cur        = -1;
      ar_wait      = 1'b0;
      aw_wait      = 1'b0;
      w_wait       = 1'b0;
      axi_arready_o <= 1'b0;
      axi_awready_o <= 1'b0;
      axi_wready_o  <= 1'b0;
      axi_rvalid_o  <= 1'b0;
      axi_rlast_o   <= 1'b0;
      axi_rid_o     <= '0;
      axi_rresp_o   <= '0;
      axi_rdata_o   <= '0;
      axi_bvalid_o  <= 1'b0;
      axi_bid_o     <= '0;
      axi_bresp_o   <= '0;
    end else if (store != null) begin
      cycle = cycle + 1;
      store.cycle = cycle;
      check_known();
      check_stable();

      // Transfers of this edge
      if (axi_wready_o) store.wready_cycles++;
      if (axi_arvalid_i && axi_arready_o) accept_ar();
      if (axi_awvalid_i && axi_awready_o) accept_aw();
      if (axi_wvalid_i && axi_wready_o) accept_w();
      if (axi_rvalid_o && axi_rready_i) finish_r_beat();
      if (axi_bvalid_o && axi_bready_i) finish_b();
      pair_writes();

      // Outputs of the next cycle
      axi_arready_o <= chance(store.ar_ready_pct);
      axi_awready_o <= chance(store.aw_ready_pct);
      axi_wready_o  <= chance(store.w_ready_pct);
      if (!axi_rvalid_o || axi_rready_i) drive_r();
      if (!axi_bvalid_o || axi_bready_i) drive_b();
    end
  end

  initial begin
    cycle = 0;
    serial = 0;
  end

  // Handshakes
  `QAE_ASSERT_HANDSHAKE(ArHandshake, axi_arvalid_i, axi_arready_o, ar_bits())
  `QAE_ASSERT_HANDSHAKE(AwHandshake, axi_awvalid_i, axi_awready_o, aw_bits())
  `QAE_ASSERT_HANDSHAKE(WHandshake, axi_wvalid_i, axi_wready_o, {axi_wdata_i, axi_wstrb_i,
                                                                 axi_wlast_i})
  `QAE_ASSERT_HANDSHAKE(RHandshake, axi_rvalid_o, axi_rready_i, {axi_rid_o, axi_rdata_o,
                                                                 axi_rresp_o, axi_rlast_o})
  `QAE_ASSERT_HANDSHAKE(BHandshake, axi_bvalid_o, axi_bready_i, {axi_bid_o, axi_bresp_o})
  `QAE_ASSERT(ArLenLegal, rules_on && axi_arvalid_i |-> axi_arlen_i < 8'(AxiMaxBeats))
  `QAE_ASSERT(AwLenLegal, rules_on && axi_awvalid_i |-> axi_awlen_i < 8'(AxiMaxBeats))
  `QAE_ASSERT(
      ArNo4kCross,
      rules_on && axi_arvalid_i |-> {1'b0, axi_araddr_i[11:6]} + {1'b0, axi_arlen_i[5:0]} < 7'd64)
  `QAE_ASSERT(
      AwNo4kCross,
      rules_on && axi_awvalid_i |-> {1'b0, axi_awaddr_i[11:6]} + {1'b0, axi_awlen_i[5:0]} < 7'd64)
  `QAE_ASSERT(ArSizeLine, rules_on && axi_arvalid_i |-> axi_arsize_i == SizeLine)
  `QAE_ASSERT(AwSizeLine, rules_on && axi_awvalid_i |-> axi_awsize_i == SizeLine)
  `QAE_ASSERT_KNOWN(MasterValidKnown, {axi_arvalid_i, axi_awvalid_i, axi_wvalid_i})

endmodule
