class tb_ocn_tests_unmask extends tb_ocn_tests_paths;
  bit virt_en;

  // one masked span of a vector of function 0, in cycles
  typedef struct {
    int vector;
    longint start;
    longint settled;
    longint stop;
  } mask_span_t;

  mask_span_t spans[$];
  bit entry_masked[int];
  bit level_masked;
  longint round_start;
  // host AW handshakes of every function up to and including each cycle
  int aws_through[longint];

  function new(tb_ocn_env env);
    super.new(env);
    virt_en = 1'b1;
  endfunction

  function bit owns_unmask(string name);
    case (name)
      "top_msix_unmask_level", "top_msix_unmask_level_enable", "top_msix_unmask_level_mix",
          "top_msix_unmask_level_mix_enable", "top_msix_unmask_remask", "top_msix_unmask_cqe",
          "top_msix_unmask_flr":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_unmask(string name);
    case (name)
      "top_msix_unmask_level": t_unmask_level(1'b0);
      "top_msix_unmask_level_enable": t_unmask_level(1'b1);
      "top_msix_unmask_level_mix": t_unmask_level_mix(1'b0);
      "top_msix_unmask_level_mix_enable": t_unmask_level_mix(1'b1);
      "top_msix_unmask_remask": t_unmask_remask();
      "top_msix_unmask_cqe": t_unmask_cqe();
      "top_msix_unmask_flr": t_unmask_flr();
      default: tb_fail($sformatf("unknown test \"%s\"", name));
    endcase
  endtask

  // bring-up and backlog

  task automatic count_aws();
    fork
      forever begin
        @(negedge env.sys.clk);
        aws_through[env.cycle] = env.host.seq_next;
      end
    join_none
  endtask

  // Function 0, and function 1 where the build has it, each with SQ and CQ
  // pairs 1 to 8 on vectors 1 to 8 at the default aggregation time of 0.
  // Other writes are answered in 5 to 20 cycles and MSI-X writes of
  // function 0 slowly.
  task automatic setup(int funcs);
    env.set_stall(0);
    env.host.latency = 12;
    env.host.jitter_pct = 60;
    if (!$test$plusargs("WATCHDOG=")) env.watchdog = 400_000;
    if (funcs > 1) begin
      ctl_ok(CTL_FUNC_RES, 0, 0, 64'd8 << 16 | 64'd9 << 48);
      ctl_ok(CTL_FUNC_RES, 1, 0, 64'd8 | 64'd8 << 16 | 64'd9 << 32 | 64'd9 << 48);
    end
    for (int f = 0; f < funcs; f++) begin
      enable(f);
      namespace(f);
      for (int q = 1; q <= 8; q++) begin
        msix_vector(f, q, 1'b0);
        create_cq(f, q, 64, q);
        create_sq(f, q, 64, q);
      end
    end
    env.wait_idle();
    slow_msix();
    count_aws();
  endtask

  // Eight rounds of one Flush on every SQ, 10 cycles apart. With 16 MSI-X
  // writes waiting for their B, each vector of function 0 is left owing
  // several writes.
  task automatic backlog(int funcs);
    int consumed[int];
    env.host.slow_min = 1500;
    env.host.slow_max = 2500;
    for (int f = 0; f < funcs; f++)
    for (int q = 1; q <= 8; q++) consumed[16*f+q] = cq_of(f, q).consumed;
    for (int round = 0; round < 8; round++) begin
      for (int f = 0; f < funcs; f++) for (int q = 1; q <= 8; q++) void'(flush_cmd(f, q));
      env.cycles(10);
    end
    for (int f = 0; f < funcs; f++)
    for (int q = 1; q <= 8; q++) wait_consumed(f, q, consumed[16*f+q] + 8, 60000);
    env.cycles(130);
  endtask

  task automatic need_owed(int vectors[$]);
    foreach (vectors[i]) begin
      int owes = ocn_model_msix_expected(0, vectors[i]) - ocn_model_msix_sent(0, vectors[i]);
      check(owes >= 3, $sformatf(
            "vector %0d of function 0 owes %0d MSI-X writes before the mask, expected at least 3",
            vectors[i],
            owes
            ));
    end
  endtask

  task automatic start_round(int vectors[$]);
    spans.delete();
    entry_masked.delete();
    level_masked = 1'b0;
    round_start = env.cycle;
    need_owed(vectors);
  endtask

  // masked spans

  function bit span_open(int vector);
    foreach (spans[i]) if (spans[i].vector == vector && spans[i].stop < 0) return 1'b1;
    return 1'b0;
  endfunction

  function void masked_now(int vector, longint start, longint settled);
    mask_span_t span;
    if (span_open(vector)) return;
    span.vector = vector;
    span.start = start;
    span.settled = settled;
    span.stop = -1;
    spans.push_back(span);
  endfunction

  function void unmasked_now(int vector, longint stop);
    if (level_masked || (entry_masked.exists(vector) && entry_masked[vector])) return;
    foreach (spans[i]) if (spans[i].vector == vector && spans[i].stop < 0) spans[i].stop = stop;
  endfunction

  function longint handshake(tb_bar_op op);
    return op.aw_cycle > op.w_cycle ? op.aw_cycle : op.w_cycle;
  endfunction

  // table writes of the mask bits, issued together and taking effect in order
  task automatic table_ops(int vectors[$], bit values[$]);
    tb_bar_op ops[$];
    foreach (vectors[i])
    ops.push_back(env.bar.write32(0, 32'h8000 + 16 * vectors[i] + 12, 32'(values[i])));
    foreach (ops[i]) env.wait_op(ops[i]);
    foreach (ops[i]) begin
      $display("tb: mask bit of vector %0d written %0d, handshake at cycle %0d, B at %0d", vectors[i],
               values[i], handshake(ops[i]), ops[i].b_cycle);
      entry_masked[vectors[i]] = values[i];
      if (values[i]) masked_now(vectors[i], handshake(ops[i]), ops[i].b_cycle);
      else unmasked_now(vectors[i], handshake(ops[i]));
    end
  endtask

  task automatic table_masks(int vectors[$], bit masked);
    bit values[$];
    foreach (vectors[i]) values.push_back(masked);
    table_ops(vectors, values);
  endtask

  task automatic level(bit by_enable, bit masked);
    drive_level(by_enable, masked);
    env.cycles(2);
    level_masked = masked;
    for (int v = 1; v <= 8; v++)
    if (masked) masked_now(v, env.levels_at, env.levels_at);
    else unmasked_now(v, env.levels_at);
  endtask

  // counts and checks

  // A write whose AW follows a mask is held when it may have been in the AW
  // register as the mask took effect. Held writes in the first span of the
  // vector are writes owed before it, and are left out of the count.
  function void tally(int vector, output int held, output int masked, output int sent);
    held = 0;
    masked = 0;
    sent = 0;
    foreach (env.host.watch_aw[seq]) begin
      longint cycle = env.host.watch_aw[seq];
      int index = 0;
      int span_index = -1;
      bit ahead = 1'b1;
      bit is_held = 1'b0;
      if (env.host.watch_addr[seq] != msix_addr(vector) || cycle <= round_start) continue;
      foreach (spans[i]) begin
        if (spans[i].vector != vector) continue;
        if (cycle >= spans[i].start) begin
          ahead = 1'b0;
          if (spans[i].stop < 0 || cycle < spans[i].stop) begin
            int through = aws_through.exists(spans[i].settled) ? aws_through[spans[i].settled] : 0;
            span_index = index;
            is_held = cycle <= spans[i].settled || seq < through + 2;
          end
        end
        index++;
      end
      if (ahead) continue;
      if (span_index < 0) sent++;
      else if (!is_held) masked++;
      else if (span_index == 0) held++;
      else sent++;
    end
  endfunction

  function string spans_text(int vector);
    string text = "";
    foreach (spans[i])
    if (spans[i].vector == vector)
      text = {text, $sformatf(" [%0d, %0d)", spans[i].start, spans[i].stop)};
    return text;
  endfunction

  function void check_vectors(int vectors[$], int low, int high, string what);
    foreach (vectors[i]) begin
      int held;
      int masked;
      int sent;
      tally(vectors[i], held, masked, sent);
      $display("tb: %s, vector %0d: %0d held at the first mask, %0d while masked, %0d counted",
               what, vectors[i], held, masked, sent);
      check(masked == 0, $sformatf(
            "%s: %0d MSI-X writes of vector %0d while it was masked (spans%s)",
            what,
            masked,
            vectors[i],
            spans_text(vectors[i])
            ));
      check(sent >= low && sent <= high, $sformatf(
            "%s: %0d MSI-X writes of vector %0d after its unmask (spans%s), expected %0d to %0d",
            what,
            sent,
            vectors[i],
            spans_text(vectors[i]),
            low,
            high
            ));
    end
  endfunction

  // tests

  task automatic t_unmask_level(bit by_enable);
    int all[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
    int lengths[$] = '{20, 150};
    int funcs = virt_en ? 2 : 1;
    setup(funcs);
    foreach (lengths[i]) begin
      backlog(funcs);
      start_round(all);
      level(by_enable, 1'b1);
      env.cycles(lengths[i]);
      level(by_enable, 1'b0);
      env.wait_idle(100000);
      if (failed()) return;
      check_vectors(all, 1, 1, $sformatf("%s held for %0d cycles", level_name(by_enable), lengths[i]));
      if (failed()) return;
    end
    finish();
  endtask

  // entries 2, 4, 6 and 8 masked by table writes, then the level
  task automatic t_unmask_level_mix(bit by_enable);
    int all[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
    int evens[$] = '{2, 4, 6, 8};
    int funcs = virt_en ? 2 : 1;
    string level_text = level_name(by_enable);
    setup(funcs);
    for (int order = 0; order < 2; order++) begin
      backlog(funcs);
      start_round(all);
      table_masks(evens, 1'b1);
      env.cycles(20);
      level(by_enable, 1'b1);
      env.cycles(50);
      if (order == 0) begin
        level(by_enable, 1'b0);
        env.cycles(40);
        table_masks(evens, 1'b0);
      end else begin
        table_masks(evens, 1'b0);
        env.cycles(40);
        level(by_enable, 1'b0);
      end
      env.wait_idle(100000);
      if (failed()) return;
      check_vectors(all, 1, 1, {level_text, order == 0 ? " falls before the table unmask" :
                                                 " falls after the table unmask"});
      if (failed()) return;
    end
    finish();
  endtask

  // Vectors 1, 3, 5 and 7 stay unmasked, so their writes stand ahead of the
  // withdrawn ones of vectors 2, 4, 6 and 8.
  task automatic t_unmask_remask();
    int evens[$] = '{2, 4, 6, 8};
    int gaps[$];
    gaps.push_back(3);
    gaps.push_back($urandom_range(200, 20));
    setup(1);

    // four writes to one entry, issued back to back
    backlog(1);
    start_round(evens);
    foreach (evens[i]) begin
      int vectors[$];
      bit values[$];
      for (int step = 0; step < 4; step++) begin
        vectors.push_back(evens[i]);
        values.push_back(step % 2 == 0);
      end
      table_ops(vectors, values);
    end
    env.wait_idle(100000);
    if (failed()) return;
    check_vectors(evens, 1, 1, "mask, unmask, mask and unmask back to back");
    if (failed()) return;

    // the four entries together, with gaps between the steps
    foreach (gaps[i]) begin
      backlog(1);
      start_round(evens);
      for (int step = 0; step < 4; step++) begin
        table_masks(evens, step % 2 == 0);
        if (step < 3) env.cycles(gaps[i]);
      end
      env.wait_idle(100000);
      if (failed()) return;
      check_vectors(evens, 1, 1, $sformatf("mask and unmask twice, %0d cycles apart", gaps[i]));
      if (failed()) return;
    end
    finish();
  endtask

  // A CQE posted on the vector right after its unmask may give a write of
  // its own or share the one for the PBA bit.
  task automatic t_unmask_cqe();
    int evens[$] = '{2, 4, 6, 8};
    int waits[$];
    waits.push_back(20);
    waits.push_back($urandom_range(170, 50));
    setup(1);
    foreach (waits[i]) begin
      backlog(1);
      start_round(evens);
      table_masks(evens, 1'b1);
      env.cycles(waits[i]);
      foreach (evens[k]) begin
        int one[$];
        one.push_back(evens[k]);
        table_masks(one, 1'b0);
        void'(flush_cmd(0, evens[k]));
        $display("tb: Flush on SQ %0d posted at cycle %0d", evens[k], env.cycle);
      end
      env.wait_idle(100000);
      if (failed()) return;
      check_vectors(evens, 1, 2, $sformatf("unmask %0d cycles after the mask, then a CQE", waits[i]));
      if (failed()) return;
    end
    finish();
  endtask

  // An FLR while writes wait, withdrawn by table masks or still owed. After
  // the FLR response only CQEs posted after it may raise writes.
  task automatic t_unmask_flr();
    int all[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
    int evens[$] = '{2, 4, 6, 8};
    setup(1);
    for (int phase = 0; phase < 2; phase++) begin
      ctl_rc_e rc;
      longint ended;
      longint posted;
      longint unsigned pba;
      int late;
      backlog(1);
      start_round(all);
      if (phase == 0) begin
        table_masks(evens, 1'b1);
        env.cycles(20);
      end
      forget(0);
      env.fw.ctl(CTL_FLR, 0, 0, 0, 0, rc);
      ended = env.cycle;
      check(rc == CR_OK, $sformatf("FLR of function 0 answered %s", rc.name()));
      env.read64(0, 32'hC000, pba);
      check(pba == 0, $sformatf("PBA reads 0x%016h after the FLR response, expected 0", pba));

      // enable again, with the entries still masked from the FLR
      enable(0);
      namespace(0);
      for (int q = 1; q <= 8; q++) begin
        create_cq(0, q, 64, q);
        create_sq(0, q, 64, q);
      end
      env.cycles(3000);
      env.read64(0, 32'hC000, pba);
      check(pba == 0, $sformatf(
            "PBA reads 0x%016h %0d cycles after the FLR response, expected 0", pba, env.cycle - ended
            ));
      for (int q = 1; q <= 8; q++) msix_vector(0, q, 1'b0);
      env.wait_idle(100000);
      if (failed()) return;
      late = writes_to(msix_addr(1), msix_addr(9), ended);
      check(late == 0, $sformatf(
            "%0d MSI-X writes of vectors 1 to 8 after the FLR response at cycle %0d, %s, expected none",
            late,
            ended,
            phase == 0 ? "with vectors 2, 4, 6 and 8 masked before it" : "with no vector masked"
            ));

      // one CQE on every vector after the FLR
      posted = env.cycle;
      for (int q = 1; q <= 8; q++) void'(flush_cmd(0, q));
      env.wait_idle(100000);
      foreach (all[i]) begin
        int sent = writes_to(msix_addr(all[i]), msix_addr(all[i] + 1), posted);
        check(sent == 1, $sformatf(
              "%0d MSI-X writes of vector %0d for one CQE after the FLR, expected 1", sent, all[i]
              ));
      end
      if (failed()) return;
    end
    finish();
  endtask

endclass
