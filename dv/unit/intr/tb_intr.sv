module tb_intr;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam longint WATCHDOG = 2_000_000;
  // pipeline and write queue latency allowed on top of the specified bounds
  localparam int SLACK = 64;
  localparam int SWEEP_BOUND = 2048;
  localparam logic [31:0] ADDR_LOW_BASE = 32'hfee0_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  bit failed = 1'b0;
  int checks = 0;

  task automatic fail(string msg);
    if (!failed) $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    failed = 1'b1;
    $finish;
  endtask

  // dut ports
  logic evt_in_valid, evt_in_ready;
  intr_evt_t evt_in;
  logic acc_valid, acc_ready, rsp_valid;
  msix_acc_t acc;
  logic [63:0] rsp;
  logic aw_valid, aw_ready, w_valid, w_ready, b_valid, b_ready, b_err;
  host_req_t aw;
  wr_beat_t  w;
  logic ctl_valid, ctl_ready, ctl_rsp_valid, ctl_rsp_ready;
  ctl_req_t ctl;
  ctl_rsp_t ctl_rsp;
  logic fw_evt_valid, fw_evt_ready;
  evt_t fw_evt;
  logic clear_valid, clear_ready, clear_done_valid;
  func_rst_req_t clear_req;
  func_t clear_done;
  func_res_t [FUNCS-1:0] func_res;
  logic [FUNCS-1:0] msix_en;
  logic [FUNCS-1:0] func_mask;
  logic [FUNCS-1:0] func_rst = '0;

  ocn_intr #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_intr_evt_valid       (evt_in_valid),
      .o_intr_evt_ready       (evt_in_ready),
      .i_intr_evt             (evt_in),
      .i_intr_push_valid      (evt_in_valid && evt_in_ready),
      .i_intr_push_func       (evt_in.func),
      .i_msix_acc_valid       (acc_valid),
      .o_msix_acc_ready       (acc_ready),
      .i_msix_acc             (acc),
      .o_msix_rsp_valid       (rsp_valid),
      .o_msix_rsp             (rsp),
      .o_msix_aw_valid        (aw_valid),
      .i_msix_aw_ready        (aw_ready),
      .o_msix_aw              (aw),
      .o_msix_w_valid         (w_valid),
      .i_msix_w_ready         (w_ready),
      .o_msix_w               (w),
      .i_msix_b_valid         (b_valid),
      .o_msix_b_ready         (b_ready),
      .i_msix_b               (b_err),
      .i_ctl_valid            (ctl_valid),
      .o_ctl_ready            (ctl_ready),
      .i_ctl                  (ctl),
      .o_ctl_rsp_valid        (ctl_rsp_valid),
      .i_ctl_rsp_ready        (ctl_rsp_ready),
      .o_ctl_rsp              (ctl_rsp),
      .o_evt_valid            (fw_evt_valid),
      .i_evt_ready            (fw_evt_ready),
      .o_evt                  (fw_evt),
      .i_intr_clear_valid     (clear_valid),
      .o_intr_clear_ready     (clear_ready),
      .i_intr_clear           (clear_req),
      .o_intr_clear_done_valid(clear_done_valid),
      .o_intr_clear_done      (clear_done),
      .i_func_res             (func_res),
      .i_msix_en              (msix_en),
      .i_func_mask            (func_mask),
      .i_func_rst             (func_rst)
  );

  // reference model of the specification
  logic [29:0] m_addr_low[NUM_VEC];
  logic [31:0] m_addr_high[NUM_VEC];
  logic [31:0] m_data[NUM_VEC];
  bit m_written[NUM_VEC];
  bit m_mask[NUM_VEC];
  bit m_pba[NUM_VEC];
  int m_thr[NUM_VEC];
  int m_time[NUM_VEC];
  bit m_coal_off[NUM_VEC];
  int m_count[NUM_VEC];
  bit m_active[NUM_VEC];
  longint m_first[NUM_VEC];
  int m_owner[NUM_VEC];
  int exp_now[NUM_VEC];
  int writes[NUM_VEC];
  int timer_fires = 0;
  int unowned = 0;
  int imm_fires = 0;
  int masked_fires = 0;
  longint tick_cycles = DEF_TICK_CYCLES;
  bit timers_checked = 1'b1;

  function automatic bit masked(int v);
    int f;
    f = m_owner[v];
    return m_mask[v] || func_mask[f] || !msix_en[f];
  endfunction

  task automatic model_reset();
    for (int v = 0; v < NUM_VEC; v++) begin
      m_written[v] = 1'b0;
      m_mask[v] = 1'b1;
      m_pba[v] = 1'b0;
      m_thr[v] = 0;
      m_time[v] = 0;
      m_coal_off[v] = 1'b0;
      m_count[v] = 0;
      m_active[v] = 1'b0;
      exp_now[v] = 0;
    end
    tick_cycles = DEF_TICK_CYCLES;
  endtask

  // ranges: some functions own vectors, one owns none but has the base of
  // another, and one ends at the top
  task automatic set_ranges();
    int base [6] = '{0, 32, 40, 0, 1000, 300};
    int count[6] = '{32, 8, 200, 0, 24, 700};
    for (int f = 0; f < FUNCS; f++) begin
      func_res[f] = '0;
    end
    for (int v = 0; v < NUM_VEC; v++) m_owner[v] = -1;
    for (int f = 0; f < 6; f++) begin
      func_res[f].vbase  = vec_t'(base[f]);
      func_res[f].vcount = (VEC_W + 1)'(count[f]);
      for (int v = base[f]; v < base[f] + count[f]; v++) m_owner[v] = f;
    end
  endtask

  function automatic int gvec(int f, int local_vector);
    return int'(func_res[f].vbase) + local_vector;
  endfunction

  // a fire as the specification gives it
  task automatic model_fire(int v);
    m_count[v]  = 0;
    m_active[v] = 1'b0;
    if (masked(v)) begin
      m_pba[v] = 1'b1;
      masked_fires++;
    end else begin
      exp_now[v]++;
      m_pba[v] = 1'b0;
    end
  endtask

  task automatic model_cqe(intr_evt_t e);
    int v, f;
    v = int'(e.vector);
    f = int'(e.func);
    // a function in reset has its CQE events dropped
    if (func_rst[f]) return;
    // vectors outside the function's range are not its own
    if (v - int'(func_res[f].vbase) >= int'(func_res[f].vcount) || v < int'(func_res[f].vbase)) begin
      unowned++;
      return;
    end
    if (e.admin || m_coal_off[v] || m_time[v] == 0 || m_count[v] + 1 > m_thr[v]) begin
      imm_fires++;
      model_fire(v);
    end else begin
      m_count[v]++;
      if (!m_active[v]) begin
        m_active[v] = 1'b1;
        m_first[v]  = cycle;
      end
    end
  endtask

  // timers that run out must fire inside their window
  always @(posedge clk) begin
    if (rst_n && timers_checked) begin
      for (int v = 0; v < NUM_VEC; v++) begin
        if (m_active[v] && !masked(
                v
            ) && cycle > m_first[v] + longint'(m_time[v]) * tick_cycles + SWEEP_BOUND + SLACK)
          fail($sformatf(
               "vector %0d timer did not fire (armed at %0d, time %0d)", v, m_first[v], m_time[v]));
      end
    end
  end

  // cqe events in
  intr_evt_t cqe_q[$];
  int cqe_rate = 100;
  int cqe_taken = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  bit offer_at_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_in_valid <= offer_at_reset && cqe_q.size() != 0;
      if (cqe_q.size() != 0) evt_in <= cqe_q[0];
    end else begin
      if (evt_in_valid && evt_in_ready) begin
        model_cqe(evt_in);
        void'(cqe_q.pop_front());
        cqe_taken++;
      end
      if (evt_in_valid && !evt_in_ready) begin
        evt_in_valid <= 1'b1;
      end else if (cqe_q.size() != 0 && $urandom_range(0, 99) < cqe_rate) begin
        evt_in_valid <= 1'b1;
        evt_in <= cqe_q[0];
      end else begin
        evt_in_valid <= 1'b0;
      end
    end
  end

  // host write port
  typedef struct {
    int        v;
    host_req_t req;
    longint    at;
  } aw_rec_t;

  typedef struct {
    longint due;
    bit     err;
    int     v;
  } b_rec_t;

  aw_rec_t aw_q[$];
  b_rec_t b_q[$];
  int aw_rate = 70;
  int light_vector = -1;
  longint light_at = 0;
  longint light_worst = 0;
  int w_rate = 70;
  int b_delay = 20;
  bit b_hold = 1'b0;
  // AW handshakes let through while aw_rate is 0
  int aw_grants = 0;
  bit err_all = 1'b0;
  evt_t evt_exp[$];
  longint last_write[NUM_VEC];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
      aw_q.delete();
      b_q.delete();
    end else begin
      if (aw_valid && aw_ready) begin
        aw_rec_t r;
        int v;
        v = int'((aw.addr[31:0] - ADDR_LOW_BASE) >> 4);
        if (aw.addr[1:0] != 2'b00 || v < 0 || v >= NUM_VEC)
          fail("MSI-X write to a strange address");
        if (aw.addr != {m_addr_high[v], m_addr_low[v], 2'b00})
          fail($sformatf("vector %0d write address %h", v, aw.addr));
        if (aw.length != 4) fail("MSI-X write is not 4 bytes");
        if (int'(aw.func) != m_owner[v]) fail($sformatf("vector %0d awuser %0d", v, aw.func));
        if (masked(v)) fail($sformatf("write for masked vector %0d", v));
        if (exp_now[v] > 0) begin
          exp_now[v]--;
        end else if (m_active[v]) begin
          if (cycle < m_first[v] + longint'(m_time[v] - 1) * tick_cycles)
            fail($sformatf(
                 "vector %0d timer fired early (armed %0d, time %0d)", v, m_first[v], m_time[v]));
          m_active[v] = 1'b0;
          m_count[v]  = 0;
          timer_fires++;
        end else begin
          fail($sformatf("unexpected MSI-X write for vector %0d", v));
        end
        writes[v]++;
        last_write[v] = cycle;
        if (v == light_vector) begin
          if (cycle - light_at > light_worst) light_worst = cycle - light_at;
          light_vector = -1;
        end
        r.v = v;
        r.req = aw;
        r.at = cycle;
        aw_q.push_back(r);
        checks++;
        if (aw_grants > 0) aw_grants--;
      end
      if (w_valid && w_ready) begin
        aw_rec_t r;
        b_rec_t b;
        int lane;
        if (aw_q.size() == 0) fail("w before its aw");
        r = aw_q.pop_front();
        lane = int'(r.req.addr[4:2]);
        if (w.strb != (strb_t'(4'hf) << (lane * 4))) fail("MSI-X strobe");
        if (w.data[lane*32+:32] != m_data[r.v])
          fail($sformatf("vector %0d data %h", r.v, w.data[lane*32+:32]));
        if (!w.last) fail("MSI-X beat without last");
        b.due = cycle + $urandom_range(0, b_delay);
        b.err = err_all;
        b.v   = r.v;
        b_q.push_back(b);
        if (b.err)
          evt_exp.push_back('{etype: EVT_MSIX_ERROR, func: func_t'(m_owner[r.v]),
                            info: 32'(r.v - int'(func_res[m_owner[r.v]].vbase))});
      end
      if (b_valid && b_ready) void'(b_q.pop_front());
      // a clear ends only after every MSI-X write of its function has its response
      if (clear_done_valid) begin
        foreach (aw_q[i])
          if (m_owner[aw_q[i].v] == int'(clear_done)) fail("clear done with an MSI-X write unsent");
        foreach (b_q[i])
          if (m_owner[b_q[i].v] == int'(clear_done))
            fail("clear done with an MSI-X write awaiting its response");
      end
      aw_ready <= $urandom_range(0, 99) < aw_rate || aw_grants > 0;
      w_ready  <= $urandom_range(0, 99) < w_rate;
      if (b_valid && !b_ready) begin
        b_valid <= 1'b1;
      end else if (!b_hold && b_q.size() != 0 && b_q[0].due <= cycle) begin
        b_valid <= 1'b1;
        b_err   <= b_q[0].err;
      end else begin
        b_valid <= 1'b0;
      end
    end
  end

  // events out
  always @(posedge clk) begin
    if (!rst_n) begin
      fw_evt_ready <= 1'b0;
    end else begin
      if (fw_evt_valid && fw_evt_ready) begin
        if (evt_exp.size() == 0) fail("unexpected event");
        if (fw_evt !== evt_exp[0])
          fail($sformatf("event func %0d info %0d", fw_evt.func, fw_evt.info));
        void'(evt_exp.pop_front());
        checks++;
      end
      fw_evt_ready <= $urandom_range(0, 99) < 60;
    end
  end

  // bar accesses, with read answers in order
  typedef struct {
    msix_acc_t   acc;
    logic [63:0] rsp;
  } acc_rec_t;

  acc_rec_t acc_q[$];
  logic [63:0] rsp_exp[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid <= offer_at_reset && acc_q.size() != 0;
      if (acc_q.size() != 0) acc <= acc_q[0].acc;
      if (!offer_at_reset) rsp_exp.delete();
    end else begin
      if (acc_valid && acc_ready) begin
        if (!acc.write) rsp_exp.push_back(acc_q[0].rsp);
        void'(acc_q.pop_front());
      end
      if (acc_valid && !acc_ready) begin
        acc_valid <= 1'b1;
      end else if (acc_q.size() != 0 && $urandom_range(0, 99) < 70) begin
        acc_valid <= 1'b1;
        acc <= acc_q[0].acc;
      end else begin
        acc_valid <= 1'b0;
      end
      if (rsp_valid) begin
        if (rsp_exp.size() == 0) fail("read answer without a read");
        if (rsp !== rsp_exp[0]) fail($sformatf("read answer %h, expected %h", rsp, rsp_exp[0]));
        void'(rsp_exp.pop_front());
        checks++;
      end
    end
  end

  function automatic logic [63:0] model_table_read(int f, int entry, bit half);
    int v;
    if (entry >= int'(func_res[f].vcount)) return '0;
    v = gvec(f, entry);
    if (half) return {31'd0, m_mask[v], m_written[v] ? m_data[v] : 32'd0};
    return m_written[v] ? {m_addr_high[v], m_addr_low[v], 2'b00} : 64'd0;
  endfunction

  function automatic logic [63:0] model_pba_read(int f, int word);
    logic [63:0] value;
    value = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      int local_vector;
      local_vector = word * 64 + bit_index;
      if (local_vector < int'(func_res[f].vcount)) value[bit_index] = m_pba[gvec(f, local_vector)];
    end
    return value;
  endfunction

  task automatic bar_write(int f, int entry, bit half, logic [63:0] wdata, logic [7:0] wstrb);
    acc_rec_t r;
    int v;
    r.acc = '{
        write: 1'b1,
        func: func_t'(f),
        region_pba: 1'b0,
        offset: 15'({entry, half, 3'b000}),
        wdata: wdata,
        wstrb: wstrb
    };
    r.rsp = '0;
    acc_q.push_back(r);
    if (entry >= int'(func_res[f].vcount)) return;
    v = gvec(f, entry);
    if (!m_written[v]) begin
      m_addr_low[v] = '0;
      m_addr_high[v] = '0;
      m_data[v] = '0;
      m_written[v] = 1'b1;
    end
    if (!half) begin
      if (&wstrb[3:0]) m_addr_low[v] = wdata[31:2];
      if (&wstrb[7:4]) m_addr_high[v] = wdata[63:32];
    end else begin
      if (&wstrb[3:0]) m_data[v] = wdata[31:0];
      if (&wstrb[7:4]) begin
        m_mask[v] = wdata[32];
        if (!masked(v) && m_pba[v]) begin
          m_pba[v] = 1'b0;
          exp_now[v]++;
        end
      end
    end
  endtask

  task automatic bar_read(int f, int entry, bit half);
    acc_rec_t r;
    r.acc = '{
        write: 1'b0,
        func: func_t'(f),
        region_pba: 1'b0,
        offset: 15'({entry, half, 3'b000}),
        wdata: '0,
        wstrb: '0
    };
    r.rsp = model_table_read(f, entry, half);
    acc_q.push_back(r);
  endtask

  task automatic pba_read(int f, int word);
    acc_rec_t r;
    r.acc = '{
        write: 1'b0,
        func: func_t'(f),
        region_pba: 1'b1,
        offset: 15'({word, 3'b000}),
        wdata: '0,
        wstrb: '0
    };
    r.rsp = model_pba_read(f, word);
    acc_q.push_back(r);
  endtask

  // program an entry with its own address and data, then unmask it
  task automatic program_entry(int f, int entry, bit unmask);
    int v;
    v = gvec(f, entry);
    bar_write(f, entry, 1'b0, {32'h0000_00f0 + 32'(f), ADDR_LOW_BASE + 32'(v * 16)}, 8'hff);
    bar_write(f, entry, 1'b1, {31'd0, !unmask, 32'hda7a_0000 + 32'(v)}, 8'hff);
  endtask

  // control requests
  task automatic ctl_call(ctl_op_e op, int f, int index, logic [63:0] arg0, ctl_rc_e rc);
    @(posedge clk);
    #1;
    ctl_valid = 1'b1;
    ctl = '{op: op, func: func_t'(f), index: 16'(index), arg0: arg0, arg1: '0};
    do @(posedge clk); while (!ctl_ready);
    #1;
    ctl_valid = 1'b0;
    ctl_rsp_ready = 1'b0;
    repeat ($urandom_range(0, 3)) @(posedge clk);
    #1;
    ctl_rsp_ready = 1'b1;
    do @(posedge clk); while (!ctl_rsp_valid);
    if (ctl_rsp.op != op || ctl_rsp.func != func_t'(f) || ctl_rsp.index != 16'(index) ||
        ctl_rsp.rc != rc || ctl_rsp.data != '0)
      fail($sformatf("control op %0d answered rc %0d, expected %0d", op, ctl_rsp.rc, rc));
    #1;
    ctl_rsp_ready = 1'b0;
    checks++;
  endtask

  task automatic set_coal(int f, int local_vector, int thr, int agg_time, bit coal_off);
    int v;
    v = gvec(f, local_vector);
    ctl_call(CTL_VEC_COAL, f, local_vector, 64'({coal_off, 8'(agg_time), 8'(thr)}), CR_OK);
    m_thr[v] = thr;
    m_time[v] = agg_time;
    m_coal_off[v] = coal_off;
    // a running count is bounded by its new time from here
    if (m_active[v]) m_first[v] = cycle;
  endtask

  task automatic set_tick(int cycles);
    ctl_call(CTL_TICK, 0, 0, 64'(cycles), CR_OK);
    tick_cycles = cycles;
  endtask

  task automatic intr_clear(int f, bit flr);
    @(posedge clk);
    #1;
    clear_valid = 1'b1;
    clear_req   = '{func: func_t'(f), flr: flr};
    do @(posedge clk); while (!clear_ready);
    #1;
    clear_valid = 1'b0;
    // the model applies the clear while nothing is in flight for the function
    for (int v = 0; v < NUM_VEC; v++) begin
      if (m_owner[v] == f) begin
        m_count[v]  = 0;
        m_active[v] = 1'b0;
        if (flr) begin
          m_mask[v] = 1'b1;
          m_pba[v]  = 1'b0;
        end
      end
    end
    for (int wait_cycles = 0; wait_cycles < 4000; wait_cycles++) begin
      @(posedge clk);
      if (clear_done_valid) begin
        if (int'(clear_done) != f) fail("clear done for the wrong function");
        checks++;
        return;
      end
    end
    fail("clear never finished");
  endtask

  task automatic drain(int limit);
    int quiet;
    quiet = 0;
    while (quiet < 60) begin
      @(posedge clk);
      if (cqe_q.size() == 0 && acc_q.size() == 0 && rsp_exp.size() == 0 && aw_q.size() == 0 &&
          b_q.size() == 0 && evt_exp.size() == 0 && !aw_valid && !w_valid)
        quiet++;
      else quiet = 0;
      if (--limit == 0) fail("traffic did not drain");
    end
  endtask

  task automatic check_no_pending(string where);
    for (int v = 0; v < NUM_VEC; v++) begin
      if (exp_now[v] != 0)
        fail($sformatf("%s: vector %0d missing %0d writes", where, v, exp_now[v]));
    end
    checks++;
  endtask

  // With offer set, a CQE event and a table read are presented in the first
  // cycle after the reset.
  task automatic do_reset(bit offer);
    #1;
    rst_n = 1'b0;
    repeat (19) @(posedge clk);
    #1;
    model_reset();
    cqe_q.delete();
    acc_q.delete();
    evt_exp.delete();
    if (offer) begin
      cqe(0, 0, 1'b0);
      bar_read(0, 0, 1'b1);
    end
    offer_at_reset = offer;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    offer_at_reset = 1'b0;
  endtask

  task automatic cqe(int f, int local_vector, bit admin);
    cqe_q.push_back('{vector: vec_t'(gvec(f, local_vector)), func: func_t'(f), admin: admin});
  endtask

  // --- phases ---

  // default settings: every CQE gives one write, with events back to back
  task automatic phase_immediate();
    $display("phase immediate at cycle %0d", cycle);
    for (int f = 0; f < 6; f++) begin
      for (int e = 0; e < int'(func_res[f].vcount); e += 1 + e / 8) program_entry(f, e, 1'b1);
    end
    drain(100000);
    for (int i = 0; i < 3000; i++) begin
      int f, e;
      do f = $urandom_range(0, 5); while (func_res[f].vcount == 0);
      do e = $urandom_range(0, int'(func_res[f].vcount) - 1); while (m_mask[gvec(f, e)]);
      cqe(f, e, $urandom_range(0, 9) == 0);
    end
    drain(200000);
    check_no_pending("immediate");
    // the admin CQ of a function without vectors reports at its vbase, owned by another
    for (int i = 0; i < 5; i++)
      cqe_q.push_back('{vector: func_res[3].vbase, func: 6'd3, admin: 1'b1});
    drain(20000);
    check_no_pending("vectors not owned");
  endtask

  // the register unit forwards whole dwords only
  function automatic logic [7:0] dword_strobe();
    case ($urandom_range(
        0, 2
    ))
      0: return 8'h0f;
      1: return 8'hf0;
      default: return 8'hff;
    endcase
  endfunction

  // reads and writes of the table and PBA, including partial and out-of-range ones
  task automatic phase_table();
    $display("phase table at cycle %0d", cycle);
    for (int i = 0; i < 1500; i++) begin
      int f, e;
      f = $urandom_range(0, 6);
      e = $urandom_range(0, int'(func_res[f].vcount) + 4);
      if (e > 1023) e = 1023;
      case ($urandom_range(
          0, 5
      ))
        0: bar_write(f, e, 1'b0, {$urandom, $urandom}, dword_strobe());
        1: bar_write(f, e, 1'b1, {$urandom, $urandom} | 64'h1_0000_0000, dword_strobe());
        2: bar_read(f, e, 1'b0);
        3: bar_read(f, e, 1'b1);
        default: pba_read(f, $urandom_range(0, 15));
      endcase
    end
    drain(200000);
  endtask

  // threshold: a write every thr + 1 CQEs, no timer within the test
  task automatic phase_threshold();
    $display("phase threshold at cycle %0d", cycle);
    set_tick(100000);
    for (int e = 0; e < 8; e++) begin
      program_entry(1, e, 1'b1);
      set_coal(1, e, e, 200, 1'b0);
    end
    drain(10000);
    for (int i = 0; i < 800; i++) cqe(1, $urandom_range(0, 7), 1'b0);
    drain(100000);
    check_no_pending("threshold");
    // admin CQEs fire at once whatever the settings
    for (int i = 0; i < 20; i++) cqe(1, 7, 1'b1);
    drain(10000);
    check_no_pending("admin");
    // leftover counts go out on the sweep once the time is set to zero
    for (int e = 0; e < 8; e++) set_coal(1, e, 0, 0, 1'b0);
    repeat (SWEEP_BOUND + SLACK) @(posedge clk);
    drain(10000);
    for (int e = 0; e < 8; e++) if (m_active[gvec(1, e)]) fail("leftover count not sent");
    check_no_pending("threshold flush");
  endtask

  // time: one write per window, early and late bounds checked. Every vector
  // gets its events within the first tick, so no event meets its own firing.
  task automatic phase_time();
    $display("phase time at cycle %0d", cycle);
    set_tick(200);
    for (int e = 0; e < 32; e++) begin
      program_entry(0, e, 1'b1);
      set_coal(0, e, 255, 2 + (e % 5), 1'b0);
    end
    drain(10000);
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 50; i++) cqe(0, $urandom_range(0, 31), 1'b0);
      repeat (6 * 200 + SWEEP_BOUND + 2 * SLACK) @(posedge clk);
      drain(20000);
      for (int v = 0; v < 32; v++) begin
        if (m_active[v]) fail($sformatf("vector %0d timer still running", v));
      end
    end
    // a single CQE with a time of one tick
    set_tick(40);
    for (int e = 0; e < 32; e += 4) set_coal(0, e, 255, 1, 1'b0);
    for (int e = 0; e < 32; e += 4) cqe(0, e, 1'b0);
    repeat (40 + SWEEP_BOUND + 2 * SLACK) @(posedge clk);
    drain(20000);
    // ticks longer than the sweep, so the bounds are tight
    set_tick(3000);
    for (int e = 1; e < 32; e += 4) set_coal(0, e, 255, 1 + (e % 2), 1'b0);
    for (int e = 1; e < 32; e += 4) begin
      cqe(0, e, 1'b0);
      repeat ($urandom_range(1, 1500)) @(posedge clk);
    end
    repeat (2 * 3000 + SWEEP_BOUND + 2 * SLACK) @(posedge clk);
    drain(20000);
    check_no_pending("time");
    if (timer_fires == 0) fail("no timer fired");
    // coalescing disabled fires at once
    set_coal(0, 3, 255, 6, 1'b1);
    for (int i = 0; i < 10; i++) cqe(0, 3, 1'b0);
    drain(10000);
    check_no_pending("coalescing disabled");
  endtask

  // a CQE event every cycle while timers run out. The flood goes to a masked
  // vector, so it fires into the PBA and leaves the write port to the timers.
  task automatic phase_sweep_load();
    int flood_f, flood_v, saved_aw, saved_w;
    longint start;
    int taken;
    $display("phase sweep_load at cycle %0d", cycle);
    saved_aw = aw_rate;
    saved_w  = w_rate;
    aw_rate  = 100;
    w_rate   = 100;
    set_tick(8);
    flood_f = 2;
    flood_v = 0;
    program_entry(flood_f, flood_v, 1'b0);
    set_coal(flood_f, flood_v, 0, 0, 1'b0);
    for (int e = 0; e < 256; e++) begin
      program_entry(5, e * 2, 1'b1);
      set_coal(5, e * 2, 255, 3 + (e % 5), 1'b0);
    end
    drain(100000);
    cqe_rate = 100;
    for (int e = 0; e < 256; e++) cqe(5, e * 2, 1'b0);
    for (int i = 0; i < 12000; i++) cqe(flood_f, flood_v, 1'b0);
    start = cycle;
    taken = cqe_taken;
    while (cqe_q.size() > 0) @(posedge clk);
    if ((cqe_taken - taken) * 3 < int'(cycle - start)) fail("CQE events starved by the sweep");
    drain(100000);
    check_no_pending("sweep under load");
    for (int e = 0; e < 256; e++) begin
      if (writes[gvec(5, e*2)] == 0) fail("a timer never fired under load");
    end
    aw_rate = saved_aw;
    w_rate  = saved_w;
    set_tick(100000);
  endtask

  // masked firings set the PBA, unmasking sends one write and clears it
  task automatic phase_mask();
    $display("phase mask at cycle %0d", cycle);
    set_tick(100000);
    for (int e = 0; e < 8; e++) begin
      program_entry(1, e, 1'b0);
      set_coal(1, e, 0, 0, 1'b0);
    end
    drain(10000);
    for (int e = 0; e < 8; e += 2) cqe(1, e, 1'b0);
    drain(10000);
    pba_read(1, 0);
    for (int e = 0; e < 8; e++) bar_read(1, e, 1'b1);
    drain(10000);
    // entry unmask: the write follows at once
    for (int e = 0; e < 8; e++)
      bar_write(1, e, 1'b1, {31'd0, 1'b0, 32'hda7a_0000 + 32'(gvec(1, e))}, 8'hf0);
    repeat (SLACK) @(posedge clk);
    check_no_pending("entry unmask");
    pba_read(1, 0);
    drain(10000);

    // function mask
    func_mask[1] = 1'b1;
    for (int e = 0; e < 8; e += 3) cqe(1, e, 1'b0);
    drain(10000);
    pba_read(1, 0);
    drain(10000);
    #1;
    func_mask[1] = 1'b0;
    for (int v = 0; v < NUM_VEC; v++) begin
      if (m_owner[v] == 1 && m_pba[v] && !masked(v)) begin
        m_pba[v] = 1'b0;
        exp_now[v]++;
      end
    end
    repeat (SWEEP_BOUND + SLACK) @(posedge clk);
    check_no_pending("function unmask");
    pba_read(1, 0);
    drain(10000);

    // msi-x enable
    msix_en[1] = 1'b0;
    for (int e = 1; e < 8; e += 3) cqe(1, e, 1'b0);
    drain(10000);
    pba_read(1, 0);
    drain(10000);
    #1;
    msix_en[1] = 1'b1;
    for (int v = 0; v < NUM_VEC; v++) begin
      if (m_owner[v] == 1 && m_pba[v] && !masked(v)) begin
        m_pba[v] = 1'b0;
        exp_now[v]++;
      end
    end
    repeat (SWEEP_BOUND + SLACK) @(posedge clk);
    check_no_pending("msix enable");
    pba_read(1, 0);
    drain(10000);
    if (masked_fires == 0) fail("no masked firing");
  endtask

  // wait until every queued CQE event is taken
  task automatic cqe_taken_within(int limit, string where);
    for (int i = 0; i < limit && cqe_q.size() != 0; i++) @(posedge clk);
    if (cqe_q.size() != 0) fail($sformatf("%s: CQE events not taken while writes are held", where));
    repeat (4) @(posedge clk);
  endtask

  // a vector masked while writes it owes are held at the host port
  task automatic model_mask_owed(int v);
    if (exp_now[v] > 0) begin
      exp_now[v] = 0;
      m_pba[v] = 1'b1;
    end
  endtask

  // Writes held off at the host port. A vector masked meanwhile still sets
  // its pending bit at each CQE, and writes it owes are withdrawn into that
  // bit, so its unmask gives exactly one write.
  task automatic phase_mask_held();
    int saved_aw;
    $display("phase mask_held at cycle %0d", cycle);
    set_tick(100000);
    for (int e = 0; e < 8; e++) begin
      program_entry(0, e, 1'b1);
      set_coal(0, e, 0, 0, 1'b0);
    end
    drain(10000);
    saved_aw = aw_rate;
    aw_rate = 0;
    for (int i = 0; i < 33; i++) cqe(0, 1 + i % 3, 1'b0);
    cqe(0, 6, 1'b0);
    cqe_taken_within(400, "backlog");

    // entry mask, then CQEs of the masked vector
    bar_write(0, 5, 1'b1, {31'd0, 1'b1, 32'hda7a_0000 + 32'(gvec(0, 5))}, 8'hf0);
    repeat (20) @(posedge clk);
    for (int i = 0; i < 3; i++) cqe(0, 5, 1'b0);
    cqe_taken_within(100, "masked vector");
    pba_read(0, 0);
    drain_accesses(1000);
    if (!m_pba[gvec(0, 5)]) fail("model lost the pending bit of vector 5");

    // a write owed by vector 6 is withdrawn by its mask
    bar_write(0, 6, 1'b1, {31'd0, 1'b1, 32'hda7a_0000 + 32'(gvec(0, 6))}, 8'hf0);
    model_mask_owed(gvec(0, 6));
    repeat (20) @(posedge clk);
    pba_read(0, 0);
    drain_accesses(1000);

    // function mask over the backlog of vectors 1 to 3
    #1;
    func_mask[0] = 1'b1;
    for (int e = 1; e < 4; e++) model_mask_owed(gvec(0, e));
    repeat (200) @(posedge clk);
    pba_read(0, 0);
    drain_accesses(1000);

    // unmask everything: one write per vector with its pending bit set
    #1;
    func_mask[0] = 1'b0;
    for (int e = 1; e < 7; e++) begin
      if (e != 4) bar_write(0, e, 1'b1, {31'd0, 1'b0, 32'hda7a_0000 + 32'(gvec(0, e))}, 8'hf0);
    end
    aw_rate = saved_aw;
    repeat (SWEEP_BOUND + SLACK) @(posedge clk);
    drain(20000);
    check_no_pending("mask with writes held");
    for (int e = 1; e < 7; e++) if (m_pba[gvec(0, e)]) fail("pending bit left after unmask");
    pba_read(0, 0);
    drain(10000);
  endtask

  // a rise of a function level withdraws every owed write of the function
  task automatic model_level_rise(int f);
    for (int v = 0; v < NUM_VEC; v++) if (m_owner[v] == f) model_mask_owed(v);
  endtask

  task automatic model_level_fall(int f);
    for (int v = 0; v < NUM_VEC; v++) begin
      if (m_owner[v] == f && m_pba[v] && !masked(v)) begin
        m_pba[v] = 1'b0;
        exp_now[v]++;
      end
    end
  endtask

  // i_func_mask high, or i_msix_en low, for the given cycles
  task automatic level_off(int f, bit use_enable, int cycles);
    #1;
    if (use_enable) msix_en[f] = 1'b0;
    else func_mask[f] = 1'b1;
    model_level_rise(f);
    repeat (cycles) @(posedge clk);
    #1;
    if (use_enable) msix_en[f] = 1'b1;
    else func_mask[f] = 1'b0;
    model_level_fall(f);
  endtask

  // Writes held at the host port while a function level is raised and
  // lifted before the unit reaches the vectors. Each owing vector then gives
  // exactly one write.
  task automatic phase_mask_lifted();
    int saved_aw;
    $display("phase mask_lifted at cycle %0d", cycle);
    set_tick(100000);
    for (int e = 1; e < 4; e++) begin
      program_entry(0, e, 1'b1);
      set_coal(0, e, 0, 0, 1'b0);
    end
    program_entry(4, 0, 1'b1);
    set_coal(4, 0, 0, 0, 1'b0);
    drain(10000);
    saved_aw = aw_rate;

    // one-cycle pulse over queued and owed writes of one vector
    for (int round = 0; round < 2; round++) begin
      aw_rate = 0;
      repeat (4) @(posedge clk);
      for (int i = 0; i < 10; i++) cqe(0, 1, 1'b0);
      cqe_taken_within(400, "pulse backlog");
      repeat (20) @(posedge clk);
      level_off(0, round == 1, 1);
      repeat (20) @(posedge clk);
      aw_rate = saved_aw;
      repeat (SWEEP_BOUND + SLACK) @(posedge clk);
      drain(20000);
      check_no_pending("one-cycle level pulse");
    end

    // Another function's writes fill the queue, so only the sweep reaches
    // the owing vectors. The level rises just after the sweep has passed
    // them, twice, and falls before it returns, or stays up for a PBA read.
    for (int round = 0; round < 3; round++) begin
      aw_rate = 0;
      repeat (4) @(posedge clk);
      for (int i = 0; i < 6; i++) cqe(4, 0, 1'b0);
      cqe_taken_within(400, "queue filler");
      repeat (40) @(posedge clk);
      for (int i = 0; i < 30; i++) cqe(0, 1 + i % 3, 1'b0);
      cqe_taken_within(400, "backlog behind a full queue");
      wait (dut.sweep_vector_r == vec_t'(16));
      if (round < 2) begin
        level_off(0, round == 1, 150);
        repeat (20) @(posedge clk);
        level_off(0, round == 1, 130);
      end else begin
        #1;
        func_mask[0] = 1'b1;
        model_level_rise(0);
        repeat (SWEEP_BOUND + SLACK) @(posedge clk);
        pba_read(0, 0);
        drain_accesses(1000);
        for (int e = 1; e < 4; e++) if (!m_pba[gvec(0, e)]) fail("model lost a pending bit");
        #1;
        func_mask[0] = 1'b0;
        model_level_fall(0);
      end
      aw_rate = saved_aw;
      repeat (SWEEP_BOUND + SLACK) @(posedge clk);
      drain(20000);
      check_no_pending("level lifted before the sweep");
      pba_read(0, 0);
      drain(10000);
    end
  endtask

  function automatic bit pend_write_queued(int v);
    for (int i = 0; i < int'(dut.u_send.count_r); i++) begin
      if (int'(dut.u_send.slot_r[i].msg.vector) == v && dut.u_send.slot_r[i].pend &&
          !dut.u_send.slot_r[i].drop)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A vector is masked by a table write while its decided writes wait behind
  // another vector's, with every response held, and unmasked by a table write
  // before they reach the head. The unmask owes exactly one write and leaves
  // the PBA bit clear.
  task automatic phase_mask_absorb();
    int vector_a, vector_b, writes_before;
    $display("phase mask_absorb at cycle %0d", cycle);
    set_tick(100000);
    vector_a = gvec(0, 1);
    vector_b = gvec(0, 2);
    for (int e = 1; e < 3; e++) begin
      program_entry(0, e, 1'b1);
      set_coal(0, e, 0, 0, 1'b0);
    end
    drain(10000);

    b_hold = 1'b1;
    for (int i = 0; i < 30; i++) cqe(0, 1 + i % 2, 1'b0);
    cqe_taken_within(400, "backlog of two vectors");
    repeat (100) @(posedge clk);

    bar_write(0, 2, 1'b1, {31'd0, 1'b1, 32'hda7a_0000 + 32'(vector_b)}, 8'hf0);
    model_mask_owed(vector_b);
    repeat (20) @(posedge clk);
    pba_read(0, 0);
    drain_accesses(1000);
    if (!m_pba[vector_b]) fail("model lost the pending bit of the masked vector");
    if (!pend_write_queued(vector_b)) fail("no withdrawn write queued at the unmask");

    writes_before = writes[vector_b];
    bar_write(0, 2, 1'b1, {31'd0, 1'b0, 32'hda7a_0000 + 32'(vector_b)}, 8'hf0);
    pba_read(0, 0);
    drain_accesses(1000);
    b_hold = 1'b0;
    repeat (SWEEP_BOUND + SLACK) @(posedge clk);
    drain(40000);
    check_no_pending("unmask with withdrawn writes queued");
    if (writes[vector_b] - writes_before != 1)
      fail($sformatf("%0d writes after the unmask, expected 1", writes[vector_b] - writes_before));
    pba_read(0, 0);
    drain(10000);
    if (writes[vector_a] == 0) fail("no write of the unmasked vector");
  endtask

  function automatic bit queue_holds(int first, int second);
    return int'(dut.u_send.count_r) == 2 && int'(dut.u_send.slot_r[0].msg.vector) == first &&
        int'(dut.u_send.slot_r[1].msg.vector) == second;
  endfunction

  // With AW held, a vector is masked and unmasked by table writes while its
  // only owed write waits, withdrawn, behind a write of another function.
  // The unmask owes one write, and a CQE of the vector offered around the
  // release of one AW owes another. The lead is how many cycles the CQE is
  // offered before the release, negative for after it. A lead of 2 brings
  // the CQE to its first stage in the cycle the withdrawn write leaves the
  // queue head, and each cycle of lead more or less moves it by one.
  task automatic phase_unmask_withdrawn();
    int leads[7] = '{-20, -3, 0, 1, 2, 3, 4};
    int blocker, vector, writes_before, blocker_before, saved_aw;
    $display("phase unmask_withdrawn at cycle %0d", cycle);
    set_tick(100000);
    blocker = gvec(1, 1);
    vector  = gvec(0, 2);
    for (int f = 0; f < 2; f++) begin
      for (int e = 0; e < 8; e++) begin
        program_entry(f, e, 1'b1);
        set_coal(f, e, 0, 0, 1'b0);
      end
    end
    drain(10000);
    saved_aw = aw_rate;

    foreach (leads[round]) begin
      string where = $sformatf("unmask with CQE lead %0d", leads[round]);

      // blocker ahead of the vector in the queue
      aw_rate = 0;
      repeat (4) @(posedge clk);
      cqe(1, 1, 1'b0);
      cqe_taken_within(100, "blocker");
      cqe(0, 2, 1'b0);
      cqe_taken_within(100, "vector behind the blocker");
      repeat (20) @(posedge clk);
      if (!queue_holds(blocker, vector))
        fail("queue does not hold the blocker and then the vector");

      // mask withdraws the queued write
      bar_write(0, 2, 1'b1, {31'd0, 1'b1, 32'hda7a_0000 + 32'(vector)}, 8'hf0);
      model_mask_owed(vector);
      drain_accesses(1000);
      repeat (20) @(posedge clk);
      if (!pend_write_queued(vector)) fail("no withdrawn write queued at the unmask");

      // unmask by table write
      writes_before  = writes[vector];
      blocker_before = writes[blocker];
      bar_write(0, 2, 1'b1, {31'd0, 1'b0, 32'hda7a_0000 + 32'(vector)}, 8'hf0);
      drain_accesses(1000);
      repeat (20) @(posedge clk);

      // one aw handshake, and the CQE
      @(posedge clk);
      #1;
      if (leads[round] < 0) begin
        aw_grants = 1;
        repeat (-leads[round]) @(posedge clk);
        #1;
        cqe(0, 2, 1'b0);
      end else begin
        cqe(0, 2, 1'b0);
        repeat (leads[round]) @(posedge clk);
        #1;
        aw_grants = 1;
      end
      cqe_taken_within(100, where);
      for (int i = 0; i < 100 && aw_grants != 0; i++) @(posedge clk);
      if (aw_grants != 0) fail("blocker AW not taken");
      if (writes[blocker] != blocker_before + 1) fail("the AW let through was not the blocker's");

      aw_rate = saved_aw;
      repeat (SWEEP_BOUND + SLACK) @(posedge clk);
      drain(20000);
      check_no_pending(where);
      if (writes[vector] - writes_before != 2)
        fail($sformatf(
             "%s: %0d writes after the unmask, expected 2", where, writes[vector] - writes_before));
      pba_read(0, 0);
      drain(10000);
    end
  endtask

  task automatic drain_accesses(int limit);
    while (acc_q.size() != 0 || rsp_exp.size() != 0) begin
      @(posedge clk);
      if (--limit == 0) fail("accesses did not drain");
    end
  endtask

  // A light function's write is not held behind another function's backlog
  // while the write channel is slow. Ahead of it go at most one send per
  // owed heavy vector, the 4 queued writes and 2 in the pipeline, each
  // waiting for a W beat at 10%, with margin for the response delay.
  localparam int HEAVY_VECTORS = 8;
  localparam int LIGHT_BOUND = (HEAVY_VECTORS + 4 + 2) * 2 * 10 + 2 * 40;

  task automatic phase_light();
    int saved_w, saved_delay;
    $display("phase light at cycle %0d", cycle);
    set_tick(100000);
    for (int e = 0; e < HEAVY_VECTORS; e++) begin
      program_entry(5, e, 1'b1);
      set_coal(5, e, 0, 0, 1'b0);
    end
    program_entry(4, 0, 1'b1);
    set_coal(4, 0, 0, 0, 1'b0);
    drain(10000);
    saved_w = w_rate;
    saved_delay = b_delay;
    w_rate = 10;
    b_delay = 40;
    light_worst = 0;
    fork
      for (int i = 0; i < 600; i++) begin
        cqe(5, i % HEAVY_VECTORS, 1'b0);
        repeat (8) @(posedge clk);
      end
      begin
        repeat (1500) @(posedge clk);
        for (int i = 0; i < 6; i++) begin
          light_vector = gvec(4, 0);
          light_at = cycle;
          cqe(4, 0, 1'b0);
          while (light_vector >= 0) @(posedge clk);
          repeat (300) @(posedge clk);
        end
      end
    join
    w_rate = saved_w;
    b_delay = saved_delay;
    drain(200000);
    check_no_pending("light function");
    $display("light function: worst write %0d cycles after its CQE event", light_worst);
    if (light_worst > LIGHT_BOUND) fail("light function's write held behind another function");
  endtask

  // controller reset and FLR clears
  int snap[NUM_VEC];

  task automatic take_snap();
    for (int v = 0; v < NUM_VEC; v++) snap[v] = writes[v];
  endtask

  function automatic int since(int f, int e);
    return writes[gvec(f, e)] - snap[gvec(f, e)];
  endfunction

  task automatic phase_clear();
    $display("phase clear at cycle %0d", cycle);
    set_tick(100000);
    for (int e = 0; e < 8; e++) begin
      program_entry(1, e, 1'b1);
      set_coal(1, e, 4, 200, 1'b0);
      program_entry(4, e, 1'b1);
      set_coal(4, e, 4, 200, 1'b0);
    end
    // a pending bit on function 1
    bar_write(1, 7, 1'b1, {31'd0, 1'b1, 32'hda7a_0000 + 32'(gvec(1, 7))}, 8'hf0);
    set_coal(1, 7, 0, 0, 1'b0);
    drain(10000);
    cqe(1, 7, 1'b0);
    for (int e = 0; e < 7; e++) begin
      repeat (3) begin
        cqe(1, e, 1'b0);
        cqe(4, e, 1'b0);
      end
    end
    drain(10000);
    check_no_pending("before clear");
    take_snap();

    // controller reset clear: counts gone, masks and pba kept
    intr_clear(1, 1'b0);
    pba_read(1, 0);
    for (int e = 0; e < 8; e++) bar_read(1, e, 1'b1);
    drain(10000);
    for (int e = 0; e < 7; e++) repeat (4) cqe(1, e, 1'b0);
    drain(10000);
    for (int e = 0; e < 7; e++) if (since(1, e) != 0) fail("count survived a clear");
    // function 4 keeps its counts: two more CQEs reach five
    for (int e = 0; e < 7; e++) repeat (2) cqe(4, e, 1'b0);
    drain(10000);
    check_no_pending("other function");
    for (int e = 0; e < 7; e++) if (since(4, e) != 1) fail("other function disturbed");

    // flr: masks set, pba cleared, address and data kept
    intr_clear(1, 1'b1);
    pba_read(1, 0);
    for (int e = 0; e < 8; e++) begin
      bar_read(1, e, 1'b0);
      bar_read(1, e, 1'b1);
    end
    drain(10000);
    // re-enabled, the first write comes after exactly threshold + 1 CQEs
    for (int e = 0; e < 7; e++)
      bar_write(1, e, 1'b1, {31'd0, 1'b0, 32'hda7a_0000 + 32'(gvec(1, e))}, 8'hf0);
    take_snap();
    for (int e = 0; e < 7; e++) repeat (4) cqe(1, e, 1'b0);
    drain(10000);
    for (int e = 0; e < 7; e++) if (since(1, e) != 0) fail("count survived an FLR");
    for (int e = 0; e < 7; e++) cqe(1, e, 1'b0);
    drain(10000);
    check_no_pending("after FLR");
    for (int e = 0; e < 7; e++) if (since(1, e) != 1) fail("first write after FLR");

    // a clear while MSI-X writes of the function wait for their responses
    b_hold = 1'b1;
    for (int e = 0; e < 4; e++) cqe(1, e, 1'b1);
    repeat (100) @(posedge clk);
    fork
      intr_clear(1, 1'b0);
      begin
        repeat (300) @(posedge clk);
        b_hold = 1'b0;
      end
    join
    drain(10000);
    check_no_pending("clear with writes out");

    // CQE events of a function in reset raise nothing, masked or not
    func_rst[1] = 1'b1;
    for (int e = 0; e < 7; e++) cqe(1, e, 1'b1);
    bar_write(1, 2, 1'b1, {31'd0, 1'b1, 32'hda7a_0000 + 32'(gvec(1, 2))}, 8'hf0);
    drain(10000);
    for (int e = 0; e < 7; e++) cqe(1, e, e % 2 == 0);
    drain(10000);
    pba_read(1, 0);
    func_rst[1] = 1'b0;
    bar_write(1, 2, 1'b1, {31'd0, 1'b0, 32'hda7a_0000 + 32'(gvec(1, 2))}, 8'hf0);
    drain(10000);
    for (int e = 0; e < 7; e++) cqe(1, e, 1'b1);
    drain(10000);
    check_no_pending("CQE events in a reset");

    // a function without vectors
    intr_clear(3, 1'b1);
  endtask

  // With 255 writes owed and the host port holding them, a table write of
  // function 1 waits for owed room when its FLR clear arrives. The write is
  // applied first, so the FLR masks the vector again and keeps its new data.
  task automatic phase_clear_owed();
    int saved_aw;
    int v;
    $display("phase clear_owed at cycle %0d", cycle);
    set_tick(100000);
    for (int e = 0; e < HEAVY_VECTORS; e++) begin
      program_entry(5, e, 1'b1);
      set_coal(5, e, 0, 0, 1'b0);
    end
    program_entry(1, 3, 1'b0);
    drain(10000);

    // owed total at its limit
    saved_aw = aw_rate;
    aw_rate  = 0;
    for (int i = 0; i < 300; i++) cqe(5, i % HEAVY_VECTORS, 1'b0);
    repeat (2000) @(posedge clk);
    if (cqe_q.size() == 0) fail("owed writes never reached their limit");

    // unmask with new data, taken before the FLR
    v = gvec(1, 3);
    bar_write(1, 3, 1'b1, {31'd0, 1'b0, 32'h5eed_0000 + 32'(v)}, 8'hff);
    drain_accesses(1000);
    repeat (20) @(posedge clk);
    fork
      intr_clear(1, 1'b1);
      begin
        repeat (300) @(posedge clk);
        aw_rate = saved_aw;
      end
    join

    bar_read(1, 3, 1'b1);
    drain(20000);
    check_no_pending("clear behind owed writes");
  endtask

  // write errors raise EVT_MSIX_ERROR with the local vector
  task automatic phase_errors();
    $display("phase errors at cycle %0d", cycle);
    set_tick(100000);
    for (int e = 0; e < 24; e++) begin
      program_entry(4, e, 1'b1);
      set_coal(4, e, 0, 0, 1'b0);
    end
    drain(10000);
    err_all = 1'b1;
    for (int e = 0; e < 24; e += 5) cqe(4, e, 1'b0);
    drain(10000);
    err_all = 1'b0;
    check_no_pending("errors");
  endtask

  task automatic phase_ctl();
    $display("phase ctl at cycle %0d", cycle);
    ctl_call(CTL_VEC_COAL, 1, 8, 64'h0, CR_INVALID);
    ctl_call(CTL_VEC_COAL, 3, 0, 64'h0, CR_INVALID);
    ctl_call(CTL_VEC_COAL, 4, 23, 64'h0, CR_OK);
    ctl_call(CTL_TICK, 0, 0, 64'h0, CR_INVALID);
    ctl_call(CTL_TICK, 9, 0, 64'h1_0000_0000, CR_INVALID);
    ctl_call(CTL_ABORT, 0, 0, 64'h0, CR_INVALID);
  endtask

  // reset in mid traffic, then accesses in the first cycle after it
  task automatic phase_reset();
    $display("phase reset at cycle %0d", cycle);
    for (int e = 0; e < 8; e++) cqe(0, e, 1'b0);
    repeat (5) @(posedge clk);
    do_reset(1'b1);
    #1;
    if (ctl_ready || acc_ready || evt_in_ready || clear_ready)
      fail("a ready rose before the edge that samples the end of reset");
    @(posedge clk);
    #1;
    if (!ctl_ready || !acc_ready || !evt_in_ready || !clear_ready)
      fail("a ready is low in the first cycle after reset");
    if (!evt_in_valid || !acc_valid) fail("first-cycle accesses not presented");
    @(posedge clk);
    #1;
    if (cqe_q.size() != 0 || acc_q.size() != 0) fail("first-cycle accesses not taken");
    checks++;
    // everything is masked after reset, so the event set only the pending bit
    drain(10000);
    pba_read(0, 0);
    drain(10000);
    if (!m_pba[gvec(0, 0)]) fail("model lost the pending bit");
  endtask

  initial begin
    evt_in_valid = 1'b0;
    ctl_valid = 1'b0;
    ctl_rsp_ready = 1'b0;
    clear_valid = 1'b0;
    msix_en = '1;
    func_mask = '0;
    set_ranges();
    for (int v = 0; v < NUM_VEC; v++) begin
      writes[v] = 0;
      last_write[v] = 0;
    end
    model_reset();
    do_reset(1'b0);

    phase_ctl();
    phase_table();
    phase_immediate();
    phase_threshold();
    phase_time();
    phase_sweep_load();
    phase_mask();
    phase_mask_held();
    phase_mask_lifted();
    phase_mask_absorb();
    phase_unmask_withdrawn();
    phase_light();
    phase_clear();
    phase_clear_owed();
    phase_errors();
    phase_reset();
    phase_immediate();

    if (unowned == 0) fail("no CQE event for a vector the function does not own");
    $display("checks %0d, fires: immediate %0d timer %0d masked %0d, not owned %0d", checks,
             imm_fires, timer_fires, masked_fires, unowned);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
