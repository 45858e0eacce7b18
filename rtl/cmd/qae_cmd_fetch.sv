// Descriptor fetch slot
//
// The slot holds the one descriptor the scheduler granted next. It reads the
// descriptor through RdCmd, runs checks 1 to 5 on it, and then either waits
// for the sequencer to start it or hands a rejection to the completion
// writer. The slot belongs to the descriptor's queue: a halt or disable of
// that queue drops it without touching HEAD. A rejection of the running job's
// queue waits until that job has completed.
module qae_cmd_fetch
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
    output logic                         rej_valid_o,
    output cpl_req_t                     rej_req_o,
    input  logic                         rej_take_i,
    input  logic                         rej_done_i
);

  `include "qae_assert.svh"

  typedef enum logic [2:0] {
    SlotEmpty,
    SlotAddr,
    SlotReq,
    SlotData,
    SlotCheck,
    SlotReady,
    SlotReject,
    SlotCommit
  } slot_state_e;

  slot_state_e              state_q;
  logic        [QueueW-1:0] queue_q;
  line_addr_t               base_q;
  ring_idx_t                index_q;
  line_addr_t               addr_q;
  job_desc_t                desc_q;
  logic                     drop_q;
  logic                     rd_valid_q;
  cpl_rec_t                 rec_q;
  logic                     drop_now;
  logic                     check_start;
  logic                     check_valid;
  logic                     check_ok;
  err_code_e                check_code;
  logic        [      63:0] check_detail;
  logic                     job_open_q;
  logic        [QueueW-1:0] job_queue_q;
  logic                     behind_job;

  // The slot's queue went away: halted, disabled, or its ring was changed
  // (which needs it disabled first). A TAIL moved back onto HEAD also drops
  // it, so HEAD never passes TAIL.
  assign drop_now = !queue_i[queue_q].enable || queue_i[queue_q].halted
      || (queue_i[queue_q].head == queue_i[queue_q].tail);

  assign grant_en_o = (state_q == SlotEmpty) && ctrl_en_i && !fault_i;

  // Queue of the running job
  //
  // A rejection of that queue waits for the job's completion so that one
  // queue completes in ring order. We read start_ok_i as the end of the job,
  // because the sequencer only goes idle once its completion is written, and
  // the other terms of start_ok_i hold back a rejection as well. A failed job
  // halts the queue in the same edge, which drops the rejection.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q  <= 1'b0;
      job_queue_q <= '0;
    end else if (start_o) begin
      job_open_q  <= 1'b1;
      job_queue_q <= queue_q;
    end else if (start_ok_i) begin
      job_open_q <= 1'b0;
    end
  end

  assign behind_job = job_open_q && (job_queue_q == queue_q);

  qae_cmd_check u_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (check_start),
      .desc_i  (desc_q),
      .valid_o (check_valid),
      .ok_o    (check_ok),
      .code_o  (check_code),
      .detail_o(check_detail)
  );

  assign check_start = (state_q == SlotData) && rd_done_i && !rd_err_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= SlotEmpty;
      queue_q    <= '0;
      base_q     <= '0;
      index_q    <= '0;
      addr_q     <= '0;
      desc_q     <= '0;
      drop_q     <= 1'b0;
      rd_valid_q <= 1'b0;
      rec_q      <= '0;
    end else begin
      if ((state_q inside {SlotAddr, SlotReq, SlotData, SlotCheck}) && drop_now) begin
        drop_q <= 1'b1;
      end
      if (beat_valid_i) desc_q <= job_desc_t'(beat_data_i);

      unique case (state_q)
        SlotEmpty: begin
          if (grant_i) begin
            queue_q <= grant_queue_i;
            base_q  <= queue_i[grant_queue_i].base;
            index_q <= queue_i[grant_queue_i].head;
            drop_q  <= 1'b0;
            state_q <= SlotAddr;
          end
        end
        SlotAddr: begin
          addr_q     <= base_q + LineAddrW'(index_q);
          rd_valid_q <= 1'b1;
          state_q    <= SlotReq;
        end
        SlotReq: begin
          if (rd_ready_i) begin
            rd_valid_q <= 1'b0;
            state_q    <= SlotData;
          end
        end
        SlotData: begin
          if (rd_done_i) begin
            rec_q            <= '0;
            rec_q.queue_id   <= queue_q;
            rec_q.ring_index <= index_q;
            if (rd_err_i) begin
              rec_q.status     <= ErrDescFetch;
              rec_q.err_detail <= rd_err_detail_i;
              state_q          <= (drop_q || drop_now) ? SlotEmpty : SlotReject;
            end else begin
              rec_q.tag <= desc_q.tag;
              state_q   <= SlotCheck;
            end
          end
        end
        SlotCheck: begin
          if (check_valid) begin
            rec_q.status     <= check_code;
            rec_q.err_detail <= check_detail;
            if (drop_q || drop_now) state_q <= SlotEmpty;
            else state_q <= check_ok ? SlotReady : SlotReject;
          end
        end
        SlotReady: begin
          if (drop_now) state_q <= SlotEmpty;
          else if (start_o) state_q <= SlotEmpty;
        end
        SlotReject: begin
          if (rej_take_i) state_q <= SlotCommit;
          else if (drop_now) state_q <= SlotEmpty;
        end
        SlotCommit: begin
          if (rej_done_i) state_q <= SlotEmpty;
        end
        default: state_q <= SlotEmpty;
      endcase
    end
  end

  // Read request, one beat
  assign rd_valid_o = rd_valid_q;
  assign rd_addr_o = addr_q;

  // Start of a checked descriptor
  assign start_o = (state_q == SlotReady) && !drop_now && start_ok_i;
  assign desc_o = desc_q;
  assign queue_o = queue_q;
  assign ring_index_o = index_q;

  // Rejection, withdrawn while it can still be dropped. Completions of
  // rejected descriptors wait for CTRL enable like job starts, so firmware
  // sees no completion traffic once it has disabled the engine and the
  // running job has ended.
  assign rej_valid_o = (state_q == SlotReject) && !drop_now && ctrl_en_i && !behind_job;
  assign rej_req_o = '{rec: rec_q, rejected: 1'b1};

  // Assertions
  `QAE_ASSERT_HANDSHAKE(fetch_rd, rd_valid_o, rd_ready_i, rd_addr_o)
  `QAE_ASSERT(fetch_grant_when_empty, grant_i |-> (state_q == SlotEmpty))
  `QAE_ASSERT(fetch_beat_when_waiting, beat_valid_i |-> (state_q == SlotData))
  `QAE_ASSERT(fetch_take_when_offered, rej_take_i |-> rej_valid_o)
  `QAE_ASSERT(fetch_done_when_committed, rej_done_i |-> (state_q == SlotCommit))
  `QAE_ASSERT(fetch_check_in_order, check_valid |-> (state_q == SlotCheck))
  `QAE_ASSERT(fetch_start_not_stale, start_o |-> (queue_i[queue_q].head == index_q))
  `QAE_ASSERT_KNOWN(fetch_state_known, state_q)
  `QAE_COVER(fetch_drop_ready, (state_q == SlotReady) && drop_now)
  `QAE_COVER(fetch_drop_in_flight, (state_q == SlotData) && drop_now)
  `QAE_COVER(fetch_reject, (state_q == SlotReject) && rej_take_i)
  `QAE_COVER(fetch_reject_behind_job, (state_q == SlotReject) && behind_job && !drop_now)

endmodule
