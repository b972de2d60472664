module tb_fw_if;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam longint WATCHDOG = 200_000;

  // unit models: the eight answering units, then the fetch engine
  localparam int UNITS = 9;
  localparam int U_QCTX = 0;
  localparam int U_FETCH_ARB = 1;
  localparam int U_CMD_PARSE = 2;
  localparam int U_DMA = 3;
  localparam int U_INTR = 4;
  localparam int U_HOST_RD = 5;
  localparam int U_RST_ERR = 6;
  localparam int U_REGS = 7;
  localparam int U_SQE_FETCH = 8;
  localparam int U_LOCAL = 9;

  // event sources
  localparam int SRCS = 5;
  localparam int S_REGS = 0;
  localparam int S_CPL = 1;
  localparam int S_TAG = 2;
  localparam int S_INTR = 3;
  localparam int S_RST_ERR = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  bit failed = 1'b0;
  int checks = 0;

  task automatic fail(string msg);
    if (!failed) $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    failed = 1'b1;
    $finish;
  endtask

  // dut ports
  logic adm_cmd_valid, adm_cmd_ready, fw_adm_valid, fw_adm_ready, adm_pop;
  adm_cmd_t adm_cmd, fw_adm;
  logic fw_ctl_valid, fw_ctl_ready, fw_ctl_rsp_valid, fw_ctl_rsp_ready;
  ctl_req_t fw_ctl;
  ctl_rsp_t fw_ctl_rsp;
  logic u_valid[UNITS];
  logic u_ready[UNITS];
  ctl_req_t u_req[UNITS];
  logic r_valid[UNITS];
  logic r_ready[UNITS];
  ctl_rsp_t r_rsp[UNITS];
  logic fx_in_valid, fx_in_ready, fx_out_valid, fx_out_ready;
  xfer_msg_t fx_in, fx_out;
  logic fd_in_valid, fd_in_ready, fd_out_valid, fd_out_ready;
  xfer_done_t fd_in, fd_out;
  logic e_valid[SRCS];
  logic e_ready[SRCS];
  evt_t e_evt  [SRCS];
  logic fw_evt_valid, fw_evt_ready;
  evt_t fw_evt;

  logic be_cmd_in_valid, be_cmd_in_ready, be_cmd_valid, be_cmd_ready, io_pop;
  be_cmd_t be_cmd_in, be_cmd;
  logic bx_in_valid, bx_in_ready, bx_out_valid, bx_out_ready;
  xfer_msg_t bx_in, bx_out;
  logic bd_in_valid, bd_in_ready, bd_out_valid, bd_out_ready;
  xfer_done_t bd_in, bd_out;

  ocn_fw_if #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk                    (clk),
      .i_rst_n                  (rst_n),
      .i_adm_cmd_valid          (adm_cmd_valid),
      .o_adm_cmd_ready          (adm_cmd_ready),
      .i_adm_cmd                (adm_cmd),
      .o_fw_adm_valid           (fw_adm_valid),
      .i_fw_adm_ready           (fw_adm_ready),
      .o_fw_adm                 (fw_adm),
      .o_adm_pop_valid          (adm_pop),
      .i_fw_ctl_valid           (fw_ctl_valid),
      .o_fw_ctl_ready           (fw_ctl_ready),
      .i_fw_ctl                 (fw_ctl),
      .o_fw_ctl_rsp_valid       (fw_ctl_rsp_valid),
      .i_fw_ctl_rsp_ready       (fw_ctl_rsp_ready),
      .o_fw_ctl_rsp             (fw_ctl_rsp),
      .o_qctx_ctl_valid         (u_valid[U_QCTX]),
      .i_qctx_ctl_ready         (u_ready[U_QCTX]),
      .o_qctx_ctl               (u_req[U_QCTX]),
      .i_qctx_ctl_rsp_valid     (r_valid[U_QCTX]),
      .o_qctx_ctl_rsp_ready     (r_ready[U_QCTX]),
      .i_qctx_ctl_rsp           (r_rsp[U_QCTX]),
      .o_fetch_arb_ctl_valid    (u_valid[U_FETCH_ARB]),
      .i_fetch_arb_ctl_ready    (u_ready[U_FETCH_ARB]),
      .o_fetch_arb_ctl          (u_req[U_FETCH_ARB]),
      .i_fetch_arb_ctl_rsp_valid(r_valid[U_FETCH_ARB]),
      .o_fetch_arb_ctl_rsp_ready(r_ready[U_FETCH_ARB]),
      .i_fetch_arb_ctl_rsp      (r_rsp[U_FETCH_ARB]),
      .o_cmd_parse_ctl_valid    (u_valid[U_CMD_PARSE]),
      .i_cmd_parse_ctl_ready    (u_ready[U_CMD_PARSE]),
      .o_cmd_parse_ctl          (u_req[U_CMD_PARSE]),
      .i_cmd_parse_ctl_rsp_valid(r_valid[U_CMD_PARSE]),
      .o_cmd_parse_ctl_rsp_ready(r_ready[U_CMD_PARSE]),
      .i_cmd_parse_ctl_rsp      (r_rsp[U_CMD_PARSE]),
      .o_sqe_fetch_ctl_valid    (u_valid[U_SQE_FETCH]),
      .i_sqe_fetch_ctl_ready    (u_ready[U_SQE_FETCH]),
      .o_sqe_fetch_ctl          (u_req[U_SQE_FETCH]),
      .o_dma_ctl_valid          (u_valid[U_DMA]),
      .i_dma_ctl_ready          (u_ready[U_DMA]),
      .o_dma_ctl                (u_req[U_DMA]),
      .i_dma_ctl_rsp_valid      (r_valid[U_DMA]),
      .o_dma_ctl_rsp_ready      (r_ready[U_DMA]),
      .i_dma_ctl_rsp            (r_rsp[U_DMA]),
      .o_intr_ctl_valid         (u_valid[U_INTR]),
      .i_intr_ctl_ready         (u_ready[U_INTR]),
      .o_intr_ctl               (u_req[U_INTR]),
      .i_intr_ctl_rsp_valid     (r_valid[U_INTR]),
      .o_intr_ctl_rsp_ready     (r_ready[U_INTR]),
      .i_intr_ctl_rsp           (r_rsp[U_INTR]),
      .o_host_rd_ctl_valid      (u_valid[U_HOST_RD]),
      .i_host_rd_ctl_ready      (u_ready[U_HOST_RD]),
      .o_host_rd_ctl            (u_req[U_HOST_RD]),
      .i_host_rd_ctl_rsp_valid  (r_valid[U_HOST_RD]),
      .o_host_rd_ctl_rsp_ready  (r_ready[U_HOST_RD]),
      .i_host_rd_ctl_rsp        (r_rsp[U_HOST_RD]),
      .o_rst_err_ctl_valid      (u_valid[U_RST_ERR]),
      .i_rst_err_ctl_ready      (u_ready[U_RST_ERR]),
      .o_rst_err_ctl            (u_req[U_RST_ERR]),
      .i_rst_err_ctl_rsp_valid  (r_valid[U_RST_ERR]),
      .o_rst_err_ctl_rsp_ready  (r_ready[U_RST_ERR]),
      .i_rst_err_ctl_rsp        (r_rsp[U_RST_ERR]),
      .o_regs_ctl_valid         (u_valid[U_REGS]),
      .i_regs_ctl_ready         (u_ready[U_REGS]),
      .o_regs_ctl               (u_req[U_REGS]),
      .i_regs_ctl_rsp_valid     (r_valid[U_REGS]),
      .o_regs_ctl_rsp_ready     (r_ready[U_REGS]),
      .i_regs_ctl_rsp           (r_rsp[U_REGS]),
      .i_fw_xfer_valid          (fx_in_valid),
      .o_fw_xfer_ready          (fx_in_ready),
      .i_fw_xfer                (fx_in),
      .o_fw_xfer_valid          (fx_out_valid),
      .i_fw_xfer_ready          (fx_out_ready),
      .o_fw_xfer                (fx_out),
      .i_fw_done_valid          (fd_in_valid),
      .o_fw_done_ready          (fd_in_ready),
      .i_fw_done                (fd_in),
      .o_fw_done_valid          (fd_out_valid),
      .i_fw_done_ready          (fd_out_ready),
      .o_fw_done                (fd_out),
      .i_regs_evt_valid         (e_valid[S_REGS]),
      .o_regs_evt_ready         (e_ready[S_REGS]),
      .i_regs_evt               (e_evt[S_REGS]),
      .i_cpl_evt_valid          (e_valid[S_CPL]),
      .o_cpl_evt_ready          (e_ready[S_CPL]),
      .i_cpl_evt                (e_evt[S_CPL]),
      .i_tag_evt_valid          (e_valid[S_TAG]),
      .o_tag_evt_ready          (e_ready[S_TAG]),
      .i_tag_evt                (e_evt[S_TAG]),
      .i_intr_evt_fw_valid      (e_valid[S_INTR]),
      .o_intr_evt_fw_ready      (e_ready[S_INTR]),
      .i_intr_evt_fw            (e_evt[S_INTR]),
      .i_rst_err_evt_valid      (e_valid[S_RST_ERR]),
      .o_rst_err_evt_ready      (e_ready[S_RST_ERR]),
      .i_rst_err_evt            (e_evt[S_RST_ERR]),
      .o_fw_evt_valid           (fw_evt_valid),
      .i_fw_evt_ready           (fw_evt_ready),
      .o_fw_evt                 (fw_evt)
  );

  assign r_valid[U_SQE_FETCH] = 1'b0;
  assign r_rsp[U_SQE_FETCH]   = '0;

  ocn_be_if dut_be (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_be_cmd_valid (be_cmd_in_valid),
      .o_be_cmd_ready (be_cmd_in_ready),
      .i_be_cmd       (be_cmd_in),
      .o_be_cmd_valid (be_cmd_valid),
      .i_be_cmd_ready (be_cmd_ready),
      .o_be_cmd       (be_cmd),
      .o_io_pop_valid (io_pop),
      .i_be_xfer_valid(bx_in_valid),
      .o_be_xfer_ready(bx_in_ready),
      .i_be_xfer      (bx_in),
      .o_be_xfer_valid(bx_out_valid),
      .i_be_xfer_ready(bx_out_ready),
      .o_be_xfer      (bx_out),
      .i_be_done_valid(bd_in_valid),
      .o_be_done_ready(bd_in_ready),
      .i_be_done      (bd_in),
      .o_be_done_valid(bd_out_valid),
      .i_be_done_ready(bd_out_ready),
      .o_be_done      (bd_out)
  );

  // the routing table of the specification
  function automatic int spec_route(ctl_req_t req, int funcs);
    bit global_op;
    global_op = req.op inside {CTL_NS_FORMAT, CTL_OPCODE_ATTR, CTL_HOST_LIMITS, CTL_TICK};
    if (!global_op && int'(req.func) >= funcs) return U_LOCAL;
    case (req.op)
      CTL_SQ_CREATE, CTL_CQ_CREATE, CTL_SQ_DELETE, CTL_CQ_DELETE, CTL_FUNC_RES: return U_QCTX;
      CTL_TAG_PART, CTL_FETCH_WEIGHT, CTL_ARB, CTL_FETCH_LIMIT: return U_FETCH_ARB;
      CTL_NS_FORMAT, CTL_NS_ATTACH, CTL_OPCODE_ATTR: return U_CMD_PARSE;
      CTL_ABORT: return U_SQE_FETCH;
      CTL_DMA_WEIGHT: return U_DMA;
      CTL_VEC_COAL, CTL_TICK: return U_INTR;
      CTL_HOST_LIMITS: return U_HOST_RD;
      CTL_FLR: return U_RST_ERR;
      CTL_SHN_STATUS: return U_REGS;
      default: return U_LOCAL;
    endcase
  endfunction

  // knobs set by the test sequence
  int ctl_rate = 50;
  int unit_ready_rate[UNITS];
  bit unit_stall[UNITS];
  int rsp_ready_rate = 70;
  int evt_ready_rate = 70;
  int evt_src_rate = 40;
  int adm_ready_rate = 60;
  int stream_rate = 60;

  // stimulus queues
  ctl_req_t ctl_q[$];
  ctl_req_t unit_exp[UNITS][$];
  ctl_rsp_t unit_rsp_q[UNITS][$];
  int unit_seen[UNITS];
  int exp_rsp[logic [$bits(ctl_rsp_t)-1:0]];
  int exp_rsp_count = 0;
  evt_t src_q[SRCS][$];
  adm_cmd_t adm_q[$];
  adm_cmd_t adm_exp[$];
  int adm_cmds_popped = 0;
  int adm_pops = 0;
  be_cmd_t be_q[$];
  be_cmd_t be_exp[$];
  int be_cmds_popped = 0;
  int io_pops = 0;
  xfer_msg_t fx_q[$], fx_exp[$], bx_q[$], bx_exp[$];
  xfer_done_t fd_q[$], fd_exp[$], bd_q[$], bd_exp[$];

  // event model: armed and kept per function and type
  bit armed[FUNCS][8];
  bit kept[FUNCS][8];
  logic [31:0] kept_info[FUNCS][8];
  logic [31:0] evt_exp[FUNCS*8][$];
  int evt_exp_count = 0;
  int evt_sent = 0;
  int evt_dropped = 0;
  int evt_kept = 0;
  int evt_resent = 0;
  int evt_merged = 0;
  bit merge_next = 1'b0;

  function automatic bit is_kept_type(int t);
    return t == int'(EVT_CC_CHANGE) || t == int'(EVT_RESET_DONE);
  endfunction

  task automatic model_reset();
    for (int f = 0; f < FUNCS; f++) begin
      for (int t = 0; t < 8; t++) begin
        armed[f][t] = 1'b1;
        kept[f][t]  = 1'b0;
        evt_exp[f*8+t].delete();
      end
    end
    evt_exp_count = 0;
    for (int u = 0; u < UNITS; u++) begin
      unit_exp[u].delete();
      unit_rsp_q[u].delete();
    end
    exp_rsp.delete();
    exp_rsp_count = 0;
    for (int s = 0; s < SRCS; s++) src_q[s].delete();
    ctl_q.delete();
    adm_q.delete();
    adm_exp.delete();
    be_q.delete();
    be_exp.delete();
    fx_q.delete();
    fx_exp.delete();
    bx_q.delete();
    bx_exp.delete();
    fd_q.delete();
    fd_exp.delete();
    bd_q.delete();
    bd_exp.delete();
    adm_cmds_popped = 0;
    adm_pops = 0;
    be_cmds_popped = 0;
    io_pops = 0;
  endtask

  task automatic expect_rsp(ctl_rsp_t rsp);
    exp_rsp[rsp] = exp_rsp.exists(rsp) ? exp_rsp[rsp] + 1 : 1;
    exp_rsp_count++;
  endtask

  task automatic model_event(evt_t e);
    int f, t;
    f = int'(e.func);
    t = int'(e.etype);
    if (armed[f][t] && merge_next) begin
      // a pending event of the same function and type absorbs this one
      armed[f][t] = 1'b0;
      if (is_kept_type(t)) evt_exp[f*8+t][evt_exp[f*8+t].size()-1] = e.info;
      evt_merged++;
    end else if (armed[f][t]) begin
      armed[f][t] = 1'b0;
      evt_exp[f*8+t].push_back(e.info);
      evt_exp_count++;
      evt_sent++;
    end else if (is_kept_type(t)) begin
      kept[f][t] = 1'b1;
      kept_info[f][t] = (t == int'(EVT_RESET_DONE)) ? 32'd0 : e.info;
      evt_kept++;
    end else begin
      evt_dropped++;
    end
  endtask

  task automatic model_ctl(ctl_req_t req);
    int dst;
    ctl_rsp_t rsp;
    dst = spec_route(req, FUNCS);
    if (dst != U_LOCAL) begin
      unit_exp[dst].push_back(req);
      return;
    end
    rsp = '{op: req.op, func: req.func, index: req.index, rc: CR_INVALID, data: '0};
    if (req.op == CTL_EVT_REARM && req.index[2:0] != 3'd7) begin
      int f, t;
      f = int'(req.func);
      t = int'(req.index[2:0]);
      rsp.rc = CR_OK;
      if (kept[f][t]) begin
        kept[f][t] = 1'b0;
        evt_exp[f*8+t].push_back(kept_info[f][t]);
        evt_exp_count++;
        evt_resent++;
      end else begin
        armed[f][t] = 1'b1;
      end
    end
    expect_rsp(rsp);
  endtask

  function automatic ctl_req_t rand_req(bit allow_rearm);
    ctl_req_t req;
    int op;
    req.func = func_t'($urandom_range(0, FUNCS - 1));
    req.index = 16'($urandom);
    req.arg0 = {$urandom, $urandom};
    req.arg1 = {$urandom, $urandom};
    op = $urandom_range(0, 31);
    if (op == int'(CTL_EVT_REARM) && !allow_rearm) req.index[2:0] = 3'd7;
    req.op = ctl_op_e'(op);
    return req;
  endfunction

  function automatic ctl_rsp_t unit_answer(ctl_req_t req);
    ctl_rsp_t rsp;
    rsp.op = req.op;
    rsp.func = req.func;
    rsp.index = req.index;
    rsp.rc = ctl_rc_e'($urandom_range(0, 4));
    rsp.data = '0;
    return rsp;
  endfunction

  // event types by source, each type from exactly one source
  function automatic evt_type_e src_type(int src);
    case (src)
      S_REGS:  return ($urandom_range(0, 1) == 0) ? EVT_SQ_DB_INVALID : EVT_CC_CHANGE;
      S_CPL:   return EVT_CQ_DB_INVALID;
      S_TAG:   return EVT_STRAY_CPL;
      S_INTR:  return EVT_MSIX_ERROR;
      default: return ($urandom_range(0, 1) == 0) ? EVT_FATAL : EVT_RESET_DONE;
    endcase
  endfunction

  int evt_func_span = 8;

  function automatic evt_t rand_evt(int src);
    evt_t e;
    e.etype = src_type(src);
    e.func  = func_t'($urandom_range(0, evt_func_span - 1));
    e.info  = $urandom;
    return e;
  endfunction

  // clocked drivers and monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  // reset behaviour of the ports, from the first edge that samples reset
  logic rst_seen = 1'b0;

  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n && rst_seen) begin
      if (fw_ctl_ready || fx_in_ready || bx_in_ready || fd_in_ready || bd_in_ready ||
          adm_cmd_ready || be_cmd_in_ready || fw_adm_valid || be_cmd_valid ||
          fw_ctl_rsp_valid || fw_evt_valid || fx_out_valid || fd_out_valid ||
          bx_out_valid || bd_out_valid || adm_pop || io_pop)
        fail("a valid or ready output is high in reset");
      for (int u = 0; u < UNITS; u++) begin
        if (u_valid[u] || (u < 8 && r_ready[u])) fail("a unit port is active in reset");
      end
      for (int s = 0; s < SRCS; s++) begin
        if (e_ready[s]) fail("an event port is ready in reset");
      end
    end
  end

  // control requests in
  bit offer_at_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fw_ctl_valid <= offer_at_reset && ctl_q.size() != 0;
      if (ctl_q.size() != 0) fw_ctl <= ctl_q[0];
    end else begin
      if (fw_ctl_valid && fw_ctl_ready) begin
        model_ctl(fw_ctl);
        void'(ctl_q.pop_front());
      end
      if (fw_ctl_valid && !fw_ctl_ready) begin
        fw_ctl_valid <= 1'b1;
      end else if (ctl_q.size() != 0 && $urandom_range(0, 99) < ctl_rate) begin
        fw_ctl_valid <= 1'b1;
        fw_ctl <= ctl_q[0];
      end else begin
        fw_ctl_valid <= 1'b0;
      end
    end
  end

  // unit models
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    always @(posedge clk) begin
      if (!rst_n) begin
        u_ready[u] <= 1'b0;
      end else begin
        if (u_valid[u] && u_ready[u]) begin
          ctl_req_t want;
          if (unit_exp[u].size() == 0) fail($sformatf("unit %0d got an unexpected request", u));
          want = unit_exp[u].pop_front();
          if (u_req[u] !== want) fail($sformatf("unit %0d got the wrong request", u));
          unit_seen[u]++;
          checks++;
          // the parser answers the aborts that the fetch engine takes
          if (u == U_SQE_FETCH) unit_rsp_q[U_CMD_PARSE].push_back(unit_answer(want));
          else unit_rsp_q[u].push_back(unit_answer(want));
        end
        u_ready[u] <= !unit_stall[u] && $urandom_range(0, 99) < unit_ready_rate[u];
      end
    end
  end

  // unit responses
  for (genvar u = 0; u < 8; u++) begin : g_unit_rsp
    always @(posedge clk) begin
      if (!rst_n) begin
        r_valid[u] <= 1'b0;
      end else begin
        if (r_valid[u] && r_ready[u]) begin
          expect_rsp(r_rsp[u]);
          void'(unit_rsp_q[u].pop_front());
        end
        if (r_valid[u] && !r_ready[u]) begin
          r_valid[u] <= 1'b1;
        end else if (unit_rsp_q[u].size() != 0 && $urandom_range(0, 99) < 60) begin
          r_valid[u] <= 1'b1;
          r_rsp[u]   <= unit_rsp_q[u][0];
        end else begin
          r_valid[u] <= 1'b0;
        end
      end
    end
  end

  // merged responses out
  always @(posedge clk) begin
    if (!rst_n) begin
      fw_ctl_rsp_ready <= 1'b0;
    end else begin
      if (fw_ctl_rsp_valid && fw_ctl_rsp_ready) begin
        if (!exp_rsp.exists(fw_ctl_rsp) || exp_rsp[fw_ctl_rsp] == 0)
          fail($sformatf(
               "unexpected control response op %0d func %0d rc %0d",
               fw_ctl_rsp.op,
               fw_ctl_rsp.func,
               fw_ctl_rsp.rc
               ));
        exp_rsp[fw_ctl_rsp]--;
        exp_rsp_count--;
        checks++;
      end
      fw_ctl_rsp_ready <= $urandom_range(0, 99) < rsp_ready_rate;
    end
  end

  // event sources
  for (genvar s = 0; s < SRCS; s++) begin : g_src
    always @(posedge clk) begin
      if (!rst_n) begin
        e_valid[s] <= 1'b0;
      end else begin
        if (e_valid[s] && e_ready[s]) begin
          model_event(e_evt[s]);
          void'(src_q[s].pop_front());
        end
        if (e_valid[s] && !e_ready[s]) begin
          e_valid[s] <= 1'b1;
        end else if (src_q[s].size() != 0 && $urandom_range(0, 99) < evt_src_rate) begin
          e_valid[s] <= 1'b1;
          e_evt[s]   <= src_q[s][0];
        end else begin
          e_valid[s] <= 1'b0;
        end
      end
    end
  end

  // events out
  always @(posedge clk) begin
    if (!rst_n) begin
      fw_evt_ready <= 1'b0;
    end else begin
      if (fw_evt_valid && fw_evt_ready) begin
        int key;
        key = int'(fw_evt.func) * 8 + int'(fw_evt.etype);
        if (evt_exp[key].size() == 0)
          fail($sformatf("unexpected event type %0d func %0d", fw_evt.etype, fw_evt.func));
        if (evt_exp[key][0] !== fw_evt.info)
          fail($sformatf(
               "event type %0d func %0d info %h, expected %h",
               fw_evt.etype,
               fw_evt.func,
               fw_evt.info,
               evt_exp[key][0]
               ));
        void'(evt_exp[key].pop_front());
        evt_exp_count--;
        checks++;
      end
      fw_evt_ready <= $urandom_range(0, 99) < evt_ready_rate;
    end
  end

  // admin commands
  always @(posedge clk) begin
    if (!rst_n) begin
      adm_cmd_valid <= 1'b0;
      fw_adm_ready  <= 1'b0;
    end else begin
      if (adm_cmd_valid && adm_cmd_ready) begin
        adm_exp.push_back(adm_cmd);
        void'(adm_q.pop_front());
      end
      if (adm_cmd_valid && !adm_cmd_ready) begin
        adm_cmd_valid <= 1'b1;
      end else if (adm_q.size() != 0 && $urandom_range(0, 99) < stream_rate) begin
        adm_cmd_valid <= 1'b1;
        adm_cmd <= adm_q[0];
      end else begin
        adm_cmd_valid <= 1'b0;
      end
      if (fw_adm_valid && fw_adm_ready) begin
        if (adm_exp.size() == 0) fail("admin command out of nowhere");
        if (fw_adm !== adm_exp[0]) fail("admin command out of order or corrupted");
        if (fw_adm.kind == CM_CMD) adm_cmds_popped++;
        void'(adm_exp.pop_front());
        checks++;
      end
      if (adm_pop) begin
        adm_pops++;
        if (adm_pops > adm_cmds_popped) fail("adm_pop without a command leaving");
      end
      fw_adm_ready <= $urandom_range(0, 99) < adm_ready_rate;
    end
  end

  // back-end commands
  always @(posedge clk) begin
    if (!rst_n) begin
      be_cmd_in_valid <= 1'b0;
      be_cmd_ready <= 1'b0;
    end else begin
      if (be_cmd_in_valid && be_cmd_in_ready) begin
        be_exp.push_back(be_cmd_in);
        void'(be_q.pop_front());
      end
      if (be_cmd_in_valid && !be_cmd_in_ready) begin
        be_cmd_in_valid <= 1'b1;
      end else if (be_q.size() != 0 && $urandom_range(0, 99) < stream_rate) begin
        be_cmd_in_valid <= 1'b1;
        be_cmd_in <= be_q[0];
      end else begin
        be_cmd_in_valid <= 1'b0;
      end
      if (be_cmd_valid && be_cmd_ready) begin
        if (be_exp.size() == 0) fail("back-end command out of nowhere");
        if (be_cmd !== be_exp[0]) fail("back-end command out of order or corrupted");
        if (be_cmd.kind == CM_CMD) be_cmds_popped++;
        void'(be_exp.pop_front());
        checks++;
      end
      if (io_pop) begin
        io_pops++;
        if (io_pops > be_cmds_popped) fail("io_pop without a command leaving");
      end
      be_cmd_ready <= $urandom_range(0, 99) < adm_ready_rate;
    end
  end

  // pass-through streams
  `define TB_STREAM(NAME, OFFER, IN_V, IN_R, IN_D, OUT_V, OUT_R, OUT_D, Q, EXP) \
  always @(posedge clk) begin \
    if (!rst_n) begin \
      IN_V <= OFFER && offer_at_reset && Q.size() != 0; \
      if (Q.size() != 0) IN_D <= Q[0]; \
      OUT_R <= 1'b0; \
    end else begin \
      if (IN_V && IN_R) begin \
        EXP.push_back(IN_D); \
        void'(Q.pop_front()); \
      end \
      if (IN_V && !IN_R) begin \
        IN_V <= 1'b1; \
      end else if (Q.size() != 0 && $urandom_range(0, 99) < stream_rate) begin \
        IN_V <= 1'b1; \
        IN_D <= Q[0]; \
      end else begin \
        IN_V <= 1'b0; \
      end \
      if (OUT_V && OUT_R) begin \
        if (EXP.size() == 0) fail({NAME, " out of nowhere"}); \
        if (OUT_D !== EXP[0]) fail({NAME, " out of order or corrupted"}); \
        void'(EXP.pop_front()); \
        checks++; \
      end \
      OUT_R <= $urandom_range(0, 99) < stream_rate; \
    end \
  end

  `TB_STREAM("fw_xfer", 1'b1, fx_in_valid, fx_in_ready, fx_in, fx_out_valid, fx_out_ready, fx_out,
             fx_q, fx_exp)
  `TB_STREAM("fw_done", 1'b0, fd_in_valid, fd_in_ready, fd_in, fd_out_valid, fd_out_ready, fd_out,
             fd_q, fd_exp)
  `TB_STREAM("be_xfer", 1'b1, bx_in_valid, bx_in_ready, bx_in, bx_out_valid, bx_out_ready, bx_out,
             bx_q, bx_exp)
  `TB_STREAM("be_done", 1'b0, bd_in_valid, bd_in_ready, bd_in, bd_out_valid, bd_out_ready, bd_out,
             bd_q, bd_exp)

  // sequence helpers
  task automatic wait_idle(int limit);
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (ctl_q.size() == 0 && exp_rsp_count == 0 && evt_exp_count == 0 &&
          adm_q.size() == 0 && adm_exp.size() == 0 && be_q.size() == 0 &&
          be_exp.size() == 0 && fx_q.size() == 0 && fx_exp.size() == 0 &&
          fd_q.size() == 0 && fd_exp.size() == 0 && bx_q.size() == 0 &&
          bx_exp.size() == 0 && bd_q.size() == 0 && bd_exp.size() == 0 &&
          src_q[0].size() == 0 && src_q[1].size() == 0 && src_q[2].size() == 0 &&
          src_q[3].size() == 0 && src_q[4].size() == 0)
        quiet++;
      else quiet = 0;
      if (--limit == 0) fail("traffic did not drain");
    end
    for (int u = 0; u < UNITS; u++) begin
      if (unit_exp[u].size() != 0) fail($sformatf("unit %0d missed a request", u));
    end
  endtask

  // Queues change half a cycle away from the edges, so the clocked drivers never
  // race the sequence. With offer set, the first entries are presented in the
  // first cycle after the reset.
  task automatic do_reset(int cycles, bit offer);
    #1;
    rst_n = 1'b0;
    repeat (cycles - 1) @(posedge clk);
    #1;
    model_reset();
    if (offer) begin
      ctl_q.push_back('{op: CTL_EVT_REARM, func: 6'd3, index: 16'd1, arg0: '0, arg1: '0});
      fx_q.push_back(rand_xfer());
      bx_q.push_back(rand_xfer());
    end
    offer_at_reset = offer;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    offer_at_reset = 1'b0;
  endtask

  function automatic xfer_msg_t rand_xfer();
    xfer_msg_t m;
    m = $bits(xfer_msg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    return m;
  endfunction

  function automatic adm_cmd_t rand_adm();
    adm_cmd_t c;
    for (int i = 0; i < 17; i++) c[i*32+:32] = $urandom;
    c.kind = ($urandom_range(0, 4) == 0) ? CM_FLUSH : CM_CMD;
    return c;
  endfunction

  function automatic be_cmd_t rand_be();
    be_cmd_t c;
    for (int i = 0; i < 19; i++) c[i*32+:32] = $urandom;
    c.kind = ($urandom_range(0, 4) == 0) ? CM_FLUSH : CM_CMD;
    return c;
  endfunction

  // traffic on every queue at once
  task automatic phase_traffic(int count);
    for (int i = 0; i < count; i++) begin
      ctl_q.push_back(rand_req(1'b0));
      adm_q.push_back(rand_adm());
      be_q.push_back(rand_be());
      fx_q.push_back(rand_xfer());
      bx_q.push_back(rand_xfer());
      fd_q.push_back(xfer_done_t'($urandom));
      bd_q.push_back(xfer_done_t'($urandom));
    end
  endtask

  // events with rearms made while no event is in flight
  task automatic phase_events(int rounds, int per_round);
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < per_round; i++) begin
        int s;
        s = $urandom_range(0, SRCS - 1);
        src_q[s].push_back(rand_evt(s));
      end
      wait_idle(20000);
      for (int i = 0; i < per_round / 2; i++) begin
        ctl_req_t req;
        req = rand_req(1'b1);
        req.op = CTL_EVT_REARM;
        req.func = func_t'($urandom_range(0, evt_func_span - 1));
        req.index[2:0] = ($urandom_range(0, 15) == 0) ? 3'd7 : 3'($urandom_range(0, 6));
        ctl_q.push_back(req);
      end
      wait_idle(20000);
    end
  endtask

  // a stalled unit holds back only its own requests
  task automatic phase_busy_unit(int busy);
    int others;
    int seen_before[UNITS];
    unit_stall[busy] = 1'b1;
    for (int i = 0; i < 2; i++) begin
      ctl_req_t req;
      do req = rand_req(1'b0); while (spec_route(req, FUNCS) != busy);
      ctl_q.push_back(req);
    end
    for (int u = 0; u < UNITS; u++) seen_before[u] = unit_seen[u];
    others = 0;
    for (int i = 0; i < 30; i++) begin
      ctl_req_t req;
      do req = rand_req(1'b0); while (spec_route(req, FUNCS) == busy);
      if (spec_route(req, FUNCS) != U_LOCAL) others++;
      ctl_q.push_back(req);
    end
    repeat (600) @(posedge clk);
    begin
      int seen;
      seen = 0;
      for (int u = 0; u < UNITS; u++) if (u != busy) seen += unit_seen[u] - seen_before[u];
      if (seen != others)
        fail($sformatf("unit %0d stalled the others (%0d of %0d delivered)", busy, seen, others));
      if (unit_seen[busy] != seen_before[busy]) fail("a stalled unit took a request");
      checks++;
    end
    unit_stall[busy] = 1'b0;
    wait_idle(20000);
  endtask

  // queue depths: the input side stops after exactly the queue depth
  task automatic phase_depth();
    int adm_pops_before, io_pops_before;
    adm_ready_rate = 0;
    repeat (8) @(posedge clk);
    adm_pops_before = adm_pops;
    io_pops_before  = io_pops;
    for (int i = 0; i < ADM_CMD_DEPTH + 8; i++) adm_q.push_back(rand_adm());
    for (int i = 0; i < BE_CMD_DEPTH + 8; i++) be_q.push_back(rand_be());
    repeat (600) @(posedge clk);
    if (adm_exp.size() != ADM_CMD_DEPTH)
      fail($sformatf("admin queue took %0d commands", adm_exp.size()));
    if (be_exp.size() != BE_CMD_DEPTH)
      fail($sformatf("back-end queue took %0d commands", be_exp.size()));
    if (adm_pops != adm_pops_before || io_pops != io_pops_before) fail("pop pulse without a pop");
    checks++;
    adm_ready_rate = 60;
    wait_idle(20000);
    repeat (4) @(posedge clk);
    if (adm_pops != adm_cmds_popped || io_pops != be_cmds_popped)
      fail($sformatf(
           "pop pulses %0d/%0d for commands %0d/%0d",
           adm_pops,
           io_pops,
           adm_cmds_popped,
           be_cmds_popped
           ));
    checks++;
  endtask

  function automatic int src_left();
    int left;
    left = 0;
    for (int s = 0; s < SRCS; s++) left += src_q[s].size();
    return left;
  endfunction

  task automatic wait_taken(int limit, string what);
    longint t0;
    t0 = cycle;
    while ((src_left() != 0 || ctl_q.size() != 0 || exp_rsp_count != 0) && cycle - t0 < limit)
      @(posedge clk);
    checks++;
    if (cycle - t0 >= limit) fail(what);
    repeat (4) @(posedge clk);
  endtask

  // firmware holding its event port holds back no source and no local answer
  task automatic phase_evt_hold();
    longint t0;
    evt_ready_rate = 0;
    evt_src_rate   = 100;
    repeat (8) @(posedge clk);
    t0 = cycle;
    for (int i = 0; i < 160; i++) begin
      evt_t e;
      e.etype = src_type(i % SRCS);
      e.func  = func_t'((i * 7) % FUNCS);
      e.info  = $urandom;
      src_q[i%SRCS].push_back(e);
    end
    for (int i = 0; i < 4; i++) begin
      ctl_req_t req;
      req = rand_req(1'b1);
      req.op = CTL_EVT_REARM;
      req.index[2:0] = 3'd7;
      ctl_q.push_back(req);
    end
    wait_taken(1000, "events or local answers held back by the firmware event port");
    $display("160 events and 4 local requests taken in %0d cycles with the event port held",
             cycle - t0);
    evt_ready_rate = 70;
    evt_src_rate   = 40;
    wait_idle(20000);
  endtask

  // A rearm sent before firmware took the event leaves it pending, and the
  // next event of that function and type merges into it.
  task automatic phase_merge();
    do_reset(16, 1'b0);
    evt_ready_rate = 0;
    evt_src_rate   = 100;
    src_q[S_TAG].push_back('{etype: EVT_STRAY_CPL, func: 6'd40, info: 32'h0000_0040});
    src_q[S_TAG].push_back('{etype: EVT_STRAY_CPL, func: 6'd41, info: 32'h0000_0041});
    repeat (20) @(posedge clk);
    src_q[S_INTR].push_back('{etype: EVT_MSIX_ERROR, func: 6'd42, info: 32'h0000_0001});
    src_q[S_REGS].push_back('{etype: EVT_CC_CHANGE, func: 6'd42, info: 32'h0000_0003});
    wait_taken(200, "events not taken");
    ctl_q.push_back('{op: CTL_EVT_REARM, func: 6'd42, index: 16'(EVT_MSIX_ERROR), arg0: '0,
                    arg1: '0});
    ctl_q.push_back('{op: CTL_EVT_REARM, func: 6'd42, index: 16'(EVT_CC_CHANGE), arg0: '0,
                    arg1: '0});
    wait_taken(200, "rearms not answered");
    merge_next = 1'b1;
    src_q[S_INTR].push_back('{etype: EVT_MSIX_ERROR, func: 6'd42, info: 32'h0000_0002});
    src_q[S_REGS].push_back('{etype: EVT_CC_CHANGE, func: 6'd42, info: 32'h0000_0004});
    wait_taken(200, "events not taken");
    merge_next = 1'b0;
    evt_ready_rate = 70;
    evt_src_rate = 40;
    wait_idle(20000);
    if (evt_merged != 2) fail("merge cases not reached");
  endtask

  // first cycle after reset: these inputs are taken at once
  task automatic phase_reset_mid_traffic();
    phase_traffic(40);
    for (int i = 0; i < 20; i++) begin
      int s;
      s = $urandom_range(0, SRCS - 1);
      src_q[s].push_back(rand_evt(s));
    end
    repeat (25) @(posedge clk);
    do_reset(16, 1'b1);
    #1;
    if (fw_ctl_ready || fx_in_ready || bx_in_ready)
      fail("a ready rose before the edge that samples the end of reset");
    @(posedge clk);
    #1;
    if (!(fw_ctl_ready && fx_in_ready && bx_in_ready))
      fail("a ready is low in the first cycle after reset");
    if (!(fw_ctl_valid && fx_in_valid && bx_in_valid)) fail("offer not presented at reset end");
    @(posedge clk);
    #1;
    if (ctl_q.size() != 0 || fx_q.size() != 0 || bx_q.size() != 0)
      fail("a request in the first cycle after reset was not taken");
    src_q[S_CPL].push_back('{etype: EVT_CQ_DB_INVALID, func: 6'd2, info: 32'h1234_5678});
    checks++;
    wait_idle(20000);
  endtask

  // one-function build: other functions are refused here
  logic s_ctl_valid, s_ctl_ready, s_rsp_valid;
  ctl_req_t s_ctl;
  ctl_rsp_t s_rsp;
  logic s_unit_valid[UNITS];
  ctl_req_t s_unit_req[UNITS];

  ocn_fw_if #(
      .FUNCS(1)
  ) dut_one (
      .i_clk                    (clk),
      .i_rst_n                  (rst_n),
      .i_adm_cmd_valid          (1'b0),
      .o_adm_cmd_ready          (),
      .i_adm_cmd                ('0),
      .o_fw_adm_valid           (),
      .i_fw_adm_ready           (1'b1),
      .o_fw_adm                 (),
      .o_adm_pop_valid          (),
      .i_fw_ctl_valid           (s_ctl_valid),
      .o_fw_ctl_ready           (s_ctl_ready),
      .i_fw_ctl                 (s_ctl),
      .o_fw_ctl_rsp_valid       (s_rsp_valid),
      .i_fw_ctl_rsp_ready       (1'b1),
      .o_fw_ctl_rsp             (s_rsp),
      .o_qctx_ctl_valid         (s_unit_valid[U_QCTX]),
      .i_qctx_ctl_ready         (1'b1),
      .o_qctx_ctl               (s_unit_req[U_QCTX]),
      .i_qctx_ctl_rsp_valid     (1'b0),
      .o_qctx_ctl_rsp_ready     (),
      .i_qctx_ctl_rsp           ('0),
      .o_fetch_arb_ctl_valid    (s_unit_valid[U_FETCH_ARB]),
      .i_fetch_arb_ctl_ready    (1'b1),
      .o_fetch_arb_ctl          (s_unit_req[U_FETCH_ARB]),
      .i_fetch_arb_ctl_rsp_valid(1'b0),
      .o_fetch_arb_ctl_rsp_ready(),
      .i_fetch_arb_ctl_rsp      ('0),
      .o_cmd_parse_ctl_valid    (s_unit_valid[U_CMD_PARSE]),
      .i_cmd_parse_ctl_ready    (1'b1),
      .o_cmd_parse_ctl          (s_unit_req[U_CMD_PARSE]),
      .i_cmd_parse_ctl_rsp_valid(1'b0),
      .o_cmd_parse_ctl_rsp_ready(),
      .i_cmd_parse_ctl_rsp      ('0),
      .o_sqe_fetch_ctl_valid    (s_unit_valid[U_SQE_FETCH]),
      .i_sqe_fetch_ctl_ready    (1'b1),
      .o_sqe_fetch_ctl          (s_unit_req[U_SQE_FETCH]),
      .o_dma_ctl_valid          (s_unit_valid[U_DMA]),
      .i_dma_ctl_ready          (1'b1),
      .o_dma_ctl                (s_unit_req[U_DMA]),
      .i_dma_ctl_rsp_valid      (1'b0),
      .o_dma_ctl_rsp_ready      (),
      .i_dma_ctl_rsp            ('0),
      .o_intr_ctl_valid         (s_unit_valid[U_INTR]),
      .i_intr_ctl_ready         (1'b1),
      .o_intr_ctl               (s_unit_req[U_INTR]),
      .i_intr_ctl_rsp_valid     (1'b0),
      .o_intr_ctl_rsp_ready     (),
      .i_intr_ctl_rsp           ('0),
      .o_host_rd_ctl_valid      (s_unit_valid[U_HOST_RD]),
      .i_host_rd_ctl_ready      (1'b1),
      .o_host_rd_ctl            (s_unit_req[U_HOST_RD]),
      .i_host_rd_ctl_rsp_valid  (1'b0),
      .o_host_rd_ctl_rsp_ready  (),
      .i_host_rd_ctl_rsp        ('0),
      .o_rst_err_ctl_valid      (s_unit_valid[U_RST_ERR]),
      .i_rst_err_ctl_ready      (1'b1),
      .o_rst_err_ctl            (s_unit_req[U_RST_ERR]),
      .i_rst_err_ctl_rsp_valid  (1'b0),
      .o_rst_err_ctl_rsp_ready  (),
      .i_rst_err_ctl_rsp        ('0),
      .o_regs_ctl_valid         (s_unit_valid[U_REGS]),
      .i_regs_ctl_ready         (1'b1),
      .o_regs_ctl               (s_unit_req[U_REGS]),
      .i_regs_ctl_rsp_valid     (1'b0),
      .o_regs_ctl_rsp_ready     (),
      .i_regs_ctl_rsp           ('0),
      .i_fw_xfer_valid          (1'b0),
      .o_fw_xfer_ready          (),
      .i_fw_xfer                ('0),
      .o_fw_xfer_valid          (),
      .i_fw_xfer_ready          (1'b1),
      .o_fw_xfer                (),
      .i_fw_done_valid          (1'b0),
      .o_fw_done_ready          (),
      .i_fw_done                ('0),
      .o_fw_done_valid          (),
      .i_fw_done_ready          (1'b1),
      .o_fw_done                (),
      .i_regs_evt_valid         (1'b0),
      .o_regs_evt_ready         (),
      .i_regs_evt               ('0),
      .i_cpl_evt_valid          (1'b0),
      .o_cpl_evt_ready          (),
      .i_cpl_evt                ('0),
      .i_tag_evt_valid          (1'b0),
      .o_tag_evt_ready          (),
      .i_tag_evt                ('0),
      .i_intr_evt_fw_valid      (1'b0),
      .o_intr_evt_fw_ready      (),
      .i_intr_evt_fw            ('0),
      .i_rst_err_evt_valid      (1'b0),
      .o_rst_err_evt_ready      (),
      .i_rst_err_evt            ('0),
      .o_fw_evt_valid           (),
      .i_fw_evt_ready           (1'b1),
      .o_fw_evt                 ()
  );

  task automatic phase_one_function(int count);
    for (int i = 0; i < count; i++) begin
      ctl_req_t req;
      int dst;
      int got;
      req = rand_req(1'b1);
      req.func = ($urandom_range(0, 1) == 0) ? 6'd0 : func_t'($urandom_range(1, 63));
      dst = spec_route(req, 1);
      s_ctl_valid <= 1'b1;
      s_ctl <= req;
      do @(posedge clk); while (!s_ctl_ready);
      s_ctl_valid <= 1'b0;
      got = -1;
      for (int wait_cycles = 0; wait_cycles < 20 && got < 0; wait_cycles++) begin
        @(posedge clk);
        for (int u = 0; u < UNITS; u++) begin
          if (s_unit_valid[u]) begin
            if (s_unit_req[u] !== req) fail("one-function build passed a changed request");
            got = u;
          end
        end
        if (s_rsp_valid) begin
          if (s_rsp.op != req.op || s_rsp.func != req.func || s_rsp.index != req.index)
            fail("one-function build answered the wrong request");
          if (s_rsp.rc != ((req.op == CTL_EVT_REARM && req.func == 0 && req.index[2:0] != 3'd7)
                           ? CR_OK : CR_INVALID))
            fail("one-function build gave the wrong result");
          got = U_LOCAL;
        end
      end
      if (got != dst)
        fail($sformatf(
             "one-function build sent op %0d func %0d to %0d, not %0d", req.op, req.func, got, dst
             ));
      checks++;
    end
  endtask

  initial begin
    for (int u = 0; u < UNITS; u++) begin
      unit_ready_rate[u] = 70;
      unit_stall[u] = 1'b0;
      unit_seen[u] = 0;
    end
    fw_ctl_valid = 1'b0;
    s_ctl_valid  = 1'b0;
    model_reset();
    do_reset(20, 1'b0);

    // routing and merged responses under random back-pressure
    phase_traffic(400);
    wait_idle(50000);

    // events, suppression, keeping and rearm
    phase_events(12, 40);
    evt_func_span = 2;
    phase_events(12, 30);
    evt_func_span = 64;
    phase_events(4, 60);

    // busy destinations
    phase_busy_unit(U_QCTX);
    phase_busy_unit(U_RST_ERR);
    phase_busy_unit(U_SQE_FETCH);

    // queue depths and pops
    phase_depth();

    // reset in mid traffic, then an access in the first cycle after it
    evt_func_span = 8;
    phase_reset_mid_traffic();
    phase_traffic(100);
    phase_events(3, 30);
    wait_idle(50000);

    phase_one_function(200);

    // firmware holding its event port
    phase_evt_hold();
    phase_merge();

    if (evt_sent == 0 || evt_dropped == 0 || evt_kept == 0 || evt_resent == 0)
      fail($sformatf(
           "event cases not reached: sent %0d dropped %0d kept %0d resent %0d",
           evt_sent,
           evt_dropped,
           evt_kept,
           evt_resent
           ));
    $display("checks %0d, events sent %0d dropped %0d kept %0d resent %0d", checks, evt_sent,
             evt_dropped, evt_kept, evt_resent);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
