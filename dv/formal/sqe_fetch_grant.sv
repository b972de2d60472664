module fv_sqe_fetch_grant
  import ocn_pkg::*;
  import ocn_sqe_fetch_pkg::*;
(
    input logic i_clk,

    input logic   i_sq_db_valid,
    input sq_db_t i_sq_db,
    input logic   i_sq_notify_ready,

    input logic   i_grant_valid,
    input grant_t i_grant,
    input logic   i_grant_done_ready,

    input logic i_fetch_rd_ready,
    input logic i_fetch_sent_valid,
    input logic i_fetch_sent_drop,
    input logic i_fetch_rdata_valid,
    input logic i_fetch_rdata_err,

    input logic i_sqe_ready,
    input logic i_sq_head_ready,

    input logic    i_qbcast_valid,
    input qbcast_t i_qbcast,
    input logic    i_del_mark_valid,
    input qidx_t   i_del_mark,

    input logic     i_ctl_valid,
    input ctl_req_t i_ctl,

    input logic [NUM_FUNC-1:0] i_func_rst
);

  localparam int FUNCS = NUM_FUNC;
  localparam int SLOTS = NUM_IOQ + FUNCS;
  localparam int ENTRY_DEPTH = 8;
  localparam int HOST_DEPTH = 4;
  localparam int HOST_PTR_W = $clog2(HOST_DEPTH);
  localparam int CREDIT_W = 7;
  localparam int MAX_SIZE_M1 = 15;
  localparam int SQ_BASE_SHIFT = 16;

  logic i_rst_n;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign i_rst_n = started_r;

  logic                    sq_db_ready;
  logic                    notify_valid;
  qidx_t                   notify;
  logic                    grant_ready;
  logic                    done_valid;
  grant_done_t             done;
  logic                    slot_free_valid;
  func_t                   slot_free;
  logic                    ctx_rd_valid;
  qidx_t                   ctx_rd_qidx;
  sq_ctx_t                 ctx_rd_data;
  logic                    rd_valid;
  host_req_t               rd;
  logic                    rdata_ready;
  rd_beat_t                rdata;
  logic                    sqe_valid;
  sqe_msg_t                sqe;
  logic                    head_valid;
  sq_head_t                head;
  logic                    fatal_valid;
  func_t                   fatal_func;
  qid_t                    fatal_qid;
  logic                    qbcast_ready;
  logic                    del_mark_ready;
  logic                    ctl_ready;
  func_res_t   [FUNCS-1:0] func_res;

  for (genvar f = 0; f < FUNCS; f++) begin : g_res
    assign func_res[f] = '{qbase: '0, qcount: IOQ_COUNT_W'(NUM_IOQ), vbase: '0, vcount: '0};
  end

  ocn_sqe_fetch #(
      .FUNCS      (FUNCS),
      .ENTRY_DEPTH(ENTRY_DEPTH)
  ) u_dut (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_sq_db_valid          (i_sq_db_valid),
      .o_sq_db_ready          (sq_db_ready),
      .i_sq_db                (i_sq_db),
      .o_sq_notify_valid      (notify_valid),
      .i_sq_notify_ready      (i_sq_notify_ready),
      .o_sq_notify            (notify),
      .i_grant_valid          (i_grant_valid),
      .o_grant_ready          (grant_ready),
      .i_grant                (i_grant),
      .o_grant_done_valid     (done_valid),
      .i_grant_done_ready     (i_grant_done_ready),
      .o_grant_done           (done),
      .o_fetch_slot_free_valid(slot_free_valid),
      .o_fetch_slot_free      (slot_free),
      .o_sq_ctx_rd_valid      (ctx_rd_valid),
      .o_sq_ctx_rd_qidx       (ctx_rd_qidx),
      .i_sq_ctx_rd_data       (ctx_rd_data),
      .o_fetch_rd_valid       (rd_valid),
      .i_fetch_rd_ready       (i_fetch_rd_ready),
      .o_fetch_rd             (rd),
      .i_fetch_sent_valid     (i_fetch_sent_valid),
      .i_fetch_sent_drop      (i_fetch_sent_drop),
      .i_fetch_rdata_valid    (i_fetch_rdata_valid),
      .o_fetch_rdata_ready    (rdata_ready),
      .i_fetch_rdata          (rdata),
      .o_sqe_valid            (sqe_valid),
      .i_sqe_ready            (i_sqe_ready),
      .o_sqe                  (sqe),
      .o_sq_head_valid        (head_valid),
      .i_sq_head_ready        (i_sq_head_ready),
      .o_sq_head              (head),
      .o_fetch_fatal_valid    (fatal_valid),
      .o_fetch_fatal          (fatal_func),
      .o_fetch_fatal_qid      (fatal_qid),
      .i_qbcast_valid         (i_qbcast_valid),
      .o_qbcast_ready         (qbcast_ready),
      .i_qbcast               (i_qbcast),
      .i_del_mark_valid       (i_del_mark_valid),
      .o_del_mark_ready       (del_mark_ready),
      .i_del_mark             (i_del_mark),
      .i_ctl_valid            (i_ctl_valid),
      .o_ctl_ready            (ctl_ready),
      .i_ctl                  (i_ctl),
      .i_func_res             (func_res),
      .i_func_rst             (i_func_rst)
  );

  // events at the ports
  logic  db_take;
  logic  grant_take;
  logic  done_take;
  logic  rd_take;
  logic  qb_take;
  logic  create_take;
  logic  inval_take;
  logic  mark_take;
  logic  sqe_take;
  logic  sqe_is_sqe;
  logic  sqe_is_marker;
  qidx_t rd_qidx;
  qptr_t rd_pos;
  fcnt_t rd_sqes;

  assign db_take = i_sq_db_valid && sq_db_ready;
  assign grant_take = i_grant_valid && grant_ready;
  assign done_take = done_valid && i_grant_done_ready;
  assign rd_take = rd_valid && i_fetch_rd_ready;
  assign qb_take = i_qbcast_valid && qbcast_ready;
  assign create_take = qb_take && i_qbcast.kind == QB_SQ_CREATE;
  assign inval_take = qb_take && i_qbcast.kind == QB_SQ_INVALIDATE;
  assign mark_take = i_del_mark_valid && del_mark_ready;
  assign sqe_take = sqe_valid && i_sqe_ready;
  assign sqe_is_sqe = sqe_take && sqe.kind == SQM_SQE;
  assign sqe_is_marker = sqe_take && sqe.kind == SQM_DELETE;

  // the SQ base is qidx times 64 KB, so a read names its SQ and slot
  assign rd_qidx = qidx_t'(rd.addr[SQ_BASE_SHIFT+QIDX_W-1:SQ_BASE_SHIFT]);
  assign rd_pos = qptr_t'(rd.addr[SQ_BASE_SHIFT-1:6]);
  assign rd_sqes = fcnt_t'(rd.length >> 6);

  // queue context store: static context, returned two cycles after the lookup
  logic [SLOTS-1:0] exist_r;
  qptr_t size_m1_r[SLOTS];
  qidx_t cq_r[SLOTS];
  logic ctx_valid_r;
  qidx_t ctx_qidx_r;
  sq_ctx_t ctx_r;

  always_ff @(posedge i_clk) begin
    ctx_valid_r <= ctx_rd_valid;
    ctx_qidx_r  <= ctx_rd_qidx;
    ctx_r       <= '0;
    if (32'(ctx_qidx_r) < SLOTS) begin
      ctx_r.base <= haddr_t'(ctx_qidx_r) << SQ_BASE_SHIFT;
      ctx_r.size_m1 <= size_m1_r[ctx_qidx_r];
      ctx_r.cqidx <= cq_r[ctx_qidx_r];
      ctx_r.qid <= (32'(ctx_qidx_r) >= NUM_IOQ) ? '0 : qid_t'(ctx_qidx_r) + 1'b1;
      ctx_r.func <= (32'(ctx_qidx_r) >= NUM_IOQ) ? func_t'(32'(ctx_qidx_r) - NUM_IOQ) : '0;
    end
  end

  assign ctx_rd_data = ctx_r;

  // host read port: reads in order, each sent or dropped, then its beats
  fcnt_t host_sqes_r[HOST_DEPTH];
  logic [HOST_DEPTH-1:0] host_drop_r;
  logic [HOST_PTR_W:0] host_wr_r;
  logic [HOST_PTR_W:0] host_sent_r;
  logic [HOST_PTR_W:0] host_data_r;
  logic [4:0] host_beat_r;
  logic host_data_head;
  logic host_data_drop;
  logic [4:0] host_beats;
  logic beat_take;
  logic beat_last;
  logic data_retire;

  assign host_data_head = host_data_r != host_sent_r;
  assign host_data_drop = host_drop_r[host_data_r[HOST_PTR_W-1:0]];
  assign host_beats = {host_sqes_r[host_data_r[HOST_PTR_W-1:0]], 1'b0};
  assign beat_take = i_fetch_rdata_valid && rdata_ready;
  assign beat_last = host_beat_r + 1'b1 == host_beats;
  assign data_retire = host_data_head && (host_data_drop || (beat_take && beat_last));

  always_comb begin
    rdata = '0;
    rdata.err = i_fetch_rdata_err;
    rdata.last = beat_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_wr_r   <= '0;
      host_sent_r <= '0;
      host_data_r <= '0;
      host_beat_r <= '0;
    end else begin
      if (rd_take) begin
        host_sqes_r[host_wr_r[HOST_PTR_W-1:0]] <= rd_sqes;
        host_wr_r <= host_wr_r + 1'b1;
      end
      if (i_fetch_sent_valid) begin
        host_drop_r[host_sent_r[HOST_PTR_W-1:0]] <= i_fetch_sent_drop;
        host_sent_r <= host_sent_r + 1'b1;
      end
      if (data_retire) begin
        host_data_r <= host_data_r + 1'b1;
        host_beat_r <= '0;
      end else if (beat_take) begin
        host_beat_r <= host_beat_r + 1'b1;
      end
    end
  end

  // shadow state per SQ
  logic [SLOTS-1:0] grant_out_r;
  logic [SLOTS-1:0] marked_r;
  logic [SLOTS-1:0] marker_out_r;
  logic [CREDIT_W-1:0] credit_r[SLOTS];
  logic [CREDIT_W-1:0] pend_r[SLOTS];
  qptr_t host_tail_r[SLOTS];
  qptr_t read_pos_r[SLOTS];
  qptr_t emit_pos_r[SLOTS];
  logic [1:0] db_pend_r[SLOTS];

  function automatic qptr_t ring_step(qptr_t pos, qptr_t count, qptr_t size_m1);
    logic [QPTR_W:0] sum;
    sum = (QPTR_W + 1)'(pos) + (QPTR_W + 1)'(count);
    return (sum > (QPTR_W + 1)'(size_m1)) ? qptr_t'(sum - (QPTR_W + 1)'(size_m1) - 1'b1) : qptr_t'(sum);
  endfunction

  function automatic qptr_t ring_dist(qptr_t from, qptr_t to, qptr_t size_m1);
    return (to >= from) ? to - from : to + size_m1 + 1'b1 - from;
  endfunction

  for (genvar q = 0; q < SLOTS; q++) begin : g_sq
    logic grant_now;
    logic done_now;
    logic rd_now;
    logic sqe_now;
    logic marker_now;
    logic create_now;
    logic [CREDIT_W-1:0] credit_add;
    logic [CREDIT_W-1:0] credit_sub;

    assign grant_now = grant_take && i_grant.qidx == qidx_t'(q);
    assign done_now = done_take && done.qidx == qidx_t'(q);
    assign rd_now = rd_take && rd_qidx == qidx_t'(q);
    assign sqe_now = sqe_is_sqe && sqe.qidx == qidx_t'(q);
    assign marker_now = sqe_is_marker && sqe.qidx == qidx_t'(q);
    assign create_now = create_take && i_qbcast.qidx == qidx_t'(q);
    assign credit_add = grant_now ? CREDIT_W'(i_grant.count) : '0;
    assign credit_sub = (done_now ? CREDIT_W'(done.unused) : '0) + (rd_now ? CREDIT_W'(rd_sqes) : '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        exist_r[q] <= 1'b0;
        grant_out_r[q] <= 1'b0;
        marked_r[q] <= 1'b0;
        marker_out_r[q] <= 1'b0;
        credit_r[q] <= '0;
        pend_r[q] <= '0;
        db_pend_r[q] <= '0;
      end else begin
        db_pend_r[q] <= db_pend_r[q] + 2'(db_take && i_sq_db.qidx == qidx_t'(q))
            - 2'(u_dut.db_go && u_dut.db.qidx == qidx_t'(q));
        credit_r[q] <= credit_r[q] + credit_add - credit_sub;
        pend_r[q] <= pend_r[q] + (rd_now ? CREDIT_W'(rd_sqes) : '0) - CREDIT_W'(sqe_now);
        if (grant_now) begin
          grant_out_r[q] <= 1'b1;
        end else if (done_now) begin
          grant_out_r[q] <= 1'b0;
        end
        if (create_now) begin
          exist_r[q] <= 1'b1;
          marked_r[q] <= 1'b0;
          marker_out_r[q] <= 1'b0;
        end else if (inval_take && i_qbcast.qidx == qidx_t'(q)) begin
          exist_r[q] <= 1'b0;
        end
        if (mark_take && i_del_mark == qidx_t'(q)) begin
          marked_r[q] <= 1'b1;
        end
        if (marker_now) begin
          marker_out_r[q] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (create_now) begin
        size_m1_r[q] <= i_qbcast.size_m1;
        cq_r[q] <= i_qbcast.cqidx;
        host_tail_r[q] <= '0;
        read_pos_r[q] <= '0;
        emit_pos_r[q] <= '0;
      end else begin
        if (db_take && i_sq_db.qidx == qidx_t'(q)) begin
          host_tail_r[q] <= i_sq_db.tail;
        end
        if (rd_now) begin
          read_pos_r[q] <= ring_step(read_pos_r[q], qptr_t'(rd_sqes), size_m1_r[q]);
        end
        if (sqe_now) begin
          emit_pos_r[q] <= ring_step(emit_pos_r[q], qptr_t'(1), size_m1_r[q]);
        end
      end
    end

    // properties
    always_comb begin
      if (i_rst_n) begin
        // a read only for a grant of its SQ, of granted SQEs posted by the
        // host, from the next unread slot and never across the wrap
        if (rd_now) begin
          assert (rd_sqes != '0 && 32'(rd_sqes) <= MAX_FETCH_SQES);
          assert (CREDIT_W'(rd_sqes) <= credit_r[q]);
          assert (rd_pos == read_pos_r[q]);
          assert (qptr_t'(rd_sqes) <= ring_dist(read_pos_r[q], host_tail_r[q], size_m1_r[q]));
          assert ((QPTR_W + 1)'(rd_pos) + (QPTR_W + 1)'(rd_sqes) <= (QPTR_W + 1)'(size_m1_r[q]) + 1'b1);
          assert (!marker_out_r[q]);
        end
        if (done_now) begin
          assert (grant_out_r[q]);
          assert (CREDIT_W'(done.unused) <= credit_r[q]);
        end

        // the delete marker only for a marker request, behind every SQE read
        // for the SQ, and no SQE of the SQ after it
        if (marker_now) begin
          assert (marked_r[q] && !marker_out_r[q]);
          assert (credit_r[q] == '0 && pend_r[q] == '0 && !grant_out_r[q]);
        end
        if (sqe_now) begin
          assert (pend_r[q] != '0);
          assert (!marker_out_r[q]);
          assert (sqe.pos == emit_pos_r[q]);
          assert (sqe.cqidx == cq_r[q]);
          assert (32'(sqe.func) < FUNCS);
        end
      end
    end

    // the arbiter: one grant out per SQ, none after the delete marker request
    // and none for an SQ that does not exist
    always_comb begin
      if (i_rst_n) begin
        if (i_grant_valid && i_grant.qidx == qidx_t'(q)) begin
          assume (exist_r[q] && !grant_out_r[q] && !marked_r[q]);
        end
        if (i_del_mark_valid && i_del_mark == qidx_t'(q)) begin
          assume (exist_r[q] && !marked_r[q] && !grant_out_r[q]);
          assume (!(i_grant_valid && i_grant.qidx == qidx_t'(q)));
        end
        if (i_sq_db_valid && i_sq_db.qidx == qidx_t'(q)) begin
          assume (exist_r[q] && i_sq_db.tail <= size_m1_r[q]);
          assume (ring_dist(
              emit_pos_r[q], i_sq_db.tail, size_m1_r[q]
          ) >= ring_dist(
              emit_pos_r[q], host_tail_r[q], size_m1_r[q]
          ));
        end
        if (i_qbcast_valid && i_qbcast.qidx == qidx_t'(q) && i_qbcast.kind == QB_SQ_CREATE) begin
          assume (!exist_r[q] && !grant_out_r[q] && credit_r[q] == '0 && pend_r[q] == '0);
          assume (!marked_r[q] || marker_out_r[q]);
          assume (i_qbcast.size_m1 != '0 && 32'(i_qbcast.size_m1) <= MAX_SIZE_M1);
          assume (32'(i_qbcast.cqidx) < SLOTS);
          assume (db_pend_r[q] == '0);
          assume (!(i_sq_db_valid && i_sq_db.qidx == qidx_t'(q)));
          assume (!(i_grant_valid && i_grant.qidx == qidx_t'(q)));
        end
        if (i_qbcast_valid && i_qbcast.qidx == qidx_t'(q) && i_qbcast.kind == QB_SQ_INVALIDATE) begin
          assume (exist_r[q] && !grant_out_r[q] && !(i_grant_valid && i_grant.qidx == qidx_t'(q)));
          assume (marker_out_r[q] || (|i_func_rst));
        end
      end
    end
  end

  // environment
  always_comb begin
    if (!i_rst_n) begin
      assume (!i_sq_db_valid && !i_grant_valid && !i_qbcast_valid && !i_del_mark_valid);
      assume (!i_ctl_valid && !i_fetch_sent_valid && !i_fetch_rdata_valid);
    end else begin
      if (i_grant_valid) begin
        assume (32'(i_grant.qidx) < SLOTS);
        assume (i_grant.count != '0 && 32'(i_grant.count) <= MAX_FETCH_SQES);
        assume (i_grant.func == ((32'(i_grant.qidx) >= NUM_IOQ) ? func_t'(32'(i_grant.qidx) - NUM_IOQ) : '0));
      end
      if (i_sq_db_valid) begin
        assume (32'(i_sq_db.qidx) < SLOTS);
      end
      if (i_del_mark_valid) begin
        assume (32'(i_del_mark) < SLOTS);
      end
      if (i_qbcast_valid) begin
        assume (32'(i_qbcast.qidx) < SLOTS);
        assume (i_qbcast.kind inside {QB_SQ_CREATE, QB_SQ_INVALIDATE});
      end
      if (i_ctl_valid) begin
        assume (32'(i_ctl.func) < FUNCS);
      end

      // the host port holds at most four reads, sends each once and returns
      // the beats of the reads it did not drop
      if (32'(host_wr_r - host_data_r) >= HOST_DEPTH) begin
        assume (!i_fetch_rd_ready);
      end
      if (i_fetch_sent_valid) begin
        assume (host_sent_r != host_wr_r);
      end
      if (i_fetch_rdata_valid) begin
        assume (host_data_head && !host_data_drop);
      end
    end
  end

  // the cases of interest
  always_comb begin
    if (i_rst_n) begin
      cover (rd_take && rd_sqes == fcnt_t'(MAX_FETCH_SQES));
      cover (sqe_is_marker);
    end
  end

endmodule
