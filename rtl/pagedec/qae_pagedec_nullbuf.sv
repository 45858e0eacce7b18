// Null entry rings of all columns in one RAM.
// A page's bitmap comes before its values, so its words wait here until the
// rows they cover are assembled. Each column gets a ring of NullWords entries,
// the bitmap of a 4,096-row page, and the later words of larger pages are read
// again from memory as the ring drains. Entries move on to the column's
// expander at one read per cycle.
`include "qae_assert.svh"

module qae_pagedec_nullbuf
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   clear_i,
    input  logic                                   push_i,
    input  slot_t                                  slot_i,
    input  null_ent_t                              entry_i,
    output logic      [MaxCols-1:0]                space_o,
    output logic      [MaxCols-1:0][NullFreeW-1:0] free_o,
    input  logic      [MaxCols-1:0][          1:0] fill_i,
    output logic      [MaxCols-1:0]                out_valid_o,
    output null_ent_t                              out_o
);

  localparam int unsigned PtrW = $clog2(NullWords) + 1;
  localparam int unsigned IdxW = $clog2(NullWords);

  logic  [  MaxCols-1:0][PtrW-1:0] wr_q;
  logic  [  MaxCols-1:0][PtrW-1:0] rd_q;
  logic  [  MaxCols-1:0]           want;
  logic  [  MaxCols-1:0]           prio_q;
  logic  [  MaxCols-1:0]           pick;
  slot_t                           pick_slot;
  logic                            re;
  logic                            inflight_q;
  slot_t                           inflight_slot_q;
  logic  [NullAddrW-1:0]           waddr;
  logic  [NullAddrW-1:0]           raddr;

  // An entry is read only when the expander can take it with the one in flight
  always_comb begin
    for (int c = 0; c < MaxCols; c++) begin
      logic [1:0] arriving;
      arriving = (inflight_q && inflight_slot_q == slot_t'(c)) ? 2'd1 : 2'd0;
      space_o[c] = (wr_q[c] - rd_q[c]) < PtrW'(NullWords);
      free_o[c] = NullFreeW'(PtrW'(NullWords) - (wr_q[c] - rd_q[c]));
      want[c] = (wr_q[c] != rd_q[c]) && ((3'(fill_i[c]) + 3'(arriving)) < 3'(NullEntries));
    end
  end

  // Round robin over the columns
  always_comb begin
    logic [2*MaxCols-1:0] masked;
    logic [2*MaxCols-1:0] first;
    masked = {want, want & prio_q};
    first = masked & ~(masked - 1'b1);
    pick = ((want & prio_q) != '0) ? first[MaxCols-1:0] : first[2*MaxCols-1:MaxCols];
    pick_slot = '0;
    for (int c = 0; c < MaxCols; c++) begin
      if (pick[c]) pick_slot = slot_t'(c);
    end
  end

  assign re    = want != '0;
  assign waddr = {slot_i, wr_q[slot_i][IdxW-1:0]};
  assign raddr = {pick_slot, rd_q[pick_slot][IdxW-1:0]};

  qae_ram_1r1w #(
      .Width($bits(null_ent_t)),
      .Depth(MaxCols * NullWords)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(out_o),
      .we_i   (push_i),
      .waddr_i(waddr),
      .wdata_i(entry_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q            <= '0;
      rd_q            <= '0;
      prio_q          <= '1;
      inflight_q      <= 1'b0;
      inflight_slot_q <= '0;
    end else if (clear_i) begin
      wr_q            <= '0;
      rd_q            <= '0;
      prio_q          <= '1;
      inflight_q      <= 1'b0;
      inflight_slot_q <= '0;
    end else begin
      if (push_i) wr_q[slot_i] <= wr_q[slot_i] + 1'b1;
      if (re) begin
        rd_q[pick_slot] <= rd_q[pick_slot] + 1'b1;
        prio_q <= ~((pick << 1) - 1'b1);
      end
      inflight_q      <= re;
      inflight_slot_q <= pick_slot;
    end
  end

  always_comb begin
    out_valid_o = '0;
    if (inflight_q) out_valid_o[inflight_slot_q] = 1'b1;
  end

  // Checks
  `QAE_ASSERT(push_space_a, push_i |-> space_o[slot_i])
  `QAE_ASSERT(push_slot_a, push_i |-> (int'(slot_i) < MaxCols))
  `QAE_ASSERT_ONEHOT0(pick_onehot_a, pick)
  for (genvar c = 0; c < MaxCols; c++) begin : g_ring
    `QAE_ASSERT(ring_bound_a, (wr_q[c] - rd_q[c]) <= PtrW'(NullWords))
  end

endmodule
