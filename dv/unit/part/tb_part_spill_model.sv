// Testbench model of the spill encoder and packer, used until the real
// encoder is built. It codes every block bit-packed at the depth of its OR,
// which is a legal coding but not the encoder's exact option choice.

// Model state is updated in a fixed order within one edge, and its settings
// start from their declared values
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb_part_spill_model
  import qae_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            flush_i,
    input  logic            in_valid_i,
    output logic            in_ready_o,
    input  spill_in_beat_t  in_i,
    output logic            out_valid_o,
    input  logic            out_ready_i,
    output spill_out_beat_t out_o,
    output logic            idle_o
);

  // Settings
  int unsigned in_stall_pct = 0;
  bit random_counts = 1'b0;
  int unsigned max_pending = 512;

  spill_rec_t group[$];
  int group_part = -1;
  logic [63:0] word_q[$];
  int part_q[$];
  bit last_q[$];
  longint unsigned groups_in = 0;
  longint unsigned records_in = 0;

  function automatic void fail(string msg);
    $display("TEST FAILED: spill model: %s", msg);
    $fatal(1);
  endfunction

  function automatic int unsigned depth_of(logic [63:0] value);
    int unsigned depth = 0;
    for (int i = 0; i < 64; i++) if (value[i]) depth = i + 1;
    return depth;
  endfunction

  function automatic logic [63:0] field_value(spill_rec_t rec, int field);
    case (field)
      0: return rec.key[127:64];
      1: return rec.key[63:0];
      2: return 64'(rec.row_id);
      default: return rec.payload;
    endcase
  endfunction

  // Group header: count - 1 in [3:0], then per field 14 bits of mode [1:0],
  // parameter [8:2] and block words [13:9]
  task automatic encode(int part);
    logic [63:0] header;
    logic [63:0] payload[$];
    int unsigned n = group.size();
    header = 64'(n - 1);
    for (int f = 0; f < 4; f++) begin
      logic [63:0] all_or = '0;
      int unsigned depth;
      int unsigned words;
      logic [1023:0] bits = '0;
      for (int i = 0; i < n; i++) all_or |= field_value(group[i], f);
      depth = depth_of(all_or);
      for (int i = 0; i < n; i++) begin
        logic [63:0] value = field_value(group[i], f);
        for (int b = 0; b < depth; b++) bits[i*depth+b] = value[b];
      end
      words = (n * depth + 63) / 64;
      for (int w = 0; w < words; w++) payload.push_back(bits[64*w+:64]);
      header[4+14*f+:14] = {5'(words), 7'(depth), 2'(BlkPacked)};
    end
    word_q.push_back(header);
    part_q.push_back(part);
    last_q.push_back(payload.size() == 0);
    foreach (payload[i]) begin
      word_q.push_back(payload[i]);
      part_q.push_back(part);
      last_q.push_back(i == payload.size() - 1);
    end
    groups_in++;
  endtask

  function automatic bit pct_hit(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group.delete();
      word_q.delete();
      part_q.delete();
      last_q.delete();
      group_part = -1;
      in_ready_o <= 1'b0;
      out_valid_o <= 1'b0;
      out_o <= '0;
      idle_o <= 1'b1;
    end else if (flush_i) begin
      group.delete();
      word_q.delete();
      part_q.delete();
      last_q.delete();
      group_part = -1;
      in_ready_o <= 1'b0;
      out_valid_o <= 1'b0;
      idle_o <= 1'b1;
    end else begin
      automatic bit out_busy = out_valid_o && !out_ready_i;
      automatic bit out_next = out_busy;

      // Input beats of a group
      if (in_valid_i && in_ready_o) begin
        automatic bit gap = 1'b0;
        if (group_part >= 0 && group_part != in_i.part) fail("partition changes inside a group");
        group_part = in_i.part;
        for (int l = 0; l < Lanes; l++) begin
          if (in_i.valid[l]) begin
            if (gap) fail("lanes not packed from lane 0");
            group.push_back(in_i.rec[l]);
            records_in++;
          end else begin
            gap = 1'b1;
          end
        end
        if (!in_i.last && in_i.valid != '1) fail("partial beat without last");
        if (group.size() > SpillGroup) fail("group longer than 16 records");
        if (in_i.last) begin
          if (group.size() == 0) fail("empty group");
          encode(group_part);
          group.delete();
          group_part = -1;
        end
      end
      in_ready_o <= !pct_hit(in_stall_pct) && word_q.size() < max_pending;

      // Output beats of one group each
      if (!out_busy) begin
        if (word_q.size() != 0) begin
          automatic int limit = random_counts ? $urandom_range(SpillWords, 1) : SpillWords;
          automatic spill_out_beat_t beat = '0;
          automatic int count = 0;
          beat.part = PartDigitW'(part_q[0]);
          while (count < limit && word_q.size() != 0 && !beat.last) begin
            beat.word[count] = word_q.pop_front();
            void'(part_q.pop_front());
            beat.last = last_q.pop_front();
            count++;
          end
          beat.count = SpillCountW'(count);
          out_o <= beat;
          out_valid_o <= 1'b1;
          out_next = 1'b1;
        end else begin
          out_valid_o <= 1'b0;
        end
      end
      idle_o <= group.size() == 0 && word_q.size() == 0 && !out_next;
    end
  end

endmodule
