`include "qae_assert.svh"

// One merge level of the run generator. Sequences arrive as words and go in
// turn to buffer A and buffer B, and a sequence that ends a run goes to A
// without a partner. Once A holds a whole sequence, a two-record merge node
// merges it with the sequence streaming into B (or with an empty one), and a
// small packer turns the node's output back into words for the next level.
// The node starts afresh for every pair, which costs a few cycles per pair.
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

  logic [1:0] desc_push;
  logic [1:0] desc_ready;
  logic [1:0] desc_valid;
  logic [1:0] desc_pop;
  seq_desc_t desc_in;
  seq_desc_t desc[2];

  logic take;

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
  // Pair control
  // ---------------------------------------------------------------------------

  logic pair_q;
  logic pair_start;
  logic pair_end;
  logic lone_q;
  logic run_end_q;
  logic job_end_q;
  logic [1:0] reading_q;
  logic [1:0][RunWordW-1:0] words_read_q;
  logic [1:0] is_last;

  merge_link_t node_in[2];
  logic [SpaceW-1:0] node_space[2];
  merge_link_t node_out;
  logic [SpaceW-1:0] out_space;

  // Readers: one word per cycle per side, only into room the node has left
  // after the word that arrives in this cycle
  logic [1:0] arrive_q;
  logic [1:0] arrive_last_q;
  logic [1:0] arrive_second_q;
  logic lone_end_q;

  assign pair_start = !pair_q && desc_valid[SideA];
  assign pair_end   = pair_q && node_out.last;

  for (genvar s = 0; s < 2; s++) begin : g_reader
    logic [SpaceW-1:0] arriving;
    assign arriving = arrive_q[s] ? (arrive_second_q[s] ? SpaceW'(2) : SpaceW'(1)) : '0;
    assign is_last[s] = desc_valid[s] && words_read_q[s] + RunWordW'(1) == desc[s].words;
    assign read[s] = reading_q[s] && count_q[s] != '0 && node_space[s] >= arriving + SpaceW'(2);
    assign desc_pop[s] = read[s] && is_last[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reading_q[s]    <= 1'b0;
        words_read_q[s] <= '0;
        arrive_q[s]     <= 1'b0;
      end else if (clear_i) begin
        reading_q[s]    <= 1'b0;
        words_read_q[s] <= '0;
        arrive_q[s]     <= 1'b0;
      end else begin
        arrive_q[s] <= read[s];
        if (pair_start) begin
          reading_q[s]    <= (s == SideA) || !desc[SideA].run_end;
          words_read_q[s] <= '0;
        end else if (read[s]) begin
          words_read_q[s] <= words_read_q[s] + RunWordW'(1);
          if (is_last[s]) begin
            reading_q[s] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (read[s]) begin
        arrive_last_q[s]   <= is_last[s];
        arrive_second_q[s] <= !(is_last[s] && desc[s].odd);
      end
    end

    always_comb begin
      node_in[s].rec   = rdata[s];
      node_in[s].count = arrive_q[s] ? (arrive_second_q[s] ? 2'd2 : 2'd1) : 2'd0;
      node_in[s].last  = arrive_q[s] && arrive_last_q[s];
      if (s == SideB && lone_end_q) begin
        node_in[s].last = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q     <= 1'b0;
      lone_q     <= 1'b0;
      lone_end_q <= 1'b0;
      run_end_q  <= 1'b0;
      job_end_q  <= 1'b0;
    end else if (clear_i) begin
      pair_q     <= 1'b0;
      lone_q     <= 1'b0;
      lone_end_q <= 1'b0;
      run_end_q  <= 1'b0;
      job_end_q  <= 1'b0;
    end else begin
      lone_end_q <= pair_start && desc[SideA].run_end;
      if (pair_start) begin
        pair_q    <= 1'b1;
        lone_q    <= desc[SideA].run_end;
        run_end_q <= desc[SideA].run_end;
        job_end_q <= desc[SideA].job_end;
      end else if (pair_end) begin
        pair_q <= 1'b0;
      end
      if (desc_pop[SideB]) begin
        run_end_q <= desc[SideB].run_end;
        job_end_q <= desc[SideB].job_end;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge node, cleared at the start of every pair
  // ---------------------------------------------------------------------------

  qae_merge_node #(
      .Picks(2)
  ) u_node (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || pair_start),
      .in_i       (node_in),
      .space_o    (node_space),
      .out_o      (node_out),
      .out_space_i(out_space)
  );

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
  sort_rec_t hold_d[3];

  logic packed_valid;
  run_word_t packed_word;

  assign packed_valid = held_q == 2'd3 || (ending_q && held_q != '0);
  assign pop = packed_valid && out_ready_i && !bypass_i;
  assign out_valid_o = bypass_i ? in_valid_i : packed_valid;
  assign out_o = bypass_i ? in_i : packed_word;
  assign popped = !pop ? 2'd0 : (held_q == 2'd1) ? 2'd1 : 2'd2;
  assign left = held_q - popped;

  // While a finished sequence drains, the next pair gets no room
  assign out_space = ending_q ? '0 : SpaceW'(2'd3 - left);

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
      if (2'(j) < node_out.count) begin
        hold_d[32'(left)+j] = node_out.rec[j];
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
      held_q <= left + node_out.count;
      if (pair_end) begin
        ending_q      <= 1'b1;
        out_run_end_q <= desc_pop[SideB] ? desc[SideB].run_end : run_end_q;
        out_job_end_q <= desc_pop[SideB] ? desc[SideB].job_end : job_end_q;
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
  `QAE_ASSERT(HoldBound, 32'(left) + 32'(node_out.count) <= 3)
  `QAE_ASSERT(LoneHasNoPartner, (pair_q && lone_q) |-> !read[SideB])
  `QAE_ASSERT(EndAfterDrain, pair_end |-> !ending_q)
  `QAE_ASSERT(OnlyLastWordSingle, (in_valid_i && !in_i.second) |-> in_i.last)
  `QAE_ASSERT(SequenceFits, take |-> 32'(seq_words_q) < Depth)
  `QAE_ASSERT(BypassIdle, bypass_i |-> (!pair_q && held_q == '0))
  `QAE_COVER(LonePair, pair_start && desc[SideA].run_end)

endmodule
