// Descriptor fetch and completion writer joined as in qae_cmd, for the equivalence proof of M008
module qae_cmd_fetch_cpl
  import qae_pkg::*;
  import qae_cmd_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  queue_state_t [NumQueues-1:0] queue_i,
    input  logic                         ctrl_en_i,
    input  logic                         fault_i,
    output logic                         grant_en_o,
    input  logic                         grant_i,
    input  logic         [   QueueW-1:0] grant_queue_i,
    output logic                         rd_valid_o,
    input  logic                         rd_ready_i,
    output line_addr_t                   rd_addr_o,
    input  logic                         beat_valid_i,
    input  logic         [ AxiDataW-1:0] beat_data_i,
    input  logic                         rd_done_i,
    input  logic                         rd_err_i,
    input  logic         [         63:0] rd_err_detail_i,
    input  logic                         start_ok_i,
    output logic                         start_o,
    output job_desc_t                    desc_o,
    output logic         [   QueueW-1:0] queue_o,
    output ring_idx_t                    ring_index_o,
    input  line_addr_t                   base_i,
    input  ring_idx_t                    mask_i,
    input  ring_idx_t                    tail_i,
    input  ring_idx_t                    head_i,
    output logic                         can_reserve_o,
    input  logic                         job_valid_i,
    input  cpl_req_t                     job_req_i,
    output logic                         job_take_o,
    output logic                         busy_o,
    output logic         [   QueueW-1:0] busy_queue_o,
    output logic                         done_o,
    output cpl_res_t                     done_res_o,
    output logic                         wr_req_valid_o,
    input  logic                         wr_req_ready_i,
    output wr_req_t                      wr_req_o,
    output logic                         wr_data_valid_o,
    input  logic                         wr_data_ready_i,
    output wr_data_t                     wr_data_o,
    input  logic                         wr_idle_i,
    input  logic                         wr_err_valid_i,
    input  logic         [WrClientW-1:0] wr_err_client_i,
    input  axi_err_t                     wr_err_i
);

  logic     rej_valid;
  cpl_req_t rej_req;
  logic     rej_take;

  qae_cmd_fetch u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .queue_i        (queue_i),
      .ctrl_en_i      (ctrl_en_i),
      .fault_i        (fault_i),
      .grant_en_o     (grant_en_o),
      .grant_i        (grant_i),
      .grant_queue_i  (grant_queue_i),
      .rd_valid_o     (rd_valid_o),
      .rd_ready_i     (rd_ready_i),
      .rd_addr_o      (rd_addr_o),
      .beat_valid_i   (beat_valid_i),
      .beat_data_i    (beat_data_i),
      .rd_done_i      (rd_done_i),
      .rd_err_i       (rd_err_i),
      .rd_err_detail_i(rd_err_detail_i),
      .start_ok_i     (start_ok_i),
      .start_o        (start_o),
      .desc_o         (desc_o),
      .queue_o        (queue_o),
      .ring_index_o   (ring_index_o),
      .rej_valid_o    (rej_valid),
      .rej_req_o      (rej_req),
      .rej_take_i     (rej_take),
      .rej_done_i     (done_o && done_res_o.req.rejected)
  );

  qae_cmd_cpl u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .base_i         (base_i),
      .mask_i         (mask_i),
      .tail_i         (tail_i),
      .head_i         (head_i),
      .fault_i        (fault_i),
      .reserve_i      (start_o),
      .can_reserve_o  (can_reserve_o),
      .job_valid_i    (job_valid_i),
      .job_req_i      (job_req_i),
      .job_take_o     (job_take_o),
      .rej_valid_i    (rej_valid),
      .rej_req_i      (rej_req),
      .rej_take_o     (rej_take),
      .busy_o         (busy_o),
      .busy_queue_o   (busy_queue_o),
      .done_o         (done_o),
      .done_res_o     (done_res_o),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_idle_i      (wr_idle_i),
      .wr_err_valid_i (wr_err_valid_i),
      .wr_err_client_i(wr_err_client_i),
      .wr_err_i       (wr_err_i)
  );

  // Proof invariants
  //
  // The mutant changes the detail of a descriptor that passes its checks, so
  // the check's detail and the slot record differ in the two copies. These
  // masked copies are matched by name and hold the induction: the check's
  // detail agrees whenever it reports a failure, and the record's detail agrees
  // in the check, reject and commit states of the slot (4, 6 and 7).
  (* keep *) logic [63:0] proof_check_detail;
  (* keep *) cpl_rec_t proof_rec;
  (* keep *) logic proof_rec_detail_live;

  assign proof_check_detail = (u_fetch.u_check.valid_o && !u_fetch.u_check.ok_o) ?
      u_fetch.u_check.detail_o : '0;
  assign proof_rec_detail_live = u_fetch.state_q inside {3'd4, 3'd6, 3'd7};

  always_comb begin
    proof_rec = u_fetch.rec_q;
    if (!proof_rec_detail_live) proof_rec.err_detail = '0;
  end

endmodule
