// Descriptor checks 1 to 5
//
// The first stage evaluates every condition of the checks in parallel and
// registers one flag per condition. The second stage picks the first failing
// condition in the order of the checks and registers its code and detail, so
// a result leaves two cycles after its descriptor came in.
module qae_cmd_check
  import qae_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    // Tag, Bloom flag, key columns and reserved fields are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_desc_t        desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             valid_o,
    output logic             ok_o,
    output err_code_e        code_o,
    output logic      [63:0] detail_o
);

  `include "qae_assert.svh"

  localparam int unsigned MaxKeyBytes = KeyBytes;
  localparam int unsigned MinRunRecords = 16;
  localparam int unsigned MaxFanIn = 64;

  typedef struct packed {
    logic                  opcode_bad;
    logic [3:0]            opcode;
    logic                  fmt_bad;
    logic [1:0]            fmt;
    logic                  unsupported;
    logic                  build_misaligned;
    logic                  probe_misaligned;
    logic                  out_misaligned;
    logic                  scratch_misaligned;
    logic                  pred_misaligned;
    logic                  out_empty;
    logic                  capacity_big;
    logic                  run_size_bad;
    logic                  fan_in_bad;
    logic [MaxKeyCols-1:0] key_type_bad;
    logic                  key_wide;
    logic                  notin_multi;
  } flags_t;

  flags_t                  flags_d;
  flags_t                  flags_q;
  logic                    flags_valid_q;
  logic   [MaxKeyCols-1:0] key_used;
  logic   [           6:0] key_bytes;
  logic                    sort;

  // Stage 1: one flag per condition
  always_comb begin
    key_bytes = '0;
    for (int k = 0; k < MaxKeyCols; k++) begin
      key_used[k] = (2'(k) <= desc_i.key_cols_m1);
      if (key_used[k]) begin
        key_bytes = key_bytes +
            7'(key_col_bytes(col_type_e'(desc_i.key_type[k]), desc_i.key_width_m1[k]));
      end
    end

    flags_d = '0;
    flags_d.opcode = desc_i.opcode;
    flags_d.fmt = desc_i.fmt;
    unique case (desc_i.opcode)
      OpJoinInner, OpJoinLeftOuter, OpJoinRightOuter, OpJoinFullOuter: begin
        flags_d.fmt_bad = (desc_i.fmt > 2'(FmtPairPay));
      end
      OpJoinSemi, OpJoinAnti, OpJoinNotIn: begin
        flags_d.fmt_bad = (desc_i.fmt != 2'(FmtPair));
      end
      OpSort: begin
        flags_d.fmt_bad = (desc_i.fmt > 2'(SortFmtRowId));
      end
      default: flags_d.opcode_bad = 1'b1;
    endcase
    sort = (desc_i.opcode == OpSort);
    flags_d.unsupported = (desc_i.pred_count > 3'(MaxPreds)) || (!sort && desc_i.topk != '0);
    flags_d.build_misaligned = (desc_i.build_table[5:0] != '0);
    flags_d.probe_misaligned = !sort && (desc_i.probe_table[5:0] != '0);
    flags_d.out_misaligned = (desc_i.out_base[5:0] != '0);
    flags_d.scratch_misaligned = (desc_i.scratch_lines != '0) && (desc_i.scratch_base[5:0] != '0);
    flags_d.pred_misaligned = (desc_i.pred_count != '0) && (desc_i.pred_addr[5:0] != '0);
    flags_d.out_empty = (desc_i.out_lines == '0);
    flags_d.capacity_big = !sort && (32'(desc_i.capacity) > 32'(TableEntries));

    // A sort run holds a power of two of records, 16 up to the run buffer
    flags_d.run_size_bad = sort && (desc_i.capacity != '0) &&
        (((desc_i.capacity & (desc_i.capacity - 16'd1)) != '0) ||
         (desc_i.capacity < 16'(MinRunRecords)) ||
         (32'(desc_i.capacity) > 32'(RunRecords)));
    flags_d.fan_in_bad = sort && ((desc_i.fan_in == 8'd1) || (desc_i.fan_in > 8'(MaxFanIn)));
    for (int k = 0; k < MaxKeyCols; k++) begin
      flags_d.key_type_bad[k] = key_used[k] && !is_valid_type(desc_i.key_type[k]);
    end
    flags_d.key_wide = (key_bytes > 7'(MaxKeyBytes));
    flags_d.notin_multi = (desc_i.opcode == OpJoinNotIn) && (desc_i.key_cols_m1 != '0);
  end

  // Stage 2: first failure in check order
  err_code_e code_d;
  logic [63:0] detail_d;

  always_comb begin
    code_d   = ErrNone;
    detail_d = '0;
    if (flags_q.opcode_bad) begin
      code_d   = ErrOpcode;
      detail_d = 64'(flags_q.opcode);
    end else if (flags_q.fmt_bad) begin
      code_d   = ErrOpcode;
      detail_d = 64'h100 + 64'(flags_q.fmt);
    end else if (flags_q.unsupported) begin
      code_d   = ErrUnsupported;
      detail_d = 64'd7;
    end else if (flags_q.build_misaligned) begin
      code_d   = ErrAlign;
      detail_d = 64'd1;
    end else if (flags_q.probe_misaligned) begin
      code_d   = ErrAlign;
      detail_d = 64'd2;
    end else if (flags_q.out_misaligned) begin
      code_d   = ErrAlign;
      detail_d = 64'd3;
    end else if (flags_q.scratch_misaligned) begin
      code_d   = ErrAlign;
      detail_d = 64'd5;
    end else if (flags_q.pred_misaligned) begin
      code_d   = ErrAlign;
      detail_d = 64'd6;
    end else if (flags_q.out_empty) begin
      code_d   = ErrRegion;
      detail_d = 64'd3;
    end else if (flags_q.capacity_big || flags_q.run_size_bad || flags_q.fan_in_bad) begin
      code_d   = ErrRegion;
      detail_d = 64'd0;
    end else if (flags_q.key_type_bad != '0) begin
      code_d = ErrKey;
      for (int k = MaxKeyCols - 1; k >= 0; k--) begin
        if (flags_q.key_type_bad[k]) detail_d = 64'(k);
      end
    end else if (flags_q.key_wide) begin
      code_d   = ErrKey;
      detail_d = 64'd4;
    end else if (flags_q.notin_multi) begin
      code_d   = ErrNotIn;
      detail_d = 64'd0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q       <= '0;
      flags_valid_q <= 1'b0;
      valid_o       <= 1'b0;
      ok_o          <= 1'b0;
      code_o        <= ErrNone;
      detail_o      <= '0;
    end else begin
      flags_valid_q <= valid_i;
      if (valid_i) flags_q <= flags_d;
      valid_o <= flags_valid_q;
      if (flags_valid_q) begin
        ok_o     <= (code_d == ErrNone);
        code_o   <= code_d;
        detail_o <= detail_d;
      end
    end
  end

  // Assertions
  `QAE_ASSERT(check_result_known, valid_o |-> !$isunknown({ok_o, code_o, detail_o}))
  `QAE_ASSERT_KNOWN(check_valid_known, valid_o)
  `QAE_COVER(check_reject, valid_o && !ok_o)

endmodule
