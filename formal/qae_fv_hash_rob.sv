`include "qae_assert.svh"
`include "qae_fv.svh"

// Proof harness of the probe reorder buffer. The harness plays probe dispatch
// and the walk lanes, and follows one probe, picked by track_i when its slot is
// allocated, result by result. Every probe row carries in its low bits whether
// its probe is older or younger than the tracked one, so the order of all
// other results is checked against it without a model of every slot.
module qae_fv_hash_rob
  import qae_pkg::*;
  import qae_hash_pkg::*;
#(
    parameter  int unsigned Slots    = RobSlots,
    localparam int unsigned SlotNumW = $clog2(Slots),
    localparam int unsigned SlotRows = Slots / RobBanks,
    localparam int unsigned SlotRowW = $clog2(SlotRows)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  logic       [    Lanes-1:0]          alloc_valid_i,
    input  row_id_t    [    Lanes-1:0]          alloc_row_i,
    input  logic       [    Lanes-1:0]          alloc_done_i,
    input  logic       [    Lanes-1:0]          alloc_synth_i,
    input  logic                                track_i,
    input  logic       [$clog2(Lanes)-1:0]      track_lane_i,
    input  logic       [WalkLanes-1:0]          group_valid_i,
    input  rob_group_t [WalkLanes-1:0]          group_i,
    input  logic                                out_space_i,
    output logic       [WalkLanes-1:0]          group_ready_o,
    output logic       [    SlotNumW-1:0]          head_o,
    output logic       [    SlotNumW-1:0]          tail_o,
    output logic       [      SlotNumW:0]          free_o,
    output logic       [  RobPosW-1:0]          head_rel_o,
    output logic                                beat_valid_o,
    output res_beat_t                           beat_o
);

  localparam int unsigned LaneIdxW = $clog2(Lanes);
  localparam int unsigned CountW = 8;  // result counters of the tracked probe
  localparam int unsigned PosMarkW = 4;  // position mark in the payload

  typedef enum logic [1:0] {
    AgeOlder   = 2'd0,
    AgeTracked = 2'd1,
    AgeYounger = 2'd2
  } age_e;

  // ---------------------------------------------------------------------------
  // Stimulus with marks
  // ---------------------------------------------------------------------------

  logic                      armed_q;
  logic [        SlotNumW-1:0]  p_slot_q;
  logic [       CountW-1:0]  p_written_q;
  logic                      p_done_q;
  logic                      p_synth_q;
  logic                      p_start;

  row_id_t    [    Lanes-1:0] alloc_row;
  age_e       [    Lanes-1:0] alloc_age;
  rob_group_t [WalkLanes-1:0] group;

  assign p_start = track_i && alloc_valid_i[track_lane_i] && !armed_q && !flush_i;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (armed_q) alloc_age[i] = AgeYounger;
      else if (!p_start || (LaneIdxW'(i) < track_lane_i)) alloc_age[i] = AgeOlder;
      else if (LaneIdxW'(i) == track_lane_i) alloc_age[i] = AgeTracked;
      else alloc_age[i] = AgeYounger;
      alloc_row[i] = {alloc_row_i[i][31:2], alloc_age[i]};
    end
  end

  // Results of the tracked probe carry their position
  always_comb begin
    group = group_i;
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      if (armed_q && !p_done_q && (group_i[l].slot == p_slot_q)) begin
        for (int unsigned i = 0; i < GroupRes; i++) begin
          group[l].res[i].payload[PosMarkW-1:0] = PosMarkW'(p_written_q + CountW'(i));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------

  qae_hash_rob #(
      .Slots(Slots)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .alloc_valid_i(alloc_valid_i),
      .alloc_row_i  (alloc_row),
      .alloc_done_i (alloc_done_i),
      .alloc_synth_i(alloc_synth_i),
      .tail_o       (tail_o),
      .free_o       (free_o),
      .group_valid_i(group_valid_i),
      .group_ready_o(group_ready_o),
      .group_i      (group),
      .side_we_o    (),
      .side_row_o   (),
      .side_data_o  (),
      .head_o       (head_o),
      .head_rel_o   (head_rel_o),
      .stream_free_o(),
      .empty_o      (),
      .out_space_i  (out_space_i),
      .beat_valid_o (beat_valid_o),
      .beat_o       (beat_o)
  );

  // ---------------------------------------------------------------------------
  // Tracked probe
  // ---------------------------------------------------------------------------

  // Tracked results decided in the last cycle, now on the output
  logic [CountW-1:0] p_inflight_q;


  logic [ SlotNumW-1:0] p_alloc_slot;
  logic [CountW-1:0] p_granted;
  logic              p_group_done;
  logic              p_group_synth;

  assign p_alloc_slot = tail_o + SlotNumW'(track_lane_i);

  always_comb begin
    p_granted     = '0;
    p_group_done  = 1'b0;
    p_group_synth = 1'b0;
    for (int unsigned l = 0; l < WalkLanes; l++) begin
      if (group_valid_i[l] && group_ready_o[l] && armed_q && !p_done_q
          && (group_i[l].slot == p_slot_q)) begin
        p_granted     = CountW'(group_i[l].count);
        p_group_done  = group_i[l].done;
        p_group_synth = group_i[l].synth;
      end
    end
  end

  // Output lanes, with the age of each and the tracked results ahead of it
  age_e [Lanes-1:0]              out_age;
  logic [Lanes-1:0]              out_tracked;
  logic [Lanes-1:0][CountW-1:0]  out_index;
  logic [CountW-1:0]             out_tracked_count;
  logic [CountW-1:0]             p_out_q;

  always_comb begin
    out_tracked_count = '0;
    for (int unsigned o = 0; o < Lanes; o++) begin
      out_age[o] = age_e'(beat_o.res[o].probe_row[1:0]);
      out_tracked[o] = beat_valid_o && beat_o.valid[o] && (out_age[o] == AgeTracked);
      out_index[o] = p_out_q + out_tracked_count;
      out_tracked_count += CountW'(out_tracked[o]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q     <= 1'b0;
      p_slot_q    <= '0;
      p_written_q <= '0;
      p_out_q     <= '0;
      p_done_q    <= 1'b0;
      p_synth_q   <= 1'b0;
    end else if (flush_i) begin
      armed_q <= 1'b0;
    end else if (p_start) begin
      armed_q     <= 1'b1;
      p_slot_q    <= p_alloc_slot;
      p_written_q <= CountW'(alloc_synth_i[track_lane_i]);
      p_out_q     <= '0;
      p_done_q    <= alloc_done_i[track_lane_i];
      p_synth_q   <= alloc_synth_i[track_lane_i];
    end else begin
      p_written_q <= p_written_q + p_granted;
      p_out_q     <= p_out_q + out_tracked_count;
      if (p_group_done) p_done_q <= 1'b1;
      if (p_group_synth) p_synth_q <= 1'b1;
    end
  end

  // Stream order and the space rule
  age_e last_age_q;
  logic space_q;
  logic head_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_age_q  <= AgeOlder;
      space_q     <= 1'b0;
      head_wait_q <= 1'b0;
    end else begin
      space_q <= out_space_i && !flush_i;
      head_wait_q <= armed_q && !flush_i && out_space_i && (head_o == p_slot_q)
          && (p_written_q != p_out_q + p_inflight_q);
      if (flush_i) begin
        last_age_q <= AgeOlder;
      end else if (beat_valid_o) begin
        for (int unsigned o = 0; o < Lanes; o++) begin
          if (beat_o.valid[o]) last_age_q <= out_age[o];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus rules
  // ---------------------------------------------------------------------------

  logic [SlotNumW:0] occupied;

  assign occupied = (SlotNumW + 1)'(Slots) - free_o;

  `QAE_FV_ASSUME(AllocPacked, 1'b1, ((alloc_valid_i + 1'b1) & alloc_valid_i) == '0)
  `QAE_FV_ASSUME(AllocFits, 1'b1, (SlotNumW + 1)'($countones(alloc_valid_i)) <= free_o)
  `QAE_FV_ASSUME(FlushQuiet, flush_i, (alloc_valid_i == '0) && (group_valid_i == '0))
`ifdef QAE_FV_LANES
  `QAE_FV_ASSUME(FewLanes, 1'b1, (group_valid_i >> `QAE_FV_LANES) == '0)
