// Test plan cover points of tb_qae_top, seen from the ports, the host memory and the unit streams

  // The cover points follow jobs through what the testbench sees. Register
  // writes give the ring layout, a descriptor is read from host memory when
  // the engine fetches it, and a completion record is read from host memory
  // one cycle after its write response, because the memory model applies a
  // write when the response is taken. Path, phase and encoding evidence comes
  // from the valid and ready signals and the control inputs at unit ports.

  localparam int unsigned CoverPhases = 9;
  localparam int unsigned CoverPhaseBuild = 0;
  localparam int unsigned CoverPhaseProbe = 1;
  localparam int unsigned CoverPhaseScan = 2;
  localparam int unsigned CoverPhasePart = 3;
  localparam int unsigned CoverPhaseReload = 4;
  localparam int unsigned CoverPhaseRungen = 5;
  localparam int unsigned CoverPhaseMerge = 6;
  localparam int unsigned CoverPhaseOutput = 7;
  localparam int unsigned CoverPhaseTables = 8;
  // A phase counts as current for an abort or a reset when its stream moved
  // within this many cycles
  localparam int unsigned CoverPhaseWindow = 32;

  localparam int unsigned CoverPathGrace = 0;
  localparam int unsigned CoverPathLevel2 = 1;
  localparam int unsigned CoverPathChunk = 2;
  localparam int unsigned CoverPathSegments = 3;

  typedef struct {
    bit [63:0] word[8];
    bit        valid;
  } cover_desc_t;

  // Ring layout from register writes
  longint unsigned cover_ring_base[NumQueues];
  int unsigned     cover_ring_log2[NumQueues];
  int unsigned     cover_ring_tail[NumQueues];
  int unsigned     cover_ring_next[NumQueues];
  longint unsigned cover_cpl_base;
  int unsigned     cover_cpl_log2;
  bit [AxilAddrW-1:0] cover_lite_addr;
  bit [31:0]       cover_lite_data;
  bit              cover_lite_addr_ok;
  bit              cover_lite_data_ok;

  // Descriptors by queue and ring index, and writes waiting for their response
  cover_desc_t     cover_desc[int unsigned];
  longint unsigned cover_aw_addr[2**AxiIdW][$];
  longint unsigned cover_cpl_due[$];

  // Evidence of the running job, cleared by each completion
  bit [3:0]        cover_path;
  longint unsigned cover_phase_last[CoverPhases];
  bit              cover_abort_armed[NumQueues];
  bit [CoverPhases-1:0] cover_abort_phases[NumQueues];
  bit              cover_read_first;
  bit              cover_write_first;
  bit              cover_rst_seen;
  bit              cover_tables[longint unsigned];

  `include "qae_cover_spill.svh"

  // One-cycle strobes that the cover properties sample
  bit              cover_cpl_seen;
  bit [7:0]        cover_cpl_status;
  bit [3:0]        cover_cpl_op;
  bit [3:0]        cover_cpl_path;
  bit              cover_cpl_has_desc;
  bit              cover_sort_desc;
  bit              cover_sort_nulls_first;
  bit              cover_sort_nulls_last;
  bit [31:0]       cover_sort_topk;
  longint unsigned cover_sort_rows;
  longint unsigned cover_sort_run;
  longint unsigned cover_sort_runs;
  bit              cover_sort_preds;
  bit [CoverPhases-1:0] cover_abort_now;
  bit [CoverPhases-1:0] cover_reset_now;
  bit              cover_reset_seen;
  bit              cover_read_first_done;
  bit              cover_write_first_done;
  bit [2:0]        cover_page_mode_now;
  bit [64:0]       cover_page_depth_now;
  bit [63:0]       cover_page_rice_now;
  bit              cover_queues_busy;
  int unsigned     cover_key;
  cover_desc_t     cover_fetched;
  longint unsigned cover_wr_addr;

  function automatic bit cover_ring_slot(longint unsigned addr, output int unsigned key);
    for (int q = 0; q < NumQueues; q++) begin
      longint unsigned size = 64'd64 << cover_ring_log2[q];
      if (cover_ring_log2[q] != 0 && addr >= cover_ring_base[q] &&
          addr < cover_ring_base[q] + size) begin
        key = q * 65536 + int'((addr - cover_ring_base[q]) / 64);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit cover_in_cpl(longint unsigned addr);
    return cover_cpl_log2 != 0 && addr >= cover_cpl_base &&
        addr < cover_cpl_base + (64'd64 << cover_cpl_log2);
  endfunction

  // Register writes that move the ring layout, the doorbells and the aborts
  function automatic void cover_lite_write(bit [AxilAddrW-1:0] addr, bit [31:0] data);
    int unsigned q;
    int unsigned offset;
    if (addr == RegCplBaseLo) cover_cpl_base[31:0] = {data[31:6], 6'd0};
    else if (addr == RegCplBaseHi) cover_cpl_base[47:32] = data[15:0];
    else if (addr == RegCplSize && data[4:0] inside {[1 : 16]}) cover_cpl_log2 = data[4:0];
    if (addr < RegQueueBase || addr >= RegQueueBase + 12'h80 * NumQueues) return;
    q = (addr - RegQueueBase) / 12'h80;
    offset = (addr - RegQueueBase) % 12'h80;
    case (offset)
      'h00: cover_ring_base[q][31:0] = {data[31:6], 6'd0};
      'h04: cover_ring_base[q][47:32] = data[15:0];
      'h08:
      if (data[4:0] inside {[1 : 16]}) begin
        cover_ring_log2[q] = data[4:0];
        cover_ring_tail[q] = 0;
        cover_ring_next[q] = 0;
      end
      'h0C: if (cover_ring_log2[q] != 0) cover_ring_tail[q] = data[15:0] % (1 << cover_ring_log2[q]);
      'h18:
      if (data[1]) begin
        cover_abort_armed[q] = 1'b1;
        cover_abort_phases[q] = cover_phases_current();
      end
      default: ;
    endcase
  endfunction

  function automatic bit [CoverPhases-1:0] cover_phases_current();
    bit [CoverPhases-1:0] now = '0;
    for (int p = 0; p < CoverPhases; p++)
      now[p] = cover_phase_last[p] != 0 && cycle - cover_phase_last[p] <= CoverPhaseWindow;
    return now;
  endfunction

  // Block headers of every page of one column stream
  function automatic bit cover_parse_stream(longint unsigned addr, longint unsigned bytes);
    longint unsigned pos = addr;
    longint unsigned stop = addr + bytes;
    bit              nulls = 1'b0;
    while (pos + 16 <= stop) begin
      bit [63:0] head = mem.read64(pos);
      bit [63:0] size = mem.read64(pos + 8);
      int unsigned rows = head[47:32];
      int unsigned values = head[63:48];
      longint unsigned at = pos + 16;
      if (head[15:0] != 16'h5150 || size[31:0] < 16 || pos + size[31:0] > stop) break;
      if (head[24]) begin
        at += 8 * ((rows + 63) / 64);
        if (values < rows) nulls = 1'b1;
      end
      for (int b = 0; b < int'((values + 15) / 16) && at + 8 <= pos + size[31:0]; b++) begin
        bit [63:0] block = mem.read64(at);
        if (block[1:0] != 2'd3) cover_page_mode_now[block[1:0]] = 1'b1;
        if (block[1:0] == 2'd0 && block[9:2] <= 64) cover_page_depth_now[block[9:2]] = 1'b1;
        if (block[1:0] == 2'd2 && block[9:2] < 64) cover_page_rice_now[block[9:2]] = 1'b1;
        at += 8 + 8 * longint'(block[31:16]);
      end
      pos += size[31:0];
    end
    return nulls;
  endfunction

  // Every column of a table descriptor. Returns the columns that hold a null.
  function automatic bit [14:0] cover_parse_table(longint unsigned addr, output longint unsigned rows);
    bit [63:0] head = mem.read64(addr);
    bit [14:0] nulls = '0;
    rows = head[31:0];
    for (int c = 0; c < int'(head[35:32]) && c < 15; c++) begin
      bit [63:0] entry = mem.read64(addr + 16 * (c + 1));
      bit [63:0] sizes = mem.read64(addr + 16 * (c + 1) + 8);
      nulls[c] = cover_parse_stream(entry[47:0], sizes[31:0]);
    end
    return nulls;
  endfunction

  // Group headers of one spilled partition region as its reload starts
  function automatic void cover_parse_region(spill_src_t src);
    longint unsigned pos = src.addr;
    longint unsigned stop = src.addr + 64 * longint'(src.lines);
    longint unsigned left = src.records;
    while (left > 0 && pos + 8 <= stop) begin
      bit [63:0] head = mem.read64(pos);
      int words;
      if (head[63:60] != 0 || head[3:0] + 1 > left) break;
      words = cover_spill_header(head);
      if (words < 0) return;
      pos += 8 + 8 * longint'(words);
      left -= head[3:0] + 1;
    end
  endfunction

  // A completion record that reached host memory
  function automatic void cover_completion(longint unsigned addr);
    bit [63:0]   word0 = mem.read64(addr);
    int unsigned q = word0[34:32];
    int unsigned key = q * 65536 + word0[63:48];
    cover_desc_t desc;
    cover_cpl_seen   = 1'b1;
    cover_cpl_status = word0[47:40];
    cover_cpl_path   = cover_path;
    cover_cpl_has_desc = cover_desc.exists(key) && cover_desc[key].valid;
    cover_path = '0;
    if (cover_ring_log2[q] != 0)
      cover_ring_next[q] = (word0[63:48] + 1) % (1 << cover_ring_log2[q]);
    if (cover_abort_armed[q] && word0[47:40] == ErrAborted) cover_abort_now = cover_abort_phases[q];
    cover_abort_armed[q] = 1'b0;
    if (!cover_cpl_has_desc) return;
    desc = cover_desc[key];
    cover_desc.delete(key);
    cover_cpl_op = desc.word[0][3:0];
    if (word0[47:40] != ErrNone) return;

    // Encodings and sort features of the tables of a job that passed
    begin
      longint unsigned rows;
      bit [14:0]       nulls = cover_parse_table(desc.word[1][47:0], rows);
      longint unsigned probe_rows;
      if (desc.word[0][3:0] != 4'(OpSort)) begin
        void'(cover_parse_table(desc.word[2][47:0], probe_rows));
        return;
      end
      for (int k = 0; k <= int'(desc.word[6][57:56]); k++) begin
        int unsigned col = desc.word[1][48+4*k+:4];
        if (desc.word[6][48+k]) cover_sort_desc = 1'b1;
        if (col < 15 && nulls[col]) begin
          if (desc.word[6][52+k]) cover_sort_nulls_last = 1'b1;
          else cover_sort_nulls_first = 1'b1;
        end
      end
      cover_sort_topk  = desc.word[7][63:32];
      cover_sort_rows  = rows;
      cover_sort_run   = (desc.word[0][31:16] == 0) ? RunRecords : desc.word[0][31:16];
      cover_sort_runs  = (rows + cover_sort_run - 1) / cover_sort_run;
      cover_sort_preds = desc.word[7][2:0] != 0;
    end
  endfunction

  always @(posedge clk) begin
    cover_cpl_seen = 1'b0;
    cover_sort_desc = 1'b0;
    cover_sort_nulls_first = 1'b0;
    cover_sort_nulls_last = 1'b0;
    cover_sort_topk = '0;
    cover_sort_rows = 0;
    cover_sort_runs = 0;
    cover_abort_now = '0;
    cover_reset_now = '0;
    cover_reset_seen = 1'b0;
    cover_read_first_done = 1'b0;
    cover_write_first_done = 1'b0;
    cover_page_mode_now = '0;
    cover_page_depth_now = '0;
    cover_page_rice_now = '0;
    cover_spill_mode_now = '0;
    cover_spill_depth_now = '0;
    cover_spill_rice_now = '0;

    // Reset drops every transaction and every register
    if (!rst_n) begin
      if (cover_rst_seen) begin
        cover_reset_now  = cover_phases_current();
        cover_reset_seen = 1'b1;
      end
      foreach (cover_aw_addr[i]) cover_aw_addr[i].delete();
      cover_cpl_due.delete();
      cover_desc.delete();
      cover_tables.delete();
      cover_lite_addr_ok = 1'b0;
      cover_lite_data_ok = 1'b0;
      cover_cpl_log2 = 0;
      cover_path = '0;
      for (int q = 0; q < NumQueues; q++) begin
        cover_ring_log2[q] = 0;
        cover_ring_tail[q] = 0;
        cover_ring_next[q] = 0;
        cover_abort_armed[q] = 1'b0;
      end
      for (int p = 0; p < CoverPhases; p++) cover_phase_last[p] = 0;
      cover_read_first  = 1'b0;
      cover_write_first = 1'b0;
    end else begin
      // Register accesses presented in the first cycle after reset
      if (since_reset == 0) begin
        cover_read_first  = u_axil.arvalid;
        cover_write_first = u_axil.awvalid || u_axil.wvalid;
      end
      if (cover_read_first && u_axil.rvalid && u_axil.rready) begin
        cover_read_first_done = 1'b1;
        cover_read_first = 1'b0;
      end
      if (cover_write_first && u_axil.bvalid && u_axil.bready) begin
        cover_write_first_done = 1'b1;
        cover_write_first = 1'b0;
      end

      // Register writes pair their address and data in either order
      if (u_axil.awvalid && u_axil.awready) begin
        cover_lite_addr = u_axil.awaddr;
        cover_lite_addr_ok = 1'b1;
      end
      if (u_axil.wvalid && u_axil.wready) begin
        cover_lite_data = u_axil.wdata;
        cover_lite_data_ok = 1'b1;
      end
      if (cover_lite_addr_ok && cover_lite_data_ok) begin
        cover_lite_write(cover_lite_addr, cover_lite_data);
        cover_lite_addr_ok = 1'b0;
        cover_lite_data_ok = 1'b0;
      end

      // Completion records written in the cycle before
      while (cover_cpl_due.size() != 0) cover_completion(cover_cpl_due.pop_front());

      // Descriptor fetches
      if (arvalid && arready) begin
        if (cover_ring_slot(araddr, cover_key)) begin
          for (int w = 0; w < 8; w++) cover_fetched.word[w] = mem.read64(araddr + 8 * w);
          cover_fetched.valid = 1'b1;
          cover_desc[cover_key] = cover_fetched;
          cover_tables[cover_fetched.word[1][47:0]] = 1'b1;
          if (cover_fetched.word[0][3:0] != 4'(OpSort)) cover_tables[cover_fetched.word[2][47:0]] = 1'b1;
        end
        if (cover_tables.exists(araddr)) cover_phase_last[CoverPhaseTables] = cycle;
      end

      // Write responses, the completion ring among them
      if (awvalid && awready) cover_aw_addr[awid].push_back(awaddr);
      if (bvalid && bready && cover_aw_addr[bid].size() != 0) begin
        cover_wr_addr = cover_aw_addr[bid].pop_front();
        if (bresp == 2'b00 && cover_in_cpl(cover_wr_addr)) cover_cpl_due.push_back(cover_wr_addr);
      end

      // Spilled regions as their reload starts
      if (u_dut.u_spill.add_i && u_dut.u_spill.add_ready_o) cover_parse_region(u_dut.u_spill.src_i);

      // Paths of the running join
      if (u_dut.u_part.cmd_valid_i && u_dut.u_part.cmd_ready_o) begin
        cover_path[CoverPathGrace] = 1'b1;
        if (u_dut.u_part.cmd_i.level) cover_path[CoverPathLevel2] = 1'b1;
      end
      if (u_dut.u_route.seek_i || (u_dut.u_chunk.bitmap_i && u_dut.u_chunk.in_valid_i))
        cover_path[CoverPathChunk] = 1'b1;
      if (u_dut.u_chunk.bitmap_i && u_dut.u_chunk.in_valid_i && u_dut.u_chunk.segment_row_i != 0)
        cover_path[CoverPathSegments] = 1'b1;

      // Streams that mark the phase of a job
      if (u_dut.u_hash.key_valid_i && u_dut.u_hash.key_ready_o) begin
        if (u_dut.u_hash.phase_i == PhaseBuild) cover_phase_last[CoverPhaseBuild] = cycle;
        if (u_dut.u_hash.phase_i == PhaseProbe) cover_phase_last[CoverPhaseProbe] = cycle;
      end
      if (u_dut.u_hash.res_valid_o && u_dut.u_hash.phase_i == PhaseScan)
        cover_phase_last[CoverPhaseScan] = cycle;
      if ((u_dut.u_part.in_valid_i && u_dut.u_part.in_ready_o) || u_dut.u_part.wr_data_valid_o)
        cover_phase_last[CoverPhasePart] = cycle;
      if (u_dut.u_spill.key_valid_o || u_dut.u_spill.rd_req_valid_o)
        cover_phase_last[CoverPhaseReload] = cycle;
      if (u_dut.u_sort.key_valid_i && u_dut.u_sort.key_ready_o)
        cover_phase_last[CoverPhaseRungen] = cycle;
      if (u_dut.u_sort.rd_req_valid_o) cover_phase_last[CoverPhaseMerge] = cycle;
      if (u_dut.u_out.wr_data_valid_o) cover_phase_last[CoverPhaseOutput] = cycle;
    end

    cover_queues_busy = 1'b1;
    for (int q = 0; q < NumQueues; q++)
      if (cover_ring_log2[q] == 0 || cover_ring_tail[q] == cover_ring_next[q])
        cover_queues_busy = 1'b0;
    cover_rst_seen = rst_n;
  end

  // Join type over each path. Inner and right outer joins run one round
  // whatever the probe partition size, so they have no segment points.
`define QAE_CP_JOIN(name, op) \
  cp_join_``name``_memory: cover property (@(posedge clk) cover_cpl_seen && cover_cpl_has_desc && \
      cover_cpl_status == ErrNone && cover_cpl_op == op && cover_cpl_path == 0); \
  cp_join_``name``_grace: cover property (@(posedge clk) cover_cpl_seen && cover_cpl_has_desc && \
      cover_cpl_status == ErrNone && cover_cpl_op == op && cover_cpl_path[CoverPathGrace]); \
  cp_join_``name``_level2: cover property (@(posedge clk) cover_cpl_seen && cover_cpl_has_desc && \
      cover_cpl_status == ErrNone && cover_cpl_op == op && cover_cpl_path[CoverPathLevel2]); \
  cp_join_``name``_chunked: cover property (@(posedge clk) cover_cpl_seen && cover_cpl_has_desc && \
      cover_cpl_status == ErrNone && cover_cpl_op == op && cover_cpl_path[CoverPathChunk]);
