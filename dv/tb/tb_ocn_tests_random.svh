// random traffic over every feature: page sizes, SGL, PI, deletes, aborts, resets and coalescing
class tb_ocn_tests_random extends tb_ocn_tests_traffic;
  typedef logic [127:0] desc_t;
  typedef byte unsigned bytes_t[$];

  // pages and lists of 4 to 64 KB come from slots of 64 KB, so every page is aligned
  localparam longint unsigned SLOT_BASE = 64'h6000_0000;
  localparam longint unsigned SLOT_SIZE = 64'h1_0000;
  localparam int SLOTS = 4096;
  localparam longint unsigned BAD_SLOT_BASE = 64'h5800_0000;
  localparam int BAD_SLOTS = 48;
  localparam longint unsigned PI_NSZE = 64'h10_0000;
  localparam int PI_NS_FIRST = 4;

  localparam int D_DATA = 0;
  localparam int D_BUCKET = 1;
  localparam int D_SEGMENT = 2;
  localparam int D_LAST = 3;

  longint unsigned free_slots[$];
  int bad_slots;

  // functions under a reset or a queue delete take no new commands, and a function
  // owned by one such task gets no second one
  bit busy[int];
  bit owned[int];
  int tasks_running;
  bit abort_out[int];
  int unsigned cc_of[int];
  longint lost;
  int count[string];
  // commands kept at the back end until every command is posted
  longint late_keys[$];
  int bad_doorbells;

  function new(tb_ocn_tests base);
    super.new(base);
    bad_slots = 0;
    bad_doorbells = 0;
    tasks_running = 0;
    lost = 0;
  endfunction

  function bit known(string name);
    return name.len() > 16 && name.substr(0, 15) == "top_random_full_";
  endfunction

  task automatic run(string name);
    fork
      mon.run();
    join_none
    t_random_full(name.substr(16, name.len() - 1).atoi());
  endtask

  function void tally(string what, int n = 1);
    if (!count.exists(what)) count[what] = 0;
    count[what] += n;
  endfunction

  // memory

  function void slot_pool();
    free_slots.delete();
    for (int i = 0; i < SLOTS; i++) free_slots.push_back(SLOT_BASE + SLOT_SIZE * longint'(i));
  endfunction

  virtual function void release_io(tb_io io);
    super.release_io(io);
    foreach (io.pages[i])
    if (io.pages[i] >= SLOT_BASE && io.pages[i] < SLOT_BASE + SLOT_SIZE * SLOTS)
      free_slots.push_back(io.pages[i] & ~(SLOT_SIZE - 1));
    foreach (io.lists[i])
    if (io.lists[i] >= SLOT_BASE && io.lists[i] < SLOT_BASE + SLOT_SIZE * SLOTS)
      free_slots.push_back(io.lists[i] & ~(SLOT_SIZE - 1));
  endfunction

  function longint unsigned take_slot(tb_io io, bit list = 1'b0);
    longint unsigned slot = free_slots.pop_front();
    if (list) io.lists.push_back(slot);
    else io.pages.push_back(slot);
    return slot;
  endfunction

  // host data of a write: a pattern, or blocks with their PI when the host carries it
  function void host_stream(int length, int cid, int pi_size, int pi_type, int unsigned ilbrt,
                            logic [15:0] lbat, output bytes_t stream);
    stream.delete();
    if (pi_size == 0) begin
      for (int i = 0; i < length; i++) stream.push_back(8'((i * 31) ^ (i >> 9) ^ cid));
      return;
    end
    for (int k = 0; k < length / (pi_size + 8); k++) begin
      int first = stream.size();
      logic [15:0] guard;
      logic [15:0] apptag = lbat;
      logic [31:0] ref_tag = ilbrt + 32'(k);
      int spoil = rng.percent(1) ? rng.range(0, 2) : -1;
      for (int i = 0; i < pi_size; i++) stream.push_back(8'((i * 31) ^ (i >> 9) ^ cid ^ k));
      guard = tb_be::crc16(stream, first, pi_size);
      if (pi_type == 3 && rng.percent(50)) ref_tag = 32'(rng.next());
      if (spoil == 0) guard ^= 16'h0020;
      if (spoil == 1) apptag = ~apptag;
      if (spoil == 2) ref_tag ^= 32'h0001_0000;
      stream.push_back(guard[15:8]);
      stream.push_back(guard[7:0]);
      stream.push_back(apptag[15:8]);
      stream.push_back(apptag[7:0]);
      for (int i = 3; i >= 0; i--) stream.push_back(ref_tag[8*i+:8]);
    end
  endfunction

  // PRP layout

  function int list_pages(int entries, int list_offset, int page);
    int n = 1;
    int slots = (page - list_offset) / 8;
    while (entries > slots) begin
      entries -= slots - 1;
      slots = page / 8;
      n++;
    end
    return n;
  endfunction

  // A fifth of the commands with a list enter it in the last 8 entries of a
  // page, few enough that the list always chains to a second list page. The
  // first command with a list and every tenth after it do so in any case,
  // because seeds with few lists fell short of one in twenty by chance alone.
  function int draw_list_offset(int mps, int length, int offset);
    int page = 4096 << mps;
    int entries = length <= page - offset ? 0 : (length - (page - offset) + page - 1) / page;
    int room = entries - 1 < 8 ? entries - 1 : 8;
    int lists = count.exists("commands with PRP lists") ? count["commands with PRP lists"] : 0;
    if (entries >= 2 && (rng.percent(20) || lists % 10 == 0)) return page - 8 * rng.range(1, room);
    return rng.percent(50) ? 8 * rng.range(0, page / 8 - 1) : 0;
  endfunction

  // PRP entries for pages of 4 KB << mps; bad 1 puts an erroring page in the data and
  // bad 2 an erroring first list page
  function bit prp_layout(tb_io io, int mps, int length, int offset, int list_offset, int bad,
                          bit write, bytes_t stream, output longint unsigned prp1,
                          output longint unsigned prp2);
    int page = 4096 << mps;
    int npages = length <= page - offset ? 1 : 1 + (length - (page - offset) + page - 1) / page;
    int nlists = npages > 2 ? list_pages(npages - 1, list_offset, page) : 0;
    longint unsigned pages[$];
    longint unsigned lists[$];
    longint unsigned base;
    int left = npages - 1;
    int next = 1;
    int list = 0;
    int k = 0;
    if (npages + nlists > free_slots.size()) return 1'b0;
    if (bad == 2 && (nlists == 0 || bad_slots >= BAD_SLOTS)) bad = 0;
    if (bad == 1 && bad_slots >= BAD_SLOTS) bad = 0;
    repeat (npages) pages.push_back(take_slot(io));
    for (int i = 0; i < nlists; i++) begin
      if (i == 0 && bad == 2) begin
        lists.push_back(BAD_SLOT_BASE + SLOT_SIZE * longint'(bad_slots++) + longint'(list_offset));
        env.host.add_error(lists[0] & ~(SLOT_SIZE - 1), page, 1'b1, 1'b0);
      end else lists.push_back(take_slot(io, 1'b1) + longint'(i == 0 ? list_offset : 0));
    end
    if (bad == 1) begin
      pages[npages/2] = BAD_SLOT_BASE + SLOT_SIZE * longint'(bad_slots++);
      env.host.add_error(pages[npages/2], page, write, !write);
      tally("host error pages");
    end
    if (bad == 2) tally("host error list pages");

    prp1 = pages[0] + longint'(offset);
    prp2 = npages == 2 ? pages[1] : 0;
    if (npages > 2) begin
      prp2 = lists[0];
      base = lists[0];
      forever begin
        int slots = (page - int'(base % longint'(page))) / 8;
        if (left > slots) begin
          for (int i = 0; i < slots - 1; i++) env.host.sw_write64(base + 8 * longint'(i), pages[next++]);
          left -= slots - 1;
          list++;
          env.host.sw_write64(base + 8 * longint'(slots) - 8, lists[list]);
          base = lists[list];
        end else begin
          for (int i = 0; i < left; i++) env.host.sw_write64(base + 8 * longint'(i), pages[next++]);
          break;
        end
      end
      tally($sformatf("PRP lists of %0d pages", nlists > 3 ? 3 : nlists));
      tally("commands with PRP lists");
      if (nlists >= 2 && list_offset >= page - 64) tally("PRP lists entered in the last 8 entries and chained");
    end

    if (write)
      foreach (pages[i])
      for (int j = i == 0 ? offset : 0; j < page && k < stream.size(); j++)
      env.host.sw_write(pages[i] + longint'(j), stream[k++]);
    return 1'b1;
  endfunction

  // SGL layout

  function desc_t desc(longint unsigned addr, longint unsigned length, int dtype);
    desc_t d = '0;
    d[63:0] = addr;
    d[95:64] = length[31:0];
    d[127:124] = 4'(dtype);
    return d;
  endfunction

  function void put_desc(longint unsigned addr, desc_t d);
    for (int i = 0; i < 16; i++) env.host.sw_write(addr + longint'(i), d[8*i+:8]);
  endfunction

  // data blocks at any byte alignment, eight to a slot; bit buckets on reads; zero-length
  // blocks now and then; segments of 1 to 12 descriptors, linked by Segment descriptors
  // and ending with a Segment or Last Segment pointer
  function bit sgl_layout(tb_io io, int length, bit write, bytes_t stream, output desc_t sgl1);
    desc_t pieces[$];
    int per_segment[$];
    longint unsigned segs[$];
    longint unsigned data_slot;
    longint unsigned seg_slot;
    int placed = 0;
    int done = 0;
    int cap = length / 12 + 1;
    if (cap > 8192) cap = 8192;
    if (free_slots.size() < 2 + length / 8192 + 8) return 1'b0;
    while (done < length) begin
      int take = rng.range(1, cap);
      if (pieces.size() >= 40) take = 8192;
      if (take > length - done) take = length - done;
      if (rng.percent(4)) begin
        pieces.push_back(desc(SLOT_BASE + longint'(rng.range(0, 1 << 20)), 0, D_DATA));
        tally("SGL zero-length data blocks");
      end
      if (!write && rng.percent(15)) begin
        pieces.push_back(desc(0, take, D_BUCKET));
        tally("SGL bit buckets");
      end else begin
        longint unsigned addr;
        if (placed % 8 == 0) data_slot = take_slot(io);
        addr = data_slot + 64'h2000 * longint'(placed % 8) + longint'(rng.range(0, 8192 - take));
        pieces.push_back(desc(addr, take, D_DATA));
        if (write) for (int j = 0; j < take; j++) env.host.sw_write(addr + longint'(j), stream[done+j]);
        placed++;
        tally("SGL data blocks");
      end
      done += take;
    end
    // descriptors past the data are never used
    if (rng.percent(10)) pieces.push_back(desc(64'h0000_DEAD_0000, 512, 4'hE));

    if (pieces.size() == 1 && rng.percent(60)) begin
      sgl1 = pieces[0];
      tally("SGL1 data block or bit bucket");
      return 1'b1;
    end
    for (int left = pieces.size(); left > 0;) begin
      int n = rng.range(1, 12);
      if (n > left) n = left;
      per_segment.push_back(n);
      left -= n;
    end
    seg_slot = take_slot(io, 1'b1);
    foreach (per_segment[i]) begin
      if (i > 0 && i % 24 == 0) seg_slot = take_slot(io, 1'b1);
      segs.push_back(seg_slot + 64'h800 * longint'(i % 24) + 8 * longint'(rng.range(0, 31)));
    end
    begin
      int next = 0;
      bit last_type = rng.percent(70);
      foreach (per_segment[i]) begin
        for (int k = 0; k < per_segment[i]; k++) put_desc(segs[i] + 16 * longint'(k), pieces[next++]);
        if (i < per_segment.size() - 1) begin
          bit final_link = i == per_segment.size() - 2;
          int entries = per_segment[i+1] + (final_link ? 0 : 1);
          put_desc(segs[i] + 16 * longint'(per_segment[i]),
                   desc(segs[i+1], 16 * entries, final_link && last_type ? D_LAST : D_SEGMENT));
          tally(final_link && last_type ? "SGL Last Segment descriptors" : "SGL Segment descriptors");
        end
      end
      if (per_segment.size() == 1) begin
        sgl1 = desc(segs[0], 16 * per_segment[0], last_type ? D_LAST : D_SEGMENT);
        tally(last_type ? "SGL Last Segment descriptors" : "SGL Segment descriptors");
      end else begin
        sgl1 = desc(segs[0], 16 * (per_segment[0] + 1), D_SEGMENT);
        tally("SGL Segment descriptors");
      end
    end
    return 1'b1;
  endfunction

  // commands

  function int pick_bytes(int max_bytes);
    int p = rng.range(0, 99);
    int limit = p < 70 ? 4096 : p < 95 ? 32768 : max_bytes;
    if (limit > max_bytes) limit = max_bytes;
    return rng.range(1, limit);
  endfunction

  // a read, write or compare of whole blocks through PRPs or an SGL, on a plain,
  // metadata or PI namespace
  function tb_io data_cmd(tb_func_cfg c, int sqid, int max_bytes, bit ring, bit sgl, int format);
    tb_io io;
    bit write = rng.percent(50);
    logic [7:0] opcode = write ? (rng.percent(15) ? 8'h05 : 8'h01) : 8'h02;
    int pi_type = 0;
    bit blk4k;
    bit meta = format > 0;
    bit pract = 1'b0;
    int prchk = 0;
    int nsid;
    int block;
    int host_block;
    int blocks;
    int length;
    int unsigned ilbrt = 32'(rng.next());
    logic [15:0] lbat = 16'(rng.next());
    logic [15:0] lbatm = rng.percent(50) ? 16'hFFFF : 16'(rng.next());
    longint unsigned nsze;
    longint unsigned slba;
    int offset = 0;
    int list_offset = 0;
    int bad = 0;
    bytes_t stream;
    longint unsigned prp1 = 0;
    longint unsigned prp2 = 0;
    desc_t sgl1;
    logic [511:0] s;
    int page = 4096 << c.mps;

    if (meta) begin
      pi_type = format - 1;
      blk4k = rng.percent(40);
      nsid = PI_NS_FIRST + 2 * pi_type + int'(blk4k) + 1;
      nsze = PI_NSZE;
      pract = rng.percent(50);
      prchk = rng.range(0, 7);
    end else begin
      blk4k = attached(c, 1) && rng.percent(25);
      nsid = blk4k ? 2 : 1;
      nsze = blk4k ? 64'h8_0000 : 64'h40_0000;
    end
    block = blk4k ? 4096 : 512;
    host_block = meta && !(pi_type > 0 && pract) ? block + 8 : block;
    blocks = (pick_bytes(max_bytes) + host_block - 1) / host_block;
    if (meta && blocks > 16) blocks = rng.range(1, 16);
    length = blocks * host_block;
    slba = longint'(rng.next() % (nsze - longint'(blocks)));

    io = new_io(c.func, sqid);
    host_stream(write ? length : 0, io.cid, write && pi_type > 0 && !pract ? block : 0, pi_type,
                ilbrt, lbat, stream);
    if (sgl) begin
      if (!sgl_layout(io, length, write, stream, sgl1)) begin
        release_io(io);
        sq_cid[key(c.func, sqid)]--;
        return null;
      end
      prp1 = sgl1[63:0];
      prp2 = sgl1[127:64];
      tally(write ? "SGL writes" : "SGL reads");
    end else begin
      if (rng.percent(50)) offset = 4 * rng.range(0, page / 4 - 1);
      list_offset = draw_list_offset(c.mps, length, offset);
      if (!meta) bad = rng.percent(1) ? 1 : rng.percent(1) ? 2 : 0;
      if (!prp_layout(io, c.mps, length, offset, list_offset, bad, write, stream, prp1, prp2)) begin
        release_io(io);
        sq_cid[key(c.func, sqid)]--;
        return null;
      end
      tally($sformatf("PRP commands at MPS %0d", c.mps));
    end
    if (meta)
      tally($sformatf("%s %s B PRACT %0d, %s", pi_type > 0 ? $sformatf("PI type %0d", pi_type) :
                      "metadata without PI", blk4k ? "4096" : "512", pract, write ? "H2B" : "B2H"));
    if (prchk != 0 && pi_type > 0) tally($sformatf("PI commands with PRCHK %03b", prchk));

    s = base.sqe(opcode, io.cid, nsid, prp1, prp2, 32'(slba), 32'(slba >> 32),
                 (blocks - 1) | int'(pract) << 29 | prchk << 26, sgl ? 1 : 0);
    s[479:448] = ilbrt;
    s[511:480] = {lbatm, lbat};
    post_io(io, s, ring);
    return io;
  endfunction

  // Dataset Management ranges, or a vendor opcode moving a dword count given in CDW10
  function tb_io vendor_cmd(tb_func_cfg c, int sqid, bit ring);
    bit dsm = rng.percent(50);
    bit to_host = !dsm && rng.percent(50);
    int length = dsm ? 16 * rng.range(1, 16) : 4 * rng.range(1, 4096);
    int page = 4096 << c.mps;
    int offset = rng.percent(50) ? 4 * rng.range(0, page / 4 - 1) : 0;
    tb_io io = new_io(c.func, sqid);
    bytes_t stream;
    longint unsigned prp1;
    longint unsigned prp2;
    if (!to_host) host_stream(length, io.cid, 0, 0, 0, 0, stream);
    if (!prp_layout(io, c.mps, length, offset, draw_list_offset(c.mps, length, offset), 0, !to_host,
                    stream, prp1, prp2)) begin
      release_io(io);
      sq_cid[key(c.func, sqid)]--;
      return null;
    end
    tally(dsm ? "Dataset Management" : "vendor commands with data");
    post_io(io, base.sqe(dsm ? 8'h09 : to_host ? 8'h82 : 8'h81, io.cid, 1, prp1, prp2,
                         dsm ? length / 16 - 1 : length / 4), ring);
    return io;
  endfunction

  function tb_io full_cmd(tb_func_cfg c, int sqid, int max_bytes, bit ring);
    int r = rng.range(0, 99);
    if (r < 36) return data_cmd(c, sqid, max_bytes, ring, 1'b0, 0);
    if (r < 54) return data_cmd(c, sqid, max_bytes, ring, 1'b1, 0);
    if (r < 80) return data_cmd(c, sqid, max_bytes, ring, rng.percent(30), rng.range(1, 4));
    if (r < 85) return vendor_cmd(c, sqid, ring);
    if (r < 92) begin
      tally("commands refused at parse");
      return refused_cmd(c, sqid, ring);
    end
    tally("commands without data");
    if (r < 95) return plain(c.func, sqid, 8'h08, 1, rng.range(0, 100000), 0, rng.range(0, 255), ring);
    return plain(c.func, sqid, rng.percent(50) ? 8'h00 : 8'h80, 1, 0, 0, 0, ring);
  endfunction

  // bring-up and settings

  function tb_func_cfg full_cfg(int func, int max_sq, int max_cq, int max_size);
    tb_func_cfg c = random_cfg(func, max_sq, max_cq, max_size);
    c.mps = rng.range(0, 4);
    for (int k = PI_NS_FIRST; k < PI_NS_FIRST + 8; k++) c.ns_attached.push_back(k);
    return c;
  endfunction

  // metadata without PI, then PI types 1 to 3, each at 512 and 4096 bytes
  task automatic pi_namespaces();
    for (int t = 0; t < 4; t++)
    for (int b = 0; b < 2; b++)
    ctl_ok(CTL_NS_FORMAT, 0, PI_NS_FIRST + 2 * t + b, PI_NSZE, 1 | b << 1 | t << 2 | 1 << 4);
  endtask

  // Interrupt Coalescing for the function, then Interrupt Vector Configuration of a few vectors
  task automatic coalescing(int func);
    int threshold = rng.range(0, 7);
    int time_ticks = rng.range(0, 3);
    set_feature(func, 8, threshold | time_ticks << 8);
    tally($sformatf("coalescing settings with time %0d", time_ticks));
    repeat (rng.range(0, 2)) begin
      bit disabled = rng.percent(40);
      set_feature(func, 9, rng.range(1, 3) | int'(disabled) << 16);
      tally(disabled ? "vectors with coalescing disabled" : "vectors with coalescing enabled");
    end
  endtask

  // queues of the function made again through admin commands
  task automatic make_queues(tb_func_cfg c, int cqs[$]);
    foreach (cqs[i]) begin
      int q = cqs[i];
      create_cq(c.func, q, c.cq_size[q], c.cq_vector[q], c.cq_ien[q]);
      env.sw.cqs[env.sw.key(c.func, q)].poll_period = rng.range(1, 120);
      foreach (c.sq_ids[k]) begin
        int s = c.sq_ids[k];
        if (c.sq_cq[s] == q) create_sq(c.func, s, c.sq_size[s], q, c.sq_class[s]);
      end
    end
  endtask

  task automatic wait_bar_clear(int func);
    bit pending;
    do begin
      pending = env.bar.busy_with(func);
      if (pending) @(posedge env.sys.clk);
    end while (pending && !tb_ocn_check_pkg::failed);
  endtask

  // commands of the function, or of some of its SQs, that will get no CQE; their memory
  // is released once the block can no longer touch it
  function void drop_commands(int func, bit every, int sqs[$], ref tb_io gone[$]);
    longint keys[$];
    drain();
    foreach (inflight[k]) begin
      bit hit = inflight[k].func == func && every;
      foreach (sqs[i]) if (inflight[k].func == func && inflight[k].sqid == sqs[i]) hit = 1'b1;
      if (hit) keys.push_back(k);
    end
    foreach (keys[i]) begin
      gone.push_back(inflight[keys[i]]);
      sq_out[key(func, inflight[keys[i]].sqid)]--;
      inflight.delete(keys[i]);
      lost++;
    end
  endfunction

  task automatic wait_ready(int func);
    int unsigned csts;
    int polls = 0;
    do begin
      env.read32(func, 32'h1C, csts);
      if (++polls > 500) begin
        tb_fail($sformatf("CSTS.RDY of function %0d not set after %0d reads", func, polls));
        return;
      end
    end while (!csts[0] && !tb_ocn_check_pkg::failed);
  endtask

  function int resets_done(int func);
    int n = 0;
    foreach (env.fw.evt_log[i])
    if (int'(env.fw.evt_log[i].func) == func && env.fw.evt_log[i].etype == EVT_RESET_DONE) n++;
    return n;
  endfunction

  // controller reset or FLR under traffic, then the driver's bring-up again with a
  // fresh page size
  task automatic reset_func(int func, bit flr);
    tb_func_cfg c = cfgs[func];
    tb_io gone[$];
    int none[$];
    int done_before = resets_done(func);
    int keys[$];
    string what = "controller reset";
    if (flr) what = "FLR";
    // half the time the back end first sits on the function's commands, and its flush
    // marker lets them go
    if (rng.percent(50)) begin
      env.be.hold_func[func] = 1'b1;
      busy[func] = 1'b0;
      env.cycles(rng.range(500, 3000));
      busy[func] = 1'b1;
      tally($sformatf("commands held at the back end at %ss", what),
            env.be.held_of(func));
    end
    wait_bar_clear(func);
    foreach (env.sw.sqs[k]) if (env.sw.sqs[k].func == func) keys.push_back(k);
    foreach (keys[i]) env.sw.sqs.delete(keys[i]);
    keys.delete();
    foreach (env.sw.cqs[k]) if (env.sw.cqs[k].func == func) keys.push_back(k);
    foreach (keys[i]) env.sw.cqs.delete(keys[i]);
    drop_commands(func, 1'b1, none, gone);
    $display("tb: %s of function %0d at cycle %0d with %0d commands outstanding",
             what, func, env.cycle, gone.size());
    tally({what, "s"});
    tally($sformatf("commands outstanding at %ss", what),
          gone.size());

    if (flr) begin
      ctl_rc_e rc;
      env.fw.ctl(CTL_FLR, func, 0, 0, 0, rc);
      check(rc == CR_OK, $sformatf("FLR of function %0d answered %s", func, rc.name()));
    end else begin
      void'(env.bar.write32(func, 32'h14, cc_of[func] & ~32'h1));
      while (resets_done(func) == done_before && !tb_ocn_check_pkg::failed) @(posedge env.sys.clk);
      @(posedge env.sys.clk);
    end
    foreach (gone[i]) release_io(gone[i]);

    // the admin queues again, from the registers an FLR cleared
    c.mps = rng.range(0, 4);
    cc_of[func] = (c.wrr ? CC_WRR : CC_RR) | c.mps << 7;
    void'(env.sw.add_sq(func, 0, asq(func), 64));
    void'(env.sw.add_cq(func, 0, acq(func), 64));
    env.write32(func, 32'h24, 32'h003F_003F);
    env.write64(func, 32'h28, asq(func));
    env.write64(func, 32'h30, acq(func));
    if (flr) begin
      msix_entry(func, 0);
      foreach (c.cq_ids[k]) if (c.cq_ien[c.cq_ids[k]]) msix_entry(func, c.cq_vector[c.cq_ids[k]]);
    end
    env.write32(func, 32'h14, cc_of[func]);
    wait_ready(func);
    make_queues(c, c.cq_ids);
    env.sw.post(func, 0, base.sqe(8'h0C, base.new_cid(), 0, 0, 0));
    busy[func] = 1'b0;
    owned[func] = 1'b0;
    tasks_running--;
  endtask

  // a delete waits for every command of its SQs, so the function's late holds end first
  function void release_late(int func);
    longint keep[$];
    foreach (late_keys[i])
    if (int'(late_keys[i] >> 32) == func) env.be.hold_key.delete(late_keys[i]);
    else keep.push_back(late_keys[i]);
    late_keys = keep;
    if (!env.be.hold_func.exists(func)) env.be.release_func(func);
  endfunction

  // invalid doorbells of a function that no reset or delete owns: a queue that
  // does not exist, or an SQ tail or CQ head not below the size
  function void bad_doorbell(int func);
    tb_func_cfg c = cfgs[func];
    int kind = rng.range(0, 3);
    int qid;
    int value;
    int unsigned offset;
    case (kind)
      0, 1: begin
        qid = c.qcount + rng.range(1, 8);
        value = rng.range(0, 15);
      end
      2: begin
        qid = c.sq_ids[rng.range(0, c.sq_ids.size() - 1)];
        value = c.sq_size[qid] + rng.range(0, 64);
      end
      default: begin
        qid = c.cq_ids[rng.range(0, c.cq_ids.size() - 1)];
        value = c.cq_size[qid] + rng.range(0, 64);
      end
    endcase
    offset = 32'h1000 + 8 * qid + (kind == 1 || kind == 3 ? 4 : 0);
    void'(env.bar.write32(func, offset, value));
    tally(kind < 2 ? "doorbells of missing queues" : "doorbells not below the queue size");
  endfunction

  // SQs deleted with commands outstanding, the CQ too at random, and all made again
  task automatic delete_queues(int func);
    tb_func_cfg c = cfgs[func];
    int cq = c.sq_cq[c.sq_ids[rng.range(0, c.sq_ids.size() - 1)]];
    bit with_cq = rng.percent(50);
    int sqs[$];
    int cqs[$];
    tb_io gone[$];
    foreach (c.sq_ids[k]) if (c.sq_cq[c.sq_ids[k]] == cq) sqs.push_back(c.sq_ids[k]);
    if (!with_cq && sqs.size() > 1) begin
      int keep = sqs[rng.range(0, sqs.size() - 1)];
      sqs.delete();
      sqs.push_back(keep);
    end
    release_late(func);
    // half the time the delete waits for commands held at the back end
    if (rng.percent(50)) begin
      env.be.hold_func[func] = 1'b1;
      busy[func] = 1'b0;
      env.cycles(rng.range(500, 3000));
      busy[func] = 1'b1;
      tally("commands held at the back end at SQ deletes", env.be.held_of(func));
      fork
        begin
          env.cycles(rng.range(200, 2000));
          env.be.release_func(func);
        end
      join_none
    end
    wait_bar_clear(func);
    foreach (sqs[i]) begin
      tally("SQ deletes");
      tally("commands outstanding at SQ deletes", sq_out[key(func, sqs[i])]);
      $display("tb: SQ %0d of function %0d deleted at cycle %0d with %0d commands outstanding",
               sqs[i], func, env.cycle, sq_out[key(func, sqs[i])]);
      base.admin_ok(func, base.sqe(8'h00, base.new_cid(), 0, 0, 0, sqs[i]));
      env.sw.remove_sq(func, sqs[i]);
    end

    // every CQE of the deleted SQs is in the CQ by now
    if (env.sw.cqs.exists(env.sw.key(func, cq))) env.sw.poll(env.sw.cqs[env.sw.key(func, cq)], env.cycle);
    drop_commands(func, 1'b0, sqs, gone);
    foreach (gone[i]) release_io(gone[i]);

    if (with_cq) begin
      tally("CQ deletes");
      base.admin_ok(func, base.sqe(8'h04, base.new_cid(), 0, 0, 0, cq));
      env.sw.remove_cq(func, cq);
      cqs.push_back(cq);
      make_queues(c, cqs);
    end else begin
      foreach (sqs[i]) create_sq(func, sqs[i], c.sq_size[sqs[i]], cq, c.sq_class[sqs[i]]);
    end
    busy[func] = 1'b0;
    owned[func] = 1'b0;
    tasks_running--;
  endtask

  // forked tasks take their values as arguments, copied when they start
  task automatic abort_cmd(tb_bar_op doorbell, int func, int sqid, int cid);
    ctl_rc_e rc;
    env.wait_op(doorbell);
    env.fw.ctl(CTL_ABORT, func, sqid, longint'(cid), 0, rc);
    tally($sformatf("aborts answered %s", rc.name()));
    abort_out.delete(key(func, sqid));
  endtask

  task automatic run_event(int kind, int func);
    $display("tb: event %0d on function %0d at cycle %0d", kind, func, env.cycle);
    case (kind)
      0: reset_func(func, 1'b0);
      1: reset_func(func, 1'b1);
      2: delete_queues(func);
      default: coalescing_change(func);
    endcase
  endtask

  task automatic coalescing_change(int func);
    coalescing(func);
    busy[func] = 1'b0;
    owned[func] = 1'b0;
    tasks_running--;
  endtask

  function void drain_counted();
    foreach (env.sw.fresh[i])
    if (env.sw.fresh[i].cqid != 0) begin
      status_t st = env.sw.fresh[i].status;
      tally($sformatf("CQEs with status %0h/%02hh", st.sct, st.sc));
    end
    drain();
  endfunction

  // the test

  task automatic t_random_full(int seed);
    int shape = seed % 3;
    int nfunc;
    int max_sq;
    int max_cq;
    int max_size;
    int total;
    int depth;
    int max_bytes;
    int events;
    int next_event = 0;
    int kinds[$] = '{0, 0, 0, 1, 1, 1, 2, 2, 2, 2, 3, 3};
    int order[64];
    tb_func_cfg list[$];
    rng = new(longint'(seed) + 64'h5EED_0000);

    case (shape)
      1: begin
        nfunc = 12;
        max_sq = 2;
        max_cq = 2;
        max_size = 64;
        total = 450;
        depth = 96;
        max_bytes = 65536;
      end
      2: begin
        nfunc = 32;
        max_sq = 2;
        max_cq = 1;
        max_size = 32;
        total = 450;
        depth = 128;
        max_bytes = 32768;
      end
      default: begin
        nfunc = 5;
        max_sq = 3;
        max_cq = 2;
        max_size = 256;
        total = 350;
        depth = 64;
        max_bytes = 262144;
      end
    endcase
    // three controller resets, three FLRs, four deletes and two coalescing changes, in random order
    events = kinds.size();
    for (int i = events - 1; i > 0; i--) begin
      int k = rng.range(0, i);
      int t = kinds[i];
      kinds[i] = kinds[k];
      kinds[k] = t;
    end
    $display("tb: random traffic over every feature, seed %0d, %0d functions, %0d commands", seed,
             nfunc, total);
    env.watchdog = 1_000_000;
    env.sw.default_poll = 16;
    if ($test$plusargs("BAR_STRESS")) env.bar.set_stress(1'b1);

    foreach (order[i]) order[i] = i;
    for (int i = 63; i > 0; i--) begin
      int k = rng.range(0, i);
      int t = order[i];
      order[i] = order[k];
      order[k] = t;
    end
    for (int i = 0; i < nfunc; i++) list.push_back(full_cfg(order[i], max_sq, max_cq, max_size));
    foreach (list[i]) begin
      cc_of[list[i].func] = (list[i].wrr ? CC_WRR : CC_RR) | list[i].mps << 7;
      tally($sformatf("functions enabled at MPS %0d", list[i].mps));
    end

    env.be.random = 1'b1;
    env.be.delay_max = 300;
    env.be.split_max = 4;
    env.be.err_pct = 3;
    env.be.reject_pct = 2;
    env.be.gap_pct = 10;
    env.be.bad_buf_pct = 1;
    env.be.pi_spoil_pct = 3;
    with_admin_data = 1'b1;
    slot_pool();
    pi_namespaces();
    // a short coalescing tick, so timers run out within the test
    ctl_ok(CTL_TICK, 0, 0, rng.range(400, 3000));
    setup(list);
    if (tb_ocn_check_pkg::failed) return;

    foreach (funcs[i]) begin
      int f = funcs[i];
      if (rng.percent(40))
        ctl_ok(CTL_TAG_PART, f, 0, longint'(rng.range(0, IO_POOL / nfunc)) |
                                       longint'(rng.range(8, 600)) << 16);
      ctl_ok(CTL_FETCH_WEIGHT, f, 0, rng.range(1, 8));
      ctl_ok(CTL_DMA_WEIGHT, f, 0, rng.range(4096, 65536));
      if (rng.percent(30)) ctl_ok(CTL_FETCH_LIMIT, f, 0, rng.range(1, 32));
      if (rng.percent(60)) coalescing(f);
      env.sw.post(f, 0, base.sqe(8'h0C, base.new_cid(), 0, 0, 0));
      busy[f] = 1'b0;
      owned[f] = 1'b0;
    end
    foreach (env.sw.cqs[k]) env.sw.cqs[k].poll_period = rng.range(1, 120);

    collect();
    while ((posted < total || inflight.size() > 0 || tasks_running > 0) && !tb_ocn_check_pkg::failed)
    begin
      @(posedge env.sys.clk);
      drain_counted();
      if (env.cycle > env.watchdog - 1000) break;

      // resets, deletes and coalescing changes, spread over the run
      if (next_event < events && posted >= total * (next_event + 1) / (events + 1) && tasks_running < 2)
      begin
        int f = funcs[rng.range(0, funcs.size() - 1)];
        if (!owned[f]) begin
          int kind = kinds[next_event++];
          owned[f] = 1'b1;
          busy[f] = 1'b1;
          tasks_running++;
          fork
            run_event(kind, f);
          join_none
        end
      end

      if (posted >= total && late_keys.size() > 0) begin
        longint keys[$] = late_keys;
        foreach (keys[i]) release_late(int'(keys[i] >> 32));
      end

      if (posted < total && bad_doorbells < 32 && rng.range(0, 999) < 3) begin
        int f = funcs[rng.range(0, funcs.size() - 1)];
        if (!owned[f] && !busy[f]) begin
          bad_doorbell(f);
          bad_doorbells++;
        end
      end

      if (posted < total && inflight.size() < depth && rng.percent(50)) begin
        tb_func_cfg c = cfgs[funcs[rng.range(0, funcs.size() - 1)]];
        int q = c.sq_ids[rng.range(0, c.sq_ids.size() - 1)];
        int room = c.sq_size[q] - 1 - sq_out[key(c.func, q)];
        int n = rng.range(1, room < 4 ? room : 4);
        int made = 0;
        tb_io last_io;
        if (busy[c.func]) continue;
        for (int k = 0; k < n && room > 0; k++) begin
          tb_io io = full_cmd(c, q, max_bytes, 1'b0);
          if (io == null) break;
          made++;
          last_io = io;
        end
        // now and then the last command stays at the back end until every command is posted
        if (made > 0 && posted < total / 2 && late_keys.size() < 6 && c.sq_size[q] >= 8 &&
            rng.percent(10)) begin
          longint k = tb_be::cmd_key(c.func, q, last_io.cid);
          env.be.hold_key[k] = 1'b1;
          late_keys.push_back(k);
          tally("commands held at the back end until late");
        end
        // an abort right behind the doorbell, often ahead of the fetch
        if (made > 0) begin
          tb_bar_op op = env.sw.ring_sq(c.func, q);
          if (!abort_out.exists(key(c.func, q)) && rng.percent(6)) begin
            int cid = rng.percent(70) ? last_io.cid : (last_io.cid - rng.range(1, 8)) & 16'hFFFF;
            abort_out[key(c.func, q)] = 1'b1;
            fork
              abort_cmd(op, c.func, q, cid);
            join_none
          end
        end
      end
    end
    $display("tb: random traffic posted %0d, completed %0d, %0d lost to deletes and resets", posted,
             completed, lost);
    while (abort_out.size() > 0 && !tb_ocn_check_pkg::failed) @(posedge env.sys.clk);
    // the AER posted at the end of a late reset may reach firmware after this point
    wait_done();
    repeat (3) begin
      env.cycles(2000);
      env.fw.release_aers();
    end
    finish();
    check(completed + lost == posted, $sformatf(
          "%0d commands posted, %0d completed and %0d lost to deletes and resets", posted, completed,
          lost));
    foreach (funcs[i])
    for (int v = 0; v < 4; v++) tally("MSI-X writes", ocn_model_msix_sent(funcs[i], v));
    tally("PRP lists entered in the last 8 entries and chained", 0);
    tally("commands with PRP lists", 0);
    foreach (count[what]) $display("tb: count %s: %0d", what, count[what]);
    check(20 * count["PRP lists entered in the last 8 entries and chained"] >= count["commands with PRP lists"],
          $sformatf("%0d of %0d commands with PRP lists entered the list in the last 8 entries and chained",
                    count["PRP lists entered in the last 8 entries and chained"],
                    count["commands with PRP lists"]));
    $display("tb: random traffic done at cycle %0d: %0d commands, %0d transfers, %0d flushes",
             env.cycle, completed, env.be.xfer_count, env.be.flush_count);
  endtask

endclass
