module fv_cpl_once
  import ocn_pkg::*;
  import ocn_cpl_pkg::*;
#(
    // check the CQ head rule instead of the tag properties, each cheaper alone
    parameter bit HEAD_RULE = 1'b0
) (
    input logic i_clk,

    // free stimulus
    input logic     i_cpl_req_valid,
    input cpl_req_t i_cpl_req,
    input logic     i_cq_db_valid,
    input cq_db_t   i_cq_db,
    input logic     i_sq_head_valid,
    input sq_head_t i_sq_head,
    input logic     i_qbcast_valid,
    input qbcast_t  i_qbcast,
    input logic     i_cqe_aw_ready,
    input logic     i_cqe_w_ready,
    input logic     i_cqe_b_valid,
    input logic     i_cqe_b,
    input logic     i_cqe_w_sent,
    input logic     i_cpl_release_ready,
    input logic     i_intr_evt_ready,
    input logic     i_evt_ready,
    input logic     i_flush_valid,
    input logic     i_rst_req,
    input logic     i_rst_end,
    input logic     i_vector_bit,
    input qidx_t    i_watch
);

  localparam int FUNCS = 1;
  localparam int CQ_BASE_SHIFT = 16;
  localparam int OUTSTANDING_W = 7;
  localparam int USED_IOQ = 4;
  // queues of two to four entries, which still wrap and fill
  localparam int SIZE_W = 2;

  logic i_rst_n;
  logic started_r = 1'b0;

  // dut ports
  logic o_cpl_req_ready;
  logic o_cq_db_ready;
  logic o_cq_db_taken;
  logic o_sq_head_ready;
  logic o_cq_ctx_rd_valid;
  qidx_t o_cq_ctx_rd_qidx;
  cq_ctx_t cq_ctx_rd_data;
  logic o_qbcast_ready;
  logic o_cqe_aw_valid;
  host_req_t o_cqe_aw;
  logic o_cqe_w_valid;
  wr_beat_t o_cqe_w;
  logic o_cqe_b_ready;
  logic o_cpl_release_valid;
  cpl_release_t o_cpl_release;
  logic o_intr_evt_valid;
  intr_evt_t o_intr_evt;
  logic o_intr_push_valid;
  func_t o_intr_push_func;
  logic o_evt_valid;
  evt_t o_evt;
  logic o_cpl_flush_ready;
  logic o_cpl_flush_done_valid;
  func_t o_cpl_flush_done;
  logic o_cpl_fatal_valid;
  func_t o_cpl_fatal;
  qid_t o_cpl_fatal_qid;
  logic [FUNCS-1:0] func_rst_r;
  func_res_t [FUNCS-1:0] func_res;

  // one reset cycle, then run
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign i_rst_n = started_r;

  assign func_res[0].qbase = '0;
  assign func_res[0].qcount = qidx_t'(USED_IOQ);
  assign func_res[0].vbase = '0;
  assign func_res[0].vcount = '0;

  ocn_cpl #(
      .FUNCS(FUNCS)
  ) u_dut (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cpl_req_valid       (i_cpl_req_valid),
      .o_cpl_req_ready       (o_cpl_req_ready),
      .i_cpl_req             (i_cpl_req),
      .i_cq_db_valid         (i_cq_db_valid),
      .o_cq_db_ready         (o_cq_db_ready),
      .i_cq_db               (i_cq_db),
      .o_cq_db_taken         (o_cq_db_taken),
      .i_sq_head_valid       (i_sq_head_valid),
      .o_sq_head_ready       (o_sq_head_ready),
      .i_sq_head             (i_sq_head),
      .o_cq_ctx_rd_valid     (o_cq_ctx_rd_valid),
      .o_cq_ctx_rd_qidx      (o_cq_ctx_rd_qidx),
      .i_cq_ctx_rd_data      (cq_ctx_rd_data),
      .i_qbcast_valid        (i_qbcast_valid),
      .o_qbcast_ready        (o_qbcast_ready),
      .i_qbcast              (i_qbcast),
      .o_cqe_aw_valid        (o_cqe_aw_valid),
      .i_cqe_aw_ready        (i_cqe_aw_ready),
      .o_cqe_aw              (o_cqe_aw),
      .o_cqe_w_valid         (o_cqe_w_valid),
      .i_cqe_w_ready         (i_cqe_w_ready),
      .o_cqe_w               (o_cqe_w),
      .i_cqe_b_valid         (i_cqe_b_valid),
      .o_cqe_b_ready         (o_cqe_b_ready),
      .i_cqe_b               (i_cqe_b),
      .i_cqe_w_sent          (i_cqe_w_sent),
      .o_cpl_release_valid   (o_cpl_release_valid),
      .i_cpl_release_ready   (i_cpl_release_ready),
      .o_cpl_release         (o_cpl_release),
      .o_intr_evt_valid      (o_intr_evt_valid),
      .i_intr_evt_ready      (i_intr_evt_ready),
      .o_intr_evt            (o_intr_evt),
      .o_intr_push_valid     (o_intr_push_valid),
      .o_intr_push_func      (o_intr_push_func),
      .o_evt_valid           (o_evt_valid),
      .i_evt_ready           (i_evt_ready),
      .o_evt                 (o_evt),
      .i_cpl_flush_valid     (i_flush_valid),
      .o_cpl_flush_ready     (o_cpl_flush_ready),
      .i_cpl_flush           (func_t'(0)),
      .o_cpl_flush_done_valid(o_cpl_flush_done_valid),
      .o_cpl_flush_done      (o_cpl_flush_done),
      .o_cpl_fatal_valid     (o_cpl_fatal_valid),
      .o_cpl_fatal           (o_cpl_fatal),
      .o_cpl_fatal_qid       (o_cpl_fatal_qid),
      .i_func_res            (func_res),
      .i_func_rst            (func_rst_r)
  );

  // handshakes
  logic cpl_take;
  logic db_take;
  logic qb_take;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic release_take;
  logic intr_take;
  logic flush_take;
  logic cq_create;
  logic cq_invalidate;

  assign cpl_take = i_cpl_req_valid && o_cpl_req_ready;
  assign db_take = i_cq_db_valid && o_cq_db_ready;
  assign qb_take = i_qbcast_valid;
  assign aw_take = o_cqe_aw_valid && i_cqe_aw_ready;
  assign w_take = o_cqe_w_valid && i_cqe_w_ready;
  assign b_take = i_cqe_b_valid && o_cqe_b_ready;
  assign release_take = o_cpl_release_valid && i_cpl_release_ready;
  assign intr_take = o_intr_evt_valid && i_intr_evt_ready;
  assign flush_take = i_flush_valid && o_cpl_flush_ready;
  assign cq_create = qb_take && i_qbcast.kind == QB_CQ_CREATE;
  assign cq_invalidate = qb_take && i_qbcast.kind == QB_CQ_INVALIDATE;

  // queue context owner
  logic [NUM_QSLOT-1:0] live_r;
  logic [SIZE_W-1:0] size_r[NUM_QSLOT];
  logic ien_r[NUM_QSLOT];
  qidx_t ctx_qidx_d1_r;
  qidx_t ctx_qidx_d2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      if (cq_create) begin
        live_r[i_qbcast.qidx] <= 1'b1;
        size_r[i_qbcast.qidx] <= i_qbcast.size_m1[SIZE_W-1:0];
        ien_r[i_qbcast.qidx]  <= i_vector_bit;
      end
      if (cq_invalidate) begin
        live_r[i_qbcast.qidx] <= 1'b0;
      end
    end
    ctx_qidx_d1_r <= o_cq_ctx_rd_qidx;
    ctx_qidx_d2_r <= ctx_qidx_d1_r;
  end

  always_comb begin
    cq_ctx_rd_data = '0;
    cq_ctx_rd_data.base = haddr_t'(ctx_qidx_d2_r) << CQ_BASE_SHIFT;
    cq_ctx_rd_data.size_m1 = qptr_t'(size_r[ctx_qidx_d2_r]);
    cq_ctx_rd_data.vector = vec_t'(ctx_qidx_d2_r);
    cq_ctx_rd_data.ien = ien_r[ctx_qidx_d2_r];
    cq_ctx_rd_data.qid = qid_t'(ctx_qidx_d2_r);
    cq_ctx_rd_data.func = '0;
  end

  // tags inside the unit, from the request to the release
  logic [NUM_TAG-1:0] busy_r;
  qidx_t tag_cq_r[NUM_TAG];
  logic [NUM_QSLOT-1:0] cq_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (release_take) begin
        busy_r[o_cpl_release.tag] <= 1'b0;
      end
      if (cpl_take) begin
        busy_r[i_cpl_req.tag]   <= 1'b1;
        tag_cq_r[i_cpl_req.tag] <= i_cpl_req.ctx.cqidx;
      end
    end
  end

  always_comb begin
    cq_busy = '0;
    for (int tag = 0; tag < NUM_TAG; tag++) begin
      if (busy_r[tag]) cq_busy[tag_cq_r[tag]] = 1'b1;
    end
  end

  // CQs of the doorbells accepted and not yet taken into the pipeline, in order
  logic [1:0] db_count_r;
  qidx_t db_cq_r[2];
  logic [NUM_QSLOT-1:0] db_waiting;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      db_count_r <= '0;
    end else begin
      db_count_r <= db_count_r + 2'(db_take) - 2'(o_cq_db_taken);
      if (o_cq_db_taken) begin
        db_cq_r[0] <= db_cq_r[1];
      end
      if (db_take) begin
        db_cq_r[db_count_r-2'(o_cq_db_taken)] <= i_cq_db.qidx;
      end
    end
  end

  always_comb begin
    db_waiting = '0;
    for (int i = 0; i < 2; i++) begin
      if (2'(i) < db_count_r) db_waiting[db_cq_r[i]] = 1'b1;
    end
  end

  // function reset: one flush per reset, and the reset ends once the flush is
  // done and the unit holds no tag
  logic flush_sent_r;
  logic flush_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      func_rst_r   <= '0;
      flush_sent_r <= 1'b0;
      flush_done_r <= 1'b0;
    end else begin
      if (!func_rst_r[0] && i_rst_req) begin
        func_rst_r[0] <= 1'b1;
      end else if (func_rst_r[0] && i_rst_end && flush_done_r && busy_r == '0) begin
        func_rst_r[0] <= 1'b0;
        flush_sent_r  <= 1'b0;
        flush_done_r  <= 1'b0;
      end
      if (flush_take) begin
        flush_sent_r <= 1'b1;
      end
      if (o_cpl_flush_done_valid) begin
        flush_done_r <= 1'b1;
      end
    end
  end

  // CQE beats held in the host write port, taken from the unit and not yet
  // sent to the host, and B responses owed for the beats sent. A beat may be
  // sent in the cycle it is taken, which admits more than the real port.
  logic [OUTSTANDING_W-1:0] w_held_r;
  logic [OUTSTANDING_W-1:0] b_owed_r;
  logic w_sent;

  assign w_sent = i_cqe_w_sent && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_held_r <= '0;
      b_owed_r <= '0;
    end else begin
      w_held_r <= w_held_r + OUTSTANDING_W'(w_take) - OUTSTANDING_W'(w_sent);
      b_owed_r <= b_owed_r + OUTSTANDING_W'(w_sent) - OUTSTANDING_W'(b_take);
    end
  end

  // CQ of every CQE address accepted on AW and not yet matched by its W beat,
  // which carries the CID
  localparam int AW_AHEAD = 8;
  localparam int AHEAD_W = $clog2(AW_AHEAD + 1);

  logic [AHEAD_W-1:0] ahead_r;
  qidx_t ahead_cq_r[AW_AHEAD];
  qidx_t w_cq;
  cid_t w_cid;

  assign w_cq  = (ahead_r == '0) ? o_cqe_aw.addr[CQ_BASE_SHIFT+:QIDX_W] : ahead_cq_r[0];
  assign w_cid = o_cqe_w.strb[0] ? o_cqe_w.data[96+:16] : o_cqe_w.data[128+96+:16];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      ahead_r <= ahead_r + AHEAD_W'(aw_take) - AHEAD_W'(w_take);
      for (int i = 0; i < AW_AHEAD; i++) begin
        if (w_take) begin
          ahead_cq_r[i] <= (i + 1 < AW_AHEAD) ? ahead_cq_r[i+1] : '0;
        end
        if (aw_take && 32'(ahead_r) - 32'(w_take) == i) begin
          ahead_cq_r[i] <= o_cqe_aw.addr[CQ_BASE_SHIFT+:QIDX_W];
        end
      end
    end
  end

  // Written tail and head of one watched CQ, fixed for the run. The tail
  // steps at each CQE beat sent for it, and the head at each head doorbell
  // taken for it.
  localparam int UNSENT_MAX = 10;
  localparam int UNSENT_W = $clog2(UNSENT_MAX + 1);

  qidx_t watch_r;
  logic [UNSENT_W-1:0] unsent_r;
  logic [UNSENT_MAX-1:0] unsent_watched_r;
  logic aw_watched;
  qptr_t written_r;
  qptr_t written_next;
  qptr_t host_head_r;
  logic db_watched;
  logic db_accept;
  logic db_refuse;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_r <= i_watch;
    end
  end

  assign aw_watched = o_cqe_aw.addr[CQ_BASE_SHIFT+:QIDX_W] == watch_r;
  assign written_next = (written_r == qptr_t'(size_r[watch_r])) ? '0 : written_r + 1'b1;
  assign db_watched = u_dut.s2_valid_r && u_dut.s2_r.kind == CO_DB && u_dut.s2_r.cq == watch_r;
  assign db_accept = db_watched && u_dut.head_wr;
  assign db_refuse = db_watched && !u_dut.head_wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsent_r <= '0;
    end else begin
      unsent_r <= unsent_r + UNSENT_W'(aw_take) - UNSENT_W'(w_sent);
      for (int i = 0; i < UNSENT_MAX; i++) begin
        if (w_sent) begin
          unsent_watched_r[i] <= (i + 1 < UNSENT_MAX) ? unsent_watched_r[i+1] : 1'b0;
        end
        if (aw_take && 32'(unsent_r) - 32'(w_sent) == i) begin
          unsent_watched_r[i] <= aw_watched;
        end
      end
    end
    if (cq_create && i_qbcast.qidx == watch_r) begin
      written_r   <= '0;
      host_head_r <= '0;
    end else begin
      if (w_sent && unsent_watched_r[0]) begin
        written_r <= written_next;
      end
      if (db_accept) begin
        host_head_r <= u_dut.s2_r.db_head;
      end
    end
  end

  function automatic logic in_span(qptr_t value, qptr_t low, qptr_t high);
    return (low <= high) ? (value >= low && value <= high) : (value >= low || value <= high);
  endfunction

  // a head doorbell is taken only up to the written tail of its CQ
  always_comb begin
    if (i_rst_n && HEAD_RULE && db_accept) begin
      assert (in_span(u_dut.s2_r.db_head, host_head_r, written_r));
    end
  end

  // per tag: the open completion request, its CQE writes and whether its
  // function was in reset meanwhile
  logic [NUM_TAG-1:0] req_r;
  logic [NUM_TAG-1:0] cqe_r;
  logic [NUM_TAG-1:0] rst_any_r;
  logic [NUM_TAG-1:0] rst_all_r;

  for (genvar t = 0; t < NUM_TAG; t++) begin : g_tag
    logic req_now;
    logic cqe_now;
    logic rel_now;

    assign req_now = cpl_take && i_cpl_req.tag == tag_t'(t);
    assign cqe_now = w_take && w_cid == cid_t'(t);
    assign rel_now = release_take && o_cpl_release.tag == tag_t'(t);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_r[t] <= 1'b0;
      end else if (req_now) begin
        req_r[t] <= 1'b1;
      end else if (rel_now) begin
        req_r[t] <= 1'b0;
      end
      if (req_now) begin
        cqe_r[t] <= 1'b0;
        rst_any_r[t] <= func_rst_r[0];
        rst_all_r[t] <= func_rst_r[0];
      end else begin
        if (cqe_now) begin
          cqe_r[t] <= 1'b1;
        end
        rst_any_r[t] <= rst_any_r[t] || func_rst_r[0];
        rst_all_r[t] <= rst_all_r[t] && func_rst_r[0];
      end
    end

    always_comb begin
      if (i_rst_n && !HEAD_RULE) begin
        // one CQE at most, on the CQ of the request
        if (cqe_now) begin
          assert (req_r[t] && !cqe_r[t]);
          assert (w_cq == tag_cq_r[t]);
        end

        // one release, posted after its CQE or discarded without one, and
        // discarded only while its function was in reset
        if (rel_now) begin
          assert (req_r[t]);
          assert (o_cpl_release.posted == cqe_r[t]);
          assert (o_cpl_release.posted || rst_any_r[t]);
        end

        // a request whose function stays in reset gets no CQE
        if (cqe_now) begin
          assert (!rst_all_r[t]);
        end
      end
    end
  end

  // queue context owner, and the CID of a request is its tag, so that the
  // CQE names it
  function automatic logic used(qidx_t qidx);
    return 32'(qidx) < USED_IOQ || qidx == admin_qidx('0);
  endfunction

  always_comb begin
    assume (used(watch_r));
    if (!i_rst_n) begin
      assume (!i_cpl_req_valid && !i_cq_db_valid && !i_sq_head_valid && !i_qbcast_valid);
      assume (!i_cqe_b_valid && !i_flush_valid && !i_cqe_w_sent);
    end else begin
      if (i_cpl_req_valid) begin
        assume (!busy_r[i_cpl_req.tag]);
        assume (i_cpl_req.ctx.cid == cid_t'(i_cpl_req.tag));
        assume (used(i_cpl_req.ctx.cqidx));
        assume (used(i_cpl_req.ctx.sqidx));
        assume (live_r[i_cpl_req.ctx.cqidx]);
      end
      if (i_cq_db_valid) begin
        assume (used(i_cq_db.qidx));
        assume (live_r[i_cq_db.qidx]);
        assume (i_cq_db.head <= qptr_t'(size_r[i_cq_db.qidx]));
      end
      if (i_sq_head_valid) begin
        assume (used(i_sq_head.qidx));
      end
      if (i_qbcast_valid) begin
        assume (o_qbcast_ready);
        assume (used(i_qbcast.qidx));
        assume (i_qbcast.kind inside {QB_SQ_CREATE, QB_CQ_CREATE, QB_SQ_DELETE_START,
                                      QB_SQ_INVALIDATE, QB_CQ_INVALIDATE});
      end
      if (cq_create) begin
        assume (!live_r[i_qbcast.qidx] && !cq_busy[i_qbcast.qidx]);
        assume (!db_waiting[i_qbcast.qidx] && !func_rst_r[0]);
        assume (i_qbcast.size_m1 != '0 && i_qbcast.size_m1 < qptr_t'(2 ** SIZE_W));
      end
      if (cq_invalidate) begin
        assume (live_r[i_qbcast.qidx] && !cq_busy[i_qbcast.qidx]);
        assume (!func_rst_r[0] || flush_done_r);
      end
      if (i_flush_valid) begin
        assume (func_rst_r[0] && !flush_sent_r);
      end
      if (i_cqe_b_valid) begin
        assume (b_owed_r != '0);
      end
      if (i_cqe_w_sent) begin
        assume (w_held_r != '0 || w_take);
      end
      // the port's W register holds 2 beats
      assume (w_held_r <= 2);
    end
  end

  // the cases of interest
  always_comb begin
    if (i_rst_n && !HEAD_RULE) begin
      cover (release_take && o_cpl_release.posted);
      cover (release_take && !o_cpl_release.posted);
      cover (u_dut.s2_valid_r && u_dut.s2_r.kind == CO_POP && !u_dut.in_reset && !u_dut.full);
      cover (u_dut.s2_valid_r && u_dut.s2_r.kind == CO_POP && u_dut.in_reset);
    end
    if (i_rst_n && HEAD_RULE) begin
      cover (db_accept && u_dut.s2_unsent_r && u_dut.s2_r.db_head != host_head_r);
      cover (db_refuse && in_span(u_dut.s2_r.db_head, host_head_r, u_dut.state.tail));
    end
  end

endmodule
