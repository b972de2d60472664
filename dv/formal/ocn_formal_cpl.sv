module ocn_formal_cpl
  import ocn_pkg::*;
  import ocn_cpl_pkg::*;
#(
    // check each CQE where it enters the write queue instead of on AW
    parameter bit AT_QUEUE = 1'b0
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

  // interrupt notices against CQE write responses, saturating, which can
  // only make the check stricter
  logic [2:0] intr_credit_r;
  logic intr_paid;

  assign intr_paid = b_take && !i_cqe_b;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intr_credit_r <= '0;
    end else if (intr_paid && !intr_take && intr_credit_r != '1) begin
      intr_credit_r <= intr_credit_r + 1'b1;
    end else if (intr_take && !intr_paid && intr_credit_r != '0) begin
      intr_credit_r <= intr_credit_r - 1'b1;
    end
  end

  // watched CQ, any slot, fixed for the run
  qidx_t watch_r;
  qptr_t head_r;
  qptr_t tail_r;
  qptr_t tail_next;
  qptr_t fill_next;
  qptr_t aw_slot;
  logic  watch_aw;
  logic  watch_db;
  logic  db_in_range;

  // taken in the reset cycle and held, which makes it a free constant
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_r <= i_watch;
    end
  end

  // The unbounded proof creates the watched CQ once. Other CQs are created
  // and invalidated freely.
  logic created_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      created_r <= 1'b0;
    end else if (cq_create && i_qbcast.qidx == watch_r) begin
      created_r <= 1'b1;
    end
  end

  if (AT_QUEUE) begin : g_at_queue
    assign aw_slot  = u_dut.cqe_out.addr[4+:QPTR_W];
    assign watch_aw = u_dut.s3_cqe_r && u_dut.s3_cq_r == watch_r;
  end else begin : g_at_aw
    assign aw_slot  = o_cqe_aw.addr[4+:QPTR_W];
    assign watch_aw = aw_take && o_cqe_aw.addr[CQ_BASE_SHIFT+:QIDX_W] == watch_r;
  end
  assign watch_db = i_cq_db_valid && i_cq_db.qidx == watch_r;
  assign tail_next = (tail_r == qptr_t'(size_r[watch_r])) ? '0 : tail_r + 1'b1;
  assign fill_next = (tail_next == qptr_t'(size_r[watch_r])) ? '0 : tail_next + 1'b1;
  assign db_in_range = (head_r <= tail_r) ?
      (i_cq_db.head >= head_r && i_cq_db.head <= tail_r) :
      (i_cq_db.head >= head_r || i_cq_db.head <= tail_r);

  always_ff @(posedge i_clk) begin
    if (cq_create && i_qbcast.qidx == watch_r) begin
      head_r <= '0;
      tail_r <= '0;
    end else begin
      if (db_take && i_cq_db.qidx == watch_r) begin
        head_r <= i_cq_db.head;
      end
      if (watch_aw) begin
        tail_r <= tail_next;
      end
    end
  end

  // the four I/O queues of the function and its admin queue
  function automatic logic used(qidx_t qidx);
    return 32'(qidx) < USED_IOQ || qidx == admin_qidx('0);
  endfunction

  // environment
  always_comb begin
    assume (used(watch_r));
    if (!i_rst_n) begin
      assume (!i_cpl_req_valid && !i_cq_db_valid && !i_sq_head_valid && !i_qbcast_valid);
      assume (!i_cqe_b_valid && !i_flush_valid && !i_cqe_w_sent);
    end else begin
      if (i_cpl_req_valid) begin
        assume (!busy_r[i_cpl_req.tag]);
        assume (used(i_cpl_req.ctx.cqidx));
        assume (used(i_cpl_req.ctx.sqidx));
        assume (live_r[i_cpl_req.ctx.cqidx]);
      end
      if (i_cq_db_valid) begin
        assume (used(i_cq_db.qidx));
        assume (live_r[i_cq_db.qidx]);
        assume (i_cq_db.head <= qptr_t'(size_r[i_cq_db.qidx]));
      end
      if (watch_db) begin
        assume (db_in_range);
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
        assume (!(cpl_take && i_cpl_req.ctx.cqidx == i_qbcast.qidx));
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
    end
  end

  // no CQE lands outside the free slots of the watched CQ, slots fill in
  // order, and every interrupt notice follows a CQE write response
  always_ff @(posedge i_clk) begin
    if (i_rst_n && watch_aw) begin
      assert (aw_slot == tail_r);
      assert (tail_next != head_r);
    end
    if (i_rst_n && intr_take) begin
      assert (intr_credit_r != '0);
    end
  end

  // helper invariants for the unbounded proof, which checks at the queue
  function automatic logic in_span(qptr_t value, qptr_t low, qptr_t high);
    return (low <= high) ? (value >= low && value <= high) : (value >= low || value <= high);
  endfunction

  cq_state_t ram_state;
  qptr_t ram_head;
  logic [2:0] intr_ring_sum;
  logic create_pending;
  logic queued_watch;
  logic w1_hit;
  logic w2_hit;

  assign ram_state = cq_state_t'(u_dut.u_state.g_flop.mem[watch_r]);
  assign ram_head = u_dut.u_head.g_flop.mem[watch_r];
  assign intr_ring_sum = 3'(u_dut.u_out.u_intr.rd_ptr_r) + 3'(u_dut.u_out.u_intr.count_r);
  // the broadcast skid holds {kind, qidx}
  assign create_pending = (u_dut.u_qb_in.out_valid_r &&
      u_dut.u_qb_in.out_data_r == {QB_CQ_CREATE, watch_r})
      || (u_dut.u_qb_in.skid_valid_r && u_dut.u_qb_in.skid_data_r == {QB_CQ_CREATE, watch_r})
      || (u_dut.s1_valid_r && u_dut.s1_r.kind == CO_CREATE && u_dut.s1_r.cq == watch_r)
      || (u_dut.s2_valid_r && u_dut.s2_r.kind == CO_CREATE && u_dut.s2_r.cq == watch_r);
  assign queued_watch = u_dut.s3_cqe_r && u_dut.s3_cq_r == watch_r;
  assign w1_hit = u_dut.w1_valid_r && u_dut.w1_cq_r == watch_r;
  assign w2_hit = u_dut.w2_valid_r && u_dut.w2_cq_r == watch_r;

  // head doorbells of the watched CQ on their way, oldest first
  logic [3:0] db_pend;
  qptr_t db_value[4];
  cq_db_t db_out;
  cq_db_t db_skid;

  assign db_out = u_dut.u_db_in.out_data_r;
  assign db_skid = u_dut.u_db_in.skid_data_r;
  assign db_pend[0] = u_dut.s2_valid_r && u_dut.s2_r.kind == CO_DB && u_dut.s2_r.cq == watch_r;
  assign db_pend[1] = u_dut.s1_valid_r && u_dut.s1_r.kind == CO_DB && u_dut.s1_r.cq == watch_r;
  assign db_pend[2] = u_dut.u_db_in.out_valid_r && db_out.qidx == watch_r;
  assign db_pend[3] = u_dut.u_db_in.skid_valid_r && db_skid.qidx == watch_r;
  assign db_value[0] = u_dut.s2_r.db_head;
  assign db_value[1] = u_dut.s1_r.db_head;
  assign db_value[2] = db_out.head;
  assign db_value[3] = db_skid.head;

  if (AT_QUEUE) begin : g_doorbells
    always_ff @(posedge i_clk) begin
      if (i_rst_n && created_r && !create_pending) begin
        for (int i = 0; i < 4; i++) begin
          if (db_pend[i]) begin
            assert (in_span(db_value[i], ram_head, head_r));
            assert (db_value[i] <= qptr_t'(size_r[watch_r]));
            if (db_pend >> (i + 1) == '0) begin
              assert (db_value[i] == head_r);
            end
            for (int j = i + 1; j < 4; j++) begin
              if (db_pend[j]) begin
                assert (in_span(db_value[j], db_value[i], head_r));
              end
            end
          end
        end
      end
    end
  end

  if (AT_QUEUE) begin : g_helpers
    always_ff @(posedge i_clk) begin
      // interrupt notices in the flop and the queue behind their write responses
      if (i_rst_n) begin
        assert (u_dut.u_out.u_intr.wr_ptr_r <= 2'd2 && u_dut.u_out.u_intr.rd_ptr_r <= 2'd2);
        assert (3'(u_dut.u_out.u_intr.count_r) + 3'(u_dut.u_out.intr_push_r) <= 3'd3);
        assert (intr_ring_sum == 3'(u_dut.u_out.u_intr.wr_ptr_r)
            || intr_ring_sum == 3'(u_dut.u_out.u_intr.wr_ptr_r) + 3'd3);
        assert (3'(u_dut.u_out.u_intr.count_r) + 3'(u_dut.u_out.intr_push_r) <= intr_credit_r);
      end
      if (i_rst_n && created_r && !create_pending) begin
        assert (ram_state.tail == (queued_watch ? tail_next : tail_r));
        assert (in_span(head_r, ram_head, ram_state.tail));
        assert (ram_state.tail <= qptr_t'(size_r[watch_r]) && ram_head <= qptr_t'(size_r[watch_r]));
        assert (tail_r <= qptr_t'(size_r[watch_r]) && head_r <= qptr_t'(size_r[watch_r]));
        if (u_dut.s2_valid_r && u_dut.s2_r.cq == watch_r) begin
          assert (u_dut.state == ram_state && u_dut.head == ram_head);
        end
      end
      if (i_rst_n && u_dut.s2_valid_r && u_dut.s2_r.cq == watch_r && !w1_hit && !w2_hit) begin
        assert (u_dut.s2_state_r == ram_state);
      end
    end
  end

  // nothing of the watched CQ sits ahead of its create
  cpl_req_t cpl_out_req;
  cpl_req_t cpl_skid_req;
  chain_op_t chain_entry[16];
  logic create_in_skid;
  logic create_in_s1;
  logic create_in_s2;
  logic op_s1_watch;
  logic op_s2_watch;
  logic op_chain_watch;
  logic db_s1_watch;
  logic db_s2_watch;

  assign cpl_out_req = u_dut.u_cpl_in.out_data_r;
  assign cpl_skid_req = u_dut.u_cpl_in.skid_data_r;
  assign create_in_skid = (u_dut.u_qb_in.out_valid_r
      && u_dut.u_qb_in.out_data_r == {QB_CQ_CREATE, watch_r})
      || (u_dut.u_qb_in.skid_valid_r && u_dut.u_qb_in.skid_data_r == {QB_CQ_CREATE, watch_r});
  assign create_in_s1 = u_dut.s1_valid_r && u_dut.s1_r.kind == CO_CREATE && u_dut.s1_r.cq == watch_r;
  assign create_in_s2 = u_dut.s2_valid_r && u_dut.s2_r.kind == CO_CREATE && u_dut.s2_r.cq == watch_r;
  assign op_s1_watch = u_dut.s1_valid_r && u_dut.s1_r.kind inside {CO_CPL, CO_POP}
      && u_dut.s1_r.cq == watch_r;
  assign op_s2_watch = u_dut.s2_valid_r && u_dut.s2_r.kind inside {CO_CPL, CO_POP}
      && u_dut.s2_r.cq == watch_r;
  assign db_s1_watch = u_dut.s1_valid_r && u_dut.s1_r.kind == CO_DB && u_dut.s1_r.cq == watch_r;
  assign db_s2_watch = u_dut.s2_valid_r && u_dut.s2_r.kind == CO_DB && u_dut.s2_r.cq == watch_r;

  if (AT_QUEUE) begin : g_once
    always_comb begin
      if (i_rst_n && cq_create && i_qbcast.qidx == watch_r) begin
        assume (!created_r);
      end
    end
  end

  always_comb begin
    op_chain_watch = 1'b0;
    for (int i = 0; i < 16; i++) begin
      chain_entry[i] = chain_op_t'(u_dut.u_chain.mem_r[4'(u_dut.u_chain.rd_ptr_r+4'(i))]);
      if (5'(i) < u_dut.u_chain.count_r && chain_entry[i].cq == watch_r) begin
        op_chain_watch = 1'b1;
      end
    end
    if (u_dut.pop_valid && u_dut.pop.cq == watch_r) begin
      op_chain_watch = 1'b1;
    end
  end

  if (AT_QUEUE) begin : g_owners
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        assert (u_dut.u_chain.count_r <= 5'd16);
        assert (4'(u_dut.u_chain.wr_ptr_r - u_dut.u_chain.rd_ptr_r) == u_dut.u_chain.count_r[3:0]);
        assert (u_dut.u_chain.count_r == '0 || u_dut.pop_valid);
        assert (!u_dut.u_cpl_in.skid_valid_r || u_dut.u_cpl_in.out_valid_r);
        assert (!u_dut.u_qb_in.skid_valid_r || u_dut.u_qb_in.out_valid_r);
        // nothing of the watched CQ before it is created
        if (!created_r) begin
          assert (!op_s1_watch && !op_s2_watch && !queued_watch && !op_chain_watch);
          assert (!db_s1_watch && !db_s2_watch && db_pend == '0 && !u_dut.cq_live_r[watch_r]);
          assert (!create_pending && !live_r[watch_r]);
          assert (!(u_dut.u_cpl_in.out_valid_r && cpl_out_req.ctx.cqidx == watch_r));
          assert (!(u_dut.u_cpl_in.skid_valid_r && cpl_skid_req.ctx.cqidx == watch_r));
        end
        if (create_pending) begin
          assert (head_r == '0 && tail_r == '0);
          for (int i = 0; i < 4; i++) begin
            if (db_pend[i]) begin
              assert (db_value[i] == '0);
            end
          end
        end
        if (create_in_skid) begin
          assert (!op_s1_watch && !op_s2_watch && !queued_watch && !op_chain_watch);
          assert (!db_s1_watch && !db_s2_watch);
        end
        if (create_in_s1) begin
          assert (!op_s2_watch && !queued_watch && !op_chain_watch && !db_s2_watch);
        end
        if (create_in_s2) begin
          assert (!queued_watch && !op_chain_watch);
        end
      end
    end
  end

  // reachability
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (watch_aw && fill_next == head_r);
      cover (u_dut.s2_valid_r && u_dut.s2_r.kind == CO_CPL && u_dut.words_wr && u_dut.s2_r.cq == watch_r);
    end
  end

endmodule
