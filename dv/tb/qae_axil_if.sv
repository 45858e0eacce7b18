// AXI4-Lite master used by the firmware model
// Register addresses arrive as 32-bit integers and irq_i is read by the
// firmware model through the virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
interface qae_axil_if
  import qae_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic irq_i
);

  logic            [AxilAddrW-1:0] awaddr;
  logic                            awvalid;
  logic                            awready;
  logic            [AxilDataW-1:0] wdata;
  logic            [          3:0] wstrb;
  logic                            wvalid;
  logic                            wready;
  logic            [          1:0] bresp;
  logic                            bvalid;
  logic                            bready;
  logic            [AxilAddrW-1:0] araddr;
  logic                            arvalid;
  logic                            arready;
  logic            [AxilDataW-1:0] rdata;
  logic            [          1:0] rresp;
  logic                            rvalid;
  logic                            rready;

  // Percentage of cycles in which bready and rready are offered, and the
  // largest random gap between presenting AW and W
  int unsigned                     ready_pct = 90;
  int unsigned                     skew_max = 3;

  longint unsigned                 cycle = 0;
  longint unsigned                 aw_accept_cycle = 0;
  longint unsigned                 w_accept_cycle = 0;
  longint unsigned                 ar_accept_cycle = 0;
  bit                              wr_busy = 1'b0;
  bit                              rd_busy = 1'b0;

  initial begin
    awaddr  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic bit offer();
    return $urandom_range(99, 0) < ready_pct;
  endfunction

  // Tasks drive on the falling edge and sample on the rising edge. A call made
  // while the clock is low presents its request in that same cycle, which the
  // reset tests rely on. Both tasks give up with ok clear when reset asserts.

  task automatic write(input int unsigned addr, input bit [31:0] data, input bit [3:0] strb,
                       output bit ok);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned count;
    bit          aw_done;
    bit          w_done;

    while (wr_busy) @(negedge clk_i);
    wr_busy = 1'b1;
    if (clk_i !== 1'b0) @(negedge clk_i);
    ok       = 1'b1;
    aw_delay = $urandom_range(skew_max, 0);
    w_delay  = $urandom_range(skew_max, 0);
    if ($urandom_range(1, 0) == 0) aw_delay = 0;
    else w_delay = 0;
    aw_done = 1'b0;
    w_done  = 1'b0;
    count   = 0;
    awaddr  = AxilAddrW'(addr);
    wdata   = data;
    wstrb   = strb;

    // Address and data
    forever begin
      awvalid = !aw_done && count >= aw_delay;
      wvalid  = !w_done && count >= w_delay;
      @(posedge clk_i);
      if (!rst_ni) begin
        ok = 1'b0;
        break;
      end
      if (awvalid && awready) begin
        aw_done = 1'b1;
        aw_accept_cycle = cycle;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        w_accept_cycle = cycle;
      end
      @(negedge clk_i);
      count++;
      if (aw_done && w_done) break;
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;

    // Response
    while (ok) begin
      bready = offer();
      @(posedge clk_i);
      if (!rst_ni) begin
        ok = 1'b0;
        break;
      end
      if (bvalid && bready) begin
        if (bresp !== AxiRespOkay) ok = 1'b0;
        @(negedge clk_i);
        break;
      end
      @(negedge clk_i);
    end
    bready  = 1'b0;
    wr_busy = 1'b0;
  endtask

  task automatic read(input int unsigned addr, output bit [31:0] data, output bit ok);
    while (rd_busy) @(negedge clk_i);
    rd_busy = 1'b1;
    if (clk_i !== 1'b0) @(negedge clk_i);
    ok      = 1'b1;
    data    = '0;
    araddr  = AxilAddrW'(addr);
    arvalid = 1'b1;

    // Address
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        ok = 1'b0;
        break;
      end
      if (arready) begin
        ar_accept_cycle = cycle;
        @(negedge clk_i);
        break;
      end
      @(negedge clk_i);
    end
    arvalid = 1'b0;

    // Data
    while (ok) begin
      rready = offer();
      @(posedge clk_i);
      if (!rst_ni) begin
        ok = 1'b0;
        break;
      end
      if (rvalid && rready) begin
        if ($isunknown(rdata) || rresp !== AxiRespOkay) ok = 1'b0;
        data = rdata;
        @(negedge clk_i);
        break;
      end
      @(negedge clk_i);
    end
    rready  = 1'b0;
    rd_busy = 1'b0;
  endtask

endinterface
