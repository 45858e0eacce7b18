// Null entry rings with the masked slot register, for the equivalence proof of M022
module qae_pagedec_nullbuf_proof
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

  qae_pagedec_nullbuf u_nullbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (push_i),
      .slot_i     (slot_i),
      .entry_i    (entry_i),
      .space_o    (space_o),
      .free_o     (free_o),
      .fill_i     (fill_i),
      .out_valid_o(out_valid_o),
      .out_o      (out_o)
  );

  // Proof invariants
  //
  // The mutant changes the read slot in cycles without a read, and with it the
  // read address and the slot register of the entry in flight. The slot
  // register, masked by its valid bit, is matched by name in their place.
  (* keep *) slot_t proof_inflight_slot;

  assign proof_inflight_slot = u_nullbuf.inflight_q ? u_nullbuf.inflight_slot_q : '0;

endmodule
