`timescale 1ns / 100ps

module tb_prp;

  import ocn_pkg::*;

  localparam int FUNCS = 4;
  localparam int WATCHDOG = 2_000_000;
  localparam int HIT_LIMIT = 14;

  // error kinds placed in a command's PRP structure
  localparam int E_NONE = 0;
  localparam int E_ENTRY = 1;
  localparam int E_CHAIN = 2;
  localparam int E_READ = 3;
  localparam int E_PRP2 = 4;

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

  ocn_prp #(
      .FUNCS(FUNCS)
  ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_prp_chunk_valid     (chunk_valid),
      .o_prp_chunk_ready     (chunk_ready),
      .i_prp_chunk           (chunk),
      .o_prp_seg_valid       (seg_valid),
      .i_prp_seg_ready       (seg_ready),
      .o_prp_seg             (seg),
      .o_prp_list_rd_valid   (list_rd_valid),
      .i_prp_list_rd_ready   (list_rd_ready),
      .o_prp_list_rd         (list_rd),
      .i_prp_list_rdata_valid(list_rdata_valid),
      .o_prp_list_rdata_ready(list_rdata_ready),
      .i_prp_list_rdata      (list_rdata),
      .i_func_rst            (func_rst)
  );

  // one command's data pointer and the transfer running on it
  class xfer_c;
    int tag;
    int func;
    int mps;
    longint unsigned page;
    longint unsigned host_len;
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned pages[$];
    int npages;
    int err_kind;
    int err_index;
    longint unsigned xoff;
    longint unsigned xlen;
    longint unsigned sent;
    int max_chunk;
    bit busy;
    bit done;
    bit failed;
    int chunks;
  endclass

  // expected translation of a chunk in flight
  typedef struct {
    xfer_c x;
    longint unsigned addr[$];
    longint unsigned len[$];
    int err_at;
    status_t err_status;
    int length;
    int got;
    longint unsigned got_bytes;
    longint start;
  } expect_t;

  longint cycle;
  longint unsigned qmem[longint unsigned];
  bit list_qword[longint unsigned];
  int list_owner[longint unsigned];
  bit err_block[longint unsigned];
  int slow_block[longint unsigned];
  // page offset given to a faulty chain pointer, random when zero
  int chain_err_off;
  longint unsigned used_page[longint unsigned];

  expect_t inflight[int];
  bit id_busy[32];
  int fails;
  int segs_seen;
  int chunks_done;
  int list_reads;
  int hits_measured;
  int tag_next;
  bit bp_seg;
  bit seg_hold;
  bit bp_list;
  int rd_outstanding[FUNCS];
  int cur_seg_id;

  function automatic void fail(string msg);
    if (fails < 20) $display("[%0d] ERROR %s", cycle, msg);
    fails++;
  endfunction

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  // a page nobody else uses, below 2^52
  function automatic longint unsigned new_page(int mps);
    longint unsigned p;
    longint unsigned sz;
    sz = 64'd1 << (12 + mps);
    do begin
      p = (rand64() & 64'h000F_FFFF_FFFF_F000) & ~(sz - 1);
    end while (used_page.exists(
        p >> 16
    ) || p == 0);
    used_page[p>>16] = p;
    return p;
  endfunction

  function automatic void put_qword(longint unsigned addr, longint unsigned value, int owner);
    if (list_qword.exists(addr >> 3)) fail($sformatf("model list overlap at %h", addr));
    qmem[addr>>3] = value;
    list_qword[addr>>3] = 1'b1;
    list_owner[addr>>3] = owner;
  endfunction

  function automatic void mark_page(longint unsigned base, longint unsigned sz, bit err, int slow);
    for (longint unsigned a = base; a < base + sz; a += 512) begin
      if (err) err_block[a>>9] = 1'b1;
      if (slow != 0) slow_block[a>>9] = slow;
    end
  endfunction

  // build the data pointer of a command
  function automatic xfer_c make_cmd(int func, int mps, longint unsigned host_len, int o1, int o2,
                                     int err_kind, int slow);
    xfer_c x;
    longint unsigned psz;
    longint unsigned list_page;
    longint unsigned slot_addr;
    longint unsigned slots;
    int remaining;
    int entry;
    int page_no;
    int chain_pages;
    int err_list_page;
    longint unsigned bad_off;
    x = new();
    psz = 64'd1 << (12 + mps);
    x.func = func;
    x.mps = mps;
    x.page = psz;
    x.host_len = host_len;
    x.err_kind = E_NONE;
    x.err_index = 1 << 30;
    x.pages.push_back(new_page(mps));
    x.prp1   = x.pages[0] + longint'(o1);
    x.npages = int'((longint'(o1) + host_len + psz - 1) / psz);
    for (int i = 1; i < x.npages; i++) x.pages.push_back(new_page(mps));
    if (x.npages == 1) begin
      x.prp2 = rand64();
    end else if (x.npages == 2) begin
      x.prp2 = x.pages[1];
      if (err_kind == E_ENTRY) begin
        x.prp2 = x.pages[1] + 64'd8 * longint'(1 + $urandom_range(0, 100));
        x.err_kind = E_ENTRY;
        x.err_index = 0;
      end
    end else begin
      list_page = new_page(mps);
      x.prp2 = list_page + longint'(o2);
      if (err_kind == E_PRP2) begin
        x.prp2 = x.prp2 + 64'd4;
        x.err_kind = E_PRP2;
        x.err_index = 0;
      end
      slot_addr = list_page + longint'(o2);
      slots = (psz - longint'(o2)) / 8;
      remaining = x.npages - 1;
      entry = 0;
      chain_pages = 0;
      err_list_page = -1;
      if (err_kind == E_READ || err_kind == E_CHAIN) begin
        // pick which list page carries the fault, by chain count
        err_list_page = (err_kind == E_CHAIN || remaining <= int'(slots)) ? 0 :
            $urandom_range(0, 1);
      end
      if (err_kind == E_READ && err_list_page == 0) begin
        mark_page(list_page, psz, 1'b1, 0);
        x.err_kind  = E_READ;
        x.err_index = 0;
      end
      if (slow != 0) mark_page(list_page, psz, 1'b0, slow);
      while (remaining > 0) begin
        if (remaining > int'(slots)) begin
          for (longint unsigned s = 0; s < slots - 1; s++) begin
            put_qword(slot_addr, x.pages[entry+1], func);
            slot_addr += 8;
            entry++;
            remaining--;
          end
          list_page = new_page(mps);
          chain_pages++;
          if (err_kind == E_CHAIN && chain_pages - 1 == err_list_page && x.err_kind == E_NONE) begin
            bad_off = (chain_err_off != 0) ? longint'(chain_err_off) :
                64'd8 * longint'($urandom_range(1, 200));
            put_qword(slot_addr, list_page + bad_off, func);
            x.err_kind  = E_CHAIN;
            x.err_index = entry;
          end else begin
            put_qword(slot_addr, list_page, func);
          end
          if (err_kind == E_READ && chain_pages == err_list_page && x.err_kind == E_NONE) begin
            mark_page(list_page, psz, 1'b1, 0);
            x.err_kind  = E_READ;
            x.err_index = entry;
          end
          if (slow != 0) mark_page(list_page, psz, 1'b0, slow);
          slot_addr = list_page;
          slots = psz / 8;
        end else begin
          for (int s = 0; s < remaining; s++) begin
            put_qword(slot_addr, x.pages[entry+1], func);
            slot_addr += 8;
            entry++;
          end
          remaining = 0;
        end
      end
      if (err_kind == E_ENTRY) begin
        int k;
        k = $urandom_range(1, x.npages - 1);
        x.pages[k] = x.pages[k] + 64'd8 * longint'($urandom_range(1, 300));
        x.err_kind = E_ENTRY;
        x.err_index = k - 1;
        qmem[list_addr_of(x, k-1, o2)>>3] = x.pages[k];
      end
    end
    return x;
  endfunction

  // address of list entry j, by walking the chain in the model memory
  function automatic longint unsigned list_addr_of(xfer_c x, int j, int o2);
    longint unsigned slot_addr;
    longint unsigned slots;
    int remaining;
    int index;
    slot_addr = (x.prp2 & ~64'h7);
    slots = (x.page - longint'(o2)) / 8;
    remaining = x.npages - 1;
    index = 0;
    forever begin
      if (remaining > int'(slots)) begin
        if (j < index + int'(slots) - 1) return slot_addr + 64'(j - index) * 8;
        index += int'(slots) - 1;
        remaining -= int'(slots) - 1;
        slot_addr = qmem[(slot_addr+(slots-1)*8)>>3] & ~(x.page - 1);
        slots = x.page / 8;
      end else begin
        return slot_addr + 64'(j - index) * 8;
      end
    end
  endfunction

  function automatic status_t st(logic [7:0] sc);
    return mk_status(SCT_GENERIC, sc);
  endfunction

  // expected segments of one chunk
  function automatic expect_t make_expect(xfer_c x, longint unsigned off, int len);
    expect_t e;
    longint unsigned o1;
    longint unsigned pos;
    longint unsigned left;
    int page_no;
    longint unsigned in_page;
    longint unsigned take;
    e.x = x;
    e.err_at = -1;
    e.length = len;
    e.got = 0;
    e.got_bytes = 0;
    e.start = cycle;
    o1 = x.prp1 & (x.page - 1);
    pos = o1 + off;
    left = longint'(len);
    while (left > 0) begin
      page_no = int'(pos / x.page);
      in_page = pos % x.page;
      take = x.page - in_page;
      if (take > left) take = left;
      if (e.err_at < 0 && page_no >= 1) begin
        if (x.err_kind == E_ENTRY && page_no - 1 == x.err_index) begin
          e.err_at = e.addr.size();
          e.err_status = st(SC_PRP_OFFSET_INVALID);
        end else if (x.err_kind == E_PRP2 && x.npages > 2) begin
          e.err_at = e.addr.size();
          e.err_status = st(SC_PRP_OFFSET_INVALID);
        end else if (x.err_kind == E_CHAIN && page_no - 1 >= x.err_index) begin
          e.err_at = e.addr.size();
          e.err_status = st(SC_PRP_OFFSET_INVALID);
        end else if (x.err_kind == E_READ && page_no - 1 >= x.err_index) begin
          e.err_at = e.addr.size();
          e.err_status = st(SC_DATA_XFER_ERROR);
        end
      end
      e.addr.push_back((page_no == 0 ? x.pages[0] : x.pages[page_no]) + in_page);
      e.len.push_back(take);
      pos += take;
      left -= take;
    end
    return e;
  endfunction

  // cycle counter and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      foreach (inflight[i])
      $display(
          "in flight: chunk %0d tag %0d got %0d of %0d",
          i,
          inflight[i].x.tag,
          inflight[i].got,
          inflight[i].addr.size()
      );
      $display("list reads queued %0d", lq.size());
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // segment checker
  always @(posedge clk) begin
    if (rst_n && seg_valid && seg_ready) begin
      segs_seen++;
      if (!inflight.exists(int'(seg.id))) begin
        fail($sformatf("segment for idle chunk %0d", seg.id));
      end else begin
        expect_t e;
        int k;
        e = inflight[int'(seg.id)];
        k = e.got;
        if (cur_seg_id >= 0 && cur_seg_id != int'(seg.id)) begin
          fail($sformatf("chunk %0d interleaved with chunk %0d", seg.id, cur_seg_id));
        end
        cur_seg_id = seg.last ? -1 : int'(seg.id);
        if (seg.err) begin
          if (e.err_at < 0) begin
            fail($sformatf(
                 "chunk %0d tag %0d unexpected error status %h", seg.id, e.x.tag, seg.status));
          end else begin
            if (seg.status != e.err_status)
              fail($sformatf("chunk %0d status %h expected %h", seg.id, seg.status, e.err_status));
            if (k > e.err_at) fail($sformatf("chunk %0d error after bad page", seg.id));
            if (k < e.err_at)
              fail($sformatf(
                   "chunk %0d tag %0d error at segment %0d, ahead of the bad page at %0d",
                   seg.id,
                   e.x.tag,
                   k,
                   e.err_at
                   ));
          end
          if (!seg.last) fail($sformatf("chunk %0d error segment not last", seg.id));
          if (longint'(seg.length) != longint'(e.length) - e.got_bytes)
            fail($sformatf(
                 "chunk %0d error length %0d expected %0d",
                 seg.id,
                 seg.length,
                 longint'(e.length) - e.got_bytes
                 ));
          e.x.failed = 1'b1;
        end else begin
          if (k >= e.addr.size()) begin
            fail($sformatf("chunk %0d extra segment", seg.id));
          end else begin
            if (e.err_at >= 0 && k >= e.err_at)
              fail($sformatf("chunk %0d tag %0d missing error at segment %0d", seg.id, e.x.tag, k));
            if (seg.addr != e.addr[k] || longint'(seg.length) != e.len[k])
              fail($sformatf(
                   "chunk %0d tag %0d seg %0d got %h+%0d expected %h+%0d",
                   seg.id,
                   e.x.tag,
                   k,
                   seg.addr,
                   seg.length,
                   e.addr[k],
                   e.len[k]
                   ));
            if (seg.last != (k == e.addr.size() - 1))
              fail($sformatf("chunk %0d last flag wrong at segment %0d", seg.id, k));
          end
          e.got_bytes += longint'(seg.length);
        end
        e.got = k + 1;
        inflight[int'(seg.id)] = e;
        if (seg.last) begin
          if (!seg.err && e.err_at >= 0)
            fail($sformatf("chunk %0d tag %0d expected an error", seg.id, e.x.tag));
          e.x.busy = 1'b0;
          if (seg.err || e.x.sent == e.x.xoff + e.x.xlen) e.x.done = 1'b1;
          inflight.delete(int'(seg.id));
          id_busy[seg.id] = 1'b0;
          chunks_done++;
        end
      end
    end
  end

  // list read port: accept, hold for a latency, return beats in order
  typedef struct {
    host_req_t req;
    longint ready_at;
  } lreq_t;
  lreq_t lq[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      list_rd_ready <= 1'b0;
    end else begin
      list_rd_ready <= bp_list ? ($urandom_range(0, 3) != 0) : 1'b1;
      if (list_rd_valid && list_rd_ready) begin
        lreq_t r;
        int lat;
        longint unsigned a;
        list_reads++;
        a = list_rd.addr;
        if (list_rd.length == 0 || list_rd.length > 512 || a[2:0] != 0 || list_rd.length[2:0] != 0
            || (a[8:0] + list_rd.length) > 512)
          fail($sformatf("bad list read %h+%0d", a, list_rd.length));
        for (longint unsigned q = a; q < a + list_rd.length; q += 8) begin
          if (!list_qword.exists(q >> 3)) fail($sformatf("list read beyond the list at %h", q));
          else if (list_owner[q>>3] != int'(list_rd.func))
            fail($sformatf("list read at %h for function %0d", q, list_rd.func));
        end
        rd_outstanding[list_rd.func]++;
        if (rd_outstanding[list_rd.func] > 4)
          fail($sformatf(
               "function %0d has %0d list reads", list_rd.func, rd_outstanding[list_rd.func]));
        lat = $urandom_range(10, 60);
        if (slow_block.exists(a >> 9)) lat = slow_block[a>>9];
        r.req = list_rd;
        r.ready_at = cycle + lat;
        lq.push_back(r);
      end
    end
  end

  initial begin
    list_rdata_valid = 1'b0;
    list_rdata = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        // a reset drops every read in flight
        lq.delete();
        for (int f = 0; f < FUNCS; f++) rd_outstanding[f] = 0;
      end else if (lq.size() != 0 && lq[0].ready_at <= cycle) begin
        lreq_t r;
        longint unsigned first;
        longint unsigned last;
        r = lq[0];
        first = r.req.addr & ~64'h1f;
        last = (r.req.addr + r.req.length - 1) & ~64'h1f;
        for (longint unsigned b = first; b <= last; b += 32) begin
          while (bp_list && $urandom_range(
              0, 2
          ) == 0) begin
            list_rdata_valid = 1'b0;
            @(negedge clk);
          end
          list_rdata_valid = 1'b1;
          for (int q = 0; q < 4; q++) begin
            longint unsigned qa;
            qa = (b >> 3) + longint'(q);
            list_rdata.data[64*q+:64] = qmem.exists(qa) ? qmem[qa] : {qa[31:0], 32'hdead_beef};
          end
          list_rdata.last = (b == last);
          list_rdata.err  = err_block.exists(b >> 9);
          do @(negedge clk); while (!beat_taken && rst_n);
          if (!rst_n) break;
        end
        list_rdata_valid = 1'b0;
        if (rst_n) begin
          rd_outstanding[r.req.func]--;
          void'(lq.pop_front());
        end
      end
    end
  end

  // handshakes seen at the last edge, read by the drivers at the falling edge
  logic chunk_taken;
  logic beat_taken;
  int   a_stall_wait = 0;
  always @(posedge clk) begin
    chunk_taken <= chunk_valid && chunk_ready;
    // reach check only, read from inside the engine
    if (rst_n && u_dut.a_valid_r && !u_dut.a_adv && u_dut.in_valid) a_stall_wait++;
    beat_taken <= list_rdata_valid && list_rdata_ready;
  end

  // segment ready
  always @(posedge clk) begin
    if (!rst_n) seg_ready <= 1'b0;
    else if (seg_hold) seg_ready <= 1'b0;
    else seg_ready <= bp_seg ? ($urandom_range(0, 3) != 0) : 1'b1;
  end

  // A slot caches at most one window of list entries. The check reads the
  // slot state directly, because a stale window base after a chain step is
  // overwritten by the next window read before a chunk can hit it.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < ocn_prp_pkg::PRP_SLOTS; s++) begin
        if (u_dut.slot_valid_r[s] &&
            (u_dut.slot_pos_index_r[s] < u_dut.slot_buf_base_r[s] ||
             int'(u_dut.slot_pos_index_r[s] - u_dut.slot_buf_base_r[s]) >
             ocn_prp_pkg::WIN_ENTRIES)) begin
          fail($sformatf(
               "slot %0d caches entries %0d to %0d",
               s,
               u_dut.slot_buf_base_r[s],
               u_dut.slot_pos_index_r[s]
               ));
        end
      end
    end
  end

  task automatic send_chunk(xfer_c x, int id, longint unsigned off, int len);
    chunk_t c;
    c = '0;
    c.id = chunk_id_t'(id);
    c.tag = tag_t'(x.tag);
    c.func = func_t'(x.func);
    c.dir = DIR_B2H;
    c.offset = xlen_t'(off);
    c.length = clen_t'(len);
    c.host_len = xlen_t'(x.host_len);
    c.psdt = 2'b00;
    c.dptr = {x.prp2, x.prp1};
    c.mps = 4'(x.mps);
    c.first = (x.sent == x.xoff);
    c.last = (off + longint'(len) == x.xoff + x.xlen);
    inflight[id] = make_expect(x, off, len);
    id_busy[id] = 1'b1;
    x.busy = 1'b1;
    x.chunks++;
    chunk_valid = 1'b1;
    chunk = c;
    do @(negedge clk); while (!chunk_taken);
    chunk_valid = 1'b0;
  endtask

  function automatic int free_id();
    for (int i = 0; i < 32; i++) if (!id_busy[i]) return i;
    return -1;
  endfunction

  // next chunk of a transfer
  task automatic next_chunk(xfer_c x);
    int id;
    int len;
    longint unsigned left;
    id = free_id();
    left = x.xoff + x.xlen - x.sent;
    len = (x.max_chunk > 0) ?
        x.max_chunk : (($urandom_range(0, 3) == 0) ? $urandom_range(1, 4104) : 4096);
    if (longint'(len) > left) len = int'(left);
    send_chunk(x, id, x.sent, len);
    x.sent += longint'(len);
  endtask

  task automatic start_xfer(xfer_c x, longint unsigned xoff, longint unsigned xlen);
    x.xoff   = xoff;
    x.xlen   = xlen;
    x.sent   = xoff;
    x.busy   = 1'b0;
    x.done   = 1'b0;
    x.failed = 1'b0;
  endtask

  // run a set of transfers to the end, one chunk each in flight
  task automatic run_set(xfer_c set[$], int limit);
    bit all_done;
    do begin
      all_done = 1'b1;
      foreach (set[i]) begin
        if (!set[i].done) all_done = 1'b0;
        if (!set[i].done && !set[i].busy && !set[i].failed && set[i].sent < set[i].xoff + set[i].xlen
            && free_id() >= 0 && inflight.size() < limit && $urandom_range(
                0, 2
            ) == 0) begin
          next_chunk(set[i]);
        end
      end
      @(negedge clk);
    end while (!all_done);
  endtask

  function automatic int new_tag();
    tag_next = (tag_next + 1) % 4096;
    return tag_next;
  endfunction

  // one command and one transfer over a range of it
  task automatic one(int func, int mps, longint unsigned host_len, int o1, int o2, int err,
                     longint unsigned xoff, longint unsigned xlen, string name);
    xfer_c x;
    xfer_c set[$];
    int fails_at_start;
    fails_at_start = fails;
    x = make_cmd(func, mps, host_len, o1, o2, err, 0);
    x.tag = new_tag();
    start_xfer(x, xoff, xlen);
    set.push_back(x);
    run_set(set, 32);
    if (err != E_NONE && x.err_kind == E_NONE) fail($sformatf("%s: error not placed", name));
    if (x.err_kind != E_NONE && !x.failed) fail($sformatf("%s: no error reported", name));
    $display("[%0d] %s: %0d chunks, %s", cycle, name, x.chunks,
             fails == fails_at_start ? "ok" : "FAIL");
  endtask

  // whole-command transfer cut into 4 KB chunks from offset 0, as the data mover does
  task automatic mover_chunks(int func, int mps, longint unsigned host_len, int o1, int o2, int err,
                              string name);
    xfer_c x;
    xfer_c set[$];
    int fails_at_start;
    fails_at_start = fails;
    x = make_cmd(func, mps, host_len, o1, o2, err, 0);
    x.tag = new_tag();
    x.max_chunk = 4096;
    start_xfer(x, 0, host_len);
    set.push_back(x);
    run_set(set, 32);
    if (err != E_NONE && x.err_kind == E_NONE) fail($sformatf("%s: error not placed", name));
    if (x.failed != (x.err_kind != E_NONE))
      fail($sformatf("%s: translation %s in error", name, x.failed ? "ended" : "did not end"));
    $display("[%0d] %s: %0d chunks, %s", cycle, name, x.chunks,
             fails == fails_at_start ? "ok" : "FAIL");
  endtask

  // a list read that takes long must not hold up other transfers
  task automatic slow_list_case();
    xfer_c a;
    xfer_c b[$];
    longint a_done;
    longint b_done;
    int id;
    a = make_cmd(1, 0, 64 * 1024, 512, 0, E_NONE, 3000);
    a.tag = new_tag();
    start_xfer(a, 16 * 1024, 4096);
    a.max_chunk = 4096;
    next_chunk(a);
    for (int i = 0; i < 6; i++) begin
      xfer_c x;
      x = make_cmd(2, 0, 4096, 128 * i, 0, E_NONE, 0);
      x.tag = new_tag();
      start_xfer(x, 0, 4096);
      b.push_back(x);
    end
    run_set(b, 32);
    b_done = cycle;
    while (!a.done) @(negedge clk);
    a_done = cycle;
    if (b_done >= a_done) fail("slow list read held up other transfers");
    $display("[%0d] slow list: others done at %0d, slow one at %0d", cycle, b_done, a_done);
  endtask

  // sequential chunks that hit the cursor cache translate in a few cycles
  task automatic hit_case();
    xfer_c x;
    longint t0;
    int worst;
    x = make_cmd(0, 0, 256 * 1024, 0, 0, E_NONE, 0);
    x.tag = new_tag();
    start_xfer(x, 0, 64 * 1024);
    x.max_chunk = 4096;
    worst = 0;
    bp_seg = 1'b0;
    for (int c = 0; c < 16; c++) begin
      t0 = cycle;
      next_chunk(x);
      while (x.busy) @(negedge clk);
      // the first chunk walks, the window then covers the next fifteen
      if (c >= 2) begin
        if (int'(cycle - t0) > worst) worst = int'(cycle - t0);
        hits_measured++;
      end
    end
    if (worst > HIT_LIMIT) fail($sformatf("cache hit took %0d cycles", worst));
    $display("[%0d] cache hit: worst %0d cycles over %0d chunks", cycle, worst, hits_measured);
  endtask

  // a walk of a function in reset issues no list read and ends in error
  task automatic reset_case();
    xfer_c x;
    int reads;
    x = make_cmd(3, 0, 64 * 1024, 0, 0, E_NONE, 0);
    x.tag = new_tag();
    x.err_kind = E_READ;
    x.err_index = 0;
    start_xfer(x, 32 * 1024, 4096);
    x.max_chunk = 4096;
    func_rst[3] = 1'b1;
    reads = list_reads;
    next_chunk(x);
    while (x.busy) @(negedge clk);
    func_rst[3] = 1'b0;
    if (!x.failed) fail("walk under function reset did not fail");
    if (list_reads != reads) fail("list read issued for a function in reset");
    $display("[%0d] walk under function reset: %s", cycle, x.failed ? "stopped" : "FAIL");
  endtask

  // a new transfer on a cached tag walks again from prp2
  task automatic reuse_case();
    xfer_c x;
    xfer_c y;
    xfer_c set[$];
    x = make_cmd(0, 0, 200 * 1024, 0, 0, E_NONE, 0);
    x.tag = new_tag();
    start_xfer(x, 0, 32 * 1024);
    set.push_back(x);
    run_set(set, 32);
    start_xfer(x, 100 * 1024, 40 * 1024);
    run_set(set, 32);
    y = make_cmd(1, 0, 200 * 1024, 512, 8, E_NONE, 0);
    y.tag = x.tag;
    start_xfer(y, 36 * 1024, 40 * 1024);
    set.delete();
    set.push_back(y);
    run_set(set, 32);
    $display("[%0d] tag reuse done", cycle);
  endtask

  // hardware reset with walks and list reads in flight, then a chunk in the first cycle after
  task automatic hw_reset_case();
    xfer_c x;
    chunk_t c;
    int id;
    for (int i = 0; i < 6; i++) begin
      xfer_c y;
      y = make_cmd(i % FUNCS, 0, 200 * 1024, 0, 0, E_NONE, 0);
      y.tag = new_tag();
      start_xfer(y, 40 * 1024, 8192);
      y.max_chunk = 4096;
      next_chunk(y);
    end
    repeat (25) @(negedge clk);
    rst_n = 1'b0;
    repeat (16) @(negedge clk);
    foreach (inflight[i]) inflight[i].x.done = 1'b1;
    inflight.delete();
    for (int i = 0; i < 32; i++) id_busy[i] = 1'b0;
    cur_seg_id = -1;
    x = make_cmd(1, 0, 200 * 1024, 256, 0, E_NONE, 0);
    x.tag = new_tag();
    start_xfer(x, 60 * 1024, 4096);
    id = 7;
    c = '0;
    c.id = chunk_id_t'(id);
    c.tag = tag_t'(x.tag);
    c.func = func_t'(x.func);
    c.offset = xlen_t'(x.sent);
    c.length = 4096;
    c.host_len = xlen_t'(x.host_len);
    c.dptr = {x.prp2, x.prp1};
    c.mps = 4'(x.mps);
    c.first = 1'b1;
    c.last = 1'b1;
    inflight[id] = make_expect(x, x.sent, 4096);
    id_busy[id] = 1'b1;
    x.busy = 1'b1;
    x.sent += 4096;
    rst_n = 1'b1;
    #0.5;
    if (chunk_ready) fail("chunk ready before the edge that samples the end of reset");
    @(negedge clk);
    chunk_valid = 1'b1;
    chunk = c;
    @(negedge clk);
    if (!chunk_taken) fail("chunk not taken in the first cycle after reset");
    chunk_valid = 1'b0;
    while (x.busy && inflight.exists(id)) @(negedge clk);
    $display("[%0d] hardware reset in mid-traffic, first chunk after it %s", cycle,
             x.done ? "translated" : "LOST");
  endtask

  // many transfers, random everything
  // segment output held off for a while as chunks keep arriving
  task automatic stall_case();
    xfer_c set[$];
    for (int i = 0; i < 8; i++) begin
      xfer_c x;
      x = make_cmd(i % FUNCS, 0, 24 * 1024, 4 * i, 8 * i, E_NONE, 0);
      x.tag = new_tag();
      start_xfer(x, 0, 24 * 1024);
      set.push_back(x);
    end
    fork
      begin
        seg_hold = 1'b1;
        repeat (400) @(negedge clk);
        seg_hold = 1'b0;
      end
      run_set(set, 32);
    join
    $display("[%0d] stalled pipeline: 8 transfers", cycle);
  endtask

  // Walks of function 0 wait on slow list reads, so the walker keeps
  // requeueing them and stage c waits a cycle on every requeue. Chunks of
  // function 1 that start past PRP1, and so need a walk too, are then offered
  // one per cycle, which keeps stages a to c full, so each requeue leaves a
  // chunk waiting behind a stalled stage a.
  task automatic stall_input_case();
    xfer_c set[$];
    int waits;
    for (int i = 0; i < 24; i++) begin
      xfer_c x;
      x = make_cmd((i < 8) ? 0 : 1, 0, 40 * 1024, 0, 8 * i, E_NONE, (i < 8) ? 400 : 0);
      x.tag = new_tag();
      start_xfer(x, 4096, 36 * 1024);
      x.max_chunk = 4096;
      set.push_back(x);
    end
    waits = a_stall_wait;
    for (int i = 0; i < 8; i++) next_chunk(set[i]);
    repeat (30) @(negedge clk);
    for (int i = 8; i < 24; i++) next_chunk(set[i]);
    run_set(set, 32);
    if (a_stall_wait == waits) fail("no chunk waited behind a stalled stage a");
    $display("[%0d] stalled input: %0d cycles with a chunk behind a stalled stage a", cycle,
             a_stall_wait - waits);
  endtask

  task automatic random_case(int count);
    xfer_c set[$];
    for (int i = 0; i < count; i++) begin
      xfer_c x;
      int mps;
      int o1;
      int o2;
      int err;
      longint unsigned host_len;
      longint unsigned psz;
      longint unsigned xoff;
      longint unsigned xlen;
      mps = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 0;
      psz = 64'd1 << (12 + mps);
      o1  = 4 * $urandom_range(0, int'(psz / 4) - 1);
      if ($urandom_range(0, 1) == 0) o1 = 0;
      case ($urandom_range(
          0, 3
      ))
        0: host_len = longint'($urandom_range(1, 8192));
        1: host_len = longint'($urandom_range(8193, 128 * 1024));
        2: host_len = longint'($urandom_range(1, 2 * 1024 * 1024));
        default: host_len = longint'($urandom_range(64 * 1024, 600 * 1024));
      endcase
      // list pointers near the page end chain after a few entries
      o2 = 8 * $urandom_range(0, int'(psz / 8) - 1);
      if ($urandom_range(0, 2) == 0) o2 = int'(psz) - 8 * $urandom_range(1, 20);
      if ($urandom_range(0, 3) == 0) o2 = 0;
      err = ($urandom_range(0, 9) == 0) ? $urandom_range(1, 4) : E_NONE;
      x = make_cmd($urandom_range(0, FUNCS - 1), mps, host_len, o1, o2, err, 0);
      x.tag = new_tag();
      xoff = longint'($urandom_range(0, int'(host_len - 1)));
      if ($urandom_range(0, 1) == 0) xoff = 0;
      xlen = host_len - xoff;
      if (xlen > 80 * 1024 && $urandom_range(0, 3) != 0)
        xlen = longint'($urandom_range(1, 80 * 1024));
      start_xfer(x, xoff, xlen);
      set.push_back(x);
      if (set.size() == 40 || i == count - 1) begin
        run_set(set, 32);
        set.delete();
      end
    end
    $display("[%0d] random: %0d transfers", cycle, count);
  endtask

  initial begin
    int seed_fails;
    chunk_valid = 1'b0;
    chunk = '0;
    func_rst = '0;
    chain_err_off = 0;
    cycle = 0;
    fails = 0;
    tag_next = 0;
    cur_seg_id = -1;
    bp_seg = 1'b1;
    bp_list = 1'b1;
    seg_hold = 1'b0;
    for (int i = 0; i < 32; i++) id_busy[i] = 1'b0;
    for (int f = 0; f < FUNCS; f++) rd_outstanding[f] = 0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // directed cases
    one(0, 0, 3000, 64, 0, E_NONE, 0, 3000, "one page");
    one(0, 0, 6000, 3000, 0, E_NONE, 0, 6000, "two pages, prp1 offset");
    one(0, 0, 40 * 1024, 0, 0, E_NONE, 0, 40 * 1024, "prp list");
    one(1, 0, 12 * 4096 - 1000, 1024, 4096 - 40, E_NONE, 0, 12 * 4096 - 1000,
        "chained list, prp1 offset, ends mid-page");
    one(1, 0, 1300 * 1024 + 77, 2044, 4096 - 800, E_NONE, 100 * 1024, 1200 * 1024 + 77,
        "long chained list");
    one(2, 4, 900 * 1024, 4000, 0, E_NONE, 0, 900 * 1024, "64 KB pages");
    one(1, 0, 64 * 4096, 0, 4096 - 256, E_NONE, 40 * 4096, 8192,
        "transfer past the first list page");
    one(2, 4, 200 * 1024, 60 * 1024, 64 * 1024 - 16, E_NONE, 0, 200 * 1024, "64 KB pages, chained");
    one(0, 0, 64 * 1024, 0, 1000, E_NONE, 0, 64 * 1024, "prp2 offset");
    one(0, 0, 60 * 1024, 100, 0, E_ENTRY, 0, 60 * 1024, "entry offset error");
    one(0, 0, 7000, 2000, 0, E_ENTRY, 0, 7000, "prp2 page offset error");
    one(0, 0, 60 * 1024, 0, 4096 - 24, E_CHAIN, 0, 60 * 1024, "chain offset error");
    one(0, 0, 60 * 1024, 0, 16, E_PRP2, 0, 60 * 1024, "prp2 list alignment error");
    one(3, 0, 60 * 1024, 0, 4096 - 32, E_READ, 0, 60 * 1024, "list read error");
    one(3, 0, 16 * 1024, 2048, 0, E_READ, 0, 16 * 1024, "list read error after prp1");
    mover_chunks(3, 0, 16 * 1024, 2048, 0, E_READ, "4 KB chunks, list read error after prp1");
    mover_chunks(1, 0, 40 * 1024, 512, 256, E_PRP2, "4 KB chunks, prp2 alignment error after prp1");
    // prp2 two slots before the page end, so one entry and then the chain
    mover_chunks(0, 0, 29 * 512, 2048, 4096 - 16, E_NONE, "29 blocks, list at ff0");
    mover_chunks(0, 0, 127 * 512, 2048, 4096 - 16, E_NONE, "127 blocks, list at ff0");
    chain_err_off = 4096 - 16;
    mover_chunks(0, 0, 39 * 512, 2048, 4096 - 16, E_CHAIN, "39 blocks, list at ff0, chain to ff0");
    one(0, 0, 39 * 512, 2048, 4096 - 16, E_CHAIN, 0, 39 * 512,
        "one transfer, list at ff0, chain to ff0");
    chain_err_off = 0;
    hit_case();
    bp_seg = 1'b1;
    slow_list_case();
    reset_case();
    reuse_case();
    hw_reset_case();
    stall_case();
    stall_input_case();
    random_case(400);

    repeat (50) @(negedge clk);
    if (inflight.size() != 0) fail("chunks left in flight");
    if (lq.size() != 0) fail("list reads left in flight");
    if (chunks_done == 0) fail("no chunk translated");
    $display("chunks %0d, segments %0d, list reads %0d, stage a stalls with a chunk waiting %0d",
             chunks_done, segs_seen, list_reads, a_stall_wait);
    if (fails == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", fails);
    $finish;
  end

endmodule
