// AXI4-Lite slave of the register file
//
// We hold one write (AW and W in either order) and one read at a time. A
// complete write is committed to the register file the cycle after its last
// channel handshake, and a read samples the register file the cycle after its
// AR handshake, so a read and a write accepted in one cycle return the value
// from before the write.
module qae_cmd_axil
  import qae_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Address bits [1:0] are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,
    output logic                 wr_en_o,
    output logic [AxilAddrW-1:0] wr_addr_o,
    output logic [AxilDataW-1:0] wr_data_o,
    output logic                 rd_en_o,
    output logic [AxilAddrW-1:0] rd_addr_o,
    input  logic [AxilDataW-1:0] rd_data_i
);

  `include "qae_assert.svh"

  logic                 live_q;
  logic                 aw_held_q;
  logic                 w_held_q;
  logic                 w_full_q;
  logic                 ar_held_q;
  logic [AxilAddrW-1:0] aw_addr_q;
  logic [AxilDataW-1:0] w_data_q;
  logic [AxilAddrW-1:0] ar_addr_q;
  logic                 bvalid_q;
  logic                 rvalid_q;
  logic [AxilDataW-1:0] rdata_q;

  logic                 aw_take;
  logic                 w_take;
  logic                 ar_take;
  logic                 wr_commit;

  // Ready only from flops, low in reset and in the first cycle after it
  assign s_axil_awready_o = live_q && !aw_held_q && !bvalid_q;
  assign s_axil_wready_o = live_q && !w_held_q && !bvalid_q;
  assign s_axil_arready_o = live_q && !ar_held_q && !rvalid_q;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign wr_commit = aw_held_q && w_held_q;

  // Register file side
  assign wr_en_o = wr_commit && w_full_q;
  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;
  assign rd_en_o = ar_held_q;
  assign rd_addr_o = ar_addr_q;

  // Responses
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = AxiRespOkay;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o = AxiRespOkay;
  assign s_axil_rdata_o = rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      w_full_q  <= 1'b0;
      ar_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_data_q  <= '0;
      ar_addr_q <= '0;
      bvalid_q  <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
    end else begin
      live_q <= 1'b1;

      // Write channels
      if (aw_take) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= {s_axil_awaddr_i[AxilAddrW-1:2], 2'b00};
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_full_q <= &s_axil_wstrb_i;
      end
      if (wr_commit) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        bvalid_q  <= 1'b1;
      end else if (bvalid_q && s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end

      // Read channels
      if (ar_take) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= {s_axil_araddr_i[AxilAddrW-1:2], 2'b00};
      end
      if (ar_held_q) begin
        ar_held_q <= 1'b0;
        rvalid_q  <= 1'b1;
        rdata_q   <= rd_data_i;
      end else if (rvalid_q && s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // Assertions
  `QAE_ASSERT_HANDSHAKE(axil_b, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `QAE_ASSERT_HANDSHAKE(axil_r, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rresp_o, s_axil_rdata_o})
  `QAE_ASSERT(axil_one_write, wr_commit |-> !bvalid_q)
  `QAE_ASSERT(axil_one_read, ar_held_q |-> !rvalid_q)
  `QAE_ASSERT_KNOWN(axil_ready_known, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o})
  `QAE_ASSERT_KNOWN(axil_valid_known, {s_axil_bvalid_o, s_axil_rvalid_o})
  `QAE_COVER(axil_read_meets_write, ar_take && (aw_take || w_take))

endmodule
