module tb_rst_err;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic i_ctl_valid;
  logic o_ctl_ready;
  ctl_req_t i_ctl;
  logic o_ctl_rsp_valid;
  logic i_ctl_rsp_ready;
  ctl_rsp_t o_ctl_rsp;
  logic i_crst_req_valid;
  logic o_crst_req_ready;
  func_rst_req_t i_crst_req;
  logic o_rst_done_valid;
  func_rst_req_t o_rst_done;
  logic o_fmark_valid;
  logic i_fmark_ready;
  func_t o_fmark;
  logic o_cpl_flush_valid;
  logic i_cpl_flush_ready;
  func_t o_cpl_flush;
  logic i_cpl_flush_done_valid;
  func_t i_cpl_flush_done;
  logic [FUNCS-1:0] i_tags_zero;
  logic [FUNCS-1:0] i_rd_idle;
  logic [FUNCS-1:0] i_wr_idle;
  logic [FUNCS-1:0] i_dma_idle;
  logic [FUNCS-1:0] i_fetch_idle;
  logic [FUNCS-1:0] i_credit_idle;
  logic [FUNCS-1:0] i_db_idle;
  logic [FUNCS-1:0] i_bar_wait;
  logic o_q_inval_valid;
  logic i_q_inval_ready;
  func_t o_q_inval;
  logic i_q_inval_done_valid;
  func_t i_q_inval_done;
  logic o_intr_clear_valid;
  logic i_intr_clear_ready;
  func_rst_req_t o_intr_clear;
  logic i_intr_clear_done_valid;
  func_t i_intr_clear_done;
  logic i_fetch_fatal_valid;
  func_t i_fetch_fatal;
  qid_t i_fetch_fatal_qid;
  logic i_cpl_fatal_valid;
  func_t i_cpl_fatal;
  qid_t i_cpl_fatal_qid;
  logic o_evt_valid;
  logic i_evt_ready;
  evt_t o_evt;
  logic [FUNCS-1:0] o_func_rst;
  logic [FUNCS-1:0] o_func_flr;
  logic [FUNCS-1:0] o_func_cfs;

  ocn_rst_err #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_ctl_valid            (i_ctl_valid),
      .o_ctl_ready            (o_ctl_ready),
      .i_ctl                  (i_ctl),
      .o_ctl_rsp_valid        (o_ctl_rsp_valid),
      .i_ctl_rsp_ready        (i_ctl_rsp_ready),
      .o_ctl_rsp              (o_ctl_rsp),
      .i_crst_req_valid       (i_crst_req_valid),
      .o_crst_req_ready       (o_crst_req_ready),
      .i_crst_req             (i_crst_req),
      .o_rst_done_valid       (o_rst_done_valid),
      .o_rst_done             (o_rst_done),
      .o_fmark_valid          (o_fmark_valid),
      .i_fmark_ready          (i_fmark_ready),
      .o_fmark                (o_fmark),
      .o_cpl_flush_valid      (o_cpl_flush_valid),
      .i_cpl_flush_ready      (i_cpl_flush_ready),
      .o_cpl_flush            (o_cpl_flush),
      .i_cpl_flush_done_valid (i_cpl_flush_done_valid),
      .i_cpl_flush_done       (i_cpl_flush_done),
      .i_tags_zero            (i_tags_zero),
      .i_rd_idle              (i_rd_idle),
      .i_wr_idle              (i_wr_idle),
      .i_dma_idle             (i_dma_idle),
      .i_fetch_idle           (i_fetch_idle),
      .i_credit_idle          (i_credit_idle),
      .i_db_idle              (i_db_idle),
      .i_bar_wait             (i_bar_wait),
      .o_q_inval_valid        (o_q_inval_valid),
      .i_q_inval_ready        (i_q_inval_ready),
      .o_q_inval              (o_q_inval),
      .i_q_inval_done_valid   (i_q_inval_done_valid),
      .i_q_inval_done         (i_q_inval_done),
      .o_intr_clear_valid     (o_intr_clear_valid),
      .i_intr_clear_ready     (i_intr_clear_ready),
      .o_intr_clear           (o_intr_clear),
      .i_intr_clear_done_valid(i_intr_clear_done_valid),
      .i_intr_clear_done      (i_intr_clear_done),
      .i_fetch_fatal_valid    (i_fetch_fatal_valid),
      .i_fetch_fatal          (i_fetch_fatal),
      .i_fetch_fatal_qid      (i_fetch_fatal_qid),
      .i_cpl_fatal_valid      (i_cpl_fatal_valid),
      .i_cpl_fatal            (i_cpl_fatal),
      .i_cpl_fatal_qid        (i_cpl_fatal_qid),
      .o_evt_valid            (o_evt_valid),
      .i_evt_ready            (i_evt_ready),
      .o_evt                  (o_evt),
      .o_func_rst             (o_func_rst),
      .o_func_flr             (o_func_flr),
      .o_func_cfs             (o_func_cfs)
  );

  int errors = 0;
  int cycle = 0;
  int checks = 0;
  int finished = 0;

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cycle, msg);
    errors++;
  endtask

  always @(negedge clk) cycle++;

  // model of one drain
  typedef struct {
    bit active;
    bit flr;
    bit crst;
    int fmarks;
    bit flush_sent;
    int flush_due;
    bit flush_done;
    int lvl_due;
    bit inval_sent;
    int inval_due;
    bit inval_done;
    int clears;
    bit clear_flr;
    int clear_due;
    bit clear_done;
    bit hold_clear;
    bit done_seen;
    int done_cycle;
    int flr_index;
    bit next_flr;
  } dr_t;

  dr_t dr[FUNCS];
  int d_flush[FUNCS];
  int d_lvl[FUNCS];
  int d_inval[FUNCS];
  int d_clear[FUNCS];
  // Fatal pulses per function and cause, oldest first. Pulses taken before
  // the previous event was sent may have merged into it; a later one must be
  // reported by the next event, with its queue.
  typedef struct {
    int qid;
    longint at;
  } pulse_t;
  bit fatal_owed[FUNCS][3];
  pulse_t fatal_pulses[FUNCS][3][$];
  longint fatal_sent[FUNCS][3];
  int fatal_qid_next = 1;
  bit cfs_m[FUNCS];
  int last_fatal[FUNCS];
  int rsp_owed[FUNCS];
  int rsp_index[FUNCS][$];
  bit evt_owed[FUNCS];
  bit manual_ctl = 0;
  bit evt_hold = 0;
  int done_order[$];
  ctl_rsp_t imm_exp[$];

  function automatic void model_reset();
    for (int f = 0; f < FUNCS; f++) begin
      dr[f] = '{default: 0};
      d_flush[f] = 5;
      d_lvl[f] = 5;
      d_inval[f] = 5;
      d_clear[f] = 5;
      fatal_owed[f] = '{0, 0, 0};
      for (int c = 0; c < 3; c++) begin
        fatal_pulses[f][c].delete();
        fatal_sent[f][c] = -1;
      end
      cfs_m[f] = 0;
      last_fatal[f] = -10;
      rsp_owed[f] = 0;
      rsp_index[f].delete();
      evt_owed[f] = 0;
    end
    imm_exp.delete();
  endfunction

  function automatic void start_drain(int f, bit flr, bit crst, int index);
    dr[f] = '{default: 0};
    dr[f].active = 1;
    dr[f].flr = flr;
    dr[f].crst = crst;
    dr[f].flush_due = -1;
    dr[f].inval_due = -1;
    dr[f].clear_due = -1;
    dr[f].lvl_due = cycle + d_lvl[f];
    dr[f].flr_index = index;
  endfunction

  // request drivers
  int crst_q[$];
  ctl_req_t ctl_q[$];
  bit gaps = 1;

  initial begin
    i_crst_req_valid = 0;
    i_crst_req = '0;
    forever begin
      bit fired;
      @(posedge clk);
      fired = rst_n && i_crst_req_valid && o_crst_req_ready;
      @(negedge clk);
      if (fired) void'(crst_q.pop_front());
      i_crst_req_valid = 0;
      if (rst_n && crst_q.size() != 0 && !dr[crst_q[0]].active && (!gaps || $urandom_range(
              2
          ) == 0)) begin
        i_crst_req_valid = 1;
        i_crst_req = '{func: func_t'(crst_q[0]), flr: 0};
      end
    end
  end

  initial begin
    i_ctl_valid = 0;
    i_ctl = '0;
    forever begin
      bit fired;
      @(posedge clk);
      fired = rst_n && i_ctl_valid && o_ctl_ready && !manual_ctl;
      @(negedge clk);
      if (manual_ctl) continue;
      if (fired) void'(ctl_q.pop_front());
      i_ctl_valid = 0;
      // an FLR is not offered in the last cycles of a drain of its function, where either
      // outcome is allowed
      if (rst_n && ctl_q.size() != 0 && (!gaps || $urandom_range(
              2
          ) == 0) && !(dr[ctl_q[0].func].active && dr[ctl_q[0].func].clear_done)) begin
        i_ctl_valid = 1;
        i_ctl = ctl_q[0];
      end
    end
  end

  function automatic ctl_req_t flr_req(int f, int index);
    return '{op: CTL_FLR, func: func_t'(f), index: 16'(index), arg0: 0, arg1: 0};
  endfunction

  // unit roles
  initial begin
    forever begin
      @(negedge clk);
      i_fmark_ready = !gaps || $urandom_range(2) != 0;
      i_cpl_flush_ready = !gaps || $urandom_range(2) != 0;
      i_q_inval_ready = !gaps || $urandom_range(2) != 0;
      i_intr_clear_ready = !gaps || $urandom_range(2) != 0;
      i_ctl_rsp_ready = !gaps || $urandom_range(2) != 0;
      i_evt_ready = !evt_hold && (!gaps || $urandom_range(2) != 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (o_fmark_valid && i_fmark_ready) begin
        int f;
        f = int'(o_fmark);
        checks++;
        if (!dr[f].active || dr[f].fmarks != 0) fail($sformatf("unexpected fmark for %0d", f));
        if (!o_func_rst[f]) fail($sformatf("fmark for %0d before func_rst", f));
        dr[f].fmarks++;
      end
      if (o_cpl_flush_valid && i_cpl_flush_ready) begin
        int f;
        f = int'(o_cpl_flush);
        checks++;
        if (!dr[f].active || dr[f].fmarks != 1 || dr[f].flush_sent)
          fail($sformatf("cpl_flush for %0d out of order", f));
        dr[f].flush_sent = 1;
        dr[f].flush_due  = cycle + d_flush[f];
      end
      if (o_q_inval_valid && i_q_inval_ready) begin
        int f;
        f = int'(o_q_inval);
        checks++;
        if (!dr[f].active || !dr[f].flush_done || dr[f].inval_sent)
          fail($sformatf("q_inval for %0d out of order", f));
        dr[f].inval_sent = 1;
        dr[f].inval_due  = cycle + d_inval[f];
      end
      if (o_intr_clear_valid && i_intr_clear_ready) begin
        int f;
        f = int'(o_intr_clear.func);
        checks++;
        if (!dr[f].active || !dr[f].inval_done || (dr[f].clears != 0 && !dr[f].clear_done))
          fail($sformatf("intr_clear for %0d out of order", f));
        dr[f].clears++;
        dr[f].clear_flr  = o_intr_clear.flr;
        dr[f].clear_done = 0;
        dr[f].clear_due  = cycle + d_clear[f];
      end
      // the idle levels are checked while q_inval is offered
      if (o_q_inval_valid) begin
        int f;
        f = int'(o_q_inval);
        if (!(i_tags_zero[f] && i_rd_idle[f] && i_wr_idle[f] && i_dma_idle[f] && i_fetch_idle[f]
              && i_credit_idle[f] && i_db_idle[f] && !i_bar_wait[f]))
          fail($sformatf("q_inval for %0d before the drain", f));
      end
      // BAR beats from before the start are handled ahead of the clear and the end
      if ((o_intr_clear_valid && i_intr_clear_ready) || o_rst_done_valid) begin
        int f;
        f = int'(o_rst_done_valid ? o_rst_done.func : o_intr_clear.func);
        checks++;
        if (i_bar_wait[f]) fail($sformatf("function %0d cleared with BAR beats waiting", f));
      end
      if (o_rst_done_valid) begin
        int f;
        f = int'(o_rst_done.func);
        checks++;
        if (!dr[f].active || !dr[f].clear_done || dr[f].done_seen)
          fail($sformatf("rst_done for %0d out of order", f));
        if (o_rst_done.flr != dr[f].flr) fail($sformatf("rst_done flr bit of %0d", f));
        if (dr[f].clear_flr != dr[f].flr)
          fail($sformatf("last intr_clear of %0d has flr %0b", f, dr[f].clear_flr));
        if (!o_func_rst[f] || o_func_flr[f] != dr[f].flr) fail("levels at rst_done");
        dr[f].done_seen  = 1;
        dr[f].done_cycle = cycle;
        done_order.push_back(f);
        if (dr[f].flr) begin
          rsp_owed[f]++;
          rsp_index[f].push_back(dr[f].flr_index);
        end else begin
          evt_owed[f] = 1;
        end
        // a fatal error in the cycle the drain ended stays
        if (last_fatal[f] != cycle - 1) cfs_m[f] = 0;
        finished++;
      end

      // levels: func_rst falls the cycle after rst_done unless an FLR follows at once
      for (int f = 0; f < FUNCS; f++) begin
        if (dr[f].active && dr[f].done_seen && cycle == dr[f].done_cycle + 1) begin
          if (dr[f].next_flr) begin
            if (!o_func_rst[f]) fail($sformatf("func_rst of %0d dropped before the next FLR", f));
            start_drain(f, 1, 0, dr[f].flr_index);
          end else begin
            if (o_func_rst[f] || o_func_flr[f])
              fail($sformatf("func_rst of %0d still set after rst_done", f));
            dr[f].active = 0;
          end
        end else begin
          if (o_func_flr[f] && !(dr[f].active && dr[f].flr))
            fail($sformatf("func_flr of %0d outside an FLR", f));
          if (!o_func_rst[f] && dr[f].active && dr[f].fmarks != 0)
            fail($sformatf("func_rst of %0d low during its drain", f));
        end
        if (o_func_cfs[f] != cfs_m[f]) fail($sformatf("func_cfs of %0d is %0b", f, o_func_cfs[f]));
      end
      if (i_fetch_fatal_valid) begin
        cfs_m[i_fetch_fatal] = 1;
        last_fatal[i_fetch_fatal] = cycle;
        fatal_pulses[i_fetch_fatal][1].push_back('{qid: int'(i_fetch_fatal_qid), at: cycle});
      end
      if (i_cpl_fatal_valid) begin
        cfs_m[i_cpl_fatal] = 1;
        last_fatal[i_cpl_fatal] = cycle;
        fatal_pulses[i_cpl_fatal][2].push_back('{qid: int'(i_cpl_fatal_qid), at: cycle});
      end

      // requests, after the drain state of this edge and before the responses of it
      if (i_crst_req_valid && o_crst_req_ready) begin
        int f;
        f = int'(i_crst_req.func);
        if (!dr[f].active) start_drain(f, 0, 1, 0);
        else dr[f].crst = 1;
      end
      if (i_ctl_valid && o_ctl_ready && !manual_ctl) begin
        ctl_req_t r;
        int f;
        r = i_ctl;
        f = int'(r.func);
        checks++;
        if (r.op != CTL_FLR) begin
          imm_exp.push_back('{op: r.op, func: r.func, index: r.index, rc: CR_INVALID, data: 0
                            });
        end else if ((dr[f].active && (dr[f].flr || dr[f].next_flr)) || rsp_owed[f] != 0) begin
          imm_exp.push_back('{op: r.op, func: r.func, index: r.index, rc: CR_BUSY, data: 0});
        end else if (dr[f].active && dr[f].done_seen) begin
          // the reset has just ended: the FLR runs its own drain afterwards
          dr[f].next_flr  = 1;
          dr[f].flr_index = int'(r.index);
        end else if (dr[f].active) begin
          dr[f].flr = 1;
          dr[f].flr_index = int'(r.index);
        end else begin
          start_drain(f, 1, 0, int'(r.index));
        end
      end
    end
    if (rst_n && o_ctl_rsp_valid && i_ctl_rsp_ready) begin
      int f;
      f = int'(o_ctl_rsp.func);
      checks++;
      if (o_ctl_rsp.op == CTL_FLR && o_ctl_rsp.rc == CR_OK) begin
        if (rsp_owed[f] == 0 || int'(o_ctl_rsp.index) != rsp_index[f][0])
          fail($sformatf("FLR response for %0d index %0h", f, o_ctl_rsp.index));
        if (rsp_owed[f] != 0) begin
          rsp_owed[f]--;
          void'(rsp_index[f].pop_front());
        end
      end else begin
        int k;
        k = -1;
        foreach (imm_exp[i]) if (k < 0 && imm_exp[i] == o_ctl_rsp) k = i;
        if (k < 0)
          fail($sformatf("response op %0d func %0d rc %0d", o_ctl_rsp.op, f, o_ctl_rsp.rc));
        else imm_exp.delete(k);
      end
    end
    if (rst_n && o_evt_valid && i_evt_ready) begin
      int f;
      f = int'(o_evt.func);
      checks++;
      if (o_evt.etype == EVT_RESET_DONE) begin
        if (!evt_owed[f] || o_evt.info != 0) fail($sformatf("EVT_RESET_DONE for %0d", f));
        evt_owed[f] = 0;
      end else if (o_evt.etype == EVT_FATAL) begin
        int cause;
        int qid;
        int k;
        cause = int'(o_evt.info[3:0]);
        qid = int'(o_evt.info[27:16]);
        k = -1;
        if (cause >= 1 && cause <= 2) begin
          foreach (fatal_pulses[f][cause][i]) begin
            if (k < 0 && fatal_pulses[f][cause][i].qid == qid) k = i;
          end
        end
        if (k < 0 || o_evt.info[15:4] != 0 || o_evt.info[31:28] != 0) begin
          fail($sformatf("EVT_FATAL for %0d info %h", f, o_evt.info));
        end else begin
          for (int i = 0; i < k; i++) begin
            if (fatal_pulses[f][cause][i].at >= fatal_sent[f][cause])
              fail($sformatf("EVT_FATAL for %0d cause %0d reports queue %0d, expected %0d", f,
                             cause, qid, fatal_pulses[f][cause][i].qid));
          end
          repeat (k + 1) void'(fatal_pulses[f][cause].pop_front());
          fatal_sent[f][cause] = cycle;
          fatal_owed[f][cause] = 0;
        end
      end else begin
        fail($sformatf("unexpected event type %0d", o_evt.etype));
      end
    end
  end

  // done pulses and idle levels, each on its own schedule
  initial begin
    i_cpl_flush_done_valid = 0;
    i_q_inval_done_valid = 0;
    i_intr_clear_done_valid = 0;
    i_cpl_flush_done = '0;
    i_q_inval_done = '0;
    i_intr_clear_done = '0;
    forever begin
      @(negedge clk);
      i_cpl_flush_done_valid = 0;
      i_q_inval_done_valid = 0;
      i_intr_clear_done_valid = 0;
      if (!rst_n) continue;
      for (int f = 0; f < FUNCS; f++) begin
        if (!dr[f].active) continue;
        if (dr[f].flush_due >= 0 && cycle >= dr[f].flush_due && !i_cpl_flush_done_valid) begin
          i_cpl_flush_done_valid = 1;
          i_cpl_flush_done = func_t'(f);
          dr[f].flush_done = 1;
          dr[f].flush_due = -1;
        end
        if (dr[f].inval_due >= 0 && cycle >= dr[f].inval_due && !i_q_inval_done_valid) begin
          i_q_inval_done_valid = 1;
          i_q_inval_done = func_t'(f);
          dr[f].inval_done = 1;
          dr[f].inval_due = -1;
        end
        if (dr[f].clear_due >= 0 && cycle >= dr[f].clear_due && !dr[f].hold_clear
            && !i_intr_clear_done_valid) begin
          i_intr_clear_done_valid = 1;
          i_intr_clear_done = func_t'(f);
          dr[f].clear_done = 1;
          dr[f].clear_due = -1;
        end
        // commands, reads, writes and transfers of the function drain on their own time
        if (!dr[f].done_seen) begin
          i_tags_zero[f] = cycle >= dr[f].lvl_due;
          i_rd_idle[f]   = cycle >= dr[f].lvl_due - 3;
          i_wr_idle[f]   = cycle >= dr[f].lvl_due - 1;
          i_dma_idle[f]  = cycle >= dr[f].lvl_due - 2;
          i_fetch_idle[f] = cycle >= dr[f].lvl_due + (f % 3) * 3;
          // credits and doorbells come last for some functions
          i_credit_idle[f] = cycle >= dr[f].lvl_due + (f % 4) * 4;
          i_db_idle[f] = cycle >= dr[f].lvl_due + (f % 5) * 5;
          // beats held behind the host outlast every other level for some functions
          i_bar_wait[f] = cycle < dr[f].lvl_due + (f % 6) * 9;
        end
      end
    end
  end

  // fatal pulses
  task automatic fatal(int f, bit cpl);
    @(negedge clk);
    if (cpl) begin
      i_cpl_fatal_valid = 1;
      i_cpl_fatal = func_t'(f);
      i_cpl_fatal_qid = qid_t'(fatal_qid_next);
    end else begin
      i_fetch_fatal_valid = 1;
      i_fetch_fatal = func_t'(f);
      i_fetch_fatal_qid = qid_t'(fatal_qid_next);
    end
    fatal_qid_next = (fatal_qid_next % 4095) + 1;
    fatal_owed[f][cpl?2 : 1] = 1;
    @(negedge clk);
    i_cpl_fatal_valid   = 0;
    i_fetch_fatal_valid = 0;
  endtask

  task automatic wait_all(int limit = 20000);
    int guard = 0;
    bit busy = 1;
    while (busy && guard < limit) begin
      busy = crst_q.size() != 0 || ctl_q.size() != 0 || imm_exp.size() != 0;
      for (int f = 0; f < FUNCS; f++) begin
        if (dr[f].active || rsp_owed[f] != 0 || evt_owed[f]) busy = 1;
        if (fatal_owed[f][1] || fatal_owed[f][2]) busy = 1;
      end
      @(posedge clk);
      guard++;
    end
    if (guard >= limit) begin
      for (int f = 0; f < FUNCS; f++)
      if (dr[f].active)
        fail($sformatf(
             "drain of %0d stuck: fmarks %0d flush %0b/%0b inval %0b/%0b clears %0d done %0b",
             f,
             dr[f].fmarks,
             dr[f].flush_sent,
             dr[f].flush_done,
             dr[f].inval_sent,
             dr[f].inval_done,
             dr[f].clears,
             dr[f].done_seen
             ));
      fail("requests did not finish");
    end
  endtask

  // sequences
  task automatic t_two_at_once();
    // function 1 controller reset and function 2 FLR, their drains finishing in opposite orders
    d_flush[1] = 60;
    d_lvl[1]   = 20;
    d_inval[1] = 5;
    d_clear[1] = 40;
    d_flush[2] = 10;
    d_lvl[2]   = 90;
    d_inval[2] = 30;
    d_clear[2] = 3;
    crst_q.push_back(1);
    ctl_q.push_back(flr_req(2, 'h1234));
    // a second FLR of the same function is busy, another operation is invalid
    repeat (15) @(posedge clk);
    ctl_q.push_back(flr_req(2, 'h99));
    ctl_q.push_back('{op: CTL_TAG_PART, func: 2, index: 7, arg0: 0, arg1: 0});
    done_order.delete();
    wait_all();
    checks++;
    if (done_order.size() != 2 || done_order[0] != 1 || done_order[1] != 2)
      fail("first pair of drains did not end in the order of their steps");
    // and the other way round
    d_flush[1] = 5;
    d_lvl[1]   = 80;
    d_inval[1] = 40;
    d_clear[1] = 2;
    d_flush[2] = 50;
    d_lvl[2]   = 10;
    d_inval[2] = 2;
    d_clear[2] = 30;
    ctl_q.push_back(flr_req(1, 'h11));
    crst_q.push_back(2);
    done_order.delete();
    wait_all();
    checks++;
    if (done_order.size() != 2 || done_order[0] != 2 || done_order[1] != 1)
      fail("second pair of drains did not end in the order of their steps");
  endtask

  task automatic t_takeover();
    // an FLR during a controller reset takes the drain over
    d_lvl[3] = 100;
    crst_q.push_back(3);
    repeat (30) @(posedge clk);
    if (!dr[3].active || dr[3].inval_sent) fail("takeover set-up");
    ctl_q.push_back(flr_req(3, 'h33));
    wait_all();
    checks++;
    if (dr[3].fmarks != 1 || dr[3].clears != 1 || !dr[3].clear_flr) fail("FLR takeover steps");
    // after the interrupt clear went out without the FLR bit, it is sent again with it
    d_lvl[4]   = 5;
    d_clear[4] = 5;
    crst_q.push_back(4);
    while (dr[4].clears == 0) @(posedge clk);
    dr[4].hold_clear = 1;
    ctl_q.push_back(flr_req(4, 'h44));
    repeat (20) @(posedge clk);
    dr[4].hold_clear = 0;
    wait_all();
    checks++;
    if (dr[4].fmarks != 1 || dr[4].clears != 2 || !dr[4].clear_flr)
      fail("interrupt clear not repeated for the FLR");
    // an FLR accepted in the cycle a controller reset ends runs a drain of its own
    d_lvl[5] = 5;
    crst_q.push_back(5);
    manual_ctl = 1;
    @(negedge clk);
    i_ctl_valid = 0;
    while (!o_rst_done_valid) @(negedge clk);
    i_ctl_valid = 1;
    i_ctl = flr_req(5, 'h55);
    @(posedge clk);
    if (!o_ctl_ready) fail("FLR not taken at the end of a reset");
    dr[5].next_flr  = 1;
    dr[5].flr_index = 'h55;
    @(negedge clk);
    i_ctl_valid = 0;
    manual_ctl  = 0;
    wait_all();
    // and one taken in the cycle before, in which the reset manager picks the end
    crst_q.push_back(5);
    manual_ctl = 1;
    @(negedge clk);
    i_ctl_valid = 0;
    while (!(dut.done_pick_valid && dut.done_pick_grant[5])) @(negedge clk);
    i_ctl_valid = 1;
    i_ctl = flr_req(5, 'h56);
    @(posedge clk);
    if (!o_ctl_ready) fail("FLR not taken in the last cycle but one of a reset");
    dr[5].next_flr  = 1;
    dr[5].flr_index = 'h56;
    @(negedge clk);
    i_ctl_valid = 0;
    manual_ctl  = 0;
    wait_all();
  endtask

  task automatic t_fatal();
    fatal(6, 0);
    fatal(6, 1);
    fatal(7, 1);
    repeat (10) @(posedge clk);
    if (o_func_cfs[6] != 1 || o_func_cfs[7] != 1) fail("func_cfs not set");
    wait_all();
    // CFS stays until the end of the next reset, even with a fatal error inside the drain
    crst_q.push_back(6);
    ctl_q.push_back(flr_req(7, 0));
    repeat (3) @(posedge clk);
    fatal(7, 0);
    wait_all();
    if (o_func_cfs[6] || o_func_cfs[7]) fail("func_cfs not cleared by the reset");

    // runs of errors while events wait, so some merge and some land in the
    // cycle their event is loaded
    for (int i = 0; i < 600; i++) begin
      if ($urandom_range(3) == 0) evt_hold = !evt_hold;
      fatal(12 + $urandom_range(1), 1'($urandom));
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end
    evt_hold = 0;
    wait_all();

    // an error taken in the cycle its pending event is loaded starts the next one
    gaps = 0;
    evt_hold = 1;
    fatal(12, 0);
    repeat (4) @(posedge clk);
    fatal(12, 0);
    repeat (2) @(posedge clk);
    evt_hold = 0;
    fatal(12, 0);
    wait_all();
    gaps = 1;
  endtask

  task automatic t_random(int n);
    for (int i = 0; i < n; i++) begin
      int f;
      f = 8 + $urandom_range(15);
      d_flush[f] = $urandom_range(1, 40);
      d_lvl[f] = $urandom_range(0, 60);
      d_inval[f] = $urandom_range(1, 30);
      d_clear[f] = $urandom_range(1, 30);
      unique case ($urandom_range(
          5
      ))
        0, 1: if (!dr[f].active && !(f inside {crst_q})) crst_q.push_back(f);
        2, 3: ctl_q.push_back(flr_req(f, $urandom_range(65535)));
        4: fatal(f, 1'($urandom));
        default: ctl_q.push_back('{op: CTL_ARB, func: func_t'(f), index: 0, arg0: 0, arg1: 0});
      endcase
      repeat ($urandom_range(0, 12)) @(posedge clk);
    end
    wait_all(50000);
  endtask

  // run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

  initial begin
    i_fetch_fatal_valid = 0;
    i_fetch_fatal = '0;
    i_fetch_fatal_qid = '0;
    i_cpl_fatal_valid = 0;
    i_cpl_fatal = '0;
    i_cpl_fatal_qid = '0;
    i_tags_zero = '1;
    i_rd_idle = '1;
    i_wr_idle = '1;
    i_dma_idle = '1;
    i_fetch_idle = '1;
    i_credit_idle = '1;
    i_db_idle = '1;
    i_bar_wait = '0;
    model_reset();
    repeat (20) @(posedge clk);
    @(negedge clk);
    if (o_func_rst != '0 || o_func_cfs != '0 || o_fmark_valid || o_evt_valid || o_ctl_rsp_valid)
      fail("outputs during reset");
    // an FLR and a controller reset offered in the first cycle after reset
    rst_n = 1;
    #0.5;
    if (o_ctl_ready || o_crst_req_ready)
      fail("ready before the edge that samples the end of reset");
    @(negedge clk);
    gaps = 0;
    ctl_q.push_back(flr_req(9, 'h9));
    crst_q.push_back(10);
    i_ctl_valid = 1;
    i_ctl = ctl_q[0];
    i_crst_req_valid = 1;
    i_crst_req = '{func: 10, flr: 0};
    @(posedge clk);
    if (!o_ctl_ready || !o_crst_req_ready) fail("ready low in the first cycle after reset");
    wait_all();
    gaps = 1;

    t_two_at_once();
    t_takeover();
    t_fatal();
    t_random(400);

    // reset in the middle of drains, then a request in the first cycle after it
    d_lvl[20] = 1000;
    d_lvl[21] = 1000;
    crst_q.push_back(20);
    ctl_q.push_back(flr_req(21, 1));
    fatal(22, 0);
    repeat (40) @(posedge clk);
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    if (o_func_rst != '0 || o_func_cfs != '0 || o_ctl_ready || o_crst_req_ready)
      fail("state or ready left during reset");
    crst_q.delete();
    ctl_q.delete();
    model_reset();
    rst_n = 1;
    #0.5;
    if (o_ctl_ready) fail("FLR ready before the edge that samples the end of the second reset");
    @(negedge clk);
    ctl_q.push_back(flr_req(21, 2));
    i_ctl_valid = 1;
    i_ctl = ctl_q[0];
    @(posedge clk);
    if (!o_ctl_ready) fail("FLR refused in the first cycle after the second reset");
    wait_all();

    repeat (20) @(posedge clk);
    $display("%0d checks, %0d drains in %0d cycles", checks, finished, cycle);
    if (errors == 0 && finished > 50) $display("TEST PASSED");
    else if (errors == 0) $display("TEST FAILED: only %0d drains", finished);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
