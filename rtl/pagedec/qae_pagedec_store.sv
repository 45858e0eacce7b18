// Value store of one column: reserved quads in a RAM and a head ring.
// The parser reserves the quads of a block when it dispatches it, so a lane
// never waits for space and blocks of one column may finish out of order.
// Quads are read back in order into an eight-value head ring, where slot i of
// a lane's turned quad only ever lands in entry i or i + 4. Each row of a beat
// reads the ring at the offset that the null bits of the rows before it give,
// so values never move once they are written.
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
  logic                         in_sure_q;
  logic   [           2:0]      in_count_q;
  logic                         take;
  logic                         spec_taken;
  logic   [     QuadW-1:0]      head_quad;
  logic   [     QuadW-1:0]      next_quad;
  logic   [     QuadW-1:0]      raddr;
  logic   [           2:0]      rd_count;
  logic                         re;
  logic                         sure;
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

  assign used = resv_q - rd_q;
  assign space_o = used <= PtrW'(StoreLeadQuads - BlockValues / Lanes);
  assign resv_ptr_o = resv_q[QuadW-1:0];

  // Quad arriving from the RAM
  assign kept = hcnt_q - 4'(pop_i);
  assign take = inflight_q && (kept + 4'(in_count_q) <= 4'(HeadValues));
  assign spec_taken = take && !in_sure_q;
  assign incoming = take ? 4'(in_count_q) : 4'd0;
  assign hcnt_d = kept + incoming;

  // Next read. A quad that fits beside all that the ring holds next cycle is
  // freed when its read starts. Any other is read before the beat that makes
  // room for it is known, stays in the store until it is taken, and is read
  // again when it does not fit, because the RAM output lasts one cycle. No
  // quad is read ahead of a full ring, whose next two beats have their values
  // anyway. On a quad boundary that leaves only sure reads, so the parser keeps
  // the whole store there.
  assign head_quad = rd_q[QuadW-1:0];
  assign next_quad = head_quad + 1'b1;
  assign raddr = spec_taken ? next_quad : head_quad;
  assign rd_count = spec_taken ? count_q[next_quad] : count_q[head_quad];
  assign re = (spec_taken ? written_q[next_quad] : written_q[head_quad]) &&
              (hcnt_d < 4'(HeadValues));
  assign sure = hcnt_d + 4'(rd_count) <= 4'(HeadValues);

  qae_ram_1r1w #(
      .Width(QuadBits),
      .Depth(StoreQuads)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (wr_i),
      .waddr_i(wr_quad_i),
      .wdata_i(wr_value_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q     <= '0;
      rd_q       <= '0;
      written_q  <= '0;
      count_q    <= '0;
      inflight_q <= 1'b0;
      in_sure_q  <= 1'b0;
      in_count_q <= '0;
      hcnt_q     <= '0;
      head_rd_q  <= '0;
      head_wr_q  <= '0;
    end else if (clear_i) begin
      resv_q     <= '0;
      rd_q       <= '0;
      written_q  <= '0;
      count_q    <= '0;
      inflight_q <= 1'b0;
      in_sure_q  <= 1'b0;
      in_count_q <= '0;
      hcnt_q     <= '0;
      head_rd_q  <= '0;
      head_wr_q  <= '0;
    end else begin
      if (resv_i) resv_q <= resv_q + PtrW'(resv_quads_i);
      if (wr_i) begin
        written_q[wr_quad_i] <= 1'b1;
        count_q[wr_quad_i]   <= wr_count_i;
      end
      if (spec_taken) written_q[head_quad] <= 1'b0;
      if (re && sure) written_q[raddr] <= 1'b0;
      rd_q       <= rd_q + PtrW'(spec_taken) + PtrW'(re && sure);
      inflight_q <= re;
      in_sure_q  <= sure;
      in_count_q <= rd_count;
      hcnt_q     <= hcnt_d;
      head_rd_q  <= head_rd_q + HeadW'(pop_i);
      head_wr_q  <= head_wr_q + HeadW'(incoming);
    end
  end

  assign quad = rdata;

  // Ring write of the quad taken
  always_comb begin
    logic [HeadW-1:0] offset;
    for (int i = 0; i < HeadValues; i++) begin
      offset = HeadW'(i) - head_wr_q;
      head_we[i] = take && (3'(offset) < in_count_q);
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
  // A quad must arrive turned to the ring position it is written at
  logic [StoreQuads-1:0][1:0] rot_q;
  logic [           1:0]      in_rot_q;

  always_ff @(posedge clk_i) begin
    if (wr_i) rot_q[wr_quad_i] <= wr_rot_i;
    in_rot_q <= rot_q[raddr];
  end

  `QAE_ASSERT(quad_turn_a, take |-> in_rot_q == head_wr_q[1:0])
`endif
  `QAE_ASSERT(sure_taken_a, (inflight_q && in_sure_q) |-> take)
  `QAE_ASSERT(spec_kept_a, (inflight_q && !in_sure_q) |-> written_q[head_quad])
  `QAE_ASSERT(pop_bound_a, 4'(pop_i) <= hcnt_q)
  `QAE_ASSERT(head_bound_a, hcnt_q <= 4'(HeadValues))
  `QAE_ASSERT(resv_bound_a, used <= PtrW'(StoreQuads))
  `QAE_ASSERT(write_free_a, wr_i |-> !written_q[wr_quad_i])
  `QAE_ASSERT(
      write_reserved_a,
      wr_i |-> ((PtrW'(wr_quad_i) - rd_q) & PtrW'(StoreQuads - 1)) < used || used == PtrW'(StoreQuads))

endmodule