`endif
  for (genvar i = 0; i < Lanes; i++) begin : g_alloc_rules
    `QAE_FV_ASSUME(AllocSynthDone, alloc_valid_i[i] && alloc_synth_i[i], alloc_done_i[i])
  end

  // Results released from a slot, which only the head slot can have
  function automatic logic [RobPosW-1:0] released(logic [SlotNumW-1:0] slot);
    return (slot == u_dut.head_q[SlotNumW-1:0]) ? u_dut.head_rel_q : '0;
  endfunction

  // A walk lane sends the groups of its own slots in ring order, within the
  // slot's eight columns, and nothing after the slot's last group
  for (genvar l = 0; l < WalkLanes; l++) begin : g_group_rules
    logic [SlotNumW-1:0] slot;
    logic [RobPosW-1:0] held;

    assign slot = SlotNumW'(group_i[l].slot);
    assign held = (slot == head_o) ? head_rel_o : '0;

    `QAE_FV_ASSUME(GroupSlotFits, group_valid_i[l], (group_i[l].slot >> SlotNumW) == '0)
    // A lane serves the slots of its own slot bank
    `QAE_FV_ASSUME(GroupLaneBank, group_valid_i[l],
                   group_i[l].slot[RobBankW-1:0] == RobBankW'(l % RobBanks))
    `QAE_FV_ASSUME(GroupLive, group_valid_i[l],
                   ({1'b0, SlotNumW'(slot - head_o)} < occupied) && !u_dut.done_q[slot])
    `QAE_FV_ASSUME(GroupInOrder, group_valid_i[l],
                   (group_i[l].pos == u_dut.written_q[slot]) && (group_i[l].count <= 3'd4)
                   && ((group_i[l].pos + RobPosW'(group_i[l].count) - held)
                   <= RobPosW'(RobCols)))
    // Groups for the stream buffer of the oldest slot are not covered here
    `QAE_FV_ASSUME(GroupInColumns, group_valid_i[l], !group_i[l].stream)
    // An unmatched probe has no other result
    `QAE_FV_ASSUME(GroupSynth, group_valid_i[l] && group_i[l].synth,
                   (group_i[l].count == 3'd1) && group_i[l].done && (group_i[l].pos == '0)
                   && (released(slot) == '0) && (!armed_q || p_done_q || (slot != p_slot_q) || (p_written_q == '0)))
    for (genvar m = l + 1; m < WalkLanes; m++) begin : g_other
      `QAE_FV_ASSUME(GroupOwnSlot, group_valid_i[l] && group_valid_i[m],
                     slot != SlotNumW'(group_i[m].slot))
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // At most four results a beat, packed from lane 0, only with output space
  `QAE_FV_ASSERT(OrderBeatPacked, beat_valid_o,
                 (beat_o.valid != '0) && (((beat_o.valid + 1'b1) & beat_o.valid) == '0))
  `QAE_FV_ASSERT(OrderBeatSpace, beat_valid_o, space_q)

  // Probe order: no result of an older probe after the tracked one, none of a
  // younger probe before the tracked one is complete, and the tracked probe's
  // results in order, each exactly once
  for (genvar o = 0; o < Lanes; o++) begin : g_lane
    age_e prior_age;

    if (o == 0) begin : g_first
      assign prior_age = last_age_q;
    end else begin : g_next
      assign prior_age = out_age[o-1];
    end

    `QAE_FV_ASSERT(OrderAge, beat_valid_o && beat_o.valid[o],
                   (out_age[o] != age_e'(2'd3)) && (out_age[o] >= prior_age))
    `QAE_FV_ASSERT(OrderTrackedResult, out_tracked[o],
                   armed_q && (CountW'(p_written_q - out_index[o] - 1'b1) < CountW'(2 * RobCols))
                   && (p_synth_q ? ((beat_o.res[o].build_row == NullRowId)
                   && (beat_o.res[o].payload == '0))
                   : (beat_o.res[o].payload[PosMarkW-1:0] == PosMarkW'(out_index[o]))))
    `QAE_FV_ASSERT(OrderTrackedFirst, beat_valid_o && beat_o.valid[o] && (out_age[o] == AgeYounger),
                   p_done_q && (out_index[o] == p_written_q))
  end

  // The head probe's results leave in the cycle after the decision
  `QAE_FV_ASSERT(ProgressHead, head_wait_q, beat_valid_o && (out_tracked != '0))

  // Reachable: a tracked probe streaming past its eight columns, a full beat
  // that ends a tracked probe and starts a younger one, a synthetic result
  `QAE_FV_COVER(CoverStream, (out_tracked != '0) && (out_index[0] > CountW'(RobCols)))
  `QAE_FV_COVER(CoverHandOver, beat_valid_o && (beat_o.valid == '1) && (out_age[0] == AgeTracked)
                && (out_age[Lanes-1] == AgeYounger))
  `QAE_FV_COVER(CoverSynth, (out_tracked != '0) && p_synth_q)

  // ---------------------------------------------------------------------------
  // Invariants that make the properties inductive
  // ---------------------------------------------------------------------------

  logic [CountW-1:0] p_decided;
  logic [ SlotNumW-1:0] head;
  logic [   SlotNumW:0] used;
  logic              p_in_ring;
  logic              p_live;
  logic              p_held_q;
  logic [CountW-1:0] p_released;

  assign head = u_dut.head_q[SlotNumW-1:0];
  assign used = u_dut.tail_q - u_dut.head_q;
  assign p_in_ring = {1'b0, SlotNumW'(p_slot_q - head)} < used;
  assign p_live = armed_q && p_held_q && p_in_ring;
  assign p_released = p_out_q + p_inflight_q;

  // The tracked probe holds its slot from allocation until it leaves the ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_held_q <= 1'b0;
    end else begin
      p_held_q <= p_start || (p_held_q && p_in_ring && !flush_i);
    end
  end

  // Age of a live slot follows from its place in the ring
  function automatic age_e slot_age(logic [SlotNumW-1:0] slot);
    if (!armed_q) return AgeOlder;
    if (!p_live) return AgeYounger;
    if (slot == p_slot_q) return AgeTracked;
    if (SlotNumW'(slot - head) < SlotNumW'(p_slot_q - head)) return AgeOlder;
    return AgeYounger;
  endfunction

  always_comb begin
    p_decided = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      if (p_live && (u_dut.rel_slot[i] == p_slot_q)) p_decided += CountW'(u_dut.rel_taken[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_inflight_q <= '0;
    end else begin
      p_inflight_q <= flush_i ? '0 : p_decided;
    end
  end

  `QAE_FV_ASSERT(InvRingUsed, 1'b1, used <= (SlotNumW + 1)'(Slots))
  `QAE_FV_ASSERT(InvRingFree, 1'b1, (free_o == (SlotNumW + 1)'(Slots) - used) && (head_o == head))
  `QAE_FV_ASSERT(InvHeadRel, used == '0, u_dut.head_rel_q == '0)
  // Stream groups are left out above, so the stream buffer stays empty
  `QAE_FV_ASSERT(InvStreamEmpty, 1'b1, u_dut.stream_wr_q == u_dut.stream_rd_q)
  for (genvar b = 0; b < RobBanks; b++) begin : g_inv_bank
    `QAE_FV_ASSERT(InvBankRow, 1'b1,
                   u_dut.bank_row_q[b] == SlotRowW'((head + SlotNumW'(RobBanks - 1 - b)) >> 2))
  end
  `QAE_FV_ASSERT(InvHeadAge, used != '0, last_age_q <= slot_age(head))
  `QAE_FV_ASSERT(InvLastAge, 1'b1, (last_age_q != age_e'(2'd3))
                 && (armed_q || (last_age_q == AgeOlder))
                 && ((last_age_q != AgeYounger) || (p_done_q && (p_released == p_written_q))))
  `QAE_FV_ASSERT(InvBeatTracked, 1'b1, p_inflight_q == out_tracked_count)
  for (genvar o = 0; o < Lanes; o++) begin : g_inv_lane
    `QAE_FV_ASSERT(InvBeatLive, beat_valid_o && beat_o.valid[o],
                   (out_age[o] != age_e'(2'd3)) && (armed_q || (out_age[o] == AgeOlder))
                   && ((used == '0) || (out_age[o] <= slot_age(head))))
  end

  // Slot invariant: only the head has released results, no slot holds more
  // than its columns, and a synthetic result is the slot's only one
  function automatic logic slot_ok(logic [SlotNumW-1:0] slot);
    if ({1'b0, SlotNumW'(slot - head)} >= used) return 1'b1;
    return ((slot == head) || (released(slot) == '0))
        && (RobPosW'(u_dut.written_q[slot] - released(slot)) <= RobPosW'(RobCols))
        && (!u_dut.synth_q[slot] || (u_dut.done_q[slot] && (u_dut.written_q[slot] == 4'd1)
        && (released(slot) <= 4'd1)));
  endfunction

`ifdef QAE_FV_EVERY_SLOT
  for (genvar s = 0; s < Slots; s++) begin : g_inv_slot
    `QAE_FV_ASSERT(InvSlotAll, 1'b1, slot_ok(SlotNumW'(s)))
  end
`endif

  `QAE_FV_ASSERT(InvTrackedSlot, p_live,
                 (u_dut.written_q[p_slot_q] == RobPosW'(p_written_q))
                 && (released(p_slot_q) == RobPosW'(p_released))
                 && (u_dut.done_q[p_slot_q] == p_done_q) && (u_dut.synth_q[p_slot_q] == p_synth_q)
                 && (CountW'(p_written_q - p_released) <= CountW'(RobCols))
                 && (!p_synth_q || (p_written_q == CountW'(1))))
  `QAE_FV_ASSERT(InvTrackedGone, armed_q && !p_live,
                 p_done_q && (p_released == p_written_q) && (!p_synth_q || (p_written_q == CountW'(1))))

`ifdef FORMAL
  // Probe row RAMs keep every row, result RAMs one row, picked here as the
  // tracked probe's row. A live slot's probe row carries the slot's age.
  function automatic logic row_ok(logic [SlotNumW-1:0] slot, logic [1:0] age);
    return ({1'b0, SlotNumW'(slot - head)} >= used) || (age == slot_age(slot));
  endfunction

`ifdef QAE_FV_EVERY_SLOT
  logic [1:0] row_age[Slots];

  for (genvar k = 0; k < RobBanks; k++) begin : g_row_ram
    always_comb begin
      for (int unsigned r = 0; r < SlotRows; r++) begin
        row_age[r*RobBanks+k] = u_dut.g_probe_row[k].u_ram.g_full.mem[r][1:0];
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_inv_row
    `QAE_FV_ASSERT(InvRowAll, 1'b1, row_ok(SlotNumW'(s), row_age[s]))
  end
`endif

  // The same two invariants for one slot picked by the solver, which proves
  // them for every slot. The other proofs then assume them for all slots.
  logic [      SlotNumW-1:0] any_slot_q;
  logic [RobBanks-1:0][1:0] any_bank_age;
  logic [            1:0] any_age;

  always_ff @(posedge clk_i) any_slot_q <= any_slot_q;

  for (genvar k = 0; k < RobBanks; k++) begin : g_any_row
    always_comb any_bank_age[k] = u_dut.g_probe_row[k].u_ram.g_full.mem[any_slot_q[SlotNumW-1:2]][1:0];
  end

  assign any_age = any_bank_age[any_slot_q[1:0]];

`ifdef QAE_FV_NO_ROW
  `QAE_FV_ASSERT(InvSlotAny, 1'b1, slot_ok(any_slot_q))
`else
  `QAE_FV_ASSERT(InvSlotAny, 1'b1, slot_ok(any_slot_q) && row_ok(any_slot_q, any_age))
`endif

  for (genvar r = 0; r < RobBanks * RobCols; r++) begin : g_res_ram
    logic [PosMarkW-1:0] word;

    always_comb word = u_dut.g_ram[r].u_ram.g_one_row.word_q[PosMarkW-1:0];

    `QAE_FV_ASSUME(TrackRow, armed_q, u_dut.g_ram[r].u_ram.g_one_row.track_q == p_slot_q[SlotNumW-1:2])

    for (genvar j = 0; j < RobCols; j++) begin : g_pos
      logic [CountW-1:0] pos;
      logic [RobColW-1:0] col;

      assign pos = p_released + CountW'(j);
      assign col = RobColW'(pos) + p_slot_q[4:2];

      `QAE_FV_ASSERT(InvResultWord,
                     p_live && !p_synth_q && (CountW'(j) < CountW'(p_written_q - p_released))
                     && ({p_slot_q[1:0], col} == 5'(r)),
                     word == PosMarkW'(pos))
    end
  end

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end
`endif

endmodule
