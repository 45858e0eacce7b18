`include "qae_assert.svh"

// Row filter for four rows per beat. Every predicate reads its own column
// slot, maps the value and the constant to one unsigned order (signed
// integers with the sign bit flipped, doubles in the key order with -0.0 and
// NaN folded), and compares the 64-bit halves in separate stages. The keep
// mask then goes to qae_filter_pack, which closes the gaps left by dropped
// rows so that every beat but the last leaves full.
module qae_filter
  import qae_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    input  filter_cfg_t cfg_i,
    input  logic        row_valid_i,
    output logic        row_ready_o,
    input  row_beat_t   row_i,
    output logic        row_valid_o,
    input  logic        row_ready_i,
    output row_beat_t   row_o
);

  localparam logic [63:0] CanonicalNan = 64'h7FF8_0000_0000_0000;
  localparam logic [63:0] NegativeZero = 64'h8000_0000_0000_0000;
  localparam int unsigned HalfW = 32;

  typedef struct packed {
    logic                active;
    logic [ColSlotW-1:0] slot;
    pred_op_e            op;
    logic [3:0]          sign_sel;
    logic                is_f64;
    logic                is_bytes;
    logic [63:0]         constant;
  } pred_layout_t;

  // Value in the common order; above marks a bytes value beyond 64 bits
  typedef struct packed {
    logic        above;
    logic [63:0] order;
    logic        is_null;
  } pred_value_t;

  typedef struct packed {
    logic above;
    logic high_eq;
    logic high_lt;
    logic low_eq;
    logic low_lt;
    logic is_null;
  } pred_cmp_t;

  function automatic logic [63:0] f64_order(logic [63:0] value);
    logic [63:0] canonical;
    if (&value[62:52] && |value[51:0]) begin
      canonical = CanonicalNan;
    end else if (value == NegativeZero) begin
      canonical = '0;
    end else begin
      canonical = value;
    end
    return canonical[63] ? ~canonical : {1'b1, canonical[62:0]};
  endfunction

  function automatic logic [63:0] sign_order(logic [63:0] value, logic [3:0] sign_sel);
    logic [63:0] wide;
    case (sign_sel)
      4'b0001: wide = {{56{value[7]}}, value[7:0]};
      4'b0010: wide = {{48{value[15]}}, value[15:0]};
      4'b0100: wide = {{32{value[31]}}, value[31:0]};
      default: wide = value;
    endcase
    return {~wide[63], wide[62:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Predicate layout, one cycle behind cfg_i
  // ---------------------------------------------------------------------------

  pred_layout_t [MaxPreds-1:0] layout_d;
  pred_layout_t [MaxPreds-1:0] layout_q;

  always_comb begin
    for (int unsigned p = 0; p < MaxPreds; p++) begin
      layout_d[p].active = cfg_i.pred[p].active;
      layout_d[p].slot = cfg_i.pred[p].slot;
      layout_d[p].op = cfg_i.pred[p].op;
      layout_d[p].is_f64 = cfg_i.pred[p].col_type == TypeF64;
      layout_d[p].is_bytes = cfg_i.pred[p].col_type == TypeBytes;
      unique case (cfg_i.pred[p].col_type)
        TypeI8:  layout_d[p].sign_sel = 4'b0001;
        TypeI16: layout_d[p].sign_sel = 4'b0010;
        TypeI32: layout_d[p].sign_sel = 4'b0100;
        TypeI64: layout_d[p].sign_sel = 4'b1000;
        default: layout_d[p].sign_sel = 4'b0000;
      endcase
      if (layout_d[p].is_f64) begin
        layout_d[p].constant = f64_order(cfg_i.pred[p].constant);
      end else if (layout_d[p].sign_sel != '0) begin
        layout_d[p].constant = {~cfg_i.pred[p].constant[63], cfg_i.pred[p].constant[62:0]};
      end else begin
        layout_d[p].constant = cfg_i.pred[p].constant;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layout_q <= '0;
    end else begin
      layout_q <= layout_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------

  logic alive_q;
  logic value_valid_q;
  logic cmp_valid_q;
  logic value_ready;
  logic cmp_ready;
  logic pack_ready;
  logic value_load;
  logic cmp_load;

  assign cmp_ready = !cmp_valid_q || pack_ready;
  assign value_ready = !value_valid_q || cmp_ready;
  assign value_load = row_valid_i && value_ready && alive_q && !flush_i;
  assign cmp_load = value_valid_q && cmp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q       <= 1'b0;
      value_valid_q <= 1'b0;
      cmp_valid_q   <= 1'b0;
    end else if (flush_i) begin
      alive_q       <= 1'b1;
      value_valid_q <= 1'b0;
      cmp_valid_q   <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (value_ready) value_valid_q <= row_valid_i && alive_q;
      if (cmp_ready) cmp_valid_q <= value_valid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: select and map
  // ---------------------------------------------------------------------------

  pred_value_t [Lanes-1:0][MaxPreds-1:0] value_d;
  pred_value_t [Lanes-1:0][MaxPreds-1:0] value_q;
  row_beat_t                             value_beat_q;

  always_comb begin
    logic [ValueW-1:0] raw;
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned p = 0; p < MaxPreds; p++) begin
        raw = row_i.row[l].value[layout_q[p].slot];
        value_d[l][p].is_null = row_i.row[l].is_null[layout_q[p].slot];
        value_d[l][p].above = layout_q[p].is_bytes && (raw[ValueW-1:64] != '0);
        if (layout_q[p].is_f64) begin
          value_d[l][p].order = f64_order(raw[63:0]);
        end else if (layout_q[p].sign_sel != '0) begin
          value_d[l][p].order = sign_order(raw[63:0], layout_q[p].sign_sel);
        end else begin
          value_d[l][p].order = raw[63:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (value_load) begin
      value_q      <= value_d;
      value_beat_q <= row_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: compare the halves
  // ---------------------------------------------------------------------------

  pred_cmp_t [Lanes-1:0][MaxPreds-1:0] cmp_d;
  pred_cmp_t [Lanes-1:0][MaxPreds-1:0] cmp_q;
  row_beat_t                           cmp_beat_q;

  always_comb begin
    logic [HalfW-1:0] high;
    logic [HalfW-1:0] low;
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned p = 0; p < MaxPreds; p++) begin
        high = value_q[l][p].order[63:HalfW];
        low = value_q[l][p].order[HalfW-1:0];
        cmp_d[l][p].above = value_q[l][p].above;
        cmp_d[l][p].is_null = value_q[l][p].is_null;
        cmp_d[l][p].high_eq = high == layout_q[p].constant[63:HalfW];
        cmp_d[l][p].high_lt = high < layout_q[p].constant[63:HalfW];
        cmp_d[l][p].low_eq = low == layout_q[p].constant[HalfW-1:0];
        cmp_d[l][p].low_lt = low < layout_q[p].constant[HalfW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_load) begin
      cmp_q      <= cmp_d;
      cmp_beat_q <= value_beat_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: predicate results and the keep mask
  // ---------------------------------------------------------------------------

  logic [Lanes-1:0] keep;

  function automatic logic pred_pass(pred_op_e op, pred_cmp_t cmp);
    logic eq;
    logic lt;
    eq = !cmp.above && cmp.high_eq && cmp.low_eq;
    lt = !cmp.above && (cmp.high_lt || (cmp.high_eq && cmp.low_lt));
    unique case (op)
      PredEq: return !cmp.is_null && eq;
      PredNe: return !cmp.is_null && !eq;
      PredLt: return !cmp.is_null && lt;
      PredLe: return !cmp.is_null && (lt || eq);
      PredGt: return !cmp.is_null && !lt && !eq;
      PredGe: return !cmp.is_null && !lt;
      PredIsNull: return cmp.is_null;
      default: return !cmp.is_null;
    endcase
  endfunction

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      keep[l] = cmp_beat_q.valid[l];
      for (int unsigned p = 0; p < MaxPreds; p++) begin
        if (layout_q[p].active && !pred_pass(layout_q[p].op, cmp_q[l][p])) keep[l] = 1'b0;
      end
    end
  end

  qae_filter_pack u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .valid_i    (cmp_valid_q),
      .ready_o    (pack_ready),
      .row_i      (cmp_beat_q.row),
      .keep_i     (keep),
      .eos_i      (cmp_beat_q.eos),
      .row_valid_o(row_valid_o),
      .row_ready_i(row_ready_i),
      .row_o      (row_o)
  );

  // Nothing is taken in the first cycle out of reset
  assign row_ready_o = alive_q && (value_ready || flush_i);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  function automatic logic lanes_packed(logic [Lanes-1:0] valid, logic eos);
    return ((valid & (valid + Lanes'(1))) == '0) && (valid != '0 || eos);
  endfunction

  logic row_stall;
  assign row_stall = row_valid_i && !row_ready_o;

  `QAE_ASSERT_KNOWN(FilterReadyKnown, row_ready_o)
  `QAE_ASSERT(FilterRowInHeld, row_stall |=> (flush_i || (row_valid_i && $stable(row_i))))
  `QAE_ASSERT(FilterRowInPacked, row_valid_i |-> lanes_packed(row_i.valid, row_i.eos))
  `QAE_ASSERT(FilterKeepInLanes, cmp_valid_q |-> ((keep & ~cmp_beat_q.valid) == '0))
  `QAE_ASSERT(FilterLayoutCurrent, value_load |-> $stable(cfg_i))
  `QAE_COVER(FilterAllDropped, cmp_valid_q && pack_ready && keep == '0 && cmp_beat_q.valid != '0)
  `QAE_COVER(FilterMixed, cmp_valid_q && pack_ready && keep != '0 && keep != cmp_beat_q.valid)

endmodule
