`timescale 1ns / 1ps

module tb_gate_reset;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic ready = 1'b0;
  logic hold = 1'b0;
  logic check = 1'b0;
  int unknown;

  always #1 i_clk = !i_clk;

  // The harness is written by scripts/gate.sh from the netlist's ports. It
  // holds every valid input low, drives every ready input from ready and
  // leaves the other inputs unknown. It counts the samples of valid and ready
  // outputs that are not low while hold is set, and of control outputs (every
  // output but the payload of a valid) that are unknown while check is set.
  tb_gate_harness u_harness (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ready(ready),
      .i_hold(hold),
      .i_check(check),
      .o_unknown(unknown)
  );

  // the first two edges of reset clear the flops
  initial begin
    repeat (2) @(posedge i_clk);
    #0.5 hold = 1'b1;
    repeat (RESET_CYCLES - 2) @(posedge i_clk);
    #0.5 i_rst_n = 1'b1;
    hold = 1'b0;
    ready = 1'b1;
    check = 1'b1;
    repeat (CHECK_CYCLES) @(posedge i_clk);
    #0.5 check = 1'b0;

    if (u_harness.CONTROLS == 0) $display("TEST FAILED: the netlist has no control output");
    else if (unknown == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d control output samples not low in reset or unknown after it", unknown);
    $finish;
  end

endmodule
