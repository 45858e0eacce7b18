`include "qae_assert.svh"

// Run prefetch of the merge. Every run owns a 1 KB ring of four four-line
// blocks and requests a burst of up to four lines, cut at 4 KB, whenever its
// next block is free. The tag names the run and the block, so bursts may
// return in any order. Keys go to two banks (even and odd runs), and each bank
// reads one line per cycle for a leaf window that has room for it. The rest of
// every record waits in two copies of a tail RAM until the root takes it, so
// the root can fetch any two records in a cycle. A block is free again once
// the root has taken its last record.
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
    /* verilator lint_off UNUSEDSIGNAL */
    // The tag names the run and the block, and every block counts its own
    // lines, so last is not needed
    input  rd_data_t                                    rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Leaf windows
    output merge_link_t                                 leaf_o         [Ways],
    input  logic        [      SpaceW-1:0]              leaf_space_i   [Ways],
    // Records taken at the root, lane 1 only with lane 0. Tails follow a
    // cycle later.
    input  logic        [    MaxPicks-1:0]              take_i,
    input  logic        [    MaxPicks-1:0][RunTagW-1:0] take_run_i,
    output merge_tail_t [    MaxPicks-1:0]              tail_o,
    output logic                                        idle_o,
    output logic                                        err_o
);

  localparam int unsigned RunW = $clog2(Ways);
  localparam int unsigned Half = Ways / 2;
  localparam int unsigned HalfW = $clog2(Half);
  localparam int unsigned BankDepth = Half * BufLines;
  localparam int unsigned BurstW = $clog2(BurstLines + 1);
  localparam int unsigned OutstandingW = $clog2(RdSlots * BurstLines + 1) + 1;
  localparam int unsigned Blocks = BufLines / BurstLines;
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned LineW = $clog2(BurstLines);
  localparam int unsigned PageLines = 4096 / AxiStrbW;
  localparam int unsigned PageLineW = $clog2(PageLines);
  localparam int unsigned KeyLineW = 2 * KeyW;
  localparam int unsigned TailLineW = 2 * $bits(merge_tail_t);

  // Place of a record in its run's ring
  typedef struct packed {
    logic [BlockW-1:0] blk;
    logic [LineW-1:0]  line;
    logic              half;
  } ring_pos_t;

  if (Ways < 4 || (1 << RunW) != Ways) begin : g_bad_ways
    $error("qae_merge_fetch needs a power of two of at least four runs");
  end
  if (RunW + BlockW > RdTagW) begin : g_bad_tag
    $error("qae_merge_fetch needs the run and block in the read tag");
  end

  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-run state
  // ---------------------------------------------------------------------------

  // Every block holds one burst. A block is busy from its request until the
  // root has taken its last record, loaded until its last line has gone to the
  // feeder, and counts its lines as they arrive.
  logic [LineAddrW-1:0] line_q[Ways];
  logic [31:0] lines_q[Ways];
  logic [Ways-1:0] odd_q;
  logic [Ways-1:0] end_line;
  logic [Blocks-1:0] blk_busy_q[Ways];
  logic [Blocks-1:0] blk_loaded_q[Ways];
  ring_pos_t head_q[Ways];
  ring_pos_t head_next[Ways];
  logic [Ways-1:0][1:0] taken;
  logic [LineW-1:0] blk_last_q[Ways][Blocks];
  logic [LineW:0] blk_fill_q[Ways][Blocks];
  logic [BlockW-1:0] wblk_q[Ways];
  logic [BlockW-1:0] rblk_q[Ways];
  logic [LineW-1:0] rline_q[Ways];
  logic [Ways-1:0] eligible;
  logic [Ways-1:0] hungry;
  logic [Ways-1:0] waiting;

  // Issue
  logic req_valid_q;
  rd_req_t req_q;
  logic load;
  logic [Ways-1:0] issue_gnt;
  logic [RunW-1:0] issue_idx;
  logic [BurstW-1:0] issue_burst;
  logic [LineAddrW-1:0] issue_line;
  logic [31:0] issue_lines;

  // Address and line count of the run issued in the previous cycle, updated
  // a cycle late by the one shared adder. The run may not issue meanwhile.
  logic upd_valid_q;
  logic [RunW-1:0] upd_run_q;
  logic [LineAddrW-1:0] upd_line_q;
  logic [31:0] upd_lines_q;
  logic [BurstW-1:0] upd_burst_q;
  logic [LineAddrW-1:0] upd_line_next;
  logic [31:0] upd_lines_next;

  // Data intake
  logic beat;
  logic [RunW-1:0] beat_run;
  logic [BlockW-1:0] beat_blk;

  // Feeders
  logic [1:0] feed;
  logic [1:0][RunW-1:0] feed_run;
  logic [1:0][1:0] feed_take;
  logic [Ways-1:0] feed_hit;

  // Next record of a run, and whether it leaves the block behind
  function automatic ring_pos_t step(ring_pos_t pos, logic [LineW-1:0] last_line);
    ring_pos_t next;
    next = pos;
    if (!pos.half) begin
      next.half = 1'b1;
    end else if (pos.line == last_line) begin
      next = '{blk: pos.blk + BlockW'(1), line: '0, half: 1'b0};
    end else begin
      next = '{blk: pos.blk, line: pos.line + LineW'(1), half: 1'b0};
    end
    return next;
  endfunction

  for (genvar r = 0; r < Ways; r++) begin : g_run
    logic setup_hit;
    logic issue_hit;
    logic write_hit;
    logic read_end;
    logic release_blk;
    logic [LineW-1:0] head_last;
    ring_pos_t after_one;
    ring_pos_t after_two;
    logic upd_hit;

    assign upd_hit = upd_valid_q && upd_run_q == RunW'(r);
    assign eligible[r] = lines_q[r] != '0 && !upd_hit && !blk_busy_q[r][wblk_q[r]];
    assign hungry[r] = eligible[r] && !blk_busy_q[r][wblk_q[r]+BlockW'(1)];
    // A fed block keeps its old count, so only a loaded block can be read
    assign waiting[r] = blk_loaded_q[r][rblk_q[r]] &&
        (blk_fill_q[r][rblk_q[r]] > {1'b0, rline_q[r]});

    // Root takes. At most one block is left behind per cycle, and it is always
    // the head's block, because a step from the first half of a line stays on
    // the line.
    assign taken[r] = 2'(take_i[0] && take_run_i[0] == RunTagW'(r)) +
        2'(take_i[1] && take_run_i[1] == RunTagW'(r));
    assign head_last = blk_last_q[r][head_q[r].blk];
    assign after_one = step(head_q[r], head_last);
    assign after_two = step(after_one, head_last);
    assign head_next[r] = after_one;
    assign release_blk = (taken[r] != '0 && head_q[r].half && head_q[r].line == head_last) ||
        (taken[r] == 2'd2 && !head_q[r].half && head_q[r].line == head_last);

    assign setup_hit = setup_valid_i && setup_run_i == RunW'(r);
    assign issue_hit = load && issue_gnt[r];
    assign write_hit = beat && beat_run == RunW'(r);
    assign read_end = rline_q[r] == blk_last_q[r][rblk_q[r]];
    // The last line of a run is the last line of its newest block once every
    // line has been requested
    assign end_line[r] = lines_q[r] == '0 && !upd_hit && rblk_q[r] + BlockW'(1) == wblk_q[r] &&
        read_end;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q[r]       <= '0;
        lines_q[r]      <= '0;
        odd_q[r]        <= 1'b0;
        blk_busy_q[r]   <= '0;
        blk_loaded_q[r] <= '0;
        wblk_q[r]       <= '0;
        rblk_q[r]       <= '0;
        rline_q[r]      <= '0;
        head_q[r]       <= '0;
        for (int unsigned k = 0; k < Blocks; k++) begin
          blk_last_q[r][k] <= '0;
          blk_fill_q[r][k] <= '0;
        end
      end else if (clear_i) begin
        lines_q[r]      <= '0;
        blk_busy_q[r]   <= '0;
        blk_loaded_q[r] <= '0;
        for (int unsigned k = 0; k < Blocks; k++) blk_fill_q[r][k] <= '0;
      end else if (setup_hit) begin
        line_q[r]       <= setup_line_i;
        lines_q[r]      <= (setup_records_i >> 1) + 32'(setup_records_i[0]);
        odd_q[r]        <= setup_records_i[0];
        blk_busy_q[r]   <= '0;
        blk_loaded_q[r] <= '0;
        wblk_q[r]       <= '0;
        rblk_q[r]       <= '0;
        rline_q[r]      <= '0;
        head_q[r]       <= '0;
        for (int unsigned k = 0; k < Blocks; k++) blk_fill_q[r][k] <= '0;
      end else begin
        if (upd_hit) begin
          line_q[r]  <= upd_line_next;
          lines_q[r] <= upd_lines_next;
        end
        if (issue_hit) begin
          wblk_q[r] <= wblk_q[r] + BlockW'(1);
          blk_last_q[r][wblk_q[r]] <= LineW'(issue_burst - BurstW'(1));
        end

        // A block starts empty at its request and fills as its beats arrive
        for (int unsigned k = 0; k < Blocks; k++) begin
          if (issue_hit && wblk_q[r] == BlockW'(k)) begin
            blk_busy_q[r][k]   <= 1'b1;
            blk_loaded_q[r][k] <= 1'b1;
            blk_fill_q[r][k]   <= '0;
          end else begin
            if (write_hit && beat_blk == BlockW'(k)) blk_fill_q[r][k] <= blk_fill_q[r][k] + 1'b1;
            if (feed_hit[r] && read_end && rblk_q[r] == BlockW'(k)) blk_loaded_q[r][k] <= 1'b0;
            if (release_blk && head_q[r].blk == BlockW'(k)) blk_busy_q[r][k] <= 1'b0;
          end
        end

        if (taken[r] == 2'd1) begin
          head_q[r] <= after_one;
        end else if (taken[r] == 2'd2) begin
          head_q[r] <= after_two;
        end

        if (feed_hit[r]) begin
          if (read_end) begin
            rblk_q[r]  <= rblk_q[r] + BlockW'(1);
            rline_q[r] <= '0;
          end else begin
            rline_q[r] <= rline_q[r] + LineW'(1);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------

  logic [OutstandingW-1:0] outstanding_q;

  assign load = alive_q && !clear_i && !stop_i && (!req_valid_q || rd_req_ready_i) &&
      eligible != '0;

  // Runs with two free blocks go first, so that a run that is drained fast
  // gets its data back before its window runs dry
  qae_rr_arb #(
      .N(Ways)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    ((hungry != '0) ? hungry : eligible),
      .advance_i(load),
      .gnt_o    (issue_gnt),
      .gnt_idx_o(issue_idx)
  );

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

  assign upd_line_next  = upd_line_q + LineAddrW'(upd_burst_q);
  assign upd_lines_next = upd_lines_q - 32'(upd_burst_q);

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
      req_q.tag  <= RdTagW'({wblk_q[issue_idx], issue_idx});
    end
  end

  assign rd_req_valid_o = req_valid_q && !clear_i;
  assign rd_req_o = req_q;

  // ---------------------------------------------------------------------------
  // Read data into the prefetch banks
  // ---------------------------------------------------------------------------

  logic err_q;

  assign rd_data_ready_o = alive_q;
  assign beat = rd_data_valid_i && rd_data_ready_o && !clear_i;
  assign beat_run = rd_data_i.tag[RunW-1:0];
  assign beat_blk = rd_data_i.tag[RunW+:BlockW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      err_q         <= 1'b0;
    end else if (clear_i) begin
      outstanding_q <= '0;
      err_q         <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q - OutstandingW'(beat) +
          ((rd_req_valid_o && rd_req_ready_i) ? OutstandingW'(rd_req_o.len) + OutstandingW'(1) : '0);
      if (beat && rd_data_i.err) begin
        err_q <= 1'b1;
      end
    end
  end

  assign idle_o = outstanding_q == '0 && !req_valid_q;
  assign err_o  = err_q;

  // ---------------------------------------------------------------------------
  // Tails for the root. Both copies take every line, and lane l of the root
  // reads copy l, so the two records of a cycle never compete for a port.
  // ---------------------------------------------------------------------------

  sort_rec_t [1:0] beat_recs;
  logic [KeyLineW-1:0] beat_keys;
  merge_tail_t [1:0] beat_tails;
  logic [MaxPicks-1:0] tail_half_q;

  assign beat_recs = rd_data_i.data;

  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      beat_keys[KeyW*i+:KeyW] = beat_recs[i].key_bytes;
      beat_tails[i].payload = beat_recs[i].payload;
      beat_tails[i].rsvd    = beat_recs[i].rsvd;
      beat_tails[i].row_id  = beat_recs[i].row_id;
    end
  end

  for (genvar l = 0; l < MaxPicks; l++) begin : g_tail
    ring_pos_t pos;
    merge_tail_t [1:0] rdata;

    // Lane 1 is the record after lane 0's when both come from one run
    if (l == 0) begin : g_first
      assign pos = head_q[take_run_i[0][RunW-1:0]];
    end else begin : g_second
      assign pos = (take_run_i[1] == take_run_i[0]) ? head_next[take_run_i[0][RunW-1:0]] :
          head_q[take_run_i[1][RunW-1:0]];
    end

    qae_ram_1r1w #(
        .Width(TailLineW),
        .Depth(Ways * BufLines)
    ) u_tails (
        .clk_i  (clk_i),
        .re_i   (take_i[l]),
        .raddr_i({take_run_i[l][RunW-1:0], pos.blk, pos.line}),
        .rdata_o(rdata),
        .we_i   (beat),
        .waddr_i({beat_run, beat_blk, blk_fill_q[beat_run][beat_blk][LineW-1:0]}),
        .wdata_i(beat_tails)
    );

    always_ff @(posedge clk_i) begin
      if (take_i[l]) begin
        tail_half_q[l] <= pos.half;
      end
    end

    assign tail_o[l] = rdata[tail_half_q[l]];

    // A record reaches the root only after its line was fed, and its block is
    // freed only after the root has taken it, so the tail is always there
    `QAE_ASSERT(TailPresent,
                take_i[l] |-> (blk_busy_q[take_run_i[l][RunW-1:0]][pos.blk] &&
                blk_fill_q[take_run_i[l][RunW-1:0]][pos.blk] > {1'b0, pos.line}))
  end

  // ---------------------------------------------------------------------------
  // Feeders, one per bank: arbitration, RAM read, output register
  // ---------------------------------------------------------------------------

  logic [1:0] s1_valid_q;
  logic [1:0][RunW-1:0] s1_run_q;
  logic [1:0][1:0] s1_count_q;
  logic [1:0] s1_last_q;
  logic [1:0] s2_valid_q;
  logic [1:0][RunW-1:0] s2_run_q;
  logic [1:0][1:0] s2_count_q;
  logic [1:0] s2_last_q;
  logic [1:0][KeyLineW-1:0] s2_data_q;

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
    logic [KeyLineW-1:0] rdata;

    // A run may have two lines on their way to its window
    for (genvar i = 0; i < Half; i++) begin : g_want
      localparam int unsigned Run = 2 * i + b;
      logic [SpaceW-1:0] need;
      assign need = SpaceW'(2) + SpaceW'(2 * (s1_valid_q[b] && s1_run_q[b] == RunW'(Run))) +
          SpaceW'(2 * (s2_valid_q[b] && s2_run_q[b] == RunW'(Run)));
      assign want[i] = waiting[Run] && leaf_space_i[Run] >= need;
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

    assign feed[b] = alive_q && !clear_i && want != '0;
    assign feed_run[b] = {gnt_idx, 1'(b)};
    assign feed_take[b] = (end_line[feed_run[b]] && odd_q[feed_run[b]]) ? 2'd1 : 2'd2;

    qae_ram_1r1w #(
        .Width(KeyLineW),
        .Depth(BankDepth)
    ) u_keys (
        .clk_i  (clk_i),
        .re_i   (feed[b]),
        .raddr_i({gnt_idx, rblk_q[feed_run[b]], rline_q[feed_run[b]]}),
        .rdata_o(rdata),
        .we_i   (beat && beat_run[0] == 1'(b)),
        .waddr_i({beat_run[RunW-1:1], beat_blk, blk_fill_q[beat_run][beat_blk][LineW-1:0]}),
        .wdata_i(beat_keys)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s1_valid_q[b] <= 1'b0;
        s2_valid_q[b] <= 1'b0;
      end else if (clear_i) begin
        s1_valid_q[b] <= 1'b0;
        s2_valid_q[b] <= 1'b0;
      end else begin
        s1_valid_q[b] <= feed[b];
        s2_valid_q[b] <= s1_valid_q[b];
      end
    end

    always_ff @(posedge clk_i) begin
      if (feed[b]) begin
        s1_run_q[b]   <= feed_run[b];
        s1_count_q[b] <= feed_take[b];
        s1_last_q[b]  <= end_line[feed_run[b]];
      end
      if (s1_valid_q[b]) begin
        s2_run_q[b]   <= s1_run_q[b];
        s2_count_q[b] <= s1_count_q[b];
        s2_last_q[b]  <= s1_last_q[b];
        s2_data_q[b]  <= rdata;
      end
    end

    `QAE_ASSERT(FeedOneRun, feed[b] |-> $onehot(gnt))
  end

  // Leaf links: keys from the feeders, and the end of an empty run at setup
  always_comb begin
    for (int unsigned r = 0; r < Ways; r++) begin
      logic hit;
      hit = s2_valid_q[r%2] && s2_run_q[r%2] == RunW'(r);
      leaf_o[r].cand = '0;
      for (int unsigned i = 0; i < 2; i++) begin
        leaf_o[r].cand[i].key = s2_data_q[r%2][KeyW*i+:KeyW];
      end
      leaf_o[r].count = hit ? s2_count_q[r%2] : 2'd0;
      leaf_o[r].last  = (hit && s2_last_q[r%2]) ||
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
  `QAE_ASSERT(BeatTagIsRun, beat |-> (RdTagW + 1)'(rd_data_i.tag) < (RdTagW + 1)'(Ways * Blocks))
  `QAE_ASSERT(BeatExpected, beat |-> outstanding_q != '0)
  `QAE_ASSERT(
      BeatInBlock,
      beat |-> (blk_loaded_q[beat_run][beat_blk] && blk_fill_q[beat_run][beat_blk] <= {1'b0, blk_last_q[beat_run][beat_blk]}))
  `QAE_ASSERT(ReqAligned, rd_req_valid_o |-> rd_req_o.addr[LineLsb-1:0] == '0)
  `QAE_ASSERT(
      ReqInPage,
      rd_req_valid_o |-> ((PageLineW + 1)'(rd_req_o.addr[11:LineLsb]) + (PageLineW + 1)'(rd_req_o.len) < (PageLineW + 1)'(PageLines)))
  for (genvar r = 0; r < Ways; r++) begin : g_run_checks
    logic [BufCountW-1:0] held;

    // Lines requested and not yet fed, block by block
    always_comb begin
      held = '0;
      for (int unsigned k = 0; k < Blocks; k++) begin
        if (blk_loaded_q[r][k]) begin
          held += BufCountW'(blk_last_q[r][k]) + BufCountW'(1);
          if (rblk_q[r] == BlockW'(k)) held -= BufCountW'(rline_q[r]);
        end
      end
    end

    // Records not yet fed, kept for the checks alone
    logic [31:0] recs_left_q;
    logic [31:0] pending;
    logic [ 1:0] fed_now;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        recs_left_q <= '0;
      end else if (clear_i) begin
        recs_left_q <= '0;
      end else if (setup_valid_i && setup_run_i == RunW'(r)) begin
        recs_left_q <= setup_records_i;
      end else if (feed_hit[r]) begin
        recs_left_q <= recs_left_q - 32'(fed_now);
      end
    end

    assign pending = (upd_valid_q && upd_run_q == RunW'(r)) ? 32'(upd_burst_q) : '0;
    assign fed_now = feed_take[r%2];

    `QAE_ASSERT(LinesMatchRecords,
                !clear_i |-> ((recs_left_q + 32'd1) >> 1) == 32'(held) + lines_q[r] - pending)
    `QAE_ASSERT(FeedTakesRest,
                feed_hit[r] |-> (fed_now == ((recs_left_q >= 32'd2) ? 2'd2 : 2'd1) &&
                end_line[r] == (recs_left_q <= 32'd2)))
    `QAE_ASSERT(BlocksInOrder, blk_loaded_q[r][rblk_q[r]] || (blk_loaded_q[r] == '0))
    `QAE_ASSERT(FedOnlyWhenHere, feed_hit[r] |-> waiting[r])
    `QAE_ASSERT(LoadedIsBusy, (blk_loaded_q[r] & ~blk_busy_q[r]) == '0)

    // The root only takes records that the leaf has been given
    logic [5:0] in_tree_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_tree_q <= '0;
      end else if (clear_i || (setup_valid_i && setup_run_i == RunW'(r))) begin
        in_tree_q <= '0;
      end else begin
        in_tree_q <= in_tree_q + 6'(leaf_o[r].count) - 6'(taken[r]);
      end
    end
    `QAE_ASSERT(TakeOnlyFed, !clear_i |-> 6'(taken[r]) <= in_tree_q)
  end
  `QAE_ASSERT(TakeLanesPacked, take_i[1] |-> take_i[0])

endmodule
