// Column stream fetch: line requests under buffer credit and buffer writes.
// Every slot owns one region of the stream buffer. A request of up to four
// lines is issued only when the region has room for all of them, counting
// lines still in flight, and returning lines are written in arrival order.
`include "qae_assert.svh"

module qae_pagedec_fetch
  import qae_pkg::*;
  import qae_pagedec_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     run_i,
    // Rows and column types play no part in fetching
    /* verilator lint_off UNUSEDSIGNAL */
    input  scan_cfg_t                cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [  EpochW-1:0] epoch_i,
    input  logic      [         2:0] region_log2_i,
    // Bitmap refetch requests, taken ahead of the streams
    input  logic                     bm_req_valid_i,
    output logic                     bm_req_ready_o,
    input  rd_req_t                  bm_req_i,
    output logic                     rd_req_valid_o,
    input  logic                     rd_req_ready_i,
    output rd_req_t                  rd_req_o,
    input  logic                     rd_data_valid_i,
    // Read errors reach the command unit directly, and beats are counted, so
    // last and err are not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_data_t                 rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     buf_we_o,
    output logic      [BufAddrW-1:0] buf_waddr_o,
    output line_t                    buf_wdata_o,
    input  logic                     free_valid_i,
    input  slot_t                    free_slot_i,
    output line_cnt_t [ MaxCols-1:0] arrived_o,
    output line_cnt_t [ MaxCols-1:0] total_o
);

  localparam line_cnt_t MaxBeats = line_cnt_t'(AxiMaxBeats);

  line_cnt_t [MaxCols-1:0] total_q;
  line_cnt_t [MaxCols-1:0] req_q;
  line_cnt_t [MaxCols-1:0] arr_q;
  line_cnt_t [MaxCols-1:0] free_q;
  logic                    loaded_q;

  logic      [MaxCols-1:0] want;
  line_cnt_t [MaxCols-1:0] beats;
  line_cnt_t               region_lines;

  logic                    pick;
  logic      [MaxCols-1:0] pick_onehot;
  slot_t                   pick_slot;
  logic      [MaxCols-1:0] prio_q;

  logic                    req_valid_q;
  rd_req_t                 req_q_o;

  logic                    data_ok;
  slot_t                   data_slot;

  assign region_lines = line_cnt_t'(BufLines) >> region_log2_i;

  // Stream lengths in lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q  <= '0;
      loaded_q <= 1'b0;
    end else if (clear_i) begin
      total_q  <= '0;
      loaded_q <= 1'b0;
    end else if (!loaded_q) begin
      for (int s = 0; s < MaxCols; s++) begin
        if (s < int'(cfg_i.num_cols)) begin
          total_q[s] <= line_cnt_t'(({1'b0, cfg_i.col[s].bytes} + 33'd63) >> 6);
        end else begin
          total_q[s] <= '0;
        end
      end
      loaded_q <= 1'b1;
    end
  end

  // Credit check per slot
  always_comb begin
    for (int s = 0; s < MaxCols; s++) begin
      line_cnt_t left;
      line_cnt_t held;
      left = total_q[s] - req_q[s];
      held = req_q[s] - free_q[s];
      beats[s] = (left > MaxBeats) ? MaxBeats : left;
      want[s] = loaded_q && run_i && (left != '0) && (held + beats[s] <= region_lines);
    end
  end

  // Round-robin pick over slots, priority mask moves past the last grant
  always_comb begin
    logic [2*MaxCols-1:0] masked;
    logic [2*MaxCols-1:0] first;
    masked = {want, want & prio_q};
    first = masked & ~(masked - 1'b1);
    pick_onehot = first[2*MaxCols-1:MaxCols] | first[MaxCols-1:0];
    if ((want & prio_q) != '0) pick_onehot = first[MaxCols-1:0];
    pick_slot = '0;
    for (int s = 0; s < MaxCols; s++) begin
      if (pick_onehot[s]) pick_slot = slot_t'(s);
    end
  end

  assign bm_req_ready_o = bm_req_valid_i && (!req_valid_q || rd_req_ready_i);
  assign pick = !bm_req_valid_i && (want != '0) && (!req_valid_q || rd_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q_o     <= '0;
      prio_q      <= '1;
      req_q       <= '0;
    end else if (clear_i) begin
      req_valid_q <= 1'b0;
      req_q_o     <= '0;
      prio_q      <= '1;
      req_q       <= '0;
    end else begin
      if (rd_req_ready_i) req_valid_q <= 1'b0;
      if (bm_req_ready_o) begin
        req_valid_q <= 1'b1;
        req_q_o     <= bm_req_i;
      end
      if (pick) begin
        req_valid_q <= 1'b1;
        req_q_o.addr <= cfg_i.col[pick_slot].addr + (AxiAddrW'(req_q[pick_slot]) << 6);
        req_q_o.len <= 2'(beats[pick_slot] - 1'b1);
        req_q_o.tag <= {epoch_i, pick_slot};
        req_q[pick_slot] <= req_q[pick_slot] + beats[pick_slot];
        // Priority goes to the slots above the one granted
        prio_q <= ~((pick_onehot << 1) - 1'b1);
      end
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q_o;

  // Returning lines
  assign data_slot = rd_data_i.tag[SlotW-1:0];
  // Lines of an earlier job carry another epoch, and after a flush nothing
  // is outstanding, so only lines that were asked for are kept.
  assign data_ok = rd_data_valid_i && !clear_i && loaded_q &&
                   (rd_data_i.tag[RdTagW-1:SlotW] == epoch_i) &&
                   (int'(data_slot) < MaxCols) && (arr_q[data_slot] != req_q[data_slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_q  <= '0;
      free_q <= '0;
    end else if (clear_i) begin
      arr_q  <= '0;
      free_q <= '0;
    end else begin
      if (data_ok) arr_q[data_slot] <= arr_q[data_slot] + 1'b1;
      if (free_valid_i) free_q[free_slot_i] <= free_q[free_slot_i] + 1'b1;
    end
  end

  assign buf_we_o    = data_ok;
  assign buf_waddr_o = buf_addr(data_slot, arr_q[data_slot][BufAddrW-1:0], region_log2_i);
  assign buf_wdata_o = rd_data_i.data;
  assign arrived_o   = arr_q;
  assign total_o     = total_q;

  // Checks
  `QAE_ASSERT_HANDSHAKE(rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o, clk_i,
                        (rst_ni && !clear_i))
  `QAE_ASSERT_ONEHOT0(pick_onehot_a, pick_onehot)
  for (genvar s = 0; s < MaxCols; s++) begin : g_credit
    // Never more lines requested than the region holds
    `QAE_ASSERT(credit_a, (req_q[s] - free_q[s]) <= region_lines)
    `QAE_ASSERT(arrived_a, (arr_q[s] <= req_q[s]) && (free_q[s] <= arr_q[s]))
  end

endmodule
