module tb_sqe_fetch;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam int SLOTS = NUM_IOQ + FUNCS;
  localparam longint WATCHDOG = 2_000_000;
  localparam int QPER = 16;

  // clock, reset and watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic drv_en = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string phase = "reset";

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog in phase %s at cycle %0d", phase, cycle);
      $finish;
    end
  end

  function automatic void fail(string msg);
    errors++;
    $display("ERROR [%0d] %s: %s", cycle, phase, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors, first ones above");
      $finish;
    end
  endfunction

  // dut ports
  logic sq_db_valid, sq_db_ready;
  sq_db_t sq_db;
  logic notify_valid, notify_ready;
  qidx_t notify;
  logic grant_valid, grant_ready;
  grant_t grant;
  logic done_valid, done_ready;
  grant_done_t done;
  logic slot_free_valid;
  func_t slot_free;
  logic ctx_rd_valid;
  qidx_t ctx_rd_qidx;
  sq_ctx_t ctx_rd_data;
  logic rd_valid, rd_ready;
  host_req_t rd;
  logic rdata_valid, rdata_ready;
  rd_beat_t rdata;
  logic sqe_valid, sqe_ready;
  sqe_msg_t sqe;
  logic head_valid, head_ready;
  sq_head_t head;
  logic fatal_valid;
  func_t fatal;
  qid_t fatal_qid;
  logic qb_valid, qb_ready;
  qbcast_t qb;
  logic mark_valid, mark_ready;
  qidx_t mark;
  logic ctl_valid, ctl_ready;
  ctl_req_t ctl;
  func_res_t [FUNCS-1:0] func_res;
  logic [FUNCS-1:0] func_rst = '0;
  logic sent_valid = 1'b0;
  logic sent_drop = 1'b0;

  ocn_sqe_fetch #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_sq_db_valid          (sq_db_valid),
      .o_sq_db_ready          (sq_db_ready),
      .i_sq_db                (sq_db),
      .o_sq_notify_valid      (notify_valid),
      .i_sq_notify_ready      (notify_ready),
      .o_sq_notify            (notify),
      .i_grant_valid          (grant_valid),
      .o_grant_ready          (grant_ready),
      .i_grant                (grant),
      .o_grant_done_valid     (done_valid),
      .i_grant_done_ready     (done_ready),
      .o_grant_done           (done),
      .o_fetch_slot_free_valid(slot_free_valid),
      .o_fetch_slot_free      (slot_free),
      .o_sq_ctx_rd_valid      (ctx_rd_valid),
      .o_sq_ctx_rd_qidx       (ctx_rd_qidx),
      .i_sq_ctx_rd_data       (ctx_rd_data),
      .o_fetch_rd_valid       (rd_valid),
      .i_fetch_rd_ready       (rd_ready),
      .o_fetch_rd             (rd),
      .i_fetch_sent_valid     (sent_valid),
      .i_fetch_sent_drop      (sent_drop),
      .i_fetch_rdata_valid    (rdata_valid),
      .o_fetch_rdata_ready    (rdata_ready),
      .i_fetch_rdata          (rdata),
      .o_sqe_valid            (sqe_valid),
      .i_sqe_ready            (sqe_ready),
      .o_sqe                  (sqe),
      .o_sq_head_valid        (head_valid),
      .i_sq_head_ready        (head_ready),
      .o_sq_head              (head),
      .o_fetch_fatal_valid    (fatal_valid),
      .o_fetch_fatal          (fatal),
      .o_fetch_fatal_qid      (fatal_qid),
      .i_qbcast_valid         (qb_valid),
      .o_qbcast_ready         (qb_ready),
      .i_qbcast               (qb),
      .i_del_mark_valid       (mark_valid),
      .o_del_mark_ready       (mark_ready),
      .i_del_mark             (mark),
      .i_ctl_valid            (ctl_valid),
      .o_ctl_ready            (ctl_ready),
      .i_ctl                  (ctl),
      .i_func_res             (func_res),
      .i_func_rst             (func_rst)
  );

  // model of what the fetch engine must do
  typedef struct {
    qptr_t tail;
    bit notified;
  } tail_rec_t;

  typedef struct {
    qidx_t qidx;
    func_t func;
    fcnt_t count;
    logic admin_pool;
    int lower;
    bit ok_accept;
    int expect_used;
    int expect_more;
  } grant_rec_t;

  typedef struct {
    qidx_t qidx;
    qptr_t pos;
    func_t func;
    logic admin_pool;
    int read_seq;
    int index;
  } exp_sqe_t;

  typedef struct {
    func_t func;
    qid_t sqid;
    cid_t cid;
    bit found;
    qidx_t qidx;
    int lower;
  } exp_abort_t;

  bit exists_m[SLOTS];
  sq_ctx_t ctx_tab[SLOTS];
  qptr_t fptr_m[SLOTS];
  qptr_t emit_m[SLOTS];
  qptr_t host_tail[SLOTS];
  int grants_out[SLOTS];
  bit marked[SLOTS];
  tail_rec_t hist[SLOTS][$];
  sqe_t content[longint];
  bit posted[longint];
  data_t hmem[longint];
  qptr_t heads_seen[SLOTS][$];
  int head_idx[SLOTS];
  qptr_t last_head[SLOTS];
  bit head_any[SLOTS];

  grant_rec_t grant_q[$];
  qidx_t db_order[$];
  host_req_t exp_reads[$];
  host_req_t obs_reads[$];
  exp_sqe_t exp_sqes[$];
  sqe_msg_t obs_sqes[$];
  sq_head_t obs_heads[$];
  qptr_t exp_marks[SLOTS][$];
  exp_abort_t exp_aborts[$];

  int grants_func[FUNCS];
  int frees_func[FUNCS];
  bit fatal_m[FUNCS];
  int fatal_pulses[FUNCS];
  qid_t fatal_qid_last[FUNCS];
  int read_seq_grant = 0;
  logic [15:0] read_err_mask[int];
  qidx_t arm_mark_q;
  bit arm_mark = 1'b0;

  // coverage of the count rules
  int cov_align[8];
  int cov_cap_align = 0;
  int cov_cap_wrap = 0;
  int cov_cap_tail = 0;
  int cov_zero = 0;
  int cov_high_carry = 0;
  int stat_sqes = 0;
  int stat_reads = 0;
  int stat_dropped = 0;
  // reads that the host port dropped because their function was in reset
  bit read_drop[int];
  int stat_marks = 0;
  int stat_aborts = 0;

  function automatic longint key(qidx_t q, qptr_t p);
    return (longint'(q) << 16) | longint'(p);
  endfunction

  function automatic int size_of(qidx_t q);
    return int'(ctx_tab[q].size_m1) + 1;
  endfunction

  function automatic int count_rule(qidx_t q, qptr_t f, qptr_t t, fcnt_t g);
    int size = size_of(q);
    int to_wrap = size - int'(f);
    int to_tail = (t >= f) ? int'(t) - int'(f) : to_wrap;
    int to_align = 8 - (int'(f) % 8);
    int c = int'(g);
    if (to_align < c) c = to_align;
    if (to_wrap < c) c = to_wrap;
    if (to_tail < c) c = to_tail;
    return c;
  endfunction

  function automatic qptr_t advance(qidx_t q, qptr_t f, int n);
    int v = int'(f) + n;
    return (v >= size_of(q)) ? qptr_t'(v - size_of(q)) : qptr_t'(v);
  endfunction

  // drivers: each presents the head of its queue, not before its cycle
  typedef struct {
    sq_db_t m;
    longint at;
  } db_item_t;
  typedef struct {
    grant_t m;
    longint at;
    int expect_used;
    int expect_more;
  } grant_item_t;
  typedef struct {
    qbcast_t m;
    longint  at;
  } qb_item_t;
  typedef struct {
    qidx_t  m;
    longint at;
  } mark_item_t;
  typedef struct {
    ctl_req_t m;
    longint   at;
  } ctl_item_t;

  db_item_t db_drv[$];
  grant_item_t grant_drv[$];
  qb_item_t qb_drv[$];
  mark_item_t mark_drv[$];
  ctl_item_t ctl_drv[$];

  int ready_pct = 100;
  int host_lat_min = 2;
  int host_lat_max = 20;
  int host_gap_pct = 0;
  longint host_release = 0;
  logic [15:0] err_next[FUNCS];

  // host read model: data in issue order after a random latency
  typedef struct {
    host_req_t req;
    longint due;
    logic [15:0] err;
  } host_rd_t;
  host_rd_t host_q[$];
  int host_beat = 0;
  int host_seq = 0;

  // context lookup, answered LOOKUP_LAT cycles after the request
  sq_ctx_t ctx_p1;

  always @(posedge clk) begin
    ctx_p1 <= ctx_tab[ctx_rd_qidx<QIDX_W'(SLOTS)?ctx_rd_qidx : '0];
    ctx_rd_data <= ctx_p1;
  end

  // nothing is accepted or offered by the dut while it is in reset
  logic rst_n_prev = 1'b1;

  always @(posedge clk) begin
    rst_n_prev <= rst_n;
    if (!rst_n && !rst_n_prev) begin
      if (sq_db_ready || grant_ready || qb_ready || mark_ready || ctl_ready || rdata_ready)
        fail("ready high in reset");
      if (notify_valid || done_valid || slot_free_valid || rd_valid || sqe_valid || head_valid ||
          fatal_valid || ctx_rd_valid)
        fail("valid high in reset");
    end
  end

  always @(posedge clk) begin
    if (!drv_en) begin
      sq_db_valid <= 1'b0;
      grant_valid <= 1'b0;
      qb_valid <= 1'b0;
      mark_valid <= 1'b0;
      ctl_valid <= 1'b0;
      rd_ready <= 1'b0;
      rdata_valid <= 1'b0;
      sqe_ready <= 1'b0;
      head_ready <= 1'b0;
      done_ready <= 1'b0;
      notify_ready <= 1'b0;
    end else begin
      // monitors see the values of the cycle that just ended
      sent_valid <= 1'b0;
      if (rst_n) monitor();

      if (sq_db_valid && sq_db_ready) void'(db_drv.pop_front());
      if (grant_valid && grant_ready) void'(grant_drv.pop_front());
      if (qb_valid && qb_ready) void'(qb_drv.pop_front());
      if (mark_valid && mark_ready) void'(mark_drv.pop_front());
      if (ctl_valid && ctl_ready) void'(ctl_drv.pop_front());
      sq_db_valid <= db_drv.size() > 0 && db_drv[0].at <= cycle;
      if (db_drv.size() > 0) sq_db <= db_drv[0].m;
      grant_valid <= grant_drv.size() > 0 && grant_drv[0].at <= cycle;
      if (grant_drv.size() > 0) grant <= grant_drv[0].m;
      qb_valid <= qb_drv.size() > 0 && qb_drv[0].at <= cycle;
      if (qb_drv.size() > 0) qb <= qb_drv[0].m;
      mark_valid <= mark_drv.size() > 0 && mark_drv[0].at <= cycle;
      if (mark_drv.size() > 0) mark <= mark_drv[0].m;
      ctl_valid <= ctl_drv.size() > 0 && ctl_drv[0].at <= cycle;
      if (ctl_drv.size() > 0) ctl <= ctl_drv[0].m;

      rd_ready <= $urandom_range(99) < ready_pct;
      sqe_ready <= $urandom_range(99) < ready_pct;
      head_ready <= $urandom_range(99) < ready_pct;
      done_ready <= $urandom_range(99) < ready_pct;
      notify_ready <= $urandom_range(99) < ready_pct;

      host_drive();
    end
  end

  function automatic void host_drive();
    bit present;
    host_rd_t h;
    if (rdata_valid && rdata_ready) begin
      h = host_q[0];
      host_beat++;
      if (host_beat == int'(h.req.length) / 32) begin
        void'(host_q.pop_front());
        host_beat = 0;
      end
    end
    present = 1'b0;
    if (host_q.size() > 0 && host_release <= cycle && host_q[0].due <= cycle) begin
      present = rdata_valid || ($urandom_range(99) >= host_gap_pct);
    end
    rdata_valid <= present;
    if (present) begin
      h = host_q[0];
      rdata.data <= hmem[longint'(h.req.addr>>5)+longint'(host_beat)];
      rdata.last <= host_beat == int'(h.req.length) / 32 - 1;
      rdata.err  <= h.err[host_beat];
    end
  endfunction

  // monitors and checks
  function automatic void monitor();
    for (int f = 0; f < FUNCS; f++) begin
      if (func_rst[f]) fatal_m[f] = 1'b0;
    end

    if (qb_valid && qb_ready) begin
      if (qb.kind == QB_SQ_CREATE || qb.kind == QB_SQ_INVALIDATE) begin
        exists_m[qb.qidx] = qb.kind == QB_SQ_CREATE;
        fptr_m[qb.qidx]   = '0;
        emit_m[qb.qidx]   = '0;
        hist[qb.qidx].delete();
        hist[qb.qidx].push_back('{tail: '0, notified: 1'b1});
        heads_seen[qb.qidx].delete();
        head_idx[qb.qidx] = 0;
        head_any[qb.qidx] = 1'b0;
        marked[qb.qidx]   = 1'b0;
      end
    end

    if (sq_db_valid && sq_db_ready) begin
      hist[sq_db.qidx].push_back('{tail: sq_db.tail, notified: 1'b0});
      db_order.push_back(sq_db.qidx);
    end
    if (notify_valid && notify_ready) begin
      if (db_order.size() == 0) begin
        fail("notify without doorbell");
      end else begin
        qidx_t q = db_order.pop_front();
        if (q != notify) fail($sformatf("notify for %0d, expected %0d", notify, q));
        for (int i = 0; i < hist[q].size(); i++) begin
          if (!hist[q][i].notified) begin
            hist[q][i].notified = 1'b1;
            break;
          end
        end
      end
    end

    if (grant_valid && grant_ready) begin
      int lower = 0;
      for (int i = 0; i < hist[grant.qidx].size(); i++) begin
        if (hist[grant.qidx][i].notified) lower = i;
      end
      grant_q.push_back(
          '{qidx: grant.qidx, func: grant.func, count: grant.count,
          admin_pool: grant.admin_pool, lower: lower,
          ok_accept: exists_m[grant.qidx] && !fatal_m[grant.func] && !func_rst[grant.func],
          expect_used: grant_drv[0].expect_used, expect_more: grant_drv[0].expect_more});
      grants_out[grant.qidx]++;
      grants_func[grant.func]++;
    end

    if (done_valid && done_ready) check_done();

    if (rd_valid && rd_ready) begin
      if (int'(rd.addr[8:0]) + int'(rd.length) > MAX_BURST_BYTES)
        fail("fetch read crosses 512 bytes");
      if (rd.length == '0 || rd.length[5:0] != '0)
        fail($sformatf("fetch read length %0d", rd.length));
      if (rd.addr[31:0] < 32'h0001_0000 && rd.addr[63:32] != '0) cov_high_carry++;
      obs_reads.push_back(rd);
      // a delete marker armed for this SQ goes out in the next cycle
      if (arm_mark && rd.func == ctx_tab[arm_mark_q].func && rd.addr >= ctx_tab[arm_mark_q].base &&
          rd.addr < ctx_tab[arm_mark_q].base + 64'(size_of(
              arm_mark_q
          )) * 64) begin
        mark_drv.push_back('{m: arm_mark_q, at: 0});
        arm_mark = 1'b0;
      end
      // the host port drops a read of a function in reset instead of issuing it
      sent_valid <= 1'b1;
      sent_drop <= func_rst[rd.func];
      if (func_rst[rd.func]) begin
        read_drop[host_seq] = 1'b1;
        read_err_mask[host_seq] = '0;
        stat_dropped++;
      end else begin
        host_q.push_back('{req: rd,
                         due: cycle + longint'($urandom_range(host_lat_max, host_lat_min)),
                         err: err_next[rd.func]});
        read_err_mask[host_seq] = err_next[rd.func];
      end
      err_next[rd.func] = '0;
      host_seq++;
      stat_reads++;
    end
    match_reads();

    if (sqe_valid && sqe_ready) begin
      obs_sqes.push_back(sqe);
      if (sqe.kind == SQM_SQE) begin
        heads_seen[sqe.qidx].push_back(
            (sqe.pos == ctx_tab[sqe.qidx].size_m1) ? '0 : sqe.pos + 1'b1);
      end
    end
    process_sqes();

    if (head_valid && head_ready) obs_heads.push_back(head);
    process_heads();

    if (slot_free_valid) begin
      frees_func[slot_free]++;
      if (frees_func[slot_free] > grants_func[slot_free])
        fail("fetch slot freed that was never granted");
    end
    if (fatal_valid) begin
      fatal_m[fatal] = 1'b1;
      fatal_pulses[fatal]++;
      fatal_qid_last[fatal] = fatal_qid;
    end

    if (mark_valid && mark_ready) begin
      if (grants_out[mark] != 0) fail("testbench sent a delete marker with grants outstanding");
      exp_marks[mark].push_back(fptr_m[mark]);
    end
    if (ctl_valid && ctl_ready && ctl.op == CTL_ABORT) expect_abort();
  endfunction

  function automatic void check_done();
    grant_rec_t g;
    bit matched = 1'b0;
    bit ok_done;
    int used;
    int size;
    qidx_t q;
    qptr_t f;
    qptr_t t_hit = '0;
    if (grant_q.size() == 0) begin
      fail("grant done without a grant");
      return;
    end
    g = grant_q.pop_front();
    q = g.qidx;
    f = fptr_m[q];
    size = size_of(q);
    grants_out[q]--;
    if (done.qidx != q || done.func != g.func || done.admin_pool != g.admin_pool)
      fail($sformatf("grant done for %0d/%0d, expected %0d/%0d", done.qidx, done.func, q, g.func));
    if (done.unused > g.count) begin
      fail("grant done returns more than granted");
      return;
    end
    used = int'(g.count) - int'(done.unused);
    ok_done = exists_m[q] && !fatal_m[g.func] && !func_rst[g.func];

    // some tail the engine may have seen must explain the count and more
    for (int i = g.lower; i < hist[q].size() && !matched; i++) begin
      qptr_t t = hist[q][i].tail;
      int c = count_rule(q, f, t, g.count);
      for (int ok = 0; ok < 2; ok++) begin
        int cc;
        if (!(bit'(ok) == g.ok_accept || bit'(ok) == ok_done)) continue;
        cc = (ok == 1) ? c : 0;
        if (cc == used && (advance(q, f, cc) != t) == done.more) begin
          matched = 1'b1;
          t_hit   = t;
        end
      end
    end
    if (!matched)
      fail($sformatf(
           "grant on %0d at %0d (count %0d): %0d used, more %0d, no tail explains it",
           q,
           f,
           g.count,
           used,
           done.more
           ));
    if (g.expect_used >= 0 && used != g.expect_used)
      fail($sformatf("grant on %0d: %0d used, expected %0d", q, used, g.expect_used));
    if (g.expect_more >= 0 && int'(done.more) != g.expect_more)
      fail($sformatf("grant on %0d: more %0d, expected %0d", q, done.more, g.expect_more));

    // coverage of which rule set the count
    if (used == 0) begin
      cov_zero++;
    end else begin
      cov_align[f%8]++;
      if (used < int'(g.count)) begin
        if (used == 8 - int'(f) % 8) cov_cap_align++;
        if (used == size - int'(f)) cov_cap_wrap++;
        if (t_hit >= f && used == int'(t_hit) - int'(f)) cov_cap_tail++;
      end
    end

    if (used > 0) begin
      exp_reads.push_back('{addr: ctx_tab[q].base + 64'(f) * 64, length: blen_t'(used * 64),
                          func: g.func});
      for (int i = 0; i < used; i++) begin
        exp_sqes.push_back('{qidx: q, pos: qptr_t'(int'(f) + i), func: g.func,
                           admin_pool: g.admin_pool, read_seq: read_seq_grant, index: i});
      end
      read_seq_grant++;
    end
    fptr_m[q] = advance(q, f, used);
  endfunction

  function automatic void match_reads();
    while (exp_reads.size() > 0 && obs_reads.size() > 0) begin
      host_req_t e = exp_reads.pop_front();
      host_req_t o = obs_reads.pop_front();
      if (e != o)
        fail($sformatf(
             "fetch read %h/%0d/%0d, expected %h/%0d/%0d",
             o.addr,
             o.length,
             o.func,
             e.addr,
             e.length,
             e.func
             ));
    end
  endfunction

  function automatic void process_sqes();
    while (obs_sqes.size() > 0) begin
      sqe_msg_t m = obs_sqes[0];
      qidx_t q = m.qidx;
      if (m.kind == SQM_SQE) begin
        exp_sqe_t e;
        logic [15:0] mask;
        bit err;
        longint k;
        if (exp_sqes.size() == 0) break;
        e = exp_sqes.pop_front();
        k = key(e.qidx, e.pos);
        mask = read_err_mask[e.read_seq];
        err = mask[2*e.index] || mask[2*e.index+1];
        if (q != e.qidx || m.pos != e.pos)
          fail($sformatf("sqe %0d/%0d, expected %0d/%0d", q, m.pos, e.qidx, e.pos));
        else if (m.pos != emit_m[q])
          fail($sformatf("sqe of %0d out of order: %0d, next is %0d", q, m.pos, emit_m[q]));
        if (m.func != e.func || m.admin_pool != e.admin_pool || m.cqidx != ctx_tab[e.qidx].cqidx ||
            m.sqid != ctx_tab[e.qidx].qid)
          fail($sformatf("sqe %0d/%0d: fields wrong", q, m.pos));
        if (m.err != err)
          fail($sformatf("sqe %0d/%0d: err %0d, expected %0d", q, m.pos, m.err, err));
        if (read_drop.exists(e.read_seq)) begin
          if (m.sqe != '0) fail($sformatf("sqe %0d/%0d of a dropped read not zero", q, m.pos));
        end else if (!err) begin
          if (!posted.exists(k) || !posted[k])
            fail($sformatf("sqe %0d/%0d fetched but never posted", q, m.pos));
          else if (m.sqe != content[k]) fail($sformatf("sqe %0d/%0d: data wrong", q, m.pos));
        end
        if (marked[e.qidx]) fail($sformatf("sqe of %0d behind its delete marker", q));
        posted[k] = 1'b0;
        emit_m[e.qidx] = advance(e.qidx, e.pos, 1);
        stat_sqes++;
      end else if (m.kind == SQM_DELETE) begin
        if (exp_marks[q].size() == 0) begin
          fail($sformatf("delete marker for %0d not sent", q));
        end else begin
          qptr_t f = exp_marks[q].pop_front();
          if (m.pos != f || emit_m[q] != f)
            fail($sformatf(
                 "delete marker of %0d at %0d, fetched to %0d, emitted to %0d",
                 q,
                 m.pos,
                 f,
                 emit_m[q]
                 ));
          if (m.func != ctx_tab[q].func || m.cqidx != ctx_tab[q].cqidx || m.sqid != ctx_tab[q].qid || m.err)
            fail($sformatf("delete marker of %0d: fields wrong", q));
        end
        marked[q] = 1'b1;
        stat_marks++;
      end else begin
        exp_abort_t a;
        if (exp_aborts.size() == 0) begin
          fail("abort marker without a request");
        end else begin
          a = exp_aborts.pop_front();
          if (m.func != a.func || m.sqid != a.sqid || m.sqe[31:16] != a.cid || m.err != !a.found || m.admin_pool)
            fail($sformatf(
                 "abort marker %0d/%0d/%h err %0d, expected %0d/%0d/%h err %0d",
                 m.func,
                 m.sqid,
                 m.sqe[31:16],
                 m.err,
                 a.func,
                 a.sqid,
                 a.cid,
                 !a.found
                 ));
          if (a.found) begin
            bit tail_ok = 1'b0;
            if (q != a.qidx || m.cqidx != ctx_tab[a.qidx].cqidx)
              fail($sformatf("abort marker for slot %0d, expected %0d", q, a.qidx));
            else if (m.pos != emit_m[q])
              fail($sformatf("abort marker of %0d at %0d, emitted to %0d", q, m.pos, emit_m[q]));
            for (int i = a.lower; i < hist[a.qidx].size(); i++) begin
              if (hist[a.qidx][i].tail == m.tail) tail_ok = 1'b1;
            end
            if (!tail_ok) fail($sformatf("abort marker of %0d: tail %0d never rung", q, m.tail));
          end
        end
        stat_aborts++;
      end
      void'(obs_sqes.pop_front());
    end
  endfunction

  function automatic void process_heads();
    while (obs_heads.size() > 0) begin
      sq_head_t h = obs_heads[0];
      qidx_t q = h.qidx;
      int found = -1;
      for (int i = head_idx[q]; i < heads_seen[q].size(); i++) begin
        if (heads_seen[q][i] == h.head) begin
          found = i;
          break;
        end
      end
      if (found < 0) break;
      head_idx[q]  = found + 1;
      last_head[q] = h.head;
      head_any[q]  = 1'b1;
      void'(obs_heads.pop_front());
    end
  endfunction

  function automatic void expect_abort();
    exp_abort_t a;
    func_t f = ctl.func;
    qid_t sqid = ctl.index;
    a.func  = f;
    a.sqid  = sqid;
    a.cid   = ctl.arg0[15:0];
    a.found = 1'b0;
    a.qidx  = '0;
    a.lower = 0;
    if (sqid == 0) begin
      a.qidx  = admin_qidx(f);
      a.found = 1'b1;
    end else if (int'(sqid) <= int'(func_res[f].qcount) && int'(func_res[f].qbase) + int'(sqid) <= NUM_IOQ) begin
      a.qidx  = qidx_t'(int'(func_res[f].qbase) + int'(sqid) - 1);
      a.found = 1'b1;
    end
    a.found = a.found && exists_m[a.qidx] && !(int'(f) < FUNCS && func_rst[f]);
    if (a.found) begin
      for (int i = 0; i < hist[a.qidx].size(); i++) begin
        if (hist[a.qidx][i].notified) a.lower = i;
      end
    end
    exp_aborts.push_back(a);
  endfunction

  // ---------------------------------------------------------------------
  // stimulus helpers, all called between clock edges
  function automatic func_t func_of(qidx_t q);
    return is_admin_qidx(q) ? func_t'(int'(q) - NUM_IOQ) : func_t'(int'(q) / QPER);
  endfunction

  function automatic qid_t sqid_of(qidx_t q);
    return is_admin_qidx(q) ? '0 : qid_t'(int'(q) % QPER + 1);
  endfunction

  function automatic int free_of(qidx_t q);
    int used = (int'(host_tail[q]) - int'(emit_m[q]) + size_of(q)) % size_of(q);
    return size_of(q) - 1 - used;
  endfunction

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic create(qidx_t q, int entries, haddr_t base = '0);
    if (base == '0) base = 64'h0000_0040_0000_0000 + 64'(q) * 64'h4_0000;
    ctx_tab[q] = '{
        base: base,
        size_m1: qptr_t'(entries - 1),
        cqidx: qidx_t'((int'(q) + 7) % SLOTS),
        qid: sqid_of(q),
        func: func_of(q),
        qclass: CLASS_MEDIUM
    };
    host_tail[q] = '0;
    qb_drv.push_back('{
                     m: '{
                         kind: QB_SQ_CREATE,
                         qidx: q,
                         func: func_of(q),
                         qclass: CLASS_MEDIUM,
                         cqidx: ctx_tab[q].cqidx,
                         size_m1: ctx_tab[q].size_m1
                     },
                     at: cycle});
    while (qb_drv.size() > 0) tick();
  endtask

  task automatic invalidate(qidx_t q);
    qb_drv.push_back('{
                     m: '{
                         kind: QB_SQ_INVALIDATE,
                         qidx: q,
                         func: func_of(q),
                         qclass: CLASS_MEDIUM,
                         cqidx: '0,
                         size_m1: '0
                     },
                     at: cycle});
    while (qb_drv.size() > 0) tick();
  endtask

  // write n SQEs at the host tail and ring the doorbell
  function automatic void post(qidx_t q, int n, longint at = 0);
    for (int i = 0; i < n; i++) begin
      qptr_t  p = host_tail[q];
      longint k = key(q, p);
      haddr_t a = ctx_tab[q].base + 64'(p) * 64;
      sqe_t   v;
      for (int w = 0; w < 16; w++) v[32*w+:32] = $urandom;
      v[31:0] = {p, 4'h5, q, 5'h0};
      content[k] = v;
      posted[k] = 1'b1;
      hmem[longint'(a>>5)] = v[255:0];
      hmem[longint'(a>>5)+1] = v[511:256];
      host_tail[q] = advance(q, p, 1);
    end
    db_drv.push_back('{m: '{qidx: q, tail: host_tail[q]}, at: at});
  endfunction

  function automatic void give(qidx_t q, int count, longint at = 0, int expect_used = -1,
                               int expect_more = -1);
    grant_drv.push_back(
        '{m: '{qidx: q, func: func_of(q), count: fcnt_t'(count), admin_pool: is_admin_qidx(q)},
        at: at, expect_used: expect_used, expect_more: expect_more});
  endfunction

  function automatic void abort(func_t f, qid_t sqid, cid_t cid, longint at = 0);
    ctl_drv.push_back('{m: '{op: CTL_ABORT, func: f, index: sqid, arg0: 64'(cid), arg1: '0},
                      at: at});
  endfunction

  function automatic bit quiet();
    return db_drv.size() == 0 && grant_drv.size() == 0 && qb_drv.size() == 0 && mark_drv.size() == 0 &&
        ctl_drv.size() == 0 && grant_q.size() == 0 && exp_reads.size() == 0 && obs_reads.size() == 0 &&
        host_q.size() == 0 && exp_sqes.size() == 0 && obs_sqes.size() == 0 && obs_heads.size() == 0 &&
        exp_aborts.size() == 0 && db_order.size() == 0;
  endfunction

  task automatic settle();
    longint start = cycle;
    int calm = 0;
    while (calm < 30) begin
      tick();
      calm = quiet() && !head_valid && !sqe_valid ? calm + 1 : 0;
      if (cycle - start > 200000) begin
        fail("traffic did not drain");
        break;
      end
    end
  endtask

  task automatic wait_grants(qidx_t q);
    while (grants_out[q] != 0 || grant_drv.size() != 0) tick();
  endtask

  // ---------------------------------------------------------------------
  // every fetch pointer alignment and wrap, and the read at position 60
  task automatic test_align();
    int sizes[] = '{2, 3, 5, 8, 9, 13, 17, 100, 4096};
    phase = "align";
    $display("[%0d] phase %s", cycle, phase);
    create(5, 128);
    post(5, 68);
    for (int i = 0; i < 7; i++) give(5, 8, 0, 8);
    give(5, 4, 0, 4);
    give(5, 8, 0, 4, 1);  // 60 to 63, never across 512 B or 4 KB
    give(5, 8, 0, 4, 0);
    give(5, 8, 0, 0, 0);
    settle();

    foreach (sizes[s]) begin
      qidx_t  q = qidx_t'(32 + s);
      haddr_t base = (sizes[s] == 4096) ? 64'h0000_0001_FFFF_F000 : '0;
      create(q, sizes[s], base);
      for (int it = 0; it < (sizes[s] == 4096 ? 500 : 150); it++) begin
        int fr = free_of(q);
        if (fr > 0 && $urandom_range(3) != 0) post(q, $urandom_range((fr < 24) ? fr : 24, 1));
        give(q, $urandom_range(8, 1));
        wait_grants(q);
        if ($urandom_range(7) == 0) settle();
      end
      settle();
    end
  endtask

  // unloaded doorbell to notify and grant to read request, against the plan
  task automatic test_latency();
    qidx_t q = 11;
    phase = "latency";
    $display("[%0d] phase %s", cycle, phase);
    ready_pct = 100;
    create(q, 64);
    for (int i = 0; i < 4; i++) begin
      longint start;
      post(q, 3);
      while (!(sq_db_valid && sq_db_ready)) tick();
      start = cycle;
      while (!notify_valid) tick();
      if (cycle - start > 2) fail($sformatf("doorbell to notify took %0d cycles", cycle - start));
      settle();
      give(q, 8);
      while (!(grant_valid && grant_ready)) tick();
      start = cycle;
      while (!rd_valid) tick();
      $display("latency: doorbell to notify within 2, grant to read %0d cycles", cycle - start);
      if (cycle - start > 6) fail($sformatf("grant to read took %0d cycles", cycle - start));
      settle();
    end
  endtask

  // doorbells, grants and arrivals meeting in one cycle
  task automatic test_hazards();
    longint x;
    phase = "hazards";
    $display("[%0d] phase %s", cycle, phase);
    ready_pct = 100;
    create(7, 64);
    create(8, 64);
    create(9, 64);
    create(10, 64);

    // doorbell and grant on one SQ in one cycle: the grant sees the new tail
    post(7, 3);
    give(7, 8, 0, 3, 0);
    settle();
    x = cycle + 3;
    post(7, 5, x);
    give(7, 8, x, 5, 0);
    settle();

    // Stage 0 reads the tail a cycle after the issue, so a grant two cycles
    // before the doorbell sees the old tail, and one a cycle before or after
    // sees the new.
    x = cycle + 3;
    give(7, 8, x, 0, 0);
    post(7, 4, x + 2);
    settle();
    give(7, 8, 0, 4, 0);
    settle();
    x = cycle + 3;
    post(7, 6, x);
    give(7, 8, x + 1, 4, 1);
    settle();
    give(7, 8, 0, 2, 0);
    settle();
    x = cycle + 3;
    give(7, 8, x, 3, 0);
    post(7, 3, x + 1);
    settle();

    // doorbell on one SQ, grant on another and read data of a third together
    post(9, 8);
    settle();
    host_release = cycle + 1000;
    give(9, 8);
    while (host_q.size() == 0) tick();
    post(8, 8);
    settle_grants();
    x = cycle + 4;
    host_release = x;
    post(10, 5, x);
    give(8, 6, x, 6, 1);
    settle();

    // grant after grant on one SQ, back to back and at each forwarding distance
    post(8, 40);
    settle();
    x = cycle + 3;
    give(8, 3, x, 2, 1);
    give(8, 4, x, 4, 1);
    give(8, 5, x, 4, 1);
    settle();
    for (int gap = 1; gap <= 5; gap++) begin
      x = cycle + 3;
      give(8, 3, x);
      give(8, 3, x + gap);
      give(8, 2, x + gap);
      settle();
    end

    // read data and a new grant of the same SQ together
    post(10, 20);
    settle();
    host_release = cycle + 1000;
    give(10, 4);
    while (host_q.size() == 0) tick();
    settle_grants();
    x = cycle + 4;
    host_release = x;
    give(10, 4, x);
    post(10, 2, x);
    settle();
  endtask

  task automatic settle_grants();
    while (grant_q.size() != 0 || grant_drv.size() != 0) tick();
  endtask

  // the delete marker follows every SQE already fetched from its SQ
  task automatic test_delete();
    longint x;
    phase = "delete";
    $display("[%0d] phase %s", cycle, phase);
    ready_pct = 100;
    create(12, 32);
    create(13, 32);
    post(12, 20);
    post(13, 20);
    settle();

    // the marker arrives in the cycle after the read issues, data still out
    host_release = cycle + 1000;
    arm_mark_q = 12;
    arm_mark = 1'b1;
    give(12, 8);
    while (arm_mark || mark_drv.size() != 0) tick();
    tick(20);
    host_release = cycle;
    settle();
    if (!marked[12]) fail("no delete marker for 12");

    // two reads of the SQ and one of another in flight
    invalidate(12);
    create(12, 32);
    post(12, 20);
    settle();
    host_release = cycle + 1000;
    give(12, 5);
    give(13, 8);
    give(12, 8);
    wait_grants(12);
    mark_drv.push_back('{m: 12, at: 0});
    give(13, 8);
    x = cycle + 6;
    host_release = x;
    settle();
    if (!marked[12]) fail("no delete marker for 12");

    // data returning in the same cycle as the marker
    invalidate(12);
    create(12, 32);
    post(12, 9);
    settle();
    host_release = cycle + 1000;
    give(12, 8);
    wait_grants(12);
    x = cycle + 5;
    host_release = x;
    mark_drv.push_back('{m: 12, at: x});
    settle();

    // a marker for an SQ with nothing fetched, then the SQ comes back
    mark_drv.push_back('{m: 13, at: 0});
    settle();
    invalidate(12);
    invalidate(13);
    create(12, 16);
    post(12, 10);
    give(12, 8, 0, 8, 1);
    settle();
  endtask

  // abort markers carry the tail at install and the fetch position
  task automatic test_abort();
    longint x;
    qidx_t  q;
    phase = "abort";
    $display("[%0d] phase %s", cycle, phase);
    ready_pct = 100;
    q = qidx_t'(2 * QPER + 3);
    create(q, 64);
    create(admin_qidx(2), 8);
    post(q, 10);
    give(q, 4, 0, 4, 1);
    settle();
    abort(2, sqid_of(q), 16'h1234);
    settle();

    // reads of the SQ still out when the abort arrives
    host_release = cycle + 1000;
    give(q, 4, 0, 4, 1);
    wait_grants(q);
    abort(2, sqid_of(q), 16'h4321);
    tick(10);
    host_release = cycle;
    settle();

    // admin SQ, an SQID past the range, an SQ that does not exist
    abort(2, 0, 16'h0001);
    abort(2, qid_t'(QPER + 1), 16'h0002);
    abort(2, qid_t'(QPER - 1), 16'h0003);
    abort(2, 16'hffff, 16'h0004);
    settle();

    // other requests are not for this unit and make no marker
    ctl_drv.push_back('{m: '{op: CTL_ARB, func: 2, index: '0, arg0: '0, arg1: '0}, at: 0});
    settle();

    // an abort meeting a doorbell and a grant of its SQ
    for (int d = 0; d < 4; d++) begin
      x = cycle + 3;
      post(q, 3, x);
      abort(2, sqid_of(q), cid_t'(16'h0100 + d), x + d / 2);
      give(q, 8, x + d % 2);
      settle();
    end
  endtask

  // read errors stop the function's fetching until its reset
  task automatic test_error();
    qidx_t q;
    qidx_t other;
    phase = "error";
    $display("[%0d] phase %s", cycle, phase);
    ready_pct = 100;
    q = qidx_t'(3 * QPER + 1);
    other = qidx_t'(4 * QPER + 1);
    create(q, 32);
    create(other, 32);
    post(q, 24);
    post(other, 24);
    settle();

    err_next[3] = 16'h0004;
    give(q, 8, 0, 8, 1);
    settle();
    if (fatal_pulses[3] != 1)
      fail($sformatf("%0d fatal pulses for function 3, expected 1", fatal_pulses[3]));
    if (fatal_qid_last[3] != sqid_of(q))
      fail($sformatf("fatal pulse names SQ %0d, the read was from SQ %0d", fatal_qid_last[3],
                     sqid_of(q)));
    give(q, 8, 0, 0, 1);
    give(other, 8, 0, 8, 1);
    settle();

    // reset of the function clears the stop, and fetches nothing meanwhile
    func_rst[3] = 1'b1;
    func_rst[4] = 1'b1;
    tick(3);
    give(other, 8, 0, 0, 1);
    settle();
    func_rst[3] = 1'b0;
    func_rst[4] = 1'b0;
    tick(2);
    invalidate(q);
    create(q, 32);
    post(q, 12);
    give(q, 8, 0, 8, 1);
    give(other, 8, 0, 8, 1);
    settle();

    // an error on every beat of a read
    err_next[3] = 16'hffff;
    give(q, 4, 0, 4, 0);
    settle();
    if (fatal_pulses[3] != 2)
      fail($sformatf("%0d fatal pulses for function 3, expected 2", fatal_pulses[3]));
    if (fatal_qid_last[3] != sqid_of(q))
      fail($sformatf("fatal pulse names SQ %0d, the read was from SQ %0d", fatal_qid_last[3],
                     sqid_of(q)));
    func_rst[3] = 1'b1;
    tick(4);
    func_rst[3] = 1'b0;
    tick(2);
    invalidate(q);
    invalidate(other);
  endtask

  // reads held at the host port when their function's reset starts are
  // dropped there, and every fetch slot still comes back
  task automatic test_reset_drop();
    qidx_t q;
    int dropped;
    phase = "reset drop";
    $display("[%0d] phase %s", cycle, phase);
    ready_pct = 100;
    q = qidx_t'(5 * QPER + 2);
    create(q, 64);
    post(q, 40);
    settle();
    dropped = stat_dropped;
    ready_pct = 0;
    for (int i = 0; i < 4; i++) give(q, 8, 0, 8, 1);
    while (grant_drv.size() != 0) tick();
    tick(6);
    func_rst[5] = 1'b1;
    tick(2);
    ready_pct = 100;
    // an abort asked for during the reset is refused
    abort(5, sqid_of(q), 16'h0077);
    settle();
    if (stat_dropped - dropped != 4)
      fail($sformatf("%0d reads dropped in reset, expected 4", stat_dropped - dropped));
    if (frees_func[5] != grants_func[5])
      fail($sformatf("function 5 got %0d fetch slots back of %0d", frees_func[5], grants_func[5]));
    if (fatal_pulses[5] != 0) fail("dropped reads raised a fatal error");
    func_rst[5] = 1'b0;
    tick(2);
    invalidate(q);
  endtask

  // random traffic on many SQs with back-pressure everywhere
  qidx_t live[$];

  task automatic make_live(int n);
    live.delete();
    for (int i = 0; i < n; i++) begin
      qidx_t q;
      int entries;
      if (i % 6 == 5) q = admin_qidx(func_t'(8 + i));
      else q = qidx_t'(QPER * (8 + i % 5) + i);
      case ($urandom_range(
          5
      ))
        0: entries = 2;
        1: entries = $urandom_range(8, 3);
        2: entries = $urandom_range(40, 9);
        3: entries = $urandom_range(300, 41);
        4: entries = 4096;
        default: entries = $urandom_range(20, 2);
      endcase
      create(q, entries);
      live.push_back(q);
    end
  endtask

  task automatic test_random(int ops);
    phase = "random";
    $display("[%0d] phase %s", cycle, phase);
    ready_pct = 70;
    host_lat_min = 2;
    host_lat_max = 60;
    host_gap_pct = 20;
    make_live(24);
    for (int op = 0; op < ops; op++) begin
      qidx_t q = live[$urandom_range(live.size()-1)];
      int pick = $urandom_range(99);
      if (pick < 40) begin
        int fr = free_of(q);
        if (fr > 0) post(q, $urandom_range((fr < 16) ? fr : 16, 1), cycle + $urandom_range(3));
      end else if (pick < 85) begin
        if (grants_out[q] < 3)
          give(q, is_admin_qidx(q) ? 1 : $urandom_range(8, 1), cycle + $urandom_range(3));
      end else if (pick < 90) begin
        abort(func_of(q), sqid_of(q), cid_t'($urandom), cycle + $urandom_range(3));
      end else if (pick < 92) begin
        // delete: wait for the SQ's grants, mark, then recreate it
        wait_grants(q);
        mark_drv.push_back('{m: q, at: 0});
        while (mark_drv.size() > 0) tick();
        settle();
        invalidate(q);
        create(q, size_of(q));
      end
      tick($urandom_range(2));
      while (grant_drv.size() > 4 || db_drv.size() > 4 || ctl_drv.size() > 2) tick();
    end
    settle();

    // drain every SQ and check nothing posted was left behind
    foreach (live[i]) begin
      qidx_t q = live[i];
      while (fptr_m[q] != host_tail[q]) begin
        give(q, is_admin_qidx(q) ? 1 : 8);
        wait_grants(q);
      end
    end
    settle();
    foreach (live[i]) begin
      if (emit_m[live[i]] != host_tail[live[i]])
        fail($sformatf(
             "SQ %0d emitted to %0d, posted to %0d", live[i], emit_m[live[i]], host_tail[live[i]]));
    end
  endtask

  task automatic hw_reset(int cycles);
    @(negedge clk);
    rst_n  = 1'b0;
    drv_en = 1'b0;
    tick(cycles);
    // the model starts over: slots invalid, nothing outstanding
    for (int q = 0; q < SLOTS; q++) begin
      exists_m[q] = 1'b0;
      grants_out[q] = 0;
      marked[q] = 1'b0;
      hist[q].delete();
      heads_seen[q].delete();
      head_idx[q] = 0;
      head_any[q] = 1'b0;
      exp_marks[q].delete();
    end
    for (int f = 0; f < FUNCS; f++) begin
      grants_func[f] = 0;
      frees_func[f] = 0;
      fatal_m[f] = 1'b0;
      err_next[f] = '0;
    end
    grant_q.delete();
    db_order.delete();
    exp_reads.delete();
    obs_reads.delete();
    exp_sqes.delete();
    obs_sqes.delete();
    obs_heads.delete();
    exp_aborts.delete();
    db_drv.delete();
    grant_drv.delete();
    qb_drv.delete();
    mark_drv.delete();
    ctl_drv.delete();
    host_q.delete();
    host_beat = 0;
    host_seq = 0;
    read_seq_grant = 0;
    read_err_mask.delete();
    posted.delete();
  endtask

  // reset in mid-traffic, then use every input in the first cycle after it
  task automatic test_reset();
    phase = "reset";
    $display("[%0d] phase %s", cycle, phase);
    ready_pct = 80;
    make_live(6);
    for (int op = 0; op < 60; op++) begin
      qidx_t q = live[$urandom_range(live.size()-1)];
      if (free_of(q) > 0) post(q, 1);
      give(q, 1);
      tick();
    end
    hw_reset(16);

    // queued now, offered in the last reset cycle, taken in the first one after
    ctx_tab[20] = '{
        base: 64'h0000_0050_0000_0000,
        size_m1: 15,
        cqidx: 3,
        qid: 5,
        func: 1,
        qclass: CLASS_LOW
    };
    qb_drv.push_back('{
                     m: '{
                         kind: QB_SQ_CREATE,
                         qidx: 20,
                         func: 1,
                         qclass: CLASS_LOW,
                         cqidx: 3,
                         size_m1: 15
                     },
                     at: 0});
    host_tail[20] = '0;
    post(20, 5);
    give(20, 8);
    ctl_drv.push_back('{m: '{op: CTL_ABORT, func: 1, index: 5, arg0: 64'h77, arg1: '0}, at: 0
                      });
    drv_en = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (sq_db_ready || grant_ready || qb_ready || mark_ready || ctl_ready)
      fail("ready before the edge that samples the end of reset");
    tick(2);
    if (!exists_m[20] || hist[20].size() < 2 || grant_q.size() + grants_func[1] == 0)
      fail("inputs not taken in the first cycle after reset");
    create(21, 8);
    settle();
    while (fptr_m[20] != host_tail[20]) begin
      give(20, 8);
      wait_grants(20);
    end
    settle();
    if (emit_m[20] != host_tail[20]) fail("SQ 20 not fetched after reset");
  endtask

  task automatic final_checks();
    phase = "final";
    $display("[%0d] phase %s", cycle, phase);
    settle();
    if (!quiet()) fail("traffic left over at the end");
    for (int q = 0; q < SLOTS; q++) begin
      if (exp_marks[q].size() != 0) fail($sformatf("delete marker of %0d never seen", q));
      if (heads_seen[q].size() > 0 && (!head_any[q] || last_head[q] != heads_seen[q][$]))
        fail($sformatf("last head of %0d is %0d, expected %0d", q, last_head[q], heads_seen[q][$]));
    end
    for (int f = 0; f < FUNCS; f++) begin
      if (frees_func[f] != grants_func[f])
        fail($sformatf(
             "function %0d: %0d fetch slots freed for %0d grants", f, frees_func[f], grants_func[f]
             ));
    end
    for (int a = 0; a < 8; a++) begin
      if (cov_align[a] == 0) fail($sformatf("no read from fetch pointer alignment %0d", a));
    end
    if (cov_cap_align == 0 || cov_cap_wrap == 0 || cov_cap_tail == 0 || cov_zero == 0)
      fail("a count rule was never the limit");
    if (cov_high_carry == 0) fail("no read past a 4 GB boundary");
  endtask

  initial begin
    for (int f = 0; f < FUNCS; f++) begin
      func_res[f] = '{qbase: 10'(QPER * f), qcount: 11'(QPER), vbase: '0, vcount: '0};
      err_next[f] = '0;
    end
    tick(4);
    hw_reset(16);
    drv_en = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    tick(2);

    test_latency();
    test_align();
    test_hazards();
    test_delete();
    test_abort();
    test_error();
    test_reset_drop();
    test_random(30000);
    test_reset();
    final_checks();

    $display("sqes %0d, reads %0d, delete markers %0d, abort markers %0d", stat_sqes, stat_reads,
             stat_marks, stat_aborts);
    $display("alignment %p, capped by alignment %0d, wrap %0d, tail %0d, empty %0d", cov_align,
             cov_cap_align, cov_cap_wrap, cov_cap_tail, cov_zero);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first ones above", errors);
    $finish;
  end

endmodule
