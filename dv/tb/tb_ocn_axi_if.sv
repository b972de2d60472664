interface tb_ocn_axi_if (
    input logic clk,
    input logic rst_n
);
  import tb_ocn_check_pkg::*;

  // host port rules apply when set, buffer port rules otherwise
  logic host_port;

  logic awvalid;
  logic awready;
  logic [7:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [ocn_pkg::FUNC_W-1:0] awuser;
  logic wvalid;
  logic wready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [7:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [7:0] arid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [ocn_pkg::FUNC_W-1:0] aruser;
  logic rvalid;
  logic rready;
  logic [7:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // outstanding ids and write beat counts
  logic [255:0] rd_busy;
  logic [255:0] wr_busy;
  int aw_lens[$];
  int w_lens[$];
  int w_count;
  logic w_len_error;
  logic w_len_error_r;
  logic rd_id_error;
  logic wr_id_error;

  // the beat tracker keeps queues, which take blocking updates only
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy <= '0;
      wr_busy <= '0;
      aw_lens.delete();
      w_lens.delete();
      w_count = 0;
      w_len_error_r <= 1'b0;
    end else begin
      // a release and a new request on one id in the same cycle leave it busy
      if (rvalid && rready && rlast) rd_busy[rid] <= 1'b0;
      if (arvalid && arready) rd_busy[arid] <= 1'b1;
      if (bvalid && bready) wr_busy[bid] <= 1'b0;
      if (awvalid && awready) begin
        wr_busy[awid] <= 1'b1;
        aw_lens.push_back(int'(awlen) + 1);
      end
      if (wvalid && wready) begin
        w_count++;
        if (wlast) begin
          w_lens.push_back(w_count);
          w_count = 0;
        end
      end
      w_len_error = 1'b0;
      while (aw_lens.size() > 0 && w_lens.size() > 0) begin
        if (aw_lens[0] != w_lens[0]) w_len_error = 1'b1;
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      // a burst running past its AWLEN without WLAST
      if (aw_lens.size() > 0 && w_lens.size() == 0 && w_count > aw_lens[0]) w_len_error = 1'b1;
      w_len_error_r <= w_len_error;
    end
  end
  /* verilator lint_on BLKSEQ */

  // an id freed by the last beat or response in the same cycle may be issued again
  assign rd_id_error = arvalid && arready && rd_busy[arid] && !(rvalid && rready && rlast && rid == arid);
  assign wr_id_error = awvalid && awready && wr_busy[awid] && !(bvalid && bready && bid == awid);

  // block outputs hold valid and payload until ready
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, aruser}
  ))
  else tb_fail($sformatf("%0s AR changed before its handshake", host_port ? "host" : "buffer"));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awuser}
  ))
  else tb_fail($sformatf("%0s AW changed before its handshake", host_port ? "host" : "buffer"));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else tb_fail($sformatf("%0s W changed before its handshake", host_port ? "host" : "buffer"));

  // testbench side of the same rule
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else tb_fail("memory model R changed before its handshake");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else tb_fail("memory model B changed before its handshake");

  // burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arburst == 2'd1 && arsize == 3'd5)
  else
    tb_fail($sformatf(
            "%0s AR burst %0d size %0d, expected INCR of 32 bytes",
            host_port ? "host" : "buffer",
            arburst,
            arsize
            ));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awburst == 2'd1 && awsize == 3'd5)
  else
    tb_fail($sformatf(
            "%0s AW burst %0d size %0d, expected INCR of 32 bytes",
            host_port ? "host" : "buffer",
            awburst,
            awsize
            ));

  a_ar_host_512 :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && host_port |-> 9'(araddr[8:5]) + 9'(arlen) <= 9'd15)
  else
    tb_fail($sformatf(
            "host read at 0x%0h of %0d beats is longer than 512 bytes or crosses 512 bytes",
            araddr,
            arlen + 1
            ));

  a_aw_host_512 :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && host_port |-> 9'(awaddr[8:5]) + 9'(awlen) <= 9'd15)
  else
    tb_fail($sformatf(
            "host write at 0x%0h of %0d beats is longer than 512 bytes or crosses 512 bytes",
            awaddr,
            awlen + 1
            ));

  a_ar_buf_4k :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !host_port |-> 9'(araddr[11:5]) + 9'(arlen) <= 9'd127)
  else tb_fail($sformatf("buffer read at 0x%0h of %0d beats crosses 4 KB", araddr, arlen + 1));

  a_aw_buf_4k :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !host_port |-> 9'(awaddr[11:5]) + 9'(awlen) <= 9'd127)
  else tb_fail($sformatf("buffer write at 0x%0h of %0d beats crosses 4 KB", awaddr, awlen + 1));

  // ids unique in flight and W beats matching AWLEN
  a_rd_id :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_id_error)
  else
    tb_fail($sformatf(
            "%0s read id %0d reused while outstanding", host_port ? "host" : "buffer", arid));

  a_wr_id :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_id_error)
  else
    tb_fail($sformatf(
            "%0s write id %0d reused while outstanding", host_port ? "host" : "buffer", awid));

  a_w_count :
  assert property (@(posedge clk) disable iff (!rst_n) !w_len_error_r)
  else
    tb_fail($sformatf(
            "%0s write burst beat count does not match AWLEN", host_port ? "host" : "buffer"));

  a_host_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !host_port || $countones(wr_busy) <= 64)
  else tb_fail("more than 64 host writes outstanding");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready |-> rd_busy[rid])
  else tb_fail("memory model returned read data for an id with no read outstanding");

  // reset: quiet during, readies up in the first cycle after
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !arvalid && !awvalid && !wvalid && !bready && !rready)
  else
    tb_fail($sformatf("%0s port valid or ready high during reset", host_port ? "host" : "buffer"));

  a_reset_ready :
  assert property (@(posedge clk) !rst_n ##1 rst_n |=> bready && rready)
  else
    tb_fail($sformatf(
            "%0s port bready or rready low in the first cycle after reset",
            host_port ? "host" : "buffer"
            ));

endinterface
