`include "qae_assert.svh"

// Decision of a walk lane on an entry response
//
// Takes the entry a walk has just read, with the state of that walk, and
// decides its next step: the next key or stripe to read, the stripe links to
// queue, the group of results to send toward the reorder buffer and, for an
// insert walk, what the commit needs to know. It also says whether the next
// step fits, so the lane can issue it at once.
module qae_hash_walk_dec
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The decision reads only the probe and scan flags of the configuration
    input  hash_cfg_t                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         valid_i,
    input  ent_op_e                      op_i,
    input  logic       [            3:0] gnt_i,
    input  logic                         stream_i,
    input  logic                         eq_i,
    input  logic       [  EntryBits-1:0] first_i,
    input  side_t                        side_i,
    input  build_res_t [            3:0] dup_i,
    input  logic       [            3:0] dup_gnt_i,
    input  walk_kind_e                   kind_i,
    input  entry_idx_t                   addr_i,
    input  logic       [      SlotW-1:0] slot_i,
    input  logic       [    RobPosW-1:0] wpos_i,
    input  logic                         at_head_i,
    input  logic                         newest_i,
    input  logic                         scan_more_i,
    input  entry_idx_t                   scan_next_i,
    input  logic                         head_valid_i,
    input  entry_idx_t                   head_i,
    input  logic       [ StripeQueueW:0] queue_count_i,
    input  logic       [      PendW-1:0] pend_after_i,
    input  logic                         issuing_after_i,
    input  logic       [    RobPosW-1:0] rob_head_rel_i,
    input  logic       [      StreamW:0] stream_room_i,
    output ctx_state_e                   state_o,
    output entry_idx_t                   addr_o,
    output logic                         continues_o,
    output logic                         credit_o,
    output logic                         stripe_credit_o,
    output logic                         set_scan_o,
    output entry_idx_t                   next_o,
    output logic                         newest_o,
    output link_t      [StripeQueue-1:0] push_o,
    output logic       [ StripeQueueW:0] push_count_o,
    output logic       [            2:0] count_o,
    output logic                         group_valid_o,
    output rob_group_t                   group_o,
    output logic                         ins_valid_o,
    output logic                         ins_key_o,
    output logic                         ins_final_o,
    output ins_walk_t                    ins_walk_o,
    output key_body_t                    ins_body_o,
    output older_t                       ins_older_o
);

  // Two views of the first entry word, each reading its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  key_entry_t                key_entry;
  dup_entry_t                head_dup;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      done;
  logic                      synth;
  logic                      match_we;
  build_res_t [GroupRes-1:0] stripe_res;
  logic       [         2:0] stripe_count;

  assign key_entry = key_entry_t'(first_i);
  assign head_dup = dup_entry_t'(first_i);
  assign next_o = key_entry.next;
  assign ins_older_o = (op_i == ReqLinks) ? older_t'(head_dup.link[StripeLinks-2:0]) : '0;

  always_comb begin
    logic                        has_stripe;
    logic                        last_key;
    logic                        emit;
    logic                        stripes_over;
    logic       [StripeQueueW:0] links_valid;
    walk_kind_e                  kind;
    entry_idx_t                  addr;

    kind = kind_i;
    emit = 1'b0;
    stripes_over = 1'b0;
    links_valid = '0;
    for (int unsigned j = 0; j < StripeLinks; j++) begin
      links_valid = links_valid + (StripeQueueW + 1)'(head_dup.link[j].valid);
    end
    addr = addr_i;
    has_stripe = key_entry.stripe != addr;
    last_key = key_entry.next == addr;

    state_o = CtxWait;
    addr_o = addr;
    set_scan_o = 1'b0;
    newest_o = 1'b0;
    push_o = '0;
    push_count_o = '0;
    ins_key_o = 1'b0;
    ins_final_o = 1'b0;
    done = 1'b0;
    group_valid_o = 1'b0;
    ins_valid_o = 1'b0;

    count_o = '0;
    synth = 1'b0;
    match_we = 1'b0;

    ins_walk_o = '0;
    ins_walk_o.kidx = addr;
    ins_walk_o.stripe = key_entry.stripe;
    ins_walk_o.side = side_i;
    ins_walk_o.head_valid = head_valid_i;
    ins_walk_o.head = head_i;
    ins_body_o = '{next: key_entry.next, payload: key_entry.payload, row: key_entry.row};

    unique case (op_i)
      ReqKey: begin
        unique case (kind)
          WalkInsert: begin
            // A key with stripes also needs the links of its newest stripe
            if (eq_i && has_stripe) begin
              ins_valid_o = 1'b1;
              ins_key_o = 1'b1;
              ins_walk_o.found = 1'b1;
              state_o = CtxLinks;
              addr_o = key_entry.stripe;
            end else if (eq_i || last_key) begin
              ins_valid_o = 1'b1;
              ins_key_o = 1'b1;
              ins_final_o = 1'b1;
              ins_walk_o.found = eq_i;
              done = 1'b1;
            end else begin
              state_o = CtxKey;
              addr_o  = key_entry.next;
            end
          end
          WalkProbe: begin
            if (eq_i) begin
              group_valid_o = 1'b1;
              match_we = cfg_i.set_match_bits && !side_i.match;
              if (cfg_i.first_match_only) begin
                count_o = 3'd1;
                done = 1'b1;
              end else if (cfg_i.emit_match) begin
                count_o = 3'd1;
                if (has_stripe) begin
                  state_o = CtxStripe;
                  newest_o = 1'b1;
                  push_o[0] = '{valid: 1'b1, size_m1: side_i.fill_m1, idx: key_entry.stripe};
                  push_count_o = 1;
                end else begin
                  done = 1'b1;
                end
              end else begin
                done = 1'b1;
              end
            end else if (last_key) begin
              group_valid_o = 1'b1;
              count_o = 3'(cfg_i.emit_unmatched_probe);
              synth = cfg_i.emit_unmatched_probe;
              done = 1'b1;
            end else begin
              state_o = CtxKey;
              addr_o  = key_entry.next;
            end
          end
          default: begin
            emit = !cfg_i.scan_unmatched_only || !side_i.match;
            count_o = 3'(emit);
            if (emit && has_stripe) begin
              state_o = CtxStripe;
              newest_o = 1'b1;
              push_o[0] = '{valid: 1'b1, size_m1: side_i.fill_m1, idx: key_entry.stripe};
              push_count_o = 1;
              set_scan_o = 1'b1;
            end else if (!last_key) begin
              state_o = CtxKey;
              addr_o  = key_entry.next;
            end else begin
              done = 1'b1;
            end
            group_valid_o = emit || done;
          end
        endcase
      end

      // The newest stripe queues all its links, every later one the link
      // four stripes back, so each stripe is queued exactly once.
      ReqStripe: begin
        count_o = stripe_count;
        state_o = CtxStripe;
        // Valid links always come first, older stripes after newer ones
        if (gnt_i[0] && newest_i) begin
          push_o = head_dup.link;
          push_count_o = links_valid;
        end else if (gnt_i[0] && head_dup.link[StripeLinks-1].valid) begin
          push_o[0] = head_dup.link[StripeLinks-1];
          push_count_o = 1;
        end
        stripes_over = (pend_after_i == '0) && !issuing_after_i
                     && (queue_count_i == '0)
                     && !(gnt_i[0] && (newest_i ? (links_valid != '0)
                                                             : head_dup.link[StripeLinks-1].valid));
        if (stripes_over) begin
          if (kind == WalkScan && scan_more_i) begin
            state_o = CtxKey;
            addr_o  = scan_next_i;
          end else begin
            done = 1'b1;
          end
        end
        group_valid_o = (stripe_count != '0) || done;
      end

      ReqLinks: begin
        ins_valid_o = 1'b1;
        ins_final_o = 1'b1;
        done = 1'b1;
      end

      default: begin
        if (kind == WalkInsert) begin
          ins_valid_o = 1'b1;
          ins_key_o   = 1'b1;
          ins_final_o = 1'b1;
        end else begin
          group_valid_o = 1'b1;
          count_o = 3'(kind == WalkProbe && cfg_i.emit_unmatched_probe);
          synth = kind == WalkProbe && cfg_i.emit_unmatched_probe;
        end
        done = 1'b1;
      end
    endcase

    if (done) state_o = CtxIdle;
  end

  // The group leaving with this response
  always_comb begin
    group_o = '0;
    group_o.slot = slot_i;
    group_o.stream = stream_i;
    group_o.pos = wpos_i;
    group_o.count = count_o;
    if (op_i == ReqStripe) begin
      group_o.res = stripe_res;
    end else begin
      group_o.res[0] = '{row: key_entry.row, payload: key_entry.payload};
    end
    group_o.synth = synth;
    group_o.done = done;
    group_o.match_we = match_we;
    group_o.match_idx = addr_i;
    group_o.match_side = '{match: 1'b1, size_m1: side_i.size_m1, fill_m1: side_i.fill_m1};
  end

  // Granted stripe entries packed from result 0, in bank position order
  always_comb begin
    stripe_res   = '0;
    stripe_count = popcount4(gnt_i);
    for (int unsigned o = 0; o < GroupRes; o++) begin
      for (int unsigned j = 0; j < 4; j++) begin
        logic [2:0] ahead;
        ahead = '0;
        for (int unsigned i = 0; i < j; i++) ahead = ahead + 3'(dup_gnt_i[i]);
        if (dup_gnt_i[j] && ahead == 3'(o)) stripe_res[o] = dup_i[j];
      end
    end
  end

  assign continues_o = state_o inside {CtxKey, CtxLinks};

  // Room for the next step of the walk just decided
  always_comb begin
    logic [RobPosW-1:0] occupied;
    logic [2:0] need;
    occupied = wpos_i + (stream_i ? '0 : RobPosW'(count_o)) - (at_head_i ? rob_head_rel_i : '0);
    need = popcount4(fill_mask(push_o[0].size_m1));
    credit_o = (kind_i == WalkInsert) || (RobPosW'(RobCols) - occupied >= RobPosW'(1));
    if (at_head_i) begin
      stripe_credit_o = stream_room_i >= (StreamW + 1)'(need);
    end else begin
      stripe_credit_o = (pend_after_i == '0) && !issuing_after_i
                        && (RobPosW'(RobCols) - occupied >= RobPosW'(need));
    end
  end

  `QAE_ASSERT(
      LinksInOrder,
      (valid_i && op_i == ReqStripe && gnt_i[0]) |-> (!head_dup.link[1].valid || head_dup.link[0].valid) && (!head_dup.link[2].valid || head_dup.link[1].valid) && (!head_dup.link[3].valid || head_dup.link[2].valid))
  `QAE_ASSERT(PositionGrants, valid_i |-> (popcount4(dup_gnt_i) == popcount4(gnt_i)))
  `QAE_ASSERT(GroupCount, (valid_i && group_valid_o) |-> (group_o.count <= 3'd4))

endmodule
