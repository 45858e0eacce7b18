`include "qae_assert.svh"

// Compaction of the rows that survived the filter. The first stage packs the
// kept rows of a beat from lane 0. The second appends them to up to three
// rows carried from earlier beats and sends a beat once four rows are there,
// so every beat but the last of a stream is full. When the last beat brings
// the total above four, the rest goes out with eos in the next cycle.
module qae_filter_pack
  import qae_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  valid_i,
    output logic                  ready_o,
    input  row_t      [Lanes-1:0] row_i,
    input  logic      [Lanes-1:0] keep_i,
    input  logic                  eos_i,
    output logic                  row_valid_o,
    input  logic                  row_ready_i,
    output row_beat_t             row_o
);

  localparam int unsigned CarryRows = Lanes - 1;
  localparam int unsigned JoinRows = Lanes + CarryRows;
  localparam int unsigned CountW = $clog2(Lanes + 1);
  localparam int unsigned TotalW = $clog2(JoinRows + 1);

  // ---------------------------------------------------------------------------
  // Stage 1: pack the kept rows of one beat
  // ---------------------------------------------------------------------------

  logic                          packed_valid_q;
  row_t [ Lanes-1:0]             packed_row_q;
  logic [CountW-1:0]             packed_count_q;
  logic                          packed_eos_q;
  row_t [ Lanes-1:0]             packed_row_d;
  logic [CountW-1:0]             packed_count_d;
  logic [ Lanes-1:0][CountW-1:0] position;
  logic                          packed_ready;
  logic                          packed_load;

  always_comb begin
    logic [CountW-1:0] count;
    count = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      position[l] = count;
      count += CountW'(keep_i[l]);
    end
    packed_count_d = count;

    packed_row_d   = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      for (int unsigned l = j; l < Lanes; l++) begin
        if (keep_i[l] && position[l] == CountW'(j)) packed_row_d[j] = row_i[l];
      end
    end
  end

  assign packed_load = valid_i && packed_ready && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packed_valid_q <= 1'b0;
    end else if (flush_i) begin
      packed_valid_q <= 1'b0;
    end else if (packed_ready) begin
      packed_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (packed_load) begin
      packed_row_q   <= packed_row_d;
      packed_count_q <= packed_count_d;
      packed_eos_q   <= eos_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: join with the carried rows
  // ---------------------------------------------------------------------------

  row_t      [CarryRows-1:0] carry_q;
  logic      [   CountW-1:0] carry_count_q;
  logic                      tail_q;
  logic                      out_valid_q;
  row_beat_t                 out_q;

  row_t      [ JoinRows-1:0] joined;
  logic      [   TotalW-1:0] total;
  logic                      out_free;
  logic                      take;
  logic                      emit;
  logic                      tail_emit;

  always_comb begin
    for (int unsigned j = 0; j < JoinRows; j++) begin
      joined[j] = '0;
      for (int unsigned c = 0; c <= CarryRows; c++) begin
        if (carry_count_q == CountW'(c)) begin
          if (j < c) joined[j] = carry_q[j];
          else if (j - c < Lanes) joined[j] = packed_row_q[j-c];
        end
      end
    end
  end

  assign total = TotalW'(carry_count_q) + TotalW'(packed_count_q);
  assign out_free = !out_valid_q || row_ready_i;

  // A beat that leaves nothing to send needs no output slot
  assign take = packed_valid_q && !tail_q
      && (out_free || (!packed_eos_q && total < TotalW'(Lanes)));
  assign emit = take && (packed_eos_q || total >= TotalW'(Lanes));
  assign tail_emit = tail_q && out_free;
  assign packed_ready = !packed_valid_q || take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_count_q <= '0;
      tail_q        <= 1'b0;
      out_valid_q   <= 1'b0;
    end else if (flush_i) begin
      carry_count_q <= '0;
      tail_q        <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      if (out_free) out_valid_q <= emit || tail_emit;
      if (tail_emit) begin
        carry_count_q <= '0;
        tail_q        <= 1'b0;
      end else if (take) begin
        if (total >= TotalW'(Lanes)) begin
          carry_count_q <= CountW'(total - TotalW'(Lanes));
          tail_q        <= packed_eos_q && (total > TotalW'(Lanes));
        end else if (packed_eos_q) begin
          carry_count_q <= '0;
        end else begin
          carry_count_q <= CountW'(total);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tail_emit) begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        out_q.row[j]   <= (j < CarryRows) ? carry_q[j] : '0;
        out_q.valid[j] <= CountW'(j) < carry_count_q;
      end
      out_q.eos <= 1'b1;
    end else if (emit) begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        out_q.row[j]   <= joined[j];
        out_q.valid[j] <= TotalW'(j) < total;
      end
      out_q.eos <= packed_eos_q && (total <= TotalW'(Lanes));
    end
    if (take) begin
      for (int unsigned c = 0; c < CarryRows; c++) begin
        carry_q[c] <= (total >= TotalW'(Lanes)) ? joined[c+Lanes] : joined[c];
      end
    end
  end

  assign ready_o = packed_ready;
  assign row_valid_o = out_valid_q && !flush_i;
  assign row_o = out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic out_stall;
  assign out_stall = row_valid_o && !row_ready_i;

  `QAE_ASSERT_KNOWN(PackValidKnown, row_valid_o)
  `QAE_ASSERT(PackOutHeld, out_stall |=> (flush_i || (row_valid_o && $stable(row_o))))
  `QAE_ASSERT(PackFullBeats, row_valid_o |-> (row_o.eos || row_o.valid == '1))
  `QAE_ASSERT(PackOutPacked, row_valid_o |-> ((row_o.valid & (row_o.valid + Lanes'(1))) == '0))
  `QAE_ASSERT(PackCarryBound, carry_count_q <= CountW'(CarryRows))
  `QAE_ASSERT(PackTailHasRows, tail_q |-> (carry_count_q != '0))
  `QAE_COVER(PackTail, tail_emit)
  `QAE_COVER(PackEmptyEos, emit && packed_eos_q && total == '0)
  `QAE_COVER(PackCarryFull, take && carry_count_q == CountW'(CarryRows) && packed_count_q != '0)

endmodule
