typedef class tb_bar_view;

import "DPI-C" function void ocn_model_bar_peek(
  input longint cycle,
  input int addr,
  output longint data,
  output longint dont_care
);

import "DPI-C" function void ocn_model_bar_peek_at(
  input longint cycle,
  input longint ar_cycle,
  input int addr,
  output longint data,
  output longint dont_care
);

// one BAR0 access of a single beat
class tb_bar_op;
  bit write;
  int unsigned addr;
  longint unsigned data;
  byte unsigned strb;
  int size;
  // model check of read data
  bit check;

  bit done;
  bit lost;
  longint unsigned rdata;
  int resp;
  longint aw_cycle;
  longint w_cycle;
  longint b_cycle;
  longint ar_cycle;
  longint r_cycle;

  // driver state
  int id;
  bit started;
  bit aw_sent;
  bit w_sent;
  bit ar_sent;
  bit told;
  bit shown;
  int aw_wait;
  int w_wait;
  int ar_wait;
  // a write's place in AW order, and for a read the writes it must see
  longint seq;
  longint floor;
  tb_bar_view views[$];

  function new(bit write, int unsigned addr, longint unsigned data, byte unsigned strb, int size);
    this.write = write;
    this.addr = addr;
    this.data = data;
    this.strb = strb;
    this.size = size;
    this.check = 1'b1;
    this.done = 1'b0;
    this.lost = 1'b0;
    this.rdata = 0;
    this.resp = 0;
    this.aw_cycle = 0;
    this.w_cycle = 0;
    this.b_cycle = 0;
    this.ar_cycle = 0;
    this.r_cycle = 0;
    this.id = 0;
    this.started = 1'b0;
    this.aw_sent = 1'b0;
    this.w_sent = 1'b0;
    this.ar_sent = 1'b0;
    this.told = 1'b0;
    this.shown = 1'b0;
    this.aw_wait = 0;
    this.w_wait = 0;
    this.ar_wait = 0;
    this.seq = 0;
    this.floor = 0;
  endfunction

  // the dword this access read at its own address
  function int unsigned dword();
    return addr[2] ? rdata[63:32] : rdata[31:0];
  endfunction
endclass

// A value that a read may return, with the range of AW-order prefixes of the
// writes that give it.
class tb_bar_view;
  longint unsigned value;
  longint unsigned dont_care;
  longint first;
  longint last;

  function new(longint unsigned value, longint unsigned dont_care, longint first, longint last);
    this.value = value;
    this.dont_care = dont_care;
    this.first = first;
    this.last = last;
  endfunction

  function bit fits(longint unsigned data);
    return ((data ^ value) & ~dont_care) == 0;
  endfunction
endclass

// a word as the model gave it right before a write was told
class tb_bar_past;
  longint seq;
  int unsigned word;
  longint unsigned value;
  longint unsigned dont_care;
endclass

