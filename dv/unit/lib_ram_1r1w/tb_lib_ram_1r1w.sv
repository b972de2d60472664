module tb_lib_ram_1r1w;

  localparam int CASES = 4;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic             clk;
  logic [CASES-1:0] done;
  int               errors[CASES];
  int               cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #5 clk = ~clk;

  tb_lib_ram_1r1w_harness #(
      .WIDTH(32),
      .DEPTH(64)
  ) u_case0 (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_lib_ram_1r1w_harness #(
      .WIDTH(7),
      .DEPTH(5)
  ) u_case1 (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_lib_ram_1r1w_harness #(
      .WIDTH(130),
      .DEPTH(16)
  ) u_case2 (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  tb_lib_ram_1r1w_harness #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_case3 (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (done == '1) begin
      if (errors.sum() == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d mismatches", errors.sum());
      end
      $finish;
    end else if (cycle == WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at %0d cycles, %0d mismatches", cycle, errors.sum());
      $finish;
    end
  end

endmodule
