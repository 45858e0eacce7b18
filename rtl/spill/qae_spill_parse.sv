// Reload parser: group headers and the dispatch of blocks to the field lanes.
// A group header hands one descriptor to each of the four lanes and reserves
// the group's quads in the value stores. Every line the group touches is then
// pushed, one line per cycle, to the lanes whose blocks overlap it. A line
// that ends one group and starts the next is handled once for each group.
// Regions added while a reload runs are parsed one after the other, each
// from its first line.
`include "qae_assert.svh"

module qae_spill_parse
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
  import qae_spill_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         start_i,
    input  logic                         add_i,
    output logic                         add_ready_o,
    input  logic       [           31:0] records_i,
    input  logic       [           31:0] lines_i,
    // Lines in order
    input  logic                         line_valid_i,
    output logic                         line_ready_o,
    input  logic       [   AxiDataW-1:0] line_i,
    // Field lanes
    output logic                         desc_push_o,
    output lane_desc_t [SpillFields-1:0] desc_o,
    input  logic       [SpillFields-1:0] desc_space_i,
    output logic       [SpillFields-1:0] line_push_o,
    input  logic       [SpillFields-1:0] line_space_i,
    // Value store quads
    input  logic       [        QuadW:0] quad_room_i,
    input  logic       [      QuadW-1:0] quad_base_i,
    output logic       [            2:0] quad_alloc_o,
    output logic                         err_o,
    output logic                         idle_o
);

  localparam int unsigned RelW = 8;
  localparam int unsigned QueueDepth = 8;

  typedef logic [RelW-1:0] rel_t;

  logic [31:0] records_left_q;
  logic [31:0] lines_left_q;
  logic in_group_q;
  logic [2:0] word_q;
  rel_t line_rel_q;
  rel_t [SpillFields-1:0] lo_q;
  rel_t [SpillFields-1:0] hi_q;
  rel_t end_q;
  logic err_q;

  // ---------------------------------------------------------------------------
  // Regions waiting for the parser
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0] records;
    logic [31:0] lines;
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
      .in_data_i  ('{records: records_i, lines: lines_i}),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The next region starts once every line of this one has been taken
  assign queue_pop = queue_valid && lines_left_q == '0 && !in_group_q && !err_q;

  // ---------------------------------------------------------------------------
  // Header of the group that starts at word_q
  // ---------------------------------------------------------------------------

  spill_hdr_t hdr;
  logic [GroupCountW-1:0] count;
  rel_t [SpillFields-1:0] lo;
  rel_t [SpillFields-1:0] hi;
  rel_t group_end;
  logic [2:0] quads;
  logic bad_hdr;

  always_comb begin
    rel_t pos;
    logic [CostW-1:0] packed_bits;
    hdr = spill_hdr_t'(line_i[{word_q, 6'd0}+:64]);
    count = GroupCountW'(hdr.count_m1) + GroupCountW'(1);
    quads = 3'((count + GroupCountW'(3)) >> 2);
    bad_hdr = hdr.rsvd != '0 || 32'(count) > records_left_q;
    pos = rel_t'(word_q) + rel_t'(1);
    for (int f = 0; f < SpillFields; f++) begin
      lo[f] = pos;
      pos = pos + rel_t'(hdr.blk[f].words);
      hi[f] = pos;
      packed_bits = CostW'(count) * CostW'(hdr.blk[f].param);
      unique case (hdr.blk[f].mode)
        BlkPacked: begin
          if (32'(hdr.blk[f].param) > FieldWidths[f] ||
              hdr.blk[f].words != BlockWordsW'((packed_bits + CostW'(63)) >> 6)) begin
            bad_hdr = 1'b1;
          end
        end
        BlkConst: if (hdr.blk[f].words != BlockWordsW'(1)) bad_hdr = 1'b1;
        BlkRice:  if (32'(hdr.blk[f].param) >= FieldWidths[f]) bad_hdr = 1'b1;
        default:  bad_hdr = 1'b1;
      endcase
    end
    group_end = pos;
    if (32'(rel_t'(group_end - rel_t'(1)) >> 3) >= lines_left_q) bad_hdr = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // One line per cycle
  // ---------------------------------------------------------------------------

  logic active;
  logic draining;
  logic header_cycle;
  rel_t line_rel;
  rel_t line_base;
  rel_t [SpillFields-1:0] cur_lo;
  rel_t [SpillFields-1:0] cur_hi;
  rel_t cur_end;
  logic [SpillFields-1:0] overlap;
  logic room;
  logic fire;
  logic line_done;
  logic group_over;

  assign draining = err_q || (records_left_q == '0 && !in_group_q);
  assign header_cycle = !in_group_q && !draining;
  assign line_rel = in_group_q ? line_rel_q : '0;
  assign line_base = line_rel << 3;
  assign cur_lo = in_group_q ? lo_q : lo;
  assign cur_hi = in_group_q ? hi_q : hi;
  assign cur_end = in_group_q ? end_q : group_end;

  always_comb begin
    for (int f = 0; f < SpillFields; f++) begin
      overlap[f] = cur_hi[f] != cur_lo[f] && cur_lo[f] < line_base + rel_t'(8) &&
                   cur_hi[f] > line_base;
    end
  end

  assign room = (overlap & ~line_space_i) == '0 &&
                (!header_cycle || (desc_space_i == '1 && quad_room_i >= (QuadW + 1)'(quads)));
  assign active = line_valid_i && lines_left_q != '0;
  assign fire = active && !draining && room && !(header_cycle && bad_hdr);
  assign group_over = cur_end <= line_base + rel_t'(8);
  assign line_done = !group_over || cur_end == line_base + rel_t'(8);

  assign line_ready_o = (active && draining) || (fire && line_done);
  assign desc_push_o = fire && header_cycle;
  assign line_push_o = fire ? overlap : '0;
  assign quad_alloc_o = desc_push_o ? quads : '0;

  always_comb begin
    for (int f = 0; f < SpillFields; f++) begin
      desc_o[f] = '0;
      desc_o[f].mode = hdr.blk[f].mode;
      desc_o[f].param = 8'(hdr.blk[f].param);
      desc_o[f].count = 5'(count);
      desc_o[f].words = 6'(hdr.blk[f].words);
      desc_o[f].start = lo[f][2:0];
      desc_o[f].lines = (hdr.blk[f].words == '0) ? 3'd0 :
                        3'((6'(lo[f][2:0]) + 6'(hdr.blk[f].words) + 6'd7) >> 3);
      desc_o[f].width = 8'(FieldWidths[f]);
      desc_o[f].quad = quad_base_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_left_q <= '0;
      lines_left_q   <= '0;
      in_group_q     <= 1'b0;
      word_q         <= '0;
      line_rel_q     <= '0;
      lo_q           <= '0;
      hi_q           <= '0;
      end_q          <= '0;
      err_q          <= 1'b0;
    end else if (flush_i) begin
      records_left_q <= '0;
      lines_left_q   <= '0;
      in_group_q     <= 1'b0;
      word_q         <= '0;
      err_q          <= 1'b0;
    end else if (start_i) begin
      records_left_q <= records_i;
      lines_left_q   <= lines_i;
      in_group_q     <= 1'b0;
      word_q         <= '0;
      err_q          <= 1'b0;
    end else if (queue_pop) begin
      records_left_q <= queue_head.records;
      lines_left_q   <= queue_head.lines;
      word_q         <= '0;
      if (records_left_q != '0) err_q <= 1'b1;
    end else begin
      if (line_ready_o) lines_left_q <= lines_left_q - 32'd1;
      if (active && header_cycle && bad_hdr) err_q <= 1'b1;
      if (!in_group_q && records_left_q != '0 && lines_left_q == '0) err_q <= 1'b1;
      if (desc_push_o) begin
        records_left_q <= records_left_q - 32'(count);
        lo_q <= lo;
        hi_q <= hi;
        end_q <= group_end;
      end
      if (fire) begin
        in_group_q <= !group_over;
        line_rel_q <= line_rel + rel_t'(1);
        if (group_over) word_q <= cur_end[2:0];
      end
    end
  end

  assign err_o  = err_q;
  assign idle_o = lines_left_q == '0 && !in_group_q && !queue_valid;

  // Assertions
  `QAE_ASSERT_KNOWN(LineValidKnown, line_valid_i)
  `QAE_ASSERT(DescWithSpace, desc_push_o |-> desc_space_i == '1)
  `QAE_ASSERT(LineWithSpace, (line_push_o & ~line_space_i) == '0)
  `QAE_ASSERT(GroupInRegion, (in_group_q && line_valid_i) |-> lines_left_q != '0)
  `QAE_ASSERT(HeaderWordFirst, (fire && header_cycle && group_over) |-> cur_end > rel_t'(word_q))
  `QAE_COVER(TwoGroupsInLine, fire && header_cycle && group_over && !line_done)
  `QAE_COVER(BadHeader, active && header_cycle && bad_hdr)

endmodule
