`include "qae_assert.svh"

// Two-way merge node of the sort merge tree and of the run generator levels.
// The node compares candidates along anti-diagonals of the merge path: the
// diagonal launched at depth k holds the comparisons (A[d], B[k-d]) for every
// way the next k picks can split between the inputs. Comparisons run through
// pipelined 64-bit slices, so a diagonal is launched that many picks ahead,
// and a pick only selects the finished bit that matches the picks taken since
// its launch. Equal candidates go to A.
module qae_merge_node
  import qae_pkg::*;
  import qae_merge_pkg::*;
#(
    parameter int unsigned Picks        = 1,
    parameter int unsigned Room         = 2,
    // Compare the row ID after the key, and carry the payload along
    parameter bit          CompareRow   = 1'b0,
    parameter bit          CarryPayload = 1'b0,
    // Run tag bits that arrive from below. The node puts its side bit above them.
    parameter int unsigned TagBits      = 0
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

  localparam int unsigned CmpW = KeyW + (CompareRow ? 32 : 0);
  localparam int unsigned CmpStages = (CmpW + SliceW - 1) / SliceW;
  localparam int unsigned CmpLanes = Picks * (CmpStages + 1);
  localparam int unsigned Slots = 1 << $clog2(CmpLanes);
  localparam int unsigned Window = CmpLanes + Room * Picks;
  localparam int unsigned LaneW = $clog2(CmpLanes);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned OutW = $clog2(Slots + 1);
  localparam int unsigned CntW = $clog2(Window + 1);
  localparam int unsigned PickW = $clog2(Picks + 1);
  localparam int unsigned RestW = CmpW - SliceW;
  localparam int unsigned TagKeepW = TagBits > 0 ? TagBits : 1;

  if (Picks < 1 || Picks > MaxPicks) begin : g_bad_picks
    $error("qae_merge_node takes one or two picks per cycle");
  end
  if (CmpStages < 2 || CmpStages > 3) begin : g_bad_stages
    $error("qae_merge_node compares in two or three slices");
  end
  if (TagBits + 1 > RunTagW) begin : g_bad_tag
    $error("qae_merge_node run tag does not fit");
  end

  typedef logic [CmpW-1:0] cmp_t;

  // ---------------------------------------------------------------------------
  // Input windows, one per field that the node keeps
  // ---------------------------------------------------------------------------

  logic [1:0][CntW-1:0] cnt_q;
  logic [1:0] end_q;
  logic [1:0][PickW-1:0] taken;
  logic [1:0][Window-1:0][KeyW-1:0] key_win;
  logic [1:0][Window-1:0][31:0] row_win;
  logic [1:0][Window-1:0][PayloadW-1:0] pay_win;
  logic [1:0][Window-1:0][TagKeepW-1:0] tag_win;

  for (genvar s = 0; s < 2; s++) begin : g_side
    logic [CntW-1:0] rest;
    logic [MaxPicks-1:0][KeyW-1:0] in_key;

    assign rest = cnt_q[s] - CntW'(taken[s]);
    assign space_o[s] = SpaceW'(Window) - SpaceW'(cnt_q[s]);

    for (genvar p = 0; p < MaxPicks; p++) begin : g_in
      assign in_key[p] = in_i[s].cand[p].key;
    end

    qae_merge_window #(
        .Width (KeyW),
        .Window(Window),
        .Picks (Picks)
    ) u_key (
        .clk_i  (clk_i),
        .taken_i(taken[s]),
        .rest_i (rest),
        .in_i   (in_key),
        .win_o  (key_win[s])
    );

    if (CompareRow) begin : g_row
      logic [MaxPicks-1:0][31:0] in_row;

      for (genvar p = 0; p < MaxPicks; p++) begin : g_in
        assign in_row[p] = in_i[s].cand[p].row_id;
      end

      qae_merge_window #(
          .Width (32),
          .Window(Window),
          .Picks (Picks)
      ) u_row (
          .clk_i  (clk_i),
          .taken_i(taken[s]),
          .rest_i (rest),
          .in_i   (in_row),
          .win_o  (row_win[s])
      );
    end else begin : g_no_row
      assign row_win[s] = '0;
    end

    if (CarryPayload) begin : g_pay
      logic [MaxPicks-1:0][PayloadW-1:0] in_pay;

      for (genvar p = 0; p < MaxPicks; p++) begin : g_in
        assign in_pay[p] = in_i[s].cand[p].payload;
      end

      qae_merge_window #(
          .Width (PayloadW),
          .Window(Window),
          .Picks (Picks)
      ) u_pay (
          .clk_i  (clk_i),
          .taken_i(taken[s]),
          .rest_i (rest),
          .in_i   (in_pay),
          .win_o  (pay_win[s])
      );
    end else begin : g_no_pay
      assign pay_win[s] = '0;
    end

    if (TagBits > 0) begin : g_tag
      logic [MaxPicks-1:0][TagKeepW-1:0] in_tag;

      for (genvar p = 0; p < MaxPicks; p++) begin : g_in
        assign in_tag[p] = in_i[s].cand[p].run[TagKeepW-1:0];
      end

      qae_merge_window #(
          .Width (TagKeepW),
          .Window(Window),
          .Picks (Picks)
      ) u_tag (
          .clk_i  (clk_i),
          .taken_i(taken[s]),
          .rest_i (rest),
          .in_i   (in_tag),
          .win_o  (tag_win[s])
      );
    end else begin : g_no_tag
      assign tag_win[s] = '0;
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
  // Diagonal ring: one slot per outstanding diagonal, oldest at the head
  // ---------------------------------------------------------------------------

  logic [SlotW-1:0] head_q;
  logic [OutW-1:0] count_q;
  logic [Slots-1:0][CmpLanes-1:0] vec_q;
  logic [Slots-1:0] ready_q;
  logic [Slots-1:0][LaneW-1:0] shift_q;
  logic done_q;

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
    logic [CntW-1:0] idx;
    logic [SlotW-1:0] slot;
    logic [LaneW-1:0] lane;

    a_none   = 1'b0;
    b_none   = 1'b0;
    pick_a   = 1'b0;
    side     = 1'b0;
    idx      = '0;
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
      if (blocked || OutW'(j) >= count_q || !ready_q[slot] || SpaceW'(j) >= out_space_i) begin
        blocked = 1'b1;
      end else begin
        a_none = CntW'(taken[0]) >= cnt_q[0];
        b_none = CntW'(taken[1]) >= cnt_q[1];
        if (a_none && b_none) begin
          finish  = 1'b1;
          blocked = 1'b1;
        end else begin
          // An input without a candidate here must have ended
          dry = dry || (a_none && !end_q[0]) || (b_none && !end_q[1]);
          lane = shift_q[slot] + LaneW'(taken[0]);
          pick_a = b_none || (!a_none && vec_q[slot][lane]);
          side = !pick_a;
          idx = CntW'(taken[side]);
          out_cand[j].key = key_win[side][idx];
          out_cand[j].row_id = row_win[side][idx];
          out_cand[j].payload = pay_win[side][idx];
          out_cand[j].run = (TagBits > 0) ? RunTagW'({side, tag_win[side][idx]}) : RunTagW'(side);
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
  // Launch: the first slice of every lane of up to Picks new diagonals
  // ---------------------------------------------------------------------------

  logic [Picks-1:0] launch;
  logic [Picks-1:0][SlotW-1:0] launch_slot;

  logic [Picks-1:0] st1_valid_q;
  logic [Picks-1:0][SlotW-1:0] st1_slot_q;
  logic [Picks-1:0][CmpLanes-1:0] st1_lt_q;
  logic [Picks-1:0][CmpLanes-1:0] st1_eq_q;
  logic [Picks-1:0][CmpLanes-1:0][RestW-1:0] st1_a_q;
  logic [Picks-1:0][CmpLanes-1:0][RestW-1:0] st1_b_q;

  always_comb begin
    logic [OutW:0] depth;
    for (int unsigned g = 0; g < Picks; g++) begin
      depth = (OutW + 1)'(count_q) + (OutW + 1)'(g);
      launch[g] = !done_q && depth < (OutW + 1)'(CmpLanes) &&
          ((OutW + 1)'(cnt_q[0]) > depth || end_q[0]) &&
          ((OutW + 1)'(cnt_q[1]) > depth || end_q[1]);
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

      assign depth = CntW'(count_q) + CntW'(g);
      if (d == 0) begin : g_first
        assign b_idx = depth;
      end else begin : g_rest
        assign b_idx = (depth >= CntW'(d)) ? depth - CntW'(d) : '0;
      end
      if (CompareRow) begin : g_with_row
        assign a = {key_value(key_win[0][d]), row_win[0][d]};
        assign b = {key_value(key_win[1][b_idx]), row_win[1][b_idx]};
      end else begin : g_key_only
        assign a = key_value(key_win[0][d]);
        assign b = key_value(key_win[1][b_idx]);
      end

      always_ff @(posedge clk_i) begin
        st1_lt_q[g][d] <= a[CmpW-1-:SliceW] < b[CmpW-1-:SliceW];
        st1_eq_q[g][d] <= a[CmpW-1-:SliceW] == b[CmpW-1-:SliceW];
        st1_a_q[g][d]  <= a[RestW-1:0];
        st1_b_q[g][d]  <= b[RestW-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      st1_slot_q[g] <= launch_slot[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st1_valid_q <= '0;
    end else if (clear_i) begin
      st1_valid_q <= '0;
    end else begin
      st1_valid_q <= launch;
    end
  end

  // ---------------------------------------------------------------------------
  // Remaining slices. The last one is combined straight into the ring.
  // ---------------------------------------------------------------------------

  logic [Picks-1:0] fin_valid;
  logic [Picks-1:0][SlotW-1:0] fin_slot;
  logic [Picks-1:0][CmpLanes-1:0] result;

  if (CmpStages == 3) begin : g_three
    localparam int unsigned LastW = RestW - SliceW;

    logic [Picks-1:0] st2_valid_q;
    logic [Picks-1:0][SlotW-1:0] st2_slot_q;
    logic [Picks-1:0][CmpLanes-1:0] st2_lt_q;
    logic [Picks-1:0][CmpLanes-1:0] st2_eq_q;
    logic [Picks-1:0][CmpLanes-1:0][LastW-1:0] st2_a_q;
    logic [Picks-1:0][CmpLanes-1:0][LastW-1:0] st2_b_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned g = 0; g < Picks; g++) begin
        st2_slot_q[g] <= st1_slot_q[g];
        for (int unsigned d = 0; d < CmpLanes; d++) begin
          st2_lt_q[g][d] <= st1_lt_q[g][d] ||
              (st1_eq_q[g][d] && st1_a_q[g][d][RestW-1-:SliceW] < st1_b_q[g][d][RestW-1-:SliceW]);
          st2_eq_q[g][d] <= st1_eq_q[g][d] &&
              st1_a_q[g][d][RestW-1-:SliceW] == st1_b_q[g][d][RestW-1-:SliceW];
          st2_a_q[g][d] <= st1_a_q[g][d][LastW-1:0];
          st2_b_q[g][d] <= st1_b_q[g][d][LastW-1:0];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        st2_valid_q <= '0;
      end else if (clear_i) begin
        st2_valid_q <= '0;
      end else begin
        st2_valid_q <= st1_valid_q;
      end
    end

    always_comb begin
      for (int unsigned g = 0; g < Picks; g++) begin
        for (int unsigned d = 0; d < CmpLanes; d++) begin
          result[g][d] = st2_lt_q[g][d] || (st2_eq_q[g][d] && st2_a_q[g][d] <= st2_b_q[g][d]);
        end
      end
    end

    assign fin_valid = st2_valid_q;
    assign fin_slot  = st2_slot_q;
  end else begin : g_two
    always_comb begin
      for (int unsigned g = 0; g < Picks; g++) begin
        for (int unsigned d = 0; d < CmpLanes; d++) begin
          result[g][d] = st1_lt_q[g][d] || (st1_eq_q[g][d] && st1_a_q[g][d] <= st1_b_q[g][d]);
        end
      end
    end

    assign fin_valid = st1_valid_q;
    assign fin_slot  = st1_slot_q;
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
      ready_q <= '0;
      shift_q <= '0;
      done_q  <= 1'b0;
    end else if (clear_i) begin
      head_q  <= '0;
      count_q <= '0;
      ready_q <= '0;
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
          ready_q[launch_slot[g]] <= 1'b0;
        end
        if (fin_valid[g]) begin
          ready_q[fin_slot[g]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < Picks; g++) begin
      if (fin_valid[g]) begin
        vec_q[fin_slot[g]] <= result[g];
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
    `QAE_ASSERT(InCountLegal, in_i[s].count <= 2'(MaxPicks))
    `QAE_ASSERT(NothingAfterLast, (!clear_i && end_q[s]) |-> (in_i[s].count == '0 && !in_i[s].last))
  end

  // Output order: key, then row ID (strictly) or run tag (equal within a run)
  typedef logic [KeyW+31:0] out_order_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic out_order_t out_order(merge_cand_t c);
    return {key_value(c.key), CompareRow ? c.row_id : 32'(c.run)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  out_order_t last_order_q;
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
    end
  end
  out_order_t first_order;
  assign first_order = out_order(out_cand[0]);
  assign in_order = CompareRow ? first_order > last_order_q : first_order >= last_order_q;
  `QAE_ASSERT(OutOrdered, (!clear_i && picks != '0 && last_valid_q) |-> in_order)
  if (Picks > 1) begin : g_pair_order
    out_order_t second_order;
    logic pair_in_order;
    assign second_order  = out_order(out_cand[1]);
    assign pair_in_order = CompareRow ? second_order > first_order : second_order >= first_order;
    `QAE_ASSERT(PairOrdered, picks == PickW'(2) |-> pair_in_order)
  end
  `QAE_COVER(TwoPicks, picks == PickW'(Picks))
  `QAE_COVER(Finished, finish)

endmodule
