// Internal types of the hash table unit
package qae_hash_pkg;

  import qae_pkg::*;

  // Table geometry
  localparam int unsigned BankRowW = $clog2(BankEntries);
  localparam int unsigned DirRows = DirBuckets / HashBanks;
  localparam int unsigned DirRowW = $clog2(DirRows);

  // Directory occupancy, one bit per directory row in words of 32
  localparam int unsigned OccWordBits = DirRows < 32 ? DirRows : 32;
  localparam int unsigned OccWords = DirRows / OccWordBits;
  localparam int unsigned OccWordW = OccWords > 1 ? $clog2(OccWords) : 1;
  localparam int unsigned OccBitW = $clog2(OccWordBits);

  // Walk lanes and their contexts
  localparam int unsigned WalkLanes = 8;
  localparam int unsigned LaneW = $clog2(WalkLanes);
  localparam int unsigned WalkCtx = 8;
  localparam int unsigned CtxW = $clog2(WalkCtx);
  localparam int unsigned GroupDepth = 6;

  // Reorder buffer
  localparam int unsigned RobSlots = 256;
  localparam int unsigned SlotW = $clog2(RobSlots);
  localparam int unsigned RobBanks = 4;  // slots released per cycle
  localparam int unsigned RobBankW = $clog2(RobBanks);
  localparam int unsigned RobCols = 8;  // result columns of a slot
  localparam int unsigned RobColW = $clog2(RobCols);
  localparam int unsigned RobPosW = RobColW + 1;
  localparam int unsigned GroupRes = 4;  // results of one walk step
  localparam int unsigned StreamDepth = 32;  // head slot results past its columns
  localparam int unsigned StreamW = $clog2(StreamDepth);

  // Insert window
  localparam int unsigned InsWindow = 64;
  localparam int unsigned InsSlotW = $clog2(InsWindow);
  localparam int unsigned InsSeqW = InsSlotW + 2;

  // The window compares hashes, whose low part is the bucket
  localparam int unsigned SigW = 32;

  typedef logic [EntryIdxW-1:0] entry_idx_t;
  typedef logic [SigW-1:0] sig_t;
  typedef logic [DirIdxW-1:0] bucket_t;
  typedef logic [InsSeqW-1:0] ins_seq_t;
  typedef logic [InsSlotW-1:0] ins_slot_t;

  // Table entries
  localparam int unsigned StripeLinks = 4;  // older stripes named by a stripe
  localparam int unsigned LinkBits = EntryIdxW + 3;
  localparam int unsigned KeySpareW = EntryBits - KeyW - 32 - PayloadW - 2 * EntryIdxW;
  localparam int unsigned DupSpareW = EntryBits - 32 - PayloadW - StripeLinks * LinkBits;

  // An older stripe: its first entry and its size, or its fill when it is
  // the newest stripe of a walk
  typedef struct packed {
    logic       valid;
    logic [1:0] size_m1;
    entry_idx_t idx;
  } link_t;

  typedef struct packed {
    logic [KeySpareW-1:0] spare;
    entry_idx_t           stripe;   // newest duplicate stripe, own index when none
    entry_idx_t           next;     // next key of the bucket, own index at the end
    logic [PayloadW-1:0]  payload;
    row_id_t              row;
    logic [KeyW-1:0]      key;
  } key_entry_t;

  // Only the first entry of a stripe carries links, to the four stripes
  // before it, so a walk can keep four stripe reads in flight.
  typedef struct packed {
    logic [DupSpareW-1:0]    spare;
    link_t [StripeLinks-1:0] link;
    logic [PayloadW-1:0]     payload;
    row_id_t                 row;
  } dup_entry_t;

  typedef struct packed {
    logic       valid;
    entry_idx_t head;
  } dir_entry_t;

  localparam int unsigned DirBits = $bits(dir_entry_t);

  // Side word of a key entry, meaningless for duplicate entries
  typedef struct packed {
    logic       match;
    logic [1:0] size_m1;  // newest stripe
    logic [1:0] fill_m1;
  } side_t;

  localparam int unsigned SideBits = $bits(side_t);

  // Fields of a key entry that never change after it is written
  typedef struct packed {
    entry_idx_t          next;
    logic [PayloadW-1:0] payload;
    row_id_t             row;
  } key_body_t;

  // Walks
  typedef enum logic [1:0] {
    WalkProbe  = 2'd0,
    WalkInsert = 2'd1,
    WalkScan   = 2'd2
  } walk_kind_e;

  typedef struct packed {
    walk_kind_e       kind;
    logic [SlotW-1:0] slot;
    logic [KeyW-1:0]  key;
    bucket_t          bucket;
    logic             at_key;  // scan: start at head, skip the directory
    entry_idx_t       head;
  } walk_new_t;

  // A walk as a lane takes it, its key already written to the lane's RAM
  typedef struct packed {
    walk_kind_e       kind;
    logic [SlotW-1:0] slot;
    bucket_t          bucket;
    logic             at_key;
    entry_idx_t       head;
  } lane_walk_t;

  // Key words of a lane, one per slot of the slot bank it serves
  localparam int unsigned LaneKeyWords = RobSlots / RobBanks;
  localparam int unsigned KeyWordW = $clog2(LaneKeyWords);

  // Step of a walk held in a lane context
  typedef enum logic [2:0] {
    CtxIdle   = 3'd0,
    CtxDir    = 3'd1,
    CtxKey    = 3'd2,
    CtxStripe = 3'd3,
    CtxEnd    = 3'd4,
    CtxWait   = 3'd5,
    CtxLinks  = 3'd6
  } ctx_state_e;

  // Stripes queued per walk, and entry requests a walk may have in flight
  // (parts of up to four stripes, four parts each)
  localparam int unsigned StripeQueue = StripeLinks;
  localparam int unsigned StripeQueueW = $clog2(StripeQueue);
  localparam int unsigned PendW = 5;

  localparam int unsigned GroupCountW = $clog2(GroupDepth + 1);

  typedef enum logic [1:0] {
    ReqKey    = 2'd0,
    ReqStripe = 2'd1,
    ReqEnd    = 2'd2,
    ReqLinks  = 2'd3
  } ent_op_e;

  // Stripes older than the newest one, as far as a new stripe links back
  typedef link_t [StripeLinks-2:0] older_t;

  // Result of an insert walk over the table as it was read
  typedef struct packed {
    logic       found;
    entry_idx_t kidx;
    entry_idx_t stripe;
    side_t      side;
    logic       head_valid;
    entry_idx_t head;
  } ins_walk_t;

  // Window contents of a build row as the commit reads them
  typedef struct packed {
    logic      kp_valid;  // an older row of the same key is in the window
    ins_slot_t kp_slot;
    logic      bp_valid;  // an older row of the same bucket is in the window
    ins_slot_t bp_slot;
  } ins_link_t;

  typedef struct packed {
    logic [KeyW-1:0]     key;
    bucket_t             bucket;
    logic                is_null;
    row_id_t             row;
    logic [PayloadW-1:0] payload;
  } ins_row_t;

  typedef struct packed {
    ins_walk_t walk;
    key_body_t body;
    older_t    older;
  } ins_found_t;

  // Results of one walk step on their way to the reorder buffer
  typedef struct packed {
    row_id_t             row;
    logic [PayloadW-1:0] payload;
  } build_res_t;

  typedef struct packed {
    logic [SlotW-1:0]          slot;
    logic                      stream;      // results go to the head stream
    logic [RobPosW-1:0]        pos;         // ring position of res[0]
    logic [2:0]                count;
    build_res_t [GroupRes-1:0] res;
    logic                      synth;       // one result (probe, null, 0)
    logic                      done;
    logic                      match_we;
    entry_idx_t                match_idx;
    side_t                     match_side;
  } rob_group_t;

  typedef logic [OccWordBits-1:0] occ_word_t;

  // First word with a row in it at or after a word index, as {found, index}
  function automatic logic [OccWordW:0] occ_next_word(logic [OccWords-1:0] busy,
                                                      logic [OccWordW:0] from);
    occ_next_word = '0;
    for (int i = OccWords - 1; i >= 0; i--) begin
      if (busy[i] && (OccWordW + 1)'(i) >= from) occ_next_word = {1'b1, OccWordW'(i)};
    end
  endfunction

  function automatic logic [OccBitW-1:0] occ_lowest(occ_word_t bits);
    occ_lowest = '0;
    for (int i = OccWordBits - 1; i >= 0; i--) begin
      if (bits[i]) occ_lowest = OccBitW'(i);
    end
  endfunction

  function automatic logic [DirRowW-1:0] occ_row(logic [OccWordW-1:0] word,
                                                 logic [OccBitW-1:0] bit_idx);
    return DirRowW'({word, bit_idx});
  endfunction

  // Stripe growth: 1, 2, then 4 entries
  function automatic logic [1:0] next_stripe_m1(logic has_stripe, logic [1:0] size_m1);
    if (!has_stripe) return 2'd0;
    if (size_m1 == 2'd0) return 2'd1;
    return 2'd3;
  endfunction

  function automatic logic [2:0] popcount4(logic [3:0] bits);
    return 3'(bits[0]) + 3'(bits[1]) + 3'(bits[2]) + 3'(bits[3]);
  endfunction

  function automatic logic [3:0] fill_mask(logic [1:0] count_m1);
    unique case (count_m1)
      2'd0: fill_mask = 4'b0001;
      2'd1: fill_mask = 4'b0011;
      2'd2: fill_mask = 4'b0111;
      default: fill_mask = 4'b1111;
    endcase
  endfunction

endpackage
