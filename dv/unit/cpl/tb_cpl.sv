module tb_cpl;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam longint WATCHDOG = 1_500_000;
  localparam logic [63:0] CQ_BASE0 = 64'hc3a5_0010_0000_0000;
  // cycles from a completion's decision to its CQE write on the port
  localparam int RESET_MARGIN = 12;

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

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  // dut ports
  logic cpl_valid, cpl_ready;
  cpl_req_t cpl;
  logic db_valid, db_ready;
  cq_db_t db;
  logic sqh_valid, sqh_ready;
  sq_head_t sqh;
  logic ctx_rd_valid;
  qidx_t ctx_rd_qidx;
  cq_ctx_t ctx_rd_data;
  logic qb_valid, qb_ready;
  qbcast_t qb;
  logic aw_valid, aw_ready, w_valid, w_ready, b_valid, b_ready, b_err;
  logic w_sent;
  host_req_t aw;
  wr_beat_t  w;
  logic rel_valid, rel_ready;
  cpl_release_t rel;
  logic intr_valid, intr_ready;
  intr_evt_t intr;
  logic evt_valid, evt_ready;
  evt_t evt;
  logic flush_valid, flush_ready, flush_done_valid;
  func_t flush_func, flush_done;
  logic fatal_valid;
  func_t fatal;
  qid_t fatal_qid;
  logic [FUNCS-1:0] func_rst;
  func_res_t [FUNCS-1:0] func_res;

  ocn_cpl #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_cpl_req_valid       (cpl_valid),
      .o_cpl_req_ready       (cpl_ready),
      .i_cpl_req             (cpl),
      .i_cq_db_valid         (db_valid),
      .o_cq_db_ready         (db_ready),
      .i_cq_db               (db),
      .o_cq_db_taken         (),
      .i_sq_head_valid       (sqh_valid),
      .o_sq_head_ready       (sqh_ready),
      .i_sq_head             (sqh),
      .o_cq_ctx_rd_valid     (ctx_rd_valid),
      .o_cq_ctx_rd_qidx      (ctx_rd_qidx),
      .i_cq_ctx_rd_data      (ctx_rd_data),
      .i_qbcast_valid        (qb_valid),
      .o_qbcast_ready        (qb_ready),
      .i_qbcast              (qb),
      .o_cqe_aw_valid        (aw_valid),
      .i_cqe_aw_ready        (aw_ready),
      .o_cqe_aw              (aw),
      .o_cqe_w_valid         (w_valid),
      .i_cqe_w_ready         (w_ready),
      .o_cqe_w               (w),
      .i_cqe_b_valid         (b_valid),
      .o_cqe_b_ready         (b_ready),
      .i_cqe_b               (b_err),
      .i_cqe_w_sent          (w_sent),
      .o_cpl_release_valid   (rel_valid),
      .i_cpl_release_ready   (rel_ready),
      .o_cpl_release         (rel),
      .o_intr_evt_valid      (intr_valid),
      .i_intr_evt_ready      (intr_ready),
      .o_intr_evt            (intr),
      .o_intr_push_valid     (),
      .o_intr_push_func      (),
      .o_evt_valid           (evt_valid),
      .i_evt_ready           (evt_ready),
      .o_evt                 (evt),
      .i_cpl_flush_valid     (flush_valid),
      .o_cpl_flush_ready     (flush_ready),
      .i_cpl_flush           (flush_func),
      .o_cpl_flush_done_valid(flush_done_valid),
      .o_cpl_flush_done      (flush_done),
      .o_cpl_fatal_valid     (fatal_valid),
      .o_cpl_fatal           (fatal),
      .o_cpl_fatal_qid       (fatal_qid),
      .i_func_rst            (func_rst),
      .i_func_res            (func_res)
  );

  // queue configuration: CQ slot, its function, size, vector and the SQs on it
  typedef struct {
    int func;
    int size;
    int vector;
    bit ien;
    int qid;
    int sqs[$];
  } cq_cfg_t;

  cq_cfg_t cq_cfg[int];
  int cq_list[$];
  int sq_cq[int];
  int sq_qid[int];

  function automatic logic [63:0] cq_base(int cq);
    return CQ_BASE0 + 64'(cq) * 64'h1_0000;
  endfunction

  // qctx lookup, two cycles
  cq_ctx_t ctx_d1;
  always @(posedge clk) begin
    if (ctx_rd_valid) begin
      if (!cq_cfg.exists(int'(ctx_rd_qidx))) begin
        ctx_d1 <= '0;
      end else begin
        cq_cfg_t c;
        c = cq_cfg[int'(ctx_rd_qidx)];
        ctx_d1.base <= cq_base(int'(ctx_rd_qidx));
        ctx_d1.size_m1 <= qptr_t'(c.size - 1);
        ctx_d1.vector <= vec_t'(c.vector);
        ctx_d1.ien <= c.ien;
        ctx_d1.qid <= qid_t'(c.qid);
        ctx_d1.func <= func_t'(c.func);
      end
    end else begin
      ctx_d1 <= 'x;
    end
    ctx_rd_data <= ctx_d1;
  end

  // --- model state ---
  typedef enum {
    T_FREE,
    T_IN,
    T_DISCARD,
    T_WRITTEN,
    T_BDONE
  } tag_state_e;

  tag_state_e tag_state[NUM_TAG];
  cpl_req_t tag_req[NUM_TAG];
  int tag_sqhd_min[NUM_TAG];
  bit tag_err[NUM_TAG];
  int free_tags[$];

  int exp_q[int][$];
  int m_tail[int];
  bit m_phase[int];
  longint written[int];
  longint freed[int];
  int rung[int];
  int sqh_latest[int];
  int sqhd_last[int];
  int exp_intr[int];
  int exp_fatal[FUNCS];
  int exp_fatal_qid[FUNCS][$];
  bit f_rst[FUNCS];
  longint f_rst_at[FUNCS];

  // host memory: the phase bit of every slot, and the CQE
  bit mem_phase[int][int];
  cqe_t mem_cqe[int][int];
  int host_head[int];
  bit host_phase[int];
  bit host_stall[int];
  bit host_lag[int];
  int consumed = 0;

  int n_cqe = 0, n_park_seen = 0, n_discard = 0, n_evt = 0, n_err = 0, n_intr = 0;

  // stimulus queues
  cpl_req_t cpl_q[$];
  cq_db_t db_q[$];
  bit db_ok_q[$];
  sq_head_t sqh_q[$];
  qbcast_t qb_q[$];
  evt_t evt_exp[$];
  int cpl_rate = 80;
  int db_rate = 80;
  int aw_rate = 80;
  int w_rate = 80;
  int rel_rate = 80;
  int b_delay = 30;
  int sent_delay = 3;
  bit sent_hold = 1'b0;
  int err_rate = 0;

  task automatic model_reset();
    free_tags.delete();
    for (int t = 0; t < NUM_TAG; t++) begin
      tag_state[t] = T_FREE;
      free_tags.push_back(t);
    end
    foreach (cq_cfg[cq]) begin
      exp_q[cq].delete();
      m_tail[cq] = 0;
      m_phase[cq] = 1'b1;
      written[cq] = 0;
      freed[cq] = 0;
      rung[cq] = 0;
      host_head[cq] = 0;
      host_phase[cq] = 1'b1;
      host_stall[cq] = 1'b0;
      host_lag[cq] = 1'b0;
      for (int s = 0; s < cq_cfg[cq].size; s++) mem_phase[cq][s] = 1'b0;
    end
    foreach (sq_cq[sq]) begin
      sqh_latest[sq] = 0;
      sqhd_last[sq]  = 0;
    end
    for (int f = 0; f < FUNCS; f++) begin
      exp_fatal[f] = 0;
      exp_fatal_qid[f].delete();
      f_rst[f] = 1'b0;
    end
    exp_intr.delete();
    cpl_q.delete();
    db_q.delete();
    db_ok_q.delete();
    sqh_q.delete();
    qb_q.delete();
    evt_exp.delete();
  endtask

  // completion accepted by the engine
  task automatic model_cpl(cpl_req_t r);
    int t, cq;
    t  = int'(r.tag);
    cq = int'(r.ctx.cqidx);
    if (tag_state[t] != T_FREE) fail("stimulus reused a busy tag");
    tag_req[t] = r;
    tag_sqhd_min[t] = sqh_latest[int'(r.ctx.sqidx)];
    if (f_rst[int'(r.ctx.func)]) begin
      tag_state[t] = T_DISCARD;
    end else begin
      tag_state[t] = T_IN;
      exp_q[cq].push_back(t);
    end
  endtask

  // a function entering reset discards whatever has not been written
  task automatic model_func_reset(int f);
    f_rst[f] = 1'b1;
    f_rst_at[f] = cycle;
    foreach (exp_q[cq]) begin
      if (cq_cfg[cq].func == f) begin
        foreach (exp_q[cq][i]) tag_state[exp_q[cq][i]] = T_DISCARD;
        n_park_seen += exp_q[cq].size();
        exp_q[cq].delete();
      end
    end
  endtask

  function automatic int circ(int a, int b, int size);
    return (a - b + size) % size;
  endfunction

  // --- drivers ---
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        model_cpl(cpl);
        void'(cpl_q.pop_front());
      end
      if (cpl_valid && !cpl_ready) begin
        cpl_valid <= 1'b1;
      end else if (cpl_q.size() != 0 && $urandom_range(0, 99) < cpl_rate) begin
        cpl_valid <= 1'b1;
        cpl <= cpl_q[0];
      end else begin
        cpl_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      db_valid <= 1'b0;
    end else begin
      if (db_valid && db_ready) begin
        int cq;
        cq = int'(db.qidx);
        if (db_ok_q[0]) begin
          freed[cq] += circ(int'(db.head), rung[cq], cq_cfg[cq].size);
          rung[cq] = int'(db.head);
        end else begin
          evt_exp.push_back('{etype: EVT_CQ_DB_INVALID, func: func_t'(cq_cfg[cq].func),
                            info: {16'(db.head), 4'b0010, 12'(cq_cfg[cq].qid)}});
        end
        void'(db_q.pop_front());
        void'(db_ok_q.pop_front());
      end
      if (db_valid && !db_ready) begin
        db_valid <= 1'b1;
      end else if (db_q.size() != 0 && $urandom_range(0, 99) < db_rate) begin
        db_valid <= 1'b1;
        db <= db_q[0];
      end else begin
        db_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sqh_valid <= 1'b0;
    end else begin
      if (sqh_valid && sqh_ready) begin
        sqh_latest[int'(sqh.qidx)] = int'(sqh.head);
        void'(sqh_q.pop_front());
      end
      if (sqh_valid && !sqh_ready) begin
        sqh_valid <= 1'b1;
      end else if (sqh_q.size() != 0 && $urandom_range(0, 99) < 50) begin
        sqh_valid <= 1'b1;
        sqh <= sqh_q[0];
      end else begin
        sqh_valid <= 1'b0;
      end
    end
  end

  bit offer_at_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      qb_valid <= offer_at_reset && qb_q.size() != 0;
      if (qb_q.size() != 0) qb <= qb_q[0];
    end else begin
      if (qb_valid && qb_ready) begin
        if (qb.kind == QB_SQ_CREATE) begin
          sqh_latest[int'(qb.qidx)] = 0;
          sqhd_last[int'(qb.qidx)]  = 0;
        end
        void'(qb_q.pop_front());
      end
      if (qb_valid && !qb_ready) begin
        qb_valid <= 1'b1;
      end else if (qb_q.size() != 0) begin
        qb_valid <= 1'b1;
        qb <= qb_q[0];
      end else begin
        qb_valid <= 1'b0;
      end
    end
  end

  // --- host write port ---
  typedef struct {
    longint due;
    bit err;
    int tag;
  } b_rec_t;

  // a CQE beat taken from the engine reaches host memory when the write
  // port sends it, and only then can the host see it
  typedef struct {
    longint due;
    int cq;
    int slot;
    cqe_t cqe;
    b_rec_t b;
  } sent_rec_t;

  host_req_t aw_q[$];
  b_rec_t b_q[$];
  sent_rec_t sent_q[$];

  // map a CQE back to its tag through the expected order of its CQ
  task automatic check_cqe(host_req_t a, wr_beat_t beat);
    int cq, slot, t, sq, sqhd;
    cqe_t c;
    cq   = int'((a.addr - CQ_BASE0) >> 16);
    slot = int'(a.addr[15:4]);
    if (!cq_cfg.exists(cq)) fail($sformatf("CQE to an unknown address %h", a.addr));
    if (a.addr != cq_base(cq) + 64'(slot) * 64'd16)
      fail($sformatf("CQE address %h outside CQ %0d", a.addr, cq));
    if (a.length != 16 || a.addr[3:0] != 0) fail("CQE burst is not 16 aligned bytes");
    if (int'(a.func) != cq_cfg[cq].func) fail("CQE awuser");
    if (a.addr[4]) begin
      c = beat.data[255:128];
      if (beat.strb != {16'hffff, 16'h0}) fail("CQE strobe");
    end else begin
      c = beat.data[127:0];
      if (beat.strb != {16'h0, 16'hffff}) fail("CQE strobe");
    end
    if (!beat.last) fail("CQE beat without last");
    if (f_rst[cq_cfg[cq].func] && cycle > f_rst_at[cq_cfg[cq].func] + RESET_MARGIN)
      fail($sformatf("CQE for CQ %0d after its function entered reset", cq));
    if (exp_q[cq].size() == 0) fail($sformatf("CQE on CQ %0d with nothing expected", cq));
    t = exp_q[cq].pop_front();
    if (slot != m_tail[cq])
      fail($sformatf("CQ %0d CQE in slot %0d, expected %0d", cq, slot, m_tail[cq]));
    if (c[112] != m_phase[cq]) fail($sformatf("CQ %0d phase", cq));
    if (c[31:0] != tag_req[t].dw0 || c[63:32] != tag_req[t].dw1)
      fail($sformatf("CQ %0d tag %0d DW0/DW1 %h %h", cq, t, c[31:0], c[63:32]));
    if (c[127:113] != tag_req[t].status) fail($sformatf("CQ %0d tag %0d status", cq, t));
    if (c[111:96] != tag_req[t].ctx.cid || c[95:80] != tag_req[t].ctx.sqid)
      fail($sformatf("CQ %0d tag %0d CID/SQID", cq, t));
    sq   = int'(tag_req[t].ctx.sqidx);
    sqhd = int'(c[79:64]);
    if (circ(
            sqhd, tag_sqhd_min[t], 4096
        ) > circ(
            sqh_latest[sq], tag_sqhd_min[t], 4096
        ) || circ(
            sqhd, sqhd_last[sq], 4096
        ) > 2048)
      fail($sformatf(
           "SQ %0d SQHD %0d outside %0d..%0d or behind %0d",
           sq,
           sqhd,
           tag_sqhd_min[t],
           sqh_latest[sq],
           sqhd_last[sq]
           ));
    sqhd_last[sq] = sqhd;
    // no CQE into a slot the host has not freed
    written[cq]++;
    if (written[cq] - freed[cq] > cq_cfg[cq].size - 1)
      fail($sformatf("CQ %0d tail passed the host's head", cq));
    m_tail[cq] = (m_tail[cq] + 1) % cq_cfg[cq].size;
    if (m_tail[cq] == 0) m_phase[cq] = !m_phase[cq];
    tag_state[t] = T_WRITTEN;
    n_cqe++;
    checks++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
      w_sent   <= 1'b0;
      aw_q.delete();
      b_q.delete();
      sent_q.delete();
    end else begin
      if (aw_valid && aw_ready) aw_q.push_back(aw);
      if (w_sent) begin
        sent_rec_t r;
        r = sent_q.pop_front();
        mem_phase[r.cq][r.slot] = r.cqe[112];
        mem_cqe[r.cq][r.slot] = r.cqe;
        r.b.due = cycle + $urandom_range(0, b_delay);
        b_q.push_back(r.b);
      end
      if (w_valid && w_ready) begin
        host_req_t a;
        sent_rec_t r;
        if (aw_q.size() == 0) fail("w before its aw");
        a = aw_q.pop_front();
        r.cq = int'((a.addr - CQ_BASE0) >> 16);
        r.slot = int'(a.addr[15:4]);
        r.cqe = a.addr[4] ? w.data[255:128] : w.data[127:0];
        r.b.tag = (exp_q.exists(r.cq) && exp_q[r.cq].size() != 0) ? exp_q[r.cq][0] : -1;
        check_cqe(a, w);
        r.b.err = $urandom_range(0, 99) < err_rate;
        r.due = cycle + 1 + $urandom_range(0, sent_delay);
        sent_q.push_back(r);
      end
      w_sent <= !sent_hold && sent_q.size() != 0 && sent_q[0].due <= cycle;
      if (b_valid && b_ready) begin
        b_rec_t b;
        int t;
        b = b_q.pop_front();
        t = b.tag;
        tag_state[t] = T_BDONE;
        tag_err[t] = b.err;
        if (b.err) begin
          exp_fatal[int'(tag_req[t].ctx.func)]++;
          exp_fatal_qid[int'(tag_req[t].ctx.func)].push_back(cq_cfg[int'(tag_req[t].ctx.cqidx)].qid);
          n_err++;
        end else if (cq_cfg[int'(tag_req[t].ctx.cqidx)].ien) begin
          int v;
          v = cq_cfg[int'(tag_req[t].ctx.cqidx)].vector;
          exp_intr[v] = exp_intr.exists(v) ? exp_intr[v] + 1 : 1;
        end
      end
      aw_ready <= $urandom_range(0, 99) < aw_rate;
      w_ready  <= $urandom_range(0, 99) < w_rate;
      if (b_valid && !b_ready) begin
        b_valid <= 1'b1;
      end else if (b_q.size() != 0 && b_q[0].due <= cycle) begin
        b_valid <= 1'b1;
        b_err   <= b_q[0].err;
      end else begin
        b_valid <= 1'b0;
      end
    end
  end

  // tag pool side: releases, interrupts, fatal pulses, events
  always @(posedge clk) begin
    if (!rst_n) begin
      rel_ready  <= 1'b0;
      intr_ready <= 1'b0;
      evt_ready  <= 1'b0;
    end else begin
      if (rel_valid && rel_ready) begin
        int t;
        t = int'(rel.tag);
        if (rel.posted) begin
          if (tag_state[t] != T_BDONE) fail($sformatf("tag %0d released before its response", t));
        end else begin
          if (tag_state[t] != T_DISCARD) fail($sformatf("tag %0d dropped without reset", t));
          n_discard++;
        end
        tag_state[t] = T_FREE;
        free_tags.push_back(t);
        checks++;
      end
      if (intr_valid && intr_ready) begin
        int v;
        bit found;
        v = int'(intr.vector);
        if (!exp_intr.exists(v) || exp_intr[v] == 0)
          fail($sformatf("interrupt for vector %0d before its CQE response", v));
        exp_intr[v]--;
        found = 1'b0;
        foreach (cq_cfg[cq]) begin
          if (cq_cfg[cq].vector == v) begin
            found = 1'b1;
            if (int'(intr.func) != cq_cfg[cq].func || intr.admin != is_admin_qidx(qidx_t'(cq)))
              fail("interrupt function or admin flag");
          end
        end
        if (!found) fail("interrupt for an unused vector");
        n_intr++;
        checks++;
      end
      if (fatal_valid) begin
        if (exp_fatal[int'(fatal)] == 0) begin
          fail("fatal pulse without a write error");
        end else begin
          int want;
          want = exp_fatal_qid[int'(fatal)].pop_front();
          if (int'(fatal_qid) != want)
            fail($sformatf("fatal pulse names CQ %0d, the CQE was for CQ %0d", fatal_qid, want));
        end
        exp_fatal[int'(fatal)]--;
        checks++;
      end
      if (evt_valid && evt_ready) begin
        if (evt_exp.size() == 0) fail("unexpected event");
        if (evt !== evt_exp[0])
          fail($sformatf("event info %h, expected %h", evt.info, evt_exp[0].info));
        void'(evt_exp.pop_front());
        n_evt++;
        checks++;
      end
      rel_ready  <= $urandom_range(0, 99) < rel_rate;
      intr_ready <= $urandom_range(0, 99) < 70;
      evt_ready  <= $urandom_range(0, 99) < 70;
    end
  end

  // coverage of the engine's internal cases, reported only
  int cov_park = 0, cov_replay = 0, cov_stop_full = 0, cov_flush_pop = 0, cov_chain_max = 0;
  int cov_same_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.words_wr) cov_park++;
      if (dut.s2_valid_r && dut.s2_r.kind == 3'd2 && dut.act_cqe) cov_replay++;
      if (dut.s2_valid_r && dut.s2_r.kind == 3'd2 && !dut.act_cqe && !dut.act_release)
        cov_stop_full++;
      if (dut.s2_valid_r && dut.s2_r.kind == 3'd2 && dut.act_release) cov_flush_pop++;
      if (int'(dut.chains_r) > cov_chain_max) cov_chain_max = int'(dut.chains_r);
      if (cpl_valid && cpl_ready && db_valid && db_ready && cpl.ctx.cqidx == db.qidx)
        cov_same_cycle++;
    end
  end

  // --- host software: consume CQEs in order and ring head doorbells ---
  int ring_rate = 30;

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (cq_list[i]) begin
        int cq, h;
        cq = cq_list[i];
        h  = host_head[cq];
        if (!host_stall[cq] && mem_phase[cq][h] == host_phase[cq] && $urandom_range(
                0, 99
            ) < 50) begin
          host_head[cq] = (h + 1) % cq_cfg[cq].size;
          if (host_head[cq] == 0) host_phase[cq] = !host_phase[cq];
          consumed++;
        end
        if (!host_stall[cq] && $urandom_range(0, 99) < ring_rate) begin
          int target;
          target = host_lag[cq] ? (host_head[cq] + cq_cfg[cq].size - 1) % cq_cfg[cq].size :
              host_head[cq];
          // a lagging host never rings backwards
          if (target != pending_rung(
                  cq
              ) && circ(
                  target, pending_rung(cq), cq_cfg[cq].size
              ) <= circ(
                  host_head[cq], pending_rung(cq), cq_cfg[cq].size
              )) begin
            db_q.push_back('{qidx: qidx_t'(cq), head: qptr_t'(target)});
            db_ok_q.push_back(1'b1);
          end
        end
      end
    end
  end

  // the last head value queued for a CQ
  function automatic int pending_rung(int cq);
    for (int i = db_q.size() - 1; i >= 0; i--) begin
      if (int'(db_q[i].qidx) == cq && db_ok_q[i]) return int'(db_q[i].head);
    end
    return rung[cq];
  endfunction

  // --- stimulus helpers ---
  function automatic cpl_req_t make_cpl(int cq);
    cpl_req_t r;
    int t, sq;
    t = free_tags.pop_front();
    sq = cq_cfg[cq].sqs[$urandom_range(0, cq_cfg[cq].sqs.size()-1)];
    r.tag = tag_t'(t);
    r.ctx.func = func_t'(cq_cfg[cq].func);
    r.ctx.sqidx = qidx_t'(sq);
    r.ctx.cqidx = qidx_t'(cq);
    r.ctx.sqid = qid_t'(sq_qid[sq]);
    r.ctx.cid = cid_t'($urandom);
    r.ctx.admin = is_admin_qidx(qidx_t'(cq));
    r.ctx.admin_pool = 1'b0;
    r.dw0 = $urandom;
    r.dw1 = $urandom;
    r.status = status_t'($urandom);
    tag_state[t] = T_FREE;
    return r;
  endfunction

  // tags wait in the stimulus queue, so they are counted here
  int tags_queued = 0;

  task automatic send_cpl(int cq);
    if (free_tags.size() == 0) begin
      while (free_tags.size() == 0) @(posedge clk);
    end
    cpl_q.push_back(make_cpl(cq));
  endtask

  task automatic add_cq(int cq, int f, int size, int vector, bit ien, int qid, int nsq);
    cq_cfg_t c;
    c.func = f;
    c.size = size;
    c.vector = vector;
    c.ien = ien;
    c.qid = qid;
    for (int i = 0; i < nsq; i++) begin
      int sq;
      sq = (cq < NUM_IOQ) ? cq * 4 % NUM_IOQ + i : cq;
      if (sq_cq.exists(sq)) sq = 600 + sq_cq.size();
      c.sqs.push_back(sq);
      sq_cq[sq]  = cq;
      sq_qid[sq] = (cq < NUM_IOQ) ? 100 + i : 0;
    end
    cq_cfg[cq] = c;
    cq_list.push_back(cq);
  endtask

  task automatic create_all();
    foreach (cq_cfg[cq]) begin
      qb_q.push_back('{kind: QB_CQ_CREATE, qidx: qidx_t'(cq), func: func_t'(cq_cfg[cq].func),
                     qclass: CLASS_URGENT, cqidx: qidx_t'(cq),
                     size_m1: qptr_t'(cq_cfg[cq].size - 1)});
    end
    foreach (sq_cq[sq]) begin
      qb_q.push_back('{kind: QB_SQ_CREATE, qidx: qidx_t'(sq), func: '0, qclass: CLASS_URGENT,
                     cqidx: qidx_t'(sq_cq[sq]), size_m1: '1});
    end
    while (qb_q.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // SQ heads move on now and then
  task automatic bump_heads();
    foreach (sq_cq[sq]) begin
      if ($urandom_range(0, 3) == 0) begin
        int last;
        last = sqh_latest[sq];
        for (int i = sqh_q.size() - 1; i >= 0; i--) begin
          if (int'(sqh_q[i].qidx) == sq) begin
            last = int'(sqh_q[i].head);
            break;
          end
        end
        sqh_q.push_back('{qidx: qidx_t'(sq), head: qptr_t'((last + $urandom_range(1, 5)) % 4096)
                        });
      end
    end
  endtask

  function automatic bit all_idle();
    int busy;
    busy = 0;
    for (int t = 0; t < NUM_TAG; t++) if (tag_state[t] != T_FREE) busy++;
    return busy == 0 && cpl_q.size() == 0 && db_q.size() == 0 && aw_q.size() == 0 &&
        sent_q.size() == 0 && b_q.size() == 0 && evt_exp.size() == 0 && !aw_valid && !w_valid;
  endfunction

  task automatic drain(int limit);
    int quiet;
    quiet = 0;
    while (quiet < 50) begin
      @(posedge clk);
      if (all_idle()) quiet++;
      else quiet = 0;
      if (--limit == 0) begin
        int busy;
        busy = 0;
        for (int t = 0; t < NUM_TAG; t++) if (tag_state[t] != T_FREE) busy++;
        fail($sformatf("traffic did not drain: %0d tags busy, %0d CQEs queued", busy, cpl_q.size()
             ));
      end
    end
    foreach (exp_intr[v]) if (exp_intr[v] != 0) fail($sformatf("vector %0d missed interrupts", v));
    for (int f = 0; f < FUNCS; f++) if (exp_fatal[f] != 0) fail("missed fatal pulse");
  endtask

  // --- phases ---

  // random completions over every CQ with the host consuming
  task automatic phase_random(int count);
    $display("phase random at cycle %0d", cycle);
    for (int i = 0; i < count; i++) begin
      send_cpl(cq_list[$urandom_range(0, cq_list.size()-1)]);
      if (i % 16 == 0) bump_heads();
      if (cpl_q.size() > 8) @(posedge clk);
    end
    drain(200000);
  endtask

  // one CQ full: completions park, head doorbells replay them in order
  task automatic phase_park(int cq, int count, bit lag);
    $display("phase park on CQ %0d at cycle %0d", cq, cycle);
    host_stall[cq] = 1'b1;
    for (int i = 0; i < count; i++) send_cpl(cq);
    while (cpl_q.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    if (written[cq] - freed[cq] != cq_cfg[cq].size - 1) fail("CQ did not fill");
    host_lag[cq]   = lag;
    host_stall[cq] = 1'b0;
    drain(200000);
    host_lag[cq] = 1'b0;
  endtask

  // one head doorbell frees the whole CQ: the parked entries follow one per
  // pass of the chain through the pipeline, three cycles
  longint first_w = 0, last_w = 0;
  int w_count = 0;

  always @(posedge clk) begin
    if (rst_n && w_valid && w_ready) begin
      if (w_count == 0) first_w = cycle;
      last_w = cycle;
      w_count++;
    end
  end

  // CQE writes of one CQ, counted for the rate checks
  int replay_cq = -1;
  int replay_count = 0;
  longint replay_first = 0, replay_last = 0;

  always @(posedge clk) begin
    if (rst_n && w_valid && w_ready && aw_q.size() != 0 &&
        int'((aw_q[0].addr - CQ_BASE0) >> 16) == replay_cq) begin
      replay_last = cycle;
      replay_count++;
    end
  end

  task automatic phase_replay_rate(int cq, int parked, int busy_cq);
    int size;
    $display("phase replay rate on CQ %0d at cycle %0d", cq, cycle);
    size = cq_cfg[cq].size;
    replay_cq = cq;
    host_stall[cq] = 1'b1;
    for (int i = 0; i < size - 1 + parked; i++) send_cpl(cq);
    while (cpl_q.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    // the host takes everything, then rings once; responses come back quickly
    aw_rate = 100;
    w_rate  = 100;
    b_delay = 4;
    for (int i = 0; i < size - 1; i++) begin
      host_head[cq] = (host_head[cq] + 1) % size;
      if (host_head[cq] == 0) host_phase[cq] = !host_phase[cq];
    end
    w_count = 0;
    db_q.push_back('{qidx: qidx_t'(cq), head: qptr_t'(host_head[cq])});
    db_ok_q.push_back(1'b1);
    while (w_count < parked) @(posedge clk);
    if (last_w - first_w > 3 * parked + 2)
      fail($sformatf("%0d parked CQEs took %0d cycles", parked, last_w - first_w + 1));
    checks++;
    // again, with completions to another CQ arriving in every cycle
    host_stall[cq] = 1'b0;
    drain(100000);
    host_stall[cq] = 1'b1;
    for (int i = 0; i < size - 1 + parked; i++) send_cpl(cq);
    while (cpl_q.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    for (int i = 0; i < size - 1; i++) begin
      host_head[cq] = (host_head[cq] + 1) % size;
      if (host_head[cq] == 0) host_phase[cq] = !host_phase[cq];
    end
    cpl_rate = 100;
    for (int i = 0; i < 8 * parked; i++) send_cpl(busy_cq);
    repeat (20) @(posedge clk);
    replay_count = 0;
    db_q.push_back('{qidx: qidx_t'(cq), head: qptr_t'(host_head[cq])});
    db_ok_q.push_back(1'b1);
    // counted from the doorbell's handshake
    while (db_q.size() != 0) @(posedge clk);
    replay_first = cycle;
    while (replay_count < parked) @(posedge clk);
    if (cpl_q.size() == 0) fail("the other CQ ran dry before the replays ended");
    if (replay_last - replay_first > 4 * parked + 20)
      fail(
          $sformatf(
          "%0d parked CQEs took %0d cycles beside a busy CQ", parked, replay_last - replay_first + 1
          ));
    checks++;
    cpl_rate = 80;
    aw_rate = 80;
    w_rate = 80;
    b_delay = 30;
    host_stall[cq] = 1'b0;
    drain(100000);
  endtask

  // a CQ shared by several SQs, the host one slot behind, heads rung often
  task automatic phase_shared_lag(int cq, int count);
    $display("phase shared CQ %0d with a lagging host at cycle %0d", cq, cycle);
    host_lag[cq] = 1'b1;
    ring_rate = 80;
    for (int i = 0; i < count; i++) begin
      send_cpl(cq);
      if (i % 8 == 0) bump_heads();
    end
    drain(200000);
    host_lag[cq] = 1'b0;
    ring_rate = 30;
  endtask

  // head doorbells and completions on one CQ in the same and adjacent cycles
  task automatic phase_collide(int cq, int count);
    $display("phase collide on CQ %0d at cycle %0d", cq, cycle);
    cpl_rate  = 100;
    db_rate   = 100;
    ring_rate = 100;
    for (int i = 0; i < count; i++) send_cpl(cq);
    drain(200000);
    cpl_rate  = 80;
    db_rate   = 80;
    ring_rate = 30;
  endtask

  // doorbells outside the range from head to tail, on a quiet CQ
  task automatic phase_bad_heads(int cq);
    int size, head, tail;
    $display("phase bad heads on CQ %0d at cycle %0d", cq, cycle);
    host_stall[cq] = 1'b1;
    for (int i = 0; i < 3; i++) send_cpl(cq);
    drain(20000);
    size = cq_cfg[cq].size;
    head = rung[cq];
    tail = m_tail[cq];
    // beyond the tail, and behind the head
    for (int k = 1; k < size; k++) begin
      int value;
      value = (tail + k) % size;
      if (circ(value, head, size) > circ(tail, head, size)) begin
        db_q.push_back('{qidx: qidx_t'(cq), head: qptr_t'(value)});
        db_ok_q.push_back(1'b0);
      end
    end
    // the current head again is accepted and does nothing
    db_q.push_back('{qidx: qidx_t'(cq), head: qptr_t'(head)});
    db_ok_q.push_back(1'b1);
    drain(20000);
    host_stall[cq] = 1'b0;
    drain(20000);
  endtask

  // With the write port holding the last three CQEs of a quiet CQ, a head
  // that names any of their slots but the first is refused, and the first is
  // accepted. All three lie below the tail.
  task automatic phase_unsent_heads(int cq);
    int size, written_tail, waited;
    bit lag;
    $display("phase unsent heads on CQ %0d at cycle %0d", cq, cycle);
    lag = host_lag[cq];
    host_lag[cq] = 1'b0;
    waited = 0;
    while (rung[cq] != m_tail[cq] || db_q.size() != 0) begin
      @(posedge clk);
      if (++waited > 20000) fail("the host did not catch up with the CQ tail");
    end
    host_stall[cq] = 1'b1;
    for (int i = 0; i < 2; i++) send_cpl(cq);
    drain(20000);
    sent_hold = 1'b1;
    for (int i = 0; i < 3; i++) send_cpl(cq);
    waited = 0;
    while (sent_q.size() < 3) begin
      @(posedge clk);
      if (++waited > 20000) fail("CQEs under a held write port not taken");
    end
    size = cq_cfg[cq].size;
    written_tail = (m_tail[cq] + size - 3) % size;
    for (int k = 1; k <= 3; k++) begin
      db_q.push_back('{qidx: qidx_t'(cq), head: qptr_t'((written_tail + k) % size)});
      db_ok_q.push_back(1'b0);
    end
    db_q.push_back('{qidx: qidx_t'(cq), head: qptr_t'(written_tail)});
    db_ok_q.push_back(1'b1);
    while (db_q.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    if (evt_exp.size() != 0) fail("unsent CQE slots in a head doorbell raised no event");
    sent_hold = 1'b0;
    drain(20000);
    // the host has consumed up to the head it rang
    while (host_head[cq] != rung[cq]) begin
      host_head[cq] = (host_head[cq] + 1) % size;
      if (host_head[cq] == 0) host_phase[cq] = !host_phase[cq];
      consumed++;
    end
    host_stall[cq] = 1'b0;
    host_lag[cq] = lag;
    drain(20000);
    checks++;
  endtask

  // every CQE write fails: tags still released, fatal pulsed, no interrupt
  task automatic phase_errors(int count);
    $display("phase write errors at cycle %0d", cycle);
    err_rate = 30;
    for (int i = 0; i < count; i++) send_cpl(cq_list[$urandom_range(0, cq_list.size()-1)]);
    drain(200000);
    err_rate = 0;
  endtask

  // twenty completions parked on a stalled function's CQ, then its reset and
  // flush, while another function keeps completing
  task automatic phase_flush(int f, int cq_stalled, int cq_other);
    int other_before;
    $display("phase flush of function %0d at cycle %0d", f, cycle);
    host_stall[cq_stalled] = 1'b1;
    for (int i = 0; i < cq_cfg[cq_stalled].size - 1 + 20; i++) send_cpl(cq_stalled);
    // parked entries on the function's admin CQ as well
    host_stall[admin_qidx(func_t'(f))] = 1'b1;
    for (int i = 0; i < cq_cfg[int'(admin_qidx(func_t'(f)))].size + 3; i++)
      send_cpl(int'(admin_qidx(func_t'(f))));
    while (cpl_q.size() != 0) @(posedge clk);
    repeat (300) @(posedge clk);
    other_before = n_cqe;
    // the other function keeps going through the reset
    fork
      begin
        for (int i = 0; i < 300; i++) begin
          send_cpl(cq_other);
          if (i % 10 == 0) bump_heads();
        end
      end
      begin
        repeat (20) @(posedge clk);
        #1;
        func_rst[f] = 1'b1;
        model_func_reset(f);
        repeat (5) @(posedge clk);
        // new completions of the function are dropped at once
        for (int i = 0; i < 6; i++) send_cpl(cq_stalled);
        #1;
        flush_valid = 1'b1;
        flush_func  = func_t'(f);
        do @(posedge clk); while (!flush_ready);
        #1;
        flush_valid = 1'b0;
        begin
          int waited;
          waited = 0;
          while (!flush_done_valid) begin
            @(posedge clk);
            if (++waited > 20000) fail("flush never finished");
          end
          if (int'(flush_done) != f) fail("flush done for the wrong function");
        end
        checks++;
      end
    join
    drain(200000);
    if (n_cqe - other_before < 300) fail("the other function stopped during the flush");
    // the drain ends with the queues invalidated, and the function comes back
    // with fresh ones
    foreach (cq_cfg[cq]) begin
      if (cq_cfg[cq].func == f) begin
        qb_q.push_back('{kind: QB_CQ_INVALIDATE, qidx: qidx_t'(cq), func: func_t'(f),
                       qclass: CLASS_URGENT, cqidx: qidx_t'(cq), size_m1: '0});
      end
    end
    while (qb_q.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    // a second flush finds nothing to release
    #1;
    flush_valid = 1'b1;
    flush_func  = func_t'(f);
    do @(posedge clk); while (!flush_ready);
    #1;
    flush_valid = 1'b0;
    while (!flush_done_valid) @(posedge clk);
    #1;
    func_rst[f] = 1'b0;
    f_rst[f] = 1'b0;
    foreach (cq_cfg[cq]) begin
      if (cq_cfg[cq].func == f) begin
        qb_q.push_back('{kind: QB_CQ_CREATE, qidx: qidx_t'(cq), func: func_t'(f),
                       qclass: CLASS_URGENT, cqidx: qidx_t'(cq),
                       size_m1: qptr_t'(cq_cfg[cq].size - 1)});
        m_tail[cq] = 0;
        m_phase[cq] = 1'b1;
        written[cq] = 0;
        freed[cq] = 0;
        rung[cq] = 0;
        host_head[cq] = 0;
        host_phase[cq] = 1'b1;
        host_stall[cq] = 1'b0;
        for (int s = 0; s < cq_cfg[cq].size; s++) mem_phase[cq][s] = 1'b0;
      end
    end
    while (qb_q.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    for (int i = 0; i < 40; i++) send_cpl(cq_stalled);
    drain(200000);
  endtask

  // reset in mid traffic, then a create in the first cycle after it
  task automatic phase_reset();
    $display("phase reset at cycle %0d", cycle);
    for (int i = 0; i < 40; i++) send_cpl(cq_list[$urandom_range(0, cq_list.size()-1)]);
    repeat (30) @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (15) @(posedge clk);
    #1;
    model_reset();
    qb_q.push_back('{kind: QB_CQ_CREATE, qidx: qidx_t'(cq_list[0]), func: '0,
                   qclass: CLASS_URGENT, cqidx: '0, size_m1: '0});
    offer_at_reset = 1'b1;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    offer_at_reset = 1'b0;
    #1;
    if (cpl_ready || db_ready || qb_ready || sqh_ready || flush_ready)
      fail("a ready rose before the edge that samples the end of reset");
    @(posedge clk);
    #1;
    if (!cpl_ready || !db_ready || !qb_ready || !sqh_ready || !flush_ready)
      fail("a ready is low in the first cycle after reset");
    if (!qb_valid) fail("create not presented in the first cycle after reset");
    @(posedge clk);
    #1;
    if (qb_q.size() != 0) fail("create in the first cycle after reset not taken");
    checks++;
    create_all();
  endtask

  initial begin
    cpl_valid = 1'b0;
    db_valid = 1'b0;
    sqh_valid = 1'b0;
    qb_valid = 1'b0;
    flush_valid = 1'b0;
    flush_func = '0;
    func_rst = '0;
    for (int f = 0; f < FUNCS; f++) func_res[f] = '0;
    func_res[0] = '{qbase: 10'd0, qcount: 11'd16, vbase: '0, vcount: '0};
    func_res[1] = '{qbase: 10'd16, qcount: 11'd16, vbase: '0, vcount: '0};
    func_res[2] = '{qbase: 10'd32, qcount: 11'd8, vbase: '0, vcount: '0};
    func_res[3] = '{qbase: 10'd40, qcount: 11'd0, vbase: '0, vcount: '0};

    // CQs: small ones wrap and fill often, some share several SQs
    add_cq(0, 0, 4, 1, 1'b1, 1, 3);
    add_cq(1, 0, 8, 2, 1'b1, 2, 1);
    add_cq(3, 0, 64, 3, 1'b0, 4, 2);
    add_cq(1024, 0, 4, 0, 1'b1, 0, 1);
    add_cq(16, 1, 2, 17, 1'b1, 1, 2);
    add_cq(17, 1, 16, 18, 1'b1, 2, 4);
    add_cq(31, 1, 5, 19, 1'b1, 16, 1);
    add_cq(1025, 1, 3, 16, 1'b1, 0, 1);
    add_cq(32, 2, 4095 + 1, 33, 1'b1, 1, 2);
    add_cq(1027, 3, 2, 40, 1'b1, 0, 1);

    model_reset();
    #1;
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    #1;
    rst_n = 1'b1;
    create_all();

    phase_random(3000);
    phase_park(1, 60, 1'b1);
    phase_park(16, 30, 1'b0);
    phase_replay_rate(3, 50, 32);
    phase_shared_lag(17, 800);
    phase_shared_lag(0, 400);
    phase_collide(1, 600);
    phase_collide(16, 300);
    phase_bad_heads(3);
    phase_bad_heads(31);
    phase_unsent_heads(3);
    phase_unsent_heads(17);
    phase_errors(600);
    phase_flush(1, 31, 0);
    phase_random(1000);
    phase_reset();
    phase_random(1500);

    if (n_evt == 0 || n_discard < 20 || n_err == 0 || n_intr == 0)
      fail($sformatf(
           "cases not reached: events %0d discards %0d errors %0d interrupts %0d",
           n_evt,
           n_discard,
           n_err,
           n_intr
           ));
    $display("parked %0d, replayed %0d, full stops %0d, flushed %0d, chains %0d, same-cycle %0d",
             cov_park, cov_replay, cov_stop_full, cov_flush_pop, cov_chain_max, cov_same_cycle);
    $display("checks %0d: CQEs %0d, discarded %0d, events %0d, write errors %0d, interrupts %0d",
             checks, n_cqe, n_discard, n_evt, n_err, n_intr);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
