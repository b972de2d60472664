class tb_ocn_tests_bar extends tb_ocn_tests_reset;

  function new(tb_ocn_env env);
    super.new(env);
  endfunction

  function bit owns_bar(string name);
    return name == "top_bar_stress";
  endfunction

  task automatic run_bar(string name);
    case (name)
      "top_bar_stress": t_bar_stress();
      default: tb_fail($sformatf("unknown test \"%s\"", name));
    endcase
  endtask

  task automatic bar_drain(int limit = 50000);
    int n = 0;
    while (!env.bar.idle() && !failed()) begin
      @(posedge env.sys.clk);
      if (++n > limit) begin
        tb_fail($sformatf("%0d BAR accesses not answered after %0d cycles", env.bar.q.size(), limit));
        return;
      end
    end
  endtask

  task automatic bar_below(int count);
    while (env.bar.q.size() >= count && !failed()) @(posedge env.sys.clk);
  endtask

  // Writes and reads of the admin registers, CC and one MSI-X entry of a
  // disabled function, each read given right behind a write to its word.
  task automatic registers_mixed(int func, int rounds);
    longint unsigned value;
    int unsigned aqa = 0;
    longint unsigned asq = 0;
    longint unsigned acq = 0;
    int unsigned cc = 0;
    int unsigned data = 0;
    for (int i = 0; i < rounds && !failed(); i++) begin
      aqa = 32'(i + 1) | 32'(2 * i + 1) << 16;
      asq = 64'h0003_0000 + 64'h1000 * longint'(i);
      acq = 64'h0100_0000 + 64'h1000 * longint'(i);
      cc = 32'(i % 16) << 16 | 32'((i + 5) % 16) << 20;
      data = 32'h5A00 + 32'(i);
      void'(env.bar.write32(func, 32'h24, aqa));
      void'(env.bar.read(func, 32'h20, 3));
      void'(env.bar.write64(func, 32'h28, asq));
      void'(env.bar.read(func, 32'h28, 3));
      void'(env.bar.write32(func, 32'h2C, 32'(i)));
      void'(env.bar.read(func, 32'h2C, 2));
      void'(env.bar.write64(func, 32'h30, acq));
      void'(env.bar.read(func, 32'h30, 3));
      void'(env.bar.write32(func, 32'h14, cc));
      void'(env.bar.read(func, 32'h14, 2));
      void'(env.bar.read(func, 32'h18, 3));
      void'(env.bar.write32(func, 32'h8028, data));
      void'(env.bar.read(func, 32'h8028, 3));
      void'(env.bar.write32(func, 32'h802C, 32'(i % 2)));
      void'(env.bar.read(func, 32'hC000, 3));
      void'(env.bar.read(func, 32'h0000, 3));
      void'(env.bar.read(func, 32'h1000, 2));
      bar_below(24);
    end
    bar_drain();

    // the last write of each register remains
    env.read64(func, 32'h20, value);
    check(value[63:32] == aqa, $sformatf("AQA reads 0x%08h, last written 0x%08h", value[63:32], aqa));
    env.read64(func, 32'h28, value);
    check(value == {32'(rounds - 1), asq[31:12], 12'h000}, $sformatf("ASQ reads 0x%016h", value));
    env.read64(func, 32'h30, value);
    check(value == acq, $sformatf("ACQ reads 0x%016h, last written 0x%016h", value, acq));
    env.read64(func, 32'h10, value);
    check(value[63:32] == cc, $sformatf("CC reads 0x%08h, last written 0x%08h", value[63:32], cc));
    env.read64(func, 32'h8028, value);
    check(value[31:0] == data && value[32] == 1'((rounds - 1) % 2), $sformatf(
          "MSI-X entry 2 reads 0x%016h", value));
  endtask

  // register and MSI-X reads, and writes to an unused entry, between the doorbells
  task automatic registers_beside(int func, ref bit done);
    int n = 0;
    while (!done && !failed()) begin
      void'(env.bar.read(func, 32'h1C, 2));
      void'(env.bar.read(func, 32'h8010, 3));
      void'(env.bar.write32(func, 32'h8048, 32'hC000 + 32'(n)));
      void'(env.bar.read(func, 32'h8048, 3));
      void'(env.bar.read(func, 32'h0008, 2));
      void'(env.bar.read(func, 32'h0024, 2));
      n++;
      bar_below(12);
      env.cycles(int'($urandom_range(40, 0)));
    end
  endtask

  // Responses held for long spans while more accesses are given than the
  // block can answer, so it holds off new addresses and data.
  task automatic held_responses(int func, int count);
    int saved_pct = env.bar.hold_pct;
    int saved_max = env.bar.hold_max;
    int saved_writes = env.bar.max_writes;
    int saved_reads = env.bar.max_reads;
    env.bar.hold_pct = 100;
    env.bar.hold_max = 64;
    env.bar.max_writes = 32;
    env.bar.max_reads = 32;
    for (int i = 0; i < count; i++) begin
      void'(env.bar.write32(func, 32'h8038, 32'h7700 + 32'(i)));
      void'(env.bar.read(func, 32'h8008 + 16 * (i % 4), 3));
    end
    bar_drain(200000);
    env.bar.hold_pct = saved_pct;
    env.bar.hold_max = saved_max;
    env.bar.max_writes = saved_writes;
    env.bar.max_reads = saved_reads;
  endtask

  task automatic t_bar_stress();
    bit streams_done = 1'b0;
    env.fw.stall_pct = 0;
    split_funcs(2);
    up(0);
    create_sq(0, 2, 64, 1);
    env.bar.set_stress(1'b1);
    env.bar.gap_max = 2;

    registers_mixed(1, 48);

    // doorbells back to back on two SQs, head doorbells as CQEs are taken
    fork
      begin
        fork
          stream(0, 1, 1, 96, 24);
          stream(0, 2, 1, 96, 24);
        join
        streams_done = 1'b1;
      end
      registers_beside(0, streams_done);
    join
    bar_drain();

    held_responses(1, 48);
    registers_mixed(1, 16);

    check(env.bar.aw_first > 0 && env.bar.w_first > 0, $sformatf(
          "AW went first in %0d writes and W in %0d, both orders are needed",
          env.bar.aw_first, env.bar.w_first));
    check(env.bar.most_writes > 1 && env.bar.most_reads > 1, $sformatf(
          "at most %0d writes and %0d reads were outstanding", env.bar.most_writes,
          env.bar.most_reads));
    check(env.bar.b_held > 0 && env.bar.r_held > 0, "no B or R response met a low ready");
    check(env.bar.free_reads > 0, "no read was outstanding with a write to its word");
    $display("tb: BAR stress, AW first in %0d writes, W first in %0d, %0d writes and %0d reads %s",
             env.bar.aw_first, env.bar.w_first, env.bar.most_writes, env.bar.most_reads,
             "outstanding at most");
    $display("tb: BAR stress, %0d reads met a write to their word, %0d of them saw the word before it",
             env.bar.free_reads, env.bar.old_reads);
    env.bar.set_stress(1'b0);
    finish();
  endtask

endclass
