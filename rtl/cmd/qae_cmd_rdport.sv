// Read client RdCmd shared by the descriptor fetch and the table reader
//
// One request is outstanding at a time, and its beats go straight to the
// user that owns it. When a beat came back with an error we also wait for
// the matching error report of qae_axi (same tag) to get the address and
// response, whichever of the two arrives first.
module qae_cmd_rdport
  import qae_pkg::*;
  import qae_cmd_pkg::*;
#(
    parameter int unsigned Users = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic       [    Users-1:0]      req_valid_i,
    output logic       [    Users-1:0]      req_ready_o,
    input  line_addr_t [    Users-1:0]      req_addr_i,
    input  logic       [    Users-1:0][1:0] req_len_i,
    output logic       [    Users-1:0]      beat_valid_o,
    output logic       [ AxiDataW-1:0]      beat_data_o,
    output logic       [    Users-1:0]      done_o,
    output logic                            err_o,
    output logic       [         63:0]      err_detail_o,
    output logic                            busy_o,
    output logic                            rd_req_valid_o,
    input  logic                            rd_req_ready_i,
    output rd_req_t                         rd_req_o,
    input  logic                            rd_data_valid_i,
    output logic                            rd_data_ready_o,
    input  rd_data_t                        rd_data_i,
    input  logic                            rd_err_valid_i,
    input  logic       [RdClientW-1:0]      rd_err_client_i,
    input  axi_err_t                        rd_err_i
);

  `include "qae_assert.svh"

  localparam int unsigned UserW = (Users > 1) ? $clog2(Users) : 1;

  typedef enum logic [2:0] {
    PortIdle,
    PortReq,
    PortData,
    PortErr,
    PortDone
  } port_state_e;

  port_state_e              state_q;
  logic        [ UserW-1:0] owner_q;
  logic        [RdTagW-1:0] tag_q;
  logic        [       1:0] beats_left_q;
  logic                     beat_err_q;
  logic                     report_q;
  logic        [      63:0] detail_q;
  logic                     pick_valid;
  logic        [ UserW-1:0] pick;
  logic                     report_now;
  logic                     beat;
  logic                     beat_err;

  // Lowest index wins
  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int u = Users - 1; u >= 0; u--) begin
      if (req_valid_i[u]) begin
        pick_valid = 1'b1;
        pick       = UserW'(u);
      end
    end
  end

  always_comb begin
    req_ready_o = '0;
    if (state_q == PortIdle && pick_valid) req_ready_o[pick] = 1'b1;
  end

  // Error report of our own request
  assign report_now = rd_err_valid_i && (rd_err_client_i == RdClientW'(RdCmd))
      && (rd_err_i.tag == tag_q) && (state_q != PortIdle) && (state_q != PortDone);

  assign beat = rd_data_valid_i && (state_q == PortData);
  assign beat_err = beat_err_q || (beat && rd_data_i.err);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= PortIdle;
      owner_q        <= '0;
      tag_q          <= '0;
      beats_left_q   <= '0;
      beat_err_q     <= 1'b0;
      report_q       <= 1'b0;
      detail_q       <= '0;
      rd_req_valid_o <= 1'b0;
      rd_req_o       <= '0;
    end else begin
      if (report_now && !report_q) begin
        report_q <= 1'b1;
        detail_q <= axi_detail(rd_err_i.addr, rd_err_i.resp);
      end

      unique case (state_q)
        PortIdle: begin
          if (pick_valid) begin
            owner_q        <= pick;
            tag_q          <= tag_q + 1'b1;
            beats_left_q   <= req_len_i[pick];
            beat_err_q     <= 1'b0;
            report_q       <= 1'b0;
            rd_req_valid_o <= 1'b1;
            rd_req_o.addr  <= {req_addr_i[pick], LineShift'(0)};
            rd_req_o.len   <= req_len_i[pick];
            rd_req_o.tag   <= tag_q + 1'b1;
            state_q        <= PortReq;
          end
        end
        PortReq: begin
          if (rd_req_ready_i) begin
            rd_req_valid_o <= 1'b0;
            state_q        <= PortData;
          end
        end
        PortData: begin
          if (beat) begin
            beat_err_q   <= beat_err;
            beats_left_q <= beats_left_q - 1'b1;
            if (rd_data_i.last) begin
              state_q <= (beat_err && !report_q && !report_now) ? PortErr : PortDone;
            end
          end
        end
        PortErr: begin
          if (report_now) state_q <= PortDone;
        end
        PortDone: state_q <= PortIdle;
        default:  state_q <= PortIdle;
      endcase
    end
  end

  // Beats pass straight through, and the owner keeps them
  assign rd_data_ready_o = 1'b1;
  assign beat_data_o = rd_data_i.data;
  always_comb begin
    beat_valid_o = '0;
    beat_valid_o[owner_q] = beat;
    done_o = '0;
    done_o[owner_q] = (state_q == PortDone);
  end
  assign err_o = beat_err_q;
  assign err_detail_o = detail_q;
  assign busy_o = (state_q != PortIdle);

  // Assertions
  `QAE_ASSERT_HANDSHAKE(rdport_req, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `QAE_ASSERT(rdport_no_stray_beat, rd_data_valid_i |-> (state_q == PortData))
  `QAE_ASSERT(rdport_last_on_count, beat |-> (rd_data_i.last == (beats_left_q == '0)))
  `QAE_ASSERT(rdport_tag_matches, beat |-> (rd_data_i.tag == tag_q))
  `QAE_ASSERT(rdport_one_request, rd_req_valid_o |-> (state_q == PortReq))
  `QAE_ASSERT_ONEHOT0(rdport_one_done, done_o)
  `QAE_ASSERT_KNOWN(rdport_valid_known, {rd_req_valid_o, beat_valid_o, done_o})
  `QAE_COVER(rdport_error_before_beat, report_now && (state_q == PortData) && !beat)
  `QAE_COVER(rdport_error_after_beat, report_now && (state_q == PortErr))

endmodule
