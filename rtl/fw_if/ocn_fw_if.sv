module ocn_fw_if
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // admin commands
    input  logic     i_adm_cmd_valid,
    output logic     o_adm_cmd_ready,
    input  adm_cmd_t i_adm_cmd,
    output logic     o_fw_adm_valid,
    input  logic     i_fw_adm_ready,
    output adm_cmd_t o_fw_adm,
    output logic     o_adm_pop_valid,

    // firmware control requests
    input  logic     i_fw_ctl_valid,
    output logic     o_fw_ctl_ready,
    input  ctl_req_t i_fw_ctl,
    output logic     o_fw_ctl_rsp_valid,
    input  logic     i_fw_ctl_rsp_ready,
    output ctl_rsp_t o_fw_ctl_rsp,

    // control requests to the units
    output logic     o_qctx_ctl_valid,
    input  logic     i_qctx_ctl_ready,
    output ctl_req_t o_qctx_ctl,
    input  logic     i_qctx_ctl_rsp_valid,
    output logic     o_qctx_ctl_rsp_ready,
    input  ctl_rsp_t i_qctx_ctl_rsp,
    output logic     o_fetch_arb_ctl_valid,
    input  logic     i_fetch_arb_ctl_ready,
    output ctl_req_t o_fetch_arb_ctl,
    input  logic     i_fetch_arb_ctl_rsp_valid,
    output logic     o_fetch_arb_ctl_rsp_ready,
    input  ctl_rsp_t i_fetch_arb_ctl_rsp,
    output logic     o_cmd_parse_ctl_valid,
    input  logic     i_cmd_parse_ctl_ready,
    output ctl_req_t o_cmd_parse_ctl,
    input  logic     i_cmd_parse_ctl_rsp_valid,
    output logic     o_cmd_parse_ctl_rsp_ready,
    input  ctl_rsp_t i_cmd_parse_ctl_rsp,
    output logic     o_sqe_fetch_ctl_valid,
    input  logic     i_sqe_fetch_ctl_ready,
    output ctl_req_t o_sqe_fetch_ctl,
    output logic     o_dma_ctl_valid,
    input  logic     i_dma_ctl_ready,
    output ctl_req_t o_dma_ctl,
    input  logic     i_dma_ctl_rsp_valid,
    output logic     o_dma_ctl_rsp_ready,
    input  ctl_rsp_t i_dma_ctl_rsp,
    output logic     o_intr_ctl_valid,
    input  logic     i_intr_ctl_ready,
    output ctl_req_t o_intr_ctl,
    input  logic     i_intr_ctl_rsp_valid,
    output logic     o_intr_ctl_rsp_ready,
    input  ctl_rsp_t i_intr_ctl_rsp,
    output logic     o_host_rd_ctl_valid,
    input  logic     i_host_rd_ctl_ready,
    output ctl_req_t o_host_rd_ctl,
    input  logic     i_host_rd_ctl_rsp_valid,
    output logic     o_host_rd_ctl_rsp_ready,
    input  ctl_rsp_t i_host_rd_ctl_rsp,
    output logic     o_rst_err_ctl_valid,
    input  logic     i_rst_err_ctl_ready,
    output ctl_req_t o_rst_err_ctl,
    input  logic     i_rst_err_ctl_rsp_valid,
    output logic     o_rst_err_ctl_rsp_ready,
    input  ctl_rsp_t i_rst_err_ctl_rsp,
    output logic     o_regs_ctl_valid,
    input  logic     i_regs_ctl_ready,
    output ctl_req_t o_regs_ctl,
    input  logic     i_regs_ctl_rsp_valid,
    output logic     o_regs_ctl_rsp_ready,
    input  ctl_rsp_t i_regs_ctl_rsp,

    // transfer requests and completions, transfer dones
    input  logic       i_fw_xfer_valid,
    output logic       o_fw_xfer_ready,
    input  xfer_msg_t  i_fw_xfer,
    output logic       o_fw_xfer_valid,
    input  logic       i_fw_xfer_ready,
    output xfer_msg_t  o_fw_xfer,
    input  logic       i_fw_done_valid,
    output logic       o_fw_done_ready,
    input  xfer_done_t i_fw_done,
    output logic       o_fw_done_valid,
    input  logic       i_fw_done_ready,
    output xfer_done_t o_fw_done,

    // events
    input  logic i_regs_evt_valid,
    output logic o_regs_evt_ready,
    input  evt_t i_regs_evt,
    input  logic i_cpl_evt_valid,
    output logic o_cpl_evt_ready,
    input  evt_t i_cpl_evt,
    input  logic i_tag_evt_valid,
    output logic o_tag_evt_ready,
    input  evt_t i_tag_evt,
    input  logic i_intr_evt_fw_valid,
    output logic o_intr_evt_fw_ready,
    input  evt_t i_intr_evt_fw,
    input  logic i_rst_err_evt_valid,
    output logic o_rst_err_evt_ready,
    input  evt_t i_rst_err_evt,
    output logic o_fw_evt_valid,
    input  logic i_fw_evt_ready,
    output evt_t o_fw_evt
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;

  // request destinations, the last one answered here
  localparam int DST_QCTX = 0;
  localparam int DST_FETCH_ARB = 1;
  localparam int DST_CMD_PARSE = 2;
  localparam int DST_DMA = 3;
  localparam int DST_INTR = 4;
  localparam int DST_HOST_RD = 5;
  localparam int DST_RST_ERR = 6;
  localparam int DST_REGS = 7;
  localparam int DST_SQE_FETCH = 8;
  localparam int DST_LOCAL = 9;
  localparam int DSTS = 10;
  localparam int DST_W = $clog2(DSTS);
  localparam int DST_DEPTH = 2;

  // response sources: the eight answering units, then the local answers
  localparam int RSP_SRCS = 9;
  localparam int RSP_LOCAL = 8;
  localparam int RSP_DEPTH = 2;

  // event sources: five units, then local requests
  localparam int EVT_SRCS = 6;
  localparam int EVT_LOCAL = 5;
  localparam int EVT_SRC_W = $clog2(EVT_SRCS);
  localparam int EVT_IN_DEPTH = 2;
  localparam int EVT_OUT_DEPTH = 2;
  localparam int LRSP_DEPTH = 2;
  localparam int TYPE_W = 3;
  localparam int TYPES = 1 << TYPE_W;
  localparam int INFO_DEPTH = FUNCS * TYPES;
  localparam int INFO_ADDR_W = $clog2(INFO_DEPTH);

  localparam logic [2:0] EVT_TYPE_NONE = 3'd7;

  function automatic logic [DST_W-1:0] route(ctl_op_e op, func_t func);
    logic global_op;
    global_op = op == CTL_NS_FORMAT || op == CTL_OPCODE_ATTR || op == CTL_HOST_LIMITS ||
        op == CTL_TICK;
    if (!global_op && 32'(func) >= FUNCS) begin
      return DST_W'(DST_LOCAL);
    end
    unique case (op)
      CTL_SQ_CREATE, CTL_CQ_CREATE, CTL_SQ_DELETE, CTL_CQ_DELETE, CTL_FUNC_RES:
      return DST_W'(DST_QCTX);
      CTL_TAG_PART, CTL_FETCH_WEIGHT, CTL_ARB, CTL_FETCH_LIMIT: return DST_W'(DST_FETCH_ARB);
      CTL_NS_FORMAT, CTL_NS_ATTACH, CTL_OPCODE_ATTR: return DST_W'(DST_CMD_PARSE);
      CTL_ABORT: return DST_W'(DST_SQE_FETCH);
      CTL_DMA_WEIGHT: return DST_W'(DST_DMA);
      CTL_VEC_COAL, CTL_TICK: return DST_W'(DST_INTR);
      CTL_HOST_LIMITS: return DST_W'(DST_HOST_RD);
      CTL_FLR: return DST_W'(DST_RST_ERR);
      CTL_SHN_STATUS: return DST_W'(DST_REGS);
      default: return DST_W'(DST_LOCAL);
    endcase
  endfunction

  function automatic logic kept_type(evt_type_e etype);
    return etype == EVT_CC_CHANGE || etype == EVT_RESET_DONE;
  endfunction

  // request routing
  logic                                                       ctl_in_valid;
  ctl_req_t                                                   ctl_in;
  logic                                                       ctl_in_pop;
  logic      [                  DST_W-1:0]                    ctl_dst;
  logic      [                   DSTS-1:0]                    dst_push;
  logic      [                   DSTS-1:0]                    dst_in_ready;
  logic      [                   DSTS-1:0]                    dst_out_valid;
  logic      [                   DSTS-1:0]                    dst_out_ready;
  ctl_req_t  [                   DSTS-1:0]                    dst_out;

  // response merge
  logic      [               RSP_SRCS-1:0]                    rsp_in_valid;
  logic      [               RSP_SRCS-1:0]                    rsp_in_ready;
  ctl_rsp_t                                                   rsp_in          [ RSP_SRCS];
  logic      [               RSP_SRCS-1:0]                    rsp_q_valid;
  ctl_rsp_t                                                   rsp_q           [ RSP_SRCS];
  logic      [               RSP_SRCS-1:0]                    rsp_q_pop;
  logic                                                       rsp_pick_valid;
  logic      [               RSP_SRCS-1:0]                    rsp_pick_grant;
  logic      [       $clog2(RSP_SRCS)-1:0]                    rsp_pick_index;
  logic                                                       rsp_out_ready;
  logic                                                       rsp_take;

  // event hub
  logic      [              EVT_LOCAL-1:0]                    evt_in_valid;
  logic      [              EVT_LOCAL-1:0]                    evt_in_ready;
  evt_t                                                       evt_in          [EVT_LOCAL];
  logic      [               EVT_SRCS-1:0]                    evt_q_valid;
  evt_t                                                       evt_q           [ EVT_SRCS];
  logic      [               EVT_SRCS-1:0]                    evt_q_pop;
  logic                                                       evt_pick_valid;
  logic      [               EVT_SRCS-1:0]                    evt_pick_grant;
  logic      [              EVT_SRC_W-1:0]                    evt_pick_index;
  logic                                                       lrsp_room;
  logic                                                       evt_take;
  logic                                                       op_local;
  evt_t                                                       op_evt;
  ctl_op_e                                                    op_code;
  func_t                                                      op_func;
  logic      [                       15:0]                    op_index;
  func_t                                                      op_any_func;
  logic                                                       op_func_ok;
  logic      [                 FIDX_W-1:0]                    op_fidx;
  evt_type_e                                                  op_type;
  logic                                                       op_type_ok;
  logic      [                 TYPE_W-1:0]                    op_tidx;
  logic                                                       op_armed;
  logic                                                       op_kept;
  logic                                                       op_rearm_ok;
  logic                                                       op_send;
  logic                                                       op_keep;
  logic                                                       op_arm;
  logic                                                       op_resend;
  logic      [                  FUNCS-1:0][NUM_EVT_TYPES-1:0] armed_r;
  logic      [                  FUNCS-1:0]                    kept_cc_r;
  logic      [                  FUNCS-1:0]                    kept_done_r;
  logic      [                       31:0]                    kept_cc_info;
  logic                                                       kept_wr_r;
  logic      [                 FIDX_W-1:0]                    kept_wr_fidx_r;
  logic      [                       31:0]                    kept_wr_info_r;
  logic                                                       kept_fwd_r;
  logic      [                       31:0]                    kept_fwd_info_r;
  logic      [                       31:0]                    kept_ram_info;
  logic                                                       s1_send_r;
  logic                                                       s1_resend_r;
  evt_type_e                                                  s1_type_r;
  logic      [                       31:0]                    s1_info_r;
  logic      [                 FIDX_W-1:0]                    s1_fidx_r;
  logic      [                  FUNCS-1:0]                    s1_send_func_r;
  logic      [                  TYPES-1:0]                    s1_type_hot_r;
  logic                                                       s1_rsp_r;
  ctl_rsp_t                                                   s1_rsp_fields_r;
  logic      [                       31:0]                    s1_info;
  logic                                                       s1_merge;
  logic                                                       s1_info_wr;
  logic                                                       s2_info_wr_r;
  logic      [                 FIDX_W-1:0]                    s2_fidx_r;
  evt_type_e                                                  s2_type_r;
  logic      [                       31:0]                    s2_info_r;
  logic      [                  FUNCS-1:0][        TYPES-1:0] pend_r;
  logic      [                  FUNCS-1:0][        TYPES-1:0] pend_open;
  logic      [                  FUNCS-1:0]                    func_req;
  logic                                                       func_pick_valid;
  logic      [                 FIDX_W-1:0]                    func_pick_index;
  logic                                                       type_pick_valid;
  logic      [                 TYPE_W-1:0]                    type_pick_index;
  logic                                                       out_take;
  logic                                                       out_s1_r;
  logic      [                 FIDX_W-1:0]                    out_fidx_r;
  logic      [                 TYPE_W-1:0]                    out_type_r;
  logic      [                       31:0]                    out_info;
  logic                                                       last_wr_r;
  logic      [                 FIDX_W-1:0]                    last_fidx_r;
  evt_type_e                                                  last_type_r;
  logic      [                       31:0]                    last_info_r;
  logic                                                       out_forward;
  logic      [                       31:0]                    out_word;
  logic                                                       evt_out_ready;
  logic      [$clog2(EVT_OUT_DEPTH+1)-1:0]                    evt_out_count;
  logic                                                       lrsp_in_ready;
  logic      [   $clog2(LRSP_DEPTH+1)-1:0]                    lrsp_count;
  logic                                                       lrsp_valid;
  ctl_rsp_t                                                   lrsp;

  // admin command queue
  logic                                                       adm_pop_r;

  ocn_fifo_ram #(
      .WIDTH($bits(adm_cmd_t)),
      .DEPTH(ADM_CMD_DEPTH)
  ) u_adm_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_adm_cmd_valid),
      .o_in_ready (o_adm_cmd_ready),
      .i_in_data  (i_adm_cmd),
      .o_out_valid(o_fw_adm_valid),
      .i_out_ready(i_fw_adm_ready),
      .o_out_data (o_fw_adm),
      .o_count    ()
  );

  // Credits count commands only, so a flush marker leaving the queue returns none.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_pop_r <= 1'b0;
    end else begin
      adm_pop_r <= o_fw_adm_valid && i_fw_adm_ready && o_fw_adm.kind == CM_CMD;
    end
  end

  assign o_adm_pop_valid = adm_pop_r;

  // transfers and dones
  ocn_skid #(
      .WIDTH($bits(xfer_msg_t))
  ) u_xfer_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_fw_xfer_valid),
      .o_in_ready (o_fw_xfer_ready),
      .i_in_data  (i_fw_xfer),
      .o_out_valid(o_fw_xfer_valid),
      .i_out_ready(i_fw_xfer_ready),
      .o_out_data (o_fw_xfer)
  );

  ocn_skid #(
      .WIDTH($bits(xfer_done_t))
  ) u_done_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_fw_done_valid),
      .o_in_ready (o_fw_done_ready),
      .i_in_data  (i_fw_done),
      .o_out_valid(o_fw_done_valid),
      .i_out_ready(i_fw_done_ready),
      .o_out_data (o_fw_done)
  );

  // control request intake
  ocn_skid #(
      .WIDTH($bits(ctl_req_t))
  ) u_ctl_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_fw_ctl_valid),
      .o_in_ready (o_fw_ctl_ready),
      .i_in_data  (i_fw_ctl),
      .o_out_valid(ctl_in_valid),
      .i_out_ready(ctl_in_pop),
      .o_out_data (ctl_in)
  );

  assign ctl_dst = route(ctl_in.op, ctl_in.func);
  assign ctl_in_pop = ctl_in_valid && dst_in_ready[ctl_dst];

  // one small queue per destination, so a busy unit holds back only its own requests
  for (genvar dst = 0; dst < DSTS; dst++) begin : g_dst
    assign dst_push[dst] = ctl_in_valid && ctl_dst == DST_W'(dst);

    ocn_fifo #(
        .WIDTH($bits(ctl_req_t)),
        .DEPTH(DST_DEPTH)
    ) u_q (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (dst_push[dst]),
        .o_in_ready (dst_in_ready[dst]),
        .i_in_data  (ctl_in),
        .o_out_valid(dst_out_valid[dst]),
        .i_out_ready(dst_out_ready[dst]),
        .o_out_data (dst_out[dst]),
        .o_count    ()
    );
  end

  assign o_qctx_ctl_valid = dst_out_valid[DST_QCTX];
  assign o_qctx_ctl = dst_out[DST_QCTX];
  assign dst_out_ready[DST_QCTX] = i_qctx_ctl_ready;
  assign o_fetch_arb_ctl_valid = dst_out_valid[DST_FETCH_ARB];
  assign o_fetch_arb_ctl = dst_out[DST_FETCH_ARB];
  assign dst_out_ready[DST_FETCH_ARB] = i_fetch_arb_ctl_ready;
  assign o_cmd_parse_ctl_valid = dst_out_valid[DST_CMD_PARSE];
  assign o_cmd_parse_ctl = dst_out[DST_CMD_PARSE];
  assign dst_out_ready[DST_CMD_PARSE] = i_cmd_parse_ctl_ready;
  assign o_dma_ctl_valid = dst_out_valid[DST_DMA];
  assign o_dma_ctl = dst_out[DST_DMA];
  assign dst_out_ready[DST_DMA] = i_dma_ctl_ready;
  assign o_intr_ctl_valid = dst_out_valid[DST_INTR];
  assign o_intr_ctl = dst_out[DST_INTR];
  assign dst_out_ready[DST_INTR] = i_intr_ctl_ready;
  assign o_host_rd_ctl_valid = dst_out_valid[DST_HOST_RD];
  assign o_host_rd_ctl = dst_out[DST_HOST_RD];
  assign dst_out_ready[DST_HOST_RD] = i_host_rd_ctl_ready;
  assign o_rst_err_ctl_valid = dst_out_valid[DST_RST_ERR];
  assign o_rst_err_ctl = dst_out[DST_RST_ERR];
  assign dst_out_ready[DST_RST_ERR] = i_rst_err_ctl_ready;
  assign o_regs_ctl_valid = dst_out_valid[DST_REGS];
  assign o_regs_ctl = dst_out[DST_REGS];
  assign dst_out_ready[DST_REGS] = i_regs_ctl_ready;
  assign o_sqe_fetch_ctl_valid = dst_out_valid[DST_SQE_FETCH];
  assign o_sqe_fetch_ctl = dst_out[DST_SQE_FETCH];
  assign dst_out_ready[DST_SQE_FETCH] = i_sqe_fetch_ctl_ready;
  assign dst_out_ready[DST_LOCAL] = evt_q_pop[EVT_LOCAL];

  // response merge, round robin over the answering units
  assign rsp_in_valid = {
    lrsp_valid,
    i_regs_ctl_rsp_valid,
    i_rst_err_ctl_rsp_valid,
    i_host_rd_ctl_rsp_valid,
    i_intr_ctl_rsp_valid,
    i_dma_ctl_rsp_valid,
    i_cmd_parse_ctl_rsp_valid,
    i_fetch_arb_ctl_rsp_valid,
    i_qctx_ctl_rsp_valid
  };
  assign rsp_in[DST_QCTX] = i_qctx_ctl_rsp;
  assign rsp_in[DST_FETCH_ARB] = i_fetch_arb_ctl_rsp;
  assign rsp_in[DST_CMD_PARSE] = i_cmd_parse_ctl_rsp;
  assign rsp_in[DST_DMA] = i_dma_ctl_rsp;
  assign rsp_in[DST_INTR] = i_intr_ctl_rsp;
  assign rsp_in[DST_HOST_RD] = i_host_rd_ctl_rsp;
  assign rsp_in[DST_RST_ERR] = i_rst_err_ctl_rsp;
  assign rsp_in[DST_REGS] = i_regs_ctl_rsp;
  assign rsp_in[RSP_LOCAL] = lrsp;
  assign o_qctx_ctl_rsp_ready = rsp_in_ready[DST_QCTX];
  assign o_fetch_arb_ctl_rsp_ready = rsp_in_ready[DST_FETCH_ARB];
  assign o_cmd_parse_ctl_rsp_ready = rsp_in_ready[DST_CMD_PARSE];
  assign o_dma_ctl_rsp_ready = rsp_in_ready[DST_DMA];
  assign o_intr_ctl_rsp_ready = rsp_in_ready[DST_INTR];
  assign o_host_rd_ctl_rsp_ready = rsp_in_ready[DST_HOST_RD];
  assign o_rst_err_ctl_rsp_ready = rsp_in_ready[DST_RST_ERR];
  assign o_regs_ctl_rsp_ready = rsp_in_ready[DST_REGS];

  for (genvar src = 0; src < RSP_SRCS; src++) begin : g_rsp
    ocn_fifo #(
        .WIDTH($bits(ctl_rsp_t)),
        .DEPTH(RSP_DEPTH)
    ) u_q (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (rsp_in_valid[src]),
        .o_in_ready (rsp_in_ready[src]),
        .i_in_data  (rsp_in[src]),
        .o_out_valid(rsp_q_valid[src]),
        .i_out_ready(rsp_q_pop[src]),
        .o_out_data (rsp_q[src]),
        .o_count    ()
    );

    assign rsp_q_pop[src] = rsp_take && rsp_pick_grant[src];
  end

  ocn_rr_pick #(
      .N(RSP_SRCS)
  ) u_rsp_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rsp_q_valid),
      .i_advance(rsp_take),
      .o_valid  (rsp_pick_valid),
      .o_grant  (rsp_pick_grant),
      .o_index  (rsp_pick_index)
  );

  assign rsp_take = rsp_pick_valid && rsp_out_ready;

  ocn_skid #(
      .WIDTH($bits(ctl_rsp_t))
  ) u_rsp_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (rsp_take),
      .o_in_ready (rsp_out_ready),
      .i_in_data  (rsp_q[rsp_pick_index]),
      .o_out_valid(o_fw_ctl_rsp_valid),
      .i_out_ready(i_fw_ctl_rsp_ready),
      .o_out_data (o_fw_ctl_rsp)
  );

  // event intake
  assign evt_in_valid = {
    i_rst_err_evt_valid, i_intr_evt_fw_valid, i_tag_evt_valid, i_cpl_evt_valid, i_regs_evt_valid
  };
  assign evt_in[0] = i_regs_evt;
  assign evt_in[1] = i_cpl_evt;
  assign evt_in[2] = i_tag_evt;
  assign evt_in[3] = i_intr_evt_fw;
  assign evt_in[4] = i_rst_err_evt;
  assign o_regs_evt_ready = evt_in_ready[0];
  assign o_cpl_evt_ready = evt_in_ready[1];
  assign o_tag_evt_ready = evt_in_ready[2];
  assign o_intr_evt_fw_ready = evt_in_ready[3];
  assign o_rst_err_evt_ready = evt_in_ready[4];

  for (genvar src = 0; src < EVT_LOCAL; src++) begin : g_evt
    ocn_fifo #(
        .WIDTH($bits(evt_t)),
        .DEPTH(EVT_IN_DEPTH)
    ) u_q (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (evt_in_valid[src]),
        .o_in_ready (evt_in_ready[src]),
        .i_in_data  (evt_in[src]),
        .o_out_valid(evt_q_valid[src]),
        .i_out_ready(evt_q_pop[src]),
        .o_out_data (evt_q[src]),
        .o_count    ()
    );
  end

  // local requests share the hub so that a rearm and an event never race
  assign evt_q_valid[EVT_LOCAL] = dst_out_valid[DST_LOCAL] && lrsp_room;
  assign evt_q[EVT_LOCAL] = '0;

  for (genvar src = 0; src < EVT_SRCS; src++) begin : g_evt_pop
    assign evt_q_pop[src] = evt_take && evt_pick_grant[src];
  end

  // Hub stage 0: pick one event or local request and update the arm state. No
  // event waits on firmware here, because a sent event only becomes pending.
  assign lrsp_room = 32'(lrsp_count) + 32'(s1_rsp_r) < LRSP_DEPTH;

  ocn_rr_pick #(
      .N(EVT_SRCS)
  ) u_evt_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (evt_q_valid),
      .i_advance(evt_take),
      .o_valid  (evt_pick_valid),
      .o_grant  (evt_pick_grant),
      .o_index  (evt_pick_index)
  );

  assign evt_take = evt_pick_valid;
  assign op_local = evt_pick_grant[EVT_LOCAL];
  assign op_evt = evt_q[evt_pick_index];
  assign op_code = dst_out[DST_LOCAL].op;
  assign op_func = dst_out[DST_LOCAL].func;
  assign op_index = dst_out[DST_LOCAL].index;
  assign op_any_func = op_local ? op_func : op_evt.func;
  assign op_func_ok = 32'(op_any_func) < FUNCS;
  assign op_fidx = op_func_ok ? FIDX_W'(op_any_func) : '0;
  assign op_type = op_local ? evt_type_e'(op_index[2:0]) : op_evt.etype;
  assign op_type_ok = op_type != EVT_TYPE_NONE;
  assign op_tidx = op_type_ok ? op_type : '0;
  assign op_rearm_ok = op_code == CTL_EVT_REARM && op_type_ok && op_func_ok;
  assign op_armed = op_type_ok && op_func_ok && armed_r[op_fidx][op_tidx];
  assign op_kept = (op_type == EVT_CC_CHANGE && kept_cc_r[op_fidx]) ||
      (op_type == EVT_RESET_DONE && kept_done_r[op_fidx]);

  always_comb begin
    op_send = 1'b0;
    op_keep = 1'b0;
    op_arm = 1'b0;
    op_resend = 1'b0;
    if (evt_take) begin
      if (!op_local) begin
        op_send = op_armed;
        op_keep = !op_armed && op_func_ok && kept_type(op_type);
      end else if (op_rearm_ok) begin
        op_resend = op_kept;
        op_arm = !op_kept;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '1;
      kept_cc_r <= '0;
      kept_done_r <= '0;
    end else begin
      if (op_send) begin
        armed_r[op_fidx][op_tidx] <= 1'b0;
      end
      if (op_arm) begin
        armed_r[op_fidx][op_tidx] <= 1'b1;
      end
      if ((op_keep || op_resend) && op_type == EVT_CC_CHANGE) begin
        kept_cc_r[op_fidx] <= op_keep;
      end
      if ((op_keep || op_resend) && op_type == EVT_RESET_DONE) begin
        kept_done_r[op_fidx] <= op_keep;
      end
    end
  end

  // only the latest CC value of a held change is kept
  // The write is registered, because the function of the pick would
  // otherwise drive the write mask of a packed macro row in the same cycle.
  // A resend in the cycle after the keep takes the registered value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_wr_r  <= 1'b0;
      kept_fwd_r <= 1'b0;
    end else begin
      kept_wr_r  <= op_keep && op_type == EVT_CC_CHANGE;
      kept_fwd_r <= op_resend && kept_wr_r && kept_wr_fidx_r == op_fidx;
    end
  end

  always_ff @(posedge i_clk) begin
    kept_wr_fidx_r  <= op_fidx;
    kept_wr_info_r  <= op_evt.info;
    kept_fwd_info_r <= kept_wr_info_r;
  end

  ocn_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(FUNCS)
  ) u_kept_info (
      .i_clk    (i_clk),
      .i_wr_en  (kept_wr_r),
      .i_wr_addr(kept_wr_fidx_r),
      .i_wr_data(kept_wr_info_r),
      .i_rd_en  (op_resend),
      .i_rd_addr(op_fidx),
      .o_rd_data(kept_ram_info)
  );

  assign kept_cc_info = kept_fwd_r ? kept_fwd_info_r : kept_ram_info;

  // hub stage 1: make the event pending, and send the local answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_send_r <= 1'b0;
      s1_send_func_r <= '0;
      s1_rsp_r <= 1'b0;
    end else begin
      s1_send_r <= op_send || op_resend;
      s1_send_func_r <= (op_send || op_resend) ? FUNCS'(1) << op_fidx : '0;
      s1_rsp_r <= evt_take && op_local;
    end
  end

  always_ff @(posedge i_clk) begin
    if (evt_take) begin
      s1_resend_r <= op_resend;
      s1_type_r <= op_type;
      s1_info_r <= op_local ? '0 : op_evt.info;
      s1_fidx_r <= op_fidx;
      s1_type_hot_r <= TYPES'(1) << op_type;
      s1_rsp_fields_r.op <= op_code;
      s1_rsp_fields_r.func <= op_func;
      s1_rsp_fields_r.index <= op_index;
      s1_rsp_fields_r.rc <= op_rearm_ok ? CR_OK : CR_INVALID;
      s1_rsp_fields_r.data <= '0;
    end
  end

  assign s1_info = (s1_resend_r && s1_type_r == EVT_CC_CHANGE) ? kept_cc_info : s1_info_r;

  // A type is only armed again while its event is pending when firmware
  // rearms it before taking the event. A second event is then merged into the
  // pending one: an error type is dropped and a kept type replaces the info.
  assign s1_merge = pend_r[s1_fidx_r][s1_type_r];
  assign s1_info_wr = s1_send_r && (!s1_merge || kept_type(s1_type_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      if (out_take) begin
        pend_r[func_pick_index][type_pick_index] <= 1'b0;
      end
      if (s1_send_r) begin
        pend_r[s1_fidx_r][s1_type_r] <= 1'b1;
      end
    end
  end

  // hub stage 2: write the info
  // The write is registered because the macros' lane masks are wide nets
  // that get no buffers before placement.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_info_wr_r <= 1'b0;
    end else begin
      s2_info_wr_r <= s1_info_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_info_wr) begin
      s2_fidx_r <= s1_fidx_r;
      s2_type_r <= s1_type_r;
      s2_info_r <= s1_info;
    end
  end

  ocn_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(INFO_DEPTH)
  ) u_pend_info (
      .i_clk    (i_clk),
      .i_wr_en  (s2_info_wr_r),
      .i_wr_addr(INFO_ADDR_W'({s2_fidx_r, s2_type_r})),
      .i_wr_data(s2_info_r),
      .i_rd_en  (out_take),
      .i_rd_addr(INFO_ADDR_W'({func_pick_index, type_pick_index})),
      .o_rd_data(out_info)
  );

  // Pending events go out round robin over functions, then over types. The
  // entry in stage 1 is left out, because its info is not written yet. Its
  // function and type come decoded from stage 0 to keep the decode off the
  // pick.
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      pend_open[f] = pend_r[f] & ~({TYPES{s1_send_func_r[f]}} & s1_type_hot_r);
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_func_req
    assign func_req[f] = |pend_open[f];
  end

  ocn_rr_pick #(
      .N(FUNCS)
  ) u_func_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (func_req),
      .i_advance(out_take),
      .o_valid  (func_pick_valid),
      .o_grant  (),
      .o_index  (func_pick_index)
  );

  ocn_rr_pick #(
      .N(TYPES)
  ) u_type_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (pend_open[func_pick_index]),
      .i_advance(out_take),
      .o_valid  (type_pick_valid),
      .o_grant  (),
      .o_index  (type_pick_index)
  );

  assign out_take = func_pick_valid && 32'(evt_out_count) + 32'(out_s1_r) < EVT_OUT_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_s1_r <= 1'b0;
    end else begin
      out_s1_r <= out_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_take) begin
      out_fidx_r <= func_pick_index;
      out_type_r <= type_pick_index;
    end
  end

  // A read that meets the stage 2 write of its entry returns the old word, so
  // that write is kept for a cycle and forwarded into the output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_wr_r <= 1'b0;
    end else begin
      last_wr_r <= s2_info_wr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_info_wr_r) begin
      last_fidx_r <= s2_fidx_r;
      last_type_r <= s2_type_r;
      last_info_r <= s2_info_r;
    end
  end

  assign out_forward = last_wr_r && out_fidx_r == last_fidx_r && out_type_r == TYPE_W'(last_type_r);
  assign out_word = out_forward ? last_info_r : out_info;

  ocn_fifo #(
      .WIDTH($bits(evt_t)),
      .DEPTH(EVT_OUT_DEPTH)
  ) u_evt_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (out_s1_r),
      .o_in_ready (evt_out_ready),
      .i_in_data  ({out_type_r, func_t'(out_fidx_r), out_word}),
      .o_out_valid(o_fw_evt_valid),
      .i_out_ready(i_fw_evt_ready),
      .o_out_data (o_fw_evt),
      .o_count    (evt_out_count)
  );

  ocn_fifo #(
      .WIDTH($bits(ctl_rsp_t)),
      .DEPTH(LRSP_DEPTH)
  ) u_lrsp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (s1_rsp_r),
      .o_in_ready (lrsp_in_ready),
      .i_in_data  (s1_rsp_fields_r),
      .o_out_valid(lrsp_valid),
      .i_out_ready(rsp_in_ready[RSP_LOCAL]),
      .o_out_data (lrsp),
      .o_count    (lrsp_count)
  );

