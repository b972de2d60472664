// one PRP command of top_prp_slots, with the host pages it holds until its CQE
class tb_prp_cmd;
  int cid;
  longint unsigned frames[$];
  longint unsigned lists[$];
endclass

class tb_ocn_tests_pressure extends tb_ocn_tests_reset;
  bit virt_en;
  tb_rng rng;

  // admin queues of top_admin_backpressure, 8 KB apart per function
  localparam longint unsigned ADMIN_AREA = 64'h0300_0000;
  localparam longint unsigned IDENTIFY_AREA = 64'h0400_0000;
  localparam int ADMIN_TAG_LIMIT = 6;
  // an admin fetch read has settled when no new one comes for this long
  localparam int FETCH_QUIET = 3000;

  // host frames of top_prp_slots, 8 KB aligned so they serve either page size
  localparam longint unsigned FRAME_AREA = 64'h3000_0000;
  localparam int FRAMES = 2048;
  localparam longint unsigned LIST_AREA = 64'h3800_0000;
  localparam int LIST_FRAMES = 512;
  localparam int FRAME_SIZE = 8192;

  // admin traffic by function
  logic [511:0] admin_posted[int][$];
  bit admin_waiting[int][int];
  int admin_cid[int];
  int admin_total[int];
  int admin_sq_size[int];
  int admin_cq_size[int];
  bit admin_stopped[int];
  int identify_next;
  bit pattern_on;
  bit hold_all;

  // PRP traffic
  tb_prp_cmd prp_inflight[longint];
  int prp_out[int];
  int prp_cid[int];
  longint unsigned free_frames[$];
  longint unsigned free_lists[$];
  bit monitor_on;
  int active_peak;
  int active_cycles_16;
  int active_cycles_32;

  function new(tb_ocn_env env);
    super.new(env);
    virt_en = 1'b1;
    identify_next = 0;
    rng = new(longint'($urandom()));
  endfunction

  static function bit owns_pressure(string name);
    return name == "top_admin_backpressure" || name == "top_prp_slots";
  endfunction

  task automatic run_pressure(string name);
    case (name)
      "top_admin_backpressure": t_admin_backpressure();
      "top_prp_slots": t_prp_slots();
      default: tb_fail($sformatf("unknown test \"%s\"", name));
    endcase
  endtask

  // admin back-pressure

  function longint unsigned admin_sq(int func);
    return ADMIN_AREA + 64'h2000 * longint'(func);
  endfunction

  function longint unsigned admin_cq(int func);
    return ADMIN_AREA + 64'h2000 * longint'(func) + 64'h1000;
  endfunction

  function int admin_sq_of(longint unsigned addr);
    if (addr < ADMIN_AREA || addr >= ADMIN_AREA + 64'h2000 * NUM_FUNC) return -1;
    if (addr[12]) return -1;
    return int'((addr - ADMIN_AREA) >> 13);
  endfunction

  function int outstanding(int func);
    return admin_waiting[func].size();
  endfunction

  // Every byte other than the opcode, CID and PSDT is random. PSDT stays 00b,
  // the only value admin commands take. The opcodes are those the firmware
  // model completes at once, and Identify with a real data pointer.
  function logic [511:0] admin_sqe(int cid);
    logic [  7:0] plain[9] = '{8'h0A, 8'h10, 8'h11, 8'h14, 8'h18, 8'h19, 8'h80, 8'h81, 8'h82};
    logic [511:0] s;
    for (int i = 0; i < 16; i++) s[32*i+:32] = 32'(rng.next());
    s[7:0]   = rng.percent(20) ? 8'hC0 + 8'(rng.range(0, 63)) : plain[rng.range(0, 8)];
    s[15:14] = 2'b00;
    s[31:16] = 16'(cid);
    if (rng.percent(4) && identify_next < 240) begin
      longint unsigned page = IDENTIFY_AREA + 64'h2000 * longint'(identify_next);
      bit split = rng.percent(50);
      s[7:0] = 8'h06;
      s[255:192] = split ? page + 64'h800 : page;
      s[319:256] = split ? page + 64'h1000 : 64'd0;
      s[351:320] = 32'h1;
      identify_next++;
    end
    return s;
  endfunction

  function void admin_post(int func, bit ring);
    int cid = admin_cid[func];
    logic [511:0] s;
    admin_cid[func] = (cid + 1) % 65536;
    s = admin_sqe(cid);
    admin_posted[func].push_back(s);
    admin_waiting[func][cid] = 1'b1;
    env.sw.post(func, 0, s, ring);
  endfunction

  // up to count more commands, with one SQ slot always left free
  function int admin_top_up(int func, int count);
    int posted = 0;
    int room = admin_sq_size[func] - 1 - outstanding(func);
    int left = admin_total[func] - admin_posted[func].size();
    while (posted < count && posted < room && posted < left) begin
      admin_post(func, 1'b0);
      posted++;
    end
    if (posted > 0) void'(env.sw.ring_sq(func, 0));
    return posted;
  endfunction

  // each admin CQE retires one command of its function, once
  function void admin_drain();
    while (env.sw.fresh.size() > 0) begin
      tb_cqe e = env.sw.fresh.pop_front();
      if (e.cqid != 0) continue;
      if (admin_stopped[e.func]) begin
        tb_fail($sformatf(
                "admin CQE cid %0d of function %0d during its controller reset", e.cid, e.func));
        return;
      end
      if (!admin_waiting[e.func].exists(e.cid)) begin
        tb_fail($sformatf("admin CQE cid %0d of function %0d that is not outstanding", e.cid, e.func
                ));
        return;
      end
      check(e.status == STATUS_OK, $sformatf(
            "admin cid %0d of function %0d completed with status 0x%04h", e.cid, e.func, e.status));
      admin_waiting[e.func].delete(e.cid);
    end
  endfunction

  // the admin ready for the given cycles, unless the test holds it
  task automatic admin_level(bit ready, int cycles);
    repeat (cycles) begin
      env.fw.adm_hold = hold_all || !ready;
      @(posedge env.sys.clk);
      if (!pattern_on) return;
    end
  endtask

  // the firmware's admin ready: long holds, bursts and single cycles
  task automatic admin_pattern();
    while (pattern_on && !failed()) begin
      int pick = rng.range(0, 99);
      if (pick < 25) admin_level(1'b0, rng.range(300, 1500));
      else if (pick < 65) begin
        admin_level(1'b1, rng.range(8, 160));
        admin_level(1'b0, rng.range(1, 60));
      end else begin
        int pulses = rng.range(4, 24);
        repeat (pulses) begin
          admin_level(1'b1, 1);
          admin_level(1'b0, rng.range(1, 12));
        end
      end
    end
    env.fw.adm_hold = 1'b0;
  endtask

  // admin SQEs read for each function since the AR log was cleared
  function void admin_fetched(ref int counts[int], output longint last_cycle);
    counts.delete();
    last_cycle = 0;
    foreach (env.host.ar_log[i]) begin
      int func = admin_sq_of(env.host.ar_log[i].addr);
      if (func < 0) continue;
      if (!counts.exists(func)) counts[func] = 0;
      counts[func] += env.host.ar_log[i].beats / 2;
      last_cycle = env.host.ar_log[i].ar_cycle;
    end
  endfunction

  // waits until no admin SQE read has come for a while
  task automatic admin_fetch_settle(ref int counts[int], input int limit = 200000);
    longint last_cycle;
    int n = 0;
    do begin
      env.cycles(64);
      admin_drain();
      admin_fetched(counts, last_cycle);
      n += 64;
      if (n > limit) begin
        tb_fail($sformatf("admin SQE reads still arriving %0d cycles into the hold", n));
        return;
      end
    end while ((last_cycle == 0 || env.cycle - last_cycle < longint'(FETCH_QUIET)) && !failed());
  endtask

  // admin commands seen by firmware, by function, from the given log index
  function void admin_seen(int func, int from, int to, ref logic [511:0] seen[$],
                           ref int flushes[$]);
    for (int i = from; i < to && i < env.fw.adm_log.size(); i++) begin
      if (int'(env.fw.adm_log[i].func) != func) continue;
      if (env.fw.adm_log[i].kind == CM_FLUSH) flushes.push_back(i);
      else seen.push_back(env.fw.adm_log[i].sqe);
    end
  endfunction

  function bit admin_busy(int funcs[$]);
    foreach (funcs[i]) begin
      int f = funcs[i];
      if (admin_stopped[f]) continue;
      if (outstanding(f) > 0 || admin_posted[f].size() < admin_total[f]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // one step of the host: SQs topped up, then new CQEs taken
  task automatic admin_step(int funcs[$]);
    foreach (funcs[i]) if (!admin_stopped[funcs[i]]) void'(admin_top_up(funcs[i], rng.range(1, 4)));
    env.cycles(rng.range(8, 64));
    admin_drain();
  endtask

  // every function to its total, posted and completed
  task automatic admin_run(int funcs[$], int limit = 600000);
    longint start = env.cycle;
    bit busy = admin_busy(funcs);
    while (busy && !failed()) begin
      admin_step(funcs);
      busy = admin_busy(funcs);
      if (env.cycle - start > longint'(limit)) begin
        void'(ocn_model_pending());
        tb_fail($sformatf(
                "admin traffic not done after %0d cycles, waiting for: %s",
                limit,
                ocn_model_pending_text()
                ));
        return;
      end
    end
  endtask

  function void admin_more(int funcs[$], int count);
    foreach (funcs[i]) admin_total[funcs[i]] = admin_posted[funcs[i]].size() + count;
  endfunction

  task automatic admin_enable(int func, bit first);
    tb_bar_op op;
    void'(env.sw.add_sq(func, 0, admin_sq(func), admin_sq_size[func]));
    void'(env.sw.add_cq(func, 0, admin_cq(func), admin_cq_size[func]));
    if (first) begin
      void'(env.bar.write32(
          func, 32'h24, (admin_cq_size[func] - 1) << 16 | (admin_sq_size[func] - 1)
      ));
      void'(env.bar.write64(func, 32'h28, admin_sq(func)));
      void'(env.bar.write64(func, 32'h30, admin_cq(func)));
      void'(env.bar.write32(func, 32'h8000, 32'(MSIX_BASE) + 32'h100 * func));
      void'(env.bar.write32(func, 32'h8004, 0));
      void'(env.bar.write32(func, 32'h8008, 32'hA000 + func));
      void'(env.bar.write32(func, 32'h800C, 0));
    end
    op = env.bar.write32(func, 32'h14, CC_ENABLE);
    env.wait_op(op, 400000);
  endtask

  task automatic t_admin_backpressure();
    int funcs[$];
    int order[$];
    int resets[$];
    int fetched[int];
    int io_func = -1;
    int per_func;
    bit stream_done = 1'b0;
    int fetched_total = 0;
    int posted_total = 0;
    int first_queued[int];
    int reset_events[int];
    logic [511:0] queued[int][$];
    int log_start;
    int log_mark;
    int queues;
    int vectors;
    bit ended;
    env.fw.stall_pct = 0;
    for (int f = 0; f < (!virt_en ? 1 : NUM_FUNC < 16 ? NUM_FUNC : 16); f++) funcs.push_back(f);
    if (funcs.size() >= 4) begin
      io_func = 0;
      resets  = '{1, 2};
    end else resets = '{0};
    per_func = 192 / funcs.size() > 4 ? 192 / funcs.size() : 4;

    // resources, then every function enabled at once
    queues   = NUM_IOQ / funcs.size();
    vectors  = NUM_VEC / funcs.size();
    foreach (funcs[i])
      ctl_ok(CTL_FUNC_RES, funcs[i], 0,
             longint'(queues * i) | longint'(queues) << 16 | longint'(vectors * i) << 32 |
             longint'(vectors) << 48);
    foreach (funcs[i]) begin
      int f = funcs[i];
      int sizes[4] = '{8, 12, 16, 32};
      admin_sq_size[f] = sizes[rng.range(0, 3)];
      admin_cq_size[f] = rng.percent(30) ? 8 : 32;
      admin_cid[f] = 32'h4000 + (rng.range(0, 255) << 4);
      admin_total[f] = ADMIN_TAG_LIMIT + 2;
      admin_stopped[f] = 1'b0;
      admin_posted[f] = {};
      admin_enable(f, 1'b1);
    end
    foreach (funcs[i]) wait_ready(funcs[i]);
    if (io_func >= 0) begin
      namespace(io_func);
      create_cq(io_func, 1, 64, 1);
      create_sq(io_func, 1, 64, 1);
      msix_vector(io_func, 1, 1'b0);
    end
    env.wait_idle();
    if (failed()) return;
    log_start = env.fw.adm_log.size();
    env.sw.collect = 1'b1;
    env.sw.fresh.delete();
    pattern_on = 1'b1;
    hold_all   = 1'b1;
    fork
      admin_pattern();
    join_none

    // every admin SQ filled while firmware takes nothing, and I/O runs meanwhile
    env.host.ar_log.delete();
    env.host.log_ar = 1'b1;
    foreach (funcs[i]) if (funcs[i] != io_func) void'(admin_top_up(funcs[i], 64));
    if (io_func >= 0) begin
      fork
        begin
          stream(io_func, 1, 1, 24, 6);
          stream_done = 1'b1;
        end
      join_none
    end
    admin_fetch_settle(fetched);
    if (io_func >= 0) begin
      for (int n = 0; n < 200000 && !stream_done && !failed(); n++) @(posedge env.sys.clk);
      check(stream_done, $sformatf(
            "I/O of function %0d, which has no admin command, stalled behind the held admin queue",
            io_func
            ));
    end
    foreach (funcs[i]) begin
      int f = funcs[i];
      int got = fetched.exists(f) ? fetched[f] : 0;
      fetched_total += got;
      posted_total += admin_posted[f].size();
      check(got <= ADMIN_TAG_LIMIT, $sformatf(
            "%0d admin SQEs of function %0d fetched with none released, limit %0d",
            got,
            f,
            ADMIN_TAG_LIMIT
            ));
      if (f != io_func)
        check(got < admin_posted[f].size(), $sformatf(
              "every admin SQE of function %0d fetched during the hold", f));
    end
    $display(
        "measure: admin_backpressure first_hold functions=%0d fetched=%0d posted=%0d tag_limit=%0d",
        funcs.size(), fetched_total, posted_total,
        ADMIN_TAG_LIMIT * (funcs.size() - (io_func >= 0 ? 1 : 0)));
    env.host.log_ar = 1'b0;

    // drained in bursts, and refilled as commands complete
    hold_all = 1'b0;
    admin_more(funcs, per_func);
    admin_run(funcs);
    if (failed()) return;

    // Full again, the functions to be reset first so that their SQEs are
    // fetched while the queue still has room, then the resets.
    hold_all = 1'b1;
    order = resets;
    foreach (funcs[i]) if (!(funcs[i] inside {resets})) order.push_back(funcs[i]);
    foreach (order[i]) admin_total[order[i]] = admin_posted[order[i]].size() + 8;
    env.host.ar_log.delete();
    env.host.log_ar = 1'b1;
    foreach (order[i]) first_queued[order[i]] = admin_posted[order[i]].size();
    foreach (order[i]) void'(admin_top_up(order[i], 64));
    admin_fetch_settle(fetched);
    env.host.log_ar = 1'b0;
    log_mark = env.fw.adm_log.size();
    foreach (resets[i]) begin
      int f = resets[i];
      check(fetched.exists(f) && fetched[f] > 0, $sformatf(
            "no admin SQE of function %0d in the block at its reset", f));
      reset_events[f]  = events_of(f, EVT_RESET_DONE);
      admin_stopped[f] = 1'b1;
      env.write32(f, 32'h14, CC_DISABLE);
    end
    env.cycles(1500);
    admin_drain();

    // the queue drains while the other functions go on, and the resets end
    hold_all = 1'b0;
    do begin
      admin_step(funcs);
      ended = 1'b1;
      foreach (resets[i])
      if (events_of(resets[i], EVT_RESET_DONE) == reset_events[resets[i]]) ended = 1'b0;
    end while (!ended && !failed());
    if (failed()) return;
    // the queued commands may still be sent, ahead of the flush marker
    foreach (resets[i]) begin
      int f = resets[i];
      while (admin_posted[f].size() > first_queued[f])
      queued[f].push_front(admin_posted[f].pop_back());
      admin_waiting[f].delete();
    end

    // enabled again from the kept admin registers
    foreach (resets[i]) begin
      int f = resets[i];
      admin_enable(f, 1'b0);
      wait_ready(f);
      admin_stopped[f] = 1'b0;
    end

    // more traffic on every function, the ready still coming and going
    admin_more(funcs, per_func);
    admin_run(funcs);
    pattern_on = 1'b0;
    env.cycles(2);
    env.fw.adm_hold = 1'b0;
    if (failed()) return;

    // Firmware saw the commands of each function once each, in order and as
    // posted. A function that was reset has one flush marker after the reset,
    // and only commands it had queued may come between the two.
    foreach (funcs[i]) begin
      int f = funcs[i];
      logic [511:0] seen[$];
      logic [511:0] ahead[$];
      int flushes[$];
      int marker = env.fw.adm_log.size();
      admin_seen(f, log_start, log_mark, seen, flushes);
      if (f inside {resets}) begin
        int at = 0;
        admin_seen(f, log_mark, env.fw.adm_log.size(), ahead, flushes);
        check(flushes.size() == 1, $sformatf(
              "%0d admin flush markers for function %0d after its reset, expected 1",
              flushes.size(),
              f
              ));
        if (flushes.size() != 1) return;
        marker = flushes[0];
        ahead.delete();
        flushes.delete();
        admin_seen(f, log_mark, marker, ahead, flushes);
        foreach (ahead[k]) begin
          while (at < queued[f].size() && queued[f][at] != ahead[k]) at++;
          check(at < queued[f].size(), $sformatf(
                "admin command cid %0d of function %0d ahead of its flush marker was not queued at the reset, or is out of order",
                int'(ahead[k][31:16]),
                f
                ));
          at++;
        end
        $display("measure: admin_backpressure reset func=%0d queued=%0d sent_before_marker=%0d", f,
                 queued[f].size(), ahead.size());
        admin_seen(f, marker + 1, env.fw.adm_log.size(), seen, flushes);
      end else admin_seen(f, log_mark, env.fw.adm_log.size(), seen, flushes);
      check(flushes.size() == 0, $sformatf("admin flush marker for function %0d without a reset", f
            ));
      check(seen.size() == admin_posted[f].size(), $sformatf(
            "firmware got %0d admin commands of function %0d, expected %0d",
            seen.size(),
            f,
            admin_posted[f].size()
            ));
      foreach (seen[k]) begin
        if (k >= admin_posted[f].size()) break;
        if (seen[k] != admin_posted[f][k]) begin
          tb_fail($sformatf(
                  "admin command %0d of function %0d reached firmware as opcode 0x%02h cid %0d, posted as opcode 0x%02h cid %0d",
                  k,
                  f,
                  seen[k][7:0],
                  int'(seen[k][31:16]),
                  admin_posted[f][k][7:0],
                  int'(admin_posted[f][k][31:16])
                  ));
          break;
        end
      end
      check(outstanding(f) == 0, $sformatf(
            "%0d admin commands of function %0d without CQE", outstanding(f), f));
    end
    $display("measure: admin_backpressure commands=%0d cycles=%0d", env.fw.adm_log.size(),
             env.cycle);
    finish();
  endtask

  // PRP slot pressure

  function void prp_pools();
    free_frames.delete();
    free_lists.delete();
    for (int i = 0; i < FRAMES; i++) free_frames.push_back(FRAME_AREA + FRAME_SIZE * longint'(i));
    for (int i = 0; i < LIST_FRAMES; i++)
    free_lists.push_back(LIST_AREA + FRAME_SIZE * longint'(i));
  endfunction

  function int prp_sq_key(int func, int sqid);
    return func * 256 + sqid;
  endfunction

  // mostly 5 to 24 KB, some up to 64 KB and a few up to 200 KB, never fewer
  // than three pages so that PRP2 is always a list pointer
  function int prp_blocks(int page, int offset);
    int least = (2 * page - offset) / 512 + 1;
    int pick = rng.range(0, 99);
    int blocks;
    if (pick < 75) blocks = rng.range(10, 48);
    else if (pick < 95) blocks = rng.range(49, 128);
    else blocks = rng.range(129, 400);
    return blocks < least ? least + rng.range(0, 8) : blocks;
  endfunction

  // The list is entered near the end of its page for most commands, so that
  // it chains, and anywhere in the page for the rest.
  function bit prp_build(tb_prp_cmd c, int page, int offset, int length,
                         output longint unsigned prp1, output longint unsigned prp2);
    int npages = 1 + (length - (page - offset) + page - 1) / page;
    int list_offset = rng.percent(60) ? page - 8 * rng.range(2, 6) : 8 * rng.range(0, page / 8 - 1);
    int room = (page - list_offset) / 8;
    int left = npages - 1;
    int nlists = 1;
    int next = 1;
    int list = 0;
    longint unsigned slot;
    while (left > room) begin
      left -= room - 1;
      room = page / 8;
      nlists++;
    end
    if (npages > free_frames.size() || nlists > free_lists.size()) return 1'b0;
    repeat (npages) c.frames.push_back(free_frames.pop_front());
    repeat (nlists) c.lists.push_back(free_lists.pop_front());
    prp1 = c.frames[0] + longint'(offset);
    slot = c.lists[0] + longint'(list_offset);
    prp2 = slot;
    room = (page - list_offset) / 8;
    while (next < npages) begin
      if (room == 1 && npages - next > 1) begin
        list++;
        env.host.sw_write64(slot, c.lists[list]);
        slot = c.lists[list];
        room = page / 8;
      end else begin
        env.host.sw_write64(slot, c.frames[next++]);
        slot += 8;
        room--;
      end
    end
    return 1'b1;
  endfunction

  function bit prp_post(int func, int sqid, int page);
    tb_prp_cmd c = new;
    int key = prp_sq_key(func, sqid);
    int offset = rng.percent(80) ? 4 * rng.range(1, page / 4 - 1) : 0;
    int blocks = prp_blocks(page, offset);
    int length = 512 * blocks;
    bit write = rng.percent(50);
    longint unsigned prp1;
    longint unsigned prp2;
    c.cid = prp_cid[key];
    if (!prp_build(c, page, offset, length, prp1, prp2)) return 1'b0;
    prp_cid[key] = (prp_cid[key] + 1) % 65536;
    if (write) begin
      int done = 0;
      foreach (c.frames[i]) begin
        int start = i == 0 ? offset : 0;
        int take = page - start < length - done ? page - start : length - done;
        if (take <= 0) break;
        env.host.sw_pattern(c.frames[i] + longint'(start), take, c.cid);
        done += take;
      end
    end
    prp_inflight[tb_be::cmd_key(func, sqid, c.cid)] = c;
    prp_out[key]++;
    env.sw.post(
        func, sqid, sqe(
        write ? 8'h01 : 8'h02, c.cid, 1, prp1, prp2, rng.range(0, 32'h000F_0000), 0, blocks - 1));
    return 1'b1;
  endfunction

  // each I/O CQE retires its command and gives its pages back, last used first
  function int prp_drain();
    int retired = 0;
    while (env.sw.fresh.size() > 0) begin
      tb_cqe e = env.sw.fresh.pop_front();
      longint key = tb_be::cmd_key(e.func, e.sqid, e.cid);
      tb_prp_cmd c;
      if (e.cqid == 0) continue;
      if (!prp_inflight.exists(key)) begin
        tb_fail(
            $sformatf(
            "CQE for function %0d sqid %0d cid %0d, which is not outstanding", e.func, e.sqid, e.cid
            ));
        return retired;
      end
      check(e.status == STATUS_OK, $sformatf(
            "function %0d sqid %0d cid %0d completed with status 0x%04h",
            e.func,
            e.sqid,
            e.cid,
            e.status
            ));
      c = prp_inflight[key];
      foreach (c.frames[i]) free_frames.push_front(c.frames[i]);
      foreach (c.lists[i]) free_lists.push_front(c.lists[i]);
      prp_inflight.delete(key);
      prp_out[prp_sq_key(e.func, e.sqid)]--;
      retired++;
    end
    return retired;
  endfunction

  // back-end transfers admitted and not yet done
  task automatic prp_monitor();
    active_peak = 0;
    active_cycles_16 = 0;
    active_cycles_32 = 0;
    while (monitor_on) begin
      int active;
      @(posedge env.sys.clk);
      active = int'(env.be.xfer_taken) - env.be.done_log.size();
      if (active > active_peak) active_peak = active;
      if (active >= 16) active_cycles_16++;
      if (active >= 32) active_cycles_32++;
    end
  endtask

  task automatic t_prp_slots();
    int funcs = !virt_en ? 1 : NUM_FUNC < 4 ? NUM_FUNC : 4;
    int queues = funcs == 1 ? 4 : 2;
    int total = NUM_TAG >= 1024 ? 200 : 100;
    int depth = NUM_TAG >= 1024 ? 16 : 8;
    int latency[4] = '{400, 686, 533, 533};
    int jitter[4] = '{25, 25, 0, 25};
    int page[int];
    int posted = 0;
    int completed = 0;
    longint start;
    split_funcs(funcs);
    for (int f = 0; f < funcs; f++) begin
      page[f] = f == 1 ? 8192 : 4096;
      enable(f, page[f] == 8192 ? CC_ENABLE | 32'h80 : CC_ENABLE);
      namespace(f);
      for (int q = 1; q <= queues; q++) begin
        create_cq(f, q, 256, q);
        create_sq(f, q, 64, q);
        msix_vector(f, q, 1'b0);
        prp_out[prp_sq_key(f, q)] = 0;
        prp_cid[prp_sq_key(f, q)] = rng.range(0, 4095);
      end
    end
    env.wait_idle();
    if (failed()) return;

    // back-end completions out of order, each command's data in up to six transfers in random order
    env.be.random = 1'b1;
    env.be.delay_max = 300;
    env.be.split_max = 6;
    env.be.gap_pct = 10;
    prp_pools();
    env.host.list_lo = LIST_AREA;
    env.host.list_hi = LIST_AREA + FRAME_SIZE * LIST_FRAMES;
    env.sw.collect   = 1'b1;
    env.sw.fresh.delete();
    monitor_on = 1'b1;
    fork
      prp_monitor();
    join_none

    // every SQ kept at its depth, with the host latency changed by quarters
    start = env.cycle;
    while (completed < total && !failed()) begin
      int phase = posted * 4 / total;
      env.host.latency = latency[phase>3?3 : phase];
      env.host.jitter_pct = jitter[phase>3?3 : phase];
      for (int f = 0; f < funcs; f++)
      for (int q = 1; q <= queues; q++)
      if (posted < total && prp_out[prp_sq_key(f, q)] < depth && prp_post(f, q, page[f])) posted++;
      env.cycles(4);
      completed += prp_drain();
      if (env.cycle - start > 1_500_000) begin
        void'(ocn_model_pending());
        tb_fail($sformatf(
                "%0d of %0d PRP commands without CQE, waiting for: %s",
                total - completed,
                total,
                ocn_model_pending_text()
                ));
        return;
      end
    end
    monitor_on = 1'b0;
    if (failed()) return;

    $display(
        "measure: prp_slots commands=%0d cycles=%0d transfers_peak=%0d cycles_at_16=%0d cycles_at_32=%0d list_reads_peak=%0d",
        completed, env.cycle - start, active_peak, active_cycles_16, active_cycles_32,
        env.host.list_total_peak);
    check(env.host.list_total_peak <= LIST_RD_SLOTS, $sformatf(
          "%0d PRP list reads outstanding, limit %0d", env.host.list_total_peak, LIST_RD_SLOTS));
    foreach (env.host.list_peak[f])
      check(env.host.list_peak[f] <= 4, $sformatf(
            "%0d PRP list reads of function %0d outstanding, limit 4", env.host.list_peak[f], f));
    check(prp_inflight.size() == 0, $sformatf("%0d PRP commands left", prp_inflight.size()));
    finish();
  endtask

endclass
