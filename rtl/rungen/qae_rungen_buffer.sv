`include "qae_assert.svh"

// Page buffer of a merge level in banks of one-port RAM with rows of two
// words, even and odd rows in different banks. Writes are gathered into rows
// and queued, and a queued row is written in a cycle in which no read uses
// its bank. An even read takes the
// RAM and keeps the odd half of its row for the next read of that side, so
// a level reads and writes a word per cycle without a second port.
module qae_rungen_buffer
  import qae_pkg::*;
  import qae_lib_pkg::*;
#(
    parameter  int unsigned Words = 40,
    localparam int unsigned AddrW = $clog2(Words),
    localparam int unsigned WordW = 2 * $bits(sort_rec_t)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  write_i,
    input  logic                  write_side_i,
    input  logic                  write_last_i,
    input  logic [AddrW-1:0]      write_addr_i,
    input  logic [WordW-1:0]      write_data_i,
    output logic                  room_o,
    output logic [      1:0][1:0] written_o,
    input  logic                  read_i,
    input  logic                  read_side_i,
    input  logic [AddrW-1:0]      read_addr_i,
    output logic [WordW-1:0]      rdata_o
);

  localparam int unsigned Rows = (Words + 1) / 2;
  localparam int unsigned RowAddrW = $clog2(Rows);
  localparam int unsigned BankRows = 256;
  localparam int unsigned SmallRows = 64;
  localparam int unsigned HalfRows = (Rows + 1) / 2;
  localparam int unsigned BanksPerHalf = (HalfRows + BankRows - 1) / BankRows;
  localparam int unsigned Banks = 2 * BanksPerHalf;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned BankAddrW = $clog2(BankRows);
  localparam int unsigned QueueDepth = 3;

  typedef struct packed {
    logic [RowAddrW-1:0] row;
    logic                side;
    logic                both;
    logic [WordW-1:0]    high;
    logic [WordW-1:0]    low;
  } row_write_t;

  // Even and odd rows sit in different banks, so the rows that a read and a
  // write sweep through meet in one bank at most every other row
  function automatic logic [BankW-1:0] bank_of(logic [RowAddrW-1:0] row);
    logic [31:0] wide;
    wide = 32'(row);
    return BankW'({wide >> (BankAddrW + 1), row[0]});
  endfunction

  function automatic logic [BankAddrW-1:0] bank_row(logic [RowAddrW-1:0] row);
    return BankAddrW'(row >> 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Gather and queue
  // ---------------------------------------------------------------------------

  logic [WordW-1:0] gather_q;
  logic push;
  logic queue_ready;
  logic queue_valid;
  logic pop;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  row_write_t row_in;
  row_write_t head;

  // An even word that is not the last of its sequence waits for its odd half
  assign push = write_i && (write_addr_i[0] || write_last_i);

  always_ff @(posedge clk_i) begin
    if (write_i && !write_addr_i[0]) begin
      gather_q <= write_data_i;
    end
  end

  // The half beyond a sequence's odd last word is never read, so it takes
  // whatever the gather register holds
  assign row_in = '{
          row: RowAddrW'(write_addr_i >> 1),
          side: write_side_i,
          both: write_addr_i[0],
          high: write_data_i,
          low: write_addr_i[0] ? gather_q : write_data_i
      };

  qae_fifo #(
      .T    (row_write_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (row_in),
      .out_valid_o(queue_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  // A word taken now is pushed in the next cycle, so room counts this cycle's
  // push and leaves out this cycle's pop
  assign room_o = 32'(queue_count) + 32'(push) < QueueDepth;

  // ---------------------------------------------------------------------------
  // Banks: an even read has the bank, a queued row waits for a free one
  // ---------------------------------------------------------------------------

  logic read_even;
  logic [RowAddrW-1:0] read_row;
  logic [BankW-1:0] read_bank;
  logic [BankW-1:0] head_bank;
  logic [Banks-1:0][2*WordW-1:0] bank_data;

  assign read_even = read_i && !read_addr_i[0];
  assign read_row = RowAddrW'(read_addr_i >> 1);
  assign read_bank = bank_of(read_row);
  assign head_bank = bank_of(head.row);
  assign pop = queue_valid && !(read_even && read_bank == head_bank);

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    localparam int unsigned First = (b / 2) * BankRows;
    localparam int unsigned Half = HalfRows - (b % 2) * (Rows % 2);
    localparam int unsigned Depth = Half - First < BankRows ? Half - First : BankRows;
    localparam int unsigned Shape = Depth <= SmallRows ? Fakeram7x64x256 : Fakeram7x256x256;
    localparam int unsigned DepthW = $clog2(Depth);

    logic read_here;
    logic write_here;

    assign read_here  = read_even && read_bank == BankW'(b);
    assign write_here = pop && head_bank == BankW'(b);

    qae_ram_1p_bank #(
        .Width(2 * WordW),
        .Depth(Depth),
        .Shape(Shape)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (read_here || write_here),
        .we_i   (!read_here),
        .addr_i (read_here ? DepthW'(bank_row(read_row)) : DepthW'(bank_row(head.row))),
        .wdata_i({head.high, head.low}),
        .rdata_o(bank_data[b])
    );
  end

  always_comb begin
    written_o = '0;
    if (pop) begin
      written_o[head.side] = head.both ? 2'd2 : 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data: the low half of a fresh row, or the odd half kept per side
  // ---------------------------------------------------------------------------

  logic even_q;
  logic side_q;
  logic [BankW-1:0] bank_q;
  logic [1:0][WordW-1:0] pair_q;
  logic [2*WordW-1:0] row_data;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      even_q <= read_even;
      side_q <= read_side_i;
      bank_q <= read_bank;
    end
  end

  assign row_data = bank_data[bank_q];
  assign rdata_o  = even_q ? row_data[WordW-1:0] : pair_q[side_q];

  // Valid only in the cycle after an even read of the side, which is when
  // the odd half is captured
  logic capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
    end else if (clear_i) begin
      capture_q <= 1'b0;
    end else begin
      capture_q <= read_even;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      pair_q[side_q] <= row_data[2*WordW-1:WordW];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(QueueRoom, push |-> queue_ready)
  `QAE_ASSERT(OneRowPerBank, !(read_even && pop && read_bank == head_bank))