`define QAE_CP_SEGMENTS(name, op) \
  cp_join_``name``_segments: cover property (@(posedge clk) cover_cpl_seen && cover_cpl_has_desc && \
      cover_cpl_status == ErrNone && cover_cpl_op == op && cover_cpl_path[CoverPathSegments]);

  `QAE_CP_JOIN(inner, 4'd0)
  `QAE_CP_JOIN(left, 4'd1)
  `QAE_CP_JOIN(right, 4'd2)
  `QAE_CP_JOIN(full, 4'd3)
  `QAE_CP_JOIN(semi, 4'd4)
  `QAE_CP_JOIN(anti, 4'd5)
  `QAE_CP_JOIN(notin, 4'd6)
  `QAE_CP_SEGMENTS(left, 4'd1)
  `QAE_CP_SEGMENTS(full, 4'd3)
  `QAE_CP_SEGMENTS(semi, 4'd4)
  `QAE_CP_SEGMENTS(anti, 4'd5)
  `QAE_CP_SEGMENTS(notin, 4'd6)

  // Block coding options and bit depths in pages
  cp_page_packed: cover property (@(posedge clk) cover_page_mode_now[0]);
  cp_page_constant: cover property (@(posedge clk) cover_page_mode_now[1]);
  cp_page_rice: cover property (@(posedge clk) cover_page_mode_now[2]);

`define QAE_CP_DEPTH(n) \
  cp_page_depth_``n: cover property (@(posedge clk) cover_page_depth_now[n]);
`define QAE_CP_RICE(n) \
  cp_page_rice_k``n: cover property (@(posedge clk) cover_page_rice_now[n]);

  `QAE_CP_DEPTH(0)
  `QAE_CP_DEPTH(1)
  `QAE_CP_DEPTH(2)
  `QAE_CP_DEPTH(3)
  `QAE_CP_DEPTH(4)
  `QAE_CP_DEPTH(5)
  `QAE_CP_DEPTH(6)
  `QAE_CP_DEPTH(7)
  `QAE_CP_DEPTH(8)
  `QAE_CP_DEPTH(9)
  `QAE_CP_DEPTH(10)
  `QAE_CP_DEPTH(11)
  `QAE_CP_DEPTH(12)
  `QAE_CP_DEPTH(13)
  `QAE_CP_DEPTH(14)
  `QAE_CP_DEPTH(15)
  `QAE_CP_DEPTH(16)
  `QAE_CP_DEPTH(17)
  `QAE_CP_DEPTH(18)
  `QAE_CP_DEPTH(19)
  `QAE_CP_DEPTH(20)
  `QAE_CP_DEPTH(21)
  `QAE_CP_DEPTH(22)
  `QAE_CP_DEPTH(23)
  `QAE_CP_DEPTH(24)
  `QAE_CP_DEPTH(25)
  `QAE_CP_DEPTH(26)
  `QAE_CP_DEPTH(27)
  `QAE_CP_DEPTH(28)
  `QAE_CP_DEPTH(29)
  `QAE_CP_DEPTH(30)
  `QAE_CP_DEPTH(31)
  `QAE_CP_DEPTH(32)
  `QAE_CP_DEPTH(33)
  `QAE_CP_DEPTH(34)
  `QAE_CP_DEPTH(35)
  `QAE_CP_DEPTH(36)
  `QAE_CP_DEPTH(37)
  `QAE_CP_DEPTH(38)
  `QAE_CP_DEPTH(39)
  `QAE_CP_DEPTH(40)
  `QAE_CP_DEPTH(41)
  `QAE_CP_DEPTH(42)
  `QAE_CP_DEPTH(43)
  `QAE_CP_DEPTH(44)
  `QAE_CP_DEPTH(45)
  `QAE_CP_DEPTH(46)
  `QAE_CP_DEPTH(47)
  `QAE_CP_DEPTH(48)
  `QAE_CP_DEPTH(49)
  `QAE_CP_DEPTH(50)
  `QAE_CP_DEPTH(51)
  `QAE_CP_DEPTH(52)
  `QAE_CP_DEPTH(53)
  `QAE_CP_DEPTH(54)
  `QAE_CP_DEPTH(55)
  `QAE_CP_DEPTH(56)
  `QAE_CP_DEPTH(57)
  `QAE_CP_DEPTH(58)
  `QAE_CP_DEPTH(59)
  `QAE_CP_DEPTH(60)
  `QAE_CP_DEPTH(61)
  `QAE_CP_DEPTH(62)
  `QAE_CP_DEPTH(63)
  `QAE_CP_DEPTH(64)

  `QAE_CP_RICE(0)
  `QAE_CP_RICE(1)
  `QAE_CP_RICE(2)
  `QAE_CP_RICE(3)
  `QAE_CP_RICE(4)
  `QAE_CP_RICE(5)
  `QAE_CP_RICE(6)
  `QAE_CP_RICE(7)
  `QAE_CP_RICE(8)
  `QAE_CP_RICE(9)
  `QAE_CP_RICE(10)
  `QAE_CP_RICE(11)
  `QAE_CP_RICE(12)
  `QAE_CP_RICE(13)
  `QAE_CP_RICE(14)
  `QAE_CP_RICE(15)
  `QAE_CP_RICE(16)
  `QAE_CP_RICE(17)
  `QAE_CP_RICE(18)
  `QAE_CP_RICE(19)
  `QAE_CP_RICE(20)
  `QAE_CP_RICE(21)
  `QAE_CP_RICE(22)
  `QAE_CP_RICE(23)
  `QAE_CP_RICE(24)
  `QAE_CP_RICE(25)
  `QAE_CP_RICE(26)
  `QAE_CP_RICE(27)
  `QAE_CP_RICE(28)
  `QAE_CP_RICE(29)
  `QAE_CP_RICE(30)
  `QAE_CP_RICE(31)
  `QAE_CP_RICE(32)
  `QAE_CP_RICE(33)
  `QAE_CP_RICE(34)
  `QAE_CP_RICE(35)
  `QAE_CP_RICE(36)
  `QAE_CP_RICE(37)
  `QAE_CP_RICE(38)
  `QAE_CP_RICE(39)
  `QAE_CP_RICE(40)
  `QAE_CP_RICE(41)
  `QAE_CP_RICE(42)
  `QAE_CP_RICE(43)
  `QAE_CP_RICE(44)
  `QAE_CP_RICE(45)
  `QAE_CP_RICE(46)
  `QAE_CP_RICE(47)
  `QAE_CP_RICE(48)
  `QAE_CP_RICE(49)
  `QAE_CP_RICE(50)
  `QAE_CP_RICE(51)
  `QAE_CP_RICE(52)
  `QAE_CP_RICE(53)
  `QAE_CP_RICE(54)
  `QAE_CP_RICE(55)
  `QAE_CP_RICE(56)
  `QAE_CP_RICE(57)
  `QAE_CP_RICE(58)
  `QAE_CP_RICE(59)
  `QAE_CP_RICE(60)
  `QAE_CP_RICE(61)
  `QAE_CP_RICE(62)
  `QAE_CP_RICE(63)

  // Sort keys, top-K and run counts
  cp_sort_nulls_first: cover property (@(posedge clk) cover_sort_nulls_first);
  cp_sort_nulls_last: cover property (@(posedge clk) cover_sort_nulls_last);
  cp_sort_descending: cover property (@(posedge clk) cover_sort_desc);
  cp_topk_0: cover property (@(posedge clk) cover_cpl_seen && cover_sort_rows != 0 && cover_sort_topk == 0);
  cp_topk_1: cover property (@(posedge clk) cover_sort_rows > 1 && cover_sort_topk == 1);
  cp_topk_in_run: cover property (@(posedge clk) cover_sort_topk > 1 &&
      cover_sort_topk < cover_sort_run && cover_sort_rows > cover_sort_topk);
  cp_topk_across_runs: cover property (@(posedge clk) cover_sort_topk > cover_sort_run &&
      cover_sort_rows > cover_sort_topk);
  cp_sort_runs_64: cover property (@(posedge clk) cover_sort_rows != 0 && !cover_sort_preds &&
      cover_sort_runs == 64);
  cp_sort_runs_65: cover property (@(posedge clk) cover_sort_rows != 0 && !cover_sort_preds &&
      cover_sort_runs == 65);

  // Completion status codes
`define QAE_CP_ERR(name, code) \
  cp_err_``name: cover property (@(posedge clk) cover_cpl_seen && cover_cpl_status == code);
  `QAE_CP_ERR(opcode, ErrOpcode)
  `QAE_CP_ERR(key, ErrKey)
  `QAE_CP_ERR(notin, ErrNotIn)
  `QAE_CP_ERR(align, ErrAlign)
  `QAE_CP_ERR(region, ErrRegion)
  `QAE_CP_ERR(unsupported, ErrUnsupported)
  `QAE_CP_ERR(desc_fetch, ErrDescFetch)
  `QAE_CP_ERR(table_desc, ErrTableDesc)
  `QAE_CP_ERR(page_format, ErrPageFormat)
  `QAE_CP_ERR(read_resp, ErrReadResp)
  `QAE_CP_ERR(write_resp, ErrWriteResp)
  `QAE_CP_ERR(out_overflow, ErrOutOverflow)
  `QAE_CP_ERR(scratch_overflow, ErrScratchOverflow)
  `QAE_CP_ERR(aborted, ErrAborted)
  `QAE_CP_ERR(table_full, ErrTableFull)

  // Abort and reset in each phase of a job. An abort counts once the
  // completion of its queue reports ERR_ABORTED.
`define QAE_CP_PHASE(name, phase) \
  cp_abort_``name: cover property (@(posedge clk) cover_abort_now[phase]); \
  cp_reset_``name: cover property (@(posedge clk) cover_reset_seen && cover_reset_now[phase]);
  `QAE_CP_PHASE(tables, CoverPhaseTables)
  `QAE_CP_PHASE(build, CoverPhaseBuild)
  `QAE_CP_PHASE(probe, CoverPhaseProbe)
  `QAE_CP_PHASE(scan, CoverPhaseScan)
  `QAE_CP_PHASE(partition, CoverPhasePart)
  `QAE_CP_PHASE(reload, CoverPhaseReload)
  `QAE_CP_PHASE(rungen, CoverPhaseRungen)
  `QAE_CP_PHASE(merge, CoverPhaseMerge)
  `QAE_CP_PHASE(output, CoverPhaseOutput)

  // Registers right after reset, and every queue with work
  cp_reg_read_first_cycle: cover property (@(posedge clk) cover_read_first_done);
  cp_reg_write_first_cycle: cover property (@(posedge clk) cover_write_first_done);
  cp_queues_all_busy: cover property (@(posedge clk) cover_queues_busy);

  // Backpressure on the streams between units and on every bus channel
`define QAE_CP_STALL(name, valid, ready) \
  cp_stall_``name: cover property (@(posedge clk) rst_n && (valid) && !(ready));
  `QAE_CP_STALL(pagedec_row, u_dut.u_pagedec.row_valid_o, u_dut.u_pagedec.row_ready_i)
  `QAE_CP_STALL(filter_row, u_dut.u_filter.row_valid_o, u_dut.u_filter.row_ready_i)
  `QAE_CP_STALL(keynorm_key, u_dut.u_keynorm.key_valid_o, u_dut.u_keynorm.key_ready_i)
  `QAE_CP_STALL(bloom_key, u_dut.u_bloom.key_valid_o, u_dut.u_bloom.key_ready_i)
  `QAE_CP_STALL(route_hash, u_dut.u_route.hash_valid_o, u_dut.u_route.hash_ready_i)
  `QAE_CP_STALL(route_part, u_dut.u_route.part_valid_o, u_dut.u_route.part_ready_i)
  `QAE_CP_STALL(route_emit, u_dut.u_route.emit_valid_o, u_dut.u_route.emit_ready_i)
  `QAE_CP_STALL(reload_key, u_dut.u_spill.key_valid_o, u_dut.u_spill.key_ready_i)
  `QAE_CP_STALL(hash_res, u_dut.u_hash.res_valid_o, u_dut.u_hash.res_ready_i)
  `QAE_CP_STALL(chunk_res, u_dut.u_chunk.out_valid_o, u_dut.u_chunk.out_ready_i)
  `QAE_CP_STALL(emit_res, u_dut.u_emit.res_valid_o, u_dut.u_emit.res_ready_i)
  `QAE_CP_STALL(out_res, u_dut.u_out.res_valid_i, u_dut.u_out.res_ready_o)
  `QAE_CP_STALL(part_enc, u_dut.u_part.enc_valid_o, u_dut.u_part.enc_ready_i)
  `QAE_CP_STALL(spill_code, u_dut.u_spill.code_valid_o, u_dut.u_spill.code_ready_i)
  `QAE_CP_STALL(sort_key, u_dut.u_sort.key_valid_i, u_dut.u_sort.key_ready_o)
  `QAE_CP_STALL(sort_out, u_dut.u_sort.out_valid_o, u_dut.u_sort.out_ready_i)
  `QAE_CP_STALL(pagedec_rd_req, u_dut.u_pagedec.rd_req_valid_o, u_dut.u_pagedec.rd_req_ready_i)
  `QAE_CP_STALL(pagedec_rd_data, u_dut.u_pagedec.rd_data_valid_i, u_dut.u_pagedec.rd_data_ready_o)
  `QAE_CP_STALL(spill_rd_req, u_dut.u_spill.rd_req_valid_o, u_dut.u_spill.rd_req_ready_i)
  `QAE_CP_STALL(spill_rd_data, u_dut.u_spill.rd_data_valid_i, u_dut.u_spill.rd_data_ready_o)
  `QAE_CP_STALL(sort_rd_req, u_dut.u_sort.rd_req_valid_o, u_dut.u_sort.rd_req_ready_i)
  `QAE_CP_STALL(sort_rd_data, u_dut.u_sort.rd_data_valid_i, u_dut.u_sort.rd_data_ready_o)
  `QAE_CP_STALL(part_wr_req, u_dut.u_part.wr_req_valid_o, u_dut.u_part.wr_req_ready_i)
  `QAE_CP_STALL(part_wr_data, u_dut.u_part.wr_data_valid_o, u_dut.u_part.wr_data_ready_i)
  `QAE_CP_STALL(out_wr_req, u_dut.u_out.wr_req_valid_o, u_dut.u_out.wr_req_ready_i)
  `QAE_CP_STALL(out_wr_data, u_dut.u_out.wr_data_valid_o, u_dut.u_out.wr_data_ready_i)
  `QAE_CP_STALL(sort_wr_req, u_dut.u_sort.wr_req_valid_o, u_dut.u_sort.wr_req_ready_i)
  `QAE_CP_STALL(sort_wr_data, u_dut.u_sort.wr_data_valid_o, u_dut.u_sort.wr_data_ready_i)
  `QAE_CP_STALL(axi_ar, arvalid, arready)
  `QAE_CP_STALL(axi_r, rvalid, rready)
  `QAE_CP_STALL(axi_aw, awvalid, awready)
  `QAE_CP_STALL(axi_w, wvalid, wready)
  `QAE_CP_STALL(axi_b, bvalid, bready)
  `QAE_CP_STALL(axil_ar, u_axil.arvalid, u_axil.arready)
  `QAE_CP_STALL(axil_r, u_axil.rvalid, u_axil.rready)
  `QAE_CP_STALL(axil_aw, u_axil.awvalid, u_axil.awready)
  `QAE_CP_STALL(axil_w, u_axil.wvalid, u_axil.wready)
  `QAE_CP_STALL(axil_b, u_axil.bvalid, u_axil.bready)

`undef QAE_CP_JOIN
`undef QAE_CP_SEGMENTS
`undef QAE_CP_DEPTH
`undef QAE_CP_RICE
`undef QAE_CP_ERR
`undef QAE_CP_PHASE
`undef QAE_CP_STALL
