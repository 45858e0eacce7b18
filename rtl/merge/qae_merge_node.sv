`include "qae_assert.svh"

// Two-way merge node of the sort merge tree and of the run generator levels.
// The node compares candidates along anti-diagonals of the merge path: the
// diagonal launched at depth k holds the comparisons (A[d], B[k-d]) for every
// way the next k picks can split between the inputs. Comparisons run through
// three 64-bit slices, so a diagonal is launched that many picks ahead, and a
// pick only selects the finished bit that matches the picks taken since its
// launch.
//
// Windows and slice registers are packed arrays, because Yosys turns
// unpacked ones into memories with hundreds of ports and then takes hours
// over the flattened check.
module qae_merge_node
  import qae_pkg::*;
  import qae_merge_pkg::*;
#(
    parameter int unsigned Picks = 1,
    parameter int unsigned Room  = 2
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

  localparam int unsigned CmpLanes = Picks * (CmpStages + 1);
  localparam int unsigned Slots = CmpLanes;
  localparam int unsigned Window = CmpLanes + Room * Picks;
  localparam int unsigned LaneW = $clog2(CmpLanes);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned OutW = $clog2(Slots + 1);
  localparam int unsigned CntW = $clog2(Window + 1);
  localparam int unsigned PickW = $clog2(Picks + 1);
  localparam int unsigned LowW = OrderW - 64;

  if (Picks < 1 || Picks > MaxPicks) begin : g_bad_picks
    $error("qae_merge_node takes one or two picks per cycle");
  end

  // ---------------------------------------------------------------------------
  // Input windows
  // ---------------------------------------------------------------------------

  sort_rec_t [1:0][Window-1:0] win_q;
  logic [1:0][CntW-1:0] cnt_q;
  logic [1:0] end_q;
  logic [1:0][PickW-1:0] taken;

  for (genvar s = 0; s < 2; s++) begin : g_side
    logic [CntW-1:0] rest;
    sort_rec_t [Window-1:0] win_d;

    assign rest = cnt_q[s] - CntW'(taken[s]);
    assign space_o[s] = SpaceW'(Window) - SpaceW'(cnt_q[s]);

    // Shift out the picks, then append the arrivals
    always_comb begin
      for (int unsigned i = 0; i < Window; i++) begin
        win_d[i] = win_q[s][i];
        for (int unsigned t = 0; t <= Picks; t++) begin
          if (taken[s] == PickW'(t) && i + t < Window) begin
            win_d[i] = win_q[s][i+t];
          end
        end
        if (CntW'(i) >= rest) begin
          win_d[i] = in_i[s].rec[(i-32'(rest))%MaxPicks];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < Window; i++) begin
        win_q[s][i] <= win_d[i];
      end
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
  sort_rec_t [MaxPicks-1:0] out_rec;

  always_comb begin
    logic blocked;
    logic a_none;
    logic b_none;
    logic pick_a;
    logic [SlotW-1:0] slot;
    logic [LaneW-1:0] lane;

    a_none  = 1'b0;
    b_none  = 1'b0;
    pick_a  = 1'b0;
    slot    = head_q;
    lane    = '0;
    taken   = '0;
    picks   = '0;
    finish  = 1'b0;
    dry     = 1'b0;
    out_rec = '0;
    blocked = done_q;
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
          out_rec[j] = pick_a ? win_q[0][CntW'(taken[0])] : win_q[1][CntW'(taken[1])];
          if (pick_a) begin
            taken[0] = taken[0] + PickW'(1);
          end else begin
            taken[1] = taken[1] + PickW'(1);
          end
          picks = picks + PickW'(1);
        end
      end
    end
  end

  assign out_o.rec   = out_rec;
  assign out_o.count = 2'(picks);
  assign out_o.last  = finish;

  // ---------------------------------------------------------------------------
  // Launch: slice 0 of every lane of up to Picks new diagonals
  // ---------------------------------------------------------------------------

  logic [Picks-1:0] launch;
  logic [Picks-1:0][SlotW-1:0] launch_slot;

  logic [Picks-1:0] st1_valid_q;
  logic [Picks-1:0][SlotW-1:0] st1_slot_q;
  logic [Picks-1:0][CmpLanes-1:0] st1_lt_q;
  logic [Picks-1:0][CmpLanes-1:0] st1_eq_q;
  logic [Picks-1:0][CmpLanes-1:0][LowW-1:0] st1_a_q;
  logic [Picks-1:0][CmpLanes-1:0][LowW-1:0] st1_b_q;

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
      order_t a;
      order_t b;
      logic [CntW-1:0] depth;
      logic [CntW-1:0] b_idx;

      assign depth = CntW'(count_q) + CntW'(g);
      if (d == 0) begin : g_first
        assign b_idx = depth;
      end else begin : g_rest
        assign b_idx = (depth >= CntW'(d)) ? depth - CntW'(d) : '0;
      end
      assign a = order_of(win_q[0][d]);
      assign b = order_of(win_q[1][b_idx]);

      always_ff @(posedge clk_i) begin
        st1_lt_q[g][d] <= a[OrderW-1-:64] < b[OrderW-1-:64];
        st1_eq_q[g][d] <= a[OrderW-1-:64] == b[OrderW-1-:64];
        st1_a_q[g][d]  <= a[LowW-1:0];
        st1_b_q[g][d]  <= b[LowW-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      st1_slot_q[g] <= launch_slot[g];
    end
  end

  // ---------------------------------------------------------------------------
  // Slices 1 and 2
  // ---------------------------------------------------------------------------

  logic [Picks-1:0] st2_valid_q;
  logic [Picks-1:0][SlotW-1:0] st2_slot_q;
  logic [Picks-1:0][CmpLanes-1:0] st2_lt_q;
  logic [Picks-1:0][CmpLanes-1:0] st2_eq_q;
  logic [Picks-1:0][CmpLanes-1:0][31:0] st2_a_q;
  logic [Picks-1:0][CmpLanes-1:0][31:0] st2_b_q;
  logic [Picks-1:0][CmpLanes-1:0] result;

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < Picks; g++) begin
      st2_slot_q[g] <= st1_slot_q[g];
      for (int unsigned d = 0; d < CmpLanes; d++) begin
        st2_lt_q[g][d] <= st1_lt_q[g][d] ||
            (st1_eq_q[g][d] && st1_a_q[g][d][LowW-1:32] < st1_b_q[g][d][LowW-1:32]);
        st2_eq_q[g][d] <= st1_eq_q[g][d] && st1_a_q[g][d][LowW-1:32] == st1_b_q[g][d][LowW-1:32];
        st2_a_q[g][d] <= st1_a_q[g][d][31:0];
        st2_b_q[g][d] <= st1_b_q[g][d][31:0];
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < Picks; g++) begin
      for (int unsigned d = 0; d < CmpLanes; d++) begin
        result[g][d] = st2_lt_q[g][d] || (st2_eq_q[g][d] && st2_a_q[g][d] < st2_b_q[g][d]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st1_valid_q <= '0;
      st2_valid_q <= '0;
    end else if (clear_i) begin
      st1_valid_q <= '0;
      st2_valid_q <= '0;
    end else begin
      st1_valid_q <= launch;
      st2_valid_q <= st1_valid_q;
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
        if (st2_valid_q[g]) begin
          ready_q[st2_slot_q[g]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < Picks; g++) begin
      if (st2_valid_q[g]) begin
        vec_q[st2_slot_q[g]] <= result[g];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT_KNOWN(CountKnown, count_q)
  `QAE_ASSERT(RingBound, count_q <= OutW'(Slots))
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

  // Output order
  order_t last_order_q;
  logic   last_valid_q;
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
      last_order_q <= order_of(out_rec[32'(picks)-1]);
    end
  end
  `QAE_ASSERT(OutOrdered, (!clear_i && picks != '0 && last_valid_q) |-> order_of(out_rec[0]
                          ) > last_order_q)
  if (Picks > 1) begin : g_pair_order
    `QAE_ASSERT(PairOrdered, picks == PickW'(2) |-> order_of(out_rec[1]) > order_of(out_rec[0]))
  end
  `QAE_COVER(TwoPicks, picks == PickW'(Picks))
  `QAE_COVER(Finished, finish)

endmodule
