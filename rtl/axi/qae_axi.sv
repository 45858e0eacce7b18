`include "qae_assert.svh"

// AXI4 master of the engine. It holds the read engine with its reorder
// buffer, the write engine and the byte counters of the job clients. Every
// client port stays closed until the cycle after reset is released.
module qae_axi
  import qae_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Job control
    input  logic                        abort_i,
    input  logic                        cnt_clear_i,
    output logic     [            63:0] bytes_rd_o,
    output logic     [            63:0] bytes_wr_o,
    output logic     [            63:0] bytes_out_o,
    // Read clients
    input  logic     [NumRdClients-1:0] rd_req_valid_i,
    output logic     [NumRdClients-1:0] rd_req_ready_o,
    input  rd_req_t  [NumRdClients-1:0] rd_req_i,
    output logic     [NumRdClients-1:0] rd_data_valid_o,
    input  logic     [NumRdClients-1:0] rd_data_ready_i,
    output rd_data_t [NumRdClients-1:0] rd_data_o,
    output logic     [NumRdClients-1:0] rd_idle_o,
    // Write clients
    input  logic     [NumWrClients-1:0] wr_req_valid_i,
    output logic     [NumWrClients-1:0] wr_req_ready_o,
    input  wr_req_t  [NumWrClients-1:0] wr_req_i,
    input  logic     [NumWrClients-1:0] wr_data_valid_i,
    output logic     [NumWrClients-1:0] wr_data_ready_o,
    input  wr_data_t [NumWrClients-1:0] wr_data_i,
    output logic     [NumWrClients-1:0] wr_idle_o,
    // Error reports
    output logic                        rd_err_valid_o,
    output logic     [   RdClientW-1:0] rd_err_client_o,
    output axi_err_t                    rd_err_o,
    output logic                        wr_err_valid_o,
    output logic     [   WrClientW-1:0] wr_err_client_o,
    output axi_err_t                    wr_err_o,
    // AXI4 master
    output logic     [      AxiIdW-1:0] m_axi_awid_o,
    output logic     [    AxiAddrW-1:0] m_axi_awaddr_o,
    output logic     [             7:0] m_axi_awlen_o,
    output logic     [             2:0] m_axi_awsize_o,
    output logic     [             1:0] m_axi_awburst_o,
    output logic     [             3:0] m_axi_awcache_o,
    output logic     [             2:0] m_axi_awprot_o,
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic     [    AxiDataW-1:0] m_axi_wdata_o,
    output logic     [    AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    input  logic     [      AxiIdW-1:0] m_axi_bid_i,
    input  logic     [             1:0] m_axi_bresp_i,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    output logic     [      AxiIdW-1:0] m_axi_arid_o,
    output logic     [    AxiAddrW-1:0] m_axi_araddr_o,
    output logic     [             7:0] m_axi_arlen_o,
    output logic     [             2:0] m_axi_arsize_o,
    output logic     [             1:0] m_axi_arburst_o,
    output logic     [             3:0] m_axi_arcache_o,
    output logic     [             2:0] m_axi_arprot_o,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    input  logic     [      AxiIdW-1:0] m_axi_rid_i,
    input  logic     [    AxiDataW-1:0] m_axi_rdata_i,
    input  logic     [             1:0] m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o
);

  import qae_axi_pkg::*;

  // Port enable, low in reset and in the first cycle after it
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Read engine
  logic rd_job_beat;

  qae_axi_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_q),
      .abort_i        (abort_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_i       (rd_req_i),
      .rd_data_valid_o(rd_data_valid_o),
      .rd_data_ready_i(rd_data_ready_i),
      .rd_data_o      (rd_data_o),
      .rd_idle_o      (rd_idle_o),
      .job_beat_o     (rd_job_beat),
      .rd_err_valid_o (rd_err_valid_o),
      .rd_err_client_o(rd_err_client_o),
      .rd_err_o       (rd_err_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  assign m_axi_arsize_o  = AxiSizeLine;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arcache_o = AxiCacheNormal;
  assign m_axi_arprot_o  = AxiProtData;

  // Write engine
  logic wr_job_bytes_valid;
  logic wr_job_bytes_out;
  logic [BeatBytesW-1:0] wr_job_bytes;

  qae_axi_wr u_wr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable_q),
      .abort_i          (abort_i),
      .wr_req_valid_i   (wr_req_valid_i),
      .wr_req_ready_o   (wr_req_ready_o),
      .wr_req_i         (wr_req_i),
      .wr_data_valid_i  (wr_data_valid_i),
      .wr_data_ready_o  (wr_data_ready_o),
      .wr_data_i        (wr_data_i),
      .wr_idle_o        (wr_idle_o),
      .job_bytes_valid_o(wr_job_bytes_valid),
      .job_bytes_out_o  (wr_job_bytes_out),
      .job_bytes_o      (wr_job_bytes),
      .wr_err_valid_o   (wr_err_valid_o),
      .wr_err_client_o  (wr_err_client_o),
      .wr_err_o         (wr_err_o),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o)
  );

  assign m_axi_awsize_o  = AxiSizeLine;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awcache_o = AxiCacheNormal;
  assign m_axi_awprot_o  = AxiProtData;

  // Byte counters of the job clients
  qae_axi_bytecnt #(
      .IncW(BeatBytesW)
  ) u_rd_bytes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (cnt_clear_i),
      .inc_valid_i(rd_job_beat),
      .inc_i      (BeatBytesW'(AxiStrbW)),
      .count_o    (bytes_rd_o)
  );

  qae_axi_bytecnt #(
      .IncW(BeatBytesW)
  ) u_wr_bytes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (cnt_clear_i),
      .inc_valid_i(wr_job_bytes_valid),
      .inc_i      (wr_job_bytes),
      .count_o    (bytes_wr_o)
  );

  // Bytes of the result writer alone, which give the records written
  qae_axi_bytecnt #(
      .IncW(BeatBytesW)
  ) u_out_bytes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (cnt_clear_i),
      .inc_valid_i(wr_job_bytes_valid && wr_job_bytes_out),
      .inc_i      (wr_job_bytes),
      .count_o    (bytes_out_o)
  );

  // Reset behaviour at the ports
  `QAE_ASSERT(
      AxiClosedAfterReset,
      enable_q || !(m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o || m_axi_rready_o || m_axi_bready_o || (rd_req_ready_o != '0) || (wr_req_ready_o != '0) || (wr_data_ready_o != '0)))
  `QAE_ASSERT_KNOWN(AxiValidKnown, {m_axi_arvalid_o, m_axi_awvalid_o, m_axi_wvalid_o})
  `QAE_ASSERT_KNOWN(AxiReadyKnown, {m_axi_rready_o, m_axi_bready_o})

endmodule
