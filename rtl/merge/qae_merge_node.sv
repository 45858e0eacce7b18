`include "qae_assert.svh"

// Two-way merge node of the sort merge tree and of the run generator levels.
// We compare candidates along anti-diagonals of the merge path: the diagonal
// launched at depth k holds the comparisons (A[d], B[k-d]) for every way the
// next k picks can split between the inputs. Its 64-bit slices are compared
// side by side and their result bits registered, so a pick in a later cycle
// only selects finished bits and combines them in two gates. Equal candidates
// go to A. Each input keeps the candidates that are read in a small front
// stage that shifts, and in two-pick nodes the rest in a ring that never
// moves. A streaming node is never cleared between pairs of sequences: every
// record carries its pair's parity in the run tag, and a record of the next
// pair ranks above every record of the current one.
module qae_merge_node
  import qae_pkg::*;
  import qae_merge_pkg::*;
#(
    parameter int unsigned Picks        = 1,
    parameter int unsigned Room         = 2,
    // Candidates an input can bring per cycle: one from a one-pick child
    parameter int unsigned InPicks      = MaxPicks,
    // Compare the row ID after the key, and carry the payload along
    parameter bit          CompareRow   = 1'b0,
    parameter bit          CarryPayload = 1'b0,
    // Run tag bits that arrive from below. The node puts its side bit above them.
    parameter int unsigned TagBits      = 0,
    // Pairs stream back to back, told apart by tag bit 0
    parameter bit          Stream       = 1'b0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  merge_link_t              in_i       [2],
    output logic        [SpaceW-1:0] space_o    [2],
    output merge_link_t              out_o,
    input  logic        [SpaceW-1:0] out_space_i
);

  // One model per node kind rather than inlined copies, which Verilator
  // would otherwise compile into a single very large function
  /* verilator no_inline_module */

  // Slices are compared side by side in the launch cycle and their bits are
  // usable from the next, so a node looks one pick ahead per pick per cycle.
  // The lowest slice keeps only less-or-equal, because A wins a full tie.
  localparam int unsigned CmpW = KeyW + (CompareRow ? 32 : 0);
  localparam int unsigned CmpSlices = (CmpW + SliceW - 1) / SliceW;
  localparam int unsigned CmpLanes = Picks * 2;
  localparam int unsigned Slots = CmpLanes;
  // The room for arrivals sits behind the front stage in a ring of its own,
  // except in one-pick nodes. Their room of one or two entries costs fewer
  // cells as part of the shifting front than as a ring with its own read and
  // write logic.
  localparam int unsigned Window = CmpLanes + Room * Picks;
  localparam int unsigned Back = (Room * Picks >= 4) ? Room * Picks : 0;
  localparam int unsigned Front = Window - Back;
  localparam int unsigned LaneW = $clog2(CmpLanes);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned OutW = $clog2(Slots + 1);
  localparam int unsigned CntW = $clog2(Window + 1);
  localparam int unsigned FrontCntW = $clog2(Front + 1);
  localparam int unsigned PickW = $clog2(Picks + 1);
  localparam int unsigned BackW = Back > 1 ? $clog2(Back) : 1;
  localparam int unsigned WriteW = Back > 0 ? Back : 1;
  localparam int unsigned TagKeepW = TagBits > 0 ? TagBits : 1;
  // One window per input holds every field the node keeps: the key on top,
  // then the row ID, the payload and the run tag
  localparam int unsigned PayLsb = TagBits;
  localparam int unsigned RowLsb = PayLsb + (CarryPayload ? PayloadW : 0);
  localparam int unsigned FieldW = RowLsb + (CompareRow ? 32 : 0) + KeyW;

  if (Picks < 1 || Picks > MaxPicks) begin : g_bad_picks
    $error("qae_merge_node takes one or two picks per cycle");
  end
  if (CmpSlices < 2 || CmpSlices > 3) begin : g_bad_slices
    $error("qae_merge_node compares in two or three slices");
  end
  if (Back > 0 && Back != (1 << BackW)) begin : g_bad_back
    $error("qae_merge_node needs a power-of-two ring behind the front");
  end
  if (TagBits + 1 > RunTagW) begin : g_bad_tag
    $error("qae_merge_node run tag does not fit");
  end
  if (InPicks < 1 || InPicks > MaxPicks) begin : g_bad_in_picks
    $error("qae_merge_node takes one or two arrivals per cycle");
  end
  if (Stream && (TagBits < 1 || !CompareRow || Front <= Picks)) begin : g_bad_stream
    $error("qae_merge_node streams pairs only with a pair tag, row IDs and a front past the picks");
  end

  typedef logic [CmpW-1:0] cmp_t;

  // ---------------------------------------------------------------------------
  // Input windows
  // ---------------------------------------------------------------------------

  logic [1:0][CntW-1:0] cnt_q;
  logic [1:0] end_q;
  logic [1:0][PickW-1:0] taken;
  logic [1:0][Front-1:0][KeyW-1:0] key_win;
  logic [1:0][Front-1:0][31:0] row_win;
  logic [1:0][Front-1:0][PayloadW-1:0] pay_win;
  logic [1:0][Front-1:0][TagKeepW-1:0] tag_win;

  for (genvar s = 0; s < 2; s++) begin : g_side
    logic [CntW-1:0] rest;
    logic [CntW-1:0] fill;
    logic [CntW-1:0] queued;
    logic [CntW-1:0] to_front;
    logic [BackW-1:0] ring_head;
    logic [BackW-1:0] ring_tail;
    logic [FrontCntW-1:0] front_rest;
    logic [MaxPicks-1:0] refill_back;
    logic [WriteW-1:0] ring_write;
    logic [MaxPicks-1:0][FieldW-1:0] in_field;
    logic [Front-1:0][FieldW-1:0] field_win;

    assign rest = cnt_q[s] - CntW'(taken[s]);
    assign space_o[s] = SpaceW'(Window) - SpaceW'(cnt_q[s]);

    // After the picks the front refills from the ring first, then from the
    // arrivals, and the arrivals left over go to the tail of the ring
    if (Back > 0) begin : g_ring
      logic [ CntW-1:0] from_ring;
      logic [ CntW-1:0] room;
      logic [BackW-1:0] head_q;

      assign fill = (cnt_q[s] > CntW'(Front)) ? CntW'(Front) : cnt_q[s];
      assign queued = cnt_q[s] - fill;

      assign from_ring = (queued < CntW'(taken[s])) ? queued : CntW'(taken[s]);
      assign room = CntW'(Front) - fill + CntW'(taken[s]) - from_ring;
      assign to_front = (CntW'(in_i[s].count) < room) ? CntW'(in_i[s].count) : room;

      always_comb begin
        for (int unsigned r = 0; r < MaxPicks; r++) begin
          refill_back[r] = CntW'(r) < queued;
        end
      end

      assign ring_head = head_q;
      assign ring_tail = head_q + BackW'(queued);

      always_comb begin
        for (int unsigned b = 0; b < Back; b++) begin
          ring_write[b] = (BackW'(b) == ring_tail && CntW'(in_i[s].count) > to_front) ||
              (BackW'(b) == ring_tail + BackW'(1) && CntW'(in_i[s].count) > to_front + CntW'(1));
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_q <= '0;
        end else if (clear_i) begin
          head_q <= '0;
        end else begin
          head_q <= head_q + BackW'(from_ring);
        end
      end
    end else begin : g_no_ring
      assign fill        = cnt_q[s];
      assign queued      = '0;
      assign to_front    = '0;
      assign ring_head   = '0;
      assign ring_tail   = '0;
      assign ring_write  = '0;
      assign refill_back = '0;
    end

    assign front_rest = FrontCntW'(fill - CntW'(taken[s]));

    always_comb begin
      for (int unsigned p = 0; p < MaxPicks; p++) begin
        in_field[p] = '0;
        in_field[p][FieldW-1-:KeyW] = in_i[s].cand[p].key;
        if (CompareRow) begin
          in_field[p][RowLsb+:32] = in_i[s].cand[p].row_id;
        end
        if (CarryPayload) begin
          in_field[p][PayLsb+:PayloadW] = in_i[s].cand[p].payload;
        end
        if (TagBits > 0) begin
          in_field[p][TagKeepW-1:0] = in_i[s].cand[p].run[TagKeepW-1:0];
        end
      end
      // A single arrival always comes on lane 0, so the second one's paths fold away
      if (InPicks == 1) begin
        in_field[1] = in_field[0];
      end
    end

    qae_merge_window #(
        .Width(FieldW),
        .Front(Front),
        .Back (Back),
        .Picks(Picks)
    ) u_window (
        .clk_i              (clk_i),
        .shift_i            (taken[s]),
        .rest_i             (front_rest),
        .refill_back_i      (refill_back),
        .refill_in_second_i (queued == '0),
        .back_head_i        (ring_head),
        .back_tail_i        (ring_tail),
        .back_write_i       (ring_write),
        .back_first_second_i(to_front != '0),
        .in_i               (in_field),
        .front_o            (field_win)
    );

    // Fields the node does not keep read as zero
    for (genvar e = 0; e < Front; e++) begin : g_field
      assign key_win[s][e] = field_win[e][FieldW-1-:KeyW];
      assign row_win[s][e] = CompareRow ? field_win[e][RowLsb+:32] : '0;
      assign pay_win[s][e] = CarryPayload ? field_win[e][PayLsb+:PayloadW] : '0;
      assign tag_win[s][e] = (TagBits > 0) ? field_win[e][TagKeepW-1:0] : '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[s] <= '0;
        end_q[s] <= 1'b0;
      end else if (clear_i) begin
        cnt_q[s] <= '0;
        end_q[s] <= 1'b0;
      end else begin
        cnt_q[s] <= rest + CntW'(in_i[s].count);
        end_q[s] <= end_q[s] || in_i[s].last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Open pairs of a streaming node: the current parity, and the sequence ends
  // each side has received for pairs that are still open
  // ---------------------------------------------------------------------------

  logic cur_q;
  logic [1:0][1:0] ends_q;
  logic [1:0] head_current;
  logic close;

  for (genvar s = 0; s < 2; s++) begin : g_head
    logic head_tag;

    always_comb begin
      head_tag = tag_win[s][0][0];
      for (int unsigned e = 1; e <= Picks; e++) begin
        if (taken[s] == PickW'(e)) begin
          head_tag = tag_win[s][e][0];
        end
      end
    end

    assign head_current[s] = CntW'(taken[s]) < cnt_q[s] && head_tag == cur_q;
  end

  // The current pair closes once both sides sent its end and neither window
  // starts with one of its records after this cycle's picks
  assign close = Stream && ends_q[0] != '0 && ends_q[1] != '0 && head_current == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q  <= 1'b0;
      ends_q <= '0;
    end else if (clear_i || !Stream) begin
      cur_q  <= 1'b0;
      ends_q <= '0;
    end else begin
      cur_q <= cur_q ^ close;
      for (int unsigned s = 0; s < 2; s++) begin
        ends_q[s] <= ends_q[s] - 2'(close) + 2'(in_i[s].last);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Diagonal ring: one slot per outstanding diagonal, oldest at the head
  // ---------------------------------------------------------------------------

  // Every diagonal in the ring was launched in an earlier cycle, so all of
  // them are complete
  logic [SlotW-1:0] head_q;
  logic [OutW-1:0] count_q;
  logic [Slots-1:0][CmpLanes-1:0][CmpSlices-1:0] lt_q;
  logic [Slots-1:0][CmpLanes-1:0][CmpSlices-2:0] eq_q;
  logic [Slots-1:0][LaneW-1:0] shift_q;
  logic done_q;

  // A before or equal to B, from the slice bits of one lane
  function automatic logic a_first(logic [CmpSlices-1:0] lt, logic [CmpSlices-2:0] eq);
    logic first;
    first = lt[CmpSlices-1];
    for (int i = int'(CmpSlices) - 2; i >= 0; i--) begin
      first = lt[i] || (eq[i] && first);
    end
    return first;
  endfunction

  // ---------------------------------------------------------------------------
  // Picks
  // ---------------------------------------------------------------------------

  logic [PickW-1:0] picks;
  logic finish;
  logic dry;
  merge_cand_t [MaxPicks-1:0] out_cand;

  always_comb begin
    logic blocked;
    logic a_none;
    logic b_none;
    logic pick_a;
    logic side;
    logic second;
    logic [TagKeepW-1:0] tag;
    logic [SlotW-1:0] slot;
    logic [LaneW-1:0] lane;

    a_none   = 1'b0;
    b_none   = 1'b0;
    pick_a   = 1'b0;
    side     = 1'b0;
    second   = 1'b0;
    tag      = '0;
    slot     = head_q;
    lane     = '0;
    taken    = '0;
    picks    = '0;
    finish   = 1'b0;
    dry      = 1'b0;
    out_cand = '0;
    blocked  = done_q;
    for (int unsigned j = 0; j < Picks; j++) begin
      slot = head_q + SlotW'(j);
      if (blocked || OutW'(j) >= count_q || SpaceW'(j) >= out_space_i) begin
        blocked = 1'b1;
      end else begin
        a_none = CntW'(taken[0]) >= cnt_q[0];
        b_none = CntW'(taken[1]) >= cnt_q[1];
        lane   = shift_q[slot] + LaneW'(taken[0]);
        if (Stream) begin
          // Every lane in the ring was decided at launch, missing candidates included
          pick_a = a_first(lt_q[slot][lane], eq_q[slot][lane]);
        end else begin
          pick_a = b_none || (!a_none && a_first(lt_q[slot][lane], eq_q[slot][lane]));
        end
        if (!Stream && a_none && b_none) begin
          finish  = 1'b1;
          blocked = 1'b1;
        end else begin
          // An input without a candidate here must have ended
          if (Stream) begin
            dry = dry || (pick_a ? a_none : b_none);
          end else begin
            dry = dry || (a_none && !end_q[0]) || (b_none && !end_q[1]);
          end
          side   = !pick_a;
          // Only the first two front entries can be picked
          second = taken[side] != '0;
          if (side) begin
            out_cand[j].key = second ? key_win[1][1] : key_win[1][0];
            out_cand[j].row_id = second ? row_win[1][1] : row_win[1][0];
            out_cand[j].payload = second ? pay_win[1][1] : pay_win[1][0];
            tag = second ? tag_win[1][1] : tag_win[1][0];
          end else begin
            out_cand[j].key = second ? key_win[0][1] : key_win[0][0];
            out_cand[j].row_id = second ? row_win[0][1] : row_win[0][0];
            out_cand[j].payload = second ? pay_win[0][1] : pay_win[0][0];
            tag = second ? tag_win[0][1] : tag_win[0][0];
          end
          out_cand[j].run = (TagBits > 0) ? RunTagW'({side, tag}) : RunTagW'(side);
          taken[side] = taken[side] + PickW'(1);
          picks = picks + PickW'(1);
        end
      end
    end
  end

  assign out_o.cand  = out_cand;
  assign out_o.count = 2'(picks);
  assign out_o.last  = finish;

  // ---------------------------------------------------------------------------
  // Launch: every slice of every lane of up to Picks new diagonals
  // ---------------------------------------------------------------------------

  logic [Picks-1:0] launch;
  logic [Picks-1:0][CmpLanes-1:0] decided;
  logic [Picks-1:0][SlotW-1:0] launch_slot;
  logic [Picks-1:0][CmpLanes-1:0][CmpSlices-1:0] launch_lt;
  logic [Picks-1:0][CmpLanes-1:0][CmpSlices-2:0] launch_eq;

  always_comb begin
    logic [OutW:0] depth;
    for (int unsigned g = 0; g < Picks; g++) begin
      depth = (OutW + 1)'(count_q) + (OutW + 1)'(g);
      if (Stream) begin
        launch[g] = depth < (OutW + 1)'(CmpLanes) && decided[g] == '1;
      end else begin
        launch[g] = !done_q && depth < (OutW + 1)'(CmpLanes) &&
            ((OutW + 1)'(cnt_q[0]) > depth || end_q[0]) &&
            ((OutW + 1)'(cnt_q[1]) > depth || end_q[1]);
      end
      if (g > 0 && !launch[g-1]) begin
        launch[g] = 1'b0;
      end
      launch_slot[g] = head_q + SlotW'(depth);
    end
  end

  for (genvar g = 0; g < Picks; g++) begin : g_launch
    for (genvar d = 0; d < CmpLanes; d++) begin : g_lane
      cmp_t a;
      cmp_t b;
      logic [CntW-1:0] depth;
      logic [CntW-1:0] b_idx;
      logic [KeyW-1:0] b_key;
      logic [CmpSlices-1:0] slice_lt;
      logic [CmpSlices-2:0] slice_eq;

      assign depth = CntW'(count_q) + CntW'(g);
      if (d == 0) begin : g_first
        assign b_idx = depth;
      end else begin : g_rest
        assign b_idx = (depth >= CntW'(d)) ? depth - CntW'(d) : '0;
      end

      // Lane d only ever meets the first CmpLanes - d entries of B
      always_comb begin
        b_key = key_win[1][0];
        for (int unsigned e = 1; e + d < CmpLanes; e++) begin
          if (b_idx == CntW'(e)) begin
            b_key = key_win[1][e];
          end
        end
      end

      if (CompareRow) begin : g_with_row
        logic [31:0] b_row;

        always_comb begin
          b_row = row_win[1][0];
          for (int unsigned e = 1; e + d < CmpLanes; e++) begin
            if (b_idx == CntW'(e)) begin
              b_row = row_win[1][e];
            end
          end
        end

        assign a = {key_value(key_win[0][d]), row_win[0][d]};
        assign b = {key_value(b_key), b_row};
      end else begin : g_key_only
        assign a = key_value(key_win[0][d]);
        assign b = key_value(b_key);
      end

      for (genvar i = 0; i < CmpSlices; i++) begin : g_slice
        localparam int unsigned Top = CmpW - 1 - i * SliceW;
        localparam int unsigned Width = (Top + 1 < SliceW) ? Top + 1 : SliceW;

        if (i == CmpSlices - 1) begin : g_lowest
          assign slice_lt[i] = a[Top-:Width] <= b[Top-:Width];
        end else begin : g_upper
          assign slice_lt[i] = a[Top-:Width] < b[Top-:Width];
          assign slice_eq[i] = a[Top-:Width] == b[Top-:Width];
        end
      end

      if (Stream) begin : g_rank
        logic [TagKeepW-1:0] b_tag;
        logic known_a;
        logic known_b;
        logic [1:0] rank_a;
        logic [1:0] rank_b;
        logic by_rank;
        logic a_wins;
        logic beyond;

        // Lanes past the diagonal's depth are never picked from
        if (d == 0) begin : g_first
          assign beyond = 1'b0;
        end else begin : g_rest
          assign beyond = depth < CntW'(d);
        end

        always_comb begin
          b_tag = tag_win[1][0];
          for (int unsigned e = 1; e + d < CmpLanes; e++) begin
            if (b_idx == CntW'(e)) begin
              b_tag = tag_win[1][e];
            end
          end
        end

        // A candidate not yet in its window ranks at least as high as the
        // ends its side has sent, so it can still decide a lane
        assign known_a = cnt_q[0] > CntW'(d);
        assign known_b = cnt_q[1] > b_idx;
        assign rank_a = known_a ? {1'b0, tag_win[0][d][0] ^ cur_q} : ends_q[0];
        assign rank_b = known_b ? {1'b0, b_tag[0] ^ cur_q} : ends_q[1];
        assign decided[g][d] = beyond || (known_a && known_b) ||
            (known_a && rank_a < rank_b) || (known_b && rank_b < rank_a);
        assign by_rank = !known_a || !known_b || rank_a != rank_b;
        assign a_wins = rank_a < rank_b;

        assign launch_lt[g][d] = by_rank ? {CmpSlices{a_wins}} : slice_lt;
        assign launch_eq[g][d] = by_rank ? '0 : slice_eq;
      end else begin : g_plain
        assign decided[g][d]   = 1'b1;
        assign launch_lt[g][d] = slice_lt;
        assign launch_eq[g][d] = slice_eq;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring update
  // ---------------------------------------------------------------------------

  logic [PickW-1:0] launches;

  always_comb begin
    launches = '0;
    for (int unsigned g = 0; g < Picks; g++) begin
      launches = launches + PickW'(launch[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
      shift_q <= '0;
      done_q  <= 1'b0;
    end else if (clear_i) begin
      head_q  <= '0;
      count_q <= '0;
      shift_q <= '0;
      done_q  <= 1'b0;
    end else begin
      head_q  <= head_q + SlotW'(picks);
      count_q <= count_q - OutW'(picks) + OutW'(launches);
      done_q  <= done_q || finish;
      for (int unsigned s = 0; s < Slots; s++) begin
        shift_q[s] <= shift_q[s] + LaneW'(taken[0]);
      end
      for (int unsigned g = 0; g < Picks; g++) begin
        if (launch[g]) begin
          shift_q[launch_slot[g]] <= LaneW'(taken[0]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < Picks; g++) begin
      if (launch[g]) begin
        lt_q[launch_slot[g]] <= launch_lt[g];
        eq_q[launch_slot[g]] <= launch_eq[g];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT_KNOWN(CountKnown, count_q)
  `QAE_ASSERT(RingBound, count_q <= OutW'(CmpLanes))
  `QAE_ASSERT(PickInWindowA, CntW'(taken[0]) <= cnt_q[0])
  `QAE_ASSERT(PickInWindowB, CntW'(taken[1]) <= cnt_q[1])
  `QAE_ASSERT(PickFits, SpaceW'(picks) <= out_space_i)
  `QAE_ASSERT(FinishAlone, finish |-> end_q == 2'b11)
  `QAE_ASSERT(NoEarlyDry, !dry)
  for (genvar s = 0; s < 2; s++) begin : g_input_checks
    `QAE_ASSERT(InFits, !clear_i |-> SpaceW'(in_i[s].count) <= space_o[s])
    `QAE_ASSERT(InCountLegal, in_i[s].count <= 2'(InPicks))
    if (Stream) begin : g_stream_ends
      `QAE_ASSERT(EndsBounded, !clear_i |-> 3'(ends_q[s]) + 3'(in_i[s].last) - 3'(close) <= 3'd2)
      // A side sends records of the current pair until it has sent that
      // pair's end, and records of the next pair after it
      `QAE_ASSERT(ArrivalParity,
                  (!clear_i && in_i[s].count != '0) |->
                                 ((in_i[s].cand[0].run[0] == cur_q) == (ends_q[s] == '0) &&
                                  (in_i[s].count == 2'd1 ||
                                   in_i[s].cand[1].run[0] == in_i[s].cand[0].run[0])))
    end else begin : g_single_end
      `QAE_ASSERT(NothingAfterLast,
                  (!clear_i && end_q[s]) |-> (in_i[s].count == '0 && !in_i[s].last))
    end
  end

  // Output order: key, then row ID (strictly) or run tag (equal within a run)
  typedef logic [KeyW+31:0] out_order_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic out_order_t out_order(merge_cand_t c);
    return {key_value(c.key), CompareRow ? c.row_id : 32'(c.run)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  out_order_t last_order_q;
  logic last_tag_q;
  logic last_valid_q;
  logic in_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else if (clear_i) begin
      last_valid_q <= 1'b0;
    end else if (picks != '0) begin
      last_valid_q <= 1'b1;
    end
  end
  always_ff @(posedge clk_i) begin
    if (picks != '0) begin
      last_order_q <= out_order(out_cand[32'(picks)-1]);
      last_tag_q   <= out_cand[32'(picks)-1].run[0];
    end
  end
  out_order_t first_order;
  assign first_order = out_order(out_cand[0]);
  // A streaming node starts over with every pair
  assign in_order = (Stream && out_cand[0].run[0] != last_tag_q) ||
      (CompareRow ? first_order > last_order_q : first_order >= last_order_q);
  `QAE_ASSERT(OutOrdered, (!clear_i && picks != '0 && last_valid_q) |-> in_order)
  if (Picks > 1) begin : g_pair_order
    out_order_t second_order;
    logic pair_in_order;
    assign second_order = out_order(out_cand[1]);
    assign pair_in_order = (Stream && out_cand[1].run[0] != out_cand[0].run[0]) ||
        (CompareRow ? second_order > first_order : second_order >= first_order);
    `QAE_ASSERT(PairOrdered, picks == PickW'(2) |-> pair_in_order)
  end
  `QAE_COVER(TwoPicks, picks == PickW'(Picks))
  `QAE_COVER(Finished, finish)

endmodule
