`include "qae_assert.svh"

// One merge level of the run generator. Sequences arrive as words and go to
// sides A and B in turn, except that a sequence ending a run goes to A alone.
// Both sides share one buffer of pages, so a level holds about one sequence
// however unevenly the merge draws on its inputs. Once A holds a whole
// sequence, a two-record merge node merges it with B while B streams in, and a
// packer turns the picks back into words. The node stays open across pairs,
// so the next pair fills its windows while the current one finishes.
module qae_rungen_level
  import qae_pkg::*;
  import qae_merge_pkg::merge_link_t;
  import qae_merge_pkg::merge_cand_t;
  import qae_merge_pkg::SpaceW;
  import qae_rungen_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clear_i,
    input  logic      bypass_i,
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  run_word_t in_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output run_word_t out_o
);

  localparam int unsigned PageWords = Depth < MaxPageWords ? Depth : MaxPageWords;
  localparam int unsigned Pages = Depth / PageWords + SparePages;
  localparam int unsigned PageW = $clog2(Pages);
  localparam int unsigned OffW = $clog2(PageWords);
  localparam int unsigned CountW = $clog2(Pages * PageWords + 1);
  localparam int unsigned RecW = RunWordW + 1;
  localparam int unsigned SideA = 0;
  localparam int unsigned SideB = 1;
  // Pairs open at once, each with its own context: the current and the next
  localparam int unsigned Pairs = 2;

  // ---------------------------------------------------------------------------
  // Pages
  // ---------------------------------------------------------------------------

  logic [Pages-1:0] free_q;
  logic [PageW-1:0] free_page;
  logic [1:0] page_push;
  logic [1:0] page_pop;
  logic [1:0] page_valid;
  logic [1:0][PageW-1:0] page_head;
  logic [1:0] page_list_ready;

  always_comb begin
    free_page = '0;
    for (int p = Pages - 1; p >= 0; p--) begin
      if (free_q[p]) begin
        free_page = PageW'(p);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer writes
  // ---------------------------------------------------------------------------

  logic target_q;
  logic [RunWordW-1:0] seq_words_q;
  logic [PageW-1:0] write_page_q;
  logic [OffW-1:0] write_off_q;
  logic [1:0][CountW-1:0] count_q;
  logic new_page;
  logic [PageW-1:0] write_page;
  logic take;
  logic [1:0] read;
  logic buffer_room;
  logic [1:0][1:0] written;

  logic [1:0] desc_push;
  logic [1:0] desc_ready;
  logic [1:0] desc_valid;
  logic [1:0] desc_pop;
  seq_desc_t desc_in;
  seq_desc_t desc[2];

  // Every sequence starts a page of its own
  assign new_page = write_off_q == '0;
  assign write_page = new_page ? free_page : write_page_q;

  // A level above the run size passes words straight through
  // A word that completes a row needs room in the buffer's write queue
  assign in_ready_o = bypass_i ? out_ready_i : (!new_page || free_q != '0) &&
      desc_ready[target_q] && (buffer_room || !(write_off_q[0] || in_i.last));
  assign take = !bypass_i && in_valid_i && in_ready_o;

  always_comb begin
    desc_push = '0;
    desc_push[target_q] = take && in_i.last;
    page_push = '0;
    page_push[target_q] = take && new_page;
  end

  assign desc_in = '{
          words: seq_words_q + RunWordW'(1),
          odd: !in_i.second,
          run_end: in_i.run_end,
          job_end: in_i.job_end
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q    <= 1'(SideA);
      seq_words_q <= '0;
      write_off_q <= '0;
    end else if (clear_i) begin
      target_q    <= 1'(SideA);
      seq_words_q <= '0;
      write_off_q <= '0;
    end else if (take) begin
      seq_words_q <= in_i.last ? '0 : seq_words_q + RunWordW'(1);
      write_off_q <= (in_i.last || write_off_q == OffW'(PageWords - 1)) ? '0 : write_off_q + OffW'(1);
      if (in_i.last) begin
        target_q <= (target_q == 1'(SideA) && !in_i.run_end) ? 1'(SideB) : 1'(SideA);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && new_page) begin
      write_page_q <= free_page;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer and the lists of each side
  // ---------------------------------------------------------------------------

  logic read_side;
  logic [2*$bits(sort_rec_t)-1:0] rdata;
  logic [1:0][OffW-1:0] read_off_q;
  logic written_q;
  logic write_side_q;
  logic write_last_q;
  logic [PageW+OffW-1:0] write_addr_q;
  logic [2*$bits(sort_rec_t)-1:0] write_data_q;

  // The buffer takes its writes from registers a cycle after the take,
  // because the lowest free page comes from a search of the map in the take
  // cycle. The side counts follow the rows as they reach the RAM, so a word
  // is never read before it is in the buffer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else if (clear_i) begin
      written_q <= 1'b0;
    end else begin
      written_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      write_side_q <= target_q;
      write_last_q <= in_i.last;
      write_addr_q <= {write_page, write_off_q};
      write_data_q <= in_i.rec;
    end
  end

  qae_rungen_buffer #(
      .Words(Pages * PageWords)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .write_i     (written_q),
      .write_side_i(write_side_q),
      .write_last_i(write_last_q),
      .write_addr_i(write_addr_q),
      .write_data_i(write_data_q),
      .room_o      (buffer_room),
      .written_o   (written),
      .read_i      (read != '0),
      .read_side_i (read_side),
      .read_addr_i ({page_head[read_side], read_off_q[read_side]}),
      .rdata_o     (rdata)
  );

  for (genvar s = 0; s < 2; s++) begin : g_side
    qae_fifo #(
        .T    (logic [PageW-1:0]),
        .Depth(Pages)
    ) u_pages (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (page_push[s]),
        .in_ready_o (page_list_ready[s]),
        .in_data_i  (free_page),
        .out_valid_o(page_valid[s]),
        .out_ready_i(page_pop[s]),
        .out_data_o (page_head[s]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    qae_fifo #(
        .T    (seq_desc_t),
        .Depth(4)
    ) u_desc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (desc_push[s]),
        .in_ready_o (desc_ready[s]),
        .in_data_i  (desc_in),
        .out_valid_o(desc_valid[s]),
        .out_ready_i(desc_pop[s]),
        .out_data_o (desc[s]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[s] <= '0;
      end else if (clear_i) begin
        count_q[s] <= '0;
      end else begin
        count_q[s] <= count_q[s] + CountW'(written[s]) - CountW'(read[s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else if (clear_i) begin
      free_q <= '1;
    end else begin
      for (int unsigned p = 0; p < Pages; p++) begin
        if (take && new_page && free_page == PageW'(p)) begin
          free_q[p] <= 1'b0;
        end
        for (int unsigned s = 0; s < 2; s++) begin
          if (page_pop[s] && page_head[s] == PageW'(p)) begin
            free_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pairs: started in turn once A holds a whole sequence, at most two open
  // ---------------------------------------------------------------------------

  logic start_turn_q;
  logic out_turn_q;
  logic [Pairs-1:0] active_q;
  logic [Pairs-1:0] start;
  logic [Pairs-1:0] finish;
  logic [Pairs-1:0] run_end_q;
  logic [Pairs-1:0] job_end_q;
  logic [Pairs-1:0] b_known_q;
  logic [Pairs-1:0][RecW-1:0] left_q;
  logic [Pairs-1:0][RunWordW-1:0] a_words_q;
  logic [Pairs-1:0] a_odd_q;
  logic [Pairs-1:0][1:0] pair_picks;
  logic lone;
  logic lone_wait_q;
  logic lone_end;
  logic [1:0][RecW-1:0] desc_records;

  merge_link_t node_in[2];
  logic [SpaceW-1:0] node_space[2];
  logic [SpaceW-1:0] out_space;
  // The node never ends its stream, the pair end is counted
  /* verilator lint_off UNUSEDSIGNAL */
  merge_link_t picked;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lone = desc[SideA].run_end;
  assign desc_pop[SideA] = start != '0;

  for (genvar s = 0; s < 2; s++) begin : g_records
    assign desc_records[s] = {desc[s].words, 1'b0} - RecW'(desc[s].odd);
  end

  // Picks of each pair, told apart by the parity the node carries along
  always_comb begin
    pair_picks = '0;
    for (int unsigned j = 0; j < 2; j++) begin
      if (2'(j) < picked.count) begin
        pair_picks[picked.cand[j].run[0]] = pair_picks[picked.cand[j].run[0]] + 2'd1;
      end
    end
  end

  // The pair ends with the pick of its last record, counted from the lengths
  // of A and B, and a pick of the next pair may follow in the same cycle
  always_comb begin
    start = '0;
    start[start_turn_q] = !active_q[start_turn_q] && desc_valid[SideA];
    finish = '0;
    finish[out_turn_q] = active_q[out_turn_q] && b_known_q[out_turn_q] &&
        pair_picks[out_turn_q] != '0 && left_q[out_turn_q] == RecW'(pair_picks[out_turn_q]);
  end

  // ---------------------------------------------------------------------------
  // Reader: one word per cycle from either side, for the pair that owns it,
  // only into room the node has left after the word arriving in this cycle.
  // The node whose output is due goes first.
  // ---------------------------------------------------------------------------

  logic [1:0] owner_push;
  logic [1:0] owner_valid;
  logic [1:0] owner;
  logic [1:0][RunWordW-1:0] words_read_q;
  logic [1:0] is_last;
  logic [1:0] odd;
  logic [1:0] ready_side;
  logic [1:0] first_side;
  logic [1:0] pick_side;
  logic [1:0][SpaceW-1:0] room;
  logic arrive_q;
  logic arrive_side_q;
  logic arrive_pair_q;
  logic arrive_last_q;
  logic arrive_second_q;

  assign owner_push[SideA] = start != '0;
  assign owner_push[SideB] = start != '0 && !lone;

  for (genvar s = 0; s < 2; s++) begin : g_reader
    logic [RunWordW-1:0] words;
    logic [  SpaceW-1:0] arriving;

    qae_fifo #(
        .T    (logic),
        .Depth(Pairs)
    ) u_owner (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (owner_push[s]),
        /* verilator lint_off PINCONNECTEMPTY */
        .in_ready_o (),
        /* verilator lint_on PINCONNECTEMPTY */
        .in_data_i  (start_turn_q),
        .out_valid_o(owner_valid[s]),
        .out_ready_i(read[s] && is_last[s]),
        .out_data_o (owner[s]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    if (s == SideA) begin : g_side_a
      assign words = a_words_q[owner[s]];
      assign odd[s] = a_odd_q[owner[s]];
      assign is_last[s] = words_read_q[s] + RunWordW'(1) == words;
    end else begin : g_side_b
      assign words = desc[s].words;
      assign odd[s] = desc[s].odd;
      assign is_last[s] = desc_valid[s] && words_read_q[s] + RunWordW'(1) == words;
      assign desc_pop[s] = read[s] && is_last[s];
    end

    assign arriving = (arrive_q && arrive_side_q == 1'(s)) ?
        (arrive_second_q ? SpaceW'(2) : SpaceW'(1)) : '0;
    assign room[s] = node_space[s] - arriving;
    assign ready_side[s] = owner_valid[s] && count_q[s] != '0 && room[s] >= SpaceW'(2);
    assign first_side[s] = ready_side[s] && owner[s] == out_turn_q;

    assign page_pop[s] = read[s] && (is_last[s] || read_off_q[s] == OffW'(PageWords - 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        words_read_q[s] <= '0;
        read_off_q[s]   <= '0;
      end else if (clear_i) begin
        words_read_q[s] <= '0;
        read_off_q[s]   <= '0;
      end else if (read[s]) begin
        words_read_q[s] <= is_last[s] ? '0 : words_read_q[s] + RunWordW'(1);
        read_off_q[s]   <= page_pop[s] ? '0 : read_off_q[s] + OffW'(1);
      end
    end
  end

  // Of two candidates, the side with more room in its node
  assign pick_side = first_side != '0 ? first_side : ready_side;
  assign read_side = pick_side == 2'b11 ? room[SideB] > room[SideA] : pick_side[SideB];

  always_comb begin
    read = '0;
    read[read_side] = pick_side != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q <= 1'b0;
    end else if (clear_i) begin
      arrive_q <= 1'b0;
    end else begin
      arrive_q <= read != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read != '0) begin
      arrive_side_q   <= read_side;
      arrive_pair_q   <= owner[read_side];
      arrive_last_q   <= is_last[read_side];
      arrive_second_q <= !(is_last[read_side] && odd[read_side]);
    end
  end

  // ---------------------------------------------------------------------------
  // Merge node, open across pairs
  // ---------------------------------------------------------------------------

  sort_rec_t   [1:0] read_rec;
  merge_cand_t [1:0] read_cand;

  assign read_rec = rdata;

  // The reserved word of a sort record is always zero here, so it stays out of
  // the node. The run tag carries the parity of the record's pair.
  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      read_cand[i].key     = read_rec[i].key_bytes;
      read_cand[i].row_id  = read_rec[i].row_id;
      read_cand[i].payload = read_rec[i].payload;
      read_cand[i].run     = qae_merge_pkg::RunTagW'(arrive_pair_q);
    end
  end

  // A lone pair's B is empty. Its end goes to the node once every earlier B
  // word has arrived, because the node counts the ends of each side in order.
  assign lone_end = lone_wait_q && !owner_valid[SideB] && !(arrive_q && arrive_side_q == 1'(SideB));

  for (genvar s = 0; s < 2; s++) begin : g_in
    always_comb begin
      node_in[s].cand  = read_cand;
      node_in[s].count = '0;
      node_in[s].last  = 1'b0;
      if (arrive_q && arrive_side_q == 1'(s)) begin
        node_in[s].count = arrive_second_q ? 2'd2 : 2'd1;
        node_in[s].last  = arrive_last_q;
      end
      if (s == SideB && lone_end) begin
        node_in[s].last = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lone_wait_q <= 1'b0;
    end else if (clear_i) begin
      lone_wait_q <= 1'b0;
    end else begin
      lone_wait_q <= (lone_wait_q && !lone_end) || (start != '0 && lone);
    end
  end

  // A level's reader feeds one side per cycle, and its word arrives two
  // cycles after the choice, so the node keeps eight records of room per
  // side beyond the look-ahead, where the merge tree's nodes keep four.
  // With four the look-ahead ran short whenever the draw swung from one
  // input to the other.
  qae_merge_node #(
      .Picks       (2),
      .Room        (4),
      .CompareRow  (1'b1),
      .CarryPayload(1'b1),
      .TagBits     (1),
      .Stream      (1'b1)
  ) u_node (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_i       (node_in),
      .space_o    (node_space),
      .out_o      (picked),
      .out_space_i(out_space)
  );

  for (genvar u = 0; u < Pairs; u++) begin : g_pair
    logic b_done;
    assign b_done = desc_pop[SideB] && owner[SideB] == 1'(u);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[u]  <= 1'b0;
        run_end_q[u] <= 1'b0;
        job_end_q[u] <= 1'b0;
        b_known_q[u] <= 1'b0;
      end else if (clear_i) begin
        active_q[u]  <= 1'b0;
        run_end_q[u] <= 1'b0;
        job_end_q[u] <= 1'b0;
        b_known_q[u] <= 1'b0;
      end else begin
        if (start[u]) begin
          active_q[u]  <= 1'b1;
          run_end_q[u] <= desc[SideA].run_end;
          job_end_q[u] <= desc[SideA].job_end;
          b_known_q[u] <= lone;
        end else if (finish[u]) begin
          active_q[u] <= 1'b0;
        end
        if (b_done) begin
          run_end_q[u] <= desc[SideB].run_end;
          job_end_q[u] <= desc[SideB].job_end;
          b_known_q[u] <= 1'b1;
        end
      end
    end

    // Records left to pick. B is added once its length is known, and the
    // count may wrap below zero before that, which the add undoes.
    always_ff @(posedge clk_i) begin
      left_q[u] <= (start[u] ? desc_records[SideA] : left_q[u]) +
          (b_done ? desc_records[SideB] : '0) - RecW'(pair_picks[u]);
    end

    always_ff @(posedge clk_i) begin
      if (start[u]) begin
        a_words_q[u] <= desc[SideA].words;
        a_odd_q[u]   <= desc[SideA].odd;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_turn_q <= 1'b0;
      out_turn_q   <= 1'b0;
    end else if (clear_i) begin
      start_turn_q <= 1'b0;
      out_turn_q   <= 1'b0;
    end else begin
      if (start != '0) begin
        start_turn_q <= !start_turn_q;
      end
      if (finish != '0) begin
        out_turn_q <= !out_turn_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packer: one record held back between words, words queued two deep
  // ---------------------------------------------------------------------------

  sort_rec_t hold_q;
  logic held_q;
  logic [1:0] have;
  logic push;
  logic queue_ready;
  logic queue_valid;
  logic pair_end;
  logic turn_known;
  logic [RecW-1:0] turn_left;
  logic next_single;
  logic [1:0] cur_have;
  logic [1:0] next_picks;
  run_word_t packed_word;
  run_word_t queued_word;

  sort_rec_t [1:0] picked_rec;

  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      picked_rec[i].key_bytes = picked.cand[i].key;
      picked_rec[i].row_id    = picked.cand[i].row_id;
      picked_rec[i].rsvd      = '0;
      picked_rec[i].payload   = picked.cand[i].payload;
    end
  end

  assign pair_end = finish != '0;
  assign have = 2'(held_q) + picked.count;
  assign cur_have = 2'(held_q) + pair_picks[out_turn_q];
  assign next_picks = pair_picks[!out_turn_q];
  assign push = pair_end || have >= 2'd2;
  assign turn_known = b_known_q[out_turn_q];
  assign turn_left = left_q[out_turn_q];
  assign next_single = active_q[!out_turn_q] && b_known_q[!out_turn_q] &&
      left_q[!out_turn_q] == RecW'(1);

  // A word per cycle at most: with a record held, a pair's last two records
  // are taken one at a time, and so are the end of a pair and a next pair of
  // a single record
  always_comb begin
    out_space = '0;
    if (queue_ready) begin
      out_space = (turn_known && ((held_q && turn_left == RecW'(2)) ||
                                  (turn_left == RecW'(1) && next_single))) ? SpaceW'(1) : SpaceW'(2);
    end else if (!held_q && !(turn_known && turn_left == RecW'(1))) begin
      out_space = SpaceW'(1);
    end
  end

  // A word never holds records of two pairs
  always_comb begin
    packed_word.rec[0]  = held_q ? hold_q : picked_rec[0];
    packed_word.rec[1]  = held_q ? picked_rec[0] : picked_rec[1];
    packed_word.second  = (pair_end ? cur_have : have) >= 2'd2;
    packed_word.last    = pair_end;
    packed_word.run_end = pair_end && run_end_q[out_turn_q];
    packed_word.job_end = pair_end && job_end_q[out_turn_q];
  end

  always_ff @(posedge clk_i) begin
    if (pair_end ? next_picks != '0 : have == 2'd3) begin
      hold_q <= picked_rec[1];
    end else if (!push && have == 2'd1 && !held_q) begin
      hold_q <= picked_rec[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (clear_i) begin
      held_q <= 1'b0;
    end else if (pair_end) begin
      held_q <= next_picks != '0;
    end else begin
      held_q <= have == 2'd3 || (!push && have == 2'd1);
    end
  end

  qae_fifo #(
      .T    (run_word_t),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (packed_word),
      .out_valid_o(queue_valid),
      .out_ready_i(out_ready_i && !bypass_i),
      .out_data_o (queued_word),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign out_valid_o = bypass_i ? in_valid_i : queue_valid;
  assign out_o = bypass_i ? in_i : queued_word;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(OutHeld, (out_valid_o && !out_ready_i && !clear_i) |=> (out_valid_o && $stable(out_o)
                       ))
  `QAE_ASSERT(PushFits, push |-> queue_ready)
  `QAE_ASSERT(
      PickWithinPair,
      (pair_picks[out_turn_q] != '0 && turn_known) |-> turn_left >= RecW'(pair_picks[out_turn_q]))
  `QAE_ASSERT(NextAfterEnd, next_picks != '0 |-> (pair_end && next_picks == 2'd1))
  `QAE_ASSERT(OneWordPerCycle, !(pair_end && cur_have == 2'd3))
  `QAE_ASSERT(NoNodeEnd, !picked.last)
  `QAE_ASSERT(PickOnlyWhenActive, picked.count != '0 |-> active_q[out_turn_q])
  `QAE_ASSERT(ReadHasOwner, read[SideB] |-> active_q[owner[SideB]])
  `QAE_ASSERT(ReadHasPage, read != '0 |-> page_valid[read_side])
  `QAE_ASSERT(PageListRoom, page_push != '0 |-> page_list_ready[target_q])
  `QAE_ASSERT(PageFree, (take && new_page) |-> free_q != '0)
  `QAE_ASSERT(OnlyLastWordSingle, (in_valid_i && !in_i.second) |-> in_i.last)
  `QAE_ASSERT(SequenceFits, take |-> 32'(seq_words_q) < Depth)
  `QAE_ASSERT(BypassIdle, bypass_i |-> (active_q == '0 && !held_q && !queue_valid))
  `QAE_COVER(LonePair, start != '0 && lone)
  `QAE_COVER(BothPairsOpen, active_q == '1)
  `QAE_COVER(PickAcrossPairs, pair_end && next_picks != '0)
  `QAE_COVER(PagesExhausted, free_q == '0)

endmodule
