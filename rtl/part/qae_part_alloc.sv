`include "qae_assert.svh"

// Region allocation after a histogram. The partitions are walked in order, one
// per cycle, through a four-stage pipeline that reads the count, forms the
// worst-case coded size in 256-byte blocks and adds it to the running end. The
// end is checked against the scratch limit once the last region is placed.
module qae_part_alloc
  import qae_pkg::*;
  import qae_part_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic                              start_i,
    input  logic [  AxiAddrW-1:0]             region_base_i,
    input  logic [  AxiAddrW-1:0]             region_limit_i,
    input  logic [PartFanout-1:0][CountW-1:0] count_i,
    output logic                              base_valid_o,
    output logic [PartDigitW-1:0]             base_part_o,
    output logic [BlockAddrW-1:0]             base_o,
    output logic                              done_o,
    output logic                              overflow_o,
    output logic [  AxiAddrW-1:0]             end_o
);

  localparam int unsigned SizeW = CountW + 6;

  logic walk_q;
  logic [PartDigitW-1:0] part_q;
  logic [BlockAddrW-1:0] start_block;
  logic [BlockAddrW-1:0] limit_block_q;

  // Region start rounded up to a block, limit rounded down
  assign start_block = BlockAddrW'((region_base_i + AxiAddrW'(BufBytes - 1)) >> BlockShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      part_q <= '0;
      limit_block_q <= '0;
    end else if (clear_i) begin
      walk_q <= 1'b0;
      part_q <= '0;
    end else if (start_i) begin
      walk_q <= 1'b1;
      part_q <= '0;
      limit_block_q <= BlockAddrW'(region_limit_i >> BlockShift);
    end else if (walk_q) begin
      part_q <= part_q + PartDigitW'(1);
      if (part_q == PartDigitW'(PartFanout - 1)) begin
        walk_q <= 1'b0;
      end
    end
  end

  // Count
  logic count_valid_q;
  logic count_last_q;
  logic [PartDigitW-1:0] count_part_q;
  logic [CountW-1:0] count_q;
  logic [CountW-SlotW:0] groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_last_q <= 1'b0;
      count_part_q <= '0;
      count_q <= '0;
      groups_q <= '0;
    end else begin
      count_valid_q <= walk_q && !clear_i && !start_i;
      count_last_q <= part_q == PartDigitW'(PartFanout - 1);
      count_part_q <= part_q;
      count_q <= count_i[part_q];
      groups_q <= (CountW - SlotW + 1)'(({1'b0, count_i[part_q]} + (CountW + 1)'(SpillGroup - 1)) >>
                                        SlotW);
    end
  end

  // Size terms: 28 bytes per record and 12 bytes per group
  logic size_valid_q;
  logic size_last_q;
  logic [PartDigitW-1:0] size_part_q;
  logic [SizeW-1:0] record_bytes_q;
  logic [SizeW-1:0] group_bytes_q;

  localparam int unsigned RecordBytes = 28;
  localparam int unsigned GroupBytes = 8 * GroupHeaderWords + 4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_valid_q <= 1'b0;
      size_last_q <= 1'b0;
      size_part_q <= '0;
      record_bytes_q <= '0;
      group_bytes_q <= '0;
    end else begin
      size_valid_q <= count_valid_q && !clear_i;
      size_last_q <= count_last_q;
      size_part_q <= count_part_q;
      record_bytes_q <= SizeW'(count_q) * SizeW'(RecordBytes);
      group_bytes_q <= SizeW'(groups_q) * SizeW'(GroupBytes);
    end
  end

  // Blocks
  logic block_valid_q;
  logic block_last_q;
  logic [PartDigitW-1:0] block_part_q;
  logic [SizeW-1:0] blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q <= 1'b0;
      block_last_q <= 1'b0;
      block_part_q <= '0;
      blocks_q <= '0;
    end else begin
      block_valid_q <= size_valid_q && !clear_i;
      block_last_q <= size_last_q;
      block_part_q <= size_part_q;
      blocks_q <= (record_bytes_q + group_bytes_q + SizeW'(BufBytes - 1)) >> BlockShift;
    end
  end

  // Running end
  logic [BlockAddrW:0] next_q;
  logic base_valid_q;
  logic [PartDigitW-1:0] base_part_q;
  logic [BlockAddrW-1:0] base_q;
  logic check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      base_valid_q <= 1'b0;
      base_part_q <= '0;
      base_q <= '0;
      check_q <= 1'b0;
    end else if (clear_i) begin
      base_valid_q <= 1'b0;
      check_q <= 1'b0;
    end else begin
      if (start_i) begin
        next_q <= {1'b0, start_block};
      end else if (block_valid_q) begin
        next_q <= next_q + (BlockAddrW + 1)'(blocks_q);
      end
      base_valid_q <= block_valid_q;
      base_part_q <= block_part_q;
      base_q <= next_q[BlockAddrW-1:0];
      check_q <= block_valid_q && block_last_q;
    end
  end

  assign base_valid_o = base_valid_q;
  assign base_part_o = base_part_q;
  assign base_o = base_q;

  // Limit check
  logic done_q;
  logic overflow_q;
  logic [AxiAddrW-1:0] end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      overflow_q <= 1'b0;
      end_q <= '0;
    end else if (clear_i) begin
      done_q <= 1'b0;
    end else begin
      done_q <= check_q;
      if (check_q) begin
        overflow_q <= next_q > {1'b0, limit_block_q};
        end_q <= AxiAddrW'(next_q) << BlockShift;
      end
    end
  end

  assign done_o = done_q;
  assign overflow_o = overflow_q;
  assign end_o = end_q;

  `QAE_ASSERT(StartWhenIdle, start_i |-> !walk_q)
  `QAE_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
