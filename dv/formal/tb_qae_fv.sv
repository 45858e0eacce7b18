// Random simulation of the proof harnesses, with a reference model of each buffer
module tb_qae_fv;

  import qae_pkg::*;

  localparam int unsigned DrainCycles = 4000;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned max_cycles;
  string test_name;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ===========================================================================
  // Read reorder buffer
  // ===========================================================================

  localparam int unsigned AxiSlots = qae_pkg::RdSlots;
  localparam int unsigned AxiSlotW = $clog2(AxiSlots);

  logic                    axi_rst_n;
  logic                    axi_enable;
  logic                    axi_abort;
  logic                    axi_alloc;
  logic [   RdClientW-1:0] axi_alloc_client;
  logic [      RdTagW-1:0] axi_alloc_tag;
  logic [             1:0] axi_alloc_len;
  logic                    axi_alloc_req_last;
  logic                    axi_track;
  logic                    axi_r_valid;
  logic [    AxiSlotW-1:0] axi_r_slot;
  logic [             1:0] axi_r_resp;
  logic [    AxiDataW-1:0] axi_r_fill;
  logic [NumRdClients-1:0] axi_ready;
  logic                    axi_alloc_ok;
  logic [    AxiSlotW-1:0] axi_alloc_slot;
  logic [     AxiSlots-1:0] axi_r_open;
  logic [NumRdClients-1:0] axi_data_valid;
  rd_data_t                axi_data;
  logic [NumRdClients-1:0] axi_busy;

  qae_fv_axi_rob u_axi (
      .clk_i           (clk),
      .rst_ni          (axi_rst_n),
      .enable_i        (axi_enable),
      .abort_i         (axi_abort),
      .alloc_i         (axi_alloc),
      .alloc_client_i  (axi_alloc_client),
      .alloc_tag_i     (axi_alloc_tag),
      .alloc_len_i     (axi_alloc_len),
      .alloc_req_last_i(axi_alloc_req_last),
      .track_i         (axi_track),
      .r_valid_i       (axi_r_valid),
      .r_slot_i        (axi_r_slot),
      .r_resp_i        (axi_r_resp),
      .r_fill_i        (axi_r_fill),
      .data_ready_i    (axi_ready),
      .alloc_ok_o      (axi_alloc_ok),
      .alloc_slot_o    (axi_alloc_slot),
      .r_open_o        (axi_r_open),
      .data_valid_o    (axi_data_valid),
      .data_o          (axi_data),
      .client_busy_o   (axi_busy)
  );

  // Reference model: bursts in allocation order, which is the release order
  typedef struct {
    int unsigned          client;
    logic [RdTagW-1:0]    tag;
    int unsigned          beats;
    bit                   req_last;
    bit                   drop;
    int unsigned          delivered;
    logic [AxiDataW-1:0]  data[4];
    bit                   err[4];
    int unsigned          received;
  } burst_t;

  burst_t bursts[$];
  int     slot_burst[AxiSlots];  // index into bursts of the burst owed on a slot
  longint unsigned axi_delivered;
  longint unsigned axi_dropped_bursts;

  task automatic axi_reset(input int unsigned cycles);
    axi_rst_n = 1'b0;
    axi_alloc = 1'b0;
    axi_r_valid = 1'b0;
    axi_abort = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.2;
    bursts.delete();
    foreach (slot_burst[s]) slot_burst[s] = -1;
    axi_rst_n = 1'b1;
  endtask

  // Check a beat handed to a client against the oldest burst still owed
  task automatic axi_check_pop();
    int unsigned client;
    int index;
    client = 0;
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      if (axi_data_valid[c]) client = c;
    end
    index = -1;
    foreach (bursts[b]) begin
      if (index < 0 && !bursts[b].drop && bursts[b].delivered < bursts[b].beats) index = b;
    end
    if (index < 0) fail($sformatf("axi: beat for client %0d with none owed", client));
    if (bursts[index].delivered >= bursts[index].received)
      fail("axi: beat delivered before it arrived");
    if (bursts[index].client != client)
      fail($sformatf("axi: beat for client %0d, expected client %0d", client, bursts[index].client));
    if (axi_data.data != bursts[index].data[bursts[index].delivered])
      fail($sformatf("axi: data of beat %0d of burst tag %0h", bursts[index].delivered,
                     bursts[index].tag));
    if (axi_data.tag != bursts[index].tag) fail("axi: tag");
    if (axi_data.last != (bursts[index].req_last && bursts[index].delivered == bursts[index].beats - 1))
      fail("axi: last");
    if (axi_data.err != bursts[index].err[bursts[index].delivered]) fail("axi: err");
    bursts[index].delivered++;
    axi_delivered++;
  endtask

  task automatic axi_retire();
    while (bursts.size() > 0 && (bursts[0].drop ? (bursts[0].received == bursts[0].beats)
                                 : (bursts[0].delivered == bursts[0].beats))) begin
      if (bursts[0].drop) axi_dropped_bursts++;
      void'(bursts.pop_front());
      foreach (slot_burst[s]) if (slot_burst[s] >= 0) slot_burst[s]--;
    end
  endtask

  // One cycle: sample what the coming edge takes, apply it, then draw new inputs
  task automatic axi_step(input bit draining);
    int unsigned open_count;
    int unsigned pick;
    bit pop;
    bit r_take;
    logic [AxiDataW-1:0] r_data;

    @(negedge clk);
    pop = axi_rst_n && ((axi_data_valid & axi_ready) != '0);
    r_take = axi_rst_n && axi_r_valid && u_axi.r_ready;
    r_data = u_axi.r_data;
    if (pop) axi_check_pop();
    @(posedge clk);

    if (axi_rst_n) begin
      if (axi_abort) begin
        foreach (bursts[b]) if (bursts[b].client != RdCmd) bursts[b].drop = 1'b1;
      end
      if (r_take) begin
        int unsigned b;
        b = slot_burst[axi_r_slot];
        bursts[b].data[bursts[b].received] = r_data;
        bursts[b].err[bursts[b].received] = axi_r_resp[1];
        bursts[b].received++;
        if (bursts[b].received == bursts[b].beats) slot_burst[axi_r_slot] = -1;
      end
      if (axi_alloc) begin
        burst_t burst;
        burst.client    = axi_alloc_client;
        burst.tag       = axi_alloc_tag;
        burst.beats     = axi_alloc_len + 1;
        burst.req_last  = axi_alloc_req_last;
        burst.drop      = axi_abort && axi_alloc_client != RdCmd;
        burst.delivered = 0;
        burst.received  = 0;
        bursts.push_back(burst);
        slot_burst[axi_alloc_slot] = bursts.size() - 1;
      end
      axi_retire();
    end
    #0.2;

    // Next inputs
    axi_enable = !chance(3);
    axi_abort = !draining && chance(1) && chance(25);
    axi_alloc = !draining && axi_alloc_ok && chance(40);
    axi_alloc_client = RdClientW'($urandom);
    axi_alloc_tag = RdTagW'($urandom);
    axi_alloc_len = 2'($urandom);
    axi_alloc_req_last = chance(50);
    axi_track = chance(10);
    for (int unsigned c = 0; c < NumRdClients; c++) axi_ready[c] = draining || chance(70);

    // A beat not taken stays on R
    if (axi_r_valid && !r_take && axi_rst_n) return;
    open_count = $countones(axi_r_open);
    axi_r_valid = open_count != 0 && chance(draining ? 90 : 60);
    pick = (open_count == 0) ? 0 : $urandom % open_count;
    axi_r_slot = '0;
    for (int unsigned s = 0; s < AxiSlots; s++) begin
      if (axi_r_open[s]) begin
        if (pick == 0) axi_r_slot = AxiSlotW'(s);
        pick--;
      end
    end
    axi_r_resp = chance(5) ? AxiRespSlvErr : AxiRespOkay;
    for (int unsigned w = 0; w < AxiDataW / 32; w++) axi_r_fill[w*32+:32] = $urandom;
  endtask

  task automatic run_axi(input int unsigned cycles);
    axi_enable = 1'b1;
    axi_ready = '0;
    axi_track = 1'b0;
    axi_reset(3);
    for (int unsigned n = 0; n < cycles; n++) begin
      axi_step(1'b0);
      // Resets under traffic start a new tracked burst
      if (n % 2500 == 2499) axi_reset(1 + $urandom % 3);
    end
    for (int unsigned n = 0; n < DrainCycles && (bursts.size() != 0 || axi_busy != '0); n++) begin
      axi_step(1'b1);
    end
    if (bursts.size() != 0 || axi_busy != '0) fail("axi: buffer did not drain");
    if (axi_delivered < longint'(cycles) / 8) fail($sformatf("axi: only %0d beats", axi_delivered));
    $display("axi_rob: %0d beats delivered, %0d bursts dropped", axi_delivered, axi_dropped_bursts);
  endtask

  // ===========================================================================
  // Probe reorder buffer
  // ===========================================================================

  localparam int unsigned HashSlots = qae_hash_pkg::RobSlots;
  localparam int unsigned HashSlotW = qae_hash_pkg::SlotW;
  localparam int unsigned WalkLanes = qae_hash_pkg::WalkLanes;

  logic                                             hash_rst_n;
  logic                                             hash_flush;
  logic                    [Lanes-1:0]              hash_alloc_valid;
  row_id_t                 [Lanes-1:0]              hash_alloc_row;
  logic                    [Lanes-1:0]              hash_alloc_done;
  logic                    [Lanes-1:0]              hash_alloc_synth;
  logic                                             hash_track;
  logic                    [$clog2(Lanes)-1:0]      hash_track_lane;
  logic                    [WalkLanes-1:0]          hash_group_valid;
  qae_hash_pkg::rob_group_t [WalkLanes-1:0]         hash_group;
  logic                                             hash_space;
  logic                    [WalkLanes-1:0]          hash_group_ready;
  logic                    [HashSlotW-1:0]          hash_head;
  logic                    [HashSlotW-1:0]          hash_tail;
  logic                    [  HashSlotW:0]          hash_free;
  logic                    [qae_hash_pkg::RobPosW-1:0] hash_head_rel;
  logic                                             hash_beat_valid;
  res_beat_t                                        hash_beat;

  qae_fv_hash_rob u_hash (
      .clk_i        (clk),
      .rst_ni       (hash_rst_n),
      .flush_i      (hash_flush),
      .alloc_valid_i(hash_alloc_valid),
      .alloc_row_i  (hash_alloc_row),
      .alloc_done_i (hash_alloc_done),
      .alloc_synth_i(hash_alloc_synth),
      .track_i      (hash_track),
      .track_lane_i (hash_track_lane),
      .group_valid_i(hash_group_valid),
      .group_i      (hash_group),
      .out_space_i  (hash_space),
      .group_ready_o(hash_group_ready),
      .head_o       (hash_head),
      .tail_o       (hash_tail),
      .free_o       (hash_free),
      .head_rel_o   (hash_head_rel),
      .beat_valid_o (hash_beat_valid),
      .beat_o       (hash_beat)
  );

  // Reference model: probes in slot order, each with its results so far
  typedef struct {
    row_id_t     probe_row;
    bit          synth;
    bit          done;
    join_res_t   results[$];
    int unsigned output_count;
  } probe_t;

  probe_t      probes[$];
  int unsigned probe_base;  // absolute number of the oldest probe in the model
  int unsigned slot_probe[HashSlots];  // absolute probe number of a live slot
  bit          slot_live[HashSlots];
  bit          slot_busy_lane[HashSlots];
  longint unsigned hash_results;

  task automatic hash_clear();
    probes.delete();
    foreach (slot_live[s]) begin
      slot_live[s] = 1'b0;
      slot_busy_lane[s] = 1'b0;
    end
    hash_group_valid = '0;
  endtask

  task automatic hash_check_beat();
    for (int unsigned o = 0; o < Lanes; o++) begin
      if (hash_beat.valid[o]) begin
        join_res_t expect_res;
        hash_retire();
        if (probes.size() == 0 || probes[0].output_count >= probes[0].results.size())
          fail("hash: result out of probe order or not yet written");
        expect_res = probes[0].results[probes[0].output_count];
        if (hash_beat.res[o] != expect_res)
          fail($sformatf("hash: lane %0d got %h, expected %h", o, hash_beat.res[o], expect_res));
        probes[0].output_count++;
        hash_results++;
      end
    end
  endtask

  function automatic int unsigned hash_written(input int unsigned slot);
    return probes[slot_probe[slot]-probe_base].results.size();
  endfunction

  // A probe can still take groups
  function automatic bit hash_open(input int unsigned slot);
    int index;
    if (!slot_live[slot] || slot_busy_lane[slot]) return 1'b0;
    index = int'(slot_probe[slot]) - int'(probe_base);
    return index >= 0 && index < probes.size() && !probes[index].done;
  endfunction

  task automatic hash_retire();
    while (probes.size() > 0 && probes[0].done
           && probes[0].output_count == probes[0].results.size()) begin
      void'(probes.pop_front());
      probe_base++;
    end
  endtask

  // One cycle: sample what the coming edge takes, apply it, then draw new inputs
  task automatic hash_step(input bit draining);
    logic [WalkLanes-1:0] granted;
    qae_hash_pkg::rob_group_t [WalkLanes-1:0] groups;
    row_id_t [Lanes-1:0] rows;
    logic [HashSlotW-1:0] tail;

    @(negedge clk);
    granted = hash_group_valid & hash_group_ready;
    groups = u_hash.group;
    rows = u_hash.alloc_row;
    tail = hash_tail;
    if (hash_rst_n && hash_beat_valid) hash_check_beat();
    @(posedge clk);

    if (!hash_rst_n || hash_flush) begin
      hash_clear();
    end else begin
      for (int unsigned l = 0; l < WalkLanes; l++) begin
        if (granted[l]) begin
          int unsigned p;
          p = slot_probe[groups[l].slot] - probe_base;
          for (int unsigned i = 0; i < groups[l].count; i++) begin
            join_res_t res;
            res.probe_row = probes[p].probe_row;
            res.build_row = groups[l].synth ? NullRowId : groups[l].res[i].row;
            res.payload   = groups[l].synth ? '0 : groups[l].res[i].payload;
            probes[p].results.push_back(res);
          end
          if (groups[l].done) probes[p].done = 1'b1;
          slot_busy_lane[groups[l].slot] = 1'b0;
        end
      end
      for (int unsigned i = 0; i < Lanes; i++) begin
        if (hash_alloc_valid[i]) begin
          probe_t probe;
          int unsigned slot;
          slot = HashSlotW'(tail + i);
          probe.probe_row = rows[i];
          probe.synth = hash_alloc_synth[i];
          probe.done = hash_alloc_done[i];
          probe.output_count = 0;
          if (hash_alloc_synth[i]) probe.results.push_back('{rows[i], NullRowId, '0});
          probes.push_back(probe);
          slot_probe[slot] = probe_base + probes.size() - 1;
          slot_live[slot] = 1'b1;
        end
      end
      hash_retire();
    end
    #0.2;

    // Next inputs
    hash_flush = !draining && chance(1) && chance(20);
    hash_space = draining || chance(75);
    hash_track = chance(5);
    hash_track_lane = 2'($urandom);
    hash_alloc_valid = '0;
    hash_alloc_done = '0;
    hash_alloc_synth = '0;
    if (!hash_flush && !draining) begin
      int unsigned want;
      want = $urandom % (Lanes + 1);
      if (want > hash_free) want = hash_free;
      if (chance(40)) want = 0;
      for (int unsigned i = 0; i < want; i++) begin
        hash_alloc_valid[i] = 1'b1;
        hash_alloc_synth[i] = chance(10);
        hash_alloc_done[i] = hash_alloc_synth[i] || chance(10);
        hash_alloc_row[i] = $urandom;
      end
    end

    // Walk lanes: a granted lane takes a new slot, a waiting lane keeps its group
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      if (hash_flush) begin
        hash_group_valid[l] = 1'b0;
      end else if (!hash_group_valid[l] || granted[l]) begin
        hash_group_valid[l] = 1'b0;
        if (chance(draining ? 90 : 50)) begin
          int unsigned tries;
          // A lane serves the slots of its own slot bank
          for (tries = 0; tries < 32 && !hash_group_valid[l]; tries++) begin
            int unsigned slot;
            slot = HashSlotW'(hash_head + $urandom % (HashSlots - hash_free + 1));
            if (HashSlotW'(slot - hash_head) < HashSlots - hash_free && hash_open(slot)
                && slot % qae_hash_pkg::RobBanks == l % qae_hash_pkg::RobBanks) begin
              int unsigned written;
              int unsigned held;
              int unsigned room;
              qae_hash_pkg::rob_group_t group;
              written = hash_written(slot);
              held = (slot == hash_head) ? hash_head_rel : 0;
              room = qae_hash_pkg::RobCols - ((written - held) % 16);
              group = '0;
              group.slot = HashSlotW'(slot);
              group.pos = qae_hash_pkg::RobPosW'(written);
              group.count = 3'($urandom % ((room < 4 ? room : 4) + 1));
              group.done = draining ? chance(50) : chance(25);
              group.synth = written == 0 && group.count == 1 && chance(20);
              if (group.synth) group.done = 1'b1;
              for (int unsigned i = 0; i < qae_hash_pkg::GroupRes; i++) begin
                group.res[i].row = $urandom;
                group.res[i].payload = {$urandom, $urandom};
              end
              group.match_we = chance(20);
              group.match_idx = qae_hash_pkg::entry_idx_t'($urandom);
              hash_group[l] = group;
              hash_group_valid[l] = 1'b1;
              slot_busy_lane[slot] = 1'b1;
            end
          end
        end
      end
    end
  endtask

  task automatic run_hash(input int unsigned cycles);
    hash_rst_n = 1'b0;
    hash_flush = 1'b0;
    hash_space = 1'b0;
    hash_track = 1'b0;
    hash_track_lane = '0;
    hash_alloc_valid = '0;
    hash_alloc_done = '0;
    hash_alloc_synth = '0;
    hash_alloc_row = '0;
    hash_group = '0;
    hash_clear();
    probe_base = 0;
    repeat (3) @(posedge clk);
    #0.2;
    hash_rst_n = 1'b1;
    for (int unsigned n = 0; n < cycles; n++) begin
      hash_step(1'b0);
      // Resets under traffic start a new tracked probe
      if (n % 3000 == 2999) begin
        hash_rst_n = 1'b0;
        hash_alloc_valid = '0;
        hash_group_valid = '0;
        hash_flush = 1'b0;
        repeat (1 + $urandom % 3) @(posedge clk);
        #0.2;
        hash_clear();
        hash_rst_n = 1'b1;
      end
    end
    for (int unsigned n = 0; n < DrainCycles && probes.size() != 0; n++) hash_step(1'b1);
    if (probes.size() != 0) fail($sformatf("hash: %0d probes left after the drain", probes.size()));
    if (hash_results < longint'(cycles) / 4) fail($sformatf("hash: only %0d results", hash_results));
    $display("hash_rob: %0d results released in order", hash_results);
  endtask

  // ===========================================================================
  // Write-combining buffers
  // ===========================================================================

  localparam int unsigned PartTestParts = 4;

  logic                                       wcb_rst_n;
  logic                                       wcb_base_valid;
  logic            [PartDigitW-1:0]           wcb_base_part;
  logic            [qae_part_pkg::BlockAddrW-1:0] wcb_base;
  logic                                       wcb_pack_valid;
  spill_out_beat_t                            wcb_pack;
  logic                                       wcb_track;
  logic            [qae_part_pkg::LineWordW-1:0] wcb_track_word;
  logic                                       wcb_flush_start;
  logic                                       wcb_req_ready;
  logic                                       wcb_data_ready;
  logic                                       wcb_pack_ready;
  logic                                       wcb_idle;
  logic                                       wcb_req_valid;
  wr_req_t                                    wcb_req;
  logic                                       wcb_data_valid;
  wr_data_t                                   wcb_data;

  qae_fv_part_wcb u_wcb (
      .clk_i          (clk),
      .rst_ni         (wcb_rst_n),
      .base_valid_i   (wcb_base_valid),
      .base_part_i    (wcb_base_part),
      .base_i         (wcb_base),
      .pack_valid_i   (wcb_pack_valid),
      .pack_i         (wcb_pack),
      .track_i        (wcb_track),
      .track_word_i   (wcb_track_word),
      .flush_start_i  (wcb_flush_start),
      .wr_req_ready_i (wcb_req_ready),
      .wr_data_ready_i(wcb_data_ready),
      .pack_ready_o   (wcb_pack_ready),
      .idle_o         (wcb_idle),
      .wr_req_valid_o (wcb_req_valid),
      .wr_req_o       (wcb_req),
      .wr_data_valid_o(wcb_data_valid),
      .wr_data_o      (wcb_data)
  );

  // Reference model: the word each scratch address must receive
  logic [63:0] wcb_expect[longint unsigned];
  longint unsigned wcb_words[PartTestParts];
  longint unsigned wcb_base_of[PartTestParts];
  wr_req_t wcb_reqs[$];
  wr_data_t wcb_beats[$];
  int unsigned wcb_beat_index;
  longint unsigned wcb_checked;

  // Match W beats with their requests in order
  task automatic wcb_match();
    while (wcb_reqs.size() != 0 && wcb_beats.size() != 0) begin
      wr_data_t beat;
      longint unsigned addr;
      beat = wcb_beats.pop_front();
      for (int unsigned w = 0; w < SpillWords; w++) begin
        addr = longint'(wcb_reqs[0].addr) + 64 * wcb_beat_index + 8 * w;
        if (wcb_expect.exists(addr)) begin
          if (beat.data[64*w+:64] != wcb_expect[addr])
            fail($sformatf("wcb: word at %0h is %0h, expected %0h", addr, beat.data[64*w+:64],
                           wcb_expect[addr]));
          wcb_expect.delete(addr);
          wcb_checked++;
        end else if (beat.data[64*w+:64] != '0 || wcb_beat_index != int'(wcb_reqs[0].len)) begin
          fail($sformatf("wcb: word at %0h was never written", addr));
        end
      end
      if (beat.last != (wcb_beat_index == int'(wcb_reqs[0].len))) fail("wcb: W last");
      if (beat.last) begin
        void'(wcb_reqs.pop_front());
        wcb_beat_index = 0;
      end else begin
        wcb_beat_index++;
      end
    end
  endtask

  task automatic wcb_step(input bit scatter);
    @(negedge clk);
    if (wcb_pack_valid && wcb_pack_ready) begin
      for (int unsigned w = 0; w < int'(wcb_pack.count); w++) begin
        longint unsigned addr;
        addr = (wcb_base_of[wcb_pack.part] << qae_part_pkg::BlockShift) + 8 * wcb_words[wcb_pack.part];
        wcb_expect[addr] = u_wcb.pack.word[w];
        wcb_words[wcb_pack.part]++;
      end
    end
    if (wcb_req_valid && wcb_req_ready) wcb_reqs.push_back(wcb_req);
    if (wcb_data_valid && wcb_data_ready) wcb_beats.push_back(wcb_data);
    @(posedge clk);
    #0.2;
    wcb_match();
    wcb_flush_start = 1'b0;
    wcb_pack_valid = scatter && chance(70);
    wcb_pack.part = PartDigitW'($urandom % PartTestParts);
    wcb_pack.count = chance(80) ? SpillCountW'(SpillWords) : SpillCountW'(1 + $urandom % SpillWords);
    wcb_pack.last = chance(20);
    for (int unsigned w = 0; w < SpillWords; w++) wcb_pack.word[w] = {$urandom, $urandom};
    wcb_track = chance(5);
    wcb_track_word = qae_part_pkg::LineWordW'($urandom);
    wcb_req_ready = chance(80);
    wcb_data_ready = chance(80);
  endtask

  task automatic run_wcb(input int unsigned cycles);
    int unsigned rounds;
    rounds = 0;
    wcb_checked = 0;
    while (rounds * 2000 < cycles) begin
      wcb_rst_n = 1'b0;
      wcb_base_valid = 1'b0;
      wcb_pack_valid = 1'b0;
      wcb_flush_start = 1'b0;
      wcb_track = 1'b0;
      wcb_req_ready = 1'b0;
      wcb_data_ready = 1'b0;
      wcb_expect.delete();
      wcb_reqs.delete();
      wcb_beats.delete();
      wcb_beat_index = 0;
      repeat (2) @(posedge clk);
      #0.2;
      wcb_rst_n = 1'b1;

      // Regions far enough apart for the words of one round
      for (int unsigned p = 0; p < PartTestParts; p++) begin
        wcb_words[p] = 0;
        wcb_base_of[p] = (longint'(rounds) << 20) + (longint'(p) << 14) + 16 * ($urandom % 8);
        wcb_base_valid = 1'b1;
        wcb_base_part = PartDigitW'(p);
        wcb_base = qae_part_pkg::BlockAddrW'(wcb_base_of[p]);
        @(posedge clk);
        #0.2;
      end
      wcb_base_valid = 1'b0;

      for (int unsigned n = 0; n < 1500; n++) wcb_step(1'b1);
      wcb_pack_valid = 1'b0;
      wcb_step(1'b0);
      wcb_pack_valid = 1'b0;
      wcb_flush_start = 1'b1;
      for (int unsigned n = 0; n < DrainCycles && !(n > 2 && wcb_idle && wcb_reqs.size() == 0);
           n++) begin
        wcb_step(1'b0);
        wcb_req_ready = 1'b1;
        wcb_data_ready = 1'b1;
      end
      if (wcb_expect.size() != 0) fail($sformatf("wcb: %0d words never written", wcb_expect.size()));
      rounds++;
    end
    $display("part_wcb: %0d words written where their partitions place them", wcb_checked);
  endtask

  // ===========================================================================
  // Staging groups
  // ===========================================================================

  logic                          stage_rst_n;
  logic                          stage_level;
  logic                          stage_scatter;
  logic                          stage_in_valid;
  key_rec_t [Lanes-1:0]          stage_in_rec;
  logic     [Lanes-1:0]          stage_in_lanes;
  logic                          stage_track;
  logic     [$clog2(Lanes)-1:0]  stage_track_lane;
  logic                          stage_flush_start;
  logic                          stage_enc_ready;
  logic                          stage_in_ready;
  logic                          stage_enc_valid;
  spill_in_beat_t                stage_enc;

  qae_fv_part_stage u_stage (
      .clk_i        (clk),
      .rst_ni       (stage_rst_n),
      .level_i      (stage_level),
      .scatter_i    (stage_scatter),
      .in_valid_i   (stage_in_valid),
      .in_rec_i     (stage_in_rec),
      .in_lanes_i   (stage_in_lanes),
      .track_i      (stage_track),
      .track_lane_i (stage_track_lane),
      .flush_start_i(stage_flush_start),
      .enc_ready_i  (stage_enc_ready),
      .in_ready_o   (stage_in_ready),
      .enc_valid_o  (stage_enc_valid),
      .enc_o        (stage_enc)
  );

  // Reference model: the partition of every record not yet at the encoder
  int unsigned stage_part_of[row_id_t];
  row_id_t stage_next_row;
  longint unsigned stage_records;

  task automatic stage_step(input bit scatter, input bit more);
    @(negedge clk);
    if (stage_in_valid && stage_in_ready) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (stage_in_lanes[l] && !stage_in_rec[l].key_null && !stage_in_rec[l].bloom_miss) begin
          stage_part_of[stage_in_rec[l].row_id] =
              qae_part_pkg::part_digit(stage_in_rec[l].hash[31:20], stage_level);
        end
      end
    end
    if (stage_enc_valid && stage_enc_ready) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (stage_enc.valid[l]) begin
          row_id_t row;
          row = stage_enc.rec[l].row_id;
          if (!stage_part_of.exists(row)) fail($sformatf("stage: row %0d not owed", row));
          if (stage_part_of[row] != int'(stage_enc.part))
            fail($sformatf("stage: row %0d in partition %0d, expected %0d", row, stage_enc.part,
                           stage_part_of[row]));
          stage_part_of.delete(row);
          stage_records++;
        end
      end
    end
    @(posedge clk);
    #0.2;
    stage_flush_start = 1'b0;
    stage_scatter = scatter;
    if (!(stage_in_valid && !stage_in_ready)) begin
      stage_in_valid = more && chance(70);
      for (int unsigned l = 0; l < Lanes; l++) begin
        stage_in_lanes[l] = chance(85);
        stage_in_rec[l] = '0;
        stage_in_rec[l].key = {4{$urandom}};
        stage_in_rec[l].key_null = chance(5);
        stage_in_rec[l].bloom_miss = chance(5);
        stage_in_rec[l].hash = $urandom;
        // A few partitions, so that groups fill
        stage_in_rec[l].hash[31:20] = 12'(($urandom % 3) * 12'h041);
        stage_in_rec[l].row_id = stage_next_row;
        stage_in_rec[l].payload = {$urandom, $urandom};
        stage_next_row++;
      end
    end
    stage_track = chance(5);
    stage_track_lane = 2'($urandom);
    stage_enc_ready = chance(75);
  endtask

  task automatic run_stage(input int unsigned cycles);
    int unsigned rounds;
    rounds = 0;
    stage_records = 0;
    while (rounds * 2000 < cycles) begin
      stage_rst_n = 1'b0;
      stage_in_valid = 1'b0;
      stage_flush_start = 1'b0;
      stage_scatter = 1'b0;
      stage_track = 1'b0;
      stage_enc_ready = 1'b0;
      stage_level = rounds[0];
      stage_part_of.delete();
      stage_next_row = 0;
      repeat (2) @(posedge clk);
      #0.2;
      stage_rst_n = 1'b1;
      for (int unsigned n = 0; n < 1500; n++) stage_step(1'b1, 1'b1);
      while (stage_in_valid) stage_step(1'b1, 1'b0);
      for (int unsigned n = 0; n < 100 && !u_stage.idle; n++) stage_step(1'b0, 1'b0);
      stage_flush_start = 1'b1;
      for (int unsigned n = 0; n < DrainCycles && !(n > 2 && u_stage.drained); n++) begin
        stage_step(1'b0, 1'b0);
        stage_enc_ready = 1'b1;
      end
      if (stage_part_of.size() != 0)
        fail($sformatf("stage: %0d records never reached the encoder", stage_part_of.size()));
      rounds++;
    end
    $display("part_stage: %0d records reached the encoder in their partitions", stage_records);
  endtask


  // ===========================================================================
  // Merge tree and run generator node
  // ===========================================================================

  localparam int unsigned MergeWays = 4;
  localparam int unsigned MergeKeyBits = 6;
  localparam int unsigned MergeRowBits = 10;
  localparam int unsigned MergeRunMax = 400;
  localparam int unsigned MergeCountW = 12;

  typedef struct {
    int unsigned key;
    int unsigned row;
    int unsigned run;
  } merge_rec_t;

  logic merge_rst_n;
  logic merge_clear;
  logic [1:0][MergeWays-1:0][1:0] merge_count;
  logic [1:0][MergeWays-1:0][qae_merge_pkg::MaxPicks-1:0][MergeKeyBits-1:0] merge_key;
  logic [1:0][MergeWays-1:0][qae_merge_pkg::MaxPicks-1:0][MergeRowBits-1:0] merge_row;
  logic [1:0][MergeWays-1:0] merge_last;
  logic [1:0][qae_merge_pkg::SpaceW-1:0] merge_out_space;
  logic [MergeWays-1:1][1:0][MergeCountW-1:0] merge_track;
  qae_merge_pkg::merge_link_t merge_out[2];

  // Instance 0 is the tree of qae_merge, instance 1 the run generator node
  qae_fv_merge #(
      .Ways   (MergeWays),
      .KeyBits(MergeKeyBits),
      .RowBits(MergeRowBits),
      .RunMax (MergeRunMax),
      .CountW (MergeCountW)
  ) u_merge_tree (
      .clk_i       (clk),
      .rst_ni      (merge_rst_n),
      .clear_i     (merge_clear),
      .leaf_count_i(merge_count[0]),
      .leaf_key_i  (merge_key[0]),
      .leaf_row_i  (merge_row[0]),
      .leaf_last_i (merge_last[0]),
      .out_space_i (merge_out_space[0]),
      .track_i     (merge_track),
      .out_o       (merge_out[0])
  );

  qae_fv_merge #(
      .Ways   (2),
      .Rungen (1'b1),
      .KeyBits(MergeKeyBits),
      .RowBits(MergeRowBits),
      .RunMax (MergeRunMax),
      .CountW (MergeCountW)
  ) u_merge_node (
      .clk_i       (clk),
      .rst_ni      (merge_rst_n),
      .clear_i     (merge_clear),
      .leaf_count_i(merge_count[1][1:0]),
      .leaf_key_i  (merge_key[1][1:0]),
      .leaf_row_i  (merge_row[1][1:0]),
      .leaf_last_i (merge_last[1][1:0]),
      .out_space_i (merge_out_space[1]),
      .track_i     (merge_track[1]),
      .out_o       (merge_out[1])
  );

  // Reference model: the runs still to send, and every record sorted
  merge_rec_t merge_runs[2][MergeWays][$];
  merge_rec_t merge_expect[2][$];
  bit merge_sent_last[2][MergeWays];
  bit merge_ended[2];
  longint unsigned merge_records[2];

  function automatic logic [qae_merge_pkg::SpaceW-1:0] merge_leaf_space(int unsigned unit,
                                                                        int unsigned w);
    if (unit == 0) return u_merge_tree.space[MergeWays+w];
    return u_merge_node.space[2+w];
  endfunction

  // Tree order is key then run, the run generator's key then row ID
  function automatic bit merge_before(int unsigned unit, merge_rec_t a, merge_rec_t b);
    if (a.key != b.key) return a.key < b.key;
    if (unit == 0) return a.run < b.run;
    return a.row < b.row;
  endfunction

  task automatic merge_new_job(int unsigned unit);
    int unsigned ways;
    int unsigned total;
    bit used[int unsigned];
    merge_rec_t all[$];
    ways = (unit == 0) ? MergeWays : 2;
    total = $urandom % 120;
    merge_expect[unit].delete();
    for (int unsigned w = 0; w < MergeWays; w++) begin
      merge_runs[unit][w].delete();
      merge_sent_last[unit][w] = (w >= ways);
    end
    merge_ended[unit] = 1'b0;

    // Distinct key and row pairs, few keys so that ties are common
    for (int unsigned n = 0; n < total; n++) begin
      merge_rec_t rec;
      int unsigned code;
      do begin
        rec.key = $urandom % 8;
        rec.row = $urandom % (1 << MergeRowBits);
        code = rec.key * (1 << MergeRowBits) + rec.row;
      end while (used.exists(code));
      used[code] = 1'b1;
      rec.run = (ways == 4 && chance(40)) ? 0 : $urandom % ways;
      all.push_back(rec);
    end
    all.sort() with (item.key * (1 << MergeRowBits) + item.row);
    foreach (all[i]) merge_runs[unit][all[i].run].push_back(all[i]);

    // Expected stream: stable sort of the runs by the unit's order
    merge_expect[unit] = all;
    merge_expect[unit].sort() with (unit == 0 ? item.key * 16 + item.run
                                             : item.key * (1 << MergeRowBits) + item.row);
  endtask

  // Picks in the cycle of a clear belong to the job being dropped
  task automatic merge_check_out(int unsigned unit);
    if (merge_clear) return;
    for (int unsigned j = 0; j < 2; j++) begin
      if (2'(j) < merge_out[unit].count) begin
        merge_rec_t got;
        merge_rec_t want;
        got.key = int'(merge_out[unit].cand[j].key[KeyW-1-:8]);
        got.row = (unit == 0) ? 0 : int'(merge_out[unit].cand[j].row_id);
        got.run = (unit == 0) ? int'(merge_out[unit].cand[j].run[1:0])
                              : int'(merge_out[unit].cand[j].run[0]);
        if (merge_expect[unit].size() == 0)
          fail($sformatf("merge %0d: record key %0d run %0d not owed", unit, got.key, got.run));
        want = merge_expect[unit].pop_front();
        if (got.key != want.key || got.run != want.run || (unit == 1 && got.row != want.row))
          fail($sformatf("merge %0d: got key %0d row %0d run %0d, expected key %0d row %0d run %0d",
                         unit, got.key, got.row, got.run, want.key, want.row, want.run));
        if (unit == 1 && merge_out[unit].cand[j].payload !=
            PayloadW'({MergeRowBits'(want.row), MergeKeyBits'(want.key)}))
          fail($sformatf("merge 1: payload of row %0d changed", want.row));
        merge_records[unit]++;
      end
    end
    if (merge_out[unit].last) begin
      if (merge_expect[unit].size() != 0)
        fail($sformatf("merge %0d: end with %0d records owed", unit, merge_expect[unit].size()));
      merge_ended[unit] = 1'b1;
    end
  endtask

  task automatic merge_drive(int unsigned unit);
    for (int unsigned w = 0; w < MergeWays; w++) begin
      int unsigned room;
      int unsigned count;
      room = int'(merge_leaf_space(unit, w));
      count = $urandom % 3;
      if (count > room) count = room;
      if (count > merge_runs[unit][w].size()) count = merge_runs[unit][w].size();
      if (merge_sent_last[unit][w] || !chance(70)) count = 0;
      merge_count[unit][w] = 2'(count);
      merge_key[unit][w] = '0;
      merge_row[unit][w] = '0;
      for (int unsigned p = 0; p < count; p++) begin
        merge_rec_t rec;
        rec = merge_runs[unit][w].pop_front();
        merge_key[unit][w][p] = MergeKeyBits'(rec.key);
        merge_row[unit][w][p] = MergeRowBits'(rec.row);
      end
      merge_last[unit][w] = 1'b0;
      if (!merge_sent_last[unit][w] && merge_runs[unit][w].size() == 0 && chance(50)) begin
        merge_last[unit][w] = 1'b1;
        merge_sent_last[unit][w] = 1'b1;
      end
    end
    merge_out_space[unit] = qae_merge_pkg::SpaceW'(chance(15) ? 0 : $urandom % 4);
  endtask

  task automatic merge_idle();
    merge_count = '0;
    merge_last = '0;
    merge_clear = 1'b0;
  endtask

  task automatic run_merge(input int unsigned cycles);
    int unsigned jobs;
    merge_records = '{0, 0};
    jobs = 0;
    merge_rst_n = 1'b0;
    merge_idle();
    merge_out_space = '0;
    for (int unsigned n = 1; n < MergeWays; n++) begin
      merge_track[n][0] = MergeCountW'($urandom % 40);
      merge_track[n][1] = MergeCountW'($urandom % 40);
    end
    repeat (2) @(posedge clk);
    #0.2;
    merge_rst_n = 1'b1;
    for (int unsigned unit = 0; unit < 2; unit++) merge_new_job(unit);
    for (int unsigned n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int unsigned unit = 0; unit < 2; unit++) merge_check_out(unit);
      @(posedge clk);
      #0.2;
      merge_clear = 1'b0;
      if (merge_ended[0] && merge_ended[1] || chance(1) && n % 7 == 0) begin
        // A clear starts the next job, sometimes in the middle of one
        merge_idle();
        merge_clear = 1'b1;
        for (int unsigned unit = 0; unit < 2; unit++) merge_new_job(unit);
        jobs++;
      end else begin
        for (int unsigned unit = 0; unit < 2; unit++) merge_drive(unit);
      end
    end
    if (jobs < 20) fail($sformatf("merge: only %0d jobs in %0d cycles", jobs, cycles));
    $display("merge: %0d jobs, %0d tree records and %0d run generator records in order",
             jobs, merge_records[0], merge_records[1]);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    int unsigned cycles;
    cycle = 0;
    errors = 0;
    axi_rst_n = 1'b0;
    hash_rst_n = 1'b0;
    axi_alloc = 1'b0;
    axi_r_valid = 1'b0;
    axi_abort = 1'b0;
    axi_enable = 1'b0;
    axi_ready = '0;
    hash_group_valid = '0;
    hash_alloc_valid = '0;
    hash_flush = 1'b0;
    wcb_rst_n = 1'b0;
    stage_rst_n = 1'b0;
    merge_rst_n = 1'b0;
    merge_clear = 1'b0;
    merge_count = '0;
    merge_last = '0;
    merge_out_space = '0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    case (test_name)
      "axi_rob": run_axi(cycles);
      "hash_rob": run_hash(cycles);
      "part_wcb": run_wcb(cycles);
      "part_stage": run_stage(cycles);
      "merge": run_merge(cycles);
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
