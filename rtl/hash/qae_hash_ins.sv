`include "qae_assert.svh"

// Insert path of the hash table
//
// Build rows take sequence numbers in arrival order and sit in a window of
// InsWindow slots until they commit. On entry each row's hash is compared
// with the rows ahead of it in the window, and the youngest older row of the
// same hash is confirmed on the full key one stage later. A row with a
// confirmed older row of its key takes that row's outcome and never reads
// the table. Any other row walks its bucket once every row more than a
// window ahead of it has been written, or, when its hash met another key,
// once every older row has been written. Rows then commit two per cycle in
// order, and the first row that finds the table full squashes itself and
// everything after it.
module qae_hash_ins
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    input  logic                                      clear_i,
    input  logic                                      start_i,
    input  logic                                      active_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the capacity and the null-row flag matter to the insert path
    input  hash_cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      key_valid_i,
    output logic                                      key_ready_o,
    input  key_beat_t                                 key_i,
    input  logic       [WalkLanes-1:0]                lane_ready_i,
    output logic       [          1:0]                walk_valid_o,
    output walk_new_t  [          1:0]                walk_o,
    input  logic       [WalkLanes-1:0]                wres_valid_i,
    input  logic       [WalkLanes-1:0][ InsSlotW-1:0] wres_slot_i,
    input  ins_walk_t  [WalkLanes-1:0]                wres_walk_i,
    input  key_body_t  [WalkLanes-1:0]                wres_body_i,
    input  older_t     [WalkLanes-1:0]                wres_older_i,
    input  logic       [WalkLanes-1:0]                wres_key_i,
    input  logic       [WalkLanes-1:0]                wres_final_i,
    input  logic                                      res_space_i,
    output logic                                      res_valid_o,
    output res_beat_t                                 res_o,
    output logic       [HashBanks-1:0]                ent_we_o,
    output logic       [HashBanks-1:0][ BankRowW-1:0] ent_row_o,
    output logic       [HashBanks-1:0][EntryBits-1:0] ent_data_o,
    output logic       [HashBanks-1:0]                side_we_o,
    output logic       [HashBanks-1:0][ BankRowW-1:0] side_row_o,
    output side_t      [HashBanks-1:0]                side_data_o,
    output logic       [HashBanks-1:0]                dir_we_o,
    output logic       [HashBanks-1:0][  DirRowW-1:0] dir_row_o,
    output dir_entry_t [HashBanks-1:0]                dir_data_o,
    output logic       [          1:0]                mark_o,
    output logic       [          1:0][  DirRowW-1:0] mark_row_o,
    output logic                                      input_done_o,
    output logic                                      idle_o,
    output logic                                      full_o,
    output row_id_t                                   full_row_o,
    output logic       [         31:0]                build_rows_o,
    output logic                                      build_null_o
);

  typedef ins_slot_t slot_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The slot is the low part of the sequence number
  function automatic slot_t slot_of(ins_seq_t seq);
    return seq[InsSlotW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Window storage
  // ---------------------------------------------------------------------------

  // Only the hashes stay in flops, because both new rows compare against all
  // 64 of them in every cycle. The bucket is the low part of the hash.
  sig_t     [InsWindow-1:0] hist_sig_q;
  logic     [InsWindow-1:0] hist_valid_q;

  logic     [InsWindow-1:0] kp_valid_q;
  slot_t    [InsWindow-1:0] kp_slot_q;
  logic     [InsWindow-1:0] bp_valid_q;
  slot_t    [InsWindow-1:0] bp_slot_q;
  logic     [InsWindow-1:0] need_walk_q;
  logic     [InsWindow-1:0] late_q;
  logic     [InsWindow-1:0] walk_done_q;

  ins_seq_t                 in_seq_q;  // next sequence number to hand out
  ins_seq_t                 ent_seq_q;  // rows past the window compare
  ins_seq_t                 walk_seq_q;  // next row to send on a walk
  ins_seq_t                 res_seq_q;  // next row to commit
  ins_seq_t                 performed;
  logic                     full;

  logic                     eos_q;
  logic                     half_q;

  // ---------------------------------------------------------------------------
  // Input, two rows per cycle
  // ---------------------------------------------------------------------------

  logic     [          1:0] take_valid;
  key_rec_t [          1:0] take_rec;
  logic                     more_rows;
  logic     [          2:0] take_count;
  logic                     room;
  logic                     dropping;
  logic                     beat_done;
  logic                     enter;

  assign dropping = full;

  always_comb begin
    take_valid = half_q ? key_i.valid[3:2] : key_i.valid[1:0];
    take_rec[0] = half_q ? key_i.rec[2] : key_i.rec[0];
    take_rec[1] = half_q ? key_i.rec[3] : key_i.rec[1];
    more_rows = !half_q && key_i.valid[2];
    take_count = 3'(take_valid[0]) + 3'(take_valid[1]);
    room = (32'(ins_seq_t'(in_seq_q - res_seq_q)) + 32'(take_count)) <= InsWindow;
  end

  assign beat_done = key_valid_i && active_i && !eos_q && (dropping || room) && !more_rows;
  assign key_ready_o = beat_done;
  assign enter = key_valid_i && active_i && !eos_q && !dropping && room;

  // ---------------------------------------------------------------------------
  // Window compare
  // ---------------------------------------------------------------------------

  logic     [1:0]                i1_valid_q;
  key_rec_t [1:0]                i1_rec_q;
  ins_seq_t                      i1_seq_q;

  logic     [1:0]                i2_valid_q;
  logic     [1:0]                i2_null_q;
  ins_seq_t                      i2_seq_q;
  logic     [1:0][     KeyW-1:0] i2_key_q;
  logic     [1:0][InsWindow-1:0] i2_sig_hit_q;
  logic     [1:0][InsWindow-1:0] i2_bucket_hit_q;
  logic                          i2_partner_key_q;
  logic                          i2_partner_bucket_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i1_valid_q <= '0;
      i2_valid_q <= '0;
      half_q     <= 1'b0;
    end else if (flush_i || clear_i || start_i) begin
      i1_valid_q <= '0;
      i2_valid_q <= '0;
      half_q     <= 1'b0;
    end else begin
      i1_valid_q <= enter ? take_valid : 2'b00;
      i2_valid_q <= i1_valid_q;
      if (key_valid_i && active_i && !eos_q && (dropping || room)) half_q <= more_rows;
    end
  end

  always_ff @(posedge clk_i) begin
    i1_rec_q <= take_rec;
    i1_seq_q <= in_seq_q;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < 2; i++) begin
      for (int unsigned j = 0; j < InsWindow; j++) begin
        logic outside;
        logic bucket_same;
        logic upper_same;
        // The slot of the row itself holds the row a window older
        outside = (slot_t'(j) == slot_of(i1_seq_q + ins_seq_t'(i))) ||
            (i == 1 && slot_t'(j) == slot_of(i1_seq_q));
        bucket_same = hist_sig_q[j][DirIdxW-1:0] == i1_rec_q[i].hash[DirIdxW-1:0];
        upper_same = hist_sig_q[j][SigW-1:DirIdxW] == i1_rec_q[i].hash[SigW-1:DirIdxW];
        i2_bucket_hit_q[i][j] <= hist_valid_q[j] && !outside && bucket_same;
        i2_sig_hit_q[i][j] <= hist_valid_q[j] && !outside && bucket_same && upper_same;
      end
      i2_null_q[i] <= i1_rec_q[i].key_null;
      i2_key_q[i]  <= i1_rec_q[i].key;
    end
    i2_partner_key_q <= !i1_rec_q[0].key_null && (i1_rec_q[0].key == i1_rec_q[1].key);
    i2_partner_bucket_q <= !i1_rec_q[0].key_null
                        && (i1_rec_q[0].hash[DirIdxW-1:0] == i1_rec_q[1].hash[DirIdxW-1:0]);
    i2_seq_q <= i1_seq_q;
  end

  // History of hashes by slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
    end else if (flush_i || clear_i || start_i) begin
      hist_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < 2; i++) begin
        if (i1_valid_q[i]) begin
          hist_valid_q[slot_of(i1_seq_q+ins_seq_t'(i))] <= !i1_rec_q[i].key_null;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < 2; i++) begin
      if (i1_valid_q[i]) hist_sig_q[slot_of(i1_seq_q+ins_seq_t'(i))] <= i1_rec_q[i].hash[SigW-1:0];
    end
  end

  // Youngest older hit of a row
  function automatic logic [InsSlotW:0] youngest(logic [InsWindow-1:0] hits, ins_seq_t seq);
    logic [InsSlotW:0] found;
    found = '0;
    for (int k = InsWindow - 1; k >= 1; k--) begin
      slot_t s;
      s = slot_of(seq - ins_seq_t'(k));
      if (hits[s]) found = {1'b1, s};
    end
    return found;
  endfunction

  logic [1:0][InsSlotW:0] i2_sig_pred;
  logic [1:0][InsSlotW:0] i2_bucket_pred;

  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      i2_sig_pred[i] = youngest(i2_sig_hit_q[i], i2_seq_q + ins_seq_t'(i));
      i2_bucket_pred[i] = youngest(i2_bucket_hit_q[i], i2_seq_q + ins_seq_t'(i));
    end
    if (i2_partner_bucket_q) i2_bucket_pred[1] = {1'b1, slot_of(i2_seq_q)};
    for (int unsigned i = 0; i < 2; i++) begin
      if (i2_null_q[i]) begin
        i2_sig_pred[i] = '0;
        i2_bucket_pred[i] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Key confirm
  // ---------------------------------------------------------------------------

  // The candidate of each row is read from that row's own copy of the window
  // keys. A row whose candidate slot has been rewritten by a younger row
  // cannot read it and is treated like a hash met by another key, so it
  // walks late, which is always correct.
  logic [1:0]               cand_read;
  logic [1:0]               cand_late;
  logic [1:0][InsSlotW-1:0] cand_slot;

  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      logic rewritten;
      cand_slot[i] = i2_sig_pred[i][InsSlotW-1:0];
      rewritten = 1'b0;
      // The slot after row 0 holds a committed row 63 older until row 1
      // overwrites it in the RAM
      if (i == 0 && i2_valid_q[1] && cand_slot[0] == slot_of(i2_seq_q + 1'b1)) rewritten = 1'b1;
      for (int unsigned k = 0; k < 2; k++) begin
        if (i1_valid_q[k] && slot_of(i1_seq_q + ins_seq_t'(k)) == cand_slot[i]) rewritten = 1'b1;
      end
      cand_read[i] = i2_sig_pred[i][InsSlotW] && !rewritten;
      cand_late[i] = i2_sig_pred[i][InsSlotW] && rewritten;
    end
    if (i2_partner_key_q) begin
      cand_read[1] = 1'b0;
      cand_late[1] = 1'b0;
    end
  end

  logic     [1:0]                         i3_valid_q;
  logic     [1:0]                         i3_null_q;
  ins_seq_t                               i3_seq_q;
  logic     [1:0][    KeyW-1:0]           i3_key_q;
  logic     [1:0]                         i3_read_q;
  logic     [1:0]                         i3_late_q;
  logic     [1:0]                         i3_parity_q;
  logic     [1:0][InsSlotW-1:0]           i3_cand_q;
  logic                                   i3_partner_q;
  logic     [1:0][  InsSlotW:0]           i3_bucket_pred_q;
  logic     [1:0][         1:0][KeyW-1:0] confirm_key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i3_valid_q <= '0;
    end else if (flush_i || clear_i || start_i) begin
      i3_valid_q <= '0;
    end else begin
      i3_valid_q <= i2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    i3_null_q <= i2_null_q;
    i3_seq_q <= i2_seq_q;
    i3_key_q <= i2_key_q;
    i3_read_q <= cand_read;
    i3_late_q <= cand_late;
    i3_cand_q <= cand_slot;
    i3_partner_q <= i2_partner_key_q && !i2_null_q[1];
    i3_bucket_pred_q <= i2_bucket_pred;
    for (int unsigned i = 0; i < 2; i++) i3_parity_q[i] <= cand_slot[i][0];
  end

  // Outcome of the compare: the older row of the same key, and rows that
  // must walk late
  logic [1:0][InsSlotW:0] i3_key_pred;
  logic [1:0]             i3_late;

  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      logic same;
      same = i3_read_q[i] && (confirm_key[i][i3_parity_q[i]] == i3_key_q[i]);
      i3_key_pred[i] = same ? {1'b1, i3_cand_q[i]} : '0;
      i3_late[i] = !i3_null_q[i] && (i3_late_q[i] || (i3_read_q[i] && !same));
    end
    if (i3_partner_q) begin
      i3_key_pred[1] = {1'b1, slot_of(i3_seq_q)};
      i3_late[1] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk dispatch in order, behind the write gate
  // ---------------------------------------------------------------------------

  logic [1:0] walk_step;
  logic [1:0] walk_send;

  // A walk needs a free context in the lane of its slot. A late walk also
  // waits until every older row has been written.
  always_comb begin
    logic go_on;
    go_on = !dropping;
    walk_step = '0;
    walk_send = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      ins_seq_t seq;
      logic present;
      logic gate;
      seq = walk_seq_q + ins_seq_t'(k);
      present = ins_seq_t'(seq - walk_seq_q) < ins_seq_t'(ent_seq_q - walk_seq_q);
      gate = late_q[slot_of(seq)] ?
          (seq == performed) : (32'(ins_seq_t'(seq - performed)) < InsWindow);
      if (go_on && present) begin
        if (!need_walk_q[slot_of(seq)]) begin
          walk_step[k] = 1'b1;
        end else if (gate && lane_ready_i[seq[LaneW-1:0]]) begin
          walk_step[k] = 1'b1;
          walk_send[k] = 1'b1;
        end else begin
          go_on = 1'b0;
        end
      end else begin
        go_on = 1'b0;
      end
    end
  end

  ins_seq_t walk_seq_d;

  always_comb begin
    walk_seq_d = walk_seq_q + ins_seq_t'(walk_step[0]) + ins_seq_t'(walk_step[1]);
    if (dropping) walk_seq_d = ent_seq_q;
    if (flush_i || clear_i || start_i) walk_seq_d = '0;
  end

  // ---------------------------------------------------------------------------
  // Window key RAMs
  // ---------------------------------------------------------------------------

  // Three copies of the same RAM pair, one per read port. The walk copy is
  // read one cycle ahead at the two slots the dispatch offers next, which
  // always have different parities. Each row has its own confirm copy, read
  // at its candidate.
  typedef struct packed {
    logic [KeyW-1:0] key;
    bucket_t         bucket;
  } win_key_t;

  localparam int unsigned KeyRows = InsWindow / 2;
  localparam int unsigned KeyRowW = $clog2(KeyRows);

  logic     [1:0]                           key_we;
  logic     [1:0][KeyRowW-1:0]              key_waddr;
  win_key_t [1:0]                           key_wdata;
  logic     [1:0][KeyRowW-1:0]              walk_raddr;
  logic     [1:0][        1:0][KeyRowW-1:0] confirm_raddr;
  win_key_t [1:0]                           walk_rdata;
  logic                                     walk_parity_q;

  always_comb begin
    key_we = '0;
    key_waddr = '0;
    key_wdata = '0;
    walk_raddr = '0;
    confirm_raddr = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      slot_t s;
      slot_t w;
      s = slot_of(i1_seq_q + ins_seq_t'(i));
      if (i1_valid_q[i]) begin
        key_we[s[0]] = 1'b1;
        key_waddr[s[0]] = s[InsSlotW-1:1];
        key_wdata[s[0]] = '{key: i1_rec_q[i].key, bucket: i1_rec_q[i].hash[DirIdxW-1:0]};
      end
      w = slot_of(walk_seq_d + ins_seq_t'(i));
      walk_raddr[w[0]] = w[InsSlotW-1:1];
    end
    for (int unsigned i = 0; i < 2; i++) begin
      confirm_raddr[i][cand_slot[i][0]] = cand_slot[i][InsSlotW-1:1];
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_key_ram
    logic [$bits(win_key_t)-1:0] walk_word;

    qae_ram_1r1w #(
        .Width($bits(win_key_t)),
        .Depth(KeyRows)
    ) u_walk_ram (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(walk_raddr[p]),
        .rdata_o(walk_word),
        .we_i   (key_we[p]),
        .waddr_i(key_waddr[p]),
        .wdata_i(key_wdata[p])
    );

    for (genvar i = 0; i < 2; i++) begin : g_confirm
      logic     [$bits(win_key_t)-1:0] confirm_word;
      /* verilator lint_off UNUSEDSIGNAL */
      // A confirm copy holds the same words as the walk copy, bucket included
      win_key_t                        confirm_entry;
      /* verilator lint_on UNUSEDSIGNAL */

      qae_ram_1r1w #(
          .Width($bits(win_key_t)),
          .Depth(KeyRows)
      ) u_confirm_ram (
          .clk_i  (clk_i),
          .re_i   (1'b1),
          .raddr_i(confirm_raddr[i][p]),
          .rdata_o(confirm_word),
          .we_i   (key_we[p]),
          .waddr_i(key_waddr[p]),
          .wdata_i(key_wdata[p])
      );

      assign confirm_entry     = win_key_t'(confirm_word);
      assign confirm_key[i][p] = confirm_entry.key;
    end

    assign walk_rdata[p] = win_key_t'(walk_word);
  end

  always_ff @(posedge clk_i) begin
    walk_parity_q <= walk_seq_d[0];
  end

  always_comb begin
    walk_valid_o = '0;
    walk_o = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      logic  idx;
      slot_t s;
      logic  parity;
      idx = (k == 1) && walk_send[0];
      s = slot_of(walk_seq_q + ins_seq_t'(k));
      parity = walk_parity_q ^ 1'(k);
      if (walk_send[k]) begin
        walk_valid_o[idx] = 1'b1;
        walk_o[idx].kind = WalkInsert;
        walk_o[idx].slot = SlotW'(s);
        walk_o[idx].key = walk_rdata[parity].key;
        walk_o[idx].bucket = walk_rdata[parity].bucket;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  logic       [1:0] res_ready;
  logic             take_ready;
  logic             pair_ok;
  ins_link_t  [1:0] res_link;
  ins_row_t   [1:0] res_row;
  ins_found_t [1:0] res_found;
  logic       [1:0] resolve;
  slot_t      [1:0] res_slot;
  logic             commit_empty;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      ins_seq_t seq;
      seq = res_seq_q + ins_seq_t'(k);
      res_slot[k] = slot_of(seq);
      if (dropping) begin
        res_ready[k] = ins_seq_t'(seq - res_seq_q) < ins_seq_t'(ent_seq_q - res_seq_q);
      end else begin
        res_ready[k] = (ins_seq_t'(seq - res_seq_q) < ins_seq_t'(walk_seq_q - res_seq_q))
                     && walk_done_q[res_slot[k]];
      end
    end
    resolve[0] = take_ready && res_ready[0];
    resolve[1] = resolve[0] && res_ready[1] && (pair_ok || dropping);
  end

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      res_link[k] = '{
          kp_valid: kp_valid_q[res_slot[k]],
          kp_slot: kp_slot_q[res_slot[k]],
          bp_valid: bp_valid_q[res_slot[k]],
          bp_slot: bp_slot_q[res_slot[k]]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Window RAMs, read for the two rows the commit takes next
  // ---------------------------------------------------------------------------

  // Rows enter two at a time in consecutive slots, so a RAM per slot parity
  // takes both writes, and the two rows read at the take are split the same
  // way.
  localparam int unsigned RowRows = InsWindow / 2;
  localparam int unsigned FoundRows = InsWindow / WalkLanes;

  logic     [1:0]                      row_we;
  logic     [1:0][$clog2(RowRows)-1:0] row_waddr;
  ins_row_t [1:0]                      row_wdata;
  logic     [1:0][$clog2(RowRows)-1:0] row_raddr;
  ins_row_t [1:0]                      row_rdata;
  logic                                row_parity_q;
  slot_t    [1:0]                      read_slot_q;

  always_comb begin
    row_we = '0;
    row_waddr = '0;
    row_wdata = '0;
    row_raddr = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      slot_t s;
      s = slot_of(i1_seq_q + ins_seq_t'(i));
      if (i1_valid_q[i]) begin
        row_we[s[0]] = 1'b1;
        row_waddr[s[0]] = s[InsSlotW-1:1];
        row_wdata[s[0]] = '{
            key: i1_rec_q[i].key,
            bucket: i1_rec_q[i].hash[DirIdxW-1:0],
            is_null: i1_rec_q[i].key_null,
            row: i1_rec_q[i].row_id,
            payload: i1_rec_q[i].payload
        };
      end
      row_raddr[res_slot[i][0]] = res_slot[i][InsSlotW-1:1];
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_row_ram
    logic [$bits(ins_row_t)-1:0] rdata;

    qae_ram_1r1w #(
        .Width($bits(ins_row_t)),
        .Depth(RowRows)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(row_raddr[p]),
        .rdata_o(rdata),
        .we_i   (row_we[p]),
        .waddr_i(row_waddr[p]),
        .wdata_i(row_wdata[p])
    );

    assign row_rdata[p] = ins_row_t'(rdata);
  end

  always_ff @(posedge clk_i) begin
    row_parity_q <= res_slot[0][0];
    read_slot_q  <= res_slot;
  end

  assign res_row[0] = row_rdata[row_parity_q];
  assign res_row[1] = row_rdata[!row_parity_q];

  // Walk results, one RAM pair per lane since slot j only hears from lane
  // j mod 8. The key report and the link report of a walk can come in
  // different cycles, so they are kept apart.
  typedef struct packed {
    ins_walk_t walk;
    key_body_t body;
  } found_key_t;

  found_key_t [WalkLanes-1:0] found_key;
  older_t     [WalkLanes-1:0] found_older;

  for (genvar l = 0; l < WalkLanes; l++) begin : g_found_ram
    logic [$clog2(FoundRows)-1:0] raddr;
    logic [$bits(found_key_t)-1:0] key_rdata;
    logic [$bits(older_t)-1:0] older_rdata;

    always_comb begin
      raddr = '0;
      for (int unsigned k = 0; k < 2; k++) begin
        if (res_slot[k][LaneW-1:0] == LaneW'(l)) raddr = res_slot[k][InsSlotW-1:LaneW];
      end
    end

    qae_ram_1r1w #(
        .Width($bits(found_key_t)),
        .Depth(FoundRows)
    ) u_key_ram (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(raddr),
        .rdata_o(key_rdata),
        .we_i   (wres_valid_i[l] && wres_key_i[l]),
        .waddr_i(wres_slot_i[l][InsSlotW-1:LaneW]),
        .wdata_i({wres_walk_i[l], wres_body_i[l]})
    );

    qae_ram_1r1w #(
        .Width($bits(older_t)),
        .Depth(FoundRows)
    ) u_older_ram (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(raddr),
        .rdata_o(older_rdata),
        .we_i   (wres_valid_i[l] && wres_final_i[l]),
        .waddr_i(wres_slot_i[l][InsSlotW-1:LaneW]),
        .wdata_i(wres_older_i[l])
    );

    assign found_key[l]   = found_key_t'(key_rdata);
    assign found_older[l] = older_t'(older_rdata);
  end

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      res_found[k].walk  = found_key[read_slot_q[k][LaneW-1:0]].walk;
      res_found[k].body  = found_key[read_slot_q[k][LaneW-1:0]].body;
      res_found[k].older = found_older[read_slot_q[k][LaneW-1:0]];
    end
  end

  qae_hash_commit u_commit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .clear_i     (clear_i),
      .start_i     (start_i),
      .cfg_i       (cfg_i),
      .take_i      (resolve),
      .take_ready_o(take_ready),
      .pair_ok_o   (pair_ok),
      .slot_i      (res_slot),
      .seq_i       (res_seq_q),
      .link_i      (res_link),
      .row_i       (res_row),
      .found_i     (res_found),
      .res_space_i (res_space_i),
      .empty_o     (commit_empty),
      .performed_o (performed),
      .res_valid_o (res_valid_o),
      .res_o       (res_o),
      .ent_we_o    (ent_we_o),
      .ent_row_o   (ent_row_o),
      .ent_data_o  (ent_data_o),
      .side_we_o   (side_we_o),
      .side_row_o  (side_row_o),
      .side_data_o (side_data_o),
      .dir_we_o    (dir_we_o),
      .dir_row_o   (dir_row_o),
      .dir_data_o  (dir_data_o),
      .mark_o      (mark_o),
      .mark_row_o  (mark_row_o),
      .full_o      (full),
      .full_row_o  (full_row_o),
      .build_rows_o(build_rows_o),
      .build_null_o(build_null_o)
  );

  assign full_o = full;

  // ---------------------------------------------------------------------------
  // Window state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q    <= '0;
      ent_seq_q   <= '0;
      walk_seq_q  <= '0;
      res_seq_q   <= '0;
      walk_done_q <= '0;
      need_walk_q <= '0;
      late_q      <= '0;
      eos_q       <= 1'b0;
    end else if (flush_i || clear_i || start_i) begin
      in_seq_q    <= '0;
      ent_seq_q   <= '0;
      walk_seq_q  <= '0;
      res_seq_q   <= '0;
      walk_done_q <= '0;
      need_walk_q <= '0;
      late_q      <= '0;
      eos_q       <= 1'b0;
    end else begin
      if (enter) in_seq_q <= in_seq_q + ins_seq_t'(take_count);
      if (beat_done && key_i.eos) eos_q <= 1'b1;

      for (int unsigned i = 0; i < 2; i++) begin
        if (i3_valid_q[i]) begin
          slot_t s;
          s = slot_of(i3_seq_q + ins_seq_t'(i));
          need_walk_q[s] <= !i3_null_q[i] && !i3_key_pred[i][InsSlotW];
          late_q[s] <= i3_late[i];
          walk_done_q[s] <= i3_null_q[i] || i3_key_pred[i][InsSlotW];
        end
      end
      ent_seq_q  <= ent_seq_q + ins_seq_t'(i3_valid_q[0]) + ins_seq_t'(i3_valid_q[1]);

      walk_seq_q <= walk_seq_d;

      for (int unsigned j = 0; j < InsWindow; j++) begin
        logic [LaneW-1:0] l;
        l = LaneW'(j);
        if (wres_valid_i[l] && wres_final_i[l] && wres_slot_i[l] == slot_t'(j)) begin
          walk_done_q[j] <= 1'b1;
        end
      end

      res_seq_q <= res_seq_q + ins_seq_t'(resolve[0]) + ins_seq_t'(resolve[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < 2; i++) begin
      if (i3_valid_q[i]) begin
        slot_t s;
        s = slot_of(i3_seq_q + ins_seq_t'(i));
        kp_valid_q[s] <= i3_key_pred[i][InsSlotW];
        kp_slot_q[s]  <= i3_key_pred[i][InsSlotW-1:0];
        bp_valid_q[s] <= i3_bucket_pred_q[i][InsSlotW];
        bp_slot_q[s]  <= i3_bucket_pred_q[i][InsSlotW-1:0];
      end
    end

  end

  assign input_done_o = eos_q;
  assign idle_o = (i1_valid_q == '0) && (i2_valid_q == '0) && (i3_valid_q == '0)
                && (res_seq_q == in_seq_q) && commit_empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(WindowBound, 32'(ins_seq_t'(in_seq_q - res_seq_q)) <= InsWindow)
  `QAE_ASSERT(ResolveBehindWalks, 32'(ins_seq_t'(walk_seq_q - res_seq_q)) <= InsWindow)
  // Younger write sets may pass an older one held on a busy bank, so the
  // performed pointer can trail the commit by up to a window. Past the
  // boundary the squashed rows leave without writes and the pointer stops,
  // which is harmless because no walk starts after the boundary.
  `QAE_ASSERT(PerformedBehindCommit,
              !full |-> (32'(ins_seq_t'(res_seq_q - performed)) <= InsWindow))
  `QAE_ASSERT(WalkGate, (walk_send[0] |-> 32'(ins_seq_t'(walk_seq_q - performed)) < InsWindow))
  `QAE_ASSERT(NoWalkResultForIdleSlot, (wres_valid_i[0]) |-> need_walk_q[wres_slot_i[0]])
  `QAE_ASSERT(ResultSpace, res_valid_o |-> res_space_i)
  `QAE_ASSERT(TakeInOrder, resolve[1] |-> resolve[0])
  for (genvar l = 0; l < WalkLanes; l++) begin : g_lane_checks
    `QAE_ASSERT(ResultFromOwnLane, wres_valid_i[l] |-> (wres_slot_i[l][LaneW-1:0] == LaneW'(l)))
  end
  `QAE_ASSERT(LateWalkAfterOlderRows, (walk_send[0] && late_q[slot_of(walk_seq_q
                                      )]) |-> (walk_seq_q == performed))
  `QAE_COVER(KeyForward, resolve[0] && kp_valid_q[res_slot[0]])
  `QAE_COVER(HashMetOtherKey, i3_valid_q[0] && i3_read_q[0] && i3_late[0])
  `QAE_COVER(LateWalk, walk_send[0] && late_q[slot_of(walk_seq_q)])
  `QAE_COVER(FlushWhileLateWaits, flush_i && ((late_q & need_walk_q & ~walk_done_q) != '0))
  `QAE_COVER(PartnerForward,
             resolve[1] && kp_valid_q[res_slot[1]] && kp_slot_q[res_slot[1]] == res_slot[0])
  `QAE_COVER(GateStall, !dropping && ins_seq_t'(ent_seq_q - walk_seq_q) != '0 && walk_step == '0)

endmodule
