// Valid-bit packer: word queues of the four fields and the group serializer.
// Each field writes its dense words into its own queue. The serializer walks
// a group in stream order (held tail, header, then the four blocks) and moves
// up to Gather words of it per cycle into the output queue, which hands out
// full beats of eight words that never mix partitions. The words past a
// group's last full beat wait in the tail RAM for the partition's next group,
// and they leave on their own only while nothing else is coming in.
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
    // No beat or group left in front of the code stage's output
    input  logic                                                        upstream_idle_i,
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
  localparam int unsigned SrcTail = 0;
  localparam int unsigned SrcHeader = 1;
  localparam int unsigned SrcField = 2;
  localparam int unsigned Sources = SpillFields + SrcField;
  localparam int unsigned OutDepth = 48;
  localparam int unsigned OPtrW = $clog2(OutDepth);
  localparam int unsigned OCountW = OPtrW + 1;
  localparam int unsigned TailWords = SpillWords - 1;
  localparam int unsigned TailW = $clog2(SpillWords);
  localparam int unsigned BeatShift = $clog2(SpillWords);
  localparam int unsigned StreamW = $clog2(TailWords + 1 + SpillFields * MaxBlockWords + 1);
  localparam int unsigned Partitions = 2 ** PartDigitW;

  typedef logic [QPtrW-1:0] qptr_t;
  typedef logic [QCountW-1:0] qcount_t;
  typedef logic [OPtrW-1:0] optr_t;
  typedef logic [OCountW-1:0] ocount_t;
  typedef logic [TailW-1:0] tail_len_t;
  typedef logic [StreamW-1:0] stream_pos_t;
  typedef logic [TailWords-1:0][63:0] tail_words_t;

  typedef struct packed {
    logic [63:0]           word;
    logic [PartDigitW-1:0] part;
    logic                  group_end;
    logic                  item_end;
  } out_word_t;

  if (StallLevel < MaxBlockWords) begin : g_bad_depth
    $error("field queues must hold a whole block above the stall level");
  end

  if (Gather < TailWords + 1) begin : g_bad_gather
    $error("a held tail must fit one gather");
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
  stream_pos_t g2_pos_q;
  stream_pos_t g2_limit_q;
  tail_len_t g2_hold_q;
  tail_len_t g2_tail_q;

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
                            (g2_valid_q ? qcount_t'(g2_take_q[SrcField+f]) : '0);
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
  // Held tails
  // ---------------------------------------------------------------------------

  tail_len_t [Partitions-1:0] tail_len_q;
  tail_len_t [Partitions-1:0] tail_len_d;
  logic tail_re;
  logic [PartDigitW-1:0] tail_raddr;
  tail_words_t tail_rdata;
  logic tail_we;
  tail_words_t tail_wdata;
  logic forward_q;
  tail_words_t forward_words_q;
  tail_words_t g2_tail_words;

  qae_ram_1r1w #(
      .Width($bits(tail_words_t)),
      .Depth(Partitions)
  ) u_tail_ram (
      .clk_i  (clk_i),
      .re_i   (tail_re),
      .raddr_i(tail_raddr),
      .rdata_o(tail_rdata),
      .we_i   (tail_we),
      .waddr_i(g2_part_q),
      .wdata_i(tail_wdata)
  );

  // A tail written in the cycle it is read comes from the forward register
  assign g2_tail_words = forward_q ? forward_words_q : tail_rdata;

  // ---------------------------------------------------------------------------
  // Serializer, first stage: the next item and how many words to take
  // ---------------------------------------------------------------------------

  // An item is a group with its partition's held tail in front, or a held
  // tail alone, which is drained only while no group is on its way.
  logic started_q;
  logic [Sources-1:0][BlockWordsW-1:0] rem_q;
  qptr_t [SpillFields-1:0] queue_rd_q;
  stream_pos_t pos_q;
  stream_pos_t limit_q;
  tail_len_t hold_q;
  tail_len_t tail_q;

  logic drain;
  logic drain_valid_q;
  logic [PartDigitW-1:0] drain_part_q;
  tail_len_t drain_len_q;
  logic drain_valid_d;
  logic [PartDigitW-1:0] drain_part_d;
  logic item_valid;
  logic [PartDigitW-1:0] item_part;
  tail_len_t tail_now;
  stream_pos_t stream_words;
  stream_pos_t limit_now;
  tail_len_t hold_now;
  stream_pos_t pos_now;

  logic out_room;
  logic gather;
  logic [Sources-1:0][BlockWordsW-1:0] rem_now;
  logic [Sources-1:0][GatherW-1:0] take;
  logic [Sources-1:0][GatherW-1:0] start;
  logic [GatherW-1:0] total;
  logic group_done;

  ocount_t out_count_q;

  assign drain = !info_head_valid && !started_q && upstream_idle_i && drain_valid_q;
  assign item_valid = info_head_valid || drain;
  assign item_part = info_head_valid ? info_head.part : drain_part_q;
  assign tail_now = info_head_valid ? tail_len_q[info_head.part] : drain_len_q;

  // The next tail to drain is picked a cycle ahead from the lengths as they
  // will be, which keeps the priority encoder out of the gather logic
  always_comb begin
    tail_len_d = tail_len_q;
    if (gather && !started_q) tail_len_d[item_part] = hold_now;
    drain_valid_d = 1'b0;
    drain_part_d  = '0;
    for (int p = Partitions - 1; p >= 0; p--) begin
      if (tail_len_d[p] != '0) begin
        drain_valid_d = 1'b1;
        drain_part_d  = PartDigitW'(p);
      end
    end
  end

  // A group leaves whole beats and holds the rest, a drained tail leaves whole
  always_comb begin
    stream_words = StreamW'(tail_now);
    if (info_head_valid) begin
      stream_words = stream_words + StreamW'(1);
      for (int f = 0; f < SpillFields; f++) begin
        stream_words = stream_words + StreamW'(info_head.words[f]);
      end
    end
    hold_now  = info_head_valid ? tail_len_t'(stream_words) : '0;
    limit_now = stream_words - StreamW'(hold_now);
  end

  assign pos_now = started_q ? pos_q : '0;

  assign out_room = (out_count_q + (g2_valid_q ? ocount_t'(g2_total_q) : '0)) <=
                    ocount_t'(OutDepth - Gather);
  assign gather = item_valid && out_room;

  always_comb begin
    logic [GatherW-1:0] slots;
    logic blocked;
    logic [BlockWordsW:0] avail;
    logic [BlockWordsW:0] amount;

    rem_now[SrcTail]   = started_q ? rem_q[SrcTail] : BlockWordsW'(tail_now);
    rem_now[SrcHeader] = started_q ? rem_q[SrcHeader] : BlockWordsW'(info_head_valid);
    for (int f = 0; f < SpillFields; f++) begin
      rem_now[SrcField+f] = started_q ? rem_q[SrcField+f] :
          (info_head_valid ? info_head.words[f] : '0);
    end

    // A held tail is always taken whole by the first gather of its item
    take[SrcTail] = GatherW'(rem_now[SrcTail]);
    start[SrcTail] = '0;
    slots = GatherW'(Gather) - take[SrcTail];
    total = take[SrcTail];
    blocked = 1'b0;
    group_done = 1'b1;
    for (int s = SrcHeader; s < Sources; s++) begin
      if (s == SrcHeader) begin
        avail = (BlockWordsW + 1)'(1);
      end else begin
        avail = (BlockWordsW + 1)'(queue_count_q[s-SrcField] -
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

  assign info_pop = gather && group_done && info_head_valid;

  // The tail is read with the first gather of its item and used a cycle later
  assign tail_re = gather && !started_q && tail_now != '0;
  assign tail_raddr = item_part;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      rem_q         <= '0;
      queue_rd_q    <= '0;
      g2_valid_q    <= 1'b0;
      tail_len_q    <= '0;
      pos_q         <= '0;
      limit_q       <= '0;
      hold_q        <= '0;
      tail_q        <= '0;
      forward_q     <= 1'b0;
      drain_valid_q <= 1'b0;
      drain_part_q  <= '0;
      drain_len_q   <= '0;
    end else if (flush_i) begin
      started_q     <= 1'b0;
      rem_q         <= '0;
      queue_rd_q    <= '0;
      g2_valid_q    <= 1'b0;
      tail_len_q    <= '0;
      pos_q         <= '0;
      limit_q       <= '0;
      hold_q        <= '0;
      tail_q        <= '0;
      forward_q     <= 1'b0;
      drain_valid_q <= 1'b0;
      drain_part_q  <= '0;
      drain_len_q   <= '0;
    end else begin
      g2_valid_q <= gather;
      tail_len_q <= tail_len_d;
      drain_valid_q <= drain_valid_d;
      drain_part_q <= drain_part_d;
      drain_len_q <= tail_len_d[drain_part_d];
      forward_q <= tail_re && tail_we && tail_raddr == g2_part_q;
      if (gather) begin
        started_q <= !group_done;
        for (int s = 0; s < Sources; s++) rem_q[s] <= rem_now[s] - BlockWordsW'(take[s]);
        for (int f = 0; f < SpillFields; f++) begin
          queue_rd_q[f] <= queue_rd_q[f] + qptr_t'(take[SrcField+f]);
        end
        pos_q <= pos_now + StreamW'(total);
        if (!started_q) begin
          limit_q <= limit_now;
          hold_q  <= hold_now;
          tail_q  <= tail_now;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather) begin
      g2_take_q  <= take;
      g2_start_q <= start;
      g2_rd_q    <= queue_rd_q;
      g2_hdr_q   <= info_head.hdr;
      g2_part_q  <= item_part;
      g2_done_q  <= group_done;
      g2_total_q <= total;
      g2_pos_q   <= pos_now;
      g2_limit_q <= started_q ? limit_q : limit_now;
      g2_hold_q  <= started_q ? hold_q : hold_now;
      g2_tail_q  <= started_q ? tail_q : tail_now;
    end
    if (tail_re && tail_we && tail_raddr == g2_part_q) forward_words_q <= tail_wdata;
  end

  // ---------------------------------------------------------------------------
  // Serializer, second stage: words into the output queue and the tail RAM
  // ---------------------------------------------------------------------------

  out_word_t [OutDepth-1:0] out_queue_q;
  optr_t out_wr_q, out_rd_q;
  out_word_t [Gather-1:0] gathered;
  logic [GatherW-1:0] out_words;
  tail_words_t held_q;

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
    stream_pos_t pos;
    offset = '0;
    for (int j = 0; j < Gather; j++) begin
      pos = g2_pos_q + StreamW'(j);
      gathered[j] = '0;
      gathered[j].part = g2_part_q;
      gathered[j].group_end = (g2_tail_q != '0 && pos == StreamW'(g2_tail_q) - StreamW'(1)) ||
                              (g2_hold_q == '0 && pos == g2_limit_q - StreamW'(1));
      gathered[j].item_end = pos == g2_limit_q - StreamW'(1);
      if (j < TailWords && GatherW'(j) < g2_take_q[SrcTail]) begin
        gathered[j].word = g2_tail_words[j];
      end
      if (g2_take_q[SrcHeader] != '0 && GatherW'(j) == g2_start_q[SrcHeader]) begin
        gathered[j].word = g2_hdr_q;
      end
      for (int f = 0; f < SpillFields; f++) begin
        if (GatherW'(j) >= g2_start_q[SrcField+f] &&
            GatherW'(j) < g2_start_q[SrcField+f] + g2_take_q[SrcField+f]) begin
          offset = GatherW'(j) - g2_start_q[SrcField+f];
          gathered[j].word = queue_q[f][g2_rd_q[f]+qptr_t'(offset)];
        end
      end
    end
  end

  // Words before the item's limit go out, the rest are held
  always_comb begin
    out_words = g2_total_q;
    if (g2_limit_q <= g2_pos_q) begin
      out_words = '0;
    end else if (g2_limit_q - g2_pos_q < StreamW'(g2_total_q)) begin
      out_words = GatherW'(g2_limit_q - g2_pos_q);
    end
  end

  always_comb begin
    stream_pos_t pos;
    tail_wdata = held_q;
    for (int i = 0; i < TailWords; i++) begin
      pos = g2_limit_q + StreamW'(i);
      for (int j = 0; j < Gather; j++) begin
        if (pos == g2_pos_q + StreamW'(j) && GatherW'(j) < g2_total_q) begin
          tail_wdata[i] = gathered[j].word;
        end
      end
    end
  end

  assign tail_we = g2_valid_q && g2_done_q && g2_hold_q != '0;

  always_ff @(posedge clk_i) begin
    if (g2_valid_q) begin
      for (int j = 0; j < Gather; j++) begin
        if (GatherW'(j) < out_words) out_queue_q[out_index(out_wr_q, GatherW'(j))] <= gathered[j];
      end
      held_q <= tail_wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------

  // A beat goes out with eight words, or short where an item ends, so the
  // beats of a partition stay whole
  logic out_valid_q;
  spill_out_beat_t out_q;
  logic out_load;
  logic out_whole;
  logic [SpillCountW-1:0] out_take;
  spill_out_beat_t out_d;

  always_comb begin
    out_word_t head;
    logic stop;
    out_d = '0;
    out_take = '0;
    out_whole = 1'b0;
    stop = 1'b0;
    out_d.part = out_queue_q[out_rd_q].part;
    for (int j = 0; j < SpillWords; j++) begin
      head = out_queue_q[out_index(out_rd_q, GatherW'(j))];
      if (!stop && ocount_t'(j) < out_count_q && head.part == out_d.part) begin
        out_d.word[j] = head.word;
        out_d.last = head.group_end;
        out_take = SpillCountW'(j + 1);
        out_whole = head.item_end || j == SpillWords - 1;
        stop = head.item_end;
      end else begin
        stop = 1'b1;
      end
    end
    out_d.count = out_take;
  end

  assign out_load = (!out_valid_q || out_ready_i) && out_count_q != '0 && out_whole;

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
      if (g2_valid_q) out_wr_q <= out_index(out_wr_q, out_words);
      if (out_load) out_rd_q <= out_index(out_rd_q, GatherW'(out_take));
      out_count_q <= out_count_q + (g2_valid_q ? ocount_t'(out_words) : '0) -
                     (out_load ? ocount_t'(out_take) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) out_q <= out_d;
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign idle_o = !info_head_valid && !started_q && !g2_valid_q && out_count_q == '0 &&
                  !out_valid_q && queue_count_q == '0 && !drain_valid_q;

  // Assertions
  `QAE_ASSERT_KNOWN(OutReadyKnown, out_ready_i)
  `QAE_ASSERT_HANDSHAKE(OutBeat, out_valid_o, out_ready_i, out_o, clk_i, (rst_ni && !flush_i))
  `QAE_ASSERT(OutCount,
              out_valid_o |-> (out_o.count != '0 && out_o.count <= SpillCountW'(SpillWords)))
  `QAE_ASSERT(InfoRoom, info_valid_i |-> info_ready)
  `QAE_ASSERT(OutQueueBound, out_count_q <= ocount_t'(OutDepth))
  `QAE_ASSERT(OutPointersInRange, out_wr_q < optr_t'(OutDepth) && out_rd_q < optr_t'(OutDepth))
  `QAE_ASSERT(PartitionsApart, out_load |-> out_d.part == out_queue_q[out_rd_q].part)
  `QAE_ASSERT(TailInOneGather, (gather && started_q) |-> rem_q[SrcTail] == '0)
  `QAE_ASSERT(DrainWhole, (gather && drain) |-> group_done)
  `QAE_ASSERT(DrainPickExact, drain_valid_q |-> tail_len_q[drain_part_q] == drain_len_q)
  `QAE_ASSERT(DrainPickHeld, drain_valid_q == (tail_len_q != '0))
  `QAE_ASSERT(WholeBeats,
              (gather && !started_q && info_head_valid) |-> limit_now[BeatShift-1:0] == '0)
  for (genvar f = 0; f < SpillFields; f++) begin : g_queue_checks
    `QAE_ASSERT(QueueBound, queue_count_q[f] <= qcount_t'(QueueDepth))
    `QAE_ASSERT(QueueNoOverrun,
                queue_count_q[f] + qcount_t'(push_count_i[f]) <= qcount_t'(QueueDepth))
  end
  `QAE_COVER(SharedBeat,
             out_valid_o && out_ready_i && !out_o.last && out_o.count == SpillCountW'(SpillWords))
  `QAE_COVER(TailLeads, tail_re && info_head_valid)
  `QAE_COVER(TailDrained, gather && drain)
  `QAE_COVER(TailForwarded, forward_q)

endmodule