// BAR0 host driver. By default it makes one access at a time with BREADY and
// RREADY high. In stress mode it keeps several reads and writes outstanding,
// offers AW and W of a write in either order, and holds BREADY and RREADY low
// for random spans.
class tb_bar;
  virtual tb_ocn_bar_if vif;
  // every access not yet answered, in the order given
  tb_bar_op q[$];
  int id;

  bit stress;
  int max_writes;
  int max_reads;
  int gap_max;
  int hold_pct;
  int hold_max;
  int id_span;
  int b_hold;
  int r_hold;

  tb_bar_op aw_op;
  tb_bar_op w_op;
  tb_bar_op ar_op;
  tb_bar_op r_op;

  // what the stress mode has done
  int aw_first;
  int w_first;
  int most_writes;
  int most_reads;
  int b_held;
  int r_held;
  int free_reads;
  int old_reads;

  // reads in AR order not yet settled, and the writes behind them
  tb_bar_op reads[$];
  tb_bar_past past[$];
  longint told_count;
  longint answered;
  longint read_floor;

  function new(virtual tb_ocn_bar_if vif);
    this.vif = vif;
    this.id = 0;
    this.stress = 1'b0;
    this.max_writes = 1;
    this.max_reads = 1;
    this.gap_max = 0;
    this.hold_pct = 0;
    this.hold_max = 1;
    this.id_span = 256;
    this.b_hold = 0;
    this.r_hold = 0;
    this.told_count = 0;
    this.answered = 0;
    this.read_floor = 0;
    this.aw_first = 0;
    this.w_first = 0;
    this.most_writes = 0;
    this.most_reads = 0;
    this.b_held = 0;
    this.r_held = 0;
    this.free_reads = 0;
    this.old_reads = 0;
  endfunction

  // stress settings drawn from the simulator's seed
  function void set_stress(bit on);
    int spans[3] = '{1, 4, 256};
    stress = on;
    b_hold = 0;
    r_hold = 0;
    if (!on) return;
    max_writes = int'($urandom_range(8, 2));
    max_reads = int'($urandom_range(8, 2));
    gap_max = int'($urandom_range(4, 0));
    hold_pct = int'($urandom_range(25, 5));
    hold_max = int'($urandom_range(24, 4));
    id_span = spans[$urandom_range(2, 0)];
    $display("tb: BAR stress mode, %0d writes and %0d reads outstanding, gaps up to %0d, %s %0d%% %s %0d, %0d ids",
             max_writes, max_reads, gap_max, "ready held low", hold_pct, "of cycles for up to",
             hold_max, id_span);
  endfunction

  function tb_bar_op add(tb_bar_op op);
    if (stress) begin
      op.aw_wait = int'($urandom_range(gap_max, 0));
      op.w_wait  = int'($urandom_range(gap_max, 0));
      op.ar_wait = int'($urandom_range(gap_max, 0));
    end
    q.push_back(op);
    return op;
  endfunction

  function tb_bar_op write32(int func, int unsigned offset, int unsigned value);
    int unsigned addr = (int'(func) << 16) | offset;
    tb_bar_op op = new(
        1'b1, addr, addr[2] ? {value, 32'd0} : {32'd0, value}, addr[2] ? 8'hF0 : 8'h0F, 2
    );
    return add(op);
  endfunction

  function tb_bar_op write64(int func, int unsigned offset, longint unsigned value);
    tb_bar_op op = new(1'b1, (int'(func) << 16) | offset, value, 8'hFF, 3);
    return add(op);
  endfunction

  function tb_bar_op read(int func, int unsigned offset, int size);
    tb_bar_op op = new(1'b0, (int'(func) << 16) | offset, 0, 0, size);
    return add(op);
  endfunction

  function bit idle();
    return q.size() == 0;
  endfunction

  function bit busy_with(int func);
    foreach (q[i]) if (int'(q[i].addr >> 16) == func) return 1'b1;
    return 1'b0;
  endfunction

  // Accesses not yet offered survive a reset, so one can be offered in the
  // first cycle after it.
  function void reset();
    tb_bar_op kept[$];
    foreach (q[i]) begin
      if (q[i].started) begin
        q[i].lost = 1'b1;
        q[i].done = 1'b1;
      end else begin
        kept.push_back(q[i]);
      end
    end
    q = kept;
    aw_op = null;
    w_op = null;
    ar_op = null;
    r_op = null;
    reads.delete();
    past.delete();
    answered = told_count;
    read_floor = told_count;
    b_hold = 0;
    r_hold = 0;
  endfunction

  function void quiet();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
  endfunction

  function void drop(tb_bar_op op);
    foreach (q[i])
    if (q[i] == op) begin
      q.delete(i);
      return;
    end
  endfunction

  // words whose read value a write can change
  function void words_of(tb_bar_op op, ref int unsigned words[$]);
    int unsigned func = op.addr & ~32'hFFFF;
    int unsigned word = op.addr & 32'hFFF8;
    words.push_back(func | word);
    for (int half = 0; half < 2; half++) begin
      int unsigned dword = word + 4 * half;
      if (op.strb[4*half+:4] != 4'hF) continue;
      if (dword == 32'h14) words.push_back(func | 32'h18);
      if (dword >= 32'h8000 && dword < 32'hC000 && dword[3:2] == 2'd3)
        words.push_back(func | (32'hC000 + 8 * ((dword - 32'h8000) / 1024)));
    end
  endfunction

  // writes reach the model in AW order, each once both its handshakes are done
  function void tell(tb_bar_op op, longint cycle);
    int unsigned words[$];
    if (op.aw_cycle < op.w_cycle) aw_first++;
    if (op.w_cycle < op.aw_cycle) w_first++;
    told_count++;
    op.seq = told_count;
    op.told = 1'b1;
    if (stress) begin
      words_of(op, words);
      foreach (words[i]) begin
        tb_bar_past p = new;
        longint value;
        longint dont_care;
        ocn_model_bar_peek(cycle, int'(words[i]), value, dont_care);
        p.seq = op.seq;
        p.word = words[i];
        p.value = value;
        p.dont_care = dont_care;
        past.push_back(p);
      end
    end
    ocn_model_bar_write(cycle, int'(op.addr), longint'(op.data), int'(op.strb));
  endfunction

  // The values a read may return: the word before each later write to it that
  // may have overtaken the read, and the word now, which the model gives as it
  // was at an FLR's acceptance when the read's AR came before that.
  function void show(tb_bar_op op, longint cycle);
    int unsigned word = op.addr & ~32'h7;
    longint from = op.floor;
    longint value;
    longint dont_care;
    op.shown = 1'b1;
    op.rdata = vif.rdata;
    if (!op.check) return;
    foreach (past[i]) begin
      tb_bar_view view;
      if (past[i].word != word || past[i].seq <= op.floor) continue;
      view = new(past[i].value, past[i].dont_care, from, past[i].seq - 1);
      op.views.push_back(view);
      from = past[i].seq;
    end
    // with no write in question the model checks the read itself
    if (op.views.size() == 0) begin
      tb_bar_view view = new(0, '1, from, told_count);
      op.views.push_back(view);
      ocn_model_bar_read_at(cycle, op.ar_cycle, int'(op.addr), longint'(op.rdata));
      return;
    end
    ocn_model_bar_peek_at(cycle, op.ar_cycle, int'(op.addr), value, dont_care);
    begin
      tb_bar_view view = new(value, dont_care, from, told_count);
      op.views.push_back(view);
      if (view.fits(op.rdata))
        ocn_model_bar_read_at(cycle, op.ar_cycle, int'(op.addr), longint'(op.rdata));
    end
  endfunction

  // Reads take effect in AR order, so each must see at least the writes that
  // the read before it saw.
  function void settle();
    while (reads.size() > 0 && reads[0].shown) begin
      tb_bar_op op = reads.pop_front();
      longint low = op.floor > read_floor ? op.floor : read_floor;
      longint best = -1;
      bit older = 1'b0;
      bit newest = 1'b0;
      string seen = "";
      if (!op.check) continue;
      foreach (op.views[i]) begin
        tb_bar_view v = op.views[i];
        longint first = v.first > low ? v.first : low;
        seen = {seen, $sformatf(" 0x%016h (mask 0x%016h) after %0d to %0d writes", v.value,
                                ~v.dont_care, v.first, v.last)};
        if (v.last < low || !v.fits(op.rdata)) continue;
        if (best < 0 || first < best) best = first;
        if (i < op.views.size() - 1) older = 1'b1;
        else newest = 1'b1;
      end
      if (best < 0) begin
        tb_fail($sformatf(
                "BAR read of 0x%06h returned 0x%016h, which no order allowed with the writes before it gives (at least %0d writes, values%s)",
                op.addr, op.rdata, low, seen));
        return;
      end
      read_floor = best;
      if (op.views.size() > 1) free_reads++;
      if (older && !newest) old_reads++;
    end
  endfunction

  // history no read can still need
  function void prune();
    longint low = answered;
    foreach (reads[i]) if (reads[i].floor < low) low = reads[i].floor;
    while (past.size() > 0 && past[0].seq <= low) void'(past.pop_front());
  endfunction

  function tb_bar_op first_unsent(bit write, bit aw);
    foreach (q[i]) begin
      if (q[i].write != write) continue;
      if (!write && !q[i].ar_sent) return q[i];
      if (write && aw && !q[i].aw_sent) return q[i];
      if (write && !aw && !q[i].w_sent) return q[i];
    end
    return null;
  endfunction

  function int outstanding(bit write);
    int n = 0;
    foreach (q[i]) if (q[i].write == write && q[i].started) n++;
    return n;
  endfunction

  function void start(tb_bar_op op);
    if (op.started) return;
    op.started = 1'b1;
    if (stress) begin
      op.id = int'($urandom_range(id_span - 1, 0));
    end else begin
      id = (id + 1) % 256;
      op.id = id;
    end
  endfunction

  // the channel's next access once its gap has passed and the limit allows it
  function tb_bar_op offer(bit write, bit aw);
    tb_bar_op op = first_unsent(write, aw);
    if (op == null) return null;
    if (!op.started && outstanding(write) >= (write ? max_writes : max_reads)) return null;
    if (!write && op.ar_wait > 0) begin
      op.ar_wait--;
      return null;
    end
    if (write && aw && op.aw_wait > 0) begin
      op.aw_wait--;
      return null;
    end
    if (write && !aw && op.w_wait > 0) begin
      op.w_wait--;
      return null;
    end
    start(op);
    return op;
  endfunction

  // cycles left of a span with the ready low
  function int next_span(int span);
    if (span > 0) return span - 1;
    if (int'($urandom_range(99, 0)) < hold_pct) return int'($urandom_range(hold_max, 1));
    return 0;
  endfunction

  function void tick(longint cycle);
    tb_bar_op op;

    // address and data handshakes
    if (aw_op != null && vif.awvalid && vif.awready) begin
      aw_op.aw_sent  = 1'b1;
      aw_op.aw_cycle = cycle;
    end
    if (w_op != null && vif.wvalid && vif.wready) begin
      w_op.w_sent  = 1'b1;
      w_op.w_cycle = cycle;
    end
    if (ar_op != null && vif.arvalid && vif.arready) begin
      ar_op.ar_sent = 1'b1;
      ar_op.ar_cycle = cycle;
      ar_op.floor = answered;
      reads.push_back(ar_op);
    end

    // read data, judged in the cycle it is first offered
    if (vif.rvalid && r_op == null) begin
      foreach (q[i])
      if (!q[i].write && q[i].ar_sent && !q[i].shown && q[i].id == int'(vif.rid)) begin
        r_op = q[i];
        break;
      end
      if (r_op == null) tb_fail($sformatf("BAR R id %0d with no read outstanding", vif.rid));
      else show(r_op, cycle);
    end
    if (r_op != null && vif.rvalid && vif.rready) begin
      if (vif.rresp != 2'd0)
        tb_fail($sformatf("BAR read of 0x%06h answered %0d", r_op.addr, vif.rresp));
      if (!vif.rlast) tb_fail("BAR R of a single-beat read without RLAST");
      r_op.rdata = vif.rdata;
      r_op.resp = int'(vif.rresp);
      r_op.r_cycle = cycle;
      r_op.done = 1'b1;
      drop(r_op);
      r_op = null;
    end

    do begin
      op = null;
      foreach (q[i])
      if (q[i].write && !q[i].told) begin
        op = q[i];
        break;
      end
      if (op != null && op.aw_sent && op.w_sent) tell(op, cycle);
      else op = null;
    end while (op != null);

    if (vif.bvalid && vif.bready) begin
      op = null;
      foreach (q[i])
      if (q[i].write && q[i].aw_sent && q[i].id == int'(vif.bid)) begin
        op = q[i];
        break;
      end
      if (op == null) begin
        tb_fail($sformatf("BAR B id %0d with no write outstanding", vif.bid));
      end else begin
        if (!op.told)
          tb_fail($sformatf("BAR B response to 0x%06h before the data of it or of an earlier write",
                            op.addr));
        if (vif.bresp != 2'd0)
          tb_fail($sformatf("BAR write to 0x%06h answered %0d", op.addr, vif.bresp));
        op.resp = int'(vif.bresp);
        op.b_cycle = cycle;
        op.done = 1'b1;
        if (op.seq > answered) answered = op.seq;
        drop(op);
      end
    end

    settle();
    prune();

    // next offers
    if (stress) begin
      aw_op = offer(1'b1, 1'b1);
      w_op  = offer(1'b1, 1'b0);
      ar_op = offer(1'b0, 1'b0);
    end else begin
      op = q.size() > 0 ? q[0] : null;
      if (op != null) start(op);
      aw_op = op != null && op.write && !op.aw_sent ? op : null;
      w_op  = op != null && op.write && !op.w_sent ? op : null;
      ar_op = op != null && !op.write && !op.ar_sent ? op : null;
    end

    if (outstanding(1'b1) > most_writes) most_writes = outstanding(1'b1);
    if (outstanding(1'b0) > most_reads) most_reads = outstanding(1'b0);
    if (vif.bvalid && !vif.bready) b_held++;
    if (vif.rvalid && !vif.rready) r_held++;

    vif.awvalid <= aw_op != null;
    vif.wvalid  <= w_op != null;
    vif.arvalid <= ar_op != null;
    if (aw_op != null) begin
      vif.awid   <= 8'(aw_op.id);
      vif.awaddr <= ocn_pkg::BAR_ADDR_W'(aw_op.addr);
      vif.awsize <= 3'(aw_op.size);
    end
    if (w_op != null) begin
      vif.wdata <= w_op.data;
      vif.wstrb <= w_op.strb;
    end
    if (ar_op != null) begin
      vif.arid   <= 8'(ar_op.id);
      vif.araddr <= ocn_pkg::BAR_ADDR_W'(ar_op.addr);
      vif.arsize <= 3'(ar_op.size);
    end
    vif.awlen   <= 8'd0;
    vif.arlen   <= 8'd0;
    vif.awburst <= 2'd1;
    vif.arburst <= 2'd1;
    vif.wlast   <= 1'b1;
    if (stress) begin
      b_hold = next_span(b_hold);
      r_hold = next_span(r_hold);
    end
    vif.bready <= b_hold == 0;
    vif.rready <= r_hold == 0;
  endfunction

endclass
