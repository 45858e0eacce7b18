// Unit testbench of the qae_axi byte counter across carries of its low word
module tb_qae_axi_bytecnt;

  // A wide increment reaches a carry every few hundred cycles. The carry path
  // of the counter is the same for every increment width.
  localparam int unsigned IncW = 26;
  localparam int unsigned Cycles = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic inc_valid = 1'b0;
  logic [IncW-1:0] inc = '0;
  logic [63:0] count;

  always #5 clk = ~clk;

  qae_axi_bytecnt #(
      .IncW(IncW)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .inc_valid_i(inc_valid),
      .inc_i      (inc),
      .count_o    (count)
  );

  task automatic fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1);
  endtask

  // Reference count, compared with the output in every cycle
  initial begin
    longint unsigned expected;
    int unsigned carries;
    int unsigned clears;
    int unsigned seed;
    bit carried;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    expected = 0;
    carries  = 0;
    clears   = 0;
    carried  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      bit valid;
      bit do_clear;
      logic [IncW-1:0] bytes;
      valid = $urandom_range(0, 3) != 0;
      bytes = IncW'($urandom());

      // A clear in the cycle after every fifth carry
      do_clear = carried && (carries % 5 == 0);
      clear <= do_clear;
      inc_valid <= valid;
      inc <= bytes;
      @(posedge clk);
      carried = 1'b0;
      if (do_clear) begin
        expected = 0;
        clears++;
      end else if (valid) begin
        carried = (33'(expected[31:0]) + 33'(bytes)) >> 32 != 0;
        expected += 64'(bytes);
        if (carried) carries++;
      end
      #1;
      if (count !== expected) begin
        $display("  cycle %0d: count 0x%016h, expected 0x%016h", cycle, count, expected);
        fail("count differs from the reference");
      end
    end

    if (carries < 20 || clears < 3)
      fail($sformatf("only %0d carries and %0d clears", carries, clears));
    $display("%0d cycles, %0d carries, %0d clears", Cycles, carries, clears);
    $display("TEST PASSED");
    $finish;
  end

endmodule
