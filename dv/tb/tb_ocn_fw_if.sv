interface tb_ocn_fw_if (
    input logic clk,
    input logic rst_n
);
  import ocn_pkg::*;
  import tb_ocn_check_pkg::*;

  logic adm_valid;
  logic adm_ready;
  adm_cmd_t adm;
  logic ctl_valid;
  logic ctl_ready;
  ctl_req_t ctl;
  logic ctl_rsp_valid;
  logic ctl_rsp_ready;
  ctl_rsp_t ctl_rsp;
  logic xfer_valid;
  logic xfer_ready;
  xfer_msg_t xfer;
  logic done_valid;
  logic done_ready;
  xfer_done_t done;
  logic evt_valid;
  logic evt_ready;
  evt_t evt;

  a_adm_hold :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid && !adm_ready |=> adm_valid && $stable(
      adm
  ))
  else tb_fail("admin command changed before its handshake");

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_rsp_valid && !ctl_rsp_ready |=> ctl_rsp_valid && $stable(
      ctl_rsp
  ))
  else tb_fail("control response changed before its handshake");

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=> done_valid && $stable(
      done
  ))
  else tb_fail("firmware transfer done changed before its handshake");

  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ))
  else tb_fail("event changed before its handshake");

  a_ctl_drive :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_valid && !ctl_ready |=> ctl_valid && $stable(
      ctl
  ))
  else tb_fail("firmware model control request changed before its handshake");

  a_xfer_drive :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_valid && !xfer_ready |=> xfer_valid && $stable(
      xfer
  ))
  else tb_fail("firmware model transfer message changed before its handshake");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !adm_valid && !ctl_ready && !ctl_rsp_valid && !xfer_ready && !done_valid && !evt_valid)
  else tb_fail("firmware port valid or ready high during reset");

  a_reset_ready :
  assert property (@(posedge clk) !rst_n ##1 rst_n |=> ctl_ready && xfer_ready)
  else tb_fail("o_fw_ctl_ready or o_fw_xfer_ready low in the first cycle after reset");

endinterface
