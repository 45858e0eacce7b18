`include "qae_assert.svh"

// Blocked Bloom filter between qae_keynorm and its consumers. A key maps to
// one 64-bit word of one bank and sets or tests three bits of that word, so
// every row costs one access in one bank. Beats wait in a window of slots,
// kept in a RAM, while each bank serves its oldest request, and leave in
// order through a two-beat output queue once all their lanes are done. A set
// is a read and a write of its word, so a bank that has just read for a set
// is not granted in the next cycle, which is when it writes back.
module qae_bloom
  import qae_pkg::*;
#(
    parameter int unsigned Slots = 8
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,
    input  logic       clear_i,
    output logic       ready_o,
    input  bloom_cfg_t cfg_i,
    input  logic       key_valid_i,
    output logic       key_ready_o,
    input  key_beat_t  key_i,
    output logic       key_valid_o,
    input  logic       key_ready_i,
    output key_beat_t  key_o
);

  localparam int unsigned Banks = 16;
  localparam int unsigned Hashes = 3;
  localparam int unsigned WordW = 64;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned BitW = $clog2(WordW);
  localparam int unsigned Rows = BloomBits / (Banks * WordW);
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Requests = Slots * Lanes;

  typedef struct packed {
    logic [BankW-1:0] bank;
    logic [RowW-1:0]  row;
    logic [WordW-1:0] mask;
  } probe_t;

  typedef struct packed {
    logic             valid;
    logic             set;
    logic [RowW-1:0]  row;
    logic [WordW-1:0] mask;
    logic [SlotW-1:0] slot;
    logic [LaneW-1:0] lane;
  } access_t;

  if (Slots < 2 || 2 ** SlotW != Slots) begin : g_bad_slots
    $error("qae_bloom needs a power of two of at least two slots");
  end

  // All three bits come from the one CRC. We take the word from the top
  // bits of hash and the three bit positions from three disjoint 6-bit
  // fields at its bottom.
  function automatic probe_t probe_of(logic [31:0] hash);
    probe_t probe;
    probe.bank = hash[32-RowW-BankW+:BankW];
    probe.row  = hash[32-RowW+:RowW];
    probe.mask = '0;
    for (int unsigned i = 0; i < Hashes; i++) probe.mask[hash[BitW*i+:BitW]] = 1'b1;
    return probe;
  endfunction

  // ---------------------------------------------------------------------------
  // Clear, one row of every bank per cycle
  // ---------------------------------------------------------------------------

  logic            alive_q;
  logic            clearing_q;
  logic [RowW-1:0] clear_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q     <= 1'b0;
      clearing_q  <= 1'b0;
      clear_row_q <= '0;
    end else begin
      alive_q <= 1'b1;
      if (clear_i) begin
        clearing_q  <= 1'b1;
        clear_row_q <= '0;
      end else if (clearing_q) begin
        clear_row_q <= clear_row_q + 1'b1;
        if (clear_row_q == RowW'(Rows - 1)) clearing_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window of beats
  // ---------------------------------------------------------------------------

  logic      [ Slots-1:0]            slot_valid_q;
  logic      [ Slots-1:0][Lanes-1:0] pending_q;
  logic      [ Slots-1:0][Lanes-1:0] done_q;
  logic      [ Slots-1:0][Lanes-1:0] miss_q;
  probe_t    [ Slots-1:0][Lanes-1:0] probe_q;
  logic      [ Slots-1:0]            set_q;
  logic      [ SlotW-1:0]            head_q;
  logic      [ SlotW-1:0]            tail_q;
  logic      [CountW-1:0]            count_q;

  logic                              enter;
  logic                              retire;
  logic                              out_free;
  logic      [ Lanes-1:0]            asks;

  // Beat RAM read and the output queue
  logic                              read_q;
  logic      [ Lanes-1:0]            read_miss_q;
  key_beat_t                         read_beat;
  key_beat_t                         read_out;
  logic      [       1:0]            queue_count;
  logic                              queue_pop;
  logic                              queue_valid;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      asks[l] = (cfg_i.set || cfg_i.test) && key_i.valid[l] && !key_i.rec[l].key_null;
    end
  end

  assign key_ready_o = alive_q && !clearing_q && !clear_i && (count_q != CountW'(Slots) || flush_i);
  assign enter = key_valid_i && key_ready_o && !flush_i;
  // A beat read from the RAM lands in the queue a cycle later, so the read
  // counts against the queue's two places until then.
  assign queue_pop = key_valid_o && key_ready_i;
  assign out_free = (2'(queue_count) + 2'(read_q) - 2'(queue_pop)) < 2'd2;
  assign retire = slot_valid_q[head_q] && (done_q[head_q] == '1) && out_free;

  // ---------------------------------------------------------------------------
  // Bank arbitration, oldest request first
  // ---------------------------------------------------------------------------

  access_t [Banks-1:0] access_q;
  access_t [Banks-1:0] answer_q;
  access_t [Banks-1:0] grant;
  logic [Slots-1:0] young;

  // Slots from the head on are older than the slots before it
  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      young[s] = SlotW'(s) < head_q;
    end
  end

  always_comb begin
    logic [1:0][Requests-1:0] request;
    logic found;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        for (int unsigned l = 0; l < Lanes; l++) begin
          request[0][s*Lanes+l] = slot_valid_q[s] && pending_q[s][l] && !young[s]
              && (probe_q[s][l].bank == BankW'(b));
          request[1][s*Lanes+l] = slot_valid_q[s] && pending_q[s][l] && young[s]
              && (probe_q[s][l].bank == BankW'(b));
        end
      end
      grant[b] = '0;
      found = 1'b0;
      for (int unsigned age = 0; age < 2; age++) begin
        for (int unsigned r = 0; r < Requests; r++) begin
          if (!found && request[age][r]) begin
            found = 1'b1;
            grant[b].valid = 1'b1;
            grant[b].slot = SlotW'(r / Lanes);
            grant[b].lane = LaneW'(r % Lanes);
          end
        end
      end
      grant[b].set  = set_q[grant[b].slot];
      grant[b].row  = probe_q[grant[b].slot][grant[b].lane].row;
      grant[b].mask = probe_q[grant[b].slot][grant[b].lane].mask;
      // The bank writes back a set in the next cycle
      if (access_q[b].valid && access_q[b].set) grant[b].valid = 1'b0;
      if (clearing_q) grant[b].valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic [Banks-1:0]            ram_req;
  logic [Banks-1:0]            ram_we;
  logic [Banks-1:0][ RowW-1:0] ram_addr;
  logic [Banks-1:0][WordW-1:0] ram_wdata;
  logic [Banks-1:0][WordW-1:0] ram_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    always_comb begin
      ram_req[b]   = 1'b0;
      ram_we[b]    = 1'b0;
      ram_addr[b]  = access_q[b].row;
      ram_wdata[b] = '0;
      if (clearing_q) begin
        ram_req[b]  = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = clear_row_q;
      end else if (answer_q[b].valid && answer_q[b].set) begin
        ram_req[b]   = 1'b1;
        ram_we[b]    = 1'b1;
        ram_addr[b]  = answer_q[b].row;
        ram_wdata[b] = ram_rdata[b] | answer_q[b].mask;
      end else if (access_q[b].valid) begin
        ram_req[b] = 1'b1;
      end
    end

    `QAE_ASSERT(BloomAnswerLive,
                answer_q[b].valid |->
        (slot_valid_q[answer_q[b].slot] && !done_q[answer_q[b].slot][answer_q[b].lane]))
    `QAE_ASSERT(BloomWriteBackAlone, (answer_q[b].valid && answer_q[b].set) |-> !access_q[b].valid)

    qae_ram_1p #(
        .Width(WordW),
        .Depth(Rows)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(ram_wdata[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
      answer_q <= '0;
    end else if (flush_i) begin
      access_q <= '0;
      answer_q <= '0;
    end else begin
      access_q <= grant;
      answer_q <= access_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      pending_q    <= '0;
      done_q       <= '0;
      miss_q       <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      read_q       <= 1'b0;
      read_miss_q  <= '0;
    end else if (flush_i) begin
      slot_valid_q <= '0;
      pending_q    <= '0;
      done_q       <= '0;
      miss_q       <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      read_q       <= 1'b0;
      read_miss_q  <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (grant[b].valid) pending_q[grant[b].slot][grant[b].lane] <= 1'b0;
        if (answer_q[b].valid) begin
          done_q[answer_q[b].slot][answer_q[b].lane] <= 1'b1;
          miss_q[answer_q[b].slot][answer_q[b].lane] <= !answer_q[b].set
              && ((ram_rdata[b] & answer_q[b].mask) != answer_q[b].mask);
        end
      end
      if (retire) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (enter) begin
        slot_valid_q[tail_q] <= 1'b1;
        pending_q[tail_q] <= asks;
        done_q[tail_q] <= ~asks;
        miss_q[tail_q] <= '0;
        tail_q <= tail_q + 1'b1;
      end
      count_q <= count_q + CountW'(enter) - CountW'(retire);
      read_q  <= retire;
      if (retire) read_miss_q <= miss_q[head_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (enter) begin
      set_q[tail_q] <= cfg_i.set;
      for (int unsigned l = 0; l < Lanes; l++) probe_q[tail_q][l] <= probe_of(key_i.rec[l].hash);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat RAM and output queue
  // ---------------------------------------------------------------------------

  // A slot is read only while valid and written only while free, so the two
  // ports never meet on one address.
  qae_ram_1r1w #(
      .Width($bits(key_beat_t)),
      .Depth(Slots)
  ) u_beats (
      .clk_i  (clk_i),
      .re_i   (retire),
      .raddr_i(head_q),
      .rdata_o(read_beat),
      .we_i   (enter),
      .waddr_i(tail_q),
      .wdata_i(key_i)
  );

  always_comb begin
    read_out = read_beat;
    for (int unsigned l = 0; l < Lanes; l++) read_out.rec[l].bloom_miss = read_miss_q[l];
  end

  qae_fifo #(
      .T    (key_beat_t),
      .Depth(2)
  ) u_out_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_q),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (read_out),
      .out_valid_o(queue_valid),
      .out_ready_i(key_ready_i),
      .out_data_o (key_o),
      .count_o    (queue_count)
  );

  assign key_valid_o = queue_valid && !flush_i;
  assign ready_o = !clearing_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic key_stall;
  assign key_stall = key_valid_o && !key_ready_i;

  `QAE_ASSERT_KNOWN(BloomReadyKnown, {key_ready_o, key_valid_o, ready_o})
  `QAE_ASSERT(BloomOutHeld, key_stall |=> (flush_i || (key_valid_o && $stable(key_o))))
  `QAE_ASSERT(BloomCountBound, count_q <= CountW'(Slots))
  `QAE_ASSERT(BloomQueueRoom, read_q |-> (queue_count < 2'd2 || queue_pop))
  `QAE_ASSERT(BloomPortsApart, (retire && enter) |-> (head_q != tail_q))
  `QAE_ASSERT(BloomNoEntryInClear, clearing_q |-> !enter && (count_q == '0))
  `QAE_ASSERT(BloomModesApart, !(cfg_i.set && cfg_i.test))
  `QAE_COVER(BloomConflict, grant[0].valid && pending_q != '0 && count_q > 1)
  `QAE_COVER(BloomWindowFull, count_q == CountW'(Slots))

endmodule
