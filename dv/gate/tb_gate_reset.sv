`timescale 1ns / 1ps

module tb_gate_reset;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_bar_awvalid;
  logic i_bar_wvalid;
  logic i_bar_bready;
  logic i_bar_arvalid;
  logic i_bar_rready;
  logic i_host_awready;
  logic i_host_wready;
  logic i_host_bvalid;
  logic i_host_arready;
  logic i_host_rvalid;
  logic i_buf_awready;
  logic i_buf_wready;
  logic i_buf_bvalid;
  logic i_buf_arready;
  logic i_buf_rvalid;
  logic i_fw_adm_ready;
  logic i_fw_ctl_valid;
  logic i_fw_ctl_rsp_ready;
  logic i_fw_xfer_valid;
  logic i_fw_done_ready;
  logic i_fw_evt_ready;
  logic i_be_cmd_ready;
  logic i_be_xfer_valid;
  logic i_be_done_ready;
  logic [23:0] controls;
  int errors = 0;

  always #1 i_clk = !i_clk;

  // Data inputs are left open, so they read as unknown like every flop.
  ocn_top u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_bar_awvalid(i_bar_awvalid),
      .i_bar_wvalid(i_bar_wvalid),
      .i_bar_bready(i_bar_bready),
      .i_bar_arvalid(i_bar_arvalid),
      .i_bar_rready(i_bar_rready),
      .i_host_awready(i_host_awready),
      .i_host_wready(i_host_wready),
      .i_host_bvalid(i_host_bvalid),
      .i_host_arready(i_host_arready),
      .i_host_rvalid(i_host_rvalid),
      .i_buf_awready(i_buf_awready),
      .i_buf_wready(i_buf_wready),
      .i_buf_bvalid(i_buf_bvalid),
      .i_buf_arready(i_buf_arready),
      .i_buf_rvalid(i_buf_rvalid),
      .i_fw_adm_ready(i_fw_adm_ready),
      .i_fw_ctl_valid(i_fw_ctl_valid),
      .i_fw_ctl_rsp_ready(i_fw_ctl_rsp_ready),
      .i_fw_xfer_valid(i_fw_xfer_valid),
      .i_fw_done_ready(i_fw_done_ready),
      .i_fw_evt_ready(i_fw_evt_ready),
      .i_be_cmd_ready(i_be_cmd_ready),
      .i_be_xfer_valid(i_be_xfer_valid),
      .i_be_done_ready(i_be_done_ready),
      .o_bar_awready(controls[0]),
      .o_bar_wready(controls[1]),
      .o_bar_bvalid(controls[2]),
      .o_bar_arready(controls[3]),
      .o_bar_rvalid(controls[4]),
      .o_host_awvalid(controls[5]),
      .o_host_wvalid(controls[6]),
      .o_host_bready(controls[7]),
      .o_host_arvalid(controls[8]),
      .o_host_rready(controls[9]),
      .o_buf_awvalid(controls[10]),
      .o_buf_wvalid(controls[11]),
      .o_buf_bready(controls[12]),
      .o_buf_arvalid(controls[13]),
      .o_buf_rready(controls[14]),
      .o_fw_adm_valid(controls[15]),
      .o_fw_ctl_ready(controls[16]),
      .o_fw_ctl_rsp_valid(controls[17]),
      .o_fw_xfer_ready(controls[18]),
      .o_fw_done_valid(controls[19]),
      .o_fw_evt_valid(controls[20]),
      .o_be_cmd_valid(controls[21]),
      .o_be_xfer_ready(controls[22]),
      .o_be_done_valid(controls[23]),
      .i_msix_en('0),
      .i_func_mask('0)
  );

  function automatic string control_name(int index);
    case (index)
      0: return "o_bar_awready";
      1: return "o_bar_wready";
      2: return "o_bar_bvalid";
      3: return "o_bar_arready";
      4: return "o_bar_rvalid";
      5: return "o_host_awvalid";
      6: return "o_host_wvalid";
      7: return "o_host_bready";
      8: return "o_host_arvalid";
      9: return "o_host_rready";
      10: return "o_buf_awvalid";
      11: return "o_buf_wvalid";
      12: return "o_buf_bready";
      13: return "o_buf_arvalid";
      14: return "o_buf_rready";
      15: return "o_fw_adm_valid";
      16: return "o_fw_ctl_ready";
      17: return "o_fw_ctl_rsp_valid";
      18: return "o_fw_xfer_ready";
      19: return "o_fw_done_valid";
      20: return "o_fw_evt_valid";
      21: return "o_be_cmd_valid";
      22: return "o_be_xfer_ready";
      23: return "o_be_done_valid";
      default: return "?";
    endcase
  endfunction

  initial begin
    // no transfers offered, every response taken once out of reset
    i_bar_awvalid = 1'b0;
    i_bar_wvalid = 1'b0;
    i_bar_arvalid = 1'b0;
    i_host_bvalid = 1'b0;
    i_host_rvalid = 1'b0;
    i_buf_bvalid = 1'b0;
    i_buf_rvalid = 1'b0;
    i_fw_ctl_valid = 1'b0;
    i_fw_xfer_valid = 1'b0;
    i_be_xfer_valid = 1'b0;
    i_bar_bready = 1'b0;
    i_bar_rready = 1'b0;
    i_host_awready = 1'b0;
    i_host_wready = 1'b0;
    i_host_arready = 1'b0;
    i_buf_awready = 1'b0;
    i_buf_wready = 1'b0;
    i_buf_arready = 1'b0;
    i_fw_adm_ready = 1'b0;
    i_fw_ctl_rsp_ready = 1'b0;
    i_fw_done_ready = 1'b0;
    i_fw_evt_ready = 1'b0;
    i_be_cmd_ready = 1'b0;
    i_be_done_ready = 1'b0;
    repeat (RESET_CYCLES) @(posedge i_clk);
    #0.5 i_rst_n = 1'b1;
    i_bar_bready = 1'b1;
    i_bar_rready = 1'b1;
    i_host_awready = 1'b1;
    i_host_wready = 1'b1;
    i_host_arready = 1'b1;
    i_buf_awready = 1'b1;
    i_buf_wready = 1'b1;
    i_buf_arready = 1'b1;
    i_fw_adm_ready = 1'b1;
    i_fw_ctl_rsp_ready = 1'b1;
    i_fw_done_ready = 1'b1;
    i_fw_evt_ready = 1'b1;
    i_be_cmd_ready = 1'b1;
    i_be_done_ready = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(negedge i_clk);
      for (int index = 0; index < $bits(controls); index++) begin
        if (controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
          if (errors < 20) $display("%0t: %s is %b after reset", $time, control_name(index), controls[index]);
          errors++;
        end
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d unknown control output samples", errors);
    $finish;
  end

endmodule