`ifndef SYNTHESIS
  // a resent CC change carries the info of the latest keep
  logic [31:0] kept_model[FUNCS];

  always_ff @(posedge i_clk) begin
    if (op_keep && op_type == EVT_CC_CHANGE) begin
      kept_model[op_fidx] <= op_evt.info;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_send_r && s1_resend_r && s1_type_r == EVT_CC_CHANGE |-> kept_cc_info == kept_model[s1_fidx_r])
  else $error("ocn_fw_if: resent CC change lost its kept info");

  // output streams hold until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fw_ctl_rsp_valid && !i_fw_ctl_rsp_ready |=> o_fw_ctl_rsp_valid && $stable(
      o_fw_ctl_rsp
  ))
  else $error("ocn_fw_if: control response changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fw_evt_valid && !i_fw_evt_ready |=> o_fw_evt_valid && $stable(
      o_fw_evt
  ))
  else $error("ocn_fw_if: event changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fw_adm_valid && !i_fw_adm_ready |=> o_fw_adm_valid && $stable(
      o_fw_adm
  ))
  else $error("ocn_fw_if: admin command changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fw_xfer_valid && !i_fw_xfer_ready |=> o_fw_xfer_valid && $stable(
      o_fw_xfer
  ))
  else $error("ocn_fw_if: transfer changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fw_done_valid && !i_fw_done_ready |=> o_fw_done_valid && $stable(
      o_fw_done
  ))
  else $error("ocn_fw_if: done changed while stalled");
  for (genvar dst = 0; dst < DSTS; dst++) begin : g_dst_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dst_out_valid[dst] && !dst_out_ready[dst] |=> dst_out_valid[dst] && $stable(
        dst_out[dst]
    ))
    else $error("ocn_fw_if: request to a unit changed while stalled");
  end

  // queue overflow
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_s1_r |-> evt_out_ready)
  else $error("ocn_fw_if: event queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_rsp_r |-> lrsp_in_ready)
  else $error("ocn_fw_if: local response queue overflow");

  // hub invariants
  assert property (@(posedge i_clk) disable iff (!i_rst_n) func_pick_valid |-> type_pick_valid)
  else $error("ocn_fw_if: pending function without a pending type");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_send_r |-> s1_type_r != EVT_TYPE_NONE)
  else $error("ocn_fw_if: pending event with an unknown type");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_send_func_r == (s1_send_r ? FUNCS'(1) << s1_fidx_r : '0) &&
      (!s1_send_r || s1_type_hot_r == TYPES'(1) << s1_type_r))
  else $error("ocn_fw_if: decoded stage 1 entry out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evt_take && !op_local |-> op_evt.etype != EVT_TYPE_NONE && 32'(op_evt.func) < FUNCS)
  else $error("ocn_fw_if: event with an unknown type or function");
  for (genvar f = 0; f < FUNCS; f++) begin : g_arm_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(kept_cc_r[f] && armed_r[f][EVT_CC_CHANGE]) && !(kept_done_r[f] && armed_r[f][EVT_RESET_DONE]))
    else $error("ocn_fw_if: event kept while its type is armed");
  end
`endif

endmodule
