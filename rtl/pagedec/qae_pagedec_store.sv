// Value store of one column: reserved quads in a RAM and a head ring.
// The parser reserves the quads of a block when it dispatches it, so a lane
// never waits for space and blocks of one column may finish out of order.
// Quads are read back in order into an eight-value head ring, where slot i of
// a lane's turned quad only ever lands in entry i or i + 4, and a quad that
// does not fit when it arrives waits in a one-quad hold register. Each row of
// a beat reads the ring at the offset that the null bits of the rows before it
// give, so values never move once they are written.
`include "qae_assert.svh"

module qae_pagedec_store
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    // Reservation by the parser
    input  logic                           resv_i,
    input  logic   [      2:0]             resv_quads_i,
    output logic   [QuadW-1:0]             resv_ptr_o,
    output logic                           space_o,
    // Quad writes from the lanes
    input  logic                           wr_i,
    input  logic   [QuadW-1:0]             wr_quad_i,
    // Turn of the quad, only checked against the ring position
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   [      1:0]             wr_rot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [      2:0]             wr_count_i,
    input  logic   [Lanes-1:0][ValueW-1:0] wr_value_i,
    // Head ring
    input  logic   [Lanes-1:0]             null_bits_i,
    output value_t [Lanes-1:0]             row_value_o,
    output logic   [      3:0]             head_count_o,
    input  logic   [      2:0]             pop_i
);

  localparam int unsigned PtrW = QuadW + 1;
  localparam int unsigned QuadBits = Lanes * ValueW;
  localparam int unsigned HeadW = $clog2(HeadValues);

  logic [PtrW-1:0] resv_q, rd_q;
  logic   [StoreQuads-1:0]      written_q;
  logic   [StoreQuads-1:0][2:0] count_q;

  logic                         inflight_q;
  logic   [           2:0]      in_count_q;
  logic                         hold_q;
  logic   [           2:0]      hold_count_q;
  value_t [     Lanes-1:0]      hold_value_q;
  logic                         pending;
  logic   [           2:0]      pending_count;
  logic                         take;
  logic                         hold_d;
  logic   [     QuadW-1:0]      head_quad;
  logic                         re;
  logic   [  QuadBits-1:0]      rdata;

  value_t [HeadValues-1:0]      head_q;
  value_t [     Lanes-1:0]      quad;
  logic   [HeadValues-1:0]      head_we;
  logic [HeadW-1:0] head_rd_q, head_wr_q;
  logic [     3:0] hcnt_q;

  logic [PtrW-1:0] used;
  logic [     3:0] kept;
  logic [     3:0] incoming;
  logic [     3:0] hcnt_d;

  if (StoreLeadQuads > StoreQuads) begin : g_bad_lead
    $error("qae_pagedec_store: StoreLeadQuads exceeds StoreQuads");
  end

  assign used = resv_q - rd_q;
  assign space_o = used <= PtrW'(StoreLeadQuads - BlockValues / Lanes);
  assign resv_ptr_o = resv_q[QuadW-1:0];

  // Quad waiting for the ring. The hold register and the RAM output are
  // never both full, and the held quad is the older one.
  assign pending = hold_q || inflight_q;
  assign pending_count = hold_q ? hold_count_q : in_count_q;
  assign quad = hold_q ? hold_value_q : rdata;

  assign kept = hcnt_q - 4'(pop_i);
  assign take = pending && (kept + 4'(pending_count) <= 4'(HeadValues));
  assign incoming = take ? 4'(pending_count) : 4'd0;
  assign hcnt_d = kept + incoming;
  assign hold_d = pending && !take;

  // Next read. Every read frees its store entry at once. We read nothing
  // while a quad stays held, because the held quad fits next cycle only if
  // that beat takes values, and the RAM output would then be lost. Nor do we
  // read ahead of a ring that is full next cycle, since its next two beats
  // have their values anyway.
  assign head_quad = rd_q[QuadW-1:0];
  assign re = written_q[head_quad] && (hcnt_d < 4'(HeadValues)) && !hold_d;

  qae_ram_1r1w #(
      .Width(QuadBits),
      .Depth(StoreQuads)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(head_quad),
      .rdata_o(rdata),
      .we_i   (wr_i),
      .waddr_i(wr_quad_i),
      .wdata_i(wr_value_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q       <= '0;
      rd_q         <= '0;
      written_q    <= '0;
      count_q      <= '0;
      inflight_q   <= 1'b0;
      in_count_q   <= '0;
      hold_q       <= 1'b0;
      hold_count_q <= '0;
      hcnt_q       <= '0;
      head_rd_q    <= '0;
      head_wr_q    <= '0;
    end else if (clear_i) begin
      resv_q       <= '0;
      rd_q         <= '0;
      written_q    <= '0;
      count_q      <= '0;
      inflight_q   <= 1'b0;
      in_count_q   <= '0;
      hold_q       <= 1'b0;
      hold_count_q <= '0;
      hcnt_q       <= '0;
      head_rd_q    <= '0;
      head_wr_q    <= '0;
    end else begin
      if (resv_i) resv_q <= resv_q + PtrW'(resv_quads_i);
      if (wr_i) begin
        written_q[wr_quad_i] <= 1'b1;
        count_q[wr_quad_i]   <= wr_count_i;
      end
      if (re) written_q[head_quad] <= 1'b0;
      rd_q       <= rd_q + PtrW'(re);
      inflight_q <= re;
      in_count_q <= count_q[head_quad];
      hold_q     <= hold_d;
      if (inflight_q && !take) hold_count_q <= in_count_q;
      hcnt_q    <= hcnt_d;
      head_rd_q <= head_rd_q + HeadW'(pop_i);
      head_wr_q <= head_wr_q + HeadW'(incoming);
    end
  end

  always_ff @(posedge clk_i) begin
    if (inflight_q && !take) hold_value_q <= rdata;
  end

  // Ring write of the quad taken
  always_comb begin
    logic [HeadW-1:0] offset;
    for (int i = 0; i < HeadValues; i++) begin
      offset = HeadW'(i) - head_wr_q;
      head_we[i] = take && (3'(offset) < pending_count);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < HeadValues; i++) begin
      if (head_we[i]) head_q[i] <= quad[i%Lanes];
    end
  end

  // Row reads: row r takes the value after the non-null rows before it
  always_comb begin
    logic [HeadW-1:0] pos;
    pos = head_rd_q;
    for (int r = 0; r < Lanes; r++) begin
      row_value_o[r] = head_q[pos];
      pos = pos + HeadW'(!null_bits_i[r]);
    end
  end

  assign head_count_o = hcnt_q;

  // Checks
`ifndef SYNTHESIS
  // Turn and store position of the quads at the RAM output and in the hold
  // register, and the position of the next quad due at the ring
  logic [StoreQuads-1:0][1:0] rot_q;
  logic [           1:0]      in_rot_q;
  logic [           1:0]      hold_rot_q;
  logic [     QuadW-1:0]      in_quad_q;
  logic [     QuadW-1:0]      hold_quad_q;
  logic [     QuadW-1:0]      due_quad_q;
  logic [           1:0]      pending_rot;
  logic [     QuadW-1:0]      pending_quad;

  always_ff @(posedge clk_i) begin
    if (wr_i) rot_q[wr_quad_i] <= wr_rot_i;
    if (re) begin
      in_rot_q  <= rot_q[head_quad];
      in_quad_q <= head_quad;
    end
    if (inflight_q && !take) begin
      hold_rot_q  <= in_rot_q;
      hold_quad_q <= in_quad_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) due_quad_q <= '0;
    else if (clear_i) due_quad_q <= '0;
    else if (take) due_quad_q <= due_quad_q + 1'b1;
  end

  assign pending_rot  = hold_q ? hold_rot_q : in_rot_q;
  assign pending_quad = hold_q ? hold_quad_q : in_quad_q;

  // A quad must arrive turned to the ring position it is written at, and
  // quads reach the ring in store order
  `QAE_ASSERT(quad_turn_a, take |-> pending_rot == head_wr_q[1:0])
  `QAE_ASSERT(quad_order_a, take |-> pending_quad == due_quad_q)

  // A held quad's entry stays free, because the lead keeps the parser 12
  // quads short of it while no read is made
  `QAE_ASSERT(held_entry_free_a, hold_q |-> !written_q[hold_quad_q])
`endif
  `QAE_COVER(HeldPartialQuad, hold_d && pending_count < 3'(Lanes))
  `QAE_ASSERT(hold_free_a, inflight_q |-> !hold_q)
  `QAE_ASSERT(hold_head_a, hold_d |-> hcnt_d > 4'(Lanes))
  `QAE_ASSERT(pop_bound_a, 4'(pop_i) <= hcnt_q)
  `QAE_ASSERT(head_bound_a, hcnt_q <= 4'(HeadValues))
  `QAE_ASSERT(resv_bound_a, used <= PtrW'(StoreQuads))
  `QAE_ASSERT(write_free_a, wr_i |-> !written_q[wr_quad_i])
  `QAE_ASSERT(
      write_reserved_a,
      wr_i |-> ((PtrW'(wr_quad_i) - rd_q) & PtrW'(StoreQuads - 1)) < used || used == PtrW'(StoreQuads))

endmodule
