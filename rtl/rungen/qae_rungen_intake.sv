`include "qae_assert.svh"

// Gathers key records into blocks of 16 for the bitonic network. Records
// land in a ring of two blocks, so a beat may straddle a block boundary. A
// full block waits until a later record or the end of the stream arrives,
// because only then do we know whether it ends the job.
module qae_rungen_intake
  import qae_pkg::*;
  import qae_rungen_pkg::*;
#(
    parameter int unsigned RunLeftW = $clog2(RunRecords + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     start_i,
    input  logic      [RunLeftW-1:0] run_records_i,
    input  logic                     key_valid_i,
    output logic                     key_ready_o,
    input  key_beat_t                key_i,
    output logic                     block_valid_o,
    input  logic                     block_ready_i,
    output block_t                   block_o,
    output logic                     empty_job_o,
    output logic      [        31:0] records_o
);

  localparam int unsigned Slots = 2 * BlockRecords;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned FillW = $clog2(Slots + 1);

  sort_rec_t slot_q[Slots];
  logic [SlotW-1:0] write_ptr_q;
  logic head_q;
  logic [FillW-1:0] fill_q;
  logic [RunLeftW-1:0] run_left_q;
  logic [RunLeftW-1:0] run_records_q;
  logic open_q;
  logic eos_q;
  logic [31:0] records_q;

  logic take;
  logic [2:0] lanes;
  logic emit;
  logic full_head;
  logic [BlockW-1:0] emit_count;
  logic run_end;
  logic job_end;

  assign key_ready_o = open_q && !eos_q && fill_q <= FillW'(Slots - Lanes);
  assign take = key_valid_i && key_ready_o;

  always_comb begin
    lanes = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      lanes = lanes + 3'(key_i.valid[l]);
    end
  end

  // Block decision
  assign full_head = fill_q >= FillW'(BlockRecords);
  assign emit_count = full_head ? BlockW'(BlockRecords) : BlockW'(fill_q);
  assign block_valid_o = (full_head && (fill_q > FillW'(BlockRecords) || eos_q)) ||
      (eos_q && fill_q != '0);
  assign emit = block_valid_o && block_ready_i;
  assign job_end = eos_q && fill_q <= FillW'(BlockRecords);
  assign run_end = job_end || RunLeftW'(emit_count) == run_left_q;

  always_comb begin
    block_o.count   = emit_count;
    block_o.run_end = run_end;
    block_o.job_end = job_end;
    for (int unsigned i = 0; i < BlockRecords; i++) begin
      block_o.rec[i].rec = slot_q[{head_q, 4'(i)}];
      block_o.rec[i].pad = BlockW'(i) >= emit_count;
      if (block_o.rec[i].pad) begin
        block_o.rec[i].rec = '0;
      end
    end
  end

  assign empty_job_o = eos_q && fill_q == '0 && records_q == '0 && open_q;
  assign records_o   = records_q;

  // Ring
  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (key_i.valid[l]) begin
          slot_q[write_ptr_q+SlotW'(l)].key_bytes <= {<<8{key_i.rec[l].key}};
          slot_q[write_ptr_q+SlotW'(l)].row_id    <= key_i.rec[l].row_id;
          slot_q[write_ptr_q+SlotW'(l)].rsvd      <= '0;
          slot_q[write_ptr_q+SlotW'(l)].payload   <= key_i.rec[l].payload;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q   <= '0;
      head_q        <= 1'b0;
      fill_q        <= '0;
      run_left_q    <= '0;
      run_records_q <= '0;
      open_q        <= 1'b0;
      eos_q         <= 1'b0;
      records_q     <= '0;
    end else if (clear_i) begin
      write_ptr_q   <= '0;
      head_q        <= 1'b0;
      fill_q        <= '0;
      run_left_q    <= run_records_i;
      run_records_q <= run_records_i;
      open_q        <= start_i;
      eos_q         <= 1'b0;
      records_q     <= '0;
    end else begin
      if (take) begin
        write_ptr_q <= write_ptr_q + SlotW'(lanes);
        records_q   <= records_q + 32'(lanes);
        eos_q       <= key_i.eos;
      end
      fill_q <= fill_q + (take ? FillW'(lanes) : '0) - (emit ? FillW'(emit_count) : '0);
      if (emit) begin
        head_q     <= !head_q;
        run_left_q <= run_end ? run_records_q : run_left_q - RunLeftW'(BlockRecords);
        if (job_end) begin
          open_q <= 1'b0;
        end
      end
      if (empty_job_o) begin
        open_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `QAE_ASSERT(BlockHeld, (block_valid_o && !block_ready_i && !clear_i) |=> (block_valid_o && $stable
                         (block_o)))
  `QAE_ASSERT(LanesPacked, key_valid_i |-> (key_i.valid & (key_i.valid + 1'b1)) == '0)
  `QAE_ASSERT(EmptyBeatOnlyAtEos, key_valid_i |-> (key_i.valid != '0 || key_i.eos))
  `QAE_ASSERT(FillBound, fill_q <= FillW'(Slots))
  `QAE_ASSERT(RunBoundaryOnBlock, emit |-> RunLeftW'(emit_count) <= run_left_q)

endmodule
