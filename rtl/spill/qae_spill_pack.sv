// Valid-bit packer: the four field queues back into one stream per partition.
// Every cycle the planner fills one beat of eight words from the beat
// register, the partition's held tail, the group header and the field queues
// in stream order, and the words are read, rotated into place and ORed into
// the beat a cycle later. When a group ends inside a beat, the next group
// continues that beat (same partition) or starts a second one while the
// ended group's words go to the tail RAM, so a switch of partition costs no
// output cycle. Held words leave on their own only while nothing else comes.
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

  localparam int unsigned Banks = SpillWords;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned QueueDepth = 40;
  localparam int unsigned BankRows = QueueDepth / Banks;
  localparam int unsigned RowW = $clog2(BankRows);
  localparam int unsigned QPtrW = $clog2(QueueDepth);
  localparam int unsigned QCountW = QPtrW + 1;
  localparam int unsigned StallLevel = QueueDepth - 2 * FieldPushWords;
  localparam int unsigned InfoDepth = 8;
  localparam int unsigned InfoPtrW = $clog2(InfoDepth);
  localparam int unsigned InfoCountW = InfoPtrW + 1;
  localparam int unsigned TakeW = BankW + 1;
  localparam int unsigned LengthW = 7;
  localparam int unsigned TailWords = SpillWords - 1;
  localparam int unsigned Partitions = 2 ** PartDigitW;

  typedef logic [QPtrW-1:0] qptr_t;
  typedef logic [QCountW-1:0] qcount_t;
  typedef logic [BankW-1:0] slot_t;
  typedef logic [TakeW-1:0] take_t;
  typedef logic [LengthW-1:0] length_t;
  typedef logic [Banks-1:0][63:0] beat_words_t;
  typedef logic [TailWords-1:0][63:0] tail_words_t;

  // A group as the planner sees it: start is the fill of its first beat
  typedef struct packed {
    logic [63:0]                             hdr;
    logic [PartDigitW-1:0]                   part;
    slot_t                                   start;
    length_t                                 length;
    logic [SpillFields-1:0][BlockWordsW-1:0] words;
  } group_t;

  typedef enum logic [2:0] {
    EmitNone,
    EmitFirst,
    EmitSecond,
    EmitHeld,
    EmitTail
  } emit_e;

  typedef enum logic [1:0] {
    KeepNone,
    KeepFirst,
    KeepSecond
  } keep_e;

  if (StallLevel < MaxBlockWords) begin : g_bad_depth
    $error("field queues must hold a whole block above the stall level");
  end

  // Word i of a rotation is word (i + amount) mod Banks of the input
  function automatic beat_words_t rotate(beat_words_t words, slot_t amount);
    beat_words_t result;
    result = words;
    for (int level = 0; level < BankW; level++) begin
      if (amount[level]) begin
        beat_words_t step;
        for (int i = 0; i < Banks; i++) step[i] = result[(i+(1<<level))%Banks];
        result = step;
      end
    end
    return result;
  endfunction

  // Queue positions wrap at QueueDepth, a multiple of Banks, so the bank of a
  // position is always its low bits
  function automatic qptr_t advance(qptr_t ptr, take_t step);
    logic [QPtrW:0] sum;
    sum = (QPtrW + 1)'(ptr) + (QPtrW + 1)'(step);
    if (sum >= (QPtrW + 1)'(QueueDepth)) sum = sum - (QPtrW + 1)'(QueueDepth);
    return qptr_t'(sum);
  endfunction

  function automatic logic [RowW-1:0] bank_row(qptr_t ptr, slot_t bank);
    logic [RowW-1:0] row;
    row = RowW'(ptr >> BankW);
    if (bank < slot_t'(ptr)) begin
      row = (row == RowW'(BankRows - 1)) ? '0 : row + RowW'(1);
    end
    return row;
  endfunction

  function automatic logic [Banks-1:0] span(slot_t pos, take_t take);
    logic [Banks-1:0] mask;
    for (int i = 0; i < Banks; i++) begin
      mask[i] = TakeW'(i) >= TakeW'(pos) && TakeW'(i) < TakeW'(pos) + take;
    end
    return mask;
  endfunction

  function automatic take_t min3(logic [BlockWordsW-1:0] rem, qcount_t avail, take_t slots);
    logic [QCountW-1:0] amount;
    amount = QCountW'(rem);
    if (avail < amount) amount = avail;
    if (QCountW'(slots) < amount) amount = QCountW'(slots);
    return take_t'(amount);
  endfunction

  // ---------------------------------------------------------------------------
  // Tail lengths, updated as groups arrive
  // ---------------------------------------------------------------------------

  slot_t [Partitions-1:0] tail_len_q;
  group_t info_in;
  logic drain_clear;
  logic [PartDigitW-1:0] drain_clear_part;

  always_comb begin
    length_t length;
    length = length_t'(1);
    for (int f = 0; f < SpillFields; f++) length = length + length_t'(info_i.words[f]);
    info_in.hdr    = info_i.hdr;
    info_in.part   = info_i.part;
    info_in.start  = tail_len_q[info_i.part];
    info_in.length = length;
    info_in.words  = info_i.words;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_len_q <= '0;
    end else if (flush_i) begin
      tail_len_q <= '0;
    end else begin
      if (info_valid_i) tail_len_q[info_i.part] <= info_in.start + slot_t'(info_in.length);
      if (drain_clear) tail_len_q[drain_clear_part] <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Group queue, with its first two entries visible
  // ---------------------------------------------------------------------------

  group_t [InfoDepth-1:0] group_q;
  logic [InfoPtrW-1:0] group_head_q;
  logic [InfoPtrW-1:0] group_tail_q;
  logic [InfoCountW-1:0] group_count_q;
  logic [1:0] group_pop;
  group_t head;
  group_t second;
  logic head_valid;
  logic second_valid;

  assign head = group_q[group_head_q];
  assign second = group_q[group_head_q+InfoPtrW'(1)];
  assign head_valid = group_count_q != '0;
  assign second_valid = group_count_q > InfoCountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_head_q  <= '0;
      group_tail_q  <= '0;
      group_count_q <= '0;
    end else if (flush_i) begin
      group_head_q  <= '0;
      group_tail_q  <= '0;
      group_count_q <= '0;
    end else begin
      group_head_q  <= group_head_q + InfoPtrW'(group_pop);
      group_tail_q  <= group_tail_q + InfoPtrW'(info_valid_i);
      group_count_q <= group_count_q + InfoCountW'(info_valid_i) - InfoCountW'(group_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (info_valid_i) group_q[group_tail_q] <= info_in;
  end

  // ---------------------------------------------------------------------------
  // Field queues, eight banks of four words each
  // ---------------------------------------------------------------------------

  logic [SpillFields-1:0][Banks-1:0][BankRows-1:0][63:0] bank_q;
  qptr_t [SpillFields-1:0] write_q;
  qcount_t [SpillFields-1:0] held_q;
  qcount_t [SpillFields-1:0] free_q;
  qptr_t [SpillFields-1:0] read_q;
  logic plan_fire;
  logic second_adv;
  take_t [SpillFields-1:0] plan_take;
  take_t [SpillFields-1:0] g_take_q;

  // held_q counts words not yet placed, free_q words not yet planned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      held_q  <= '0;
      free_q  <= '0;
      read_q  <= '0;
    end else if (flush_i) begin
      write_q <= '0;
      held_q  <= '0;
      free_q  <= '0;
      read_q  <= '0;
    end else begin
      for (int f = 0; f < SpillFields; f++) begin
        write_q[f] <= advance(write_q[f], take_t'(push_count_i[f]));
        held_q[f] <= held_q[f] + qcount_t'(push_count_i[f]) -
                     (second_adv ? qcount_t'(g_take_q[f]) : '0);
        free_q[f] <= free_q[f] + qcount_t'(push_count_i[f]) -
                     (plan_fire ? qcount_t'(plan_take[f]) : '0);
        if (plan_fire) read_q[f] <= advance(read_q[f], plan_take[f]);
      end
    end
  end

  // Bank b takes push word (b - write) mod 8, on the write row or the next
  always_ff @(posedge clk_i) begin
    for (int f = 0; f < SpillFields; f++) begin
      beat_words_t pushed;
      beat_words_t placed;
      slot_t offset;
      logic [RowW-1:0] row;
      pushed = '0;
      for (int i = 0; i < FieldPushWords; i++) pushed[i] = push_word_i[f][i];
      offset = slot_t'(write_q[f]);
      placed = rotate(pushed, slot_t'(Banks) - offset);
      for (int b = 0; b < Banks; b++) begin
        slot_t index;
        index = slot_t'(b) - offset;
        row   = bank_row(write_q[f], slot_t'(b));
        if (TakeW'(index) < TakeW'(push_count_i[f])) bank_q[f][b][row] <= placed[b];
      end
    end
  end

  assign stall_o = group_count_q >= InfoCountW'(InfoDepth - 2) ||
                   held_q[0] > qcount_t'(StallLevel) || held_q[1] > qcount_t'(StallLevel) ||
                   held_q[2] > qcount_t'(StallLevel) || held_q[3] > qcount_t'(StallLevel);

  // ---------------------------------------------------------------------------
  // Planner state
  // ---------------------------------------------------------------------------

  // open_q: the head group has begun and its words fill the beat register.
  // Otherwise a nonzero fill is the end of an earlier group of held_part_q.
  logic open_q;
  logic [SpillFields-1:0][BlockWordsW-1:0] rem_q;
  length_t rem_total_q;
  slot_t fill_q;
  logic [PartDigitW-1:0] held_part_q;

  // ---------------------------------------------------------------------------
  // Planner, first beat: the head group in the beat register
  // ---------------------------------------------------------------------------

  logic first_has;
  logic first_fresh;
  logic first_tail;
  slot_t first_base;
  logic [SpillFields-1:0][BlockWordsW-1:0] first_rem;
  length_t first_total;
  logic first_ends;
  take_t [SpillFields-1:0] first_take;
  slot_t [SpillFields-1:0] first_pos;
  take_t first_fill;
  take_t first_end_fill;

  assign first_has   = head_valid && (open_q || fill_q == '0 || head.part == held_part_q);
  assign first_fresh = first_has && !open_q && fill_q == '0;
  assign first_tail  = first_fresh && head.start != '0;
  assign first_base  = first_fresh ? head.start : fill_q;
  assign first_total = open_q ? rem_total_q : head.length;

  for (genvar f = 0; f < SpillFields; f++) begin : g_first_rem
    assign first_rem[f] = open_q ? rem_q[f] : head.words[f];
  end

  // The group ends in this beat when all its words fit and are there
  always_comb begin
    first_end_fill = TakeW'(first_base) + TakeW'(first_total);
    first_ends = first_has && first_total <= length_t'(Banks) - length_t'(first_base);
    for (int f = 0; f < SpillFields; f++) begin
      if (qcount_t'(first_rem[f]) > free_q[f]) first_ends = 1'b0;
    end
  end

  always_comb begin
    take_t slots;
    logic  blocked;
    slots = TakeW'(Banks) - TakeW'(first_base);
    first_fill = TakeW'(first_base);
    if (first_has && !open_q) begin
      slots = slots - TakeW'(1);
      first_fill = first_fill + TakeW'(1);
    end
    blocked = !first_has;
    for (int f = 0; f < SpillFields; f++) begin
      first_pos[f]  = slot_t'(first_fill);
      first_take[f] = blocked ? '0 : min3(first_rem[f], free_q[f], slots);
      if (BlockWordsW'(first_take[f]) != first_rem[f]) blocked = 1'b1;
      slots = slots - first_take[f];
      first_fill = first_fill + first_take[f];
    end
  end

  // ---------------------------------------------------------------------------
  // Planner, second part: the next group after an end inside the beat
  // ---------------------------------------------------------------------------

  // The next group continues the beat register when it has the same
  // partition, or starts a second beat with its own tail. It never reads a
  // field the ending group still takes from, and it never reads a second
  // tail in a cycle.
  group_t next;
  logic next_valid;
  logic [PartDigitW-1:0] first_part;
  logic next_try;
  logic next_same;
  logic next_go;
  logic next_tail;
  slot_t next_base;
  logic next_ends;
  take_t [SpillFields-1:0] next_take;
  slot_t [SpillFields-1:0] next_pos;
  take_t next_fill;

  assign next = first_has ? second : head;
  assign next_valid = first_has ? second_valid : head_valid;
  assign first_part = first_has ? head.part : held_part_q;
  assign next_try = first_has ? (first_ends && first_end_fill != TakeW'(Banks)) : fill_q != '0;
  assign next_same = first_has && next.part == first_part;
  assign next_go = next_try && next_valid && (next_same || !first_tail);
  assign next_tail = next_go && !next_same && next.start != '0;
  assign next_base = next_same ? slot_t'(first_end_fill) : next.start;

  always_comb begin
    take_t slots;
    logic  blocked;
    slots = TakeW'(Banks) - TakeW'(next_base) - TakeW'(1);
    next_fill = TakeW'(next_base) + TakeW'(1);
    blocked = 1'b0;
    for (int f = 0; f < SpillFields; f++) begin
      next_pos[f] = slot_t'(next_fill);
      if (first_has && first_rem[f] != '0) blocked = blocked || next.words[f] != '0;
      next_take[f] = blocked ? '0 : min3(next.words[f], free_q[f], slots);
      if (BlockWordsW'(next_take[f]) != next.words[f]) blocked = 1'b1;
      slots = slots - next_take[f];
      next_fill = next_fill + next_take[f];
    end
    next_ends = !blocked;
  end

  // ---------------------------------------------------------------------------
  // Planner outcome
  // ---------------------------------------------------------------------------

  logic second_busy;
  logic drain_ok;
  logic drain_held;
  logic drain_tail;
  logic drained_q;
  logic pick_valid_q;
  logic [PartDigitW-1:0] pick_part_q;
  logic first_act;
  emit_e emit;
  logic emit_last;
  keep_e keep;
  logic tail_store;
  logic tail_re;
  logic [PartDigitW-1:0] tail_raddr;
  logic tail_we;
  tail_words_t tail_wdata;

  assign drain_ok = upstream_idle_i && !info_valid_i && !head_valid && !open_q && !second_busy &&
                    !drained_q;
  assign drain_held = drain_ok && fill_q != '0;
  assign drain_tail = drain_ok && fill_q == '0 && pick_valid_q;
  assign drain_clear = plan_fire && (drain_held || drain_tail);
  assign drain_clear_part = drain_held ? held_part_q : pick_part_q;

  assign first_act = first_has && (!open_q || first_fill != TakeW'(first_base));
  assign plan_fire = (!second_busy || second_adv) && (first_act || next_go || drain_held ||
                                                     drain_tail);
  assign tail_store = next_go && !next_same;

  always_comb begin
    plan_take = '0;
    for (int f = 0; f < SpillFields; f++) begin
      plan_take[f] = first_take[f] | (next_go ? next_take[f] : '0);
    end
  end

  always_comb begin
    emit = EmitNone;
    emit_last = 1'b1;
    keep = KeepNone;
    if (drain_held) begin
      emit = EmitHeld;
    end else if (drain_tail) begin
      emit = EmitTail;
    end else if (first_has && first_fill == TakeW'(Banks)) begin
      emit = EmitFirst;
      emit_last = first_ends;
    end else if (next_go && next_fill == TakeW'(Banks)) begin
      emit = next_same ? EmitFirst : EmitSecond;
      emit_last = next_ends;
    end else if (next_go) begin
      keep = next_same ? KeepFirst : KeepSecond;
    end else if (first_has) begin
      keep = KeepFirst;
    end
  end

  // Group pops, the open group and the fill of the beat register
  always_comb begin
    group_pop = '0;
    if (plan_fire && first_has && first_ends) group_pop = group_pop + 2'd1;
    if (plan_fire && next_go && next_ends) group_pop = group_pop + 2'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      rem_q       <= '0;
      rem_total_q <= '0;
      fill_q      <= '0;
      held_part_q <= '0;
    end else if (flush_i) begin
      open_q      <= 1'b0;
      rem_q       <= '0;
      rem_total_q <= '0;
      fill_q      <= '0;
      held_part_q <= '0;
    end else if (plan_fire) begin
      if (next_go) begin
        open_q      <= !next_ends;
        rem_total_q <= next.length - length_t'(next_fill) + length_t'(next_base);
        for (int f = 0; f < SpillFields; f++)
        rem_q[f] <= next.words[f] - BlockWordsW'(next_take[f]);
      end else if (first_has) begin
        open_q      <= !first_ends;
        rem_total_q <= first_total - length_t'(first_fill) + length_t'(first_base);
        for (int f = 0; f < SpillFields; f++) begin
          rem_q[f] <= first_rem[f] - BlockWordsW'(first_take[f]);
        end
      end
      unique case (keep)
        KeepFirst: fill_q <= slot_t'(next_go ? next_fill : first_fill);
        KeepSecond: fill_q <= slot_t'(next_fill);
        default: fill_q <= '0;
      endcase
      if (next_go) held_part_q <= next.part;
      else if (first_has) held_part_q <= head.part;
    end
  end

  // The next tail to drain, picked from the lengths of the cycle before, so
  // drains leave every second cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q    <= 1'b0;
      pick_valid_q <= 1'b0;
      pick_part_q  <= '0;
    end else if (flush_i) begin
      drained_q    <= 1'b0;
      pick_valid_q <= 1'b0;
      pick_part_q  <= '0;
    end else begin
      drained_q    <= drain_clear;
      pick_valid_q <= 1'b0;
      pick_part_q  <= '0;
      for (int p = Partitions - 1; p >= 0; p--) begin
        if (tail_len_q[p] != '0) begin
          pick_valid_q <= 1'b1;
          pick_part_q  <= PartDigitW'(p);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Second stage: words read, placed and ORed into the beats
  // ---------------------------------------------------------------------------

  logic second_valid_q;
  qptr_t [SpillFields-1:0] g_read_q;
  slot_t [SpillFields-1:0] g_pos_q;
  logic [SpillFields-1:0] g_to_second_q;
  logic g_hdr_first_q;
  slot_t g_hdr_first_pos_q;
  logic [63:0] g_hdr_first_word_q;
  logic g_hdr_next_q;
  logic g_hdr_next_second_q;
  slot_t g_hdr_next_pos_q;
  logic [63:0] g_hdr_next_word_q;
  logic g_use_held_q;
  logic g_tail_q;
  logic g_tail_second_q;
  slot_t g_tail_len_q;
  emit_e g_emit_q;
  logic g_last_q;
  keep_e g_keep_q;
  logic g_store_q;
  logic [PartDigitW-1:0] g_first_part_q;
  logic [PartDigitW-1:0] g_next_part_q;
  logic g_tail_re_q;
  logic [PartDigitW-1:0] g_tail_raddr_q;

  logic out_valid_q;
  logic out_free;
  logic second_emits;

  assign second_busy = second_valid_q;
  assign out_free = !out_valid_q || out_ready_i;
  assign second_emits = g_emit_q != EmitNone;
  assign second_adv = second_valid_q && (!second_emits || out_free);

  assign tail_re = plan_fire ? (first_tail || next_tail || drain_tail) :
                   (second_valid_q && !second_adv && g_tail_re_q);
  assign tail_raddr = !plan_fire ? g_tail_raddr_q :
                      (drain_tail ? pick_part_q : (first_tail ? head.part : next.part));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_valid_q <= 1'b0;
    end else if (flush_i) begin
      second_valid_q <= 1'b0;
    end else if (!second_busy || second_adv) begin
      second_valid_q <= plan_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (plan_fire) begin
      g_take_q <= plan_take;
      g_read_q <= read_q;
      for (int f = 0; f < SpillFields; f++) begin
        g_to_second_q[f] <= first_take[f] == '0 && next_go && !next_same;
        g_pos_q[f]       <= first_take[f] != '0 ? first_pos[f] : next_pos[f];
      end
      g_hdr_first_q <= first_has && !open_q;
      g_hdr_first_pos_q <= first_base;
      g_hdr_first_word_q <= head.hdr;
      g_hdr_next_q <= next_go;
      g_hdr_next_second_q <= !next_same;
      g_hdr_next_pos_q <= next_base;
      g_hdr_next_word_q <= next.hdr;
      g_use_held_q <= !first_fresh && !drain_tail;
      g_tail_q <= first_tail || next_tail || drain_tail;
      g_tail_second_q <= next_tail;
      g_tail_len_q        <= drain_held ? fill_q : drain_tail ? tail_len_q[pick_part_q] :
                             (first_tail ? head.start : next.start);
      g_emit_q <= emit;
      g_last_q <= emit_last;
      g_keep_q <= keep;
      g_store_q <= tail_store;
      g_first_part_q <= drain_tail ? pick_part_q : first_part;
      g_next_part_q <= next.part;
      g_tail_re_q <= tail_re;
      g_tail_raddr_q <= tail_raddr;
    end
  end

  // Held tails, with the forward of a tail written in the cycle it is read
  tail_words_t tail_rdata;
  logic forward_q;
  tail_words_t forward_words_q;
  tail_words_t tail_words;

  qae_ram_1r1w #(
      .Width($bits(tail_words_t)),
      .Depth(Partitions)
  ) u_tail_ram (
      .clk_i  (clk_i),
      .re_i   (tail_re),
      .raddr_i(tail_raddr),
      .rdata_o(tail_rdata),
      .we_i   (tail_we),
      .waddr_i(g_first_part_q),
      .wdata_i(tail_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else if (flush_i) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= tail_re && tail_we && tail_raddr == g_first_part_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // Every written tail is kept, and only a flagged forward reads it, which
    // keeps the planner off the load enable of these 448 flops
    if (tail_we) forward_words_q <= tail_wdata;
  end

  always_comb begin
    tail_words = forward_q ? forward_words_q : tail_rdata;
    for (int i = 0; i < TailWords; i++) begin
      if (slot_t'(i) >= g_tail_len_q) tail_words[i] = '0;
    end
  end

  // Beat assembly
  beat_words_t held_words_q;
  beat_words_t first_words;
  beat_words_t next_words;

  always_comb begin
    first_words = g_use_held_q ? held_words_q : '0;
    next_words  = '0;
    if (g_tail_q) begin
      for (int i = 0; i < TailWords; i++) begin
        if (g_tail_second_q) next_words[i] = tail_words[i];
        else first_words[i] = first_words[i] | tail_words[i];
      end
    end
    if (g_hdr_first_q)
      first_words[g_hdr_first_pos_q] = first_words[g_hdr_first_pos_q] | g_hdr_first_word_q;
    if (g_hdr_next_q) begin
      if (g_hdr_next_second_q) next_words[g_hdr_next_pos_q] = g_hdr_next_word_q;
      else first_words[g_hdr_next_pos_q] = first_words[g_hdr_next_pos_q] | g_hdr_next_word_q;
    end
    for (int f = 0; f < SpillFields; f++) begin
      beat_words_t window;
      beat_words_t placed;
      logic [Banks-1:0] mask;
      slot_t offset;
      offset = slot_t'(g_read_q[f]);
      for (int b = 0; b < Banks; b++) begin
        logic [RowW-1:0] row;
        row = bank_row(g_read_q[f], slot_t'(b));
        window[b] = bank_q[f][b][row];
      end
      placed = rotate(window, offset - g_pos_q[f]);
      mask   = span(g_pos_q[f], g_take_q[f]);
      for (int i = 0; i < Banks; i++) begin
        if (mask[i]) begin
          if (g_to_second_q[f]) next_words[i] = next_words[i] | placed[i];
          else first_words[i] = first_words[i] | placed[i];
        end
      end
    end
  end

  assign tail_we = second_adv && g_store_q;
  assign tail_wdata = tail_words_t'(first_words);

  always_ff @(posedge clk_i) begin
    if (second_adv) begin
      unique case (g_keep_q)
        KeepFirst: held_words_q <= first_words;
        KeepSecond: held_words_q <= next_words;
        default: held_words_q <= '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  spill_out_beat_t out_q;
  spill_out_beat_t out_d;

  always_comb begin
    out_d = '0;
    out_d.last = g_last_q;
    out_d.count = SpillCountW'(SpillWords);
    unique case (g_emit_q)
      EmitFirst: begin
        out_d.word = first_words;
        out_d.part = g_first_part_q;
      end
      EmitSecond: begin
        out_d.word = next_words;
        out_d.part = g_next_part_q;
      end
      EmitHeld: begin
        out_d.word  = held_words_q;
        out_d.part  = g_first_part_q;
        out_d.count = SpillCountW'(g_tail_len_q);
      end
      default: begin
        out_d.word  = beat_words_t'(tail_words);
        out_d.part  = g_first_part_q;
        out_d.count = SpillCountW'(g_tail_len_q);
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (second_adv && second_emits) begin
      out_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (second_adv && second_emits) out_q <= out_d;
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign idle_o = !head_valid && !open_q && fill_q == '0 && !second_valid_q && !out_valid_q &&
                  held_q == '0 && tail_len_q == '0;

  // Assertions
`ifndef SYNTHESIS
  slot_t g_held_fill_q;
  logic [Banks-1:0] claim_first;
  logic [Banks-1:0] claim_next;
  logic overlap;

  always_ff @(posedge clk_i) begin
    if (plan_fire) g_held_fill_q <= fill_q;
  end

  // No two sources place a word at one position of a beat
  always_comb begin
    logic [Banks-1:0] mask;
    overlap = 1'b0;
    claim_first = g_use_held_q ? span('0, take_t'(g_held_fill_q)) : '0;
    claim_next = '0;
    if (g_tail_q) begin
      mask = span('0, take_t'(g_tail_len_q));
      if (g_tail_second_q) claim_next = mask;
      else begin
        overlap = (claim_first & mask) != '0;
        claim_first = claim_first | mask;
      end
    end
    if (g_hdr_first_q) begin
      mask = span(g_hdr_first_pos_q, take_t'(1));
      overlap = overlap || (claim_first & mask) != '0;
      claim_first = claim_first | mask;
    end
    if (g_hdr_next_q) begin
      mask = span(g_hdr_next_pos_q, take_t'(1));
      if (g_hdr_next_second_q) begin
        overlap = overlap || (claim_next & mask) != '0;
        claim_next = claim_next | mask;
      end else begin
        overlap = overlap || (claim_first & mask) != '0;
        claim_first = claim_first | mask;
      end
    end
    for (int f = 0; f < SpillFields; f++) begin
      mask = span(g_pos_q[f], g_take_q[f]);
      if (TakeW'(g_pos_q[f]) + g_take_q[f] > TakeW'(Banks)) overlap = 1'b1;
      if (g_to_second_q[f]) begin
        overlap = overlap || (claim_next & mask) != '0;
        claim_next = claim_next | mask;
      end else begin
        overlap = overlap || (claim_first & mask) != '0;
        claim_first = claim_first | mask;
      end
    end
  end

  `QAE_ASSERT(PlacementsApart,
              (second_valid_q && g_emit_q != EmitHeld && g_emit_q != EmitTail) |-> !overlap)
`endif

  `QAE_ASSERT_KNOWN(OutReadyKnown, out_ready_i)
  `QAE_ASSERT_HANDSHAKE(OutBeat, out_valid_o, out_ready_i, out_o, clk_i, (rst_ni && !flush_i))
  `QAE_ASSERT(OutCount,
              out_valid_o |-> (out_o.count != '0 && out_o.count <= SpillCountW'(SpillWords)))
  `QAE_ASSERT(GroupRoom, info_valid_i |-> group_count_q < InfoCountW'(InfoDepth))
  `QAE_ASSERT(OneTailRead, plan_fire |-> $onehot0({first_tail, next_tail, drain_tail}))
  `QAE_ASSERT(HeldFillMatches, (first_has && !open_q && fill_q != '0) |-> head.start == fill_q)
  `QAE_ASSERT(NextStartMatches, (next_go && next_same) |-> next.start == next_base)
  `QAE_ASSERT(DrainLengthKnown, (plan_fire && drain_held) |-> tail_len_q[held_part_q] == fill_q)
  `QAE_ASSERT(DrainWhenQuiet, (plan_fire && (drain_held || drain_tail)) |-> !info_valid_i)
  `QAE_ASSERT(OneUserPerField, plan_fire |-> (first_take & (next_go ? next_take : '0)) == '0)
  `QAE_ASSERT(BeatFillBound, first_fill <= TakeW'(Banks) && next_fill <= TakeW'(Banks))
  for (genvar f = 0; f < SpillFields; f++) begin : g_queue_checks
    `QAE_ASSERT(QueueBound, held_q[f] <= qcount_t'(QueueDepth))
    `QAE_ASSERT(QueueNoOverrun, held_q[f] + qcount_t'(push_count_i[f]) <= qcount_t'(QueueDepth))
    `QAE_ASSERT(PlannedHeld, free_q[f] <= held_q[f])
  end
  `QAE_COVER(SameBeatNextGroup, plan_fire && next_go && next_same)
  `QAE_COVER(
      ExactEndBeforeSwitch,
      plan_fire && emit == EmitFirst && first_ends && second_valid && second.part != head.part)
  `QAE_COVER(FlushBetweenPlanAndPlace, flush_i && second_valid_q)
  `QAE_COVER(PlaceWaitsForOutput, second_valid_q && !second_adv)
  `QAE_COVER(SwitchSendsSecond, plan_fire && emit == EmitSecond)
  `QAE_COVER(SwitchKeepsSecond, plan_fire && next_go && keep == KeepSecond)
  `QAE_COVER(TailDrained, plan_fire && drain_tail)
  `QAE_COVER(HeldDrained, plan_fire && drain_held)
  `QAE_COVER(TailForwarded, forward_q)
  `QAE_COVER(NextBlockedByField, plan_fire && next_try && next_valid && !next_ends)

endmodule
