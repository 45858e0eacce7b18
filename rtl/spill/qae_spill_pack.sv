// Valid-bit packer: word queues of the four fields and the group serializer.
// Each field writes its dense words into its own queue. The serializer walks
// a group in stream order (header, then the four blocks) and moves up to
// Gather words of it per cycle into the output queue, which hands out beats of
// up to eight words that never mix partitions. Consecutive groups of one
// partition share beats, so a long run of groups leaves no partial beats.
`include "qae_assert.svh"

module qae_spill_pack
  import qae_pkg::*;
  import qae_spill_pkg::*;
(
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        flush_i,
    // From the code stage
    input  logic                                                        info_valid_i,
    input  grp_info_t                                                   info_i,
    input  logic            [SpillFields-1:0][    FieldPushW-1:0]       push_count_i,
    input  logic            [SpillFields-1:0][FieldPushWords-1:0][63:0] push_word_i,
    output logic                                                        stall_o,
    // Coded words
    output logic                                                        out_valid_o,
    input  logic                                                        out_ready_i,
    output spill_out_beat_t                                             out_o,
    output logic                                                        idle_o
);

  localparam int unsigned QueueDepth = 32;
  localparam int unsigned QPtrW = $clog2(QueueDepth);
  localparam int unsigned QCountW = QPtrW + 1;
  localparam int unsigned StallLevel = QueueDepth - 2 * FieldPushWords;
  localparam int unsigned InfoDepth = 8;
  localparam int unsigned Gather = 12;
  localparam int unsigned GatherW = $clog2(Gather + 1);
  localparam int unsigned Sources = SpillFields + 1;
  localparam int unsigned OutDepth = 48;
  localparam int unsigned OPtrW = $clog2(OutDepth);
  localparam int unsigned OCountW = OPtrW + 1;

  typedef logic [QPtrW-1:0] qptr_t;
  typedef logic [QCountW-1:0] qcount_t;
  typedef logic [OPtrW-1:0] optr_t;
  typedef logic [OCountW-1:0] ocount_t;

  typedef struct packed {
    logic [63:0]           word;
    logic [PartDigitW-1:0] part;
    logic                  group_end;
  } out_word_t;

  if (StallLevel < MaxBlockWords) begin : g_bad_depth
    $error("field queues must hold a whole block above the stall level");
  end

  // ---------------------------------------------------------------------------
  // Group info FIFO
  // ---------------------------------------------------------------------------

  logic info_ready;
  logic info_head_valid;
  grp_info_t info_head;
  logic info_pop;
  logic [$clog2(InfoDepth+1)-1:0] info_count;

  qae_fifo #(
      .T    (grp_info_t),
      .Depth(InfoDepth)
  ) u_info_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (info_valid_i),
      .in_ready_o (info_ready),
      .in_data_i  (info_i),
      .out_valid_o(info_head_valid),
      .out_ready_i(info_pop),
      .out_data_o (info_head),
      .count_o    (info_count)
  );

  // ---------------------------------------------------------------------------
  // Field word queues
  // ---------------------------------------------------------------------------

  logic [SpillFields-1:0][QueueDepth-1:0][63:0] queue_q;
  qptr_t [SpillFields-1:0] queue_wr_q;
  qcount_t [SpillFields-1:0] queue_count_q;

  // Serializer claims, freed one cycle later when the words are read
  logic g2_valid_q;
  logic [Sources-1:0][GatherW-1:0] g2_take_q;
  logic [Sources-1:0][GatherW-1:0] g2_start_q;
  qptr_t [SpillFields-1:0] g2_rd_q;
  logic [63:0] g2_hdr_q;
  logic [PartDigitW-1:0] g2_part_q;
  logic g2_done_q;
  logic [GatherW-1:0] g2_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= '0;
      queue_count_q <= '0;
    end else if (flush_i) begin
      queue_wr_q    <= '0;
      queue_count_q <= '0;
    end else begin
      for (int f = 0; f < SpillFields; f++) begin
        queue_wr_q[f] <= queue_wr_q[f] + qptr_t'(push_count_i[f]);
        queue_count_q[f] <= queue_count_q[f] + qcount_t'(push_count_i[f]) -
                            (g2_valid_q ? qcount_t'(g2_take_q[f+1]) : '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int f = 0; f < SpillFields; f++) begin
      for (int i = 0; i < FieldPushWords; i++) begin
        if (i < int'(push_count_i[f])) queue_q[f][queue_wr_q[f]+qptr_t'(i)] <= push_word_i[f][i];
      end
    end
  end

  assign stall_o = !info_ready || info_count >= ($clog2(
      InfoDepth + 1
  ))'(InfoDepth - 2) || queue_count_q[0] > qcount_t'(StallLevel) ||
      queue_count_q[1] > qcount_t'(StallLevel) || queue_count_q[2] > qcount_t'(StallLevel) ||
      queue_count_q[3] > qcount_t'(StallLevel);

  // ---------------------------------------------------------------------------
  // Serializer, first stage: how many words to take from each source
  // ---------------------------------------------------------------------------

  logic started_q;
  logic [Sources-1:0][BlockWordsW-1:0] rem_q;
  qptr_t [SpillFields-1:0] queue_rd_q;

  logic out_room;
  logic gather;
  logic [Sources-1:0][BlockWordsW-1:0] rem_now;
  logic [Sources-1:0][GatherW-1:0] take;
  logic [Sources-1:0][GatherW-1:0] start;
  logic [GatherW-1:0] total;
  logic group_done;

  ocount_t out_count_q;

  assign out_room = (out_count_q + (g2_valid_q ? ocount_t'(g2_total_q) : '0)) <=
                    ocount_t'(OutDepth - Gather);
  assign gather = info_head_valid && out_room;

  always_comb begin
    logic [GatherW-1:0] slots;
    logic blocked;
    logic [BlockWordsW:0] avail;
    logic [BlockWordsW:0] amount;

    rem_now[0] = started_q ? rem_q[0] : BlockWordsW'(1);
    for (int f = 0; f < SpillFields; f++) begin
      rem_now[f+1] = started_q ? rem_q[f+1] : info_head.words[f];
    end

    slots = GatherW'(Gather);
    blocked = 1'b0;
    group_done = 1'b1;
    total = '0;
    for (int s = 0; s < Sources; s++) begin
      if (s == 0) begin
        avail = (BlockWordsW + 1)'(1);
      end else begin
        avail = (BlockWordsW + 1)'(queue_count_q[s-1] -
                                   (g2_valid_q ? qcount_t'(g2_take_q[s]) : '0));
      end
      start[s] = total;
      amount   = '0;
      if (!blocked) begin
        amount = (BlockWordsW + 1)'(rem_now[s]);
        if (avail < amount) amount = avail;
        if ((BlockWordsW + 1)'(slots) < amount) amount = (BlockWordsW + 1)'(slots);
      end
      take[s] = GatherW'(amount);
      if (BlockWordsW'(amount) != rem_now[s]) begin
        blocked = 1'b1;
        group_done = 1'b0;
      end
      slots = slots - take[s];
      total = total + take[s];
    end
  end

  assign info_pop = gather && group_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      rem_q      <= '0;
      queue_rd_q <= '0;
      g2_valid_q <= 1'b0;
    end else if (flush_i) begin
      started_q  <= 1'b0;
      rem_q      <= '0;
      queue_rd_q <= '0;
      g2_valid_q <= 1'b0;
    end else begin
      g2_valid_q <= gather;
      if (gather) begin
        started_q <= !group_done;
        for (int s = 0; s < Sources; s++) rem_q[s] <= rem_now[s] - BlockWordsW'(take[s]);
        for (int f = 0; f < SpillFields; f++) queue_rd_q[f] <= queue_rd_q[f] + qptr_t'(take[f+1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather) begin
      g2_take_q  <= take;
      g2_start_q <= start;
      g2_rd_q    <= queue_rd_q;
      g2_hdr_q   <= info_head.hdr;
      g2_part_q  <= info_head.part;
      g2_done_q  <= group_done;
      g2_total_q <= total;
    end
  end

  // ---------------------------------------------------------------------------
  // Serializer, second stage: words into the output queue
  // ---------------------------------------------------------------------------

  out_word_t [OutDepth-1:0] out_queue_q;
  optr_t out_wr_q, out_rd_q;
  out_word_t [Gather-1:0] gathered;

  // The output queue has 48 words, which keeps it within the flop array limit
  // and still covers the two-cycle loop of the room check at eight words per
  // cycle, so its positions wrap by a compare and subtract
  function automatic optr_t out_index(optr_t ptr, logic [GatherW-1:0] step);
    logic [OPtrW:0] sum;
    sum = (OPtrW + 1)'(ptr) + (OPtrW + 1)'(step);
    if (sum >= (OPtrW + 1)'(OutDepth)) sum = sum - (OPtrW + 1)'(OutDepth);
    return optr_t'(sum);
  endfunction

  always_comb begin
    logic [GatherW-1:0] offset;
    offset = '0;
    for (int j = 0; j < Gather; j++) begin
      gathered[j] = '0;
      gathered[j].part = g2_part_q;
      gathered[j].group_end = g2_done_q && GatherW'(j + 1) == g2_total_q;
      if (g2_take_q[0] != '0 && j == 0) gathered[j].word = g2_hdr_q;
      for (int f = 0; f < SpillFields; f++) begin
        if (GatherW'(j) >= g2_start_q[f+1] && GatherW'(j) < g2_start_q[f+1] + g2_take_q[f+1]) begin
          offset = GatherW'(j) - g2_start_q[f+1];
          gathered[j].word = queue_q[f][g2_rd_q[f]+qptr_t'(offset)];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (g2_valid_q) begin
      for (int j = 0; j < Gather; j++) begin
        if (GatherW'(j) < g2_total_q) out_queue_q[out_index(out_wr_q, GatherW'(j))] <= gathered[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------

  logic out_valid_q;
  spill_out_beat_t out_q;
  logic out_load;
  logic [SpillCountW-1:0] out_take;
  spill_out_beat_t out_d;

  assign out_load = (!out_valid_q || out_ready_i) && out_count_q != '0;

  always_comb begin
    out_word_t head;
    logic stop;
    out_d = '0;
    out_take = '0;
    stop = 1'b0;
    out_d.part = out_queue_q[out_rd_q].part;
    for (int j = 0; j < SpillWords; j++) begin
      head = out_queue_q[out_index(out_rd_q, GatherW'(j))];
      if (!stop && ocount_t'(j) < out_count_q && head.part == out_d.part) begin
        out_d.word[j] = head.word;
        out_d.last = head.group_end;
        out_take = SpillCountW'(j + 1);
      end else begin
        stop = 1'b1;
      end
    end
    out_d.count = out_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_wr_q    <= '0;
      out_rd_q    <= '0;
      out_count_q <= '0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
      out_wr_q    <= '0;
      out_rd_q    <= '0;
      out_count_q <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (g2_valid_q) out_wr_q <= out_index(out_wr_q, g2_total_q);
      if (out_load) out_rd_q <= out_index(out_rd_q, GatherW'(out_take));
      out_count_q <= out_count_q + (g2_valid_q ? ocount_t'(g2_total_q) : '0) -
                     (out_load ? ocount_t'(out_take) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) out_q <= out_d;
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign idle_o = !info_head_valid && !started_q && !g2_valid_q && out_count_q == '0 &&
                  !out_valid_q && queue_count_q == '0;

  // Assertions
  `QAE_ASSERT_KNOWN(OutReadyKnown, out_ready_i)
  `QAE_ASSERT_HANDSHAKE(OutBeat, out_valid_o, out_ready_i, out_o, clk_i, (rst_ni && !flush_i))
  `QAE_ASSERT(OutCount,
              out_valid_o |-> (out_o.count != '0 && out_o.count <= SpillCountW'(SpillWords)))
  `QAE_ASSERT(InfoRoom, info_valid_i |-> info_ready)
  `QAE_ASSERT(OutQueueBound, out_count_q <= ocount_t'(OutDepth))
  `QAE_ASSERT(OutPointersInRange, out_wr_q < optr_t'(OutDepth) && out_rd_q < optr_t'(OutDepth))
  `QAE_ASSERT(PartitionsApart, out_load |-> out_d.part == out_queue_q[out_rd_q].part)
  for (genvar f = 0; f < SpillFields; f++) begin : g_queue_checks
    `QAE_ASSERT(QueueBound, queue_count_q[f] <= qcount_t'(QueueDepth))
    `QAE_ASSERT(QueueNoOverrun,
                queue_count_q[f] + qcount_t'(push_count_i[f]) <= qcount_t'(QueueDepth))
  end
  `QAE_COVER(SharedBeat,
             out_valid_o && out_ready_i && !out_o.last && out_o.count == SpillCountW'(SpillWords))
  `QAE_COVER(PartitionCut,
             out_load && out_take < SpillCountW'(SpillWords) && out_count_q > ocount_t'(out_take))

endmodule
