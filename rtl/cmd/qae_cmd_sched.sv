// Weighted round robin over the descriptor rings
//
// A pointer walks the queues in index order. The queue it points at gets up
// to WEIGHT grants in a row while it has work, then the pointer moves to the
// next queue that has work, and unused grants of a queue without work are
// lost. One grant is made per free fetch slot.
module qae_cmd_sched
  import qae_pkg::*;
  import qae_cmd_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  queue_state_t [NumQueues-1:0] queue_i,
    input  logic         [NumQueues-1:0] blocked_i,
    input  logic                         grant_en_i,
    output logic                         grant_o,
    output logic         [   QueueW-1:0] grant_queue_o,
    output logic         [NumQueues-1:0] has_work_o
);

  `include "qae_assert.svh"

  logic [   QueueW-1:0] ptr_q;
  logic [          7:0] count_q;
  logic [NumQueues-1:0] has_work;
  logic [          7:0] weight;
  logic                 stay;
  logic                 found;
  logic [   QueueW-1:0] next;

  // Work per queue
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      has_work[q] = queue_i[q].enable && !queue_i[q].halted && !blocked_i[q]
          && (queue_i[q].head != queue_i[q].tail);
    end
  end

  // Stay on the pointer or find the next queue with work after it
  assign weight = (queue_i[ptr_q].weight == '0) ? 8'd1 : queue_i[ptr_q].weight;
  assign stay   = has_work[ptr_q] && (count_q < weight);

  always_comb begin
    found = 1'b0;
    next  = ptr_q;
    for (int step = 1; step <= NumQueues; step++) begin
      if (!found && has_work[QueueW'(ptr_q+QueueW'(step))]) begin
        found = 1'b1;
        next  = QueueW'(ptr_q + QueueW'(step));
      end
    end
  end

  assign grant_o = grant_en_i && (stay || found);
  assign grant_queue_o = stay ? ptr_q : next;
  assign has_work_o = has_work;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      count_q <= '0;
    end else if (grant_o) begin
      if (stay) begin
        count_q <= count_q + 1'b1;
      end else begin
        ptr_q   <= next;
        count_q <= 8'd1;
      end
    end
  end

  // Assertions
  `QAE_ASSERT(sched_grant_has_work, grant_o |-> has_work[grant_queue_o])
  `QAE_ASSERT_KNOWN(sched_grant_known, grant_o)
  `QAE_COVER(sched_move_on, grant_o && !stay && (next != ptr_q))
  `QAE_COVER(sched_stay, grant_o && stay && (count_q > 8'd1))

endmodule
