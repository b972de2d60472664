// many functions and queues: random traffic and the directed isolation and arbitration tests
class tb_ocn_tests_traffic;
  tb_ocn_tests base;
  tb_ocn_env env;
  tb_rng rng;
  tb_host_monitor mon;

  tb_func_cfg cfgs[int];
  int funcs[$];
  tb_io inflight[longint];
  int sq_out[int];
  int sq_cid[int];
  longint unsigned free_pages[$];
  longint unsigned free_lists[$];
  int bad_lists;
  longint posted;
  longint completed;
  int bring_up_left;

  // host memory map
  localparam longint unsigned ADM_BASE = 64'h0100_0000;
  localparam longint unsigned IOSQ_BASE = 64'h0200_0000;
  localparam longint unsigned IOCQ_BASE = 64'h1200_0000;
  localparam longint unsigned DATA_POOL = 64'h4000_0000;
  localparam int DATA_PAGES = 2048;
  localparam longint unsigned LIST_POOL = 64'h4800_0000;
  localparam int LIST_PAGES = 512;
  localparam longint unsigned BAD_READ_PAGE = 64'h4F00_0000;
  localparam longint unsigned BAD_WRITE_PAGE = 64'h4F00_1000;
  localparam longint unsigned BAD_LIST_BASE = 64'h4F10_0000;
  localparam int BAD_LISTS_MAX = 12;
  localparam longint unsigned MSIX_ADDR = 64'hFD00_0000;
  localparam int unsigned CC_RR = 32'h0046_0001;
  localparam int unsigned CC_WRR = 32'h0046_0801;
  localparam int IO_POOL = 4096 - 6 * 64;

  function new(tb_ocn_tests base);
    this.base = base;
    this.env = base.env;
    this.rng = new(1);
    this.mon = new(env.host.vif, DATA_POOL, 64'h5000_0000);
    this.bad_lists = 0;
    this.posted = 0;
    this.completed = 0;
  endfunction

  function bit known(string name);
    case (name)
      "top_func_views", "top_ns_isolation", "top_fetch_drr", "top_fetch_classes", "top_arb_burst",
          "top_wrr_charge", "top_tag_partition", "top_tag_full_depth", "top_dma_drr",
          "top_isolation":
      return 1'b1;
      default: return name.len() > 11 && name.substr(0, 10) == "top_random_";
    endcase
  endfunction

  task automatic run(string name);
    fork
      mon.run();
    join_none
    case (name)
      "top_func_views": t_func_views();
      "top_ns_isolation": t_ns_isolation();
      "top_fetch_drr": t_fetch_drr();
      "top_fetch_classes": t_fetch_classes();
      "top_arb_burst": t_arb_burst();
      "top_wrr_charge": t_wrr_charge();
      "top_tag_partition": t_tag_partition();
      "top_tag_full_depth": t_tag_full_depth();
      "top_dma_drr": t_dma_drr();
      "top_isolation": t_isolation();
      default: t_random(name.substr(11, name.len() - 1).atoi());
    endcase
  endtask

  // addresses

  function longint unsigned asq(int func);
    return ADM_BASE + 64'h2000 * longint'(func);
  endfunction

  function longint unsigned acq(int func);
    return ADM_BASE + 64'h2000 * longint'(func) + 64'h1000;
  endfunction

  function longint unsigned iosq(int func, int qid);
    return IOSQ_BASE + 64'h40_0000 * longint'(func) + 64'h4_0000 * longint'(qid - 1);
  endfunction

  function longint unsigned iocq(int func, int qid);
    return IOCQ_BASE + 64'h10_0000 * longint'(func) + 64'h1_0000 * longint'(qid - 1);
  endfunction

  function int key(int func, int qid);
    return func * 65536 + qid;
  endfunction

  function void check(bit condition, string text);
    if (!condition) tb_fail(text);
  endfunction

  // bring-up

  task automatic func_res(int func, int qbase, int qcount, int vbase, int vcount);
    ctl_rc_e rc;
    env.fw.ctl(CTL_FUNC_RES, func, 0,
               longint'(qbase) | longint'(qcount) << 16 | longint'(vbase) << 32 |
                   longint'(vcount) << 48, 0, rc);
    check(rc == CR_OK, $sformatf("resource range of function %0d answered %s", func, rc.name()));
  endtask

  task automatic ctl_ok(ctl_op_e op, int func, int index, longint unsigned arg0,
                        longint unsigned arg1 = 0);
    ctl_rc_e rc;
    env.fw.ctl(op, func, index, arg0, arg1, rc);
    check(rc == CR_OK, $sformatf("%s for function %0d index %0d answered %s", op.name(), func, index,
                                 rc.name()));
  endtask

  task automatic msix_entry(int func, int vector, bit masked = 1'b0);
    int unsigned entry = 32'h8000 + 16 * vector;
    env.write32(func, entry, 32'(MSIX_ADDR) + 32'h4000 * func + 16 * vector);
    env.write32(func, entry + 4, 0);
    env.write32(func, entry + 8, (func << 16) | vector);
    env.write32(func, entry + 12, 32'(masked));
  endtask

  task automatic enable_func(int func, int unsigned cc = CC_RR);
    int unsigned csts;
    int polls = 0;
    void'(env.sw.add_sq(func, 0, asq(func), 32));
    void'(env.sw.add_cq(func, 0, acq(func), 32));
    env.write32(func, 32'h24, 32'h001F_001F);
    env.write64(func, 32'h28, asq(func));
    env.write64(func, 32'h30, acq(func));
    msix_entry(func, 0);
    env.write32(func, 32'h14, cc);
    do begin
      env.read32(func, 32'h1C, csts);
      if (++polls > 500) begin
        tb_fail($sformatf("CSTS.RDY of function %0d not set after %0d reads", func, polls));
        return;
      end
    end while (!csts[0]);
  endtask

  task automatic create_cq(int func, int qid, int size, int vector, bit ien = 1'b1);
    void'(env.sw.add_cq(func, qid, iocq(func, qid), size));
    base.admin_ok(func, base.sqe(8'h05, base.new_cid(), 0, iocq(func, qid), 0,
                                 qid | (size - 1) << 16, 1 | int'(ien) << 1 | vector << 16));
  endtask

  task automatic create_sq(int func, int qid, int size, int cqid, int prio = 0);
    void'(env.sw.add_sq(func, qid, iosq(func, qid), size));
    sq_out[key(func, qid)] = 0;
    if (!sq_cid.exists(key(func, qid))) sq_cid[key(func, qid)] = 0;
    base.admin_ok(func, base.sqe(8'h01, base.new_cid(), 0, iosq(func, qid), 0,
                                 qid | (size - 1) << 16, 1 | prio << 1 | cqid << 16));
  endtask

  task automatic set_feature(int func, int fid, int unsigned value);
    base.admin_ok(func, base.sqe(8'h09, base.new_cid(), 0, 0, 0, fid, value));
  endtask

  task automatic namespaces();
    // 512 B blocks, 4 KB blocks, a small one for range errors, one attached nowhere
    ctl_ok(CTL_NS_FORMAT, 0, 0, 64'h40_0000, 64'h1);
    ctl_ok(CTL_NS_FORMAT, 0, 1, 64'h8_0000, 64'h3);
    ctl_ok(CTL_NS_FORMAT, 0, 2, 64'h800, 64'h1);
    ctl_ok(CTL_NS_FORMAT, 0, 3, 64'h1000, 64'h1);
  endtask

  // queues, vectors and settings of one function, as its driver would set them up
  task automatic bring_up(tb_func_cfg c);
    enable_func(c.func, c.wrr ? CC_WRR : CC_RR);
    foreach (c.ns_attached[i]) ctl_ok(CTL_NS_ATTACH, c.func, c.ns_attached[i], 1);
    set_feature(c.func, 7, 32'h000F_000F);
    set_feature(c.func, 1, c.arb);
    foreach (c.cq_ids[i]) begin
      int q = c.cq_ids[i];
      if (c.cq_ien[q]) msix_entry(c.func, c.cq_vector[q]);
      create_cq(c.func, q, c.cq_size[q], c.cq_vector[q], c.cq_ien[q]);
    end
    foreach (c.sq_ids[i]) begin
      int q = c.sq_ids[i];
      create_sq(c.func, q, c.sq_size[q], c.sq_cq[q], c.sq_class[q]);
    end
  endtask

  task automatic bring_up_one(tb_func_cfg c);
    bring_up(c);
    bring_up_left--;
  endtask

  task automatic bring_up_all();
    bring_up_left = funcs.size();
    foreach (funcs[i]) begin
      automatic tb_func_cfg c = cfgs[funcs[i]];
      fork
        bring_up_one(c);
      join_none
    end
    while (bring_up_left > 0 && !tb_ocn_check_pkg::failed) @(posedge env.sys.clk);
  endtask

  // a function with one CQ and the given SQs on it, all of one size
  function tb_func_cfg simple_cfg(int func, int nsq, int size, int cq_size = 0);
    tb_func_cfg c = new;
    c.func = func;
    c.qbase = func * 16;
    c.qcount = 16;
    c.vbase = func * 16;
    c.vcount = 16;
    c.wrr = 1'b0;
    c.arb = 32'h0000_0007;
    c.cq_ids.push_back(1);
    c.cq_size[1] = cq_size > 0 ? cq_size : 4096;
    c.cq_vector[1] = 1;
    c.cq_ien[1] = 1'b1;
    for (int q = 1; q <= nsq; q++) begin
      c.sq_ids.push_back(q);
      c.sq_size[q] = size;
      c.sq_cq[q] = 1;
      c.sq_class[q] = 0;
    end
    c.ns_attached.push_back(0);
    c.ns_attached.push_back(1);
    c.ns_attached.push_back(2);
    return c;
  endfunction

  task automatic setup(tb_func_cfg list[$]);
    funcs.delete();
    foreach (list[i]) begin
      cfgs[list[i].func] = list[i];
      funcs.push_back(list[i].func);
    end
    // function 0 starts with every queue and vector, so it is always narrowed
    if (!cfgs.exists(0)) func_res(0, 1008, 16, 1008, 16);
    foreach (funcs[i]) begin
      tb_func_cfg c = cfgs[funcs[i]];
      func_res(c.func, c.qbase, c.qcount, c.vbase, c.vcount);
    end
    namespaces();
    bring_up_all();
  endtask

  // data pages and list pages

  function void pools();
    free_pages.delete();
    free_lists.delete();
    for (int i = 0; i < DATA_PAGES; i++) free_pages.push_back(DATA_POOL + 64'h1000 * longint'(i));
    for (int i = 0; i < LIST_PAGES; i++) free_lists.push_back(LIST_POOL + 64'h1000 * longint'(i));
  endfunction

  function int pages_needed(int offset, int length);
    return length <= 4096 - offset ? 1 : 1 + (length - (4096 - offset) + 4095) / 4096;
  endfunction

  function int lists_needed(int entries, int list_offset);
    int n = 1;
    int slots = (4096 - list_offset) / 8;
    while (entries > slots) begin
      entries -= slots - 1;
      slots = 512;
      n++;
    end
    return n;
  endfunction

  function void release_io(tb_io io);
    foreach (io.pages[i])
    if (io.pages[i] >= DATA_POOL && io.pages[i] < DATA_POOL + 64'h1000 * DATA_PAGES)
      free_pages.push_back(io.pages[i]);
    foreach (io.lists[i])
    if (io.lists[i] >= LIST_POOL && io.lists[i] < LIST_POOL + 64'h1000 * LIST_PAGES)
      free_lists.push_back(io.lists[i] & ~64'hFFF);
  endfunction

  // PRP entries and host data of one command; bad 1 puts an erroring page in the
  // data, bad 2 an erroring first list page
  function bit attach_data(tb_io io, int length, int offset, int list_offset, bit write, int bad,
                           output longint unsigned prp1, output longint unsigned prp2);
    int npages = pages_needed(offset, length);
    int nlists = npages > 2 ? lists_needed(npages - 1, list_offset) : 0;
    int done = 0;
    if (npages > free_pages.size() || nlists > free_lists.size()) return 1'b0;
    if (bad == 2 && (nlists == 0 || bad_lists >= BAD_LISTS_MAX)) bad = 0;
    repeat (npages) io.pages.push_back(free_pages.pop_front());
    for (int i = 0; i < nlists; i++) begin
      longint unsigned page;
      if (i == 0 && bad == 2) begin
        page = BAD_LIST_BASE + 64'h1000 * longint'(bad_lists++);
        env.host.add_error(page, 4096, 1'b1, 1'b0);
      end else page = free_lists.pop_front();
      io.lists.push_back(i == 0 ? page + longint'(list_offset) : page);
    end
    if (bad == 1) io.pages[npages/2] = write ? BAD_READ_PAGE : BAD_WRITE_PAGE;
    base.make_prps(io.pages, offset, length, io.lists, prp1, prp2);
    if (write)
      foreach (io.pages[i]) begin
        int start = i == 0 ? offset : 0;
        int take = 4096 - start < length - done ? 4096 - start : length - done;
        if (take <= 0) break;
        if (io.pages[i] != BAD_READ_PAGE)
          env.host.sw_pattern(io.pages[i] + longint'(start), take, io.cid);
        done += take;
      end
    return 1'b1;
  endfunction

  function tb_io new_io(int func, int sqid);
    tb_io io = new;
    io.func = func;
    io.sqid = sqid;
    sq_cid[key(func, sqid)] = (sq_cid[key(func, sqid)] + 1) % 65536;
    io.cid = sq_cid[key(func, sqid)];
    return io;
  endfunction

  function void post_io(tb_io io, logic [511:0] s, bit ring);
    io.post_cycle = env.cycle;
    inflight[tb_be::cmd_key(io.func, io.sqid, io.cid)] = io;
    sq_out[key(io.func, io.sqid)]++;
    posted++;
    env.sw.post(io.func, io.sqid, s, ring);
  endfunction

  // a read or write of whole blocks; returns null when pages have run out
  function tb_io rw(int func, int sqid, bit write, int nsid, longint unsigned slba, int blocks,
                    int block_size, int offset = 0, int list_offset = 0, bit ring = 1'b1,
                    int bad = 0, logic [7:0] opcode = 8'h00);
    tb_io io = new_io(func, sqid);
    longint unsigned prp1;
    longint unsigned prp2;
    if (!attach_data(io, blocks * block_size, offset, list_offset, write, bad, prp1, prp2)) begin
      sq_cid[key(func, sqid)]--;
      return null;
    end
    if (opcode == 8'h00) opcode = write ? 8'h01 : 8'h02;
    post_io(io, base.sqe(opcode, io.cid, nsid, prp1, prp2, 32'(slba), 32'(slba >> 32), blocks - 1),
            ring);
    return io;
  endfunction

  // a command without data
  function tb_io plain(int func, int sqid, logic [7:0] opcode, int nsid, int unsigned cdw10 = 0,
                       int unsigned cdw11 = 0, int unsigned cdw12 = 0, bit ring = 1'b1,
                       longint unsigned prp1 = 0, int psdt = 0);
    tb_io io = new_io(func, sqid);
    post_io(io, base.sqe(opcode, io.cid, nsid, prp1, 0, cdw10, cdw11, cdw12, psdt), ring);
    return io;
  endfunction

  function void ring(int func, int sqid);
    void'(env.sw.ring_sq(func, sqid));
  endfunction

  // every new CQE of an I/O queue retires its command
  function void drain();
    while (env.sw.fresh.size() > 0) begin
      tb_cqe e = env.sw.fresh.pop_front();
      longint k = tb_be::cmd_key(e.func, e.sqid, e.cid);
      if (e.cqid == 0) continue;
      if (!inflight.exists(k)) begin
        tb_fail($sformatf("CQE for function %0d sqid %0d cid %0d that the host never posted",
                          e.func, e.sqid, e.cid));
        return;
      end
      release_io(inflight[k]);
      inflight.delete(k);
      sq_out[key(e.func, e.sqid)]--;
      completed++;
    end
  endfunction

  task automatic wait_done(int limit = 2_000_000);
    int n = 0;
    while (inflight.size() > 0 && !tb_ocn_check_pkg::failed) begin
      @(posedge env.sys.clk);
      drain();
      if (++n > limit) begin
        void'(ocn_model_pending());
        tb_fail($sformatf("%0d commands without CQE after %0d cycles, waiting for: %s",
                          inflight.size(), limit, ocn_model_pending_text()));
        return;
      end
    end
  endtask

  function void collect();
    env.sw.collect = 1'b1;
    env.sw.fresh.delete();
    pools();
  endfunction

  task automatic finish();
    wait_done();
    env.be.release_all();
    env.fw.release_admin();
    env.fw.release_aers();
    env.wait_idle(400000);
  endtask

  // commands the back end received for a function
  function int be_count(int func, int sqid = -1, longint since = 0);
    int n = 0;
    foreach (env.be.cmd_log[i])
    if (env.be.cmd_log[i].kind == CM_CMD && int'(env.be.cmd_log[i].func) == func &&
        (sqid < 0 || int'(env.be.cmd_log[i].sqid) == sqid) && env.be.cmd_cycle[i] >= since)
      n++;
    return n;
  endfunction

  task automatic wait_settled(int cycles_quiet = 3000, int limit = 400000);
    int quiet = 0;
    int last = env.be.cmd_log.size();
    for (int n = 0; n < limit && quiet < cycles_quiet && !tb_ocn_check_pkg::failed; n++) begin
      @(posedge env.sys.clk);
      drain();
      if (env.be.cmd_log.size() != last) begin
        last  = env.be.cmd_log.size();
        quiet = 0;
      end else quiet++;
    end
  endtask

  // random traffic

  function int random_size(int max_size);
    int sizes[13] = '{2, 3, 4, 5, 8, 16, 17, 32, 64, 128, 256, 1024, 4096};
    int size;
    do size = sizes[rng.range(0, 12)]; while (size > max_size);
    return size;
  endfunction

  function tb_func_cfg random_cfg(int func, int max_sq, int max_cq, int max_size);
    tb_func_cfg c = new;
    int ncq = rng.range(1, max_cq);
    int nsq = rng.range(1, max_sq);
    c.func = func;
    c.qbase = func * 16;
    c.qcount = 16;
    c.vbase = func * 16;
    c.vcount = 16;
    c.wrr = rng.percent(50);
    c.arb = rng.range(0, 7) | rng.range(0, 7) << 8 | rng.range(0, 7) << 16 | rng.range(0, 7) << 24;
    for (int q = 1; q <= ncq; q++) begin
      c.cq_ids.push_back(q);
      c.cq_size[q] = random_size(max_size);
      c.cq_vector[q] = rng.range(0, 3);
      c.cq_ien[q] = rng.percent(85);
    end
    for (int q = 1; q <= nsq; q++) begin
      c.sq_ids.push_back(q);
      c.sq_size[q] = random_size(max_size);
      c.sq_cq[q] = c.cq_ids[rng.range(0, ncq - 1)];
      c.sq_class[q] = rng.range(0, 3);
    end
    c.ns_attached.push_back(0);
    c.ns_attached.push_back(2);
    if (rng.percent(70)) c.ns_attached.push_back(1);
    return c;
  endfunction

  function bit attached(tb_func_cfg c, int nsidx);
    foreach (c.ns_attached[i]) if (c.ns_attached[i] == nsidx) return 1'b1;
    return 1'b0;
  endfunction

  function int random_bytes(int max_bytes);
    int p = rng.range(0, 999);
    int limit = p < 700 ? 8192 : p < 965 ? 131072 : p < 998 ? 524288 : 2097152;
    if (limit > max_bytes) limit = max_bytes;
    if (p >= 998 && limit == 2097152) return limit;
    return rng.range(1, limit);
  endfunction

  // a command whose check at parse fails, so it never reaches the back end
  function tb_io refused_cmd(tb_func_cfg c, int sqid, bit ring);
    case (rng.range(0, 7))
      0: return plain(c.func, sqid, 8'h02, 4, 0, 0, 7, ring, DATA_POOL);
      1: return plain(c.func, sqid, 8'h01, 0, 0, 0, 7, ring, DATA_POOL);
      2: return plain(c.func, sqid, 8'h02, 201, 0, 0, 0, ring, DATA_POOL);
      3: return plain(c.func, sqid, 8'h02, 3, 32'h800 - rng.range(1, 8), 0, 15, ring, DATA_POOL);
      4: return plain(c.func, sqid, 8'h02, 1, 0, 0, 0, ring, 64'h4F00_2002);
      5: return plain(c.func, sqid, 8'h02, 1, 0, 0, 4096, ring, DATA_POOL);
      6: return plain(c.func, sqid, 8'h01, 1, 0, 0, 0, ring, DATA_POOL, 2);
      default: return plain(c.func, sqid, 8'h02, 32'hFFFF_FFFF, 0, 0, 0, ring, DATA_POOL);
    endcase
  endfunction

  function tb_io random_cmd(tb_func_cfg c, int sqid, int max_bytes, bit ring);
    int r = rng.range(0, 99);
    if (r < 66) begin
      bit write = r >= 36;
      bit big_blocks = attached(c, 1) && rng.percent(25);
      int block = big_blocks ? 4096 : 512;
      int blocks = (random_bytes(max_bytes) + block - 1) / block;
      longint unsigned size = big_blocks ? 64'h8_0000 : 64'h40_0000;
      longint unsigned slba = longint'(rng.next() % (size - longint'(blocks)));
      int offset = rng.percent(50) ? 4 * rng.range(0, 1023) : 0;
      int list_offset = rng.percent(50) ? 8 * rng.range(0, 511) : 0;
      int bad = rng.percent(1) ? 1 : rng.percent(1) ? 2 : 0;
      logic [7:0] opcode = write ? (rng.percent(10) ? 8'h05 : 8'h01) : 8'h02;
      return rw(c.func, sqid, write, big_blocks ? 2 : 1, slba, blocks, block, offset, list_offset,
                ring, bad, opcode);
    end
    if (r < 70)
      return plain(c.func, sqid, 8'h00, rng.percent(50) ? 1 : 32'hFFFF_FFFF, 0, 0, 0, ring);
    if (r < 73)
      return plain(c.func, sqid, 8'h08, 1, rng.range(0, 100000), 0, rng.range(0, 255), ring);
    if (r < 83) begin
      // Dataset Management ranges, or a vendor opcode moving a dword count given in CDW10
      bit dsm = r < 77;
      bit to_host = !dsm && rng.percent(50);
      int length = dsm ? 16 * rng.range(1, 16) : 4 * rng.range(1, 4096);
      int offset = rng.percent(50) ? 4 * rng.range(0, 1023) : 0;
      tb_io io = new_io(c.func, sqid);
      longint unsigned prp1;
      longint unsigned prp2;
      if (!attach_data(io, length, offset, 8 * rng.range(0, 511), !to_host, 0, prp1, prp2)) begin
        sq_cid[key(c.func, sqid)]--;
        return null;
      end
      post_io(io, base.sqe(dsm ? 8'h09 : to_host ? 8'h82 : 8'h81, io.cid, 1, prp1, prp2,
                           dsm ? length / 16 - 1 : length / 4), ring);
      return io;
    end
    if (r < 86) return plain(c.func, sqid, 8'h80, 1, 0, 0, 0, ring);
    if (r < 94) return refused_cmd(c, sqid, ring);
    return plain(c.func, sqid, 8'h00, 1, 0, 0, 0, ring);
  endfunction

  task automatic t_random(int seed);
    int shape = seed % 3;
    int nfunc;
    int max_sq;
    int max_cq;
    int max_size;
    int total;
    int depth;
    int max_bytes;
    int order[64];
    int held = 0;
    tb_func_cfg list[$];
    rng = new(longint'(seed));

    case (shape)
      1: begin
        nfunc = 64;
        max_sq = 2;
        max_cq = 1;
        max_size = 64;
        total = 1200;
        depth = 256;
        max_bytes = 65536;
      end
      2: begin
        nfunc = 8;
        max_sq = 4;
        max_cq = 3;
        max_size = 4096;
        total = 1200;
        depth = 192;
        max_bytes = 262144;
      end
      default: begin
        nfunc = 3;
        max_sq = 3;
        max_cq = 2;
        max_size = 256;
        total = 500;
        depth = 48;
        max_bytes = 2097152;
      end
    endcase
    $display("tb: random traffic seed %0d, %0d functions, %0d commands", seed, nfunc, total);
    env.watchdog = 40_000_000;

    // functions in random order, each with its own queues and settings
    foreach (order[i]) order[i] = i;
    for (int i = 63; i > 0; i--) begin
      int k = rng.range(0, i);
      int t = order[i];
      order[i] = order[k];
      order[k] = t;
    end
    for (int i = 0; i < nfunc; i++) list.push_back(random_cfg(order[i], max_sq, max_cq, max_size));

    env.be.random = 1'b1;
    env.be.delay_max = 300;
    env.be.split_max = 4;
    env.be.err_pct = 3;
    env.be.reject_pct = 2;
    env.be.gap_pct = 10;
    env.be.bad_buf_pct = 1;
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
      // an asynchronous event request, answered by the first event of the function
      env.sw.post(f, 0, base.sqe(8'h0C, base.new_cid(), 0, 0, 0));
    end
    if (rng.percent(30)) ctl_ok(CTL_HOST_LIMITS, 0, 0, rng.range(8, 80) | rng.range(1, 24) << 26);

    collect();
    while ((posted < total || inflight.size() > held) && !tb_ocn_check_pkg::failed) begin
      @(posedge env.sys.clk);
      drain();
      if (env.cycle > env.watchdog - 1000) break;
      if (posted < total && inflight.size() < depth && rng.percent(50)) begin
        tb_func_cfg c = cfgs[funcs[rng.range(0, funcs.size() - 1)]];
        int q = c.sq_ids[rng.range(0, c.sq_ids.size() - 1)];
        int room = c.sq_size[q] - 1 - sq_out[key(c.func, q)];
        int n = rng.range(1, room < 4 ? room : 4);
        int made = 0;
        for (int k = 0; k < n && room > 0; k++) begin
          tb_io io = random_cmd(c, q, max_bytes, 1'b0);
          if (io == null) break;
          made++;
          if (held < 4 && rng.percent(1)) begin
            env.be.hold_key[tb_be::cmd_key(c.func, q, io.cid)] = 1'b1;
            held++;
          end
        end
        if (made > 0) ring(c.func, q);
        // a doorbell of a queue that does not exist
        if (rng.percent(1) && rng.percent(20))
          void'(env.bar.write32(c.func, 32'h1000 + 8 * 15 + 4 * rng.range(0, 1), 1));
      end
    end
    $display("tb: random traffic posted %0d, completed %0d, %0d held by the back end", posted,
             completed, env.be.held_count);
    env.be.release_all();
    finish();
    check(completed == posted, $sformatf("%0d commands posted, %0d completed", posted, completed));
    $display("tb: random traffic done at cycle %0d: %0d commands, %0d transfers, %0d flushes",
             env.cycle, completed, env.be.xfer_count, env.be.flush_count);
  endtask


  task automatic t_func_views();
    tb_fail("not written");
  endtask

  task automatic t_ns_isolation();
    tb_fail("not written");
  endtask

  task automatic t_fetch_drr();
    tb_fail("not written");
  endtask

  task automatic t_fetch_classes();
    tb_fail("not written");
  endtask

  task automatic t_arb_burst();
    tb_fail("not written");
  endtask

  task automatic t_wrr_charge();
    tb_fail("not written");
  endtask

  task automatic t_tag_partition();
    tb_fail("not written");
  endtask

  task automatic t_tag_full_depth();
    tb_fail("not written");
  endtask

  task automatic t_dma_drr();
    tb_fail("not written");
  endtask

  task automatic t_isolation();
    tb_fail("not written");
  endtask

endclass
