`include "qae_assert.svh"

// One merge level of the run generator. Sequences arrive as words and go to
// buffers A and B in turn, except that a sequence ending a run goes to A
// alone. Once A holds a whole sequence, a two-record merge node merges it with
// the sequence streaming into B (or with an empty one), and a packer turns the
// picks back into words. Two nodes take pairs in turn, so one fills its windows
// and starts its comparisons while the other finishes.
module qae_rungen_level
  import qae_pkg::*;
  import qae_merge_pkg::merge_link_t;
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

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SideA = 0;
  localparam int unsigned SideB = 1;
  localparam int unsigned Nodes = 2;

  // ---------------------------------------------------------------------------
  // Buffer writes
  // ---------------------------------------------------------------------------

  logic target_q;
  logic [RunWordW-1:0] seq_words_q;
  logic [1:0][PtrW-1:0] write_ptr_q;
  logic [1:0][PtrW-1:0] read_ptr_q;
  logic [1:0][CountW-1:0] count_q;
  logic [1:0] write;
  logic [1:0] read;
  logic [1:0][2*$bits(sort_rec_t)-1:0] rdata;
  logic take;

  logic [1:0] desc_push;
  logic [1:0] desc_ready;
  logic [1:0] desc_valid;
  logic [1:0] desc_pop;
  seq_desc_t desc_in;
  seq_desc_t desc[2];

  // A level above the run size passes words straight through
  assign in_ready_o = bypass_i ? out_ready_i :
      count_q[target_q] < CountW'(Depth) && desc_ready[target_q];
  assign take = !bypass_i && in_valid_i && in_ready_o;

  always_comb begin
    write = '0;
    write[target_q] = take;
    desc_push = '0;
    desc_push[target_q] = take && in_i.last;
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
    end else if (clear_i) begin
      target_q    <= 1'(SideA);
      seq_words_q <= '0;
    end else if (take) begin
      seq_words_q <= in_i.last ? '0 : seq_words_q + RunWordW'(1);
      if (in_i.last) begin
        target_q <= (target_q == 1'(SideA) && !in_i.run_end) ? 1'(SideB) : 1'(SideA);
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_buffer
    qae_ram_1r1w #(
        .Width(2 * $bits(sort_rec_t)),
        .Depth(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (read[s]),
        .raddr_i(read_ptr_q[s]),
        .rdata_o(rdata[s]),
        .we_i   (write[s]),
        .waddr_i(write_ptr_q[s]),
        .wdata_i(in_i.rec)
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
        write_ptr_q[s] <= '0;
        read_ptr_q[s]  <= '0;
        count_q[s]     <= '0;
      end else if (clear_i) begin
        write_ptr_q[s] <= '0;
        read_ptr_q[s]  <= '0;
        count_q[s]     <= '0;
      end else begin
        if (write[s]) begin
          write_ptr_q[s] <= (write_ptr_q[s] == PtrW'(Depth - 1)) ? '0 : write_ptr_q[s] + PtrW'(1);
        end
        if (read[s]) begin
          read_ptr_q[s] <= (read_ptr_q[s] == PtrW'(Depth - 1)) ? '0 : read_ptr_q[s] + PtrW'(1);
        end
        count_q[s] <= count_q[s] + CountW'(write[s]) - CountW'(read[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pairs: started on the nodes in turn once A holds a whole sequence
  // ---------------------------------------------------------------------------

  logic start_turn_q;
  logic out_turn_q;
  logic [Nodes-1:0] active_q;
  logic [Nodes-1:0] start;
  logic [Nodes-1:0] finish;
  logic [Nodes-1:0] lone_end_q;
  logic [Nodes-1:0] run_end_q;
  logic [Nodes-1:0] job_end_q;
  logic [Nodes-1:0][RunWordW-1:0] a_words_q;
  logic [Nodes-1:0] a_odd_q;
  logic lone;

  merge_link_t node_in[Nodes][2];
  logic [SpaceW-1:0] node_space[Nodes][2];
  merge_link_t node_out[Nodes];
  logic [SpaceW-1:0] out_space[Nodes];
  merge_link_t picked;

  assign picked = node_out[out_turn_q];

  assign lone = desc[SideA].run_end;
  assign desc_pop[SideA] = start != '0;

  always_comb begin
    start = '0;
    start[start_turn_q] = !active_q[start_turn_q] && desc_valid[SideA];
    finish = '0;
    finish[out_turn_q] = active_q[out_turn_q] && picked.last;
  end

  // ---------------------------------------------------------------------------
  // Readers: each side reads its sequences in order for the pair that owns
  // them, one word per cycle, only into room the node has left after the word
  // that arrives in this cycle
  // ---------------------------------------------------------------------------

  logic [1:0] owner_push;
  logic [1:0] owner_valid;
  logic [1:0] owner;
  logic [1:0][RunWordW-1:0] words_read_q;
  logic [1:0] is_last;
  logic [1:0] arrive_q;
  logic [1:0] arrive_node_q;
  logic [1:0] arrive_last_q;
  logic [1:0] arrive_second_q;

  assign owner_push[SideA] = start != '0;
  assign owner_push[SideB] = start != '0 && !lone;

  for (genvar s = 0; s < 2; s++) begin : g_reader
    logic [  SpaceW-1:0] arriving;
    logic [RunWordW-1:0] words;

    qae_fifo #(
        .T    (logic),
        .Depth(Nodes)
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

    assign arriving = (arrive_q[s] && arrive_node_q[s] == owner[s]) ?
        (arrive_second_q[s] ? SpaceW'(2) : SpaceW'(1)) : '0;

    if (s == SideA) begin : g_side_a
      assign words = a_words_q[owner[s]];
      assign is_last[s] = words_read_q[s] + RunWordW'(1) == words;
    end else begin : g_side_b
      assign words = desc[s].words;
      assign is_last[s] = desc_valid[s] && words_read_q[s] + RunWordW'(1) == words;
      assign desc_pop[s] = read[s] && is_last[s];
    end

    assign read[s] = owner_valid[s] && count_q[s] != '0 &&
        node_space[owner[s]][s] >= arriving + SpaceW'(2);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        words_read_q[s] <= '0;
        arrive_q[s]     <= 1'b0;
      end else if (clear_i) begin
        words_read_q[s] <= '0;
        arrive_q[s]     <= 1'b0;
      end else begin
        arrive_q[s] <= read[s];
        if (read[s]) begin
          words_read_q[s] <= is_last[s] ? '0 : words_read_q[s] + RunWordW'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (read[s]) begin
        arrive_node_q[s]   <= owner[s];
        arrive_last_q[s]   <= is_last[s];
        arrive_second_q[s] <= !(is_last[s] && (s == SideA ? a_odd_q[owner[s]] : desc[s].odd));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge nodes, each cleared when it starts a pair
  // ---------------------------------------------------------------------------

  for (genvar u = 0; u < Nodes; u++) begin : g_node
    for (genvar s = 0; s < 2; s++) begin : g_in
      always_comb begin
        node_in[u][s].rec   = rdata[s];
        node_in[u][s].count = '0;
        node_in[u][s].last  = 1'b0;
        if (arrive_q[s] && arrive_node_q[s] == 1'(u)) begin
          node_in[u][s].count = arrive_second_q[s] ? 2'd2 : 2'd1;
          node_in[u][s].last  = arrive_last_q[s];
        end
        if (s == SideB && lone_end_q[u]) begin
          node_in[u][s].last = 1'b1;
        end
      end
    end

    qae_merge_node #(
        .Picks(2)
    ) u_node (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i || start[u]),
        .in_i       (node_in[u]),
        .space_o    (node_space[u]),
        .out_o      (node_out[u]),
        .out_space_i(out_space[u])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[u]   <= 1'b0;
        lone_end_q[u] <= 1'b0;
        run_end_q[u]  <= 1'b0;
        job_end_q[u]  <= 1'b0;
      end else if (clear_i) begin
        active_q[u]   <= 1'b0;
        lone_end_q[u] <= 1'b0;
        run_end_q[u]  <= 1'b0;
        job_end_q[u]  <= 1'b0;
      end else begin
        lone_end_q[u] <= start[u] && lone;
        if (start[u]) begin
          active_q[u]  <= 1'b1;
          run_end_q[u] <= desc[SideA].run_end;
          job_end_q[u] <= desc[SideA].job_end;
        end else if (finish[u]) begin
          active_q[u] <= 1'b0;
        end
        if (desc_pop[SideB] && owner[SideB] == 1'(u)) begin
          run_end_q[u] <= desc[SideB].run_end;
          job_end_q[u] <= desc[SideB].job_end;
        end
      end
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
  // Packer: keeps one record back until the sequence end is known, so the
  // last word always carries last
  // ---------------------------------------------------------------------------

  sort_rec_t hold_q[3];
  logic [1:0] held_q;
  logic ending_q;
  logic out_run_end_q;
  logic out_job_end_q;
  logic pop;
  logic [1:0] popped;
  logic [1:0] left;
  logic packed_valid;
  run_word_t packed_word;
  sort_rec_t hold_d[3];
  assign packed_valid = held_q == 2'd3 || (ending_q && held_q != '0);
  assign pop = packed_valid && out_ready_i && !bypass_i;
  assign popped = !pop ? 2'd0 : (held_q == 2'd1) ? 2'd1 : 2'd2;
  assign left = held_q - popped;
  assign out_valid_o = bypass_i ? in_valid_i : packed_valid;
  assign out_o = bypass_i ? in_i : packed_word;

  // Only the node whose turn it is may send, and not while the previous
  // sequence drains
  always_comb begin
    for (int unsigned u = 0; u < Nodes; u++) begin
      out_space[u] = (u == 32'(out_turn_q) && !ending_q) ? SpaceW'(2'd3 - left) : '0;
    end
  end

  always_comb begin
    packed_word.rec[0]  = hold_q[0];
    packed_word.rec[1]  = hold_q[1];
    packed_word.second  = held_q != 2'd1;
    packed_word.last    = ending_q && held_q <= 2'd2;
    packed_word.run_end = packed_word.last && out_run_end_q;
    packed_word.job_end = packed_word.last && out_job_end_q;
  end

  always_comb begin
    for (int unsigned i = 0; i < 3; i++) begin
      hold_d[i] = (popped == 2'd2 && i == 0) ? hold_q[2] : hold_q[i];
    end
    for (int unsigned j = 0; j < 2; j++) begin
      if (2'(j) < picked.count) begin
        hold_d[32'(left)+j] = picked.rec[j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < 3; i++) begin
      hold_q[i] <= hold_d[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      ending_q      <= 1'b0;
      out_run_end_q <= 1'b0;
      out_job_end_q <= 1'b0;
    end else if (clear_i) begin
      held_q        <= '0;
      ending_q      <= 1'b0;
      out_run_end_q <= 1'b0;
      out_job_end_q <= 1'b0;
    end else begin
      held_q <= left + picked.count;
      if (finish != '0) begin
        ending_q      <= 1'b1;
        out_run_end_q <= run_end_q[out_turn_q];
        out_job_end_q <= job_end_q[out_turn_q];
      end else if (pop && packed_word.last) begin
        ending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(OutHeld, (out_valid_o && !out_ready_i && !clear_i) |=> (out_valid_o && $stable(out_o)
                       ))
  `QAE_ASSERT(HoldBound, 32'(left) + 32'(picked.count) <= 3)
  `QAE_ASSERT(OtherNodeSilent, node_out[!out_turn_q].count == '0 && !node_out[!out_turn_q].last)
  `QAE_ASSERT(FinishAfterDrain, finish != '0 |-> !ending_q)
  `QAE_ASSERT(ReadHasOwner, read[SideB] |-> active_q[owner[SideB]])
  `QAE_ASSERT(OnlyLastWordSingle, (in_valid_i && !in_i.second) |-> in_i.last)
  `QAE_ASSERT(SequenceFits, take |-> 32'(seq_words_q) < Depth)
  `QAE_ASSERT(BypassIdle, bypass_i |-> (active_q == '0 && held_q == '0))
  `QAE_COVER(LonePair, start != '0 && lone)
  `QAE_COVER(BothNodesBusy, active_q == '1)

endmodule
