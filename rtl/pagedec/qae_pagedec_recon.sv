// Lane back end: value extraction, zigzag inverse and DPCM reconstruction.
// The located group is cut from the window, signed values and Rice differences
// are mapped back, and a Rice group is summed in two prefix stages before the
// running value of its context is added. Bit-packed and constant values pass
// the adder stages unchanged, so every group takes the same four cycles.
`include "qae_assert.svh"

module qae_pagedec_recon
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clear_i,
    input  logic     en_i,
    input  logic     in_valid_i,
    input  grp_t     in_i,
    output logic     wr_valid_o,
    output quad_wr_t wr_o
);

  typedef struct packed {
    logic             valid;
    logic             ctx;
    logic [1:0]       rot;
    blk_mode_e        mode;
    logic             first;
    logic [2:0]       count;
    logic [7:0]       width;
    logic             is_signed;
    slot_t            slot;
    logic [QuadW-1:0] quad;
  } tag_t;

  // The tag travels whole through the stages, each stage reads what it needs
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t z_tag_q, p_tag_q, a_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Lanes-1:0][ValueW-1:0] z_val_q;
  logic [Lanes-1:0][ValueW-1:0] p_val_q;
  logic [63:0] p_pair0_q, p_pair1_q;
  logic     [Lanes-1:0][ValueW-1:0] a_val_q;
  logic     [      1:0][      63:0] carry_q;
  logic                             out_valid_q;
  quad_wr_t                         out_q;

  function automatic logic [63:0] width_mask(logic [7:0] width);
    unique case (width)
      8'd8:    return 64'h0000_0000_0000_00FF;
      8'd16:   return 64'h0000_0000_0000_FFFF;
      8'd32:   return 64'h0000_0000_FFFF_FFFF;
      default: return 64'hFFFF_FFFF_FFFF_FFFF;
    endcase
  endfunction

  // Inverse of zz(v) = (v << 1) xor (v >> (W - 1)) in W bits
  function automatic logic [63:0] unzigzag(logic [63:0] mapped, logic [7:0] width);
    logic [63:0] mask;
    logic [63:0] m;
    mask = width_mask(width);
    m = mapped & mask;
    return (m >> 1) ^ (m[0] ? mask : 64'd0);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tag_t tag_of(grp_t g, logic valid);
    /* verilator lint_on UNUSEDSIGNAL */
    tag_t t;
    t.valid = valid;
    t.ctx = g.ctx;
    t.rot = g.rot;
    t.mode = g.mode;
    t.first = g.first;
    t.count = g.count;
    t.width = g.width;
    t.is_signed = g.is_signed;
    t.slot = g.slot;
    t.quad = g.quad;
    return t;
  endfunction

  // Cut the four fields from the window
  logic [Lanes-1:0][ValueW-1:0] field;
  logic [Lanes-1:0][ValueW-1:0] raw;

  // Field 0 starts at most 17 bits in and field 1 at most 161 bits in, so
  // their cuts take fewer steps
  for (genvar j = 0; j < Lanes; j++) begin : g_field
    localparam int unsigned CutW = (j == 0) ? 5 : (j == 1) ? 8 : 9;

    qae_pagedec_shift #(
        .InW (LineW),
        .OutW(ValueW),
        .AmtW(CutW)
    ) u_cut (
        .data_i  (in_i.win),
        .amount_i(in_i.shift[j][CutW-1:0]),
        .data_o  (raw[j])
    );
  end

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      logic [ValueW-1:0] mask;
      logic [ValueW-1:0] quot;
      mask = (in_i.len[j] >= 8'd128) ? '1 : ~({ValueW{1'b1}} << in_i.len[j]);
      quot = ValueW'(in_i.quot[j]) << in_i.k;
      field[j] = (raw[j] & mask) | quot;
    end
  end

  // Mapped values back to values or differences, and pair sums
  logic [Lanes-1:0][ValueW-1:0] z_val;
  logic [63:0] z_pair0, z_pair1;

  always_comb begin
    logic [Lanes-1:0][63:0] diff;
    logic [63:0] mask;
    mask  = width_mask(z_tag_q.width);
    z_val = z_val_q;
    diff  = '0;
    unique case (z_tag_q.mode)
      BlkPacked: begin
        if (z_tag_q.is_signed) begin
          for (int j = 0; j < Lanes; j++)
          z_val[j] = ValueW'(unzigzag(z_val_q[j][63:0], z_tag_q.width));
        end
      end
      BlkRice: begin
        for (int j = 0; j < Lanes; j++) begin
          diff[j] = unzigzag(z_val_q[j][63:0], z_tag_q.width);
        end
        if (z_tag_q.first) diff[0] = z_val_q[0][63:0] & mask;
        for (int j = 0; j < Lanes; j++) z_val[j] = ValueW'(diff[j]);
      end
      default: begin
        for (int j = 0; j < Lanes; j++) z_val[j] = ValueW'(z_val_q[0][63:0] & mask);
      end
    endcase
    z_pair0 = diff[0] + diff[1];
    z_pair1 = diff[2] + diff[3];
  end

  // Prefix sums of the four differences
  logic [Lanes-1:0][ValueW-1:0] p_val;

  always_comb begin
    p_val = p_val_q;
    if (p_tag_q.mode == BlkRice) begin
      p_val[1] = ValueW'(p_pair0_q);
      p_val[2] = ValueW'(p_pair0_q + p_val_q[2][63:0]);
      p_val[3] = ValueW'(p_pair0_q + p_pair1_q);
    end
  end

  // Running value of the context
  logic [Lanes-1:0][ValueW-1:0] a_val;
  logic [     63:0]             a_base;

  always_comb begin
    logic [63:0] mask;
    logic [Lanes-1:0][63:0] sum;
    mask = width_mask(a_tag_q.width);
    a_val = a_val_q;
    a_base = a_tag_q.first ? 64'd0 : carry_q[a_tag_q.ctx];
    sum = '0;
    if (a_tag_q.mode == BlkRice) begin
      for (int j = 0; j < Lanes; j++) begin
        sum[j]   = a_base + a_val_q[j][63:0];
        a_val[j] = ValueW'(sum[j] & mask);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_tag_q     <= '0;
      p_tag_q     <= '0;
      a_tag_q     <= '0;
      carry_q     <= '0;
      out_valid_q <= 1'b0;
    end else if (clear_i) begin
      z_tag_q     <= '0;
      p_tag_q     <= '0;
      a_tag_q     <= '0;
      carry_q     <= '0;
      out_valid_q <= 1'b0;
    end else if (en_i) begin
      z_tag_q     <= tag_of(in_i, in_valid_i);
      p_tag_q     <= z_tag_q;
      a_tag_q     <= p_tag_q;
      out_valid_q <= a_tag_q.valid;
      if (a_tag_q.valid && a_tag_q.mode == BlkRice) begin
        carry_q[a_tag_q.ctx] <= a_base + a_val_q[3][63:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      z_val_q <= field;
      p_val_q <= z_val;
      p_pair0_q <= z_pair0;
      p_pair1_q <= z_pair1;
      a_val_q <= p_val;
      out_q.slot <= a_tag_q.slot;
      out_q.quad <= a_tag_q.quad;
      out_q.rot <= a_tag_q.rot;
      out_q.count <= a_tag_q.count;
      for (int j = 0; j < Lanes; j++) out_q.value[j] <= a_val[2'(j)-a_tag_q.rot];
    end
  end

  assign wr_valid_o = out_valid_q;
  assign wr_o       = out_q;

  // Checks
  `QAE_ASSERT(cut_range_a, !in_valid_i || (in_i.shift[0] < 9'd32 && in_i.shift[1] < 9'd256))
  `QAE_ASSERT(count_range_a, out_valid_q |-> (out_q.count != 3'd0 && out_q.count <= 3'd4))
  `QAE_ASSERT_KNOWN(out_valid_known_a, out_valid_q)

endmodule
