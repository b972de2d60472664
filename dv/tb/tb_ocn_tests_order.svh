class tb_ocn_tests_order extends tb_ocn_tests_reset;

  function new(tb_ocn_env env);
    super.new(env);
  endfunction

  function bit owns_order(string name);
    case (name)
      "top_sq_delete_race", "top_reset_fetch_hold", "top_reset_list_hold", "top_reset_edges",
          "top_double_errors", "top_sgl_ahead_error", "top_flr_aw_hold", "top_flr_b_hold",
          "top_coalescing_b_hold", "top_coalescing_aw_hold":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_order(string name);
    case (name)
      "top_sq_delete_race": t_sq_delete_race();
      "top_reset_fetch_hold": t_reset_fetch_hold();
      "top_reset_list_hold": t_reset_list_hold();
      "top_reset_edges": t_reset_edges();
      "top_double_errors": t_double_errors();
      "top_sgl_ahead_error": t_sgl_ahead_error();
      "top_flr_aw_hold": t_flr_aw_hold();
      "top_flr_b_hold": t_flr_b_hold();
      "top_coalescing_b_hold": t_coalescing_b_hold();
      "top_coalescing_aw_hold": t_coalescing_aw_hold();
      default: tb_fail($sformatf("unknown test \"%s\"", name));
    endcase
  endtask

  // Requests are queued between clock edges, so each model offers its request
  // in the cycle after the next edge whatever order the edge runs them in.
  task automatic to_negedge(int count = 1);
    repeat (count) @(negedge env.sys.clk);
  endtask

  function longint write_cycle(tb_bar_op op);
    return op.aw_cycle > op.w_cycle ? op.aw_cycle : op.w_cycle;
  endfunction

  // tests: SQ delete against tail doorbells

  // The tail doorbell of SQ 2 lands at each cycle from 16 before to 16 after
  // the delete request, with two earlier entries still being fetched. SQ 1
  // runs alongside.
  task automatic t_sq_delete_race();
    ctl_rc_e rc;
    bit del_done;
    tb_bar_op db;
    int offsets[int];
    int retries[int];
    int leads[$];
    int missing;
    env.fw.stall_pct = 0;
    up(0);
    create_cq(0, 2, 64, 1);
    fork
      stream(0, 1, 1, 400, 4);
    join_none

    for (int lead = -16; lead <= 16; lead++) leads.push_back(lead);
    while (leads.size() > 0 && !failed()) begin
      int lead = leads.pop_front();
      longint delete_cycle;
      int offset;
      create_sq(0, 2, 16, 2);
      for (int i = 0; i < 2; i++) void'(flush_cmd(0, 2, 1'b0));
      void'(env.sw.ring_sq(0, 2));
      for (int i = 0; i < 3; i++) void'(io(0, 2, i % 2 == 1, 1, 1'b0));
      to_negedge(20 + lead % 5);

      del_done = 1'b0;
      if (lead < 0) begin
        db = env.sw.ring_sq(0, 2);
        to_negedge(-lead);
      end
      fork
        begin
          env.fw.ctl(CTL_SQ_DELETE, 0, 2, 0, 0, rc);
          del_done = 1'b1;
        end
      join_none
      if (lead >= 0) begin
        to_negedge(lead);
        db = env.sw.ring_sq(0, 2);
      end
      wait_cycles_until(del_done, 200000, "SQ delete response");
      delete_cycle = env.fw.last_ctl_cycle;
      env.wait_op(db);
      check(rc == CR_OK, $sformatf("SQ delete answered %s", rc.name()));
      offset = int'(write_cycle(db) - delete_cycle);
      offsets[offset] = 1;
      $display("sq_delete_race: doorbell %0d cycles from the delete request", offset);

      // another BAR access can hold the doorbell back a cycle, so a missed offset is tried again
      if (!offsets.exists(lead) && lead >= -8 && lead <= 8 && ++retries[lead] <= 4) leads.push_back(lead);
      env.sw.remove_sq(0, 2);
      env.cycles(400);
    end

    missing = 0;
    for (int offset = -8; offset <= 8; offset++) if (!offsets.exists(offset)) missing++;
    check(missing == 0, $sformatf(
          "%0d doorbell offsets from -8 to 8 cycles around the delete were not reached", missing));
    stop[0] = 1'b1;
    create_sq(0, 2, 16, 2);
    for (int i = 0; i < 4; i++) void'(io(0, 2, i % 2 == 0, 8));
    finish();
  endtask

  // tests: fetch reads queued at the host port when a reset starts

  // SQE fetch reads of function 1 on four SQs wait behind ARREADY held low
  // when its reset starts. Once ARREADY rises at most two of them may issue.
  task automatic hold_fetches_and_reset(bit flr, output int late_reads);
    ctl_rc_e rc;
    bit flr_done = 1'b0;
    bit queued = 1'b0;
    longint start_cycle;
    int resets = events_of(1, EVT_RESET_DONE);
    late_reads = 0;

    env.host.ar_hold = 1'b1;
    for (int q = 1; q <= 4; q++) for (int i = 0; i < 6; i++) void'(flush_cmd(1, q, 1'b0));
    for (int q = 1; q <= 4; q++) env.wait_op(env.sw.ring_sq(1, q));
    for (int i = 0; i < 4; i++) void'(flush_cmd(0, 1));
    for (int n = 0; n < 400; n++) begin
      @(posedge env.sys.clk);
      if (env.host.vif.arvalid && int'(env.host.vif.aruser) == 1) queued = 1'b1;
    end
    check(queued, "no fetch read of function 1 waited at the host port");

    if (flr) begin
      fork
        begin
          env.fw.ctl(CTL_FLR, 1, 0, 0, 0, rc);
          flr_done = 1'b1;
        end
      join_none
      @(posedge env.sys.clk);
      while (env.fw.ctl_q.size() > 0) @(posedge env.sys.clk);
      start_cycle = env.fw.last_ctl_cycle;
    end else begin
      tb_bar_op op = env.bar.write32(1, 32'h14, CC_DISABLE);
      env.wait_op(op);
      start_cycle = write_cycle(op);
    end
    forget(1);
    env.cycles(200);
    env.host.ar_hold = 1'b0;

    while (!failed()) begin
      @(posedge env.sys.clk);
      if (env.host.vif.arvalid && env.host.vif.arready && int'(env.host.vif.aruser) == 1 &&
          env.cycle > start_cycle + 8 && env.host.vif.araddr >= sq_base(1, 1) &&
          env.host.vif.araddr < sq_base(1, 5))
        late_reads++;
      if (flr ? flr_done : events_of(1, EVT_RESET_DONE) != resets) break;
      if (env.cycle > start_cycle + 200000) begin
        tb_fail($sformatf("the %s of function 1 did not end", flr ? "FLR" : "controller reset"));
        return;
      end
    end
    if (flr) check(rc == CR_OK, $sformatf("FLR answered %s", rc.name()));
    check(late_reads <= 2, $sformatf(
          "%0d SQE fetch reads of function 1 issued after its %s started, at most 2 may",
          late_reads,
          flr ? "FLR" : "controller reset"
          ));
  endtask

  task automatic four_queues(int func);
    for (int q = 2; q <= 4; q++) begin
      create_cq(func, q, 32, 1);
      create_sq(func, q, 32, q);
    end
  endtask

  task automatic t_reset_fetch_hold();
    int late_crst;
    int late_flr;
    env.fw.stall_pct = 0;
    split_funcs(2);
    up(0);
    up(1, 32, 32);
    four_queues(1);
    stream(1, 1, 1, 4, 2);
    env.wait_idle();

    hold_fetches_and_reset(1'b0, late_crst);
    reenable(1);
    namespace(1);
    create_cq(1, 1, 32, 1);
    create_sq(1, 1, 32, 1);
    four_queues(1);
    stream(1, 1, 1, 4, 2);
    env.wait_idle();

    hold_fetches_and_reset(1'b1, late_flr);
    $display("measure: reads_after_reset_start controller_reset=%0d flr=%0d limit=2", late_crst,
             late_flr);
    up(1, 32, 32);
    fork
      stream(0, 1, 1, 8, 4);
      stream(1, 1, 1, 8, 4);
    join
    finish();
  endtask

  // tests: list reads queued at the host port when a reset starts

  // a read of 16 KB from PRP1 offset 0x800, so its first chunk needs the list
  function int prp_list_read(int func);
    longint unsigned pages[$];
    longint unsigned lists[$];
    pages_for(32'h800, 16384, pages);
    lists.push_back(list_page());
    return post_rw(func, 1, 1'b0, pages, 32'h800, 32, lists, 1'b0);
  endfunction

  // a read of 4 KB through a Last Segment of four data blocks, so the first
  // chunk waits for the segment read
  function int sgl_segment_read(int func);
    longint unsigned segment = list_page() + 64'h40;
    longint unsigned page = data_page();
    logic [511:0] s;
    int cid = new_cid();
    for (int k = 0; k < 4; k++) begin
      logic [127:0] d = '0;
      d[63:0] = page + 64'h400 * longint'(k);
      d[95:64] = 32'h400;
      for (int i = 0; i < 16; i++) env.host.sw_write(segment + 16 * longint'(k) + longint'(i), d[8*i+:8]);
    end
    s = sqe(8'h02, cid, 1, segment, {32'h3000_0000, 32'h40}, 32'(cid * 16), 0, 7, 1);
    env.sw.post(func, 1, s, 1'b0);
    return cid;
  endfunction

  function bit list_read(int func);
    return env.host.vif.arvalid && int'(env.host.vif.aruser) == func &&
        env.host.vif.araddr >= LIST_BASE && env.host.vif.araddr < LIST_BASE + 64'h1000_0000;
  endfunction

  // Reads of function 1 are held at the back end until ARREADY is low, then
  // released, so their PRP list and SGL segment reads wait at the host port
  // when the reset starts. At most two host reads of function 1 may have
  // their AR handshake more than 8 cycles after the start.
  task automatic hold_lists_and_reset(bit flr, output int late_lists, output int late_reads);
    ctl_rc_e rc;
    bit flr_done = 1'b0;
    bit queued = 1'b0;
    longint start_cycle;
    int resets = events_of(1, EVT_RESET_DONE);
    int count = 0;
    int n = 0;
    late_lists = 0;
    late_reads = 0;

    env.be.hold[1] = 1'b1;
    for (int i = 0; i < 6; i++) begin
      void'(prp_list_read(1));
      count++;
      if (i % 2 == 1) begin
        void'(sgl_segment_read(1));
        count++;
      end
    end
    env.wait_op(env.sw.ring_sq(1, 1));
    while (env.be.held.size() < count && !failed()) begin
      @(posedge env.sys.clk);
      if (++n > 20000) begin
        tb_fail($sformatf("%0d of %0d commands of function 1 reached the back end", env.be.held.size(),
                          count));
        return;
      end
    end

    env.host.ar_hold = 1'b1;
    env.be.hold[1] = 1'b0;
    env.be.release_held(1);
    for (int i = 0; i < 400; i++) begin
      @(posedge env.sys.clk);
      if (list_read(1)) queued = 1'b1;
    end
    check(queued, "no list read of function 1 waited at the host port");

    if (flr) begin
      fork
        begin
          env.fw.ctl(CTL_FLR, 1, 0, 0, 0, rc);
          flr_done = 1'b1;
        end
      join_none
      @(posedge env.sys.clk);
      while (env.fw.ctl_q.size() > 0) @(posedge env.sys.clk);
      start_cycle = env.fw.last_ctl_cycle;
    end else begin
      tb_bar_op op = env.bar.write32(1, 32'h14, CC_DISABLE);
      env.wait_op(op);
      start_cycle = write_cycle(op);
    end
    forget(1);
    env.cycles(200);
    env.host.ar_hold = 1'b0;

    while (!failed()) begin
      @(posedge env.sys.clk);
      if (env.host.vif.arvalid && env.host.vif.arready && env.cycle > start_cycle + 8 &&
          int'(env.host.vif.aruser) == 1) begin
        late_reads++;
        if (list_read(1)) late_lists++;
      end
      if (flr ? flr_done : events_of(1, EVT_RESET_DONE) != resets) break;
      if (env.cycle > start_cycle + 200000) begin
        tb_fail($sformatf("the %s of function 1 did not end", flr ? "FLR" : "controller reset"));
        return;
      end
    end
    if (flr) check(rc == CR_OK, $sformatf("FLR answered %s", rc.name()));
    check(late_reads <= 2, $sformatf(
          "%0d host reads of function 1 issued after its %s started, %0d of them list reads, at most 2 may",
          late_reads,
          flr ? "FLR" : "controller reset",
          late_lists
          ));
  endtask

  // reads with lists and segments on function 1, each checked by the model
  task automatic list_reads(int func, int count);
    tb_cq c = cq_of(func, 1);
    int base = c.consumed;
    for (int i = 0; i < count; i++) begin
      if (i % 3 == 2) void'(sgl_segment_read(func));
      else void'(prp_list_read(func));
    end
    env.wait_op(env.sw.ring_sq(func, 1));
    for (int n = 0; c.consumed - base < count && !failed(); n++) begin
      @(posedge env.sys.clk);
      if (n > 200000) begin
        void'(ocn_model_pending());
        tb_fail($sformatf("%0d of %0d reads of function %0d completed, waiting for: %s",
                          c.consumed - base, count, func, ocn_model_pending_text()));
        return;
      end
    end
  endtask

  task automatic t_reset_list_hold();
    int late_lists[2];
    int late_reads[2];
    int earlier;
    env.fw.stall_pct = 0;
    split_funcs(2);
    up(0);
    up(1, 32, 32);
    list_reads(1, 6);
    env.wait_idle();

    // function 0 streams reads and writes throughout, and its CQEs and data are checked by the model
    stop[0] = 1'b0;
    earlier = cq_of(0, 1).consumed;
    fork
      stream(0, 1, 1, 1000000, 4);
    join_none

    hold_lists_and_reset(1'b0, late_lists[0], late_reads[0]);
    reenable(1);
    namespace(1);
    create_cq(1, 1, 32, 1);
    create_sq(1, 1, 32, 1);
    list_reads(1, 6);

    hold_lists_and_reset(1'b1, late_lists[1], late_reads[1]);
    up(1, 32, 32);
    list_reads(1, 9);
    stop[0] = 1'b1;
    $display("measure: reads_after_reset_start controller_reset=%0d (list %0d) flr=%0d (list %0d) limit=2",
             late_reads[0], late_lists[0], late_reads[1], late_lists[1]);
    check(cq_of(0, 1).consumed - earlier > 20, $sformatf(
          "function 0 completed only %0d commands through the resets of function 1",
          cq_of(0, 1).consumed - earlier));
    env.wait_idle();
    finish();
  endtask

  // tests: controller reset and FLR meeting at their edges

  // cycle of the reset done event of the function, watched until stop_watch
  longint evt_cycle;
  bit stop_watch;

  task automatic watch_reset_done(int func);
    evt_cycle = -1;
    while (!stop_watch && !failed()) begin
      @(posedge env.sys.clk);
      if (evt_cycle < 0 && env.fw.vif.evt_valid && env.fw.vif.evt.etype == EVT_RESET_DONE &&
          int'(env.fw.vif.evt.func) == func)
        evt_cycle = env.cycle;
    end
  endtask

  // function 1 idle and enabled again after each round
  task automatic idle_again(bit after_flr);
    if (after_flr) up(1, 16, 16);
    else begin
      reenable(1);
      namespace(1);
      create_cq(1, 1, 16, 1);
      create_sq(1, 1, 16, 1);
    end
    stream(1, 1, 1, 2, 1);
    env.wait_idle();
  endtask

  task automatic t_reset_edges();
    tb_bar_op op;
    longint span;
    longint done_cycle;
    int outcome[int];
    int took_over_late;
    int ran_after_early;
    env.fw.stall_pct = 0;
    env.be.stall_pct = 0;
    split_funcs(2);
    up(0);
    up(1, 16, 16);
    stream(1, 1, 1, 4, 2);
    env.wait_idle();

    // length of a controller reset of the idle function, CC write to event
    op = env.bar.write32(1, 32'h14, CC_DISABLE);
    env.wait_op(op);
    forget(1);
    wait_evt_valid(1, EVT_RESET_DONE, done_cycle);
    span = done_cycle - write_cycle(op);
    idle_again(1'b0);

    // an FLR accepted at each cycle from 16 before to 4 after the reset done event
    for (int k = -16; k <= 4 && !failed(); k++) begin
      ctl_rc_e rc;
      bit flr_done = 1'b0;
      int resets = events_of(1, EVT_RESET_DONE);
      int flush_be = env.be.flush_count;
      int flush_adm = env.fw.adm_flush_count;
      longint flr_cycle;
      longint offered;
      bit took_over;
      stop_watch = 1'b0;
      fork
        watch_reset_done(1);
      join_none
      to_negedge();
      op = env.bar.write32(1, 32'h14, CC_DISABLE);
      env.wait_op(op);
      forget(1);
      while (env.cycle + 2 < write_cycle(op) + span + longint'(k) && !failed()) to_negedge();
      offered = env.cycle + 1;
      fork
        begin
          env.fw.ctl(CTL_FLR, 1, 0, 0, 0, rc);
          flr_done = 1'b1;
        end
      join_none
      wait_cycles_until(flr_done, 200000, "FLR response");
      flr_cycle = env.fw.last_ctl_cycle;
      check(rc == CR_OK, $sformatf("FLR answered %s", rc.name()));
      env.cycles(100);
      stop_watch = 1'b1;
      took_over = events_of(1, EVT_RESET_DONE) == resets;
      check(env.be.flush_count - flush_be == (took_over ? 1 : 2) &&
            env.fw.adm_flush_count - flush_adm == (took_over ? 1 : 2), $sformatf(
            "FLR %0d cycles from the reset's event: %0d and %0d flush markers, %s",
            k,
            env.be.flush_count - flush_be,
            env.fw.adm_flush_count - flush_adm,
            took_over ? "taken over" : "run after"
            ));
      outcome[k] = took_over ? 1 : 2;
      $display("reset_edges: FLR offered at %0d, handshake at %0d, reset done event at %0d, %s",
               offered, flr_cycle, evt_cycle, took_over ? "taken over" : "run after");
      idle_again(1'b1);
    end

    // once one FLR has run after the reset, a later one must not take it over
    took_over_late = 0;
    ran_after_early = 0;
    foreach (outcome[k])
    if (outcome[k] == 1 && outcome.exists(k - 1) && outcome[k-1] == 2) took_over_late++;
    check(took_over_late == 0, "an FLR took over a reset that an earlier FLR had run after");
    foreach (outcome[k]) if (outcome[k] == 2) ran_after_early++;
    check(ran_after_early > 0 && ran_after_early < outcome.size(),
          "the FLRs did not cross the end of the controller reset");

    // the first access after an FLR response writes AQA, and the enable is
    // then cut short by a controller reset
    flr_then_access(1'b0);
    // the first access after an FLR response sets CC.EN with AQA still 0,
    // and the refused enable is left by a controller reset
    flr_then_access(1'b1);
    stream(1, 1, 1, 4, 2);
    finish();
  endtask

  task automatic flr_then_access(bit enable_first);
    ctl_rc_e rc;
    bit flr_done = 1'b0;
    tb_bar_op op;
    longint rsp_cycle;
    longint done_cycle;
    int resets;
    fork
      begin
        env.fw.ctl(CTL_FLR, 1, 0, 0, 0, rc);
        flr_done = 1'b1;
      end
    join_none
    forget(1);
    to_negedge();
    while (!failed() && !(env.fw.vif.ctl_rsp_valid && env.fw.vif.ctl_rsp.op == CTL_FLR &&
                          int'(env.fw.vif.ctl_rsp.func) == 1)) begin
      to_negedge();
      if (env.cycle > 400000) begin
        tb_fail("no FLR response");
        return;
      end
    end
    rsp_cycle = env.cycle + 1;
    if (enable_first) op = env.bar.write32(1, 32'h14, CC_ENABLE);
    else op = env.bar.write32(1, 32'h24, 32'h000F_000F);
    env.wait_op(op);
    wait_cycles_until(flr_done, 1000, "FLR response");
    check(rc == CR_OK, $sformatf("FLR answered %s", rc.name()));
    check(op.aw_cycle == rsp_cycle + 1, $sformatf(
          "the write offered after the FLR response handshake at %0d had its AW at %0d",
          rsp_cycle,
          op.aw_cycle
          ));

    resets = events_of(1, EVT_RESET_DONE);
    if (enable_first) begin
      void'(env.sw.add_sq(1, 0, ASQ_BASE + 64'h1000, 16));
      void'(env.sw.add_cq(1, 0, ACQ_BASE + 64'h1000, 16));
      env.cycles(50);
      env.write32(1, 32'h14, CC_DISABLE);
    end else begin
      void'(env.sw.add_sq(1, 0, ASQ_BASE + 64'h1000, 16));
      void'(env.sw.add_cq(1, 0, ACQ_BASE + 64'h1000, 16));
      env.write64(1, 32'h28, ASQ_BASE + 64'h1000);
      env.write64(1, 32'h30, ACQ_BASE + 64'h1000);
      msix_vector(1, 0, 1'b0);
      void'(env.bar.write32(1, 32'h14, CC_ENABLE));
      env.write32(1, 32'h14, CC_DISABLE);
    end
    forget(1);
    if (events_of(1, EVT_RESET_DONE) == resets) wait_evt_valid(1, EVT_RESET_DONE, done_cycle);
    if (enable_first) begin
      env.write32(1, 32'h24, 32'h000F_000F);
      env.write64(1, 32'h28, ASQ_BASE + 64'h1000);
      env.write64(1, 32'h30, ACQ_BASE + 64'h1000);
      msix_vector(1, 0, 1'b0);
    end
    reenable(1);
    namespace(1);
    create_cq(1, 1, 16, 1);
    create_sq(1, 1, 16, 1);
    stream(1, 1, 1, 2, 1);
    env.wait_idle();
  endtask

  // tests: transfers meeting two errors

  // Two errors of different kinds in one transfer. The one first in the
  // command's host data decides the status.
  task automatic t_double_errors();
    tb_ocn_tests_sgl_pi sp = new(env);
    status_t xfer_err = sp.generic(SC_DATA_XFER_ERROR);
    status_t guard_err = sp.media(SC_GUARD_CHECK);
    status_t apptag_err = sp.media(SC_APPTAG_CHECK);
    longint unsigned pages[$];
    longint unsigned lists[$];
    int cid;
    sp.bring_up(0);
    sp.pi_format(1, 1'b0, 1);

    // a list read error and a data read error on a 16 KB write, each first in turn
    for (int order = 0; order < 2; order++) begin
      sp.pages_for(0, 16384, pages);
      lists.delete();
      lists.push_back(sp.list_page());
      env.host.add_error(pages[order == 0 ? 1 : 3] + 64'h200, 32, 1'b1, 1'b0);
      env.host.add_error(lists[0] + (order == 0 ? 64'h10 : 64'h0), 8, 1'b1, 1'b0);
      cid = sp.post_rw(0, 1, 1'b1, pages, 0, 32, lists, 1'b0);
      sp.pend_func.push_back(0);
      sp.pend_sqid.push_back(1);
      sp.pend_cid.push_back(cid);
      sp.pend_want.push_back(xfer_err);
      sp.pend_what.push_back(order == 0 ? "data read error before a list read error" :
                                          "list read error before a data read error");
      void'(env.sw.ring_sq(0, 1));
      sp.settle();
    end

    // a data read error and a PI check error on writes that carry PI (8 blocks of 520 bytes)
    double_pi(sp, 1'b1, 1, -1, 3 * 520 + 100, guard_err, "guard error in block 1, read error in block 3");
    double_pi(sp, 1'b1, 6, -1, 2 * 520, xfer_err, "read error in block 2, guard error in block 6");
    double_pi(sp, 1'b1, 3, -1, 3 * 520 + 480, xfer_err, "read error in block 3 before its PI");
    double_pi(sp, 1'b1, 3, -1, 5 * 512 + 16, guard_err, "guard error in block 3, read error in the next burst");

    // a data write error and a PI check error on reads that check and strip PI
    double_pi(sp, 1'b0, 1, 3 * 512, -1, guard_err, "guard error in block 1, write error in block 3");
    double_pi(sp, 1'b0, 6, 512, -1, xfer_err, "write error in block 1, guard error in block 6");
    sp.settle();

    // two PI errors keep their block order
    begin
      tb_ocn_tests_sgl_pi::bytes_t stream;
      int unsigned ilbrt = $urandom;
      sp.pi_stream(8, 512, 1'b1, 1, ilbrt, 16'h5A5A, stream);
      sp.spoil(stream, 512, 5, sp.F_GUARD);
      sp.spoil(stream, 512, 2, sp.F_APPTAG);
      sp.pi_issue(1'b0, 2, 512, 8, sp.PRCHK_ALL, ilbrt, 32'hFFFF_5A5A, sp.L_PRP, stream, apptag_err,
                  "application tag error in block 2, guard error in block 5");
    end
    sp.settle();
    sp.finish();
  endtask

  // one PI command of 8 blocks of 512 bytes on NSID 2, with the guard of block
  // spoiled and a host error on the 32-byte beat at host data byte read_at
  // (writes) or write_at (reads, PRACT set)
  task automatic double_pi(tb_ocn_tests_sgl_pi sp, bit write, int block, int write_at, int read_at,
                           status_t want, string what);
    tb_ocn_tests_sgl_pi::bytes_t stream;
    longint unsigned pages[$];
    longint unsigned lists[$];
    longint unsigned prp1;
    longint unsigned prp2;
    logic [511:0] s;
    int unsigned ilbrt = $urandom;
    int unsigned cdw12 = write ? sp.PRCHK_ALL : sp.PRACT | sp.PRCHK_ALL;
    int host_len = write ? 8 * 520 : 8 * 512;
    int at = write ? read_at : write_at;
    sp.pi_stream(8, 512, 1'b1, 1, ilbrt, 16'h5A5A, stream);
    sp.spoil(stream, 512, block, sp.F_GUARD);
    sp.pages_for(0, host_len, pages);
    lists.push_back(sp.list_page());
    sp.make_prps(pages, 0, host_len, lists, prp1, prp2);
    if (write) sp.place_pages(pages, 0, stream);
    env.host.add_error(pages[at/4096] + longint'(at % 4096 & ~31), 32, write, !write);
    s = sp.io_sqe(write ? 8'h01 : 8'h02, 2, {prp2, prp1}, 0, 8, cdw12, ilbrt, 32'hFFFF_5A5A);
    if (!write) env.be.buf_at[int'(s[31:16])] = sp.place_buffer(stream);
    sp.issue(0, 1, s, want, what);
    sp.settle();
  endtask

  // tests: SGL descriptors read ahead

  // Segment 1 holds 20 data descriptors after a first segment of 8. The
  // command uses the first few of them, and a host read error sits on one
  // descriptor that the walk never uses.
  task automatic t_sgl_ahead_error();
    tb_ocn_tests_sgl_pi sp = new(env);
    status_t xfer_err = sp.generic(SC_DATA_XFER_ERROR);
    sp.bring_up(0);
    for (int write = 0; write < 2; write++) begin
      // used 4, failing 10: the first read of segment 1 holds it
      ahead_case(sp, write, 4, 10, xfer_err, "error on an unused descriptor of the read in use");
      // used 4, failing 18: no read holds it
      ahead_case(sp, write, 4, 18, STATUS_OK, "error on a descriptor past the last read");
      // used 18, failing 19: the second read of segment 1 holds it
      ahead_case(sp, write, 18, 19, xfer_err, "error on the last descriptor of the second read");
      // used 16, failing 19: the walk stops before the second read
      ahead_case(sp, write, 16, 19, STATUS_OK, "error in a read the walk never needs");
    end
    sp.settle();
    sp.finish();
  endtask

  // the host data is 512 bytes per used descriptor of segment 1, after 8 of 64 bytes in segment 0
  task automatic ahead_case(tb_ocn_tests_sgl_pi sp, int write, int used, int failing, status_t want,
                            string what);
    tb_ocn_tests_sgl_pi::desc_t pieces[$];
    int lengths[$];
    for (int i = 0; i < 8; i++) lengths.push_back(64);
    for (int i = 0; i < 20; i++) lengths.push_back(512);
    sp.pieces_of(lengths, pieces);
    sp.sgl_issue(write == 1, pieces, '{8, 20}, 1 + used, want,
                 $sformatf("%s, %s", write ? "write" : "read", what));
    env.host.add_error(sp.chain_segs[1] + 16 * longint'(failing), 16, 1'b1, 1'b0);
    sp.settle();
  endtask

  // tests: host writes held when a function's FLR starts

  localparam int WRITE_DATA = 0;
  localparam int WRITE_CQE = 1;
  localparam int WRITE_MSIX = 2;

  typedef struct {
    longint offered;
    longint aw;
    longint b;
    int id;
    int kind;
  } host_write_t;

  typedef struct {
    longint cycle;
    xdone_code_e code;
  } done_seen_t;

  host_write_t watched[$];
  done_seen_t watched_dones[$];
  longint watched_cpls[$];
  longint watched_rsp;
  bit watching;
  int consumed_at_release[2];

  function int write_kind(int func, longint unsigned addr);
    longint unsigned acq = ACQ_BASE + 64'h1000 * longint'(func);
    if (addr >= acq && addr < acq + 64'h1000) return WRITE_CQE;
    if (addr >= cq_base(func, 0) && addr < cq_base(func, 0) + 64'h10_0000) return WRITE_CQE;
    if (addr >= MSIX_BASE && addr < MSIX_BASE + 64'h1000) return WRITE_MSIX;
    return WRITE_DATA;
  endfunction

  // Every host write of the function, with the cycle its AW was first offered,
  // taken and answered, and the back-end completions and dones of its tags
  // and its FLR response as the ports show them.
  task automatic watch_writes(int func);
    longint offered = -1;
    int open[int];
    int tag_func[int];
    watched.delete();
    watched_dones.delete();
    watched_cpls.delete();
    watched_rsp = -1;
    while (watching && !failed()) begin
      @(posedge env.sys.clk);
      if (env.host.vif.awvalid && offered < 0) offered = env.cycle;
      if (env.host.vif.awvalid && env.host.vif.awready) begin
        if (int'(env.host.vif.awuser) == func) begin
          host_write_t w;
          w.offered = offered;
          w.aw = env.cycle;
          w.b = -1;
          w.id = int'(env.host.vif.awid);
          w.kind = write_kind(func, env.host.vif.awaddr);
          open[w.id] = watched.size();
          watched.push_back(w);
        end
        offered = -1;
      end
      if (env.host.vif.bvalid && env.host.vif.bready && open.exists(int'(env.host.vif.bid))) begin
        watched[open[int'(env.host.vif.bid)]].b = env.cycle;
        open.delete(int'(env.host.vif.bid));
      end
      if (env.be.vif.cmd_valid && env.be.vif.cmd_ready && env.be.vif.cmd.kind == CM_CMD)
        tag_func[int'(env.be.vif.cmd.tag)] = int'(env.be.vif.cmd.func);
      if (env.be.vif.xfer_valid && env.be.vif.xfer_ready && env.be.vif.xfer.kind == XM_CPL &&
          tag_func.exists(int'(env.be.vif.xfer.tag)) && tag_func[int'(env.be.vif.xfer.tag)] == func)
        watched_cpls.push_back(env.cycle);
      if (env.be.vif.done_valid && env.be.vif.done_ready && tag_func.exists(int'(env.be.vif.done.tag)) &&
          tag_func[int'(env.be.vif.done.tag)] == func) begin
        done_seen_t d;
        d.cycle = env.cycle;
        d.code  = env.be.vif.done.code;
        watched_dones.push_back(d);
      end
      if (env.fw.vif.ctl_rsp_valid && env.fw.vif.ctl_rsp_ready && env.fw.vif.ctl_rsp.op == CTL_FLR &&
          int'(env.fw.vif.ctl_rsp.func) == func)
        watched_rsp = env.cycle;
    end
  endtask

  // index of the nth watched write of a kind, counted from 1, or -1
  function int nth_write(int kind, int n);
    foreach (watched[i]) if (watched[i].kind == kind && --n == 0) return i;
    return -1;
  endfunction

  function int writes_seen(int kind);
    int n = 0;
    foreach (watched[i]) if (watched[i].kind == kind) n++;
    return n;
  endfunction

  task automatic wait_writes(int kind, int count, int limit, string what);
    for (int n = 0; writes_seen(kind) < count && !failed(); n++) begin
      @(posedge env.sys.clk);
      if (n > limit) begin
        void'(ocn_model_pending());
        tb_fail($sformatf("%s not seen in %0d cycles, waiting for: %s", what, limit, ocn_model_pending_text()));
        return;
      end
    end
  endtask

  // Function 0 streams reads and writes and function 2 runs one command at a
  // time while function 1 is reset, and both must keep completing.
  task automatic flr_hold_setup();
    env.fw.stall_pct = 0;
    env.be.stall_pct = 0;
    split_funcs(3);
    up(0);
    up(1, 32, 32);
    up(2, 16, 16);
    stream(1, 1, 1, 4, 2);
    env.wait_idle();
    stop[0] = 1'b0;
    stop[2] = 1'b0;
    fork
      stream(0, 1, 1, 1000000, 4);
      stream(2, 1, 1, 1000000, 1);
    join_none
    watching = 1'b1;
    fork
      watch_writes(1);
    join_none
  endtask

  // the FLR of function 1 is sent, and the host holds AW or B for 200 more
  // cycles after the control port takes it
  task automatic flr_under_hold(output longint accepted, output longint released);
    ctl_rc_e rc;
    bit flr_done = 1'b0;
    fork
      begin
        env.fw.ctl(CTL_FLR, 1, 0, 0, 0, rc);
        flr_done = 1'b1;
      end
    join_none
    @(posedge env.sys.clk);
    while (env.fw.ctl_q.size() > 0) @(posedge env.sys.clk);
    accepted = env.fw.last_ctl_cycle;
    forget(1);
    env.cycles(200);
    env.host.aw_hold = 1'b0;
    env.host.b_hold = 1'b0;
    released = env.cycle;
    consumed_at_release[0] = cq_of(0, 1).consumed;
    consumed_at_release[1] = cq_of(2, 1).consumed;
    wait_cycles_until(flr_done, 200000, "FLR response");
    check(rc == CR_OK, $sformatf("FLR answered %s", rc.name()));
    // a write of function 1 after its FLR response would show here
    env.cycles(1000);
    watching = 1'b0;
  endtask

  // The FLR starts at most 8 cycles after the control port takes it. A CQE
  // write counts as issued when its AW is first offered.
  function void check_writes_after_flr(longint accepted, longint released, string round);
    longint start = accepted + 8;
    int taken_after[3] = '{0, 0, 0};
    int cqe_offered_after = 0;
    longint first_late_cqe = -1;
    int cqe_before = 0;
    int cqe_b_before = 0;
    int msix_before = 0;
    int msix_total = 0;
    int unanswered = 0;
    longint first_unanswered = -1;
    int after_rsp = 0;
    int cpls_before = 0;
    int not_aborted = 0;
    foreach (watched[i]) begin
      host_write_t w = watched[i];
      if (w.aw > start) taken_after[w.kind]++;
      if (w.kind == WRITE_CQE && w.offered > start) begin
        cqe_offered_after++;
        if (first_late_cqe < 0) first_late_cqe = w.offered;
      end
      if (w.kind == WRITE_CQE && w.offered <= accepted) cqe_before++;
      if (w.kind == WRITE_CQE && w.b >= 0 && w.b <= accepted) cqe_b_before++;
      if (w.kind == WRITE_MSIX && w.offered <= accepted) msix_before++;
      if (w.kind == WRITE_MSIX) msix_total++;
      if (w.aw <= watched_rsp && (w.b < 0 || w.b > watched_rsp)) begin
        unanswered++;
        if (first_unanswered < 0) first_unanswered = w.aw;
      end
      if (w.aw > watched_rsp) after_rsp++;
    end
    foreach (watched_cpls[i]) if (watched_cpls[i] <= accepted) cpls_before++;
    foreach (watched_dones[i]) if (watched_dones[i].cycle > released && watched_dones[i].code != XD_ABORT) not_aborted++;
    $display("measure: %s AW taken after the FLR start data=%0d cqe=%0d msix=%0d, CQE AW offered after it %0d",
             round, taken_after[WRITE_DATA], taken_after[WRITE_CQE], taken_after[WRITE_MSIX], cqe_offered_after);
    $display("measure: %s at the FLR start completions=%0d CQE offered=%0d CQE B=%0d MSI-X offered=%0d",
             round, cpls_before, cqe_before, cqe_b_before, msix_before);
    $display("measure: %s MSI-X=%0d, without B at the FLR response=%0d, after it=%0d, dones not XD_ABORT=%0d",
             round, msix_total, unanswered, after_rsp, not_aborted);

    check(watched_rsp >= 0, $sformatf("%s: no FLR response of function 1 seen", round));
    check(taken_after[WRITE_DATA] + taken_after[WRITE_CQE] <= 2, $sformatf(
          "%s: %0d data and CQE writes of function 1 taken after its FLR started at %0d, at most 2 may be",
          round, taken_after[WRITE_DATA] + taken_after[WRITE_CQE], start));
    check(msix_total <= cqe_before, $sformatf(
          "%s: %0d MSI-X writes of function 1 for %0d CQE writes issued before its FLR started",
          round, msix_total, cqe_before));
    check(unanswered == 0, $sformatf(
          "%s: %0d host writes of function 1 without a B response before its FLR response at %0d, the first with AW at %0d",
          round, unanswered, watched_rsp, first_unanswered));
    check(after_rsp == 0, $sformatf("%s: %0d host writes of function 1 after its FLR response at %0d", round,
                                    after_rsp, watched_rsp));
    check(not_aborted == 0, $sformatf(
          "%s: %0d transfer dones of function 1 after the host let go at %0d were not XD_ABORT", round,
          not_aborted, released));
  endfunction

  task automatic flr_hold_finish();
    env.cycles(3000);
    stop[0] = 1'b1;
    stop[2] = 1'b1;
    check(cq_of(0, 1).consumed - consumed_at_release[0] >= 4 && cq_of(2, 1).consumed - consumed_at_release[1] >= 1,
          $sformatf("functions 0 and 2 completed %0d and %0d commands after the host let go",
                    cq_of(0, 1).consumed - consumed_at_release[0], cq_of(2, 1).consumed - consumed_at_release[1]));
    up(1, 32, 32);
    stream(1, 1, 1, 8, 4);
    finish();
  endtask

  // Two CQEs of function 1 leave and AWREADY falls, so their MSI-X writes wait
  // behind it. A read, a write and two flushes then queue their data and CQE
  // writes, and the FLR starts with all three kinds waiting.
  task automatic t_flr_aw_hold();
    longint accepted;
    longint released;
    flr_hold_setup();
    void'(flush_cmd(1, 1, 1'b0));
    void'(flush_cmd(1, 1, 1'b0));
    env.wait_op(env.sw.ring_sq(1, 1));
    wait_writes(WRITE_CQE, 2, 20000, "two CQE writes of function 1");
    env.host.aw_hold = 1'b1;

    void'(io(1, 1, 1'b0, 4, 1'b0));
    void'(io(1, 1, 1'b1, 8, 1'b0));
    void'(flush_cmd(1, 1, 1'b0));
    void'(flush_cmd(1, 1, 1'b0));
    env.wait_op(env.sw.ring_sq(1, 1));
    env.cycles(1000);
    check(env.host.vif.awvalid, "no host write waited at the held AW channel");
    check(watched[nth_write(WRITE_CQE, 2)].b >= 0, "the CQE writes of function 1 had no B response before the FLR");
    check(watched_cpls.size() >= 4, $sformatf("only %0d completions of function 1 before the FLR",
                                              watched_cpls.size()));
    flr_under_hold(accepted, released);
    check_writes_after_flr(accepted, released, "flr_aw_hold");
    flr_hold_finish();
  endtask

  // Reads of function 1 put their data writes on the bus and the host then
  // starts no B response, so the FLR starts with writes outstanding that the
  // drain must wait for.
  task automatic t_flr_b_hold();
    longint accepted;
    longint released;
    int outstanding = 0;
    flr_hold_setup();
    for (int i = 0; i < 4; i++) void'(io(1, 1, 1'b0, 32, 1'b0));
    void'(flush_cmd(1, 1, 1'b0));
    void'(flush_cmd(1, 1, 1'b0));
    env.wait_op(env.sw.ring_sq(1, 1));
    wait_writes(WRITE_DATA, 8, 20000, "eight data writes of function 1");
    env.host.b_hold = 1'b1;
    env.cycles(300);
    foreach (watched[i]) if (watched[i].b < 0) outstanding++;
    check(outstanding > 0, "no host write of function 1 outstanding at the FLR");
    flr_under_hold(accepted, released);
    check(watched_rsp > released, $sformatf(
          "FLR of function 1 answered at %0d, before the host returned its B responses at %0d", watched_rsp,
          released));
    check_writes_after_flr(accepted, released, "flr_b_hold");
    flr_hold_finish();
  endtask

  // tests: coalescing with host writes held

  localparam int COAL_TICK = 400;
  localparam int COAL_TICKS = 5;

  // timer window of a CQE posted at b
  function longint timer_early(longint b);
    return b + longint'((COAL_TICKS - 1) * COAL_TICK);
  endfunction

  function longint timer_late(longint b);
    return b + longint'(COAL_TICKS * COAL_TICK + 2048);
  endfunction

  // vector 1 of function 0 fires on four CQEs, or five ticks of 400 cycles after the first
  task automatic coalescing_setup();
    env.fw.stall_pct = 0;
    env.be.stall_pct = 0;
    up(0);
    ctl_ok(CTL_TICK, 0, 0, longint'(COAL_TICK));
    ctl_ok(CTL_VEC_COAL, 0, 1, longint'(COAL_TICKS) << 8 | 64'd3);
    env.wait_idle();
    watching = 1'b1;
    fork
      watch_writes(0);
    join_none
  endtask

  // one CQE on vector 1, returning the index of its watched write once its B is back
  task automatic one_cqe(int count, output int index);
    void'(flush_cmd(0, 1));
    wait_writes(WRITE_CQE, count, 20000, "CQE write");
    index = nth_write(WRITE_CQE, count);
    while (index >= 0 && watched[index].b < 0 && !failed()) @(posedge env.sys.clk);
  endtask

  task automatic t_coalescing_b_hold();
    int cqe;
    int msix;
    longint last_b = -1;
    coalescing_setup();

    // threshold, with the B responses of all four CQEs held
    env.host.b_hold = 1'b1;
    for (int i = 0; i < 4; i++) void'(flush_cmd(0, 1, 1'b0));
    env.wait_op(env.sw.ring_sq(0, 1));
    wait_writes(WRITE_CQE, 4, 20000, "four CQE writes");
    env.cycles(1500);
    check(writes_seen(WRITE_MSIX) == 0, "MSI-X write of vector 1 before the B responses of its CQEs");
    env.host.b_hold = 1'b0;
    wait_writes(WRITE_MSIX, 1, 20000, "MSI-X write on the threshold");
    for (int n = 1; n <= 4; n++) if (watched[nth_write(WRITE_CQE, n)].b > last_b) last_b = watched[nth_write(WRITE_CQE, n)].b;
    msix = nth_write(WRITE_MSIX, 1);
    check(watched[msix].aw > last_b, $sformatf("MSI-X AW at %0d before the last CQE B response at %0d",
                                               watched[msix].aw, last_b));
    $display("measure: coalescing_b_hold threshold last CQE B to MSI-X AW %0d cycles", watched[msix].aw - last_b);
    env.wait_idle();

    // timer, with the B response of its CQE held for twice the aggregation time
    env.host.b_hold = 1'b1;
    void'(flush_cmd(0, 1));
    wait_writes(WRITE_CQE, 5, 20000, "CQE write");
    env.cycles(2 * COAL_TICKS * COAL_TICK);
    check(writes_seen(WRITE_MSIX) == 1, "MSI-X write of vector 1 before the B response of its CQE");
    env.host.b_hold = 1'b0;
    wait_writes(WRITE_MSIX, 2, 3 * COAL_TICKS * COAL_TICK + 4096, "MSI-X write on the timer");
    cqe = nth_write(WRITE_CQE, 5);
    msix = nth_write(WRITE_MSIX, 2);
    check(watched[msix].aw >= timer_early(watched[cqe].b), $sformatf(
          "MSI-X AW at %0d, before the timer started by the CQE B response at %0d can run out",
          watched[msix].aw, watched[cqe].b));
    check(watched[msix].offered <= timer_late(watched[cqe].b), $sformatf(
          "MSI-X AW offered at %0d, after the timer started by the CQE B response at %0d ran out",
          watched[msix].offered, watched[cqe].b));
    $display("measure: coalescing_b_hold timer CQE B to MSI-X AW %0d cycles, window %0d to %0d",
             watched[msix].aw - watched[cqe].b, timer_early(0), timer_late(0));
    env.wait_idle();

    // timer, with AWREADY low from before the window until just before its end
    one_cqe(6, cqe);
    while (env.cycle < timer_early(watched[cqe].b) - 100 && !failed()) @(posedge env.sys.clk);
    env.host.aw_hold = 1'b1;
    while (env.cycle < timer_late(watched[cqe].b) - 16 && !failed()) @(posedge env.sys.clk);
    env.host.aw_hold = 1'b0;
    wait_writes(WRITE_MSIX, 3, 4096, "MSI-X write after AWREADY rose");
    msix = nth_write(WRITE_MSIX, 3);
    check(watched[msix].offered >= timer_early(watched[cqe].b) &&
          watched[msix].offered <= timer_late(watched[cqe].b), $sformatf(
          "MSI-X AW offered at %0d, outside the window of %0d to %0d", watched[msix].offered,
          timer_early(watched[cqe].b), timer_late(watched[cqe].b)));
    $display("measure: coalescing_b_hold held AW offered %0d taken %0d cycles after the CQE B response",
             watched[msix].offered - watched[cqe].b, watched[msix].aw - watched[cqe].b);
    env.wait_idle();
    watching = 1'b0;
    check(ocn_model_msix_sent(0, 1) == 3, $sformatf("vector 1 sent %0d MSI-X writes, expected 3",
                                                    ocn_model_msix_sent(0, 1)));
    finish();
  endtask

  // The host holds AWREADY low from before the timer's window until 1,000
  // cycles after its end. The vector must fire inside the window, and its
  // write is taken when AWREADY rises.
  task automatic t_coalescing_aw_hold();
    int cqe;
    int msix;
    longint released;
    coalescing_setup();
    one_cqe(1, cqe);
    while (env.cycle < timer_early(watched[cqe].b) - 100 && !failed()) @(posedge env.sys.clk);
    env.host.aw_hold = 1'b1;
    while (env.cycle < timer_late(watched[cqe].b) + 1000 && !failed()) @(posedge env.sys.clk);
    env.host.aw_hold = 1'b0;
    released = env.cycle;
    wait_writes(WRITE_MSIX, 1, 4096, "MSI-X write after AWREADY rose");
    msix = nth_write(WRITE_MSIX, 1);
    check(watched[msix].offered >= timer_early(watched[cqe].b) &&
          watched[msix].offered <= timer_late(watched[cqe].b), $sformatf(
          "MSI-X AW offered at %0d, outside the window of %0d to %0d", watched[msix].offered,
          timer_early(watched[cqe].b), timer_late(watched[cqe].b)));
    check(watched[msix].aw >= released, "MSI-X AW taken while AWREADY was held low");
    $display("measure: coalescing_aw_hold AW offered %0d taken %0d cycles after the CQE B response",
             watched[msix].offered - watched[cqe].b, watched[msix].aw - watched[cqe].b);
    env.wait_idle();
    watching = 1'b0;
    check(ocn_model_msix_sent(0, 1) == 1, $sformatf("vector 1 sent %0d MSI-X writes, expected 1",
                                                    ocn_model_msix_sent(0, 1)));
    finish();
  endtask

endclass
