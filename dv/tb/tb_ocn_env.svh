// every model around the block, stepped once per clock edge in a fixed order
class tb_ocn_env;
  virtual tb_ocn_sys_if sys;
  tb_axi_mem host;
  tb_axi_mem bufm;
  tb_bar bar;
  tb_fw fw;
  tb_be be;
  tb_host_sw sw;

  longint cycle;
  longint watchdog;
  bit in_reset;
  longint reset_end;
  logic [NUM_FUNC-1:0] msix_en_seen;
  logic [NUM_FUNC-1:0] func_mask_seen;
  // the last level change, and the first host write sequence number after each
  longint levels_at;
  int levels_seq[longint];

  function new(virtual tb_ocn_sys_if sys, virtual tb_ocn_axi_if host_if,
               virtual tb_ocn_axi_if buf_if, virtual tb_ocn_bar_if bar_if,
               virtual tb_ocn_fw_if fw_if, virtual tb_ocn_be_if be_if, int host_latency,
               int host_jitter);
    this.sys = sys;
    host = new(host_if, 1'b1, host_latency, host_jitter);
    bufm = new(buf_if, 1'b0, 8, 50);
    host.trace = $test$plusargs("TRACE");
    bufm.trace = host.trace;
    bar = new(bar_if);
    fw = new(fw_if, bufm);
    be = new(be_if, bufm);
    sw = new(host, bar);
    watchdog = 1_000_000;
    in_reset = 1'b1;
    cycle = 0;
    reset_end = 0;
    msix_en_seen = '0;
    func_mask_seen = '0;
    levels_at = 0;
  endfunction

  function void set_stall(int percent);
    host.stall_pct = percent;
    host.gap_pct   = percent;
    bufm.stall_pct = percent;
    bufm.gap_pct   = percent;
    fw.stall_pct   = percent;
    be.stall_pct   = percent;
  endfunction

  function void tick();
    cycle++;

    // level changes reach the model in the cycle the block first samples them
    if (sys.msix_en !== msix_en_seen || sys.func_mask !== func_mask_seen) begin
      msix_en_seen   = sys.msix_en;
      func_mask_seen = sys.func_mask;
      ocn_model_levels(cycle, longint'(msix_en_seen), longint'(func_mask_seen));
      levels_at = cycle;
    end

    if (!sys.rst_n) begin
      if (!in_reset) begin
        ocn_model_hw_reset(cycle);
        host.reset();
        bufm.reset();
        bar.reset();
        fw.reset();
        be.reset();
        sw.reset();
      end
      in_reset = 1'b1;
      host.quiet();
      bufm.quiet();
      bar.quiet();
      fw.quiet();
      be.quiet();
    end else begin
      if (in_reset) reset_end = cycle;
      in_reset = 1'b0;
      host.tick(cycle);
      if (levels_at == cycle) levels_seq[cycle] = host.seq_next;
      bufm.tick(cycle);
      bar.tick(cycle);
      fw.tick(cycle);
      be.tick(cycle);
      sw.tick(cycle);
    end

    if (ocn_model_error_count() > 0) tb_fail({"model: ", ocn_model_error(0)});
    if (cycle > watchdog) begin
      void'(ocn_model_pending());
      tb_fail($sformatf("watchdog at cycle %0d, waiting for: %s", cycle, ocn_model_pending_text()));
    end
  endfunction

  task automatic cycles(int n);
    repeat (n) @(posedge sys.clk);
  endtask

  task automatic hw_reset(int length);
    sys.rst_n <= 1'b0;
    cycles(length);
    sys.rst_n <= 1'b1;
  endtask

  task automatic wait_op(tb_bar_op op, int limit = 20000);
    int n = 0;
    while (!op.done) begin
      @(posedge sys.clk);
      if (++n > limit) begin
        tb_fail($sformatf("BAR access to 0x%06h not answered in %0d cycles", op.addr, limit));
        return;
      end
    end
  endtask

  task automatic write32(int func, int unsigned offset, int unsigned value);
    tb_bar_op op = bar.write32(func, offset, value);
    wait_op(op);
  endtask

  task automatic write64(int func, int unsigned offset, longint unsigned value);
    tb_bar_op op = bar.write64(func, offset, value);
    wait_op(op);
  endtask

  task automatic read64(int func, int unsigned offset, output longint unsigned value);
    tb_bar_op op = bar.read(func, offset, 3);
    wait_op(op);
    value = op.rdata;
  endtask

  task automatic read32(int func, int unsigned offset, output int unsigned value);
    tb_bar_op op = bar.read(func, offset, 2);
    wait_op(op);
    value = op.dword();
  endtask

  function bit quiet_now();
    return ocn_model_pending() == 0 && host.idle() && bufm.idle() && bar.idle() && fw.idle() && be.idle();
  endfunction

  // waits until the model expects nothing more and every model is idle
  task automatic wait_idle(int limit = 200000);
    int n = 0;
    int settled = 0;
    while (settled < 64) begin
      @(posedge sys.clk);
      settled = quiet_now() ? settled + 1 : 0;
      if (++n > limit) begin
        void'(ocn_model_pending());
        tb_fail($sformatf(
                "not idle after %0d cycles, waiting for: %s", limit, ocn_model_pending_text()));
        return;
      end
    end
  endtask

  // every byte of both memories against the model's image
  function void final_check();
    longint unsigned a;
    if (host.mem.first(a) != 0)
      do ocn_model_host_final_byte(longint'(a), int'(host.mem[a])); while (host.mem.next(a) != 0);
    if (bufm.mem.first(a) != 0)
      do ocn_model_buf_final_byte(longint'(a), int'(bufm.mem[a])); while (bufm.mem.next(a) != 0);
    void'(ocn_model_final());
    if (ocn_model_error_count() > 0) tb_fail({"model: ", ocn_model_error(0)});
  endfunction

endclass
