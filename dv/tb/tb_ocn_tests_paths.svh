class tb_ocn_tests_paths extends tb_ocn_tests_reset;
  localparam int unsigned CC_WRR = 32'h0046_0801;
  // a PBA read whose AR handshake is this many cycles after the CQE's B must see the firing
  localparam int PBA_BOUND = 128;

  function new(tb_ocn_env env);
    super.new(env);
  endfunction

  function bit owns_paths(string name);
    case (name)
      "top_wrr_urgent", "top_msix_mask_backlog", "top_prp_error_ahead", "top_sgl_bucket_count",
          "top_msix_func_mask_owed", "top_msix_enable_owed", "top_msix_mask_pulse",
          "top_msix_unmask_withdrawn":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_paths(string name);
    case (name)
      "top_wrr_urgent": t_wrr_urgent();
      "top_msix_mask_backlog": t_msix_mask_backlog();
      "top_msix_func_mask_owed": t_msix_level_owed(1'b0);
      "top_msix_enable_owed": t_msix_level_owed(1'b1);
      "top_msix_mask_pulse": t_msix_mask_pulse();
      "top_msix_unmask_withdrawn": t_msix_unmask_withdrawn();
      "top_prp_error_ahead": t_prp_error_ahead();
      "top_sgl_bucket_count": t_sgl_bucket_count();
      default: tb_fail($sformatf("unknown test \"%s\"", name));
    endcase
  endtask

  function int sq_of(longint unsigned addr, int func);
    if (addr < sq_base(func, 1) || addr >= sq_base(func, 64)) return -1;
    return int'((addr - sq_base(func, 0)) / 64'h4_0000);
  endfunction

  // the host has taken count CQEs from the CQ
  task automatic wait_consumed(int func, int cq, int count, int limit = 400000);
    tb_cq c = cq_of(func, cq);
    int   n = 0;
    while (c.consumed < count && !failed()) begin
      @(posedge env.sys.clk);
      if (++n > limit) begin
        void'(ocn_model_pending());
        tb_fail($sformatf(
                "CQ %0d of function %0d has %0d of %0d CQEs after %0d cycles, waiting for: %s",
                cq,
                func,
                c.consumed,
                count,
                limit,
                ocn_model_pending_text()
                ));
        return;
      end
    end
  endtask

  // weighted round robin with urgent

  task automatic t_wrr_urgent();
    int urgent = 7;
    int classes[8] = '{0, 1, 1, 2, 2, 3, 3, 0};
    int first = -1;
    int last = -1;
    int others = 0;
    int early = 0;
    int window = 0;
    int urgent_sqes = 0;
    int first_other = -1;
    longint first_cycle = 0;
    int first_sq = 0;
    tb_bar_op op;
    env.set_stall(0);
    enable(0, CC_WRR);
    namespace(0);
    ctl_ok(CTL_ARB, 0, 0, 64'h0F07_0301);
    ctl_ok(CTL_FETCH_WEIGHT, 0, 0, 64'd8);
    ctl_ok(CTL_FETCH_LIMIT, 0, 0, 64'd32);
    for (int qid = 1; qid <= urgent; qid++) begin
      int size = qid == urgent ? 1024 : 256;
      create_cq(0, qid, size, 0, 1'b0);
      create_sq(0, qid, size, qid, classes[qid]);
    end
    env.wait_idle();

    env.host.ar_log.delete();
    env.host.log_ar = 1'b1;
    for (int qid = 1; qid < urgent; qid++) begin
      repeat (200) void'(flush_cmd(0, qid, 1'b0));
      op = env.sw.ring_sq(0, qid);
    end
    env.wait_op(op);
    repeat (600) void'(flush_cmd(0, urgent, 1'b0));
    op = env.sw.ring_sq(0, urgent);
    env.wait_op(op);
    for (int qid = 1; qid <= urgent; qid++) wait_consumed(0, qid, qid == urgent ? 600 : 200);
    env.host.log_ar = 1'b0;
    if (failed()) return;

    // SQE reads at the host port, in AR order
    foreach (env.host.ar_log[i]) begin
      int qid = sq_of(env.host.ar_log[i].addr, 0);
      if (qid == urgent) begin
        if (first < 0) first = i;
        last = i;
        urgent_sqes += env.host.ar_log[i].beats / 2;
      end
    end
    check(first >= 0 && urgent_sqes == 600, $sformatf(
          "the urgent SQ fetched %0d SQEs, expected 600", urgent_sqes));
    if (first < 0) return;
    for (int i = first + 1; i < last; i++) begin
      int qid = sq_of(env.host.ar_log[i].addr, 0);
      if (qid < 1 || qid > urgent) continue;
      window++;
      if (qid == urgent) continue;
      others++;
      if (window <= 60) early++;
      if (first_other < 0) first_other = i;
    end
    $display("measure: wrr_urgent reads_in_urgent_span=%0d to_other_classes=%0d of_first_60=%0d",
             window, others, early);
    if (first_other >= 0) begin
      first_cycle = env.host.ar_log[first_other].ar_cycle;
      first_sq = sq_of(env.host.ar_log[first_other].addr, 0);
    end
    check(others == 0, $sformatf(
          "%0d of the %0d SQE reads between the urgent SQ's first (cycle %0d) and last (cycle %0d) went to other SQs (%0d of the first 60, first at cycle %0d to SQ %0d), expected none",
          others,
          window,
          env.host.ar_log[first].ar_cycle,
          env.host.ar_log[last].ar_cycle,
          early,
          first_cycle,
          first_sq
          ));
    finish();
  endtask

  // MSI-X writes held off at the host port

  function longint unsigned msix_addr(int vector);
    return MSIX_BASE + 16 * longint'(vector);
  endfunction

  // writes of function 0 to [lo, hi) with their AW after the given cycle
  function int writes_to(longint unsigned lo, longint unsigned hi, longint after);
    int n = 0;
    foreach (env.host.watch_aw[seq])
    if (env.host.watch_addr[seq] >= lo && env.host.watch_addr[seq] < hi && env.host.watch_aw[seq] > after)
      n++;
    return n;
  endfunction

  task automatic vector_mask(int vector, bit masked);
    env.write32(0, 32'h8000 + 16 * vector + 12, 32'(masked));
  endtask

  task automatic flushes(int sqs[$], int count);
    for (int i = 0; i < count; i++) void'(flush_cmd(0, sqs[i%sqs.size()], 1'b0));
    foreach (sqs[i]) void'(env.sw.ring_sq(0, sqs[i]));
  endtask

  function bit cqe_of(int seq, int qid);
    longint unsigned addr = env.host.watch_addr[seq];
    return addr >= cq_base(0, qid) && addr < cq_base(0, qid) + 256;
  endfunction

  function bit msix_write(int seq);
    longint unsigned addr = env.host.watch_addr[seq];
    return addr >= MSIX_BASE && addr < MSIX_BASE + 64'h1000;
  endfunction

  // B cycles of the CQE writes of a CQ not yet in seen. The host port takes
  // CQE write responses in issue order, so a CQE counts from the latest B of
  // itself and of every CQE write issued before it. The watched function
  // writes nothing but CQEs and MSI-X messages here.
  function void new_cqe_responses(int qid, ref bit seen[int], ref longint b_cycles[$]);
    foreach (env.host.watch_b[seq])
    if (!seen.exists(seq) && cqe_of(seq, qid)) begin
      longint taken = env.host.watch_b[seq];
      bit ready = 1'b1;
      foreach (env.host.watch_aw[other])
      if (other != seq && env.host.watch_aw[other] <= env.host.watch_aw[seq] && !msix_write(other))
      begin
        if (!env.host.watch_b.exists(other)) ready = 1'b0;
        else if (env.host.watch_b[other] > taken) taken = env.host.watch_b[other];
      end
      if (!ready) break;
      seen[seq] = 1'b1;
      b_cycles.push_back(taken);
    end
  endfunction

  function int owed(int first, int last);
    int n = 0;
    for (int v = first; v <= last; v++)
    n += ocn_model_msix_expected(0, v) - ocn_model_msix_sent(0, v);
    return n;
  endfunction

  task automatic t_msix_mask_backlog();
    int busy[$] = '{1, 2, 3};
    int consumed[int];
    bit seen[int];
    int answered = 0;
    int sent;
    int n = 0;
    longint unsigned pba;
    longint b_cycles[$];
    longint last_b = 0;
    longint start;
    longint masked_at;
    longint unmasked_at;
    tb_bar_op reads[$];
    enable(0);
    namespace(0);
    foreach (busy[i]) begin
      msix_vector(0, busy[i], 1'b0);
      create_cq(0, busy[i], 64, busy[i]);
      create_sq(0, busy[i], 64, busy[i]);
    end
    for (int v = 5; v <= 6; v++) begin
      msix_vector(0, v, 1'b0);
      create_cq(0, v, 16, v);
      create_sq(0, v, 16, v);
    end
    env.wait_idle();
    env.host.watch_func = 0;
    env.host.slow_lo = MSIX_BASE;
    env.host.slow_hi = MSIX_BASE + 64'h1000;

    // about 30 writes owed on vectors 1 to 3 when vector 5, masked, gets three CQEs
    env.host.slow_min = 1500;
    env.host.slow_max = 2500;
    vector_mask(5, 1'b1);
    masked_at = env.cycle;
    foreach (busy[i]) consumed[busy[i]] = cq_of(0, busy[i]).consumed;
    flushes(busy, 180);
    foreach (busy[i]) wait_consumed(0, busy[i], consumed[busy[i]] + 60);
    $display("tb: %0d MSI-X writes of vectors 1 to 3 owed before the CQEs of vector 5", owed(1, 3));
    flushes('{5}, 3);

    // each CQE's B, then a PBA read PBA_BOUND cycles later
    while (reads.size() < 3 && !failed()) begin
      new_cqe_responses(5, seen, b_cycles);
      if (b_cycles.size() > reads.size() &&
          env.cycle >= b_cycles[reads.size()] + longint'(PBA_BOUND))
        reads.push_back(env.bar.read(0, 32'hC000, 3));
      @(posedge env.sys.clk);
      if (++n > 100000) begin
        tb_fail($sformatf("%0d of 3 CQE write responses of vector 5 seen", b_cycles.size()));
        return;
      end
    end
    foreach (reads[i]) begin
      env.wait_op(reads[i]);
      check(reads[i].rdata[5], $sformatf(
            "PBA reads 0x%016h at AR cycle %0d, %0d cycles after the B of CQE %0d of masked vector 5, expected bit 5 set",
            reads[i].rdata,
            reads[i].ar_cycle,
            reads[i].ar_cycle - b_cycles[i],
            i + 1
            ));
      if (b_cycles[i] > last_b) last_b = b_cycles[i];
    end
    while (env.cycle < last_b + 300 && !failed()) @(posedge env.sys.clk);
    unmasked_at = env.cycle;
    vector_mask(5, 1'b0);
    env.wait_idle(400000);
    sent = writes_to(msix_addr(5), msix_addr(6), masked_at);
    check(
        sent == 1, $sformatf(
        "%0d MSI-X writes of vector 5 after its unmask at cycle %0d, expected 1", sent, unmasked_at
        ));
    check(sent == writes_to(msix_addr(5), msix_addr(6), unmasked_at),
          "MSI-X write of vector 5 while it was masked");
    if (failed()) return;

    // Two firings of vector 6 decided while all 16 MSI-X write slots wait
    // for their B, and one more write ahead of them, then the vector is
    // masked. Neither write may go out, and the PBA bit is set instead.
    env.host.slow_min = 4000;
    env.host.slow_max = 5000;
    foreach (busy[i]) consumed[busy[i]] = cq_of(0, busy[i]).consumed;
    start = env.cycle;
    flushes(busy, 17);
    n = 0;
    while (writes_to(
        msix_addr(1), msix_addr(4), start
    ) < 16 && !failed()) begin
      @(posedge env.sys.clk);
      if (++n > 20000) begin
        tb_fail($sformatf("fewer than 16 MSI-X writes of vectors 1 to 3 in %0d cycles", n));
        return;
      end
    end
    flushes('{6}, 2);
    b_cycles.delete();
    while (b_cycles.size() < 2 && !failed()) begin
      new_cqe_responses(6, seen, b_cycles);
      @(posedge env.sys.clk);
      if (++n > 40000) begin
        tb_fail($sformatf("%0d of 2 CQE write responses of vector 6 seen", b_cycles.size()));
        return;
      end
    end
    foreach (env.host.watch_b[seq])
      if (env.host.watch_aw[seq] > start && env.host.watch_addr[seq] >= msix_addr(
              1
          ) && env.host.watch_addr[seq] < msix_addr(
              4
          ))
        answered++;
    sent = ocn_model_msix_sent(0, 6);
    check(answered == 0 && sent == 0, $sformatf(
          "before the mask of vector 6, %0d MSI-X writes of vectors 1 to 3 answered and %0d of vector 6 sent, expected none",
          answered,
          sent
          ));
    vector_mask(6, 1'b1);
    masked_at = env.cycle;
    foreach (busy[i]) wait_consumed(0, busy[i], consumed[busy[i]] + 17 / 3 + int'(i < 17 % 3));
    env.wait_idle(400000);
    sent = writes_to(msix_addr(6), msix_addr(7), start);
    check(sent == 0, $sformatf(
          "%0d MSI-X writes of vector 6 after its mask at cycle %0d, expected none as both were queued",
          sent,
          masked_at
          ));
    env.read64(0, 32'hC000, pba);
    check(pba == 64'h40, $sformatf(
          "PBA reads 0x%016h after vector 6 was masked with two writes queued, expected 0x40", pba
          ));
    unmasked_at = env.cycle;
    vector_mask(6, 1'b0);
    env.wait_idle();
    sent = writes_to(msix_addr(6), msix_addr(7), unmasked_at);
    check(sent == 1, $sformatf("%0d MSI-X writes of vector 6 after its unmask, expected 1", sent));
    finish();
  endtask

  // owed MSI-X writes and the configuration levels

  task automatic drive_level(bit by_enable, bit masked);
    if (by_enable) env.sys.msix_en[0] <= !masked;
    else env.sys.func_mask[0] <= masked;
  endtask

  function string level_name(bit by_enable);
    return by_enable ? "i_msix_en" : "i_func_mask";
  endfunction

  // MSI-X writes of function 0 to its vector 1 with their AW in [first, last]
  // and a host write sequence number of at least from
  function int vector1_writes(longint first, longint last, int from = 0);
    longint unsigned addr = msix_addr(1);
    int n = 0;
    foreach (env.host.watch_aw[seq])
    if (seq >= from && env.host.watch_addr[seq] == addr && env.host.watch_aw[seq] >= first &&
        env.host.watch_aw[seq] <= last)
      n++;
    return n;
  endfunction

  // Writes answered 1,500 to 2,500 cycles after WLAST keep all 16 MSI-X
  // slots busy, so vector 1 of function 0 owes writes when it is masked.
  task automatic slow_msix();
    env.host.watch_func = 0;
    env.host.slow_lo = MSIX_BASE;
    env.host.slow_hi = MSIX_BASE + 64'h1000;
    env.host.slow_min = 1500;
    env.host.slow_max = 2500;
  endtask

  task automatic fast_host();
    if (!$test$plusargs("WATCHDOG=")) env.watchdog = 30_000;
    env.set_stall(0);
    env.host.latency = 12;
    env.host.jitter_pct = 60;
  endtask

  // Masks vector 1 of function 0 by a level for the given cycles, with no
  // CQE of the function meanwhile, and checks its writes from then on.
  task automatic level_mask_owed(bit by_enable, int length);
    int owed_before = ocn_model_msix_expected(0, 1) - ocn_model_msix_sent(0, 1);
    string level = level_name(by_enable);
    longint masked_at;
    longint unmasked_at;
    int first_after;
    int held;
    int masked;
    int after;
    check(owed_before >= 2, $sformatf(
          "vector 1 of function 0 owes %0d MSI-X writes before the mask, expected at least 2",
          owed_before
          ));
    $display(
        "tb: vector 1 of function 0 has sent %0d MSI-X writes and owes %0d at cycle %0d, %s masks it for %0d cycles",
        ocn_model_msix_sent(0, 1), owed_before, env.cycle, level, length);
    drive_level(by_enable, 1'b1);
    env.cycles(length);
    drive_level(by_enable, 1'b0);
    env.cycles(2);
    unmasked_at = env.levels_at;
    masked_at = unmasked_at - longint'(length);
    env.host.slow_min = 5;
    env.host.slow_max = 20;
    env.wait_idle(100000);
    if (failed()) return;

    // The AW register and its skid buffer may hold two writes as the level
    // is first sampled, which are the first two AW handshakes after it.
    first_after = env.levels_seq[masked_at];
    held = vector1_writes(masked_at + 1, env.cycle) -
        vector1_writes(masked_at + 1, env.cycle, first_after + 2);
    masked = vector1_writes(masked_at + 1, unmasked_at, first_after + 2);
    after = vector1_writes(unmasked_at + 1, env.cycle, first_after + 2);
    $display("tb: after the mask %0d held, %0d while masked and %0d after the unmask at cycle %0d",
             held, masked, after, unmasked_at);
    check(held <= 2 && masked == 0 && after <= 1 && held + after >= 1, $sformatf(
          "%0d of %0d owed MSI-X writes of vector 1 had their AW after %s masked it at cycle %0d for %0d cycles (%0d of the first two AWs after the mask, %0d later while masked, %0d after the unmask), expected at most 2 held and 1 for the PBA bit after the unmask",
          held + masked + after,
          owed_before,
          level,
          masked_at,
          length,
          held,
          masked,
          after
          ));
  endtask

  // Function 0 has one vector and function 1 eight, and each CQE fires its
  // vector. The writes of function 0 wait behind those of function 1.
  task automatic t_msix_level_owed(bit by_enable);
    fast_host();
    ctl_ok(CTL_FUNC_RES, 0, 0, 64'd8 << 16 | 64'd8 << 48);
    ctl_ok(CTL_FUNC_RES, 1, 0, 64'd8 | 64'd8 << 16 | 64'd8 << 32 | 64'd9 << 48);
    up(0);
    enable(1);
    namespace(1);
    for (int q = 1; q <= 8; q++) begin
      msix_vector(1, q, 1'b0);
      create_cq(1, q, 64, q);
      create_sq(1, q, 64, q);
    end
    env.wait_idle();
    slow_msix();

    for (int round = 0; round < 40; round++) begin
      void'(flush_cmd(0, 1));
      for (int q = 1; q <= 8; q++) void'(flush_cmd(1, q));
      env.cycles(10);
    end
    wait_consumed(0, 1, 40, 60000);
    env.cycles(600);
    if (failed()) return;
    level_mask_owed(by_enable, 300);
    finish();
  endtask

  // one function, only vector 1 owing, and a level that masks it for one cycle
  task automatic t_msix_mask_pulse();
    fast_host();
    up(0);
    env.wait_idle();
    slow_msix();
    for (int phase = 0; phase < 2; phase++) begin
      int consumed = cq_of(0, 1).consumed;
      env.host.slow_min = 1500;
      env.host.slow_max = 2500;
      repeat (40) void'(flush_cmd(0, 1, 1'b0));
      void'(env.sw.ring_sq(0, 1));
      wait_consumed(0, 1, consumed + 40, 20000);
      env.cycles(100);
      if (failed()) return;
      level_mask_owed(phase == 1, 1);
      if (failed()) return;
    end
    finish();
  endtask

  // table-write unmask of vectors whose withdrawn writes still wait

  // host AW handshakes of function 0 after the given cycle that may have been
  // in the AW register or its skid entry at that cycle
  function void held_writes(longint after, ref bit held[int]);
    int count = 0;
    held.delete();
    foreach (env.host.watch_aw[seq])
    if (env.host.watch_aw[seq] > after && count < 2) begin
      held[seq] = 1'b1;
      count++;
    end
  endfunction

  function int vector_writes(int vector, longint after, longint last, ref bit excluded[int]);
    int n = 0;
    foreach (env.host.watch_aw[seq])
    if (env.host.watch_addr[seq] == msix_addr(
            vector
        ) && env.host.watch_aw[seq] > after && env.host.watch_aw[seq] <= last && !excluded.exists(
            seq
        ))
      n++;
    return n;
  endfunction

  task automatic wait_cqe_responses(int limit);
    int n = 0;
    bit open;
    do begin
      open = 1'b0;
      foreach (env.host.watch_aw[seq])
      if (!msix_write(seq) && !env.host.watch_b.exists(seq)) open = 1'b1;
      if (!open) break;
      @(posedge env.sys.clk);
      if (++n > limit) begin
        tb_fail($sformatf("CQE write responses still missing after %0d cycles", limit));
        return;
      end
    end while (1);
  endtask

  // Vectors 1 to 8 each get eight CQEs while every MSI-X write waits
  // 1,500 to 2,500 cycles for its B, so each owes writes when the even
  // vectors are masked by table writes and unmasked gap cycles later.
  task automatic unmask_withdrawn_round(int gap);
    int even[$] = '{2, 4, 6, 8};
    int odd[$] = '{1, 3, 5, 7};
    int consumed[int];
    int owed_at_mask[int];
    longint masked_at[int];
    longint unmasked_at[int];
    bit held[int];
    bit none[int];
    longint start = env.cycle;
    longint last_b = 0;
    longint unsigned pba;
    tb_bar_op op;

    for (int q = 1; q <= 8; q++) consumed[q] = cq_of(0, q).consumed;
    for (int round = 0; round < 8; round++) begin
      for (int q = 1; q <= 8; q++) void'(flush_cmd(0, q));
      env.cycles(10);
    end
    for (int q = 1; q <= 8; q++) wait_consumed(0, q, consumed[q] + 8, 60000);
    wait_cqe_responses(20000);
    env.cycles(100);
    if (failed()) return;

    // mask
    foreach (even[i]) begin
      int v = even[i];
      owed_at_mask[v] = ocn_model_msix_expected(0, v) - ocn_model_msix_sent(0, v);
      op = env.bar.write32(0, 32'h8000 + 16 * v + 12, 1);
      env.wait_op(op);
      masked_at[v] = op.aw_cycle > op.w_cycle ? op.aw_cycle : op.w_cycle;
      if (op.b_cycle > last_b) last_b = op.b_cycle;
    end
    $display(
        "tb: gap %0d, vectors 2, 4, 6 and 8 owe %0d, %0d, %0d and %0d MSI-X writes when masked",
        gap, owed_at_mask[2], owed_at_mask[4], owed_at_mask[6], owed_at_mask[8]);
    foreach (even[i])
      check(owed_at_mask[even[i]] >= 2, $sformatf(
            "vector %0d owes %0d MSI-X writes at its mask, expected at least 2 for the case to be reached",
            even[i],
            owed_at_mask[even[i]]
            ));

    // unmask
    while (env.cycle < last_b + longint'(gap)) @(posedge env.sys.clk);
    foreach (even[i]) begin
      int v = even[i];
      op = env.bar.write32(0, 32'h8000 + 16 * v + 12, 0);
      env.wait_op(op);
      unmasked_at[v] = op.aw_cycle > op.w_cycle ? op.aw_cycle : op.w_cycle;
    end
    $display(
        "tb: gap %0d, vectors 2, 4, 6 and 8 masked at cycles %0d, %0d, %0d and %0d, unmasked at %0d, %0d, %0d and %0d",
        gap, masked_at[2], masked_at[4], masked_at[6], masked_at[8], unmasked_at[2],
        unmasked_at[4], unmasked_at[6], unmasked_at[8]);

    // A table-write unmask clears the PBA bit at once, and the odd vectors
    // were never masked.
    op = env.bar.read(0, 32'hC000, 3);
    env.wait_op(op);
    check(op.rdata == 0, $sformatf(
          "PBA reads 0x%016h at AR cycle %0d, %0d cycles after the last unmask, expected 0",
          op.rdata,
          op.ar_cycle,
          op.ar_cycle - unmasked_at[8]
          ));
    env.wait_idle(400000);
    if (failed()) return;

    // writes per vector
    foreach (even[i]) begin
      int v = even[i];
      int earlier = vector_writes(v, start, masked_at[v], none);
      int masked;
      int early;
      int after;
      held_writes(masked_at[v], held);
      early = vector_writes(v, masked_at[v], unmasked_at[v], none) -
          vector_writes(v, masked_at[v], unmasked_at[v], held);
      masked = vector_writes(v, masked_at[v], unmasked_at[v], held);
      after = vector_writes(v, unmasked_at[v], env.cycle, none);
      $display(
          "tb: gap %0d, vector %0d sent %0d before its mask, %0d held, %0d masked, %0d after its unmask",
          gap, v, earlier, early, masked, after);
      check(masked == 0, $sformatf(
            "gap %0d, %0d MSI-X writes of vector %0d while masked from cycle %0d to %0d, expected none",
            gap,
            masked,
            v,
            masked_at[v],
            unmasked_at[v]
            ));
      check(after == int'(owed_at_mask[v] > early), $sformatf(
            "gap %0d, %0d MSI-X writes of vector %0d after its unmask at cycle %0d, expected %0d for its PBA bit (%0d owed at the mask, %0d held)",
            gap,
            after,
            v,
            unmasked_at[v],
            int'(owed_at_mask[v] > early),
            owed_at_mask[v],
            early
            ));
    end
    foreach (odd[i]) begin
      int sent = vector_writes(odd[i], start, env.cycle, none);
      check(sent == 8, $sformatf(
            "gap %0d, %0d MSI-X writes of unmasked vector %0d for its 8 CQEs, expected 8",
            gap,
            sent,
            odd[i]
            ));
    end
    env.read64(0, 32'hC000, pba);
    check(pba == 0, $sformatf("gap %0d, PBA reads 0x%016h once idle, expected 0", gap, pba));
  endtask

  task automatic t_msix_unmask_withdrawn();
    int gaps[$] = '{20, 50, 170};
    env.set_stall(0);
    env.host.latency = 12;
    env.host.jitter_pct = 60;
    enable(0);
    namespace(0);
    for (int q = 1; q <= 8; q++) begin
      msix_vector(0, q, 1'b0);
      create_cq(0, q, 64, q);
      create_sq(0, q, 64, q);
    end
    env.wait_idle();
    slow_msix();
    foreach (gaps[i]) begin
      unmask_withdrawn_round(gaps[i]);
      if (failed()) return;
    end
    finish();
  endtask

  // PRP: bytes ahead of a list error

  function void fill_buffer(baddr_t addr, int length, int seed);
    for (int j = 0; j < length; j++)
    env.bufm.sw_write(longint'(addr) + longint'(j), 8'h80 | 8'(j * 7 + seed));
  endfunction

  // The command's data moves to or from buffer address addr, and its first
  // ahead_bytes bytes of host data must have moved.
  task automatic prp_case(string what, bit write, int offset, int blocks, longint unsigned lists[$],
                          int ahead_bytes, status_t want, input baddr_t addr,
                          input longint unsigned error_at = 0);
    longint unsigned pages[$];
    tb_cqe e;
    int cid;
    int bad = -1;
    int k = 0;
    string side = "host";
    if (write) side = "buffer";
    pages_for(offset, 512 * blocks, pages);
    if (write) env.bufm.sw_fill(longint'(addr), 512 * blocks, 8'hEE);
    else fill_buffer(addr, 512 * blocks, blocks);
    cid = post_rw(0, 1, write, pages, offset, blocks, lists, 1'b0);
    if (error_at != 0) env.host.add_error(error_at, 4096, 1'b1, 1'b0);
    env.be.buf_at[cid] = addr;
    void'(env.sw.ring_sq(0, 1));
    wait_cqe(0, 1, 1, cid, e);
    if (e == null) return;
    check(e.status == want, $sformatf(
          "%s: cid %0d completed with status 0x%04h, expected 0x%04h", what, cid, e.status, want));
    env.wait_idle();

    // host data bytes 0 to ahead_bytes - 1, page by page
    foreach (pages[i]) begin
      int start = i == 0 ? offset : 0;
      for (int j = start; j < 4096 && k < ahead_bytes; j++, k++) begin
        byte unsigned host_byte = env.host.peek(pages[i] + longint'(j));
        byte unsigned buf_byte = env.bufm.peek(longint'(addr) + longint'(k));
        if (host_byte != buf_byte && bad < 0) begin
          bad = k;
          check(1'b0, $sformatf(
                "%s: host data byte %0d of %0d ahead of the error reads 0x%02h in the %s, expected 0x%02h",
                what,
                k,
                ahead_bytes,
                write ? buf_byte : host_byte,
                side,
                write ? host_byte : buf_byte
                ));
        end
      end
    end
  endtask

  task automatic t_prp_error_ahead();
    status_t list_error = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
    status_t offset_error = mk_status(SCT_GENERIC, SC_PRP_OFFSET_INVALID);
    longint unsigned lists[$];
    up(0);
    for (int w = 0; w < 2; w++) begin
      string  op = "read";
      baddr_t addr = 32'h2000_0000 + 32'(w) * 32'h10000;
      if (w == 1) op = "write";

      // 16 KB with PRP1 at offset 0x800 and its list read answered SLVERR
      lists.delete();
      lists.push_back(list_page());
      prp_case({op, " with a failing list read"}, w == 1, 32'h800, 32, lists, 2048, list_error,
               addr, lists[0]);

      // 12 KB with PRP1 at offset 0x800, the list entered at 0xFF0, one good
      // entry and then a chain pointer at offset 8
      lists.delete();
      lists.push_back(list_page() + 64'hFF0);
      lists.push_back(list_page() + 64'h8);
      prp_case({op, " with a chain pointer at a page offset"}, w == 1, 32'h800, 24, lists, 6144,
               offset_error, addr + 32'h8000);
    end
    stream(0, 1, 1, 4, 2);
    finish();
  endtask

  // SGL: bit buckets do not count as data

  function logic [127:0] descriptor(longint unsigned addr, int length, logic [3:0] dtype);
    logic [127:0] d = '0;
    d[63:0] = addr;
    d[95:64] = 32'(length);
    d[127:124] = dtype;
    return d;
  endfunction

  function void put_descriptor(longint unsigned addr, logic [127:0] d);
    for (int i = 0; i < 16; i++) env.host.sw_write(addr + longint'(i), d[8*i+:8]);
  endfunction

  // a 512-byte read whose SGL1 is a Segment descriptor of a segment that
  // holds a zero-length Data Block, a 16-byte Bit Bucket and a Segment
  // descriptor pointing back at itself
  task automatic bucket_loop(int parts, output int tag, output xfer_done_t dones[$]);
    longint unsigned segment = list_page() + 64'h40;
    logic [127:0] sgl1 = descriptor(segment, 48, 2);
    int cid = new_cid();
    int logged = env.be.done_log.size();
    status_t want = mk_status(SCT_GENERIC, SC_SGL_SEGMENT_INVALID);
    tb_cqe e;
    put_descriptor(segment, descriptor(data_page(), 0, 0));
    put_descriptor(segment + 16, descriptor(0, 16, 1));
    put_descriptor(segment + 32, sgl1);
    if (parts > 1) begin
      env.be.parts[cid] = parts;
      env.be.part_stride[cid] = 512 / parts;
    end
    env.sw.post(0, 1, sqe(8'h02, cid, 1, sgl1[63:0], sgl1[127:64], 32'(cid * 16), 0, 0, 1));
    wait_cqe(0, 1, 1, cid, e);
    tag = -1;
    dones.delete();
    if (e == null) return;
    check(e.status == want, $sformatf(
          "SGL bit bucket loop in %0d transfers: cid %0d completed with status 0x%04h, expected 0x%04h",
          parts,
          cid,
          e.status,
          want
          ));
    foreach (env.be.cmd_log[i])
      if (env.be.cmd_log[i].kind == CM_CMD && int'(env.be.cmd_log[i].sqe[31:16]) == cid)
        tag = int'(env.be.cmd_log[i].tag);
    for (int i = logged; i < env.be.done_log.size(); i++)
      if (int'(env.be.done_log[i].tag) == tag) dones.push_back(env.be.done_log[i]);
  endtask

  function string code_name(xdone_code_e code);
    return code.name();
  endfunction

  task automatic t_sgl_bucket_count();
    status_t want = mk_status(SCT_GENERIC, SC_SGL_SEGMENT_INVALID);
    xfer_done_t dones[$];
    int tag;
    bring_up(0);

    // one transfer of the whole 512 bytes
    bucket_loop(1, tag, dones);
    if (dones.size() != 1) begin
      tb_fail($sformatf("SGL bit bucket loop: %0d dones of one transfer", dones.size()));
      return;
    end
    check(dones[0].code == XD_ERROR && dones[0].status == want, $sformatf(
          "SGL bit bucket loop: done of tag %0d %s status 0x%04h, expected XD_ERROR status 0x%04h",
          tag,
          code_name(
              dones[0].code
          ),
          dones[0].status,
          want
          ));

    // 32 transfers of 16 bytes: the 16th Segment descriptor sits at host data offset 240
    bucket_loop(32, tag, dones);
    check(dones.size() == 32, $sformatf(
          "SGL bit bucket loop: %0d dones of 32 transfers", dones.size()));
    foreach (dones[i]) begin
      xdone_code_e code = i < 15 ? XD_OK : XD_ERROR;
      status_t status = i < 15 ? STATUS_OK : want;
      if (dones[i].code != code || dones[i].status != status) begin
        check(1'b0, $sformatf(
              "SGL bit bucket loop: transfer of host data %0d to %0d done %s status 0x%04h, expected %s status 0x%04h",
              16 * i,
              16 * i + 15,
              code_name(
                  dones[i].code
              ),
              dones[i].status,
              code_name(
                  code
              ),
              status
              ));
        break;
      end
    end
    stream(0, 1, 1, 4, 2);
    finish();
  endtask

endclass
