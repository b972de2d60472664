class tb_ocn_tests_service extends tb_ocn_tests_order;
  // SQE fetch reads seen at the host port, per function
  longint fetched[int];
  longint others_since[int];
  longint worst_gap;
  longint victim_grants;
  int victim;
  bit gap_valid;
  bit watching;
  longint posted[int];
  bit stop_feed;
  int comebacks;
  int empty_rings;
  longint ring_wait;
  longint read_wait;
  // every function: SQEs of the others since it last waited or was granted
  bit waiting[int];
  longint wait_from[int];
  longint wait_sum[int];
  longint worst_wait[int];
  int bound_of[int];
  string over;
  // last grant of the watched function and the gap before it, in cycles
  longint victim_at;
  longint victim_gap;

  function new(tb_ocn_env env);
    super.new(env);
  endfunction

  function bit owns_service(string name);
    case (name)
      "top_cq_head_unwritten", "top_fetch_service", "top_fetch_refill": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_service(string name);
    case (name)
      "top_cq_head_unwritten": t_cq_head_unwritten();
      "top_fetch_service": t_fetch_service();
      "top_fetch_refill": t_fetch_refill();
      default: tb_fail($sformatf("unknown test \"%s\"", name));
    endcase
  endtask

  // tests: CQ head doorbell on a CQE decided but not written

  function bit slot_phase(tb_cq c, int slot);
    byte unsigned status_low = env.host.peek(c.base + 16 * longint'(slot) + 14);
    return status_low[0];
  endfunction

  function int slot_cid(tb_cq c, int slot);
    return int'(env.host.peek32(c.base + 16 * longint'(slot) + 12) & 32'hFFFF);
  endfunction

  task automatic wait_slot(tb_cq c, int slot, bit phase, int limit = 20000);
    int n = 0;
    while (slot_phase(c, slot) != phase && !failed()) begin
      @(posedge env.sys.clk);
      if (++n > limit) begin
        void'(ocn_model_pending());
        tb_fail($sformatf("no CQE in slot %0d of CQ %0d with phase %0d after %0d cycles, waiting for: %s",
                          slot, c.qid, phase, limit, ocn_model_pending_text()));
        return;
      end
    end
  endtask

  // CQEs of CQ 1 are decided while WREADY is held low, and the host names
  // one of them in a head doorbell before it is written
  task automatic t_cq_head_unwritten();
    tb_cq c;
    int cids[$];
    int taken;
    int seen;
    int cq_events;
    env.set_stall(0);
    up(0, 8, 64);
    c = cq_of(0, 1);
    c.stopped = 1'b1;

    // slots 0 and 1 written, head left at 0
    for (int i = 0; i < 2; i++) cids.push_back(flush_cmd(0, 1));
    wait_slot(c, 0, 1'b1);
    wait_slot(c, 1, 1'b1);

    // slots 2 and 3 decided, not written
    env.host.w_hold = 1'b1;
    for (int i = 0; i < 2; i++) cids.push_back(flush_cmd(0, 1));
    begin
      int n = 0;
      while (env.be.cpl_count < 4 && n < 20000 && !failed()) begin
        @(posedge env.sys.clk);
        n++;
      end
      check(env.be.cpl_count >= 4, "the back end did not complete the two commands under the held W channel");
    end
    env.cycles(300);
    check(slot_phase(c, 2) == 1'b0 && slot_phase(c, 3) == 1'b0, "a CQE was written while WREADY was held low");

    // a head of 3 names the unwritten slot 2
    taken = env.fw.evt_log.size();
    env.write32(0, 32'h1000 + 8 * 1 + 4, 3);
    env.cycles(1000);
    cq_events = 0;
    for (int i = taken; i < env.fw.evt_log.size(); i++)
    if (env.fw.evt_log[i].etype == EVT_CQ_DB_INVALID && int'(env.fw.evt_log[i].func) == 0) begin
      cq_events++;
      check(env.fw.evt_log[i].info == 32'h0003_2001, $sformatf(
            "CQ head doorbell event info 0x%08h, expected 0x00032001", env.fw.evt_log[i].info));
    end
    check(cq_events == 1, $sformatf("%0d CQ doorbell events for a head on an unwritten CQE, expected 1",
                                    cq_events));
    env.host.w_hold = 1'b0;
    wait_slot(c, 2, 1'b1);
    wait_slot(c, 3, 1'b1);

    // with the head still at 0 the CQ of 8 takes three more, and three park
    for (int i = 0; i < 6; i++) cids.push_back(flush_cmd(0, 1));
    for (int s = 4; s < 7; s++) wait_slot(c, s, 1'b1);
    env.cycles(3000);
    check(slot_phase(c, 7) == 1'b0, "CQE written into slot 7 of a full CQ whose head is 0");
    check(slot_phase(c, 0) == 1'b1 && slot_phase(c, 1) == 1'b1,
          "slots 0 and 1 overwritten while the head was 0");
    for (int s = 0; s < 7; s++)
    check(slot_cid(c, s) == cids[s], $sformatf("slot %0d holds cid %0d, expected %0d", s, slot_cid(c, s),
                                             cids[s]));

    // a head of 7 frees them, and the parked three wrap with the phase inverted
    env.write32(0, 32'h1000 + 8 * 1 + 4, 7);
    wait_slot(c, 7, 1'b1);
    wait_slot(c, 0, 1'b0);
    wait_slot(c, 1, 1'b0);
    check(slot_cid(c, 7) == cids[7] && slot_cid(c, 0) == cids[8] && slot_cid(c, 1) == cids[9],
          "the parked CQEs are not in completion order");

    // the host driver takes over again at slot 2 in the second phase
    c.head = 2;
    c.phase = 1'b0;
    c.rung = 7;
    c.consumed += 10;
    c.stopped = 1'b0;
    env.sw.next_any = 0;
    seen = 0;
    for (int i = 0; i < 20 && !failed(); i++) begin
      tb_cqe e;
      int cid = flush_cmd(0, 1);
      wait_cqe(0, 1, 1, cid, e);
      if (e != null && e.status == STATUS_OK) seen++;
    end
    check(seen == 20, $sformatf("%0d of 20 later commands completed with success", seen));
    finish();
  endtask

  // tests: service bound of the fetch arbiter

  // SQE fetch reads by function, from the host port's AR log
  function void count_fetches();
    while (env.host.ar_log.size() > 0) begin
      tb_axi_mem::rd_t r = env.host.ar_log.pop_front();
      longint unsigned lo = SQ_BASE + 64'h100_0000 * longint'(r.func);
      int sqes;
      if (r.addr < lo || r.addr >= lo + 64'h100_0000) continue;
      sqes = r.beats / 2;
      fetched[r.func] += sqes;
      foreach (waiting[g])
      if (waiting[g] && g != r.func) begin
        wait_sum[g] += sqes;
        if (wait_sum[g] > bound_of[g] && over == "")
          over = $sformatf("function %0d waited with SQEs posted while the others got %0d SQEs, bound %0d",
                           g, wait_sum[g], bound_of[g]);
      end
      if (waiting.exists(r.func) && waiting[r.func]) begin
        if (wait_sum[r.func] > worst_wait[r.func]) worst_wait[r.func] = wait_sum[r.func];
        wait_sum[r.func] = 0;
      end
      if (!watching) continue;
      if (r.func == victim) begin
        if (victim_at >= 0) victim_gap = env.cycle - victim_at;
        victim_at = env.cycle;
        if (gap_valid) begin
          longint sum = 0;
          foreach (others_since[g]) sum += others_since[g];
          if (sum > worst_gap) worst_gap = sum;
          victim_grants++;
        end
        others_since.delete();
        gap_valid = posted[victim] > fetched[victim];
      end else begin
        others_since[r.func] += sqes;
      end
    end
  endfunction

  // a function waits from 16 cycles after the doorbell that gave it entries, when the arbiter has it
  function void track_waits();
    foreach (waiting[g]) begin
      if (posted[g] <= fetched[g]) begin
        waiting[g] = 1'b0;
        wait_from[g] = -1;
      end else if (!waiting[g] && wait_from[g] < 0) begin
        wait_from[g] = env.cycle + 16;
      end else if (!waiting[g] && env.cycle >= wait_from[g]) begin
        waiting[g] = 1'b1;
        wait_sum[g] = 0;
      end
    end
  endfunction

  // SQ 1 kept well ahead of its reads
  task automatic feed(int func, int depth);
    tb_cq c = cq_of(func, 1);
    while (!stop_feed && !failed()) begin
      if (posted[func] - fetched[func] < depth / 2 && posted[func] - c.consumed < 900 - depth) begin
        repeat (depth) void'(flush_cmd(func, 1, 1'b0));
        env.wait_op(env.sw.ring_sq(func, 1));
        posted[func] += depth;
      end else begin
        @(posedge env.sys.clk);
      end
    end
  endtask

  // eight SQEs, then idle until all are read, then eight again at once
  task automatic come_back(int func);
    tb_cq c = cq_of(func, 1);
    longint rung = -1;
    while (!stop_feed && !failed()) begin
      if (fetched[func] == posted[func] && posted[func] - c.consumed < 48) begin
        longint start = env.cycle;
        if (rung >= 0) read_wait += env.cycle - rung;
        repeat (8) void'(flush_cmd(func, 1, 1'b0));
        posted[func] += 8;
        env.wait_op(env.sw.ring_sq(func, 1));
        ring_wait += env.cycle - start;
        rung = env.cycle;
        comebacks++;
      end else begin
        @(posedge env.sys.clk);
      end
    end
  endtask

  // a few SQEs, then the same tail rung again while their read is in flight
  // and after it, so the SQ is queued with nothing left to fetch
  task automatic empty_grants(int func);
    tb_cq c = cq_of(func, 1);
    int n;
    while (!stop_feed && !failed()) begin
      if (posted[func] - c.consumed < 48) begin
        int k = 1 + int'($urandom_range(3));
        repeat (k) void'(flush_cmd(func, 1, 1'b0));
        posted[func] += k;
        env.wait_op(env.sw.ring_sq(func, 1));
        n = 0;
        while (fetched[func] == posted[func] - k && n < 20000 && !stop_feed && !failed()) begin
          @(posedge env.sys.clk);
          n++;
        end
        repeat (3) begin
          if (fetched[func] == posted[func]) empty_rings++;
          env.wait_op(env.sw.ring_sq(func, 1));
        end
        // leave the BAR to the other functions' doorbells for a while
        env.cycles(50 + int'($urandom_range(150)));
      end else begin
        @(posedge env.sys.clk);
      end
    end
  endtask

  // Function 1 at fetch weight 1 stays backlogged, one SQE per grant, while
  // function 2 goes idle and comes back with its quantum of 8, function 3
  // rings tails with nothing left to fetch, and function 0 stays backlogged
  // at weight 2. Between two grants of function 1 the others together may get
  // at most (2 + 7) + (8 + 7) + (4 + 7) SQEs, and the same bound over the
  // others holds for each function while it waits with SQEs posted.
  task automatic t_fetch_service();
    int weight[4] = '{2, 1, 8, 4};
    int burst[4] = '{1, 0, 3, 2};
    int bound = 0;
    int wanted = 400;
    int n = 0;
    env.set_stall(0);
    victim = 1;
    watching = 1'b0;
    gap_valid = 1'b0;
    stop_feed = 1'b0;
    comebacks = 0;
    empty_rings = 0;
    ring_wait = 0;
    read_wait = 0;
    worst_gap = 0;
    victim_grants = 0;
    split_funcs(4);
    over = "";
    for (int f = 0; f < 4; f++) begin
      enable(f);
      namespace(f);
      create_cq(f, 1, f == 0 || f == 1 ? 1024 : 64, 1);
      create_sq(f, 1, f == 0 || f == 1 ? 1024 : 64, 1);
      msix_vector(f, 1, 1'b0);
      cq_of(f, 1).poll_period = 256;
      ctl_ok(CTL_FETCH_WEIGHT, f, 0, weight[f]);
      ctl_ok(CTL_ARB, f, 0, burst[f]);
      ctl_ok(CTL_FETCH_LIMIT, f, 0, 32);
      fetched[f] = 0;
      posted[f] = 0;
      waiting[f] = 1'b0;
      wait_from[f] = -1;
      wait_sum[f] = 0;
      worst_wait[f] = 0;
      if (f != victim) bound += weight[f] + 7;
    end
    foreach (weight[f]) begin
      bound_of[f] = 0;
      foreach (weight[g]) if (g != f) bound_of[f] += weight[g] + 7;
    end
    env.host.ar_log.delete();
    env.host.log_ar = 1'b1;

    fork
      feed(1, 128);
      feed(0, 128);
      come_back(2);
      empty_grants(3);
    join_none

    // the bound is checked from the first read of function 1 on, and each gap
    // counts only while function 1 had SQEs posted and not yet read
    while (victim_grants < wanted && !failed()) begin
      longint sum = 0;
      @(posedge env.sys.clk);
      if (!watching && fetched[victim] > 0) begin
        watching = 1'b1;
        gap_valid = 1'b1;
        others_since.delete();
      end
      track_waits();
      count_fetches();
      if (over != "") begin
        tb_fail(over);
        break;
      end
      if (posted[victim] == fetched[victim]) gap_valid = 1'b0;
      foreach (others_since[g]) sum += others_since[g];
      if (gap_valid && sum > bound) begin
        tb_fail($sformatf("function %0d waits with SQEs posted while the others got %0d SQEs since its last grant, bound %0d",
                          victim, sum, bound));
        break;
      end
      if (++n > 3_000_000) begin
        tb_fail($sformatf("function %0d got only %0d grants in %0d cycles", victim, victim_grants, n));
        break;
      end
    end
    stop_feed = 1'b1;
    env.host.log_ar = 1'b0;
    $display("tb: fetch service: %0d grants of function %0d, largest share of the others between two of them %0d SQEs, bound %0d",
             victim_grants, victim, worst_gap, bound);
    $display("tb: fetch service: %0d comebacks of function 2, %0d tails of function 3 rung with nothing left to fetch",
             comebacks, empty_rings);
    if (comebacks > 1)
      $display("tb: fetch service: function 2 waited %0d cycles for its doorbell and %0d for its read and CQEs on average",
               ring_wait / comebacks, read_wait / (comebacks - 1));
    foreach (fetched[f])
    $display("tb: fetch service: function %0d fetched %0d SQEs, the others got at most %0d while it waited, bound %0d",
             f, fetched[f], worst_wait[f], bound_of[f]);
    check(comebacks > 20, $sformatf("function 2 came back only %0d times", comebacks));
    check(empty_rings > 20, $sformatf("function 3 rang only %0d tails with nothing left to fetch", empty_rings));
    finish();
  endtask

  // tests: deficit refills held off by comebacks and empty grants

  // until a random point in the last part of the watched function's gap
  // between grants, where its next refill is likely to fall
  task automatic before_refill(int lead);
    longint seen = victim_at;
    longint deadline;
    int n = 0;
    while (victim_at == seen && !stop_feed && !failed() && n < 20000) begin
      @(posedge env.sys.clk);
      n++;
    end
    deadline = env.cycle + victim_gap * longint'($urandom_range(100, 40)) / 100 - longint'(lead);
    while (env.cycle < deadline && !stop_feed && !failed()) @(posedge env.sys.clk);
  endtask

  // SQ 1 kept backlogged with at most limit commands outstanding, so its tags never run out
  task automatic feed_held(int func, int limit);
    tb_cq c = cq_of(func, 1);
    while (!stop_feed && !failed()) begin
      int room = limit - int'(posted[func] - c.consumed);
      if (room >= 8 && posted[func] - fetched[func] < 16) begin
        repeat (room) void'(flush_cmd(func, 1, 1'b0));
        env.wait_op(env.sw.ring_sq(func, 1));
        posted[func] += room;
      end else begin
        @(posedge env.sys.clk);
      end
    end
  endtask

  // Once its last read has had time to return, so the function counts as
  // idle again, up to 8 new SQEs at once or just before a refill.
  task automatic come_back_refill(int func);
    tb_cq c = cq_of(func, 1);
    int settle = env.host.latency * (100 + env.host.jitter_pct) / 100 + 8;
    while (!stop_feed && !failed()) begin
      if (fetched[func] == posted[func] && posted[func] - c.consumed < 48) begin
        int k = 1 + int'($urandom_range(7));
        settle = env.host.latency * (100 + env.host.jitter_pct) / 100 + 8;
        env.cycles(settle);
        if ($urandom_range(1)) before_refill(20);
        if (stop_feed) break;
        repeat (k) void'(flush_cmd(func, 1, 1'b0));
        env.wait_op(env.sw.ring_sq(func, 1));
        posted[func] += k;
        comebacks++;
      end else begin
        @(posedge env.sys.clk);
      end
    end
  endtask

  // a few new entries with their tail rung again while the read is out, then
  // the same tail rung back to back or just before refills, so grants find
  // nothing to fetch
  task automatic empty_refill(int func);
    tb_cq c = cq_of(func, 1);
    while (!stop_feed && !failed()) begin
      if (posted[func] - c.consumed < 8) begin
        int k = int'($urandom_range(3));
        if (k > 0) begin
          repeat (k) void'(flush_cmd(func, 1, 1'b0));
          env.wait_op(env.sw.ring_sq(func, 1));
          posted[func] += k;
          env.wait_op(env.sw.ring_sq(func, 1));
          if (fetched[func] == posted[func]) empty_rings++;
        end
        if ($urandom_range(1)) begin
          repeat (1 + int'($urandom_range(2))) begin
            before_refill(12);
            if (stop_feed) break;
            if (fetched[func] == posted[func]) empty_rings++;
            env.wait_op(env.sw.ring_sq(func, 1));
          end
        end else begin
          repeat (8 + int'($urandom_range(24))) begin
            if (stop_feed) break;
            if (fetched[func] == posted[func]) empty_rings++;
            env.wait_op(env.sw.ring_sq(func, 1));
          end
        end
      end else begin
        @(posedge env.sys.clk);
      end
    end
  endtask

  // the bound for every function while it waits, and between two grants of
  // the watched one, until it has had wanted grants
  task automatic watch_grants(int wanted, int bound);
    int n = 0;
    longint from = victim_grants;
    while (victim_grants < from + wanted && !failed()) begin
      longint sum = 0;
      @(posedge env.sys.clk);
      if (!watching && fetched[victim] > 0) begin
        watching = 1'b1;
        gap_valid = 1'b1;
        others_since.delete();
      end
      track_waits();
      count_fetches();
      if (over != "") begin
        tb_fail(over);
        return;
      end
      if (posted[victim] <= fetched[victim]) gap_valid = 1'b0;
      foreach (others_since[g]) sum += others_since[g];
      if (gap_valid && sum > bound) begin
        tb_fail($sformatf("function %0d waits with SQEs posted while the others got %0d SQEs since its last grant, bound %0d",
                          victim, sum, bound));
        return;
      end
      if (++n > 3_000_000) begin
        tb_fail($sformatf("function %0d got only %0d grants in %0d cycles", victim,
                          victim_grants - from, n));
        return;
      end
    end
  endtask

  // Functions 0 (weight 1, bursts of 1) and 1 (weight 3, bursts of 8) stay
  // backlogged. Function 2 (weight 8, bursts of 8), and function 4 (weight 5,
  // bursts of 4) where the build has five functions, go idle and come back
  // with up to 8 SQEs at once or just before function 0's next grant, where
  // a refill falls. Function 3 (weight 6, bursts of 2) rings tails that add
  // nothing, back to back, at the same points and while its reads are out.
  // The run is repeated at the nominal host latency and at 48 cycles, where
  // the comebacks are closer together.
  task automatic t_fetch_refill();
    int weight[5] = '{1, 3, 8, 6, 5};
    int burst[5] = '{0, 3, 3, 1, 2};
    int count = NUM_FUNC < 5 ? 4 : 5;
    int io_tags = NUM_TAG - 6 * NUM_FUNC;
    int reserve = io_tags / count < 128 ? io_tags / count : 128;
    int limit = reserve - 2 < 96 ? reserve - 2 : 96;
    int latency = env.host.latency;
    int bound = 0;
    longint worst_nominal;
    env.set_stall(0);
    victim = 0;
    watching = 1'b0;
    gap_valid = 1'b0;
    stop_feed = 1'b0;
    comebacks = 0;
    empty_rings = 0;
    worst_gap = 0;
    victim_grants = 0;
    victim_at = -1;
    victim_gap = 200;
    over = "";
    split_funcs(count);
    for (int f = 0; f < count; f++) begin
      enable(f);
      namespace(f);
      create_cq(f, 1, f < 2 ? 1024 : 64, 1);
      create_sq(f, 1, f < 2 ? 1024 : 64, 1);
      msix_vector(f, 1, 1'b0);
      cq_of(f, 1).poll_period = 16;
      ctl_ok(CTL_FETCH_WEIGHT, f, 0, weight[f]);
      ctl_ok(CTL_ARB, f, 0, burst[f]);
      ctl_ok(CTL_FETCH_LIMIT, f, 0, FETCH_RD_SLOTS < 32 ? FETCH_RD_SLOTS : 32);
      ctl_ok(CTL_TAG_PART, f, 0, longint'(reserve));
      fetched[f] = 0;
      posted[f] = 0;
      waiting[f] = 1'b0;
      wait_from[f] = -1;
      wait_sum[f] = 0;
      worst_wait[f] = 0;
      if (f != victim) bound += weight[f] + 7;
    end
    for (int f = 0; f < count; f++) begin
      bound_of[f] = 0;
      for (int g = 0; g < count; g++) if (g != f) bound_of[f] += weight[g] + 7;
    end
    env.host.ar_log.delete();
    env.host.log_ar = 1'b1;

    fork
      feed_held(0, limit);
      feed_held(1, limit);
      come_back_refill(2);
      empty_refill(3);
      if (count > 4) come_back_refill(4);
    join_none

    watch_grants(300, bound);
    worst_nominal = worst_gap;
    $display("tb: fetch refill: host latency %0d, %0d grants of function %0d, largest share of the others between two of them %0d SQEs, bound %0d",
             env.host.latency, victim_grants, victim, worst_gap, bound);
    env.host.latency = 48;
    worst_gap = 0;
    if (!failed()) watch_grants(1500, bound);
    $display("tb: fetch refill: host latency %0d, %0d grants of function %0d, largest share of the others between two of them %0d SQEs, bound %0d",
             env.host.latency, victim_grants, victim, worst_gap, bound);
    stop_feed = 1'b1;
    env.host.log_ar = 1'b0;
    env.host.latency = latency;
    $display("tb: fetch refill: %0d comebacks, %0d tails of function 3 rung with nothing left to fetch",
             comebacks, empty_rings);
    foreach (fetched[f])
    $display("tb: fetch refill: function %0d fetched %0d SQEs, the others got at most %0d while it waited, bound %0d",
             f, fetched[f], worst_wait[f], bound_of[f]);
    check(comebacks > 100, $sformatf("only %0d comebacks", comebacks));
    check(empty_rings > 100, $sformatf("function 3 rang only %0d tails with nothing left to fetch",
                                       empty_rings));
    finish();
  endtask

endclass
