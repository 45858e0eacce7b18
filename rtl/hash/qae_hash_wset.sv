`include "qae_assert.svh"

// Write sets of the insert commit
//
// Holds the table writes of committed inserts, up to two inserts per set and
// two sets, and sends them to the banks one write per bank and cycle, ahead
// of every read. The younger set only uses a bank the older set has nothing
// left for, so writes to one bank keep their order. Directory writes of a set
// wait until no entry write of it or of the older set is left, so a walker
// that finds a new bucket head also finds every key entry behind it. The
// performed pointer moves to the end of a set when its last write is out.
module qae_hash_wset
  import qae_pkg::*;
  import qae_hash_pkg::*;
#(
    parameter int unsigned EntSlots  = 4,
    parameter int unsigned SideSlots = 2,
    parameter int unsigned DirSlots  = 2
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    input  logic                                      clear_i,
    output logic                                      ready_o,
    input  logic                                      load_i,
    input  ins_seq_t                                  load_end_i,
    input  logic       [ EntSlots-1:0]                load_ent_valid_i,
    input  entry_idx_t [ EntSlots-1:0]                load_ent_idx_i,
    input  logic       [ EntSlots-1:0][EntryBits-1:0] load_ent_data_i,
    input  logic       [SideSlots-1:0]                load_side_valid_i,
    input  entry_idx_t [SideSlots-1:0]                load_side_idx_i,
    input  side_t      [SideSlots-1:0]                load_side_data_i,
    input  logic       [ DirSlots-1:0]                load_dir_valid_i,
    input  bucket_t    [ DirSlots-1:0]                load_dir_bucket_i,
    input  dir_entry_t [ DirSlots-1:0]                load_dir_data_i,
    output ins_seq_t                                  performed_o,
    output logic                                      empty_o,
    output logic       [HashBanks-1:0]                ent_we_o,
    output logic       [HashBanks-1:0][ BankRowW-1:0] ent_row_o,
    output logic       [HashBanks-1:0][EntryBits-1:0] ent_data_o,
    output logic       [HashBanks-1:0]                side_we_o,
    output logic       [HashBanks-1:0][ BankRowW-1:0] side_row_o,
    output side_t      [HashBanks-1:0]                side_data_o,
    output logic       [HashBanks-1:0]                dir_we_o,
    output logic       [HashBanks-1:0][  DirRowW-1:0] dir_row_o,
    output dir_entry_t [HashBanks-1:0]                dir_data_o
);

  localparam int unsigned Sets = 2;

  // Set 0 is the older one
  logic       [     Sets-1:0][      EntSlots-1:0]                ent_valid_q;
  entry_idx_t [     Sets-1:0][      EntSlots-1:0]                ent_idx_q;
  logic       [     Sets-1:0][      EntSlots-1:0][EntryBits-1:0] ent_data_q;
  logic       [     Sets-1:0][     SideSlots-1:0]                side_valid_q;
  entry_idx_t [     Sets-1:0][     SideSlots-1:0]                side_idx_q;
  side_t      [     Sets-1:0][     SideSlots-1:0]                side_data_q;
  logic       [     Sets-1:0][      DirSlots-1:0]                dir_valid_q;
  bucket_t    [     Sets-1:0][      DirSlots-1:0]                dir_bucket_q;
  dir_entry_t [     Sets-1:0][      DirSlots-1:0]                dir_data_q;
  ins_seq_t   [     Sets-1:0]                                    end_q;
  ins_seq_t                                                      performed_q;

  logic       [HashBanks-1:0]                                    ent_we;
  logic       [HashBanks-1:0][      BankRowW-1:0]                ent_row;
  logic       [HashBanks-1:0][     EntryBits-1:0]                ent_data;
  logic       [HashBanks-1:0]                                    side_we;
  logic       [HashBanks-1:0][      BankRowW-1:0]                side_row;
  side_t      [HashBanks-1:0]                                    side_data;
  logic       [HashBanks-1:0]                                    dir_we;
  logic       [HashBanks-1:0][       DirRowW-1:0]                dir_row;
  dir_entry_t [HashBanks-1:0]                                    dir_data;

  // Bank ports, one cycle behind the picks
  logic       [HashBanks-1:0]                                    port_ent_we_q;
  logic       [HashBanks-1:0][      BankRowW-1:0]                port_ent_row_q;
  logic       [HashBanks-1:0][     EntryBits-1:0]                port_ent_data_q;
  logic       [HashBanks-1:0]                                    port_side_we_q;
  logic       [HashBanks-1:0][      BankRowW-1:0]                port_side_row_q;
  side_t      [HashBanks-1:0]                                    port_side_data_q;
  logic       [HashBanks-1:0]                                    port_dir_we_q;
  logic       [HashBanks-1:0][       DirRowW-1:0]                port_dir_row_q;
  dir_entry_t [HashBanks-1:0]                                    port_dir_data_q;
  ins_seq_t                                                      picked_q;

  logic       [HashBanks-1:0][ Sets*EntSlots-1:0]                ent_sel;
  logic       [HashBanks-1:0][Sets*SideSlots-1:0]                side_sel;
  logic       [HashBanks-1:0][ Sets*DirSlots-1:0]                dir_sel;
  logic       [     Sets-1:0][      EntSlots-1:0]                ent_go;
  logic       [     Sets-1:0][     SideSlots-1:0]                side_go;
  logic       [     Sets-1:0][      DirSlots-1:0]                dir_go;
  logic       [     Sets-1:0]                                    busy;
  logic       [     Sets-1:0]                                    leaving;

  always_comb begin
    for (int unsigned s = 0; s < Sets; s++) begin
      busy[s] = (ent_valid_q[s] != '0) || (side_valid_q[s] != '0) || (dir_valid_q[s] != '0);
    end
  end

  // Entry writes, older set first, then slot order
  always_comb begin
    logic [HashBanks-1:0] used;
    logic [HashBanks-1:0] held;
    used = '0;
    held = '0;
    ent_go = '0;
    ent_sel = '0;
    for (int unsigned s = 0; s < Sets; s++) begin
      for (int unsigned i = 0; i < EntSlots; i++) begin
        logic [BankSelW-1:0] bank;
        bank = ent_idx_q[s][i][BankSelW-1:0];
        if (ent_valid_q[s][i] && !used[bank] && !held[bank]) begin
          used[bank] = 1'b1;
          ent_go[s][i] = 1'b1;
          ent_sel[bank][s*EntSlots+i] = 1'b1;
        end
      end
      // A bank the older set still needs stays closed to the younger one
      for (int unsigned i = 0; i < EntSlots; i++) begin
        if (ent_valid_q[s][i]) held[ent_idx_q[s][i][BankSelW-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    logic [HashBanks-1:0] used;
    logic [HashBanks-1:0] held;
    used = '0;
    held = '0;
    side_go = '0;
    side_sel = '0;
    for (int unsigned s = 0; s < Sets; s++) begin
      for (int unsigned i = 0; i < SideSlots; i++) begin
        logic [BankSelW-1:0] bank;
        bank = side_idx_q[s][i][BankSelW-1:0];
        if (side_valid_q[s][i] && !used[bank] && !held[bank]) begin
          used[bank] = 1'b1;
          side_go[s][i] = 1'b1;
          side_sel[bank][s*SideSlots+i] = 1'b1;
        end
      end
      for (int unsigned i = 0; i < SideSlots; i++) begin
        if (side_valid_q[s][i]) held[side_idx_q[s][i][BankSelW-1:0]] = 1'b1;
      end
    end
  end

  // Bucket heads once no entry write of the set or an older set is left
  always_comb begin
    logic [HashBanks-1:0] used;
    logic [HashBanks-1:0] held;
    logic                 entries_out;
    used = '0;
    held = '0;
    entries_out = 1'b1;
    dir_go = '0;
    dir_sel = '0;
    for (int unsigned s = 0; s < Sets; s++) begin
      entries_out = entries_out && ((ent_valid_q[s] & ~ent_go[s]) == '0);
      for (int unsigned i = 0; i < DirSlots; i++) begin
        logic [BankSelW-1:0] bank;
        bank = dir_bucket_q[s][i][BankSelW-1:0];
        if (entries_out && dir_valid_q[s][i] && !used[bank] && !held[bank]) begin
          used[bank] = 1'b1;
          dir_go[s][i] = 1'b1;
          dir_sel[bank][s*DirSlots+i] = 1'b1;
        end
      end
      for (int unsigned i = 0; i < DirSlots; i++) begin
        if (dir_valid_q[s][i]) held[dir_bucket_q[s][i][BankSelW-1:0]] = 1'b1;
      end
    end
  end

  // A bank takes at most one slot, so its port is an AND-OR over the slots
  // rather than a priority chain of multiplexers
  always_comb begin
    for (int unsigned b = 0; b < HashBanks; b++) begin
      ent_we[b] = ent_sel[b] != '0;
      ent_row[b] = '0;
      ent_data[b] = '0;
      side_we[b] = side_sel[b] != '0;
      side_row[b] = '0;
      side_data[b] = '0;
      dir_we[b] = dir_sel[b] != '0;
      dir_row[b] = '0;
      dir_data[b] = '0;
      for (int unsigned s = 0; s < Sets; s++) begin
        for (int unsigned i = 0; i < EntSlots; i++) begin
          ent_row[b] |= {BankRowW{ent_sel[b][s*EntSlots+i]}}
                      & ent_idx_q[s][i][EntryIdxW-1:BankSelW];
          ent_data[b] |= {EntryBits{ent_sel[b][s*EntSlots+i]}} & ent_data_q[s][i];
        end
        for (int unsigned i = 0; i < SideSlots; i++) begin
          side_row[b] |= {BankRowW{side_sel[b][s*SideSlots+i]}}
                       & side_idx_q[s][i][EntryIdxW-1:BankSelW];
          side_data[b] |= {SideBits{side_sel[b][s*SideSlots+i]}} & side_data_q[s][i];
        end
        for (int unsigned i = 0; i < DirSlots; i++) begin
          dir_row[b] |= {DirRowW{dir_sel[b][s*DirSlots+i]}} & dir_bucket_q[s][i][DirIdxW-1:BankSelW];
          dir_data[b] |= {DirBits{dir_sel[b][s*DirSlots+i]}} & dir_data_q[s][i];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Sets; s++) begin
      leaving[s] = ((ent_valid_q[s] & ~ent_go[s]) == '0)
                && ((side_valid_q[s] & ~side_go[s]) == '0)
                && ((dir_valid_q[s] & ~dir_go[s]) == '0);
    end
  end

  // The older set goes ahead of every other write and read, so it surely
  // leaves in this cycle when its writes use different banks. We take a new
  // set on that or on a free place, not on the grants themselves, because
  // the grants are too late for the commit that waits on ready_o.
  logic older_clear;

  always_comb begin
    older_clear = 1'b1;
    for (int unsigned i = 0; i < EntSlots; i++) begin
      for (int unsigned j = i + 1; j < EntSlots; j++) begin
        if (ent_valid_q[0][i] && ent_valid_q[0][j]
            && ent_idx_q[0][i][BankSelW-1:0] == ent_idx_q[0][j][BankSelW-1:0]) begin
          older_clear = 1'b0;
        end
      end
    end
    for (int unsigned i = 0; i < SideSlots; i++) begin
      for (int unsigned j = i + 1; j < SideSlots; j++) begin
        if (side_valid_q[0][i] && side_valid_q[0][j]
            && side_idx_q[0][i][BankSelW-1:0] == side_idx_q[0][j][BankSelW-1:0]) begin
          older_clear = 1'b0;
        end
      end
    end
    for (int unsigned i = 0; i < DirSlots; i++) begin
      for (int unsigned j = i + 1; j < DirSlots; j++) begin
        if (dir_valid_q[0][i] && dir_valid_q[0][j]
            && dir_bucket_q[0][i][BankSelW-1:0] == dir_bucket_q[0][j][BankSelW-1:0]) begin
          older_clear = 1'b0;
        end
      end
    end
  end

  assign ready_o = !busy[0] || !busy[1] || older_clear;

  // The picks go to the banks from registers, because a bank grants its
  // lanes only when it has no write, and the lanes step their requests on
  // that grant in the same cycle. A set therefore counts as written one
  // cycle after its last pick.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_ent_we_q  <= '0;
      port_side_we_q <= '0;
      port_dir_we_q  <= '0;
    end else if (flush_i || clear_i) begin
      port_ent_we_q  <= '0;
      port_side_we_q <= '0;
      port_dir_we_q  <= '0;
    end else begin
      port_ent_we_q  <= ent_we;
      port_side_we_q <= side_we;
      port_dir_we_q  <= dir_we;
    end
  end

  always_ff @(posedge clk_i) begin
    port_ent_row_q   <= ent_row;
    port_ent_data_q  <= ent_data;
    port_side_row_q  <= side_row;
    port_side_data_q <= side_data;
    port_dir_row_q   <= dir_row;
    port_dir_data_q  <= dir_data;
  end

  assign ent_we_o = port_ent_we_q;
  assign ent_row_o = port_ent_row_q;
  assign ent_data_o = port_ent_data_q;
  assign side_we_o = port_side_we_q;
  assign side_row_o = port_side_row_q;
  assign side_data_o = port_side_data_q;
  assign dir_we_o = port_dir_we_q;
  assign dir_row_o = port_dir_row_q;
  assign dir_data_o = port_dir_data_q;

  assign empty_o = !busy[0] && !busy[1] && (port_ent_we_q == '0) && (port_side_we_q == '0)
                && (port_dir_we_q == '0);
  assign performed_o = performed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q  <= '0;
      side_valid_q <= '0;
      dir_valid_q  <= '0;
      end_q        <= '0;
      picked_q     <= '0;
      performed_q  <= '0;
    end else if (flush_i || clear_i) begin
      ent_valid_q  <= '0;
      side_valid_q <= '0;
      dir_valid_q  <= '0;
      end_q        <= '0;
      picked_q     <= '0;
      performed_q  <= '0;
    end else begin
      if (leaving[0] && leaving[1]) picked_q <= end_q[1];
      else if (leaving[0]) picked_q <= end_q[0];
      performed_q <= picked_q;

      if (leaving[0]) begin
        // The younger set moves up, the new one goes behind it
        ent_valid_q[0]  <= ent_valid_q[1] & ~ent_go[1];
        side_valid_q[0] <= side_valid_q[1] & ~side_go[1];
        dir_valid_q[0]  <= dir_valid_q[1] & ~dir_go[1];
        end_q[0]        <= end_q[1];
        ent_valid_q[1]  <= load_i ? load_ent_valid_i : '0;
        side_valid_q[1] <= load_i ? load_side_valid_i : '0;
        dir_valid_q[1]  <= load_i ? load_dir_valid_i : '0;
        if (load_i) end_q[1] <= load_end_i;
      end else begin
        ent_valid_q[0]  <= ent_valid_q[0] & ~ent_go[0];
        side_valid_q[0] <= side_valid_q[0] & ~side_go[0];
        dir_valid_q[0]  <= dir_valid_q[0] & ~dir_go[0];
        if (load_i) begin
          ent_valid_q[1]  <= load_ent_valid_i;
          side_valid_q[1] <= load_side_valid_i;
          dir_valid_q[1]  <= load_dir_valid_i;
          end_q[1]        <= load_end_i;
        end else begin
          ent_valid_q[1]  <= ent_valid_q[1] & ~ent_go[1];
          side_valid_q[1] <= side_valid_q[1] & ~side_go[1];
          dir_valid_q[1]  <= dir_valid_q[1] & ~dir_go[1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (leaving[0]) begin
      ent_idx_q[0]    <= ent_idx_q[1];
      ent_data_q[0]   <= ent_data_q[1];
      side_idx_q[0]   <= side_idx_q[1];
      side_data_q[0]  <= side_data_q[1];
      dir_bucket_q[0] <= dir_bucket_q[1];
      dir_data_q[0]   <= dir_data_q[1];
    end
    if (load_i) begin
      ent_idx_q[1]    <= load_ent_idx_i;
      ent_data_q[1]   <= load_ent_data_i;
      side_idx_q[1]   <= load_side_idx_i;
      side_data_q[1]  <= load_side_data_i;
      dir_bucket_q[1] <= load_dir_bucket_i;
      dir_data_q[1]   <= load_dir_data_i;
    end
  end

  `QAE_ASSERT(LoadOnlyWithRoom, load_i |-> ready_o)
  `QAE_ASSERT(ReadyMeansRoom, ready_o |-> (leaving[0] || leaving[1]))
  `QAE_ASSERT(OlderSetFirst, busy[1] |-> (busy[0] || leaving[0]))
  `QAE_ASSERT(OlderDirAfterEntries, (dir_go[0] != '0) |-> ((ent_valid_q[0] & ~ent_go[0]) == '0))
  `QAE_ASSERT(
      YoungerDirAfterEntries,
      (dir_go[1] != '0) |-> (((ent_valid_q[0] & ~ent_go[0]) == '0) && ((ent_valid_q[1] & ~ent_go[1]) == '0)))
  for (genvar b = 0; b < HashBanks; b++) begin : g_port_checks
    `QAE_ASSERT_ONEHOT0(OneEntSlot, ent_sel[b])
    `QAE_ASSERT_ONEHOT0(OneSideSlot, side_sel[b])
    `QAE_ASSERT_ONEHOT0(OneDirSlot, dir_sel[b])
  end
  `QAE_COVER(YoungerSetPasses, (ent_go[1] != '0) && busy[0])

endmodule
