// Spill unit: the encoder with its packer for the scatter, and the decoder for
// reload. The two sides share nothing, so a grace join can reload one
// partition while another is still being written.
`include "qae_assert.svh"

module qae_spill
  import qae_pkg::*;
#(
    parameter int unsigned BufferLines = 256
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            flush_i,
    // Encoder
    input  logic            enc_valid_i,
    output logic            enc_ready_o,
    input  spill_in_beat_t  enc_i,
    output logic            code_valid_o,
    input  logic            code_ready_i,
    output spill_out_beat_t code_o,
    output logic            enc_idle_o,
    // Decoder
    input  logic            start_i,
    input  logic            add_i,
    output logic            add_ready_o,
    input  logic            more_i,
    input  spill_src_t      src_i,
    output logic            rd_req_valid_o,
    input  logic            rd_req_ready_i,
    output rd_req_t         rd_req_o,
    input  logic            rd_data_valid_i,
    output logic            rd_data_ready_o,
    input  rd_data_t        rd_data_i,
    output logic            key_valid_o,
    input  logic            key_ready_i,
    output key_beat_t       key_o,
    output logic            done_o,
    output logic            busy_o,
    output logic            err_o
);

  qae_spill_enc u_enc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (enc_valid_i),
      .in_ready_o (enc_ready_o),
      .in_i       (enc_i),
      .out_valid_o(code_valid_o),
      .out_ready_i(code_ready_i),
      .out_o      (code_o),
      .idle_o     (enc_idle_o)
  );

  qae_spill_dec #(
      .BufferLines(BufferLines)
  ) u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (start_i),
      .add_i          (add_i),
      .add_ready_o    (add_ready_o),
      .more_i         (more_i),
      .src_i          (src_i),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_ready_o(rd_data_ready_o),
      .rd_data_i      (rd_data_i),
      .out_valid_o    (key_valid_o),
      .out_ready_i    (key_ready_i),
      .out_o          (key_o),
      .done_o         (done_o),
      .busy_o         (busy_o),
      .err_o          (err_o)
  );

  `QAE_ASSERT_KNOWN(CodeValidKnown, code_valid_o)
  `QAE_ASSERT_KNOWN(KeyValidKnown, key_valid_o)

endmodule
