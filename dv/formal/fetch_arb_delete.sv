module fv_fetch_arb_delete
  import ocn_pkg::*;
(
    input logic i_clk,

    input logic        i_sq_notify_valid,
    input qidx_t       i_sq_notify,
    input logic        i_grant_ready,
    input logic        i_grant_done_valid,
    input grant_done_t i_grant_done,
    input logic        i_fetch_slot_free_valid,
    input func_t       i_fetch_slot_free,
    input logic        i_qbcast_valid,
    input qbcast_t     i_qbcast,
    input logic        i_tag_free_valid,
    input tag_free_t   i_tag_free,
    input logic        i_adm_pop_valid,
    input logic        i_io_pop_valid,
    input logic        i_oq_ret_valid,
    input logic        i_oq_ret,
    input func_cfg_t   i_cfg,
    input logic        i_func_rst,
    input logic        i_ctl_valid,
    input ctl_req_t    i_ctl,
    input logic        i_ctl_rsp_ready
);

  localparam int FUNCS = NUM_FUNC;

  logic i_rst_n;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign i_rst_n = started_r;

  logic                  o_sq_notify_ready;
  logic                  o_grant_valid;
  grant_t                o_grant;
  logic                  o_grant_done_ready;
  logic                  o_qbcast_ready;
  logic                  o_sq_idle_valid;
  qidx_t                 o_sq_idle;
  logic      [FUNCS-1:0] o_func_idle;
  logic      [FUNCS-1:0] o_credit_idle;
  logic                  o_ctl_ready;
  logic                  o_ctl_rsp_valid;
  ctl_rsp_t              o_ctl_rsp;
  func_cfg_t [FUNCS-1:0] func_cfg;
  logic      [FUNCS-1:0] func_rst;

  assign func_cfg[0] = i_cfg;
  assign func_rst[0] = i_func_rst;

  ocn_fetch_arb #(
      .FUNCS(FUNCS)
  ) u_dut (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_sq_notify_valid      (i_sq_notify_valid),
      .o_sq_notify_ready      (o_sq_notify_ready),
      .i_sq_notify            (i_sq_notify),
      .o_grant_valid          (o_grant_valid),
      .i_grant_ready          (i_grant_ready),
      .o_grant                (o_grant),
      .i_grant_done_valid     (i_grant_done_valid),
      .o_grant_done_ready     (o_grant_done_ready),
      .i_grant_done           (i_grant_done),
      .i_fetch_slot_free_valid(i_fetch_slot_free_valid),
      .i_fetch_slot_free      (i_fetch_slot_free),
      .i_qbcast_valid         (i_qbcast_valid),
      .o_qbcast_ready         (o_qbcast_ready),
      .i_qbcast               (i_qbcast),
      .o_sq_idle_valid        (o_sq_idle_valid),
      .o_sq_idle              (o_sq_idle),
      .i_tag_free_valid       (i_tag_free_valid),
      .i_tag_free             (i_tag_free),
      .i_adm_pop_valid        (i_adm_pop_valid),
      .i_io_pop_valid         (i_io_pop_valid),
      .i_oq_ret_valid         (i_oq_ret_valid),
      .i_oq_ret               (i_oq_ret),
      .i_func_cfg             (func_cfg),
      .i_func_rst             (func_rst),
      .o_func_idle            (o_func_idle),
      .o_credit_idle          (o_credit_idle),
      .i_ctl_valid            (i_ctl_valid),
      .o_ctl_ready            (o_ctl_ready),
      .i_ctl                  (i_ctl),
      .o_ctl_rsp_valid        (o_ctl_rsp_valid),
      .i_ctl_rsp_ready        (i_ctl_rsp_ready),
      .o_ctl_rsp              (o_ctl_rsp)
  );

  // handshakes
  logic grant_take;
  logic done_take;
  logic qb_take;

  assign grant_take = o_grant_valid && i_grant_ready;
  assign done_take = i_grant_done_valid && o_grant_done_ready;
  assign qb_take = i_qbcast_valid && o_qbcast_ready;

  // per SQ: created, deleting, reported idle, and grants with the fetch engine
  logic [NUM_QSLOT-1:0] live_r;
  logic [NUM_QSLOT-1:0] deleting_r;
  logic [NUM_QSLOT-1:0] idle_r;
  logic [NUM_QSLOT-1:0] out_r;
  logic [NUM_QSLOT-1:0] walked_r;

  for (genvar q = 0; q < NUM_QSLOT; q++) begin : g_sq
    logic create_now;
    logic delete_now;
    logic invalidate_now;
    logic grant_now;
    logic done_now;
    logic idle_now;

    assign create_now = qb_take && i_qbcast.kind == QB_SQ_CREATE && i_qbcast.qidx == qidx_t'(q);
    assign delete_now = qb_take && i_qbcast.kind == QB_SQ_DELETE_START
        && i_qbcast.qidx == qidx_t'(q);
    assign invalidate_now = qb_take && i_qbcast.kind == QB_SQ_INVALIDATE
        && i_qbcast.qidx == qidx_t'(q);
    assign grant_now = grant_take && o_grant.qidx == qidx_t'(q);
    assign done_now = done_take && i_grant_done.qidx == qidx_t'(q);
    assign idle_now = o_sq_idle_valid && o_sq_idle == qidx_t'(q);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        live_r[q] <= 1'b0;
        deleting_r[q] <= 1'b0;
        idle_r[q] <= 1'b0;
        out_r[q] <= 1'b0;
        walked_r[q] <= 1'b0;
      end else begin
        if (create_now) begin
          live_r[q] <= 1'b1;
          deleting_r[q] <= 1'b0;
          idle_r[q] <= 1'b0;
        end
        if (delete_now) begin
          deleting_r[q] <= 1'b1;
        end
        if (invalidate_now) begin
          live_r[q] <= 1'b0;
          if (!idle_r[q]) begin
            walked_r[q] <= 1'b1;
          end
        end
        if (idle_now && deleting_r[q]) begin
          idle_r[q] <= 1'b1;
        end
        if (grant_now) begin
          out_r[q] <= 1'b1;
        end else if (done_now) begin
          out_r[q] <= 1'b0;
        end
      end
    end

    // an SQ invalidated by a reset walk is left to the reset drain from then on
    always_comb begin
      if (i_rst_n && !walked_r[q]) begin
        // no grant of an SQ once it is reported idle for its delete
        if (o_grant_valid && o_grant.qidx == qidx_t'(q)) begin
          assert (!idle_r[q]);
          assert (live_r[q]);
        end

        // one grant at a time, and none left with the fetch engine at the
        // idle report
        if (grant_now) begin
          assert (!out_r[q]);
        end
        if (idle_now) begin
          assert (deleting_r[q] && !out_r[q]);
        end
      end
    end

    // the fetch engine and the queue context store
    always_comb begin
      if (i_rst_n) begin
        if (i_grant_done_valid && i_grant_done.qidx == qidx_t'(q)) begin
          assume (out_r[q]);
        end
        if (i_sq_notify_valid && i_sq_notify == qidx_t'(q)) begin
          assume (live_r[q]);
        end
        if (i_qbcast_valid && i_qbcast.qidx == qidx_t'(q)) begin
          if (i_qbcast.kind == QB_SQ_CREATE) begin
            assume (!live_r[q] && !out_r[q]);
          end
          if (i_qbcast.kind == QB_SQ_DELETE_START) begin
            assume (live_r[q] && !deleting_r[q]);
          end
          // the reset walk of a function also invalidates its SQs
          if (i_qbcast.kind == QB_SQ_INVALIDATE) begin
            assume (live_r[q] && (idle_r[q] || i_func_rst));
          end
        end
      end
    end
  end

  // the grant done names the grant it answers
  grant_t granted_r[NUM_QSLOT];

  always_ff @(posedge i_clk) begin
    if (grant_take) begin
      granted_r[o_grant.qidx] <= o_grant;
    end
  end

  always_comb begin
    if (!i_rst_n) begin
      assume (!i_sq_notify_valid && !i_grant_done_valid && !i_qbcast_valid && !i_ctl_valid);
      assume (!i_fetch_slot_free_valid && !i_tag_free_valid && !i_adm_pop_valid);
      assume (!i_io_pop_valid && !i_oq_ret_valid);
    end else begin
      if (i_sq_notify_valid) begin
        assume (32'(i_sq_notify) < NUM_QSLOT);
      end
      if (i_grant_done_valid) begin
        assume (32'(i_grant_done.qidx) < NUM_QSLOT);
        assume (i_grant_done.func == granted_r[i_grant_done.qidx].func);
        assume (i_grant_done.admin_pool == granted_r[i_grant_done.qidx].admin_pool);
        assume (i_grant_done.unused <= granted_r[i_grant_done.qidx].count);
      end
      if (i_qbcast_valid) begin
        assume (32'(i_qbcast.qidx) < NUM_QSLOT);
        assume (i_qbcast.func == '0);
        assume (i_qbcast.kind inside {QB_SQ_CREATE, QB_SQ_DELETE_START, QB_SQ_INVALIDATE});
      end
      if (i_fetch_slot_free_valid) begin
        assume (i_fetch_slot_free == '0);
      end
      if (i_tag_free_valid) begin
        assume (i_tag_free.func == '0);
      end
    end
  end

  // the cases of interest
  always_comb begin
    if (i_rst_n) begin
      cover (grant_take && deleting_r[o_grant.qidx]);
      cover (o_sq_idle_valid && deleting_r[o_sq_idle] && o_grant_valid);
      cover (qb_take && i_qbcast.kind == QB_SQ_CREATE && idle_r[i_qbcast.qidx]);
    end
  end

endmodule