`ifndef SYNTHESIS
`ifndef YOSYS
  // An odd read follows the even read of its row on the same side
  logic [1:0][RowAddrW-1:0] even_row_q;
  logic [1:0] even_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_seen_q <= '0;
    end else if (clear_i) begin
      even_seen_q <= '0;
    end else if (read_i) begin
      even_seen_q[read_side_i] <= read_even;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_even) begin
      even_row_q[read_side_i] <= read_row;
    end
  end

  // A queued row waits at most two cycles, because at most two even reads
  // come in a row (one per side) before both sides read an odd word
  logic [1:0] wait_q;
  logic gather_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q        <= '0;
      gather_full_q <= 1'b0;
    end else if (clear_i) begin
      wait_q        <= '0;
      gather_full_q <= 1'b0;
    end else begin
      wait_q <= (queue_valid && !pop) ? wait_q + 2'd1 : '0;
      if (write_i) begin
        gather_full_q <= !push;
      end
    end
  end

  `QAE_ASSERT(HeadWaitBounded, wait_q <= 2'd2)
  `QAE_COVER(HeadWaits, wait_q == 2'd2)
  `QAE_COVER(GatherWaits, gather_full_q && !write_i)

  `QAE_ASSERT(
      ReadAfterEven,
      (read_i && read_addr_i[0]) |-> (even_seen_q[read_side_i] && even_row_q[read_side_i] == read_row))
`endif
`endif

endmodule
