`include "qae_assert.svh"

// Read reorder buffer. Every AXI read burst owns one slot from AR issue until
// its last beat has left, and the slot number is its AXI ID. Beats are written
// into the slot's four lines as they arrive, in any order. Bursts of ordered
// clients leave in allocation order as their beats arrive, bursts of the
// clients in Unordered leave whole in the order they complete, and either way
// one beat per cycle goes through a small output queue that absorbs the RAM
// latency and client stalls. A slot is free again once its last beat has left.
module qae_axi_rob
  import qae_pkg::*;
  import qae_axi_pkg::*;
#(
    parameter logic [NumRdClients-1:0] Unordered = '0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         enable_i,
    input  logic                         abort_i,
    // Slot allocation at AR issue
    input  logic                         alloc_i,
    input  rd_piece_t                    alloc_piece_i,
    output logic                         alloc_ok_o,
    output logic      [       SlotW-1:0] alloc_slot_o,
    // R channel
    input  logic      [      AxiIdW-1:0] r_id_i,
    input  logic      [    AxiDataW-1:0] r_data_i,
    input  logic      [             1:0] r_resp_i,
    input  logic                         r_last_i,
    input  logic                         r_valid_i,
    output logic                         r_ready_o,
    // Client data
    output logic      [NumRdClients-1:0] data_valid_o,
    input  logic      [NumRdClients-1:0] data_ready_i,
    output rd_data_t                     data_o,
    output logic      [NumRdClients-1:0] client_busy_o,
    output logic                         job_beat_o,
    // Error report
    output logic                         err_valid_o,
    output logic      [   RdClientW-1:0] err_client_o,
    output axi_err_t                     err_o
);

  // Slot state
  logic [RdSlots-1:0] slot_busy_q;
  logic [RdSlots-1:0] slot_drop_q;
  logic [RdSlots-1:0] slot_req_last_q;
  logic [RdSlots-1:0] slot_err_any_q;
  logic [RdClientW-1:0] slot_client_q[RdSlots];
  logic [RdTagW-1:0] slot_tag_q[RdSlots];
  beat_t slot_len_q[RdSlots];
  logic [BeatW:0] slot_rcvd_q[RdSlots];
  logic [AxiMaxBeats-1:0] slot_err_q[RdSlots];
  logic [1:0] slot_resp_q[RdSlots];

  // Lowest idle slot
  always_comb begin
    alloc_slot_o = '0;
    for (int s = RdSlots - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) alloc_slot_o = SlotW'(s);
    end
  end

  assign alloc_ok_o = (slot_busy_q != '1);

  // ---------------------------------------------------------------------------
  // R intake
  // ---------------------------------------------------------------------------

  logic r_ready_q;
  logic beat_valid_q;
  logic [SlotW-1:0] beat_slot_q;
  logic [AxiDataW-1:0] beat_data_q;
  logic [1:0] beat_resp_q;
  logic beat_last_q;

  // R is always accepted because every outstanding burst already owns its lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q    <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_slot_q  <= '0;
      beat_resp_q  <= '0;
      beat_last_q  <= 1'b0;
    end else begin
      r_ready_q    <= enable_i;
      beat_valid_q <= r_valid_i && r_ready_q;
      if (r_valid_i && r_ready_q) begin
        beat_slot_q <= r_id_i[SlotW-1:0];
        beat_resp_q <= r_resp_i;
        beat_last_q <= r_last_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_ready_q) beat_data_q <= r_data_i;
  end

  assign r_ready_o = r_ready_q;

  logic [SlotW-1:0] beat_slot;
  beat_t beat_index;
  logic beat_dropped;
  logic beat_err;

  assign beat_slot = beat_slot_q;
  assign beat_index = slot_rcvd_q[beat_slot][BeatW-1:0];
  assign beat_dropped = slot_drop_q[beat_slot]
      || (abort_i && (slot_client_q[beat_slot] != RdClientW'(RdCmd)));
  assign beat_err = beat_resp_q[1];

  // ---------------------------------------------------------------------------
  // Release queues
  // ---------------------------------------------------------------------------

  // Slots of ordered clients in allocation order, and complete slots of
  // unordered clients in completion order. Neither can overflow, because each
  // holds only busy slots.
  logic [SlotW-1:0] order_q[RdSlots];
  logic [SlotW:0] order_wr_q;
  logic [SlotW:0] order_rd_q;
  logic [SlotW-1:0] done_q[RdSlots];
  logic [SlotW:0] done_wr_q;
  logic [SlotW:0] done_rd_q;
  logic order_push;
  logic done_push;
  logic order_valid;
  logic done_valid;
  logic [SlotW-1:0] order_head;
  logic [SlotW-1:0] done_head;

  assign order_push  = alloc_i && !Unordered[alloc_piece_i.client];
  assign done_push   = beat_valid_q && beat_last_q && Unordered[slot_client_q[beat_slot]];
  assign order_valid = (order_wr_q != order_rd_q);
  assign done_valid  = (done_wr_q != done_rd_q);
  assign order_head  = order_q[order_rd_q[SlotW-1:0]];
  assign done_head   = done_q[done_rd_q[SlotW-1:0]];

  // ---------------------------------------------------------------------------
  // Release, one beat per cycle
  // ---------------------------------------------------------------------------

  beat_t order_beat_q;
  beat_t done_beat_q;
  logic order_fire;
  logic order_skip;
  logic order_free;
  logic done_fire;
  logic done_skip;
  logic done_free;
  logic rel_credit;
  logic rel_fire;
  logic [SlotW-1:0] rel_slot;
  beat_t rel_beat;
  logic rel_last_beat;

  // Release stage beside the RAM read
  logic rel_valid_q;
  logic rel_drop_q;
  logic [RdClientW-1:0] rel_client_q;
  logic [RdTagW-1:0] rel_tag_q;
  logic rel_last_q;
  logic rel_err_q;

  logic [$clog2(RdOutDepth+1)-1:0] out_count;

  function automatic logic slot_complete(logic [SlotW-1:0] slot);
    return slot_rcvd_q[slot] == {1'b0, slot_len_q[slot]} + 1'b1;
  endfunction

  assign rel_credit = (int'(out_count) + int'(rel_valid_q)) < RdOutDepth;

  // Ordered bursts go first and stream as their beats arrive. A beat may be
  // read the cycle after its write, because the count and the RAM are both
  // updated at the same edge.
  assign order_fire = order_valid && !slot_drop_q[order_head] && rel_credit
      && ({1'b0, order_beat_q} < slot_rcvd_q[order_head]);
  assign order_skip = order_valid && slot_drop_q[order_head] && slot_complete(order_head);
  assign order_free = order_skip || (order_fire && (order_beat_q == slot_len_q[order_head]));

  assign done_fire = done_valid && !slot_drop_q[done_head] && rel_credit && !order_fire;
  assign done_skip = done_valid && slot_drop_q[done_head];
  assign done_free = done_skip || (done_fire && (done_beat_q == slot_len_q[done_head]));

  assign rel_fire = order_fire || done_fire;
  assign rel_slot = order_fire ? order_head : done_head;
  assign rel_beat = order_fire ? order_beat_q : done_beat_q;
  assign rel_last_beat = (rel_beat == slot_len_q[rel_slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_wr_q   <= '0;
      order_rd_q   <= '0;
      done_wr_q    <= '0;
      done_rd_q    <= '0;
      order_beat_q <= '0;
      done_beat_q  <= '0;
    end else begin
      if (order_push) order_wr_q <= order_wr_q + 1'b1;
      if (done_push) done_wr_q <= done_wr_q + 1'b1;

      if (order_free) begin
        order_rd_q   <= order_rd_q + 1'b1;
        order_beat_q <= '0;
      end else if (order_fire) begin
        order_beat_q <= order_beat_q + 1'b1;
      end

      if (done_free) begin
        done_rd_q   <= done_rd_q + 1'b1;
        done_beat_q <= '0;
      end else if (done_fire) begin
        done_beat_q <= done_beat_q + 1'b1;
      end
    end
  end

  // Queue entries hold no control state, so they are not reset
  always_ff @(posedge clk_i) begin
    if (order_push) order_q[order_wr_q[SlotW-1:0]] <= alloc_slot_o;
    if (done_push) done_q[done_wr_q[SlotW-1:0]] <= beat_slot;
  end

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q     <= '0;
      slot_drop_q     <= '0;
      slot_req_last_q <= '0;
      slot_err_any_q  <= '0;
      for (int unsigned s = 0; s < RdSlots; s++) begin
        slot_client_q[s] <= '0;
        slot_tag_q[s]    <= '0;
        slot_len_q[s]    <= '0;
        slot_rcvd_q[s]   <= '0;
        slot_err_q[s]    <= '0;
        slot_resp_q[s]   <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < RdSlots; s++) begin
        if (alloc_i && (alloc_slot_o == SlotW'(s))) begin
          slot_busy_q[s]     <= 1'b1;
          slot_drop_q[s]     <= abort_i && (alloc_piece_i.client != RdClientW'(RdCmd));
          slot_req_last_q[s] <= alloc_piece_i.req_last;
          slot_err_any_q[s]  <= 1'b0;
          slot_client_q[s]   <= alloc_piece_i.client;
          slot_tag_q[s]      <= alloc_piece_i.tag;
          slot_len_q[s]      <= alloc_piece_i.len;
          slot_rcvd_q[s]     <= '0;
          slot_err_q[s]      <= '0;
          slot_resp_q[s]     <= AxiRespOkay;
        end else begin
          if ((order_free && (order_head == SlotW'(s))) || (done_free && (done_head == SlotW'(s))))
            slot_busy_q[s] <= 1'b0;

          if (abort_i && slot_busy_q[s] && (slot_client_q[s] != RdClientW'(RdCmd))) begin
            slot_drop_q[s] <= 1'b1;
          end

          if (beat_valid_q && (beat_slot == SlotW'(s))) begin
            slot_rcvd_q[s] <= slot_rcvd_q[s] + 1'b1;
            slot_err_q[s][beat_index] <= beat_err;
            if (beat_err && !slot_err_any_q[s]) begin
              slot_err_any_q[s] <= 1'b1;
              slot_resp_q[s]    <= beat_resp_q;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line storage
  // ---------------------------------------------------------------------------

  logic [AxiDataW-1:0] rob_rdata;

  qae_ram_1r1w #(
      .Width(AxiDataW),
      .Depth(RobDepth)
  ) u_rob_ram (
      .clk_i  (clk_i),
      .re_i   (rel_fire),
      .raddr_i({rel_slot, rel_beat}),
      .rdata_o(rob_rdata),
      .we_i   (beat_valid_q && !slot_drop_q[beat_slot]),
      .waddr_i({beat_slot, beat_index}),
      .wdata_i(beat_data_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q  <= 1'b0;
      rel_drop_q   <= 1'b0;
      rel_client_q <= '0;
      rel_tag_q    <= '0;
      rel_last_q   <= 1'b0;
      rel_err_q    <= 1'b0;
    end else begin
      rel_valid_q <= rel_fire;
      if (rel_fire) begin
        rel_drop_q   <= abort_i && (slot_client_q[rel_slot] != RdClientW'(RdCmd));
        rel_client_q <= slot_client_q[rel_slot];
        rel_tag_q    <= slot_tag_q[rel_slot];
        rel_last_q   <= slot_req_last_q[rel_slot] && rel_last_beat;
        rel_err_q    <= slot_err_q[rel_slot][rel_beat];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------

  logic rel_job;
  logic out_push;
  rd_data_t out_push_data;
  logic out_in_ready;
  logic out_valid;
  rd_data_t out_head;
  logic [RdClientW-1:0] out_client;
  logic out_pop;

  assign rel_job = (rel_client_q != RdClientW'(RdCmd));
  assign out_push = rel_valid_q && !rel_drop_q && !(abort_i && rel_job);

  assign out_push_data.data = rob_rdata;
  assign out_push_data.tag = rel_tag_q;
  assign out_push_data.last = rel_last_q;
  assign out_push_data.err = rel_err_q;

  logic [NumRdClients-1:0] out_busy;

  qae_axi_dropq #(
      .T     (rd_data_t),
      .Depth (RdOutDepth),
      .Owners(NumRdClients)
  ) u_out_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (abort_i),
      .in_valid_i  (out_push),
      .in_ready_o  (out_in_ready),
      .in_data_i   (out_push_data),
      .in_owner_i  (rel_client_q),
      .in_keep_i   (!rel_job),
      .out_valid_o (out_valid),
      .out_ready_i (data_ready_i[out_client]),
      .out_data_o  (out_head),
      .out_owner_o (out_client),
      .count_o     (out_count),
      .owner_busy_o(out_busy)
  );

  assign out_pop = out_valid && data_ready_i[out_client];
  assign data_o = out_head;
  assign job_beat_o = out_pop && (out_client != RdClientW'(RdCmd));

  always_comb begin
    data_valid_o = '0;
    data_valid_o[out_client] = out_valid;
  end


  // ---------------------------------------------------------------------------
  // Error report, one per failed burst that is not dropped
  // ---------------------------------------------------------------------------

  logic err_pend_q;
  logic [RdClientW-1:0] err_pend_client_q;
  logic [RdTagW-1:0] err_pend_tag_q;
  logic [1:0] err_pend_resp_q;
  logic [AxiAddrW-1:0] err_addr;
  logic burst_failed;

  assign burst_failed = beat_valid_q && beat_last_q && !beat_dropped
      && (slot_err_any_q[beat_slot] || beat_err);

  // Burst addresses, read on the last beat
  qae_ram_1r1w #(
      .Width(AxiAddrW),
      .Depth(RdSlots)
  ) u_addr_ram (
      .clk_i  (clk_i),
      .re_i   (beat_valid_q && beat_last_q),
      .raddr_i(beat_slot),
      .rdata_o(err_addr),
      .we_i   (alloc_i),
      .waddr_i(alloc_slot_o),
      .wdata_i(alloc_piece_i.addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pend_q        <= 1'b0;
      err_pend_client_q <= '0;
      err_pend_tag_q    <= '0;
      err_pend_resp_q   <= '0;
      err_valid_o       <= 1'b0;
      err_client_o      <= '0;
      err_o             <= '0;
    end else begin
      err_pend_q <= burst_failed;
      if (burst_failed) begin
        err_pend_client_q <= slot_client_q[beat_slot];
        err_pend_tag_q    <= slot_tag_q[beat_slot];
        err_pend_resp_q   <= slot_err_any_q[beat_slot] ? slot_resp_q[beat_slot] : beat_resp_q;
      end

      err_valid_o <= err_pend_q;
      if (err_pend_q) begin
        err_client_o <= err_pend_client_q;
        err_o.addr   <= err_addr;
        err_o.resp   <= err_pend_resp_q;
        err_o.tag    <= err_pend_tag_q;
      end
    end
  end

  // Pending work per client. The error report of a burst that is not
  // dropped leaves before its data can reach the client, so it is never
  // later than idle.
  always_comb begin
    client_busy_o = out_busy;
    if (rel_valid_q) client_busy_o[rel_client_q] = 1'b1;
    for (int unsigned s = 0; s < RdSlots; s++) begin
      if (slot_busy_q[s]) client_busy_o[slot_client_q[s]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(
      RobRNoOutstanding,
      !(r_valid_i && r_ready_o) || (({1'b0, r_id_i} < (AxiIdW + 1)'(RdSlots)) && slot_busy_q[r_id_i[SlotW-1:0]]))
  `QAE_ASSERT(RobRTooMany, !beat_valid_q || (slot_busy_q[beat_slot] && !slot_complete(beat_slot)))
  `QAE_ASSERT(RobRLast, !beat_valid_q || (beat_last_q == (beat_index == slot_len_q[beat_slot])))
  `QAE_ASSERT_HANDSHAKE(RobR, r_valid_i, r_ready_o, {r_id_i, r_data_i, r_resp_i, r_last_i})
  `QAE_ASSERT(RobAllocFree, !alloc_i || (alloc_ok_o && !slot_busy_q[alloc_slot_o]))
  `QAE_ASSERT(RobFreeTwice, !order_free || slot_busy_q[order_head])
  `QAE_ASSERT(RobDoneFreeTwice, !done_free || slot_busy_q[done_head])
  `QAE_ASSERT(RobFreeOne, !(order_free && done_free && (order_head == done_head)))
  `QAE_ASSERT(RobOrderedHead, !order_valid || !Unordered[slot_client_q[order_head]])
  `QAE_ASSERT(RobDoneComplete, !done_valid || slot_complete(done_head))
  `QAE_ASSERT(RobOutCredit, !out_push || out_in_ready)
  `QAE_ASSERT(RobBusyQueued, (slot_busy_q != '0) || (!order_valid && !done_valid))
  `QAE_ASSERT_KNOWN(RobOutValidKnown, data_valid_o)
  `QAE_ASSERT_ONEHOT0(RobOutOneHot, data_valid_o)

`ifndef SYNTHESIS
`ifndef YOSYS
  // Each beat is released once, and per client the slots leave in the order
  // they were allocated
  logic [AxiMaxBeats-1:0] released_q[RdSlots];
  logic [15:0] slot_seq_q[RdSlots];
  logic [15:0] alloc_seq_q[NumRdClients];
  logic [15:0] free_seq_q[NumRdClients];
  logic release_twice;
  logic release_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < RdSlots; s++) begin
        released_q[s] <= '0;
        slot_seq_q[s] <= '0;
      end
      for (int unsigned c = 0; c < NumRdClients; c++) begin
        alloc_seq_q[c] <= '0;
        free_seq_q[c]  <= '0;
      end
    end else begin
      if (alloc_i) begin
        released_q[alloc_slot_o] <= '0;
        slot_seq_q[alloc_slot_o] <= alloc_seq_q[alloc_piece_i.client];
        alloc_seq_q[alloc_piece_i.client] <= alloc_seq_q[alloc_piece_i.client] + 1'b1;
      end
      if (rel_fire) released_q[rel_slot][rel_beat] <= 1'b1;
      if (order_free) begin
        free_seq_q[slot_client_q[order_head]] <= free_seq_q[slot_client_q[order_head]] + 1'b1;
      end
    end
  end

  assign release_twice = rel_fire && released_q[rel_slot][rel_beat];
  assign release_order = !order_free
      || (slot_seq_q[order_head] == free_seq_q[slot_client_q[order_head]]);

  `QAE_ASSERT(RobReleaseOnce, !release_twice)
  `QAE_ASSERT(RobReleaseOrder, release_order)
  `QAE_ASSERT(
      RobReleaseAll,
      !(order_free && !slot_drop_q[order_head]) || ((released_q[order_head] | (AxiMaxBeats'(1) << order_beat_q)) == AxiMaxBeats'((1 << (slot_len_q[order_head] + 1)) - 1)))
  `QAE_ASSERT(
      RobReleaseAllDone,
      !(done_free && !slot_drop_q[done_head]) || ((released_q[done_head] | (AxiMaxBeats'(1) << done_beat_q)) == AxiMaxBeats'((1 << (slot_len_q[done_head] + 1)) - 1)))
`endif
`endif

endmodule
