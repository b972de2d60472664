// memory behind the host or buffer master
class tb_axi_mem;
  virtual tb_ocn_axi_if vif;
  bit host;
  byte unsigned mem[longint unsigned];

  // latency from the AR handshake to the first R beat, and from WLAST to B
  int latency;
  int jitter_pct;
  // chance in percent that a ready the model drives is low in a cycle
  int stall_pct;
  // chance that R or B stays idle in a cycle where it could start
  int gap_pct;
  // print every burst
  bit trace;
  // ARREADY, AWREADY or WREADY held low by a test, or no new B response started
  bit ar_hold;
  bit aw_hold;
  bit w_hold;
  bit b_hold;

  longint unsigned err_addr[$];
  longint unsigned err_len[$];
  bit err_read[$];
  bit err_write[$];

  typedef struct {
    longint unsigned addr;
    int beats;
    int id;
    int func;
    longint ar_cycle;
    longint ready;
    bit err;
  } rd_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    int id;
    int func;
    longint aw_cycle;
    int seq;
    bit err;
  } aw_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0] strb;
    bit last;
    longint cycle;
  } w_t;

  typedef struct {
    int id;
    int seq;
    longint ready;
    bit err;
  } b_t;

  rd_t rd_wait[$];
  // every AR handshake while a test asks for it
  bit log_ar;
  rd_t ar_log[$];
  rd_t rd_cur;
  bit rd_active;
  int rd_beat;
  aw_t aw_q[$];
  w_t w_q[$];
  int w_beat;
  b_t b_wait[$];
  b_t b_cur;
  bit b_active;
  int seq_next;
  // cycle the pending AW was first offered, for the trace
  longint aw_offered;
  bit aw_waiting;

  // statistics and the latency of the last read of each function
  longint reads;
  longint writes;
  longint read_beats;
  longint write_beats;
  longint last_read_latency;

  // written bytes per function within [count_lo, count_hi)
  longint data_bytes[int];
  longint unsigned count_lo;
  longint unsigned count_hi;
  // AW and B cycles of the writes of one function, by write sequence number
  int watch_func;
  longint watch_aw[int];
  longint unsigned watch_addr[int];
  longint watch_b[int];
  // reads outstanding within [list_lo, list_hi) per function, and their peaks
  longint unsigned list_lo;
  longint unsigned list_hi;
  int list_out[int];
  int list_peak[int];
  int list_total;
  int list_total_peak;
  // writes within [slow_lo, slow_hi) are answered between slow_min and slow_max cycles after WLAST
  longint unsigned slow_lo;
  longint unsigned slow_hi;
  int slow_min;
  int slow_max;

  function new(virtual tb_ocn_axi_if vif, bit host, int latency, int jitter_pct);
    this.vif = vif;
    this.host = host;
    this.latency = latency;
    this.jitter_pct = jitter_pct;
    this.stall_pct = 0;
    this.gap_pct = 0;
    this.ar_hold = 1'b0;
    this.aw_hold = 1'b0;
    this.w_hold = 1'b0;
    this.b_hold = 1'b0;
    this.log_ar = 1'b0;
    this.seq_next = 0;
    this.aw_waiting = 1'b0;
    this.rd_beat = 0;
    this.reads = 0;
    this.writes = 0;
    this.read_beats = 0;
    this.write_beats = 0;
    this.last_read_latency = 0;
    this.count_lo = 0;
    this.count_hi = 0;
    this.watch_func = -1;
    this.list_lo = 0;
    this.list_hi = 0;
    this.list_total = 0;
    this.list_total_peak = 0;
    this.slow_lo = 0;
    this.slow_hi = 0;
    this.slow_min = 0;
    this.slow_max = 0;
    reset();
  endfunction

  function int draw_latency();
    int span = latency * jitter_pct / 100;
    if (span == 0) return latency;
    return latency - span + int'($urandom_range(2 * span));
  endfunction

  function void add_error(longint unsigned addr, longint unsigned length, bit on_read,
                          bit on_write);
    err_addr.push_back(addr);
    err_len.push_back(length);
    err_read.push_back(on_read);
    err_write.push_back(on_write);
    if (host) ocn_model_host_error_range(addr, length, int'(on_read), int'(on_write));
    else ocn_model_buf_error_range(addr, length, int'(on_read), int'(on_write));
  endfunction

  function bit in_error(longint unsigned addr, longint unsigned length, bit write);
    foreach (err_addr[i]) begin
      if (write ? !err_write[i] : !err_read[i]) continue;
      if (addr < err_addr[i] + err_len[i] && err_addr[i] < addr + length) return 1'b1;
    end
    return 1'b0;
  endfunction

  function byte unsigned peek(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function int unsigned peek32(longint unsigned addr);
    return {peek(addr + 3), peek(addr + 2), peek(addr + 1), peek(addr)};
  endfunction

  // writes of testbench software, mirrored into the model
  function void sw_write(longint unsigned addr, byte unsigned value);
    mem[addr] = value;
    if (host) ocn_model_host_sw_write(longint'(addr), int'(value));
    else ocn_model_buf_sw_write(longint'(addr), int'(value));
  endfunction

  function void sw_write32(longint unsigned addr, int unsigned value);
    for (int i = 0; i < 4; i++) sw_write(addr + longint'(i), value[8*i+:8]);
  endfunction

  function void sw_write64(longint unsigned addr, longint unsigned value);
    for (int i = 0; i < 8; i++) sw_write(addr + longint'(i), value[8*i+:8]);
  endfunction

  function void sw_fill(longint unsigned addr, int length, byte unsigned value);
    for (int i = 0; i < length; i++) sw_write(addr + longint'(i), value);
  endfunction

  function void sw_pattern(longint unsigned addr, int length, int seed);
    for (int i = 0; i < length; i++) begin
      longint unsigned a = addr + longint'(i);
      sw_write(a, 8'(a[7:0] * 8'd13 ^ a[15:8] ^ 8'(seed)));
    end
  endfunction

  function bit idle();
    return rd_wait.size() == 0 && !rd_active && aw_q.size() == 0 && w_q.size() == 0 && b_wait.size() == 0 && !b_active;
  endfunction

  function void reset();
    rd_wait.delete();
    aw_q.delete();
    w_q.delete();
    b_wait.delete();
    rd_active = 1'b0;
    b_active = 1'b0;
    aw_waiting = 1'b0;
    w_beat = 0;
  endfunction

  function void quiet();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bvalid  <= 1'b0;
  endfunction

  function logic [255:0] beat_data(longint unsigned addr);
    logic [255:0] data;
    for (int b = 0; b < 32; b++) data[8*b+:8] = peek(addr + longint'(b));
    return data;
  endfunction

  function void tick(longint cycle);
    // read address
    if (vif.arvalid && vif.arready) begin
      rd_t r;
      r.addr = vif.araddr & ~64'd31;
      r.beats = int'(vif.arlen) + 1;
      r.id = int'(vif.arid);
      r.func = int'(vif.aruser);
      r.ar_cycle = cycle;
      r.ready = cycle + longint'(draw_latency());
      r.err = in_error(r.addr, longint'(r.beats) * 32, 1'b0);
      rd_wait.push_back(r);
      if (log_ar) ar_log.push_back(r);
      reads++;
      if (host) ocn_model_host_ar(cycle, longint'(vif.araddr), r.beats, r.func);
      if (r.addr >= list_lo && r.addr < list_hi) begin
        list_out[r.func]++;
        list_total++;
        if (list_out[r.func] > list_peak[r.func]) list_peak[r.func] = list_out[r.func];
        if (list_total > list_total_peak) list_total_peak = list_total;
      end
      if (trace)
        $display(
            "%0s: %0d AR id %0d addr 0x%0h beats %0d func %0d%0s",
            host ? "host" : "buffer",
            cycle,
            r.id,
            vif.araddr,
            r.beats,
            r.func,
            r.err ? " error" : ""
        );
    end

    // read data, one burst at a time in order of readiness
    if (vif.rvalid && vif.rready) begin
      if (rd_beat == 0) last_read_latency = cycle - rd_cur.ar_cycle;
      rd_beat++;
      read_beats++;
      if (rd_beat == rd_cur.beats) begin
        rd_active = 1'b0;
        if (host) ocn_model_host_rlast(cycle, longint'(rd_cur.addr), rd_cur.func);
        if (rd_cur.addr >= list_lo && rd_cur.addr < list_hi) begin
          list_out[rd_cur.func]--;
          list_total--;
        end
      end
    end
    if (!rd_active && rd_wait.size() > 0 && !chance(gap_pct)) begin
      int pick = -1;
      foreach (rd_wait[i])
      if (rd_wait[i].ready <= cycle + 1 && (pick < 0 || rd_wait[i].ready < rd_wait[pick].ready))
        pick = i;
      if (pick >= 0) begin
        rd_cur = rd_wait[pick];
        rd_wait.delete(pick);
        rd_active = 1'b1;
        rd_beat   = 0;
      end
    end
    if (rd_active) begin
      vif.rvalid <= 1'b1;
      vif.rid <= 8'(rd_cur.id);
      vif.rdata <= beat_data(rd_cur.addr + 32 * longint'(rd_beat));
      vif.rresp <= rd_cur.err ? 2'd2 : 2'd0;
      vif.rlast <= rd_beat == rd_cur.beats - 1;
    end else begin
      vif.rvalid <= 1'b0;
    end

    // write address and data, matched in order
    if (vif.awvalid && !aw_waiting) begin
      aw_offered = cycle;
      aw_waiting = 1'b1;
    end
    if (vif.awvalid && vif.awready) begin
      aw_t a;
      a.addr = vif.awaddr & ~64'd31;
      a.beats = int'(vif.awlen) + 1;
      a.id = int'(vif.awid);
      a.func = int'(vif.awuser);
      a.aw_cycle = cycle;
      a.seq = seq_next++;
      a.err = in_error(a.addr, longint'(a.beats) * 32, 1'b1);
      aw_q.push_back(a);
      if (host) ocn_model_host_aw(cycle, a.seq, a.beats);
      if (a.func == watch_func) begin
        watch_aw[a.seq]   = cycle;
        watch_addr[a.seq] = vif.awaddr;
      end
      writes++;
      aw_waiting = 1'b0;
      if (trace)
        $display(
            "%0s: %0d AW id %0d addr 0x%0h beats %0d func %0d offered %0d%0s",
            host ? "host" : "buffer",
            cycle,
            a.id,
            vif.awaddr,
            a.beats,
            a.func,
            aw_offered,
            a.err ? " error" : ""
        );
    end
    if (vif.wvalid && vif.wready) begin
      w_t w;
      w.data  = vif.wdata;
      w.strb  = vif.wstrb;
      w.last  = vif.wlast;
      w.cycle = cycle;
      w_q.push_back(w);
      write_beats++;
    end
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      aw_t a = aw_q[0];
      w_t w = w_q.pop_front();
      longint unsigned addr = a.addr + 32 * longint'(w_beat);
      if (!a.err)
        for (int b = 0; b < 32; b++) if (w.strb[b]) mem[addr+longint'(b)] = w.data[8*b+:8];
      if (addr >= count_lo && addr < count_hi) data_bytes[a.func] += longint'($countones(w.strb));
      if (host)
        ocn_model_host_wbeat(w.cycle, a.seq, a.aw_cycle, longint'(addr), a.func, w.data, w.strb,
                             int'(w.last));
      else
        ocn_model_buf_wbeat(w.cycle, a.seq, a.aw_cycle, longint'(addr), w.data, w.strb,
                            int'(w.last));
      w_beat++;
      if (w.last || w_beat == a.beats) begin
        b_t b;
        b.id = a.id;
        b.seq = a.seq;
        if (a.addr >= slow_lo && a.addr < slow_hi)
          b.ready = cycle + longint'($urandom_range(slow_max, slow_min));
        else b.ready = cycle + longint'(draw_latency());
        b.err = a.err;
        b_wait.push_back(b);
        void'(aw_q.pop_front());
        w_beat = 0;
      end
    end

    // write responses in order of readiness
    if (vif.bvalid && vif.bready) begin
      if (watch_aw.exists(b_cur.seq)) watch_b[b_cur.seq] = cycle;
      if (trace) $display("%0s: %0d B id %0d", host ? "host" : "buffer", cycle, b_cur.id);
      if (host) ocn_model_host_b(cycle, b_cur.seq, b_cur.err ? 2 : 0);
      else ocn_model_buf_b(cycle, b_cur.seq, b_cur.err ? 2 : 0);
      b_active = 1'b0;
    end
    if (!b_active && !b_hold && b_wait.size() > 0 && !chance(gap_pct)) begin
      int pick = -1;
      foreach (b_wait[i])
      if (b_wait[i].ready <= cycle + 1 && (pick < 0 || b_wait[i].ready < b_wait[pick].ready))
        pick = i;
      if (pick >= 0) begin
        b_cur = b_wait[pick];
        b_wait.delete(pick);
        b_active = 1'b1;
      end
    end
    vif.bvalid <= b_active;
    vif.bid <= 8'(b_cur.id);
    vif.bresp <= b_cur.err ? 2'd2 : 2'd0;
    if (host) ocn_model_host_cycle(cycle, int'(vif.awvalid && !vif.awready));

    // random back-pressure
    vif.arready <= !ar_hold && !chance(stall_pct);
    vif.awready <= !aw_hold && !chance(stall_pct);
    vif.wready <= !w_hold && !chance(stall_pct);
  endfunction

endclass
