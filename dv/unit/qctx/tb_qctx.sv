module tb_qctx;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic i_ctl_valid;
  logic o_ctl_ready;
  ctl_req_t i_ctl;
  logic o_ctl_rsp_valid;
  logic i_ctl_rsp_ready;
  ctl_rsp_t o_ctl_rsp;
  logic i_adm_create_valid;
  logic o_adm_create_ready;
  ctl_req_t i_adm_create;
  logic o_adm_create_rsp_valid;
  ctl_rsp_t o_adm_create_rsp;
  logic i_db_ctx_rd_valid;
  qidx_t i_db_ctx_rd_qidx;
  db_ctx_t o_db_ctx_rd_data;
  logic i_sq_ctx_rd_valid;
  qidx_t i_sq_ctx_rd_qidx;
  sq_ctx_t o_sq_ctx_rd_data;
  logic i_cq_ctx_rd_valid;
  qidx_t i_cq_ctx_rd_qidx;
  cq_ctx_t o_cq_ctx_rd_data;
  logic o_qbcast_valid;
  logic i_qbcast_ready;
  qbcast_t o_qbcast;
  logic i_sq_idle_valid;
  qidx_t i_sq_idle;
  logic [DB_COUNT_W-1:0] i_sq_db_inflight;
  logic i_sq_db_taken;
  logic o_del_mark_valid;
  logic i_del_mark_ready;
  qidx_t o_del_mark;
  logic i_del_passed_valid;
  qidx_t i_del_passed;
  logic o_sq_outst_rd_valid;
  qidx_t o_sq_outst_rd_qidx;
  logic i_sq_outst_rd_data;
  logic i_q_inval_valid;
  logic o_q_inval_ready;
  func_t i_q_inval;
  logic o_q_inval_done_valid;
  func_t o_q_inval_done;
  func_res_t [FUNCS-1:0] o_func_res;
  logic [NUM_QSLOT-1:0] o_sq_deleting;
  logic [FUNCS-1:0] i_func_rst;

  ocn_qctx #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_ctl_valid           (i_ctl_valid),
      .o_ctl_ready           (o_ctl_ready),
      .i_ctl                 (i_ctl),
      .o_ctl_rsp_valid       (o_ctl_rsp_valid),
      .i_ctl_rsp_ready       (i_ctl_rsp_ready),
      .o_ctl_rsp             (o_ctl_rsp),
      .i_adm_create_valid    (i_adm_create_valid),
      .o_adm_create_ready    (o_adm_create_ready),
      .i_adm_create          (i_adm_create),
      .o_adm_create_rsp_valid(o_adm_create_rsp_valid),
      .o_adm_create_rsp      (o_adm_create_rsp),
      .i_db_ctx_rd_valid     (i_db_ctx_rd_valid),
      .i_db_ctx_rd_qidx      (i_db_ctx_rd_qidx),
      .o_db_ctx_rd_data      (o_db_ctx_rd_data),
      .i_sq_ctx_rd_valid     (i_sq_ctx_rd_valid),
      .i_sq_ctx_rd_qidx      (i_sq_ctx_rd_qidx),
      .o_sq_ctx_rd_data      (o_sq_ctx_rd_data),
      .i_cq_ctx_rd_valid     (i_cq_ctx_rd_valid),
      .i_cq_ctx_rd_qidx      (i_cq_ctx_rd_qidx),
      .o_cq_ctx_rd_data      (o_cq_ctx_rd_data),
      .o_qbcast_valid        (o_qbcast_valid),
      .i_qbcast_ready        (i_qbcast_ready),
      .o_qbcast              (o_qbcast),
      .i_sq_idle_valid       (i_sq_idle_valid),
      .i_sq_idle             (i_sq_idle),
      .i_sq_db_inflight      (i_sq_db_inflight),
      .i_sq_db_taken         (i_sq_db_taken),
      .o_del_mark_valid      (o_del_mark_valid),
      .i_del_mark_ready      (i_del_mark_ready),
      .o_del_mark            (o_del_mark),
      .i_del_passed_valid    (i_del_passed_valid),
      .i_del_passed          (i_del_passed),
      .o_sq_outst_rd_valid   (o_sq_outst_rd_valid),
      .o_sq_outst_rd_qidx    (o_sq_outst_rd_qidx),
      .i_sq_outst_rd_data    (i_sq_outst_rd_data),
      .i_func_rst            (i_func_rst),
      .i_q_inval_valid       (i_q_inval_valid),
      .o_q_inval_ready       (o_q_inval_ready),
      .i_q_inval             (i_q_inval),
      .o_q_inval_done_valid  (o_q_inval_done_valid),
      .o_q_inval_done        (o_q_inval_done),
      .o_func_res            (o_func_res),
      .o_sq_deleting         (o_sq_deleting)
  );

  // reference model
  typedef struct {
    int qbase;
    int qcount;
    int vbase;
    int vcount;
  } res_m_t;

  typedef struct {
    bit valid;
    bit deleting;
    longint unsigned base;
    int size_m1;
    int cqidx;
    int qid;
    int func;
    int qclass;
  } sq_m_t;

  typedef struct {
    bit valid;
    longint unsigned base;
    int size_m1;
    int vector;
    bit ien;
    int qid;
    int func;
    int bound;
  } cq_m_t;

  typedef struct {
    ctl_op_e op;
    int func;
    int index;
    ctl_rc_e rc;
    qb_kind_e bk[$];
    int bq[$];
  } exp_rsp_t;

  res_m_t res_m[FUNCS];
  sq_m_t sq_m[NUM_QSLOT];
  cq_m_t cq_m[NUM_QSLOT];
  int outst[NUM_QSLOT];
  int del_list[$];
  bit hold_idle[NUM_QSLOT];
  bit idle_sent[NUM_QSLOT];
  bit passed_sent[NUM_QSLOT];
  bit start_seen[NUM_QSLOT];
  bit inval_seen[NUM_QSLOT];
  int idle_due[NUM_QSLOT];
  int passed_due[NUM_QSLOT];

  exp_rsp_t exp_q[$];
  qbcast_t bcast_log[$];
  int errors = 0;
  int cycle = 0;
  int responses = 0;
  int del_done = 0;
  int checks_stream = 0;

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cycle, msg);
    errors++;
  endtask

  function automatic void model_reset();
    for (int f = 0; f < FUNCS; f++) begin
      res_m[f].qbase  = 0;
      res_m[f].vbase  = 0;
      res_m[f].qcount = (f == 0) ? 1024 : 0;
      res_m[f].vcount = (f == 0) ? 1024 : 0;
    end
    del_list.delete();
    for (int q = 0; q < NUM_QSLOT; q++) begin
      sq_m[q] = '{default: 0};
      cq_m[q] = '{default: 0};
      outst[q] = 0;
      hold_idle[q] = 0;
      idle_sent[q] = 0;
      passed_sent[q] = 0;
      start_seen[q] = 0;
      inval_seen[q] = 0;
      idle_due[q] = -1;
      passed_due[q] = -1;
    end
  endfunction

  function automatic int local_qidx(int func, int qid);
    if (qid < 1 || qid > res_m[func].qcount) return -1;
    if (res_m[func].qbase + qid - 1 >= NUM_IOQ) return -1;
    return res_m[func].qbase + qid - 1;
  endfunction

  // expected outcome of a request, applied in acceptance order
  function automatic exp_rsp_t model_apply(ctl_req_t r, output bit deferred);
    exp_rsp_t e;
    int q;
    int cq;
    int f;
    f = int'(r.func);
    e.op = r.op;
    e.func = int'(r.func);
    e.index = int'(r.index);
    e.rc = CR_INVALID;
    deferred = 0;
    unique case (r.op)
      CTL_FUNC_RES: begin
        if (r.arg0[26:16] <= 1024 && r.arg0[58:48] <= 1024 && r.arg0[9:0] + r.arg0[26:16] <= 1024
            && r.arg0[41:32] + r.arg0[58:48] <= 1024) begin
          res_m[f].qbase = int'(r.arg0[9:0]);
          res_m[f].qcount = int'(r.arg0[26:16]);
          res_m[f].vbase = int'(r.arg0[41:32]);
          res_m[f].vcount = int'(r.arg0[58:48]);
          e.rc = CR_OK;
        end
      end
      CTL_CQ_CREATE: begin
        q = local_qidx(f, int'(r.index));
        if (!i_func_rst[f] && q >= 0 && !cq_m[q].valid && int'(r.arg1[25:16]) < res_m[f].vcount
            && r.arg1[11:0] >= 1 && r.arg0[11:0] == 0) begin
          cq_m[q].valid = 1;
          cq_m[q].base = r.arg0;
          cq_m[q].size_m1 = int'(r.arg1[11:0]);
          cq_m[q].vector = (res_m[f].vbase + int'(r.arg1[25:16])) % NUM_VEC;
          cq_m[q].ien = r.arg1[32];
          cq_m[q].qid = int'(r.index);
          cq_m[q].func = f;
          cq_m[q].bound = 0;
          e.rc = CR_OK;
          e.bk.push_back(QB_CQ_CREATE);
          e.bq.push_back(q);
        end
      end
      CTL_SQ_CREATE: begin
        q  = local_qidx(f, int'(r.index));
        cq = local_qidx(f, int'(r.arg1[31:16]));
        if (!i_func_rst[f] && q >= 0 && !sq_m[q].valid && cq >= 0 && cq_m[cq].valid
            && r.arg1[11:0] >= 1 && r.arg0[11:0] == 0) begin
          sq_m[q].valid = 1;
          sq_m[q].deleting = 0;
          sq_m[q].base = r.arg0;
          sq_m[q].size_m1 = int'(r.arg1[11:0]);
          sq_m[q].cqidx = cq;
          sq_m[q].qid = int'(r.index);
          sq_m[q].func = f;
          sq_m[q].qclass = int'(r.arg1[33:32]);
          cq_m[cq].bound++;
          e.rc = CR_OK;
          e.bk.push_back(QB_SQ_CREATE);
          e.bq.push_back(q);
        end
      end
      CTL_CQ_DELETE: begin
        q = local_qidx(f, int'(r.index));
        if (!i_func_rst[f] && q >= 0 && cq_m[q].valid && cq_m[q].bound == 0) begin
          cq_m[q].valid = 0;
          e.rc = CR_OK;
          e.bk.push_back(QB_CQ_INVALIDATE);
          e.bq.push_back(q);
        end
      end
      CTL_SQ_DELETE: begin
        q = local_qidx(f, int'(r.index));
        if (!i_func_rst[f] && q >= 0 && sq_m[q].valid && !sq_m[q].deleting) begin
          sq_m[q].deleting = 1;
          del_list.push_back(q);
          deferred = 1;
          e.rc = CR_OK;
        end
      end
      default: e.rc = CR_INVALID;
    endcase
    return e;
  endfunction

  // firmware control driver
  ctl_req_t ctl_q[$];
  int ctl_accepted = 0;

  initial begin
    i_ctl_valid = 0;
    i_ctl = '0;
    forever begin
      @(negedge clk);
      if (ctl_q.size() != 0 && rst_n && ($urandom_range(3) != 0 || i_ctl_valid)) begin
        bit accepted;
        i_ctl_valid = 1;
        i_ctl = ctl_q[0];
        // a reset abandons the request
        do begin
          @(posedge clk);
          accepted = o_ctl_ready && rst_n;
        end while (!accepted && rst_n);
        if (accepted) begin
          bit deferred;
          exp_rsp_t e;
          e = model_apply(ctl_q[0], deferred);
          if (!deferred) exp_q.push_back(e);
          void'(ctl_q.pop_front());
          ctl_accepted++;
        end
        @(negedge clk);
        i_ctl_valid = 0;
      end
    end
  end

  function automatic ctl_req_t mk_req(ctl_op_e op, int func, int index, longint unsigned arg0,
                                      longint unsigned arg1);
    ctl_req_t r;
    r.op = op;
    r.func = func_t'(func);
    r.index = 16'(index);
    r.arg0 = arg0;
    r.arg1 = arg1;
    return r;
  endfunction

  function automatic longint unsigned sq_arg1(int size_m1, int cqid, int qclass);
    return longint'(size_m1) | (longint'(cqid) << 16) | (longint'(qclass) << 32);
  endfunction

  function automatic longint unsigned cq_arg1(int size_m1, int vector, bit ien);
    return longint'(size_m1) | (longint'(vector) << 16) | (longint'(ien) << 32);
  endfunction

  function automatic longint unsigned res_arg0(int qbase, int qcount, int vbase, int vcount);
    return longint'(qbase) | (longint'(qcount) << 16) | (longint'(vbase) << 32)
        | (longint'(vcount) << 48);
  endfunction

  task automatic wait_idle_ctl();
    int guard = 0;
    while ((ctl_q.size() != 0 || exp_q.size() != 0 || i_ctl_valid) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail("control requests did not drain");
  endtask

  // broadcast monitor and response checker
  initial begin
    i_qbcast_ready  = 0;
    i_ctl_rsp_ready = 0;
    forever begin
      @(negedge clk);
      i_qbcast_ready  = $urandom_range(3) != 0;
      i_ctl_rsp_ready = $urandom_range(2) != 0;
    end
  end

  function automatic int find_del(int q);
    foreach (del_list[i]) if (del_list[i] == q) return i;
    return -1;
  endfunction

  function automatic bit del_of_func(int func);
    foreach (del_list[i]) if (sq_m[del_list[i]].func == func) return 1;
    return 0;
  endfunction

  function automatic bit take_bcast(qb_kind_e kind, int qidx, int func);
    for (int i = 0; i < bcast_log.size(); i++) begin
      if (bcast_log[i].kind == kind && int'(bcast_log[i].qidx) == qidx
          && int'(bcast_log[i].func) == func) begin
        bcast_log.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (o_qbcast_valid && i_qbcast_ready) begin
        qbcast_t b;
        b = o_qbcast;
        if (b.kind == QB_SQ_DELETE_START) begin
          if (!sq_m[b.qidx].deleting)
            fail($sformatf("delete start for qidx %0d not deleting", b.qidx));
          if (int'(b.cqidx) != sq_m[b.qidx].cqidx) fail("delete start carries the wrong CQ");
          start_seen[b.qidx] = 1;
        end else if (b.kind == QB_SQ_INVALIDATE && sq_m[b.qidx].deleting) begin
          if (!passed_sent[b.qidx]) fail($sformatf("SQ %0d invalidated before del_passed", b.qidx));
          if (outst[b.qidx] != 0)
            fail($sformatf("SQ %0d invalidated with %0d outstanding", b.qidx, outst[b.qidx]));
          inval_seen[b.qidx] = 1;
        end else begin
          if (b.kind == QB_SQ_CREATE && sq_m[b.qidx].valid) begin
            if (int'(b.cqidx) != sq_m[b.qidx].cqidx || int'(b.size_m1) != sq_m[b.qidx].size_m1
                || int'(b.qclass) != sq_m[b.qidx].qclass)
              fail($sformatf("SQ create broadcast fields for qidx %0d", b.qidx));
          end
          if (b.kind == QB_CQ_CREATE && cq_m[b.qidx].valid) begin
            if (int'(b.size_m1) != cq_m[b.qidx].size_m1)
              fail($sformatf("CQ create broadcast size for qidx %0d", b.qidx));
          end
          bcast_log.push_back(b);
        end
      end
      // the deleting level follows the delete sequence
      for (int q = 0; q < NUM_QSLOT; q++) begin
        if (o_sq_deleting[q] && !sq_m[q].deleting) fail($sformatf("sq_deleting set for SQ %0d", q));
        if (sq_m[q].deleting && start_seen[q] && !inval_seen[q] && !o_sq_deleting[q])
          fail($sformatf("sq_deleting clear for SQ %0d in its delete", q));
      end
      if (o_ctl_rsp_valid && i_ctl_rsp_ready) begin
        ctl_rsp_t r;
        r = o_ctl_rsp;
        responses++;
        if (r.op == CTL_SQ_DELETE && r.rc == CR_OK && find_del(
                local_qidx(int'(r.func), int'(r.index))
            ) >= 0) begin
          int q;
          q = local_qidx(int'(r.func), int'(r.index));
          del_list.delete(find_del(q));
          if (!inval_seen[q]) fail($sformatf("delete of SQ %0d answered before its invalidate", q));
          if (o_sq_deleting[q]) fail("sq_deleting still set at the delete response");
          if (i_func_rst[r.func]) fail($sformatf("delete of SQ %0d answered in a reset", q));
          if (cq_m[sq_m[q].cqidx].valid) cq_m[sq_m[q].cqidx].bound--;
          sq_m[q] = '{default: 0};
          inval_seen[q] = 0;
          start_seen[q] = 0;
          idle_sent[q] = 0;
          passed_sent[q] = 0;
          del_done++;
        end else if (exp_q.size() == 0) begin
          fail($sformatf(
               "unexpected response op %0d func %0d index %0d rc %0d", r.op, r.func, r.index, r.rc
               ));
        end else begin
          exp_rsp_t e;
          e = exp_q.pop_front();
          if (r.op != e.op || int'(r.func) != e.func || int'(r.index) != e.index || r.rc != e.rc)
            fail($sformatf(
                 "response op %0d func %0d index %0d rc %0d, expected %0d %0d %0d %0d",
                 r.op,
                 r.func,
                 r.index,
                 r.rc,
                 e.op,
                 e.func,
                 e.index,
                 e.rc
                 ));
          foreach (e.bk[i]) begin
            if (!take_bcast(e.bk[i], e.bq[i], e.func))
              fail($sformatf("no broadcast kind %0d qidx %0d before response", e.bk[i], e.bq[i]));
          end
        end
      end
    end
  end

  // arbiter, fetch engine, parser and tag pool roles

  initial begin
    i_sq_idle_valid = 0;
    i_sq_idle = '0;
    i_del_passed_valid = 0;
    i_del_passed = '0;
    i_del_mark_ready = 0;
    forever begin
      @(negedge clk);
      i_sq_idle_valid = 0;
      i_del_passed_valid = 0;
      i_del_mark_ready = $urandom_range(1) != 0;
      foreach (del_list[i]) begin
        int q;
        q = del_list[i];
        if (start_seen[q] && !idle_sent[q] && !hold_idle[q] && !i_sq_idle_valid) begin
          if (idle_due[q] < 0) idle_due[q] = cycle + $urandom_range(1, 20);
          if (cycle >= idle_due[q]) begin
            i_sq_idle_valid = 1;
            i_sq_idle = qidx_t'(q);
            idle_sent[q] = 1;
            idle_due[q] = -1;
          end
        end
        if (passed_due[q] >= 0 && cycle >= passed_due[q] && !i_del_passed_valid) begin
          i_del_passed_valid = 1;
          i_del_passed = qidx_t'(q);
          passed_sent[q] = 1;
          passed_due[q] = -1;
        end
      end
    end
  end

  // Tail doorbells between the register checks and the arbiter, in order. The
  // arbiter takes their notifies in bursts with pauses, so doorbells are often
  // in flight when an SQ goes idle.
  int db_entered = 0;
  int db_taken = 0;
  int db_need[NUM_QSLOT];
  logic db_pass;
  int db_pause = 0;

  initial begin
    i_sq_db_inflight = '0;
    i_sq_db_taken = 0;
    db_pass = 0;
    forever begin
      @(negedge clk);
      i_sq_db_inflight = DB_COUNT_W'(db_entered - db_taken);
      db_pass = rst_n && db_entered - db_taken < DB_ORDER_DEPTH && $urandom_range(2) == 0;
      if (db_pause > 0) begin
        db_pause--;
        i_sq_db_taken = 0;
      end else begin
        i_sq_db_taken = rst_n && db_entered != db_taken && $urandom_range(3) == 0;
        if ($urandom_range(40) == 0) db_pause = $urandom_range(5, 60);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      db_entered <= 0;
      db_taken <= 0;
    end else begin
      db_entered <= db_entered + int'(db_pass);
      db_taken <= db_taken + int'(i_sq_db_taken);
      if (i_sq_idle_valid) db_need[i_sq_idle] = db_entered;
    end
  end

  always @(posedge clk) begin
    if (rst_n && o_del_mark_valid && i_del_mark_ready) begin
      if (!idle_sent[o_del_mark]) fail($sformatf("del_mark for SQ %0d before sq_idle", o_del_mark));
      if (db_taken < db_need[o_del_mark])
        fail($sformatf("del_mark for SQ %0d with %0d of its earlier tail doorbells in flight",
                       o_del_mark, db_need[o_del_mark] - db_taken));
      passed_due[o_del_mark] <= cycle + $urandom_range(2, 30);
    end
  end

  // outstanding count lookup, LOOKUP_LAT cycles
  logic  outst_pipe_v[LOOKUP_LAT];
  qidx_t outst_pipe_q[LOOKUP_LAT];

  always @(posedge clk) begin
    outst_pipe_v[0] <= o_sq_outst_rd_valid;
    outst_pipe_q[0] <= o_sq_outst_rd_qidx;
    for (int s = 1; s < LOOKUP_LAT; s++) begin
      outst_pipe_v[s] <= outst_pipe_v[s-1];
      outst_pipe_q[s] <= outst_pipe_q[s-1];
    end
  end

  initial begin
    i_sq_outst_rd_data = 0;
    forever begin
      @(negedge clk);
      i_sq_outst_rd_data = outst_pipe_v[LOOKUP_LAT-1] ? (outst[outst_pipe_q[LOOKUP_LAT-1]] == 0)
          : 1'($urandom_range(1));
      // commands of deleting SQs complete over time once their marker has passed
      foreach (del_list[i]) begin
        int q;
        q = del_list[i];
        if (passed_sent[q] && outst[q] > 0 && $urandom_range(15) == 0) outst[q]--;
      end
    end
  end

  // context lookups against the model, LOOKUP_LAT cycles after the request
  task automatic check_lookup(int q);
    @(negedge clk);
    i_db_ctx_rd_valid = 1;
    i_db_ctx_rd_qidx  = qidx_t'(q);
    i_sq_ctx_rd_valid = 1;
    i_sq_ctx_rd_qidx  = qidx_t'(q);
    i_cq_ctx_rd_valid = 1;
    i_cq_ctx_rd_qidx  = qidx_t'(q);
    @(negedge clk);
    i_db_ctx_rd_valid = 0;
    i_sq_ctx_rd_valid = 0;
    i_cq_ctx_rd_valid = 0;
    i_db_ctx_rd_qidx  = qidx_t'($urandom_range(NUM_QSLOT - 1));
    repeat (LOOKUP_LAT - 1) @(negedge clk);
    // the deleting bit is compared outside the edges of a delete, which the model sees earlier
    if (o_db_ctx_rd_data.sq_valid && (!sq_m[q].deleting || (start_seen[q] && !inval_seen[q]))
        && o_db_ctx_rd_data.sq_deleting != sq_m[q].deleting)
      fail($sformatf("db_ctx deleting bit of qidx %0d", q));
    if (o_db_ctx_rd_data.sq_valid != sq_m[q].valid || o_db_ctx_rd_data.cq_valid != cq_m[q].valid)
      fail($sformatf(
           "db_ctx valid bits of qidx %0d: %0b %0b, expected %0b %0b",
           q,
           o_db_ctx_rd_data.sq_valid,
           o_db_ctx_rd_data.cq_valid,
           sq_m[q].valid,
           cq_m[q].valid
           ));
    if (sq_m[q].valid) begin
      if (int'(o_db_ctx_rd_data.sq_size_m1) != sq_m[q].size_m1) fail("db_ctx SQ size");
      if (o_sq_ctx_rd_data.base != sq_m[q].base || int'(o_sq_ctx_rd_data.size_m1) != sq_m[q].size_m1
          || int'(o_sq_ctx_rd_data.cqidx) != sq_m[q].cqidx || int'(o_sq_ctx_rd_data.qid) != sq_m[q].qid
          || int'(o_sq_ctx_rd_data.func) != sq_m[q].func
          || int'(o_sq_ctx_rd_data.qclass) != sq_m[q].qclass)
        fail($sformatf("sq_ctx of qidx %0d", q));
    end
    if (cq_m[q].valid) begin
      if (int'(o_db_ctx_rd_data.cq_size_m1) != cq_m[q].size_m1) fail("db_ctx CQ size");
      if (o_cq_ctx_rd_data.base != cq_m[q].base || int'(o_cq_ctx_rd_data.size_m1) != cq_m[q].size_m1
          || int'(o_cq_ctx_rd_data.vector) != cq_m[q].vector || o_cq_ctx_rd_data.ien != cq_m[q].ien
          || int'(o_cq_ctx_rd_data.qid) != cq_m[q].qid || int'(o_cq_ctx_rd_data.func) != cq_m[q].func)
        fail($sformatf("cq_ctx of qidx %0d", q));
    end
  endtask

  // one lookup per cycle on all three ports, each answered LOOKUP_LAT cycles later
  task automatic check_lookup_stream(int qs[$]);
    int n;
    n = qs.size();
    for (int c = 0; c < n + LOOKUP_LAT; c++) begin
      @(negedge clk);
      if (c >= LOOKUP_LAT) begin
        int q;
        q = qs[c-LOOKUP_LAT];
        checks_stream++;
        if (o_db_ctx_rd_data.sq_valid != sq_m[q].valid || o_db_ctx_rd_data.cq_valid != cq_m[q].valid
            || (sq_m[q].valid && int'(o_db_ctx_rd_data.sq_size_m1) != sq_m[q].size_m1)
            || (cq_m[q].valid && int'(o_db_ctx_rd_data.cq_size_m1) != cq_m[q].size_m1))
          fail($sformatf("streamed db_ctx of qidx %0d", q));
        q = qs[(c-LOOKUP_LAT+3)%n];
        if (sq_m[q].valid && (o_sq_ctx_rd_data.base != sq_m[q].base
            || int'(o_sq_ctx_rd_data.cqidx) != sq_m[q].cqidx))
          fail($sformatf("streamed sq_ctx of qidx %0d", q));
        q = qs[(c-LOOKUP_LAT+5)%n];
        if (cq_m[q].valid && (o_cq_ctx_rd_data.base != cq_m[q].base
            || int'(o_cq_ctx_rd_data.vector) != cq_m[q].vector))
          fail($sformatf("streamed cq_ctx of qidx %0d", q));
      end
      i_db_ctx_rd_valid = c < n;
      i_sq_ctx_rd_valid = c < n;
      i_cq_ctx_rd_valid = c < n;
      if (c < n) begin
        i_db_ctx_rd_qidx = qidx_t'(qs[c]);
        i_sq_ctx_rd_qidx = qidx_t'(qs[(c+3)%n]);
        i_cq_ctx_rd_qidx = qidx_t'(qs[(c+5)%n]);
      end
    end
    @(negedge clk);
    i_db_ctx_rd_valid = 0;
    i_sq_ctx_rd_valid = 0;
    i_cq_ctx_rd_valid = 0;
  endtask

  // admin create, as the register unit sends it
  task automatic admin_create(int func, longint unsigned asq, int asqs, longint unsigned acq,
                              int acqs, ctl_rc_e exp_rc);
    ctl_req_t r;
    int q;
    int guard = 0;
    r = mk_req(
        CTL_ADMIN_CREATE,
        func,
        0,
        (asq & ~64'hFFF) | longint'(asqs),
        (acq & ~64'hFFF) | longint'(acqs)
    );
    @(negedge clk);
    i_adm_create_valid = 1;
    i_adm_create = r;
    @(posedge clk);
    while (!o_adm_create_ready) @(posedge clk);
    @(negedge clk);
    i_adm_create_valid = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!o_adm_create_rsp_valid && guard < 1000);
    if (!o_adm_create_rsp_valid) fail("no admin create response");
    if (o_adm_create_rsp.rc != exp_rc || int'(o_adm_create_rsp.func) != func
        || o_adm_create_rsp.op != CTL_ADMIN_CREATE)
      fail($sformatf(
           "admin create response rc %0d func %0d", o_adm_create_rsp.rc, o_adm_create_rsp.func));
    @(negedge clk);
    if (o_adm_create_rsp_valid) fail("admin create response longer than one cycle");
    if (exp_rc == CR_OK) begin
      q = NUM_IOQ + func;
      sq_m[q] = '{
          valid: 1,
          deleting: 0,
          base: asq & ~64'hFFF,
          size_m1: asqs,
          cqidx: q,
          qid: 0,
          func: func,
          qclass: 0
      };
      cq_m[q] = '{
          valid: 1,
          base: acq & ~64'hFFF,
          size_m1: acqs,
          vector: res_m[func].vbase,
          ien: 1,
          qid: 0,
          func: func,
          bound: 1
      };
      if (!take_bcast(QB_SQ_CREATE, q, func)) fail("admin SQ create not broadcast");
      if (!take_bcast(QB_CQ_CREATE, q, func)) fail("admin CQ create not broadcast");
    end
  endtask

  // function reset invalidation
  bit inval_done_seen[FUNCS];

  always @(posedge clk) begin
    if (rst_n && o_q_inval_done_valid) inval_done_seen[o_q_inval_done] <= 1'b1;
  end

  task automatic q_inval(int func);
    int exp_n = 0;
    int guard = 0;
    int lo;
    int hi;
    inval_done_seen[func] = 0;
    @(negedge clk);
    i_q_inval_valid = 1;
    i_q_inval = func_t'(func);
    @(posedge clk);
    while (!o_q_inval_ready) @(posedge clk);
    @(negedge clk);
    i_q_inval_valid = 0;
    while (!(o_q_inval_done_valid && int'(o_q_inval_done) == func) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail("q_inval_done missing");
    @(negedge clk);
    lo = res_m[func].qbase;
    hi = res_m[func].qbase + res_m[func].qcount;
    if (hi > NUM_IOQ) hi = NUM_IOQ;
    for (int q = 0; q < NUM_QSLOT; q++) begin
      if (!((q >= lo && q < hi) || q == NUM_IOQ + func)) continue;
      // an SQ whose delete has finished is already gone, with its answer held
      if (sq_m[q].valid && !inval_seen[q]) begin
        if (!take_bcast(QB_SQ_INVALIDATE, q, func)) fail($sformatf("SQ %0d not invalidated", q));
        sq_m[q] = '{default: 0};
      end
      if (cq_m[q].valid) begin
        if (!take_bcast(QB_CQ_INVALIDATE, q, func)) fail($sformatf("CQ %0d not invalidated", q));
        cq_m[q] = '{default: 0};
      end
    end
  endtask

  task automatic expect_no_bcast_left();
    repeat (20) @(posedge clk);
    foreach (bcast_log[i])
      fail($sformatf(
           "stray broadcast kind %0d qidx %0d func %0d",
           bcast_log[i].kind,
           bcast_log[i].qidx,
           bcast_log[i].func
           ));
    bcast_log.delete();
  endtask

  task automatic wait_del(int func);
    int guard = 0;
    while (del_of_func(
        func
    ) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail($sformatf("delete of function %0d never finished", func));
  endtask

  // directed sequences
  task automatic directed();
    int dels_before;

    // resource ranges, including the range checks
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 1, 0, res_arg0(100, 8, 40, 4), 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 2, 0, res_arg0(200, 4, 60, 2), 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 3, 0, res_arg0(1016, 8, 1020, 4), 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 5, 0, res_arg0(1000, 25, 0, 0), 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 5, 0, res_arg0(0, 1025, 0, 0), 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 5, 0, res_arg0(0, 0, 1000, 25), 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 5, 0, res_arg0(0, 0, 0, 1025), 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 5, 0, res_arg0(0, 1024, 0, 1024), 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 5, 0, res_arg0(1023, 1, 1023, 1), 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 5, 0, res_arg0(1023, 2, 0, 0), 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 5, 0, res_arg0(0, 0, 0, 0), 0));
    wait_idle_ctl();
    if (o_func_res[1].qbase != 100 || o_func_res[1].qcount != 8 || o_func_res[1].vbase != 40
        || o_func_res[1].vcount != 4)
      fail("func_res export of function 1");
    if (o_func_res[0].qcount != 1024 || o_func_res[0].vcount != 1024)
      fail("func_res default of function 0");
    if (o_func_res[3].qbase != 1016 || o_func_res[3].vcount != 4) fail("func_res of function 3");

    // admin queues
    admin_create(1, 64'h0000_0001_2345_6000, 31, 64'h0000_0001_2346_7000, 15, CR_OK);
    admin_create(2, 64'h0000_0002_0000_0000, 0, 64'h0000_0002_0001_0000, 15, CR_INVALID);
    admin_create(2, 64'h0000_0002_0000_0000, 7, 64'h0000_0002_0001_0000, 7, CR_OK);
    check_lookup(NUM_IOQ + 1);
    check_lookup(NUM_IOQ + 2);
    expect_no_bcast_left();

    // CQ create checks
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 1, 0, 64'h1000_0000, cq_arg1(63, 0, 1)));
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 1, 9, 64'h1000_0000, cq_arg1(63, 0, 1)));
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 1, 1, 64'h1000_0000, cq_arg1(63, 4, 1)));
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 1, 1, 64'h1000_0000, cq_arg1(0, 0, 1)));
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 1, 1, 64'h1000_0800, cq_arg1(63, 0, 1)));
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 1, 1, 64'h1000_0000, cq_arg1(63, 3, 1)));
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 1, 1, 64'h1001_0000, cq_arg1(15, 0, 1)));
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 1, 2, 64'h1002_0000, cq_arg1(1, 1, 0)));
    // SQ create checks
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 1, 64'h2000_0000, sq_arg1(31, 3, 2)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 1, 64'h2000_0000, sq_arg1(31, 0, 2)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 1, 64'h2000_0000, sq_arg1(0, 1, 2)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 9, 64'h2000_0000, sq_arg1(31, 1, 2)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 1, 64'h2000_0040, sq_arg1(31, 1, 2)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 1, 64'h2000_0000, sq_arg1(31, 1, 2)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 1, 64'h2000_0000, sq_arg1(31, 1, 2)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 2, 64'h2001_0000, sq_arg1(4095, 1, 3)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 3, 64'h2002_0000, sq_arg1(7, 2, 1)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 4, 64'h2003_0000, sq_arg1(7, 2, 0)));
    // CQ delete refused while bound, absent queues refused
    ctl_q.push_back(mk_req(CTL_CQ_DELETE, 1, 1, 0, 0));
    ctl_q.push_back(mk_req(CTL_CQ_DELETE, 1, 5, 0, 0));
    ctl_q.push_back(mk_req(CTL_CQ_DELETE, 1, 0, 0, 0));
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 1, 5, 0, 0));
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 1, 0, 0, 0));
    // a request for another unit is refused
    ctl_q.push_back(mk_req(CTL_TAG_PART, 1, 0, 0, 0));
    // the last slot of the pool
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 3, 8, 64'h3000_0000, cq_arg1(7, 3, 1)));
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 3, 9, 64'h3000_0000, cq_arg1(7, 0, 1)));
    wait_idle_ctl();
    expect_no_bcast_left();
    for (int q = 100; q < 104; q++) check_lookup(q);
    check_lookup(1023);

    // SQ delete with commands outstanding: a second delete of the same function and the
    // work of function 2 go ahead while the first waits for sq_idle
    outst[100] = 5;
    hold_idle[100] = 1;
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 1, 1, 0, 0));
    wait_idle_ctl();
    repeat (30) @(posedge clk);
    if (!o_sq_deleting[100]) fail("sq_deleting not set during the delete");
    if (!start_seen[100]) fail("no delete start broadcast");
    if (o_del_mark_valid) fail("del_mark before sq_idle");
    check_lookup(100);
    outst[101] = 3;
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 1, 2, 0, 0));
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 1, 1, 0, 0));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 1, 64'h2000_0000, sq_arg1(31, 1, 2)));
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 2, 1, 64'h4000_0000, cq_arg1(31, 1, 1)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 2, 1, 64'h4001_0000, sq_arg1(31, 1, 0)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 2, 2, 64'h4002_0000, sq_arg1(15, 1, 1)));
    wait_idle_ctl();
    while (find_del(101) >= 0) @(posedge clk);
    outst[200]  = 2;
    dels_before = del_done;
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 2, 1, 0, 0));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 4, 0, res_arg0(300, 2, 100, 2), 0));
    wait_idle_ctl();
    wait_del(2);
    if (del_done != dels_before + 1) fail("function 2 delete did not finish");
    if (find_del(100) < 0) fail("function 1 delete finished without sq_idle");
    ctl_q.push_back(mk_req(CTL_CQ_DELETE, 2, 1, 0, 0));
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 2, 2, 0, 0));
    wait_idle_ctl();
    wait_del(2);
    ctl_q.push_back(mk_req(CTL_CQ_DELETE, 2, 1, 0, 0));
    wait_idle_ctl();
    for (int q = 200; q < 204; q++) check_lookup(q);
    if (find_del(100) < 0 || !o_sq_deleting[100]) fail("function 1 delete lost");

    // release function 1
    hold_idle[100] = 0;
    wait_del(1);
    check_lookup(100);
    ctl_q.push_back(mk_req(CTL_CQ_DELETE, 1, 1, 0, 0));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 1, 64'h2100_0000, sq_arg1(63, 1, 0)));
    wait_idle_ctl();
    expect_no_bcast_left();

    // deletes whose count is already zero
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 1, 3, 0, 0));
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 1, 4, 0, 0));
    wait_idle_ctl();
    wait_del(1);
    for (int q = 100; q < 108; q++) check_lookup(q);

    // a function in reset: creates and deletes are refused, settings still apply, and a
    // delete already in progress finishes before the queues are invalidated but is
    // answered only once the reset is over
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 2, 2, 64'h4100_0000, cq_arg1(7, 0, 1)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 2, 2, 64'h4101_0000, sq_arg1(7, 2, 0)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 2, 3, 64'h4102_0000, sq_arg1(7, 2, 0)));
    wait_idle_ctl();
    outst[201] = 4;
    hold_idle[201] = 1;
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 2, 2, 0, 0));
    wait_idle_ctl();
    while (!start_seen[201]) @(posedge clk);
    @(negedge clk);
    i_func_rst[2] = 1;
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 2, 3, 64'h4200_0000, cq_arg1(7, 0, 1)));
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 2, 3, 0, 0));
    ctl_q.push_back(mk_req(CTL_CQ_DELETE, 2, 2, 0, 0));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 2, 4, 64'h4300_0000, sq_arg1(7, 2, 0)));
    ctl_q.push_back(mk_req(CTL_FUNC_RES, 2, 0, res_arg0(200, 4, 60, 1), 0));
    wait_idle_ctl();
    fork
      q_inval(2);
      begin
        repeat (200) @(posedge clk);
        if (!inval_done_seen[2]) begin
          hold_idle[201] = 0;
        end else begin
          fail("q_inval done while a delete of the function was in progress");
        end
      end
    join
    if (!inval_seen[201]) fail("delete in reset did not finish");
    repeat (50) @(posedge clk);
    if (find_del(201) < 0) fail("delete answered during the reset");
    @(negedge clk);
    i_func_rst[2] = 0;
    wait_del(2);
    for (int q = 200; q < 204; q++) check_lookup(q);
    check_lookup(NUM_IOQ + 2);
    expect_no_bcast_left();

    // reset of function 1 invalidates every queue it owns
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 1, 8, 64'h5000_0000, cq_arg1(3, 3, 1)));
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 1, 8, 64'h5001_0000, sq_arg1(3, 8, 3)));
    wait_idle_ctl();
    expect_no_bcast_left();
    q_inval(1);
    expect_no_bcast_left();
    for (int q = 100; q < 108; q++) check_lookup(q);
    check_lookup(NUM_IOQ + 1);
    check_lookup(NUM_IOQ + 2);

    // re-create after the reset
    admin_create(1, 64'h0000_0001_5555_5000, 3, 64'h0000_0001_6666_6000, 3, CR_OK);
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 1, 8, 64'h5000_0000, cq_arg1(3, 3, 1)));
    wait_idle_ctl();
    expect_no_bcast_left();
    check_lookup(107);
    check_lookup(NUM_IOQ + 1);
  endtask

  // random phase over eight functions with their own ranges
  task automatic random_phase(int ops);
    for (int f = 8; f < 16; f++) begin
      ctl_q.push_back(mk_req(CTL_FUNC_RES, f, 0, res_arg0(400 + (f - 8) * 8, 6, (f - 8) * 4, 4), 0
                      ));
    end
    wait_idle_ctl();
    for (int n = 0; n < ops; n++) begin
      int f;
      int qid;
      int q;
      int kind;
      bit racing;
      f = 8 + $urandom_range(7);
      qid = ($urandom_range(9) == 0) ? 7 * $urandom_range(1) : $urandom_range(1, 6);
      q = local_qidx(f, qid);
      kind = $urandom_range(9);
      // requests whose outcome would race a delete still in flight are not sent
      racing = q >= 0 && sq_m[q].deleting;
      if (kind >= 8 && q >= 0) begin
        foreach (del_list[i]) if (sq_m[del_list[i]].cqidx == q) racing = 1;
      end
      if (racing) continue;
      unique case (kind)
        0, 1, 2:
        ctl_q.push_back(mk_req(
                        CTL_CQ_CREATE,
                        f,
                        qid,
                        64'h7000_0000 + (longint'(n) << 12),
                        cq_arg1(
                            $urandom_range(4), $urandom_range(4), 1'($urandom))
                        ));
        3, 4, 5:
        ctl_q.push_back(mk_req(
                        CTL_SQ_CREATE,
                        f,
                        qid,
                        64'h8000_0000 + (longint'(n) << 12),
                        sq_arg1(
                            $urandom_range(4), $urandom_range(6), $urandom_range(3))
                        ));
        6, 7: begin
          if (q >= 0 && sq_m[q].valid) outst[q] = $urandom_range(3);
          ctl_q.push_back(mk_req(CTL_SQ_DELETE, f, qid, 0, 0));
        end
        default: ctl_q.push_back(mk_req(CTL_CQ_DELETE, f, qid, 0, 0));
      endcase
      // the model settles before the next request, deletes excepted
      wait_idle_ctl();
      if ($urandom_range(3) == 0) check_lookup(q < 0 ? 400 : q);
    end
    for (int f = 8; f < 16; f++) wait_del(f);
    expect_no_bcast_left();
    for (int q = 400; q < 464; q++) check_lookup(q);
    begin
      int qs[$];
      for (int q = 400; q < 464; q++) qs.push_back(q);
      for (int f = 8; f < 16; f++) qs.push_back(NUM_IOQ + f);
      qs.shuffle();
      check_lookup_stream(qs);
      if (checks_stream < 72) fail("lookup stream too short");
    end
  endtask

  // watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

  initial begin
    i_adm_create_valid = 0;
    i_adm_create = '0;
    i_db_ctx_rd_valid = 0;
    i_db_ctx_rd_qidx = '0;
    i_sq_ctx_rd_valid = 0;
    i_sq_ctx_rd_qidx = '0;
    i_cq_ctx_rd_valid = 0;
    i_cq_ctx_rd_qidx = '0;
    i_q_inval_valid = 0;
    i_q_inval = '0;
    i_func_rst = '0;
    model_reset();
    repeat (5) @(posedge clk);
    // a request and a lookup in the first cycle after reset
    @(negedge clk);
    rst_n = 1;
    #0.5;
    if (o_ctl_ready || o_adm_create_ready || o_q_inval_ready)
      fail("ready before the edge that samples the end of reset");
    @(negedge clk);
    i_ctl_valid = 1;
    i_ctl = mk_req(CTL_CQ_CREATE, 0, 1, 64'hA000_0000, cq_arg1(7, 0, 1));
    i_db_ctx_rd_valid = 1;
    i_db_ctx_rd_qidx = qidx_t'(0);
    @(posedge clk);
    if (!o_ctl_ready) fail("control request refused in the first cycle after reset");
    begin
      bit deferred;
      exp_q.push_back(model_apply(i_ctl, deferred));
    end
    @(negedge clk);
    i_ctl_valid = 0;
    i_db_ctx_rd_valid = 0;
    @(negedge clk);
    if (o_db_ctx_rd_data.sq_valid || o_db_ctx_rd_data.cq_valid) fail("queue valid after reset");
    wait_idle_ctl();
    expect_no_bcast_left();
    check_lookup(0);

    directed();
    random_phase(1500);

    // reset in mid-traffic: a delete in progress and queued requests are lost with the reset
    ctl_q.push_back(mk_req(CTL_SQ_CREATE, 0, 1, 64'hC000_0000, sq_arg1(7, 1, 0)));
    wait_idle_ctl();
    expect_no_bcast_left();
    hold_idle[0] = 1;
    outst[0] = 3;
    ctl_q.push_back(mk_req(CTL_SQ_DELETE, 0, 1, 0, 0));
    ctl_q.push_back(mk_req(CTL_CQ_CREATE, 0, 5, 64'hC001_0000, cq_arg1(7, 0, 1)));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    ctl_q.delete();
    exp_q.delete();
    bcast_log.delete();
    model_reset();
    rst_n = 1;
    #0.5;
    if (o_ctl_ready) fail("control ready before the edge that samples the end of the second reset");
    @(negedge clk);
    i_ctl_valid = 1;
    i_ctl = mk_req(CTL_CQ_CREATE, 0, 2, 64'hB000_0000, cq_arg1(7, 0, 1));
    @(posedge clk);
    if (!o_ctl_ready) fail("control request refused in the first cycle after the second reset");
    begin
      bit deferred;
      exp_q.push_back(model_apply(i_ctl, deferred));
    end
    @(negedge clk);
    i_ctl_valid = 0;
    wait_idle_ctl();
    expect_no_bcast_left();
    check_lookup(0);
    check_lookup(1);
    check_lookup(4);

    repeat (20) @(posedge clk);
    if (exp_q.size() != 0) fail("responses missing");
    $display("checked %0d responses, %0d deletes, %0d requests in %0d cycles", responses, del_done,
             ctl_accepted, cycle);
    if (errors == 0 && responses > 100 && del_done > 5) $display("TEST PASSED");
    else if (errors == 0)
      $display("TEST FAILED: too little checked (%0d responses, %0d deletes)", responses, del_done);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
