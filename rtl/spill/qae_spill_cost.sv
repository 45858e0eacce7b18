// Exact option choice for one field of a spill group.
// Every beat adds the quotients of its four mapped differences to one running
// sum per Rice parameter, and ORs the values for the bit-packed depth. At the
// group's last beat the sums become the payload lengths of every option, and
// a pipelined four-way minimum tree takes the cheapest, ties to the lowest
// option number. A new group can enter every cycle, and the latency is fixed.
`include "qae_assert.svh"

module qae_spill_cost
  import qae_pkg::*;
  import qae_spill_pkg::*;
#(
    parameter int unsigned Width = 64
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        flush_i,
    input  logic                                        valid_i,
    input  logic                                        first_i,
    input  logic                                        last_i,
    input  logic       [      Lanes-1:0]                lane_valid_i,
    input  logic       [      Lanes-1:0][MaxFieldW-1:0] value_i,
    output logic                                        blk_valid_o,
    output spill_blk_t                                  blk_o,
    output logic       [GroupCountW-1:0]                count_o
);

  localparam int unsigned NumOptions = OptRice + Width;
  localparam int unsigned TreeInputs = 256;
  localparam int unsigned SumW = 9;

  typedef struct packed {
    logic [CostW-1:0]   cost;
    logic [OptionW-1:0] option;
  } cand_t;

  // Smallest of four, earlier candidates win ties
  function automatic cand_t min4(cand_t [3:0] cand);
    cand_t low01;
    cand_t low23;
    low01 = (cand[1].cost < cand[0].cost) ? cand[1] : cand[0];
    low23 = (cand[3].cost < cand[2].cost) ? cand[3] : cand[2];
    return (low23.cost < low01.cost) ? low23 : low01;
  endfunction

  // ---------------------------------------------------------------------------
  // Differences
  // ---------------------------------------------------------------------------

  logic [MaxFieldW-1:0] prev_q;
  logic a_valid_q, a_first_q, a_last_q;
  logic [Lanes-1:0] a_diff_q;
  logic [Lanes-1:0][MaxFieldW-1:0] a_mapped_q;
  logic [MaxFieldW-1:0] a_or_q;
  logic [2:0] a_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (flush_i) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      logic [MaxFieldW-1:0] pred;
      logic [MaxFieldW-1:0] ored;
      logic [2:0] count;
      ored  = '0;
      count = '0;
      for (int l = 0; l < Lanes; l++) begin
        pred = (l == 0) ? prev_q : value_i[l-1];
        a_mapped_q[l] <= zigzag(value_i[l] - pred, Width);
        a_diff_q[l]   <= lane_valid_i[l] && !(first_i && l == 0);
        if (lane_valid_i[l]) begin
          ored  = ored | value_i[l];
          count = count + 3'd1;
        end
      end
      a_or_q    <= ored;
      a_count_q <= count;
      a_first_q <= first_i;
      a_last_q  <= last_i;
      prev_q    <= value_i[Lanes-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Quotient sums per Rice parameter, accumulated over the group
  // ---------------------------------------------------------------------------

  logic [Width-1:0][SumW-1:0] sum_q, sum_d;
  logic [Width-1:0] bad_q, bad_d;
  logic [MaxFieldW-1:0] or_q, or_d;
  logic nonzero_q, nonzero_d;
  logic [GroupCountW-1:0] count_q, count_d;

  logic c_valid_q;
  logic [Width-1:0][SumW-1:0] c_sum_q;
  logic [Width-1:0] c_bad_q;
  logic [MaxFieldW-1:0] c_or_q;
  logic c_nonzero_q;
  logic [GroupCountW-1:0] c_count_q;

  always_comb begin
    logic [MaxFieldW+4:0] wide;
    logic [4:0] quotient;
    logic [SumW-1:0] beat_sum;
    logic beat_bad;

    for (int k = 0; k < Width; k++) begin
      beat_sum = '0;
      beat_bad = 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        wide = (MaxFieldW + 5)'(a_mapped_q[l]);
        quotient = 5'(wide >> k);
        if (a_diff_q[l]) begin
          beat_sum = beat_sum + SumW'(quotient);
          if ((wide >> (k + 5)) != '0 || quotient > 5'(RiceMaxQuotient)) beat_bad = 1'b1;
        end
      end
      sum_d[k] = (a_first_q ? '0 : sum_q[k]) + beat_sum;
      bad_d[k] = (a_first_q ? 1'b0 : bad_q[k]) || beat_bad;
    end

    or_d = (a_first_q ? '0 : or_q) | a_or_q;
    nonzero_d = a_first_q ? 1'b0 : nonzero_q;
    for (int l = 0; l < Lanes; l++) begin
      if (a_diff_q[l] && a_mapped_q[l] != '0) nonzero_d = 1'b1;
    end
    count_d = (a_first_q ? '0 : count_q) + GroupCountW'(a_count_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (flush_i) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= a_valid_q && a_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      sum_q     <= sum_d;
      bad_q     <= bad_d;
      or_q      <= or_d;
      nonzero_q <= nonzero_d;
      count_q   <= count_d;
    end
    if (a_valid_q && a_last_q) begin
      c_sum_q     <= sum_d;
      c_bad_q     <= bad_d;
      c_or_q      <= or_d;
      c_nonzero_q <= nonzero_d;
      c_count_q   <= count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Payload length of every option
  // ---------------------------------------------------------------------------

  logic d_valid_q;
  cand_t [TreeInputs-1:0] d_cand_q;
  logic [6:0] d_depth_q;
  logic [GroupCountW-1:0] d_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else if (flush_i) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      logic [6:0] depth;
      logic [CostW-1:0] codes;
      depth = bit_depth(c_or_q);
      for (int o = 0; o < TreeInputs; o++) begin
        d_cand_q[o] <= '{cost: CostInvalid, option: OptionW'(o)};
      end
      d_cand_q[OptPacked].cost <= CostW'(c_count_q) * CostW'(depth);
      if (!c_nonzero_q) d_cand_q[OptConst].cost <= CostW'(Width);
      for (int k = 0; k < Width; k++) begin
        codes = CostW'(c_count_q - GroupCountW'(1)) * CostW'(k + 1);
        if (!c_bad_q[k]) d_cand_q[OptRice+k].cost <= CostW'(Width) + CostW'(c_sum_q[k]) + codes;
      end
      d_depth_q <= depth;
      d_count_q <= c_count_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Minimum tree, four candidates per node and one level per stage
  // ---------------------------------------------------------------------------

  logic [3:0] tree_valid_q;
  cand_t [63:0] level1_q;
  cand_t [15:0] level2_q;
  cand_t [3:0] level3_q;
  cand_t level4_q;
  logic [3:0][6:0] depth_q;
  logic [3:0][GroupCountW-1:0] tree_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
    end else if (flush_i) begin
      tree_valid_q <= '0;
    end else begin
      tree_valid_q <= {tree_valid_q[2:0], d_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < 64; n++) level1_q[n] <= min4(d_cand_q[4*n+:4]);
    for (int n = 0; n < 16; n++) level2_q[n] <= min4(level1_q[4*n+:4]);
    for (int n = 0; n < 4; n++) level3_q[n] <= min4(level2_q[4*n+:4]);
    level4_q <= min4(level3_q);
    depth_q <= {depth_q[2:0], d_depth_q};
    tree_count_q <= {tree_count_q[2:0], d_count_q};
  end

  // ---------------------------------------------------------------------------
  // Block of the group header
  // ---------------------------------------------------------------------------

  always_comb begin
    blk_o = '0;
    blk_o.words = BlockWordsW'((level4_q.cost + CostW'(63)) >> 6);
    if (level4_q.option == OptionW'(OptPacked)) begin
      blk_o.mode  = BlkPacked;
      blk_o.param = depth_q[3];
    end else if (level4_q.option == OptionW'(OptConst)) begin
      blk_o.mode = BlkConst;
    end else begin
      blk_o.mode  = BlkRice;
      blk_o.param = 7'(level4_q.option - OptionW'(OptRice));
    end
  end

  assign blk_valid_o = tree_valid_q[3];
  assign count_o = tree_count_q[3];

  // Assertions
  `QAE_ASSERT_KNOWN(ValidKnown, valid_i)
  `QAE_ASSERT(ChoiceValid, blk_valid_o |-> level4_q.cost != CostInvalid)
  `QAE_ASSERT(ChoiceInRange, blk_valid_o |-> level4_q.option < OptionW'(NumOptions))
  `QAE_ASSERT(NoExpansion, blk_valid_o |-> level4_q.cost <= CostW'(count_o) * CostW'(Width))
  `QAE_ASSERT(CountInRange, blk_valid_o |-> (count_o != '0 && count_o <= GroupCountW'(SpillGroup)))
  `QAE_COVER(ChoseConst, blk_valid_o && blk_o.mode == BlkConst)
  `QAE_COVER(ChoseRice, blk_valid_o && blk_o.mode == BlkRice)
  `QAE_COVER(ChosePackedZero, blk_valid_o && blk_o.mode == BlkPacked && blk_o.param == '0)

endmodule
