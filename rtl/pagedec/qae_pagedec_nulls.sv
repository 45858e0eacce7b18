// Null bits of one column, expanded from bitmap words and non-null runs
`include "qae_assert.svh"

module qae_pagedec_nulls
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  push_i,
    input  null_ent_t             entry_i,
    output logic      [      1:0] fill_o,
    output logic      [Lanes-1:0] bits_o,
    output logic      [      7:0] count_o,
    input  logic      [      2:0] pop_i
);

  localparam int unsigned CntW = $clog2(NullBits + 1);

  if (NullBits < 68 || NullBits > 71) begin : g_bad_size
    $error("qae_pagedec_nulls needs room for one word above four bits");
  end

  logic      in_ready;
  logic      head_valid;
  null_ent_t head;
  logic      head_pop;

  logic [NullBits-1:0] bits_q, bits_d;
  logic [CntW-1:0] cnt_q, cnt_d;
  logic [15:0] run_used_q, run_used_d;

  qae_fifo #(
      .T    (null_ent_t),
      .Depth(NullEntries)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push_i),
      .in_ready_o (in_ready),
      .in_data_i  (entry_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (fill_o)
  );

  // Bits above the count are kept zero, so a run only moves the count. An
  // entry is taken only when at most four bits are kept, which is enough for
  // four rows a cycle and limits the insert shift to three steps.
  always_comb begin
    logic [    CntW-1:0] kept;
    logic [        15:0] run_left;
    logic [         6:0] add;
    logic [        63:0] word;
    logic [NullBits-1:0] placed;

    kept = cnt_q - CntW'(pop_i);
    placed = '0;
    bits_d = bits_q >> pop_i;
    cnt_d = kept;
    run_used_d = run_used_q;
    head_pop = 1'b0;
    run_left = head.bits[15:0] - run_used_q;
    add = '0;
    word = '0;

    if (head_valid && kept <= CntW'(NullBits - 64)) begin
      if (head.is_run) begin
        add = (run_left > 16'd64) ? 7'd64 : 7'(run_left);
        if (run_left <= 16'd64) begin
          head_pop   = 1'b1;
          run_used_d = '0;
        end else begin
          run_used_d = run_used_q + 16'd64;
        end
      end else begin
        add = head.count;
        word = (head.count >= 7'd64) ? head.bits :
               (head.bits & ((64'd1 << head.count[5:0]) - 64'd1));
        head_pop = 1'b1;
      end
      placed = NullBits'(word) << kept[2:0];
      bits_d = bits_d | placed;
      cnt_d  = kept + CntW'(add);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q     <= '0;
      cnt_q      <= '0;
      run_used_q <= '0;
    end else if (clear_i) begin
      bits_q     <= '0;
      cnt_q      <= '0;
      run_used_q <= '0;
    end else begin
      bits_q     <= bits_d;
      cnt_q      <= cnt_d;
      run_used_q <= run_used_d;
    end
  end

  assign bits_o  = bits_q[Lanes-1:0];
  assign count_o = 8'(cnt_q);

  // Checks
  `QAE_ASSERT(push_room_a, push_i |-> in_ready)
  `QAE_ASSERT(pop_bound_a, CntW'(pop_i) <= cnt_q)
  `QAE_ASSERT(count_bound_a, cnt_q <= CntW'(NullBits))
  `QAE_ASSERT(zero_above_a, (bits_q >> cnt_q) == '0)

endmodule
