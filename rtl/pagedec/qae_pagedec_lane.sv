// Decode lane: descriptor queue, payload line FIFO, one bit window and value
// location. The payloads of the lane's blocks are appended to the window end
// to end, each cut to its own length, so the lane issues one group of up to
// four values per cycle across block switches. A Rice group finds its four
// code words with one-hot quotient sums over taps kept aligned to the group
// start, and the binary positions and the payload check follow a stage later.
`include "qae_assert.svh"

module qae_pagedec_lane
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  logic       run_i,
    // Blocks and payload lines from the parser
    input  logic       desc_push_i,
    input  lane_desc_t desc_i,
    output logic       desc_space_o,
    input  logic       line_push_i,
    input  logic       line_push2_i,
    input  line_t      line_i,
    output logic       line_space_o,
    output logic       line_space2_o,
    // Decoded quads
    output logic       wr_valid_o,
    output quad_wr_t   wr_o,
    input  logic       wr_ready_i,
    // Format errors found while decoding
    output logic       err_o,
    output err_loc_t   err_loc_o
);

  localparam int unsigned LinePtrW = $clog2(LaneLines) + 1;
  localparam int unsigned DescPtrW = $clog2(LaneDescs) + 1;

  // A Rice group may need 648 window bits: 64 pending, 256 for its own code
  // words beyond the quotients, 64 of quotients, then the next group's taps.
  // Room for a whole line above that keeps the window from running dry.
  localparam int unsigned RiceNeed = 648;
  localparam int unsigned FirstTapsNeed = 257;
  localparam int unsigned WordW = 64;
  localparam int unsigned LineWords = LineW / WordW;
  // The window moves by whole words and its bits in use start up to 63 bits
  // into the first one. A line goes in while at most 11 words are kept,
  // because 12 words hold at least 705 bits at any offset.
  localparam int unsigned KeepWords = (RiceNeed + 2 * WordW - 2) / WordW - 1;
  localparam int unsigned WindowWords = KeepWords + LineWords;
  localparam int unsigned WindowW = WindowWords * WordW;
  localparam int unsigned WordsW = $clog2(WindowWords + 1);
  localparam int unsigned FillW = $clog2(WindowW + 1);
  localparam int unsigned RestW = 12;
  localparam int unsigned StepW = 10;
  localparam int unsigned AmountW = 10;
  localparam int unsigned OffsetW = 8;
  localparam int unsigned UsedW = 12;
  localparam int unsigned SelW = 65;

  typedef logic [LinePtrW-1:0] lptr_t;
  typedef logic [DescPtrW-1:0] dptr_t;
  typedef logic [WindowW-1:0] window_t;
  typedef logic [WordsW-1:0] words_t;
  typedef logic [AmountW-1:0] amount_t;

  // Block being issued
  typedef struct packed {
    logic                          active;
    logic                          first;
    logic                          taps_ok;
    lane_desc_t                    desc;
    logic [4:0]                    left;
    logic [2:0]                    grp;
    logic [7:0]                    bits;
    logic [RestW-1:0]              rest;
    logic [QuotSumW-1:0]           pend;
    logic [StepW-1:0]              step_now;
    logic [StepW-1:0]              step_rest;
    logic [Lanes-1:0][AmountW-1:0] next_now;
    logic [Lanes-1:0][AmountW-1:0] next_rest;
    logic [Lanes-1:0][OffsetW-1:0] offs_first;
    logic [Lanes-1:0][OffsetW-1:0] offs_rest;
  } issue_t;

  // Second locate stage of a group
  typedef struct packed {
    logic                          valid;
    logic                          last;
    logic [5:0]                    words;
    logic [6:0]                    kp1;
    logic [31:0]                   page;
    logic [Lanes-1:0][OffsetW-1:0] offs;
    rice_sums_t                    sums;
    grp_t                          grp;
  } loc_t;

  logic stall;
  logic en;

  // ---------------------------------------------------------------------------
  // Descriptor queue and line FIFO
  // ---------------------------------------------------------------------------

  lane_desc_t [LaneDescs-1:0] desc_q;
  dptr_t dwr_q, dapp_q, dapp_d, diss_q, diss_d;

  logic drop_q;

  assign stall = wr_valid_o && !wr_ready_i;
  assign en = !stall;

  // A block whose rest of lines is dropped keeps its entry until the drop ends
  assign desc_space_o = ((dwr_q - diss_q) < dptr_t'(LaneDescs)) &&
                        (!drop_q || (dwr_q - dapp_q) < dptr_t'(LaneDescs));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dwr_q <= '0;
    end else if (clear_i) begin
      dwr_q <= '0;
    end else if (desc_push_i) begin
      dwr_q <= dwr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_push_i) desc_q[dwr_q[DescPtrW-2:0]] <= desc_i;
  end

  // Lines wait in a RAM and move to two staged lines in front of it, and the
  // append reads only the first staged line. A push finds the first free
  // stage directly when the RAM is empty and no read is on its way, so a
  // line is usable in the cycle after its push. A line that ends one block
  // and starts the next is kept once and marked to be taken twice.
  lptr_t                 lwr_q;
  lptr_t                 lrd_q;
  logic  [LaneLines-1:0] twice_q;
  logic                  ram_we;
  logic                  ram_re;
  line_t                 ram_rdata;
  logic                  inflight_q;
  logic                  inflight_twice_q;
  line_t [          1:0] stage_q;
  logic  [          1:0] stage_twice_q;
  logic  [          1:0] stage_cnt_q;
  logic                  take;
  logic                  pop;
  logic                  has_line;
  line_t                 head;

  assign line_space_o  = (lwr_q - lrd_q) < lptr_t'(LaneLines);
  assign line_space2_o = line_space_o;
  assign has_line      = stage_cnt_q != '0;
  assign head          = stage_q[0];
  assign pop           = en && take && !stage_twice_q[0];

  // The line that arrives goes behind the staged lines kept this cycle
  logic stage_at;
  assign stage_at = stage_cnt_q[1] || (stage_cnt_q[0] && !pop);

  always_comb begin
    logic [1:0] kept;
    logic       direct;
    kept   = stage_cnt_q - 2'(pop) + 2'(inflight_q);
    direct = (lwr_q == lrd_q) && !inflight_q && kept < 2'd2;
    ram_we = line_push_i && !direct;
    ram_re = (lwr_q != lrd_q) && kept < 2'd2;
  end

  qae_ram_1r1w #(
      .Width(LineW),
      .Depth(LaneLines)
  ) u_lines (
      .clk_i  (clk_i),
      .re_i   (ram_re),
      .raddr_i(lrd_q[LinePtrW-2:0]),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(lwr_q[LinePtrW-2:0]),
      .wdata_i(line_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lwr_q            <= '0;
      lrd_q            <= '0;
      twice_q          <= '0;
      inflight_q       <= 1'b0;
      inflight_twice_q <= 1'b0;
      stage_twice_q    <= '0;
      stage_cnt_q      <= '0;
    end else if (clear_i) begin
      lwr_q            <= '0;
      lrd_q            <= '0;
      twice_q          <= '0;
      inflight_q       <= 1'b0;
      inflight_twice_q <= 1'b0;
      stage_twice_q    <= '0;
      stage_cnt_q      <= '0;
    end else begin
      logic [1:0] cnt;
      logic [1:0] twice;
      cnt   = stage_cnt_q;
      twice = stage_twice_q;
      if (ram_we) begin
        lwr_q <= lwr_q + 1'b1;
        twice_q[lwr_q[LinePtrW-2:0]] <= line_push2_i;
      end
      if (ram_re) lrd_q <= lrd_q + 1'b1;
      inflight_q       <= ram_re;
      inflight_twice_q <= twice_q[lrd_q[LinePtrW-2:0]];

      // First use of a line taken twice
      if (en && take && twice[0]) twice[0] = 1'b0;
      if (pop) begin
        twice = {1'b0, twice[1]};
        cnt   = cnt - 1'b1;
      end
      if (inflight_q) begin
        twice[stage_at] = inflight_twice_q;
        cnt = cnt + 1'b1;
      end else if (line_push_i && !ram_we) begin
        twice[stage_at] = line_push2_i;
        cnt = cnt + 1'b1;
      end
      stage_twice_q <= twice;
      stage_cnt_q   <= cnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) stage_q[0] <= stage_q[1];
    if (inflight_q) begin
      stage_q[stage_at] <= ram_rdata;
    end else if (line_push_i && !ram_we) begin
      stage_q[stage_at] <= line_i;
    end
  end

  // A block is in the window once the append side has passed it
  function automatic logic appended(dptr_t app, dptr_t ptr);
    dptr_t ahead;
    ahead = app - ptr;
    return (ahead != '0) && (ahead <= dptr_t'(LaneDescs));
  endfunction

  // Binary value of a one-hot quotient sum, one OR tree per result bit
  function automatic logic [QuotSumW-1:0] sum_value(logic [64:0] onehot);
    logic [QuotSumW-1:0] value;
    logic [64:0] mask;
    for (int b = 0; b < QuotSumW; b++) begin
      for (int m = 0; m < 65; m++) mask[m] = ((m >> b) & 1) != 0;
      value[b] = |(onehot & mask);
    end
    return value;
  endfunction

  function automatic amount_t clamp(logic [RestW:0] value);
    return (value > (RestW + 1)'(2 ** AmountW - 1)) ? '1 : amount_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Issue decision
  // ---------------------------------------------------------------------------

  // The window holds whole stream words from bit 0, and the bits in use start
  // at off_q, so the logical fill is the word count less that offset
  window_t             win_q;
  words_t              words_q;
  logic    [      5:0] off_q;
  logic    [FillW-1:0] fill;

  assign fill = {words_q, 6'd0} - FillW'(off_q);
  issue_t cur_q, cur_d;
  rice_taps_t taps_q, taps_d;

  logic       [2:0] cnt;
  logic             last;
  logic             too_long;
  logic             cur_in;
  logic             issue_ready;
  logic             fire;
  amount_t          amount;

  // Next block to load into the issue stage
  dptr_t            nxt_ptr;
  logic             nxt_valid;
  lane_desc_t       nxt_desc;
  issue_t           fresh;

  assign cnt = (cur_q.left > 5'd4) ? 3'd4 : 3'(cur_q.left);
  assign last = (5'(cnt) == cur_q.left);
  assign cur_in = appended(dapp_q, diss_q);

  // A legal block ends at most 575 bits past the start of its last group, so a
  // longer rest means a payload that is too long. That group issues without
  // the rest, and the payload check reports it.
  assign too_long = cur_q.rest > RestW'(RiceNeed);

  always_comb begin
    logic [9:0] need;
    logic       enough;
    unique case (cnt)
      3'd1: need = {2'b00, cur_q.bits};
      3'd2: need = {1'b0, cur_q.bits, 1'b0};
      3'd3: need = {2'b00, cur_q.bits} + {1'b0, cur_q.bits, 1'b0};
      default: need = {cur_q.bits, 2'b00};
    endcase
    unique case (cur_q.desc.mode)
      BlkRice:   enough = fill >= FillW'(RiceNeed);
      BlkPacked: enough = fill >= FillW'(need);
      default:   enough = fill >= FillW'(cur_q.desc.width);
    endcase
    if (last) issue_ready = cur_in || (too_long && enough);
    else issue_ready = cur_in || enough;
    if (cur_q.desc.mode == BlkRice && !cur_q.taps_ok) issue_ready = 1'b0;
    issue_ready = issue_ready && cur_q.active;
  end

  assign fire = en && run_i && issue_ready;
  assign amount = last ? clamp(
      (RestW + 1)'(cur_q.rest)
  ) : amount_t'(cur_q.step_now) + amount_t'(cur_q.pend);

  assign nxt_ptr = cur_q.active ? diss_q + 1'b1 : diss_q;
  assign nxt_valid = nxt_ptr != dwr_q;
  assign nxt_desc = desc_q[nxt_ptr[DescPtrW-2:0]];

  // ---------------------------------------------------------------------------
  // Rice code words of the issued group
  // ---------------------------------------------------------------------------

  rice_sums_t sums;
  logic [16:0] first_sum;

  // The first group starts with the raw value, so its sum after word 0 is zero
  qae_pagedec_rice_step #(
      .InW(1)
  ) u_rice0 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sum_i (1'b1),
      .taps_i(taps_q.t0),
      .sum_o (first_sum)
  );

  assign sums.s0 = cur_q.first ? 17'd1 : first_sum;

  qae_pagedec_rice_step #(
      .InW(SpanW)
  ) u_rice1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sum_i (sums.s0),
      .taps_i(taps_q.t1),
      .sum_o (sums.s1)
  );

  qae_pagedec_rice_step #(
      .InW(2 * SpanW - 1)
  ) u_rice2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sum_i (sums.s1),
      .taps_i(taps_q.t2),
      .sum_o (sums.s2)
  );

  qae_pagedec_rice_step #(
      .InW(3 * SpanW - 2)
  ) u_rice3 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sum_i (sums.s2),
      .taps_i(taps_q.t3),
      .sum_o (sums.s3)
  );

  // ---------------------------------------------------------------------------
  // Taps of the next group
  // ---------------------------------------------------------------------------

  // Each tap is cut from the window at the start of the next group's slot.
  // After a group inside a block the span is 64 bits wider and the quotient
  // sum picks the tap out of it as a one-hot select, so the sum never reaches
  // a binary shifter. After a block's last group the taps are those of the
  // next block's first group, and a block whose taps could not be cut in
  // time cuts them itself in a cycle in which it does not issue.
  logic [Lanes-1:0][OffsetW-1:0] fresh_offs;
  logic [80:0] span0;
  logic [96:0] span1;
  logic [112:0] span2;
  logic [128:0] span3;
  logic next_taps_ok;

  amount_t [Lanes-1:0] at;

  // Positions are counted from the window's first bit in use, off_q
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      logic [RestW:0] pos;
      if (issue_ready && !last) begin
        pos = (RestW + 1)'(cur_q.next_now[j]) + (RestW + 1)'(cur_q.pend);
      end else if (issue_ready) begin
        pos = (RestW + 1)'(cur_q.rest) + (RestW + 1)'(fresh_offs[j]);
      end else begin
        pos = (RestW + 1)'(cur_q.offs_first[j]);
      end
      at[j] = clamp(pos + (RestW + 1)'(off_q));
    end
  end

  qae_pagedec_shift #(
      .InW (WindowW),
      .OutW(81),
      .AmtW(AmountW)
  ) u_span0 (
      .data_i  (win_q),
      .amount_i(at[0]),
      .data_o  (span0)
  );

  qae_pagedec_shift #(
      .InW (WindowW),
      .OutW(97),
      .AmtW(AmountW)
  ) u_span1 (
      .data_i  (win_q),
      .amount_i(at[1]),
      .data_o  (span1)
  );

  qae_pagedec_shift #(
      .InW (WindowW),
      .OutW(113),
      .AmtW(AmountW)
  ) u_span2 (
      .data_i  (win_q),
      .amount_i(at[2]),
      .data_o  (span2)
  );

  qae_pagedec_shift #(
      .InW (WindowW),
      .OutW(129),
      .AmtW(AmountW)
  ) u_span3 (
      .data_i  (win_q),
      .amount_i(at[3]),
      .data_o  (span3)
  );

  assign next_taps_ok = nxt_valid && (appended(
      dapp_q, nxt_ptr
  ) || ((RestW + 1)'(fill) >= (RestW + 1)'(cur_q.rest) + (RestW + 1)'(FirstTapsNeed)));

  // The quotient sum picks each tap out of its span in two steps, first by
  // its multiple of eight and then by the rest, which needs about a third of
  // the terms of one 65-way select.
  logic [SelW/8:0] coarse;
  logic [     7:0] fine;

  always_comb begin
    coarse = '0;
    fine   = '0;
    for (int q = 0; q < SelW; q++) begin
      coarse[q/8] = coarse[q/8] | sums.s3[q];
      fine[q%8]   = fine[q%8] | sums.s3[q];
    end
  end

  always_comb begin
    rice_taps_t sel;
    logic [Lanes-1:0][SpanW+16*(Lanes-1)+SelW-2+7:0] spans;
    logic [Lanes-1:0][SpanW+16*(Lanes-1)+6:0] near;
    logic [Lanes-1:0][SpanW+16*(Lanes-1)-1:0] tap;
    spans = '0;
    spans[0] = $bits(spans[0])'(span0);
    spans[1] = $bits(spans[1])'(span1);
    spans[2] = $bits(spans[2])'(span2);
    spans[3] = $bits(spans[3])'(span3);
    near = '0;
    tap = '0;
    for (int j = 0; j < Lanes; j++) begin
      for (int b = 0; b < SpanW + 16 * j + 7; b++) begin
        for (int c = 0; c <= SelW / 8; c++) near[j][b] = near[j][b] | (coarse[c] & spans[j][b+8*c]);
      end
      for (int b = 0; b < SpanW + 16 * j; b++) begin
        for (int f = 0; f < 8; f++) tap[j][b] = tap[j][b] | (fine[f] & near[j][b+f]);
      end
    end
    sel.t0 = tap[0][16:0];
    sel.t1 = tap[1][32:0];
    sel.t2 = tap[2][48:0];
    sel.t3 = tap[3][64:0];

    taps_d = taps_q;
    if (fire && !last) begin
      taps_d = sel;
    end else if (fire || (cur_q.active && !cur_q.taps_ok)) begin
      taps_d.t0 = span0[16:0];
      taps_d.t1 = span1[32:0];
      taps_d.t2 = span2[48:0];
      taps_d.t3 = span3[64:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Issue state
  // ---------------------------------------------------------------------------

  // A new block's state, with its shift amounts worked out once
  always_comb begin
    logic [6:0] kp1;
    logic [7:0] width;
    logic [StepW-1:0] step_first;
    logic [StepW-1:0] step_rest;
    kp1 = 7'(nxt_desc.param[5:0]) + 7'd1;
    width = nxt_desc.width;
    fresh = '0;
    fresh.active = 1'b1;
    fresh.first = 1'b1;
    fresh.desc = nxt_desc;
    fresh.left = nxt_desc.count;
    fresh.bits = (nxt_desc.param > 8'd128) ? 8'd128 : nxt_desc.param;
    fresh.rest = {nxt_desc.words, 6'd0};
    for (int j = 0; j < Lanes; j++) begin
      fresh.offs_rest[j]  = OffsetW'(j * int'(kp1));
      fresh.offs_first[j] = (j == 0) ? '0 : OffsetW'(int'(width) + (j - 1) * int'(kp1));
    end
    unique case (nxt_desc.mode)
      BlkRice: begin
        step_first = StepW'(width) + StepW'(3 * int'(kp1));
        step_rest  = StepW'(4 * int'(kp1));
      end
      BlkPacked: begin
        step_first = {fresh.bits, 2'b00};
        step_rest  = {fresh.bits, 2'b00};
      end
      default: begin
        step_first = '0;
        step_rest  = '0;
      end
    endcase
    fresh.step_now  = step_first;
    fresh.step_rest = step_rest;
    for (int j = 0; j < Lanes; j++) begin
      fresh.next_now[j]  = AmountW'(step_first) + AmountW'(fresh.offs_rest[j]);
      fresh.next_rest[j] = AmountW'(step_rest) + AmountW'(fresh.offs_rest[j]);
    end
    fresh_offs = fresh.offs_first;
  end

  always_comb begin
    logic [RestW:0] rest_left;
    cur_d = cur_q;
    diss_d = diss_q;
    rest_left = (RestW + 1)'(cur_q.rest) - (RestW + 1)'(amount);

    if (fire && !last) begin
      cur_d.left = cur_q.left - 5'(cnt);
      cur_d.grp = cur_q.grp + 1'b1;
      cur_d.first = 1'b0;
      cur_d.taps_ok = 1'b1;
      cur_d.step_now = cur_q.step_rest;
      cur_d.next_now = cur_q.next_rest;
      cur_d.pend = (cur_q.desc.mode == BlkRice) ? sum_value(sums.s3) : '0;
      cur_d.rest = rest_left[RestW] ? '0 : rest_left[RestW-1:0];
    end else if (fire) begin
      // Last group, the next block moves in
      diss_d = diss_q + 1'b1;
      cur_d  = '0;
      if (nxt_valid) begin
        cur_d = fresh;
        cur_d.taps_ok = next_taps_ok;
      end
    end else if (!cur_q.active && nxt_valid) begin
      cur_d = fresh;
    end else if (cur_q.active && !cur_q.taps_ok) begin
      cur_d.taps_ok = cur_in || (fill >= FillW'(FirstTapsNeed));
    end
  end

  // ---------------------------------------------------------------------------
  // Window and append
  // ---------------------------------------------------------------------------

  // The head line goes in behind the words kept after this cycle's shift. A
  // block's first line is shifted down to its first payload word and its last
  // line is cut at the payload end, so the next block follows without a gap.
  // The append side reads only the payload geometry of its block
  /* verilator lint_off UNUSEDSIGNAL */
  lane_desc_t       app_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             app_valid;
  logic             drop_now;
  logic             block_end;
  logic       [3:0] count;
  logic       [2:0] app_line_q;
  logic       [2:0] app_line_d;
  logic       [5:0] app_words_q;
  logic       [5:0] app_words_d;
  window_t          win_d;
  words_t           words_d;
  logic       [5:0] off_d;

  assign app_valid = dapp_q != dwr_q;
  assign app_desc  = desc_q[dapp_q[DescPtrW-2:0]];

  // Shifts by whole words, largest step first
  function automatic window_t drop_words(window_t data, logic [3:0] words);
    window_t stage;
    stage = data;
    for (int k = 3; k >= 0; k--) begin
      if (words[k]) stage = stage >> (WordW << k);
    end
    return stage;
  endfunction

  function automatic window_t place_words(line_t data, logic [3:0] words);
    window_t stage;
    stage = window_t'(data);
    for (int k = 0; k < 4; k++) begin
      if (words[k]) stage = stage << (WordW << k);
    end
    return stage;
  endfunction

  always_comb begin
    logic [FillW-1:0] total;
    words_t kept;
    logic [3:0] skip;
    logic [5:0] left_words;
    line_t piece;

    // The drop is in whole words and the rest of the shift moves the offset.
    // A shift past the fill or past 1,023 bits empties the window. Legal
    // groups shift by at most 711 bits with the offset, so both happen only
    // in a block whose payload is too long, and its error is reported anyway.
    total = FillW'(amount) + FillW'(off_q);
    kept  = words_q;
    off_d = off_q;
    win_d = win_q;
    if (fire) begin
      win_d = drop_words(win_q, total[9:6]);
      if (total >= {words_q, 6'd0} || total[10]) begin
        win_d = '0;
        kept  = '0;
        off_d = '0;
      end else begin
        kept  = words_q - WordsW'(total[10:6]);
        off_d = total[5:0];
      end
    end

    skip = (app_line_q == '0) ? {1'b0, app_desc.start} : 4'd0;
    left_words = app_desc.words - app_words_q;
    count = (left_words < 6'(LineWords - skip)) ? 4'(left_words) : 4'(LineWords) - skip;
    block_end = app_line_q + 1'b1 == app_desc.lines;

    dapp_d = dapp_q;
    app_line_d = app_line_q;
    app_words_d = app_words_q;
    take = 1'b0;

    if (app_valid && app_desc.lines == '0) begin
      dapp_d = dapp_q + 1'b1;
    end else if (app_valid && has_line && (drop_now || kept <= WordsW'(KeepWords))) begin
      take = 1'b1;
      app_line_d = app_line_q + 1'b1;
      app_words_d = app_words_q + 6'(count);
      if (block_end) begin
        dapp_d = dapp_q + 1'b1;
        app_line_d = '0;
        app_words_d = '0;
      end
    end

    piece = head;
    for (int k = 2; k >= 0; k--) begin
      if (skip[k]) piece = piece >> (WordW << k);
    end
    for (int w = 0; w < LineWords; w++) begin
      if (4'(w) >= count) piece[w*WordW+:WordW] = '0;
    end
    words_d = kept;
    if (take && !drop_now) begin
      win_d   = win_d | place_words(piece, kept[3:0]);
      words_d = kept + WordsW'(count);
    end
  end

  // The drop starts in the cycle of the too long group and ends with its block
  logic drop_next;
  assign drop_now  = drop_q || (fire && last && !cur_in);
  assign drop_next = (take && block_end) ? 1'b0 : drop_now;

  // ---------------------------------------------------------------------------
  // Second locate stage input
  // ---------------------------------------------------------------------------

  // Group bits from the group start, for the field cut
  line_t                group_win;
  logic  [QuotSumW-1:0] group_at;

  assign group_at = QuotSumW'(off_q) + cur_q.pend;

  qae_pagedec_shift #(
      .InW (WindowW),
      .OutW(LineW),
      .AmtW(QuotSumW)
  ) u_group (
      .data_i  (win_q),
      .amount_i(group_at),
      .data_o  (group_win)
  );

  loc_t l2_q, l2_d;
  grp_t x_d;
  logic x_valid_d;
  logic [UsedW-1:0] used_q, used_d;

  always_comb begin
    logic [6:0] kp1;
    kp1 = 7'(cur_q.desc.param[5:0]) + 7'd1;

    l2_d = '0;
    l2_d.valid = fire;
    l2_d.last = last;
    l2_d.words = cur_q.desc.words;
    l2_d.kp1 = kp1;
    l2_d.page = cur_q.desc.page;
    l2_d.offs = cur_q.first ? cur_q.offs_first : cur_q.offs_rest;
    l2_d.sums = sums;
    l2_d.grp.ctx = 1'b0;
    l2_d.grp.rot = cur_q.desc.rot;
    l2_d.grp.mode = cur_q.desc.mode;
    l2_d.grp.first = cur_q.first;
    l2_d.grp.count = cnt;
    l2_d.grp.width = cur_q.desc.width;
    l2_d.grp.k = cur_q.desc.param[5:0];
    l2_d.grp.is_signed = cur_q.desc.is_signed;
    l2_d.grp.slot = cur_q.desc.slot;
    l2_d.grp.quad = cur_q.desc.quad + QuadW'(cur_q.grp);
    l2_d.grp.win = group_win;
    for (int j = 0; j < Lanes; j++) begin
      l2_d.grp.len[j]   = (cur_q.desc.mode == BlkPacked) ? cur_q.bits : cur_q.desc.width;
      l2_d.grp.shift[j] = (cur_q.desc.mode == BlkPacked) ? 9'(j * int'(cur_q.bits)) : 9'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q       <= '0;
      diss_q      <= '0;
      dapp_q      <= '0;
      app_line_q  <= '0;
      app_words_q <= '0;
      drop_q      <= 1'b0;
      words_q     <= '0;
      off_q       <= '0;
      win_q       <= '0;
      l2_q        <= '0;
      used_q      <= '0;
    end else if (clear_i) begin
      cur_q       <= '0;
      diss_q      <= '0;
      dapp_q      <= '0;
      app_line_q  <= '0;
      app_words_q <= '0;
      drop_q      <= 1'b0;
      words_q     <= '0;
      off_q       <= '0;
      win_q       <= '0;
      l2_q        <= '0;
      used_q      <= '0;
    end else if (en) begin
      cur_q       <= cur_d;
      diss_q      <= diss_d;
      dapp_q      <= dapp_d;
      app_line_q  <= app_line_d;
      app_words_q <= app_words_d;
      drop_q      <= drop_next;
      words_q     <= words_d;
      off_q       <= off_d;
      win_q       <= win_d;
      l2_q        <= l2_d;
      used_q      <= used_d;
    end
  end

  // Taps need no reset, because a block cuts its own before its first group
  always_ff @(posedge clk_i) begin
    if (en) taps_q <= taps_d;
  end

  // ---------------------------------------------------------------------------
  // Second locate stage: Rice field positions and the payload check
  // ---------------------------------------------------------------------------

  logic     l2_err;
  err_loc_t l2_loc;

  always_comb begin
    logic [   Lanes-1:0][QuotSumW-1:0] total;
    logic [QuotSumW-1:0]               last_total;
    logic [        64:0]               last_sum;
    logic [ OffsetW-1:0]               last_offs;
    logic [   UsedW-1:0]               group_end;
    logic [   UsedW-1:0]               used_end;
    logic [   UsedW-1:0]               payload_end;
    logic                              missing;
    logic                              rice;
    logic                              lone_value;
    logic [         1:0]               idx;

    x_d = l2_q.grp;
    x_valid_d = l2_q.valid;
    rice = l2_q.valid && (l2_q.grp.mode == BlkRice);

    total[0] = sum_value(65'(l2_q.sums.s0));
    total[1] = sum_value(65'(l2_q.sums.s1));
    total[2] = sum_value(65'(l2_q.sums.s2));
    total[3] = sum_value(l2_q.sums.s3);

    if (l2_q.grp.mode == BlkRice) begin
      for (int j = 0; j < Lanes; j++) begin
        x_d.shift[j] = 9'(l2_q.offs[j]) + 9'(total[j]) + 9'd1;
        x_d.len[j]   = 8'(l2_q.grp.k);
        x_d.quot[j]  = (j == 0) ? 5'(total[0]) : 5'(total[j] - total[j-1]);
      end
      if (l2_q.grp.first) begin
        x_d.shift[0] = '0;
        x_d.len[0]   = l2_q.grp.width;
        x_d.quot[0]  = '0;
      end
    end

    // Bits used through this group against the block's payload words
    idx = 2'(l2_q.grp.count - 1'b1);
    unique case (idx)
      2'd0: last_sum = 65'(l2_q.sums.s0);
      2'd1: last_sum = 65'(l2_q.sums.s1);
      2'd2: last_sum = 65'(l2_q.sums.s2);
      default: last_sum = l2_q.sums.s3;
    endcase
    last_total = total[idx];
    last_offs = l2_q.offs[idx];
    lone_value = l2_q.grp.first && (l2_q.grp.count == 3'd1);
    missing = !lone_value && (last_sum == '0);
    group_end = lone_value ? UsedW'(l2_q.grp.width) :
                UsedW'(last_offs) + UsedW'(last_total) + UsedW'(l2_q.kp1);
    used_end = (l2_q.grp.first ? '0 : used_q) + group_end;
    payload_end = {l2_q.words, 6'd0};

    used_d = used_q;
    l2_err = 1'b0;
    l2_loc = '0;
    if (rice) begin
      used_d = used_end;
      if (missing || used_end > payload_end ||
          (l2_q.last && (used_end + UsedW'(64)) <= payload_end)) begin
        l2_err = 1'b1;
      end
      l2_loc = '{slot: l2_q.grp.slot, page: l2_q.page};
    end
  end

  // ---------------------------------------------------------------------------
  // Value reconstruction and the quad output
  // ---------------------------------------------------------------------------

  qae_pagedec_recon u_recon (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .en_i      (en),
      .in_valid_i(x_valid_d),
      .in_i      (x_d),
      .wr_valid_o(wr_valid_o),
      .wr_o      (wr_o)
  );

  // First error of the lane
  logic     err_q;
  err_loc_t err_loc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q     <= 1'b0;
      err_loc_q <= '0;
    end else if (clear_i) begin
      err_q     <= 1'b0;
      err_loc_q <= '0;
    end else if (en && !err_q && l2_err) begin
      err_q     <= 1'b1;
      err_loc_q <= l2_loc;
    end
  end

  assign err_o     = err_q;
  assign err_loc_o = err_loc_q;

  // Checks
  `QAE_ASSERT(line_fifo_bound_a, (lwr_q - lrd_q) <= lptr_t'(LaneLines))
  `QAE_ASSERT(line_stage_bound_a, (stage_cnt_q + 2'(inflight_q)) <= 2'd2)
  `QAE_ASSERT(line_stage_order_a, (line_push_i && !ram_we) |-> (lwr_q == lrd_q && !inflight_q))
  `QAE_ASSERT(line_take_staged_a, take |-> has_line)
  `QAE_ASSERT(desc_queue_bound_a, (dwr_q - diss_q) <= dptr_t'(LaneDescs))
  `QAE_ASSERT(line_push_space_a, line_push_i |-> (line_push2_i ? line_space2_o : line_space_o))
  `QAE_ASSERT(desc_push_space_a, desc_push_i |-> desc_space_o)
  `QAE_ASSERT(fill_bound_a, words_q <= WordsW'(WindowWords))
  `QAE_ASSERT(offset_in_word_a, (words_q == '0) |-> (off_q == '0))
  `QAE_ASSERT(window_clean_a, (win_q >> {words_q, 6'd0}) == '0)
  `QAE_ASSERT(issue_has_desc_a, cur_q.active |-> (dwr_q != diss_q))
  `QAE_ASSERT(append_ahead_a,
              (drop_q || err_q || l2_err) || ((dapp_q - diss_q) <= (dwr_q - diss_q)))
  `QAE_ASSERT(block_bits_a,
              (take && !drop_now && block_end) |-> (app_words_q + 6'(count) == app_desc.words))
  `QAE_ASSERT(last_rest_in_a,
              (fire && last && cur_in && !(err_q || l2_err)) |-> (RestW'(fill) >= cur_q.rest))
  `QAE_ASSERT(packed_no_pend_a, (cur_q.active && cur_q.desc.mode != BlkRice) |-> (cur_q.pend == '0))
  `QAE_ASSERT_HANDSHAKE(wr_hs, wr_valid_o, wr_ready_i, wr_o, clk_i, (rst_ni && !clear_i))
  `QAE_COVER(block_switch_gapless_c, fire && last && nxt_valid && next_taps_ok)
  `QAE_COVER(taps_cut_late_c, cur_q.active && cur_q.desc.mode == BlkRice && !cur_q.taps_ok)

endmodule
