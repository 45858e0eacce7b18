// Reload parser: group headers and the dispatch of blocks to the decode lanes.
// A group header hands each block with payload words to a decode lane
// and reserves the group's quads in the value stores, where blocks without
// payload are filled with zeros. Every line the group touches is then pushed,
// one line per cycle, to the lanes whose blocks overlap it. A line that ends
// one group and starts the next is handled once for each group. Regions added
// while a reload runs are parsed one after the other, each from its first line.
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
    // Decode lanes
    output logic       [DecodeLanes-1:0] desc_push_o,
    output lane_desc_t [DecodeLanes-1:0] desc_o,
    input  logic       [DecodeLanes-1:0] desc_space_i,
    output logic       [DecodeLanes-1:0] line_push_o,
    output logic       [DecodeLanes-1:0] line_push2_o,
    input  logic       [DecodeLanes-1:0] line_space_i,
    input  logic       [DecodeLanes-1:0] line_space2_i,
    // Value store quads
    input  logic       [  ReloadQuadW:0] quad_room_i,
    input  logic       [ReloadQuadW-1:0] quad_base_i,
    output logic       [            2:0] quad_alloc_o,
    output logic       [GroupCountW-1:0] quad_count_o,
    output logic       [SpillFields-1:0] quad_zero_o,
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
  logic split_q;
  logic [DecodeLaneW-1:0] extra_q;
  logic [SpillFields-1:0][DecodeLaneW-1:0] lane_q;
  logic late_q;
  lane_desc_t late_desc_q;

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

  // Lanes of the coded blocks: the n-th coded block of a group goes to lane n,
  // so a field keeps its lane from group to group and each store has one
  // writer. A fourth block goes to extra_q, which moves on with every such
  // group so that the three lanes share the extra work.
  logic [SpillFields-1:0] coded;
  logic [SpillFields-1:0][2:0] rank;
  logic [SpillFields-1:0][DecodeLaneW-1:0] lane_of;
  logic [2:0] coded_count;
  logic has_extra;
  logic extra_in_header;

  always_comb begin
    logic [2:0] seen;
    seen = '0;
    for (int f = 0; f < SpillFields; f++) begin
      // Only bit-packed at depth zero skips the lanes. A Rice block with no
      // payload words still goes to a lane, whose payload check reports it.
      coded[f] = !(hdr.blk[f].mode == BlkPacked && hdr.blk[f].param == '0);
      rank[f] = seen;
      lane_of[f] = (seen < 3'(DecodeLanes)) ? DecodeLaneW'(seen) : extra_q;
      if (coded[f]) seen = seen + 3'd1;
    end
    coded_count = seen;
    has_extra = coded_count > 3'(DecodeLanes);
    // Only the last field can be a fourth coded block
    extra_in_header = lo[SpillFields-1] < rel_t'(8);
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

  // A lane takes one descriptor per cycle, so the fourth coded block of a
  // group, whose lane already has one, is handed over with the group's next
  // line. When that block starts in the header line itself, the header takes
  // a second cycle instead, because the lane must see a block's descriptor no
  // later than its first line.
  logic split_cycle;
  logic defer;
  logic [SpillFields-1:0] desc_now;
  logic [DecodeLanes-1:0] desc_lanes;
  logic [SpillFields-1:0][DecodeLaneW-1:0] cur_lane;
  logic [DecodeLanes-1:0][1:0] lane_lines;
  logic lines_fit;

  assign split_cycle = header_cycle && has_extra && extra_in_header && !split_q;
  assign defer = header_cycle && has_extra && !extra_in_header;
  assign cur_lane = in_group_q ? lane_q : lane_of;

  always_comb begin
    desc_lanes = '0;
    lane_lines = '0;
    for (int f = 0; f < SpillFields; f++) begin
      if (split_cycle || defer) desc_now[f] = header_cycle && coded[f] && rank[f] < 3'(DecodeLanes);
      else if (split_q) desc_now[f] = header_cycle && coded[f] && rank[f] >= 3'(DecodeLanes);
      else desc_now[f] = header_cycle && coded[f];
      if (desc_now[f]) desc_lanes[lane_of[f]] = 1'b1;
      if (overlap[f]) lane_lines[cur_lane[f]] = lane_lines[cur_lane[f]] + 2'd1;
    end
    if (in_group_q && late_q) desc_lanes[lane_q[SpillFields-1]] = 1'b1;
    lines_fit = 1'b1;
    for (int n = 0; n < DecodeLanes; n++) begin
      if (lane_lines[n] == 2'd1 && !line_space_i[n]) lines_fit = 1'b0;
      if (lane_lines[n] == 2'd2 && !line_space2_i[n]) lines_fit = 1'b0;
    end
  end

  assign room = (desc_lanes & ~desc_space_i) == '0 &&
                (split_cycle || (lines_fit && (!header_cycle || quad_room_i >= (ReloadQuadW + 1)'(quads))));
  assign active = line_valid_i && lines_left_q != '0;
  assign fire = active && !draining && room && !(header_cycle && bad_hdr) && !split_cycle;
  assign group_over = cur_end <= line_base + rel_t'(8);
  assign line_done = !group_over || cur_end == line_base + rel_t'(8);

  logic split_fire;
  logic reserve;

  assign split_fire = active && !draining && room && !bad_hdr && split_cycle;
  assign reserve = fire && header_cycle;

  assign line_ready_o = (active && draining) || (fire && line_done);
  assign quad_alloc_o = reserve ? quads : '0;
  assign quad_count_o = count;
  assign quad_zero_o = ~coded;

  always_comb begin
    desc_push_o  = '0;
    line_push_o  = '0;
    line_push2_o = '0;
    for (int f = 0; f < SpillFields; f++) begin
      if ((fire || split_fire) && desc_now[f]) desc_push_o[lane_of[f]] = 1'b1;
    end
    if (fire && in_group_q && late_q) desc_push_o[lane_q[SpillFields-1]] = 1'b1;
    for (int n = 0; n < DecodeLanes; n++) begin
      line_push_o[n]  = fire && lane_lines[n] != '0;
      line_push2_o[n] = fire && lane_lines[n] == 2'd2;
    end
  end

  lane_desc_t [SpillFields-1:0] field_desc;

  always_comb begin
    for (int f = 0; f < SpillFields; f++) begin
      field_desc[f] = '0;
      field_desc[f].slot = slot_t'(f);
      field_desc[f].mode = hdr.blk[f].mode;
      field_desc[f].param = 8'(hdr.blk[f].param);
      field_desc[f].count = 5'(count);
      field_desc[f].words = 6'(hdr.blk[f].words);
      field_desc[f].start = lo[f][2:0];
      field_desc[f].lines = (hdr.blk[f].words == '0) ? 3'd0 :
          3'((6'(lo[f][2:0]) + 6'(hdr.blk[f].words) + 6'd7) >> 3);
      field_desc[f].width = 8'(FieldWidths[f]);
      field_desc[f].quad = QuadW'(quad_base_i);
    end
  end

  always_comb begin
    for (int n = 0; n < DecodeLanes; n++) desc_o[n] = '0;
    if (in_group_q && late_q) desc_o[lane_q[SpillFields-1]] = late_desc_q;
    for (int f = 0; f < SpillFields; f++) begin
      if (desc_now[f]) desc_o[lane_of[f]] = field_desc[f];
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
      split_q        <= 1'b0;
      extra_q        <= '0;
      lane_q         <= '0;
      late_q         <= 1'b0;
    end else if (flush_i) begin
      records_left_q <= '0;
      lines_left_q   <= '0;
      in_group_q     <= 1'b0;
      word_q         <= '0;
      err_q          <= 1'b0;
      split_q        <= 1'b0;
      extra_q        <= '0;
      late_q         <= 1'b0;
    end else if (start_i) begin
      records_left_q <= records_i;
      lines_left_q   <= lines_i;
      in_group_q     <= 1'b0;
      word_q         <= '0;
      err_q          <= 1'b0;
      split_q        <= 1'b0;
      extra_q        <= '0;
      late_q         <= 1'b0;
    end else if (queue_pop) begin
      records_left_q <= queue_head.records;
      lines_left_q   <= queue_head.lines;
      word_q         <= '0;
      if (records_left_q != '0) err_q <= 1'b1;
    end else begin
      if (line_ready_o) lines_left_q <= lines_left_q - 32'd1;
      if (active && header_cycle && bad_hdr) err_q <= 1'b1;
      if (!in_group_q && records_left_q != '0 && lines_left_q == '0) err_q <= 1'b1;
      if (split_fire) split_q <= 1'b1;
      if (fire && in_group_q) late_q <= 1'b0;
      if (reserve) begin
        records_left_q <= records_left_q - 32'(count);
        lo_q <= lo;
        hi_q <= hi;
        end_q <= group_end;
        lane_q <= lane_of;
        split_q <= 1'b0;
        late_q <= defer;
        if (has_extra) extra_q <= (extra_q == DecodeLaneW'(DecodeLanes - 1)) ? '0 : extra_q + 1'b1;
      end
      if (fire) begin
        in_group_q <= !group_over;
        line_rel_q <= line_rel + rel_t'(1);
        if (group_over) word_q <= cur_end[2:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve && defer) late_desc_q <= field_desc[SpillFields-1];
  end

  assign err_o  = err_q;
  assign idle_o = lines_left_q == '0 && !in_group_q && !queue_valid;

  // Assertions
  `QAE_ASSERT_KNOWN(LineValidKnown, line_valid_i)
  `QAE_ASSERT(DescWithSpace, (desc_push_o & ~desc_space_i) == '0)
  `QAE_ASSERT(LineWithSpace, (line_push_o & ~line_space_i) == '0)
  `QAE_ASSERT(LineTwiceWithSpace, (line_push2_o & ~line_space2_i) == '0)
  `QAE_ASSERT(SplitHoldsHeader, split_q |-> (!in_group_q && line_valid_i && has_extra))
  `QAE_ASSERT(LateBlockLast, reserve && defer |-> rank[SpillFields-1] == 3'(DecodeLanes))
  `QAE_ASSERT(GroupInRegion, (in_group_q && line_valid_i) |-> lines_left_q != '0)
  `QAE_ASSERT(HeaderWordFirst, (fire && header_cycle && group_over) |-> cur_end > rel_t'(word_q))
  `QAE_COVER(TwoGroupsInLine, fire && header_cycle && group_over && !line_done)
  `QAE_COVER(BadHeader, active && header_cycle && bad_hdr)
  `QAE_COVER(SplitHeader, split_fire)
  `QAE_COVER(LateDescriptor, fire && in_group_q && late_q)
  `QAE_COVER(LineTwiceToLane, line_push2_o != '0)
  `QAE_COVER(NoCodedBlock, reserve && coded == '0)

endmodule
