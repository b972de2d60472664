module fv_cmd_parse_once
  import ocn_pkg::*;
#(
    // ready cycles within which a taken SQE leaves as an allocation and, when
    // dispatched, as a command
    parameter int SERVICE = 6
) (
    input logic i_clk,

    input logic                      i_sqe_valid,
    input sqe_msg_t                  i_sqe,
    input logic                      i_free_tag_valid,
    input tag_t                      i_free_tag,
    input logic                      i_tag_alloc_ready,
    input logic                      i_adm_cmd_ready,
    input logic                      i_be_cmd_ready,
    input logic                      i_fmark_valid,
    input func_t                     i_fmark,
    input logic                      i_qbcast_valid,
    input qbcast_t                   i_qbcast,
    input logic                      i_ctl_valid,
    input ctl_req_t                  i_ctl,
    input logic                      i_ctl_rsp_ready,
    input func_cfg_t                 i_cfg,
    input logic      [ NUM_FUNC-1:0] i_func_rst,
    input logic      [NUM_QSLOT-1:0] i_sq_deleting
);

  localparam int FUNCS = NUM_FUNC;

  logic i_rst_n;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign i_rst_n = started_r;

  logic                   o_sqe_ready;
  logic                   o_free_tag_ready;
  logic                   o_tag_alloc_valid;
  tag_alloc_t             o_tag_alloc;
  logic                   o_adm_cmd_valid;
  adm_cmd_t               o_adm_cmd;
  logic                   o_be_cmd_valid;
  be_cmd_t                o_be_cmd;
  logic                   o_fmark_ready;
  logic                   o_del_passed_valid;
  qidx_t                  o_del_passed;
  logic                   o_oq_ret_valid;
  logic                   o_oq_ret;
  logic                   o_qbcast_ready;
  logic                   o_ctl_ready;
  logic                   o_ctl_rsp_valid;
  ctl_rsp_t               o_ctl_rsp;
  func_cfg_t  [FUNCS-1:0] func_cfg;

  for (genvar f = 0; f < FUNCS; f++) begin : g_cfg
    assign func_cfg[f] = i_cfg;
  end

  ocn_cmd_parse #(
      .FUNCS (FUNCS),
      .SGL_EN(1'b1),
      .PI_EN (1'b1)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sqe_valid       (i_sqe_valid),
      .o_sqe_ready       (o_sqe_ready),
      .i_sqe             (i_sqe),
      .i_free_tag_valid  (i_free_tag_valid),
      .o_free_tag_ready  (o_free_tag_ready),
      .i_free_tag        (i_free_tag),
      .o_tag_alloc_valid (o_tag_alloc_valid),
      .i_tag_alloc_ready (i_tag_alloc_ready),
      .o_tag_alloc       (o_tag_alloc),
      .o_adm_cmd_valid   (o_adm_cmd_valid),
      .i_adm_cmd_ready   (i_adm_cmd_ready),
      .o_adm_cmd         (o_adm_cmd),
      .o_be_cmd_valid    (o_be_cmd_valid),
      .i_be_cmd_ready    (i_be_cmd_ready),
      .o_be_cmd          (o_be_cmd),
      .i_fmark_valid     (i_fmark_valid),
      .o_fmark_ready     (o_fmark_ready),
      .i_fmark           (i_fmark),
      .o_del_passed_valid(o_del_passed_valid),
      .o_del_passed      (o_del_passed),
      .o_oq_ret_valid    (o_oq_ret_valid),
      .o_oq_ret          (o_oq_ret),
      .i_qbcast_valid    (i_qbcast_valid),
      .o_qbcast_ready    (o_qbcast_ready),
      .i_qbcast          (i_qbcast),
      .i_ctl_valid       (i_ctl_valid),
      .o_ctl_ready       (o_ctl_ready),
      .i_ctl             (i_ctl),
      .o_ctl_rsp_valid   (o_ctl_rsp_valid),
      .i_ctl_rsp_ready   (i_ctl_rsp_ready),
      .o_ctl_rsp         (o_ctl_rsp),
      .i_func_cfg        (func_cfg),
      .i_func_rst        (i_func_rst),
      .i_sq_deleting     (i_sq_deleting)
  );

  // handshakes
  logic tag_take;
  logic sqe_take;
  logic msg_take;
  logic ta_take;
  logic be_take;
  logic adm_take;
  logic all_ready;

  assign tag_take  = i_free_tag_valid && o_free_tag_ready;
  assign msg_take  = i_sqe_valid && o_sqe_ready;
  assign sqe_take  = msg_take && i_sqe.kind == SQM_SQE;
  assign ta_take   = o_tag_alloc_valid && i_tag_alloc_ready;
  assign be_take   = o_be_cmd_valid && i_be_cmd_ready && o_be_cmd.kind == CM_CMD;
  assign adm_take  = o_adm_cmd_valid && i_adm_cmd_ready && o_adm_cmd.kind == CM_CMD;
  assign all_ready = i_tag_alloc_ready && i_be_cmd_ready && i_adm_cmd_ready && i_ctl_rsp_ready;

  // the tag taken from the free list and not yet given to an SQE
  logic held_r;
  tag_t held_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else if (tag_take) begin
      held_r <= 1'b1;
    end else if (sqe_take) begin
      held_r <= 1'b0;
    end
    if (tag_take) begin
      held_tag_r <= i_free_tag;
    end
  end

  // per tag: the SQE it was given to and what has left for it
  logic [NUM_TAG-1:0] open_r;
  logic [NUM_TAG-1:0] ta_done_r;
  logic [NUM_TAG-1:0] be_done_r;
  logic [NUM_TAG-1:0] adm_done_r;
  logic [NUM_TAG-1:0] dispatch_r;
  logic [NUM_TAG-1:0] io_r;
  logic [NUM_TAG-1:0] err_r;
  logic [NUM_TAG-1:0] rst_any_r;
  logic [NUM_TAG-1:0] rst_all_r;
  func_t tag_func_r[NUM_TAG];
  qidx_t tag_sq_r[NUM_TAG];
  qidx_t tag_cq_r[NUM_TAG];
  cid_t tag_cid_r[NUM_TAG];
  logic [4:0] age_r[NUM_TAG];
  logic [NUM_TAG-1:0] closing;

  for (genvar t = 0; t < NUM_TAG; t++) begin : g_tag
    logic ta_now;
    logic be_now;
    logic adm_now;
    logic ta_seen;
    logic ta_dispatch;

    assign ta_now = ta_take && o_tag_alloc.tag == tag_t'(t);
    assign be_now = be_take && o_be_cmd.tag == tag_t'(t);
    assign adm_now = adm_take && o_adm_cmd.tag == tag_t'(t);
    assign ta_seen = ta_done_r[t] || ta_now;
    assign ta_dispatch = ta_done_r[t] ? dispatch_r[t] : o_tag_alloc.kind == TA_DISPATCH;
    assign closing[t] = open_r[t] && ta_seen
        && (!ta_dispatch || (io_r[t] ? (be_done_r[t] || be_now) : (adm_done_r[t] || adm_now)));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r[t] <= 1'b0;
      end else if (sqe_take && held_tag_r == tag_t'(t)) begin
        open_r[t] <= 1'b1;
      end else if (closing[t]) begin
        open_r[t] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (sqe_take && held_tag_r == tag_t'(t)) begin
        ta_done_r[t] <= 1'b0;
        be_done_r[t] <= 1'b0;
        adm_done_r[t] <= 1'b0;
        io_r[t] <= !is_admin_qidx(i_sqe.qidx);
        err_r[t] <= i_sqe.err;
        rst_any_r[t] <= i_func_rst[i_sqe.func];
        rst_all_r[t] <= i_func_rst[i_sqe.func];
        tag_func_r[t] <= i_sqe.func;
        tag_sq_r[t] <= i_sqe.qidx;
        tag_cq_r[t] <= i_sqe.cqidx;
        tag_cid_r[t] <= i_sqe.sqe[31:16];
        age_r[t] <= '0;
      end else begin
        if (ta_now) begin
          ta_done_r[t]  <= 1'b1;
          dispatch_r[t] <= o_tag_alloc.kind == TA_DISPATCH;
        end
        if (be_now) begin
          be_done_r[t] <= 1'b1;
        end
        if (adm_now) begin
          adm_done_r[t] <= 1'b1;
        end
        if (open_r[t] && !ta_done_r[t]) begin
          rst_any_r[t] <= rst_any_r[t] || i_func_rst[tag_func_r[t]];
          rst_all_r[t] <= rst_all_r[t] && i_func_rst[tag_func_r[t]];
        end
        if (open_r[t] && all_ready && age_r[t] != '1) begin
          age_r[t] <= age_r[t] + 1'b1;
        end
      end
    end

    always_comb begin
      if (i_rst_n) begin
        // a tag is handed out only when it is free
        if (i_free_tag_valid && i_free_tag == tag_t'(t)) begin
          assume (!open_r[t] && !(held_r && held_tag_r == tag_t'(t)));
        end

        // one allocation, of the SQE the tag was given to
        if (ta_now) begin
          assert (open_r[t] && !ta_done_r[t]);
          assert (o_tag_alloc.cpl.func == tag_func_r[t]);
          assert (o_tag_alloc.cpl.sqidx == tag_sq_r[t]);
          assert (o_tag_alloc.cpl.cqidx == tag_cq_r[t]);
          assert (o_tag_alloc.cpl.cid == tag_cid_r[t]);
          assert (o_tag_alloc.kind != TA_DROP || err_r[t] || rst_any_r[t] || i_func_rst[tag_func_r[t]]);
          assert (!(rst_all_r[t] && i_func_rst[tag_func_r[t]]) || o_tag_alloc.kind == TA_DROP);
          assert (o_tag_alloc.kind == TA_DISPATCH || (!be_done_r[t] && !adm_done_r[t]));
        end

        // at most one command, only for a dispatched SQE, to the queue of its kind
        if (be_now) begin
          assert (open_r[t] && io_r[t] && !be_done_r[t]);
          assert (!ta_done_r[t] || dispatch_r[t]);
          assert (o_be_cmd.func == tag_func_r[t]);
        end
        if (adm_now) begin
          assert (open_r[t] && !io_r[t] && !adm_done_r[t]);
          assert (!ta_done_r[t] || dispatch_r[t]);
          assert (o_adm_cmd.func == tag_func_r[t]);
        end

        // an open SQE leaves within the service bound of ready cycles
        assert (!open_r[t] || age_r[t] <= 5'(SERVICE));
      end
    end
  end

  // no input during the reset cycle
  always_comb begin
    if (!i_rst_n) begin
      assume (!i_sqe_valid && !i_free_tag_valid && !i_fmark_valid && !i_qbcast_valid && !i_ctl_valid);
    end
  end

  // an SQE is taken only with a tag, and a new tag only after the last was used
  always_comb begin
    if (i_rst_n) begin
      if (sqe_take) begin
        assert (held_r);
      end
      if (tag_take) begin
        assert (!held_r);
      end
      if (i_sqe_valid) begin
        assume (i_sqe.kind inside {SQM_SQE, SQM_DELETE, SQM_ABORT});
        assume (32'(i_sqe.func) < FUNCS);
      end
      if (i_fmark_valid) begin
        assume (32'(i_fmark) < FUNCS);
      end
    end
  end

  // the cases of interest
  always_comb begin
    if (i_rst_n) begin
      cover (ta_take && o_tag_alloc.kind == TA_DISPATCH && o_tag_alloc.cpl.admin);
      cover (be_take);
      cover (ta_take && o_tag_alloc.kind == TA_ERROR);
      cover (ta_take && o_tag_alloc.kind == TA_DROP);
    end
  end

endmodule
