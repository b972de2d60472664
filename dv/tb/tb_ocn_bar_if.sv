interface tb_ocn_bar_if (
    input logic clk,
    input logic rst_n
);
  import tb_ocn_check_pkg::*;

  logic awvalid;
  logic awready;
  logic [7:0] awid;
  logic [ocn_pkg::BAR_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [7:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [7:0] arid;
  logic [ocn_pkg::BAR_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [7:0] rid;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else tb_fail("BAR R changed before its handshake");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else tb_fail("BAR B changed before its handshake");

  a_aw_drive :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen}
  ))
  else tb_fail("BAR driver AW changed before its handshake");

  a_ar_drive :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen}
  ))
  else tb_fail("BAR driver AR changed before its handshake");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !awready && !wready && !arready && !bvalid && !rvalid)
  else tb_fail("BAR valid or ready high during reset");

  a_reset_ready :
  assert property (@(posedge clk) !rst_n ##1 rst_n |=> awready && wready && arready)
  else tb_fail("BAR awready, wready or arready low in the first cycle after reset");

endinterface
