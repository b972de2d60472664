// one SQ and its CQ, kept at a set depth of one kind of command
class tb_perf_queue;
  int func;
  int qid;
  int qclass;
  int depth;
  // 512-byte blocks per command, 0 for a Flush
  int blocks;
  bit write;
  bit running;
  int ring_period;
  longint next_ring;

  tb_cq cq;
  int outstanding;
  longint rung;
  longint fetched;
  int cid_next;
  int slot_of_cid[int];
  int free_slots[$];
  longint unsigned prp1[$];
  longint unsigned prp2[$];

  // doorbell that made each command of the light function available
  int unrung_cids[$];
  tb_bar_op ring_of_cid[int];
endclass

class tb_ocn_tests_perf extends tb_ocn_tests;
  localparam longint unsigned PERF_ADMIN_BASE = 64'h0800_0000;
  localparam longint unsigned PERF_SQ_BASE = 64'h1_0000_0000;
  localparam longint unsigned PERF_CQ_BASE = 64'h2_0000_0000;
  localparam longint unsigned PERF_LIST_BASE = 64'h3_0000_0000;
  localparam longint unsigned PERF_DATA_BASE = 64'h4_0000_0000;
  localparam longint unsigned PERF_MSIX_BASE = 64'hFEE0_0000;
  localparam int unsigned CC_RR = 32'h0046_0001;
  localparam int unsigned CC_WRR = 32'h0046_0801;
  localparam longint unsigned NSZE = 64'h400_0000;
  localparam int BE_BUF_FIRST = 32'h1000_0000;

  tb_perf_queue queues[$];
  longint unsigned perf_data_next;
  longint unsigned perf_list_next;
  // the back end's buffer allocations wrap within this many bytes
  int be_buf_window;

  // host port counters, kept while window is set
  longint now;
  bit window;
  longint window_cycles;
  longint w_busy;
  longint r_busy;
  longint cqe_writes;
  longint data_bytes[NUM_FUNC];
  longint sqes_fetched[int];
  longint sqes_total;
  // reads that took every entry rung so far, so the SQ was left empty
  longint dry_reads;
  tb_perf_queue queue_of[int];

  typedef struct {
    longint unsigned addr;
    int func;
  } perf_aw_t;
  typedef struct {
    int bytes;
    bit last;
    bit counted;
  } perf_w_t;
  perf_aw_t aw_q[$];
  perf_w_t w_q[$];

  // totals since the monitor started, against the host memory's own counts
  longint all_w;
  longint all_ar;
  longint host_w_base;
  longint host_ar_base;

  // light function samples
  int light_func;
  int light_next;
  int samples[$];
  // doorbell to dispatch less the latency of the command's own SQE read
  int over_read[$];
  // completion message handshake to the CQE's AW, and the CQE's B to the MSI-X AW
  int cqe_samples[$];
  int msix_samples[$];

  // light commands whose MSI-X write has not been seen, oldest first
  typedef struct {
    int tag;
    bit counted;
    longint dispatch;
    longint cpl;
    int cqe_seq;
    longint cqe_aw;
  } light_cmd_t;
  light_cmd_t light_cmds[$];
  int light_watch_seq;
  longint light_read_ar[int];
  int light_read_latency;

  function new(tb_ocn_env env);
    super.new(env);
    perf_data_next = PERF_DATA_BASE;
    perf_list_next = PERF_LIST_BASE;
    be_buf_window = 32'h0100_0000;
    light_func = -1;
    light_next = 0;
    light_watch_seq = -1;
    light_read_latency = 0;
    now = 0;
    window = 1'b0;
  endfunction

  task automatic run_perf(input string name, output bit found);
    found = 1'b1;
    case (name)
      "top_throughput": t_throughput();
      "top_light_latency_reads": t_light_latency(1'b0, 1'b0);
      "top_light_latency_writes": t_light_latency(1'b1, 1'b0);
      "top_light_latency_read_data": t_light_latency(1'b0, 1'b1);
      "top_fairness": t_fairness();
      "top_wrr": t_wrr();
      default: found = 1'b0;
    endcase
  endtask

  // address map

  function longint unsigned admin_sq(int func);
    return PERF_ADMIN_BASE + 64'h2000 * longint'(func);
  endfunction

  function longint unsigned admin_cq(int func);
    return admin_sq(func) + 64'h1000;
  endfunction

  function longint unsigned io_sq(int func, int qid);
    return PERF_SQ_BASE + 64'h100_0000 * longint'(func) + 64'h4_0000 * longint'(qid);
  endfunction

  function longint unsigned io_cq(int func, int qid);
    return PERF_CQ_BASE + 64'h100_0000 * longint'(func) + 64'h1_0000 * longint'(qid);
  endfunction

  function longint unsigned data_span(int length);
    longint unsigned base = perf_data_next;
    perf_data_next += (longint'(length) + 64'hFFF) & ~64'hFFF;
    return base;
  endfunction

  // bring-up through control requests

  task automatic ctl_ok(ctl_op_e op, int func, int index, longint unsigned arg0,
                        longint unsigned arg1);
    ctl_rc_e rc;
    env.fw.ctl(op, func, index, arg0, arg1, rc);
    check(rc == CR_OK, $sformatf(
          "%s for function %0d index %0d answered %s", op.name(), func, index, rc.name()));
  endtask

  task automatic resources(int func, int qbase, int qcount, int vbase, int vcount);
    ctl_ok(
        CTL_FUNC_RES, func, 0,
        longint'(qbase) | longint'(qcount) << 16 | longint'(vbase) << 32 | longint'(vcount) << 48,
        0);
  endtask

  task automatic vector(int func, int local_vector);
    int unsigned entry = 32'h8000 + 16 * local_vector;
    longint unsigned addr = PERF_MSIX_BASE + 64'h1000 * longint'(func) + 16 * longint'(local_vector);
    env.write32(func, entry, 32'(addr));
    env.write32(func, entry + 4, 0);
    env.write32(func, entry + 8, 32'h4000 + (32'(func) << 8) + 32'(local_vector));
    env.write32(func, entry + 12, 0);
  endtask

  task automatic perf_enable(int func, int unsigned cc, bit with_vector);
    int unsigned csts;
    int polls = 0;
    void'(env.sw.add_sq(func, 0, admin_sq(func), 16));
    void'(env.sw.add_cq(func, 0, admin_cq(func), 16));
    env.write32(func, 32'h24, 32'h000F_000F);
    env.write64(func, 32'h28, admin_sq(func));
    env.write64(func, 32'h30, admin_cq(func));
    if (with_vector) vector(func, 0);
    env.write32(func, 32'h14, cc);
    do begin
      env.read32(func, 32'h1C, csts);
      if (++polls > 500) begin
        tb_fail($sformatf("CSTS.RDY of function %0d not set after %0d reads", func, polls));
        return;
      end
    end while (!csts[0]);
  endtask

  task automatic namespace_for(int funcs[$]);
    ctl_ok(CTL_NS_FORMAT, 0, 0, NSZE, 64'd1);
    foreach (funcs[i]) ctl_ok(CTL_NS_ATTACH, funcs[i], 0, 64'd1, 0);
  endtask

  // a queue pair with its data pages; every slot of the depth owns its own pages
  task automatic add_queue(int func, int qid, int size, int cq_size, int vector_index, bit ien,
                           int qclass, int depth, int blocks, bit write, output tb_perf_queue q);
    int length = 512 * blocks;
    int pages = (length + 4095) / 4096;
    q = new;
    q.func = func;
    q.qid = qid;
    q.qclass = qclass;
    q.depth = depth;
    q.blocks = blocks;
    q.write = write;
    q.running = 1'b0;
    q.ring_period = 1;
    q.next_ring = 0;
    q.outstanding = 0;
    q.cid_next = 1;
    q.rung = 0;
    q.fetched = 0;
    queue_of[func*65536+qid] = q;

    q.cq = env.sw.add_cq(func, qid, io_cq(func, qid), cq_size);
    ctl_ok(CTL_CQ_CREATE, func, qid, io_cq(func, qid),
           longint'(cq_size - 1) | longint'(vector_index) << 16 | longint'(ien) << 32);
    void'(env.sw.add_sq(func, qid, io_sq(func, qid), size));
    ctl_ok(CTL_SQ_CREATE, func, qid, io_sq(func, qid),
           longint'(size - 1) | longint'(qid) << 16 | longint'(qclass) << 32);

    for (int slot = 0; slot < depth; slot++) begin
      longint unsigned base = 0;
      longint unsigned second = 0;
      if (blocks > 0) begin
        base = data_span(length);
        if (write) env.host.sw_pattern(base, length, func * 64 + qid);
        if (pages == 2) second = base + 64'h1000;
        if (pages > 2) begin
          second = perf_list_next;
          perf_list_next += 64'h1000;
          for (int p = 1; p < pages; p++)
          env.host.sw_write64(second + 8 * longint'(p - 1), base + 64'h1000 * longint'(p));
        end
      end
      q.prp1.push_back(base);
      q.prp2.push_back(second);
      q.free_slots.push_back(slot);
    end
    queues.push_back(q);
  endtask

  // traffic

  function void post_one(tb_perf_queue q);
    int slot = q.free_slots.pop_front();
    int cid = q.cid_next;
    logic [511:0] s;
    q.cid_next = q.cid_next % 65535 + 1;
    if (q.blocks == 0) begin
      s = sqe(8'h00, cid, 1, 0, 0);
    end else begin
      longint unsigned lba = longint'($urandom_range(
          int'(NSZE / longint'(q.blocks)) - 1
      )) * longint'(q.blocks);
      s = sqe(
          q.write ? 8'h01 : 8'h02,
          cid,
          1,
          q.prp1[slot],
          q.prp2[slot],
          lba[31:0],
          lba[63:32],
          q.blocks - 1
      );
    end
    env.sw.post(q.func, q.qid, s, 1'b0);
    q.slot_of_cid[cid] = slot;
    q.unrung_cids.push_back(cid);
    q.outstanding++;
  endfunction

  function void serve_queue(tb_perf_queue q);
    while (q.cq.seen.size() > 0) begin
      tb_cqe e = q.cq.seen.pop_front();
      if (e.status != STATUS_OK)
        tb_fail($sformatf(
                "function %0d sqid %0d cid %0d completed with status 0x%04h",
                q.func,
                e.sqid,
                e.cid,
                e.status
                ));
      if (!q.slot_of_cid.exists(e.cid)) begin
        tb_fail($sformatf(
                "function %0d sqid %0d: CQE for cid %0d not outstanding", q.func, q.qid, e.cid));
        continue;
      end
      q.free_slots.push_back(q.slot_of_cid[e.cid]);
      q.slot_of_cid.delete(e.cid);
      q.outstanding--;
    end

    if (q.running) while (q.outstanding < q.depth) post_one(q);

    if (q.unrung_cids.size() > 0 && now >= q.next_ring) begin
      tb_bar_op op = env.sw.ring_sq(q.func, q.qid);
      if (q.func == light_func) foreach (q.unrung_cids[i]) q.ring_of_cid[q.unrung_cids[i]] = op;
      q.rung += longint'(q.unrung_cids.size());
      q.unrung_cids.delete();
      q.next_ring = now + longint'(q.ring_period);
    end
  endfunction

  // doorbell W handshake to the first cycle the back end sees the command
  function void light_samples();
    while (light_next < env.be.cmd_log.size()) begin
      be_cmd_t c = env.be.cmd_log[light_next];
      int cid = int'(c.sqe[31:16]);
      light_next++;
      if (c.kind != CM_CMD || int'(c.func) != light_func) continue;
      foreach (queues[i])
      if (queues[i].func == light_func && queues[i].qid == int'(c.sqid) &&
          queues[i].ring_of_cid.exists(
              cid
          )) begin
        tb_bar_op op = queues[i].ring_of_cid[cid];
        int cycles = int'(env.be.cmd_first_valid[light_next-1] - op.w_cycle);
        queues[i].ring_of_cid.delete(cid);
        if (window) begin
          samples.push_back(cycles);
          over_read.push_back(cycles - light_read_latency);
        end
        begin
          light_cmd_t l;
          l.tag = int'(c.tag);
          l.counted = window;
          l.dispatch = env.be.cmd_cycle[light_next-1];
          l.cpl = -1;
          l.cqe_seq = -1;
          light_cmds.push_back(l);
        end
      end
    end
  endfunction

  // completion, CQE and MSI-X write of the light command, from the host port's
  // watch of the light function's writes
  function void light_steps();
    longint unsigned cq_lo = io_cq(light_func, 1);
    longint unsigned vector_addr = PERF_MSIX_BASE + 64'h1000 * longint'(light_func) + 16;
    int seq = light_watch_seq;
    foreach (light_cmds[i])
    if (light_cmds[i].cpl < 0 && env.be.cpl_cycle.exists(
            light_cmds[i].tag
        ) && env.be.cpl_cycle[light_cmds[i].tag] >= light_cmds[i].dispatch)
      light_cmds[i].cpl = env.be.cpl_cycle[light_cmds[i].tag];
    while ((seq < 0 ? env.host.watch_aw.first(
        seq
    ) : env.host.watch_aw.next(
        seq
    )) != 0) begin
      longint unsigned addr = env.host.watch_addr[seq];
      longint aw = env.host.watch_aw[seq];
      light_watch_seq = seq;
      if (addr >= cq_lo && addr < cq_lo + 16 * 16) begin
        foreach (light_cmds[i])
        if (light_cmds[i].cqe_seq < 0) begin
          if (light_cmds[i].cpl < 0)
            tb_fail($sformatf("CQE of the light function at cycle %0d before its completion", aw));
          light_cmds[i].cqe_seq = seq;
          light_cmds[i].cqe_aw  = aw;
          break;
        end
      end else if (addr == vector_addr && light_cmds.size() > 0 && light_cmds[0].cqe_seq >= 0 &&
                   env.host.watch_b.exists(
              light_cmds[0].cqe_seq
          )) begin
        light_cmd_t l = light_cmds.pop_front();
        if (l.counted) begin
          cqe_samples.push_back(int'(l.cqe_aw - l.cpl));
          msix_samples.push_back(int'(aw - env.host.watch_b[l.cqe_seq]));
        end
      end
    end
  endfunction

  function int percentile_999(int values[$]);
    if (values.size() == 0) return 0;
    values.sort();
    return values[(values.size()*999+999)/1000-1];
  endfunction

  function void count_fetch(longint unsigned addr, int beats, int func);
    int key;
    int count = beats / 2;
    if (addr < PERF_SQ_BASE || addr >= PERF_CQ_BASE) return;
    key = func * 65536 + int'((addr - io_sq(func, 0)) / 64'h4_0000);
    if (queue_of.exists(key)) begin
      queue_of[key].fetched += longint'(count);
      if (window && queue_of[key].fetched >= queue_of[key].rung) dry_reads++;
    end
    if (!window) return;
    if (!sqes_fetched.exists(key)) sqes_fetched[key] = 0;
    sqes_fetched[key] += longint'(count);
    sqes_total += longint'(count);
  endfunction

  // W beats are matched to their AW in order, as the host memory does
  task automatic monitor();
    virtual tb_ocn_axi_if vif = env.host.vif;
    all_w = 0;
    all_ar = 0;
    host_w_base = env.host.write_beats;
    host_ar_base = env.host.reads;
    forever begin
      @(posedge env.sys.clk);
      now++;
      if (now % 10000 == 0 && $test$plusargs("PERF_PROGRESS")) begin
        $display(
            "perf: cycle %0d outstanding %0d window %0d w_busy %0d cqe %0d sqes %0d be_cmds %0d bar_queue %0d",
            now, outstanding(), window_cycles, w_busy, cqe_writes, sqes_total,
            env.be.cmd_log.size(), env.bar.q.size());
        $fflush();
      end
      if (window) window_cycles++;
      if (vif.arvalid && vif.arready) begin
        all_ar++;
        count_fetch(vif.araddr, int'(vif.arlen) + 1, int'(vif.aruser));
        if (light_func >= 0 && int'(vif.aruser) == light_func && vif.araddr >= io_sq(
                light_func, 1
            ) && vif.araddr < io_sq(
                light_func, 2
            ))
          light_read_ar[int'(vif.arid)] = now;
      end
      if (vif.rvalid && vif.rready && light_read_ar.exists(int'(vif.rid))) begin
        light_read_latency = int'(now - light_read_ar[int'(vif.rid)]);
        light_read_ar.delete(int'(vif.rid));
      end
      if (vif.rvalid && vif.rready && window) r_busy++;
      if (vif.awvalid && vif.awready) begin
        perf_aw_t a;
        a.addr = vif.awaddr;
        a.func = int'(vif.awuser);
        aw_q.push_back(a);
        if (window && a.addr >= PERF_CQ_BASE && a.addr < PERF_LIST_BASE) cqe_writes++;
      end
      if (vif.wvalid && vif.wready) begin
        perf_w_t w;
        w.bytes = $countones(vif.wstrb);
        w.last = vif.wlast;
        w.counted = window;
        w_q.push_back(w);
        all_w++;
        if (window) w_busy++;
      end
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        perf_w_t w = w_q.pop_front();
        if (w.counted && aw_q[0].addr >= PERF_DATA_BASE)
          data_bytes[aw_q[0].func] += longint'(w.bytes);
        if (w.last) void'(aw_q.pop_front());
      end
    end
  endtask

  task automatic serve();
    forever begin
      @(posedge env.sys.clk);
      foreach (queues[i]) serve_queue(queues[i]);
      if (light_func >= 0) begin
        light_samples();
        light_steps();
      end
      // read data for the back end is written at dispatch, so the window
      // must stay larger than the buffer bytes of every command in flight
      if (env.be.buf_next >= baddr_t'(BE_BUF_FIRST + be_buf_window)) env.be.buf_next = BE_BUF_FIRST;
    end
  endtask

  function void start_window();
    window = 1'b1;
    window_cycles = 0;
    w_busy = 0;
    r_busy = 0;
    cqe_writes = 0;
    sqes_total = 0;
    dry_reads = 0;
    sqes_fetched.delete();
    foreach (data_bytes[f]) data_bytes[f] = 0;
    samples.delete();
    over_read.delete();
    cqe_samples.delete();
    msix_samples.delete();
  endfunction

  function void run_queues(bit on);
    foreach (queues[i]) queues[i].running = on;
  endfunction

  function int outstanding();
    int n = 0;
    foreach (queues[i]) n += queues[i].outstanding;
    return n;
  endfunction

  task automatic start_traffic();
    fork
      monitor();
      serve();
    join_none
  endtask

  // stop posting, let every command complete, then the final checks
  task automatic drain(int limit);
    int n = 0;
    run_queues(1'b0);
    while (outstanding() > 0 && !tb_ocn_check_pkg::failed) begin
      @(posedge env.sys.clk);
      if (++n > limit) begin
        void'(ocn_model_pending());
        tb_fail($sformatf(
                "%0d commands outstanding after %0d cycles of drain, model waits for: %s",
                outstanding(),
                limit,
                ocn_model_pending_text()
                ));
        return;
      end
    end
    env.wait_idle(limit);
    check(all_w == env.host.write_beats - host_w_base && all_ar == env.host.reads - host_ar_base,
          $sformatf(
          "port monitor saw %0d W beats and %0d ARs, host memory %0d and %0d",
          all_w,
          all_ar,
          env.host.write_beats - host_w_base,
          env.host.reads - host_ar_base
          ));
    finish();
  endtask

  // Stop posting and clear CC.EN, so the commands still in flight end with
  // the reset drain instead of running through the block for another
  // 2,048 x 130 cycles. Every CQE and byte written before is still compared.
  task automatic end_by_reset(int func, int unsigned cc, int limit);
    int keys[$];
    int n = 0;
    run_queues(1'b0);
    env.cycles(4);
    env.write32(func, 32'h14, cc & ~32'h1);
    foreach (env.sw.sqs[k]) if (env.sw.sqs[k].func == func) keys.push_back(k);
    foreach (keys[i]) env.sw.sqs.delete(keys[i]);
    keys.delete();
    foreach (env.sw.cqs[k]) if (env.sw.cqs[k].func == func) keys.push_back(k);
    foreach (keys[i]) env.sw.cqs.delete(keys[i]);
    while (!(env.fw.vif.evt_valid && env.fw.vif.evt.etype == EVT_RESET_DONE &&
             int'(env.fw.vif.evt.func) == func) && !tb_ocn_check_pkg::failed) begin
      @(posedge env.sys.clk);
      if (++n > limit) begin
        void'(ocn_model_pending());
        tb_fail($sformatf(
                "no reset done event for function %0d in %0d cycles, model waits for: %s",
                func,
                limit,
                ocn_model_pending_text()
                ));
        return;
      end
    end
    env.wait_idle(limit);
    check(all_w == env.host.write_beats - host_w_base && all_ar == env.host.reads - host_ar_base,
          $sformatf(
          "port monitor saw %0d W beats and %0d ARs, host memory %0d and %0d",
          all_w,
          all_ar,
          env.host.write_beats - host_w_base,
          env.host.reads - host_ar_base
          ));
    finish();
  endtask

  function void long_watchdog();
    if (!$test$plusargs("WATCHDOG=")) env.watchdog = 2_000_000;
  endfunction

  function string permille(longint part, longint whole);
    longint value = whole == 0 ? 0 : (part * 1000 + whole / 2) / whole;
    return $sformatf("%0d.%01d", value / 10, value % 10);
  endfunction

  // tests

  // one function, 64 queues of depth 32, 4 KB random reads
  task automatic t_throughput();
    int warm = 10000;
    int span = 40000;
    tb_perf_queue q;
    longint cycles_x10;
    env.set_stall(0);
    be_buf_window = 32'h0060_0000;
    long_watchdog();
    perf_enable(0, CC_RR, 1'b1);
    namespace_for('{0});
    for (int qid = 1; qid <= 64; qid++) begin
      vector(0, qid);
      add_queue(0, qid, 64, 64, qid, 1'b1, 0, 32, 8, 1'b0, q);
      env.sw.cqs[env.sw.key(0, qid)].poll_period = 8;
    end
    start_traffic();
    run_queues(1'b1);
    env.cycles(warm);
    start_window();
    env.cycles(span);
    window = 1'b0;
    cycles_x10 = cqe_writes == 0 ? 0 : (window_cycles * 10 + cqe_writes / 2) / cqe_writes;
    $display(
        "measure: throughput w_busy=%s%% cycles_per_command=%0d.%01d commands=%0d window=%0d host_latency=%0d+-%0d%% limit_busy=90%% limit_cycles=142",
        permille(w_busy, window_cycles), cycles_x10 / 10, cycles_x10 % 10, cqe_writes,
        window_cycles, env.host.latency, env.host.jitter_pct);
    end_by_reset(0, CC_RR, 200000);
    check(w_busy * 10 >= window_cycles * 9, $sformatf(
          "host W channel busy %s%% of %0d cycles, target at least 90%%",
          permille(
              w_busy, window_cycles
          ),
          window_cycles
          ));
    check(cqe_writes > 0 && window_cycles <= 142 * cqe_writes, $sformatf(
          "%0d cycles per completed command, target at most 142", cycles_x10 / 10));
  endtask

  // A heavy function floods the block, with interrupts on every CQ, while a
  // light one issues one command at a time. Doorbell to dispatch is held
  // to the latency of the command's own SQE read plus 600, the completion
  // steps to the nominal latency plus 600. The light function issues Flush
  // commands, or with light_data 4 KB reads against function 0 at depth 32.
  task automatic t_light_latency(bit heavy_writes, bit light_data);
    int heavy = light_data ? 0 : 1;
    int heavy_size = light_data ? 64 : 32;
    int heavy_depth = light_data ? 32 : 16;
    int light_blocks = light_data ? 8 : 0;
    int sample_count = 300;
    string kind = light_data ? "read_data" : heavy_writes ? "writes" : "reads";
    string channel = heavy_writes ? "r" : "w";
    int warm = 20000;
    int slack = 600;
    int limit = env.host.latency + slack;
    int waited = 0;
    int p999;
    int p999_over;
    int p999_cqe;
    int p999_msix;
    longint busy;
    tb_perf_queue q;
    env.set_stall(0);
    be_buf_window = 32'h0040_0000;
    long_watchdog();
    light_func = heavy + 1;
    env.host.watch_func = light_func;
    for (int f = 0; f <= light_func; f++) resources(f, 32 * f, 32, 32 * f, 32);
    perf_enable(heavy, CC_RR, 1'b1);
    perf_enable(light_func, CC_RR, 1'b1);
    namespace_for('{heavy, light_func});
    for (int qid = 1; qid <= 8; qid++) begin
      vector(heavy, qid);
      add_queue(heavy, qid, heavy_size, heavy_size, qid, 1'b1, 0, heavy_depth, 8, heavy_writes, q);
    end
    vector(light_func, 1);
    add_queue(light_func, 1, 16, 16, 1, 1'b1, 0, 1, light_blocks, 1'b0, q);

    start_traffic();
    run_queues(1'b1);
    q.running = 1'b0;
    env.cycles(warm);
    start_window();
    q.running = 1'b1;
    while (samples.size() < sample_count && !tb_ocn_check_pkg::failed) env.cycles(100);
    q.running = 1'b0;
    while (msix_samples.size() < samples.size() && waited < 200 && !tb_ocn_check_pkg::failed) begin
      env.cycles(100);
      waited++;
    end
    window = 1'b0;
    if (samples.size() == 0) begin
      tb_fail("no light function sample taken");
      return;
    end

    p999 = percentile_999(samples);
    p999_over = percentile_999(over_read);
    p999_cqe = percentile_999(cqe_samples);
    p999_msix = percentile_999(msix_samples);
    busy = heavy_writes ? r_busy : w_busy;
    $display(
        "measure: light_latency_%s dispatch_p999=%0d dispatch_over_own_read_p999=%0d cqe_p999=%0d msix_p999=%0d samples=%0d/%0d/%0d heavy_%s_busy=%s%% host_latency=%0d+-%0d%% limit=%0d",
        kind, p999, p999_over, p999_cqe, p999_msix, samples.size(), cqe_samples.size(),
        msix_samples.size(), channel, permille(busy, window_cycles), env.host.latency,
        env.host.jitter_pct, limit);
    drain(200000);
    check(busy * 10 >= window_cycles * 9, $sformatf(
          "the heavy function kept the host %s channel only %s%% busy, so it did not saturate",
          heavy_writes ? "R" : "W",
          permille(
              busy, window_cycles
          )
          ));
    check(cqe_samples.size() == samples.size() && msix_samples.size() == samples.size(), $sformatf(
          "%0d light function samples, of which %0d have a CQE and %0d an MSI-X write",
          samples.size(),
          cqe_samples.size(),
          msix_samples.size()
          ));
    check(p999_over <= slack, $sformatf(
          "light function doorbell to dispatch 99.9th percentile %0d cycles over its own SQE read, limit %0d (%0d cycles in all)",
          p999_over,
          slack,
          p999
          ));
    check(p999_cqe <= limit, $sformatf(
          "light function completion message to CQE AW 99.9th percentile %0d cycles, limit %0d",
          p999_cqe,
          limit
          ));
    check(
        p999_msix <= limit, $sformatf(
        "light function CQE B to MSI-X AW 99.9th percentile %0d cycles, limit %0d", p999_msix, limit
        ));
  endtask

  // eight functions at equal DMA weight, half with 4 KB and half with 128 KB reads
  task automatic t_fairness();
    int warm = 20000;
    int span = 200000;
    int funcs[$];
    longint total = 0;
    int low = 1000;
    int high = 0;
    string shares = "";
    tb_perf_queue q;
    env.set_stall(0);
    be_buf_window = 32'h0080_0000;
    long_watchdog();
    for (int f = 0; f < 8; f++) begin
      funcs.push_back(f);
      resources(f, 32 * f, 32, 32 * f, 32);
      ctl_ok(CTL_DMA_WEIGHT, f, 0, 64'd4096, 0);
    end
    for (int f = 0; f < 8; f++) perf_enable(f, CC_RR, 1'b1);
    namespace_for(funcs);
    for (int f = 0; f < 8; f++) begin
      vector(f, 1);
      if (f < 4) add_queue(f, 1, 32, 32, 1, 1'b1, 0, 8, 8, 1'b0, q);
      else add_queue(f, 1, 8, 8, 1, 1'b1, 0, 2, 256, 1'b0, q);
    end

    start_traffic();
    run_queues(1'b1);
    env.cycles(warm);
    start_window();
    env.cycles(span);
    window = 1'b0;
    for (int f = 0; f < 8; f++) total += data_bytes[f];
    for (int f = 0; f < 8; f++) begin
      int share = total == 0 ? 0 : int'((data_bytes[f] * 1000 + total / 2) / total);
      shares = {shares, $sformatf(" f%0d=%s%%", f, permille(data_bytes[f], total))};
      if (share < low) low = share;
      if (share > high) high = share;
    end
    $display(
        "measure: fairness%s min=%0d.%01d%% max=%0d.%01d%% bytes=%0d window=%0d limit=12.5+-1.5%%",
        shares, low / 10, low % 10, high / 10, high % 10, total, window_cycles);
    drain(200000);
    check(total > 0, "no host data bytes in the window");
    for (int f = 0; f < 8; f++)
      check(data_bytes[f] * 1000 >= total * 110 && data_bytes[f] * 1000 <= total * 140, $sformatf(
            "function %0d got %s%% of the host data bytes, target 12.5%% +-1.5%%",
            f,
            permille(
                data_bytes[f], total
            )
            ));
  endtask

  // weighted round robin within one function, HPW 3, MPW 1, LPW 0, burst 8
  task automatic t_wrr();
    int warm = 2000;
    int span = 20000;
    int weight[4] = '{0, 4, 2, 1};
    int sqs_of[4] = '{0, 4, 3, 2};
    int size_of[4] = '{0, 100, 124, 128};
    longint fetched[4];
    int ratio[4];
    int qid = 1;
    tb_perf_queue q;
    env.set_stall(0);
    long_watchdog();
    perf_enable(0, CC_WRR, 1'b1);
    namespace_for('{0});
    ctl_ok(CTL_ARB, 0, 0, 64'h0301_0003, 0);
    ctl_ok(CTL_FETCH_LIMIT, 0, 0, 64'd8, 0);
    // the tag cap keeps most commands in the SQs, so every SQ stays
    // backlogged while the block holds at most 128 of them
    ctl_ok(CTL_TAG_PART, 0, 0, 64'd128 << 16, 0);
    // SQ sizes off the 8-entry grid leave a short read at each wrap, so
    // the classes differ in SQEs per grant
    for (int c = 1; c <= 3; c++)
      for (int i = 0; i < sqs_of[c]; i++) begin
        add_queue(0, qid, size_of[c], 256, 1, 1'b0, c, size_of[c] - 1, 0, 1'b0, q);
        q.ring_period = 256;
        env.sw.cqs[env.sw.key(0, qid)].poll_period = 256;
        qid++;
      end

    start_traffic();
    run_queues(1'b1);
    start_window();
    while (sqes_total < warm && !tb_ocn_check_pkg::failed) env.cycles(1);
    start_window();
    while (sqes_total < span && !tb_ocn_check_pkg::failed) env.cycles(1);
    window = 1'b0;

    foreach (fetched[c]) fetched[c] = 0;
    foreach (queues[i]) begin
      int key = queues[i].func * 65536 + queues[i].qid;
      if (sqes_fetched.exists(key)) fetched[queues[i].qclass] += sqes_fetched[key];
    end
    check(sqes_total > 0, "no SQE fetched in the window");
    for (int c = 1; c <= 3; c++)
      ratio[c] = sqes_total == 0 ? 0 : int'((fetched[c] * 7 * 1000 + sqes_total * weight[c] / 2) /
                      (sqes_total * weight[c]));
    $display(
        "measure: wrr high=%0d.%03d medium=%0d.%03d low=%0d.%03d sqes=%0d/%0d/%0d fetches=%0d dry_reads=%0d cycles=%0d limit=0.98..1.02",
        ratio[1] / 1000, ratio[1] % 1000, ratio[2] / 1000, ratio[2] % 1000, ratio[3] / 1000,
        ratio[3] % 1000, fetched[1], fetched[2], fetched[3], sqes_total, dry_reads, window_cycles);
    drain(100000);
    check(dry_reads == 0, $sformatf(
          "%0d SQE reads found their SQ empty, so the classes were not all backlogged", dry_reads));
    for (int c = 1; c <= 3; c++)
      check(ratio[c] >= 980 && ratio[c] <= 1020, $sformatf(
            "class %0d got %0d.%03d of its weight share", c, ratio[c] / 1000, ratio[c] % 1000));
  endtask

endclass
