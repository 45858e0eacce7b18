`include "qae_assert.svh"
`include "qae_fv.svh"

// Proof harness of the read reorder buffer. The harness plays the read engine
// and the memory, and follows one burst, picked by track_i when it is
// allocated, beat by beat. Every beat carries in its data whether its burst is
// older or younger than the tracked one, so the order of all other bursts is
// checked against it without a model of every slot.
module qae_fv_axi_rob
  import qae_pkg::*;
  import qae_axi_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,
    input  logic                    abort_i,
    input  logic                    alloc_i,
    input  logic [   RdClientW-1:0] alloc_client_i,
    input  logic [      RdTagW-1:0] alloc_tag_i,
    input  beat_t                   alloc_len_i,
    input  logic                    alloc_req_last_i,
    input  logic                    track_i,
    input  logic                    r_valid_i,
    input  logic [       SlotW-1:0] r_slot_i,
    input  logic [             1:0] r_resp_i,
    input  logic [    AxiDataW-1:0] r_fill_i,
    input  logic [NumRdClients-1:0] data_ready_i,
    output logic                    alloc_ok_o,
    output logic [       SlotW-1:0] alloc_slot_o,
    output logic [     RdSlots-1:0] r_open_o,
    output logic [NumRdClients-1:0] data_valid_o,
    output rd_data_t                data_o,
    output logic [NumRdClients-1:0] client_busy_o
);

  typedef enum logic [1:0] {
    AgeOlder   = 2'd0,
    AgeTracked = 2'd1,
    AgeYounger = 2'd2
  } age_e;

  // Beat identity carried in the low data bits
  typedef struct packed {
    beat_t beat;
    age_e  age;
  } mark_t;

  localparam int unsigned MarkW = $bits(mark_t);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------

  rd_piece_t                    alloc_piece;
  logic      [      AxiIdW-1:0] r_id;
  logic      [    AxiDataW-1:0] r_data;
  logic                         r_last;
  logic                         r_ready;
  logic      [NumRdClients-1:0] data_valid;
  rd_data_t                     data;
  logic      [NumRdClients-1:0] client_busy;

  assign alloc_piece.client   = alloc_client_i;
  assign alloc_piece.tag      = alloc_tag_i;
  assign alloc_piece.addr     = '0;
  assign alloc_piece.len      = alloc_len_i;
  assign alloc_piece.req_last = alloc_req_last_i;

  qae_axi_rob u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .abort_i      (abort_i),
      .alloc_i      (alloc_i),
      .alloc_piece_i(alloc_piece),
      .alloc_ok_o   (alloc_ok_o),
      .alloc_slot_o (alloc_slot_o),
      .r_id_i       (r_id),
      .r_data_i     (r_data),
      .r_resp_i     (r_resp_i),
      .r_last_i     (r_last),
      .r_valid_i    (r_valid_i),
      .r_ready_o    (r_ready),
      .data_valid_o (data_valid),
      .data_ready_i (data_ready_i),
      .data_o       (data),
      .client_busy_o(client_busy),
      .job_beat_o   (),
      .err_valid_o  (),
      .err_client_o (),
      .err_o        ()
  );

  // ---------------------------------------------------------------------------
  // Memory side: beats still owed per slot
  // ---------------------------------------------------------------------------

  logic  [RdSlots-1:0] open_q;
  logic  [  BeatW:0]   sent_q [RdSlots];
  beat_t               len_q  [RdSlots];
  age_e                age_q  [RdSlots];

  logic                r_take;
  mark_t               r_mark;
  logic                tracked_q;
  age_e                alloc_age;

  assign r_take = r_valid_i && r_ready;
  assign r_mark = '{beat: beat_t'(sent_q[r_slot_i]), age: age_q[r_slot_i]};
  assign r_id   = AxiIdW'(r_slot_i);
  assign r_data = {r_fill_i[AxiDataW-1:MarkW], r_mark};
  assign r_last = (sent_q[r_slot_i] == {1'b0, len_q[r_slot_i]});

  // One burst per reset is tracked, so every burst allocated after it is younger
  always_comb begin
    if (tracked_q) alloc_age = AgeYounger;
    else if (track_i) alloc_age = AgeTracked;
    else alloc_age = AgeOlder;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      for (int unsigned s = 0; s < RdSlots; s++) begin
        sent_q[s] <= '0;
        len_q[s]  <= '0;
        age_q[s]  <= AgeOlder;
      end
    end else begin
      if (r_take) begin
        sent_q[r_slot_i] <= sent_q[r_slot_i] + 1'b1;
        if (r_last) open_q[r_slot_i] <= 1'b0;
      end
      if (alloc_i) begin
        open_q[alloc_slot_o] <= 1'b1;
        sent_q[alloc_slot_o] <= '0;
        len_q[alloc_slot_o]  <= alloc_len_i;
        age_q[alloc_slot_o]  <= alloc_age;
      end
    end
  end

  assign r_open_o      = open_q;
  assign data_valid_o  = data_valid;
  assign data_o        = data;
  assign client_busy_o = client_busy;

  // ---------------------------------------------------------------------------
  // Tracked burst
  // ---------------------------------------------------------------------------

  logic [    SlotW-1:0] t_slot_q;
  logic [RdClientW-1:0] t_client_q;
  logic [   RdTagW-1:0] t_tag_q;
  beat_t                t_len_q;
  logic                 t_req_last_q;
  logic [AxiMaxBeats-1:0] t_err_q;
  logic [      BeatW:0] t_rcvd_q;
  logic [      BeatW:0] t_dlv_q;
  logic                 t_drop_q;
  logic                 t_start;
  logic                 t_beat_in;

  logic                 pop;
  logic [RdClientW-1:0] pop_client;
  mark_t                pop_mark;

  // Reads of job clients in flight at an abort, or taken with it, are dropped
  assign t_start = alloc_i && track_i && !tracked_q;
  assign t_beat_in = r_take && tracked_q && (r_slot_i == t_slot_q) && open_q[r_slot_i]
      && (age_q[r_slot_i] == AgeTracked);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q    <= 1'b0;
      t_slot_q     <= '0;
      t_client_q   <= '0;
      t_tag_q      <= '0;
      t_len_q      <= '0;
      t_req_last_q <= 1'b0;
      t_err_q      <= '0;
      t_rcvd_q     <= '0;
      t_dlv_q      <= '0;
      t_drop_q     <= 1'b0;
    end else begin
      if (t_start) begin
        tracked_q    <= 1'b1;
        t_slot_q     <= alloc_slot_o;
        t_client_q   <= alloc_client_i;
        t_tag_q      <= alloc_tag_i;
        t_len_q      <= alloc_len_i;
        t_req_last_q <= alloc_req_last_i;
        t_err_q      <= '0;
        t_rcvd_q     <= '0;
        t_dlv_q      <= '0;
        t_drop_q     <= abort_i && (alloc_client_i != RdClientW'(RdCmd));
      end else begin
        if (abort_i && (t_client_q != RdClientW'(RdCmd))) t_drop_q <= 1'b1;

        if (t_beat_in) begin
          t_err_q[beat_t'(sent_q[r_slot_i])] <= r_resp_i[1];
          t_rcvd_q <= t_rcvd_q + 1'b1;
        end

        if (pop && (pop_mark.age == AgeTracked)) t_dlv_q <= t_dlv_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Client side
  // ---------------------------------------------------------------------------

  age_e last_age_q;
  logic drain_wait;

  assign pop = (data_valid & data_ready_i) != '0;
  assign pop_mark = mark_t'(data.data[MarkW-1:0]);

  always_comb begin
    pop_client = '0;
    for (int unsigned c = 0; c < NumRdClients; c++) begin
      if (data_valid[c]) pop_client = RdClientW'(c);
    end
  end

  assign drain_wait = (open_q == '0) && (data_ready_i == '1) && (client_busy != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_age_q <= AgeOlder;
    end else if (pop) begin
      last_age_q <= pop_mark.age;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus rules
  // ---------------------------------------------------------------------------

  // The read engine allocates only with room, the memory returns only beats
  // that are owed, once each and in burst order per ID
  `QAE_FV_ASSUME(AllocWithRoom, alloc_i, alloc_ok_o)
  `QAE_FV_ASSUME(ReadOwed, r_valid_i, open_q[r_slot_i])

  // R holds a beat that was not taken
  logic             r_hold_q;
  logic [SlotW-1:0] r_hold_slot_q;
  logic [      1:0] r_hold_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_hold_q      <= 1'b0;
      r_hold_slot_q <= '0;
      r_hold_resp_q <= '0;
    end else begin
      r_hold_q      <= r_valid_i && !r_ready;
      r_hold_slot_q <= r_slot_i;
      r_hold_resp_q <= r_resp_i;
    end
  end

  `QAE_FV_ASSUME(ReadHeld, r_hold_q,
                 r_valid_i && (r_slot_i == r_hold_slot_q) && (r_resp_i == r_hold_resp_q))

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Release order: no beat of an older burst after the tracked one, none of a
  // younger burst before it, and the tracked burst in beat order, exactly once
  `QAE_FV_ASSERT(OrderOneClient, 1'b1, $countones(data_valid) <= 1)
  `QAE_FV_ASSERT(OrderAgeKnown, pop, pop_mark.age != age_e'(2'd3))
  `QAE_FV_ASSERT(OrderAge, pop, pop_mark.age >= last_age_q)
  `QAE_FV_ASSERT(OrderTrackedBeat, pop && (pop_mark.age == AgeTracked),
                 tracked_q && !t_drop_q && ({1'b0, pop_mark.beat} == t_dlv_q)
                 && (t_dlv_q < t_rcvd_q))
  `QAE_FV_ASSERT(OrderTrackedFields, pop && (pop_mark.age == AgeTracked),
                 (pop_client == t_client_q) && (data.tag == t_tag_q)
                 && (data.last == (t_req_last_q && (pop_mark.beat == t_len_q)))
                 && (data.err == t_err_q[pop_mark.beat]))
  `QAE_FV_ASSERT(OrderTrackedFirst, pop && (pop_mark.age == AgeYounger),
                 t_drop_q || (t_dlv_q == {1'b0, t_len_q} + 1'b1))

  // Slots: none handed out while its data is still owed, none freed twice,
  // and an empty buffer takes a new burst
  `QAE_FV_ASSERT(SlotAllocFree, alloc_i, !open_q[alloc_slot_o])
  `QAE_FV_ASSERT(SlotFreeBusy, u_dut.order_free, u_dut.slot_busy_q[u_dut.order_head])
  `QAE_FV_ASSERT(SlotIdleTakes, client_busy == '0, alloc_ok_o)

  // Progress: with every beat back and every client ready, some beat or
  // burst moves one step on every cycle until the buffer is empty
  `QAE_FV_ASSERT(DrainStep, drain_wait,
                 u_dut.u_out_queue.pop || u_dut.rel_valid_q || u_dut.rel_fire || u_dut.order_skip
                 || u_dut.beat_valid_q)

  for (genvar s = 0; s < RdSlots; s++) begin : g_slot
    `QAE_FV_ASSERT(SlotOwedBusy, open_q[s], u_dut.slot_busy_q[s])
  end

  // Reachable: a four-beat tracked burst delivered after data came back out
  // of order, a younger beat behind it, a dropped tracked burst, a full queue
  `QAE_FV_COVER(CoverOutOfOrder,
                r_take && u_dut.order_valid && (r_slot_i != u_dut.order_head)
                && !u_dut.slot_drop_q[u_dut.order_head])
  `QAE_FV_COVER(CoverTrackedLast,
                pop && (pop_mark.age == AgeTracked) && (t_len_q == beat_t'(AxiMaxBeats - 1))
                && (pop_mark.beat == t_len_q))
  `QAE_FV_COVER(CoverYoungerAfter, pop && (pop_mark.age == AgeYounger) && !t_drop_q)
  `QAE_FV_COVER(CoverTrackedDropped, t_drop_q && (t_dlv_q != '0) && (t_rcvd_q == {1'b0, t_len_q} + 1'b1))
  `QAE_FV_COVER(CoverQueueFull, u_dut.u_out_queue.count_q == ($clog2(RdOutDepth + 1))'(RdOutDepth))

  // ---------------------------------------------------------------------------
  // Invariants that make the properties inductive
  // ---------------------------------------------------------------------------

  logic [SlotW:0] used;
  logic [SlotW-1:0] head;
  logic [SlotW-1:0] stage_slot;
  logic [BeatW:0] stage_rcvd;

  assign used = u_dut.order_wr_q - u_dut.order_rd_q;
  assign head = u_dut.order_head;
  assign stage_slot = u_dut.beat_slot_q;
  assign stage_rcvd = u_dut.slot_rcvd_q[stage_slot];

  `QAE_FV_ASSERT(InvRingUsed, 1'b1, used <= (SlotW + 1)'(RdSlots))
  `QAE_FV_ASSERT(InvRingRelIdle, !u_dut.order_valid, u_dut.order_beat_q == '0)
  `QAE_FV_ASSERT(InvRingRelBeat, u_dut.order_valid,
                 (u_dut.order_beat_q <= u_dut.slot_len_q[head])
                 && ({1'b0, u_dut.order_beat_q} <= u_dut.slot_rcvd_q[head]))

  // The harness runs the buffer with every client ordered
  `QAE_FV_ASSERT(InvRingNoDone, 1'b1, !u_dut.done_valid && (u_dut.done_beat_q == '0))
  `QAE_FV_ASSERT(InvRingStage, u_dut.beat_valid_q,
                 u_dut.slot_busy_q[stage_slot]
                 && (stage_rcvd <= {1'b0, u_dut.slot_len_q[stage_slot]})
                 && (u_dut.beat_last_q == (stage_rcvd == {1'b0, u_dut.slot_len_q[stage_slot]})))

  // Live entries of the order queue, by slot and by position from the head
  logic [RdSlots-1:0] pos_live;
  logic [SlotW-1:0] pos_slot[RdSlots];

  for (genvar p = 0; p < RdSlots; p++) begin : g_pos
    assign pos_live[p] = (SlotW + 1)'(p) < used;
    assign pos_slot[p] = u_dut.order_q[SlotW'(u_dut.order_rd_q[SlotW-1:0] + SlotW'(p))];
  end

  for (genvar s = 0; s < RdSlots; s++) begin : g_inv_slot
    logic in_ring;
    logic staged;

    always_comb begin
      in_ring = 1'b0;
      for (int unsigned p = 0; p < RdSlots; p++) begin
        if (pos_live[p] && (pos_slot[p] == SlotW'(s))) in_ring = 1'b1;
      end
    end

    assign staged = u_dut.beat_valid_q && (stage_slot == SlotW'(s));

    `QAE_FV_ASSERT(InvRingBusy, 1'b1, u_dut.slot_busy_q[s] == in_ring)
    `QAE_FV_ASSERT(InvRingShadow, u_dut.slot_busy_q[s],
                   (u_dut.slot_len_q[s] == len_q[s])
                   && ((u_dut.slot_rcvd_q[s] + (BeatW + 1)'(staged)) == sent_q[s])
                   && (open_q[s] == (sent_q[s] <= {1'b0, len_q[s]}))
                   && (u_dut.slot_rcvd_q[s] <= {1'b0, len_q[s]} + 1'b1))
  end

  // The queue holds as many entries as there are busy slots, so a new burst
  // never lands on a live entry
  logic [SlotW:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int unsigned b = 0; b < RdSlots; b++) busy_count += (SlotW + 1)'(u_dut.slot_busy_q[b]);
  end

  `QAE_FV_ASSERT(InvRingCount, 1'b1, used == busy_count)

  // A slot sits at one live position only
  for (genvar p = 1; p < RdSlots; p++) begin : g_inv_pos
    for (genvar q = 0; q < p; q++) begin : g_other
      `QAE_FV_ASSERT(InvRingDistinct, pos_live[p], pos_slot[p] != pos_slot[q])
    end
  end

  // Ages rise along the order queue, and only the tracked burst is tracked
  logic t_in_ring;

  assign t_in_ring = tracked_q && u_dut.slot_busy_q[t_slot_q] && (age_q[t_slot_q] == AgeTracked);

  for (genvar s = 0; s < RdSlots; s++) begin : g_inv_age
    `QAE_FV_ASSERT(InvAgeKnown, u_dut.slot_busy_q[s],
                   (age_q[s] != age_e'(2'd3)) && (tracked_q || (age_q[s] == AgeOlder))
                   && ((age_q[s] != AgeTracked) || (SlotW'(s) == t_slot_q))
                   && (!u_dut.slot_drop_q[s] || (u_dut.slot_client_q[s] != RdClientW'(RdCmd))))
  end

  for (genvar p = 1; p < RdSlots; p++) begin : g_inv_age_pos
    `QAE_FV_ASSERT(InvAgeRing, pos_live[p], age_q[pos_slot[p-1]] <= age_q[pos_slot[p]])
  end

  `QAE_FV_ASSERT(InvHeadAge, u_dut.order_valid, last_age_q <= age_q[head])

  // Tracked burst in the slot table
  logic [BeatW:0] t_released;

  assign t_released = !t_in_ring ? {1'b0, t_len_q} + 1'b1
      : (u_dut.order_valid && (head == t_slot_q)) ? {1'b0, u_dut.order_beat_q} : '0;

  `QAE_FV_ASSERT(InvTrackedSlot, t_in_ring,
                 (u_dut.slot_client_q[t_slot_q] == t_client_q)
                 && (u_dut.slot_tag_q[t_slot_q] == t_tag_q)
                 && (u_dut.slot_req_last_q[t_slot_q] == t_req_last_q)
                 && (len_q[t_slot_q] == t_len_q)
                 && (sent_q[t_slot_q] == t_rcvd_q)
                 && (u_dut.slot_drop_q[t_slot_q] == t_drop_q))
  `QAE_FV_ASSERT(InvTrackedGone, tracked_q && !t_in_ring, t_rcvd_q == {1'b0, t_len_q} + 1'b1)
  for (genvar b = 0; b < AxiMaxBeats; b++) begin : g_inv_err
    `QAE_FV_ASSERT(InvTrackedErr, t_in_ring && ((BeatW + 1)'(b) < u_dut.slot_rcvd_q[t_slot_q]),
                   u_dut.slot_err_q[t_slot_q][b] == t_err_q[b])
  end
  `QAE_FV_ASSERT(InvTrackedStage, t_in_ring && u_dut.beat_valid_q && (stage_slot == t_slot_q),
                 t_err_q[beat_t'(stage_rcvd)] == u_dut.beat_resp_q[1])

  // Beat register and reorder RAM hold the marks of their bursts
  `QAE_FV_ASSERT(InvStageMark, u_dut.beat_valid_q,
                 mark_t'(u_dut.beat_data_q[MarkW-1:0])
                 == mark_t'{beat: beat_t'(stage_rcvd), age: age_q[stage_slot]})

`ifdef FORMAL
  // The proof model of the RAM keeps its words in g_full
  mark_t ram_mark[RdSlots*AxiMaxBeats];

  always_comb begin
    for (int unsigned w = 0; w < RdSlots * AxiMaxBeats; w++) begin
      ram_mark[w] = mark_t'(u_dut.u_rob_ram.g_full.mem[w][MarkW-1:0]);
    end
  end

  for (genvar s = 0; s < RdSlots; s++) begin : g_inv_ram_slot
    for (genvar b = 0; b < AxiMaxBeats; b++) begin : g_beat
      `QAE_FV_ASSERT(InvRamMark,
                     u_dut.slot_busy_q[s] && !u_dut.slot_drop_q[s]
                     && ((BeatW + 1)'(b) < u_dut.slot_rcvd_q[s]),
                     ram_mark[s*AxiMaxBeats+b] == mark_t'{beat: beat_t'(b), age: age_q[s]})
    end
  end
`endif

  // Release stage, followed by a copy of the mark it read
  mark_t rel_mark_q;
  logic  rel_alive;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_mark_q <= '{beat: '0, age: AgeOlder};
    end else if (u_dut.rel_fire) begin
      rel_mark_q <= '{beat: u_dut.rel_beat, age: age_q[u_dut.rel_slot]};
    end
  end

  assign rel_alive = u_dut.rel_valid_q && !u_dut.rel_drop_q;

  `QAE_FV_ASSERT(InvRelMark, u_dut.rel_valid_q, mark_t'(u_dut.rob_rdata[MarkW-1:0]) == rel_mark_q)
  `QAE_FV_ASSERT(InvRelAge, rel_alive,
                 (rel_mark_q.age >= last_age_q) && (!u_dut.order_valid || (rel_mark_q.age <= age_q[head]))
                 && (rel_mark_q.age != age_e'(2'd3)) && (tracked_q || (rel_mark_q.age == AgeOlder)))
  `QAE_FV_ASSERT(InvRelDrop, u_dut.rel_valid_q && u_dut.rel_drop_q,
                 u_dut.rel_client_q != RdClientW'(RdCmd))

  // Output queue: used entries from the read pointer on, ages rising
  localparam int unsigned QueueW = $clog2(RdOutDepth);

  rd_data_t [RdOutDepth-1:0]         qdata;
  logic [RdOutDepth-1:0][QueueW-1:0] qpos;
  logic [RdOutDepth-1:0]             qlive;
  mark_t [RdOutDepth-1:0]            qmark;
  logic [RdOutDepth-1:0]             qtracked;
  logic [RdOutDepth-1:0][QueueW:0]   qtracked_ahead;
  logic [QueueW:0]                   queue_tracked;
  logic [BeatW:0]                    t_in_flight;

  always_comb begin
    for (int unsigned e = 0; e < RdOutDepth; e++) begin
      qpos[e]     = QueueW'(QueueW'(e) - u_dut.u_out_queue.rd_ptr_q);
      qlive[e]    = u_dut.u_out_queue.used_q[e] && u_dut.u_out_queue.live_q[e];
      qdata[e]    = u_dut.u_out_queue.data_q[e];
      qmark[e]    = mark_t'(qdata[e].data[MarkW-1:0]);
      qtracked[e] = qlive[e] && (qmark[e].age == AgeTracked);
    end
    queue_tracked = '0;
    for (int unsigned e = 0; e < RdOutDepth; e++) begin
      queue_tracked += (QueueW + 1)'(qtracked[e]);
      qtracked_ahead[e] = '0;
      for (int unsigned f = 0; f < RdOutDepth; f++) begin
        if (qtracked[f] && (qpos[f] < qpos[e])) qtracked_ahead[e] += 1'b1;
      end
    end
    t_in_flight = (BeatW + 1)'(queue_tracked)
        + (BeatW + 1)'(rel_alive && (rel_mark_q.age == AgeTracked));
  end

  `QAE_FV_ASSERT(InvRingQueuePointers, 1'b1,
                 (u_dut.u_out_queue.count_q <= ($clog2(RdOutDepth + 1))'(RdOutDepth))
                 && ((u_dut.u_out_queue.live_q & ~u_dut.u_out_queue.used_q) == '0)
                 && (u_dut.u_out_queue.wr_ptr_q
                 == QueueW'(u_dut.u_out_queue.rd_ptr_q + u_dut.u_out_queue.count_q)))
  `QAE_FV_ASSERT(InvQueueTracked, tracked_q && !t_drop_q, t_dlv_q + t_in_flight == t_released)
  `QAE_FV_ASSERT(InvQueueDropped, t_drop_q, t_in_flight == '0)
  `QAE_FV_ASSERT(InvRelTracked, rel_alive && (rel_mark_q.age == AgeTracked),
                 ({1'b0, rel_mark_q.beat} == t_dlv_q + (BeatW + 1)'(queue_tracked))
                 && (u_dut.rel_client_q == t_client_q) && (u_dut.rel_tag_q == t_tag_q)
                 && (u_dut.rel_last_q == (t_req_last_q && (rel_mark_q.beat == t_len_q)))
                 && (u_dut.rel_err_q == t_err_q[rel_mark_q.beat]))

  for (genvar e = 0; e < RdOutDepth; e++) begin : g_inv_queue
    `QAE_FV_ASSERT(InvRingQueueUsed, 1'b1,
                   (u_dut.u_out_queue.used_q[e] == ({1'b0, qpos[e]} < u_dut.u_out_queue.count_q))
                   && (!u_dut.u_out_queue.used_q[e] || (u_dut.u_out_queue.keep_q[e]
                   == (u_dut.u_out_queue.owner_q[e] == RdClientW'(RdCmd)))))
    `QAE_FV_ASSERT(InvQueueAge, qlive[e],
                   (qmark[e].age >= last_age_q) && (qmark[e].age != age_e'(2'd3))
                   && (tracked_q || (qmark[e].age == AgeOlder))
                   && (!rel_alive || (qmark[e].age <= rel_mark_q.age))
                   && (!u_dut.order_valid || (qmark[e].age <= age_q[head])))
    `QAE_FV_ASSERT(InvQueueTrackedBeat, qtracked[e],
                   ({1'b0, qmark[e].beat} == t_dlv_q + (BeatW + 1)'(qtracked_ahead[e]))
                   && (u_dut.u_out_queue.owner_q[e] == t_client_q)
                   && (qdata[e].tag == t_tag_q)
                   && (qdata[e].last == (t_req_last_q && (qmark[e].beat == t_len_q)))
                   && (qdata[e].err == t_err_q[qmark[e].beat]))
    for (genvar f = 0; f < RdOutDepth; f++) begin : g_pair
      if (e != f) begin : g_other
        `QAE_FV_ASSERT(InvQueueOrder, qlive[e] && qlive[f] && (qpos[e] < qpos[f]),
                       qmark[e].age <= qmark[f].age)
      end
    end
  end

  `QAE_FV_ASSERT(InvLastAge, last_age_q != AgeOlder, tracked_q && (last_age_q != age_e'(2'd3)))
  `QAE_FV_ASSERT(InvLastYounger, last_age_q == AgeYounger,
                 t_drop_q || (t_dlv_q == {1'b0, t_len_q} + 1'b1))

`ifdef FORMAL
  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end
`endif

endmodule
