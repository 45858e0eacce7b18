// Completion writer
//
// Records are written one at a time as a single 64-byte beat at CPL_BASE +
// 64 * CPL_TAIL through WrCmd. A started job holds a reservation for one ring
// slot, and a rejected descriptor may only take a slot that is neither used
// nor reserved. A write ends when the client has gone busy and then stayed
// idle for SettleCycles, and an error response seen by then is a device fault.
module qae_cmd_cpl
  import qae_pkg::*;
  import qae_cmd_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  line_addr_t                 base_i,
    input  ring_idx_t                  mask_i,
    input  ring_idx_t                  tail_i,
    input  ring_idx_t                  head_i,
    input  logic                       fault_i,
    input  logic                       reserve_i,
    output logic                       can_reserve_o,
    input  logic                       job_valid_i,
    input  cpl_req_t                   job_req_i,
    output logic                       job_take_o,
    input  logic                       rej_valid_i,
    input  cpl_req_t                   rej_req_i,
    output logic                       rej_take_o,
    output logic                       busy_o,
    output logic       [   QueueW-1:0] busy_queue_o,
    output logic                       done_o,
    output cpl_res_t                   done_res_o,
    output logic                       wr_req_valid_o,
    input  logic                       wr_req_ready_i,
    output wr_req_t                    wr_req_o,
    output logic                       wr_data_valid_o,
    input  logic                       wr_data_ready_i,
    output wr_data_t                   wr_data_o,
    input  logic                       wr_idle_i,
    input  logic                       wr_err_valid_i,
    input  logic       [WrClientW-1:0] wr_err_client_i,
    // Only the response of a completion write is kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_err_t                   wr_err_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "qae_assert.svh"

  typedef enum logic [1:0] {
    CplIdle,
    CplSend,
    CplWait,
    CplDone
  } cpl_state_e;

  cpl_state_e               state_q;
  logic                     reserved_q;
  cpl_req_t                 req_q;
  logic                     req_sent_q;
  logic                     data_sent_q;
  logic                     went_busy_q;
  logic       [SettleW-1:0] settle_q;
  logic                     err_q;
  logic       [        1:0] resp_q;
  ring_idx_t                used;
  ring_idx_t                extra;
  logic                     room;
  logic                     take;
  cpl_req_t                 take_req;
  logic                     err_now;

  // Ring occupancy: used slots plus the reservation and the write in flight
  assign used = (tail_i - head_i) & mask_i;
  assign extra = ring_idx_t'(reserved_q) + ring_idx_t'(state_q != CplIdle);
  assign room = (32'(used) + 32'(extra)) < 32'(mask_i);

  assign can_reserve_o = room && !reserved_q && !fault_i;
  assign job_take_o = (state_q == CplIdle) && !fault_i && job_valid_i;
  assign rej_take_o = (state_q == CplIdle) && !fault_i && rej_valid_i && !job_valid_i && room;
  assign take = job_take_o || rej_take_o;
  assign take_req = job_take_o ? job_req_i : rej_req_i;

  assign err_now = wr_err_valid_i && (wr_err_client_i == WrClientW'(WrCmd));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= CplIdle;
      reserved_q      <= 1'b0;
      req_q           <= '0;
      req_sent_q      <= 1'b0;
      data_sent_q     <= 1'b0;
      went_busy_q     <= 1'b0;
      settle_q        <= '0;
      err_q           <= 1'b0;
      resp_q          <= '0;
      wr_req_valid_o  <= 1'b0;
      wr_req_o        <= '0;
      wr_data_valid_o <= 1'b0;
      wr_data_o       <= '0;
    end else begin
      if (reserve_i) reserved_q <= 1'b1;
      else if (job_take_o) reserved_q <= 1'b0;

      if (err_now && (state_q != CplIdle) && !err_q) begin
        err_q  <= 1'b1;
        resp_q <= wr_err_i.resp;
      end

      unique case (state_q)
        CplIdle: begin
          if (take) begin
            req_q           <= take_req;
            req_sent_q      <= 1'b0;
            data_sent_q     <= 1'b0;
            went_busy_q     <= 1'b0;
            settle_q        <= '0;
            err_q           <= 1'b0;
            resp_q          <= AxiRespOkay;
            wr_req_valid_o  <= 1'b1;
            wr_req_o.addr   <= {base_i + LineAddrW'(tail_i), LineShift'(0)};
            wr_req_o.len    <= 2'd0;
            wr_data_valid_o <= 1'b1;
            wr_data_o.data  <= AxiDataW'(take_req.rec);
            wr_data_o.strb  <= '1;
            wr_data_o.last  <= 1'b1;
            state_q         <= CplSend;
          end
        end
        CplSend: begin
          if (wr_req_valid_o && wr_req_ready_i) begin
            wr_req_valid_o <= 1'b0;
            req_sent_q     <= 1'b1;
          end
          if (wr_data_valid_o && wr_data_ready_i) begin
            wr_data_valid_o <= 1'b0;
            data_sent_q     <= 1'b1;
          end
          if (!wr_idle_i) went_busy_q <= 1'b1;
          if ((req_sent_q || (wr_req_valid_o && wr_req_ready_i))
              && (data_sent_q || (wr_data_valid_o && wr_data_ready_i))) begin
            state_q <= CplWait;
          end
        end
        CplWait: begin
          if (!wr_idle_i) begin
            went_busy_q <= 1'b1;
            settle_q    <= '0;
          end else if (went_busy_q) begin
            settle_q <= settle_q + 1'b1;
            if (settle_q == SettleW'(SettleCycles - 1)) state_q <= CplDone;
          end
        end
        CplDone: state_q <= CplIdle;
        default: state_q <= CplIdle;
      endcase
    end
  end

  assign busy_o = (state_q != CplIdle);
  assign busy_queue_o = req_q.rec.queue_id;
  assign done_o = (state_q == CplDone);
  assign done_res_o = '{req: req_q, ok: !err_q, resp: resp_q};

  // Assertions
  `QAE_ASSERT_HANDSHAKE(cpl_wr_req, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `QAE_ASSERT_HANDSHAKE(cpl_wr_data, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `QAE_ASSERT(cpl_reserve_once, reserve_i |-> (!reserved_q && can_reserve_o))
  `QAE_ASSERT(cpl_job_reserved, job_take_o |-> reserved_q)
  `QAE_ASSERT(cpl_no_write_in_fault, take |-> !fault_i)
  `QAE_ASSERT(cpl_ring_not_full, take |-> (used != mask_i))
  `QAE_ASSERT(cpl_one_take, !(job_take_o && rej_take_o))
  `QAE_ASSERT_KNOWN(cpl_valid_known, {wr_req_valid_o, wr_data_valid_o, done_o})
  `QAE_COVER(cpl_fault, done_o && err_q)
  `QAE_COVER(cpl_rejection_waits, rej_valid_i && !room && (state_q == CplIdle))

endmodule
