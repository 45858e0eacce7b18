// Page and block header parser with block dispatch to the decode lanes.
// We work on one column at a time through a three-line window of its stream
// and keep a saved context per column, switching when the active column waits
// for memory, value store space or null entries. Each cycle handles one item
// (page header, bitmap word or block header) and forwards payload lines to the
// lane that decodes the block, so headers sit behind the payload of the block
// before them. The format checks on what is parsed run in qae_pagedec_check.
`include "qae_assert.svh"

module qae_pagedec_parse
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   clear_i,
    input  logic                                   run_i,
    input  scan_cfg_t                              cfg_i,
    input  logic         [         2:0]            region_log2_i,
    // Stream buffer
    output logic                                   buf_re_o,
    output logic         [BufAddrW-1:0]            buf_raddr_o,
    input  line_t                                  buf_rdata_i,
    input  line_cnt_t    [ MaxCols-1:0]            arrived_i,
    input  line_cnt_t    [ MaxCols-1:0]            total_i,
    output logic                                   free_valid_o,
    output slot_t                                  free_slot_o,
    // Decode lanes
    input  logic         [NumLanes-1:0]            desc_space_i,
    input  logic         [NumLanes-1:0]            line_space_i,
    input  logic         [NumLanes-1:0]            line_space2_i,
    output logic         [NumLanes-1:0]            desc_push_o,
    output lane_desc_t                             desc_o,
    output logic         [NumLanes-1:0]            line_push_o,
    output logic         [NumLanes-1:0]            line_push2_o,
    output line_t                                  line_o,
    // Value stores
    input  logic         [ MaxCols-1:0]            store_space_i,
    input  logic         [ MaxCols-1:0][QuadW-1:0] store_ptr_i,
    output logic                                   resv_valid_o,
    output slot_t                                  resv_slot_o,
    output logic         [         2:0]            resv_quads_o,
    // Null sources
    input  logic         [ MaxCols-1:0]            null_space_i,
    output logic                                   null_push_o,
    output slot_t                                  null_slot_o,
    output null_ent_t                              null_o,
    output logic                                   refetch_valid_o,
    output refetch_cmd_t                           refetch_o,
    // Status
    // Check events
    output phdr_chk_t                              phdr_o,
    output bhdr_chk_t                              bhdr_o,
    output bm_chk_t                                bm_o,
    output pend_chk_t                              pend_o,
    output send_chk_t                              send_o,
    output chk_ev_t                                ovr_o
);

  typedef enum logic [1:0] {
    PsPageHdr,
    PsBitmap,
    PsBlockHdr,
    PsDone
  } pstate_e;

  typedef struct packed {
    pstate_e              state;
    logic [2:0]           word;
    line_cnt_t            line;
    logic [31:0]          page;
    logic [31:0]          rows_left;
    logic [31:0]          next_row;
    logic [15:0]          values_left;
    logic [1:0]           value_mod;
    logic [15:0]          bm_rows;
    logic                 bm_skip;
    logic [NullFreeW-1:0] bm_pushed;
    logic [15:0]          page_rows;
    logic [15:0]          page_values;
    word_pos_t            page_end;
  } pctx_t;

  localparam int unsigned WinLines = 3;

  // Column contexts and the active window
  pctx_t [MaxCols-1:0] ctx_q;
  pctx_t ctx, nctx;
  slot_t act_q, act_d;
  line_t [WinLines-1:0] win_q, win_d;
  logic [1:0] wcnt_q, wcnt_d;
  logic rpend_q, rpend_d;
  line_cnt_t rline_q, rline_d;
  logic started_q;

  // Payload forwarding
  logic fwd_q, fwd_d;
  logic fwd_lane_q, fwd_lane_d;
  logic [5:0] fwd_left_q, fwd_left_d;
  logic fwd_last_q, fwd_last_d;


  // Per-cycle actions
  logic                     shift;
  logic                     do_switch;
  slot_t                    next_act;
  logic      [ MaxCols-1:0] eligible;
  logic                     blocked;
  logic      [NumLanes-1:0] lane_used;
  logic      [         3:0] p;
  word_pos_t                pos;
  logic [63:0] word0, word1;
  col_type_e       ctype;
  logic      [7:0] cwidth;

  // Check events
  chk_ev_t phdr_ev_d, bhdr_ev_d, bm_ev_d, pend_ev_d, send_ev_d, ovr_ev_d;
  page_hdr_t phdr_d;
  word_pos_t phdr_pos_d, phdr_end_d;
  logic [31:0] phdr_rows_left_d, phdr_next_row_d;
  blk_hdr_t bhdr_d;
  word_pos_t bhdr_pos_d, bhdr_end_d;
  logic [15:0] bhdr_left_d;
  logic [63:0] bm_word_d;
  logic bm_first_d, bm_last_d, bm_over_d;
  logic [15:0] bm_rows_d, bm_values_d;
  word_pos_t pend_pos_d, pend_end_d;
  word_pos_t send_pos_d;

  // ---------------------------------------------------------------------------
  // Active column
  // ---------------------------------------------------------------------------

  assign ctx    = ctx_q[act_q];
  assign ctype  = cfg_i.col[act_q].col_type;
  assign cwidth = value_bits(ctype, cfg_i.col[act_q].width_m1);

  // Next column after the active one that can make progress
  always_comb begin
    logic [  MaxCols-1:0] above;
    logic [2*MaxCols-1:0] masked;
    logic [2*MaxCols-1:0] first;
    logic [  MaxCols-1:0] pick;
    // A column is taken up again only when its next item has room, and only
    // headers and bitmap words that go into the ring need null space
    for (int c = 0; c < MaxCols; c++) begin
      logic needs_null;
      logic needs_store;
      needs_null = (ctx_q[c].state == PsPageHdr) ||
                   (ctx_q[c].state == PsBitmap && !ctx_q[c].bm_skip &&
                    ctx_q[c].bm_pushed != NullFreeW'(NullWords));
      needs_store = (ctx_q[c].state == PsBlockHdr);
      eligible[c] = (c < int'(cfg_i.num_cols)) && (slot_t'(c) != act_q) &&
                    (ctx_q[c].state != PsDone) && (store_space_i[c] || !needs_store) &&
                    (null_space_i[c] || !needs_null) &&
                    ((arrived_i[c] > ctx_q[c].line) || (ctx_q[c].rows_left == '0));
    end
    above = ~((MaxCols'(1) << act_q) | ((MaxCols'(1) << act_q) - 1'b1));
    masked = {eligible, eligible & above};
    first = masked & ~(masked - 1'b1);
    pick = ((eligible & above) != '0) ? first[MaxCols-1:0] : first[2*MaxCols-1:MaxCols];
    next_act = '0;
    for (int c = 0; c < MaxCols; c++) begin
      if (pick[c]) next_act = slot_t'(c);
    end
  end

  always_comb begin
    // The working copy is read field by field, the word position comes from p
    /* verilator lint_off UNUSEDSIGNAL */
    pctx_t       wc;
    /* verilator lint_on UNUSEDSIGNAL */
    logic  [3:0] p_after;
    logic        need_w1;
    logic lane_ok0, lane_ok1, lane_pick;
    logic            have_lane;
    logic            push_now;
    logic            in_line;
    logic            last_block;
    logic      [4:0] count;
    logic      [5:0] words;
    logic      [2:0] start;
    blk_hdr_t        bh;
    page_hdr_t       ph;
    logic      [6:0] bm_cnt;
    logic            switch_want;
    logic      [2:0] next_word;

    nctx             = ctx;
    act_d            = act_q;
    fwd_d            = fwd_q;
    fwd_lane_d       = fwd_lane_q;
    fwd_left_d       = fwd_left_q;
    fwd_last_d       = fwd_last_q;
    shift            = 1'b0;
    blocked          = 1'b0;
    switch_want      = 1'b0;
    lane_used        = '0;
    p                = {1'b0, ctx.word};
    p_after          = p;
    need_w1          = 1'b0;
    last_block       = 1'b0;
    count            = '0;
    words            = '0;
    start            = '0;
    bh               = '0;
    ph               = '0;
    bm_cnt           = '0;
    in_line          = 1'b0;
    push_now         = 1'b0;
    lane_ok0         = 1'b0;
    lane_ok1         = 1'b0;
    have_lane        = 1'b0;
    lane_pick        = 1'b0;
    next_word        = '0;

    desc_push_o      = '0;
    desc_o           = '0;
    line_push_o      = '0;
    line_push2_o     = '0;
    resv_valid_o     = 1'b0;
    resv_slot_o      = act_q;
    resv_quads_o     = '0;
    null_push_o      = 1'b0;
    null_slot_o      = act_q;
    null_o           = '0;
    refetch_valid_o  = 1'b0;
    refetch_o        = '0;

    phdr_ev_d        = '{valid: 1'b0, slot: act_q, page: ctx.page};
    bhdr_ev_d        = '{valid: 1'b0, slot: act_q, page: ctx.page};
    bm_ev_d          = '{valid: 1'b0, slot: act_q, page: ctx.page};
    pend_ev_d        = '{valid: 1'b0, slot: act_q, page: ctx.page};
    send_ev_d        = '{valid: 1'b0, slot: act_q, page: ctx.page};
    ovr_ev_d         = '{valid: 1'b0, slot: act_q, page: ctx.page};
    phdr_d           = '0;
    phdr_pos_d       = '0;
    phdr_end_d       = '0;
    phdr_rows_left_d = '0;
    phdr_next_row_d  = '0;
    bhdr_d           = '0;
    bhdr_pos_d       = '0;
    bhdr_end_d       = '0;
    bhdr_left_d      = '0;
    bm_word_d        = '0;
    bm_first_d       = 1'b0;
    bm_last_d        = 1'b0;
    bm_over_d        = 1'b0;
    bm_rows_d        = '0;
    bm_values_d      = '0;
    pend_pos_d       = '0;
    pend_end_d       = ctx.page_end;
    send_pos_d       = '0;

    if (!run_i || !started_q) begin
      blocked = 1'b1;
    end else if (fwd_q) begin
      // Payload lines of the block in flight
      if (wcnt_q == 2'd0) begin
        blocked = 1'b1;
        if (ctx.line >= total_i[act_q]) ovr_ev_d.valid = 1'b1;
      end else if (!line_space_i[fwd_lane_q]) begin
        blocked = 1'b1;
      end else begin
        line_push_o[fwd_lane_q] = 1'b1;
        lane_used[fwd_lane_q]   = 1'b1;
        if ({1'b0, fwd_left_q} > (7'd8 - 7'(p))) begin
          fwd_left_d = fwd_left_q - (6'd8 - 6'(p));
          p_after = 4'd8;
          blocked = 1'b1;
        end else begin
          fwd_d = 1'b0;
          p = p + 4'(fwd_left_q);
          p_after = p;
          if (fwd_last_q) begin
            pend_ev_d.valid = 1'b1;
            pend_pos_d = {ctx.line, 3'b000} + word_pos_t'(p);
            nctx.state = PsPageHdr;
            nctx.page = ctx.page + 1'b1;
          end
          if (p == 4'd8) blocked = 1'b1;
        end
      end
    end

    // One header item on the context left by the payload step
    wc = nctx;
    pos = {ctx.line, 3'b000} + word_pos_t'(p);
    word0 = win_q[0][64*p[2:0]+:64];
    next_word = p[2:0] + 3'd1;
    word1 = (p[2:0] == 3'd7) ? win_q[1][63:0] : win_q[0][64*next_word+:64];
    phdr_ev_d.page = wc.page;
    bhdr_ev_d.page = wc.page;
    bm_ev_d.page = wc.page;
    send_ev_d.page = wc.page;
    ovr_ev_d.page = wc.page;

    if (!blocked) begin
      unique case (wc.state)
        PsPageHdr: begin
          need_w1 = (p[2:0] == 3'd7);
          if (wc.rows_left == '0) begin
            // Every row is in a page, so the stream must end here
            send_ev_d.valid = 1'b1;
            send_pos_d = pos;
            nctx.state = PsDone;
          end else if (wcnt_q == 2'd0 || (need_w1 && wcnt_q == 2'd1)) begin
            blocked = 1'b1;
            if ((wcnt_q == 2'd0 && wc.line >= total_i[act_q]) ||
                (need_w1 && wc.line + 1'b1 >= total_i[act_q])) begin
              ovr_ev_d.valid = 1'b1;
            end
            switch_want = (wcnt_q == 2'd0) && !rpend_q && (arrived_i[act_q] <= wc.line);
          end else begin
            ph = {word1, word0};
            if (!ph.has_nulls && !null_space_i[act_q]) begin
              blocked = 1'b1;
              switch_want = 1'b1;
            end else begin
              if (!ph.has_nulls) begin
                null_push_o = 1'b1;
                null_o = '{is_run: 1'b1, count: '0, bits: 64'(ph.rows)};
              end
              phdr_ev_d.valid = 1'b1;
              phdr_d = ph;
              phdr_pos_d = pos;
              phdr_end_d = pos + word_pos_t'(ph.page_bytes[31:3]);
              phdr_rows_left_d = wc.rows_left;
              phdr_next_row_d = wc.next_row;
              nctx.page_rows = ph.rows;
              nctx.page_values = ph.values;
              nctx.values_left = ph.values;
              nctx.bm_rows = ph.rows;
              nctx.rows_left = wc.rows_left - 32'(ph.rows);
              nctx.next_row = wc.next_row + 32'(ph.rows);
              nctx.page_end = phdr_end_d;
              nctx.bm_pushed = '0;
              nctx.state = ph.has_nulls ? PsBitmap : PsBlockHdr;
              p_after = p + 4'd2;
            end
          end
        end

        PsBitmap: begin
          if (wcnt_q == 2'd0) begin
            blocked = 1'b1;
            if (wc.line >= total_i[act_q]) ovr_ev_d.valid = 1'b1;
            switch_want = !rpend_q && (arrived_i[act_q] <= wc.line);
          end else if (!wc.bm_skip && wc.bm_pushed != NullFreeW'(NullWords) &&
                       !null_space_i[act_q]) begin
            blocked = 1'b1;
            switch_want = 1'b1;
          end else begin
            bm_cnt = (wc.bm_rows > 16'd64) ? 7'd64 : 7'(wc.bm_rows);
            if (!wc.bm_skip && wc.bm_pushed != NullFreeW'(NullWords)) begin
              null_push_o = 1'b1;
              null_o = '{is_run: 1'b0, count: bm_cnt, bits: word0};
              nctx.bm_pushed = wc.bm_pushed + 1'b1;
            end else if (!wc.bm_skip) begin
              // A ring full of this page's own words would wait for rows that
              // need the values behind the bitmap, so from the word that would
              // overfill it on, the bitmap is read again from memory. The cut
              // is at a fixed word so that the bytes read do not depend on
              // timing.
              // A word past the page end is a format error, and nothing
              // outside the page is read again.
              refetch_valid_o = (pos < wc.page_end);
              refetch_o.slot  = act_q;
              refetch_o.pos   = pos;
              refetch_o.words = BitmapWordsW'((wc.bm_rows + 16'd63) >> 6);
              if (wc.page_end - pos < word_pos_t'(refetch_o.words)) begin
                refetch_o.words = BitmapWordsW'(wc.page_end - pos);
              end
              refetch_o.rows = wc.bm_rows;
              nctx.bm_skip   = 1'b1;
            end
            bm_ev_d.valid = 1'b1;
            bm_word_d = word0;
            bm_first_d = (wc.bm_rows == wc.page_rows);
            bm_last_d = (wc.bm_rows <= 16'd64);
            bm_over_d = (pos >= wc.page_end);
            bm_rows_d = wc.page_rows;
            bm_values_d = wc.page_values;
            nctx.bm_rows = wc.bm_rows - 16'(bm_cnt);
            p_after = p + 4'd1;
            if (bm_last_d) begin
              nctx.bm_skip = 1'b0;
              if (wc.values_left == '0) begin
                pend_ev_d.valid = 1'b1;
                pend_pos_d = pos + 1'b1;
                nctx.state = PsPageHdr;
                nctx.page = wc.page + 1'b1;
              end else begin
                nctx.state = PsBlockHdr;
              end
            end
          end
        end

        PsBlockHdr: begin
          bh = word0;
          count = 5'(bh.count_m1) + 5'd1;
          words = (bh.payload_words > 16'(MaxPayloadWords)) ? 6'(MaxPayloadWords) :
                  6'(bh.payload_words);
          start = p[2:0] + 3'd1;
          push_now = (words != '0) && (p[2:0] != 3'd7);
          in_line = ({2'b00, p} + 6'd1 + words) <= 6'd8;
          last_block = wc.values_left <= 16'(count);
          lane_ok0 = desc_space_i[0] &&
                     (!push_now || (lane_used[0] ? line_space2_i[0] : line_space_i[0]));
          lane_ok1 = desc_space_i[1] &&
                     (!push_now || (lane_used[1] ? line_space2_i[1] : line_space_i[1]));
          have_lane = lane_ok0 || lane_ok1;
          // Even slots prefer lane 0 and odd slots lane 1, so with two
          // columns the lanes rarely finish quads of one column together.
          lane_pick = act_q[0] ? lane_ok1 : !lane_ok0;
          if (wcnt_q == 2'd0) begin
            blocked = 1'b1;
            if (wc.line >= total_i[act_q]) ovr_ev_d.valid = 1'b1;
            switch_want = !rpend_q && (arrived_i[act_q] <= wc.line);
          end else if (!store_space_i[act_q]) begin
            blocked = 1'b1;
            switch_want = 1'b1;
          end else if (!have_lane) begin
            blocked = 1'b1;
          end else begin
            desc_push_o[lane_pick] = 1'b1;
            desc_o.slot = act_q;
            desc_o.rot = wc.value_mod;
            desc_o.mode = blk_mode_e'(bh.mode);
            desc_o.param = bh.param;
            desc_o.count = count;
            desc_o.words = words;
            desc_o.start = start;
            desc_o.lines = (words == '0) ? 3'd0 : 3'((6'(start) + words + 6'd7) >> 3);
            desc_o.width = cwidth;
            desc_o.is_signed = is_signed_type(ctype);
            desc_o.quad = store_ptr_i[act_q];
            desc_o.page = wc.page;
            resv_valid_o = 1'b1;
            resv_quads_o = 3'((count + 5'd3) >> 2);
            bhdr_ev_d.valid = 1'b1;
            bhdr_d = bh;
            bhdr_pos_d = pos;
            bhdr_end_d = wc.page_end;
            bhdr_left_d = wc.values_left;
            nctx.values_left = wc.values_left - 16'(count);
            nctx.value_mod = wc.value_mod + 2'(count);
            if (in_line) begin
              if (words != '0) begin
                line_push_o[lane_pick]  = 1'b1;
                line_push2_o[lane_pick] = lane_used[lane_pick];
              end
              p_after = p + 4'd1 + 4'(words);
              if (last_block) begin
                pend_ev_d.valid = 1'b1;
                pend_pos_d = pos + word_pos_t'(words) + 1'b1;
                nctx.state = PsPageHdr;
                nctx.page = wc.page + 1'b1;
              end
            end else begin
              if (push_now) begin
                line_push_o[lane_pick]  = 1'b1;
                line_push2_o[lane_pick] = lane_used[lane_pick];
              end
              fwd_d = 1'b1;
              fwd_lane_d = lane_pick;
              fwd_left_d = push_now ? (words - (6'd7 - 6'(p[2:0]))) : words;
              fwd_last_d = last_block;
              p_after = 4'd8;
            end
          end
        end

        default: begin
          blocked = 1'b1;
          switch_want = 1'b1;
        end
      endcase
    end

    // Advance the word position
    shift = p_after >= 4'd8;
    nctx.word = p_after[2:0];
    if (shift) nctx.line = ctx.line + 1'b1;

    // Switch columns between blocks when the active one has to wait
    do_switch = run_i && started_q && switch_want && !fwd_d && !shift && (eligible != '0);
    if (do_switch) act_d = next_act;
  end

  // ---------------------------------------------------------------------------
  // Window and buffer reads
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [1:0] keep;
    keep    = wcnt_q;
    win_d   = win_q;
    wcnt_d  = wcnt_q;
    rline_d = rline_q;
    rpend_d = 1'b0;
    buf_re_o = 1'b0;
    buf_raddr_o = buf_addr(act_q, rline_q[BufAddrW-1:0], region_log2_i);

    if (do_switch) begin
      wcnt_d = 2'd0;
      rline_d = ctx_q[next_act].line;
      buf_raddr_o = buf_addr(next_act, ctx_q[next_act].line[BufAddrW-1:0], region_log2_i);
      if (ctx_q[next_act].line < arrived_i[next_act]) begin
        buf_re_o = 1'b1;
        rpend_d  = 1'b1;
        rline_d  = ctx_q[next_act].line + 1'b1;
      end
    end else begin
      keep = wcnt_q;
      if (shift && wcnt_q != 2'd0) begin
        win_d[0] = win_q[1];
        win_d[1] = win_q[2];
        keep = wcnt_q - 1'b1;
      end
      if (rpend_q) begin
        win_d[keep] = buf_rdata_i;
        keep = keep + 1'b1;
      end
      wcnt_d = keep;
      if (started_q && (keep < 2'(WinLines)) && (rline_q < arrived_i[act_q])) begin
        buf_re_o = 1'b1;
        rpend_d  = 1'b1;
        rline_d  = rline_q + 1'b1;
      end
    end
  end

  assign free_valid_o = shift && started_q;
  assign free_slot_o  = act_q;
  assign line_o       = win_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q      <= '0;
      act_q      <= '0;
      wcnt_q     <= '0;
      rpend_q    <= 1'b0;
      rline_q    <= '0;
      started_q  <= 1'b0;
      fwd_q      <= 1'b0;
      fwd_lane_q <= 1'b0;
      fwd_left_q <= '0;
      fwd_last_q <= 1'b0;
    end else if (clear_i) begin
      ctx_q      <= '0;
      act_q      <= '0;
      wcnt_q     <= '0;
      rpend_q    <= 1'b0;
      rline_q    <= '0;
      started_q  <= 1'b0;
      fwd_q      <= 1'b0;
      fwd_lane_q <= 1'b0;
      fwd_left_q <= '0;
      fwd_last_q <= 1'b0;
    end else if (!started_q) begin
      // Contexts start at page 0 of every stream
      for (int c = 0; c < MaxCols; c++) begin
        ctx_q[c] <= '0;
        ctx_q[c].state <= PsPageHdr;
        ctx_q[c].rows_left <= cfg_i.rows;
        if (c >= int'(cfg_i.num_cols)) ctx_q[c].state <= PsDone;
      end
      started_q <= 1'b1;
    end else begin
      ctx_q[act_q] <= nctx;
      act_q        <= act_d;
      wcnt_q       <= wcnt_d;
      rpend_q      <= rpend_d;
      rline_q      <= rline_d;
      fwd_q        <= fwd_d;
      fwd_lane_q   <= fwd_lane_d;
      fwd_left_q   <= fwd_left_d;
      fwd_last_q   <= fwd_last_d;
    end
  end

  always_ff @(posedge clk_i) begin
    win_q <= win_d;
  end

  // Check events, registered in the checker
  assign phdr_o = '{
          ev: phdr_ev_d,
          hdr: phdr_d,
          pos: phdr_pos_d,
          page_end: phdr_end_d,
          rows_left: phdr_rows_left_d,
          next_row: phdr_next_row_d
      };
  assign bhdr_o = '{
          ev: bhdr_ev_d,
          hdr: bhdr_d,
          pos: bhdr_pos_d,
          page_end: bhdr_end_d,
          values_left: bhdr_left_d
      };
  assign bm_o = '{
          ev: bm_ev_d,
          word: bm_word_d,
          first: bm_first_d,
          last: bm_last_d,
          over: bm_over_d,
          rows: bm_rows_d,
          values: bm_values_d
      };
  assign pend_o = '{ev: pend_ev_d, pos: pend_pos_d, page_end: pend_end_d};
  assign send_o = '{ev: send_ev_d, pos: send_pos_d};
  assign ovr_o = ovr_ev_d;

  // Checks
  `QAE_ASSERT(one_item_lane_a, $onehot0(desc_push_o))
  `QAE_ASSERT(fwd_lane_known_a, fwd_q |-> !$isunknown(fwd_lane_q))
  `QAE_ASSERT(push2_needs_space_a, (line_push2_o & ~line_space2_i) == '0)
  `QAE_ASSERT(push_needs_space_a,
              ((line_push_o & ~line_space_i) == '0) && ((desc_push_o & ~desc_space_i) == '0))
  `QAE_ASSERT(resv_needs_space_a, resv_valid_o |-> store_space_i[resv_slot_o])
  `QAE_ASSERT(null_needs_space_a, null_push_o |-> null_space_i[null_slot_o])
  `QAE_ASSERT(switch_idle_a, do_switch |-> !fwd_d && !shift)

endmodule
