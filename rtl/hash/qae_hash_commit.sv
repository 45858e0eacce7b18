`include "qae_assert.svh"

// Commit of build rows
//
// Takes the next one or two rows of the insert window in order. Each row gets
// its key state from the youngest older row of its key, or from its walk, and
// its bucket head from the youngest older row of its bucket, or from its walk.
// The second row of a pair may take both from the first. The allocator then
// hands out entries, the first row that finds none squashes itself and every
// row after it, and the writes of the committed rows go out as a write set.
module qae_hash_commit
  import qae_pkg::*;
  import qae_hash_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    input  logic                                      clear_i,
    input  logic                                      start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the capacity and the null-row flag matter here
    input  hash_cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [          1:0]                resolve_i,
    input  ins_slot_t  [          1:0]                slot_i,
    input  ins_seq_t                                  seq_i,
    input  logic       [InsWindow-1:0][     KeyW-1:0] key_i,
    input  bucket_t    [InsWindow-1:0]                bucket_i,
    input  logic       [InsWindow-1:0]                null_i,
    input  row_id_t    [InsWindow-1:0]                row_i,
    input  logic       [InsWindow-1:0][ PayloadW-1:0] payload_i,
    input  logic       [InsWindow-1:0]                kp_valid_i,
    input  ins_slot_t  [InsWindow-1:0]                kp_slot_i,
    input  logic       [InsWindow-1:0]                bp_valid_i,
    input  ins_slot_t  [InsWindow-1:0]                bp_slot_i,
    input  ins_walk_t  [InsWindow-1:0]                walk_i,
    input  key_body_t  [InsWindow-1:0]                walk_body_i,
    output logic                                      ready_o,
    output logic                                      empty_o,
    output ins_seq_t                                  performed_o,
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
    output logic                                      full_o,
    output row_id_t                                   full_row_o,
    output logic       [         31:0]                build_rows_o,
    output logic                                      build_null_o
);

  typedef ins_slot_t slot_t;

  // Forwarded state of a key after an insert
  typedef struct packed {
    entry_idx_t kidx;
    logic       has_stripe;
    entry_idx_t stripe;
    logic [1:0] size_m1;
    logic [1:0] fill_m1;
    logic       head_valid;
    entry_idx_t head;
  } rec_t;

  rec_t      [InsWindow-1:0] rec_q;
  key_body_t [InsWindow-1:0] rec_body_q;
  logic                      full_q;
  row_id_t                   full_row_q;
  logic      [         31:0] build_rows_q;
  logic                      build_null_q;

  // What a row sees before it commits
  typedef struct packed {
    rec_t       state;
    key_body_t  body;
    logic       found;
    logic       head_valid;
    entry_idx_t head;
    logic       is_null;
    logic       new_key;
    logic       new_stripe;
    logic [2:0] need;
  } view_t;

  typedef struct packed {
    rec_t      state;
    key_body_t body;
  } outcome_t;

  function automatic view_t row_view(slot_t s, logic partner_valid, slot_t partner_slot,
                                     outcome_t partner);
    view_t     v;
    ins_walk_t walk;
    walk = walk_i[s];
    v.is_null = null_i[s];

    // Key state from an older row of the key or from the walk
    if (partner_valid && kp_valid_i[s] && kp_slot_i[s] == partner_slot) begin
      v.state = partner.state;
      v.body  = partner.body;
      v.found = 1'b1;
    end else if (kp_valid_i[s]) begin
      v.state = rec_q[kp_slot_i[s]];
      v.body  = rec_body_q[kp_slot_i[s]];
      v.found = 1'b1;
    end else begin
      v.state.kidx       = walk.kidx;
      v.state.has_stripe = walk.stripe != walk.kidx;
      v.state.stripe     = walk.stripe;
      v.state.size_m1    = walk.side.size_m1;
      v.state.fill_m1    = walk.side.fill_m1;
      v.state.head_valid = walk.head_valid;
      v.state.head       = walk.head;
      v.body             = walk_body_i[s];
      v.found            = walk.found;
    end

    // Bucket head from an older row of the bucket or from the walk
    if (partner_valid && bp_valid_i[s] && bp_slot_i[s] == partner_slot) begin
      v.head_valid = partner.state.head_valid;
      v.head       = partner.state.head;
    end else if (bp_valid_i[s]) begin
      v.head_valid = rec_q[bp_slot_i[s]].head_valid;
      v.head       = rec_q[bp_slot_i[s]].head;
    end else begin
      v.head_valid = walk.head_valid;
      v.head       = walk.head;
    end

    // Entries needed
    v.new_key = !v.is_null && !v.found;
    v.new_stripe = !v.is_null && v.found
                 && (!v.state.has_stripe || v.state.fill_m1 == v.state.size_m1);
    if (v.new_key) begin
      v.need = 3'd1;
    end else if (v.new_stripe) begin
      v.need = 3'(next_stripe_m1(v.state.has_stripe, v.state.size_m1)) + 3'd1;
    end else begin
      v.need = 3'd0;
    end
    return v;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Both functions take the whole view and read part of it
  function automatic outcome_t row_outcome(slot_t s, view_t v, entry_idx_t base, logic [2:0] grant);
    outcome_t o;
    o.state = v.state;
    o.state.head_valid = v.head_valid;
    o.state.head = v.head;
    o.body = v.body;
    if (v.new_key) begin
      o.state.kidx       = base;
      o.state.has_stripe = 1'b0;
      o.state.stripe     = base;
      o.state.size_m1    = '0;
      o.state.fill_m1    = '0;
      o.state.head_valid = 1'b1;
      o.state.head       = base;
      o.body.next        = v.head_valid ? v.head : base;
      o.body.row         = row_i[s];
      o.body.payload     = payload_i[s];
    end else if (v.new_stripe) begin
      o.state.has_stripe = 1'b1;
      o.state.stripe     = base;
      o.state.size_m1    = 2'(grant - 3'd1);
      o.state.fill_m1    = '0;
    end else if (!v.is_null) begin
      o.state.fill_m1 = v.state.fill_m1 + 2'd1;
    end
    return o;
  endfunction

  view_t            first_view;
  view_t            second_view;
  outcome_t         first_out;
  outcome_t         second_out;
  entry_idx_t       first_base;
  entry_idx_t       second_base;
  logic       [2:0] first_grant;
  logic       [2:0] second_grant;
  logic             first_fail;
  logic             second_fail;
  logic       [1:0] commit;

  assign first_view  = row_view(slot_i[0], 1'b0, slot_i[0], '0);
  assign first_out   = row_outcome(slot_i[0], first_view, first_base, first_grant);
  assign second_view = row_view(slot_i[1], 1'b1, slot_i[0], first_out);
  assign second_out  = row_outcome(slot_i[1], second_view, second_base, second_grant);

  qae_hash_alloc u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .clear_i       (clear_i),
      .start_i       (start_i),
      .capacity_i    (cfg_i.capacity),
      .first_need_i  ((resolve_i[0] && !full_q) ? first_view.need : 3'd0),
      .first_take_i  (commit[0]),
      .first_base_o  (first_base),
      .first_grant_o (first_grant),
      .first_fail_o  (first_fail),
      .second_need_i ((resolve_i[1] && !full_q) ? second_view.need : 3'd0),
      .second_take_i (commit[1]),
      .second_base_o (second_base),
      .second_grant_o(second_grant),
      .second_fail_o (second_fail)
  );

  // The first failing row and every row after it are squashed
  assign commit[0] = !full_q && resolve_i[0] && !first_fail;
  assign commit[1] = commit[0] && resolve_i[1] && !second_fail;

  // ---------------------------------------------------------------------------
  // Writes of the committed rows
  // ---------------------------------------------------------------------------

  logic       [3:0]                set_ent_valid;
  entry_idx_t [3:0]                set_ent_idx;
  logic       [3:0][EntryBits-1:0] set_ent_data;
  logic       [1:0]                set_side_valid;
  entry_idx_t [1:0]                set_side_idx;
  side_t      [1:0]                set_side_data;
  logic       [1:0]                set_dir_valid;
  bucket_t    [1:0]                set_dir_bucket;
  dir_entry_t [1:0]                set_dir_data;

  function automatic key_entry_t make_key_entry(slot_t s, outcome_t o);
    key_entry_t e;
    e = '0;
    e.key = key_i[s];
    e.row = o.body.row;
    e.payload = o.body.payload;
    e.next = o.body.next;
    e.stripe = o.state.stripe;
    return e;
  endfunction

  function automatic dup_entry_t make_dup_entry(slot_t s, view_t v);
    dup_entry_t e;
    e = '0;
    e.row = row_i[s];
    e.payload = payload_i[s];
    if (v.new_stripe) begin
      e.next = v.state.stripe;
      e.next_valid = v.state.has_stripe;
      e.next_size_m1 = v.state.size_m1;
    end
    return e;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    view_t      v;
    outcome_t   o;
    entry_idx_t b;
    slot_t      s;
    set_ent_valid = '0;
    set_ent_idx = '0;
    set_ent_data = '0;
    set_side_valid = '0;
    set_side_idx = '0;
    set_side_data = '0;
    set_dir_valid = '0;
    set_dir_bucket = '0;
    set_dir_data = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      v = (k == 0) ? first_view : second_view;
      o = (k == 0) ? first_out : second_out;
      b = (k == 0) ? first_base : second_base;
      s = slot_i[k];
      if (commit[k] && !v.is_null) begin
        set_side_valid[k] = 1'b1;
        set_side_idx[k]   = o.state.kidx;
        set_side_data[k]  = '{match: 1'b0, size_m1: o.state.size_m1, fill_m1: o.state.fill_m1};
        if (v.new_key) begin
          set_ent_valid[2*k] = 1'b1;
          set_ent_idx[2*k] = b;
          set_ent_data[2*k] = make_key_entry(s, o);
          set_dir_valid[k] = 1'b1;
          set_dir_bucket[k] = bucket_i[s];
          set_dir_data[k] = '{valid: 1'b1, head: b};
        end else if (v.new_stripe) begin
          set_ent_valid[2*k] = 1'b1;
          set_ent_idx[2*k] = b;
          set_ent_data[2*k] = make_dup_entry(s, v);
          set_ent_valid[2*k+1] = 1'b1;
          set_ent_idx[2*k+1] = o.state.kidx;
          set_ent_data[2*k+1] = make_key_entry(s, o);
        end else begin
          set_ent_valid[2*k] = 1'b1;
          set_ent_idx[2*k]   = v.state.stripe + entry_idx_t'(v.state.fill_m1) + 1'b1;
          set_ent_data[2*k]  = make_dup_entry(s, v);
        end
      end
    end

    // The younger row's copy of a shared word wins
    if (set_ent_valid[3] && set_ent_valid[0] && set_ent_idx[3] == set_ent_idx[0]) begin
      set_ent_valid[0] = 1'b0;
    end
    if (set_ent_valid[3] && set_ent_valid[1] && set_ent_idx[3] == set_ent_idx[1]) begin
      set_ent_valid[1] = 1'b0;
    end
    if (set_side_valid[1] && set_side_valid[0] && set_side_idx[1] == set_side_idx[0]) begin
      set_side_valid[0] = 1'b0;
    end
    if (set_dir_valid[1] && set_dir_valid[0] && set_dir_bucket[1] == set_dir_bucket[0]) begin
      set_dir_valid[0] = 1'b0;
    end
  end

  logic wset_load;

  assign wset_load = !full_q && resolve_i[0];

  qae_hash_wset u_wset (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .clear_i          (clear_i || start_i),
      .ready_o          (ready_o),
      .load_i           (wset_load),
      .load_end_i       (seq_i + ins_seq_t'(resolve_i[0]) + ins_seq_t'(resolve_i[1])),
      .load_ent_valid_i (set_ent_valid),
      .load_ent_idx_i   (set_ent_idx),
      .load_ent_data_i  (set_ent_data),
      .load_side_valid_i(set_side_valid),
      .load_side_idx_i  (set_side_idx),
      .load_side_data_i (set_side_data),
      .load_dir_valid_i (set_dir_valid),
      .load_dir_bucket_i(set_dir_bucket),
      .load_dir_data_i  (set_dir_data),
      .performed_o      (performed_o),
      .empty_o          (empty_o),
      .ent_we_o         (ent_we_o),
      .ent_row_o        (ent_row_o),
      .ent_data_o       (ent_data_o),
      .side_we_o        (side_we_o),
      .side_row_o       (side_row_o),
      .side_data_o      (side_data_o),
      .dir_we_o         (dir_we_o),
      .dir_row_o        (dir_row_o),
      .dir_data_o       (dir_data_o)
  );

  // Null-key build rows leave at their commit
  always_comb begin
    logic [2:0] out;
    out   = '0;
    res_o = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      if (commit[k] && null_i[slot_i[k]] && cfg_i.emit_null_build) begin
        res_o.valid[out[1:0]] = 1'b1;
        res_o.res[out[1:0]].probe_row = NullRowId;
        res_o.res[out[1:0]].build_row = row_i[slot_i[k]];
        res_o.res[out[1:0]].payload = payload_i[slot_i[k]];
        out = out + 3'd1;
      end
    end
    res_valid_o = out != '0;
  end

  // Records for younger rows
  always_ff @(posedge clk_i) begin
    if (commit[0] && !first_view.is_null) begin
      rec_q[slot_i[0]]      <= first_out.state;
      rec_body_q[slot_i[0]] <= first_out.body;
    end
    if (commit[1] && !second_view.is_null) begin
      rec_q[slot_i[1]]      <= second_out.state;
      rec_body_q[slot_i[1]] <= second_out.body;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q       <= 1'b0;
      full_row_q   <= '0;
      build_rows_q <= '0;
      build_null_q <= 1'b0;
    end else if (flush_i || clear_i) begin
      full_q       <= 1'b0;
      full_row_q   <= '0;
      build_rows_q <= '0;
      build_null_q <= 1'b0;
    end else begin
      if (!full_q && resolve_i[0] && first_fail) begin
        full_q     <= 1'b1;
        full_row_q <= row_i[slot_i[0]];
      end else if (!full_q && resolve_i[1] && commit[0] && second_fail) begin
        full_q     <= 1'b1;
        full_row_q <= row_i[slot_i[1]];
      end
      build_rows_q <= build_rows_q + 32'(commit[0] && !first_view.is_null)
                    + 32'(commit[1] && !second_view.is_null);
      if ((commit[0] && first_view.is_null) || (commit[1] && second_view.is_null)) begin
        build_null_q <= 1'b1;
      end
    end
  end

  assign full_o = full_q;
  assign full_row_o = full_row_q;
  assign build_rows_o = build_rows_q;
  assign build_null_o = build_null_q;


  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  ins_seq_t last_commit_q;
  logic     any_commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_commit_q <= '0;
      any_commit_q  <= 1'b0;
    end else if (flush_i || clear_i || start_i) begin
      any_commit_q <= 1'b0;
    end else if (commit[0]) begin
      last_commit_q <= seq_i + ins_seq_t'(commit[1]);
      any_commit_q  <= 1'b1;
    end
  end

  // Committed rows follow each other by exactly one sequence number
  `QAE_ASSERT(CommitOrder, (commit[0] && any_commit_q) |-> (seq_i == last_commit_q + 1'b1))
  `QAE_ASSERT(NoCommitAfterFull, full_q |-> (commit == '0))
  `QAE_COVER(
      BucketForwardNewKeys,
      commit[1] && first_view.new_key && second_view.new_key && bp_valid_i[slot_i[1]] && bp_slot_i[slot_i[1]] == slot_i[0])
  `QAE_COVER(Boundary, resolve_i[0] && (first_fail || second_fail))

endmodule
