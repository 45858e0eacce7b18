// Flop FIFO with registered outputs
//
// The head entry sits in the output register and the other Depth-1 entries in
// a circular buffer behind it. A push that finds the output register free and
// nothing buffered goes straight to it, so a stream passes at one entry per
// cycle. in_ready_o depends only on the fill level, and flush_i empties the
// FIFO and drops a push made in the same cycle.
`include "qae_assert.svh"

module qae_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned BufDepth = Depth - 1;
  localparam int unsigned PtrW = BufDepth > 1 ? $clog2(BufDepth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  if (Depth < 2) begin : g_bad_depth
    $error("qae_fifo needs Depth >= 2");
  end

  T buffer_q[BufDepth];
  T out_data_q;
  logic out_valid_q;
  logic full_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] buf_count_q;
  logic [CountW-1:0] count_q;

  logic push;
  logic pop;
  logic out_free;
  logic buf_empty;
  logic load_from_buf;
  logic load_from_input;
  logic buf_write;
  logic [CountW-1:0] count_d;

  assign push = in_valid_i && !full_q;
  assign pop = out_valid_q && out_ready_i;

  // Output register takes the buffer head first, then a bypassed push
  assign out_free = !out_valid_q || pop;
  assign buf_empty = buf_count_q == '0;
  assign load_from_buf = out_free && !buf_empty;
  assign load_from_input = out_free && buf_empty && push;
  assign buf_write = push && !load_from_input;

  assign count_d = count_q + CountW'(push) - CountW'(pop);

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return ptr == PtrW'(BufDepth - 1) ? '0 : ptr + PtrW'(1);
  endfunction

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      full_q      <= 1'b0;
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      buf_count_q <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
      full_q      <= 1'b0;
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      buf_count_q <= '0;
      count_q     <= '0;
    end else begin
      if (out_free) begin
        out_valid_q <= load_from_buf || load_from_input;
      end
      if (load_from_buf) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (buf_write) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      buf_count_q <= buf_count_q + CountW'(buf_write) - CountW'(load_from_buf);
      count_q <= count_d;
      full_q <= count_d == CountW'(Depth);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (buf_write) begin
      buffer_q[write_ptr_q] <= in_data_i;
    end
    if (load_from_buf) begin
      out_data_q <= buffer_q[read_ptr_q];
    end else if (load_from_input) begin
      out_data_q <= in_data_i;
    end
  end

  assign in_ready_o = !full_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;
  assign count_o = count_q;

  // Assertions
  `QAE_ASSERT_KNOWN(InReadyKnown, in_ready_o)
  `QAE_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `QAE_ASSERT(NoPushWhenFull, push |-> count_q < CountW'(Depth))
  `QAE_ASSERT(NoPopWhenEmpty, pop |-> count_q != '0)
  `QAE_ASSERT(CountSplit, count_q == buf_count_q + CountW'(out_valid_q))
  `QAE_ASSERT(FullFlag, full_q == (count_q == CountW'(Depth)))
  `QAE_ASSERT(HeadBeforeBuffer, !buf_empty |-> out_valid_q)
  `QAE_ASSERT(OutHeldUntilTaken,
              (out_valid_o && !out_ready_i && !flush_i) |=> (out_valid_o && $stable(out_data_o)))
  `QAE_COVER(Full, full_q)
  `QAE_COVER(PushPopFull, full_q && pop)
  `QAE_COVER(FlushBusy, flush_i && count_q != '0)

endmodule
