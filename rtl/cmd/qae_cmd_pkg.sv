// Types shared by the submodules of qae_cmd
package qae_cmd_pkg;
  import qae_pkg::*;

  // Ring indices and 64-byte line addresses
  localparam int unsigned RingIdxW = 16;
  localparam int unsigned LineShift = 6;
  localparam int unsigned LineAddrW = AxiAddrW - LineShift;

  typedef logic [RingIdxW-1:0] ring_idx_t;
  typedef logic [LineAddrW-1:0] line_addr_t;

  // A client may raise its error report or go idle a few cycles after the
  // burst it belongs to has been handed over, so we only trust an idle
  // client once it has stayed idle this long.
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  // Table descriptor read: 256 bytes in four beats
  localparam int unsigned TblBeats = 4;
  localparam int unsigned TblEntriesPerBeat = AxiDataW / 128;

  // Table column read into each slot of a side, and the predicate block
  typedef logic [MaxCols-1:0][3:0] slot_cols_t;
  typedef pred_entry_t [MaxPreds-1:0] preds_t;

  // Detail offset of the probe table in check 6
  localparam logic [63:0] ProbeDetail = 64'h100;

  // Configuration and pointers of one descriptor ring
  typedef struct packed {
    line_addr_t base;
    ring_idx_t  mask;
    ring_idx_t  head;
    ring_idx_t  tail;
    logic [7:0] weight;
    logic       enable;
    logic       halted;
  } queue_state_t;

  // Completion record on its way to the ring, with its origin
  typedef struct packed {
    cpl_rec_t rec;
    logic     rejected;
  } cpl_req_t;

  // Result of the completion write, reported to the register file
  typedef struct packed {
    cpl_req_t   req;
    logic       ok;
    logic [1:0] resp;
  } cpl_res_t;

  // Error code and detail of a job
  typedef struct packed {
    err_code_e   code;
    logic [63:0] detail;
  } job_err_t;

  // Detail of a failed AXI burst (address, response)
  function automatic logic [63:0] axi_detail(logic [AxiAddrW-1:0] addr, logic [1:0] resp);
    return {14'd0, resp, addr};
  endfunction

  // Log2 of the result record size in bytes
  function automatic logic [2:0] record_bytes_shift(logic [3:0] opcode, logic [1:0] fmt);
    if (opcode == OpSort) begin
      unique case (fmt)
        SortFmtRowId:  return 3'd2;
        SortFmtRowPay: return 3'd4;
        default:       return 3'd5;
      endcase
    end
    if (opcode inside {OpJoinSemi, OpJoinAnti, OpJoinNotIn}) return 3'd2;
    return (fmt == FmtPairPay) ? 3'd4 : 3'd3;
  endfunction

endpackage
