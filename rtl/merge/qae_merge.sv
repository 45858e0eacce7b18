`include "qae_assert.svh"

// Sort merge: up to Ways sorted runs of 32-byte records in scratch memory
// become one sorted stream of two records per cycle. A start loads one run
// per cycle into the prefetch, which then keeps a pool of lines shared by the
// runs filled through RdMerge. A tree of two-way nodes merges the keys and
// builds up the run index of every record, and the root's picks fetch the rest
// of each record from the pool. Equal keys leave in run order. Top-K
// cuts the stream after K records, and an abort or a read error stops the
// requests and waits for the outstanding reads without further output.
module qae_merge
  import qae_pkg::*;
  import qae_merge_pkg::*;
#(
    parameter int unsigned Ways = MergeWays
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  abort_i,
    input  logic                  start_i,
    input  merge_cfg_t            cfg_i,
    input  merge_run_t [Ways-1:0] run_table_i,
    // RdMerge client
    output logic                  rd_req_valid_o,
    input  logic                  rd_req_ready_i,
    output rd_req_t               rd_req_o,
    input  logic                  rd_data_valid_i,
    output logic                  rd_data_ready_o,
    input  rd_data_t              rd_data_i,
    // Sorted records
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output sort_beat_t            out_o,
    output logic                  busy_o,
    output logic                  err_o
);

  localparam int unsigned RunW = $clog2(Ways);
  localparam int unsigned Nodes = 2 * Ways;
  localparam int unsigned OutDepth = 7;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic clear;
  assign clear = flush_i || start_i;

  // ---------------------------------------------------------------------------
  // Job state and run setup
  // ---------------------------------------------------------------------------

  merge_state_e state_q;
  logic use_table_q;
  logic [31:0] run_records_q;
  logic [$clog2(MergeWays):0] run_count_q;
  logic topk_en_q;
  logic [31:0] topk_q;
  logic [RunW-1:0] run_q;
  logic [LineAddrW-1:0] addr_q;
  logic [31:0] left_q;
  logic [31:0] topk_left_q;
  logic halt_q;

  logic fetch_idle;
  logic fetch_err;
  logic halt;
  logic setup_valid;
  logic [31:0] setup_records;
  logic [LineAddrW-1:0] setup_line;
  logic in_range;
  logic eos_push;

  assign in_range = 32'(run_q) < 32'(run_count_q);
  assign setup_valid = state_q == MergeSetup;
  assign halt = abort_i || fetch_err || halt_q;

  always_comb begin
    if (use_table_q) begin
      setup_records = in_range ? run_table_i[run_q].records : '0;
      setup_line = run_table_i[run_q].base[AxiAddrW-1:LineLsb];
    end else begin
      setup_records = !in_range ? '0 : (left_q < run_records_q) ? left_q : run_records_q;
      setup_line = addr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= MergeIdle;
      use_table_q   <= 1'b0;
      run_records_q <= '0;
      run_count_q   <= '0;
      topk_en_q     <= 1'b0;
      topk_q        <= '0;
      run_q         <= '0;
      addr_q        <= '0;
      left_q        <= '0;
      halt_q        <= 1'b0;
    end else if (flush_i) begin
      state_q <= MergeIdle;
      halt_q  <= 1'b0;
    end else if (start_i) begin
      // K = 0 needs no run at all
      state_q       <= (cfg_i.topk_en && cfg_i.topk == '0) ? MergeRun : MergeSetup;
      use_table_q   <= cfg_i.use_table;
      run_records_q <= cfg_i.run_records;
      run_count_q   <= cfg_i.run_count;
      topk_en_q     <= cfg_i.topk_en;
      topk_q        <= cfg_i.topk;
      run_q         <= '0;
      addr_q        <= cfg_i.base[AxiAddrW-1:LineLsb];
      left_q        <= cfg_i.records;
      halt_q        <= 1'b0;
    end else begin
      halt_q <= halt_q || (state_q != MergeIdle && halt);
      unique case (state_q)
        MergeSetup: begin
          run_q  <= run_q + RunW'(1);
          addr_q <= addr_q + LineAddrW'(run_records_q >> 1);
          left_q <= left_q - setup_records;
          if (run_q == RunW'(Ways - 1)) begin
            state_q <= MergeRun;
          end
        end
        MergeRun: begin
          if (halt || eos_push) begin
            state_q <= MergeDrain;
          end
        end
        MergeDrain: begin
          if (fetch_idle) begin
            state_q <= MergeIdle;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch and tree
  // ---------------------------------------------------------------------------

  // Unpacked, so that each link is its own variable in simulation
  merge_link_t link[1:Nodes-1];
  logic [SpaceW-1:0] space[1:Nodes-1];

  // Root picks on their way to the record fetch
  logic [MaxPicks-1:0] take_q;
  logic [MaxPicks-1:0][RunTagW-1:0] take_run_q;
  logic [MaxPicks-1:0][KeyW-1:0] take_key_q;
  logic take_eos_q;
  logic take_valid_q;
  merge_tail_t [MaxPicks-1:0] tails;

  // Room of each leaf window counting the record its node takes from it in
  // this cycle. The feeder's line reaches the window three cycles after its
  // choice, so without the pick a lone run could not be fed at one record
  // per cycle.
  logic [SpaceW-1:0] leaf_room[Ways];

  for (genvar r = 0; r < Ways; r++) begin : g_leaf_room
    localparam int unsigned Leaf = (Ways + r) / 2;
    logic [SpaceW-1:0] picked;
    always_comb begin
      picked = '0;
      for (int unsigned i = 0; i < MaxPicks; i++) begin
        if (2'(i) < link[Leaf].count && link[Leaf].cand[i].run[0] == 1'(r % 2))
          picked += SpaceW'(1);
      end
    end
    assign leaf_room[r] = space[Ways+r] + picked;
  end

  qae_merge_fetch #(
      .Ways(Ways)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .setup_valid_i  (setup_valid && !start_i && !flush_i),
      .setup_run_i    (run_q),
      .setup_line_i   (setup_line),
      .setup_records_i(setup_records),
      .stop_i         (state_q != MergeRun || halt),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_ready_o(rd_data_ready_o),
      .rd_data_i      (rd_data_i),
      .leaf_o         (link[Ways:Nodes-1]),
      .leaf_space_i   (leaf_room),
      .take_i         (take_q),
      .take_run_i     (take_run_q),
      .tail_o         (tails),
      .idle_o         (fetch_idle),
      .err_o          (fetch_err)
  );

  // Node n merges links 2n and 2n+1 into link n, and the root is node 1. A
  // node's side bit is its level's bit of the run index, so A always holds
  // the lower runs.
  for (genvar n = 1; n < Ways; n++) begin : g_node
    localparam int unsigned Level = $clog2(n + 1) - 1;

    qae_merge_node #(
        .Picks  (tree_picks(n)),
        .Room   (tree_room(n, Ways)),
        .InPicks(tree_in_picks(n, Ways)),
        .TagBits(RunW - 1 - Level)
    ) u_node (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear),
        .in_i       (link[2*n:2*n+1]),
        .space_o    (space[2*n:2*n+1]),
        .out_o      (link[n]),
        .out_space_i(space[n])
    );
  end

  // ---------------------------------------------------------------------------
  // Top-K, record fetch and output queue. The root's picks are registered, the
  // prefetch registers their tail addresses and reads them in the next cycle,
  // and the beat reaches the queue a cycle after that. The root only picks
  // into room that those three stages leave.
  // ---------------------------------------------------------------------------

  merge_link_t root;
  logic [1:0] kept;
  logic topk_hit;
  logic open;
  logic push;
  logic fifo_ready;
  logic [OutCountW-1:0] out_count;
  logic [1:0] ahead;

  logic read_q;
  logic [MaxPicks-1:0] read_valid_q;
  logic [MaxPicks-1:0][RunTagW-1:0] read_run_q;
  logic [MaxPicks-1:0][KeyW-1:0] read_key_q;
  logic read_eos_q;
  logic [MaxPicks-1:0] fill_valid_q;
  logic [MaxPicks-1:0][RunTagW-1:0] fill_run_q;
  logic [MaxPicks-1:0][KeyW-1:0] fill_key_q;
  logic fill_eos_q;
  logic fill_q;
  sort_beat_t beat;

  assign root = link[1];
  assign ahead = 2'(take_valid_q) + 2'(read_q) + 2'(fill_q);
  assign open = state_q == MergeRun && !halt && (OutCountW + 1)'(out_count) + (OutCountW + 1)'(ahead)
      < (OutCountW + 1)'(OutDepth);
  assign space[1] = open ? SpaceW'(MaxPicks) : '0;

  assign topk_hit = topk_en_q && topk_left_q <= 32'(root.count);
  assign kept = topk_hit ? 2'(topk_left_q) : root.count;
  assign eos_push = open && (root.last || topk_hit);
  assign push = open && (kept != '0 || eos_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      topk_left_q  <= '0;
      take_valid_q <= 1'b0;
      take_q       <= '0;
      read_q       <= 1'b0;
      fill_q       <= 1'b0;
    end else if (clear) begin
      topk_left_q  <= (start_i && !flush_i) ? cfg_i.topk : '0;
      take_valid_q <= 1'b0;
      take_q       <= '0;
      read_q       <= 1'b0;
      fill_q       <= 1'b0;
    end else begin
      if (push) begin
        topk_left_q <= topk_left_q - 32'(kept);
      end
      take_valid_q <= push;
      take_q       <= push ? ((kept == 2'd2) ? 2'b11 : (kept == 2'd1) ? 2'b01 : 2'b00) : '0;
      read_q       <= take_valid_q;
      fill_q       <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      take_eos_q <= eos_push;
      for (int unsigned i = 0; i < MaxPicks; i++) begin
        take_run_q[i] <= root.cand[i].run;
        take_key_q[i] <= root.cand[i].key;
      end
    end
    if (take_valid_q) begin
      read_valid_q <= take_q;
      read_run_q   <= take_run_q;
      read_key_q   <= take_key_q;
      read_eos_q   <= take_eos_q;
    end
    if (read_q) begin
      fill_valid_q <= read_valid_q;
      fill_run_q   <= read_run_q;
      fill_key_q   <= read_key_q;
      fill_eos_q   <= read_eos_q;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < MaxPicks; i++) begin
      beat.rec[i].key_bytes = fill_key_q[i];
      beat.rec[i].row_id    = tails[i].row_id;
      beat.rec[i].rsvd      = tails[i].rsvd;
      beat.rec[i].payload   = tails[i].payload;
    end
    beat.valid = fill_valid_q;
    beat.eos   = fill_eos_q;
  end

  qae_fifo #(
      .T    (sort_beat_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (fill_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  assign busy_o = state_q != MergeIdle || take_valid_q || read_q || fill_q || out_valid_o;
  assign err_o  = fetch_err;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `QAE_ASSERT_KNOWN(StateKnown, state_q)
  `QAE_ASSERT(OutHeld, (out_valid_o && !out_ready_i && !clear) |=> (out_valid_o && $stable(out_o)))
  `QAE_ASSERT(OutLanesPacked,
              out_valid_o |-> (out_o.valid != 2'b10 && (out_o.valid != '0 || out_o.eos)))
  `QAE_ASSERT(TreeStopsOnHalt, (state_q != MergeRun) |-> root.count == '0)
  `QAE_ASSERT(RootNeverEndsTwice, (root.last && !clear) |=> (clear || state_q != MergeRun))

  // Sorted output, and exactly the configured records unless cut by top-K
  logic [63:0] in_total_q;
  logic [63:0] out_total_q;
  logic [63:0] expected;
  logic out_seen_q;
  logic fire;

  assign fire = out_valid_o && out_ready_i;
  assign expected = (topk_en_q && 64'(topk_q) < in_total_q) ? 64'(topk_q) : in_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_total_q  <= '0;
      out_total_q <= '0;
      out_seen_q  <= 1'b0;
    end else if (clear) begin
      in_total_q  <= '0;
      out_total_q <= '0;
      out_seen_q  <= 1'b0;
    end else begin
      if (setup_valid) begin
        in_total_q <= in_total_q + 64'(setup_records);
      end
      if (fire) begin
        out_total_q <= out_total_q + 64'(out_o.valid[0]) + 64'(out_o.valid[1]);
        out_seen_q  <= out_seen_q || out_o.valid[0];
      end
    end
  end

  // Order as the queue is filled: key, then run index
  typedef logic [KeyW+RunTagW-1:0] run_order_t;

  run_order_t fill_order[MaxPicks];
  run_order_t fill_last_q;
  logic fill_seen_q;

  for (genvar i = 0; i < MaxPicks; i++) begin : g_fill_order
    assign fill_order[i] = {key_value(fill_key_q[i]), fill_run_q[i]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_seen_q <= 1'b0;
    end else if (clear) begin
      fill_seen_q <= 1'b0;
    end else if (fill_q && fill_valid_q[0]) begin
      fill_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_q && fill_valid_q[0]) begin
      fill_last_q <= fill_order[fill_valid_q[1]];
    end
  end

  `QAE_ASSERT(OrderedInBeat, (fill_q && fill_valid_q[1]) |-> fill_order[1] >= fill_order[0])
  `QAE_ASSERT(OrderedAcrossBeats,
              (fill_q && fill_valid_q[0] && fill_seen_q) |-> fill_order[0] >= fill_last_q)
  `QAE_ASSERT(QueueHasRoom, fill_q |-> fifo_ready)
  `QAE_ASSERT(
      NothingLostOrDoubled,
      (fire && out_o.eos && !halt_q) |-> out_total_q + 64'(out_o.valid[0]) + 64'(out_o.valid[1]) == expected)
  `QAE_COVER(TopKCut, eos_push && topk_en_q && root.count > kept)
  `QAE_COVER(FullBeat, fire && out_o.valid == 2'b11)

endmodule
