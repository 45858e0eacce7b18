// Decode lane: block contexts, payload line FIFO and value location.
// Each context holds its block's payload in a bit window that starts at the
// next group, so the lane issues one group of up to four values per cycle from
// the older context while the younger one loads. A Rice group finds its four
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

  localparam int unsigned PtrW = 6;
  localparam int unsigned NumCtx = 2;

  // A Rice group may need 648 window bits: 64 pending, 256 for its own code
  // words beyond the quotients, 64 of quotients, then the next group's taps.
  // Room for a whole line above that keeps the window from running dry.
  localparam int unsigned RiceNeed = 648;
  localparam int unsigned FirstTapsNeed = 257;
  localparam int unsigned WindowW = RiceNeed + LineW;
  localparam int unsigned FillW = $clog2(WindowW + 1);
  localparam int unsigned StepW = 10;
  localparam int unsigned AmountW = 9;
  localparam int unsigned OffsetW = 8;
  localparam int unsigned UsedW = 12;
  localparam int unsigned WideTapW = 4 * SpanW - 3;

  typedef logic [PtrW-1:0] lptr_t;
  typedef logic [WindowW-1:0] window_t;

  typedef struct packed {
    logic                          active;
    logic                          first;
    logic                          taps_ok;
    lane_desc_t                    desc;
    lptr_t                         lp;
    logic [2:0]                    lines;
    logic [4:0]                    left;
    logic [2:0]                    grp;
    logic [7:0]                    bits;
    logic [FillW-1:0]              fill;
    logic [QuotSumW-1:0]           pend;
    logic [StepW-1:0]              step_now;
    logic [StepW-1:0]              step_rest;
    logic [Lanes-1:0][AmountW-1:0] next_now;
    logic [Lanes-1:0][AmountW-1:0] next_rest;
    logic [Lanes-1:0][OffsetW-1:0] offs_first;
    logic [Lanes-1:0][OffsetW-1:0] offs_rest;
  } lctx_t;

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

  logic                       stall;
  logic                       en;

  // Descriptor FIFO
  logic                       desc_valid;
  lane_desc_t                 desc_head;
  logic                       desc_pop;

  // Payload lines
  line_t      [LaneLines-1:0] line_q;
  lptr_t wr_q, rd_q, rd_d, ap_q, ap_d;

  // Contexts, their windows and Rice taps
  lctx_t [NumCtx-1:0] ctx_q, ctx_d;
  window_t [NumCtx-1:0] win_q, win_d;
  rice_taps_t [NumCtx-1:0] taps_q, taps_d;
  logic old_q, old_d;
  logic              old_taps_nq;
  logic              load;
  logic              load_ctx;

  // Issue from the older context
  lctx_t             cur;
  window_t           cur_win;
  rice_taps_t        cur_taps;
  logic       [ 2:0] cnt;
  logic              issue_ready;
  logic              fire;
  rice_sums_t        sums;
  logic       [16:0] first_sum;

  // Locate stages
  loc_t l2_q, l2_d;
  grp_t x_d;
  logic x_valid_d;
  logic [UsedW-1:0] used_q, used_d;

  logic     err_q;
  err_loc_t err_loc_q;
  logic     l2_err;
  err_loc_t l2_loc;

  assign stall = wr_valid_o && !wr_ready_i;
  assign en    = !stall;

  qae_fifo #(
      .T    (lane_desc_t),
      .Depth(LaneDescs)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (desc_push_i),
      .in_ready_o (desc_space_o),
      .in_data_i  (desc_i),
      .out_valid_o(desc_valid),
      .out_ready_i(desc_pop),
      .out_data_o (desc_head),
      // Space is taken from in_ready_o
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Payload line FIFO, read at each context's own line
  // The same line may go in twice when it ends one block and starts the next
  assign line_space_o  = (wr_q - rd_q) < lptr_t'(LaneLines);
  assign line_space2_o = (wr_q - rd_q) < lptr_t'(LaneLines - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
    end else if (clear_i) begin
      wr_q <= '0;
    end else if (line_push_i) begin
      wr_q <= wr_q + (line_push2_i ? lptr_t'(2) : lptr_t'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_push_i) line_q[wr_q[2:0]] <= line_i;
    if (line_push_i && line_push2_i) line_q[wr_q[2:0]+3'd1] <= line_i;
  end

  function automatic logic line_here(lptr_t lp, lptr_t wr);
    lptr_t avail;
    avail = wr - lp;
    return (avail != '0) && !avail[PtrW-1];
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

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------

  assign cur      = ctx_q[old_q];
  assign cur_win  = win_q[old_q];
  assign cur_taps = taps_q[!old_taps_nq];
  assign cnt      = (cur.left > 5'd4) ? 3'd4 : 3'(cur.left);

  // A bit-packed or constant group may already use the line its context takes
  // in this cycle. Rice groups do not, because their taps come from the window
  // of the cycle before.
  logic                early_take;
  window_t             early_win;
  logic    [FillW-1:0] early_fill;

  always_comb begin
    line_t       line;
    logic  [8:0] skip;
    line = line_q[cur.lp[2:0]];
    skip = {cur.desc.start, 6'd0};
    early_take = (cur.desc.mode != BlkRice) && (cur.lines != '0) && line_here(cur.lp, wr_q) &&
        (cur.fill <= FillW'(WindowW - LineW));
    early_win = cur_win;
    early_fill = cur.fill;
    if (early_take && cur.lines == cur.desc.lines) begin
      early_win  = window_t'(line_t'(line >> skip));
      early_fill = FillW'(LineW) - FillW'(skip);
    end else if (early_take) begin
      early_win  = cur_win | (window_t'(line) << cur.fill);
      early_fill = cur.fill + FillW'(LineW);
    end
  end

  always_comb begin
    logic [9:0] packed_need;
    logic       all_taken;
    all_taken = (cur.lines == 3'(early_take));
    unique case (cnt)
      3'd1: packed_need = {2'b00, cur.bits};
      3'd2: packed_need = {1'b0, cur.bits, 1'b0};
      3'd3: packed_need = {2'b00, cur.bits} + {1'b0, cur.bits, 1'b0};
      default: packed_need = {cur.bits, 2'b00};
    endcase
    unique case (cur.desc.mode)
      BlkRice:   issue_ready = cur.taps_ok && (cur.fill >= FillW'(RiceNeed) || cur.lines == '0);
      BlkPacked: issue_ready = early_fill >= FillW'(packed_need) || all_taken;
      default:   issue_ready = early_fill >= FillW'(cur.desc.width) || all_taken;
    endcase
    issue_ready = issue_ready && cur.active;
  end

  assign fire = en && run_i && issue_ready;

  // Rice code words: the first group starts with the raw value, so its sum
  // after word 0 is zero
  qae_pagedec_rice_step #(
      .InW(1)
  ) u_rice0 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sum_i (1'b1),
      .taps_i(cur_taps.t0),
      .sum_o (first_sum)
  );

  assign sums.s0 = ctx_q[!old_taps_nq].first ? 17'd1 : first_sum;

  qae_pagedec_rice_step #(
      .InW(SpanW)
  ) u_rice1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sum_i (sums.s0),
      .taps_i(cur_taps.t1),
      .sum_o (sums.s1)
  );

  qae_pagedec_rice_step #(
      .InW(2 * SpanW - 1)
  ) u_rice2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sum_i (sums.s1),
      .taps_i(cur_taps.t2),
      .sum_o (sums.s2)
  );

  qae_pagedec_rice_step #(
      .InW(3 * SpanW - 2)
  ) u_rice3 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sum_i (sums.s2),
      .taps_i(cur_taps.t3),
      .sum_o (sums.s3)
  );

  // Group handed to the second stage
  always_comb begin
    logic [6:0] kp1;
    kp1 = 7'(cur.desc.param[5:0]) + 7'd1;

    l2_d = '0;
    l2_d.valid = fire;
    l2_d.last = (5'(cnt) == cur.left);
    l2_d.words = cur.desc.words;
    l2_d.kp1 = kp1;
    l2_d.page = cur.desc.page;
    l2_d.offs = cur.first ? cur.offs_first : cur.offs_rest;
    l2_d.sums = sums;
    l2_d.grp.ctx = old_q;
    l2_d.grp.mode = cur.desc.mode;
    l2_d.grp.first = cur.first;
    l2_d.grp.count = cnt;
    l2_d.grp.width = cur.desc.width;
    l2_d.grp.k = cur.desc.param[5:0];
    l2_d.grp.is_signed = cur.desc.is_signed;
    l2_d.grp.slot = cur.desc.slot;
    l2_d.grp.quad = cur.desc.quad + QuadW'(cur.grp);
    l2_d.grp.win = (cur.desc.mode == BlkRice) ? line_t'(cur_win >> cur.pend) : line_t'(early_win);
    for (int j = 0; j < Lanes; j++) begin
      l2_d.grp.len[j]   = (cur.desc.mode == BlkPacked) ? cur.bits : cur.desc.width;
      l2_d.grp.shift[j] = (cur.desc.mode == BlkPacked) ? 9'(j * int'(cur.bits)) : 9'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // Context updates
  // ---------------------------------------------------------------------------

  // A context not issuing takes one line when its window has room, and a
  // context at its first group cuts the taps of that group from the window.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void idle_update(input lctx_t c, input window_t win, input rice_taps_t taps,
                                      input line_t line, input lptr_t wr, output lctx_t n,
                                      output window_t n_win, output rice_taps_t n_taps);
    /* verilator lint_on UNUSEDSIGNAL */
    logic take;
    logic first_line;
    logic [8:0] skip;
    n = c;
    n_win = win;
    n_taps = taps;
    take = c.active && (c.lines != '0) && line_here(c.lp, wr) &&
        (c.fill <= FillW'(WindowW - LineW));
    first_line = (c.lines == c.desc.lines);
    skip = {c.desc.start, 6'd0};
    if (take) begin
      n.lp = c.lp + 1'b1;
      n.lines = c.lines - 1'b1;
      if (first_line) begin
        n_win  = window_t'(line_t'(line >> skip));
        n.fill = FillW'(LineW) - FillW'(skip);
      end else begin
        n_win  = win | (window_t'(line) << c.fill);
        n.fill = c.fill + FillW'(LineW);
      end
    end
    if (c.first) begin
      n_taps.t0 = win[SpanW-1:0];
      n_taps.t1 = 33'(win >> c.offs_first[1]);
      n_taps.t2 = 49'(win >> c.offs_first[2]);
      n_taps.t3 = 65'(win >> c.offs_first[3]);
      n.taps_ok = (c.fill >= FillW'(FirstTapsNeed)) || (c.lines == '0);
    end
  endfunction

  // Window and taps of the issuing context after its group: the window drops
  // the bits before the group's quotients, which stay pending, and the taps
  // of the next group are cut past them with the quotient sum as a one-hot
  // select, so the sum never goes through a binary shifter in this cycle.
  lctx_t      fire_ctx;
  window_t    fire_win;
  rice_taps_t fire_taps;

  always_comb begin
    logic  [FillW-1:0]                 amount;
    logic  [FillW-1:0]                 kept;
    logic                              take;
    line_t                             line;
    logic  [Lanes-1:0][WideTapW+127:0] ahead;
    logic  [Lanes-1:0][ WideTapW+63:0] ahead_pend;

    line = line_q[cur.lp[2:0]];
    amount = FillW'(cur.step_now) + FillW'(cur.pend);
    kept = (cur.fill > amount) ? cur.fill - amount : '0;
    take = (cur.lines != '0) && line_here(cur.lp, wr_q) && (kept <= FillW'(WindowW - LineW));

    fire_ctx = cur;
    fire_ctx.left = cur.left - 5'(cnt);
    fire_ctx.grp = cur.grp + 1'b1;
    fire_ctx.first = 1'b0;
    fire_ctx.taps_ok = 1'b1;
    fire_ctx.active = (cur.left != 5'(cnt));
    fire_ctx.step_now = cur.step_rest;
    fire_ctx.next_now = cur.next_rest;
    fire_ctx.pend = (cur.desc.mode == BlkRice) ? sum_value(sums.s3) : '0;
    fire_ctx.fill = kept;
    fire_win = cur_win >> amount;
    if (early_take) begin
      fire_ctx.lp = cur.lp + 1'b1;
      fire_ctx.lines = cur.lines - 1'b1;
      fire_ctx.fill = (early_fill > amount) ? early_fill - amount : '0;
      fire_win = early_win >> amount;
    end else if (take) begin
      fire_ctx.lp = cur.lp + 1'b1;
      fire_ctx.lines = cur.lines - 1'b1;
      fire_ctx.fill = kept + FillW'(LineW);
      fire_win = fire_win | (window_t'(line) << kept);
    end

    for (int j = 0; j < Lanes; j++) begin
      ahead[j] = (WideTapW + 128)'(cur_win >> cur.next_now[j]);
      ahead_pend[j] = (WideTapW + 64)'(ahead[j] >> cur.pend);
    end
    fire_taps = '0;
    for (int b = 0; b < 17; b++) fire_taps.t0[b] = |(sums.s3 & ahead_pend[0][b+:65]);
    for (int b = 0; b < 33; b++) fire_taps.t1[b] = |(sums.s3 & ahead_pend[1][b+:65]);
    for (int b = 0; b < 49; b++) fire_taps.t2[b] = |(sums.s3 & ahead_pend[2][b+:65]);
    for (int b = 0; b < 65; b++) fire_taps.t3[b] = |(sums.s3 & ahead_pend[3][b+:65]);
  end

  // A new block's context, with its shift amounts worked out once
  lctx_t fresh;

  always_comb begin
    logic [6:0] kp1;
    logic [7:0] width;
    logic [StepW-1:0] step_first;
    logic [StepW-1:0] step_rest;
    kp1 = 7'(desc_head.param[5:0]) + 7'd1;
    width = desc_head.width;
    fresh = '0;
    fresh.active = 1'b1;
    fresh.first = 1'b1;
    fresh.desc = desc_head;
    fresh.lp = ap_q;
    fresh.lines = desc_head.lines;
    fresh.left = desc_head.count;
    fresh.bits = (desc_head.param > 8'd128) ? 8'd128 : desc_head.param;
    for (int j = 0; j < Lanes; j++) begin
      fresh.offs_rest[j]  = OffsetW'(j * int'(kp1));
      fresh.offs_first[j] = (j == 0) ? '0 : OffsetW'(int'(width) + (j - 1) * int'(kp1));
    end
    unique case (desc_head.mode)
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
  end

  always_comb begin
    lctx_t      [NumCtx-1:0] upd;
    window_t    [NumCtx-1:0] upd_win;
    rice_taps_t [NumCtx-1:0] upd_taps;
    window_t                 first_win;

    for (int c = 0; c < NumCtx; c++) begin
      idle_update(ctx_q[c], win_q[c], taps_q[c], line_q[ctx_q[c].lp[2:0]], wr_q, upd[c], upd_win[c],
                  upd_taps[c]);
    end
    if (fire) begin
      upd[old_q] = fire_ctx;
      upd_win[old_q] = fire_win;
      upd_taps[old_q] = fire_taps;
    end

    old_d = old_q;
    if (ctx_q[old_q].active && !upd[old_q].active) old_d = !old_q;

    load_ctx = ctx_q[old_q].active ? !old_q : old_q;
    load = en && desc_valid && !ctx_q[load_ctx].active;
    desc_pop = load;
    ap_d = ap_q;
    // A new block takes its first line as it loads, when the line is here
    first_win = window_t'(line_t'(line_q[ap_q[2:0]] >> {desc_head.start, 6'd0}));
    if (load) begin
      upd[load_ctx] = fresh;
      upd_win[load_ctx] = '0;
      upd_taps[load_ctx] = '0;
      ap_d = ap_q + lptr_t'(desc_head.lines);
      if (fresh.lines != '0 && line_here(ap_q, wr_q)) begin
        upd_win[load_ctx] = first_win;
        upd[load_ctx].lp = ap_q + 1'b1;
        upd[load_ctx].lines = fresh.lines - 1'b1;
        upd[load_ctx].fill = FillW'(LineW) - FillW'({desc_head.start, 6'd0});
        upd[load_ctx].taps_ok = (upd[load_ctx].fill >= FillW'(FirstTapsNeed)) ||
                                (fresh.lines == 3'd1);
        upd_taps[load_ctx].t0 = first_win[SpanW-1:0];
        upd_taps[load_ctx].t1 = 33'(first_win >> fresh.offs_first[1]);
        upd_taps[load_ctx].t2 = 49'(first_win >> fresh.offs_first[2]);
        upd_taps[load_ctx].t3 = 65'(first_win >> fresh.offs_first[3]);
      end
    end

    ctx_d  = upd;
    win_d  = upd_win;
    taps_d = upd_taps;

    // Lines stay in the FIFO until a window took them
    if (upd[old_d].active && upd[old_d].lines != '0) rd_d = upd[old_d].lp;
    else if (upd[!old_d].active && upd[!old_d].lines != '0) rd_d = upd[!old_d].lp;
    else rd_d = ap_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q  <= '0;
      old_q  <= 1'b0;
      ap_q   <= '0;
      rd_q   <= '0;
      l2_q   <= '0;
      used_q <= '0;
    end else if (clear_i) begin
      ctx_q  <= '0;
      old_q  <= 1'b0;
      ap_q   <= '0;
      rd_q   <= '0;
      l2_q   <= '0;
      used_q <= '0;
    end else if (en) begin
      ctx_q  <= ctx_d;
      old_q  <= old_d;
      ap_q   <= ap_d;
      rd_q   <= rd_d;
      l2_q   <= l2_d;
      used_q <= used_d;
    end
  end

  // The Rice tap select takes its own copy of old_q, because old_q fans out
  // to every context field. It is kept inverted so that synthesis does not
  // merge it back into old_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_taps_nq <= 1'b1;
    end else if (clear_i) begin
      old_taps_nq <= 1'b1;
    end else if (en) begin
      old_taps_nq <= !old_d;
    end
  end

  // Windows and taps are cleared on load, so they need no reset
  always_ff @(posedge clk_i) begin
    if (en) begin
      win_q  <= win_d;
      taps_q <= taps_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Second locate stage: Rice field positions and the payload check
  // ---------------------------------------------------------------------------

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
  `QAE_ASSERT(line_fifo_bound_a, (wr_q - rd_q) <= lptr_t'(LaneLines))
  `QAE_ASSERT(line_push_space_a, line_push_i |-> (line_push2_i ? line_space2_o : line_space_o))
  `QAE_ASSERT(desc_push_space_a, desc_push_i |-> desc_space_o)
  `QAE_ASSERT(old_taps_copy_a, old_taps_nq == !old_q)
  `QAE_ASSERT(old_ctx_active_a, (ctx_q[0].active || ctx_q[1].active) |-> ctx_q[old_q].active)
  `QAE_ASSERT(young_ctx_first_a, ctx_q[!old_q].active |-> ctx_q[!old_q].first)
  `QAE_ASSERT(fill_bound_a,
              (ctx_q[0].fill <= FillW'(WindowW)) && (ctx_q[1].fill <= FillW'(WindowW)))
  `QAE_ASSERT(packed_no_pend_a, (cur.active && cur.desc.mode != BlkRice) |-> (cur.pend == '0))
  `QAE_ASSERT_HANDSHAKE(wr_hs, wr_valid_o, wr_ready_i, wr_o, clk_i, (rst_ni && !clear_i))

endmodule
