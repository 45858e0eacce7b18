`include "qae_assert.svh"

// Hash table unit
//
// The table sits in sixteen entry banks with a side RAM each and a sixteen
// bank directory. Walk lanes carry probes, insert lookups and scan buckets
// along key chains and stripes, the insert path commits build rows in order,
// and the reorder buffer puts probe and scan results back in order. This
// level runs the phases, dispatches walks to free lanes and joins the lanes
// to the banks.
module qae_hash
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             clear_i,
    output logic             ready_o,
    input  logic             start_i,
    input  phase_e           phase_i,
    input  hash_cfg_t        cfg_i,
    input  logic             key_valid_i,
    output logic             key_ready_o,
    input  key_beat_t        key_i,
    output logic             res_valid_o,
    input  logic             res_ready_i,
    output res_beat_t        res_o,
    output logic             done_o,
    output logic             full_o,
    output row_id_t          full_row_o,
    output logic      [31:0] build_rows_o,
    output logic             build_null_o
);

  localparam int unsigned OutDepth = 4;

  typedef enum logic [1:0] {
    StIdle = 2'd0,
    StRun  = 2'd1,
    StEos  = 2'd2,
    StWait = 2'd3
  } state_e;

  state_e state_q;
  phase_e phase_q;
  logic   probe_eos_q;

  logic   build_phase;
  logic   probe_phase;
  logic   scan_phase;

  assign build_phase = (state_q == StRun) && (phase_q == PhaseBuild);
  assign probe_phase = (state_q == StRun) && (phase_q == PhaseProbe);
  assign scan_phase  = (state_q == StRun) && (phase_q == PhaseScan);

  // ---------------------------------------------------------------------------
  // Submodule wiring
  // ---------------------------------------------------------------------------

  logic                                               dir_busy;
  logic       [         WalkLanes-1:0]                lane_dir_req;
  bucket_t    [         WalkLanes-1:0]                lane_dir_bucket;
  logic       [         WalkLanes-1:0]                lane_dir_gnt;
  dir_entry_t [         HashBanks-1:0]                dir_data;
  logic                                               scan_dir_req;
  logic       [           DirRowW-1:0]                scan_dir_row;
  logic                                               scan_dir_gnt;

  logic       [         WalkLanes-1:0]                lane_ent_req;
  entry_idx_t [         WalkLanes-1:0]                lane_ent_base;
  logic       [         WalkLanes-1:0][          3:0] lane_ent_mask;
  logic       [         WalkLanes-1:0][          3:0] lane_ent_gnt;
  logic       [         HashBanks-1:0][WalkLanes-1:0] bank_gnt;
  logic       [         HashBanks-1:0][EntryBits-1:0] bank_data;
  side_t      [         HashBanks-1:0]                bank_side;

  logic       [         WalkLanes-1:0]                lane_new_valid;
  walk_new_t  [         WalkLanes-1:0]                lane_new;
  logic       [         WalkLanes-1:0]                lane_new_ready;
  logic       [         WalkLanes-1:0]                lane_spare;
  logic       [         WalkLanes-1:0]                lane_open;
  logic       [         WalkLanes-1:0]                pend_valid_q;
  logic       [         WalkLanes-1:0]                lane_idle;
  logic       [         WalkLanes-1:0]                group_valid;
  logic       [         WalkLanes-1:0]                group_ready;
  rob_group_t [         WalkLanes-1:0]                group;
  logic       [         WalkLanes-1:0]                wres_valid;
  logic       [         WalkLanes-1:0][ InsSlotW-1:0] wres_slot;
  ins_walk_t  [         WalkLanes-1:0]                wres_walk;
  key_body_t  [         WalkLanes-1:0]                wres_body;
  older_t     [         WalkLanes-1:0]                wres_older;
  logic       [         WalkLanes-1:0]                wres_key;
  logic       [         WalkLanes-1:0]                wres_final;
  logic       [             StreamW:0]                stream_free;

  logic       [         HashBanks-1:0]                ins_ent_we;
  logic       [         HashBanks-1:0][ BankRowW-1:0] ins_ent_row;
  logic       [         HashBanks-1:0][EntryBits-1:0] ins_ent_data;
  logic       [         HashBanks-1:0]                ins_side_we;
  logic       [         HashBanks-1:0][ BankRowW-1:0] ins_side_row;
  side_t      [         HashBanks-1:0]                ins_side_data;
  logic       [         HashBanks-1:0]                ins_dir_we;
  logic       [         HashBanks-1:0][  DirRowW-1:0] ins_dir_row;
  dir_entry_t [         HashBanks-1:0]                ins_dir_data;
  logic       [                   1:0]                dir_mark;
  logic       [                   1:0][  DirRowW-1:0] dir_mark_row;
  logic       [           DirRows-1:0]                dir_occ;
  logic       [         HashBanks-1:0]                rob_side_we;
  logic       [         HashBanks-1:0][ BankRowW-1:0] rob_side_row;
  side_t      [         HashBanks-1:0]                rob_side_data;

  logic       [             SlotW-1:0]                rob_head;
  logic       [           RobPosW-1:0]                rob_head_rel;
  logic       [             SlotW-1:0]                rob_tail;
  logic       [               SlotW:0]                rob_free;
  logic                                               rob_empty;
  logic       [             Lanes-1:0]                rob_alloc_valid;
  row_id_t    [             Lanes-1:0]                rob_alloc_row;
  logic       [             Lanes-1:0]                rob_alloc_done;
  logic       [             Lanes-1:0]                rob_alloc_synth;
  logic                                               rob_space;
  logic                                               rob_beat_valid;
  res_beat_t                                          rob_beat;

  logic                                               ins_key_ready;
  logic       [                   1:0]                ins_walk_valid;
  walk_new_t  [                   1:0]                ins_walk;
  logic                                               ins_res_valid;
  res_beat_t                                          ins_res;
  logic                                               ins_input_done;
  logic                                               ins_idle;

  logic       [                   3:0]                scan_walk_valid;
  walk_new_t  [                   3:0]                scan_walk;
  logic                                               scan_done;

  logic                                               out_in_valid;
  logic                                               out_in_ready;
  res_beat_t                                          out_in;
  logic       [$clog2(OutDepth+1)-1:0]                out_count;
  logic                                               out_valid;

  logic       [               LaneW:0]                lanes_ready;
  logic                                               lanes_idle;
  logic       [          RobBanks-1:0]                pair_open;

  // Slot s walks in lane s[1:0] or lane s[1:0] + 4, so that every result RAM
  // of the reorder buffer hears from two lanes only. The four slots of a beat
  // lie in four slot banks, so their walks never compete for a lane.
  always_comb begin
    logic go_on;
    for (int unsigned b = 0; b < RobBanks; b++) begin
      pair_open[b] = lane_open[b] || lane_open[b+RobBanks];
    end
    lanes_ready = '0;
    go_on = 1'b1;
    for (int unsigned i = 0; i < Lanes; i++) begin
      logic [RobBankW-1:0] bank;
      bank  = rob_tail[RobBankW-1:0] + RobBankW'(i);
      go_on = go_on && pair_open[bank];
      if (go_on) lanes_ready = lanes_ready + 1'b1;
    end
  end

  assign lanes_idle = (lane_idle == '1) && (pend_valid_q == '0);

  // ---------------------------------------------------------------------------
  // Probe dispatch: every row takes a slot, rows with a key also a lane
  // ---------------------------------------------------------------------------

  logic      [Lanes-1:0] probe_keyed;
  logic      [Lanes-1:0] probe_rejected;
  logic      [      2:0] probe_rows;
  logic      [      2:0] probe_walks;
  logic                  probe_take;
  logic      [      3:0] probe_walk_valid;
  walk_new_t [      3:0] probe_walk;

  always_comb begin
    probe_rows  = '0;
    probe_walks = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      // A row the Bloom filter rejected has no match and never walks
      probe_rejected[i] = !key_i.rec[i].key_null && key_i.rec[i].bloom_miss;
      probe_keyed[i] = key_i.valid[i] && !key_i.rec[i].key_null && !key_i.rec[i].bloom_miss;
      probe_rows += 3'(key_i.valid[i]);
      probe_walks += 3'(probe_keyed[i]);
    end
    probe_take = probe_phase && !probe_eos_q && key_valid_i && (32'(rob_free) >= 32'(probe_rows));
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (probe_keyed[i] && !pair_open[RobBankW'(rob_tail[RobBankW-1:0]+RobBankW'(i))])
        probe_take = 1'b0;
    end

    probe_walk_valid = '0;
    probe_walk = '0;
    rob_alloc_valid = '0;
    rob_alloc_row = '0;
    rob_alloc_done = '0;
    rob_alloc_synth = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      rob_alloc_row[i] = key_i.rec[i].row_id;
      rob_alloc_done[i] = key_i.rec[i].key_null || probe_rejected[i];
      rob_alloc_synth[i] = (key_i.rec[i].key_null && cfg_i.keep_null_probe)
                         || (probe_rejected[i] && cfg_i.emit_unmatched_probe);
      probe_walk[i].kind = WalkProbe;
      probe_walk[i].slot = rob_tail + SlotW'(i);
      probe_walk[i].key = key_i.rec[i].key;
      probe_walk[i].bucket = key_i.rec[i].hash[DirIdxW-1:0];
      if (probe_take) begin
        rob_alloc_valid[i]  = key_i.valid[i];
        probe_walk_valid[i] = probe_keyed[i];
      end
    end

    // Scan buckets take slots too
    if (scan_phase) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        rob_alloc_valid[i] = scan_walk_valid[i];
        rob_alloc_row[i]   = NullRowId;
        rob_alloc_done[i]  = 1'b0;
        rob_alloc_synth[i] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk dispatch
  // ---------------------------------------------------------------------------

  // Walk i of a probe beat or of the scan has slot rob_tail + i
  logic      [3:0] walk_valid;
  walk_new_t [3:0] walk;

  always_comb begin
    walk_valid = '0;
    walk = '0;
    if (build_phase) begin
      walk_valid[1:0] = ins_walk_valid;
      walk[1:0] = ins_walk;
    end else if (probe_phase) begin
      walk_valid = probe_walk_valid;
      walk = probe_walk;
    end else if (scan_phase) begin
      walk_valid = scan_walk_valid;
      walk = scan_walk;
      for (int unsigned i = 0; i < 4; i++) walk[i].slot = rob_tail + SlotW'(i);
    end
  end

  // The dispatch decision is registered in front of each lane, so the
  // walk sources never reach the context state in one cycle. A lane whose
  // register is full takes another walk only with two idle contexts, since
  // the walk in the register will use one of them.
  lane_walk_t [WalkLanes-1:0] pend_q;
  logic       [ RobBanks-1:0] upper_first_q;
  logic       [ RobBanks-1:0] upper_first_d;

  assign lane_open = (pend_valid_q & lane_spare) | (~pend_valid_q & lane_new_ready);

  // A probe or scan walk takes the lane of its pair that was not used last
  // time, when both are open. An insert walk goes to the lane named by its
  // window slot instead, so that every window slot has a single lane writing
  // its walk result.
  always_comb begin
    logic [   LaneW-1:0] target;
    logic [RobBankW-1:0] index;
    logic                upper;
    target = '0;
    index = '0;
    upper = 1'b0;
    lane_new_valid = '0;
    lane_new = '0;
    upper_first_d = upper_first_q;
    if (build_phase) begin
      for (int unsigned k = 0; k < 2; k++) begin
        target = ins_walk[k].slot[LaneW-1:0];
        if (ins_walk_valid[k]) begin
          lane_new_valid[target] = 1'b1;
          lane_new[target] = ins_walk[k];
        end
      end
    end else begin
      for (int unsigned b = 0; b < RobBanks; b++) begin
        index = RobBankW'(b) - rob_tail[RobBankW-1:0];
        upper = lane_open[b+RobBanks] && (upper_first_q[b] || !lane_open[b]);
        lane_new[b] = walk[index];
        lane_new[b+RobBanks] = walk[index];
        if (walk_valid[index] && pair_open[b]) begin
          lane_new_valid[upper?b+RobBanks : b] = 1'b1;
          upper_first_d[b] = !upper;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_first_q <= '0;
      pend_valid_q  <= '0;
    end else if (flush_i) begin
      upper_first_q <= upper_first_d;
      pend_valid_q  <= '0;
    end else begin
      upper_first_q <= upper_first_d;
      pend_valid_q  <= lane_new_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      if (lane_new_valid[l]) begin
        pend_q[l].kind   <= lane_new[l].kind;
        pend_q[l].slot   <= lane_new[l].slot;
        pend_q[l].bucket <= lane_new[l].bucket;
        pend_q[l].at_key <= lane_new[l].at_key;
        pend_q[l].head   <= lane_new[l].head;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes, banks and directory
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < WalkLanes; l++) begin : g_lane
    qae_hash_walk u_walk (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush_i       (flush_i),
        .cfg_i         (cfg_i),
        .new_valid_i   (pend_valid_q[l]),
        .new_i         (pend_q[l]),
        .key_we_i      (lane_new_valid[l]),
        .key_word_i    (lane_new[l].slot[SlotW-1:RobBankW]),
        .key_i         (lane_new[l].key),
        .new_ready_o   (lane_new_ready[l]),
        .new_spare_o   (lane_spare[l]),
        .idle_o        (lane_idle[l]),
        .rob_head_i    (rob_head),
        .rob_head_rel_i(rob_head_rel),
        .dir_req_o     (lane_dir_req[l]),
        .dir_bucket_o  (lane_dir_bucket[l]),
        .dir_gnt_i     (lane_dir_gnt[l]),
        .dir_data_i    (dir_data),
        .ent_req_o     (lane_ent_req[l]),
        .ent_base_o    (lane_ent_base[l]),
        .ent_mask_o    (lane_ent_mask[l]),
        .ent_gnt_i     (lane_ent_gnt[l]),
        .ent_data_i    (bank_data),
        .ent_side_i    (bank_side),
        .group_valid_o (group_valid[l]),
        .group_ready_i (group_ready[l]),
        .group_o       (group[l]),
        .ins_valid_o   (wres_valid[l]),
        .ins_slot_o    (wres_slot[l]),
        .ins_walk_o    (wres_walk[l]),
        .ins_body_o    (wres_body[l]),
        .ins_older_o   (wres_older[l]),
        .ins_key_o     (wres_key[l]),
        .ins_final_o   (wres_final[l]),
        .stream_free_i (stream_free)
    );

    // Grants of the four banks a stripe request covers
    always_comb begin
      for (int unsigned j = 0; j < 4; j++) begin
        logic [BankSelW-1:0] bank;
        bank = lane_ent_base[l][BankSelW-1:0] + BankSelW'(j);
        lane_ent_gnt[l][j] = bank_gnt[bank][l];
      end
    end
  end

  for (genvar b = 0; b < HashBanks; b++) begin : g_bank
    logic                 side_we;
    logic  [BankRowW-1:0] side_row;
    side_t                side_data;

    assign side_we   = ins_side_we[b] || rob_side_we[b];
    assign side_row  = ins_side_we[b] ? ins_side_row[b] : rob_side_row[b];
    assign side_data = ins_side_we[b] ? ins_side_data[b] : rob_side_data[b];

    qae_hash_bank #(
        .Bank(b)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .lane_req_i (lane_ent_req),
        .lane_base_i(lane_ent_base),
        .lane_mask_i(lane_ent_mask),
        .lane_gnt_o (bank_gnt[b]),
        .wr_en_i    (ins_ent_we[b]),
        .wr_row_i   (ins_ent_row[b]),
        .wr_data_i  (ins_ent_data[b]),
        .side_we_i  (side_we),
        .side_row_i (side_row),
        .side_data_i(side_data),
        .rd_data_o  (bank_data[b]),
        .rd_side_o  (bank_side[b])
    );

    `QAE_ASSERT(OneSideWriter, !(ins_side_we[b] && rob_side_we[b]))
  end

  qae_hash_dir u_dir (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .clear_i      (clear_i),
      .busy_o       (dir_busy),
      .mark_i       (dir_mark),
      .mark_row_i   (dir_mark_row),
      .occ_o        (dir_occ),
      .lane_req_i   (lane_dir_req),
      .lane_bucket_i(lane_dir_bucket),
      .lane_gnt_o   (lane_dir_gnt),
      .scan_req_i   (scan_dir_req),
      .scan_row_i   (scan_dir_row),
      .scan_gnt_o   (scan_dir_gnt),
      .wr_en_i      (ins_dir_we),
      .wr_row_i     (ins_dir_row),
      .wr_data_i    (ins_dir_data),
      .rd_data_o    (dir_data)
  );

  // ---------------------------------------------------------------------------
  // Insert path, scan and reorder buffer
  // ---------------------------------------------------------------------------

  qae_hash_ins u_ins (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .clear_i     (clear_i),
      .start_i     (start_i && phase_i == PhaseBuild && state_q == StIdle),
      .active_i    (build_phase),
      .cfg_i       (cfg_i),
      .key_valid_i (key_valid_i),
      .key_ready_o (ins_key_ready),
      .key_i       (key_i),
      .lane_ready_i(lane_open),
      .walk_valid_o(ins_walk_valid),
      .walk_o      (ins_walk),
      .wres_valid_i(wres_valid),
      .wres_slot_i (wres_slot),
      .wres_walk_i (wres_walk),
      .wres_body_i (wres_body),
      .wres_older_i(wres_older),
      .wres_key_i  (wres_key),
      .wres_final_i(wres_final),
      .res_space_i (out_in_ready),
      .res_valid_o (ins_res_valid),
      .res_o       (ins_res),
      .ent_we_o    (ins_ent_we),
      .ent_row_o   (ins_ent_row),
      .ent_data_o  (ins_ent_data),
      .side_we_o   (ins_side_we),
      .side_row_o  (ins_side_row),
      .side_data_o (ins_side_data),
      .dir_we_o    (ins_dir_we),
      .dir_row_o   (ins_dir_row),
      .dir_data_o  (ins_dir_data),
      .mark_o      (dir_mark),
      .mark_row_o  (dir_mark_row),
      .input_done_o(ins_input_done),
      .idle_o      (ins_idle),
      .full_o      (full_o),
      .full_row_o  (full_row_o),
      .build_rows_o(build_rows_o),
      .build_null_o(build_null_o)
  );

  qae_hash_scan u_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .start_i      (start_i && phase_i == PhaseScan && state_q == StIdle),
      .occ_i        (dir_occ),
      .dir_req_o    (scan_dir_req),
      .dir_row_o    (scan_dir_row),
      .dir_gnt_i    (scan_dir_gnt),
      .dir_data_i   (dir_data),
      .lanes_ready_i(lanes_ready),
      .rob_free_i   (rob_free),
      .walk_valid_o (scan_walk_valid),
      .walk_o       (scan_walk),
      .done_o       (scan_done)
  );

  assign rob_space = (32'(out_count) + 32'(rob_beat_valid)) < OutDepth;

  qae_hash_rob u_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .alloc_valid_i(rob_alloc_valid),
      .alloc_row_i  (rob_alloc_row),
      .alloc_done_i (rob_alloc_done),
      .alloc_synth_i(rob_alloc_synth),
      .tail_o       (rob_tail),
      .free_o       (rob_free),
      .group_valid_i(group_valid),
      .group_ready_o(group_ready),
      .group_i      (group),
      .side_we_o    (rob_side_we),
      .side_row_o   (rob_side_row),
      .side_data_o  (rob_side_data),
      .head_o       (rob_head),
      .head_rel_o   (rob_head_rel),
      .stream_free_o(stream_free),
      .empty_o      (rob_empty),
      .out_space_i  (rob_space && (probe_phase || scan_phase)),
      .beat_valid_o (rob_beat_valid),
      .beat_o       (rob_beat)
  );

  // ---------------------------------------------------------------------------
  // Phase control
  // ---------------------------------------------------------------------------

  logic drained;
  logic eos_push;

  always_comb begin
    unique case (phase_q)
      PhaseBuild: drained = ins_input_done && ins_idle && lanes_idle;
      PhaseProbe: drained = probe_eos_q && rob_empty && lanes_idle;
      default:    drained = scan_done && rob_empty && lanes_idle;
    endcase
  end

  assign eos_push = (state_q == StEos) && out_in_ready && !rob_beat_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      phase_q     <= PhaseIdle;
      probe_eos_q <= 1'b0;
    end else if (flush_i) begin
      state_q     <= StIdle;
      phase_q     <= PhaseIdle;
      probe_eos_q <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i && phase_i inside {PhaseBuild, PhaseProbe, PhaseScan}) begin
            state_q     <= StRun;
            phase_q     <= phase_i;
            probe_eos_q <= 1'b0;
          end
        end
        StRun: begin
          if (probe_take && key_i.eos) probe_eos_q <= 1'b1;
          if (drained) state_q <= StEos;
        end
        StEos: begin
          if (eos_push) state_q <= StWait;
        end
        default: begin
          if (done_o) state_q <= StIdle;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  always_comb begin
    out_in_valid = 1'b0;
    out_in = '0;
    if (eos_push) begin
      out_in_valid = 1'b1;
      out_in.eos   = 1'b1;
    end else if (rob_beat_valid) begin
      out_in_valid = 1'b1;
      out_in = rob_beat;
    end else if (ins_res_valid) begin
      out_in_valid = 1'b1;
      out_in = ins_res;
    end
  end

  qae_fifo #(
      .T    (res_beat_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_in_valid),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(res_ready_i || flush_i),
      .out_data_o (res_o),
      .count_o    (out_count)
  );

  assign res_valid_o = out_valid && !flush_i;
  assign done_o = res_valid_o && res_ready_i && res_o.eos;
  assign ready_o = !dir_busy && (state_q == StIdle);

  always_comb begin
    key_ready_o = 1'b0;
    if (flush_i) key_ready_o = 1'b1;
    else if (build_phase) key_ready_o = ins_key_ready;
    else if (probe_phase) key_ready_o = probe_take;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // A flush may abandon a transfer in flight, so these handshake checks
  // accept a flush in place of the held beat. Verilator samples disable iff
  // only when an attempt starts, so the flush is named in the consequent.
  `QAE_ASSERT(KeyInStable,
              (key_valid_i && !key_ready_o && !flush_i) |=> (flush_i || (key_valid_i && $stable
              (key_i))))
  `QAE_ASSERT(ResOutStable,
              (res_valid_o && !res_ready_i && !flush_i) |=> (flush_i || (res_valid_o && $stable
              (res_o))))
  `QAE_ASSERT(KeyLanesPacked, key_valid_i |-> (((key_i.valid + 1'b1) & key_i.valid) == '0))
  `QAE_ASSERT(KeyEmptyOnlyWithEos, (key_valid_i && key_i.valid == '0) |-> key_i.eos)
  `QAE_ASSERT(ResLanesPacked, res_valid_o |-> (((res_o.valid + 1'b1) & res_o.valid) == '0))
  `QAE_ASSERT(ResEmptyOnlyWithEos, (res_valid_o && res_o.valid == '0) |-> res_o.eos)
  `QAE_ASSERT(OutPushFits, out_in_valid |-> out_in_ready)
  `QAE_ASSERT(OneOutSource, !(rob_beat_valid && ins_res_valid))
  `QAE_ASSERT(WalksAllPlaced, $countones(lane_new_valid) == $countones(walk_valid))
  `QAE_ASSERT(InsertLaneReady, (lane_new_valid & ~lane_open) == '0)
  `QAE_ASSERT(PendingWalkTaken, (pend_valid_q & ~lane_new_ready) == '0)
  `QAE_ASSERT(StartWhenReady, (start_i && !flush_i) |-> ready_o)
  `QAE_ASSERT(ClearWhenIdle, (clear_i && !flush_i) |-> (state_q == StIdle))
  `QAE_ASSERT_KNOWN(ResValidKnown, res_valid_o)
  `QAE_ASSERT_KNOWN(KeyReadyKnown, key_ready_o)
  `QAE_COVER(FourProbes, probe_take && probe_walks == 3'd4)
  for (genvar b = 0; b < RobBanks; b++) begin : g_pair_checks
    `QAE_ASSERT(WalkFindsItsPair,
                (!build_phase && walk_valid[RobBankW'(RobBankW'(b) - rob_tail[RobBankW-1:0])])
                |-> pair_open[b])
  end
  `QAE_COVER(RejectedProbe, probe_take && (key_i.valid & probe_rejected) != '0)
  `QAE_COVER(FlushMidPhase, flush_i && state_q == StRun)

endmodule
