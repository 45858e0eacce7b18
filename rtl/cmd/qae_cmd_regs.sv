// Register file of the engine
//
// The global registers, the eight queue register blocks and the per-queue
// completion status live here. Firmware reaches them through qae_cmd_axil,
// and the scheduler, fetch slot, sequencer and completion writer update the
// pointers, tags, halts and status through single-cycle events.
module qae_cmd_regs
  import qae_pkg::*;
  import qae_cmd_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         wr_en_i,
    input  logic         [AxilAddrW-1:0] wr_addr_i,
    input  logic         [AxilDataW-1:0] wr_data_i,
    input  logic                         rd_en_i,
    input  logic         [AxilAddrW-1:0] rd_addr_i,
    output logic         [AxilDataW-1:0] rd_data_o,
    output logic                         ctrl_en_o,
    output queue_state_t [NumQueues-1:0] queue_o,
    output logic         [NumQueues-1:0] abort_o,
    output line_addr_t                   cpl_base_o,
    output ring_idx_t                    cpl_mask_o,
    output ring_idx_t                    cpl_tail_o,
    output ring_idx_t                    cpl_head_o,
    output logic                         fault_o,
    output logic                         irq_o,
    input  logic                         start_i,
    input  logic         [   QueueW-1:0] start_queue_i,
    input  logic         [         31:0] start_tag_i,
    input  logic                         cpl_done_i,
    input  cpl_res_t                     cpl_res_i,
    input  logic                         job_running_i,
    input  logic         [   QueueW-1:0] job_queue_i,
    input  logic                         cpl_busy_i,
    input  logic         [   QueueW-1:0] cpl_queue_i
);

  `include "qae_assert.svh"

  localparam int unsigned SizeW = 5;
  localparam int unsigned MaxSizeLog2 = 16;
  localparam logic [AxilAddrW-1:0] QueueEnd = RegQueueBase + AxilAddrW'(NumQueues * QueueStride);

  // Global state
  logic                       ctrl_en_q;
  logic       [          1:0] irq_en_q;
  line_addr_t                 cpl_base_q;
  logic       [    SizeW-1:0] cpl_size_q;
  ring_idx_t                  cpl_mask_q;
  ring_idx_t                  cpl_tail_q;
  ring_idx_t                  cpl_head_q;
  logic                       fault_q;
  logic       [   QueueW-1:0] fault_queue_q;
  logic       [          1:0] fault_resp_q;
  ring_idx_t                  fault_index_q;
  logic       [         31:0] fault_tag_q;
  logic                       irq_q;

  // Queue state
  line_addr_t                 base_q        [NumQueues];
  logic       [    SizeW-1:0] size_q        [NumQueues];
  ring_idx_t                  mask_q        [NumQueues];
  ring_idx_t                  tail_q        [NumQueues];
  ring_idx_t                  head_q        [NumQueues];
  logic       [          7:0] weight_q      [NumQueues];
  logic       [NumQueues-1:0] enable_q;
  logic       [NumQueues-1:0] halted_q;

  // Status of the last completion of each queue
  logic       [          7:0] code_q        [NumQueues];
  logic       [         63:0] detail_q      [NumQueues];
  logic       [         31:0] tag_q         [NumQueues];
  logic       [         63:0] rows_in_q     [NumQueues];
  logic       [         63:0] rows_out_q    [NumQueues];
  logic       [         31:0] parts_q       [NumQueues];
  logic       [         63:0] bytes_rd_q    [NumQueues];
  logic       [         63:0] bytes_wr_q    [NumQueues];

  // High word held by the last low-word read
  logic                       hold_valid_q;
  logic       [   QueueW-1:0] hold_queue_q;
  logic       [          6:0] hold_offset_q;
  logic       [         31:0] hold_high_q;

  // Decode
  logic                       wr_global;
  logic                       wr_queue;
  logic       [   QueueW-1:0] wr_qsel;
  logic       [          6:0] wr_qoff;
  logic                       rd_queue;
  logic       [   QueueW-1:0] rd_qsel;
  logic       [          6:0] rd_qoff;
  logic                       size_ok;
  logic                       cpl_cfg_open;
  logic       [NumQueues-1:0] queue_busy;
  logic       [NumQueues-1:0] ring_open;
  ring_idx_t                  size_mask;
  logic       [NumQueues-1:0] done_queue;

  assign wr_global = wr_en_i && (wr_addr_i < RegQueueBase);
  assign wr_queue = wr_en_i && (wr_addr_i >= RegQueueBase) && (wr_addr_i < QueueEnd);
  assign wr_qsel = wr_addr_i[7+:QueueW] - RegQueueBase[7+:QueueW];
  assign wr_qoff = wr_addr_i[6:0];
  assign rd_queue = (rd_addr_i >= RegQueueBase) && (rd_addr_i < QueueEnd);
  assign rd_qsel = rd_addr_i[7+:QueueW] - RegQueueBase[7+:QueueW];
  assign rd_qoff = rd_addr_i[6:0];

  // Ring size writes: log2 from 1 to 16
  assign size_ok = (wr_data_i[SizeW-1:0] != '0) && (wr_data_i[SizeW-1:0] <= SizeW'(MaxSizeLog2));
  assign size_mask = ring_idx_t'((17'd1 << wr_data_i[SizeW-1:0]) - 17'd1);
  assign cpl_cfg_open = !ctrl_en_q && !job_running_i && !cpl_busy_i;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_busy[q] = (job_running_i && (job_queue_i == QueueW'(q)))
          || (cpl_busy_i && (cpl_queue_i == QueueW'(q)));
      ring_open[q] = !enable_q[q] && !queue_busy[q];
      done_queue[q] = cpl_done_i && (cpl_res_i.req.rec.queue_id == QueueW'(q));
    end
  end

  // Global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_en_q     <= 1'b0;
      irq_en_q      <= '0;
      cpl_base_q    <= '0;
      cpl_size_q    <= '0;
      cpl_mask_q    <= '0;
      cpl_tail_q    <= '0;
      cpl_head_q    <= '0;
      fault_q       <= 1'b0;
      fault_queue_q <= '0;
      fault_resp_q  <= '0;
      fault_index_q <= '0;
      fault_tag_q   <= '0;
      irq_q         <= 1'b0;
    end else begin
      irq_q <= (irq_en_q[IrqCplBit] && (cpl_tail_q != cpl_head_q))
          || (irq_en_q[IrqFaultBit] && fault_q);

      // Completion ring pointer and fault from the writer
      if (cpl_done_i) begin
        if (cpl_res_i.ok) begin
          cpl_tail_q <= (cpl_tail_q + 1'b1) & cpl_mask_q;
        end else begin
          fault_q       <= 1'b1;
          fault_queue_q <= cpl_res_i.req.rec.queue_id;
          fault_resp_q  <= cpl_res_i.resp;
          fault_index_q <= cpl_res_i.req.rec.ring_index;
          fault_tag_q   <= cpl_res_i.req.rec.tag;
        end
      end

      // Firmware writes
      if (wr_global) begin
        unique case (wr_addr_i)
          RegCtrl: ctrl_en_q <= wr_data_i[CtrlEnableBit];
          RegIrqEnable: irq_en_q <= wr_data_i[1:0];
          RegCplBaseLo: begin
            if (cpl_cfg_open) cpl_base_q[25:0] <= wr_data_i[31:LineShift];
          end
          RegCplBaseHi: begin
            if (cpl_cfg_open) cpl_base_q[LineAddrW-1:26] <= wr_data_i[AxiAddrW-33:0];
          end
          RegCplSize: begin
            if (cpl_cfg_open && size_ok) begin
              cpl_size_q <= wr_data_i[SizeW-1:0];
              cpl_mask_q <= size_mask;
              cpl_tail_q <= '0;
              cpl_head_q <= '0;
            end
          end
          RegCplHead: cpl_head_q <= wr_data_i[RingIdxW-1:0] & cpl_mask_q;
          RegFaultClear: begin
            if (wr_data_i[0]) fault_q <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  // Queue registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
      halted_q <= '0;
      abort_o  <= '0;
      for (int q = 0; q < NumQueues; q++) begin
        base_q[q]     <= '0;
        size_q[q]     <= '0;
        mask_q[q]     <= '0;
        tail_q[q]     <= '0;
        head_q[q]     <= '0;
        weight_q[q]   <= 8'd1;
        code_q[q]     <= '0;
        detail_q[q]   <= '0;
        tag_q[q]      <= '0;
        rows_in_q[q]  <= '0;
        rows_out_q[q] <= '0;
        parts_q[q]    <= '0;
        bytes_rd_q[q] <= '0;
        bytes_wr_q[q] <= '0;
      end
    end else begin
      abort_o <= '0;
      for (int q = 0; q < NumQueues; q++) begin
        // Job start
        if (start_i && (start_queue_i == QueueW'(q))) begin
          head_q[q] <= (head_q[q] + 1'b1) & mask_q[q];
          tag_q[q]  <= start_tag_i;
        end

        // Completion written, or lost to a device fault
        if (done_queue[q]) begin
          code_q[q]     <= cpl_res_i.req.rec.status;
          detail_q[q]   <= cpl_res_i.req.rec.err_detail;
          tag_q[q]      <= cpl_res_i.req.rec.tag;
          rows_in_q[q]  <= cpl_res_i.req.rec.rows_in;
          rows_out_q[q] <= cpl_res_i.req.rec.rows_out;
          parts_q[q]    <= cpl_res_i.req.rec.parts_spilled;
          bytes_rd_q[q] <= cpl_res_i.req.rec.bytes_read;
          bytes_wr_q[q] <= cpl_res_i.req.rec.bytes_written;
          if (cpl_res_i.req.rejected) head_q[q] <= (head_q[q] + 1'b1) & mask_q[q];
        end

        // Firmware writes. A halt clear in the cycle the halt is set loses,
        // because firmware cannot have seen the completion that reports it.
        if (wr_queue && (wr_qsel == QueueW'(q))) begin
          unique case (wr_qoff)
            QRegBaseLo: begin
              if (ring_open[q]) base_q[q][25:0] <= wr_data_i[31:LineShift];
            end
            QRegBaseHi: begin
              if (ring_open[q]) base_q[q][LineAddrW-1:26] <= wr_data_i[AxiAddrW-33:0];
            end
            QRegSize: begin
              if (ring_open[q] && size_ok) begin
                size_q[q] <= wr_data_i[SizeW-1:0];
                mask_q[q] <= size_mask;
                tail_q[q] <= '0;
                head_q[q] <= '0;
              end
            end
            QRegTail: tail_q[q] <= wr_data_i[RingIdxW-1:0] & mask_q[q];
            QRegWeight: weight_q[q] <= wr_data_i[7:0];
            QRegCtrl: begin
              enable_q[q] <= wr_data_i[QCtrlEnableBit];
              abort_o[q]  <= wr_data_i[QCtrlAbortBit];
              if (wr_data_i[QCtrlClearBit]) halted_q[q] <= 1'b0;
            end
            default: ;
          endcase
        end
        if (done_queue[q] && (cpl_res_i.req.rec.status != ErrNone)) halted_q[q] <= 1'b1;
      end
    end
  end

  // State to the core
  assign ctrl_en_o = ctrl_en_q;
  assign cpl_base_o = cpl_base_q;
  assign cpl_mask_o = cpl_mask_q;
  assign cpl_tail_o = cpl_tail_q;
  assign cpl_head_o = cpl_head_q;
  assign fault_o = fault_q;
  assign irq_o = irq_q;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_o[q].base   = base_q[q];
      queue_o[q].mask   = mask_q[q];
      queue_o[q].head   = head_q[q];
      queue_o[q].tail   = tail_q[q];
      queue_o[q].weight = weight_q[q];
      queue_o[q].enable = enable_q[q];
      queue_o[q].halted = halted_q[q];
    end
  end

  // Read mux
  logic [AxilDataW-1:0] global_data;
  logic [AxilDataW-1:0] queue_data;
  logic                 status_busy;
  logic [   QueueW-1:0] status_queue;

  assign status_busy  = job_running_i || cpl_busy_i;
  assign status_queue = job_running_i ? job_queue_i : (cpl_busy_i ? cpl_queue_i : '0);

  always_comb begin
    global_data = '0;
    unique case (rd_addr_i)
      RegId:        global_data = EngineId;
      RegConfig: begin
        global_data[4:0]   = 5'(EntryIdxW);
        global_data[8]     = Reduced;
        global_data[15:12] = 4'(NumQueues - 1);
        global_data[31:16] = EngineVersion;
      end
      RegCtrl:      global_data[CtrlEnableBit] = ctrl_en_q;
      RegStatus:    global_data[5:0] = {ctrl_en_q, fault_q, status_queue, status_busy};
      RegIrqEnable: global_data[1:0] = irq_en_q;
      RegIrqStatus: global_data[1:0] = {fault_q, cpl_tail_q != cpl_head_q};
      RegCplBaseLo: global_data = {cpl_base_q[25:0], 6'd0};
      RegCplBaseHi: global_data[AxiAddrW-33:0] = cpl_base_q[LineAddrW-1:26];
      RegCplSize:   global_data[SizeW-1:0] = cpl_size_q;
      RegCplTail:   global_data[RingIdxW-1:0] = cpl_tail_q;
      RegCplHead:   global_data[RingIdxW-1:0] = cpl_head_q;
      RegFaultStatus: begin
        global_data[0]     = fault_q;
        global_data[3:1]   = fault_queue_q;
        global_data[5:4]   = fault_resp_q;
        global_data[31:16] = fault_index_q;
      end
      RegFaultTag:  global_data = fault_tag_q;
      default:      ;
    endcase
  end

  always_comb begin
    queue_data = '0;
    unique case (rd_qoff)
      QRegBaseLo: queue_data = {base_q[rd_qsel][25:0], 6'd0};
      QRegBaseHi: queue_data[AxiAddrW-33:0] = base_q[rd_qsel][LineAddrW-1:26];
      QRegSize: queue_data[SizeW-1:0] = size_q[rd_qsel];
      QRegTail: queue_data[RingIdxW-1:0] = tail_q[rd_qsel];
      QRegHead: queue_data[RingIdxW-1:0] = head_q[rd_qsel];
      QRegWeight: queue_data[7:0] = weight_q[rd_qsel];
      QRegCtrl: queue_data[QCtrlEnableBit] = enable_q[rd_qsel];
      QRegStatus: begin
        queue_data[0]    = halted_q[rd_qsel];
        queue_data[1]    = queue_busy[rd_qsel];
        queue_data[2]    = enable_q[rd_qsel];
        queue_data[15:8] = code_q[rd_qsel];
      end
      QRegErrLo: queue_data = detail_q[rd_qsel][31:0];
      QRegErrHi: queue_data = detail_q[rd_qsel][63:32];
      QRegTag: queue_data = tag_q[rd_qsel];
      QRegRowsInLo: queue_data = rows_in_q[rd_qsel][31:0];
      QRegRowsInHi: queue_data = rows_in_q[rd_qsel][63:32];
      QRegRowsOutLo: queue_data = rows_out_q[rd_qsel][31:0];
      QRegRowsOutHi: queue_data = rows_out_q[rd_qsel][63:32];
      QRegParts: queue_data = parts_q[rd_qsel];
      QRegBytesRdLo: queue_data = bytes_rd_q[rd_qsel][31:0];
      QRegBytesRdHi: queue_data = bytes_rd_q[rd_qsel][63:32];
      QRegBytesWrLo: queue_data = bytes_wr_q[rd_qsel][31:0];
      QRegBytesWrHi: queue_data = bytes_wr_q[rd_qsel][63:32];
      default: ;
    endcase
  end

  // Split reads of 64-bit values. A low-word read keeps the high word of the
  // same value, and the next read of that high word returns the kept copy, so
  // a completion that lands between the two reads cannot tear the value.
  logic        rd_low_word;
  logic        hold_hit;
  logic [31:0] rd_high_word;

  always_comb begin
    rd_low_word  = 1'b1;
    rd_high_word = '0;
    unique case (rd_qoff)
      QRegErrLo: rd_high_word = detail_q[rd_qsel][63:32];
      QRegRowsInLo: rd_high_word = rows_in_q[rd_qsel][63:32];
      QRegRowsOutLo: rd_high_word = rows_out_q[rd_qsel][63:32];
      QRegBytesRdLo: rd_high_word = bytes_rd_q[rd_qsel][63:32];
      QRegBytesWrLo: rd_high_word = bytes_wr_q[rd_qsel][63:32];
      default: rd_low_word = 1'b0;
    endcase
  end

  assign hold_hit = hold_valid_q && rd_queue && (rd_qsel == hold_queue_q)
      && (rd_qoff == hold_offset_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q  <= 1'b0;
      hold_queue_q  <= '0;
      hold_offset_q <= '0;
      hold_high_q   <= '0;
    end else if (rd_en_i && rd_queue && rd_low_word) begin
      hold_valid_q  <= 1'b1;
      hold_queue_q  <= rd_qsel;
      hold_offset_q <= rd_qoff + 7'd4;
      hold_high_q   <= rd_high_word;
    end else if (rd_en_i && hold_hit) begin
      hold_valid_q <= 1'b0;
    end
  end

  assign rd_data_o = !rd_queue ? global_data : (hold_hit ? hold_high_q : queue_data);

  // Assertions
  `QAE_ASSERT(regs_start_has_work, start_i |-> (head_q[start_queue_i] != tail_q[start_queue_i]))
  `QAE_ASSERT(regs_cpl_ok_without_fault, (cpl_done_i && cpl_res_i.ok) |-> !fault_q)
  `QAE_ASSERT(regs_start_not_busy, start_i |-> !job_running_i)
  `QAE_ASSERT_KNOWN(regs_irq_known, irq_o)
  `QAE_ASSERT(regs_hold_is_high_word, hold_valid_q |-> (hold_offset_q[2] && !hold_offset_q[1]))
  `QAE_COVER(regs_hold_differs, rd_en_i && hold_hit && (hold_high_q != queue_data))
  `QAE_COVER(regs_tail_meets_head,
             start_i && wr_queue && (wr_qsel == start_queue_i) && (wr_qoff == QRegTail))
  `QAE_COVER(regs_cpl_head_meets_tail,
             cpl_done_i && cpl_res_i.ok && wr_global && (wr_addr_i == RegCplHead))

endmodule
