// Reload reader: line requests of one or more partition regions and the line
// buffer. A request of up to four lines is issued only when the buffer has
// room for all of them, counting lines in flight, so returning data never
// waits and the reorder buffer of qae_axi always drains. Regions added while
// a reload runs wait in a queue and are requested right after the previous
// one. Lines leave in request order through a short FIFO that hides the RAM
// read latency.
`include "qae_assert.svh"

module qae_spill_fetch
  import qae_pkg::*;
#(
    parameter int unsigned BufferLines = 256
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    start_i,
    input  logic                    add_i,
    output logic                    add_ready_o,
    input  logic     [AxiAddrW-1:0] addr_i,
    input  logic     [        31:0] lines_i,
    // Read client
    output logic                    rd_req_valid_o,
    input  logic                    rd_req_ready_i,
    output rd_req_t                 rd_req_o,
    input  logic                    rd_data_valid_i,
    output logic                    rd_data_ready_o,
    input  rd_data_t                rd_data_i,
    // Lines in order
    output logic                    line_valid_o,
    input  logic                    line_ready_i,
    output logic     [AxiDataW-1:0] line_o,
    output logic                    err_o,
    output logic                    idle_o
);

  localparam int unsigned BufAddrW = $clog2(BufferLines);
  localparam int unsigned CountW = BufAddrW + 1;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned QueueDepth = 8;

  typedef logic [CountW-1:0] count_t;

  logic [RdTagW-1:0] epoch_q;
  logic [AxiAddrW-1:0] addr_q;
  logic [31:0] req_left_q;
  logic [31:0] data_left_q;
  count_t reserved_q;
  logic err_q;

  // ---------------------------------------------------------------------------
  // Regions waiting for their requests
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [31:0]         lines;
  } region_t;

  logic    queue_valid;
  logic    queue_pop;
  region_t queue_head;

  qae_fifo #(
      .T    (region_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || start_i),
      .in_valid_i (add_i),
      .in_ready_o (add_ready_o),
      .in_data_i  ('{addr: addr_i, lines: lines_i}),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign queue_pop = queue_valid && req_left_q == '0;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic [2:0] burst;
  logic req_fire;
  logic data_take;
  logic line_pop;

  assign burst = (req_left_q > 32'd4) ? 3'd4 : 3'(req_left_q);
  assign rd_req_valid_o = req_left_q != '0 &&
                          (reserved_q + count_t'(burst)) <= count_t'(BufferLines);
  assign rd_req_o = '{addr: addr_q, len: 2'(burst - 3'd1), tag: epoch_q};
  assign req_fire = rd_req_valid_o && rd_req_ready_i;

  assign rd_data_ready_o = 1'b1;
  assign data_take = rd_data_valid_i && rd_data_i.tag == epoch_q && data_left_q != '0;

  // Bursts are counted in lines, so the last flag is not needed
  logic unused_last;
  assign unused_last = rd_data_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= '0;
      addr_q      <= '0;
      req_left_q  <= '0;
      data_left_q <= '0;
      reserved_q  <= '0;
      err_q       <= 1'b0;
    end else if (flush_i) begin
      epoch_q     <= epoch_q + 1'b1;
      req_left_q  <= '0;
      data_left_q <= '0;
      reserved_q  <= '0;
      err_q       <= 1'b0;
    end else if (start_i) begin
      epoch_q     <= epoch_q + 1'b1;
      addr_q      <= addr_i;
      req_left_q  <= lines_i;
      data_left_q <= lines_i;
      reserved_q  <= '0;
      err_q       <= 1'b0;
    end else begin
      if (req_fire) begin
        addr_q     <= addr_q + AxiAddrW'({burst, 6'd0});
        req_left_q <= req_left_q - 32'(burst);
      end else if (queue_pop) begin
        addr_q     <= queue_head.addr;
        req_left_q <= queue_head.lines;
      end
      data_left_q <= data_left_q + (add_i ? lines_i : 32'd0) - 32'(data_take);
      if (data_take && rd_data_i.err) err_q <= 1'b1;
      reserved_q <= reserved_q + (req_fire ? count_t'(burst) : '0) - count_t'(line_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Line buffer
  // ---------------------------------------------------------------------------

  logic [BufAddrW-1:0] wr_ptr_q, rd_ptr_q;
  count_t stored_q;
  logic buf_re;
  logic read_pending_q;
  logic [AxiDataW-1:0] buf_rdata;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_push_ready;

  assign buf_re = stored_q != '0 && (out_count + ($clog2(
      OutDepth + 1
  ))'(read_pending_q)) < ($clog2(
      OutDepth + 1
  ))'(OutDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      stored_q       <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i || start_i) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      stored_q       <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (data_take) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (buf_re) rd_ptr_q <= rd_ptr_q + 1'b1;
      stored_q <= stored_q + count_t'(data_take) - count_t'(buf_re);
      read_pending_q <= buf_re;
    end
  end

  qae_ram_1r1w #(
      .Width(AxiDataW),
      .Depth(BufferLines)
  ) u_line_buf (
      .clk_i  (clk_i),
      .re_i   (buf_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(buf_rdata),
      .we_i   (data_take),
      .waddr_i(wr_ptr_q),
      .wdata_i(rd_data_i.data)
  );

  qae_fifo #(
      .T    (logic [AxiDataW-1:0]),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || start_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_push_ready),
      .in_data_i  (buf_rdata),
      .out_valid_o(line_valid_o),
      .out_ready_i(line_ready_i),
      .out_data_o (line_o),
      .count_o    (out_count)
  );

  assign line_pop = line_valid_o && line_ready_i;
  assign err_o = err_q;
  assign idle_o = req_left_q == '0 && data_left_q == '0 && stored_q == '0 && !read_pending_q &&
                  !line_valid_o && !queue_valid;

  // Assertions
  `QAE_ASSERT_KNOWN(ReqValidKnown, rd_req_valid_o)
  `QAE_ASSERT_HANDSHAKE(ReadRequest, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i,
                        (rst_ni && !flush_i && !start_i))
  `QAE_ASSERT(ReservedBound, reserved_q <= count_t'(BufferLines))
  `QAE_ASSERT(StoredWithinReserved, stored_q <= reserved_q)
  `QAE_ASSERT(LineNeverLost, read_pending_q |-> out_push_ready)
  `QAE_ASSERT(NoStartWhileBusy, start_i |-> (req_left_q == '0 && data_left_q == '0))
  `QAE_ASSERT(AddHasRoom, add_i |-> (add_ready_o && !start_i))
  `QAE_COVER(BufferFull, reserved_q == count_t'(BufferLines))

endmodule
