// Bitmap refetch: reads the rest of a page's bitmap again once the column's
// null ring is full. The parser skips those words in the stream and hands
// over their position, and we read them one line at a time as the ring frees
// up, so a null ring only has to hold a window of a large page's bitmap. Lines
// return in request order and their words go into the ring one per cycle in
// cycles the parser leaves free.
`include "qae_assert.svh"

module qae_pagedec_refetch
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  logic                                      run_i,
    // Only the stream base addresses are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  scan_cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [ EpochW-1:0]                epoch_i,
    // Skipped bitmap words from the parser
    input  logic                                      start_i,
    input  refetch_cmd_t                              cmd_i,
    output logic         [MaxCols-1:0]                busy_o,
    // Free entries of every null ring
    input  logic         [MaxCols-1:0][NullFreeW-1:0] free_i,
    // Line reads
    output logic                                      req_valid_o,
    input  logic                                      req_ready_i,
    output rd_req_t                                   req_o,
    input  logic                                      rd_data_valid_i,
    // Only tag and data are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_data_t                                  rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Null ring writes
    output logic                                      wr_valid_o,
    input  logic                                      wr_ready_i,
    output slot_t                                     wr_slot_o,
    output null_ent_t                                 wr_entry_o
);

  localparam int unsigned CntW = $clog2(RefetchLines + 1);

  // One requested line and the bitmap words it holds
  typedef struct packed {
    slot_t       slot;
    logic [2:0]  first;
    logic [3:0]  count;
    logic [15:0] rows;
  } req_info_t;

  logic      [MaxCols-1:0]                   busy_q;
  logic      [MaxCols-1:0][    AxiAddrW-1:0] addr_q;
  logic      [MaxCols-1:0][BitmapWordsW-1:0] words_q;
  logic      [MaxCols-1:0][            15:0] rows_q;
  logic      [MaxCols-1:0][   NullFreeW-1:0] resv_q;
  logic      [   CntW-1:0]                   inflight_q;
  logic                                      req_valid_q;
  rd_req_t                                   req_q;

  logic      [MaxCols-1:0]                   want;
  logic      [MaxCols-1:0][             3:0] take;
  logic                                      issue;
  slot_t                                     pick;
  logic                                      info_space;
  logic                                      info_valid;
  req_info_t                                 info_in;
  req_info_t                                 info;
  logic                                      line_space;
  logic                                      line_valid;
  line_t                                     line;
  logic                                      data_ok;
  logic                                      drain_last;
  logic                                      wr;
  logic      [        2:0]                   idx_q;

  // Words a column can ask for: the rest of the line, as far as its ring has
  // room for them next to the words already asked for
  always_comb begin
    for (int c = 0; c < MaxCols; c++) begin
      logic [3:0] line_rest;
      line_rest = 4'd8 - 4'(addr_q[c][5:3]);
      take[c] = (words_q[c] < BitmapWordsW'(line_rest)) ? 4'(words_q[c]) : line_rest;
      want[c] = busy_q[c] && (words_q[c] != '0) &&
                ((NullFreeW + 1)'(resv_q[c]) + (NullFreeW + 1)'(take[c]) <=
                 (NullFreeW + 1)'(free_i[c]));
    end
    pick = '0;
    for (int c = MaxCols - 1; c >= 0; c--) begin
      if (want[c]) pick = slot_t'(c);
    end
  end

  assign issue   = run_i && (want != '0) && info_space && (!req_valid_q || req_ready_i);

  assign info_in = '{slot: pick, first: addr_q[pick][5:3], count: take[pick], rows: rows_q[pick]};

  qae_fifo #(
      .T    (req_info_t),
      .Depth(RefetchLines)
  ) u_info_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (issue),
      .in_ready_o (info_space),
      .in_data_i  (info_in),
      .out_valid_o(info_valid),
      .out_ready_i(wr && drain_last),
      .out_data_o (info),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Every line asked for has a place here, so returning data never waits
  assign data_ok = rd_data_valid_i && !clear_i && (inflight_q != '0) &&
                   (rd_data_i.tag == {epoch_i, BitmapSlot});

  qae_fifo #(
      .T    (line_t),
      .Depth(RefetchLines)
  ) u_line_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (data_ok),
      .in_ready_o (line_space),
      .in_data_i  (rd_data_i.data),
      .out_valid_o(line_valid),
      .out_ready_i(wr && drain_last),
      .out_data_o (line),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Ring writes, one word of the head line per cycle
  always_comb begin
    logic [ 2:0] word_idx;
    logic [15:0] rows_left;
    word_idx = info.first + idx_q;
    rows_left = info.rows - {7'd0, idx_q, 6'd0};
    wr_valid_o = info_valid && line_valid;
    wr_slot_o = info.slot;
    wr_entry_o.is_run = 1'b0;
    wr_entry_o.count = (rows_left > 16'd64) ? 7'd64 : 7'(rows_left);
    wr_entry_o.bits = line[64*word_idx+:64];
    drain_last = (4'(idx_q) + 4'd1 == info.count);
  end

  assign wr = wr_valid_o && wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      addr_q      <= '0;
      words_q     <= '0;
      rows_q      <= '0;
      resv_q      <= '0;
      inflight_q  <= '0;
      req_valid_q <= 1'b0;
      req_q       <= '0;
      idx_q       <= '0;
    end else if (clear_i) begin
      busy_q      <= '0;
      addr_q      <= '0;
      words_q     <= '0;
      rows_q      <= '0;
      resv_q      <= '0;
      inflight_q  <= '0;
      req_valid_q <= 1'b0;
      req_q       <= '0;
      idx_q       <= '0;
    end else begin
      // Line requests
      if (req_ready_i) req_valid_q <= 1'b0;
      if (issue) begin
        logic [15:0] rows_taken;
        rows_taken = {6'd0, take[pick], 6'd0};
        req_valid_q <= 1'b1;
        req_q.addr <= {addr_q[pick][AxiAddrW-1:6], 6'd0};
        req_q.len <= '0;
        req_q.tag <= {epoch_i, BitmapSlot};
        addr_q[pick] <= addr_q[pick] + AxiAddrW'({take[pick], 3'd0});
        words_q[pick] <= words_q[pick] - BitmapWordsW'(take[pick]);
        rows_q[pick] <= (rows_q[pick] > rows_taken) ? rows_q[pick] - rows_taken : '0;
      end
      inflight_q <= inflight_q + CntW'(issue) - CntW'(data_ok);

      // Words reserved in a ring until they are written
      for (int c = 0; c < MaxCols; c++) begin
        logic add;
        logic sub;
        add = issue && (pick == slot_t'(c));
        sub = wr && (info.slot == slot_t'(c));
        resv_q[c] <= resv_q[c] + (add ? NullFreeW'(take[c]) : '0) - NullFreeW'(sub);
        if (busy_q[c] && words_q[c] == '0 && resv_q[c] == '0) busy_q[c] <= 1'b0;
      end

      if (wr) idx_q <= drain_last ? '0 : idx_q + 1'b1;

      // A new page's words, from the word the parser stopped at
      if (start_i) begin
        busy_q[cmd_i.slot]  <= 1'b1;
        addr_q[cmd_i.slot]  <= cfg_i.col[cmd_i.slot].addr + AxiAddrW'({cmd_i.pos, 3'd0});
        words_q[cmd_i.slot] <= cmd_i.words;
        rows_q[cmd_i.slot]  <= cmd_i.rows;
      end
    end
  end

  assign busy_o      = busy_q;
  assign req_valid_o = req_valid_q;
  assign req_o       = req_q;

  // Checks
  `QAE_ASSERT(start_idle_a, start_i |-> !busy_q[cmd_i.slot] && (int'(cmd_i.slot) < MaxCols))
  `QAE_ASSERT(start_words_a, start_i |-> (cmd_i.words != '0))
  `QAE_ASSERT(line_room_a, data_ok |-> line_space)
  `QAE_ASSERT(write_order_a, wr_valid_o |-> busy_q[wr_slot_o])
  `QAE_ASSERT_HANDSHAKE(req_hs, req_valid_o, req_ready_i, req_o, clk_i, (rst_ni && !clear_i))
  for (genvar c = 0; c < MaxCols; c++) begin : g_resv
    `QAE_ASSERT(resv_bound_a, resv_q[c] <= NullFreeW'(NullWords))
  end

endmodule
