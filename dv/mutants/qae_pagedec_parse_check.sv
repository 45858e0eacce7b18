// Page parser and its checker joined as in qae_pagedec, for the equivalence proof of M029
module qae_pagedec_parse_check
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   clear_i,
    input  logic                                   run_i,
    input  scan_cfg_t                              cfg_i,
    input  logic         [         2:0]            region_log2_i,
    output logic                                   buf_re_o,
    output logic         [BufAddrW-1:0]            buf_raddr_o,
    input  line_t                                  buf_rdata_i,
    input  line_cnt_t    [ MaxCols-1:0]            arrived_i,
    input  line_cnt_t    [ MaxCols-1:0]            total_i,
    output logic                                   free_valid_o,
    output slot_t                                  free_slot_o,
    input  logic         [NumLanes-1:0]            desc_space_i,
    input  logic         [NumLanes-1:0]            line_space_i,
    input  logic         [NumLanes-1:0]            line_space2_i,
    output logic         [NumLanes-1:0]            desc_push_o,
    output lane_desc_t                             desc_o,
    output logic         [NumLanes-1:0]            line_push_o,
    output logic         [NumLanes-1:0]            line_push2_o,
    output line_t                                  line_o,
    input  logic         [ MaxCols-1:0]            store_space_i,
    input  logic         [ MaxCols-1:0][QuadW-1:0] store_ptr_i,
    output logic                                   resv_valid_o,
    output slot_t                                  resv_slot_o,
    output logic         [         2:0]            resv_quads_o,
    input  logic         [ MaxCols-1:0]            null_space_i,
    output logic                                   null_push_o,
    output slot_t                                  null_slot_o,
    output null_ent_t                              null_o,
    output logic                                   refetch_valid_o,
    output refetch_cmd_t                           refetch_o,
    output logic         [ MaxCols-1:0]            col_done_o,
    output logic                                   err_o,
    output err_loc_t                               err_loc_o
);

  phdr_chk_t phdr_chk;
  bhdr_chk_t bhdr_chk;
  bm_chk_t   bm_chk;
  pend_chk_t pend_chk;
  send_chk_t send_chk;
  chk_ev_t   ovr_chk;

  qae_pagedec_parse u_parse (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .run_i          (run_i),
      .cfg_i          (cfg_i),
      .region_log2_i  (region_log2_i),
      .buf_re_o       (buf_re_o),
      .buf_raddr_o    (buf_raddr_o),
      .buf_rdata_i    (buf_rdata_i),
      .arrived_i      (arrived_i),
      .total_i        (total_i),
      .free_valid_o   (free_valid_o),
      .free_slot_o    (free_slot_o),
      .desc_space_i   (desc_space_i),
      .line_space_i   (line_space_i),
      .line_space2_i  (line_space2_i),
      .desc_push_o    (desc_push_o),
      .desc_o         (desc_o),
      .line_push_o    (line_push_o),
      .line_push2_o   (line_push2_o),
      .line_o         (line_o),
      .store_space_i  (store_space_i),
      .store_ptr_i    (store_ptr_i),
      .resv_valid_o   (resv_valid_o),
      .resv_slot_o    (resv_slot_o),
      .resv_quads_o   (resv_quads_o),
      .null_space_i   (null_space_i),
      .null_push_o    (null_push_o),
      .null_slot_o    (null_slot_o),
      .null_o         (null_o),
      .refetch_valid_o(refetch_valid_o),
      .refetch_o      (refetch_o),
      .phdr_o         (phdr_chk),
      .bhdr_o         (bhdr_chk),
      .bm_o           (bm_chk),
      .pend_o         (pend_chk),
      .send_o         (send_chk),
      .ovr_o          (ovr_chk)
  );

  qae_pagedec_check u_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .cfg_i     (cfg_i),
      .phdr_i    (phdr_chk),
      .bhdr_i    (bhdr_chk),
      .bm_i      (bm_chk),
      .pend_i    (pend_chk),
      .send_i    (send_chk),
      .ovr_i     (ovr_chk),
      .col_done_o(col_done_o),
      .err_o     (err_o),
      .err_loc_o (err_loc_o)
  );

endmodule
