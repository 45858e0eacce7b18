// Row assembler: zips the columns into beats of four rows.
// A beat is built when every column has the null bits of its rows and the
// values of its non-null rows at the head. The beat that holds the last row
// carries eos and waits until every column passed its stream end checks.
`include "qae_assert.svh"

module qae_pagedec_rows
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               run_i,
    input  logic      [       31:0]            rows_i,
    input  logic      [ ColSlotW:0]            num_cols_i,
    input  logic      [MaxCols-1:0]            col_done_i,
    // Per column null bits and values
    input  logic      [MaxCols-1:0][Lanes-1:0] null_bits_i,
    input  logic      [MaxCols-1:0][      7:0] null_count_i,
    output logic      [MaxCols-1:0][      2:0] null_pop_o,
    input  value_t    [MaxCols-1:0][Lanes-1:0] row_value_i,
    input  logic      [MaxCols-1:0][      3:0] head_count_i,
    output logic      [MaxCols-1:0][      2:0] head_pop_o,
    // Rows
    output logic                               row_valid_o,
    input  logic                               row_ready_i,
    output row_beat_t                          row_o,
    output logic      [        2:0]            rows_o,
    output logic                               done_o
);

  logic                    loaded_q;
  logic      [       31:0] left_q;
  row_id_t                 base_q;
  logic                    eos_sent_q;
  logic                    out_valid_q;
  row_beat_t               out_q;

  logic      [        2:0] take;
  logic                    last;
  logic                    fire;
  logic                    slot_free;
  logic      [MaxCols-1:0] col_ok;
  logic      [MaxCols-1:0] col_active;
  row_beat_t               beat;

  assign take = (left_q > 32'd4) ? 3'd4 : 3'(left_q);
  assign last = left_q <= 32'd4;
  assign slot_free = !out_valid_q || row_ready_i;

  always_comb begin
    logic [Lanes-1:0] mask;
    logic [Lanes-1:0] present;
    logic [      2:0] values;

    mask = 4'((5'd1 << take) - 5'd1);
    present = '0;
    values = '0;
    beat = '0;
    beat.valid = mask;
    for (int r = 0; r < Lanes; r++) beat.row[r].row_id = base_q + row_id_t'(r);

    for (int c = 0; c < MaxCols; c++) begin
      col_active[c] = c < int'(num_cols_i);
      present = ~null_bits_i[c] & mask;
      values = 3'(present[0]) + 3'(present[1]) + 3'(present[2]) + 3'(present[3]);
      col_ok[c] = !col_active[c] ||
                  ((null_count_i[c] >= 8'(take)) && (head_count_i[c] >= 4'(values)));
      null_pop_o[c] = '0;
      head_pop_o[c] = '0;
      if (col_active[c]) begin
        null_pop_o[c] = take;
        head_pop_o[c] = values;
        for (int r = 0; r < Lanes; r++) begin
          if (mask[r]) begin
            beat.row[r].is_null[c] = null_bits_i[c][r];
            if (!null_bits_i[c][r]) beat.row[r].value[c] = row_value_i[c][r];
          end
        end
      end
    end

    beat.eos = last;
    fire = loaded_q && run_i && !eos_sent_q && slot_free && (&col_ok) &&
           (!last || (&(col_done_i | ~col_active)));
    if (!fire) begin
      null_pop_o = '0;
      head_pop_o = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q    <= 1'b0;
      left_q      <= '0;
      base_q      <= '0;
      eos_sent_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (clear_i) begin
      loaded_q    <= 1'b0;
      left_q      <= '0;
      base_q      <= '0;
      eos_sent_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (!loaded_q) begin
        loaded_q <= 1'b1;
        left_q   <= rows_i;
      end
      if (row_ready_i) out_valid_q <= 1'b0;
      if (fire) begin
        out_valid_q <= 1'b1;
        left_q      <= left_q - 32'(take);
        base_q      <= base_q + row_id_t'(take);
        eos_sent_q  <= last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) out_q <= beat;
  end

  assign row_valid_o = out_valid_q;
  assign row_o = out_q;
  assign rows_o      = (out_valid_q && row_ready_i) ?
                       (3'(out_q.valid[0]) + 3'(out_q.valid[1]) + 3'(out_q.valid[2]) +
                        3'(out_q.valid[3])) : 3'd0;
  assign done_o = out_valid_q && row_ready_i && out_q.eos;

  // Checks
  `QAE_ASSERT_HANDSHAKE(row_hs, row_valid_o, row_ready_i, row_o, clk_i, (rst_ni && !clear_i))
  `QAE_ASSERT(row_packed_a,
              row_valid_o |-> (row_o.valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111}))
  `QAE_ASSERT(row_empty_eos_a, (row_valid_o && row_o.valid == '0) |-> row_o.eos)

endmodule
