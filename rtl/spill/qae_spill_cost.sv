// Exact option choice for one field of a spill group.
// Every beat adds its mapped differences into per-column bit counts and ORs
// them together. Only Rice parameters D - 5 to D can win, where D is the
// depth of that OR, so at the group's last beat the five column counts below
// D give the quotient sums of those six options, and the cheapest of eight
// candidates is taken with ties to the lowest option number.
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
  localparam int unsigned RiceCands = 6;
  localparam int unsigned Cands = OptRice + RiceCands;
  localparam int unsigned ColumnW = 4;
  localparam int unsigned SumW = 9;
  localparam int unsigned DepthW = 7;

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
  // Column counts and ORs, accumulated over the group
  // ---------------------------------------------------------------------------

  logic [Width-1:0][ColumnW-1:0] column_q, column_d;
  logic [Width-1:0] over_q, over_d;
  logic [Width-1:0] mapped_or_q, mapped_or_d;
  logic [MaxFieldW-1:0] or_q, or_d;
  logic [GroupCountW-1:0] count_q, count_d;
  logic [DepthW-1:0] depth;

  always_comb begin
    logic [MaxFieldW+4:0] wide;

    for (int j = 0; j < Width; j++) begin
      column_d[j] = a_first_q ? '0 : column_q[j];
      over_d[j]   = a_first_q ? 1'b0 : over_q[j];
    end
    mapped_or_d = a_first_q ? '0 : mapped_or_q;

    for (int l = 0; l < Lanes; l++) begin
      wide = (MaxFieldW + 5)'(a_mapped_q[l]);
      if (a_diff_q[l]) begin
        mapped_or_d = mapped_or_d | Width'(a_mapped_q[l]);
        for (int j = 0; j < Width; j++) begin
          column_d[j] = column_d[j] + ColumnW'(a_mapped_q[l][j]);
          // Quotient above 16 at k = j, where the bits above j + 4 are zero
          if (wide[j+4] && wide[j+:4] != '0) over_d[j] = 1'b1;
        end
      end
    end

    or_d = (a_first_q ? '0 : or_q) | a_or_q;
    count_d = (a_first_q ? '0 : count_q) + GroupCountW'(a_count_q);
    depth = bit_depth(64'(mapped_or_d));
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      column_q    <= column_d;
      over_q      <= over_d;
      mapped_or_q <= mapped_or_d;
      or_q        <= or_d;
      count_q     <= count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // End of group: the five columns below the depth
  // ---------------------------------------------------------------------------

  logic e_valid_q;
  logic [4:0][ColumnW-1:0] e_column_q;
  logic e_over_q;
  logic e_nonzero_q;
  logic [DepthW-1:0] e_depth_q;
  logic [DepthW-1:0] e_packed_q;
  logic [GroupCountW-1:0] e_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else if (flush_i) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= a_valid_q && a_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q && a_last_q) begin
      logic [4:0][ColumnW-1:0] column;
      logic over;
      column = '0;
      over   = 1'b0;
      for (int d = 0; d <= Width; d++) begin
        if (depth == DepthW'(d)) begin
          for (int i = 0; i < 5; i++) begin
            if (d - 5 + i >= 0) column[i] = column_d[d-5+i];
          end
          if (d >= 5) over = over_d[d-5];
        end
      end
      e_column_q  <= column;
      e_over_q    <= over;
      e_nonzero_q <= mapped_or_d != '0;
      e_depth_q   <= depth;
      e_packed_q  <= bit_depth(or_d);
      e_count_q   <= count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Costs of the eight candidates, in option order
  // ---------------------------------------------------------------------------

  logic f_valid_q;
  cand_t [Cands-1:0] f_cand_q;
  logic [DepthW-1:0] f_packed_q;
  logic [GroupCountW-1:0] f_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
    end else if (flush_i) begin
      f_valid_q <= 1'b0;
    end else begin
      f_valid_q <= e_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_valid_q) begin
      logic [RiceCands-1:0][SumW-1:0] sum;
      logic [CostW-1:0] codes;
      int k;

      // Quotient sums by Horner's rule, sum[5] is k = D with all quotients zero
      sum[5] = '0;
      for (int j = 4; j >= 0; j--) sum[j] = SumW'(e_column_q[j]) + (sum[j+1] << 1);

      f_cand_q[OptPacked] <= '{
          cost: CostW'(e_count_q) * CostW'(e_packed_q),
          option: OptionW'(OptPacked)
      };
      f_cand_q[OptConst] <= '{
          cost: e_nonzero_q ? CostInvalid : CostW'(Width),
          option: OptionW'(OptConst)
      };
      for (int j = 0; j < RiceCands; j++) begin
        k = int'(e_depth_q) - 5 + j;
        codes = CostW'(e_count_q - GroupCountW'(1)) * CostW'(k + 1);
        f_cand_q[OptRice+j].option <= OptionW'(OptRice + k);
        if (k < 0 || k >= int'(Width) || (j == 0 && e_over_q)) begin
          f_cand_q[OptRice+j].cost <= CostInvalid;
        end else begin
          f_cand_q[OptRice+j].cost <= CostW'(Width) + CostW'(sum[j]) + codes;
        end
      end
      f_packed_q <= e_packed_q;
      f_count_q  <= e_count_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Minimum of the eight
  // ---------------------------------------------------------------------------

  logic g_valid_q;
  cand_t g_best_q;
  logic [DepthW-1:0] g_packed_q;
  logic [GroupCountW-1:0] g_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q <= 1'b0;
    end else if (flush_i) begin
      g_valid_q <= 1'b0;
    end else begin
      g_valid_q <= f_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_valid_q) begin
      cand_t low;
      cand_t high;
      low  = min4(f_cand_q[3:0]);
      high = min4(f_cand_q[7:4]);
      g_best_q   <= (high.cost < low.cost) ? high : low;
      g_packed_q <= f_packed_q;
      g_count_q  <= f_count_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Block of the group header
  // ---------------------------------------------------------------------------

  always_comb begin
    blk_o = '0;
    blk_o.words = BlockWordsW'((g_best_q.cost + CostW'(63)) >> 6);
    if (g_best_q.option == OptionW'(OptPacked)) begin
      blk_o.mode  = BlkPacked;
      blk_o.param = g_packed_q;
    end else if (g_best_q.option == OptionW'(OptConst)) begin
      blk_o.mode = BlkConst;
    end else begin
      blk_o.mode  = BlkRice;
      blk_o.param = 7'(g_best_q.option - OptionW'(OptRice));
    end
  end

  assign blk_valid_o = g_valid_q;
  assign count_o = g_count_q;

  // Assertions
  `QAE_ASSERT_KNOWN(ValidKnown, valid_i)
  `QAE_ASSERT(ChoiceValid, blk_valid_o |-> g_best_q.cost != CostInvalid)
  `QAE_ASSERT(ChoiceInRange, blk_valid_o |-> g_best_q.option < OptionW'(NumOptions))
  `QAE_ASSERT(NoExpansion, blk_valid_o |-> g_best_q.cost <= CostW'(count_o) * CostW'(Width))
  `QAE_ASSERT(CountInRange, blk_valid_o |-> (count_o != '0 && count_o <= GroupCountW'(SpillGroup)))
  `QAE_COVER(ChoseConst, blk_valid_o && blk_o.mode == BlkConst)
  `QAE_COVER(ChoseRice, blk_valid_o && blk_o.mode == BlkRice)
  `QAE_COVER(ChosePackedZero, blk_valid_o && blk_o.mode == BlkPacked && blk_o.param == '0)

endmodule
