`include "qae_assert.svh"

// Line queue of the result writer. Lines wait in a one-read, one-write RAM and
// are read ahead into a two-entry output FIFO, so a line leaves every cycle
// although the RAM answers a cycle late.
module qae_out_lineq
  import qae_pkg::*;
  import qae_out_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              push_i,
    input  line_t             push_line_i,
    output logic  [BufIdxW:0] count_o,
    output logic              empty_o,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output line_t             out_line_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic [BufIdxW-1:0] write_ptr_q;
  logic [BufIdxW-1:0] read_ptr_q;
  logic [BufIdxW:0] count_q;
  logic read_q;
  logic read;
  logic pop;
  logic out_in_ready;
  logic [OutCountW-1:0] out_count;
  line_t read_line;

  // Read ahead while the output FIFO has room for the line in flight
  assign pop = out_valid_o && out_ready_i;
  assign read = !clear_i && count_q != '0 &&
      ((out_count + OutCountW'(read_q)) < (OutCountW'(OutDepth) + OutCountW'(pop)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      read_q      <= 1'b0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      read_q      <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + BufIdxW'(1);
      end
      if (read) begin
        read_ptr_q <= read_ptr_q + BufIdxW'(1);
      end
      count_q <= count_q + (BufIdxW + 1)'(push_i) - (BufIdxW + 1)'(read);
      read_q  <= read;
    end
  end

  qae_ram_1r1w #(
      .Width($bits(line_t)),
      .Depth(BufLines)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (read),
      .raddr_i(read_ptr_q),
      .rdata_o(read_line),
      .we_i   (push_i && !clear_i),
      .waddr_i(write_ptr_q),
      .wdata_i(push_line_i)
  );

  qae_fifo #(
      .T    (line_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (read_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (read_line),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_line_o),
      .count_o    (out_count)
  );

  assign count_o = count_q;
  assign empty_o = count_q == '0 && !read_q && out_count == '0;

  `QAE_ASSERT(NoOverflow, push_i |-> (count_q < (BufIdxW + 1)'(BufLines)))
  `QAE_ASSERT(ReadNotWritten, (read && push_i) |-> (read_ptr_q != write_ptr_q))
  `QAE_ASSERT(OutRoom, read_q |-> out_in_ready)
  `QAE_ASSERT(PushHasWords, push_i |-> (push_line_i.words != '0))
  `QAE_COVER(Full, count_q == (BufIdxW + 1)'(BufLines))

endmodule
