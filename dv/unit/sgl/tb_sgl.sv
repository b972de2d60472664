`timescale 1ns / 100ps

module tb_sgl;

  import ocn_pkg::*;

  localparam int FUNCS = 4;
  localparam longint WATCHDOG = 4_000_000;
  localparam int SLOW_LATENCY = 3000;
  localparam int RESET_BOUND = 64;
  localparam int HIT_BOUND = 40;

  // descriptor types and status codes, as the NVMe base specification gives them
  localparam bit [3:0] T_DATA = 4'h0;
  localparam bit [3:0] T_BUCKET = 4'h1;
  localparam bit [3:0] T_SEGMENT = 4'h2;
  localparam bit [3:0] T_LAST = 4'h3;
  localparam int SC_XFER = 8'h04;
  localparam int SC_SEG = 8'h0D;
  localparam int SC_LEN = 8'h0F;
  localparam int SC_TYPE = 8'h11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic chunk_valid;
  logic chunk_ready;
  chunk_t chunk;
  logic seg_valid;
  logic seg_ready;
  host_seg_t seg;
  logic list_rd_valid;
  logic list_rd_ready;
  host_req_t list_rd;
  logic list_rdata_valid;
  logic list_rdata_ready;
  rd_beat_t list_rdata;
  logic [FUNCS-1:0] func_rst;

  ocn_sgl #(
      .FUNCS(FUNCS)
  ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_sgl_chunk_valid     (chunk_valid),
      .o_sgl_chunk_ready     (chunk_ready),
      .i_sgl_chunk           (chunk),
      .o_sgl_seg_valid       (seg_valid),
      .i_sgl_seg_ready       (seg_ready),
      .o_sgl_seg             (seg),
      .o_sgl_list_rd_valid   (list_rd_valid),
      .i_sgl_list_rd_ready   (list_rd_ready),
      .o_sgl_list_rd         (list_rd),
      .i_sgl_list_rdata_valid(list_rdata_valid),
      .o_sgl_list_rdata_ready(list_rdata_ready),
      .i_sgl_list_rdata      (list_rdata),
      .i_func_rst            (func_rst)
  );

  longint cycle = 0;
  int errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // host memory holding the descriptor lists

  byte unsigned mem[longint unsigned];

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } range_t;

  range_t poison[$];
  range_t slow  [$];

  function automatic byte unsigned mem_rd(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return byte'(addr * 8'h3B + 8'h5A);
  endfunction

  function automatic bit overlaps(range_t ranges[$], longint unsigned addr, longint unsigned len);
    foreach (ranges[i]) begin
      if (addr < ranges[i].hi && addr + len > ranges[i].lo) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit [127:0] desc(bit [3:0] dtype, longint unsigned addr, longint unsigned len,
                                      bit [3:0] sub = 4'h0);
    bit [127:0] d;
    d = '0;
    d[63:0] = addr;
    d[95:64] = len[31:0];
    d[127:124] = dtype;
    d[123:120] = sub;
    return d;
  endfunction

  function automatic void put_desc(longint unsigned addr, bit [127:0] d);
    for (int i = 0; i < 16; i++) mem[addr+i] = d[8*i+:8];
  endfunction

  function automatic bit [127:0] get_desc(longint unsigned addr);
    bit [127:0] d;
    for (int i = 0; i < 16; i++) d[8*i+:8] = mem_rd(addr + i);
    return d;
  endfunction

  // list space, 8-byte aligned, often placed so a list crosses a 512-byte boundary
  longint unsigned list_next = 64'h0000_0002_0000_0000;

  function automatic longint unsigned list_alloc(int bytes);
    longint unsigned addr;
    int pick;
    pick = $urandom_range(0, 9);
    addr = (list_next + 64'd511) & ~64'd511;
    if (pick < 4) begin
      addr = addr + 64'd512 - 64'(8 * $urandom_range(1, 12));
    end else if (pick < 7) begin
      addr = addr + 64'(8 * $urandom_range(0, 60));
    end
    list_next = addr + 64'(bytes) + 64'd1024;
    return addr;
  endfunction

  // SGL construction

  class list_c;
    bit [127:0] d[$];
    longint unsigned addr;
  endclass

  class sgl_c;
    bit [127:0] sgl1;
    longint unsigned total;
    longint unsigned list_addr[$];
    int list_bytes[$];
  endclass

  // lists[k] hold the data descriptors of list k; the pointer to list k + 1 is appended
  function automatic sgl_c build_chain(list_c lists[$], bit last_kind);
    sgl_c s;
    int   n;
    s = new();
    n = lists.size();
    for (int k = 0; k < n; k++) begin
      int bytes;
      bytes = 16 * (lists[k].d.size() + ((k < n - 1) ? 1 : 0));
      lists[k].addr = list_alloc(bytes);
      s.list_addr.push_back(lists[k].addr);
      s.list_bytes.push_back(bytes);
    end
    for (int k = n - 1; k >= 0; k--) begin
      longint unsigned a;
      a = lists[k].addr;
      foreach (lists[k].d[i]) begin
        put_desc(a, lists[k].d[i]);
        a += 16;
      end
      if (k < n - 1) begin
        put_desc(
            a, desc(
            (k + 1 == n - 1 && last_kind) ? T_LAST : T_SEGMENT, lists[k+1].addr, s.list_bytes[k+1]
            ));
      end
    end
    s.sgl1  = desc((n == 1 && last_kind) ? T_LAST : T_SEGMENT, lists[0].addr, s.list_bytes[0]);
    s.total = 0;
    foreach (lists[k]) begin
      foreach (lists[k].d[i]) begin
        if (lists[k].d[i][127:124] <= T_BUCKET) s.total += lists[k].d[i][95:64];
      end
    end
    return s;
  endfunction

  function automatic sgl_c build_single(bit [127:0] d);
    sgl_c s;
    s = new();
    s.sgl1 = d;
    s.total = d[95:64];
    return s;
  endfunction

  function automatic longint unsigned rand_data_addr();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick == 0) return 64'h0000_0000_FFFF_F000 + 64'($urandom_range(0, 4095));
    if (pick == 1) return {32'hFFFF_FFFE, $urandom()};
    return {16'h0000, 16'($urandom()), $urandom()};
  endfunction

  function automatic longint unsigned rand_len(int frag);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 2) return 0;
    if (pick < 2 + frag) return $urandom_range(1, 96);
    if (pick < 60) return $urandom_range(1, 4096);
    if (pick < 90) return $urandom_range(4097, 20000);
    return $urandom_range(20001, 70000);
  endfunction

  // random items split into random lists
  function automatic sgl_c rand_sgl(dir_e dir, int items, int frag);
    list_c lists[$];
    list_c l;
    int left;
    left = items;
    while (left > 0) begin
      int n;
      n = $urandom_range(1, (left < 24) ? left : 24);
      l = new();
      for (int i = 0; i < n; i++) begin
        bit bucket;
        bucket = dir == DIR_B2H && $urandom_range(0, 6) == 0;
        l.d.push_back(
            desc(
            bucket ? T_BUCKET : T_DATA, bucket ? 64'($urandom()) : rand_data_addr(), rand_len(frag)
            ));
      end
      lists.push_back(l);
      left -= n;
    end
    if (items == 1 && $urandom_range(0, 1) == 0) return build_single(lists[0].d[0]);
    return build_chain(lists, 1'($urandom_range(0, 1)));
  endfunction

  // reference walk: the segments of a chunk, from the descriptors as the specification reads them

  typedef struct {
    longint unsigned addr;
    longint unsigned len;
    bit bucket;
  } seg_t;

  class ref_c;
    seg_t segs[$];
    bit err;
    int sc;
    longint unsigned err_at;
    bit cut;
    longint unsigned cut_at;
  endclass

  function automatic ref_c ref_walk(bit [127:0] sgl1, dir_e dir, longint unsigned off,
                                    longint unsigned len);
    ref_c r;
    longint unsigned pos;
    longint unsigned cend;
    int loops;
    bit in_list;
    bit list_last;
    bit is_last;
    longint unsigned laddr;
    longint unsigned left;
    bit [127:0] d;
    r = new();
    pos = 0;
    cend = off + len;
    loops = 0;
    in_list = 0;
    list_last = 0;
    is_last = 1;
    left = 0;
    d = sgl1;
    forever begin
      bit [3:0] dtype;
      bit [3:0] sub;
      longint unsigned dl;
      longint unsigned da;
      dtype = d[127:124];
      sub = d[123:120];
      dl = d[95:64];
      da = d[63:0];
      if (sub != 0 || dtype > T_LAST || (dtype == T_BUCKET && dir == DIR_H2B)) begin
        r.err = 1;
        r.sc = SC_TYPE;
        r.err_at = pos;
        return r;
      end
      if (dtype <= T_BUCKET) begin
        longint unsigned lo;
        longint unsigned hi;
        if (dtype == T_DATA && dl != 0) loops = 0;
        lo = (pos > off) ? pos : off;
        hi = (pos + dl < cend) ? pos + dl : cend;
        if (hi > lo) begin
          r.segs.push_back('{addr: (dtype == T_BUCKET) ? 64'd0 : da + (lo - pos), len: hi - lo,
                           bucket: dtype == T_BUCKET});
        end
        pos += dl;
        if (pos >= cend) return r;
      end else begin
        if ((in_list && list_last) || !is_last || dl == 0 || dl % 16 != 0 || da % 8 != 0 ||
            loops == 15) begin
          r.err = 1;
          r.sc = SC_SEG;
          r.err_at = pos;
          return r;
        end
        loops++;
        in_list = 1;
        list_last = dtype == T_LAST;
        laddr = da;
        left = dl / 16;
      end
      if (in_list && left > 0) begin
        if (overlaps(poison, laddr, 16)) begin
          r.err = 1;
          r.sc = SC_XFER;
          r.err_at = pos;
          return r;
        end
        d = get_desc(laddr);
        is_last = left == 1;
        laddr += 16;
        left--;
      end else begin
        r.err = 1;
        r.sc = SC_LEN;
        r.err_at = pos;
        return r;
      end
    end
  endfunction

  // a chunk holds at most 16 host bursts: pieces are shortened so the count
  // stops at 9, and from there the chunk ends at the next 8-byte boundary
  function automatic void ref_cut(ref_c r, longint unsigned off, longint unsigned len);
    seg_t kept[$];
    longint unsigned pos;
    int bursts;
    pos = off;
    bursts = 0;
    foreach (r.segs[i]) begin
      seg_t rest;
      rest = r.segs[i];
      while (rest.len > 0) begin
        longint unsigned lo;
        longint unsigned take;
        lo = rest.bucket ? 0 : rest.addr % 512;
        take = (bursts < 9) ? longint'(9 - bursts) * 512 - lo : 8 - pos % 8;
        if (take > rest.len) take = rest.len;
        kept.push_back('{addr: rest.addr, len: take, bucket: rest.bucket});
        bursts += int'((lo + take + 511) / 512);
        pos += take;
        if (!rest.bucket) rest.addr += take;
        rest.len -= take;
        if (bursts > 16) fail($sformatf("reference cut passed 16 bursts at %0d", pos));
        if (bursts >= 9 && pos % 8 == 0 && pos != off + len) begin
          r.segs = kept;
          r.err = 0;
          r.cut = 1;
          r.cut_at = pos;
          return;
        end
      end
    end
    r.segs = kept;
  endfunction

  // commands and their transfers, cut into chunks as the data mover does

  class xfer_c;
    int tag;
    int func;
    dir_e dir;
    sgl_c sgl;
    longint unsigned host_len;
    longint unsigned xoff[$];
    longint unsigned xlen[$];
    int part;
    longint unsigned sent;
    int max_chunk;
    bit busy;
    bit done;
    bit failed;
    bit reset_ok;
    int chunks;
    int err_sc;
    longint done_cycle;
    longint first_seg_cycle;
  endclass

  class exp_c;
    bit valid;
    xfer_c x;
    longint unsigned off;
    longint unsigned len;
    longint unsigned covered;
    ref_c r;
    int next;
    bit reset_ok;
    longint sent_cycle;
    bit first;
  endclass

  xfer_c pool[$];
  exp_c exps[32];
  int id_used[2];
  bit [15:0] id_busy[2];
  int seg_rate = 80;
  int rd_rate = 80;
  int rdata_rate = 80;
  int chunk_rate = 80;
  int lat_min = 4;
  int lat_max = 40;
  int cur_chunk[2] = '{-1, -1};

  // statistics
  int n_chunks = 0;
  int n_segs = 0;
  int n_bucket_segs = 0;
  int n_err_chunks = 0;
  int n_cut_chunks = 0;
  int sc_seen[int];
  longint last_err_cycle = 0;

  function automatic xfer_c new_cmd(int tag, int func, dir_e dir, sgl_c s,
                                    longint unsigned host_len, int parts = 1, int max_chunk = 4096);
    xfer_c x;
    longint unsigned at;
    x = new();
    x.tag = tag;
    x.func = func;
    x.dir = dir;
    x.sgl = s;
    x.host_len = host_len;
    x.max_chunk = max_chunk;
    at = 0;
    for (int p = 0; p < parts; p++) begin
      longint unsigned n;
      n = (p == parts - 1) ? host_len - at :
          64'($urandom_range(1, int'(host_len - at) - (parts - p - 1)));
      x.xoff.push_back(at);
      x.xlen.push_back(n);
      at += n;
    end
    x.part = 0;
    x.sent = 0;
    return x;
  endfunction

  function automatic bit tag_in_use(int tag);
    foreach (pool[i]) if (pool[i].tag == tag && !pool[i].done) return 1'b1;
    return 1'b0;
  endfunction

  // chunk driver
  bit inject_hold = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!inject_hold) chunk_valid <= 1'b0;
      id_busy[0] = 16'h0;
      id_busy[1] = 16'h0;
      cur_chunk  = '{-1, -1};
    end else begin
      bit free_now;
      free_now = !chunk_valid || chunk_ready;
      if (chunk_valid && chunk_ready) begin
        exps[chunk.id].sent_cycle = cycle;
        chunk_valid <= 1'b0;
      end
      if (free_now && $urandom_range(0, 99) < chunk_rate) begin
        int cand[$];
        cand.delete();
        foreach (pool[i]) begin
          if (!pool[i].busy && !pool[i].done && id_busy[pool[i].dir] != 16'hFFFF) cand.push_back(i);
        end
        if (cand.size() != 0) begin
          xfer_c x;
          exp_c e;
          int idl;
          longint unsigned remain;
          longint unsigned clen;
          chunk_t c;
          x = pool[cand[$urandom_range(0, cand.size()-1)]];
          do idl = $urandom_range(0, 15); while (id_busy[x.dir][idl]);
          id_busy[x.dir][idl] = 1'b1;
          remain = x.xlen[x.part] - x.sent;
          clen = (x.max_chunk == 0) ? 64'($urandom_range(1, 4096)) : 64'(x.max_chunk);
          if (clen > remain) clen = remain;
          c = '0;
          c.id = {x.dir == DIR_B2H, 4'(idl)};
          c.tag = tag_t'(x.tag);
          c.func = func_t'(x.func);
          c.dir = x.dir;
          c.offset = xlen_t'(x.xoff[x.part] + x.sent);
          c.length = clen_t'(clen);
          c.host_len = xlen_t'(x.host_len);
          c.psdt = 2'b01;
          c.dptr = x.sgl.sgl1;
          c.mps = 4'd0;
          c.first = x.sent == 0;
          c.last = x.sent + clen == x.xlen[x.part];
          e = new();
          e.valid = 1;
          e.x = x;
          e.off = c.offset;
          e.len = clen;
          e.covered = 0;
          e.r = ref_walk(x.sgl.sgl1, x.dir, c.offset, clen);
          ref_cut(e.r, c.offset, clen);
          e.next = 0;
          e.reset_ok = x.reset_ok || func_rst[x.func];
          e.sent_cycle = cycle;
          e.first = c.first;
          exps[c.id] = e;
          x.busy = 1;
          x.sent += clen;
          x.chunks++;
          chunk <= c;
          chunk_valid <= 1'b1;
          n_chunks++;
        end
      end
    end
  end

  // finish of a chunk as the data mover sees it
  function automatic void chunk_end(int id, bit err, int sc);
    exp_c  e;
    xfer_c x;
    e = exps[id];
    x = e.x;
    e.valid = 0;
    id_busy[id/16][id%16] = 1'b0;
    x.busy = 0;
    if (e.r.cut) n_cut_chunks++;
    if (err) begin
      n_err_chunks++;
      x.failed = 1;
      x.done = 1;
      x.err_sc = sc;
      x.done_cycle = cycle;
      last_err_cycle = cycle;
      if (sc_seen.exists(sc)) sc_seen[sc]++;
      else sc_seen[sc] = 1;
    end else if (e.r.cut) begin
      x.sent = e.r.cut_at - x.xoff[x.part];
    end else if (x.sent == x.xlen[x.part]) begin
      x.part++;
      x.sent = 0;
      if (x.part == x.xlen.size()) begin
        x.done = 1;
        x.done_cycle = cycle;
      end
    end
  endfunction

  // segment checker
  always @(posedge clk) begin
    if (!rst_n) begin
      seg_ready <= 1'b0;
    end else begin
      seg_ready <= $urandom_range(0, 99) < seg_rate;
      if (seg_valid && seg_ready) begin
        exp_c e;
        int   id;
        int   d;
        id = seg.id;
        d  = id / 16;
        e  = exps[id];
        n_segs++;
        if (e == null || !e.valid) begin
          fail($sformatf("segment for chunk id %0d not in flight", id));
        end else begin
          if (e.covered == 0 && e.x.first_seg_cycle == 0) e.x.first_seg_cycle = cycle;
          if (cur_chunk[d] != -1 && cur_chunk[d] != id) begin
            fail($sformatf("chunk %0d interleaved with chunk %0d", id, cur_chunk[d]));
          end
          cur_chunk[d] = seg.last ? -1 : id;
          if (seg.err) begin
            longint unsigned rest;
            bit ok;
            rest = e.off + e.len - (e.off + e.covered);
            ok = e.r.err && e.next == e.r.segs.size() &&
                e.off + e.covered == ((e.r.err_at > e.off) ? e.r.err_at : e.off) &&
                seg.status.sc == 8'(e.r.sc);
            if (e.reset_ok && seg.status.sc == SC_XFER) ok = 1;
            if (!ok) begin
              fail($sformatf(
                   "tag %0d chunk %0d: error %02h after %0d bytes, expected %s %02h at %0d",
                   e.x.tag,
                   id,
                   seg.status.sc,
                   e.covered,
                   e.r.err ? "error" : "no error",
                   e.r.sc,
                   e.r.err_at
                   ));
            end
            if (seg.length != clen_t'(rest) || !seg.last) begin
              fail($sformatf(
                   "tag %0d chunk %0d: error segment of %0d bytes for %0d left",
                   e.x.tag,
                   id,
                   seg.length,
                   rest
                   ));
            end
            if (seg.status.sct != SCT_GENERIC || !seg.status.dnr) begin
              fail($sformatf(
                   "chunk %0d: error status type %0d dnr %0d", id, seg.status.sct, seg.status.dnr));
            end
            chunk_end(id, 1, seg.status.sc);
          end else if (e.next >= e.r.segs.size()) begin
            fail($sformatf(
                 "tag %0d chunk %0d: segment beyond the %0d expected", e.x.tag, id, e.r.segs.size()
                 ));
          end else begin
            seg_t s;
            s = e.r.segs[e.next];
            if (seg.length != clen_t'(s.len) || seg.bucket != s.bucket ||
                (!s.bucket && seg.addr != s.addr)) begin
              fail($sformatf(
                   "tag %0d chunk %0d seg %0d: got %h+%0d b%0d, expected %h+%0d b%0d",
                   e.x.tag,
                   id,
                   e.next,
                   seg.addr,
                   seg.length,
                   seg.bucket,
                   s.addr,
                   s.len,
                   s.bucket
                   ));
            end
            if (seg.bucket) n_bucket_segs++;
            e.next++;
            e.covered += seg.length;
            if (seg.last != (e.next == e.r.segs.size() && !e.r.err)) begin
              if (!(e.reset_ok && !seg.last)) begin
                fail($sformatf(
                     "tag %0d chunk %0d: last flag %0d at segment %0d of %0d",
                     e.x.tag,
                     id,
                     seg.last,
                     e.next,
                     e.r.segs.size()
                     ));
              end
            end
            if (seg.last) chunk_end(id, 0, 0);
          end
        end
      end
    end
  end

  // host port model for list reads: issue order delivery, whole beats of the aligned range

  typedef struct {
    longint unsigned addr;
    int len;
    int func;
    longint ready_at;
    bit err;
    int beats;
  } rd_t;

  rd_t rdq[$];
  int beat_index = 0;
  int out_cnt[FUNCS];
  int max_out[FUNCS];
  longint rd_log_addr[$];
  int rd_log_len[$];
  int rd_log_func[$];
  longint rd_log_cycle[$];

  function automatic rd_beat_t make_beat(rd_t r, int b);
    rd_beat_t beat;
    longint unsigned base;
    base = (r.addr & ~64'd31) + 64'(32 * b);
    for (int i = 0; i < 32; i++) beat.data[8*i+:8] = mem_rd(base + i);
    beat.err  = r.err;
    beat.last = b == r.beats - 1;
    return beat;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      list_rd_ready <= 1'b0;
      list_rdata_valid <= 1'b0;
      rdq.delete();
      beat_index = 0;
      foreach (out_cnt[f]) out_cnt[f] = 0;
    end else begin
      // read requests
      if (list_rd_valid && list_rd_ready) begin
        rd_t r;
        int  f;
        f = list_rd.func;
        r.addr = list_rd.addr;
        r.len = list_rd.length;
        r.func = f;
        r.err = overlaps(poison, r.addr, r.len);
        r.beats = int'((((r.addr & 64'd31) + r.len + 31) >> 5));
        r.ready_at = cycle + $urandom_range(lat_min, lat_max) +
            (overlaps(slow, r.addr, r.len) ? SLOW_LATENCY : 0);
        if (r.len == 0 || (r.addr & 64'd511) + r.len > 512) begin
          fail($sformatf("list read %h+%0d breaks the 512-byte rule", r.addr, r.len));
        end
        if (f >= FUNCS) begin
          fail($sformatf("list read for function %0d", f));
        end else begin
          out_cnt[f]++;
          if (out_cnt[f] > max_out[f]) max_out[f] = out_cnt[f];
          if (out_cnt[f] > 4) fail($sformatf("function %0d has %0d list reads out", f, out_cnt[f]));
        end
        rdq.push_back(r);
        rd_log_addr.push_back(r.addr);
        rd_log_len.push_back(r.len);
        rd_log_func.push_back(f);
        rd_log_cycle.push_back(cycle);
      end
      list_rd_ready <= $urandom_range(0, 99) < rd_rate;

      // read data
      if (list_rdata_valid && list_rdata_ready) begin
        if (beat_index == rdq[0].beats - 1) begin
          if (rdq[0].func < FUNCS) out_cnt[rdq[0].func]--;
          void'(rdq.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
        list_rdata_valid <= 1'b0;
      end
      if (!(list_rdata_valid && !list_rdata_ready)) begin
        if (rdq.size() != 0 && rdq[0].ready_at <= cycle && $urandom_range(0, 99) < rdata_rate) begin
          list_rdata <= make_beat(rdq[0], beat_index);
          list_rdata_valid <= 1'b1;
        end else begin
          list_rdata_valid <= 1'b0;
        end
      end
    end
  end

  // test steps

  function automatic int pool_busy();
    int n;
    n = 0;
    foreach (pool[i]) if (!pool[i].done) n++;
    return n;
  endfunction

  task automatic wait_done(string name, longint limit = 400_000);
    longint start;
    start = cycle;
    while (pool_busy() != 0 || rdq.size() != 0 || chunk_valid || seg_valid) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: %0d transfers still open", name, pool_busy()));
        foreach (pool[i]) begin
          if (!pool[i].done) begin
            $display("  open tag %0d func %0d part %0d sent %0d busy %0d", pool[i].tag,
                     pool[i].func, pool[i].part, pool[i].sent, pool[i].busy);
          end
        end
        return;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  function automatic void expect_ok(xfer_c x, string name);
    if (x.failed) fail($sformatf("%s: tag %0d failed with %02h", name, x.tag, x.err_sc));
  endfunction

  function automatic void expect_err(xfer_c x, int sc, string name);
    if (!x.failed || x.err_sc != sc) begin
      fail($sformatf(
           "%s: tag %0d ended %s %02h, expected %02h",
           name,
           x.tag,
           x.failed ? "with" : "without error",
           x.err_sc,
           sc
           ));
    end
  endfunction

  function automatic void start(xfer_c x);
    pool.push_back(x);
  endfunction

  function automatic void clear_pool();
    pool.delete();
  endfunction

  task automatic t_single();
    xfer_c x [$];
    sgl_c  s;
    clear_pool();
    s = build_single(desc(T_DATA, 64'h0000_1234_5678_9ABD, 10007));
    x.push_back(new_cmd(1, 0, DIR_H2B, s, 10007, 1, 0));
    s = build_single(desc(T_DATA, 64'h0000_0000_FFFF_F801, 9000));
    x.push_back(new_cmd(2, 1, DIR_B2H, s, 9000));
    s = build_single(desc(T_DATA, 64'h0000_0000_0000_0003, 1));
    x.push_back(new_cmd(3, 2, DIR_B2H, s, 1));
    s = build_single(desc(T_DATA, 64'hFFFF_FFFF_FFFF_0000, 65536));
    x.push_back(new_cmd(4, 3, DIR_H2B, s, 60000, 3));
    s = build_single(desc(T_BUCKET, 64'h0, 5000));
    x.push_back(new_cmd(5, 0, DIR_B2H, s, 5000));
    foreach (x[i]) start(x[i]);
    wait_done("single");
    foreach (x[i]) expect_ok(x[i], "single");
  endtask

  task automatic t_multi();
    xfer_c x [$];
    list_c l [$];
    list_c a;
    sgl_c  s;
    clear_pool();

    // one segment list of odd blocks
    a = new();
    a.d = '{
        desc(T_DATA, 64'h10_0001, 3),
        desc(T_DATA, 64'h20_0FFF, 4099),
        desc(T_DATA, 64'h31_0007, 1),
        desc(T_DATA, 64'h40_01FF, 513),
        desc(T_DATA, 64'h50_0000, 0),
        desc(T_DATA, 64'h61_2345, 7777)
    };
    l = '{a};
    s = build_chain(l, 0);
    x.push_back(new_cmd(10, 0, DIR_H2B, s, s.total, 1, 0));

    // the same as a last segment, read back to buffer
    a = new();
    a.d = '{
        desc(T_DATA, 64'h70_0005, 4091),
        desc(T_DATA, 64'h71_0003, 5),
        desc(T_DATA, 64'h72_0001, 8191)
    };
    l = '{a};
    s = build_chain(l, 1);
    x.push_back(new_cmd(11, 1, DIR_B2H, s, s.total));

    // a chain of segments ending in a last segment
    l.delete();
    for (int k = 0; k < 5; k++) begin
      a = new();
      for (int i = 0; i <= k; i++)
      a.d.push_back(desc(T_DATA, rand_data_addr(), $urandom_range(1, 3000)));
      l.push_back(a);
    end
    s = build_chain(l, 1);
    x.push_back(new_cmd(12, 2, DIR_H2B, s, s.total - 17, 2, 0));

    // a chain whose last segment list is reached by a segment descriptor
    l.delete();
    for (int k = 0; k < 3; k++) begin
      a = new();
      for (int i = 0; i < 20; i++)
      a.d.push_back(desc(T_DATA, rand_data_addr(), $urandom_range(100, 900)));
      l.push_back(a);
    end
    s = build_chain(l, 0);
    x.push_back(new_cmd(13, 3, DIR_B2H, s, s.total));
    foreach (x[i]) start(x[i]);
    wait_done("multi");
    foreach (x[i]) expect_ok(x[i], "multi");
  endtask

  task automatic t_bucket();
    xfer_c x [$];
    list_c l [$];
    list_c a;
    sgl_c  s;
    clear_pool();
    a = new();
    a.d = '{
        desc(T_DATA, 64'h80_0011, 700),
        desc(T_BUCKET, 64'h0, 300),
        desc(T_DATA, 64'h81_0000, 5000),
        desc(T_BUCKET, 64'h0, 9000),
        desc(T_DATA, 64'h82_0003, 33)
    };
    l = '{a};
    s = build_chain(l, 1);
    x.push_back(new_cmd(20, 0, DIR_B2H, s, s.total, 1, 0));
    s = build_chain(l, 0);
    x.push_back(new_cmd(21, 1, DIR_H2B, s, s.total));
    foreach (x[i]) start(x[i]);
    wait_done("bucket");
    expect_ok(x[0], "bucket b2h");
    expect_err(x[1], SC_TYPE, "bucket h2b");
  endtask

  task automatic t_type();
    xfer_c x [$];
    list_c l [$];
    list_c a;
    sgl_c  s;
    clear_pool();
    x.push_back(new_cmd(30, 0, DIR_B2H, build_single(desc(T_DATA, 64'h100, 4000, 4'h1)), 4000));
    x.push_back(new_cmd(31, 1, DIR_H2B, build_single(desc(4'h4, 64'h100, 4000)), 4000));
    x.push_back(new_cmd(32, 2, DIR_B2H, build_single(desc(4'hF, 64'h100, 4000)), 4000));
    a = new();
    a.d = '{
        desc(T_DATA, 64'h90_0000, 6000),
        desc(4'h5, 64'h91_0000, 100),
        desc(T_DATA, 64'h92_0000, 10)
    };
    l = '{a};
    s = build_chain(l, 1);
    x.push_back(new_cmd(33, 3, DIR_H2B, s, 6110));
    a   = new();
    a.d = '{desc(T_DATA, 64'h93_0000, 100), desc(T_DATA, 64'h94_0000, 100, 4'h2)};
    l   = '{a};
    s   = build_chain(l, 0);
    x.push_back(new_cmd(34, 0, DIR_B2H, s, 200));
    foreach (x[i]) start(x[i]);
    wait_done("type");
    foreach (x[i]) expect_err(x[i], SC_TYPE, "type");
  endtask

  task automatic t_segerr();
    xfer_c x[$];
    list_c l[$];
    list_c a;
    list_c b;
    sgl_c s;
    longint unsigned spare;
    clear_pool();
    spare = list_alloc(64);
    put_desc(spare, desc(T_DATA, 64'hA0_0000, 5000));

    // segment descriptor not last in its list
    a = new();
    a.d = '{
        desc(T_DATA, 64'hA1_0000, 2000),
        desc(T_SEGMENT, spare, 16),
        desc(T_DATA, 64'hA2_0000, 2000)
    };
    l = '{a};
    x.push_back(new_cmd(40, 0, DIR_H2B, build_chain(l, 0), 4000));

    // segment descriptor inside a last segment
    a   = new();
    a.d = '{desc(T_DATA, 64'hA3_0000, 100), desc(T_SEGMENT, spare, 16)};
    l   = '{a};
    x.push_back(new_cmd(41, 1, DIR_H2B, build_chain(l, 1), 5100));

    // segment length not a multiple of 16, zero, and a misaligned segment
    x.push_back(new_cmd(42, 2, DIR_B2H, build_single(desc(T_SEGMENT, spare, 24)), 5000));
    x.push_back(new_cmd(43, 3, DIR_B2H, build_single(desc(T_LAST, spare, 0)), 5000));
    x.push_back(new_cmd(44, 0, DIR_B2H, build_single(desc(T_SEGMENT, spare + 4, 16)), 5000));

    // a bad pointer at the end of a second list, after data
    a   = new();
    b   = new();
    a.d = '{desc(T_DATA, 64'hA4_0000, 3000)};
    b.d = '{desc(T_DATA, 64'hA5_0000, 3000)};
    l   = '{a, b};
    s   = build_chain(l, 0);
    put_desc(s.list_addr[1] + 16, desc(T_LAST, spare + 2, 16));
    s.list_bytes[1] = 32;
    put_desc(s.list_addr[0] + 16, desc(T_SEGMENT, s.list_addr[1], 32));
    x.push_back(new_cmd(45, 1, DIR_H2B, s, 7000));
    foreach (x[i]) start(x[i]);
    wait_done("segerr");
    foreach (x[i]) expect_err(x[i], SC_SEG, "segerr");
  endtask

  task automatic t_short();
    xfer_c x [$];
    list_c l [$];
    list_c a;
    sgl_c  s;
    clear_pool();
    a   = new();
    a.d = '{desc(T_DATA, 64'hB0_0001, 5000), desc(T_DATA, 64'hB1_0001, 5000)};
    l   = '{a};
    s   = build_chain(l, 1);
    x.push_back(new_cmd(50, 0, DIR_H2B, s, 12000, 1, 0));
    x.push_back(new_cmd(51, 1, DIR_B2H, build_single(desc(T_DATA, 64'hB2_0000, 100)), 101));
    s = build_chain(l, 0);
    x.push_back(new_cmd(52, 2, DIR_B2H, s, 10001, 2));
    foreach (x[i]) start(x[i]);
    wait_done("short");
    foreach (x[i]) expect_err(x[i], SC_LEN, "short");
  endtask

  task automatic t_loop();
    xfer_c x[$];
    longint unsigned loop_addr;
    list_c l[$];
    list_c a;
    sgl_c s;
    clear_pool();

    // a list whose only descriptor points back to itself
    loop_addr = list_alloc(16);
    put_desc(loop_addr, desc(T_SEGMENT, loop_addr, 16));
    x.push_back(new_cmd(60, 0, DIR_H2B, build_single(desc(T_SEGMENT, loop_addr, 16)), 4096));

    // fifteen segment descriptors without data still pass, sixteen fail
    for (int n = 15; n <= 16; n++) begin
      l.delete();
      for (int k = 0; k < n - 1; k++) begin
        a = new();
        l.push_back(a);
      end
      a   = new();
      a.d = '{desc(T_DATA, 64'hC0_0000, 3000)};
      l.push_back(a);
      s = build_chain(l, 0);
      x.push_back(new_cmd(61 + n - 15, 1 + n - 15, DIR_B2H, s, 3000));
    end

    // a loop after some data, found in a later chunk
    loop_addr = list_alloc(32);
    put_desc(loop_addr, desc(T_DATA, 64'hC1_0000, 5000));
    put_desc(loop_addr + 16, desc(T_SEGMENT, loop_addr + 16, 16));
    x.push_back(new_cmd(63, 3, DIR_H2B, build_single(desc(T_SEGMENT, loop_addr, 32)), 9000));

    // a zero-length data block and a bit bucket do not count as data
    loop_addr = list_alloc(48);
    put_desc(loop_addr, desc(T_DATA, 64'hC2_0000, 0));
    put_desc(loop_addr + 16, desc(T_BUCKET, 64'h0, 16));
    put_desc(loop_addr + 32, desc(T_SEGMENT, loop_addr, 48));
    x.push_back(new_cmd(64, 0, DIR_B2H, build_single(desc(T_SEGMENT, loop_addr, 48)), 512));
    foreach (x[i]) start(x[i]);
    wait_done("loop");
    expect_err(x[0], SC_SEG, "loop");
    expect_ok(x[1], "loop 15");
    expect_err(x[2], SC_SEG, "loop 16");
    expect_err(x[3], SC_SEG, "loop late");
    expect_err(x[4], SC_SEG, "loop of bit buckets");
  endtask

  task automatic t_rderr();
    xfer_c x [$];
    list_c l [$];
    list_c a;
    list_c b;
    sgl_c  s;
    clear_pool();
    a   = new();
    a.d = '{desc(T_DATA, 64'hD0_0000, 4000)};
    l   = '{a};
    s   = build_chain(l, 1);
    poison.push_back('{lo: s.list_addr[0], hi: s.list_addr[0] + 16});
    x.push_back(new_cmd(70, 0, DIR_H2B, s, 4000));
    a = new();
    b = new();
    for (int i = 0; i < 20; i++) a.d.push_back(desc(T_DATA, rand_data_addr(), 300));
    for (int i = 0; i < 3; i++) b.d.push_back(desc(T_DATA, rand_data_addr(), 700));
    l = '{a, b};
    s = build_chain(l, 1);
    poison.push_back('{lo: s.list_addr[1], hi: s.list_addr[1] + 48});
    x.push_back(new_cmd(71, 1, DIR_B2H, s, s.total));
    foreach (x[i]) start(x[i]);
    wait_done("rderr");
    foreach (x[i]) expect_err(x[i], SC_XFER, "rderr");
    poison.delete();
  endtask

  // a chunk parked on a slow list read holds back no chunk of another transfer
  task automatic t_slow();
    xfer_c slow_x;
    xfer_c x[$];
    list_c l[$];
    list_c a;
    sgl_c s;
    clear_pool();
    a   = new();
    a.d = '{desc(T_DATA, 64'hE0_0000, 8000)};
    l   = '{a};
    s   = build_chain(l, 1);
    slow.push_back('{lo: s.list_addr[0], hi: s.list_addr[0] + 16});
    slow_x = new_cmd(80, 0, DIR_H2B, s, 8000);
    start(slow_x);
    repeat (60) @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      x.push_back(new_cmd(
                  81 + i,
                  1 + i % 3,
                  (i % 2) ? DIR_B2H : DIR_H2B,
                  build_single(
                      desc(T_DATA, rand_data_addr(), 20000)
                  ),
                  20000
                  ));
      start(x[i]);
    end
    wait_done("slow", 100_000);
    expect_ok(slow_x, "slow");
    foreach (x[i]) begin
      expect_ok(x[i], "slow others");
      if (x[i].done_cycle >= slow_x.first_seg_cycle) begin
        fail($sformatf(
             "slow: tag %0d finished at %0d, after the slow chunk at %0d",
             x[i].tag,
             x[i].done_cycle,
             slow_x.first_seg_cycle
             ));
      end
    end
    slow.delete();
  endtask

  // sequential chunks resume at the cursor: every descriptor is read once and a hit is quick
  task automatic t_cache();
    xfer_c x;
    list_c l[$];
    list_c a;
    list_c b;
    sgl_c s;
    int first_log;
    longint unsigned bytes;
    longint unsigned lo;
    longint unsigned hi;
    int save_seg;
    clear_pool();
    save_seg = seg_rate;
    seg_rate = 100;
    a = new();
    b = new();
    for (int i = 0; i < 37; i++)
      a.d.push_back(desc(T_DATA, 64'h1_0000_0000 + 64'(i) * 64'h1_0000, 4096));
    for (int i = 0; i < 5; i++)
      b.d.push_back(desc(T_DATA, 64'h2_0000_0000 + 64'(i) * 64'h1_0000, 2048));
    l = '{a, b};
    s = build_chain(l, 1);
    x = new_cmd(90, 2, DIR_B2H, s, s.total);
    first_log = rd_log_addr.size();
    start(x);
    wait_done("cache");
    expect_ok(x, "cache");
    bytes = 0;
    for (int i = first_log; i < rd_log_addr.size(); i++) begin
      bytes += rd_log_len[i];
      lo = rd_log_addr[i];
      hi = lo + rd_log_len[i];
      for (int j = first_log; j < i; j++) begin
        if (lo < rd_log_addr[j] + rd_log_len[j] && hi > rd_log_addr[j]) begin
          fail($sformatf("cache: list bytes at %h read twice", lo));
        end
      end
    end
    if (bytes != 64'(s.list_bytes[0] + s.list_bytes[1])) begin
      fail($sformatf("cache: %0d list bytes read for %0d", bytes, s.list_bytes[0] + s.list_bytes[1]
           ));
    end
    seg_rate = save_seg;
  endtask

  // chunk to last segment time on a hit, measured with no back-pressure
  int hit_fast = 0;
  int hit_total = 0;
  int hit_best = 1_000_000;
  always @(posedge clk) begin
    if (rst_n && seg_valid && seg_ready && seg.last && !seg.err && seg_rate == 100) begin
      exp_c e;
      e = exps[seg.id];
      if (e != null && !e.first && e.x.tag == 90) begin
        hit_total++;
        if (cycle - e.sent_cycle <= HIT_BOUND) hit_fast++;
        if (cycle - e.sent_cycle < hit_best) hit_best = int'(cycle - e.sent_cycle);
      end
    end
  end

  // walks of a function entering reset end at once, with others unaffected
  task automatic t_reset();
    xfer_c victim;
    xfer_c again;
    xfer_c x[$];
    list_c l[$];
    list_c a;
    sgl_c s;
    longint t0;
    clear_pool();
    a = new();
    for (int i = 0; i < 4; i++) a.d.push_back(desc(T_DATA, rand_data_addr(), 3000));
    l = '{a};
    s = build_chain(l, 1);
    slow.push_back('{lo: s.list_addr[0], hi: s.list_addr[0] + 64});
    victim = new_cmd(100, 3, DIR_H2B, s, s.total);
    victim.reset_ok = 1;
    start(victim);
    for (int i = 0; i < 4; i++) begin
      x.push_back(new_cmd(101 + i, i % 3, DIR_B2H, rand_sgl(DIR_B2H, 8, 0), 0));
      x[i].host_len = x[i].sgl.total;
      x[i].xlen[0]  = x[i].sgl.total;
      if (x[i].host_len == 0) begin
        x[i].sgl = build_single(desc(T_DATA, 64'h5000, 5000));
        x[i].host_len = 5000;
        x[i].xlen[0] = 5000;
      end
      start(x[i]);
    end
    while (out_cnt[3] == 0) @(posedge clk);
    repeat (30) @(posedge clk);
    func_rst[3] <= 1'b1;
    t0 = cycle;
    while (!victim.done) @(posedge clk);
    $display("reset: walk ended %0d cycles after the reset", victim.done_cycle - t0);
    if (victim.done_cycle - t0 > RESET_BOUND) begin
      fail($sformatf("reset: walk ended %0d cycles after the reset", victim.done_cycle - t0));
    end
    if (rdq.size() == 0) fail("reset: walk waited for its list read");
    expect_err(victim, SC_XFER, "reset");
    repeat (50) @(posedge clk);
    func_rst[3] <= 1'b0;
    wait_done("reset");
    foreach (x[i]) expect_ok(x[i], "reset others");
    slow.delete();

    // the tag and the function work again after the reset
    again = new_cmd(100, 3, DIR_H2B, rand_sgl(DIR_H2B, 6, 0), 0);
    again.host_len = again.sgl.total;
    again.xlen[0] = again.sgl.total;
    if (again.host_len == 0) begin
      again.sgl = build_single(desc(T_DATA, 64'h7000, 3000));
      again.host_len = 3000;
      again.xlen[0] = 3000;
    end
    clear_pool();
    start(again);
    wait_done("reset again");
    expect_ok(again, "reset again");
  endtask

  // many slow walks of one function never have more than four list reads out
  task automatic t_limit();
    xfer_c x [$];
    list_c l [$];
    list_c a;
    sgl_c  s;
    clear_pool();
    max_out[2] = 0;
    lat_min = 300;
    lat_max = 400;
    for (int i = 0; i < 10; i++) begin
      a   = new();
      a.d = '{desc(T_DATA, rand_data_addr(), 1000 + i)};
      l   = '{a};
      s   = build_chain(l, 1);
      x.push_back(new_cmd(110 + i, 2, DIR_B2H, s, s.total));
      start(x[i]);
    end
    wait_done("limit");
    foreach (x[i]) expect_ok(x[i], "limit");
    if (max_out[2] != 4) fail($sformatf("limit: at most %0d list reads were out", max_out[2]));
    lat_min = 4;
    lat_max = 40;
  endtask

  // chunks of many small blocks are cut at 16 host bursts
  task automatic t_frag();
    xfer_c x [$];
    list_c l [$];
    list_c a;
    sgl_c  s;
    clear_pool();
    for (int k = 0; k < 4; k++) begin
      l.delete();
      for (int j = 0; j < 5; j++) begin
        a = new();
        for (int i = 0; i < 20; i++) begin
          a.d.push_back(
              desc(
              (k % 2 && i % 5 == 3) ? T_BUCKET : T_DATA, rand_data_addr(), $urandom_range(1, 90)));
        end
        l.push_back(a);
      end
      s = build_chain(l, 1'(k / 2));
      x.push_back(new_cmd(120 + k, k, (k % 2) ? DIR_B2H : DIR_H2B, s, s.total));
      start(x[k]);
    end
    for (int k = 0; k < 4; k++) begin
      x.push_back(new_cmd(
                  130 + k,
                  k,
                  (k % 2) ? DIR_H2B : DIR_B2H,
                  build_single(
                      desc(T_DATA, rand_data_addr(), 30000)
                  ),
                  30000,
                  1,
                  0
                  ));
      start(x[4+k]);
    end
    wait_done("frag");
    foreach (x[i]) expect_ok(x[i], "frag");
  endtask

  // a tag reused by a new command whose list sits where the old one was
  task automatic t_reuse();
    xfer_c x;
    list_c l[$];
    list_c a;
    sgl_c s;
    sgl_c again;
    clear_pool();
    a = new();
    for (int i = 0; i < 10; i++)
      a.d.push_back(desc(T_DATA, 64'h3_0000_0000 + 64'(i) * 64'h1000, 1000));
    l = '{a};
    s = build_chain(l, 1);
    x = new_cmd(140, 1, DIR_H2B, s, 6000, 1, 0);
    start(x);
    wait_done("reuse 1");
    expect_ok(x, "reuse 1");

    // same SGL1, new descriptors in place
    again = new();
    again.sgl1 = s.sgl1;
    again.total = 7000;
    for (int i = 0; i < 10; i++) begin
      put_desc(s.list_addr[0] + 64'(16 * i), desc(T_DATA, 64'h4_0000_0000 + 64'(i) * 64'h1000, 700
               ));
    end
    x = new_cmd(140, 1, DIR_H2B, again, 7000, 2, 0);
    clear_pool();
    start(x);
    wait_done("reuse 2");
    expect_ok(x, "reuse 2");
  endtask

  // a reset in mid-traffic, then a chunk offered in the first cycle after it
  task automatic t_hwreset();
    xfer_c  x;
    exp_c   e;
    chunk_t c;
    clear_pool();
    for (int i = 0; i < 12; i++) begin
      x = new_cmd(150 + i, i % FUNCS, dir_e'(i % 2), rand_sgl(dir_e'(i % 2), 20, 5), 0);
      x.host_len = (x.sgl.total == 0) ? 1 : x.sgl.total;
      x.xlen[0] = x.host_len;
      start(x);
    end
    repeat (400) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    clear_pool();
    foreach (exps[i]) exps[i] = null;
    repeat (16) @(posedge clk);

    x = new_cmd(160, 1, DIR_B2H, build_single(desc(T_DATA, 64'h9000_0001, 5000)), 5000);
    c = '0;
    c.id = 5'd16;
    c.tag = tag_t'(x.tag);
    c.func = func_t'(x.func);
    c.dir = DIR_B2H;
    c.length = clen_t'(4096);
    c.host_len = xlen_t'(5000);
    c.psdt = 2'b01;
    c.dptr = x.sgl.sgl1;
    c.first = 1'b1;
    e = new();
    e.valid = 1;
    e.x = x;
    e.off = 0;
    e.len = 4096;
    e.r = ref_walk(x.sgl.sgl1, DIR_B2H, 0, 4096);
    e.first = 1;
    exps[c.id] = e;
    x.busy = 1;
    x.sent = 4096;
    inject_hold = 1;
    @(posedge clk);
    rst_n <= 1'b1;
    #0.5;
    if (chunk_ready) fail("hwreset: chunk ready before the edge that samples the end of reset");
    @(posedge clk);
    start(x);
    chunk <= c;
    chunk_valid <= 1'b1;
    @(posedge clk);
    if (!(chunk_valid && chunk_ready))
      fail("hwreset: chunk not taken in the first cycle after reset");
    id_busy[1][0] = 1'b1;
    inject_hold   = 0;
    wait_done("hwreset");
    expect_ok(x, "hwreset");
  endtask

  // random commands, more of them than slots, with resets now and then
  task automatic t_random(int commands, bit with_errors, bit with_resets);
    int started;
    int next_tag;
    started  = 0;
    next_tag = 200;
    clear_pool();
    while (started < commands || pool_busy() != 0) begin
      @(posedge clk);
      if (started < commands && pool_busy() < 48 && $urandom_range(0, 9) == 0) begin
        xfer_c x;
        sgl_c s;
        dir_e dir;
        int tag;
        longint unsigned host_len;
        dir = dir_e'($urandom_range(0, 1));
        if ($urandom_range(0, 4) == 0) s = rand_sgl(dir, $urandom_range(40, 150), 97);
        else s = rand_sgl(dir, $urandom_range(1, 40), 5);
        host_len = s.total;
        if (host_len > 65_536) host_len = 64'($urandom_range(1, 65_536));
        if (host_len == 0) begin
          s = build_single(desc(T_DATA, rand_data_addr(), 100));
          host_len = 100;
        end
        if (with_errors && $urandom_range(0, 9) == 0)
          host_len = host_len + 64'($urandom_range(1, 5000));
        if (with_errors && $urandom_range(0, 19) == 0 && s.list_addr.size() != 0) begin
          int k;
          k = $urandom_range(0, s.list_addr.size() - 1);
          poison.push_back('{lo: s.list_addr[k], hi: s.list_addr[k] + s.list_bytes[k]});
        end
        if (with_errors && $urandom_range(0, 29) == 0 && s.list_addr.size() != 0) begin
          put_desc(s.list_addr[0], desc(4'($urandom_range(4, 15)), 64'h0, 16));
        end
        do tag = $urandom_range(0, 95); while (tag_in_use(tag));
        start(new_cmd(
              tag,
              $urandom_range(
                  0, FUNCS - 1
              ),
              dir,
              s,
              host_len,
              $urandom_range(
                  1, host_len > 3 ? 3 : 1
              ),
              $urandom_range(
                  0, 3) == 0 ? 0 : 4096
              ));
        started++;
      end
      if (with_resets && $urandom_range(0, 3999) == 0 && func_rst == '0) begin
        int f;
        f = $urandom_range(0, FUNCS - 1);
        foreach (pool[i]) if (pool[i].func == f) pool[i].reset_ok = 1;
        foreach (exps[i])
        if (exps[i] != null && exps[i].valid && exps[i].x.func == f) exps[i].reset_ok = 1;
        func_rst[f] <= 1'b1;
        repeat ($urandom_range(1, 200)) @(posedge clk);
        func_rst[f] <= 1'b0;
      end
      if (pool.size() > 400) begin
        xfer_c keep[$];
        foreach (pool[i]) if (!pool[i].done) keep.push_back(pool[i]);
        pool = keep;
      end
    end
    wait_done("random");
    poison.delete();
  endtask

  // every valid and ready output is low while the reset is applied
  bit in_reset_r = 0;
  always @(posedge clk) begin
    in_reset_r <= !rst_n;
    if (!rst_n && in_reset_r && (chunk_ready || seg_valid || list_rd_valid || list_rdata_ready)) begin
      fail("an output handshake is active in reset");
    end
  end

  // internal events the directed and random steps are meant to reach
  int cov_evict = 0;
  int cov_split = 0;
  int cov_retry = 0;
  int cov_hit = 0;
  int cov_miss = 0;
  int cov_abort = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.alloc && !u_dut.matched && !u_dut.free_valid) cov_evict++;
      if (u_dut.alloc && u_dut.matched && !u_dut.m_chunk_r.first) cov_hit++;
      if (u_dut.alloc && !u_dut.matched && !u_dut.m_chunk_r.first) cov_miss++;
      if (u_dut.req_valid && u_dut.req.trk.qbase != 0) cov_split++;
      if (u_dut.exit_valid && u_dut.walk_exit.kind == ocn_sgl_pkg::EX_RETRY) cov_retry++;
      if ((u_dut.rdwait_r & u_dut.rst_slot) != 0) cov_abort++;
    end
  end

  initial begin
    func_rst = '0;
    foreach (max_out[f]) max_out[f] = 0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    t_single();
    t_multi();
    t_bucket();
    t_type();
    t_segerr();
    t_short();
    t_loop();
    t_rderr();
    t_slow();
    t_cache();
    if (hit_total < 30 || hit_fast < hit_total - 4) begin
      fail($sformatf(
           "cache: %0d of %0d sequential chunks within %0d cycles", hit_fast, hit_total, HIT_BOUND
           ));
    end
    t_reset();
    t_limit();
    t_frag();
    t_reuse();
    t_hwreset();

    seg_rate = 60;
    rd_rate = 70;
    rdata_rate = 70;
    t_random(300, 1'b0, 1'b0);
    seg_rate = 90;
    rd_rate = 50;
    rdata_rate = 50;
    lat_max = 120;
    t_random(300, 1'b1, 1'b1);

    // coverage of the cases the checks rely on
    if (n_bucket_segs == 0) fail("no bit bucket segment seen");
    if (n_cut_chunks == 0) fail("no chunk cut at 16 host bursts");
    $display(
        "evictions %0d, hits %0d, misses %0d, split reads %0d, retries %0d, aborts %0d",
        cov_evict, cov_hit, cov_miss, cov_split, cov_retry, cov_abort);
    if (cov_evict == 0 || cov_hit == 0 || cov_miss == 0 || cov_split == 0 || cov_retry == 0 ||
        cov_abort == 0) begin
      fail("an internal case was not reached");
    end
    foreach (sc_seen[sc]) $display("status %02h: %0d chunks", sc, sc_seen[sc]);
    $display("%0d chunks, %0d segments, %0d with errors, %0d cut at 16 bursts, best hit %0d cycles",
             n_chunks, n_segs, n_err_chunks, n_cut_chunks, hit_best);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  end

endmodule
