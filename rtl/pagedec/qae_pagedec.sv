// Column page decoder: reads the page streams of up to nine columns and
// hands out decoded rows, four per beat. Lines are fetched into one stream
// buffer under per-column credit, a parser splits the streams into blocks for
// two decode lanes, and each column collects its values in a value store
// from which the row assembler zips the rows together with their null bits.
`include "qae_assert.svh"

module qae_pagedec
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             start_i,
    input  scan_cfg_t        cfg_i,
    output logic             rd_req_valid_o,
    input  logic             rd_req_ready_i,
    output rd_req_t          rd_req_o,
    input  logic             rd_data_valid_i,
    output logic             rd_data_ready_o,
    input  rd_data_t         rd_data_i,
    output logic             row_valid_o,
    input  logic             row_ready_i,
    output row_beat_t        row_o,
    output logic      [ 2:0] rows_o,
    output logic             done_o,
    output logic             err_o,
    output logic      [63:0] err_detail_o
);

  logic                                       clear;
  logic                                       req_valid;
  logic                                       row_valid;
  logic         [         2:0]                rows;
  logic                                       done;
  logic                                       run_q;
  logic                                       run;
  logic         [  EpochW-1:0]                epoch_q;
  logic         [         2:0]                rlog2_q;
  logic                                       err_q;
  err_loc_t                                   err_loc_q;
  logic                                       any_err;

  // Stream buffer
  logic                                       buf_we;
  logic         [BufAddrW-1:0]                buf_waddr;
  line_t                                      buf_wdata;
  logic                                       buf_re;
  logic         [BufAddrW-1:0]                buf_raddr;
  line_t                                      buf_rdata;
  line_cnt_t    [ MaxCols-1:0]                arrived;
  line_cnt_t    [ MaxCols-1:0]                total;
  logic                                       free_valid;
  slot_t                                      free_slot;

  // Parser to lanes, stores and null sources
  logic         [NumLanes-1:0]                desc_space;
  logic         [NumLanes-1:0]                line_space;
  logic         [NumLanes-1:0]                line_space2;
  logic         [NumLanes-1:0]                line_push2;
  logic         [NumLanes-1:0]                desc_push;
  lane_desc_t                                 desc;
  logic         [NumLanes-1:0]                line_push;
  line_t                                      line;
  logic         [ MaxCols-1:0]                store_space;
  logic         [ MaxCols-1:0][    QuadW-1:0] store_ptr;
  logic                                       resv_valid;
  slot_t                                      resv_slot;
  logic         [         2:0]                resv_quads;
  logic         [ MaxCols-1:0]                null_space;
  logic         [ MaxCols-1:0]                ring_space;
  logic         [ MaxCols-1:0][NullFreeW-1:0] ring_free;
  logic                                       null_push;
  slot_t                                      null_slot;
  null_ent_t                                  null_entry;
  logic                                       refetch_start;
  refetch_cmd_t                               refetch_cmd;
  logic         [ MaxCols-1:0]                refetch_busy;
  logic                                       bm_req_valid;
  logic                                       bm_req_ready;
  rd_req_t                                    bm_req;
  logic                                       bm_wr_valid;
  logic                                       ring_push;
  slot_t                                      ring_slot;
  null_ent_t                                  ring_entry;
  logic                                       bm_wr_ready;
  slot_t                                      bm_wr_slot;
  null_ent_t                                  bm_wr_entry;
  logic         [ MaxCols-1:0]                col_done;
  phdr_chk_t                                  phdr_chk;
  bhdr_chk_t                                  bhdr_chk;
  bm_chk_t                                    bm_chk;
  pend_chk_t                                  pend_chk;
  send_chk_t                                  send_chk;
  chk_ev_t                                    ovr_chk;
  logic                                       parse_err;
  err_loc_t                                   parse_loc;

  // Lanes to stores
  logic         [NumLanes-1:0]                lane_wr_valid;
  quad_wr_t     [NumLanes-1:0]                lane_wr;
  logic         [NumLanes-1:0]                lane_wr_ready;
  logic         [NumLanes-1:0]                lane_err;
  err_loc_t     [NumLanes-1:0]                lane_loc;
  logic                                       wr_prio_q;

  // Stores and null sources to the row assembler
  value_t       [ MaxCols-1:0][    Lanes-1:0] row_value;
  logic         [ MaxCols-1:0][          3:0] head_count;
  logic         [ MaxCols-1:0][          2:0] head_pop;
  logic         [ MaxCols-1:0]                null_valid;
  null_ent_t                                  null_out;
  logic         [ MaxCols-1:0][          1:0] null_fill;
  logic         [ MaxCols-1:0][    Lanes-1:0] null_bits;
  logic         [ MaxCols-1:0][          7:0] null_count;
  logic         [ MaxCols-1:0][          2:0] null_pop;

  assign clear = flush_i || start_i;
  assign any_err = err_q || parse_err || (lane_err != '0);
  assign run = run_q && !any_err;

  // Job state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      epoch_q <= '0;
      rlog2_q <= '0;
    end else if (flush_i) begin
      run_q <= 1'b0;
    end else if (start_i) begin
      run_q   <= 1'b1;
      epoch_q <= epoch_q + 1'b1;
      rlog2_q <= region_log2(cfg_i.num_cols);
    end else if (done_o) begin
      run_q <= 1'b0;
    end
  end

  // First page format error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q     <= 1'b0;
      err_loc_q <= '0;
    end else if (clear) begin
      err_q     <= 1'b0;
      err_loc_q <= '0;
    end else if (!err_q && run_q) begin
      if (parse_err) begin
        err_q     <= 1'b1;
        err_loc_q <= parse_loc;
      end else if (lane_err[0]) begin
        err_q     <= 1'b1;
        err_loc_q <= lane_loc[0];
      end else if (lane_err[1]) begin
        err_q     <= 1'b1;
        err_loc_q <= lane_loc[1];
      end
    end
  end

  assign err_o           = err_q;
  assign err_detail_o    = {16'd0, err_loc_q.page, 12'd0, err_loc_q.slot};
  assign rd_data_ready_o = 1'b1;

  qae_pagedec_fetch u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .run_i          (run),
      .cfg_i          (cfg_i),
      .epoch_i        (epoch_q),
      .region_log2_i  (rlog2_q),
      .bm_req_valid_i (bm_req_valid),
      .bm_req_ready_o (bm_req_ready),
      .bm_req_i       (bm_req),
      .rd_req_valid_o (req_valid),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .buf_we_o       (buf_we),
      .buf_waddr_o    (buf_waddr),
      .buf_wdata_o    (buf_wdata),
      .free_valid_i   (free_valid),
      .free_slot_i    (free_slot),
      .arrived_o      (arrived),
      .total_o        (total)
  );

  qae_ram_1r1w #(
      .Width(LineW),
      .Depth(BufLines)
  ) u_stream_buf (
      .clk_i  (clk_i),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata),
      .we_i   (buf_we),
      .waddr_i(buf_waddr),
      .wdata_i(buf_wdata)
  );

  qae_pagedec_parse u_parse (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .run_i          (run),
      .cfg_i          (cfg_i),
      .region_log2_i  (rlog2_q),
      .buf_re_o       (buf_re),
      .buf_raddr_o    (buf_raddr),
      .buf_rdata_i    (buf_rdata),
      .arrived_i      (arrived),
      .total_i        (total),
      .free_valid_o   (free_valid),
      .free_slot_o    (free_slot),
      .desc_space_i   (desc_space),
      .line_space_i   (line_space),
      .line_space2_i  (line_space2),
      .desc_push_o    (desc_push),
      .desc_o         (desc),
      .line_push_o    (line_push),
      .line_push2_o   (line_push2),
      .line_o         (line),
      .store_space_i  (store_space),
      .store_ptr_i    (store_ptr),
      .resv_valid_o   (resv_valid),
      .resv_slot_o    (resv_slot),
      .resv_quads_o   (resv_quads),
      .null_space_i   (null_space),
      .null_push_o    (null_push),
      .null_slot_o    (null_slot),
      .null_o         (null_entry),
      .refetch_valid_o(refetch_start),
      .refetch_o      (refetch_cmd),
      .phdr_o         (phdr_chk),
      .bhdr_o         (bhdr_chk),
      .bm_o           (bm_chk),
      .pend_o         (pend_chk),
      .send_o         (send_chk),
      .ovr_o          (ovr_chk)
  );

  qae_pagedec_check u_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .cfg_i     (cfg_i),
      .phdr_i    (phdr_chk),
      .bhdr_i    (bhdr_chk),
      .bm_i      (bm_chk),
      .pend_i    (pend_chk),
      .send_i    (send_chk),
      .ovr_i     (ovr_chk),
      .col_done_o(col_done),
      .err_o     (parse_err),
      .err_loc_o (parse_loc)
  );

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    qae_pagedec_lane u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear),
        .run_i        (run),
        .desc_push_i  (desc_push[l]),
        .desc_i       (desc),
        .desc_space_o (desc_space[l]),
        .line_push_i  (line_push[l]),
        .line_push2_i (line_push2[l]),
        .line_i       (line),
        .line_space_o (line_space[l]),
        .line_space2_o(line_space2[l]),
        .wr_valid_o   (lane_wr_valid[l]),
        .wr_o         (lane_wr[l]),
        .wr_ready_i   (lane_wr_ready[l]),
        .err_o        (lane_err[l]),
        .err_loc_o    (lane_loc[l])
    );
  end

  // Both lanes may finish quads of one column in the same cycle, and a store
  // takes one, so the lanes take turns there.
  always_comb begin
    logic conflict;
    conflict = lane_wr_valid[0] && lane_wr_valid[1] && (lane_wr[0].slot == lane_wr[1].slot);
    lane_wr_ready[0] = !conflict || !wr_prio_q;
    lane_wr_ready[1] = !conflict || wr_prio_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_prio_q <= 1'b0;
    end else if (clear) begin
      wr_prio_q <= 1'b0;
    end else if (lane_wr_valid[0] && lane_wr_valid[1] && (lane_wr[0].slot == lane_wr[1].slot)) begin
      wr_prio_q <= !wr_prio_q;
    end
  end

  // A column that is refetching owns its ring, and the parser pushes nothing
  // there until the last refetched word is in. The ring write port goes to the
  // parser first.
  assign null_space  = ring_space & ~refetch_busy;
  assign bm_wr_ready = !null_push;

  // A ring write for a slot past the last column is dropped. None occurs in
  // operation, but before the first reset edge takes hold the state is random,
  // and the RAM must not see an address outside its range even then.
  assign ring_push   = (null_push || bm_wr_valid) && (int'(ring_slot) < MaxCols);
  assign ring_slot   = null_push ? null_slot : bm_wr_slot;
  assign ring_entry  = null_push ? null_entry : bm_wr_entry;

  qae_pagedec_refetch u_refetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .run_i          (run),
      .cfg_i          (cfg_i),
      .epoch_i        (epoch_q),
      .start_i        (refetch_start && run),
      .cmd_i          (refetch_cmd),
      .busy_o         (refetch_busy),
      .free_i         (ring_free),
      .req_valid_o    (bm_req_valid),
      .req_ready_i    (bm_req_ready),
      .req_o          (bm_req),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .wr_valid_o     (bm_wr_valid),
      .wr_ready_i     (bm_wr_ready),
      .wr_slot_o      (bm_wr_slot),
      .wr_entry_o     (bm_wr_entry)
  );

  qae_pagedec_nullbuf u_nullbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .push_i     (ring_push),
      .slot_i     (ring_slot),
      .entry_i    (ring_entry),
      .space_o    (ring_space),
      .free_o     (ring_free),
      .fill_i     (null_fill),
      .out_valid_o(null_valid),
      .out_o      (null_out)
  );

  for (genvar c = 0; c < MaxCols; c++) begin : g_col
    logic wr0, wr1;
    logic [QuadW-1:0]             wr_quad;
    logic [      1:0]             wr_rot;
    logic [      2:0]             wr_count;
    logic [Lanes-1:0][ValueW-1:0] wr_value;

    assign wr0      = lane_wr_valid[0] && lane_wr_ready[0] && (lane_wr[0].slot == slot_t'(c));
    assign wr1      = lane_wr_valid[1] && lane_wr_ready[1] && (lane_wr[1].slot == slot_t'(c));
    assign wr_quad  = wr1 ? lane_wr[1].quad : lane_wr[0].quad;
    assign wr_rot   = wr1 ? lane_wr[1].rot : lane_wr[0].rot;
    assign wr_count = wr1 ? lane_wr[1].count : lane_wr[0].count;
    assign wr_value = wr1 ? lane_wr[1].value : lane_wr[0].value;

    qae_pagedec_store u_store (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .resv_i      (resv_valid && (resv_slot == slot_t'(c))),
        .resv_quads_i(resv_quads),
        .resv_ptr_o  (store_ptr[c]),
        .space_o     (store_space[c]),
        .wr_i        (wr0 || wr1),
        .wr_quad_i   (wr_quad),
        .wr_rot_i    (wr_rot),
        .wr_count_i  (wr_count),
        .wr_value_i  (wr_value),
        .null_bits_i (null_bits[c]),
        .row_value_o (row_value[c]),
        .head_count_o(head_count[c]),
        .pop_i       (head_pop[c])
    );

    qae_pagedec_nulls u_nulls (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear),
        .push_i (null_valid[c]),
        .entry_i(null_out),
        .fill_o (null_fill[c]),
        .bits_o (null_bits[c]),
        .count_o(null_count[c]),
        .pop_i  (null_pop[c])
    );

    `QAE_ASSERT(one_writer_a, !(wr0 && wr1))
  end

  qae_pagedec_rows u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .run_i       (run),
      .rows_i      (cfg_i.rows),
      .num_cols_i  (cfg_i.num_cols),
      .col_done_i  (col_done),
      .null_bits_i (null_bits),
      .null_count_i(null_count),
      .null_pop_o  (null_pop),
      .row_value_i (row_value),
      .head_count_i(head_count),
      .head_pop_o  (head_pop),
      .row_valid_o (row_valid),
      .row_ready_i (row_ready_i),
      .row_o       (row_o),
      .rows_o      (rows),
      .done_o      (done)
  );

  // Outputs are quiet in every flush cycle
  assign row_valid_o    = row_valid && !flush_i;
  assign rows_o         = flush_i ? 3'd0 : rows;
  assign done_o         = done && !flush_i;
  assign rd_req_valid_o = req_valid && !flush_i;

  // Checks
  `QAE_ASSERT(rd_data_ready_a, rd_data_ready_o)
  `QAE_ASSERT_KNOWN(row_valid_known_a, row_valid_o)
  `QAE_ASSERT_KNOWN(rd_req_valid_known_a, rd_req_valid_o)
  `QAE_ASSERT(no_out_in_flush_a, flush_i |-> !row_valid_o && !rd_req_valid_o)
  `QAE_ASSERT(no_rows_after_err_a, $rose(err_o) |=> !$rose(row_valid_o))
  `QAE_ASSERT(ring_slot_a, (null_push || bm_wr_valid) |-> (int'(ring_slot) < MaxCols))

endmodule
