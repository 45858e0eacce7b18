// Spill packer with the masked remainder register, for the equivalence proof of M085
module qae_spill_pack_proof
  import qae_pkg::*;
  import qae_spill_pkg::*;
(
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        flush_i,
    input  logic                                                        info_valid_i,
    input  grp_info_t                                                   info_i,
    input  logic            [SpillFields-1:0][    FieldPushW-1:0]       push_count_i,
    input  logic            [SpillFields-1:0][FieldPushWords-1:0][63:0] push_word_i,
    output logic                                                        stall_o,
    input  logic                                                        upstream_idle_i,
    output logic                                                        out_valid_o,
    input  logic                                                        out_ready_i,
    output spill_out_beat_t                                             out_o,
    output logic                                                        idle_o
);

  qae_spill_pack u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .info_valid_i   (info_valid_i),
      .info_i         (info_i),
      .push_count_i   (push_count_i),
      .push_word_i    (push_word_i),
      .stall_o        (stall_o),
      .upstream_idle_i(upstream_idle_i),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_o          (out_o),
      .idle_o         (idle_o)
  );

  // Proof invariants
  //
  // The mutant changes the remainders of the open group in a flush, when no
  // group is open, and every opening of a group loads them. The remainders,
  // masked by the open bit, are matched by name in their place.
  (* keep *) logic [SpillFields-1:0][BlockWordsW-1:0] proof_rem;

  assign proof_rem = u_pack.open_q ? u_pack.rem_q : '0;

endmodule
