`include "qae_assert.svh"

// Response pipelines of a walk lane
//
// Directory responses arrive two cycles after the grant and entry responses
// two cycles after theirs. We pick the entries of a stripe out of the bank
// outputs, compare the first one against the key of its walk and register
// the result, so the decision sees the response three cycles after the
// grant.
module qae_hash_walk_pipe
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        flush_i,
    input  logic                                        dir_taken_i,
    input  logic       [       CtxW-1:0]                dir_ctx_i,
    input  logic       [   BankSelW-1:0]                dir_bank_i,
    input  dir_entry_t [  HashBanks-1:0]                dir_data_i,
    input  logic                                        ent_any_gnt_i,
    input  ent_op_e                                     ent_op_i,
    input  logic       [       CtxW-1:0]                ent_ctx_i,
    input  logic       [   BankSelW-1:0]                ent_bank_i,
    input  logic       [            3:0]                ent_gnt_i,
    input  logic                                        ent_stream_i,
    input  logic       [  HashBanks-1:0][EntryBits-1:0] ent_data_i,
    input  side_t      [  HashBanks-1:0]                ent_side_i,
    output logic                                        p1_valid_o,
    output logic       [       CtxW-1:0]                p1_ctx_o,
    input  logic       [       KeyW-1:0]                p2_key_i,
    output logic                                        d2_valid_o,
    output logic       [       CtxW-1:0]                d2_ctx_o,
    output dir_entry_t                                  d2_head_o,
    output logic                                        p3_valid_o,
    output ent_op_e                                     p3_op_o,
    output logic       [       CtxW-1:0]                p3_ctx_o,
    output logic       [            3:0]                p3_gnt_o,
    output logic                                        p3_stream_o,
    output logic                                        p3_eq_o,
    output logic       [  EntryBits-1:0]                p3_first_o,
    output side_t                                       p3_side_o,
    output build_res_t [            3:0]                p3_dup_o,
    output logic       [            3:0]                p3_dup_gnt_o,
    output logic       [GroupCountW-1:0]                inflight_o,
    output logic                                        busy_o
);

  localparam int unsigned DupResW = 32 + PayloadW;

  logic                         d1_valid_q;
  logic       [       CtxW-1:0] d1_ctx_q;
  logic       [   BankSelW-1:0] d1_bank_q;
  logic                         d2_valid_q;
  logic       [       CtxW-1:0] d2_ctx_q;
  logic       [   BankSelW-1:0] d2_bank_q;

  logic                         p1_valid_q;
  ent_op_e                      p1_op_q;
  logic       [       CtxW-1:0] p1_ctx_q;
  logic       [   BankSelW-1:0] p1_bank_q;
  logic       [            3:0] p1_gnt_q;
  logic                         p1_stream_q;
  logic                         p2_valid_q;
  ent_op_e                      p2_op_q;
  logic       [       CtxW-1:0] p2_ctx_q;
  logic       [   BankSelW-1:0] p2_bank_q;
  logic       [            3:0] p2_gnt_q;
  logic                         p2_stream_q;
  logic                         p3_valid_q;
  ent_op_e                      p3_op_q;
  logic       [       CtxW-1:0] p3_ctx_q;
  logic       [            3:0] p3_gnt_q;
  logic                         p3_stream_q;
  logic                         p3_eq_q;
  logic       [  EntryBits-1:0] p3_first_q;
  side_t                        p3_side_q;
  build_res_t [            3:0] p3_dup_q;
  logic       [            3:0] p3_pos_gnt_q;

  logic       [GroupCountW-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      inflight_q <= '0;
    end else if (flush_i) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      inflight_q <= '0;
    end else begin
      d1_valid_q <= dir_taken_i;
      d2_valid_q <= d1_valid_q;
      p1_valid_q <= ent_any_gnt_i;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      inflight_q <= inflight_q + GroupCountW'(ent_any_gnt_i) - GroupCountW'(p3_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    d1_ctx_q <= dir_ctx_i;
    d1_bank_q <= dir_bank_i;
    d2_ctx_q <= d1_ctx_q;
    d2_bank_q <= d1_bank_q;
    p1_op_q <= ent_op_i;
    p1_ctx_q <= ent_ctx_i;
    p1_bank_q <= ent_bank_i;
    p1_gnt_q <= ent_gnt_i;
    p1_stream_q <= ent_stream_i;
    p2_op_q <= p1_op_q;
    p2_ctx_q <= p1_ctx_q;
    p2_bank_q <= p1_bank_q;
    p2_gnt_q <= p1_gnt_q;
    p2_stream_q <= p1_stream_q;
  end

  // Entries of a stripe by bank position, then the key compare. Entry j of
  // a request sits in bank base + j, so position q (bank[1:0] == q) takes
  // its word from one of four banks, and only the first entry, which carries
  // the key and the links, is picked from all sixteen. The results of a
  // stripe therefore leave in bank order, which the reorder buffer allows.
  build_res_t [          3:0] p2_pos;
  logic       [          3:0] p2_pos_gnt;
  logic       [EntryBits-1:0] p2_first;
  side_t                      p2_side;

  always_comb begin
    for (int unsigned q = 0; q < 4; q++) begin
      logic [BankSelW-3:0] upper;
      logic [         1:0] offset;
      logic [BankSelW-1:0] bank;
      upper = p2_bank_q[BankSelW-1:2] + (BankSelW - 2)'(q < 32'(p2_bank_q[1:0]));
      offset = 2'(q) - p2_bank_q[1:0];
      bank = {upper, 2'(q)};
      p2_pos[q] = build_res_t'({ent_data_i[bank][31:0], ent_data_i[bank][32+:PayloadW]});
      p2_pos_gnt[q] = p2_gnt_q[offset];
    end
    p2_first = ent_data_i[p2_bank_q];
    p2_first[DupResW-1:0] = {p2_pos[p2_bank_q[1:0]].payload, p2_pos[p2_bank_q[1:0]].row};
    p2_side = ent_side_i[p2_bank_q];
  end

  assign p1_valid_o = p1_valid_q;
  assign p1_ctx_o   = p1_ctx_q;

  always_ff @(posedge clk_i) begin
    p3_op_q      <= p2_op_q;
    p3_ctx_q     <= p2_ctx_q;
    p3_gnt_q     <= p2_gnt_q;
    p3_pos_gnt_q <= p2_pos_gnt;
    p3_stream_q  <= p2_stream_q;
    p3_eq_q      <= p2_first[KeyW-1:0] == p2_key_i;
    p3_first_q   <= p2_first;
    p3_side_q    <= p2_side;
    p3_dup_q     <= p2_pos;
  end

  assign d2_valid_o   = d2_valid_q;
  assign d2_ctx_o     = d2_ctx_q;
  assign d2_head_o    = dir_data_i[d2_bank_q];
  assign p3_valid_o   = p3_valid_q;
  assign p3_op_o      = p3_op_q;
  assign p3_ctx_o     = p3_ctx_q;
  assign p3_gnt_o     = p3_gnt_q;
  assign p3_stream_o  = p3_stream_q;
  assign p3_eq_o      = p3_eq_q;
  assign p3_first_o   = p3_first_q;
  assign p3_side_o    = p3_side_q;
  assign p3_dup_o     = p3_dup_q;
  assign p3_dup_gnt_o = p3_pos_gnt_q;
  assign inflight_o   = inflight_q;
  assign busy_o       = d1_valid_q || d2_valid_q || p1_valid_q || p2_valid_q || p3_valid_q;

  `QAE_ASSERT(InflightBound, 32'(inflight_q) <= GroupDepth)
  `QAE_ASSERT(OneResponsePerContext, !(d2_valid_q && p3_valid_q && d2_ctx_q == p3_ctx_q))

endmodule
