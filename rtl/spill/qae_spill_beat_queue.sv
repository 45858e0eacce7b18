// Beat queue of the spill encoder. Beats wait in a one-read, one-write RAM
// and are read ahead into a two-entry output FIFO, so the code stage can take
// a beat every cycle although the RAM answers a cycle late. The count covers
// the RAM, the read in flight and the output FIFO, and the producer keeps it
// at or below Depth, so the RAM never overflows.
`include "qae_assert.svh"

module qae_spill_beat_queue
  import qae_spill_pkg::*;
#(
    parameter  int unsigned Depth  = 16,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          push_i,
    input  enc_stored_beat_t              push_beat_i,
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output enc_stored_beat_t              out_beat_o,
    output logic             [CountW-1:0] count_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  if (2 ** PtrW != Depth) begin : g_bad_depth
    $error("qae_spill_beat_queue needs a power-of-two Depth");
  end

  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] stored_q;
  logic [CountW-1:0] count_q;
  logic read_q;
  logic read;
  logic push;
  logic pop;
  logic out_in_ready;
  logic [OutCountW-1:0] out_count;
  enc_stored_beat_t read_beat;

  assign push = push_i && !flush_i;
  assign pop = out_valid_o && out_ready_i;

  // Read ahead while the output FIFO has room for the beat in flight
  assign read = !flush_i && stored_q != '0 &&
      ((out_count + OutCountW'(read_q)) < (OutCountW'(OutDepth) + OutCountW'(pop)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      count_q     <= '0;
      read_q      <= 1'b0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      count_q     <= '0;
      read_q      <= 1'b0;
    end else begin
      if (push) write_ptr_q <= write_ptr_q + PtrW'(1);
      if (read) read_ptr_q <= read_ptr_q + PtrW'(1);
      stored_q <= stored_q + CountW'(push) - CountW'(read);
      count_q  <= count_q + CountW'(push) - CountW'(pop);
      read_q   <= read;
    end
  end

  qae_ram_1r1w #(
      .Width($bits(enc_stored_beat_t)),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (read),
      .raddr_i(read_ptr_q),
      .rdata_o(read_beat),
      .we_i   (push),
      .waddr_i(write_ptr_q),
      .wdata_i(push_beat_i)
  );

  qae_fifo #(
      .T    (enc_stored_beat_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (read_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_beat_o),
      .count_o    (out_count)
  );

  assign count_o = count_q;

  // Assertions
  `QAE_ASSERT_KNOWN(PushKnown, push_i)
  `QAE_ASSERT(NoOverflow, push |-> count_q < CountW'(Depth))
  `QAE_ASSERT(ReadNotWritten, (read && push) |-> (read_ptr_q != write_ptr_q))
  `QAE_ASSERT(OutRoom, read_q |-> out_in_ready)
  `QAE_ASSERT(CountSplit, count_q == stored_q + CountW'(read_q) + CountW'(out_count))
  `QAE_COVER(Full, count_q == CountW'(Depth))

endmodule
