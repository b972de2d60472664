// cover points seen at the ports of ocn_top, named as in doc/test_plan.rst
module tb_ocn_cover
  import ocn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_bar_awvalid,
    input logic                  o_bar_awready,
    input logic [BAR_ADDR_W-1:0] i_bar_awaddr,
    input logic                  i_bar_wvalid,
    input logic                  o_bar_wready,
    input logic [BAR_DATA_W-1:0] i_bar_wdata,
    input logic [           7:0] i_bar_wstrb,
    input logic                  o_bar_bvalid,
    input logic                  i_bar_bready,
    input logic                  i_bar_arvalid,
    input logic                  o_bar_arready,
    input logic [  BAR_ID_W-1:0] i_bar_arid,
    input logic [BAR_ADDR_W-1:0] i_bar_araddr,
    input logic                  o_bar_rvalid,
    input logic                  i_bar_rready,
    input logic [  BAR_ID_W-1:0] o_bar_rid,
    input logic [BAR_DATA_W-1:0] o_bar_rdata,
    input logic                  o_bar_rlast,

    input logic                 o_host_awvalid,
    input logic                 i_host_awready,
    input logic [HOST_ID_W-1:0] o_host_awid,
    input func_t                o_host_awuser,
    input logic                 o_host_wvalid,
    input logic                 i_host_wready,
    input logic                 i_host_bvalid,
    input logic                 o_host_bready,
    input logic [HOST_ID_W-1:0] i_host_bid,
    input logic                 o_host_arvalid,
    input logic                 i_host_arready,
    input logic [HOST_ID_W-1:0] o_host_arid,
    input func_t                o_host_aruser,
    input logic                 i_host_rvalid,
    input logic                 o_host_rready,
    input logic [HOST_ID_W-1:0] i_host_rid,
    input logic                 i_host_rlast,

    input logic o_buf_awvalid,
    input logic i_buf_awready,
    input logic o_buf_wvalid,
    input logic i_buf_wready,
    input logic i_buf_bvalid,
    input logic o_buf_bready,
    input logic o_buf_arvalid,
    input logic i_buf_arready,
    input logic i_buf_rvalid,
    input logic o_buf_rready,

    input logic       o_fw_adm_valid,
    input logic       i_fw_adm_ready,
    input adm_cmd_t   o_fw_adm,
    input logic       i_fw_ctl_valid,
    input logic       o_fw_ctl_ready,
    input ctl_req_t   i_fw_ctl,
    input logic       o_fw_ctl_rsp_valid,
    input logic       i_fw_ctl_rsp_ready,
    input ctl_rsp_t   o_fw_ctl_rsp,
    input logic       i_fw_xfer_valid,
    input logic       o_fw_xfer_ready,
    input xfer_msg_t  i_fw_xfer,
    input logic       o_fw_done_valid,
    input logic       i_fw_done_ready,
    input xfer_done_t o_fw_done,
    input logic       o_fw_evt_valid,
    input logic       i_fw_evt_ready,
    input evt_t       o_fw_evt,

    input logic       o_be_cmd_valid,
    input logic       i_be_cmd_ready,
    input be_cmd_t    o_be_cmd,
    input logic       i_be_xfer_valid,
    input logic       o_be_xfer_ready,
    input xfer_msg_t  i_be_xfer,
    input logic       o_be_done_valid,
    input logic       i_be_done_ready,
    input xfer_done_t o_be_done
);

  localparam int HOST_IDS = 2 ** HOST_ID_W;
  localparam logic [15:0] REG_AQA_WORD = 16'h0020;
  localparam logic [15:0] REG_CC_WORD = 16'h0010;

  // handshakes
  logic bar_aw;
  logic bar_w;
  logic bar_ar;
  logic bar_r;
  logic host_aw;
  logic host_b;
  logic host_ar;
  logic host_r_last;
  logic adm_hs;
  logic ctl_hs;
  logic ctl_rsp_hs;
  logic fw_xfer_hs;
  logic fw_done_hs;
  logic evt_hs;
  logic be_cmd_hs;
  logic be_xfer_hs;
  logic be_done_hs;

  assign bar_aw = i_bar_awvalid && o_bar_awready;
  assign bar_w = i_bar_wvalid && o_bar_wready;
  assign bar_ar = i_bar_arvalid && o_bar_arready;
  assign bar_r = o_bar_rvalid && i_bar_rready;
  assign host_aw = o_host_awvalid && i_host_awready;
  assign host_b = i_host_bvalid && o_host_bready;
  assign host_ar = o_host_arvalid && i_host_arready;
  assign host_r_last = i_host_rvalid && o_host_rready && i_host_rlast;
  assign adm_hs = o_fw_adm_valid && i_fw_adm_ready;
  assign ctl_hs = i_fw_ctl_valid && o_fw_ctl_ready;
  assign ctl_rsp_hs = o_fw_ctl_rsp_valid && i_fw_ctl_rsp_ready;
  assign fw_xfer_hs = i_fw_xfer_valid && o_fw_xfer_ready;
  assign fw_done_hs = o_fw_done_valid && i_fw_done_ready;
  assign evt_hs = o_fw_evt_valid && i_fw_evt_ready;
  assign be_cmd_hs = o_be_cmd_valid && i_be_cmd_ready;
  assign be_xfer_hs = i_be_xfer_valid && o_be_xfer_ready;
  assign be_done_hs = o_be_done_valid && i_be_done_ready;

  // Outstanding work per function, cleared by a hardware reset. Admin
  // commands held by firmware are left out of busy, because event requests
  // stay there for the whole run.
  func_t        host_rd_func    [HOST_IDS];
  func_t        host_wr_func    [HOST_IDS];
  int unsigned  host_out        [NUM_FUNC];
  func_t        tag_func        [NUM_TAG];
  logic         tag_busy        [NUM_TAG];
  logic         tag_admin       [NUM_TAG];
  logic         xfer_active     [NUM_TAG];
  dir_e         xfer_dir        [NUM_TAG];
  int unsigned  held            [NUM_FUNC];
  int unsigned  admin_held      [NUM_FUNC];
  int unsigned  busy_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        host_out[f] <= 0;
        held[f] <= 0;
        admin_held[f] <= 0;
      end
      for (int t = 0; t < NUM_TAG; t++) begin
        tag_busy[t] <= 1'b0;
        xfer_active[t] <= 1'b0;
      end
    end else begin
      if (host_ar) host_rd_func[o_host_arid] <= o_host_aruser;
      if (host_aw) host_wr_func[o_host_awid] <= o_host_awuser;
      for (int f = 0; f < NUM_FUNC; f++) begin
        host_out[f] <= host_out[f] + int'(host_ar && o_host_aruser == func_t'(f))
            + int'(host_aw && o_host_awuser == func_t'(f))
            - int'(host_r_last && host_rd_func[i_host_rid] == func_t'(f))
            - int'(host_b && host_wr_func[i_host_bid] == func_t'(f));
      end

      if (be_cmd_hs && o_be_cmd.kind == CM_CMD) begin
        tag_func[o_be_cmd.tag] <= o_be_cmd.func;
        tag_busy[o_be_cmd.tag] <= 1'b1;
        tag_admin[o_be_cmd.tag] <= 1'b0;
      end
      if (adm_hs && o_fw_adm.kind == CM_CMD) begin
        tag_func[o_fw_adm.tag] <= o_fw_adm.func;
        tag_busy[o_fw_adm.tag] <= 1'b1;
        tag_admin[o_fw_adm.tag] <= 1'b1;
      end
      if (be_xfer_hs && i_be_xfer.kind == XM_CPL) tag_busy[i_be_xfer.tag] <= 1'b0;
      if (fw_xfer_hs && i_fw_xfer.kind == XM_CPL) tag_busy[i_fw_xfer.tag] <= 1'b0;
      for (int f = 0; f < NUM_FUNC; f++) begin
        held[f] <= held[f] + int'(be_cmd_hs && o_be_cmd.kind == CM_CMD && o_be_cmd.func == func_t'(f))
            - int'(be_xfer_hs && i_be_xfer.kind == XM_CPL && tag_busy[i_be_xfer.tag]
                   && !tag_admin[i_be_xfer.tag] && tag_func[i_be_xfer.tag] == func_t'(f));
        admin_held[f] <= admin_held[f]
            + int'(adm_hs && o_fw_adm.kind == CM_CMD && o_fw_adm.func == func_t'(f))
            - int'(fw_xfer_hs && i_fw_xfer.kind == XM_CPL && tag_busy[i_fw_xfer.tag]
                   && tag_admin[i_fw_xfer.tag] && tag_func[i_fw_xfer.tag] == func_t'(f));
      end

      if (be_xfer_hs && i_be_xfer.kind == XM_XFER) begin
        xfer_active[i_be_xfer.tag] <= 1'b1;
        xfer_dir[i_be_xfer.tag] <= i_be_xfer.dir;
      end
      if (fw_xfer_hs && i_fw_xfer.kind == XM_XFER) begin
        xfer_active[i_fw_xfer.tag] <= 1'b1;
        xfer_dir[i_fw_xfer.tag] <= i_fw_xfer.dir;
      end
      if (be_done_hs) xfer_active[o_be_done.tag] <= 1'b0;
      if (fw_done_hs) xfer_active[o_fw_done.tag] <= 1'b0;
    end
  end

  always_comb begin
    busy_total = 0;
    for (int f = 0; f < NUM_FUNC; f++) busy_total += host_out[f] + held[f];
  end

  function automatic logic busy(func_t func);
    return host_out[func] != 0 || held[func] != 0;
  endfunction

  function automatic logic others_busy(func_t func);
    return busy_total != host_out[func] + held[func];
  endfunction

  // BAR writes are paired from their AW and W handshakes in order, since
  // either can run ahead of the other by several writes
  localparam int BAR_PEND = 64;
  localparam int BAR_PEND_W = $clog2(BAR_PEND);

  logic [BAR_ADDR_W-1:0] aw_addr_r [BAR_PEND];
  logic [BAR_DATA_W-1:0] w_data_r  [BAR_PEND];
  logic [           7:0] w_strb_r  [BAR_PEND];
  logic [BAR_PEND_W-1:0] aw_head_r;
  logic [BAR_PEND_W-1:0] aw_tail_r;
  logic [  BAR_PEND_W:0] aw_count_r;
  logic [BAR_PEND_W-1:0] w_head_r;
  logic [BAR_PEND_W-1:0] w_tail_r;
  logic [  BAR_PEND_W:0] w_count_r;
  logic                  wr_done;
  logic [BAR_ADDR_W-1:0] wr_addr;
  logic [BAR_DATA_W-1:0] wr_data;
  logic [           7:0] wr_strb;
  logic                  aw_push;
  logic                  w_push;

  assign wr_done = (bar_aw || aw_count_r != 0) && (bar_w || w_count_r != 0);
  assign wr_addr = aw_count_r != 0 ? aw_addr_r[aw_head_r] : i_bar_awaddr;
  assign wr_data = w_count_r != 0 ? w_data_r[w_head_r] : i_bar_wdata;
  assign wr_strb = w_count_r != 0 ? w_strb_r[w_head_r] : i_bar_wstrb;
  assign aw_push = bar_aw && !(wr_done && aw_count_r == 0);
  assign w_push = bar_w && !(wr_done && w_count_r == 0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_head_r  <= '0;
      aw_tail_r  <= '0;
      aw_count_r <= '0;
      w_head_r   <= '0;
      w_tail_r   <= '0;
      w_count_r  <= '0;
    end else begin
      if (aw_push) begin
        aw_addr_r[aw_tail_r] <= i_bar_awaddr;
        aw_tail_r <= aw_tail_r + 1'b1;
      end
      if (wr_done && aw_count_r != 0) aw_head_r <= aw_head_r + 1'b1;
      aw_count_r <= aw_count_r + (BAR_PEND_W + 1)'(aw_push)
          - (BAR_PEND_W + 1)'(wr_done && aw_count_r != 0);
      if (w_push) begin
        w_data_r[w_tail_r] <= i_bar_wdata;
        w_strb_r[w_tail_r] <= i_bar_wstrb;
        w_tail_r <= w_tail_r + 1'b1;
      end
      if (wr_done && w_count_r != 0) w_head_r <= w_head_r + 1'b1;
      w_count_r <= w_count_r + (BAR_PEND_W + 1)'(w_push)
          - (BAR_PEND_W + 1)'(wr_done && w_count_r != 0);
    end
  end

  a_bar_pend: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_count_r < (BAR_PEND_W + 1)'(BAR_PEND) && w_count_r < (BAR_PEND_W + 1)'(BAR_PEND))
  else $error("more than %0d BAR AW or W handshakes ahead of their pair", BAR_PEND - 1);

  func_t wr_func;
  logic  cc_write;
  logic  cc_en_value;
  logic  aqa_write;
  assign wr_func = func_t'(wr_addr[BAR_ADDR_W-1:16]);
  assign cc_write = wr_done && {wr_addr[15:3], 3'b000} == REG_CC_WORD && wr_strb[4];
  assign cc_en_value = wr_data[32];
  assign aqa_write = wr_done && {wr_addr[15:3], 3'b000} == REG_AQA_WORD && wr_strb[7:4] != '0;

  // controller reset, FLR and hardware reset
  logic [NUM_FUNC-1:0] cc_en_r;
  logic [NUM_FUNC-1:0] crst_r;
  logic [NUM_FUNC-1:0] crst_kept_r;
  logic [NUM_FUNC-1:0] crst_end_r;
  logic [NUM_FUNC-1:0] flr_end_r;
  logic                crst_start;
  logic                flr_start;
  logic                crst_end;
  logic                flr_end;
  logic                rst_prev_r;
  logic                hw_was_up_r;
  logic                hw_end_r;

  assign crst_start = cc_write && !cc_en_value && cc_en_r[wr_func];
  assign flr_start = ctl_hs && i_fw_ctl.op == CTL_FLR;
  assign crst_end = o_fw_evt_valid && o_fw_evt.etype == EVT_RESET_DONE && crst_r[o_fw_evt.func];
  assign flr_end = ctl_rsp_hs && o_fw_ctl_rsp.op == CTL_FLR && o_fw_ctl_rsp.rc == CR_OK;

  always_ff @(posedge i_clk) begin
    rst_prev_r <= i_rst_n;
    hw_end_r   <= i_rst_n && !rst_prev_r;
    if (i_rst_n) hw_was_up_r <= 1'b1;
    if (!i_rst_n) begin
      cc_en_r     <= '0;
      crst_r      <= '0;
      crst_kept_r <= '0;
      crst_end_r  <= '0;
      flr_end_r   <= '0;
    end else begin
      crst_end_r <= '0;
      flr_end_r  <= '0;
      if (cc_write) cc_en_r[wr_func] <= cc_en_value;
      if (crst_start) crst_r[wr_func] <= 1'b1;
      if (aqa_write) crst_kept_r[wr_func] <= 1'b0;
      if (crst_end) begin
        crst_r[o_fw_evt.func] <= 1'b0;
        crst_end_r[o_fw_evt.func] <= 1'b1;
        crst_kept_r[o_fw_evt.func] <= !aqa_written_r[o_fw_evt.func];
      end
      if (flr_start) begin
        cc_en_r[i_fw_ctl.func] <= 1'b0;
        crst_kept_r[i_fw_ctl.func] <= 1'b0;
      end
      if (flr_end) flr_end_r[o_fw_ctl_rsp.func] <= 1'b1;
    end
  end

  func_t access_func;
  logic  access;
  assign access = bar_aw || bar_ar;
  assign access_func = bar_aw ? func_t'(i_bar_awaddr[BAR_ADDR_W-1:16]) :
      func_t'(i_bar_araddr[BAR_ADDR_W-1:16]);

  cov_reset_hw_idle: cover property (@(posedge i_clk)
      !i_rst_n && rst_prev_r && hw_was_up_r && busy_total == 0);
  cov_reset_hw_traffic: cover property (@(posedge i_clk)
      !i_rst_n && rst_prev_r && hw_was_up_r && busy_total != 0);
  // the first cycle after the edge that samples i_rst_n high
  cov_reset_hw_access: cover property (@(posedge i_clk)
      i_rst_n && hw_end_r && (access || ctl_hs || be_xfer_hs || fw_xfer_hs));
  cov_reset_ctrl_idle: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      crst_start && !busy(wr_func));
  cov_reset_ctrl_traffic: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      crst_start && busy(wr_func));
  cov_reset_ctrl_access: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      access && crst_end_r[access_func]);
  cov_reset_flr_idle: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      flr_start && !busy(i_fw_ctl.func));
  cov_reset_flr_traffic: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      flr_start && busy(i_fw_ctl.func));
  cov_reset_flr_access: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      access && flr_end_r[access_func]);

  // FLR of a VF with commands at the back end and its data in flight
  cov_corner_flr_busy_vf: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      flr_start && i_fw_ctl.func != '0 && held[i_fw_ctl.func] != 0
      && host_out[i_fw_ctl.func] != 0 && others_busy(i_fw_ctl.func));

  // host read error ending a host-to-buffer transfer
  cov_corner_host_read_error: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      be_done_hs && o_be_done.code == XD_ERROR && xfer_dir[o_be_done.tag] == DIR_H2B
      && o_be_done.status.sct == SCT_GENERIC && o_be_done.status.sc == SC_DATA_XFER_ERROR);

  // AQA read back after a controller reset, with no AQA write since the
  // reset began, so a nonzero value can only be the one kept
  localparam int BAR_READS = 64;

  logic [NUM_FUNC-1:0] aqa_written_r;
  logic [BAR_READS-1:0] rd_valid_r;
  logic [BAR_ID_W-1:0] rd_id_r [BAR_READS];
  logic [BAR_READS-1:0] rd_aqa_r;
  int unsigned rd_age_r [BAR_READS];
  int unsigned rd_stamp_r;
  logic aqa_read;
  int rd_free;
  int rd_match;

  assign aqa_read = {i_bar_araddr[15:3], 3'b000} == REG_AQA_WORD
      && crst_kept_r[func_t'(i_bar_araddr[BAR_ADDR_W-1:16])];

  // outstanding reads, matched to R beats by ID, oldest first
  always_comb begin
    rd_free  = -1;
    rd_match = -1;
    for (int i = BAR_READS - 1; i >= 0; i--) if (!rd_valid_r[i]) rd_free = i;
    for (int i = 0; i < BAR_READS; i++)
    if (rd_valid_r[i] && rd_id_r[i] == o_bar_rid
        && (rd_match < 0 || rd_age_r[i] < rd_age_r[rd_match]))
      rd_match = i;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aqa_written_r <= '0;
      rd_valid_r <= '0;
      rd_stamp_r <= 0;
    end else begin
      if (aqa_write) aqa_written_r[wr_func] <= 1'b1;
      if (crst_start) aqa_written_r[wr_func] <= 1'b0;
      if (bar_r && o_bar_rlast && rd_match >= 0) rd_valid_r[rd_match] <= 1'b0;
      if (bar_ar && rd_free >= 0) begin
        rd_valid_r[rd_free] <= 1'b1;
        rd_id_r[rd_free] <= i_bar_arid;
        rd_aqa_r[rd_free] <= aqa_read;
        rd_age_r[rd_free] <= rd_stamp_r;
        rd_stamp_r <= rd_stamp_r + 1;
      end
    end
  end

  a_bar_reads: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!bar_ar || rd_free >= 0) && (!bar_r || rd_match >= 0))
  else $error("BAR read tracking of the cover points lost a read");

  cov_aqa_kept_after_reset: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      bar_r && rd_match >= 0 && rd_aqa_r[rd_match] && o_bar_rdata[63:32] != '0);

  // completion right behind its own transfer request
  cov_cpl_behind_xfer: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      be_xfer_hs && i_be_xfer.kind == XM_CPL && xfer_active[i_be_xfer.tag]);

  // admin flush marker while firmware holds admin commands of the function
  cov_admin_flush_with_held: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      adm_hs && o_fw_adm.kind == CM_FLUSH && admin_held[o_fw_adm.func] != 0);

  // admin command waiting at the firmware port, and back-end transfers active together
  int unsigned adm_wait_r;
  int unsigned be_active_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_wait_r  <= 0;
      be_active_r <= 0;
    end else begin
      adm_wait_r  <= o_fw_adm_valid && !i_fw_adm_ready ? adm_wait_r + 1 : 0;
      be_active_r <= be_active_r + int'(be_xfer_hs && i_be_xfer.kind == XM_XFER) - int'(be_done_hs);
    end
  end
  cov_admin_ready_held_long: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      adm_wait_r == 1000);
  cov_be_xfers_active_32: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      be_active_r == 32);

  // admin data of 12 KB moved in 4 KB transfers
  cov_admin_xfer_12k: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fw_xfer_hs && i_fw_xfer.kind == XM_XFER && i_fw_xfer.total_len == xlen_t'(12288)
      && i_fw_xfer.length == xlen_t'(4096) && i_fw_xfer.offset == xlen_t'(8192));

  // abort outcomes
  cov_abort_aborted: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_rsp_hs && o_fw_ctl_rsp.op == CTL_ABORT && o_fw_ctl_rsp.rc == CR_ABORTED);
  cov_abort_not_found: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_rsp_hs && o_fw_ctl_rsp.op == CTL_ABORT && o_fw_ctl_rsp.rc == CR_NOT_FOUND);

  // events and doorbell errors
  logic evt_ok;
  assign evt_ok = i_rst_n && evt_hs;
  cov_evt_sq_db_invalid: cover property (@(posedge i_clk) evt_ok && o_fw_evt.etype == EVT_SQ_DB_INVALID);
  cov_evt_cq_db_invalid: cover property (@(posedge i_clk) evt_ok && o_fw_evt.etype == EVT_CQ_DB_INVALID);
  cov_evt_cc_change: cover property (@(posedge i_clk) evt_ok && o_fw_evt.etype == EVT_CC_CHANGE);
  cov_evt_stray_cpl: cover property (@(posedge i_clk) evt_ok && o_fw_evt.etype == EVT_STRAY_CPL);
  cov_evt_msix_error: cover property (@(posedge i_clk) evt_ok && o_fw_evt.etype == EVT_MSIX_ERROR);
  cov_evt_fatal: cover property (@(posedge i_clk) evt_ok && o_fw_evt.etype == EVT_FATAL);
  cov_evt_reset_done: cover property (@(posedge i_clk) evt_ok && o_fw_evt.etype == EVT_RESET_DONE);

  cov_db_sq_no_queue: cover property (@(posedge i_clk)
      evt_ok && o_fw_evt.etype == EVT_SQ_DB_INVALID && o_fw_evt.info[13:12] == 2'd0);
  cov_db_sq_beyond_size: cover property (@(posedge i_clk)
      evt_ok && o_fw_evt.etype == EVT_SQ_DB_INVALID && o_fw_evt.info[13:12] == 2'd1);
  cov_db_cq_no_queue: cover property (@(posedge i_clk)
      evt_ok && o_fw_evt.etype == EVT_CQ_DB_INVALID && o_fw_evt.info[13:12] == 2'd0);
  cov_db_cq_beyond_size: cover property (@(posedge i_clk)
      evt_ok && o_fw_evt.etype == EVT_CQ_DB_INVALID && o_fw_evt.info[13:12] == 2'd1);
  cov_db_cq_head_range: cover property (@(posedge i_clk)
      evt_ok && o_fw_evt.etype == EVT_CQ_DB_INVALID && o_fw_evt.info[13:12] == 2'd2);

  // statuses found while a transfer runs
  logic       done_err;
  status_t    done_status;
  assign done_err = i_rst_n && ((be_done_hs && o_be_done.code == XD_ERROR)
      || (fw_done_hs && o_fw_done.code == XD_ERROR));
  assign done_status = (be_done_hs && o_be_done.code == XD_ERROR) ? o_be_done.status : o_fw_done.status;

  function automatic logic is_status(status_t status, sct_e sct, logic [7:0] sc);
    return status.sct == sct && status.sc == sc;
  endfunction

  cov_status_data_xfer_error: cover property (@(posedge i_clk)
      done_err && is_status(done_status, SCT_GENERIC, SC_DATA_XFER_ERROR));
  cov_status_internal_error: cover property (@(posedge i_clk)
      done_err && is_status(done_status, SCT_GENERIC, SC_INTERNAL_ERROR));
  cov_status_prp_offset_walk: cover property (@(posedge i_clk)
      done_err && is_status(done_status, SCT_GENERIC, SC_PRP_OFFSET_INVALID));
  cov_status_sgl_type_invalid: cover property (@(posedge i_clk)
      done_err && is_status(done_status, SCT_GENERIC, SC_SGL_TYPE_INVALID));
  cov_status_sgl_segment_invalid: cover property (@(posedge i_clk)
      done_err && is_status(done_status, SCT_GENERIC, SC_SGL_SEGMENT_INVALID));
  cov_status_sgl_length_invalid: cover property (@(posedge i_clk)
      done_err && is_status(done_status, SCT_GENERIC, SC_SGL_DATA_LEN_INVALID));
  cov_status_guard_check: cover property (@(posedge i_clk)
      done_err && is_status(done_status, SCT_MEDIA, SC_GUARD_CHECK));
  cov_status_apptag_check: cover property (@(posedge i_clk)
      done_err && is_status(done_status, SCT_MEDIA, SC_APPTAG_CHECK));
  cov_status_reftag_check: cover property (@(posedge i_clk)
      done_err && is_status(done_status, SCT_MEDIA, SC_REFTAG_CHECK));

  // back-pressure on every channel
  cov_bp_bar_aw: cover property (@(posedge i_clk) i_rst_n && i_bar_awvalid && !o_bar_awready);
  cov_bp_bar_w: cover property (@(posedge i_clk) i_rst_n && i_bar_wvalid && !o_bar_wready);
  cov_bp_bar_b: cover property (@(posedge i_clk) i_rst_n && o_bar_bvalid && !i_bar_bready);
  cov_bp_bar_ar: cover property (@(posedge i_clk) i_rst_n && i_bar_arvalid && !o_bar_arready);
  cov_bp_bar_r: cover property (@(posedge i_clk) i_rst_n && o_bar_rvalid && !i_bar_rready);
  cov_bp_host_aw: cover property (@(posedge i_clk) i_rst_n && o_host_awvalid && !i_host_awready);
  cov_bp_host_w: cover property (@(posedge i_clk) i_rst_n && o_host_wvalid && !i_host_wready);
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> o_host_bready)
  else $error("o_host_bready low outside reset");
  cov_bp_host_ar: cover property (@(posedge i_clk) i_rst_n && o_host_arvalid && !i_host_arready);
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> o_host_rready)
  else $error("o_host_rready low outside reset");
  cov_bp_buf_aw: cover property (@(posedge i_clk) i_rst_n && o_buf_awvalid && !i_buf_awready);
  cov_bp_buf_w: cover property (@(posedge i_clk) i_rst_n && o_buf_wvalid && !i_buf_wready);
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> o_buf_bready)
  else $error("o_buf_bready low outside reset");
  cov_bp_buf_ar: cover property (@(posedge i_clk) i_rst_n && o_buf_arvalid && !i_buf_arready);
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> o_buf_rready)
  else $error("o_buf_rready low outside reset");
  cov_bp_fw_adm: cover property (@(posedge i_clk) i_rst_n && o_fw_adm_valid && !i_fw_adm_ready);
  cov_bp_fw_ctl: cover property (@(posedge i_clk) i_rst_n && i_fw_ctl_valid && !o_fw_ctl_ready);
  cov_bp_fw_ctl_rsp: cover property (@(posedge i_clk) i_rst_n && o_fw_ctl_rsp_valid && !i_fw_ctl_rsp_ready);
  cov_bp_fw_xfer: cover property (@(posedge i_clk) i_rst_n && i_fw_xfer_valid && !o_fw_xfer_ready);
  cov_bp_fw_done: cover property (@(posedge i_clk) i_rst_n && o_fw_done_valid && !i_fw_done_ready);
  cov_bp_fw_evt: cover property (@(posedge i_clk) i_rst_n && o_fw_evt_valid && !i_fw_evt_ready);
  cov_bp_be_cmd: cover property (@(posedge i_clk) i_rst_n && o_be_cmd_valid && !i_be_cmd_ready);
  cov_bp_be_xfer: cover property (@(posedge i_clk) i_rst_n && i_be_xfer_valid && !o_be_xfer_ready);
  cov_bp_be_done: cover property (@(posedge i_clk) i_rst_n && o_be_done_valid && !i_be_done_ready);

endmodule

bind ocn_top tb_ocn_cover u_cover (.*);
