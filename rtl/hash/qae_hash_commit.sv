`include "qae_assert.svh"

// Commit of build rows
//
// Rows leave the insert window in order, up to two per cycle, and pass three
// stages. The first reads them out of the window RAMs, the second reads the
// forwarded state of their key and bucket from the commit records, and the
// third allocates entries and forms the table writes. The third stage takes
// the outcome of the pair ahead of it from its own registers, so its only
// loop is the allocator and the hand-over between the two rows of a pair.
// The key records sit in four small RAMs, two slot parities by two readers,
// read in the cycle a row is taken.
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
    input  logic       [          1:0]                take_i,
    output logic                                      take_ready_o,
    output logic                                      pair_ok_o,
    input  ins_slot_t  [          1:0]                slot_i,
    input  ins_seq_t                                  seq_i,
    input  ins_link_t  [          1:0]                link_i,
    input  ins_row_t   [          1:0]                row_i,
    input  ins_found_t [          1:0]                found_i,
    input  logic                                      res_space_i,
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
    output logic       [          1:0]                mark_o,
    output logic       [          1:0][  DirRowW-1:0] mark_row_o,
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
    older_t     older;
    logic       head_valid;
    entry_idx_t head;
  } rec_t;

  typedef struct packed {
    rec_t      state;
    key_body_t body;
  } outcome_t;

  // A row as it leaves the window
  typedef struct packed {
    slot_t               slot;
    logic [KeyW-1:0]     key;
    bucket_t             bucket;
    logic                is_null;
    row_id_t             row;
    logic [PayloadW-1:0] payload;
  } row_t;

  // Where the key state and the bucket head of a row come from
  typedef struct packed {
    logic kp_valid;
    slot_t kp_slot;
    logic bp_valid;
    slot_t bp_slot;
    ins_walk_t walk;
    key_body_t walk_body;
    older_t walk_older;
  } source_t;

  // State read before the pair ahead has resolved, and which row of that
  // pair or of its own pair overrides it
  typedef struct packed {
    rec_t       state;
    key_body_t  body;
    logic       found;
    logic       head_valid;
    entry_idx_t head;
    logic [1:0] key_ahead;
    logic       key_partner;
    logic [1:0] bucket_ahead;
    logic       bucket_partner;
  } early_t;

  // What a row sees at resolve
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

  logic       [InsWindow-1:0] head_valid_q;
  entry_idx_t [InsWindow-1:0] head_q;
  logic                       full_q;
  row_id_t                    full_row_q;
  logic       [         31:0] build_rows_q;
  logic                       build_null_q;

  logic                       go;
  logic                       advance;
  outcome_t   [          1:0] ahead_q;

  // ---------------------------------------------------------------------------
  // Fetch: the window RAMs answer the cycle after the take
  // ---------------------------------------------------------------------------

  logic       [          1:0] fetch_valid_q;
  ins_seq_t                   fetch_seq_q;
  slot_t      [          1:0] fetch_slot_q;
  ins_link_t  [          1:0] fetch_link_q;
  logic                       fetch_fresh_q;
  row_t       [          1:0] fetch_row;
  source_t    [          1:0] fetch_src;
  row_t       [          1:0] fetch_row_hold_q;
  source_t    [          1:0] fetch_src_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= '0;
      fetch_fresh_q <= 1'b0;
    end else if (flush_i || clear_i || start_i) begin
      fetch_valid_q <= '0;
      fetch_fresh_q <= 1'b0;
    end else begin
      fetch_fresh_q <= take_ready_o;
      if (take_ready_o) fetch_valid_q <= take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_ready_o) begin
      fetch_seq_q  <= seq_i;
      fetch_slot_q <= slot_i;
      fetch_link_q <= link_i;
    end
  end

  // RAM data is good for one cycle only, so a held pair keeps its own copy
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (fetch_fresh_q) begin
        fetch_row[k] = '{
            slot: fetch_slot_q[k],
            key: row_i[k].key,
            bucket: row_i[k].bucket,
            is_null: row_i[k].is_null,
            row: row_i[k].row,
            payload: row_i[k].payload
        };
        fetch_src[k] = '{
            kp_valid: fetch_link_q[k].kp_valid,
            kp_slot: fetch_link_q[k].kp_slot,
            bp_valid: fetch_link_q[k].bp_valid,
            bp_slot: fetch_link_q[k].bp_slot,
            walk: found_i[k].walk,
            walk_body: found_i[k].body,
            walk_older: found_i[k].older
        };
      end else begin
        fetch_row[k] = fetch_row_hold_q[k];
        fetch_src[k] = fetch_src_hold_q[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_row_hold_q <= fetch_row;
    fetch_src_hold_q <= fetch_src;
  end

  // ---------------------------------------------------------------------------
  // Key records, written at commit and read at the take
  // ---------------------------------------------------------------------------

  typedef struct packed {
    entry_idx_t kidx;
    logic       has_stripe;
    entry_idx_t stripe;
    logic [1:0] size_m1;
    logic [1:0] fill_m1;
    older_t     older;
    key_body_t  body;
  } key_rec_t;

  localparam int unsigned RecRows = InsWindow / 2;
  localparam int unsigned RecRowW = $clog2(RecRows);

  function automatic key_rec_t to_key_rec(outcome_t o);
    return
    '{
        kidx: o.state.kidx,
        has_stripe: o.state.has_stripe,
        stripe: o.state.stripe,
        size_m1: o.state.size_m1,
        fill_m1: o.state.fill_m1,
        older: o.state.older,
        body: o.body
    }
    ;
  endfunction

  logic     [1:0]              rec_we;
  logic     [1:0][RecRowW-1:0] rec_waddr;
  key_rec_t [1:0]              rec_wdata;
  logic     [1:0][RecRowW-1:0] rec_raddr;
  key_rec_t [1:0][        1:0] rec_rdata;  // reader, parity
  logic     [1:0]              wrote_q;
  slot_t    [1:0]              wrote_slot_q;
  logic     [1:0]              rec_write;
  slot_t    [1:0]              rec_write_slot;
  outcome_t [1:0]              rec_write_out;

  // The rows of a pair sit in slots of different parity
  always_comb begin
    rec_we = '0;
    rec_waddr = '0;
    rec_wdata = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      if (rec_write[k]) begin
        rec_we[rec_write_slot[k][0]] = 1'b1;
        rec_waddr[rec_write_slot[k][0]] = rec_write_slot[k][InsSlotW-1:1];
        rec_wdata[rec_write_slot[k][0]] = to_key_rec(rec_write_out[k]);
      end
    end
    for (int unsigned r = 0; r < 2; r++) begin
      rec_raddr[r] = take_ready_o ? link_i[r].kp_slot[InsSlotW-1:1]
                                  : fetch_link_q[r].kp_slot[InsSlotW-1:1];
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_rec_reader
    for (genvar p = 0; p < 2; p++) begin : g_rec_parity
      logic [$bits(key_rec_t)-1:0] rdata;

      qae_ram_1r1w #(
          .Width($bits(key_rec_t)),
          .Depth(RecRows)
      ) u_ram (
          .clk_i  (clk_i),
          .re_i   (1'b1),
          .raddr_i(rec_raddr[r]),
          .rdata_o(rdata),
          .we_i   (rec_we[p]),
          .waddr_i(rec_waddr[p]),
          .wdata_i(rec_wdata[p])
      );

      assign rec_rdata[r][p] = key_rec_t'(rdata);
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup: forwarded state from the commit records
  // ---------------------------------------------------------------------------

  logic     [1:0] look_valid_q;
  ins_seq_t       look_seq_q;
  row_t     [1:0] look_row_q;
  early_t   [1:0] look_early_q;
  early_t   [1:0] early;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      source_t  src;
      key_rec_t rec;
      src = fetch_src[k];

      // A record written in the cycle of the read comes from the outcome
      // registers instead, because the RAM read missed it
      rec = rec_rdata[k][src.kp_slot[0]];
      for (int unsigned j = 0; j < 2; j++) begin
        if (wrote_q[j] && wrote_slot_q[j] == src.kp_slot) rec = to_key_rec(ahead_q[j]);
      end

      early[k].state = '0;
      if (src.kp_valid) begin
        early[k].state.kidx       = rec.kidx;
        early[k].state.has_stripe = rec.has_stripe;
        early[k].state.stripe     = rec.stripe;
        early[k].state.size_m1    = rec.size_m1;
        early[k].state.fill_m1    = rec.fill_m1;
        early[k].state.older      = rec.older;
        early[k].body             = rec.body;
        early[k].found            = 1'b1;
      end else begin
        early[k].state.kidx       = src.walk.kidx;
        early[k].state.has_stripe = src.walk.stripe != src.walk.kidx;
        early[k].state.stripe     = src.walk.stripe;
        early[k].state.size_m1    = src.walk.side.size_m1;
        early[k].state.fill_m1    = src.walk.side.fill_m1;
        early[k].state.older      = src.walk_older;
        early[k].body             = src.walk_body;
        early[k].found            = src.walk.found;
      end
      if (src.bp_valid) begin
        early[k].head_valid = head_valid_q[src.bp_slot];
        early[k].head       = head_q[src.bp_slot];
      end else begin
        early[k].head_valid = src.walk.head_valid;
        early[k].head       = src.walk.head;
      end

      // The pair now resolving has not written its records yet
      for (int unsigned j = 0; j < 2; j++) begin
        early[k].key_ahead[j] = look_valid_q[j] && src.kp_valid
                              && (src.kp_slot == look_row_q[j].slot);
        early[k].bucket_ahead[j] = look_valid_q[j] && src.bp_valid
                                 && (src.bp_slot == look_row_q[j].slot);
      end
      early[k].key_partner = (k == 1) && src.kp_valid && (src.kp_slot == fetch_slot_q[0]);
      early[k].bucket_partner = (k == 1) && src.bp_valid && (src.bp_slot == fetch_slot_q[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= '0;
    end else if (flush_i || clear_i || start_i) begin
      look_valid_q <= '0;
    end else if (advance) begin
      look_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      look_seq_q   <= fetch_seq_q;
      look_row_q   <= fetch_row;
      look_early_q <= early;
    end
  end

  // ---------------------------------------------------------------------------
  // Resolve: allocate, squash at the boundary, form the writes
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // Both functions take whole records and read part of them
  function automatic link_t newest_link(rec_t state);
    return '{valid: state.has_stripe, size_m1: state.size_m1, idx: state.stripe};
  endfunction

  function automatic view_t row_view(row_t r, early_t e, logic partner_valid, outcome_t partner);
    view_t v;
    v.is_null = r.is_null;
    v.state = e.state;
    v.body = e.body;
    v.found = e.found;
    v.head_valid = e.head_valid;
    v.head = e.head;

    // Key state from the row just ahead, in this pair or the last one
    if (partner_valid && e.key_partner) begin
      v.state = partner.state;
      v.body  = partner.body;
    end else if (e.key_ahead[1]) begin
      v.state = ahead_q[1].state;
      v.body  = ahead_q[1].body;
    end else if (e.key_ahead[0]) begin
      v.state = ahead_q[0].state;
      v.body  = ahead_q[0].body;
    end

    if (partner_valid && e.bucket_partner) begin
      v.head_valid = partner.state.head_valid;
      v.head       = partner.state.head;
    end else if (e.bucket_ahead[1]) begin
      v.head_valid = ahead_q[1].state.head_valid;
      v.head       = ahead_q[1].state.head;
    end else if (e.bucket_ahead[0]) begin
      v.head_valid = ahead_q[0].state.head_valid;
      v.head       = ahead_q[0].state.head;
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

  function automatic outcome_t row_outcome(row_t r, view_t v, entry_idx_t base, logic [2:0] grant);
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
      o.state.older      = '0;
      o.state.head_valid = 1'b1;
      o.state.head       = base;
      o.body.next        = v.head_valid ? v.head : base;
      o.body.row         = r.row;
      o.body.payload     = r.payload;
    end else if (v.new_stripe) begin
      o.state.has_stripe = 1'b1;
      o.state.stripe     = base;
      o.state.size_m1    = 2'(grant - 3'd1);
      o.state.fill_m1    = '0;
      o.state.older      = {v.state.older[StripeLinks-3:0], newest_link(v.state)};
    end else if (!v.is_null) begin
      o.state.fill_m1 = v.state.fill_m1 + 2'd1;
    end
    return o;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  view_t            first_view;
  view_t            second_view;
  outcome_t         first_out;
  outcome_t         partner_out;
  outcome_t         second_out;
  entry_idx_t       first_base;
  entry_idx_t       second_base;
  logic       [2:0] first_grant;
  logic       [2:0] second_grant;
  logic             first_fail;
  logic       [1:0] resolve;
  logic       [1:0] commit;

  assign first_view  = row_view(look_row_q[0], look_early_q[0], 1'b0, '0);
  assign first_out   = row_outcome(look_row_q[0], first_view, first_base, first_grant);

  // The second row of a pair takes the first row's outcome with the full
  // grant, which is what the first row gets in a pair, so the hand-over does
  // not wait for the allocator
  assign partner_out = row_outcome(look_row_q[0], first_view, first_base, first_view.need);
  assign second_view = row_view(look_row_q[1], look_early_q[1], 1'b1, partner_out);
  assign second_out  = row_outcome(look_row_q[1], second_view, second_base, second_grant);

  qae_hash_alloc u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .clear_i       (clear_i),
      .start_i       (start_i),
      .capacity_i    (cfg_i.capacity),
      .first_need_i  (look_valid_q[0] ? first_view.need : 3'd0),
      .first_take_i  (commit[0]),
      .first_base_o  (first_base),
      .first_grant_o (first_grant),
      .first_fail_o  (first_fail),
      .second_need_i (look_valid_q[1] ? second_view.need : 3'd0),
      .second_take_i (commit[1]),
      .second_base_o (second_base),
      .second_grant_o(second_grant),
      .pair_ok_o     (pair_ok_o)
  );

  logic wset_ready;
  logic wset_empty;

  // The pipeline moves when the resolve stage is empty or resolves
  assign go = full_q || (wset_ready && res_space_i);
  assign advance = (look_valid_q == '0) || go;
  assign take_ready_o = (fetch_valid_q == '0) || advance;

  // The first failing row and every row after it are squashed
  assign resolve = go ? look_valid_q : 2'b00;
  assign commit[0] = !full_q && resolve[0] && !first_fail;
  assign commit[1] = commit[0] && resolve[1];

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

  /* verilator lint_off UNUSEDSIGNAL */
  // Entry images read part of the row and the view
  function automatic key_entry_t make_key_entry(row_t r, outcome_t o);
    key_entry_t e;
    e = '0;
    e.key = r.key;
    e.row = o.body.row;
    e.payload = o.body.payload;
    e.next = o.body.next;
    e.stripe = o.state.stripe;
    return e;
  endfunction

  function automatic dup_entry_t make_dup_entry(row_t r, view_t v);
    dup_entry_t e;
    e = '0;
    e.row = r.row;
    e.payload = r.payload;
    if (v.new_stripe) e.link = {v.state.older, newest_link(v.state)};
    return e;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    view_t      v;
    outcome_t   o;
    entry_idx_t b;
    row_t       r;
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
      r = look_row_q[k];
      if (commit[k] && !v.is_null) begin
        set_side_valid[k] = 1'b1;
        set_side_idx[k]   = o.state.kidx;
        set_side_data[k]  = '{match: 1'b0, size_m1: o.state.size_m1, fill_m1: o.state.fill_m1};
        if (v.new_key) begin
          set_ent_valid[2*k] = 1'b1;
          set_ent_idx[2*k] = b;
          set_ent_data[2*k] = make_key_entry(r, o);
          set_dir_valid[k] = 1'b1;
          set_dir_bucket[k] = r.bucket;
          set_dir_data[k] = '{valid: 1'b1, head: b};
        end else if (v.new_stripe) begin
          set_ent_valid[2*k] = 1'b1;
          set_ent_idx[2*k] = b;
          set_ent_data[2*k] = make_dup_entry(r, v);
          set_ent_valid[2*k+1] = 1'b1;
          set_ent_idx[2*k+1] = o.state.kidx;
          set_ent_data[2*k+1] = make_key_entry(r, o);
        end else begin
          set_ent_valid[2*k] = 1'b1;
          set_ent_idx[2*k]   = v.state.stripe + entry_idx_t'(v.state.fill_m1) + 1'b1;
          set_ent_data[2*k]  = make_dup_entry(r, v);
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

  assign wset_load = !full_q && resolve[0];

  // Directory rows about to get a head
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      mark_o[k] = wset_load && set_dir_valid[k];
      mark_row_o[k] = set_dir_bucket[k][DirIdxW-1:BankSelW];
    end
  end

  qae_hash_wset u_wset (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .clear_i          (clear_i || start_i),
      .ready_o          (wset_ready),
      .load_i           (wset_load),
      .load_end_i       (look_seq_q + ins_seq_t'(resolve[0]) + ins_seq_t'(resolve[1])),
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
      .empty_o          (wset_empty),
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
      if (commit[k] && look_row_q[k].is_null && cfg_i.emit_null_build) begin
        res_o.valid[out[1:0]] = 1'b1;
        res_o.res[out[1:0]].probe_row = NullRowId;
        res_o.res[out[1:0]].build_row = look_row_q[k].row;
        res_o.res[out[1:0]].payload = look_row_q[k].payload;
        out = out + 3'd1;
      end
    end
    res_valid_o = out != '0;
  end

  // Records for younger rows, and the outcome of this pair for the next one
  assign rec_write[0]      = commit[0] && !first_view.is_null;
  assign rec_write[1]      = commit[1] && !second_view.is_null;
  assign rec_write_slot[0] = look_row_q[0].slot;
  assign rec_write_slot[1] = look_row_q[1].slot;
  assign rec_write_out[0]  = first_out;
  assign rec_write_out[1]  = second_out;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (rec_write[k]) begin
        head_valid_q[rec_write_slot[k]] <= rec_write_out[k].state.head_valid;
        head_q[rec_write_slot[k]]       <= rec_write_out[k].state.head;
      end
    end
    if (advance) begin
      ahead_q[0] <= first_out;
      ahead_q[1] <= second_out;
    end
    wrote_slot_q <= rec_write_slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrote_q <= '0;
    end else if (flush_i || clear_i || start_i) begin
      wrote_q <= '0;
    end else begin
      wrote_q <= rec_write;
    end
  end

  assign empty_o = wset_empty && (fetch_valid_q == '0) && (look_valid_q == '0);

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
      if (!full_q && resolve[0] && first_fail) begin
        full_q     <= 1'b1;
        full_row_q <= look_row_q[0].row;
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
      last_commit_q <= look_seq_q + ins_seq_t'(commit[1]);
      any_commit_q  <= 1'b1;
    end
  end

  // Committed rows follow each other by exactly one sequence number
  `QAE_ASSERT(CommitOrder, (commit[0] && any_commit_q) |-> (look_seq_q == last_commit_q + 1'b1))
  `QAE_ASSERT(PairInOrder,
              (!fetch_valid_q[1] || fetch_valid_q[0]) && (!look_valid_q[1] || look_valid_q[0]))
  `QAE_ASSERT(
      SeqFollows,
      (advance && fetch_valid_q[0] && look_valid_q[0]) |-> (fetch_seq_q == look_seq_q + 1'b1 + ins_seq_t'(look_valid_q[1])))
  `QAE_ASSERT(NoCommitAfterFull, full_q |-> (commit == '0))
  `QAE_ASSERT(PairParity, (rec_write == 2'b11) |-> (rec_write_slot[0][0] != rec_write_slot[1][0]))
  `QAE_ASSERT(WrittenOnAdvance, (rec_write != '0) |-> advance)
  `QAE_COVER(
      BucketForwardNewKeys,
      commit[1] && first_view.new_key && second_view.new_key && look_early_q[1].bucket_partner)
  `QAE_COVER(KeyFromPairAhead, commit[0] && look_early_q[0].key_ahead != '0)
  `QAE_COVER(
      KeyFromWrittenPair,
      advance && fetch_valid_q[0] && fetch_src[0].kp_valid && wrote_q != '0 && (wrote_slot_q[0] == fetch_src[0].kp_slot || wrote_slot_q[1] == fetch_src[0].kp_slot))
  `QAE_COVER(Boundary, resolve[0] && first_fail)

endmodule
