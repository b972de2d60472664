interface tb_ocn_be_if (
    input logic clk,
    input logic rst_n
);
  import ocn_pkg::*;
  import tb_ocn_check_pkg::*;

  logic cmd_valid;
  logic cmd_ready;
  be_cmd_t cmd;
  logic xfer_valid;
  logic xfer_ready;
  xfer_msg_t xfer;
  logic done_valid;
  logic done_ready;
  xfer_done_t done;

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ))
  else tb_fail("back-end command changed before its handshake");

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=> done_valid && $stable(
      done
  ))
  else tb_fail("back-end transfer done changed before its handshake");

  a_xfer_drive :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_valid && !xfer_ready |=> xfer_valid && $stable(
      xfer
  ))
  else tb_fail("back-end model transfer message changed before its handshake");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !cmd_valid && !xfer_ready && !done_valid)
  else tb_fail("back-end port valid or ready high during reset");

  a_reset_ready :
  assert property (@(posedge clk) !rst_n ##1 rst_n |=> xfer_ready)
  else tb_fail("o_be_xfer_ready low in the first cycle after reset");

endinterface
