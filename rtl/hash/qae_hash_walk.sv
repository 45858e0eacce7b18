`include "qae_assert.svh"

// One walk lane of the hash table
//
// A lane keeps several walks (probes, insert lookups, scan buckets) in
// contexts and issues at most one directory read and one entry request per
// cycle on their behalf. Responses come back through qae_hash_walk_pipe, and
// qae_hash_walk_dec moves each walk along its key chain and stripes. An entry
// request is only issued when the group FIFO and the walk's reorder-buffer
// columns have room for what it can return, and the walk of the oldest slot
// may keep up to four stripes in flight into the stream buffer.
module qae_hash_walk
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    input  hash_cfg_t                                 cfg_i,
    input  logic                                      new_valid_i,
    input  lane_walk_t                                new_i,
    input  logic                                      key_we_i,
    input  logic       [ KeyWordW-1:0]                key_word_i,
    input  logic       [     KeyW-1:0]                key_i,
    output logic                                      new_ready_o,
    output logic                                      new_spare_o,
    output logic                                      idle_o,
    input  logic       [    SlotW-1:0]                rob_head_i,
    input  logic       [  RobPosW-1:0]                rob_head_rel_i,
    output logic                                      dir_req_o,
    output bucket_t                                   dir_bucket_o,
    input  logic                                      dir_gnt_i,
    input  dir_entry_t [HashBanks-1:0]                dir_data_i,
    output logic                                      ent_req_o,
    output entry_idx_t                                ent_base_o,
    output logic       [          3:0]                ent_mask_o,
    input  logic       [          3:0]                ent_gnt_i,
    input  logic       [HashBanks-1:0][EntryBits-1:0] ent_data_i,
    input  side_t      [HashBanks-1:0]                ent_side_i,
    output logic                                      group_valid_o,
    input  logic                                      group_ready_i,
    output rob_group_t                                group_o,
    output logic                                      ins_valid_o,
    output logic       [ InsSlotW-1:0]                ins_slot_o,
    output ins_walk_t                                 ins_walk_o,
    output key_body_t                                 ins_body_o,
    output older_t                                    ins_older_o,
    output logic                                      ins_key_o,
    output logic                                      ins_final_o,
    input  logic       [    StreamW:0]                stream_free_i
);

  // Contexts
  ctx_state_e                    state_q        [WalkCtx];
  walk_kind_e                    kind_q         [WalkCtx];
  logic       [       SlotW-1:0] slot_q         [WalkCtx];
  bucket_t                       bucket_q       [WalkCtx];
  entry_idx_t                    addr_q         [WalkCtx];
  logic       [     WalkCtx-1:0] issuing_q;
  logic       [       PendW-1:0] pend_q         [WalkCtx];
  logic       [     RobPosW-1:0] wpos_q         [WalkCtx];
  link_t      [ StripeQueue-1:0] queue_q        [WalkCtx];
  logic       [StripeQueueW-1:0] queue_rd_q     [WalkCtx];
  logic       [  StripeQueueW:0] queue_count_q  [WalkCtx];
  logic       [     WalkCtx-1:0] newest_q;
  logic       [     WalkCtx-1:0] scan_more_q;
  entry_idx_t                    scan_next_q    [WalkCtx];
  logic       [     WalkCtx-1:0] head_valid_q;
  entry_idx_t                    head_q         [WalkCtx];

  // Request registers
  logic                          dir_valid_q;
  logic       [        CtxW-1:0] dir_ctx_q;
  bucket_t                       dir_bucket_q;
  logic                          ent_valid_q;
  ent_op_e                       ent_op_q;
  logic       [        CtxW-1:0] ent_ctx_q;
  entry_idx_t                    ent_base_q;
  logic       [             3:0] ent_mask_q;
  logic                          ent_stream_q;
  logic       [       StreamW:0] stream_pend_q;

  // Responses
  logic                          d2_valid;
  logic       [        CtxW-1:0] d2_ctx;
  dir_entry_t                    d2_head;
  logic                          p1_valid;
  logic       [        CtxW-1:0] p1_ctx;
  logic       [        KeyW-1:0] p2_key;
  logic                          p3_valid;
  ent_op_e                       p3_op;
  logic       [        CtxW-1:0] p3_ctx;
  logic       [             3:0] p3_gnt;
  logic                          p3_stream;
  logic                          p3_eq;
  logic       [   EntryBits-1:0] p3_first;
  side_t                         p3_side;
  build_res_t [             3:0] p3_dup;
  logic       [             3:0] p3_dup_gnt;
  logic       [ GroupCountW-1:0] inflight;
  logic                          pipe_busy;

  logic       [ GroupCountW-1:0] group_count;
  logic                          group_in_ready;
  logic                          allow_ent;

  logic                          dir_taken;
  logic       [             3:0] ent_gnt;
  logic                          ent_any_gnt;
  logic                          ent_finished;
  logic       [             3:0] ent_rest;

  // ---------------------------------------------------------------------------
  // Context selection
  // ---------------------------------------------------------------------------

  logic       [     WalkCtx-1:0] idle_vec;
  logic       [     WalkCtx-1:0] dir_cand;
  logic       [     WalkCtx-1:0] ent_cand;
  logic       [        CtxW-1:0] new_ctx;

  always_comb begin
    new_ctx = '0;
    for (int c = WalkCtx - 1; c >= 0; c--) begin
      idle_vec[c] = state_q[c] == CtxIdle;
      if (idle_vec[c]) new_ctx = CtxW'(c);
    end
  end

  // Stripe queue heads
  link_t               queue_head  [WalkCtx];
  logic  [        3:0] queue_mask  [WalkCtx];
  logic  [WalkCtx-1:0] at_head;
  logic  [  StreamW:0] stream_room;

  assign stream_room = stream_free_i - stream_pend_q;

  always_comb begin
    for (int unsigned c = 0; c < WalkCtx; c++) begin
      queue_head[c] = queue_q[c][queue_rd_q[c]];
      queue_mask[c] = fill_mask(queue_head[c].size_m1);
      at_head[c] = slot_q[c] == rob_head_i;
    end
  end

  // The walk of the head slot reads stripes into the stream buffer, any
  // other walk reads one stripe at a time into its own columns.
  always_comb begin
    for (int unsigned c = 0; c < WalkCtx; c++) begin
      logic [RobPosW-1:0] occupied;
      logic [2:0] need;
      logic stripe_ok;
      occupied = wpos_q[c] - (at_head[c] ? rob_head_rel_i : '0);
      unique case (state_q[c])
        CtxStripe: need = popcount4(queue_mask[c]);
        CtxKey:    need = (kind_q[c] == WalkInsert) ? 3'd0 : 3'd1;
        CtxEnd:    need = (kind_q[c] == WalkInsert) ? 3'd0 : 3'd1;
        default:   need = 3'd0;
      endcase
      if (at_head[c]) begin
        stripe_ok = stream_room >= (StreamW + 1)'(need);
      end else begin
        stripe_ok = (pend_q[c] == '0) && (RobPosW'(RobCols) - occupied >= RobPosW'(need));
      end
      dir_cand[c] = (state_q[c] == CtxDir) && !issuing_q[c];
      // A head walk may follow its own request in the cycle that request
      // is granted in full
      if (state_q[c] == CtxStripe) begin
        ent_cand[c] = (!issuing_q[c] || (at_head[c] && ent_finished && ent_ctx_q == CtxW'(c)))
                    && (queue_count_q[c] != '0) && stripe_ok;
      end else begin
        ent_cand[c] = (state_q[c] inside {CtxKey, CtxEnd, CtxLinks}) && !issuing_q[c]
                    && ((kind_q[c] == WalkInsert)
                        || (RobPosW'(RobCols) - occupied >= RobPosW'(need)));
      end
    end
  end

  assign new_ready_o = idle_vec != '0;
  assign new_spare_o = (idle_vec & (idle_vec - 1'b1)) != '0;

  logic [WalkCtx-1:0] dir_pick;
  logic [   CtxW-1:0] dir_pick_idx;
  logic [WalkCtx-1:0] ent_pick;
  logic [   CtxW-1:0] ent_pick_idx;

  `QAE_ASSERT_ONEHOT0(DirPickOneHot, dir_pick)
  `QAE_ASSERT_ONEHOT0(EntPickOneHot, ent_pick)
  logic dir_load;
  logic ent_load;

  qae_rr_arb #(
      .N(WalkCtx)
  ) u_dir_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (dir_cand),
      .advance_i(dir_load),
      .gnt_o    (dir_pick),
      .gnt_idx_o(dir_pick_idx)
  );

  qae_rr_arb #(
      .N(WalkCtx)
  ) u_ent_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ent_cand),
      .advance_i(ent_load),
      .gnt_o    (ent_pick),
      .gnt_idx_o(ent_pick_idx)
  );

  logic                         dec_valid;
  ctx_state_e                   dec_state;
  entry_idx_t                   dec_addr;
  logic                         dec_set_scan;
  logic                         dec_newest;
  link_t      [StripeQueue-1:0] dec_push;
  logic       [ StripeQueueW:0] dec_push_count;
  logic                         dec_ins_key;
  logic                         dec_ins_final;
  rob_group_t                   dec_group;
  entry_idx_t                   dec_next;
  older_t                       dec_older;
  logic                         dec_group_valid;
  logic                         dec_ins_valid;
  ins_walk_t                    dec_ins_walk;
  key_body_t                    dec_ins_body;
  logic       [      PendW-1:0] p3_pend_after;
  logic                         p3_issuing_after;

  logic                         dec_continues;
  logic                         dec_credit;
  logic                         dec_stripe_credit;
  logic       [            2:0] dec_count;


  // ---------------------------------------------------------------------------
  // Request registers and grants
  // ---------------------------------------------------------------------------


  assign allow_ent = (32'(group_count) + 32'(inflight)) < GroupDepth;

  logic d2_ins_done;
  logic dir_free;
  logic dir_fast;
  logic ent_free;
  logic ent_fast_dec;
  logic ent_fast_key;
  logic ent_fast_stripe;
  logic load_stream;
  logic ent_fast_dir;
  logic ent_fast_new;

  // An insert that finds its bucket empty is finished by the directory
  // response itself when the entry response leaves the result port free.
  assign d2_ins_done = d2_valid && !d2_head.valid && (kind_q[d2_ctx] == WalkInsert)
                     && !(dec_valid && dec_ins_valid);

  assign dir_req_o = dir_valid_q;
  assign dir_bucket_o = dir_bucket_q;
  assign dir_taken = dir_valid_q && dir_gnt_i;
  assign dir_free = !dir_valid_q || dir_taken;
  assign dir_load = dir_free && (dir_cand != '0);

  // A new walk goes straight into a free directory register
  assign dir_fast = dir_free && (dir_cand == '0) && new_valid_i && new_ready_o && !new_i.at_key;

  assign ent_req_o = ent_valid_q && allow_ent && (ent_op_q != ReqEnd);
  assign ent_base_o = ent_base_q;
  assign ent_mask_o = ent_mask_q;
  assign ent_gnt = ent_req_o ? (ent_gnt_i & ent_mask_q) : 4'b0000;
  assign ent_any_gnt = (ent_op_q == ReqEnd) ? (ent_valid_q && allow_ent) : (ent_gnt != '0);
  assign ent_rest = ent_mask_q & ~ent_gnt;
  assign ent_finished = ent_any_gnt && ((ent_op_q == ReqEnd) || (ent_rest == '0));
  assign ent_free = !ent_valid_q || ent_finished;

  // A walk that has just learned its next address skips the context queue:
  // first a decided entry response, then a directory response, then a new
  // walk that starts at a key. A stripe link found with an empty queue is
  // issued at once, which is what keeps four stripes in flight.
  assign ent_fast_key = ent_free && dec_valid && dec_continues && dec_credit;
  assign ent_fast_stripe = ent_free && dec_valid && !dec_continues && (dec_push_count != '0)
                         && (queue_count_q[p3_ctx] == '0) && dec_stripe_credit;
  assign ent_fast_dec = ent_fast_key || ent_fast_stripe;
  assign load_stream = (ent_fast_stripe && at_head[p3_ctx])
                     || (ent_load && state_q[ent_pick_idx] == CtxStripe && at_head[ent_pick_idx]);
  assign ent_fast_dir = ent_free && !ent_fast_dec && d2_valid && d2_head.valid;
  assign ent_fast_new = ent_free && !ent_fast_dec && !ent_fast_dir && (ent_cand == '0)
                      && new_valid_i && new_ready_o && new_i.at_key;
  assign ent_load = ent_free && !ent_fast_dec && !ent_fast_dir && (ent_cand != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_valid_q  <= 1'b0;
      dir_ctx_q    <= '0;
      dir_bucket_q <= '0;
      ent_valid_q  <= 1'b0;
      ent_op_q     <= ReqKey;
      ent_ctx_q    <= '0;
      ent_base_q   <= '0;
      ent_mask_q   <= '0;
      ent_stream_q <= 1'b0;
    end else if (flush_i) begin
      dir_valid_q <= 1'b0;
      ent_valid_q <= 1'b0;
    end else begin
      if (dir_load) begin
        dir_valid_q  <= 1'b1;
        dir_ctx_q    <= dir_pick_idx;
        dir_bucket_q <= bucket_q[dir_pick_idx];
      end else if (dir_fast) begin
        dir_valid_q  <= 1'b1;
        dir_ctx_q    <= new_ctx;
        dir_bucket_q <= new_i.bucket;
      end else if (dir_taken) begin
        dir_valid_q <= 1'b0;
      end

      if (ent_fast_stripe) begin
        ent_valid_q  <= 1'b1;
        ent_ctx_q    <= p3_ctx;
        ent_base_q   <= dec_push[0].idx;
        ent_op_q     <= ReqStripe;
        ent_mask_q   <= fill_mask(dec_push[0].size_m1);
        ent_stream_q <= at_head[p3_ctx];
      end else if (ent_fast_key) begin
        ent_valid_q  <= 1'b1;
        ent_ctx_q    <= p3_ctx;
        ent_base_q   <= dec_addr;
        ent_op_q     <= (dec_state == CtxLinks) ? ReqLinks : ReqKey;
        ent_mask_q   <= 4'b0001;
        ent_stream_q <= 1'b0;
      end else if (ent_fast_dir) begin
        ent_valid_q  <= 1'b1;
        ent_ctx_q    <= d2_ctx;
        ent_base_q   <= d2_head.head;
        ent_op_q     <= ReqKey;
        ent_mask_q   <= 4'b0001;
        ent_stream_q <= 1'b0;
      end else if (ent_fast_new) begin
        ent_valid_q  <= 1'b1;
        ent_ctx_q    <= new_ctx;
        ent_base_q   <= new_i.head;
        ent_op_q     <= ReqKey;
        ent_mask_q   <= 4'b0001;
        ent_stream_q <= 1'b0;
      end else if (ent_load) begin
        ent_valid_q  <= 1'b1;
        ent_ctx_q    <= ent_pick_idx;
        ent_base_q   <= addr_q[ent_pick_idx];
        ent_stream_q <= 1'b0;
        unique case (state_q[ent_pick_idx])
          CtxStripe: begin
            ent_op_q     <= ReqStripe;
            ent_base_q   <= queue_head[ent_pick_idx].idx;
            ent_mask_q   <= queue_mask[ent_pick_idx];
            ent_stream_q <= at_head[ent_pick_idx];
          end
          CtxKey: begin
            ent_op_q   <= ReqKey;
            ent_mask_q <= 4'b0001;
          end
          CtxLinks: begin
            ent_op_q   <= ReqLinks;
            ent_mask_q <= 4'b0001;
          end
          default: begin
            ent_op_q   <= ReqEnd;
            ent_mask_q <= 4'b0000;
          end
        endcase
      end else if (ent_finished) begin
        ent_valid_q <= 1'b0;
      end else begin
        ent_mask_q <= ent_rest;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Responses and decision
  // ---------------------------------------------------------------------------

  // Stream buffer room is taken when a request is loaded and given back when
  // its results reach the reorder buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_pend_q <= '0;
    end else if (flush_i) begin
      stream_pend_q <= '0;
    end else begin
      stream_pend_q <= stream_pend_q +
          (load_stream ? (StreamW + 1)'(popcount4(ent_fast_stripe ? fill_mask(dec_push[0].size_m1) :
                                                  queue_mask[ent_pick_idx])) : '0) -
          ((group_valid_o && group_ready_i && group_o.stream) ? (StreamW + 1)'(group_o.count) : '0);
    end
  end

  // Walk keys by slot, read for the key compare one cycle ahead of it
  qae_ram_1r1w #(
      .Width(KeyW),
      .Depth(LaneKeyWords)
  ) u_keys (
      .clk_i  (clk_i),
      .re_i   (p1_valid),
      .raddr_i(slot_q[p1_ctx][SlotW-1:RobBankW]),
      .rdata_o(p2_key),
      .we_i   (key_we_i),
      .waddr_i(key_word_i),
      .wdata_i(key_i)
  );

  qae_hash_walk_pipe u_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .dir_taken_i  (dir_taken),
      .dir_ctx_i    (dir_ctx_q),
      .dir_bank_i   (dir_bucket_q[BankSelW-1:0]),
      .dir_data_i   (dir_data_i),
      .ent_any_gnt_i(ent_any_gnt),
      .ent_op_i     (ent_op_q),
      .ent_ctx_i    (ent_ctx_q),
      .ent_bank_i   (ent_base_q[BankSelW-1:0]),
      .ent_gnt_i    (ent_gnt),
      .ent_stream_i (ent_stream_q),
      .ent_data_i   (ent_data_i),
      .ent_side_i   (ent_side_i),
      .p1_valid_o   (p1_valid),
      .p1_ctx_o     (p1_ctx),
      .p2_key_i     (p2_key),
      .d2_valid_o   (d2_valid),
      .d2_ctx_o     (d2_ctx),
      .d2_head_o    (d2_head),
      .p3_valid_o   (p3_valid),
      .p3_op_o      (p3_op),
      .p3_ctx_o     (p3_ctx),
      .p3_gnt_o     (p3_gnt),
      .p3_stream_o  (p3_stream),
      .p3_eq_o      (p3_eq),
      .p3_first_o   (p3_first),
      .p3_side_o    (p3_side),
      .p3_dup_o     (p3_dup),
      .p3_dup_gnt_o (p3_dup_gnt),
      .inflight_o   (inflight),
      .busy_o       (pipe_busy)
  );

  assign dec_valid = p3_valid;

  // Outstanding parts of the context after this cycle
  assign p3_pend_after = pend_q[p3_ctx] - 1'b1
                       + PendW'((ent_any_gnt && ent_ctx_q == p3_ctx) ? 1 : 0);
  assign p3_issuing_after = issuing_q[p3_ctx] && !(ent_finished && ent_ctx_q == p3_ctx);

  qae_hash_walk_dec u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .valid_i        (p3_valid),
      .op_i           (p3_op),
      .gnt_i          (p3_gnt),
      .stream_i       (p3_stream),
      .eq_i           (p3_eq),
      .first_i        (p3_first),
      .side_i         (p3_side),
      .dup_i          (p3_dup),
      .dup_gnt_i      (p3_dup_gnt),
      .kind_i         (kind_q[p3_ctx]),
      .addr_i         (addr_q[p3_ctx]),
      .slot_i         (slot_q[p3_ctx]),
      .wpos_i         (wpos_q[p3_ctx]),
      .at_head_i      (at_head[p3_ctx]),
      .newest_i       (newest_q[p3_ctx]),
      .scan_more_i    (scan_more_q[p3_ctx]),
      .scan_next_i    (scan_next_q[p3_ctx]),
      .head_valid_i   (head_valid_q[p3_ctx]),
      .head_i         (head_q[p3_ctx]),
      .queue_count_i  (queue_count_q[p3_ctx]),
      .pend_after_i   (p3_pend_after),
      .issuing_after_i(p3_issuing_after),
      .rob_head_rel_i (rob_head_rel_i),
      .stream_room_i  (stream_room),
      .state_o        (dec_state),
      .addr_o         (dec_addr),
      .continues_o    (dec_continues),
      .credit_o       (dec_credit),
      .stripe_credit_o(dec_stripe_credit),
      .set_scan_o     (dec_set_scan),
      .next_o         (dec_next),
      .newest_o       (dec_newest),
      .push_o         (dec_push),
      .push_count_o   (dec_push_count),
      .count_o        (dec_count),
      .group_valid_o  (dec_group_valid),
      .group_o        (dec_group),
      .ins_valid_o    (dec_ins_valid),
      .ins_key_o      (dec_ins_key),
      .ins_final_o    (dec_ins_final),
      .ins_walk_o     (dec_ins_walk),
      .ins_body_o     (dec_ins_body),
      .ins_older_o    (dec_older)
  );

  // ---------------------------------------------------------------------------
  // Context updates
  // ---------------------------------------------------------------------------


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < WalkCtx; c++) begin
        state_q[c]       <= CtxIdle;
        pend_q[c]        <= '0;
        wpos_q[c]        <= '0;
        queue_rd_q[c]    <= '0;
        queue_count_q[c] <= '0;
      end
      issuing_q <= '0;
      newest_q  <= '0;
    end else if (flush_i) begin
      for (int unsigned c = 0; c < WalkCtx; c++) begin
        state_q[c]       <= CtxIdle;
        pend_q[c]        <= '0;
        wpos_q[c]        <= '0;
        queue_rd_q[c]    <= '0;
        queue_count_q[c] <= '0;
      end
      issuing_q <= '0;
      newest_q  <= '0;
    end else begin
      // New walk
      if (new_valid_i && new_ready_o) begin
        state_q[new_ctx] <= new_i.at_key ? CtxKey : CtxDir;
        pend_q[new_ctx] <= '0;
        wpos_q[new_ctx] <= '0;
        issuing_q[new_ctx] <= dir_fast || ent_fast_new;
      end

      // Stripe queues: a pop by the request register, pushes by the decision
      for (int unsigned c = 0; c < WalkCtx; c++) begin
        logic pop;
        logic [StripeQueueW:0] pushed;
        pop = ent_load && (ent_pick_idx == CtxW'(c)) && (state_q[c] == CtxStripe);
        pushed = '0;
        if (dec_valid && p3_ctx == CtxW'(c)) begin
          pushed = dec_push_count - (StripeQueueW + 1)'(ent_fast_stripe);
        end
        if (pop) queue_rd_q[c] <= queue_rd_q[c] + 1'b1;
        queue_count_q[c] <= queue_count_q[c] - (StripeQueueW + 1)'(pop) + pushed;
      end

      // Grants, then loads. A walk reading stripes stays ready to issue
      // the next one.
      if (dir_taken) begin
        issuing_q[dir_ctx_q] <= 1'b0;
        state_q[dir_ctx_q]   <= CtxWait;
      end
      if (ent_finished) begin
        issuing_q[ent_ctx_q] <= 1'b0;
        if (ent_op_q != ReqStripe) state_q[ent_ctx_q] <= CtxWait;
      end
      if (dir_load) issuing_q[dir_pick_idx] <= 1'b1;
      if (ent_load) issuing_q[ent_pick_idx] <= 1'b1;
      if (ent_fast_dir) issuing_q[d2_ctx] <= 1'b1;
      if (ent_any_gnt && !(p3_valid && p3_ctx == ent_ctx_q)) begin
        pend_q[ent_ctx_q] <= pend_q[ent_ctx_q] + 1'b1;
      end

      // Directory response
      if (d2_valid) begin
        if (d2_head.valid) state_q[d2_ctx] <= CtxKey;
        else state_q[d2_ctx] <= d2_ins_done ? CtxIdle : CtxEnd;
      end

      // Entry response
      if (dec_valid) begin
        pend_q[p3_ctx] <= p3_pend_after;
        if (!p3_stream) wpos_q[p3_ctx] <= wpos_q[p3_ctx] + RobPosW'(dec_count);
        state_q[p3_ctx] <= dec_state;
        if (ent_fast_dec) issuing_q[p3_ctx] <= 1'b1;
        if (dec_newest) newest_q[p3_ctx] <= 1'b1;
        else if (p3_op == ReqStripe && p3_gnt[0]) newest_q[p3_ctx] <= 1'b0;
      end
    end
  end

  // Walk fields, meaningful only while the context is busy
  always_ff @(posedge clk_i) begin
    if (new_valid_i && new_ready_o) begin
      kind_q[new_ctx]       <= new_i.kind;
      slot_q[new_ctx]       <= new_i.slot;
      bucket_q[new_ctx]     <= new_i.bucket;
      addr_q[new_ctx]       <= new_i.head;
      scan_more_q[new_ctx]  <= 1'b0;
      head_valid_q[new_ctx] <= 1'b0;
    end

    if (d2_valid) begin
      addr_q[d2_ctx]       <= d2_head.head;
      head_valid_q[d2_ctx] <= d2_head.valid;
      head_q[d2_ctx]       <= d2_head.head;
    end

    if (dec_valid) begin
      addr_q[p3_ctx] <= dec_addr;
      if (dec_set_scan) begin
        scan_more_q[p3_ctx] <= dec_next != addr_q[p3_ctx];
        scan_next_q[p3_ctx] <= dec_next;
      end
    end

    // Queue entries behind the ones held, skipping a link issued at once
    if (dec_valid) begin
      for (int unsigned j = 0; j < StripeQueue; j++) begin
        logic [  StripeQueueW:0] from;
        logic [StripeQueueW-1:0] at;
        from = (StripeQueueW + 1)'(j) + (StripeQueueW + 1)'(ent_fast_stripe);
        at   = queue_rd_q[p3_ctx] + queue_count_q[p3_ctx][StripeQueueW-1:0] + StripeQueueW'(j);
        if (from < dec_push_count) queue_q[p3_ctx][at] <= dec_push[from[StripeQueueW-1:0]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  qae_fifo #(
      .T    (rob_group_t),
      .Depth(GroupDepth)
  ) u_groups (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (dec_valid && dec_group_valid),
      .in_ready_o (group_in_ready),
      .in_data_i  (dec_group),
      .out_valid_o(group_valid_o),
      .out_ready_i(group_ready_i),
      .out_data_o (group_o),
      .count_o    (group_count)
  );

  always_comb begin
    ins_valid_o = (dec_valid && dec_ins_valid) || d2_ins_done;
    ins_slot_o  = slot_q[p3_ctx][InsSlotW-1:0];
    ins_walk_o  = dec_ins_walk;
    ins_body_o  = dec_ins_body;
    ins_older_o = dec_older;
    ins_key_o   = dec_ins_key;
    ins_final_o = dec_ins_final;
    if (d2_ins_done) begin
      ins_slot_o  = slot_q[d2_ctx][InsSlotW-1:0];
      ins_walk_o  = '0;
      ins_older_o = '0;
      ins_key_o   = 1'b1;
      ins_final_o = 1'b1;
    end
  end

  assign idle_o = (idle_vec == '1) && !group_valid_o && !dir_valid_q && !ent_valid_q && !pipe_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(GroupFits, (dec_valid && dec_group_valid) |-> group_in_ready)
  `QAE_ASSERT(ResponseToWaitingContext, d2_valid |-> (state_q[d2_ctx] == CtxWait))
  `QAE_ASSERT(NewWalkNotRunning, !(new_valid_i && new_ready_o && d2_valid && d2_ctx == new_ctx))
  // Handshake, with a flush allowed to drop the group
  `QAE_ASSERT(
      GroupOutStable,
      (group_valid_o && !group_ready_i && !flush_i) |=> (flush_i || (group_valid_o && $stable
      (group_o))))
  `QAE_ASSERT_KNOWN(DirReqKnown, dir_req_o)
  `QAE_ASSERT_KNOWN(EntReqKnown, ent_req_o)
  `QAE_COVER(StripePartial, ent_any_gnt && !ent_finished)
  `QAE_COVER(CreditStall, ent_valid_q && !allow_ent)
  `QAE_ASSERT(StreamOnlyAtHead, (ent_valid_q && ent_stream_q) |-> at_head[ent_ctx_q])
  `QAE_ASSERT(StreamRoomKept, stream_pend_q <= stream_free_i)
  `QAE_ASSERT(FastStripeQueueEmpty, ent_fast_stripe |-> (queue_count_q[p3_ctx] == '0))
  for (genvar c = 0; c < WalkCtx; c++) begin : g_queue_checks
    `QAE_ASSERT(QueueBound, 32'(queue_count_q[c]) <= StripeQueue)
    `QAE_ASSERT(QueueOnlyForStripes, (queue_count_q[c] != '0) |-> (state_q[c] == CtxStripe))
  end
  `QAE_COVER(FourStripesInFlight, ent_stream_q && ent_any_gnt && pend_q[ent_ctx_q] >= PendW'(3))

endmodule
