// Format checks on the items the parser took, one to two cycles behind it.
// Header and length checks look at one registered event of each kind, and
// bitmap words are counted per column until the page's last word. A column
// reports done only once its last check could have flagged an error.
`include "qae_assert.svh"

module qae_pagedec_check
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    // The row count and the column count are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scan_cfg_t               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  phdr_chk_t               phdr_i,
    input  bhdr_chk_t               bhdr_i,
    input  bm_chk_t                 bm_i,
    input  pend_chk_t               pend_i,
    input  send_chk_t               send_i,
    input  chk_ev_t                 ovr_i,
    output logic      [MaxCols-1:0] col_done_o,
    output logic                    err_o,
    output err_loc_t                err_loc_o
);

  localparam int unsigned DoneDelay = 4;

  // Reserved header bits are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  phdr_chk_t                       phdr_q;
  bhdr_chk_t                       bhdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  bm_chk_t                         bm_q;
  pend_chk_t                       pend_q;
  send_chk_t                       send_q;
  chk_ev_t                         ovr_q;

  // Bitmap count stage
  chk_ev_t                         bm2_ev_q;
  logic      [          6:0]       bm2_nulls_q;
  logic                            bm2_first_q;
  logic                            bm2_last_q;
  logic      [         15:0]       bm2_rows_q;
  logic      [         15:0]       bm2_values_q;
  logic      [  MaxCols-1:0][16:0] bm_acc_q;

  chk_ev_t   [DoneDelay-1:0]       done_pipe_q;
  logic      [  MaxCols-1:0]       col_done_q;

  logic                            err_q;
  err_loc_t                        err_loc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phdr_q <= '0;
      bhdr_q <= '0;
      bm_q   <= '0;
      pend_q <= '0;
      send_q <= '0;
      ovr_q  <= '0;
    end else if (clear_i) begin
      phdr_q <= '0;
      bhdr_q <= '0;
      bm_q   <= '0;
      pend_q <= '0;
      send_q <= '0;
      ovr_q  <= '0;
    end else begin
      phdr_q <= phdr_i;
      bhdr_q <= bhdr_i;
      bm_q   <= bm_i;
      pend_q <= pend_i;
      send_q <= send_i;
      ovr_q  <= ovr_i;
    end
  end

  // Page header, block header and length checks
  logic phdr_bad, bhdr_bad, pend_bad, send_bad;
  logic     bm_bad;
  err_loc_t c1_loc;
  logic     c1_bad;

  always_comb begin
    col_type_e        ptype;
    logic      [ 3:0] pwidth;
    logic             pnullable;
    logic      [ 7:0] bw;
    logic      [15:0] expect_count;
    logic      [12:0] packed_bits;
    logic      [ 6:0] packed_words;
    logic      [16:0] payload_words;
    word_pos_t stream_words, send_words;

    ptype = cfg_i.col[phdr_q.ev.slot].col_type;
    pwidth = cfg_i.col[phdr_q.ev.slot].width_m1;
    pnullable = cfg_i.col[phdr_q.ev.slot].nullable;
    stream_words = word_pos_t'(cfg_i.col[phdr_q.ev.slot].bytes[31:3]);
    phdr_bad = phdr_q.hdr.magic != PageMagic ||
               phdr_q.hdr.col_type != ptype ||
               (ptype == TypeBytes && phdr_q.hdr.width_m1 != pwidth) ||
               phdr_q.hdr.rows == '0 ||
               (phdr_q.hdr.has_nulls && !pnullable) ||
               (!phdr_q.hdr.has_nulls && phdr_q.hdr.values != phdr_q.hdr.rows) ||
               (phdr_q.hdr.has_nulls && phdr_q.hdr.values > phdr_q.hdr.rows) ||
               phdr_q.hdr.page_bytes[2:0] != 3'd0 ||
               phdr_q.hdr.page_bytes < 32'd16 ||
               phdr_q.hdr.first_row != phdr_q.next_row ||
               32'(phdr_q.hdr.rows) > phdr_q.rows_left ||
               phdr_q.page_end > stream_words ||
               phdr_q.page_end < phdr_q.pos;

    bw = value_bits(cfg_i.col[bhdr_q.ev.slot].col_type, cfg_i.col[bhdr_q.ev.slot].width_m1);
    expect_count = (bhdr_q.values_left > 16'd16) ? 16'd16 : bhdr_q.values_left;
    packed_bits = (13'(bhdr_q.hdr.count_m1) + 13'd1) * 13'(bhdr_q.hdr.param);
    packed_words = packed_bits[12:6] + 7'(packed_bits[5:0] != '0);
    payload_words = 17'(bhdr_q.hdr.payload_words);
    bhdr_bad = (16'(bhdr_q.hdr.count_m1) + 16'd1) != expect_count ||
               (bhdr_q.pos + word_pos_t'(payload_words) + 1'b1) > bhdr_q.page_end;
    unique case (blk_mode_e'(bhdr_q.hdr.mode))
      BlkPacked: begin
        if (bhdr_q.hdr.param > bw || payload_words != 17'(packed_words)) begin
          bhdr_bad = 1'b1;
        end
      end
      BlkConst: begin
        if (bw > 8'd64 || payload_words != 17'd1) bhdr_bad = 1'b1;
      end
      BlkRice: begin
        if (bw > 8'd64 || bhdr_q.hdr.param >= bw || payload_words == '0 ||
            payload_words > 17'(MaxPayloadWords)) begin
          bhdr_bad = 1'b1;
        end
      end
      default: bhdr_bad = 1'b1;
    endcase

    pend_bad = pend_q.pos != pend_q.page_end;
    send_words = word_pos_t'(cfg_i.col[send_q.ev.slot].bytes[31:3]);
    send_bad = send_q.pos != send_words || cfg_i.col[send_q.ev.slot].bytes[2:0] != 3'd0;

    // Stream order within a cycle: page end, then the next header
    c1_bad = 1'b0;
    c1_loc = '0;
    if (ovr_q.valid) begin
      c1_bad = 1'b1;
      c1_loc = '{slot: ovr_q.slot, page: ovr_q.page};
    end
    if (phdr_q.ev.valid && phdr_bad) begin
      c1_bad = 1'b1;
      c1_loc = '{slot: phdr_q.ev.slot, page: phdr_q.ev.page};
    end
    if (bhdr_q.ev.valid && bhdr_bad) begin
      c1_bad = 1'b1;
      c1_loc = '{slot: bhdr_q.ev.slot, page: bhdr_q.ev.page};
    end
    if (bm_q.ev.valid && bm_q.over) begin
      c1_bad = 1'b1;
      c1_loc = '{slot: bm_q.ev.slot, page: bm_q.ev.page};
    end
    if (send_q.ev.valid && send_bad) begin
      c1_bad = 1'b1;
      c1_loc = '{slot: send_q.ev.slot, page: send_q.ev.page};
    end
    if (pend_q.ev.valid && pend_bad) begin
      c1_bad = 1'b1;
      c1_loc = '{slot: pend_q.ev.slot, page: pend_q.ev.page};
    end
  end

  // Null count of a bitmap word within the page rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bm2_ev_q <= '0;
    end else if (clear_i) begin
      bm2_ev_q <= '0;
    end else begin
      bm2_ev_q <= bm_q.ev;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [63:0] masked;
    logic [ 6:0] ones;
    logic [ 6:0] cnt;
    cnt = (!bm_q.last) ? 7'd64 : 7'(bm_q.rows - ((bm_q.rows - 16'd1) & ~16'd63));
    masked = (cnt == 7'd64) ? bm_q.word : (bm_q.word & ((64'd1 << cnt) - 64'd1));
    ones = '0;
    for (int i = 0; i < 64; i++) ones = ones + 7'(masked[i]);
    bm2_nulls_q  <= ones;
    bm2_first_q  <= bm_q.first;
    bm2_last_q   <= bm_q.last;
    bm2_rows_q   <= bm_q.rows;
    bm2_values_q <= bm_q.values;
  end

  always_comb begin
    logic [16:0] acc;
    acc = (bm2_first_q ? 17'd0 : bm_acc_q[bm2_ev_q.slot]) + 17'(bm2_nulls_q);
    bm_bad = bm2_ev_q.valid && bm2_last_q && ((17'(bm2_rows_q) - acc) != 17'(bm2_values_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bm_acc_q <= '0;
    end else if (clear_i) begin
      bm_acc_q <= '0;
    end else if (bm2_ev_q.valid) begin
      bm_acc_q[bm2_ev_q.slot] <= (bm2_first_q ? 17'd0 : bm_acc_q[bm2_ev_q.slot]) + 17'(bm2_nulls_q);
    end
  end

  // First error, bitmap counts ahead of the later headers checked with them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q     <= 1'b0;
      err_loc_q <= '0;
    end else if (clear_i) begin
      err_q     <= 1'b0;
      err_loc_q <= '0;
    end else if (!err_q) begin
      if (bm_bad) begin
        err_q     <= 1'b1;
        err_loc_q <= '{slot: bm2_ev_q.slot, page: bm2_ev_q.page};
      end else if (c1_bad) begin
        err_q     <= 1'b1;
        err_loc_q <= c1_loc;
      end
    end
  end

  assign err_o     = err_q;
  assign err_loc_o = err_loc_q;

  // A column counts as done once its last checks could have flagged an error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pipe_q <= '0;
      col_done_q  <= '0;
    end else if (clear_i) begin
      done_pipe_q <= '0;
      col_done_q  <= '0;
    end else begin
      done_pipe_q <= {done_pipe_q[DoneDelay-2:0], send_q.ev};
      if (done_pipe_q[DoneDelay-1].valid) col_done_q[done_pipe_q[DoneDelay-1].slot] <= 1'b1;
    end
  end

  assign col_done_o = col_done_q;

  // Checks
  `QAE_ASSERT(err_sticky_a, err_q && !clear_i |=> err_q)
  `QAE_ASSERT_KNOWN(done_known_a, col_done_o)

endmodule
