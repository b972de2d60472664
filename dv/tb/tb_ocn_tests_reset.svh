class tb_ocn_tests_reset extends tb_ocn_tests;
  bit stop[int];
  int light_worst;
  int light_samples;

  localparam int unsigned CC_DISABLE = CC_ENABLE & ~32'h1;

  function new(tb_ocn_env env);
    super.new(env);
    light_worst   = 0;
    light_samples = 0;
  endfunction

  function bit owns(string name);
    case (name)
      "top_reset_alone", "top_reset_parked", "top_reset_admin_held", "top_shutdown", "top_flr", "top_flr_coalescing",
          "top_flr_in_crst", "top_drain_rules", "top_drain_inflight", "top_sq_delete", "top_cq_delete", "top_abort",
          "top_abort_tags_exhausted", "top_abort_aer", "top_abort_busy", "top_abort_sq_delete", "top_fetch_error",
          "top_cqe_error", "top_xfer_errors", "top_msix_error", "top_admin_xfer_len",
          "top_coalescing", "top_coalescing_change", "top_coalescing_sweep", "top_coalescing_mask",
          "top_db_events":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_reset(string name);
    case (name)
      "top_reset_alone": t_reset_alone();
      "top_reset_parked": t_reset_parked();
      "top_reset_admin_held": t_reset_admin_held();
      "top_shutdown": t_shutdown();
      "top_flr": t_flr();
      "top_flr_coalescing": t_flr_coalescing();
      "top_flr_in_crst": t_flr_in_crst();
      "top_drain_rules": t_drain_rules();
      "top_drain_inflight": t_drain_inflight();
      "top_sq_delete": t_sq_delete();
      "top_cq_delete": t_cq_delete();
      "top_abort": t_abort();
      "top_abort_tags_exhausted": t_abort_tags_exhausted();
      "top_abort_aer": t_abort_aer();
      "top_abort_busy": t_abort_busy();
      "top_abort_sq_delete": t_abort_sq_delete();
      "top_fetch_error": t_fetch_error();
      "top_cqe_error": t_cqe_error();
      "top_xfer_errors": t_xfer_errors();
      "top_msix_error": t_msix_error();
      "top_admin_xfer_len": t_admin_xfer_len();
      "top_coalescing": t_coalescing();
      "top_coalescing_change": t_coalescing_change();
      "top_coalescing_sweep": t_coalescing_sweep();
      "top_coalescing_mask": t_coalescing_mask();
      "top_db_events": t_db_events();
      default: tb_fail($sformatf("unknown test \"%s\"", name));
    endcase
  endtask

  // setup

  function bit failed();
    return tb_ocn_check_pkg::failed;
  endfunction

  task automatic ctl_ok(ctl_op_e op, int func, int index, longint unsigned arg0,
                        longint unsigned arg1 = 0);
    ctl_rc_e rc;
    env.fw.ctl(op, func, index, arg0, arg1, rc);
    check(rc == CR_OK, $sformatf(
          "%s for function %0d index %0d answered %s", op.name(), func, index, rc.name()));
  endtask

  // eight queues and eight vectors per function, fewer where the pools are smaller
  task automatic split_funcs(int count);
    int queues = NUM_IOQ / count < 8 ? NUM_IOQ / count : 8;
    int vectors = NUM_VEC / count < 8 ? NUM_VEC / count : 8;
    for (int f = 0; f < count; f++)
      ctl_ok(CTL_FUNC_RES, f, 0,
             longint'(queues * f) | longint'(queues) << 16 | longint'(vectors * f) << 32 |
             longint'(vectors) << 48);
  endtask

  task automatic up(int func, int cq_size = 64, int sq_size = 64);
    enable(func);
    namespace(func);
    create_cq(func, 1, cq_size, 1);
    create_sq(func, 1, sq_size, 1);
    msix_vector(func, 1, 1'b0);
  endtask

  // the host stops using every queue of the function
  function void forget(int func);
    int keys[$];
    foreach (env.sw.sqs[k]) if (env.sw.sqs[k].func == func) keys.push_back(k);
    foreach (keys[i]) env.sw.sqs.delete(keys[i]);
    keys.delete();
    foreach (env.sw.cqs[k]) if (env.sw.cqs[k].func == func) keys.push_back(k);
    foreach (keys[i]) env.sw.cqs.delete(keys[i]);
  endfunction

  function tb_cq cq_of(int func, int qid);
    return env.sw.cqs[env.sw.key(func, qid)];
  endfunction

  function int io(int func, int sq, bit write, int blocks, bit ring = 1'b1);
    longint unsigned pages[$];
    longint unsigned lists[$];
    pages_for(0, 512 * blocks, pages);
    lists.push_back(list_page());
    return post_rw(func, sq, write, pages, 0, blocks, lists, ring);
  endfunction

  function int flush_cmd(int func, int sq, bit ring = 1'b1);
    int cid = new_cid();
    env.sw.post(func, sq, sqe(8'h00, cid, 1, 0, 0), ring);
    return cid;
  endfunction

  task automatic wait_cycles_until(ref bit flag, input int limit, input string what);
    int n = 0;
    while (!flag && !failed()) begin
      @(posedge env.sys.clk);
      if (++n > limit) begin
        void'(ocn_model_pending());
        tb_fail($sformatf(
                "%s not seen in %0d cycles, waiting for: %s", what, limit, ocn_model_pending_text()
                ));
        return;
      end
    end
  endtask

  // reads and writes of 4 to 12 KB on one SQ with its own CQ, at most depth outstanding
  task automatic stream(int func, int sq, int cq, int count, int depth);
    tb_cq c = cq_of(func, cq);
    int   base = c.consumed;
    int   posted = 0;
    while (posted < count && !stop[func] && !failed()) begin
      if (posted - (c.consumed - base) < depth) begin
        void'(io(func, sq, posted % 2 == 1, 8 + 8 * (posted % 3)));
        posted++;
      end else begin
        @(posedge env.sys.clk);
      end
    end
    while (!stop[func] && c.consumed - base < posted && !failed()) @(posedge env.sys.clk);
  endtask

  // one command at a time, doorbell W handshake to the first cycle of its dispatch
  task automatic light(int func, int sq, int count);
    for (int i = 0; i < count && !stop[func] && !failed(); i++) begin
      tb_bar_op op;
      tb_cqe e;
      int cid = new_cid();
      int cycles = -1;
      env.sw.post(func, sq, sqe(8'h00, cid, 1, 0, 0), 1'b0);
      op = env.sw.ring_sq(func, sq);
      env.wait_op(op);
      wait_cqe(func, 1, sq, cid, e, 400000);
      foreach (env.be.cmd_log[j])
      if (int'(env.be.cmd_log[j].func) == func && int'(env.be.cmd_log[j].sqe[31:16]) == cid)
        cycles = int'(env.be.cmd_first_valid[j] - op.w_cycle);
      if (cycles > light_worst) light_worst = cycles;
      light_samples++;
      env.cycles(200);
    end
  endtask

  // cycle in which an event of the type for the function is first offered
  task automatic wait_evt_valid(int func, evt_type_e etype, output longint cycle,
                                input int limit = 400000);
    int n = 0;
    cycle = -1;
    forever begin
      @(posedge env.sys.clk);
      if (failed()) return;
      if (env.fw.vif.evt_valid && env.fw.vif.evt.etype == etype && int'(env.fw.vif.evt.func) == func)
      begin
        cycle = env.cycle;
        return;
      end
      if (++n > limit) begin
        void'(ocn_model_pending());
        tb_fail($sformatf(
                "no %s event for function %0d in %0d cycles, waiting for: %s",
                etype.name(),
                func,
                limit,
                ocn_model_pending_text()
                ));
        return;
      end
    end
  endtask

  function int events_of(int func, evt_type_e etype);
    int n = 0;
    foreach (env.fw.evt_log[i])
    if (int'(env.fw.evt_log[i].func) == func && env.fw.evt_log[i].etype == etype) n++;
    return n;
  endfunction

  task automatic wait_ready(int func);
    int unsigned csts;
    int polls = 0;
    do begin
      env.read32(func, 32'h1C, csts);
      if (++polls > 500) begin
        tb_fail($sformatf("CSTS.RDY of function %0d not set after %0d reads", func, polls));
        return;
      end
    end while (!csts[0] && !failed());
  endtask

  // enable again with the admin registers as the reset left them
  task automatic reenable(int func);
    // The model ends the reset when firmware takes its event, so the enable
    // waits for that rather than for the event to be offered.
    while (env.fw.vif.evt_valid && env.fw.vif.evt.etype == EVT_RESET_DONE &&
           int'(env.fw.vif.evt.func) == func && !failed())
      @(posedge env.sys.clk);
    @(posedge env.sys.clk);
    void'(env.sw.add_sq(func, 0, ASQ_BASE + 64'h1000 * longint'(func), 16));
    void'(env.sw.add_cq(func, 0, ACQ_BASE + 64'h1000 * longint'(func), 16));
    env.write32(func, 32'h14, CC_ENABLE);
    wait_ready(func);
  endtask

  // the whole 64-bit CSTS word is read, so RDY sits in bit 32
  task automatic poll_csts(int func, ref bit done, ref tb_bar_op reads[$]);
    while (!done && !failed()) begin
      tb_bar_op op = env.bar.read(func, 32'h18, 3);
      op.check = 1'b0;
      env.wait_op(op);
      reads.push_back(op);
    end
  endtask

  // CSTS of the function read with an AR offered in every cycle until done is set
  task automatic csts_each_cycle(int func, ref bit done, ref tb_bar_op reads[$], ref bit others);
    int unsigned addr = (func << 16) | 32'h18;
    int saved_reads = env.bar.max_reads;
    int saved_gap = env.bar.gap_max;
    int saved_hold = env.bar.hold_pct;
    int next = 0;
    env.bar.stress = 1'b1;
    env.bar.max_reads = 64;
    env.bar.gap_max = 0;
    env.bar.hold_pct = 0;
    while (!done && !failed()) begin
      while (next < reads.size() && reads[next].ar_sent) next++;
      while (reads.size() - next < 2) begin
        tb_bar_op op = env.bar.read(func, 32'h18, 3);
        op.check = 1'b0;
        reads.push_back(op);
      end
      foreach (env.bar.q[i]) if (env.bar.q[i].write || env.bar.q[i].addr != addr) others = 1'b1;
      @(posedge env.sys.clk);
    end
    foreach (reads[i]) env.wait_op(reads[i]);
    env.bar.set_stress(1'b0);
    env.bar.max_reads = saved_reads;
    env.bar.gap_max   = saved_gap;
    env.bar.hold_pct  = saved_hold;
  endtask

  // AERs held until the flush marker of their function, other admin commands to the usual handler
  task automatic fw_manual(ref bit done);
    int   seen = 0;
    tag_t held_tag [$];
    int   held_func[$];
    while (!done && !failed()) begin
      @(posedge env.sys.clk);
      while (env.fw.manual_q.size() > 0) begin
        adm_cmd_t a = env.fw.manual_q.pop_front();
        if (a.sqe[7:0] == 8'h0C) begin
          held_tag.push_back(a.tag);
          held_func.push_back(int'(a.func));
        end else begin
          env.fw.adm_q.push_back(a);
        end
      end
      for (; seen < env.fw.adm_log.size(); seen++)
      if (env.fw.adm_log[seen].kind == CM_FLUSH) begin
        int f = int'(env.fw.adm_log[seen].func);
        for (int i = held_tag.size() - 1; i >= 0; i--)
        if (held_func[i] == f) begin
          env.fw.xfer_q.push_back(env.fw.make_cpl(held_tag[i], 32'd0, 32'd0, STATUS_OK));
          held_tag.delete(i);
          held_func.delete(i);
        end
      end
    end
    foreach (held_tag[i])
      env.fw.xfer_q.push_back(env.fw.make_cpl(held_tag[i], 32'd0, 32'd0, STATUS_OK));
  endtask

  // tests: resets

  // a controller reset and an FLR with nothing in flight, each followed at
  // once by an access
  task automatic t_reset_alone();
    ctl_rc_e rc;
    longint done_cycle;
    tb_bar_op op;
    longint unsigned value;
    env.fw.stall_pct = 0;
    up(0);
    stream(0, 1, 1, 4, 2);
    env.wait_idle();

    env.write32(0, 32'h14, CC_DISABLE);
    forget(0);
    wait_evt_valid(0, EVT_RESET_DONE, done_cycle);
    void'(env.sw.add_sq(0, 0, ASQ_BASE, 16));
    void'(env.sw.add_cq(0, 0, ACQ_BASE, 16));
    op = env.bar.write32(0, 32'h14, CC_ENABLE);
    env.wait_op(op);
    check(op.aw_cycle <= done_cycle + 8, $sformatf(
          "CC write offered at the reset's end was accepted %0d cycles after it",
          op.aw_cycle - done_cycle
          ));
    wait_ready(0);
    namespace(0);
    create_cq(0, 1, 64, 1);
    create_sq(0, 1, 64, 1);
    stream(0, 1, 1, 4, 2);
    env.wait_idle();

    forget(0);
    env.fw.ctl(CTL_FLR, 0, 0, 0, 0, rc);
    op = env.bar.read(0, 32'h20, 3);
    check(rc == CR_OK, $sformatf("FLR answered %s", rc.name()));
    env.wait_op(op);
    env.read64(0, 32'h8008, value);
    check(value[32], "vector 0 not masked after the FLR");
    up(0);
    stream(0, 1, 1, 4, 2);
    finish();
  endtask

  // controller reset of function 1 with completions parked on its full CQ,
  // commands held at the back end and data in flight, while function 0 runs
  task automatic t_reset_parked();
    tb_cq cq1;
    tb_bar_op reads[$];
    tb_bar_op cc_op;
    bit reset_done = 1'b0;
    longint done_cycle;
    longint unsigned value;
    int flush_be = env.be.flush_count;
    int flush_adm = env.fw.adm_flush_count;
    env.fw.stall_pct = 0;
    split_funcs(2);
    up(0);
    up(1, 16);

    fork
      stream(0, 1, 1, 60, 12);
    join_none

    // function 1 stops draining its CQ, so completions park behind 15 CQEs
    cq1 = cq_of(1, 1);
    cq1.poll_period = 100_000_000;
    for (int i = 0; i < 24; i++) void'(io(1, 1, i % 2 == 1, 8));
    for (int n = 0; n < 100000 && ocn_model_cq_peak(1, 1) < 15 && !failed(); n++)
      @(posedge env.sys.clk);
    check(ocn_model_cq_peak(1, 1) == 15, "the CQ of function 1 never filled");
    env.cycles(3000);

    // then commands that stay at the back end, and data in flight
    env.be.hold[1] = 1'b1;
    for (int i = 0; i < 4; i++) void'(io(1, 1, 1'b0, 8));
    env.cycles(2000);
    env.be.hold[1] = 1'b0;
    for (int i = 0; i < 4; i++) void'(io(1, 1, i % 2 == 1, 16));
    env.cycles(900);
    check(env.be.held.size() == 4, $sformatf(
          "%0d commands held at the back end, expected 4", env.be.held.size()));

    env.write32(1, 32'h14, CC_DISABLE);
    forget(1);
    fork
      poll_csts(1, reset_done, reads);
    join_none
    wait_evt_valid(1, EVT_RESET_DONE, done_cycle);
    reset_done = 1'b1;

    // a CC write offered right after the end starts an enable from the kept AQA, ASQ and ACQ
    void'(env.sw.add_sq(1, 0, ASQ_BASE + 64'h1000, 16));
    void'(env.sw.add_cq(1, 0, ACQ_BASE + 64'h1000, 16));
    cc_op = env.bar.write32(1, 32'h14, CC_ENABLE);
    env.wait_op(cc_op);
    check(cc_op.aw_cycle <= done_cycle + 8, $sformatf(
          "CC write offered at the reset's end was accepted %0d cycles after it",
          cc_op.aw_cycle - done_cycle
          ));
    foreach (reads[i]) begin
      bit rdy = reads[i].rdata[32];
      if (reads[i].r_cycle < done_cycle - 16)
        check(rdy, $sformatf(
              "CSTS.RDY read 0 at cycle %0d, before the reset's end at %0d",
              reads[i].r_cycle,
              done_cycle
              ));
      if (reads[i].ar_cycle > done_cycle)
        check(!rdy, $sformatf(
              "CSTS.RDY read 1 at cycle %0d, after the reset's end at %0d",
              reads[i].r_cycle,
              done_cycle
              ));
    end
    check(reads.size() > 2, "CSTS was not read during the drain");
    wait_ready(1);
    env.read64(1, 32'h28, value);
    check(value == ASQ_BASE + 64'h1000, $sformatf("ASQ reads 0x%016h after the reset", value));
    env.read64(1, 32'h30, value);
    env.read64(1, 32'h20, value);
    check(value[63:32] == 32'h000F_000F, $sformatf("AQA reads 0x%08h after the reset", value[63:32]
          ));
    check(env.be.flush_count == flush_be + 1 && env.fw.adm_flush_count == flush_adm + 1,
          "not one flush marker on each command queue");

    // the function runs again
    namespace(1);
    create_cq(1, 1, 16, 1);
    create_sq(1, 1, 64, 1);
    stream(1, 1, 1, 12, 6);
    stream(0, 1, 1, 8, 4);
    finish();
  endtask

  // controller reset while firmware holds asynchronous event requests of the function
  task automatic t_reset_admin_held();
    bit fw_done = 1'b0;
    longint done_cycle;
    int aer[4];
    env.fw.stall_pct = 0;
    split_funcs(2);
    up(0);
    up(1);
    env.fw.manual = 1'b1;
    fork
      fw_manual(fw_done);
    join_none
    foreach (aer[i]) begin
      aer[i] = new_cid();
      env.sw.post(1, 0, sqe(8'h0C, aer[i], 0, 0, 0));
    end
    fork
      stream(0, 1, 1, 40, 8);
    join_none
    for (int i = 0; i < 6; i++) void'(io(1, 1, i % 2 == 0, 8));
    env.cycles(3000);
    check(env.fw.adm_log.size() > 0, "no admin command reached firmware");

    foreach (aer[i]) check(env.sw.find(1, 0, 0, aer[i]) == null, "an AER completed while held");
    env.write32(1, 32'h14, CC_DISABLE);
    forget(1);
    wait_evt_valid(1, EVT_RESET_DONE, done_cycle);

    reenable(1);
    namespace(1);
    create_cq(1, 1, 64, 1);
    create_sq(1, 1, 64, 1);
    stream(1, 1, 1, 8, 4);
    stream(0, 1, 1, 8, 4);
    fw_done = 1'b1;
    env.cycles(2);
    finish();
  endtask

  // normal and abrupt shutdown notifications with traffic flowing, then a disable
  task automatic t_shutdown();
    int unsigned csts;
    longint cycle;
    env.fw.stall_pct = 0;
    split_funcs(2);
    up(0);
    up(1);
    fork
      stream(0, 1, 1, 50, 8);
      stream(1, 1, 1, 50, 8);
    join_none
    env.cycles(2000);

    for (int kind = 1; kind <= 2; kind++) begin
      int prior = events_of(1, EVT_CC_CHANGE);
      env.write32(1, 32'h14, CC_ENABLE | kind << 14);
      for (int n = 0; n < 20000 && events_of(1, EVT_CC_CHANGE) == prior && !failed(); n++)
      @(posedge env.sys.clk);
      check(events_of(1, EVT_CC_CHANGE) == prior + 1, "no EVT_CC_CHANGE for the SHN write");
      ctl_ok(CTL_SHN_STATUS, 1, 0, 64'd1);
      env.read32(1, 32'h1C, csts);
      check(csts[3:2] == 2'b01, $sformatf(
            "CSTS.SHST reads %0d while shutdown is processing", csts[3:2]));
      env.cycles(1000);
      ctl_ok(CTL_SHN_STATUS, 1, 0, 64'd2);
      env.read32(1, 32'h1C, csts);
      check(csts == 32'h9, $sformatf("CSTS reads 0x%08h after shutdown completes", csts));
      env.cycles(1000);
    end

    // commands still flow after the notifications, and a disable clears SHST
    stream(1, 1, 1, 6, 3);
    env.write32(1, 32'h14, CC_DISABLE);
    forget(1);
    wait_evt_valid(1, EVT_RESET_DONE, cycle);
    env.read32(1, 32'h1C, csts);
    check(csts == 0, $sformatf("CSTS reads 0x%08h after the disable", csts));
    stop[1] = 1'b1;
    finish();
  endtask

  // FLR of function 2 under traffic, with a light function 1 and a saturating function 0
  task automatic t_flr();
    ctl_rc_e rc;
    bit flr_done = 1'b0;
    longint unsigned value;
    tb_bar_op first;
    int limit = env.host.latency + 600;
    int flush_be = env.be.flush_count;
    split_funcs(3);
    up(0);
    up(1);
    up(2);

    fork
      stream(0, 1, 1, 120, 24);
      light(1, 1, 24);
    join_none
    for (int i = 0; i < 10; i++) void'(io(2, 1, i % 2 == 1, 16));
    env.cycles(1500);
    env.be.hold[2] = 1'b1;
    for (int i = 0; i < 4; i++) void'(io(2, 1, 1'b1, 8));
    env.cycles(1500);
    check(env.be.held.size() > 0, "no command of function 2 held at the back end");

    // nothing of function 2 is touched between the request and a few cycles after it
    forget(2);
    fork
      begin
        env.fw.ctl(CTL_FLR, 2, 0, 0, 0, rc);
        first = env.bar.read(2, 32'h24, 2);
        flr_done = 1'b1;
      end
    join_none
    while (env.fw.ctl_q.size() > 0) @(posedge env.sys.clk);
    env.cycles(16);
    env.read64(2, 32'h10, value);
    check(value == 0, $sformatf("CC of function 2 reads 0x%016h during its FLR", value));
    env.write32(2, 32'h24, 32'h000F_000F);
    wait_cycles_until(flr_done, 400000, "FLR response");
    env.be.hold[2] = 1'b0;
    check(rc == CR_OK, $sformatf("FLR answered %s", rc.name()));
    check(env.be.flush_count == flush_be + 1, "not one back-end flush marker for the FLR");

    // every register of the function is back at its default
    env.wait_op(first);
    env.read64(2, 32'h28, value);
    env.read64(2, 32'h8018, value);
    check(value[32], "vector 1 of function 2 not masked after the FLR");
    env.read64(2, 32'hC000, value);

    // it comes back, and the others were never disturbed
    up(2);
    stream(2, 1, 1, 10, 4);
    stop[1] = 1'b1;
    env.wait_idle(400000);
    $display("measure: light_function_during_flr samples=%0d worst=%0d limit=%0d", light_samples,
             light_worst, limit);
    check(light_samples > 3, "too few light-function samples");
    check(light_worst <= limit, $sformatf(
          "light function dispatch took %0d cycles during the FLR, limit %0d", light_worst, limit));
    finish();
  endtask

  // partly aggregated vector before an FLR, first interrupt after re-enable
  task automatic t_flr_coalescing();
    ctl_rc_e  rc;
    tb_bar_op first;
    split_funcs(2);
    up(0);
    up(1);
    // four CQEs per interrupt, and a timer far beyond the test
    ctl_ok(CTL_VEC_COAL, 1, 1, 64'hFF03);
    for (int i = 0; i < 3; i++) begin
      int cid = flush_cmd(1, 1);
      tb_cqe e;
      wait_cqe(1, 1, 1, cid, e);
    end
    env.cycles(2000);
    check(ocn_model_msix_sent(1, 1) == 0, "vector 1 fired before its threshold");

    forget(1);
    env.fw.ctl(CTL_FLR, 1, 0, 0, 0, rc);
    first = env.bar.read(1, 32'h24, 2);
    check(rc == CR_OK, $sformatf("FLR answered %s", rc.name()));
    env.wait_op(first);
    up(1);
    for (int i = 0; i < 3; i++) begin
      int cid = flush_cmd(1, 1);
      tb_cqe e;
      wait_cqe(1, 1, 1, cid, e);
    end
    env.cycles(2000);
    check(ocn_model_msix_sent(1, 1) == 0,
          "vector 1 fired after 3 CQEs, so its count survived the FLR");
    void'(flush_cmd(1, 1));
    env.wait_idle();
    check(ocn_model_msix_sent(1, 1) == 1, "vector 1 did not fire on its fourth CQE");
    stream(0, 1, 1, 4, 2);
    finish();
  endtask

  // an FLR taking over a controller reset that cannot end while firmware holds an AER
  task automatic t_flr_in_crst();
    ctl_rc_e rc;
    bit flr_done = 1'b0;
    tag_t aer_tag;
    int flush_be = env.be.flush_count;
    int flush_adm = env.fw.adm_flush_count;
    split_funcs(2);
    up(0);
    up(1);
    env.fw.manual = 1'b1;
    env.sw.post(1, 0, sqe(8'h0C, new_cid(), 0, 0, 0));
    for (int n = 0; n < 20000 && env.fw.manual_q.size() == 0 && !failed(); n++)
      @(posedge env.sys.clk);
    check(env.fw.manual_q.size() == 1, "the AER did not reach firmware");
    aer_tag = env.fw.manual_q[0].tag;
    void'(env.fw.manual_q.pop_front());
    fork
      stream(0, 1, 1, 30, 8);
    join_none
    for (int i = 0; i < 6; i++) void'(io(1, 1, i % 2 == 0, 8));
    env.cycles(1200);

    env.write32(1, 32'h14, CC_DISABLE);
    forget(1);
    env.cycles(2000);
    fork
      begin
        env.fw.ctl(CTL_FLR, 1, 0, 0, 0, rc);
        flr_done = 1'b1;
      end
    join_none
    env.cycles(2000);
    check(!flr_done, "the FLR ended while firmware still held a tag");
    env.fw.xfer_q.push_back(env.fw.make_cpl(aer_tag, 32'd0, 32'd0, STATUS_OK));
    wait_cycles_until(flr_done, 200000, "FLR response");
    check(rc == CR_OK, $sformatf("FLR answered %s", rc.name()));
    env.fw.manual = 1'b0;
    env.cycles(200);
    check(events_of(1, EVT_RESET_DONE) == 0, "EVT_RESET_DONE sent for a reset taken over by FLR");
    check(env.be.flush_count == flush_be + 1 && env.fw.adm_flush_count == flush_adm + 1,
          "not exactly one flush marker on each command queue");
    up(1);
    stream(1, 1, 1, 6, 3);
    finish();
  endtask

  // the drain rules found by the queue protocol model
  task automatic t_drain_rules();
    ctl_rc_e rc;
    bit del_done = 1'b0;
    longint done_cycle;
    tb_bar_op db;
    tb_bar_op reads[$];
    bit reads_stop = 1'b0;
    bit others = 1'b0;
    longint rdy_set = -1;
    longint rdy_clear = -1;
    longint del_rsp = -1;
    env.fw.stall_pct = 0;
    split_funcs(2);
    up(0);
    up(1);
    fork
      stream(0, 1, 1, 60, 8);
    join_none

    // a tail doorbell and a delete of one SQ in the same cycle, then the SQ
    // made again and rung between its neighbours
    create_cq(1, 2, 16, 1);
    create_sq(1, 2, 16, 2);
    create_sq(1, 3, 16, 2);
    for (int i = 0; i < 3; i++) void'(flush_cmd(1, 2, 1'b0));
    void'(env.sw.ring_sq(1, 2));
    fork
      begin
        env.fw.ctl(CTL_SQ_DELETE, 1, 2, 0, 0, rc);
        del_done = 1'b1;
      end
    join_none
    wait_cycles_until(del_done, 100000, "SQ delete response");
    check(rc == CR_OK, $sformatf("SQ delete answered %s", rc.name()));
    env.sw.remove_sq(1, 2);
    create_sq(1, 2, 16, 2);
    for (int i = 0; i < 4; i++) for (int q = 1; q <= 3; q++) void'(flush_cmd(1, q));
    env.wait_idle();

    // a tail doorbell right before the disable, still on its way when the reset starts
    for (int i = 0; i < 3; i++) void'(flush_cmd(1, 1, 1'b0));
    db = env.sw.ring_sq(1, 1);
    void'(env.bar.write32(1, 32'h14, CC_DISABLE));
    env.wait_op(db);
    forget(1);
    wait_evt_valid(1, EVT_RESET_DONE, done_cycle);
    reenable(1);
    namespace(1);
    create_cq(1, 1, 16, 1);
    create_sq(1, 1, 16, 1);
    create_cq(1, 2, 16, 1);
    create_sq(1, 2, 16, 2);
    stream(1, 1, 1, 4, 2);

    // a delete in progress when the reset starts answers only after the reset,
    // and a doorbell to the SQ being deleted is ignored without an event
    env.be.hold[1] = 1'b1;
    for (int i = 0; i < 3; i++) void'(io(1, 2, 1'b0, 8));
    env.cycles(2000);
    del_done = 1'b0;
    fork
      begin
        env.fw.ctl(CTL_SQ_DELETE, 1, 2, 0, 0, rc);
        del_done = 1'b1;
      end
    join_none
    env.cycles(500);
    check(!del_done, "the SQ delete answered with commands held at the back end");
    void'(flush_cmd(1, 2));
    env.cycles(300);
    env.write32(1, 32'h14, CC_DISABLE);
    forget(1);
    fork
      csts_each_cycle(1, reads_stop, reads, others);
      begin
        wait_evt_valid(1, EVT_RESET_DONE, done_cycle);
        wait_cycles_until(del_done, 20000, "SQ delete response");
        env.cycles(16);
        reads_stop = 1'b1;
      end
    join
    check(rc == CR_OK, $sformatf("the delete in progress answered %s", rc.name()));

    // the reset's end as CSTS shows it
    foreach (reads[i]) begin
      if (reads[i].rdata[32]) rdy_set = reads[i].ar_cycle;
      else if (rdy_clear < 0) rdy_clear = reads[i].ar_cycle;
    end
    for (int i = env.fw.rsp_history.size() - 1; i >= 0 && del_rsp < 0; i--)
      if (env.fw.rsp_history[i].op == CTL_SQ_DELETE && int'(env.fw.rsp_history[i].func) == 1)
        del_rsp = env.fw.rsp_history_cycle[i];
    $display(
        "tb: CSTS.RDY first read clear at cycle %0d, EVT_RESET_DONE offered at %0d, SQ delete answered at %0d",
        rdy_clear, done_cycle, del_rsp);
    check(!others && rdy_clear > 0 && rdy_set == rdy_clear - 1, $sformatf(
          "CSTS of function 1 not read alone in every cycle across the reset's end (RDY last read set at %0d, first clear at %0d)",
          rdy_set,
          rdy_clear
          ));
    // A CTL_FLR accepted at the first clear read would start two cycles
    // later, in the last cycle of the reset, so the delete may answer only
    // in the cycle after that.
    check(del_rsp > rdy_clear + 2, $sformatf(
          "the delete answered at cycle %0d, not after the reset's last cycle %0d (CSTS.RDY first read clear at %0d)",
          del_rsp,
          rdy_clear + 2,
          rdy_clear
          ));
    env.be.hold[1] = 1'b0;
    check(events_of(1, EVT_SQ_DB_INVALID) == 0,
          "a doorbell ignored during the delete raised an event");

    reenable(1);
    namespace(1);
    create_cq(1, 1, 16, 1);
    create_sq(1, 1, 16, 1);
    stream(1, 1, 1, 4, 2);
    finish();
  endtask

  // Doorbells and an SQE fetch still on their way when CC.EN is cleared. The
  // fetch read of function 1 waits behind those of function 0 while the host
  // holds ARREADY low, and is let go once the reset ends or 4,000 cycles on.
  // A drain that ended first would leave the SQE to reach the parser after the
  // reset, where it would be dispatched from a queue that no longer exists.
  task automatic t_drain_inflight();
    tb_cq c;
    tb_bar_op db;
    longint done_cycle;
    int resets;
    int waited;
    env.fw.stall_pct = 0;
    split_funcs(2);
    up(0);
    up(1, 16, 16);
    stream(0, 1, 1, 4, 2);
    stream(1, 1, 1, 4, 2);

    // a CQ head doorbell and a tail doorbell right before the disable
    c = cq_of(1, 1);
    c.lag = 1;
    for (int i = 0; i < 2; i++) void'(flush_cmd(1, 1));
    env.cycles(3000);
    void'(env.bar.write32(1, 32'h1000 + 8 * 1 + 4, c.head));
    c.rung = c.head;
    void'(flush_cmd(1, 1, 1'b0));
    db = env.sw.ring_sq(1, 1);
    void'(env.bar.write32(1, 32'h14, CC_DISABLE));
    env.wait_op(db);
    forget(1);
    wait_evt_valid(1, EVT_RESET_DONE, done_cycle);
    reenable(1);
    namespace(1);
    create_cq(1, 1, 16, 1);
    create_sq(1, 1, 16, 1);
    stream(1, 1, 1, 4, 2);

    // a fetch read of function 1 queued behind six of function 0, with no
    // write of function 1 left that would hold the drain anyway
    env.wait_idle();
    env.host.stall_pct = 100;
    for (int i = 0; i < 8; i++) void'(flush_cmd(0, 1, 1'b0));
    env.wait_op(env.sw.ring_sq(0, 1));
    env.cycles(300);
    void'(flush_cmd(1, 1, 1'b0));
    env.wait_op(env.sw.ring_sq(1, 1));
    env.cycles(300);
    resets = events_of(1, EVT_RESET_DONE);
    env.write32(1, 32'h14, CC_DISABLE);
    forget(1);
    for (waited = 0; waited < 4000 && events_of(1, EVT_RESET_DONE) == resets && !failed(); waited++)
      @(posedge env.sys.clk);
    env.host.stall_pct = 0;
    if (events_of(1, EVT_RESET_DONE) == resets) wait_evt_valid(1, EVT_RESET_DONE, done_cycle);

    // both functions run again
    reenable(1);
    namespace(1);
    create_cq(1, 1, 16, 1);
    create_sq(1, 1, 16, 1);
    fork
      stream(0, 1, 1, 8, 4);
      stream(1, 1, 1, 8, 4);
    join
    finish();
  endtask

  // tests: deletion

  // SQ 2 deleted with commands in the SQ, at the back end and completing, then
  // deleted again in the cycle after one of its fetch reads
  task automatic t_sq_delete();
    ctl_rc_e rc;
    bit del_done = 1'b0;
    longint unsigned lo;
    longint unsigned hi;
    tb_cqe e;
    int cid;
    up(0);
    create_cq(0, 2, 64, 1);
    create_sq(0, 2, 64, 2);
    create_cq(0, 3, 64, 1);
    create_sq(0, 3, 64, 3);

    // two tags only, both held at the back end, so the rest stay in the SQ
    ctl_ok(CTL_TAG_PART, 0, 0, 64'd0 | 64'd2 << 16);
    env.be.hold[0] = 1'b1;
    for (int i = 0; i < 8; i++) void'(io(0, 2, i % 2 == 1, 8));
    env.cycles(3000);
    fork
      begin
        env.fw.ctl(CTL_SQ_DELETE, 0, 2, 0, 0, rc);
        del_done = 1'b1;
      end
    join_none
    env.cycles(1000);
    check(!del_done, "the delete answered before the held commands completed");
    env.be.hold[0] = 1'b0;
    env.be.release_held(0);
    ctl_ok(CTL_TAG_PART, 0, 0, 64'd0 | 64'd4000 << 16);
    wait_cycles_until(del_done, 200000, "SQ delete response");
    check(rc == CR_OK, $sformatf("SQ delete answered %s", rc.name()));
    env.sw.remove_sq(0, 2);

    // created again at once
    ctl_ok(CTL_SQ_CREATE, 0, 2, sq_base(0, 2), 64'd63 | 64'd2 << 16);
    void'(env.sw.add_sq(0, 2, sq_base(0, 2), 64));
    cid = flush_cmd(0, 2);
    wait_cqe(0, 2, 2, cid, e);
    fork
      stream(0, 3, 3, 40, 8);
    join_none

    // a delete right behind a fetch read of the SQ
    for (int round = 0; round < 3; round++) begin
      lo = sq_base(0, 2);
      hi = lo + 64 * 64;
      for (int i = 0; i < 12; i++) void'(io(0, 2, i % 3 == 0, 8));
      while (!failed()) begin
        @(posedge env.sys.clk);
        if (env.host.vif.arvalid && env.host.vif.arready && env.host.vif.araddr >= lo &&
            env.host.vif.araddr < hi)
          break;
      end
      del_done = 1'b0;
      fork
        begin
          env.fw.ctl(CTL_SQ_DELETE, 0, 2, 0, 0, rc);
          del_done = 1'b1;
        end
      join_none
      wait_cycles_until(del_done, 200000, "SQ delete response");
      check(rc == CR_OK, $sformatf("SQ delete answered %s", rc.name()));
      env.sw.remove_sq(0, 2);
      env.wait_idle(400000);
      ctl_ok(CTL_SQ_CREATE, 0, 2, sq_base(0, 2), 64'd63 | 64'd2 << 16);
      void'(env.sw.add_sq(0, 2, sq_base(0, 2), 64));
    end
    cid = flush_cmd(0, 2);
    wait_cqe(0, 2, 2, cid, e);
    finish();
  endtask

  task automatic t_cq_delete();
    ctl_rc_e rc;
    tb_cqe e;
    int cid;
    up(0);
    create_cq(0, 2, 16, 1);
    create_sq(0, 2, 16, 2);
    create_sq(0, 3, 16, 2);
    for (int i = 0; i < 4; i++) begin
      void'(io(0, 2, 1'b0, 8));
      void'(io(0, 3, 1'b1, 8));
    end

    // refused while either SQ is bound
    env.fw.ctl(CTL_CQ_DELETE, 0, 2, 0, 0, rc);
    check(rc == CR_INVALID, $sformatf("CQ delete with two SQs bound answered %s", rc.name()));
    env.wait_idle();
    ctl_ok(CTL_SQ_DELETE, 0, 2, 0);
    env.sw.remove_sq(0, 2);
    env.fw.ctl(CTL_CQ_DELETE, 0, 2, 0, 0, rc);
    check(rc == CR_INVALID, $sformatf("CQ delete with one SQ bound answered %s", rc.name()));
    ctl_ok(CTL_SQ_DELETE, 0, 3, 0);
    env.sw.remove_sq(0, 3);
    ctl_ok(CTL_CQ_DELETE, 0, 2, 0);
    env.sw.remove_cq(0, 2);

    // a head doorbell to the deleted CQ raises an event, and the CQ can be made again
    env.write32(0, 32'h1000 + 8 * 2 + 4, 1);
    env.wait_idle();
    check(ocn_model_events_seen(0, int'(EVT_CQ_DB_INVALID)) == 1,
          "no event for a head doorbell to the deleted CQ");
    create_cq(0, 2, 16, 1);
    create_sq(0, 2, 16, 2);
    cid = io(0, 2, 1'b1, 8);
    wait_cqe(0, 2, 2, cid, e);
    finish();
  endtask

  // tests: abort

  task automatic abort_req(int func, int sqid, int cid, output ctl_rc_e rc);
    env.fw.ctl(CTL_ABORT, func, sqid, longint'(cid), 0, rc);
  endtask

  task automatic t_abort();
    ctl_rc_e rc;
    tb_cqe e;
    int at_be;
    int queued;
    int stall;
    int in_sq[2];
    up(0);
    create_cq(0, 2, 64, 1);
    create_sq(0, 2, 64, 2);

    // at the back end: not found, and it completes as usual
    env.be.hold[0] = 1'b1;
    at_be = io(0, 1, 1'b0, 8);
    env.cycles(2000);
    abort_req(0, 1, at_be, rc);
    check(rc == CR_NOT_FOUND, $sformatf("abort of a command at the back end answered %s", rc.name()
          ));
    env.be.hold[0] = 1'b0;
    env.be.release_held(0);
    wait_cqe(0, 1, 1, at_be, e);
    if (e != null) check(e.status == STATUS_OK, "the command at the back end was aborted");

    // fetched and waiting on the command queue to the back end: not found
    stall = env.be.stall_pct;
    env.be.stall_pct = 100;
    env.cycles(4);
    queued = io(0, 1, 1'b1, 8);
    env.cycles(2000);
    abort_req(0, 1, queued, rc);
    check(rc == CR_NOT_FOUND, $sformatf("abort of a fetched command answered %s", rc.name()));
    env.be.stall_pct = stall;
    wait_cqe(0, 1, 1, queued, e);
    if (e != null) check(e.status == STATUS_OK, "the fetched command was aborted");

    // still in the SQ: no I/O tags, so nothing is fetched until the abort is in
    ctl_ok(CTL_TAG_PART, 0, 0, 64'd0);
    foreach (in_sq[i]) in_sq[i] = io(0, 2, 1'b0, 8);
    env.cycles(2000);
    check(env.sw.find(0, 2, 2, in_sq[0]) == null, "a command was fetched without tags");
    fork
      begin
        ctl_rc_e first;
        abort_req(0, 2, in_sq[0], first);
        check(first == CR_ABORTED, $sformatf(
              "abort of a command in the SQ answered %s", first.name()));
      end
    join_none
    env.cycles(300);
    ctl_ok(CTL_TAG_PART, 0, 0, 64'd0 | 64'd4000 << 16);
    wait_cqe(0, 2, 2, in_sq[0], e);
    if (e != null)
      check(e.status == mk_status(SCT_GENERIC, SC_ABORT_REQUESTED), $sformatf(
            "aborted command completed with status 0x%04h", e.status));
    wait_cqe(0, 2, 2, in_sq[1], e);
    if (e != null) check(e.status == STATUS_OK, "the command behind the aborted one was aborted");

    // the aborted CID used again is not aborted, and a stale abort finds nothing
    begin
      tb_cq cq2 = cq_of(0, 2);
      int   seen = cq2.seen.size();
      int   cid;
      cid_next = in_sq[0] - 1;
      cid = io(0, 2, 1'b0, 8);
      env.wait_idle();
      check(
          cq2.seen.size() == seen + 1 && cq2.seen[$].cid == cid && cq2.seen[$].status == STATUS_OK,
          "the reused CID did not complete normally");
    end
    abort_req(0, 2, in_sq[0], rc);
    check(rc == CR_NOT_FOUND, $sformatf("abort with nothing to fetch answered %s", rc.name()));
    finish();
  endtask

  // admin Abort through the admin SQ while every I/O tag of the function is
  // held, optionally with four AERs held by firmware
  task automatic abort_with_tags_held(int aers);
    bit fw_done = 1'b0;
    tb_cqe e;
    int target;
    int blocked;
    int abort_cid;
    int aer[$];
    up(0);
    ctl_ok(CTL_TAG_PART, 0, 0, 64'd4 << 16);
    env.be.hold[0] = 1'b1;
    for (int i = 0; i < 4; i++) void'(io(0, 1, 1'b0, 8));
    blocked = io(0, 1, 1'b1, 8);
    env.cycles(3000);
    check(env.be.held.size() == 4, $sformatf(
          "%0d commands at the back end, expected 4", env.be.held.size()));

    env.fw.manual = 1'b1;
    for (int i = 0; i < aers; i++) begin
      aer.push_back(new_cid());
      env.sw.post(0, 0, sqe(8'h0C, aer[i], 0, 0, 0));
    end
    env.cycles(3000);
    check(env.fw.manual_q.size() == aers, $sformatf(
          "%0d AERs reached firmware, expected %0d", env.fw.manual_q.size(), aers));

    // firmware runs the Abort as a control request and answers in DW0 bit 0
    target = blocked;
    abort_cid = new_cid();
    env.sw.post(0, 0, sqe(8'h08, abort_cid, 0, 0, 0, 32'd1 | 32'(target) << 16));
    for (int n = 0; n < 40000 && env.fw.manual_q.size() < aers + 1 && !failed(); n++)
      @(posedge env.sys.clk);
    check(env.fw.manual_q.size() == aers + 1, "the admin Abort was not fetched");
    begin
      adm_cmd_t a = env.fw.manual_q.pop_back();
      ctl_rc_e rc;
      bit answered = 1'b0;
      fork
        begin
          abort_req(0, 1, target, rc);
          answered = 1'b1;
        end
      join_none
      env.cycles(500);
      env.be.hold[0] = 1'b0;
      env.be.release_held(0);
      ctl_ok(CTL_TAG_PART, 0, 0, 64'd4000 << 16);
      wait_cycles_until(answered, 100000, "abort response");
      check(rc == CR_ABORTED, $sformatf("abort of the blocked command answered %s", rc.name()));
      env.fw.xfer_q.push_back(env.fw.make_cpl(a.tag, {31'd0, rc != CR_ABORTED}, 32'd0, STATUS_OK));
    end
    wait_cqe(0, 0, 0, abort_cid, e);
    if (e != null) check(e.dw0 == 0, "admin Abort did not report the command aborted");
    wait_cqe(0, 1, 1, blocked, e);
    if (e != null)
      check(e.status == mk_status(SCT_GENERIC, SC_ABORT_REQUESTED), $sformatf(
            "blocked command completed with status 0x%04h", e.status));
    while (env.fw.manual_q.size() > 0) begin
      adm_cmd_t a = env.fw.manual_q.pop_front();
      env.fw.xfer_q.push_back(env.fw.make_cpl(a.tag, 32'd0, 32'd0, STATUS_OK));
    end
    env.fw.manual = 1'b0;
    finish();
  endtask

  task automatic t_abort_tags_exhausted();
    abort_with_tags_held(0);
  endtask

  task automatic t_abort_aer();
    abort_with_tags_held(4);
  endtask

  // sixteen entries that cannot retire fill the table
  task automatic t_abort_busy();
    ctl_rc_e rc;
    ctl_rc_e rcs[17];
    int target[17];
    int done_count = 0;
    up(0);
    for (int q = 2; q <= 18; q++) ctl_ok(CTL_SQ_CREATE, 0, q, sq_base(0, q), 64'd15 | 64'd1 << 16);
    for (int q = 2; q <= 18; q++) void'(env.sw.add_sq(0, q, sq_base(0, q), 16));
    ctl_ok(CTL_TAG_PART, 0, 0, 64'd0);
    for (int q = 2; q <= 18; q++) target[q-2] = io(0, q, 1'b0, 8);
    env.cycles(2000);

    for (int i = 0; i < 16; i++) begin
      automatic int k = i;
      fork
        begin
          abort_req(0, k + 2, target[k], rcs[k]);
          done_count++;
        end
      join_none
      env.cycles(20);
    end
    env.cycles(500);
    check(done_count == 0, "an abort answered while its target was still in the SQ");
    abort_req(0, 18, target[16], rc);
    check(rc == CR_BUSY, $sformatf("abort with the table full answered %s", rc.name()));

    ctl_ok(CTL_TAG_PART, 0, 0, 64'd4000 << 16);
    for (int n = 0; n < 100000 && done_count < 16 && !failed(); n++) @(posedge env.sys.clk);
    check(done_count == 16, $sformatf("%0d of 16 aborts answered", done_count));
    for (int i = 0; i < 16; i++)
      check(rcs[i] == CR_ABORTED, $sformatf("abort %0d answered %s", i, rcs[i].name()));
    finish();
  endtask

  // an aborted command's CQE parked on a full CQ when its SQ is deleted
  task automatic t_abort_sq_delete();
    ctl_rc_e abort_rc;
    ctl_rc_e del_rc;
    bit aborted = 1'b0;
    bit deleted = 1'b0;
    tb_cq cq2;
    tb_cqe e;
    int target;
    up(0);
    create_cq(0, 2, 4, 1);
    create_sq(0, 2, 16, 2);

    // the host stops draining CQ 2, and three CQEs fill it
    cq2 = cq_of(0, 2);
    cq2.poll_period = 100_000_000;
    for (int i = 0; i < 3; i++) void'(io(0, 2, i % 2 == 1, 8));
    for (int n = 0; n < 100000 && ocn_model_cq_peak(0, 2) < 3 && !failed(); n++)
      @(posedge env.sys.clk);
    check(ocn_model_cq_peak(0, 2) == 3, "CQ 2 never filled");
    env.cycles(1000);

    // the target stays in the SQ without I/O tags until its abort is installed
    ctl_ok(CTL_TAG_PART, 0, 0, 64'd0);
    target = io(0, 2, 1'b0, 8);
    env.cycles(2000);
    fork
      begin
        abort_req(0, 2, target, abort_rc);
        aborted = 1'b1;
      end
    join_none
    env.cycles(300);
    ctl_ok(CTL_TAG_PART, 0, 0, 64'd0 | 64'd4000 << 16);
    wait_cycles_until(aborted, 100000, "abort response");
    check(abort_rc == CR_ABORTED, $sformatf(
          "abort of a command in the SQ answered %s", abort_rc.name()));

    // the delete waits for the parked CQE
    env.cycles(200);
    fork
      begin
        env.fw.ctl(CTL_SQ_DELETE, 0, 2, 0, 0, del_rc);
        deleted = 1'b1;
      end
    join_none
    env.cycles(2000);
    check(!deleted, "SQ delete answered while a CQE of the SQ was parked");

    // the host drains CQ 2 again
    cq2.poll_period = 1;
    cq2.next_poll   = 0;
    env.sw.next_any = 0;
    wait_cqe(0, 2, 2, target, e);
    if (e != null)
      check(e.status == mk_status(SCT_GENERIC, SC_ABORT_REQUESTED), $sformatf(
            "aborted command completed with status 0x%04h after the SQ delete", e.status));
    wait_cycles_until(deleted, 100000, "SQ delete response");
    check(del_rc == CR_OK, $sformatf("SQ delete answered %s", del_rc.name()));
    env.sw.remove_sq(0, 2);
    finish();
  endtask

  // tests: host errors

  // a read error on an SQE of function 1, then a controller reset clears CFS
  task automatic t_fetch_error();
    int unsigned csts;
    longint cycle;
    tb_cqe e;
    int cid;
    split_funcs(2);
    up(0);
    up(1);
    create_cq(1, 2, 64, 1);
    create_sq(1, 2, 64, 2);
    fork
      stream(0, 1, 1, 40, 8);
    join_none
    stream(1, 2, 2, 4, 2);
    env.host.add_error(sq_base(1, 2) + 64 * 6, 64, 1'b1, 1'b0);
    for (int i = 0; i < 6; i++) void'(io(1, 2, 1'b0, 8));
    wait_evt_valid(1, EVT_FATAL, cycle);
    env.cycles(2000);
    env.read32(1, 32'h1C, csts);
    check(csts[1], "CSTS.CFS not set after an SQE read error");
    env.read32(0, 32'h1C, csts);
    check(!csts[1], "CSTS.CFS of function 0 set by an error of function 1");

    // nothing more is fetched for the function
    void'(io(1, 1, 1'b0, 8));
    env.cycles(3000);
    env.write32(1, 32'h14, CC_DISABLE);
    forget(1);
    wait_evt_valid(1, EVT_RESET_DONE, cycle);
    env.read32(1, 32'h1C, csts);
    check(csts == 0, $sformatf("CSTS reads 0x%08h after the reset", csts));
    reenable(1);
    namespace(1);
    create_cq(1, 1, 64, 1);
    create_sq(1, 1, 64, 1);
    cid = io(1, 1, 1'b1, 8);
    wait_cqe(1, 1, 1, cid, e);
    finish();
  endtask

  // a write error on a CQE of function 1
  task automatic t_cqe_error();
    int unsigned csts;
    longint cycle;
    split_funcs(2);
    up(0);
    up(1);
    create_cq(1, 3, 16, 1);
    create_sq(1, 3, 16, 3);
    fork
      stream(0, 1, 1, 40, 8);
    join_none
    // slots 2 and 3 share a 32-byte beat, so both of their writes fail
    env.host.add_error(cq_base(1, 3) + 16 * 2, 16, 1'b0, 1'b1);
    for (int i = 0; i < 5; i++) void'(flush_cmd(1, 3));
    wait_evt_valid(1, EVT_FATAL, cycle);
    env.cycles(2000);
    env.read32(1, 32'h1C, csts);
    check(csts[1], "CSTS.CFS not set after a CQE write error");
    env.read32(0, 32'h1C, csts);
    check(!csts[1], "CSTS.CFS of function 0 set by an error of function 1");
    check(ocn_model_msix_sent(1, 1) == 3, $sformatf(
          "%0d MSI-X writes for five CQEs with two failed, expected 3", ocn_model_msix_sent(1, 1)));
    env.write32(1, 32'h14, CC_DISABLE);
    forget(1);
    wait_evt_valid(1, EVT_RESET_DONE, cycle);
    reenable(1);
    finish();
  endtask

  // list read errors, and a data write error that skips the remaining chunks
  task automatic t_xfer_errors();
    longint unsigned pages[$];
    longint unsigned lists[$];
    tb_cqe e;
    int cid;
    up(0);

    // list read error on a write, in the second entry of a chained list page
    pages_for(0, 32768, pages);
    lists.push_back(list_page() + 64'hFF0);
    lists.push_back(list_page());
    env.host.add_error(lists[1] + 8, 8, 1'b1, 1'b0);
    cid = post_rw(0, 1, 1'b1, pages, 0, 64, lists);
    wait_cqe(0, 1, 1, cid, e);
    if (e != null)
      check(e.status == mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR), $sformatf(
            "write with a list read error completed with status 0x%04h", e.status));

    // data write error in the first page of a 32 KB read
    pages_for(0, 32768, pages);
    lists.delete();
    lists.push_back(list_page());
    env.host.add_error(pages[0] + 64'h100, 64'h20, 1'b0, 1'b1);
    cid = post_rw(0, 1, 1'b0, pages, 0, 64, lists);
    wait_cqe(0, 1, 1, cid, e);
    if (e != null)
      check(e.status == mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR), $sformatf(
            "read with a data write error completed with status 0x%04h", e.status));

    // data read error in the last page of a 32 KB write
    pages_for(0, 32768, pages);
    lists.delete();
    lists.push_back(list_page());
    env.host.add_error(pages[7] + 64'hFE0, 64'h20, 1'b1, 1'b0);
    cid = post_rw(0, 1, 1'b1, pages, 0, 64, lists);
    wait_cqe(0, 1, 1, cid, e);
    if (e != null)
      check(e.status == mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR), $sformatf(
            "write with a data read error completed with status 0x%04h", e.status));
    stream(0, 1, 1, 6, 3);
    finish();
  endtask

  // an MSI-X write answered with an error raises an event and nothing else
  task automatic t_msix_error();
    tb_cqe e;
    int cid;
    up(0);
    msix_vector(0, 2, 1'b0);
    create_cq(0, 2, 16, 2);
    create_sq(0, 2, 16, 2);
    env.host.add_error(MSIX_BASE + 16 * 2, 4, 1'b0, 1'b1);
    for (int i = 0; i < 3; i++) begin
      cid = flush_cmd(0, 2);
      wait_cqe(0, 2, 2, cid, e);
    end
    env.wait_idle();
    check(ocn_model_events_seen(0, int'(EVT_MSIX_ERROR)) == 3, $sformatf(
          "%0d MSI-X error events, expected 3", ocn_model_events_seen(0, int'(EVT_MSIX_ERROR))));
    stream(0, 1, 1, 4, 2);
    finish();
  endtask

  // admin data of 12 KB with PRP2 as a list and of 8 KB with PRP2 as a page,
  // sent by firmware in 4 KB transfers
  task automatic admin_log(int length, int offset);
    longint unsigned pages[$];
    longint unsigned lists[$];
    longint unsigned prp1;
    longint unsigned prp2;
    baddr_t buf_base = 32'hC000_0000 + baddr_t'(length * 4);
    adm_cmd_t a;
    tb_cqe e;
    int cid = new_cid();
    pages_for(offset, length, pages);
    lists.push_back(list_page());
    make_prps(pages, offset, length, lists, prp1, prp2);
    env.sw.post(0, 0, sqe(8'h02, cid, 32'hFFFF_FFFF, prp1, prp2, 32'h02 | 32'(length / 4 - 1) << 16
                ));
    for (int n = 0; n < 40000 && env.fw.manual_q.size() == 0 && !failed(); n++)
      @(posedge env.sys.clk);
    if (env.fw.manual_q.size() == 0) begin
      tb_fail("Get Log Page did not reach firmware");
      return;
    end
    a = env.fw.manual_q.pop_front();
    for (int i = 0; i < length; i++)
      env.bufm.sw_write(longint'(buf_base) + longint'(i), 8'(i * 11 + 3));
    for (int part = 0; part < length; part += 4096) begin
      int logged = env.fw.done_log.size();
      env.fw.xfer_q.push_back(env.fw.make_xfer(
                              a.tag, DIR_B2H, part, 4096, length, buf_base + baddr_t'(part)));
      for (int n = 0; n < 40000 && env.fw.done_log.size() == logged && !failed(); n++)
      @(posedge env.sys.clk);
      check(env.fw.done_log.size() > logged && env.fw.done_log[$].code == XD_OK, $sformatf(
            "Get Log Page transfer at %0d not done OK", part));
    end
    env.fw.xfer_q.push_back(env.fw.make_cpl(a.tag, 32'd0, 32'd0, STATUS_OK));
    wait_cqe(0, 0, 0, cid, e);
    if (e != null) check(e.status == STATUS_OK, $sformatf("Get Log Page status 0x%04h", e.status));
  endtask

  task automatic t_admin_xfer_len();
    enable(0);
    env.fw.manual = 1'b1;
    admin_log(12288, 0);
    admin_log(8192, 0);
    admin_log(12288, 32'h800);
    env.fw.manual = 1'b0;
    finish();
  endtask

  // tests: interrupts and events

  task automatic cqes_on(int func, int sq, int count);
    for (int i = 0; i < count; i++) void'(flush_cmd(func, sq));
  endtask

  task automatic t_coalescing();
    up(0);
    ctl_ok(CTL_TICK, 0, 0, 64'd200);
    for (int v = 2; v <= 5; v++) msix_vector(0, v, 1'b0);
    // vector 1: four CQEs per interrupt and 40 ticks, vector 2 the same but disabled,
    // vector 3 shared by two CQs at two per interrupt, vector 4 with time 0, and the admin vector
    ctl_ok(CTL_VEC_COAL, 0, 1, 64'h2803);
    ctl_ok(CTL_VEC_COAL, 0, 2, 64'h1_2803);
    ctl_ok(CTL_VEC_COAL, 0, 3, 64'h2801);
    ctl_ok(CTL_VEC_COAL, 0, 4, 64'h0007);
    ctl_ok(CTL_VEC_COAL, 0, 0, 64'h2807);
    create_cq(0, 2, 64, 2);
    create_sq(0, 2, 64, 2);
    create_cq(0, 3, 64, 3);
    create_sq(0, 3, 64, 3);
    create_cq(0, 4, 64, 3);
    create_sq(0, 4, 64, 4);
    create_cq(0, 5, 64, 4);
    create_sq(0, 5, 64, 5);
    env.wait_idle();

    // thresholds, then the timer for what is left
    cqes_on(0, 1, 8);
    cqes_on(0, 2, 5);
    cqes_on(0, 3, 1);
    cqes_on(0, 4, 1);
    cqes_on(0, 5, 3);
    env.wait_idle(100000);
    check(ocn_model_msix_sent(0, 1) == 2, $sformatf(
          "vector 1 sent %0d writes for 8 CQEs", ocn_model_msix_sent(0, 1)));
    check(ocn_model_msix_sent(0, 2) == 5, "vector 2 with coalescing disabled did not fire per CQE");
    check(ocn_model_msix_sent(0, 3) == 1, "vector 3 did not fire once for CQEs of two CQs");
    check(ocn_model_msix_sent(0, 4) == 3, "vector 4 with time 0 did not fire per CQE");
    cqes_on(0, 1, 2);
    env.wait_idle(100000);
    check(ocn_model_msix_sent(0, 1) == 3, "the timer of vector 1 did not fire");

    // the admin CQ fires at once whatever its vector's settings
    for (int i = 0; i < 3; i++) admin_ok(0, sqe(8'h0A, new_cid(), 0, 0, 0, 32'h7));
    env.wait_idle();
    finish();
  endtask

  // settings of vector 1 changed while its timer runs, at 200 cycles a tick
  task automatic t_coalescing_change();
    tb_cqe e;
    int sent;
    up(0);
    ctl_ok(CTL_TICK, 0, 0, 64'd200);
    ctl_ok(CTL_VEC_COAL, 0, 1, 64'h0A03);
    env.wait_idle();

    // from 10 ticks to 30, so the timer runs out on the new time
    timer_started();
    ctl_ok(CTL_VEC_COAL, 0, 1, 64'h1E03);
    env.cycles(10 * 200 + 2048 + 256);
    check(ocn_model_msix_sent(0, 1) == 0, "vector 1 fired on the time it had before the change");
    env.wait_idle();
    check(ocn_model_msix_sent(0, 1) == 1, "the timer of vector 1 did not fire on its new time");

    // to time 0, so the sweep fires the running timer without another CQE
    timer_started();
    ctl_ok(CTL_VEC_COAL, 0, 1, 64'h0003);
    env.cycles(2048 + 1024);
    check(ocn_model_msix_sent(0, 1) == 2, "the running timer of vector 1 did not fire when its time became 0");
    env.wait_idle();

    // A CQE held at its B response until after the change fires at once and
    // clears the running timer, which the sweep may have fired first.
    ctl_ok(CTL_VEC_COAL, 0, 1, 64'h1E03);
    timer_started();
    env.host.b_hold = 1'b1;
    wait_cqe(0, 1, 1, flush_cmd(0, 1), e);
    ctl_ok(CTL_VEC_COAL, 0, 1, 64'h0003);
    env.host.b_hold = 1'b0;
    env.wait_idle();
    sent = ocn_model_msix_sent(0, 1);
    check(sent == 3 || sent == 4, $sformatf("vector 1 sent %0d writes in all, expected 3 or 4", sent));

    // the count starts again from 0, so four CQEs fire once on the threshold
    ctl_ok(CTL_VEC_COAL, 0, 1, 64'h1E03);
    cqes_on(0, 1, 4);
    env.wait_idle();
    check(ocn_model_msix_sent(0, 1) == sent + 1, $sformatf(
          "vector 1 sent %0d writes for four CQEs after the clear, expected 1",
          ocn_model_msix_sent(0, 1) - sent));
    finish();
  endtask

  // One CQE on vector 1, waited for well past its B response, which starts
  // the timer. The host returns B at most 667 cycles after the write.
  task automatic timer_started();
    tb_cqe e;
    wait_cqe(0, 1, 1, flush_cmd(0, 1), e);
    env.cycles(1000);
  endtask

  // timers of many vectors run out while another vector takes a CQE stream
  task automatic t_coalescing_sweep();
    up(0);
    ctl_ok(CTL_TICK, 0, 0, 64'd100);
    ctl_ok(CTL_VEC_COAL, 0, 1, 64'h1_0000);
    for (int q = 2; q <= 9; q++) begin
      msix_vector(0, q, 1'b0);
      ctl_ok(CTL_VEC_COAL, 0, q, 64'h01FF);
      create_cq(0, q, 16, q);
      create_sq(0, q, 16, q);
    end
    for (int round = 0; round < 3; round++) begin
      bit streamed = 1'b0;
      fork
        begin
          for (int i = 0; i < 60 && !failed(); i++) begin
            void'(flush_cmd(0, 1));
            env.cycles(20);
          end
          streamed = 1'b1;
        end
      join_none
      env.cycles(600);
      for (int q = 2; q <= 9; q++) void'(flush_cmd(0, q));
      wait_cycles_until(streamed, 200000, "stream end");
      env.wait_idle(100000);
    end
    for (int q = 2; q <= 9; q++)
      check(ocn_model_msix_sent(0, q) == 3, $sformatf(
            "vector %0d sent %0d writes, expected 3", q, ocn_model_msix_sent(0, q)));
    finish();
  endtask

  // coalesced firings while masked by the entry, the function mask and MSI-X enable
  task automatic t_coalescing_mask();
    longint unsigned value;
    up(0);
    ctl_ok(CTL_TICK, 0, 0, 64'd100);
    ctl_ok(CTL_VEC_COAL, 0, 1, 64'h0501);
    env.wait_idle();

    env.write32(0, 32'h801C, 1);
    cqes_on(0, 1, 2);
    env.wait_idle();
    env.read64(0, 32'hC000, value);
    check(value == 64'h2, $sformatf("PBA reads 0x%016h after a masked threshold", value));
    env.write32(0, 32'h801C, 0);
    env.wait_idle();
    check(ocn_model_msix_sent(0, 1) == 1, "unmask did not send the pending write");

    // the timer runs out under the function mask
    env.sys.func_mask[0] <= 1'b1;
    env.cycles(2100);
    begin
      tb_cqe e;
      int cid = flush_cmd(0, 1);
      wait_cqe(0, 1, 1, cid, e);
    end
    env.cycles(3500);
    env.read64(0, 32'hC000, value);
    check(value == 64'h2, $sformatf("PBA reads 0x%016h after a timer under the function mask", value
          ));
    env.sys.func_mask[0] <= 1'b0;
    env.cycles(2100);
    env.wait_idle();
    check(ocn_model_msix_sent(0, 1) == 2, "clearing the function mask sent no write");

    env.sys.msix_en[0] <= 1'b0;
    env.cycles(2100);
    cqes_on(0, 1, 2);
    env.wait_idle();
    env.sys.msix_en[0] <= 1'b1;
    env.cycles(2100);
    env.wait_idle();
    check(ocn_model_msix_sent(0, 1) == 3, "enabling MSI-X sent no write");
    finish();
  endtask

  // invalid doorbells as events, and firmware answering an AER with one
  task automatic t_db_events();
    tb_cqe e;
    int aer;
    int taken;
    up(0);
    create_cq(0, 2, 8, 1);
    create_sq(0, 2, 8, 2);
    env.fw.manual = 1'b1;
    aer = new_cid();
    env.sw.post(0, 0, sqe(8'h0C, aer, 0, 0, 0));
    for (int n = 0; n < 20000 && env.fw.manual_q.size() == 0 && !failed(); n++)
      @(posedge env.sys.clk);

    // no such queue, beyond the size, head past the tail, and an SQ tail on the CQ head doorbell
    taken = env.fw.evt_log.size();
    env.write32(0, 32'h1000 + 8 * 6, 1);
    env.cycles(300);
    env.write32(0, 32'h1000 + 8 * 2, 9);
    env.cycles(300);
    env.write32(0, 32'h1000 + 8 * 2 + 4, 3);
    env.cycles(300);
    for (int i = 0; i < 5; i++) void'(flush_cmd(0, 2, 1'b0));
    env.write32(0, 32'h1000 + 8 * 2 + 4, env.sw.sqs[env.sw.key(0, 2)].tail);
    env.cycles(300);
    check(env.fw.evt_log.size() == taken + 4, $sformatf(
          "%0d doorbell events, expected 4", env.fw.evt_log.size() - taken));

    // firmware answers the AER with the first: error type, Invalid Doorbell Register
    if (env.fw.manual_q.size() > 0 && env.fw.evt_log.size() > taken) begin
      adm_cmd_t a = env.fw.manual_q.pop_front();
      evt_t first = env.fw.evt_log[taken];
      logic [31:0] dw0 = {8'd0, 8'h01, 7'd0, first.info[13:12] != 2'd0, 8'h00};
      env.fw.xfer_q.push_back(env.fw.make_cpl(a.tag, dw0, first.info, STATUS_OK));
      wait_cqe(0, 0, 0, aer, e);
      if (e != null)
        check(e.dw0 == dw0 && e.dw1 == first.info, $sformatf(
              "AER completed with 0x%08h 0x%08h", e.dw0, e.dw1));
    end
    env.fw.manual = 1'b0;
    void'(env.sw.ring_sq(0, 2));
    finish();
  endtask

endclass
