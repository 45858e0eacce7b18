`include "qae_assert.svh"

// Run prefetch of the merge. A pool of four-line blocks, one burst each, is
// shared by the runs, and every run keeps its blocks as a linked list from the
// root's head to its newest burst. A run that holds fewer than two blocks gets
// the next burst first, and otherwise the run whose fetched keys, stretched by
// its bursts in flight, reach least far. Even runs take even blocks, whose keys
// sit in one bank, and odd runs odd ones, and the rest of every record waits in
// two copies of a tail RAM until the root takes it.
module qae_merge_fetch
  import qae_pkg::*;
  import qae_merge_pkg::*;
#(
    parameter int unsigned Ways = MergeWays
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        clear_i,
    // Run setup, one run per cycle
    input  logic                                        setup_valid_i,
    input  logic        [$clog2(Ways)-1:0]              setup_run_i,
    input  logic        [   LineAddrW-1:0]              setup_line_i,
    input  logic        [            31:0]              setup_records_i,
    input  logic                                        stop_i,
    // RdMerge client
    output logic                                        rd_req_valid_o,
    input  logic                                        rd_req_ready_i,
    output rd_req_t                                     rd_req_o,
    input  logic                                        rd_data_valid_i,
    output logic                                        rd_data_ready_o,
    input  rd_data_t                                    rd_data_i,
    // Leaf windows
    output merge_link_t                                 leaf_o         [Ways],
    input  logic        [      SpaceW-1:0]              leaf_space_i   [Ways],
    // Records taken at the root, lane 1 only with lane 0. Tails follow two
    // cycles later.
    input  logic        [    MaxPicks-1:0]              take_i,
    input  logic        [    MaxPicks-1:0][RunTagW-1:0] take_run_i,
    output merge_tail_t [    MaxPicks-1:0]              tail_o,
    output logic                                        idle_o,
    output logic                                        err_o
);

  localparam int unsigned RunW = $clog2(Ways);
  localparam int unsigned Half = Ways / 2;
  localparam int unsigned HalfW = $clog2(Half);
  localparam int unsigned EmptyW = $clog2(Half + 1);
  localparam int unsigned Blocks = Ways * BufLines / BurstLines;
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned HalfBlocks = Blocks / 2;
  localparam int unsigned IdxW = BlockW - 1;
  localparam int unsigned HeldW = $clog2(HalfBlocks + 1);
  localparam int unsigned LineW = $clog2(BurstLines);
  localparam int unsigned BurstW = $clog2(BurstLines + 1);
  localparam int unsigned FlightMax = HalfBlocks / 4;
  localparam int unsigned FlightW = $clog2(FlightMax + 1);
  localparam int unsigned ShortBlocks = 2;
  localparam int unsigned StepW = $clog2(SliceW);
  localparam int unsigned PickW = 1 + SliceW + HeldW;
  localparam int unsigned BankDepth = HalfBlocks * BurstLines;
  localparam int unsigned TailDepth = Blocks * BurstLines;
  localparam int unsigned OutstandingW = $clog2(RdSlots * BurstLines + 1) + 1;
  localparam int unsigned PageLines = 4096 / AxiStrbW;
  localparam int unsigned PageLineW = $clog2(PageLines);
  localparam int unsigned KeyLineW = 2 * KeyW;
  localparam int unsigned TailLineW = 2 * $bits(merge_tail_t);

  // Place of a record in its run's half of the pool
  typedef struct packed {
    logic [IdxW-1:0]  idx;
    logic [LineW-1:0] line;
    logic             half;
  } pos_t;

  if (Ways < 4 || (1 << RunW) != Ways) begin : g_bad_ways
    $error("qae_merge_fetch needs a power of two of at least four runs");
  end
  if (BlockW > RdTagW) begin : g_bad_tag
    $error("qae_merge_fetch needs the block number in the read tag");
  end

  // One 64-bit slice of a key as a number, memory byte 0 most significant
  function automatic logic [SliceW-1:0] key_slice(logic [KeyW-1:0] key_bytes, logic lower);
    logic [SliceW-1:0] value;
    for (int unsigned b = 0; b < SliceW / 8; b++) begin
      value[SliceW-1-8*b-:8] = lower ? key_bytes[SliceW+8*b+:8] : key_bytes[8*b+:8];
    end
    return value;
  endfunction

  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  // Per run: request state, the list from head to tail, the feeder's read
  // block and the forecast. A run's blocks all lie in the half of its parity.
  logic [LineAddrW-1:0] line_q[Ways];
  logic [31:0] lines_q[Ways];
  logic [Ways-1:0] odd_q;
  logic [HeldW-1:0] held_q[Ways];
  logic [FlightW-1:0] flight_q[Ways];
  pos_t head_q[Ways];
  logic [LineW-1:0] head_last_q[Ways];
  logic [IdxW-1:0] tail_idx_q[Ways];
  logic [IdxW-1:0] rd_idx_q[Ways];
  logic [LineW-1:0] rd_line_q[Ways];
  logic [LineW-1:0] rd_last_q[Ways];
  logic [Ways-1:0] rd_half_q;
  logic [Ways-1:0] rd_valid_q;
  logic [Ways-1:0] ready_q;
  logic [SliceW-1:0] reach_q[Ways];
  logic [StepW-1:0] step_q[Ways];
  logic [1:0] step_frac_q[Ways];
  logic [Ways-1:0] step_on_q;
  logic [Ways-1:0] known_q;
  logic [HeldW-1:0] held_left[Ways];

  // Per block: the next block of its run, its last line, whether every line
  // has arrived, and its run within the half
  logic [IdxW-1:0] next_q[Blocks];
  logic [LineW-1:0] last_q[Blocks];
  logic [Blocks-1:0] done_q;
  logic [HalfW-1:0] owner_q[Blocks];

  // Issue
  logic req_valid_q;
  rd_req_t req_q;
  logic load;
  logic [RunW-1:0] issue_idx;
  logic issue_side;
  logic [IdxW-1:0] issue_blk;
  logic [BurstW-1:0] issue_burst;
  logic [LineW-1:0] issue_last;
  logic [LineAddrW-1:0] issue_line;
  logic [31:0] issue_lines;

  // The run issued in the previous cycle gets its address, line count and
  // reach a cycle late from one shared adder, and may not issue meanwhile
  logic upd_valid_q;
  logic [RunW-1:0] upd_run_q;
  logic [LineAddrW-1:0] upd_line_q;
  logic [31:0] upd_lines_q;
  logic [BurstW-1:0] upd_burst_q;
  logic [LineAddrW-1:0] upd_line_next;
  logic [31:0] upd_lines_next;
  logic [SliceW-1:0] upd_reach_next;

  // Free blocks of each half
  logic [1:0] free_take;
  logic [1:0][IdxW-1:0] free_blk;
  logic [1:0][HeldW-1:0] free_count;
  logic [1:0][MaxPicks-1:0] give;
  logic [1:0][MaxPicks-1:0][IdxW-1:0] give_blk;
  logic [1:0][EmptyW-1:0] empties;
  logic [1:0][EmptyW-1:0] empties_q;

  // Beats, registered before the RAM writes
  logic bw_valid_q;
  logic [BlockW-1:0] bw_blk_q;
  logic [LineW-1:0] bw_line_q;
  logic bw_last_q;
  logic [1:0] key_we_q;
  logic [IdxW+LineW-1:0] key_waddr_q;
  logic [KeyLineW-1:0] key_data_q;
  logic tail_we_q;
  logic [BlockW+LineW-1:0] tail_waddr_q;
  logic [TailLineW-1:0] tail_data_q;
  logic done_event;
  logic [RunW-1:0] done_run;

  // Forecast updates, a cycle after the last beat of a burst
  logic fc_valid_q;
  logic [RunW-1:0] fc_run_q;
  logic [IdxW-1:0] fc_idx_q;
  logic [SliceW-1:0] fc_key_q;
  logic [SliceW-1:0] fc_span_q;
  logic [SliceW-1:0] first_key_q;
  logic fc_newest;
  logic [StepW-1:0] fc_step;
  logic [1:0] fc_frac;

  // Feeders
  logic [1:0] feed;
  logic [1:0][RunW-1:0] feed_run;
  logic [1:0][1:0] feed_take;
  logic [1:0] feed_line_done;
  logic [1:0] feed_end;
  logic [1:0] feed_at_tail;
  logic [1:0] feed_last;
  logic [1:0] move_q;
  logic [1:0][RunW-1:0] move_run_q;
  logic [1:0] move_at_tail;
  logic [1:0][IdxW-1:0] move_next;
  logic [1:0][LineW-1:0] move_next_last;
  logic [1:0] move_next_done;
  logic [Ways-1:0] feed_hit;

  // Root lanes
  logic [MaxPicks-1:0][RunW-1:0] lane_run;
  pos_t [MaxPicks-1:0] lane_pos;
  logic [MaxPicks-1:0] lane_final;
  logic [MaxPicks-1:0] lane_release;
  logic [IdxW-1:0] first_next;
  pos_t [MaxPicks-1:0] lane_after;
  logic [MaxPicks-1:0][LineW-1:0] lane_after_last;
  logic same_run;

  // ---------------------------------------------------------------------------
  // Root takes
  // ---------------------------------------------------------------------------

  // A block with a single record is always the last of its run, so lane 1 of
  // the same run crosses at most one block boundary and never needs the block
  // after that one
  assign lane_run[0] = take_run_i[0][RunW-1:0];
  assign lane_run[1] = take_run_i[1][RunW-1:0];
  assign same_run = lane_run[1] == lane_run[0];

  for (genvar l = 0; l < MaxPicks; l++) begin : g_lane
    logic [RunW-1:0] run;
    pos_t pos;
    logic [LineW-1:0] last;
    logic [IdxW-1:0] next;

    assign run = lane_run[l];
    if (l == 1) begin : g_second
      assign pos  = same_run ? lane_after[0] : head_q[run];
      assign last = same_run ? lane_after_last[0] : head_last_q[run];
      assign next = same_run ? first_next : next_q[{head_q[run].idx, run[0]}];
    end else begin : g_first
      assign pos = head_q[run];
      assign last = head_last_q[run];
      assign next = next_q[{head_q[run].idx, run[0]}];
      assign first_next = next;
    end

    assign lane_pos[l] = pos;
    assign lane_final[l] = pos.idx == tail_idx_q[run] && lines_q[run] == '0;
    assign lane_release[l] = pos.line == last && (pos.half || (lane_final[l] && odd_q[run]));

    always_comb begin
      lane_after_last[l] = last;
      if (lane_release[l]) begin
        lane_after[l] = '{idx: next, line: '0, half: 1'b0};
        lane_after_last[l] = last_q[{next, run[0]}];
      end else if (!pos.half) begin
        lane_after[l] = '{idx: pos.idx, line: pos.line, half: 1'b1};
      end else begin
        lane_after[l] = '{idx: pos.idx, line: pos.line + LineW'(1), half: 1'b0};
      end
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < MaxPicks; l++) begin
        give[h][l] = take_i[l] && lane_release[l] && lane_run[l][0] == 1'(h);
        give_blk[h][l] = lane_pos[l].idx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-run state
  // ---------------------------------------------------------------------------

  for (genvar r = 0; r < Ways; r++) begin : g_run
    localparam int unsigned Side = r % 2;
    logic setup_hit;
    logic issue_hit;
    logic upd_hit;
    logic [1:0] taken_here;
    logic [1:0] released;
    logic fed_end;
    logic moving;

    assign setup_hit = setup_valid_i && setup_run_i == RunW'(r);
    assign issue_hit = load && issue_idx == RunW'(r);
    assign upd_hit = upd_valid_q && upd_run_q == RunW'(r);
    assign taken_here[0] = take_i[0] && lane_run[0] == RunW'(r);
    assign taken_here[1] = take_i[1] && lane_run[1] == RunW'(r);
    assign released = 2'(taken_here[0] && lane_release[0]) + 2'(taken_here[1] && lane_release[1]);
    assign held_left[r] = held_q[r] - HeldW'(released);
    assign fed_end = feed_hit[r] && feed_line_done[Side] && feed_end[Side];
    assign moving = move_q[Side] && move_run_q[Side] == RunW'(r);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q[r]      <= '0;
        lines_q[r]     <= '0;
        odd_q[r]       <= 1'b0;
        held_q[r]      <= '0;
        flight_q[r]    <= '0;
        head_q[r]      <= '0;
        head_last_q[r] <= '0;
        tail_idx_q[r]  <= '0;
        rd_idx_q[r]    <= '0;
        rd_line_q[r]   <= '0;
        rd_last_q[r]   <= '0;
        rd_half_q[r]   <= 1'b0;
        rd_valid_q[r]  <= 1'b0;
        ready_q[r]     <= 1'b0;
        reach_q[r]     <= '0;
        step_q[r]      <= '0;
        step_frac_q[r] <= '0;
        step_on_q[r]   <= 1'b0;
        known_q[r]     <= 1'b0;
      end else if (clear_i) begin
        lines_q[r]    <= '0;
        held_q[r]     <= '0;
        flight_q[r]   <= '0;
        rd_half_q[r]  <= 1'b0;
        rd_valid_q[r] <= 1'b0;
        ready_q[r]    <= 1'b0;
        known_q[r]    <= 1'b0;
      end else if (setup_hit) begin
        line_q[r]     <= setup_line_i;
        lines_q[r]    <= (setup_records_i >> 1) + 32'(setup_records_i[0]);
        odd_q[r]      <= setup_records_i[0];
        held_q[r]     <= '0;
        flight_q[r]   <= '0;
        rd_half_q[r]  <= 1'b0;
        rd_valid_q[r] <= 1'b0;
        ready_q[r]    <= 1'b0;
        reach_q[r]    <= '0;
        step_on_q[r]  <= 1'b0;
        known_q[r]    <= 1'b0;
      end else begin
        if (upd_hit) begin
          line_q[r]  <= upd_line_next;
          lines_q[r] <= upd_lines_next;
          reach_q[r] <= upd_reach_next;
        end
        held_q[r] <= held_left[r] + HeldW'(issue_hit);
        flight_q[r] <= flight_q[r] + FlightW'(issue_hit) - FlightW'(done_event && done_run == RunW'(r));

        // Head, for the root. A new block becomes the head when the list is
        // empty after this cycle's releases.
        if (issue_hit && held_left[r] == '0) begin
          head_q[r]      <= '{idx: issue_blk, line: '0, half: 1'b0};
          head_last_q[r] <= issue_last;
        end else if (taken_here[1]) begin
          head_q[r]      <= lane_after[1];
          head_last_q[r] <= lane_after_last[1];
        end else if (taken_here[0]) begin
          head_q[r]      <= lane_after[0];
          head_last_q[r] <= lane_after_last[0];
        end
        if (issue_hit) tail_idx_q[r] <= issue_blk;

        // Read block, for the feeder. A run whose block has been fed whole
        // moves to its next block in the following cycle, and is not ready
        // meanwhile.
        if (moving && !move_at_tail[Side]) begin
          rd_idx_q[r]  <= move_next[Side];
          rd_line_q[r] <= '0;
          rd_half_q[r] <= 1'b0;
          rd_last_q[r] <= move_next_last[Side];
          ready_q[r]   <= move_next_done[Side];
        end else if (issue_hit && (moving || !rd_valid_q[r])) begin
          rd_idx_q[r]   <= issue_blk;
          rd_line_q[r]  <= '0;
          rd_half_q[r]  <= 1'b0;
          rd_last_q[r]  <= issue_last;
          rd_valid_q[r] <= 1'b1;
          ready_q[r]    <= 1'b0;
        end else if (moving) begin
          rd_half_q[r]  <= 1'b0;
          rd_valid_q[r] <= 1'b0;
          ready_q[r]    <= 1'b0;
        end else begin
          if (fed_end) begin
            rd_half_q[r] <= 1'b0;
            ready_q[r]   <= 1'b0;
          end else if (feed_hit[r] && feed_line_done[Side]) begin
            rd_line_q[r] <= rd_line_q[r] + LineW'(1);
            rd_half_q[r] <= 1'b0;
          end else if (feed_hit[r]) begin
            rd_half_q[r] <= 1'b1;
          end
          if (done_event && rd_valid_q[r] && !fed_end && bw_blk_q == {rd_idx_q[r], 1'(Side)}) begin
            ready_q[r] <= 1'b1;
          end
        end

        // Forecast. Only the newest burst sets the reach, because the older
        // ones are already covered by the steps added at their requests.
        if (fc_valid_q && fc_run_q == RunW'(r)) begin
          known_q[r]   <= 1'b1;
          step_q[r]    <= fc_step;
          step_frac_q[r] <= fc_frac;
          step_on_q[r] <= fc_span_q != '0;
          if (fc_newest && !upd_hit) reach_q[r] <= fc_key_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------

  logic [Ways-1:0] allowed;
  logic [Ways-1:0] short_run;
  logic [Ways-1:0] pick_valid;
  logic [Ways-1:0][PickW-1:0] pick_key;
  logic win_valid;
  logic [RunW-1:0] win_idx;

  // A run that holds no block may always take one. Others leave as many free
  // blocks in the half as there are such runs, so that none of them waits
  // on blocks held in the tree. The runs are counted in a tree of adders.
  for (genvar h = 0; h < 2; h++) begin : g_empties
    logic [EmptyW-1:0] sum[1:2*Half-1];
    for (genvar i = 0; i < Half; i++) begin : g_run
      assign sum[Half+i] = EmptyW'(held_q[2*i+h] == '0 && lines_q[2*i+h] != '0);
    end
    for (genvar n = 1; n < Half; n++) begin : g_add
      assign sum[n] = sum[2*n] + sum[2*n+1];
    end
    assign empties[h] = sum[1];
  end

  // The count is a cycle old. In that cycle at most two runs, one per root
  // lane, can have given back their last block, each with a free block, so
  // two blocks more are kept back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empties_q <= '0;
    end else begin
      empties_q <= empties;
    end
  end

  for (genvar r = 0; r < Ways; r++) begin : g_pick
    localparam int unsigned Side = r % 2;
    logic upd_hit;
    assign upd_hit = upd_valid_q && upd_run_q == RunW'(r);
    assign allowed[r] = lines_q[r] != '0 && !upd_hit && flight_q[r] != FlightW'(FlightMax) &&
        free_count[Side] != '0 &&
        (held_q[r] == '0 || free_count[Side] > HeldW'(empties_q[Side]) + HeldW'(2));
    assign short_run[r] = held_q[r] < HeldW'(ShortBlocks);
    assign pick_valid[r] = allowed[r] && (short_run[r] || known_q[r]);
    assign pick_key[r] = {!short_run[r], reach_q[r], held_q[r]};
  end

  qae_merge_pool_pick #(
      .N(Ways),
      .W(PickW)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(pick_valid),
      .key_i  (pick_key),
      .valid_o(win_valid),
      .idx_o  (win_idx)
  );

  // The pick is two cycles old, so the winner is checked again
  assign issue_idx = win_idx;
  assign issue_side = win_idx[0];
  assign load = alive_q && !clear_i && !stop_i && (!req_valid_q || rd_req_ready_i) && win_valid &&
      pick_valid[win_idx];
  assign issue_blk = free_blk[issue_side];

  for (genvar h = 0; h < 2; h++) begin : g_free
    assign free_take[h] = load && issue_side == 1'(h);

    qae_merge_pool_free #(
        .Blocks(HalfBlocks)
    ) u_free (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .take_i      (free_take[h]),
        .block_o     (free_blk[h]),
        .free_o      (free_count[h]),
        .give_i      (give[h]),
        .give_block_i(give_blk[h])
    );
  end

  // Four lines, or the rest of the run or of its 4 KB page. RdMerge is
  // unordered in qae_axi, which never splits its reads.
  logic [PageLineW:0] to_page_end;

  assign issue_line  = line_q[issue_idx];
  assign issue_lines = lines_q[issue_idx];
  assign to_page_end = (PageLineW + 1)'(PageLines) - (PageLineW + 1)'(issue_line[PageLineW-1:0]);

  always_comb begin
    issue_burst = BurstW'(BurstLines);
    if (issue_lines < 32'(BurstLines)) issue_burst = BurstW'(issue_lines);
    if (to_page_end < (PageLineW + 1)'(issue_burst)) issue_burst = BurstW'(to_page_end);
  end

  assign issue_last = LineW'(issue_burst - BurstW'(1));

  // Reach of the issued run moves on by one step, saturating. The step is
  // the span of the run's last burst in three significant bits.
  logic [  SliceW:0] reach_sum;
  // The two bits under the binary point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SliceW+2:0] step_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign upd_line_next = upd_line_q + LineAddrW'(upd_burst_q);
  assign upd_lines_next = upd_lines_q - 32'(upd_burst_q);
  assign step_wide = (SliceW + 3)'({1'b1, step_frac_q[upd_run_q]}) << step_q[upd_run_q];
  assign reach_sum = {1'b0, reach_q[upd_run_q]} +
      (step_on_q[upd_run_q] ? step_wide[SliceW+2:2] : '0);
  assign upd_reach_next = reach_sum[SliceW] ? '1 : reach_sum[SliceW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
    end else if (clear_i) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      upd_run_q   <= issue_idx;
      upd_line_q  <= issue_line;
      upd_lines_q <= issue_lines;
      upd_burst_q <= issue_burst;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (clear_i) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_q.addr <= {issue_line, LineLsb'(0)};
      req_q.len  <= 2'(issue_burst - BurstW'(1));
      req_q.tag  <= RdTagW'({issue_blk, issue_side});
    end
  end

  assign rd_req_valid_o = req_valid_q && !clear_i;
  assign rd_req_o = req_q;

  // Blocks handed out, linked behind the run's tail unless the list is empty
  always_ff @(posedge clk_i) begin
    if (load) begin
      last_q[{issue_blk, issue_side}]  <= issue_last;
      owner_q[{issue_blk, issue_side}] <= issue_idx[RunW-1:1];
      if (held_left[issue_idx] != '0) next_q[{tail_idx_q[issue_idx], issue_side}] <= issue_blk;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data into the prefetch RAMs
  // ---------------------------------------------------------------------------

  logic [OutstandingW-1:0] outstanding_q;
  logic [LineW-1:0] beat_line_q;
  logic err_q;
  logic beat;
  sort_rec_t [1:0] beat_recs;
  logic [KeyLineW-1:0] beat_keys;
  merge_tail_t [1:0] beat_tails;

  assign rd_data_ready_o = alive_q;
  assign beat = rd_data_valid_i && rd_data_ready_o && !clear_i;
  assign beat_recs = rd_data_i.data;

  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      beat_keys[KeyW*i+:KeyW] = beat_recs[i].key_bytes;
      beat_tails[i].payload = beat_recs[i].payload;
      beat_tails[i].rsvd    = beat_recs[i].rsvd;
      beat_tails[i].row_id  = beat_recs[i].row_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      err_q         <= 1'b0;
      beat_line_q   <= '0;
    end else if (clear_i) begin
      outstanding_q <= '0;
      err_q         <= 1'b0;
      beat_line_q   <= '0;
    end else begin
      outstanding_q <= outstanding_q - OutstandingW'(beat) +
          ((rd_req_valid_o && rd_req_ready_i) ? OutstandingW'(rd_req_o.len) + OutstandingW'(1) : '0);
      if (beat && rd_data_i.err) err_q <= 1'b1;
      if (beat) beat_line_q <= rd_data_i.last ? '0 : beat_line_q + LineW'(1);
    end
  end

  // RdMerge bursts come back whole and back to back, so one counter gives the
  // line of every beat. Every RAM write address and enable is a register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bw_valid_q <= 1'b0;
      key_we_q   <= '0;
      tail_we_q  <= 1'b0;
    end else if (clear_i) begin
      bw_valid_q <= 1'b0;
      key_we_q   <= '0;
      tail_we_q  <= 1'b0;
    end else begin
      bw_valid_q  <= beat;
      key_we_q[0] <= beat && !rd_data_i.tag[0];
      key_we_q[1] <= beat && rd_data_i.tag[0];
      tail_we_q   <= beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat) begin
      bw_blk_q     <= rd_data_i.tag[BlockW-1:0];
      bw_line_q    <= beat_line_q;
      bw_last_q    <= rd_data_i.last;
      key_waddr_q  <= {rd_data_i.tag[BlockW-1:1], beat_line_q};
      key_data_q   <= beat_keys;
      tail_waddr_q <= {rd_data_i.tag[BlockW-1:0], beat_line_q};
      tail_data_q  <= beat_tails;
    end
  end

  assign done_event = bw_valid_q && bw_last_q;
  assign done_run   = {owner_q[bw_blk_q], bw_blk_q[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      if (done_event && !clear_i) done_q[bw_blk_q] <= 1'b1;
      if (load) done_q[{issue_blk, issue_side}] <= 1'b0;
    end
  end

  // Span of each burst, from its first key to its last, for the forecast
  // The forecast uses the upper key slice, or the lower one while every
  // upper slice seen in the job is the same (keys of up to eight bytes
  // behind a constant or null first column), where the upper slices would
  // all tie
  logic lower_mode_q;
  logic upper_seen_q;
  logic [SliceW-1:0] upper_first_q;
  logic [SliceW-1:0] bw_upper_first;
  logic [SliceW-1:0] bw_upper_last;
  logic [SliceW-1:0] bw_key_first;
  logic [SliceW-1:0] bw_key_last;

  assign bw_upper_first = key_slice(key_data_q[0+:KeyW], 1'b0);
  assign bw_upper_last = key_slice(key_data_q[KeyW+:KeyW], 1'b0);
  assign bw_key_first = key_slice(key_data_q[0+:KeyW], lower_mode_q);
  assign bw_key_last = key_slice(key_data_q[KeyW+:KeyW], lower_mode_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lower_mode_q <= 1'b1;
      upper_seen_q <= 1'b0;
    end else if (clear_i) begin
      lower_mode_q <= 1'b1;
      upper_seen_q <= 1'b0;
    end else if (bw_valid_q) begin
      upper_seen_q <= 1'b1;
      if (bw_upper_first != bw_upper_last ||
          (upper_seen_q && bw_upper_first != upper_first_q)) begin
        lower_mode_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bw_valid_q && !upper_seen_q) upper_first_q <= bw_upper_first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fc_valid_q <= 1'b0;
    end else if (clear_i) begin
      fc_valid_q <= 1'b0;
    end else begin
      fc_valid_q <= done_event;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bw_valid_q && bw_line_q == '0) first_key_q <= bw_key_first;
    if (done_event) begin
      fc_run_q  <= done_run;
      fc_idx_q  <= bw_blk_q[BlockW-1:1];
      fc_key_q  <= bw_key_last;
      fc_span_q <= bw_key_last - ((bw_line_q == '0) ? bw_key_first : first_key_q);
    end
  end

  assign fc_newest = tail_idx_q[fc_run_q] == fc_idx_q;

  always_comb begin
    fc_step = '0;
    for (int unsigned b = 0; b < SliceW; b++) begin
      if (fc_span_q[b]) fc_step = StepW'(b);
    end
  end

  // The two bits below the leading one
  assign fc_frac[1] = (fc_step >= StepW'(1)) ? fc_span_q[fc_step-StepW'(1)] : 1'b0;
  assign fc_frac[0] = (fc_step >= StepW'(2)) ? fc_span_q[fc_step-StepW'(2)] : 1'b0;

  assign idle_o = outstanding_q == '0 && !req_valid_q && !bw_valid_q && !fc_valid_q;
  assign err_o = err_q;

  // ---------------------------------------------------------------------------
  // Tails for the root. Both copies take every line, and lane l of the root
  // reads copy l, so the two records of a cycle never compete for a port.
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < MaxPicks; l++) begin : g_tail
    logic re_q;
    logic [BlockW+LineW-1:0] raddr_q;
    logic half_q;
    logic out_half_q;
    merge_tail_t [1:0] rdata;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        re_q <= 1'b0;
      end else begin
        re_q <= take_i[l];
      end
    end

    always_ff @(posedge clk_i) begin
      if (take_i[l]) begin
        raddr_q <= {lane_pos[l].idx, lane_run[l][0], lane_pos[l].line};
        half_q  <= lane_pos[l].half;
      end
      if (re_q) out_half_q <= half_q;
    end

    qae_ram_1r1w #(
        .Width(TailLineW),
        .Depth(TailDepth)
    ) u_tails (
        .clk_i  (clk_i),
        .re_i   (re_q),
        .raddr_i(raddr_q),
        .rdata_o(rdata),
        .we_i   (tail_we_q),
        .waddr_i(tail_waddr_q),
        .wdata_i(tail_data_q)
    );

    assign tail_o[l] = rdata[out_half_q];

    // A record reaches the root only after its line was fed, and its block is
    // freed only after the root has taken it, so the tail is always there
    `QAE_ASSERT(
        TailPresent,
        take_i[l] |-> (held_q[lane_run[l]] != '0 && done_q[{lane_pos[l].idx, lane_run[l][0]}]))
  end

  // ---------------------------------------------------------------------------
  // Feeders, one per bank: arbitration and address register, RAM read, and the
  // read data straight into the leaf window
  // ---------------------------------------------------------------------------

  logic [1:0] f1_valid_q;
  logic [1:0][RunW-1:0] f1_run_q;
  logic [1:0][1:0] f1_count_q;
  logic [1:0] f1_last_q;
  logic [1:0] f1_half_q;
  logic [1:0][IdxW+LineW-1:0] f1_addr_q;
  logic [1:0] f2_valid_q;
  logic [1:0][RunW-1:0] f2_run_q;
  logic [1:0][1:0] f2_count_q;
  logic [1:0] f2_last_q;
  logic [1:0] f2_half_q;
  logic [1:0][KeyLineW-1:0] f2_data;

  always_comb begin
    feed_hit = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      feed_hit[feed_run[b]] = feed_hit[feed_run[b]] | feed[b];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic [Half-1:0] want;
    logic [Half-1:0] gnt;
    logic [HalfW-1:0] gnt_idx;
    logic [RunW-1:0] run;
    logic upd_hit;
    logic [Half-1:0] room_two;
    logic final_line;
    logic [1:0] line_rest;

    // Records on their way to the window and the new ones must fit in the
    // room left after this cycle's pick. A line goes as one record when
    // there is room for one only, so that a lone run keeps its window fed.
    for (genvar i = 0; i < Half; i++) begin : g_want
      localparam int unsigned Run = 2 * i + b;
      logic [SpaceW-1:0] coming;
      assign coming = ((f1_valid_q[b] && f1_run_q[b] == RunW'(Run)) ? SpaceW'(f1_count_q[b]) : '0) +
          ((f2_valid_q[b] && f2_run_q[b] == RunW'(Run)) ? SpaceW'(f2_count_q[b]) : '0);
      assign want[i] = ready_q[Run] && leaf_space_i[Run] >= coming + SpaceW'(1);
      assign room_two[i] = leaf_space_i[Run] >= coming + SpaceW'(2);
    end

    qae_rr_arb #(
        .N(Half)
    ) u_feed_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (want),
        .advance_i(feed[b]),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx)
    );

    assign run = {gnt_idx, 1'(b)};
    assign upd_hit = upd_valid_q && upd_run_q == run;
    assign feed[b] = alive_q && !clear_i && want != '0;
    assign feed_run[b] = run;
    assign feed_end[b] = rd_line_q[run] == rd_last_q[run];
    assign feed_at_tail[b] = rd_idx_q[run] == tail_idx_q[run];
    // The last line of a run is the last line of its tail block once every
    // line has been requested
    assign final_line = feed_end[b] && feed_at_tail[b] && lines_q[run] == '0 && !upd_hit;
    assign line_rest = ((final_line && odd_q[run]) ? 2'd1 : 2'd2) - 2'(rd_half_q[run]);
    assign feed_take[b] = (line_rest == 2'd2 && room_two[gnt_idx]) ? 2'd2 : 2'd1;
    assign feed_line_done[b] = feed_take[b] == line_rest;
    assign feed_last[b] = final_line && feed_line_done[b];

    // Next block of a run whose block was fed whole in the previous cycle,
    // looked up from registers to keep the block array out of the feeder's
    // choice
    assign move_at_tail[b] = rd_idx_q[move_run_q[b]] == tail_idx_q[move_run_q[b]];
    assign move_next[b] = next_q[{rd_idx_q[move_run_q[b]], 1'(b)}];
    assign move_next_last[b] = last_q[{move_next[b], 1'(b)}];
    assign move_next_done[b] = done_q[{move_next[b], 1'(b)}] ||
        (done_event && bw_blk_q == {move_next[b], 1'(b)});

    qae_ram_1r1w #(
        .Width(KeyLineW),
        .Depth(BankDepth)
    ) u_keys (
        .clk_i  (clk_i),
        .re_i   (f1_valid_q[b]),
        .raddr_i(f1_addr_q[b]),
        .rdata_o(f2_data[b]),
        .we_i   (key_we_q[b]),
        .waddr_i(key_waddr_q),
        .wdata_i(key_data_q)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        f1_valid_q[b] <= 1'b0;
        f2_valid_q[b] <= 1'b0;
        move_q[b]     <= 1'b0;
      end else if (clear_i) begin
        f1_valid_q[b] <= 1'b0;
        f2_valid_q[b] <= 1'b0;
        move_q[b]     <= 1'b0;
      end else begin
        f1_valid_q[b] <= feed[b];
        f2_valid_q[b] <= f1_valid_q[b];
        move_q[b]     <= feed[b] && feed_line_done[b] && feed_end[b];
      end
    end

    always_ff @(posedge clk_i) begin
      if (feed[b]) begin
        move_run_q[b] <= run;
        f1_run_q[b]   <= run;
        f1_count_q[b] <= feed_take[b];
        f1_last_q[b]  <= feed_last[b];
        f1_half_q[b]  <= rd_half_q[run];
        f1_addr_q[b]  <= {rd_idx_q[run], rd_line_q[run]};
      end
      if (f1_valid_q[b]) begin
        f2_run_q[b]   <= f1_run_q[b];
        f2_count_q[b] <= f1_count_q[b];
        f2_last_q[b]  <= f1_last_q[b];
        f2_half_q[b]  <= f1_half_q[b];
      end
    end

    `QAE_ASSERT(FeedOneRun, feed[b] |-> $onehot(gnt))
    `QAE_ASSERT(FeedDone, feed[b] |-> (rd_valid_q[run] && done_q[{rd_idx_q[run], 1'(b)}]))
  end

  // Leaf links: keys from the feeders, and the end of an empty run at setup
  always_comb begin
    for (int unsigned r = 0; r < Ways; r++) begin
      logic hit;
      hit = f2_valid_q[r%2] && f2_run_q[r%2] == RunW'(r);
      leaf_o[r].cand = '0;
      leaf_o[r].cand[0].key = f2_half_q[r%2] ? f2_data[r%2][KeyW+:KeyW] : f2_data[r%2][0+:KeyW];
      leaf_o[r].cand[1].key = f2_data[r%2][KeyW+:KeyW];
      leaf_o[r].count = hit ? f2_count_q[r%2] : 2'd0;
      leaf_o[r].last  = (hit && f2_last_q[r%2]) ||
          (setup_valid_i && setup_run_i == RunW'(r) && setup_records_i == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT_KNOWN(ReqValidKnown, rd_req_valid_o)
  `QAE_ASSERT(ReqHeld,
              (rd_req_valid_o && !rd_req_ready_i) |=> (clear_i || (rd_req_valid_o && $stable
              (rd_req_o))))
  `QAE_ASSERT(BeatTagIsBlock, beat |-> (RdTagW + 1)'(rd_data_i.tag) < (RdTagW + 1)'(Blocks))
  `QAE_ASSERT(BeatExpected, beat |-> outstanding_q != '0)
  `QAE_ASSERT(
      BeatInBlock,
      beat |-> (!done_q[rd_data_i.tag[BlockW-1:0]] && beat_line_q <= last_q[rd_data_i.tag[BlockW-1:0]] && rd_data_i.last == (beat_line_q == last_q[rd_data_i.tag[BlockW-1:0]])))
  `QAE_ASSERT(ReqAligned, rd_req_valid_o |-> rd_req_o.addr[LineLsb-1:0] == '0)
  `QAE_ASSERT(
      ReqInPage,
      rd_req_valid_o |-> ((PageLineW + 1)'(rd_req_o.addr[11:LineLsb]) + (PageLineW + 1)'(rd_req_o.len) < (PageLineW + 1)'(PageLines)))
  `QAE_ASSERT(TakeLanesPacked, take_i[1] |-> take_i[0])

  // Every block of a half is either free or held by one of its runs, and
  // there is always a free block for every run that holds none
  for (genvar h = 0; h < 2; h++) begin : g_half_checks
    logic [HeldW+1:0] held_sum;
    always_comb begin
      held_sum = '0;
      for (int unsigned r = h; r < Ways; r += 2) held_sum += (HeldW + 2)'(held_q[r]);
    end
    `QAE_ASSERT(BlocksAccounted,
                !clear_i |-> held_sum + (HeldW + 2)'(free_count[h]) == (HeldW + 2)'(HalfBlocks))
    `QAE_ASSERT(ShareKept, !clear_i |-> free_count[h] >= HeldW'(empties[h]))
  end

  for (genvar r = 0; r < Ways; r++) begin : g_run_checks
    // Records and lines not yet fed, kept for the checks alone
    logic [31:0] recs_left_q;
    logic [31:0] unfed_q;
    logic [31:0] pending;
    logic [1:0] fed_now;
    logic issue_hit;

    assign issue_hit = load && issue_idx == RunW'(r);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        recs_left_q <= '0;
        unfed_q     <= '0;
      end else if (clear_i) begin
        recs_left_q <= '0;
        unfed_q     <= '0;
      end else if (setup_valid_i && setup_run_i == RunW'(r)) begin
        recs_left_q <= setup_records_i;
        unfed_q     <= '0;
      end else begin
        if (feed_hit[r]) recs_left_q <= recs_left_q - 32'(fed_now);
        unfed_q <= unfed_q + (issue_hit ? 32'(issue_burst) : '0) -
            32'(feed_hit[r] && feed_line_done[r%2]);
      end
    end

    assign pending = (upd_valid_q && upd_run_q == RunW'(r)) ? 32'(upd_burst_q) : '0;
    assign fed_now = feed_take[r%2];

    `QAE_ASSERT(LinesMatchRecords,
                !clear_i |-> ((recs_left_q + 32'(rd_half_q[r]) + 32'd1) >> 1) == unfed_q + lines_q[r] - pending)
    `QAE_ASSERT(FeedTakesRest,
                feed_hit[r] |-> (32'(fed_now) <= recs_left_q &&
                feed_last[r%2] == (recs_left_q == 32'(fed_now))))
    `QAE_ASSERT(ReadyIsDone, ready_q[r] |-> (rd_valid_q[r] && done_q[{rd_idx_q[r], 1'(r%2)}]))
    `QAE_ASSERT(FlightBounded,
                flight_q[r] <= FlightW'(FlightMax) && HeldW'(flight_q[r]) <= held_q[r])

    // The root only takes records that the leaf has been given
    logic [5:0] in_tree_q;
    logic [1:0] taken;
    assign taken = 2'(take_i[0] && lane_run[0] == RunW'(r)) + 2'(take_i[1] && lane_run[1] == RunW'(r));
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_tree_q <= '0;
      end else if (clear_i || (setup_valid_i && setup_run_i == RunW'(r))) begin
        in_tree_q <= '0;
      end else begin
        in_tree_q <= in_tree_q + 6'(leaf_o[r].count) - 6'(taken);
      end
    end
    `QAE_ASSERT(TakeOnlyFed, !clear_i |-> 6'(taken) <= in_tree_q)
  end

  `QAE_COVER(PoolHalfEmpty, free_count[0] == '0 || free_count[1] == '0)
  `QAE_COVER(SameRunCrossing, take_i[1] && same_run && lane_release[0])
  `QAE_COVER(
      LinkOnMove,
      load && move_q[issue_side] && move_run_q[issue_side] == issue_idx && move_at_tail[issue_side])
  `QAE_COVER(HalfLineFed, feed[0] && feed_take[0] == 2'd1 && !feed_line_done[0])

endmodule
