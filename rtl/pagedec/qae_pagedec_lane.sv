// Decode lane: block contexts, payload line FIFO and value location.
// A lane holds two block contexts and issues one group of up to four values
// per cycle from one of them. Bit-packed and constant groups are located in a
// single stage. A Rice group takes two stages (two code words each) because
// the cursor of the next group depends on all four code word lengths, so the
// two contexts take turns and together keep four values per cycle.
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

  typedef logic [PtrW-1:0] lptr_t;

  typedef struct packed {
    logic       active;
    logic       busy;
    logic       first;
    lane_desc_t desc;
    lptr_t      lp;
    logic [2:0] popped;
    logic [8:0] cur;
    logic [4:0] left;
    logic [2:0] grp;
    logic [7:0] bits;
  } lctx_t;

  // Second locate stage of a group
  typedef struct packed {
    logic       valid;
    logic       last;
    logic [8:0] pos2;
    logic [8:0] pos2k;
    grp_t       grp;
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

  // Contexts
  lctx_t [NumCtx-1:0] ctx_q, ctx_d, ctx_l1;
  lctx_t l2_next;
  logic old_q, old_d;
  logic load;
  logic load_ctx;

  // Locate stages
  logic l1_fire;
  logic l1_sel;
  loc_t l2_q, l2_d;
  grp_t     x_d;
  logic     x_valid_d;

  logic     err_q;
  err_loc_t err_loc_q;
  logic l1_err, l2_err;
  err_loc_t l1_loc, l2_loc;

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

  // Payload line FIFO, read at any context position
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

  // ---------------------------------------------------------------------------
  // First locate stage
  // ---------------------------------------------------------------------------

  // Ready when the lines the next group may touch are in the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ctx_ready(lctx_t c, lptr_t wr);
    lptr_t       avail;
    logic  [2:0] lines_left;
    logic  [2:0] need;
    avail = wr - c.lp;
    lines_left = c.desc.lines - c.popped;
    need = (lines_left > 3'd2) ? 3'd2 : lines_left;
    return c.active && !c.busy && !avail[PtrW-1] && (avail >= lptr_t'(need));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Cursor move by a number of bits, with the block end when no value is left.
  // Only the position fields of the context are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lctx_t ctx_advance(lctx_t c, logic [9:0] consumed, logic [2:0] count);
    lctx_t       n;
    logic  [9:0] next_cur;
    logic  [2:0] rest;
    n = c;
    next_cur = {1'b0, c.cur} + consumed;
    if (next_cur[9]) begin
      n.popped = c.popped + 1'b1;
      n.lp = c.lp + 1'b1;
    end
    n.cur   = next_cur[8:0];
    n.left  = c.left - 5'(count);
    n.grp   = c.grp + 1'b1;
    n.first = 1'b0;
    n.busy  = 1'b0;
    if (n.left == '0) begin
      n.active = 1'b0;
      rest = c.desc.lines - n.popped;
      n.lp = n.lp + lptr_t'(rest);
    end
    return n;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    lctx_t c;
    line_t line0, line1;
    logic  [1023:0] pair;
    line_t          win;
    logic  [   2:0] cnt;
    logic [8:0] b1, b2, b3;
    logic [ 9:0] b4;
    logic [ 9:0] consumed;
    logic [ 5:0] k;
    logic [ 7:0] w;
    logic [16:0] win_w;
    logic [32:0] win_k;
    logic [4:0] q0, q1;
    logic [8:0] end0, end1, pos2;
    logic ready0, ready1;

    ctx_l1 = ctx_q;
    l2_d = '0;
    l1_err = 1'b0;
    l1_loc = '0;

    ready0 = ctx_ready(ctx_q[0], wr_q);
    ready1 = ctx_ready(ctx_q[1], wr_q);
    l1_sel = (ready0 && ready1) ? old_q : ready1;
    l1_fire = en && run_i && (ready0 || ready1);

    c = ctx_q[l1_sel];
    line0 = line_q[c.lp[2:0]];
    line1 = line_q[c.lp[2:0]+3'd1];
    pair = {line1, line0};
    win = line_t'(pair >> c.cur);
    cnt = (c.left > 5'd4) ? 3'd4 : 3'(c.left);
    k = c.desc.param[5:0];
    w = c.desc.width;
    b1 = {1'b0, c.bits};
    b2 = {c.bits, 1'b0};
    b3 = b1 + b2;
    b4 = {c.bits, 2'b00};

    l2_d.grp.ctx = l1_sel;
    l2_d.grp.mode = c.desc.mode;
    l2_d.grp.first = c.first;
    l2_d.grp.count = cnt;
    l2_d.grp.width = w;
    l2_d.grp.k = k;
    l2_d.grp.is_signed = c.desc.is_signed;
    l2_d.grp.slot = c.desc.slot;
    l2_d.grp.quad = c.desc.quad + QuadW'(c.grp);
    l2_d.grp.win = win;
    l2_d.last = (5'(cnt) == c.left);

    // Rice: value 0 or the first code word, then one more code word
    unique case (w)
      8'd8:    win_w = win[24:8];
      8'd16:   win_w = win[32:16];
      8'd32:   win_w = win[48:32];
      default: win_w = win[80:64];
    endcase
    win_k = 33'(win >> (7'd1 + 7'(k)));
    q0 = tz17(win[16:0]);
    q1 = 5'd17;
    for (int a = 0; a <= 16; a++) begin
      if (q0 == 5'(a)) q1 = tz17(win_k[a+:17]);
    end
    if (c.first) q1 = tz17(win_w);
    end0 = c.first ? 9'(w) : (9'(q0) + 9'd1 + 9'(k));
    end1 = end0 + 9'(q1) + 9'd1 + 9'(k);
    pos2 = (cnt >= 3'd2) ? end1 : end0;

    consumed = '0;
    unique case (c.desc.mode)
      BlkPacked: begin
        for (int j = 0; j < Lanes; j++) l2_d.grp.len[j] = c.bits;
        l2_d.grp.shift[0] = '0;
        l2_d.grp.shift[1] = b1;
        l2_d.grp.shift[2] = b2;
        l2_d.grp.shift[3] = b3;
        unique case (cnt)
          3'd1: consumed = {1'b0, b1};
          3'd2: consumed = {1'b0, b2};
          3'd3: consumed = {1'b0, b3};
          default: consumed = b4;
        endcase
      end
      BlkRice: begin
        l2_d.grp.shift[0] = c.first ? 9'd0 : (9'(q0) + 9'd1);
        l2_d.grp.len[0] = c.first ? w : 8'(k);
        l2_d.grp.quot[0] = c.first ? 5'd0 : q0;
        l2_d.grp.shift[1] = end0 + 9'(q1) + 9'd1;
        l2_d.grp.len[1] = 8'(k);
        l2_d.grp.quot[1] = q1;
        l2_d.pos2 = pos2;
        l2_d.pos2k = pos2 + 9'd1 + 9'(k);
        if ((!c.first && q0 == 5'd17) || (cnt >= 3'd2 && q1 == 5'd17)) l1_err = 1'b1;
      end
      default: begin
        for (int j = 0; j < Lanes; j++) l2_d.grp.len[j] = w;
      end
    endcase

    if (l1_fire) begin
      l2_d.valid = 1'b1;
      if (c.desc.mode == BlkRice) begin
        ctx_l1[l1_sel].busy = 1'b1;
      end else begin
        ctx_l1[l1_sel] = ctx_advance(c, consumed, cnt);
      end
      l1_loc = '{slot: c.desc.slot, page: c.desc.page};
    end else begin
      l1_err = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Second locate stage: Rice code words 2 and 3 and the cursor update
  // ---------------------------------------------------------------------------

  always_comb begin
    lctx_t        c;
    logic  [16:0] win_2;
    logic  [32:0] win_3;
    logic [4:0] q2, q3;
    logic [8:0] end2, end3, consumed;
    logic  [ 5:0] k;
    lctx_t        n;
    logic  [11:0] abs_bits;
    logic  [11:0] end_bits;
    logic         rice;

    x_d = l2_q.grp;
    x_valid_d = l2_q.valid;
    l2_err = 1'b0;
    l2_loc = '0;
    c = ctx_q[l2_q.grp.ctx];
    k = l2_q.grp.k;
    rice = l2_q.valid && (l2_q.grp.mode == BlkRice);

    win_2 = 17'(l2_q.grp.win >> l2_q.pos2);
    win_3 = 33'(l2_q.grp.win >> l2_q.pos2k);
    q2 = tz17(win_2);
    q3 = 5'd17;
    for (int a = 0; a <= 16; a++) begin
      if (q2 == 5'(a)) q3 = tz17(win_3[a+:17]);
    end
    end2 = l2_q.pos2 + 9'(q2) + 9'd1 + 9'(k);
    end3 = end2 + 9'(q3) + 9'd1 + 9'(k);
    unique case (l2_q.grp.count)
      3'd3: consumed = end2;
      3'd4: consumed = end3;
      default: consumed = l2_q.pos2;
    endcase

    if (l2_q.grp.mode == BlkRice) begin
      x_d.shift[2] = l2_q.pos2 + 9'(q2) + 9'd1;
      x_d.len[2]   = 8'(k);
      x_d.quot[2]  = q2;
      x_d.shift[3] = end2 + 9'(q3) + 9'd1;
      x_d.len[3]   = 8'(k);
      x_d.quot[3]  = q3;
    end

    // Payload bits used so far against the block's payload words
    n = ctx_advance(c, 10'(consumed), l2_q.grp.count);
    l2_next = n;
    abs_bits = {n.popped, n.cur};
    end_bits = {3'd0, c.desc.start, 6'd0} + {c.desc.words, 6'd0};
    if (rice) begin
      if ((l2_q.grp.count >= 3'd3 && q2 == 5'd17) ||
          (l2_q.grp.count == 3'd4 && q3 == 5'd17) ||
          abs_bits > end_bits ||
          (l2_q.last && (abs_bits + 12'd64) <= end_bits)) begin
        l2_err = 1'b1;
      end
      l2_loc = '{slot: c.desc.slot, page: c.desc.page};
    end
  end

  // Context updates from both stages, then loads into a free context
  always_comb begin
    lctx_t              fresh;
    logic  [       7:0] bits;
    lctx_t [NumCtx-1:0] upd;

    upd = ctx_l1;
    if (l2_q.valid && l2_q.grp.mode == BlkRice) upd[l2_q.grp.ctx] = l2_next;

    old_d = old_q;
    if (ctx_q[old_q].active && !upd[old_q].active) old_d = !old_q;

    load_ctx = ctx_q[old_q].active ? !old_q : old_q;
    load = en && desc_valid && !ctx_q[load_ctx].active;
    desc_pop = load;
    ap_d = ap_q;
    bits = (desc_head.param > 8'd128) ? 8'd128 : desc_head.param;
    fresh = '0;
    fresh.active = 1'b1;
    fresh.first = 1'b1;
    fresh.desc = desc_head;
    fresh.lp = ap_q;
    fresh.cur = {desc_head.start, 6'd0};
    fresh.left = desc_head.count;
    fresh.bits = bits;
    if (load) begin
      upd[load_ctx] = fresh;
      ap_d = ap_q + lptr_t'(desc_head.lines);
    end

    ctx_d = upd;
    rd_d  = upd[old_d].active ? upd[old_d].lp : ap_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      old_q <= 1'b0;
      ap_q  <= '0;
      rd_q  <= '0;
      l2_q  <= '0;
    end else if (clear_i) begin
      ctx_q <= '0;
      old_q <= 1'b0;
      ap_q  <= '0;
      rd_q  <= '0;
      l2_q  <= '0;
    end else if (en) begin
      ctx_q <= ctx_d;
      old_q <= old_d;
      ap_q  <= ap_d;
      rd_q  <= rd_d;
      l2_q  <= l2_d;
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
    end else if (en && !err_q) begin
      if (l2_err) begin
        err_q     <= 1'b1;
        err_loc_q <= l2_loc;
      end else if (l1_err) begin
        err_q     <= 1'b1;
        err_loc_q <= l1_loc;
      end
    end
  end

  assign err_o     = err_q;
  assign err_loc_o = err_loc_q;

  // Checks
  `QAE_ASSERT(line_fifo_bound_a, (wr_q - rd_q) <= lptr_t'(LaneLines))
  `QAE_ASSERT(line_push_space_a, line_push_i |-> (line_push2_i ? line_space2_o : line_space_o))
  `QAE_ASSERT(desc_push_space_a, desc_push_i |-> desc_space_o)
  `QAE_ASSERT(old_ctx_active_a, (ctx_q[0].active || ctx_q[1].active) |-> ctx_q[old_q].active)
  `QAE_ASSERT(rice_busy_a, (l2_q.valid && l2_q.grp.mode == BlkRice) |-> ctx_q[l2_q.grp.ctx].busy)
  `QAE_ASSERT_HANDSHAKE(wr_hs, wr_valid_o, wr_ready_i, wr_o, clk_i, (rst_ni && !clear_i))

endmodule
