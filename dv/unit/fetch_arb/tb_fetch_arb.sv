module tb_fetch_arb;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam int SLOTS = NUM_IOQ + FUNCS;
  localparam longint WATCHDOG = 3_000_000;
  localparam int IO_POOL = NUM_TAG - ADMIN_TAGS * FUNCS;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  // A pick made ahead of a delete or reset can still be in the grant queue.
  // Once the queue was seen empty this many cycles after, none is left.
  localparam int RACE_WIN = 6;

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
  logic notify_valid, notify_ready;
  qidx_t notify;
  logic grant_valid, grant_ready;
  grant_t grant;
  logic done_valid, done_ready;
  grant_done_t done;
  logic slot_free_valid = 1'b0;
  func_t slot_free;
  logic qb_valid, qb_ready;
  qbcast_t qb;
  logic idle_valid;
  qidx_t idle;
  logic tag_free_valid = 1'b0;
  tag_free_t tag_free;
  logic adm_pop_valid = 1'b0;
  logic io_pop_valid = 1'b0;
  logic oq_ret_valid = 1'b0;
  logic oq_ret;
  func_cfg_t [FUNCS-1:0] func_cfg;
  logic [FUNCS-1:0] func_rst = '0;
  logic [FUNCS-1:0] func_idle;
  logic ctl_valid, ctl_ready;
  ctl_req_t ctl;
  logic rsp_valid, rsp_ready;
  ctl_rsp_t rsp;

  ocn_fetch_arb #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_sq_notify_valid      (notify_valid),
      .o_sq_notify_ready      (notify_ready),
      .i_sq_notify            (notify),
      .o_grant_valid          (grant_valid),
      .i_grant_ready          (grant_ready),
      .o_grant                (grant),
      .i_grant_done_valid     (done_valid),
      .o_grant_done_ready     (done_ready),
      .i_grant_done           (done),
      .i_fetch_slot_free_valid(slot_free_valid),
      .i_fetch_slot_free      (slot_free),
      .i_qbcast_valid         (qb_valid),
      .o_qbcast_ready         (qb_ready),
      .i_qbcast               (qb),
      .o_sq_idle_valid        (idle_valid),
      .o_sq_idle              (idle),
      .i_tag_free_valid       (tag_free_valid),
      .i_tag_free             (tag_free),
      .i_adm_pop_valid        (adm_pop_valid),
      .i_io_pop_valid         (io_pop_valid),
      .i_oq_ret_valid         (oq_ret_valid),
      .i_oq_ret               (oq_ret),
      .i_func_cfg             (func_cfg),
      .i_func_rst             (func_rst),
      .o_func_idle            (func_idle),
      .o_credit_idle          (),
      .i_ctl_valid            (ctl_valid),
      .o_ctl_ready            (ctl_ready),
      .i_ctl                  (ctl),
      .o_ctl_rsp_valid        (rsp_valid),
      .i_ctl_rsp_ready        (rsp_ready),
      .o_ctl_rsp              (rsp)
  );

  // ---------------------------------------------------------------------
  // reference model of the ready state and the credits
  typedef enum {
    M_IDLE,
    M_QUEUED,
    M_SERVICE,
    M_REARM
  } mstate_e;

  typedef struct {
    int res;
    int cap;
    int quantum;
    int ab;
    int hpw;
    int mpw;
    int lpw;
    int limit;
  } cfg_m_t;

  mstate_e st[SLOTS];
  bit valid_m[SLOTS];
  bit deleting[SLOTS];
  bit idle_due[SLOTS];
  bit idle_seen[SLOTS];
  longint del_at[SLOTS];
  bit del_open[SLOTS];
  bit notified_queued[SLOTS];
  bit maybe_rearm[SLOTS];
  bit phantom[SLOTS];
  func_t func_m[SLOTS];
  qclass_e class_m[SLOTS];
  int depth[SLOTS];
  int grants_out[SLOTS];
  int fetched_q[SLOTS];
  int grants_q[SLOTS];
  longint queued_at[SLOTS];

  cfg_m_t cfg_m[FUNCS];
  int io_used[FUNCS];
  int adm_used[FUNCS];
  int slots_f[FUNCS];
  int slots_total = 0;
  int adm_oq = 0;
  int be_oq = 0;
  longint rst_at[FUNCS];
  bit rst_closed[FUNCS];
  int fetched_f[FUNCS];
  int grants_f[FUNCS];
  int adm_max[FUNCS];
  int io_max[FUNCS];
  int slots_max[FUNCS];
  int slots_total_max = 0;
  int be_oq_max = 0;
  int adm_oq_max = 0;
  qidx_t grant_log[$];
  int idle_quiet[FUNCS];
  int grants_out_f[FUNCS];

  // behaviour of the fetch engine, tag pool and command queues around the dut
  typedef struct {
    longint due;
    grant_done_t m;
  } done_item_t;
  typedef struct {
    longint due;
    func_t  func;
    logic   pool;
  } tag_item_t;
  typedef struct {
    longint due;
    func_t  func;
  } slot_item_t;
  typedef struct {
    longint due;
    logic   admin;
  } oq_item_t;

  done_item_t done_sched[$];
  tag_item_t tag_sched[$];
  slot_item_t slot_sched[$];
  oq_item_t oq_sched[$];

  int done_min = 1;
  int done_max = 6;
  int slot_min = 4;
  int slot_max = 20;
  int tag_min = 10;
  int tag_max = 80;
  int pop_min = 1;
  int pop_max = 10;
  int oq_ret_pct = 10;
  int grant_ready_pct = 100;
  bit hold_done[SLOTS];
  bit hold_slots[FUNCS];
  bit hold_tags[FUNCS];
  int aer_holds[FUNCS];
  bit hold_pops = 1'b0;

  // ---------------------------------------------------------------------
  // drivers: notify, queue broadcast and control requests
  typedef struct {
    qidx_t  m;
    longint at;
  } notify_item_t;
  typedef struct {
    qbcast_t m;
    longint  at;
  } qb_item_t;

  notify_item_t notify_drv[$];
  qb_item_t qb_drv[$];
  ctl_req_t ctl_drv[$];
  ctl_req_t ctl_sent[$];
  ctl_rc_e ctl_expect[$];
  int rsp_count = 0;

  logic rst_n_prev = 1'b1;

  always @(posedge clk) begin
    rst_n_prev <= rst_n;
    if (!rst_n && !rst_n_prev) begin
      if (notify_ready || done_ready || qb_ready || ctl_ready) fail("ready high in reset");
      if (grant_valid || idle_valid || rsp_valid) fail("valid high in reset");
    end
  end

  always @(posedge clk) begin
    if (!drv_en) begin
      notify_valid <= 1'b0;
      qb_valid <= 1'b0;
      ctl_valid <= 1'b0;
      done_valid <= 1'b0;
      grant_ready <= 1'b0;
      rsp_ready <= 1'b0;
      slot_free_valid <= 1'b0;
      tag_free_valid <= 1'b0;
      adm_pop_valid <= 1'b0;
      io_pop_valid <= 1'b0;
      oq_ret_valid <= 1'b0;
    end else begin
      if (rst_n) monitor();

      if (notify_valid && notify_ready) void'(notify_drv.pop_front());
      if (qb_valid && qb_ready) void'(qb_drv.pop_front());
      if (ctl_valid && ctl_ready) void'(ctl_drv.pop_front());
      if (done_valid && done_ready) void'(done_sched.pop_front());
      notify_valid <= notify_drv.size() > 0 && notify_drv[0].at <= cycle;
      if (notify_drv.size() > 0) notify <= notify_drv[0].m;
      qb_valid <= qb_drv.size() > 0 && qb_drv[0].at <= cycle;
      if (qb_drv.size() > 0) qb <= qb_drv[0].m;
      ctl_valid <= ctl_drv.size() > 0;
      if (ctl_drv.size() > 0) ctl <= ctl_drv[0];
      done_valid <= done_sched.size() > 0 && done_sched[0].due <= cycle && !hold_done[done_sched[0].m.qidx];
      if (done_sched.size() > 0) done <= done_sched[0].m;

      grant_ready <= $urandom_range(99) < grant_ready_pct;
      rsp_ready   <= $urandom_range(3) != 0;
      pulses();
    end
  end

  // one pulse per channel per cycle, the earliest due first
  function automatic void pulses();
    int pick;
    pick = -1;
    for (int i = 0; i < slot_sched.size(); i++) begin
      if (slot_sched[i].due <= cycle && !hold_slots[slot_sched[i].func] &&
          (pick < 0 || slot_sched[i].due < slot_sched[pick].due))
        pick = i;
    end
    slot_free_valid <= pick >= 0;
    if (pick >= 0) begin
      slot_free <= slot_sched[pick].func;
      slot_sched.delete(pick);
    end

    pick = -1;
    for (int i = 0; i < tag_sched.size(); i++) begin
      if (tag_sched[i].due <= cycle && !hold_tags[tag_sched[i].func] &&
          (pick < 0 || tag_sched[i].due < tag_sched[pick].due))
        pick = i;
    end
    tag_free_valid <= pick >= 0;
    if (pick >= 0) begin
      tag_free <= '{func: tag_sched[pick].func, admin_pool: tag_sched[pick].pool};
      tag_sched.delete(pick);
    end

    // command queue returns: a pop of each queue and one dropped command
    adm_pop_valid <= 1'b0;
    io_pop_valid  <= 1'b0;
    oq_ret_valid  <= 1'b0;
    if (!hold_pops) begin
      bit adm_done = 1'b0;
      bit io_done = 1'b0;
      bit ret_done = 1'b0;
      for (int i = 0; i < oq_sched.size(); i++) begin
        if (oq_sched[i].due <= cycle) begin
          if (!ret_done && $urandom_range(99) < oq_ret_pct) begin
            ret_done = 1'b1;
            oq_ret_valid <= 1'b1;
            oq_ret <= oq_sched[i].admin;
            oq_sched.delete(i);
            i--;
          end else if (oq_sched[i].admin && !adm_done) begin
            adm_done = 1'b1;
            adm_pop_valid <= 1'b1;
            oq_sched.delete(i);
            i--;
          end else if (!oq_sched[i].admin && !io_done) begin
            io_done = 1'b1;
            io_pop_valid <= 1'b1;
            oq_sched.delete(i);
            i--;
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // monitors and checks
  function automatic int burst_of(func_t f);
    return (cfg_m[f].ab >= 3) ? 8 : (1 << cfg_m[f].ab);
  endfunction

  function automatic bit sq_live(qidx_t q);
    return valid_m[q] && !deleting[q] && !func_rst[func_m[q]];
  endfunction

  // event trace of one SQ, chosen with +dbg=<qidx>
  int dbg_q = -1;
  function automatic void dbg(qidx_t q, string what);
    if (int'(q) == dbg_q)
      $display(
          "  [%0d] %0d %s: state %s depth %0d del %0d valid %0d rst %0d out %0d",
          cycle,
          q,
          what,
          st[q].name(),
          depth[q],
          deleting[q],
          valid_m[q],
          func_rst[func_m[q]],
          grants_out[q]
      );
  endfunction

  function automatic void monitor();
    if (qb_valid && qb_ready) dbg(qb.qidx, $sformatf("qbcast %0d", qb.kind));
    if (notify_valid && notify_ready) dbg(notify, "notify");
    if (done_valid && done_ready) dbg(done.qidx, $sformatf("done more %0d", done.more));
    if (grant_valid && grant_ready) dbg(grant.qidx, "grant");
    if (idle_valid) dbg(idle, "idle");
    for (int f = 0; f < FUNCS; f++) begin
      if (!func_rst[f]) begin
        rst_at[f] = NEVER;
        rst_closed[f] = 1'b0;
      end else if (rst_at[f] == NEVER) begin
        rst_at[f] = cycle;
      end else if (cycle >= rst_at[f] + RACE_WIN && !grant_valid) begin
        rst_closed[f] = 1'b1;
      end
    end
    if (!grant_valid) begin
      for (int q = 0; q < SLOTS; q++) begin
        if (del_open[q] && cycle >= del_at[q] + RACE_WIN) del_open[q] = 1'b0;
      end
    end

    // credit returns seen by the dut in the cycle that just ended
    if (slot_free_valid) begin
      slots_f[slot_free]--;
      slots_total--;
    end
    if (tag_free_valid) begin
      if (tag_free.admin_pool) adm_used[tag_free.func]--;
      else io_used[tag_free.func]--;
    end
    if (adm_pop_valid) adm_oq--;
    if (io_pop_valid) be_oq--;
    if (oq_ret_valid) begin
      if (oq_ret) adm_oq--;
      else be_oq--;
    end

    if (qb_valid && qb_ready) begin
      qidx_t q = qb.qidx;
      case (qb.kind)
        QB_SQ_CREATE: begin
          if (st[q] == M_QUEUED) fail($sformatf("testbench created %0d while queued", q));
          valid_m[q] = 1'b1;
          deleting[q] = 1'b0;
          idle_due[q] = 1'b0;
          idle_seen[q] = 1'b0;
          st[q] = M_IDLE;
          phantom[q] = 1'b0;
          notified_queued[q] = 1'b0;
          func_m[q] = qb.func;
          class_m[q] = qb.qclass;
          depth[q] = 0;
        end
        QB_SQ_DELETE_START: begin
          deleting[q] = 1'b1;
          idle_due[q] = 1'b1;
          idle_seen[q] = 1'b0;
          del_at[q] = cycle;
          del_open[q] = st[q] == M_QUEUED;
          phantom[q] = 1'b0;
          if (st[q] == M_QUEUED) st[q] = M_IDLE;
          else if (st[q] == M_REARM) st[q] = M_SERVICE;
        end
        QB_SQ_INVALIDATE: begin
          valid_m[q] = 1'b0;
          phantom[q] = 1'b0;
          notified_queued[q] = 1'b0;
          deleting[q] = 1'b0;
          st[q] = M_IDLE;
          depth[q] = 0;
        end
        default: ;
      endcase
    end

    // A notify taken while the SQ is queued may still be handled after a pop
    // already under way, which rearms the SQ. Either outcome is allowed.
    if (notify_valid && notify_ready) begin
      qidx_t q = notify;
      if (sq_live(q)) begin
        if (st[q] == M_IDLE) begin
          st[q] = M_QUEUED;
          queued_at[q] = cycle;
          notified_queued[q] = phantom[q];
          phantom[q] = 1'b0;
        end else if (st[q] == M_SERVICE) begin
          st[q] = M_REARM;
        end else if (st[q] == M_QUEUED) begin
          notified_queued[q] = 1'b1;
        end
      end
    end

    // a function whose grants all have their done reads idle soon after
    // Cycles with a queue broadcast offered are not counted, because the list
    // unit takes pops and broadcasts ahead of a grant done, and a run of
    // broadcasts between pops can hold the last done back past the window.
    for (int f = 0; f < FUNCS; f++) begin
      if (grants_out_f[f] != 0) idle_quiet[f] = 0;
      else if (!qb_valid) idle_quiet[f]++;
      if (idle_quiet[f] > 20 && !func_idle[f] && !grant_valid)
        fail($sformatf("function %0d not idle with no grant out", f));
    end
    if (done_valid && done_ready) check_done();
    if (grant_valid && grant_ready) check_grant();

    if (idle_valid) begin
      qidx_t q = idle;
      if (!idle_due[q] || idle_seen[q]) fail($sformatf("sq_idle for %0d not expected", q));
      if (grants_out[q] != 0 || st[q] != M_IDLE)
        fail($sformatf("sq_idle for %0d while in service", q));
      idle_seen[q] = 1'b1;
      idle_due[q]  = 1'b0;
    end

    if (rsp_valid && rsp_ready) begin
      ctl_req_t r;
      ctl_rc_e  e;
      if (ctl_sent.size() == 0) begin
        fail("control response without request");
      end else begin
        r = ctl_sent.pop_front();
        e = ctl_expect.pop_front();
        if (rsp.op != r.op || rsp.func != r.func || rsp.index != r.index || rsp.rc != e || rsp.data != '0)
          fail($sformatf(
               "control response %0d/%0d rc %0d, expected %0d/%0d rc %0d",
               rsp.op,
               rsp.func,
               rsp.rc,
               r.op,
               r.func,
               e
               ));
        else if (e == CR_OK) apply_ctl(r);
      end
      rsp_count++;
    end
    if (ctl_valid && ctl_ready) begin
      ctl_sent.push_back(ctl);
      ctl_expect.push_back(expect_rc(ctl));
    end
  endfunction

  // grants of other I/O SQs of the watched urgent SQ's function, made after
  // its first grant while it still had entries
  int strict_watch = -1;
  bit strict_seen = 1'b0;
  int strict_misses = 0;
  int strict_grants = 0;

  function automatic void check_grant();
    qidx_t q = grant.qidx;
    func_t f = grant.func;
    bit adm = is_admin_qidx(q);
    int c = int'(grant.count);
    int fetched;
    int ovf;
    grant_log.push_back(q);
    if (strict_watch >= 0 && f == func_m[strict_watch] && !adm) begin
      if (int'(q) == strict_watch) begin
        strict_seen = 1'b1;
        strict_grants++;
      end else if (strict_seen && depth[strict_watch] > 0) begin
        strict_misses++;
      end
    end
    if (f != func_m[q] || grant.admin_pool != adm)
      fail($sformatf("grant of %0d: function or pool wrong", q));
    if (adm && c != 1) fail($sformatf("admin grant of %0d SQEs", c));
    if (!adm && (c < 1 || c > burst_of(f)))
      fail($sformatf("grant of %0d SQEs, burst is %0d", c, burst_of(f)));
    if (grants_out[q] != 0) fail($sformatf("second grant of %0d while in service", q));
    if (func_rst[f] && rst_closed[f]) fail($sformatf("grant of %0d in function reset", q));
    if (st[q] != M_QUEUED) begin
      // a pick made just ahead of the delete, or a rearm by a late notify
      if (deleting[q] && st[q] == M_IDLE && !idle_seen[q] && del_open[q]) begin
        idle_due[q] = 1'b1;
      end else if (st[q] == M_IDLE && phantom[q] && (sq_live(
              q
          ) || (func_rst[f] && !rst_closed[f]))) begin
        phantom[q] = 1'b0;
      end else begin
        fail($sformatf("grant of %0d, which is not queued", q));
      end
    end
    st[q] = M_SERVICE;
    grants_out[q]++;
    grants_out_f[f]++;
    maybe_rearm[q] = notified_queued[q];
    notified_queued[q] = 1'b0;

    // credits for the whole grant
    if (adm) begin
      adm_used[f]++;
      adm_oq++;
      if (adm_used[f] > ADMIN_TAGS)
        fail($sformatf("function %0d holds %0d admin tags", f, adm_used[f]));
      if (adm_oq > ADM_CMD_DEPTH) fail("admin command queue overrun");
    end else begin
      io_used[f] += c;
      be_oq += c;
      if (io_used[f] > cfg_m[f].res + cfg_m[f].cap)
        fail(
            $sformatf(
            "function %0d holds %0d I/O tags, limit %0d", f, io_used[f], cfg_m[f].res + cfg_m[f].cap
            ));
      ovf = 0;
      for (int i = 0; i < FUNCS; i++)
      ovf += (io_used[i] > cfg_m[i].res) ? io_used[i] - cfg_m[i].res : 0;
      if (ovf > pool_m()) fail($sformatf("%0d overflow tags in use, pool %0d", ovf, pool_m()));
      if (be_oq > BE_CMD_DEPTH) fail("back-end command queue overrun");
    end
    slots_f[f]++;
    slots_total++;
    if (slots_f[f] > cfg_m[f].limit)
      fail($sformatf("function %0d has %0d fetch reads", f, slots_f[f]));
    if (slots_total > FETCH_RD_SLOTS) fail($sformatf("%0d fetch reads outstanding", slots_total));
    if (adm_used[f] > adm_max[f]) adm_max[f] = adm_used[f];
    if (io_used[f] > io_max[f]) io_max[f] = io_used[f];
    if (slots_f[f] > slots_max[f]) slots_max[f] = slots_f[f];
    if (slots_total > slots_total_max) slots_total_max = slots_total;
    if (be_oq > be_oq_max) be_oq_max = be_oq;
    if (adm_oq > adm_oq_max) adm_oq_max = adm_oq;

    // the fetch engine reads what the SQ holds, up to the grant
    fetched = (depth[q] < c) ? depth[q] : c;
    depth[q] -= fetched;
    fetched_q[q] += fetched;
    grants_q[q]++;
    fetched_f[f] += fetched;
    grants_f[f]++;
    done_sched.push_back('{due: cycle + longint'($urandom_range(done_max, done_min)),
                         m: '{
                             qidx: q,
                             func: f,
                             more: depth[q] > 0,
                             unused: fcnt_t'(c - fetched),
                             admin_pool: adm
                         }
                         });
    slot_sched.push_back('{due: cycle + longint'($urandom_range(slot_max, slot_min)), func: f});
    for (int i = 0; i < fetched; i++) begin
      longint hold = longint'($urandom_range(tag_max, tag_min));
      if (adm && aer_holds[f] > 0) begin
        aer_holds[f]--;
        hold = NEVER - cycle;
      end
      tag_sched.push_back('{due: cycle + hold, func: f, pool: adm});
      oq_sched.push_back('{due: cycle + longint'($urandom_range(pop_max, pop_min)), admin: adm});
    end
  endfunction

  function automatic void check_done();
    qidx_t q = done.qidx;
    func_t f = done.func;
    // the dut may have handled the done before it saw a reset that just rose
    bit rst_race = func_rst[f] && cycle - rst_at[f] <= RACE_WIN;
    bit may_live = valid_m[q] && !deleting[q] && (!func_rst[f] || rst_race);
    if (grants_out[q] == 0) fail($sformatf("testbench sent a grant done for %0d without grant", q));
    grants_out[q]--;
    grants_out_f[f]--;
    if (done.admin_pool) adm_used[f] -= int'(done.unused);
    else io_used[f] -= int'(done.unused);
    if (is_admin_qidx(q)) adm_oq -= int'(done.unused);
    else be_oq -= int'(done.unused);
    case (st[q])
      M_SERVICE: begin
        if (done.more && sq_live(q)) begin
          st[q] = M_QUEUED;
          queued_at[q] = cycle;
        end else begin
          st[q] = M_IDLE;
          phantom[q] = (maybe_rearm[q] || done.more) && may_live;
        end
      end
      M_REARM: begin
        if (sq_live(q)) begin
          st[q] = M_QUEUED;
          queued_at[q] = cycle;
        end else begin
          st[q] = M_IDLE;
          phantom[q] = may_live;
        end
      end
      default: fail($sformatf("grant done of %0d, which is not in service", q));
    endcase
  endfunction

  function automatic int pool_m();
    int sum = 0;
    for (int f = 0; f < FUNCS; f++) sum += cfg_m[f].res;
    return IO_POOL - sum;
  endfunction

  function automatic ctl_rc_e expect_rc(ctl_req_t r);
    int sum;
    case (r.op)
      CTL_TAG_PART: begin
        sum = 0;
        for (int f = 0; f < FUNCS; f++)
        sum += (f == int'(r.func)) ? int'(r.arg0[12:0]) : cfg_m[f].res;
        return (sum <= IO_POOL) ? CR_OK : CR_INVALID;
      end
      CTL_FETCH_WEIGHT: return (r.arg0[15:0] != 0) ? CR_OK : CR_INVALID;
      CTL_ARB: return CR_OK;
      CTL_FETCH_LIMIT: return (r.arg0[5:0] >= 1 && r.arg0[5:0] <= 32) ? CR_OK : CR_INVALID;
      default: return CR_INVALID;
    endcase
  endfunction

  function automatic void apply_ctl(ctl_req_t r);
    func_t f = r.func;
    case (r.op)
      CTL_TAG_PART: begin
        cfg_m[f].res = int'(r.arg0[12:0]);
        cfg_m[f].cap = int'(r.arg0[28:16]);
      end
      CTL_FETCH_WEIGHT: cfg_m[f].quantum = int'(r.arg0[15:0]);
      CTL_ARB: begin
        cfg_m[f].ab  = int'(r.arg0[2:0]);
        cfg_m[f].lpw = int'(r.arg0[15:8]);
        cfg_m[f].mpw = int'(r.arg0[23:16]);
        cfg_m[f].hpw = int'(r.arg0[31:24]);
      end
      CTL_FETCH_LIMIT: cfg_m[f].limit = int'(r.arg0[5:0]);
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // stimulus helpers
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  function automatic qidx_t ioq(func_t f, int i);
    return qidx_t'(16 * int'(f) + i);
  endfunction

  task automatic create(qidx_t q, func_t f, qclass_e c = CLASS_MEDIUM);
    qb_drv.push_back(
        '{m: '{kind: QB_SQ_CREATE, qidx: q, func: f, qclass: c, cqidx: '0, size_m1: 12'd63},
        at: 0});
    while (qb_drv.size() > 0) tick();
  endtask

  task automatic bcast(qb_kind_e k, qidx_t q);
    qb_drv.push_back(
        '{
        m: '{kind: k, qidx: q, func: func_m[q], qclass: class_m[q], cqidx: '0, size_m1: '0},
        at: 0});
    while (qb_drv.size() > 0) tick();
  endtask

  // Delete as the queue context store runs it: start, wait for idle, then
  // invalidate once the marker has passed the parser. The gaps stand for that
  // drain, which is far longer than the notify input buffer.
  task automatic delete_sq(qidx_t q);
    longint start = cycle;
    bcast(QB_SQ_DELETE_START, q);
    while (!idle_seen[q]) begin
      tick();
      if (cycle - start > 20000) begin
        fail($sformatf("no sq_idle for %0d", q));
        break;
      end
    end
    tick(20);
    bcast(QB_SQ_INVALIDATE, q);
    tick(10);
  endtask

  // post entries and ring, as the fetch engine would after storing the tail
  function automatic void ring(qidx_t q, int n, longint at = 0);
    depth[q] += n;
    notify_drv.push_back('{m: q, at: at});
  endfunction

  task automatic send_ctl(ctl_op_e op, func_t f, logic [63:0] arg0);
    ctl_drv.push_back('{op: op, func: f, index: 16'(int'(f) * 3), arg0: arg0, arg1: 64'h5a5a});
    while (ctl_drv.size() > 0 || ctl_sent.size() > 0) tick();
  endtask

  task automatic set_cfg(func_t f, int ams);
    func_cfg[f] = '{enabled: 1'b1, mps: '0, ams: 3'(ams)};
  endtask

  task automatic wait_grants(int n, int limit = 20000);
    int target = grant_log.size() + n;
    longint start = cycle;
    while (grant_log.size() < target) begin
      tick();
      if (cycle - start > limit) begin
        fail($sformatf("only %0d of %0d grants came", grant_log.size() - target + n, n));
        break;
      end
    end
  endtask

  function automatic bit quiet();
    bit q = notify_drv.size() == 0 && qb_drv.size() == 0 && ctl_drv.size() == 0 && done_sched.size() == 0 &&
        ctl_sent.size() == 0 && slot_sched.size() == 0;
    for (int i = 0; i < SLOTS && q; i++) begin
      if (valid_m[i] && !deleting[i] && !func_rst[func_m[i]] && (depth[i] != 0 || st[i] != M_IDLE))
        q = 1'b0;
      if (grants_out[i] != 0) q = 1'b0;
    end
    return q;
  endfunction

  // every live SQ with entries gets them all fetched
  task automatic drain(int limit = 100000);
    longint start = cycle;
    while (!quiet() || grant_valid) begin
      tick();
      if (cycle - start > limit) begin
        for (int i = 0; i < SLOTS; i++) begin
          if (valid_m[i] && !deleting[i] && !func_rst[func_m[i]] && (depth[i] != 0 || st[i] != M_IDLE))
            $display(
                "  SQ %0d function %0d: depth %0d, state %s", i, func_m[i], depth[i], st[i].name()
            );
        end
        fail("SQs left with entries that were never fetched");
        break;
      end
    end
  endtask

  task automatic release_all();
    for (int f = 0; f < FUNCS; f++) begin
      hold_slots[f] = 1'b0;
      hold_tags[f]  = 1'b0;
      aer_holds[f]  = 0;
    end
    for (int q = 0; q < SLOTS; q++) hold_done[q] = 1'b0;
    for (int i = 0; i < tag_sched.size(); i++) begin
      if (tag_sched[i].due > cycle + 1000) tag_sched[i].due = cycle + longint'($urandom_range(50));
    end
    hold_pops = 1'b0;
  endtask

  // grants that came after a mark, for order checks
  function automatic qidx_t log_at(int i);
    return grant_log[i];
  endfunction

  // ---------------------------------------------------------------------
  // delete and re-create at the head, middle and tail of a list and in
  // service, then ring the neighbours: every SQ must still be fetched
  task automatic test_relink();
    func_t f = 5;
    qidx_t blocker = ioq(f, 0);
    qidx_t a = ioq(f, 1);
    qidx_t b = ioq(f, 2);
    qidx_t c = ioq(f, 3);
    qidx_t sqs[3];
    phase = "relink";
    set_cfg(f, 1);
    send_ctl(CTL_FETCH_LIMIT, f, 64'd1);
    create(blocker, f);
    create(a, f);
    create(b, f);
    create(c, f);
    sqs = '{a, b, c};
    for (int victim = 0; victim < 3; victim++) begin
      int mark;
      qidx_t v = sqs[victim];
      qidx_t order[3];
      int k = 0;

      // the blocker holds the one fetch slot while the list fills
      hold_slots[f] = 1'b1;
      ring(blocker, 1);
      wait_grants(1);
      ring(a, 2);
      ring(b, 2);
      ring(c, 2);
      tick(30);
      delete_sq(v);
      create(v, f);
      ring(v, 2);
      foreach (sqs[i]) if (sqs[i] != v) ring(sqs[i], 1);
      tick(20);
      mark = grant_log.size();
      hold_slots[f] = 1'b0;
      wait_grants(3);
      foreach (sqs[i]) if (sqs[i] != v) order[k++] = sqs[i];
      order[2] = v;
      for (int i = 0; i < 3; i++) begin
        if (log_at(mark + i) != order[i])
          fail($sformatf(
               "after re-creating %0d at place %0d, grant %0d went to %0d, expected %0d",
               v,
               victim,
               i,
               log_at(
                   mark + i
               ),
               order[i]
               ));
      end
      drain();
    end

    // delete while in service: idle only after the grant is done
    hold_done[b] = 1'b1;
    ring(b, 4);
    while (grants_out[b] == 0) tick();
    ring(a, 1);
    ring(c, 1);
    bcast(QB_SQ_DELETE_START, b);
    ring(b, 1);
    tick(50);
    if (idle_seen[b]) fail("sq_idle for an SQ still in service");
    hold_done[b] = 1'b0;
    while (!idle_seen[b]) tick();
    bcast(QB_SQ_INVALIDATE, b);
    tick(30);
    if (grants_out[b] != 0 || st[b] != M_IDLE) fail("deleted SQ requeued after its grant");
    create(b, f);
    ring(b, 3);
    ring(a, 2);
    ring(c, 2);
    drain();
    if (depth[b] != 0) fail("re-created SQ never fetched");
    send_ctl(CTL_FETCH_LIMIT, f, 64'd6);
  endtask

  // Notifies that meet a reset or a delete. A notify taken just after the
  // reset flag rises leaves the SQ idle, so nothing is granted for it once
  // the reset ends. A notify still in flight when the delete starts is
  // ignored, so it cannot link the re-created SQ, and the neighbours are all
  // fetched.
  task automatic test_notify_races();
    func_t f = 9;
    qidx_t a = ioq(f, 1);
    qidx_t b = ioq(f, 2);
    qidx_t c = ioq(f, 3);
    int granted;
    phase = "notify races";
    set_cfg(f, 0);
    create(a, f);
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      func_rst[f] = 1'b1;
      notify_drv.push_back('{m: a, at: cycle + longint'(i % 3)});
      tick(40);
      granted = grants_q[a];
      func_rst[f] = 1'b0;
      tick(200);
      if (grants_q[a] != granted) fail("SQ granted after a notify taken in its reset");
    end
    bcast(QB_SQ_INVALIDATE, a);

    create(a, f);
    create(b, f);
    create(c, f);
    for (int i = 0; i < 8; i++) begin
      ring(a, 2, cycle + longint'(i % 2));
      qb_drv.push_back('{
          m: '{kind: QB_SQ_DELETE_START, qidx: a, func: f, qclass: CLASS_MEDIUM, cqidx: '0,
               size_m1: '0},
          at: cycle + longint'(i % 3)});
      while (!idle_seen[a]) tick();
      tick(20);
      bcast(QB_SQ_INVALIDATE, a);
      tick(5);
      create(a, f);
      ring(b, 3);
      ring(c, 3);
      drain();
      if (depth[b] != 0 || depth[c] != 0) fail("neighbours of a deleted SQ not fetched");
      ring(a, 1);
      drain();
    end
  endtask

  // An append followed within three cycles by the delete of the new tail, or
  // of the SQ before it, so that the unlink reads link words whose writes are
  // still on their way into the link RAMs. A first pass leaves other values
  // in those words, so a stale read cannot pass for the right one.
  task automatic test_link_hazards();
    func_t f = 11;
    qidx_t blocker = ioq(f, 0);
    qidx_t a = ioq(f, 1);
    qidx_t b = ioq(f, 2);
    qidx_t c = ioq(f, 3);
    phase = "link hazards";
    set_cfg(f, 0);
    send_ctl(CTL_FETCH_LIMIT, f, 64'd1);
    create(blocker, f);
    create(a, f);
    create(b, f);
    create(c, f);
    for (int i = 0; i < 8; i++) begin
      bit tail = i < 4;
      qidx_t victim = tail ? c : b;
      longint at;

      // stale links: c behind a, or b ahead of a
      hold_slots[f] = 1'b1;
      ring(blocker, 1);
      wait_grants(1);
      if (tail) begin
        ring(a, 1);
        ring(c, 1);
      end else begin
        ring(b, 1);
        ring(a, 1);
      end
      tick(20);
      hold_slots[f] = 1'b0;
      drain();

      // c appended behind b, or behind a and b, then the delete
      hold_slots[f] = 1'b1;
      ring(blocker, 1);
      wait_grants(1);
      if (!tail) ring(a, 1);
      ring(b, 1);
      tick(20);
      at = cycle + 2;
      ring(c, 1, at);
      qb_drv.push_back('{
          m: '{kind: QB_SQ_DELETE_START, qidx: victim, func: f, qclass: CLASS_MEDIUM, cqidx: '0,
               size_m1: '0},
          at: at + longint'(i % 4)});
      while (!idle_seen[victim]) tick();

      // a is appended to the list the unlink left behind
      ring(a, 1);
      tick(20);
      bcast(QB_SQ_INVALIDATE, victim);
      tick(5);
      create(victim, f);
      hold_slots[f] = 1'b0;
      drain();
      if (depth[a] != 0 || depth[b] != 0 && victim != b || depth[c] != 0 && victim != c)
        fail($sformatf("neighbours of %0d deleted behind an append not fetched", victim));
      ring(victim, 1);
      drain();
      if (depth[victim] != 0) fail($sformatf("%0d not fetched after it was made again", victim));
    end
    send_ctl(CTL_FETCH_LIMIT, f, 64'd6);
  endtask

  // unloaded, a notify is granted within the 8 cycles the plan allows
  task automatic test_latency();
    func_t f = 8;
    qidx_t q = ioq(f, 2);
    phase = "latency";
    create(q, f);
    drain();
    for (int i = 0; i < 4; i++) begin
      longint start;
      longint lat;
      ring(q, 1);
      while (!(notify_valid && notify_ready)) tick();
      start = cycle;
      while (!grant_valid) tick();
      lat = cycle - start;
      $display("latency: notify to grant %0d cycles", lat);
      if (lat > 8) fail($sformatf("notify to grant took %0d cycles", lat));
      drain();
    end
  endtask

  // a doorbell racing the grant done must rearm the SQ
  task automatic test_rearm();
    func_t f = 6;
    qidx_t q = ioq(f, 1);
    phase = "rearm";
    set_cfg(f, 0);
    create(q, f);
    for (int i = 0; i < 20; i++) begin
      hold_done[q] = 1'b1;
      ring(q, 1);
      wait_grants(1);
      // the fetch engine read the old tail, so the done says nothing is left
      ring(q, 2, cycle + longint'(i % 4));
      tick(i % 7);
      hold_done[q] = 1'b0;
      drain();
      if (depth[q] != 0) fail("rearmed SQ not fetched again");
    end
    // doorbell after the done: queued again from idle
    for (int i = 0; i < 10; i++) begin
      ring(q, 1);
      wait_grants(1);
      while (grants_out[q] != 0) tick();
      ring(q, 1, cycle + longint'(i % 3));
      drain();
    end
  endtask

  // admin first, then urgent, then the weighted classes
  task automatic test_priority();
    func_t f = 7;
    qidx_t blocker = ioq(f, 0);
    qidx_t adm = admin_qidx(f);
    qidx_t urg = ioq(f, 1);
    qidx_t hi = ioq(f, 2);
    qidx_t lo = ioq(f, 3);
    int mark;
    phase = "priority";
    set_cfg(f, 1);
    send_ctl(CTL_FETCH_LIMIT, f, 64'd1);
    create(blocker, f, CLASS_LOW);
    create(adm, f);
    create(urg, f, CLASS_URGENT);
    create(hi, f, CLASS_HIGH);
    create(lo, f, CLASS_LOW);
    for (int round = 0; round < 4; round++) begin
      hold_slots[f] = 1'b1;
      ring(blocker, 1);
      wait_grants(1);
      ring(lo, 1);
      ring(hi, 1);
      ring(urg, 1);
      ring(adm, 1);
      tick(30);
      mark = grant_log.size();
      hold_slots[f] = 1'b0;
      wait_grants(4);
      if (log_at(mark) != adm) fail("admin SQ not served first");
      if (log_at(mark + 1) != urg) fail("urgent SQ not served after the admin SQ");
      drain();
    end

    // round robin serves the admin SQ first too, then the I/O SQs in turn
    set_cfg(f, 0);
    bcast(QB_SQ_INVALIDATE, urg);
    bcast(QB_SQ_INVALIDATE, hi);
    bcast(QB_SQ_INVALIDATE, lo);
    create(urg, f, CLASS_URGENT);
    create(hi, f, CLASS_HIGH);
    create(lo, f, CLASS_LOW);
    hold_slots[f] = 1'b1;
    ring(blocker, 1);
    wait_grants(1);
    ring(lo, 1);
    ring(hi, 1);
    ring(urg, 1);
    ring(adm, 1);
    tick(30);
    mark = grant_log.size();
    hold_slots[f] = 1'b0;
    wait_grants(4);
    if (log_at(
            mark
        ) != adm || log_at(
            mark + 1
        ) != lo || log_at(
            mark + 2
        ) != hi || log_at(
            mark + 3
        ) != urg)
      fail(
          "round robin did not serve admin first and then the I/O SQs in the order they became ready");
    drain();
    send_ctl(CTL_FETCH_LIMIT, f, 64'd6);
  endtask

  // An urgent SQ rung while the weighted classes are backlogged gets every
  // grant of its function from its first one until it has nothing left, also
  // with a fetch weight above the burst.
  task automatic test_urgent();
    func_t f = 28;
    qclass_e classes[3] = '{CLASS_HIGH, CLASS_MEDIUM, CLASS_LOW};
    qidx_t urg = ioq(f, 0);
    longint start;
    phase = "urgent";
    set_cfg(f, 1);
    send_ctl(CTL_ARB, f, 64'({8'd15, 8'd7, 8'd3, 8'd1}));
    send_ctl(CTL_FETCH_WEIGHT, f, 64'd8);
    send_ctl(CTL_FETCH_LIMIT, f, 64'd32);
    create(urg, f, CLASS_URGENT);
    for (int c = 0; c < 3; c++) begin
      for (int s = 0; s < 2; s++) begin
        create(ioq(f, 1 + 2 * c + s), f, classes[c]);
        ring(ioq(f, 1 + 2 * c + s), 200);
      end
    end
    wait_grants(20);
    strict_watch = int'(urg);
    strict_seen = 1'b0;
    strict_misses = 0;
    strict_grants = 0;
    ring(urg, 600);
    start = cycle;
    while (depth[urg] > 0 && cycle - start < 50000) tick();
    $display("urgent: %0d grants fetched its 600 SQEs in %0d cycles, %0d other grants meanwhile",
             strict_grants, cycle - start, strict_misses);
    if (depth[urg] > 0) fail($sformatf("urgent SQ still holds %0d entries", depth[urg]));
    if (strict_misses != 0)
      fail($sformatf(
           "%0d grants of weighted classes while the urgent SQ had entries", strict_misses));
    strict_watch = -1;
    drain();
    send_ctl(CTL_FETCH_LIMIT, f, 64'd6);
  endtask

  // deficit round robin across functions, in fetched commands, by quantum
  task automatic test_drr(int ab, int unit, int grants);
    func_t fs[4] = '{10, 11, 12, 13};
    int base[4];
    int total = 0;
    int sum_w = 0;
    phase = "drr";
    slot_min = 2;
    slot_max = 8;
    foreach (fs[i]) begin
      set_cfg(fs[i], 0);
      send_ctl(CTL_FETCH_WEIGHT, fs[i], 64'(unit * (i + 1)));
      send_ctl(CTL_ARB, fs[i], 64'(ab));
      sum_w += i + 1;
      for (int s = 0; s < 8; s++) begin
        if (!valid_m[ioq(fs[i], s)]) create(ioq(fs[i], s), fs[i]);
        ring(ioq(fs[i], s), 100000);
      end
    end
    wait_grants(200);
    foreach (fs[i]) base[i] = fetched_f[fs[i]];
    wait_grants(grants, 400000);
    foreach (fs[i]) total += fetched_f[fs[i]] - base[i];
    foreach (fs[i]) begin
      real share = real'(fetched_f[fs[i]] - base[i]) / real'(total);
      real want = real'(i + 1) / real'(sum_w);
      $display("drr: function %0d weight %0d share %0.4f, expected %0.4f", fs[i], unit * (i + 1),
               share, want);
      if (share < want - 0.01 || share > want + 0.01)
        fail($sformatf(
             "function %0d got %0.4f of the commands, weight gives %0.4f", fs[i], share, want));
    end
    foreach (fs[i]) for (int s = 0; s < 8; s++) depth[ioq(fs[i], s)] = 0;
    drain();
    slot_min = 4;
    slot_max = 20;
  endtask

  // Weighted round robin classes within one function, counted in SQEs
  // fetched. The SQs of a class in short hold one to three entries, topped up
  // as they run low, so its grants come back with SQEs unused while the other
  // classes fetch whole bursts.
  bit wrr_topup = 1'b0;
  qidx_t wrr_short_sqs[$];

  always @(negedge clk) begin
    if (wrr_topup) begin
      foreach (wrr_short_sqs[i]) begin
        if (depth[wrr_short_sqs[i]] < 2 && $urandom_range(3) == 0)
          ring(wrr_short_sqs[i], $urandom_range(3, 1));
      end
    end
  end

  task automatic test_wrr(int fetches, int ab, bit [2:0] short, int hpw, int mpw, int lpw);
    localparam int PER_CLASS = 5;
    func_t f = 14;
    qclass_e classes[3] = '{CLASS_HIGH, CLASS_MEDIUM, CLASS_LOW};
    int weights[3] = '{hpw + 1, mpw + 1, lpw + 1};
    int per[3];
    int base[3];
    int total = 0;
    phase = $sformatf("wrr burst code %0d short %3b", ab, short);
    slot_min = 2;
    slot_max = 8;
    set_cfg(f, 1);
    send_ctl(CTL_ARB, f, 64'({8'(hpw), 8'(mpw), 8'(lpw), 8'(ab)}));
    wrr_short_sqs.delete();
    for (int c = 0; c < 3; c++) begin
      for (int s = 0; s < PER_CLASS; s++) begin
        qidx_t q = ioq(f, 1 + PER_CLASS * c + s);
        if (!valid_m[q]) create(q, f, classes[c]);
        if (short[c]) wrr_short_sqs.push_back(q);
        else ring(q, 100000);
      end
    end
    wrr_topup = 1'b1;
    wait_grants(100);
    for (int c = 0; c < 3; c++) begin
      base[c] = 0;
      for (int s = 0; s < PER_CLASS; s++) base[c] += fetched_q[ioq(f, 1+PER_CLASS*c+s)];
    end
    while (total < fetches) begin
      wait_grants(50, 400000);
      total = 0;
      for (int c = 0; c < 3; c++) begin
        per[c] = -base[c];
        for (int s = 0; s < PER_CLASS; s++) per[c] += fetched_q[ioq(f, 1+PER_CLASS*c+s)];
        total += per[c];
      end
    end
    for (int c = 0; c < 3; c++) begin
      real share = real'(per[c]) / real'(total);
      real want = real'(weights[c]) / real'(weights[0] + weights[1] + weights[2]);
      $display("wrr: burst code %0d short %3b class %s share %0.4f of %0d SQEs, expected %0.4f",
               ab, short, classes[c].name(), share, total, want);
      if (share < want * 0.98 || share > want * 1.02)
        fail($sformatf("class %s got %0.4f, weights give %0.4f", classes[c].name(), share, want));
    end
    wrr_topup = 1'b0;
    for (int c = 0; c < 3; c++) for (int s = 0; s < PER_CLASS; s++) depth[ioq(f, 1+PER_CLASS*c+s)] = 0;
    drain();
    slot_min = 4;
    slot_max = 20;
  endtask

  // credits: I/O tags run out, admin-only tags keep admin going
  task automatic test_credits();
    func_t f = 16;
    qidx_t adm = admin_qidx(f);
    int g;
    phase = "credits";
    set_cfg(f, 0);
    send_ctl(CTL_TAG_PART, f, 64'({3'b0, 13'd0, 3'b0, 13'd8}));
    send_ctl(CTL_ARB, f, 64'd2);
    create(adm, f);
    for (int s = 0; s < 4; s++) begin
      create(ioq(f, s), f);
      ring(ioq(f, s), 50);
    end
    hold_tags[f] = 1'b1;
    tick(400);
    if (io_used[f] != 8)
      fail($sformatf("I/O tags in use %0d, expected all 8 of the partition", io_used[f]));

    // I/O keeps its tags; four admin commands are held like asynchronous
    // event requests, which leaves two admin tags to share
    for (int i = 0; i < tag_sched.size(); i++) begin
      if (tag_sched[i].func == f && !tag_sched[i].pool) tag_sched[i].due = NEVER;
    end
    hold_tags[f] = 1'b0;
    aer_holds[f] = 4;
    ring(adm, 20);
    begin
      longint start = cycle;
      while (depth[adm] != 0 && cycle - start < 20000) tick();
    end
    if (depth[adm] != 0) fail("admin SQ starved with four admin tags held");
    if (adm_max[f] > ADMIN_TAGS) fail("more admin commands than admin tags");
    if (io_used[f] != 8) fail("I/O grants went past the partition");

    // every admin tag held: admin waits, and continues once one is freed
    hold_tags[f] = 1'b1;
    ring(adm, 5);
    tick(300);
    if (adm_used[f] != ADMIN_TAGS)
      fail($sformatf("%0d admin tags in use, expected all 6", adm_used[f]));
    g = grants_q[adm];
    tick(300);
    if (grants_q[adm] != g) fail("admin grant without an admin tag");
    release_all();
    drain();
    foreach (depth[i]) if (func_m[i] == f && valid_m[i]) depth[i] = 0;
    drain();
    send_ctl(CTL_TAG_PART, f, 64'({3'b0, 13'd3712, 3'b0, 13'd0}));
  endtask

  // fetch limit per function and the 32 reads of all functions
  task automatic test_limits();
    phase = "limits";
    send_ctl(CTL_FETCH_LIMIT, 17, 64'd2);
    for (int f = 17; f < 25; f++) begin
      set_cfg(func_t'(f), 0);
      hold_slots[f] = 1'b1;
      for (int s = 0; s < 3; s++) begin
        create(ioq(func_t'(f), s), func_t'(f));
        ring(ioq(func_t'(f), s), 30);
      end
    end
    tick(600);
    if (slots_f[17] != 2)
      fail($sformatf("function 17 has %0d reads out, its limit is 2", slots_f[17]));
    if (slots_total != FETCH_RD_SLOTS)
      fail($sformatf("%0d reads out with every function waiting", slots_total));

    // command queue space: hold the pops and fill the back-end queue
    hold_pops = 1'b1;
    release_all();
    hold_pops = 1'b1;
    tick(600);
    if (be_oq != BE_CMD_DEPTH) fail($sformatf("back-end queue holds %0d with pops held", be_oq));
    hold_pops = 1'b0;
    drain();
    send_ctl(CTL_FETCH_LIMIT, 17, 64'd6);
  endtask

  // a function in reset is skipped and the others go on
  task automatic test_func_reset();
    func_t f = 26;
    func_t other = 27;
    int earlier;
    phase = "func reset";
    set_cfg(f, 1);
    set_cfg(other, 1);
    create(admin_qidx(f), f);
    for (int s = 0; s < 3; s++) begin
      create(ioq(f, s), f, qclass_e'(s));
      create(ioq(other, s), other, qclass_e'(s));
      ring(ioq(f, s), 5000);
      ring(ioq(other, s), 5000);
    end
    ring(admin_qidx(f), 50);
    tick(200);
    func_rst[f] = 1'b1;
    while (!rst_closed[f]) tick();
    earlier = grants_f[other];
    tick(400);
    if (grants_f[other] == earlier) fail("other function stopped during a reset");

    // the drain ends with every SQ of the function removed
    while (grants_out[admin_qidx(
        f
    )] != 0 || grants_out[ioq(
        f, 0
    )] != 0 || grants_out[ioq(
        f, 1
    )] != 0 || grants_out[ioq(
        f, 2
    )] != 0)
      tick();
    tick(20);
    bcast(QB_SQ_INVALIDATE, admin_qidx(f));
    for (int s = 0; s < 3; s++) bcast(QB_SQ_INVALIDATE, ioq(f, s));
    func_rst[f] = 1'b0;
    tick(5);
    create(admin_qidx(f), f);
    create(ioq(f, 0), f, CLASS_HIGH);
    ring(admin_qidx(f), 3);
    ring(ioq(f, 0), 30);
    for (int s = 0; s < 3; s++) depth[ioq(other, s)] = 0;
    drain();
  endtask

  // control requests and their answers
  task automatic test_ctl();
    phase = "control";
    send_ctl(CTL_TAG_PART, 30, 64'({3'b0, 13'd3000, 3'b0, 13'd100}));
    send_ctl(CTL_TAG_PART, 31, 64'({3'b0, 13'd0, 3'b0, 13'd3700}));
    send_ctl(CTL_TAG_PART, 31, 64'({3'b0, 13'd0, 3'b0, 13'd3613}));
    send_ctl(CTL_TAG_PART, 31, 64'({3'b0, 13'd0, 3'b0, 13'd3612}));
    send_ctl(CTL_TAG_PART, 30, 64'({3'b0, 13'd3712, 3'b0, 13'd0}));
    send_ctl(CTL_TAG_PART, 31, 64'({3'b0, 13'd3712, 3'b0, 13'd0}));
    send_ctl(CTL_FETCH_WEIGHT, 30, 64'd0);
    send_ctl(CTL_FETCH_WEIGHT, 30, 64'd1);
    send_ctl(CTL_FETCH_LIMIT, 30, 64'd0);
    send_ctl(CTL_FETCH_LIMIT, 30, 64'd33);
    send_ctl(CTL_FETCH_LIMIT, 30, 64'd32);
    send_ctl(CTL_FETCH_LIMIT, 30, 64'd6);
    send_ctl(CTL_ARB, 30, 64'h0);
    send_ctl(CTL_NS_FORMAT, 30, 64'h0);
    send_ctl(CTL_DMA_WEIGHT, 30, 64'd4096);
    // back to back, with the response stalled at random
    for (int i = 0; i < 20; i++)
      ctl_drv.push_back('{op: CTL_FETCH_WEIGHT, func: func_t'(i), index: 16'(i),
                        arg0: 64'(i % 3), arg1: '0});
    while (ctl_drv.size() > 0 || ctl_sent.size() > 0) tick();
    for (int f = 0; f < 20; f++) send_ctl(CTL_FETCH_WEIGHT, func_t'(f), 64'd1);
  endtask

  // random traffic with deletes, resets and back-pressure everywhere
  qidx_t live[$];

  task automatic test_random(int ops);
    phase = "random";
    grant_ready_pct = 70;
    done_max = 12;
    slot_max = 60;
    live.delete();
    for (int f = 32; f < 48; f++) begin
      int ams = $urandom_range(1);
      set_cfg(func_t'(f), ams);
      send_ctl(
          CTL_ARB, func_t'(f), 64'({
          8'($urandom_range(4)), 8'($urandom_range(4)), 8'($urandom_range(4)), 8'($urandom_range(3))
          }));
      send_ctl(CTL_FETCH_WEIGHT, func_t'(f), 64'($urandom_range(16, 1)));
      send_ctl(CTL_FETCH_LIMIT, func_t'(f), 64'($urandom_range(6, 1)));
      send_ctl(CTL_TAG_PART, func_t'(f), 64'({
               3'b0, 13'($urandom_range(60, 8)), 3'b0, 13'($urandom_range(40))}));
      create(admin_qidx(func_t'(f)), func_t'(f));
      live.push_back(admin_qidx(func_t'(f)));
      for (int s = 0; s < 6; s++) begin
        create(ioq(func_t'(f), s), func_t'(f), qclass_e'($urandom_range(3)));
        live.push_back(ioq(func_t'(f), s));
      end
    end
    for (int op = 0; op < ops; op++) begin
      qidx_t q = live[$urandom_range(live.size()-1)];
      int pick = $urandom_range(999);
      if (pick < 800) begin
        if (valid_m[q] && !deleting[q] && !func_rst[func_m[q]])
          ring(q, $urandom_range(12, 1), cycle + $urandom_range(2));
      end else if (pick < 820) begin
        if (valid_m[q] && !deleting[q] && !func_rst[func_m[q]]) begin
          delete_sq(q);
          create(q, func_m[q], class_m[q]);
        end
      end else if (pick < 822) begin
        random_func_reset(func_m[q]);
      end else if (pick < 900) begin
        hold_done[q] = 1'b1;
        tick($urandom_range(20));
        hold_done[q] = 1'b0;
      end
      tick($urandom_range(3));
      while (notify_drv.size() > 8) tick();
    end
    release_all();
    drain(400000);
    grant_ready_pct = 100;
    done_max = 6;
    slot_max = 20;
  endtask

  task automatic random_func_reset(func_t f);
    func_rst[f] = 1'b1;
    tick(RACE_WIN + $urandom_range(20));
    while (!rst_closed[f]) tick();
    for (int i = 0; i < live.size(); i++) begin
      qidx_t q = live[i];
      if (func_m[q] == f) begin
        while (grants_out[q] != 0) tick();
      end
    end
    // the reset manager walks the queues only once the arbiter reports the
    // function idle, because a grant done taken here may wait behind pops
    while (!func_idle[f]) tick();
    tick(10);
    for (int i = 0; i < live.size(); i++) begin
      if (func_m[live[i]] == f) bcast(QB_SQ_INVALIDATE, live[i]);
    end
    func_rst[f] = 1'b0;
    tick(20);
    for (int i = 0; i < live.size(); i++) begin
      if (func_m[live[i]] == f) create(live[i], f, class_m[live[i]]);
    end
  endtask

  // ---------------------------------------------------------------------
  task automatic model_reset();
    for (int q = 0; q < SLOTS; q++) begin
      st[q] = M_IDLE;
      valid_m[q] = 1'b0;
      deleting[q] = 1'b0;
      idle_due[q] = 1'b0;
      idle_seen[q] = 1'b0;
      del_open[q] = 1'b0;
      notified_queued[q] = 1'b0;
      maybe_rearm[q] = 1'b0;
      phantom[q] = 1'b0;
      depth[q] = 0;
      grants_out[q] = 0;
      hold_done[q] = 1'b0;
      func_m[q] = is_admin_qidx(qidx_t'(q)) ? func_t'(q - NUM_IOQ) : func_t'(q / 16);
    end
    for (int f = 0; f < FUNCS; f++) begin
      cfg_m[f] = '{
          res: 0,
          cap: IO_POOL,
          quantum: 1,
          ab: 0,
          hpw: 0,
          mpw: 0,
          lpw: 0,
          limit: DEF_FETCH_LIMIT
      };
      io_used[f] = 0;
      adm_used[f] = 0;
      grants_out_f[f] = 0;
      idle_quiet[f] = 0;
      slots_f[f] = 0;
      rst_at[f] = NEVER;
      rst_closed[f] = 1'b0;
      hold_slots[f] = 1'b0;
      hold_tags[f] = 1'b0;
      aer_holds[f] = 0;
    end
    slots_total = 0;
    adm_oq = 0;
    be_oq = 0;
    done_sched.delete();
    tag_sched.delete();
    slot_sched.delete();
    oq_sched.delete();
    notify_drv.delete();
    qb_drv.delete();
    ctl_drv.delete();
    ctl_sent.delete();
    ctl_expect.delete();
    hold_pops = 1'b0;
  endtask

  task automatic hw_reset();
    @(negedge clk);
    rst_n  = 1'b0;
    drv_en = 1'b0;
    tick(16);
    model_reset();
  endtask

  // reset in mid-traffic, then every input in the first cycle after it
  task automatic test_reset();
    phase = "hw reset";
    grant_ready_pct = 80;
    for (int s = 0; s < 4; s++) begin
      create(ioq(50, s), 50);
      ring(ioq(50, s), 200);
    end
    tick(300);
    hw_reset();
    qb_drv.push_back('{
                     m: '{
                         kind: QB_SQ_CREATE,
                         qidx: ioq(51, 0),
                         func: 51,
                         qclass: CLASS_HIGH,
                         cqidx: '0,
                         size_m1: '0
                     },
                     at: 0});
    ring(ioq(51, 0), 4, 0);
    ctl_drv.push_back('{op: CTL_FETCH_LIMIT, func: 51, index: '0, arg0: 64'd3, arg1: '0});
    set_cfg(51, 1);
    drv_en = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (notify_ready || qb_ready || ctl_ready)
      fail("ready before the edge that samples the end of reset");
    tick(2);
    if (!valid_m[ioq(51, 0)] || st[ioq(51, 0)] != M_QUEUED || ctl_drv.size() != 0)
      fail("inputs not taken in the first cycle after reset");
    tick(3);
    ring(ioq(51, 0), 10);
    drain();
    grant_ready_pct = 100;
  endtask

  task automatic final_checks();
    phase = "final";
    release_all();
    drain();
    for (int q = 0; q < SLOTS; q++) begin
      if (idle_due[q]) fail($sformatf("delete of %0d never reported idle", q));
    end
    if (ctl_sent.size() != 0) fail("control request without response");
  endtask

  initial begin
    for (int f = 0; f < FUNCS; f++) func_cfg[f] = '{enabled: 1'b1, mps: '0, ams: '0};
    model_reset();
    void'($value$plusargs("dbg=%d", dbg_q));
    tick(4);
    hw_reset();
    drv_en = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    tick(2);

    test_ctl();
    test_latency();
    test_relink();
    test_notify_races();
    test_link_hazards();
    test_rearm();
    test_priority();
    test_urgent();
    test_drr(0, 1, 8000);
    test_drr(3, 8, 3000);
    test_wrr(20000, 1, 3'b000, 5, 2, 0);
    test_wrr(20000, 0, 3'b000, 3, 1, 0);
    test_wrr(20000, 3, 3'b001, 7, 3, 1);
    test_wrr(20000, 2, 3'b100, 5, 2, 0);
    test_wrr(20000, 3, 3'b010, 2, 5, 0);
    test_credits();
    test_limits();
    test_func_reset();
    test_random(20000);
    test_reset();
    final_checks();

    $display("grants %0d, most fetch reads out %0d, most back-end queue %0d, most admin queue %0d",
             grant_log.size(), slots_total_max, be_oq_max, adm_oq_max);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first ones above", errors);
    $finish;
  end

endmodule
