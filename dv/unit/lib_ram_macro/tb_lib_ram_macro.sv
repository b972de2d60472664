module tb_lib_ram_macro;

  localparam int CASES = 11;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic             clk;
  logic [CASES-1:0] done;
  int               errors       [CASES];
  int               cycle;
  int               shape_errors;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #5 clk = ~clk;

  tb_lib_ram_1r1w_harness #(
      .WIDTH(12),
      .DEPTH(4096)
  ) u_case0 (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_lib_ram_1r1w_harness #(
      .WIDTH(23),
      .DEPTH(1088)
  ) u_case1 (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_lib_ram_1r1w_harness #(
      .WIDTH(531),
      .DEPTH(16)
  ) u_case2 (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  tb_lib_ram_1r1w_harness #(
      .WIDTH(2),
      .DEPTH(4096)
  ) u_case3 (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  tb_lib_ram_1r1w_harness #(
      .WIDTH(46),
      .DEPTH(300)
  ) u_case4 (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  tb_lib_ram_1rw_harness #(
      .WIDTH(32),
      .DEPTH(1024)
  ) u_case5 (
      .i_clk   (clk),
      .o_done  (done[5]),
      .o_errors(errors[5])
  );

  tb_lib_ram_1rw_harness #(
      .WIDTH(300),
      .DEPTH(300)
  ) u_case6 (
      .i_clk   (clk),
      .o_done  (done[6]),
      .o_errors(errors[6])
  );

  tb_lib_ram_1rw_harness #(
      .WIDTH(9),
      .DEPTH(4096)
  ) u_case7 (
      .i_clk   (clk),
      .o_done  (done[7]),
      .o_errors(errors[7])
  );

  // more than 8 banks, so the write data goes out in bank groups
  tb_lib_ram_1r1w_harness #(
      .WIDTH(40),
      .DEPTH(4096)
  ) u_case8 (
      .i_clk   (clk),
      .o_done  (done[8]),
      .o_errors(errors[8])
  );

  tb_lib_ram_1r1w_harness #(
      .WIDTH(16),
      .DEPTH(8192)
  ) u_case9 (
      .i_clk   (clk),
      .o_done  (done[9]),
      .o_errors(errors[9])
  );

  // a deep array under the flop limit
  tb_lib_ram_1r1w_harness #(
      .WIDTH(23),
      .DEPTH(64)
  ) u_case10 (
      .i_clk   (clk),
      .o_done  (done[10]),
      .o_errors(errors[10])
  );

  // macro, banks, slices and fold chosen for each shape
  // A case that fell back to flops has no g_macro scope and does not build.
  task automatic check_shape(string name, int kind, int kind_want, int banks, int banks_want,
                             int slices, int slices_want, int fold, int fold_want);
    if (kind != kind_want || banks != banks_want || slices != slices_want || fold != fold_want) begin
      $display("%s: macro kind %0d, %0d banks, %0d slices, fold %0d; expected %0d, %0d, %0d, %0d",
               name, kind, banks, slices, fold, kind_want, banks_want, slices_want, fold_want);
      shape_errors++;
    end
  endtask

  initial begin
    shape_errors = 0;
    check_shape("u_case0", u_case0.u_dut.g_macro.KIND, 0, u_case0.u_dut.g_macro.BANKS, 8,
                u_case0.u_dut.g_macro.SLICES, 1, u_case0.u_dut.g_macro.FOLD, 4);
    check_shape("u_case1", u_case1.u_dut.g_macro.KIND, 0, u_case1.u_dut.g_macro.BANKS, 5,
                u_case1.u_dut.g_macro.SLICES, 1, u_case1.u_dut.g_macro.FOLD, 2);
    check_shape("u_case2", u_case2.u_dut.g_macro.KIND, 0, u_case2.u_dut.g_macro.BANKS, 1,
                u_case2.u_dut.g_macro.SLICES, 9, u_case2.u_dut.g_macro.FOLD, 1);
    check_shape("u_case3", u_case3.u_dut.g_macro.KIND, 0, u_case3.u_dut.g_macro.BANKS, 1,
                u_case3.u_dut.g_macro.SLICES, 1, u_case3.u_dut.g_macro.FOLD, 32);
    check_shape("u_case4", u_case4.u_dut.g_macro.KIND, 0, u_case4.u_dut.g_macro.BANKS, 3,
                u_case4.u_dut.g_macro.SLICES, 1, u_case4.u_dut.g_macro.FOLD, 1);
    check_shape("u_case5", u_case5.u_dut.g_macro.KIND, 2, u_case5.u_dut.g_macro.BANKS, 1,
                u_case5.u_dut.g_macro.SLICES, 1, 1, 1);
    check_shape("u_case6", u_case6.u_dut.g_macro.KIND, 1, u_case6.u_dut.g_macro.BANKS, 2,
                u_case6.u_dut.g_macro.SLICES, 2, 1, 1);
    check_shape("u_case7", u_case7.u_dut.g_macro.KIND, 2, u_case7.u_dut.g_macro.BANKS, 2,
                u_case7.u_dut.g_macro.SLICES, 1, 1, 1);
    check_shape("u_case8", u_case8.u_dut.g_macro.KIND, 0, u_case8.u_dut.g_macro.BANKS, 32,
                u_case8.u_dut.g_macro.SLICES, 1, u_case8.u_dut.g_macro.FOLD, 1);
    check_shape("u_case9", u_case9.u_dut.g_macro.KIND, 0, u_case9.u_dut.g_macro.BANKS, 16,
                u_case9.u_dut.g_macro.SLICES, 1, u_case9.u_dut.g_macro.FOLD, 4);
    check_shape("u_case10", u_case10.u_dut.g_macro.KIND, 0, u_case10.u_dut.g_macro.BANKS, 1,
                u_case10.u_dut.g_macro.SLICES, 1, u_case10.u_dut.g_macro.FOLD, 2);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (done == '1) begin
      if (errors.sum() == 0 && shape_errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d mismatches, %0d shapes wrong", errors.sum(), shape_errors);
      end
      $finish;
    end else if (cycle == WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at %0d cycles, %0d mismatches", cycle, errors.sum());
      $finish;
    end
  end

endmodule
