`include "qae_fv.svh"

// Proof harness of the merge nodes. With Rungen off it builds the tree of
// qae_merge for Ways runs, with the node parameters that qae_merge gives each
// level, and with Rungen set it is the single node of a run generator level.
// The harness plays the leaves with short sorted runs of small keys, and every
// node gets a port checker.
module qae_fv_merge
  import qae_pkg::*;
  import qae_merge_pkg::*;
#(
    parameter int unsigned Ways    = 4,
    parameter bit          Rungen  = 1'b0,
    parameter int unsigned KeyBits = 2,
    parameter int unsigned RowBits = 2,
    parameter int unsigned RunMax  = 3,
    parameter int unsigned CountW  = 5,
    parameter bit          Clears  = 1'b1
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                clear_i,
    input  logic        [  Ways-1:0][         1:0]              leaf_count_i,
    input  logic        [  Ways-1:0][MaxPicks-1:0][KeyBits-1:0] leaf_key_i,
    input  logic        [  Ways-1:0][MaxPicks-1:0][RowBits-1:0] leaf_row_i,
    input  logic        [  Ways-1:0]                            leaf_last_i,
    input  logic        [SpaceW-1:0]                            out_space_i,
    input  logic        [  Ways-1:1][         1:0][ CountW-1:0] track_i,
    output merge_link_t                                         out_o
);

  localparam int unsigned RunW = $clog2(Ways);
  localparam int unsigned Nodes = 2 * Ways;
  localparam int unsigned RunCountW = $clog2(RunMax + 1);

  if (Rungen && Ways != 2) begin : g_bad_ways
    $error("qae_fv_merge takes one run generator node");
  end

  logic clear;

  assign clear = Clears && clear_i;

  merge_link_t link[1:Nodes-1];
  logic [SpaceW-1:0] space[1:Nodes-1];

  assign space[1] = out_space_i;
  assign out_o = link[1];

  // Tracked positions, free while reset is held and constant after it
  logic [Ways-1:1][1:0][CountW-1:0] track_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) track_q <= track_i;
  end

  // ---------------------------------------------------------------------------
  // Leaves: sorted runs of at most RunMax records
  // ---------------------------------------------------------------------------

  for (genvar w = 0; w < Ways; w++) begin : g_leaf
    merge_link_t leaf;
    logic [KeyBits+RowBits-1:0] prev_q;
    logic seen_q;
    logic ended_q;
    logic [RunCountW-1:0] sent_q;

    always_comb begin
      leaf = '0;
      for (int unsigned p = 0; p < MaxPicks; p++) begin
        leaf.cand[p].key[KeyW-1-:8] = 8'(leaf_key_i[w][p]);
        if (Rungen) begin
          leaf.cand[p].row_id  = row_id_t'(leaf_row_i[w][p]);
          leaf.cand[p].payload = PayloadW'({leaf_row_i[w][p], leaf_key_i[w][p]});
        end
      end
      leaf.count = leaf_count_i[w];
      leaf.last  = leaf_last_i[w];
    end
    assign link[Ways+w] = leaf;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q  <= 1'b0;
        ended_q <= 1'b0;
        sent_q  <= '0;
      end else if (clear) begin
        seen_q  <= 1'b0;
        ended_q <= 1'b0;
        sent_q  <= '0;
      end else begin
        if (leaf_count_i[w] != '0) seen_q <= 1'b1;
        if (leaf_last_i[w]) ended_q <= 1'b1;
        sent_q <= sent_q + RunCountW'(leaf_count_i[w]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (leaf_count_i[w] == 2'd2) begin
        prev_q <= {leaf_key_i[w][1], leaf_row_i[w][1]};
      end else if (leaf_count_i[w] == 2'd1) begin
        prev_q <= {leaf_key_i[w][0], leaf_row_i[w][0]};
      end
    end

    // A leaf sends into the room its node offers, in run order, and nothing
    // after its end. The run generator's records differ in row ID, so its
    // runs are strictly increasing.
    `QAE_FV_ASSUME(LeafFits, !clear,
                   leaf_count_i[w] <= 2'(MaxPicks) && SpaceW'(leaf_count_i[w]) <= space[Ways+w]
                   && (RunCountW + 1)'(sent_q) + (RunCountW + 1)'(leaf_count_i[w])
                   <= (RunCountW + 1)'(RunMax))
    `QAE_FV_ASSUME(LeafQuietAfterEnd, !clear && ended_q, leaf_count_i[w] == '0 && !leaf_last_i[w])
    if (Rungen) begin : g_strict
      `QAE_FV_ASSUME(LeafSorted, !clear && seen_q && leaf_count_i[w] != '0,
                     {leaf_key_i[w][0], leaf_row_i[w][0]} > prev_q)
      `QAE_FV_ASSUME(LeafPairSorted, !clear && leaf_count_i[w] == 2'd2,
                     {leaf_key_i[w][1], leaf_row_i[w][1]} > {leaf_key_i[w][0], leaf_row_i[w][0]})
    end else begin : g_keys
      `QAE_FV_ASSUME(LeafSorted, !clear && seen_q && leaf_count_i[w] != '0,
                     leaf_key_i[w][0] >= prev_q[KeyBits+RowBits-1:RowBits])
      `QAE_FV_ASSUME(LeafPairSorted, !clear && leaf_count_i[w] == 2'd2,
                     leaf_key_i[w][1] >= leaf_key_i[w][0])
    end
  end

  // ---------------------------------------------------------------------------
  // Nodes, each with its checker. Node n merges links 2n and 2n+1 into link n.
  // ---------------------------------------------------------------------------

  for (genvar n = 1; n < Ways; n++) begin : g_node
    localparam int unsigned Level = $clog2(n + 1) - 1;
    localparam int unsigned NodePicks = Rungen ? 2 : tree_picks(n);
    localparam int unsigned NodeRoom = Rungen ? 4 : tree_room(n, Ways);
    localparam int unsigned NodeInPicks = Rungen ? MaxPicks : tree_in_picks(n, Ways);
    localparam int unsigned NodeTagBits = Rungen ? 0 : RunW - 1 - Level;

    qae_merge_node #(
        .Picks       (NodePicks),
        .Room        (NodeRoom),
        .InPicks     (NodeInPicks),
        .CompareRow  (Rungen),
        .CarryPayload(Rungen),
        .TagBits     (NodeTagBits)
    ) u_node (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear),
        .in_i       (link[2*n:2*n+1]),
        .space_o    (space[2*n:2*n+1]),
        .out_o      (link[n]),
        .out_space_i(space[n])
    );

    logic [CountW-1:0] track[2];

    assign track[0] = track_q[n][0];
    assign track[1] = track_q[n][1];

    qae_fv_merge_check #(
        .Picks       (NodePicks),
        .CompareRow  (Rungen),
        .CarryPayload(Rungen),
        .TagBits     (NodeTagBits),
        .CountW      (CountW)
    ) u_check (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear),
        .in_i       (link[2*n:2*n+1]),
        .out_i      (link[n]),
        .out_space_i(space[n]),
        .track_i    (track)
    );
  end

  // Reachable: a pair from one side of the root right after a pick from the
  // other side, and the root's end after full runs on every leaf
  logic root_side_q;
  logic [Ways-1:0] leaf_full;

  for (genvar w = 0; w < Ways; w++) begin : g_full
    assign leaf_full[w] = g_leaf[w].sent_q == RunCountW'(RunMax);
  end

  always_ff @(posedge clk_i) begin
    if (link[1].count != '0) root_side_q <= link[1].cand[32'(link[1].count)-1].run[RunW-1];
  end

  `QAE_FV_COVER(
      CoverPairSwap,
      link[1].count == 2'd2 && link[1].cand[0].run[RunW-1] == link[1].cand[1].run[RunW-1] && root_side_q != link[1].cand[0].run[RunW-1])
  `QAE_FV_COVER(CoverEnd, link[1].last && !clear && leaf_full == '1)

`ifdef FORMAL
  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  // Reset in the first cycle only, because a clear takes the same path
  always_comb begin
    assume (rst_ni != init_q);
  end
`endif

endmodule
