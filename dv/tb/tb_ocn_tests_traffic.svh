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
  int bad_pages;
  longint posted;
  longint completed;
  bit with_admin_data;

  // host memory map
  localparam longint unsigned ADM_BASE = 64'h0100_0000;
  localparam longint unsigned IOSQ_BASE = 64'h0200_0000;
  localparam longint unsigned IOCQ_BASE = 64'h1200_0000;
  localparam longint unsigned DATA_POOL = 64'h4000_0000;
  localparam int DATA_PAGES = 2048;
  localparam longint unsigned LIST_POOL = 64'h4800_0000;
  localparam int LIST_PAGES = 512;
  localparam longint unsigned BAD_LIST_BASE = 64'h4F00_0000;
  localparam longint unsigned BAD_DATA_BASE = 64'h4F80_0000;
  localparam int BAD_MAX = 48;
  localparam longint unsigned MSIX_ADDR = 64'hFD00_0000;
  localparam int unsigned CC_RR = 32'h0046_0001;
  localparam int unsigned CC_WRR = 32'h0046_0801;
  localparam int IO_POOL = NUM_TAG - 6 * NUM_FUNC;
  // queues and vectors of each function, 16 unless the pools are smaller
  localparam int FUNC_QUEUES = NUM_IOQ / NUM_FUNC < 16 ? NUM_IOQ / NUM_FUNC : 16;
  localparam int FUNC_VECTORS = NUM_VEC / NUM_FUNC < 16 ? NUM_VEC / NUM_FUNC : 16;

  function new(tb_ocn_tests base);
    this.base = base;
    this.env = base.env;
    this.rng = new(1);
    this.mon = new(env.host.vif, DATA_POOL, 64'h5000_0000);
    this.bad_lists = 0;
    this.bad_pages = 0;
    this.with_admin_data = 1'b0;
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
    void'(env.sw.add_sq(func, 0, asq(func), 64));
    void'(env.sw.add_cq(func, 0, acq(func), 64));
    env.write32(func, 32'h24, 32'h003F_003F);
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

  // Identify into one page, and a 12 KB log page through a PRP list
  function void admin_post(int func, logic [511:0] s, ref int cids[$], ref int owners[$]);
    cids.push_back(int'(s[31:16]));
    owners.push_back(func);
    env.sw.post(func, 0, s, 1'b0);
  endfunction

  function void msix_queue(int func, int vector);
    int unsigned entry = 32'h8000 + 16 * vector;
    void'(env.bar.write32(func, entry, 32'(MSIX_ADDR) + 32'h4000 * func + 16 * vector));
    void'(env.bar.write32(func, entry + 4, 0));
    void'(env.bar.write32(func, entry + 8, (func << 16) | vector));
    void'(env.bar.write32(func, entry + 12, 0));
  endfunction

  // every function enabled and given its queues, vectors and settings as its driver
  // would, with the admin commands of all functions in flight together
  task automatic bring_up_all();
    tb_bar_op last;
    int cids[$];
    int owners[$];
    int waited = 0;

    foreach (funcs[i]) begin
      tb_func_cfg c = cfgs[funcs[i]];
      int f = c.func;
      void'(env.sw.add_sq(f, 0, asq(f), 64));
      void'(env.sw.add_cq(f, 0, acq(f), 64));
      void'(env.bar.write32(f, 32'h24, 32'h003F_003F));
      void'(env.bar.write64(f, 32'h28, asq(f)));
      void'(env.bar.write64(f, 32'h30, acq(f)));
      msix_queue(f, 0);
      foreach (c.cq_ids[k]) if (c.cq_ien[c.cq_ids[k]]) msix_queue(f, c.cq_vector[c.cq_ids[k]]);
      last = env.bar.write32(f, 32'h14, (c.wrr ? CC_WRR : CC_RR) | c.mps << 7);
      foreach (c.ns_attached[k])
      env.fw.post_ctl(env.fw.make_ctl(CTL_NS_ATTACH, f, c.ns_attached[k], 1, 0));
    end
    env.wait_op(last, 400000);
    foreach (funcs[i]) begin
      int unsigned csts;
      int polls = 0;
      do begin
        env.read32(funcs[i], 32'h1C, csts);
        if (++polls > 500) begin
          tb_fail($sformatf("CSTS.RDY of function %0d not set after %0d reads", funcs[i], polls));
          return;
        end
      end while (!csts[0]);
    end

    foreach (funcs[i]) begin
      tb_func_cfg c = cfgs[funcs[i]];
      int f = c.func;
      admin_post(f, base.sqe(8'h09, base.new_cid(), 0, 0, 0, 7, 32'h000F_000F), cids, owners);
      admin_post(f, base.sqe(8'h09, base.new_cid(), 0, 0, 0, 1, c.arb), cids, owners);
      // firmware serves admin data one command at a time, so only four functions ask
      if (with_admin_data && i < 4 && c.mps == 0 && free_pages.size() >= 4 && free_lists.size() >= 1) begin
        // Identify into one page, and a 12 KB log page through a PRP list
        longint unsigned pages[$];
        longint unsigned lists[$];
        longint unsigned prp1;
        longint unsigned prp2;
        repeat (3) pages.push_back(free_pages.pop_front());
        lists.push_back(free_lists.pop_front() + 64'h10 * longint'(f));
        base.make_prps(pages, 0, 12288, lists, prp1, prp2);
        admin_post(f, base.sqe(8'h06, base.new_cid(), 0, free_pages.pop_front(), 0, 1), cids,
                   owners);
        admin_post(f, base.sqe(8'h02, base.new_cid(), 32'hFFFF_FFFF, prp1, prp2, 3071 << 16 | 2),
                   cids, owners);
      end
      foreach (c.cq_ids[k]) begin
        int q = c.cq_ids[k];
        void'(env.sw.add_cq(f, q, iocq(f, q), c.cq_size[q]));
        admin_post(f, base.sqe(8'h05, base.new_cid(), 0, iocq(f, q), 0,
                               q | (c.cq_size[q] - 1) << 16,
                               1 | int'(c.cq_ien[q]) << 1 | c.cq_vector[q] << 16), cids, owners);
      end
      foreach (c.sq_ids[k]) begin
        int q = c.sq_ids[k];
        void'(env.sw.add_sq(f, q, iosq(f, q), c.sq_size[q]));
        sq_out[key(f, q)] = 0;
        if (!sq_cid.exists(key(f, q))) sq_cid[key(f, q)] = 0;
        admin_post(f, base.sqe(8'h01, base.new_cid(), 0, iosq(f, q), 0,
                               q | (c.sq_size[q] - 1) << 16,
                               1 | c.sq_class[q] << 1 | c.sq_cq[q] << 16), cids, owners);
      end
      ring(f, 0);
    end

    // every admin command completes with success
    while (cids.size() > 0 && !tb_ocn_check_pkg::failed) begin
      env.cycles(32);
      waited += 32;
      for (int i = cids.size() - 1; i >= 0; i--) begin
        tb_cqe e = env.sw.find(owners[i], 0, 0, cids[i]);
        if (e == null) continue;
        check(e.status == STATUS_OK, $sformatf(
              "bring-up admin command cid %0d of function %0d completed with status 0x%04h",
              cids[i],
              owners[i],
              e.status
              ));
        cids.delete(i);
        owners.delete(i);
      end
      if (waited > 400000) begin
        void'(ocn_model_pending());
        tb_fail($sformatf("%0d bring-up admin commands without CQE, waiting for: %s", cids.size(),
                          ocn_model_pending_text()));
        return;
      end
    end
  endtask

  // a function with one CQ and the given SQs on it, all of one size
  function tb_func_cfg simple_cfg(int func, int nsq, int size, int cq_size = 0);
    tb_func_cfg c = new;
    c.func = func;
    c.qbase = func * FUNC_QUEUES;
    c.qcount = FUNC_QUEUES;
    c.vbase = func * FUNC_VECTORS;
    c.vcount = FUNC_VECTORS;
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
    if (!cfgs.exists(0))
      func_res(0, NUM_IOQ - FUNC_QUEUES, FUNC_QUEUES, NUM_VEC - FUNC_VECTORS, FUNC_VECTORS);
    foreach (funcs[i]) begin
      tb_func_cfg c = cfgs[funcs[i]];
      func_res(c.func, c.qbase, c.qcount, c.vbase, c.vcount);
    end
    namespaces();
    pools();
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

  virtual function void release_io(tb_io io);
    foreach (io.pages[i])
    if (io.pages[i] >= DATA_POOL && io.pages[i] < DATA_POOL + 64'h1000 * DATA_PAGES)
      free_pages.push_back(io.pages[i]);
    foreach (io.lists[i])
    if (io.lists[i] >= LIST_POOL && io.lists[i] < LIST_POOL + 64'h1000 * LIST_PAGES)
      free_lists.push_back(io.lists[i] & ~64'hFFF);
  endfunction

  // PRP entries and host data of one command; bad 1 puts an erroring page in the
  // data, bad 2 an erroring first list page, each used by this command alone
  function bit attach_data(tb_io io, int length, int offset, int list_offset, bit write, int bad,
                           output longint unsigned prp1, output longint unsigned prp2);
    int npages = pages_needed(offset, length);
    int nlists = npages > 2 ? lists_needed(npages - 1, list_offset) : 0;
    int done = 0;
    if (npages > free_pages.size() || nlists > free_lists.size()) return 1'b0;
    if (bad == 2 && (nlists == 0 || bad_lists >= BAD_MAX)) bad = 0;
    if (bad == 1 && bad_pages >= BAD_MAX) bad = 0;
    repeat (npages) io.pages.push_back(free_pages.pop_front());
    for (int i = 0; i < nlists; i++) begin
      longint unsigned page;
      if (i == 0 && bad == 2) begin
        page = BAD_LIST_BASE + 64'h1000 * longint'(bad_lists++);
        env.host.add_error(page, 4096, 1'b1, 1'b0);
      end else page = free_lists.pop_front();
      io.lists.push_back(i == 0 ? page + longint'(list_offset) : page);
    end
    if (bad == 1) begin
      free_pages.push_back(io.pages[npages/2]);
      io.pages[npages/2] = BAD_DATA_BASE + 64'h1000 * longint'(bad_pages++);
      env.host.add_error(io.pages[npages/2], 4096, write, !write);
    end
    base.make_prps(io.pages, offset, length, io.lists, prp1, prp2);
    if (write)
      foreach (io.pages[i]) begin
        int start = i == 0 ? offset : 0;
        int take = 4096 - start < length - done ? 4096 - start : length - done;
        if (take <= 0) break;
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
    c.qbase = func * FUNC_QUEUES;
    c.qcount = FUNC_QUEUES;
    c.vbase = func * FUNC_VECTORS;
    c.vcount = FUNC_VECTORS;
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
    int limit = p < 900 ? 4096 : p < 990 ? 32768 : p < 999 ? 262144 : 2097152;
    if (limit > max_bytes) limit = max_bytes;
    if (p == 999 && limit == 2097152) return limit;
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
    int order[NUM_FUNC];
    int held = 0;
    tb_func_cfg list[$];
    rng = new(longint'(seed));

    case (shape)
      1: begin
        nfunc = 64;
        max_sq = 2;
        max_cq = 1;
        max_size = 64;
        total = 400;
        depth = 192;
        max_bytes = 65536;
      end
      2: begin
        nfunc = 8;
        max_sq = 4;
        max_cq = 3;
        max_size = 4096;
        total = 400;
        depth = 128;
        max_bytes = 262144;
      end
      default: begin
        nfunc = 3;
        max_sq = 3;
        max_cq = 2;
        max_size = 256;
        total = 150;
        depth = 32;
        max_bytes = 2097152;
      end
    endcase
    // fewer functions and queues where the pools are smaller
    if (nfunc > NUM_FUNC) nfunc = NUM_FUNC;
    if (max_sq > FUNC_QUEUES) max_sq = FUNC_QUEUES;
    if (max_cq > FUNC_QUEUES) max_cq = FUNC_QUEUES;
    // seeds from 100 on run four times the traffic
    if (seed >= 100) total *= 4;
    $display("tb: random traffic seed %0d, %0d functions, %0d commands", seed, nfunc, total);
    env.watchdog = 3_000_000;
    env.sw.default_poll = 16;
    env.bar.set_stress(1'b1);

    // functions in random order, each with its own queues and settings
    foreach (order[i]) order[i] = i;
    for (int i = NUM_FUNC - 1; i > 0; i--) begin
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
    with_admin_data = 1'b1;
    setup(list);
    if (tb_ocn_check_pkg::failed) return;

    foreach (funcs[i]) begin
      int f = funcs[i];
      if (rng.percent(40))
        ctl_ok(CTL_TAG_PART, f, 0, longint'(rng.range(0, IO_POOL / nfunc)) |
                                       longint'(rng.range(8, 600)) << 16);
      ctl_ok(CTL_FETCH_WEIGHT, f, 0, rng.range(1, 8));
      ctl_ok(CTL_DMA_WEIGHT, f, 0, rng.range(4096, 65536));
      if (rng.percent(30)) ctl_ok(CTL_FETCH_LIMIT, f, 0, rng.range(1, FETCH_RD_SLOTS));
      // an asynchronous event request, answered by the first event of the function
      env.sw.post(f, 0, base.sqe(8'h0C, base.new_cid(), 0, 0, 0));
    end
    if (rng.percent(30)) ctl_ok(CTL_HOST_LIMITS, 0, 0, rng.range(8, DATA_RD_SLOTS) | rng.range(1, 24) << 26);
    // the host looks at each CQ at its own pace
    foreach (env.sw.cqs[k]) env.sw.cqs[k].poll_period = rng.range(1, 120);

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


  // directed tests

  task automatic expect_status(tb_io io, int cqid, status_t want, string what);
    tb_cqe e;
    if (io == null) begin
      tb_fail($sformatf("%s: no pages left for the command", what));
      return;
    end
    base.wait_cqe(io.func, cqid, io.sqid, io.cid, e);
    if (e != null)
      check(e.status == want, $sformatf(
            "%s: function %0d cid %0d completed with status 0x%04h, expected 0x%04h",
            what,
            io.func,
            io.cid,
            e.status,
            want
            ));
  endtask

  // SQ of each back-end command from index first on, for one function
  function void be_order(int func, int first, output int order[$]);
    order.delete();
    for (int i = first; i < env.be.cmd_log.size(); i++)
    if (env.be.cmd_log[i].kind == CM_CMD && int'(env.be.cmd_log[i].func) == func)
      order.push_back(int'(env.be.cmd_log[i].sqid));
  endfunction

  task automatic wait_dispatched(int count, int limit = 400000);
    for (int n = 0; n < limit && env.be.cmd_log.size() < count && !tb_ocn_check_pkg::failed; n++)
    begin
      @(posedge env.sys.clk);
      drain();
    end
    check(env.be.cmd_log.size() >= count, $sformatf(
          "%0d commands reached the back end, expected at least %0d", env.be.cmd_log.size(), count));
  endtask

  function void check_share(string what, real got, real want, real tolerance);
    $display("tb: %s share %.4f, expected %.4f +- %.4f", what, got, want, tolerance);
    check(got >= want - tolerance && got <= want + tolerance, $sformatf(
          "%s share %.4f, expected %.4f +- %.4f", what, got, want, tolerance));
  endfunction

  task automatic t_func_views();
    tb_func_cfg c;
    int unsigned value;
    longint unsigned wide;

    // three functions with their own ranges; function 5 alone is enabled first
    func_res(0, 0, 4, 0, 4);
    func_res(5, 4, 4, 4, 4);
    func_res(63, 1020, 4, 1020, 4);
    namespaces();
    pools();
    env.write32(5, 32'h24, 32'h0007_0003);
    env.read32(0, 32'h24, value);
    check(value == 0, $sformatf("AQA of function 0 reads 0x%08h after a write to function 5", value));
    enable_func(5);
    env.read32(0, 32'h1C, value);
    check(value == 0, "CSTS of function 0 changed by the enable of function 5");
    env.read32(63, 32'h1C, value);
    check(value == 0, "CSTS of function 63 changed by the enable of function 5");
    enable_func(63);
    enable_func(0);
    for (int i = 0; i < 3; i++) begin
      int f = i == 0 ? 0 : i == 1 ? 5 : 63;
      c = simple_cfg(f, 2, 64, 16);
      c.qbase = f == 0 ? 0 : f == 5 ? 4 : 1020;
      c.qcount = 4;
      c.vbase = c.qbase;
      c.vcount = 4;
      cfgs[f] = c;
      ctl_ok(CTL_NS_ATTACH, f, 0, 1);
      msix_entry(f, 3);
      create_cq(f, 4, 16, 3);
      create_sq(f, 1, 64, 4);
      create_sq(f, 4, 64, 4);
    end
    collect();

    // each function uses its own queue slots and its own vector 3
    for (int i = 0; i < 24; i++) begin
      int f = i % 3 == 0 ? 0 : i % 3 == 1 ? 5 : 63;
      void'(rw(f, 1 + 3 * (i % 2), i % 4 < 2, 1, 64'(i * 16), 4, 512, 4 * i));
    end
    wait_done();
    env.wait_idle();
    foreach (cfgs[f])
    check(ocn_model_msix_sent(f, 3) == 8, $sformatf(
          "function %0d sent %0d MSI-X writes on vector 3, expected 8", f, ocn_model_msix_sent(f, 3)));

    // queues and vectors beyond the range of function 63
    begin
      tb_cqe e;
      base.admin(63, base.sqe(8'h01, base.new_cid(), 0, iosq(63, 5), 0, 5 | 15 << 16, 1 | 4 << 16),
                 e);
      if (e != null) check(e.status != STATUS_OK, "SQ 5 created beyond the queue count of 4");
      base.admin(63, base.sqe(8'h05, base.new_cid(), 0, iocq(63, 3), 0, 3 | 15 << 16, 3 | 4 << 16),
                 e);
      if (e != null) check(e.status != STATUS_OK, "CQ created on vector 4 beyond the vector count");
    end
    env.write32(63, 32'h1000 + 8 * 5, 1);
    env.write32(63, 32'h1000 + 8 * 6 + 4, 1);
    env.write32(63, 32'h8000 + 16 * 4 + 8, 32'hDEAD_BEEF);
    env.read64(63, 32'h8000 + 16 * 4 + 8, wide);
    check(wide == 0, $sformatf("MSI-X entry 4 of function 63 reads 0x%016h beyond its range", wide));
    env.read64(63, 32'h8000 + 16 * 3 + 8, wide);
    check(wide[31:0] == (63 << 16 | 3), $sformatf("MSI-X data of vector 3 reads 0x%08h", wide[31:0]));
    env.wait_idle();
    check(ocn_model_events_seen(63, int'(EVT_SQ_DB_INVALID)) == 1,
          "no SQ doorbell event for a queue beyond the range");
    check(ocn_model_events_seen(63, int'(EVT_CQ_DB_INVALID)) == 1,
          "no CQ doorbell event for a queue beyond the range");
    check(ocn_model_events_seen(0, int'(EVT_SQ_DB_INVALID)) == 0 &&
              ocn_model_events_seen(5, int'(EVT_SQ_DB_INVALID)) == 0,
          "a doorbell event raised for another function");

    // function 5 is disabled while function 63 carries on
    for (int i = 0; i < 20; i++) void'(rw(63, 1, i % 2 == 0, 1, 64'(i * 8), 8, 512));
    env.write32(5, 32'h14, 0);
    for (int n = 0; n < 2000; n++) begin
      env.read32(5, 32'h1C, value);
      if (!value[0]) break;
    end
    check(!value[0], "CSTS.RDY of function 5 did not clear after CC.EN was cleared");
    env.read32(63, 32'h1C, value);
    check(value[0], "CSTS.RDY of function 63 cleared by the reset of function 5");
    env.read32(0, 32'h1C, value);
    check(value[0], "CSTS.RDY of function 0 cleared by the reset of function 5");
    wait_done();
    check(ocn_model_events_seen(5, int'(EVT_RESET_DONE)) == 1, "no reset done event for function 5");

    // and enabled again from nothing
    env.sw.remove_sq(5, 1);
    env.sw.remove_sq(5, 4);
    env.sw.remove_cq(5, 4);
    enable_func(5);
    create_cq(5, 4, 16, 3);
    create_sq(5, 1, 64, 4);
    for (int i = 0; i < 6; i++) void'(rw(5, 1, i % 2 == 0, 1, 64'(i * 8), 2, 512));
    finish();
  endtask

  task automatic t_ns_isolation();
    tb_func_cfg list[$];
    tb_func_cfg c;
    int dispatched[2];
    status_t bad_ns = mk_status(SCT_GENERIC, SC_INVALID_NAMESPACE);
    status_t bad_lba = mk_status(SCT_GENERIC, SC_LBA_OUT_OF_RANGE);
    status_t bad_len = mk_status(SCT_GENERIC, SC_INVALID_FIELD);

    list.push_back(simple_cfg(1, 1, 64, 64));
    list.push_back(simple_cfg(2, 1, 64, 64));
    foreach (list[i]) list[i].ns_attached.delete();
    setup(list);
    collect();

    // nsid 11 (1,000 blocks) to function 1, nsid 12 (1,000 blocks) to function 2,
    // nsid 13 (4 KB blocks) to function 1
    ctl_ok(CTL_NS_FORMAT, 0, 10, 1000, 64'h1);
    ctl_ok(CTL_NS_FORMAT, 0, 11, 1000, 64'h1);
    ctl_ok(CTL_NS_FORMAT, 0, 12, 64'h10_0000, 64'h3);
    ctl_ok(CTL_NS_ATTACH, 1, 10, 1);
    ctl_ok(CTL_NS_ATTACH, 2, 11, 1);
    ctl_ok(CTL_NS_ATTACH, 1, 12, 1);

    expect_status(rw(1, 1, 1'b0, 11, 999, 1, 512), 1, STATUS_OK, "last block");
    expect_status(rw(2, 1, 1'b1, 12, 0, 4, 512), 1, STATUS_OK, "own namespace");
    dispatched[0] = 1;
    dispatched[1] = 1;
    expect_status(plain(1, 1, 8'h02, 12, 0, 0, 0, 1'b1, DATA_POOL), 1, bad_ns,
                  "namespace of another function");
    expect_status(plain(2, 1, 8'h01, 11, 0, 0, 0, 1'b1, DATA_POOL), 1, bad_ns,
                  "namespace of another function");
    expect_status(plain(1, 1, 8'h02, 0, 0, 0, 0, 1'b1, DATA_POOL), 1, bad_ns, "nsid 0");
    expect_status(plain(1, 1, 8'h02, 257, 0, 0, 0, 1'b1, DATA_POOL), 1, bad_ns, "nsid 257");
    expect_status(plain(1, 1, 8'h02, 5, 0, 0, 0, 1'b1, DATA_POOL), 1, bad_ns, "unformatted nsid");
    expect_status(plain(1, 1, 8'h02, 32'hFFFF_FFFF, 0, 0, 0, 1'b1, DATA_POOL), 1, bad_ns,
                  "broadcast nsid on a read");
    expect_status(plain(1, 1, 8'h00, 32'hFFFF_FFFF), 1, STATUS_OK, "broadcast flush");
    dispatched[0]++;
    expect_status(plain(1, 1, 8'h02, 11, 999, 0, 1, 1'b1, DATA_POOL), 1, bad_lba, "past the end");
    expect_status(plain(1, 1, 8'h02, 11, 1000, 0, 0, 1'b1, DATA_POOL), 1, bad_lba, "at NSZE");
    expect_status(plain(1, 1, 8'h02, 11, 32'hFFFF_FFF0, 32'hFFFF_FFFF, 31, 1'b1, DATA_POOL), 1,
                  bad_lba, "SLBA wrapping 64 bits");
    expect_status(plain(1, 1, 8'h08, 11, 990, 0, 20), 1, bad_lba, "write zeroes past the end");
    expect_status(plain(1, 1, 8'h04, 11, 990, 0, 9), 1, STATUS_OK, "write uncorrectable to the end");
    dispatched[0]++;
    expect_status(plain(1, 1, 8'h02, 13, 0, 0, 512, 1'b1, DATA_POOL), 1, bad_len, "above MDTS");
    expect_status(plain(2, 1, 8'h02, 12, 0, 0, 1000, 1'b1, DATA_POOL), 1, bad_lba,
                  "past the end on function 2");

    // detached, then attached again
    ctl_ok(CTL_NS_ATTACH, 1, 10, 0);
    expect_status(plain(1, 1, 8'h02, 11, 0, 0, 0, 1'b1, DATA_POOL), 1, bad_ns, "detached namespace");
    ctl_ok(CTL_NS_ATTACH, 1, 10, 1);
    expect_status(rw(1, 1, 1'b1, 11, 0, 2, 512), 1, STATUS_OK, "attached again");
    dispatched[0]++;

    finish();
    check(be_count(1) == dispatched[0], $sformatf(
          "%0d commands of function 1 reached the back end, expected %0d", be_count(1), dispatched[0]
          ));
    check(be_count(2) == dispatched[1], $sformatf(
          "%0d commands of function 2 reached the back end, expected %0d", be_count(2), dispatched[1]
          ));
  endtask

  // SQEs granted to each function while all are backlogged, against their fetch
  // weights; eight SQs each, so a function always has an SQ ready while others are
  // in service
  task automatic t_fetch_drr();
    tb_func_cfg list[$];
    int weight[3] = '{1, 2, 4};
    int count[3];
    int first = 150;
    int last = 1150;
    env.set_stall(0);
    for (int i = 0; i < 3; i++) begin
      tb_func_cfg c = simple_cfg(i + 1, 8, 256);
      c.arb = 0;
      list.push_back(c);
    end
    setup(list);
    collect();
    for (int i = 0; i < 3; i++) begin
      ctl_ok(CTL_FETCH_WEIGHT, i + 1, 0, weight[i]);
      ctl_ok(CTL_FETCH_LIMIT, i + 1, 0, 32);
    end
    for (int i = 0; i < 3; i++)
    for (int q = 1; q <= 8; q++) repeat (100) void'(plain(i + 1, q, 8'h00, 1, 0, 0, 0, 1'b0));
    for (int q = 1; q <= 8; q++) for (int i = 0; i < 3; i++) ring(i + 1, q);
    wait_dispatched(last);
    foreach (count[i]) count[i] = 0;
    for (int i = first; i < last; i++) count[int'(env.be.cmd_log[i].func)-1]++;
    for (int i = 0; i < 3; i++)
    check_share($sformatf("function %0d at fetch weight %0d", i + 1, weight[i]),
                real'(count[i]) / real'(last - first), real'(weight[i]) / 7.0, 0.03);
    // the rest is fetched eight at a time
    for (int i = 0; i < 3; i++) ctl_ok(CTL_ARB, i + 1, 0, 7);
    finish();
  endtask

  // longest run of one SQ, and the share of each SQ, in a dispatch order
  function void runs(int order[$], output int longest, output int full, output int total);
    int run = 0;
    longest = 0;
    full = 0;
    total = 0;
    for (int i = 0; i < order.size(); i++) begin
      run++;
      if (i == order.size() - 1 || order[i+1] != order[i]) begin
        if (run > longest) longest = run;
        total++;
        if (i != order.size() - 1) full += run;
        run = 0;
      end
    end
  endfunction

  function real share_of(int order[$], int first, int last, int sqid);
    int n = 0;
    for (int i = first; i < last; i++) if (order[i] == sqid) n++;
    return real'(n) / real'(last - first);
  endfunction

  // class of each SQ of function 1 in t_fetch_classes: three SQs per class
  function int class_of(int sqid);
    return (sqid - 1) / 3;
  endfunction

  function real class_share(int order[$], int first, int last, int cls);
    int n = 0;
    for (int i = first; i < last; i++) if (class_of(order[i]) == cls) n++;
    return real'(n) / real'(last - first);
  endfunction

  task automatic t_fetch_classes();
    tb_func_cfg list[$];
    tb_func_cfg c;
    int order[$];
    int start;
    int first_urgent;
    int last_urgent;
    int others;
    int urgent;
    int longest;
    int full;
    int total;

    // function 1 weighted round robin: three SQs each of urgent, high, medium and low,
    // weights 4, 2 and 1
    c = simple_cfg(1, 12, 256);
    c.wrr = 1'b1;
    c.arb = 32'h0301_0000;
    for (int q = 1; q <= 12; q++) c.sq_class[q] = class_of(q);
    list.push_back(c);
    // function 2 round robin over three SQs, with classes that round robin ignores
    c = simple_cfg(2, 3, 1024);
    c.arb = 32'h0301_0000;
    for (int q = 1; q <= 3; q++) c.sq_class[q] = q;
    list.push_back(c);
    setup(list);
    collect();
    ctl_ok(CTL_FETCH_LIMIT, 1, 0, 12);

    // urgent rung after the others is served before any of them
    start = env.be.cmd_log.size();
    for (int q = 4; q <= 12; q++) begin
      repeat (90) void'(plain(1, q, 8'h00, 1, 0, 0, 0, 1'b0));
      ring(1, q);
    end
    env.cycles(300);
    for (int q = 1; q <= 3; q++) begin
      repeat (30) void'(plain(1, q, 8'h00, 1, 0, 0, 0, 1'b0));
      ring(1, q);
    end
    wait_dispatched(start + 600);
    be_order(1, start, order);
    first_urgent = -1;
    last_urgent = -1;
    foreach (order[i])
    if (class_of(order[i]) == 0) begin
      if (first_urgent < 0) first_urgent = i;
      last_urgent = i;
    end
    others = 0;
    urgent = 0;
    for (int i = first_urgent; i <= last_urgent; i++)
    if (class_of(order[i]) != 0) others++;
    else urgent++;
    $display("tb: urgent SQs dispatched from %0d to %0d with %0d others between", first_urgent,
             last_urgent, others);
    check(first_urgent >= 0 && urgent == 90, $sformatf(
          "%0d of 90 urgent commands dispatched", urgent));
    check(others <= 2, $sformatf(
          "%0d commands of other classes dispatched between urgent commands", others));

    // high, medium and low by weight while all three are backlogged
    check(order.size() >= last_urgent + 401, "too few commands after the urgent ones");
    if (order.size() >= last_urgent + 401) begin
      check_share("high class", class_share(order, last_urgent + 1, last_urgent + 401, 1),
                  4.0 / 7.0, 0.04);
      check_share("medium class", class_share(order, last_urgent + 1, last_urgent + 401, 2),
                  2.0 / 7.0, 0.04);
      check_share("low class", class_share(order, last_urgent + 1, last_urgent + 401, 3),
                  1.0 / 7.0, 0.04);
    end
    // the rest is fetched eight at a time
    ctl_ok(CTL_ARB, 1, 0, 7);
    ctl_ok(CTL_FETCH_LIMIT, 1, 0, 32);
    wait_done();

    // round robin: one SQE per turn, in turn
    start = env.be.cmd_log.size();
    for (int q = 1; q <= 3; q++) repeat (120) void'(plain(2, q, 8'h00, 1, 0, 0, 0, 1'b0));
    for (int q = 1; q <= 3; q++) ring(2, q);
    wait_dispatched(start + 340);
    be_order(2, start, order);
    if (order.size() < 330) return;
    order = order[30:329];
    runs(order, longest, full, total);
    for (int q = 1; q <= 3; q++)
    check_share($sformatf("round robin SQ %0d", q), share_of(order, 0, order.size(), q), 1.0 / 3.0,
                0.03);
    check(longest <= 2, $sformatf("round robin served one SQ %0d times in a row", longest));
    finish();
  endtask

  task automatic t_arb_burst();
    tb_func_cfg list[$];
    tb_func_cfg c;
    int order[$];
    int start;
    int longest;
    int full;
    int total;
    int fours = 0;
    int run = 0;

    // Arbitration Burst of 4 over two SQs
    c = simple_cfg(1, 2, 1024);
    c.arb = 32'h0000_0002;
    list.push_back(c);
    setup(list);
    collect();

    // a grant is sized to the tags the function holds, and with more reads
    // outstanding the reduced build's 40 I/O tags cut the bursts short
    ctl_ok(CTL_FETCH_LIMIT, 1, 0, 2);
    start = env.be.cmd_log.size();
    for (int q = 1; q <= 2; q++) repeat (400) void'(plain(1, q, 8'h00, 1, 0, 0, 0, 1'b0));
    for (int q = 1; q <= 2; q++) ring(1, q);
    wait_dispatched(start + 700);
    be_order(1, start, order);
    if (order.size() < 656) return;
    order = order[16:655];
    runs(order, longest, full, total);
    for (int i = 0; i < order.size(); i++) begin
      run++;
      if (i == order.size() - 1 || order[i+1] != order[i]) begin
        if (run == 4) fours++;
        run = 0;
      end
    end
    $display("tb: %0d turns, longest %0d, %0d of exactly 4", total, longest, fours);
    check(longest <= 4, $sformatf("an SQ fetched %0d commands in one turn with a burst of 4", longest));
    check(fours * 10 >= total * 9, $sformatf(
          "only %0d of %0d turns fetched the whole burst of 4 while both SQs were backlogged",
          fours,
          total
          ));
    check_share("SQ 1", share_of(order, 0, order.size(), 1), 0.5, 0.02);
    finish();
  endtask

  // high SQs of two entries carry one SQE per grant and the low SQs eight, at
  // equal weights: charged by SQEs the two classes get equal numbers
  task automatic t_wrr_charge();
    tb_func_cfg list[$];
    tb_func_cfg c = simple_cfg(1, 0, 2);
    int order[$];
    int start;
    int window = 600;
    int high = 0;
    c.qbase = 32;
    c.qcount = 32;
    c.vbase = 32;
    c.wrr = 1'b1;
    c.arb = 32'h0000_0007;
    for (int q = 1; q <= 4; q++) begin
      c.sq_ids.push_back(q);
      c.sq_size[q] = 1024;
      c.sq_cq[q] = 1;
      c.sq_class[q] = 3;
    end
    for (int q = 5; q <= 32; q++) begin
      c.sq_ids.push_back(q);
      c.sq_size[q] = 2;
      c.sq_cq[q] = 1;
      c.sq_class[q] = 1;
    end
    list.push_back(c);
    setup(list);
    collect();

    start = env.be.cmd_log.size();
    for (int q = 1; q <= 4; q++) begin
      repeat (800) void'(plain(1, q, 8'h00, 1, 0, 0, 0, 1'b0));
      ring(1, q);
    end
    while (env.be.cmd_log.size() < start + 200 + window && !tb_ocn_check_pkg::failed) begin
      @(posedge env.sys.clk);
      drain();
      for (int q = 5; q <= 32; q++) if (sq_out[key(1, q)] == 0) void'(plain(1, q, 8'h00, 1));
      if (env.cycle > env.watchdog - 1000) break;
    end
    be_order(1, start, order);
    check(order.size() >= 200 + window, "too few commands dispatched");
    if (order.size() >= 200 + window) begin
      for (int i = 200; i < 200 + window; i++) if (order[i] > 4) high++;
      check_share("high class of one-entry grants", real'(high) / real'(window), 0.5, 0.1);
    end
    finish();
  endtask

  task automatic t_tag_partition();
    tb_func_cfg list[$];
    tb_io io;
    int prior;
    int admin_before;

    list.push_back(simple_cfg(1, 1, 512));
    list.push_back(simple_cfg(2, 1, 512));
    list.push_back(simple_cfg(3, 4, 1024));
    list.push_back(simple_cfg(4, 1, 64));
    setup(list);
    collect();
    env.be.random = 1'b1;
    env.be.delay_max = 20;
    env.be.split_max = 1;
    ctl_ok(CTL_TAG_PART, 1, 0, 100 | 50 << 16);
    ctl_ok(CTL_TAG_PART, 2, 0, 200 | 3000 << 16);
    ctl_ok(CTL_FETCH_LIMIT, 3, 0, 32);

    // a stalled function holds its reservation plus its cap and no more
    env.be.hold_func[1] = 1'b1;
    repeat (300) void'(plain(1, 1, 8'h00, 1, 0, 0, 0, 1'b0));
    ring(1, 1);
    wait_settled();
    check(be_count(1) == 150, $sformatf(
          "function 1 with 100 reserved and a cap of 50 holds %0d commands", be_count(1)));

    // and another function runs beside it
    prior = be_count(2);
    repeat (200) void'(plain(2, 1, 8'h00, 1, 0, 0, 0, 1'b0));
    ring(2, 1);
    while (sq_out[key(2, 1)] > 0 && !tb_ocn_check_pkg::failed) begin
      @(posedge env.sys.clk);
      drain();
    end
    check(be_count(2) == prior + 200, "function 2 did not complete beside the stalled function 1");

    // a stalled function without a reservation takes what is left of the overflow pool
    env.be.hold_func[3] = 1'b1;
    for (int q = 1; q <= 4; q++) begin
      repeat (850) void'(plain(3, q, 8'h00, 1, 0, 0, 0, 1'b0));
      ring(3, q);
    end
    wait_settled(4000);
    check(be_count(3) == IO_POOL - 300 - 50, $sformatf(
          "function 3 holds %0d commands with an overflow pool of %0d, 50 of them held by function 1",
          be_count(3),
          IO_POOL - 300
          ));

    // function 4 has no reservation and waits; function 2 still has its own
    prior = be_count(2);
    repeat (10) void'(plain(4, 1, 8'h00, 1));
    repeat (100) void'(plain(2, 1, 8'h00, 1, 0, 0, 0, 1'b0));
    ring(2, 1);
    while (sq_out[key(2, 1)] > 0 && !tb_ocn_check_pkg::failed) begin
      @(posedge env.sys.clk);
      drain();
    end
    check(be_count(2) == prior + 100, "function 2 starved by the overflow taken by function 3");
    check(be_count(4) == 0, $sformatf(
          "function 4 without a reservation got %0d tags from an empty overflow pool", be_count(4)));

    // admin tags: four held event requests and one held command; the sixth admin tag
    // still takes an Abort to firmware while every I/O tag of function 1 is held
    admin_before = env.fw.adm_log.size();
    env.fw.hold_opcode[8'h0A] = 1'b1;
    repeat (4) env.sw.post(1, 0, base.sqe(8'h0C, base.new_cid(), 0, 0, 0));
    env.sw.post(1, 0, base.sqe(8'h0A, base.new_cid(), 0, 0, 0, 32'h7));
    base.admin_ok(1, base.sqe(8'h08, base.new_cid(), 0, 0, 0, 1 | 32'h1234 << 16));
    // with all six held, a seventh admin command waits
    env.sw.post(1, 0, base.sqe(8'h0A, base.new_cid(), 0, 0, 0, 32'h7));
    env.sw.post(1, 0, base.sqe(8'h0A, base.new_cid(), 0, 0, 0, 32'h7));
    env.cycles(4000);
    check(env.fw.adm_log.size() - admin_before == 7, $sformatf(
          "%0d admin commands of function 1 reached firmware with 6 admin tags, expected 7",
          env.fw.adm_log.size() - admin_before
          ));
    env.fw.hold_opcode.delete();
    env.fw.release_admin(1);
    env.cycles(4000);
    check(env.fw.adm_log.size() - admin_before == 8, "the admin commands did not follow the release");

    // released, everything completes
    env.be.release_func(3);
    env.be.release_func(1);
    finish();
    check(be_count(4) == 10, "function 4 did not run once tags were free");
  endtask

  task automatic t_tag_full_depth();
    tb_func_cfg list[$];
    int per_func = IO_POOL / 8;
    int admin_before;
    // the release comes at about 64,000 cycles, and this limit ends a hang well inside the CI time-out
    if (!$test$plusargs("WATCHDOG=")) env.watchdog = 400_000;
    env.sw.default_poll = 16;
    for (int f = 0; f < 64; f++) list.push_back(simple_cfg(f, f <= 8 ? 1 : 0, 1024, f <= 8 ? 1024 : 2));
    setup(list);
    collect();
    $display("tb: 64 functions up at cycle %0d", env.cycle);
    env.be.random = 1'b1;
    env.be.delay_max = 20;
    env.be.split_max = 1;

    // every I/O tag held at the back end, spread over eight functions
    for (int f = 0; f <= 8; f++) begin
      env.be.hold_func[f] = 1'b1;
      ctl_ok(CTL_FETCH_LIMIT, f, 0, 32);
    end
    for (int f = 0; f < 8; f++) begin
      repeat (per_func) void'(plain(f, 1, 8'h00, 1, 0, 0, 0, 1'b0));
      ring(f, 1);
    end
    // and every admin tag held by firmware: four event requests and two commands per function
    admin_before = env.fw.adm_log.size();
    env.fw.hold_opcode[8'h0A] = 1'b1;
    for (int f = 0; f < 64; f++) begin
      repeat (4) env.sw.post(f, 0, base.sqe(8'h0C, base.new_cid(), 0, 0, 0));
      repeat (2) env.sw.post(f, 0, base.sqe(8'h0A, base.new_cid(), 0, 0, 0, 32'h7));
    end
    wait_settled(5000, 200_000);
    $display("tb: settled at cycle %0d", env.cycle);
    check(env.be.cmd_log.size() == 8 * per_func, $sformatf(
          "%0d I/O commands held at the back end, expected %0d", env.be.cmd_log.size(), 8 * per_func));
    check(env.fw.adm_log.size() - admin_before == 64 * 6, $sformatf(
          "%0d admin commands held by firmware, expected %0d", env.fw.adm_log.size() - admin_before,
          64 * 6));
    $display("tb: %0d commands in flight", env.be.cmd_log.size() + env.fw.adm_log.size() -
                                               admin_before);

    // the next I/O and admin commands are refused by the credits
    void'(plain(8, 1, 8'h00, 1));
    env.sw.post(9, 0, base.sqe(8'h0A, base.new_cid(), 0, 0, 0, 32'h7));
    env.cycles(6000);
    check(be_count(8) == 0, "an I/O command dispatched with all 4,096 tags held");
    check(env.fw.adm_log.size() - admin_before == 64 * 6,
          "an admin command dispatched with all 4,096 tags held");

    // nothing is lost once they are released
    env.fw.hold_opcode.delete();
    env.be.release_all();
    env.fw.release_admin();
    env.fw.release_aers();
    wait_released(20000);
    if (tb_ocn_check_pkg::failed) return;
    finish();
    check(be_count(8) == 1, "the refused I/O command never ran");
  endtask

  function void report_ports(string when);
    string full = "";
    foreach (env.sw.cqs[k]) begin
      tb_cq c = env.sw.cqs[k];
      if ((c.head - c.rung + c.size) % c.size == c.size - 1)
        full = {full, $sformatf(" %0d/%0d", c.func, c.qid)};
    end
    if (full == "") full = " none";
    $display("tb: %s at cycle %0d, %0d I/O commands without CQE", when, env.cycle, inflight.size());
    $display("tb:   back end sent %0d transfers and %0d completions, %0d messages waiting, valid %0b ready %0b",
             env.be.xfer_count, env.be.cpl_count, env.be.xfer_q.size(), env.be.vif.xfer_valid,
             env.be.vif.xfer_ready);
    $display("tb:   firmware sent %0d completions, %0d messages waiting, valid %0b ready %0b",
             env.fw.cpl_count, env.fw.xfer_q.size(), env.fw.vif.xfer_valid, env.fw.vif.xfer_ready);
    $display("tb:   host port %0d CQE writes, AW valid %0b ready %0b, W valid %0b ready %0b, %0d B due",
             mon.cq_writes, env.host.vif.awvalid, env.host.vif.awready, env.host.vif.wvalid,
             env.host.vif.wready, env.host.b_wait.size() + int'(env.host.b_active));
    $display("tb:   host software rang %0d CQ heads, full CQs:%s", env.sw.head_writes, full);
  endfunction

  // CQEs of released commands, with a stop once they cease to come
  task automatic wait_released(int quiet_limit);
    longint last_completed = completed;
    longint last_change = env.cycle;
    report_ports("release");
    while (inflight.size() > 0 && !tb_ocn_check_pkg::failed) begin
      @(posedge env.sys.clk);
      drain();
      if (completed != last_completed) begin
        last_completed = completed;
        last_change = env.cycle;
      end
      if (env.cycle - last_change > quiet_limit) begin
        report_ports("stuck");
        void'(ocn_model_pending());
        tb_fail($sformatf("%0d commands without CQE and none for %0d cycles, waiting for: %s",
                          inflight.size(), quiet_limit, ocn_model_pending_text()));
        return;
      end
    end
    report_ports("drained");
  endtask

  // bytes of each function through one direction of the data mover, against DMA weights
  task automatic dma_phase(bit write, int weight[2]);
    int depth = 12;
    int blocks = 64;
    int started = 0;
    longint stop;
    longint bytes[2];
    longint sum;
    mon.clear();
    mon.on = 1'b0;
    stop = env.cycle + 25000;
    while (env.cycle < stop && !tb_ocn_check_pkg::failed) begin
      @(posedge env.sys.clk);
      drain();
      if (env.cycle >= stop - 20000) mon.on = 1'b1;
      for (int i = 0; i < 2; i++)
      if (sq_out[key(i + 1, 1)] < depth) begin
        tb_io io = rw(i + 1, 1, write, 1, 64'(started * blocks), blocks, 512);
        if (io != null) started++;
      end
    end
    mon.on = 1'b0;
    for (int i = 0; i < 2; i++) bytes[i] = mon.bytes(write, i + 1);
    sum = bytes[0] + bytes[1];
    $display("tb: %s bytes %0d and %0d over 20,000 cycles", write ? "host-to-buffer" :
                                                                    "buffer-to-host", bytes[0],
             bytes[1]);
    check(sum > 0, "no data moved in the window");
    if (sum > 0)
      for (int i = 0; i < 2; i++)
      check_share($sformatf("%s function %0d at DMA weight %0d", write ? "write" : "read", i + 1,
                            weight[i]), real'(bytes[i]) / real'(sum),
                  real'(weight[i]) / real'(weight[0] + weight[1]), 0.03);
    wait_done();
  endtask

  task automatic t_dma_drr();
    tb_func_cfg list[$];
    int weight[2] = '{4096, 8192};
    env.watchdog = 5_000_000;
    list.push_back(simple_cfg(1, 1, 64, 64));
    list.push_back(simple_cfg(2, 1, 64, 64));
    setup(list);
    collect();
    for (int i = 0; i < 2; i++) ctl_ok(CTL_DMA_WEIGHT, i + 1, 0, weight[i]);
    dma_phase(1'b0, weight);
    dma_phase(1'b1, weight);
    finish();
  endtask

  // a light function's dispatch latency and two flooding functions' shares, while a
  // fourth function never drains its CQ
  task automatic t_isolation();
    tb_func_cfg list[$];
    tb_cq stuck;
    int samples[$];
    int started = 0;
    int worst = 0;
    int limit = env.host.latency + 600;
    longint bytes[2][2];
    longint stop;
    env.watchdog = 5_000_000;
    list.push_back(simple_cfg(1, 2, 64, 128));
    list.push_back(simple_cfg(2, 1, 64, 16));
    list.push_back(simple_cfg(3, 1, 16, 16));
    list.push_back(simple_cfg(4, 2, 64, 128));
    setup(list);
    collect();

    // function 2 stops draining its CQ of 16 and keeps 40 commands posted
    stuck = env.sw.cqs[env.sw.key(2, 1)];
    stuck.stopped = 1'b1;
    repeat (40) void'(plain(2, 1, 8'h00, 1, 0, 0, 0, 1'b0));
    ring(2, 1);

    mon.clear();
    stop = env.cycle + 40000;
    while (env.cycle < stop && !tb_ocn_check_pkg::failed) begin
      @(posedge env.sys.clk);
      drain();
      if (env.cycle >= stop - 30000) mon.on = 1'b1;
      // functions 1 and 4 flood with 64 KB reads and writes
      foreach (list[i])
      if (list[i].func == 1 || list[i].func == 4)
        for (int q = 1; q <= 2; q++)
        if (sq_out[key(list[i].func, q)] < 4) begin
          tb_io io = rw(list[i].func, q, q == 2, 1, 64'(started * 128), 128, 512);
          if (io != null) started++;
        end
      // function 3 issues one command at a time
      if (sq_out[key(3, 1)] == 0 && env.cycle < stop - 2000) begin
        tb_bar_op op;
        int logged = env.be.cmd_log.size();
        tb_io io = plain(3, 1, 8'h00, 1, 0, 0, 0, 1'b0);
        op = env.sw.ring_sq(3, 1);
        while (!op.done && !tb_ocn_check_pkg::failed) begin
          @(posedge env.sys.clk);
          drain();
        end
        while (be_count(3, -1, op.w_cycle) == 0 && !tb_ocn_check_pkg::failed) begin
          @(posedge env.sys.clk);
          drain();
        end
        for (int i = logged; i < env.be.cmd_log.size(); i++)
        if (int'(env.be.cmd_log[i].func) == 3) samples.push_back(
            int'(env.be.cmd_first_valid[i] - op.w_cycle));
      end
    end
    mon.on = 1'b0;
    samples.sort();
    if (samples.size() > 0) worst = samples[samples.size()-1];
    $display("tb: light function: %0d samples, median %0d, worst %0d cycles, limit %0d",
             samples.size(), samples.size() > 0 ? samples[samples.size()/2] : 0, worst, limit);
    check(samples.size() >= 20, "too few light function samples");
    check(worst <= limit, $sformatf(
          "light function dispatch took %0d cycles beside the flood, limit %0d", worst, limit));
    for (int d = 0; d < 2; d++) begin
      longint sum;
      bytes[d][0] = mon.bytes(d == 1, 1);
      bytes[d][1] = mon.bytes(d == 1, 4);
      sum = bytes[d][0] + bytes[d][1];
      check(sum > 0, "no data moved in the window");
      if (sum > 0)
        check_share($sformatf("%s bytes of function 1 beside function 4", d == 0 ? "read" : "write"
                    ), real'(bytes[d][0]) / real'(sum), 0.5, 0.06);
    end
    check(ocn_model_cq_peak(2, 1) == 15, $sformatf(
          "the CQ that is never drained peaked at %0d entries", ocn_model_cq_peak(2, 1)));

    // function 2 drains again, and its parked completions are written
    stuck.stopped = 1'b0;
    env.sw.next_any = 0;
    finish();
  endtask

endclass
