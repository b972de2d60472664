// host software view of one queue pair member
class tb_sq;
  int func;
  int qid;
  longint unsigned base;
  int size;
  int tail;
endclass

class tb_cqe;
  int func;
  int cqid;
  int unsigned dw0;
  int unsigned dw1;
  int sqhd;
  int sqid;
  int cid;
  bit phase;
  status_t status;
  longint cycle;
endclass

class tb_cq;
  int func;
  int qid;
  longint unsigned base;
  int size;
  int head;
  bit phase;
  // CQEs consumed but not yet released by a head doorbell
  int lag;
  int rung;
  // cycles between polls of the CQ memory
  int poll_period;
  longint next_poll;
  tb_cqe seen[$];
  int consumed;
  // a CQ that is never drained keeps its CQEs unread
  bit stopped;
endclass

// host driver: SQE posting, doorbells and CQ consumption
class tb_host_sw;
  tb_axi_mem host;
  tb_bar bar;
  tb_sq sqs[int];
  tb_cq cqs[int];
  // long runs take every CQE from fresh instead of keeping it in its CQ
  bit keep_seen;
  bit collect;
  tb_cqe fresh[$];
  int default_poll;
  longint next_any;
  longint head_writes;

  function new(tb_axi_mem host, tb_bar bar);
    this.host = host;
    this.bar = bar;
    this.keep_seen = 1'b1;
    this.collect = 1'b0;
    this.default_poll = 1;
    this.next_any = 0;
    this.head_writes = 0;
  endfunction

  function int key(int func, int qid);
    return func * 65536 + qid;
  endfunction

  function void reset();
    sqs.delete();
    cqs.delete();
  endfunction

  function tb_sq add_sq(int func, int qid, longint unsigned base, int size);
    tb_sq s = new;
    s.func = func;
    s.qid = qid;
    s.base = base;
    s.size = size;
    s.tail = 0;
    sqs[key(func, qid)] = s;
    return s;
  endfunction

  // the CQ memory is cleared so that no stale phase bit is taken for a CQE
  function tb_cq add_cq(int func, int qid, longint unsigned base, int size);
    tb_cq c = new;
    c.func = func;
    c.qid = qid;
    c.base = base;
    c.size = size;
    c.phase = 1'b1;
    c.head = 0;
    c.lag = 0;
    c.rung = 0;
    c.next_poll = 0;
    c.consumed = 0;
    c.poll_period = default_poll;
    c.stopped = 1'b0;
    next_any = 0;
    host.sw_fill(base, 16 * size, 8'h00);
    cqs[key(func, qid)] = c;
    return c;
  endfunction

  function void remove_sq(int func, int qid);
    sqs.delete(key(func, qid));
  endfunction

  function void remove_cq(int func, int qid);
    cqs.delete(key(func, qid));
  endfunction

  // writes the SQE at the tail, optionally without ringing
  function void post(int func, int qid, logic [511:0] sqe, bit ring = 1'b1);
    tb_sq s = sqs[key(func, qid)];
    for (int i = 0; i < 64; i++)
    host.sw_write(s.base + 64 * longint'(s.tail) + longint'(i), sqe[8*i+:8]);
    s.tail = (s.tail + 1) % s.size;
    if (ring) void'(ring_sq(func, qid));
  endfunction

  function tb_bar_op ring_sq(int func, int qid);
    tb_sq s = sqs[key(func, qid)];
    return bar.write32(func, 32'h1000 + 8 * qid, s.tail);
  endfunction


  function tb_cqe find(int func, int cqid, int sqid, int cid);
    tb_cq c = cqs[key(func, cqid)];
    foreach (c.seen[i]) if (c.seen[i].sqid == sqid && c.seen[i].cid == cid) return c.seen[i];
    return null;
  endfunction

  function bit busy();
    foreach (cqs[k])
    if (cqs[k].rung != (cqs[k].head - cqs[k].lag + cqs[k].size) % cqs[k].size) return 1'b1;
    return 1'b0;
  endfunction

  function void poll(tb_cq c, longint cycle);
    int release_to;
    forever begin
      longint unsigned slot = c.base + 16 * longint'(c.head);
      tb_cqe e;
      logic [31:0] dw3;
      byte unsigned phase_byte = host.peek(slot + 14);
      if (phase_byte[0] != c.phase) break;
      dw3 = host.peek32(slot + 12);
      e = new;
      e.func = c.func;
      e.cqid = c.qid;
      e.dw0 = host.peek32(slot);
      e.dw1 = host.peek32(slot + 4);
      e.sqhd = int'(host.peek32(slot + 8) & 32'hFFFF);
      e.sqid = int'(host.peek32(slot + 8) >> 16);
      e.cid = int'(dw3[15:0]);
      e.phase = dw3[16];
      e.status = dw3[31:17];
      e.cycle = cycle;
      if (keep_seen) c.seen.push_back(e);
      if (collect) fresh.push_back(e);
      c.consumed++;
      c.head = (c.head + 1) % c.size;
      if (c.head == 0) c.phase = !c.phase;
    end
    release_to = (c.head - c.lag + c.size) % c.size;
    // never move the doorbell backwards when the lag is raised
    if (release_to != c.rung && ((release_to - c.rung + c.size) % c.size) <= ((c.head - c.rung + c.size) % c.size)) begin
      void'(bar.write32(c.func, 32'h1000 + 8 * c.qid + 4, release_to));
      c.rung = release_to;
      head_writes++;
    end
  endfunction

  // a CQ whose poll period changes is looked at no later than its old due
  // cycle, and one that starts again after a stop needs next_any cleared
  function void tick(longint cycle);
    longint soonest = cycle + 1_000_000;
    if (cycle < next_any) return;
    foreach (cqs[k]) begin
      tb_cq c = cqs[k];
      if (c.stopped) continue;
      if (cycle >= c.next_poll) begin
        c.next_poll = cycle + longint'(c.poll_period);
        poll(c, cycle);
      end
      if (c.next_poll < soonest) soonest = c.next_poll;
    end
    next_any = soonest;
  endfunction

endclass
