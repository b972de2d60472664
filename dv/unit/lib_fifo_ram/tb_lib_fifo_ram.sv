module tb_lib_fifo_ram;

  localparam int CASES = 5;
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

  tb_lib_fifo_harness #(
      .WIDTH  (16),
      .DEPTH  (16),
      .USE_RAM(1'b1)
  ) u_case0 (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_lib_fifo_harness #(
      .WIDTH  (8),
      .DEPTH  (5),
      .USE_RAM(1'b1)
  ) u_case1 (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_lib_fifo_harness #(
      .WIDTH  (32),
      .DEPTH  (1),
      .USE_RAM(1'b1)
  ) u_case2 (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  tb_lib_fifo_harness #(
      .WIDTH  (3),
      .DEPTH  (2),
      .USE_RAM(1'b1)
  ) u_case3 (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  tb_lib_fifo_harness #(
      .WIDTH  (40),
      .DEPTH  (64),
      .USE_RAM(1'b1)
  ) u_case4 (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_errors(errors[4])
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
