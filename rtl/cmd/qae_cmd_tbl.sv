// Predicate block and table descriptor reader, check 6
//
// We read the 256-byte table descriptor of one side as four beats. Each beat
// is registered and then checked column by column against the header, while
// the referenced key, payload and predicate columns are captured into the
// scan configuration of that side. After the last beat one cycle picks the
// first failing condition in the order of the check. The 64-byte predicate
// block is read first, as one beat, because the table reads need it.
module qae_cmd_tbl
  import qae_pkg::*;
  import qae_cmd_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic                       side_i,
    input  logic                       pred_i,
    // Only the table, key and payload fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_desc_t                  desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       busy_o,
    output logic                       done_o,
    output logic                       fail_o,
    output job_err_t                   err_o,
    output scan_cfg_t                  build_scan_o,
    output scan_cfg_t                  probe_scan_o,
    output filter_cfg_t                build_filter_o,
    output filter_cfg_t                probe_filter_o,
    output slot_cols_t                 build_slot_col_o,
    output slot_cols_t                 probe_slot_col_o,
    output logic                       rd_valid_o,
    input  logic                       rd_ready_i,
    output line_addr_t                 rd_addr_o,
    output logic        [         1:0] rd_len_o,
    input  logic                       beat_valid_i,
    input  logic        [AxiDataW-1:0] beat_data_i,
    input  logic                       rd_done_i,
    input  logic                       rd_err_i,
    input  logic        [        63:0] rd_err_detail_i
);

  `include "qae_assert.svh"

  localparam int unsigned Refs = MaxKeyCols + 1 + MaxPreds;
  localparam int unsigned PayloadRef = MaxKeyCols;
  localparam int unsigned PredRef = MaxKeyCols + 1;
  localparam int unsigned SlotCntW = ColSlotW + 1;
  localparam int unsigned EntryW = 128;
  localparam int unsigned ColIdxW = 4;
  localparam logic [3:0] MaxPayloadWidthM1 = 4'd7;
  localparam logic [ColIdxW-1:0] CountDetail = 4'd15;

  typedef enum logic [1:0] {
    TblIdle,
    TblReq,
    TblData,
    TblEval
  } tbl_state_e;

  typedef struct packed {
    logic [31:0] rows;
    logic [3:0]  num_cols;
  } tbl_hdr_t;

  tbl_state_e                              state_q;
  logic                                    side_q;
  logic        [         1:0]              beat_idx_q;
  logic                                    stage_valid_q;
  logic        [         1:0]              stage_idx_q;
  logic        [AxiDataW-1:0]              stage_data_q;
  tbl_hdr_t                                hdr_q;
  logic                                    align_fail_q;
  logic        [ ColIdxW-1:0]              align_col_q;
  logic                                    rows_fail_q;
  logic        [ ColIdxW-1:0]              rows_col_q;
  col_entry_t  [    Refs-1:0]              cap_q;
  scan_cfg_t                               build_scan_q;
  scan_cfg_t                               probe_scan_q;

  // Predicate block and the filter configuration of each side
  logic                                    pred_q;
  preds_t                                  preds_q;
  filter_cfg_t                             build_filter_q;
  filter_cfg_t                             probe_filter_q;
  slot_cols_t                              build_slot_col_q;
  slot_cols_t                              probe_slot_col_q;

  // Referenced columns of this side
  logic        [    Refs-1:0][ColIdxW-1:0] ref_col;
  logic        [    Refs-1:0]              ref_used;
  logic                                    payload_used;

  always_comb begin
    for (int k = 0; k < MaxKeyCols; k++) begin
      ref_col[k]  = side_q ? desc_i.probe_key_col[k] : desc_i.build_key_col[k];
      ref_used[k] = (2'(k) <= desc_i.key_cols_m1);
    end
    payload_used = !side_q && desc_i.payload_en;
    ref_col[PayloadRef] = desc_i.payload_col;
    ref_used[PayloadRef] = payload_used;
    for (int p = 0; p < MaxPreds; p++) begin
      ref_col[PredRef+p]  = preds_q[p].col;
      ref_used[PredRef+p] = (3'(p) < desc_i.pred_count) && (preds_q[p].side == side_q);
    end
  end

  // Request
  always_comb begin
    rd_len_o = 2'(TblBeats - 1);
    if (pred_q) begin
      rd_addr_o = desc_i.pred_addr[AxiAddrW-1:LineShift];
      rd_len_o  = 2'd0;
    end else if (side_q) begin
      rd_addr_o = desc_i.probe_table[AxiAddrW-1:LineShift];
    end else begin
      rd_addr_o = desc_i.build_table[AxiAddrW-1:LineShift];
    end
  end

  // Stage 2: check the entries of one beat
  tbl_hdr_t                                        hdr;
  col_entry_t [TblEntriesPerBeat-1:0]              entry;
  logic       [TblEntriesPerBeat-1:0]              is_col;
  logic       [TblEntriesPerBeat-1:0][ColIdxW-1:0] col_idx;
  logic       [TblEntriesPerBeat-1:0]              misaligned;
  logic       [TblEntriesPerBeat-1:0]              rows_bad;
  logic                                            beat_align_fail;
  logic       [          ColIdxW-1:0]              beat_align_col;
  logic                                            beat_rows_fail;
  logic       [          ColIdxW-1:0]              beat_rows_col;

  always_comb begin
    hdr = hdr_q;
    if (stage_idx_q == 2'd0) begin
      hdr.rows     = stage_data_q[31:0];
      hdr.num_cols = stage_data_q[35:32];
    end

    beat_align_fail = 1'b0;
    beat_align_col  = '0;
    beat_rows_fail  = 1'b0;
    beat_rows_col   = '0;
    for (int j = TblEntriesPerBeat - 1; j >= 0; j--) begin
      entry[j] = stage_data_q[EntryW*j+:EntryW];
      is_col[j] = (stage_idx_q != 2'd0) || (j != 0);
      col_idx[j] = ColIdxW'({stage_idx_q, 2'(j)} - 4'd1);
      misaligned[j] = is_col[j] && (col_idx[j] < hdr.num_cols) && (entry[j].addr[5:0] != '0);
      rows_bad[j] = is_col[j] && (col_idx[j] < hdr.num_cols) && (entry[j].rows != hdr.rows);
      if (misaligned[j]) begin
        beat_align_fail = 1'b1;
        beat_align_col  = col_idx[j];
      end
      if (rows_bad[j]) begin
        beat_rows_fail = 1'b1;
        beat_rows_col  = col_idx[j];
      end
    end
  end

  // Sort need of scratch: the runs, and a second copy when more runs than the
  // fan-in take extra merge passes. Two register stages, long settled by the
  // time the last beat has been checked.
  localparam int unsigned MergeCountW = $clog2(MergeWays) + 1;
  localparam int unsigned RunSizeW = $clog2(RunRecords) + 1;
  localparam int unsigned ProductW = MergeCountW + RunSizeW;

  logic                   sort;
  logic [MergeCountW-1:0] fan_in;
  logic [   RunSizeW-1:0] run_size;
  logic [           31:0] group_records;
  logic                   many_runs_q;
  logic [           32:0] need_lines_q;
  logic                   scratch_short_q;

  assign sort = (desc_i.opcode == 4'(OpSort));
  assign fan_in = (desc_i.fan_in == '0 || 32'(desc_i.fan_in) > 32'(MergeWays))
      ? MergeCountW'(MergeWays) : MergeCountW'(desc_i.fan_in);
  assign run_size = (desc_i.capacity == '0) ? RunSizeW'(RunRecords) : RunSizeW'(desc_i.capacity);
  assign group_records = 32'(ProductW'(fan_in) * ProductW'(run_size));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      many_runs_q     <= 1'b0;
      need_lines_q    <= '0;
      scratch_short_q <= 1'b0;
    end else begin
      many_runs_q <= hdr_q.rows > group_records;
      need_lines_q <= (33'(hdr_q.rows) + 33'd1) >> 1;
      scratch_short_q <= 34'(desc_i.scratch_lines) < (many_runs_q ? {need_lines_q, 1'b0}
                                                                  : {1'b0, need_lines_q});
    end
  end

  // Null bytes of a sort key count toward its 16 bytes
  logic [6:0] sort_key_bytes;

  always_comb begin
    sort_key_bytes = '0;
    for (int k = 0; k < MaxKeyCols; k++) begin
      if (ref_used[k]) begin
        sort_key_bytes = sort_key_bytes + 7'(cap_q[k].nullable) +
            7'(key_col_bytes(col_type_e'(desc_i.key_type[k]), desc_i.key_width_m1[k]));
      end
    end
  end

  // Final check, first failure wins
  logic                    count_bad;
  logic     [    Refs-1:0] ref_bad;
  logic     [    Refs-1:0] key_bad;
  logic                    payload_bad;
  logic     [MaxPreds-1:0] pred_type_bad;
  logic                    fail;
  job_err_t                result;
  logic     [        63:0] side_offset;

  always_comb begin
    count_bad = (hdr_q.num_cols == '0);
    for (int r = 0; r < Refs; r++) begin
      ref_bad[r] = ref_used[r] && (ref_col[r] >= hdr_q.num_cols);
    end
    key_bad = '0;
    for (int k = 0; k < MaxKeyCols; k++) begin
      key_bad[k] = ref_used[k] && ((cap_q[k].col_type != desc_i.key_type[k])
          || ((desc_i.key_type[k] == 4'(TypeBytes)) && (cap_q[k].width_m1 != desc_i.key_width_m1[k])));
    end
    payload_bad = payload_used && (!is_valid_type(cap_q[PayloadRef].col_type) ||
                                   ((cap_q[PayloadRef].col_type == 4'(TypeBytes)) &&
                                    (cap_q[PayloadRef].width_m1 > MaxPayloadWidthM1)));
    for (int p = 0; p < MaxPreds; p++) begin
      pred_type_bad[p] = ref_used[PredRef+p] && !is_valid_type(cap_q[PredRef+p].col_type);
    end

    side_offset = side_q ? ProbeDetail : 64'd0;
    fail = 1'b1;
    result.code = ErrTableDesc;
    result.detail = '0;
    if (rd_err_i) begin
      result.code   = ErrReadResp;
      result.detail = rd_err_detail_i;
    end else if (pred_q) begin
      fail = 1'b0;
      result.code = ErrNone;
    end else if (count_bad) begin
      result.detail = 64'(CountDetail) + side_offset;
    end else if (ref_bad != '0) begin
      for (int r = Refs - 1; r >= 0; r--) begin
        if (ref_bad[r]) result.detail = 64'(ref_col[r]) + side_offset;
      end
    end else if (align_fail_q) begin
      result.detail = 64'(align_col_q) + side_offset;
    end else if (rows_fail_q) begin
      result.detail = 64'(rows_col_q) + side_offset;
    end else if (payload_bad) begin
      result.detail = 64'(ref_col[PayloadRef]);
    end else if (pred_type_bad != '0) begin
      for (int p = MaxPreds - 1; p >= 0; p--) begin
        if (pred_type_bad[p]) result.detail = 64'(ref_col[PredRef+p]) + side_offset;
      end
    end else if (key_bad != '0) begin
      result.code = ErrKey;
      for (int k = MaxKeyCols - 1; k >= 0; k--) begin
        if (key_bad[k]) result.detail = 64'(k) + side_offset;
      end
    end else if (sort && sort_key_bytes > 7'(KeyBytes)) begin
      result.code   = ErrKey;
      result.detail = 64'd4;
    end else if (sort && scratch_short_q) begin
      result.code = ErrScratchOverflow;
    end else begin
      fail = 1'b0;
      result.code = ErrNone;
    end
  end

  // Scan configuration of this side: key columns, then the payload, then a
  // slot of its own for every predicate on this side in predicate order
  scan_cfg_t   scan;
  filter_cfg_t filter;
  slot_cols_t  slot_col;

  always_comb begin
    logic [SlotCntW-1:0] slot;
    scan = '0;
    filter = '0;
    slot_col = '0;
    scan.rows = hdr_q.rows;
    for (int k = 0; k < MaxKeyCols; k++) begin
      if (ref_used[k]) begin
        scan.col[k] = to_cfg(cap_q[k]);
        slot_col[k] = ref_col[k];
      end
    end
    slot = SlotCntW'(desc_i.key_cols_m1) + SlotCntW'(1);
    if (payload_used) begin
      scan.col[slot] = to_cfg(cap_q[PayloadRef]);
      slot_col[slot] = ref_col[PayloadRef];
      slot += SlotCntW'(1);
    end
    for (int p = 0; p < MaxPreds; p++) begin
      if (ref_used[PredRef+p]) begin
        scan.col[slot] = to_cfg(cap_q[PredRef+p]);
        slot_col[slot] = ref_col[PredRef+p];
        filter.pred[p].active = 1'b1;
        filter.pred[p].slot = ColSlotW'(slot);
        filter.pred[p].op = pred_op_e'(preds_q[p].op);
        filter.pred[p].col_type = col_type_e'(cap_q[PredRef+p].col_type);
        filter.pred[p].constant = preds_q[p].constant;
        slot += SlotCntW'(1);
      end
    end
    scan.num_cols = slot;
  end

  // The row count was checked already and the rest is reserved
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic col_cfg_t to_cfg(col_entry_t e);
    /* verilator lint_on UNUSEDSIGNAL */
    col_cfg_t c;
    c.col_type = col_type_e'(e.col_type);
    c.width_m1 = e.width_m1;
    c.nullable = e.nullable;
    c.addr     = e.addr;
    c.bytes    = e.bytes;
    return c;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= TblIdle;
      side_q           <= 1'b0;
      pred_q           <= 1'b0;
      preds_q          <= '0;
      build_filter_q   <= '0;
      probe_filter_q   <= '0;
      build_slot_col_q <= '0;
      probe_slot_col_q <= '0;
      beat_idx_q       <= '0;
      stage_valid_q    <= 1'b0;
      stage_idx_q      <= '0;
      stage_data_q     <= '0;
      hdr_q            <= '0;
      align_fail_q     <= 1'b0;
      align_col_q      <= '0;
      rows_fail_q      <= 1'b0;
      rows_col_q       <= '0;
      cap_q            <= '0;
      build_scan_q     <= '0;
      probe_scan_q     <= '0;
      rd_valid_o       <= 1'b0;
      done_o           <= 1'b0;
      fail_o           <= 1'b0;
      err_o            <= '{code: ErrNone, detail: '0};
    end else begin
      done_o <= 1'b0;

      // Stage 1: register the beat
      stage_valid_q <= beat_valid_i && (state_q == TblData);
      if (beat_valid_i && (state_q == TblData)) begin
        stage_data_q <= beat_data_i;
        stage_idx_q  <= beat_idx_q;
        beat_idx_q   <= beat_idx_q + 1'b1;
      end

      // Stage 2: header, sticky failures, captures
      if (stage_valid_q) begin
        if (pred_q) preds_q <= stage_data_q[MaxPreds*$bits(pred_entry_t)-1:0];
        if (stage_idx_q == 2'd0 && !pred_q) hdr_q <= hdr;
        if (beat_align_fail && !align_fail_q) begin
          align_fail_q <= 1'b1;
          align_col_q  <= beat_align_col;
        end
        if (beat_rows_fail && !rows_fail_q) begin
          rows_fail_q <= 1'b1;
          rows_col_q  <= beat_rows_col;
        end
        for (int r = 0; r < Refs; r++) begin
          for (int j = 0; j < TblEntriesPerBeat; j++) begin
            if (!pred_q && is_col[j] && (col_idx[j] == ref_col[r])) cap_q[r] <= entry[j];
          end
        end
      end

      unique case (state_q)
        TblIdle: begin
          if (start_i) begin
            side_q       <= side_i;
            pred_q       <= pred_i;
            beat_idx_q   <= '0;
            hdr_q        <= '0;
            align_fail_q <= 1'b0;
            rows_fail_q  <= 1'b0;
            cap_q        <= '0;
            rd_valid_o   <= 1'b1;
            state_q      <= TblReq;
          end
        end
        TblReq: begin
          if (rd_ready_i) begin
            rd_valid_o <= 1'b0;
            state_q    <= TblData;
          end
        end
        TblData: begin
          if (rd_done_i) state_q <= TblEval;
        end
        TblEval: begin
          done_o <= 1'b1;
          fail_o <= fail;
          err_o  <= result;
          if (!fail && !pred_q) begin
            if (side_q) begin
              probe_scan_q     <= scan;
              probe_filter_q   <= filter;
              probe_slot_col_q <= slot_col;
            end else begin
              build_scan_q     <= scan;
              build_filter_q   <= filter;
              build_slot_col_q <= slot_col;
            end
          end
          state_q <= TblIdle;
        end
        default: state_q <= TblIdle;
      endcase
    end
  end

  assign busy_o = (state_q != TblIdle);
  assign build_scan_o = build_scan_q;
  assign probe_scan_o = probe_scan_q;
  assign build_filter_o = build_filter_q;
  assign probe_filter_o = probe_filter_q;
  assign build_slot_col_o = build_slot_col_q;
  assign probe_slot_col_o = probe_slot_col_q;

  // Assertions
  `QAE_ASSERT(tbl_start_idle, start_i |-> (state_q == TblIdle))
  `QAE_ASSERT(tbl_four_beats,
              (rd_done_i && (state_q == TblData) && !rd_err_i && !pred_q) |-> (beat_idx_q == 2'd0))
  `QAE_ASSERT(tbl_one_pred_beat,
              (rd_done_i && (state_q == TblData) && !rd_err_i && pred_q) |-> (beat_idx_q == 2'd1))
  `QAE_ASSERT(tbl_slots_fit,
              (state_q == TblEval && !fail && !pred_q) |-> (scan.num_cols <= SlotCntW'(MaxCols)))
  `QAE_ASSERT(tbl_no_stage_at_eval, (state_q == TblEval) |-> !stage_valid_q)
  `QAE_ASSERT_KNOWN(tbl_done_known, done_o)
  `QAE_COVER(tbl_fail, done_o && fail_o && (err_o.code == ErrTableDesc))
  `QAE_COVER(tbl_key_mismatch, done_o && fail_o && (err_o.code == ErrKey))

endmodule
