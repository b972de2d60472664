typedef class tb_ocn_tests_traffic;
typedef class tb_ocn_tests_random;

// directed top-level tests, selected by name
class tb_ocn_tests;
  tb_ocn_env env;
  int cid_next;
  longint unsigned list_next;
  longint unsigned data_next;

  localparam longint unsigned ASQ_BASE = 64'h0001_0000;
  localparam longint unsigned ACQ_BASE = 64'h0002_0000;
  localparam longint unsigned CQ_BASE = 64'h0010_0000;
  localparam longint unsigned SQ_BASE = 64'h0040_0000;
  localparam longint unsigned DATA_BASE = 64'h1000_0000;
  localparam longint unsigned LIST_BASE = 64'h2000_0000;
  localparam longint unsigned MSIX_BASE = 64'hFEE0_0000;
  localparam int unsigned CC_ENABLE = 32'h0046_0001;

  function new(tb_ocn_env env);
    this.env = env;
    this.cid_next = 1;
    this.list_next = LIST_BASE;
    this.data_next = DATA_BASE;
  endfunction

  task automatic run(string name);
    case (name)
      "top_enable": t_enable();
      "top_admin": t_admin();
      "top_io_queues": t_io_queues();
      "top_prp_page": t_prp_page();
      "top_prp_two_pages": t_prp_two_pages();
      "top_prp_list": t_prp_list();
      "top_prp_chain": t_prp_chain();
      "top_cq_wrap": t_cq_wrap();
      "top_cq_shared": t_cq_shared();
      "top_msix": t_msix();
      "top_db_range": t_db_range();
      "top_cpl_behind_xfer": t_cpl_behind_xfer();
      "top_hw_reset": t_hw_reset();
      "top_latency": t_latency();
      "top_host_error": t_host_error();
      default: begin
        tb_ocn_tests_traffic traffic = new(this);
        tb_ocn_tests_random full = new(this);
        if (full.known(name)) full.run(name);
        else if (traffic.known(name)) traffic.run(name);
        else tb_fail($sformatf("unknown test \"%s\"", name));
      end
    endcase
  endtask

  // building blocks

  function void check(bit condition, string text);
    if (!condition) tb_fail(text);
  endfunction

  function int new_cid();
    cid_next = (cid_next + 1) % 65536;
    return cid_next;
  endfunction

  function logic [511:0] sqe(logic [7:0] opcode, int cid, int nsid, longint unsigned prp1,
                             longint unsigned prp2, int unsigned cdw10 = 0, int unsigned cdw11 = 0,
                             int unsigned cdw12 = 0, int psdt = 0);
    logic [511:0] s = '0;
    s[7:0] = opcode;
    s[15:14] = 2'(psdt);
    s[31:16] = 16'(cid);
    s[63:32] = 32'(nsid);
    s[255:192] = prp1;
    s[319:256] = prp2;
    s[351:320] = cdw10;
    s[383:352] = cdw11;
    s[415:384] = cdw12;
    return s;
  endfunction

  function longint unsigned cq_base(int func, int qid);
    return CQ_BASE + 64'h10_0000 * longint'(func) + 64'h1_0000 * longint'(qid);
  endfunction

  function longint unsigned sq_base(int func, int qid);
    return SQ_BASE + 64'h100_0000 * longint'(func) + 64'h4_0000 * longint'(qid);
  endfunction

  // page-aligned data pages with a one-page gap between them, so no two merge
  function longint unsigned data_page();
    longint unsigned page = data_next;
    data_next += 64'h2000;
    return page;
  endfunction

  function longint unsigned list_page();
    longint unsigned page = list_next;
    list_next += 64'h1000;
    return page;
  endfunction

  // PRP entries for a transfer over the given pages, with list pages taken
  // from lists in order (the first may start at any 8-byte offset)
  function void make_prps(longint unsigned pages[$], int offset, int length,
                          longint unsigned lists[$], output longint unsigned prp1,
                          output longint unsigned prp2);
    int first = 4096 - offset;
    int npages = length <= first ? 1 : 1 + (length - first + 4095) / 4096;
    int left = npages - 1;
    int next = 1;
    int list = 0;
    longint unsigned base;
    prp1 = pages[0] + longint'(offset);
    prp2 = 0;
    if (npages == 2) prp2 = pages[1];
    if (npages <= 2) return;
    prp2 = lists[0];
    base = lists[0];
    forever begin
      int slots = (4096 - int'(base[11:0])) / 8;
      if (left > slots) begin
        for (int i = 0; i < slots - 1; i++)
        env.host.sw_write64(base + 8 * longint'(i), pages[next++]);
        left -= slots - 1;
        list++;
        env.host.sw_write64(base + 8 * longint'(slots) - 8, lists[list]);
        base = lists[list];
      end else begin
        for (int i = 0; i < left; i++) env.host.sw_write64(base + 8 * longint'(i), pages[next++]);
        break;
      end
    end
  endfunction

  task automatic msix_vector(int func, int vector, bit masked);
    int unsigned entry = 32'h8000 + 16 * vector;
    env.write32(func, entry, 32'(MSIX_BASE) + 16 * vector);
    env.write32(func, entry + 4, 0);
    env.write32(func, entry + 8, 32'h4000 + vector);
    env.write32(func, entry + 12, 32'(masked));
  endtask

  task automatic enable(int func = 0, int unsigned cc = CC_ENABLE);
    int unsigned csts;
    int polls = 0;
    void'(env.sw.add_sq(func, 0, ASQ_BASE + 64'h1000 * longint'(func), 16));
    void'(env.sw.add_cq(func, 0, ACQ_BASE + 64'h1000 * longint'(func), 16));
    env.write32(func, 32'h24, 32'h000F_000F);
    env.write64(func, 32'h28, ASQ_BASE + 64'h1000 * longint'(func));
    env.write64(func, 32'h30, ACQ_BASE + 64'h1000 * longint'(func));
    msix_vector(func, 0, 1'b0);
    env.write32(func, 32'h14, cc);
    do begin
      env.read32(func, 32'h1C, csts);
      if (++polls > 500) begin
        tb_fail($sformatf("CSTS.RDY of function %0d not set after %0d reads", func, polls));
        return;
      end
    end while (!csts[0]);
  endtask

  task automatic namespace(int func = 0);
    ctl_rc_e rc;
    env.fw.ctl(CTL_NS_FORMAT, 0, 0, 64'h10_0000, 64'd1, rc);
    check(rc == CR_OK, $sformatf("namespace format answered %s", rc.name()));
    env.fw.ctl(CTL_NS_ATTACH, func, 0, 64'd1, 64'd0, rc);
    check(rc == CR_OK, $sformatf("namespace attach answered %s", rc.name()));
  endtask

  task automatic wait_cqe(int func, int cqid, int sqid, int cid, output tb_cqe e,
                          input int limit = 200000);
    int n = 0;
    e = null;
    while (e == null) begin
      @(posedge env.sys.clk);
      if (tb_ocn_check_pkg::failed) return;
      e = env.sw.find(func, cqid, sqid, cid);
      if (++n > limit) begin
        void'(ocn_model_pending());
        tb_fail($sformatf(
                "no CQE for function %0d sqid %0d cid %0d after %0d cycles, waiting for: %s",
                func,
                sqid,
                cid,
                limit,
                ocn_model_pending_text()
                ));
        return;
      end
    end
  endtask

  task automatic admin(int func, logic [511:0] s, output tb_cqe e);
    env.sw.post(func, 0, s);
    wait_cqe(func, 0, 0, int'(s[31:16]), e);
  endtask

  task automatic admin_ok(int func, logic [511:0] s);
    tb_cqe e;
    admin(func, s, e);
    if (e != null)
      check(e.status == STATUS_OK, $sformatf(
            "admin opcode 0x%02h completed with status 0x%04h", s[7:0], e.status));
  endtask

  task automatic create_cq(int func, int qid, int size, int vector, bit ien = 1'b1);
    void'(env.sw.add_cq(func, qid, cq_base(func, qid), size));
    admin_ok(func, sqe(
             8'h05,
             new_cid(),
             0,
             cq_base(
                 func, qid
             ),
             0,
             qid | (size - 1) << 16,
             1 | int'(ien) << 1 | vector << 16
             ));
  endtask

  task automatic create_sq(int func, int qid, int size, int cqid, int prio = 0);
    void'(env.sw.add_sq(func, qid, sq_base(func, qid), size));
    admin_ok(func, sqe(
             8'h01,
             new_cid(),
             0,
             sq_base(
                 func, qid
             ),
             0,
             qid | (size - 1) << 16,
             1 | prio << 1 | cqid << 16
             ));
  endtask

  task automatic bring_up(int func = 0);
    enable(func);
    namespace(func);
    create_cq(func, 1, 64, 1);
    create_sq(func, 1, 64, 1);
    msix_vector(func, 1, 1'b0);
  endtask

  // a read or write of whole 512-byte blocks over the given pages
  function int post_rw(int func, int sqid, bit write, longint unsigned pages[$], int offset,
                       int blocks, longint unsigned lists[$], bit ring = 1'b1);
    longint unsigned prp1;
    longint unsigned prp2;
    int length = 512 * blocks;
    int cid = new_cid();
    make_prps(pages, offset, length, lists, prp1, prp2);
    if (write) begin
      int done = 0;
      foreach (pages[i]) begin
        int start = i == 0 ? offset : 0;
        int take = 4096 - start < length - done ? 4096 - start : length - done;
        if (take <= 0) break;
        env.host.sw_pattern(pages[i] + longint'(start), take, cid);
        done += take;
      end
    end
    env.sw.post(func, sqid, sqe(
                write ? 8'h01 : 8'h02, cid, 1, prp1, prp2, 32'(cid * 16), 0, blocks - 1), ring);
    return cid;
  endfunction

  // pages for a transfer of length bytes starting at offset into the first
  function void pages_for(int offset, int length, output longint unsigned pages[$]);
    int need = length <= 4096 - offset ? 1 : 1 + (length - (4096 - offset) + 4095) / 4096;
    pages.delete();
    repeat (need) pages.push_back(data_page());
  endfunction

  task automatic rw_and_wait(int func, int sqid, int cqid, bit write, int offset, int blocks,
                             int list_offset = 0);
    longint unsigned pages[$];
    longint unsigned lists[$];
    tb_cqe e;
    int cid;
    pages_for(offset, 512 * blocks, pages);
    lists.push_back(list_page() + longint'(list_offset));
    cid = post_rw(func, sqid, write, pages, offset, blocks, lists);
    wait_cqe(func, cqid, sqid, cid, e);
    if (e != null)
      check(e.status == STATUS_OK, $sformatf(
            "%s cid %0d completed with status 0x%04h", write ? "write" : "read", cid, e.status));
  endtask

  task automatic finish();
    env.fw.release_aers();
    env.wait_idle();
  endtask

  // tests

  task automatic t_enable();
    longint unsigned value;
    int unsigned dword;
    tb_cqe e;
    env.read64(0, 32'h00, value);
    check(value == 64'h0040_0020_1403_0FFF, $sformatf("CAP reads 0x%016h", value));
    env.read32(0, 32'h08, dword);
    check(dword == 32'h0001_0400, $sformatf("VS reads 0x%08h", dword));
    env.read32(0, 32'h14, dword);
    env.read32(0, 32'h1C, dword);
    check(dword == 0, $sformatf("CSTS reads 0x%08h logged enable", dword));
    env.read64(0, 32'hC000, value);
    check(value == 0, "PBA not clear after reset");
    env.read64(0, 32'h8008, value);
    check(value[32], "MSI-X vector 0 not masked after reset");

    // admin registers take writes while disabled
    env.write32(0, 32'h24, 32'hFFFF_FFFF);
    env.read32(0, 32'h24, dword);
    check(dword == 32'h0FFF_0FFF, $sformatf("AQA reads 0x%08h after writing all ones", dword));
    env.write64(0, 32'h28, 64'h1234_5678_9ABC_DFFF);
    env.read64(0, 32'h28, value);
    check(value == 64'h1234_5678_9ABC_D000, $sformatf("ASQ reads 0x%016h", value));

    enable(0);
    env.read32(0, 32'h14, dword);
    check(dword == CC_ENABLE, $sformatf("CC reads 0x%08h after enable", dword));

    // ignored while enabled
    env.write32(0, 32'h24, 32'h0003_0003);
    env.read32(0, 32'h24, dword);
    check(dword == 32'h000F_000F, $sformatf("AQA changed to 0x%08h while enabled", dword));

    // the admin queues carry a command to firmware and back
    admin(0, sqe(8'h0A, new_cid(), 0, 0, 0, 32'h7), e);
    env.wait_idle();
    check(ocn_model_events_seen(0, int'(EVT_CC_CHANGE)) == 1, "no EVT_CC_CHANGE for the enable");
    check(ocn_model_msix_sent(0, 0) == 1, "admin CQE raised no MSI-X write on vector 0");
    finish();
  endtask

  task automatic t_admin();
    tb_cqe e;
    int aer[2];
    int bad;
    longint unsigned page;
    enable(0);

    admin_ok(0, sqe(8'h0A, new_cid(), 0, 0, 0, 32'h7));
    admin_ok(0, sqe(8'h09, new_cid(), 0, 0, 0, 32'h7, 32'h0003_0003));

    // identify data into one page, then across two with a PRP1 offset
    page = data_page();
    admin_ok(0, sqe(8'h06, new_cid(), 0, page, 0, 32'h1));
    admin_ok(0, sqe(8'h06, new_cid(), 0, data_page() + 64'h800, data_page(), 32'h1));

    // asynchronous event requests stay with firmware
    foreach (aer[i]) begin
      aer[i] = new_cid();
      env.sw.post(0, 0, sqe(8'h0C, aer[i], 0, 0, 0));
    end
    env.cycles(4000);
    foreach (aer[i])
      check(env.sw.find(0, 0, 0, aer[i]) == null,
            "an asynchronous event request completed while held");

    // PSDT 01b is refused for admin commands without reaching firmware
    bad = new_cid();
    admin(0, sqe(8'h0A, bad, 0, 0, 0, 32'h7, 0, 0, 1), e);
    if (e != null)
      check(e.status == mk_status(SCT_GENERIC, SC_INVALID_FIELD), $sformatf(
            "admin PSDT 01b status 0x%04h", e.status));
    foreach (env.fw.adm_log[i])
      check(int'(env.fw.adm_log[i].sqe[31:16]) != bad,
            "admin command with PSDT 01b reached firmware");
    check(env.fw.adm_log.size() == 6, $sformatf(
          "firmware got %0d admin commands, expected 6", env.fw.adm_log.size()));

    env.fw.release_aers();
    foreach (aer[i]) wait_cqe(0, 0, 0, aer[i], e);
    finish();
  endtask

  task automatic t_io_queues();
    tb_cqe e;
    int cid;
    enable(0);
    namespace(0);
    create_cq(0, 1, 16, 1);
    create_sq(0, 1, 32, 1);
    msix_vector(0, 1, 1'b0);

    // refused creates: QID 0, and an SQ on a CQ that does not exist
    admin(0, sqe(8'h05, new_cid(), 0, cq_base(0, 9), 0, 0 | 15 << 16, 32'h3), e);
    if (e != null) check(e.status != STATUS_OK, "create of CQ 0 succeeded");
    admin(0, sqe(8'h01, new_cid(), 0, sq_base(0, 2), 0, 2 | 15 << 16, 1 | 5 << 16), e);
    if (e != null) check(e.status != STATUS_OK, "create of an SQ on a missing CQ succeeded");

    // commands on the new queues
    repeat (4) begin
      cid = new_cid();
      env.sw.post(0, 1, sqe(8'h00, cid, 1, 0, 0));
    end
    wait_cqe(0, 1, 1, cid, e);

    // a CQ with an SQ bound cannot go, then both are deleted and made again
    admin(0, sqe(8'h04, new_cid(), 0, 0, 0, 1), e);
    if (e != null) check(e.status != STATUS_OK, "CQ deleted while an SQ was bound");
    admin_ok(0, sqe(8'h00, new_cid(), 0, 0, 0, 1));
    env.sw.remove_sq(0, 1);
    admin_ok(0, sqe(8'h04, new_cid(), 0, 0, 0, 1));
    env.sw.remove_cq(0, 1);
    create_cq(0, 1, 8, 1);
    create_sq(0, 1, 4, 1);
    repeat (6) begin
      cid = new_cid();
      env.sw.post(0, 1, sqe(8'h00, cid, 1, 0, 0));
      wait_cqe(0, 1, 1, cid, e);
    end
    finish();
  endtask

  task automatic t_prp_page();
    bring_up(0);
    rw_and_wait(0, 1, 1, 1'b0, 0, 8);
    rw_and_wait(0, 1, 1, 1'b1, 0, 8);
    // one block inside a page at a dword offset
    rw_and_wait(0, 1, 1, 1'b0, 32'h104, 1);
    rw_and_wait(0, 1, 1, 1'b1, 32'h104, 1);
    finish();
  endtask

  task automatic t_prp_two_pages();
    bring_up(0);
    // 3584 + 512 bytes
    rw_and_wait(0, 1, 1, 1'b0, 32'h200, 8);
    rw_and_wait(0, 1, 1, 1'b1, 32'h200, 8);
    // 2048 + 4096 bytes
    rw_and_wait(0, 1, 1, 1'b0, 32'h800, 12);
    rw_and_wait(0, 1, 1, 1'b1, 32'h800, 12);
    // two whole pages
    rw_and_wait(0, 1, 1, 1'b0, 0, 16);
    rw_and_wait(0, 1, 1, 1'b1, 0, 16);
    finish();
  endtask

  task automatic t_prp_list();
    bring_up(0);
    // four aligned pages with a list of three
    rw_and_wait(0, 1, 1, 1'b0, 0, 32);
    rw_and_wait(0, 1, 1, 1'b1, 0, 32);
    // PRP1 offset and a list pointer inside its page
    rw_and_wait(0, 1, 1, 1'b0, 32'h400, 22, 32'h100);
    rw_and_wait(0, 1, 1, 1'b1, 32'h400, 22, 32'h100);
    // 64 KB, sixteen pages
    rw_and_wait(0, 1, 1, 1'b0, 32'h600, 128, 32'h8);
    rw_and_wait(0, 1, 1, 1'b1, 32'h600, 128, 32'h8);
    finish();
  endtask

  // the first list page starts two slots before its end, so it chains at
  // once, and the later ones start at offset 0 unless offset_chain is set
  task automatic chain_rw(bit write, int blocks, int nlists, bit offset_chain = 1'b0);
    longint unsigned pages[$];
    longint unsigned lists[$];
    tb_cqe e;
    int cid;
    status_t want = offset_chain ? mk_status(SCT_GENERIC, SC_PRP_OFFSET_INVALID) : STATUS_OK;
    pages_for(32'h800, 512 * blocks, pages);
    for (int i = 0; i < nlists; i++)
      lists.push_back(list_page() + (i == 0 || (offset_chain && i < nlists - 1) ? 64'hFF0 : 64'h0));
    cid = post_rw(0, 1, write, pages, 32'h800, blocks, lists);
    wait_cqe(0, 1, 1, cid, e);
    if (e != null)
      check(e.status == want, $sformatf(
            "chained %s cid %0d status 0x%04h, expected 0x%04h",
            write ? "write" : "read",
            cid,
            e.status,
            want
            ));
  endtask

  task automatic t_prp_chain();
    bring_up(0);
    // 2048 + 3 x 4096 + 512 bytes: four entries over two list pages, ending mid-page
    chain_rw(1'b0, 29, 2);
    chain_rw(1'b1, 29, 2);
    // 2048 + 15 x 4096 + 1536 bytes: sixteen entries, fifteen on the second list page
    chain_rw(1'b0, 127, 2);
    chain_rw(1'b1, 127, 2);
    // a chained list pointer with a page offset ends the transfer with PRP Offset Invalid
    chain_rw(1'b0, 39, 3, 1'b1);
    chain_rw(1'b1, 39, 3, 1'b1);
    // the queue carries on
    chain_rw(1'b0, 29, 2);
    finish();
  endtask

  task automatic t_cq_wrap();
    tb_cqe e;
    int cid;
    enable(0);
    namespace(0);
    create_cq(0, 1, 4, 1);
    create_sq(0, 1, 8, 1);
    msix_vector(0, 1, 1'b0);
    // fourteen commands through a CQ of four: three passes and a half
    for (int i = 0; i < 14; i++) begin
      cid = new_cid();
      env.sw.post(0, 1, sqe(8'h00, cid, 1, 0, 0));
      if (i % 3 == 2 || i == 13) wait_cqe(0, 1, 1, cid, e);
    end
    env.wait_idle();
    check(env.sw.cqs[env.sw.key(0, 1)].consumed == 14, "CQEs missing after the wrap");
    check(ocn_model_msix_sent(0, 1) == 14, $sformatf(
          "%0d MSI-X writes on vector 1, expected 14", ocn_model_msix_sent(0, 1)));

    // the smallest and the largest queues, each SQ and CQ wrapped
    create_cq(0, 2, 2, 0, 1'b0);
    create_sq(0, 2, 2, 2);
    for (int i = 0; i < 5; i++) begin
      cid = new_cid();
      env.sw.post(0, 2, sqe(8'h00, cid, 1, 0, 0));
      wait_cqe(0, 2, 2, cid, e);
    end
    create_cq(0, 3, 4096, 0, 1'b0);
    create_sq(0, 3, 4096, 3);
    for (int batch = 0; batch < 4096 / 128 + 1; batch++) begin
      for (int i = 0; i < 128; i++) begin
        cid = new_cid();
        env.sw.post(0, 3, sqe(8'h00, cid, 1, 0, 0), i == 127);
      end
      wait_cqe(0, 3, 3, cid, e);
    end
    env.wait_idle();
    check(env.sw.cqs[env.sw.key(0, 2)].consumed == 5 &&
              env.sw.cqs[env.sw.key(0, 3)].consumed == 4096 + 128,
          "CQEs missing after the wraps of the smallest and largest queues");
    finish();
  endtask

  task automatic t_cq_shared();
    tb_cq cq;
    int last[3];
    tb_cqe e;
    enable(0);
    namespace(0);
    create_cq(0, 1, 8, 1);
    for (int q = 1; q <= 3; q++) create_sq(0, q, 32, 1);
    msix_vector(0, 1, 1'b0);

    // the host polls seldom and keeps one slot unreleased, so the CQ fills
    cq = env.sw.cqs[env.sw.key(0, 1)];
    cq.lag = 1;
    cq.poll_period = 6000;
    for (int i = 0; i < 15; i++)
      for (int q = 1; q <= 3; q++) begin
        longint unsigned pages[$];
        longint unsigned lists[$];
        case ((i + q) % 3)
          0: begin
            last[q-1] = new_cid();
            env.sw.post(0, q, sqe(8'h00, last[q-1], 1, 0, 0));
          end
          default: begin
            pages_for(0, 4096, pages);
            last[q-1] = post_rw(0, q, (i + q) % 3 == 1, pages, 0, 8, lists);
          end
        endcase
      end
    for (int q = 1; q <= 3; q++) wait_cqe(0, 1, q, last[q-1], e, 400000);
    for (int n = 0; n < 400000 && cq.consumed < 45 && !tb_ocn_check_pkg::failed; n++)
      @(posedge env.sys.clk);
    check(cq.consumed == 45, $sformatf("%0d CQEs on the shared CQ, expected 45", cq.consumed));
    check(ocn_model_cq_peak(0, 1) == 7, $sformatf(
          "the shared CQ of 8 peaked at %0d entries, so it never filled", ocn_model_cq_peak(0, 1)));
    cq.lag = 0;
    cq.poll_period = 1;
    finish();
  endtask

  task automatic t_msix();
    tb_cqe e;
    longint unsigned value;
    int cid;
    enable(0);
    namespace(0);
    msix_vector(0, 1, 1'b0);
    msix_vector(0, 2, 1'b0);
    msix_vector(0, 3, 1'b0);
    create_cq(0, 1, 16, 1);
    create_cq(0, 2, 16, 2);
    create_cq(0, 3, 16, 3, 1'b0);
    create_sq(0, 1, 16, 1);
    create_sq(0, 2, 16, 2);
    create_sq(0, 3, 16, 3);

    // delivery, one write per CQE
    repeat (3) begin
      env.sw.post(0, 1, sqe(8'h00, new_cid(), 1, 0, 0));
      env.sw.post(0, 2, sqe(8'h00, new_cid(), 1, 0, 0));
    end
    env.wait_idle();
    check(ocn_model_msix_sent(0, 1) == 3 && ocn_model_msix_sent(0, 2) == 3,
          "MSI-X count differs after delivery");

    // vector mask: the CQEs set the PBA bit, and the unmask sends one write
    env.write32(0, 32'h801C, 1);
    repeat (2) env.sw.post(0, 1, sqe(8'h00, new_cid(), 1, 0, 0));
    env.wait_idle();
    check(ocn_model_msix_sent(0, 1) == 3, "MSI-X write while the vector was masked");
    env.read64(0, 32'hC000, value);
    check(value == 64'h2, $sformatf("PBA reads 0x%016h while vector 1 is pending", value));
    env.write32(0, 32'h801C, 0);
    env.wait_idle();
    check(ocn_model_msix_sent(0, 1) == 4, "no single MSI-X write after the unmask");
    env.read64(0, 32'hC000, value);
    check(value == 0, $sformatf("PBA reads 0x%016h after the unmask", value));

    // function mask level
    env.sys.func_mask[0] <= 1'b1;
    env.cycles(2100);
    env.sw.post(0, 2, sqe(8'h00, new_cid(), 1, 0, 0));
    env.wait_idle();
    env.read64(0, 32'hC000, value);
    check(value == 64'h4, $sformatf("PBA reads 0x%016h under the function mask", value));
    env.sys.func_mask[0] <= 1'b0;
    env.cycles(2100);
    env.wait_idle();
    check(ocn_model_msix_sent(0, 2) == 4, "no MSI-X write after the function mask cleared");

    // MSI-X enable level
    env.sys.msix_en[0] <= 1'b0;
    env.cycles(2100);
    env.sw.post(0, 1, sqe(8'h00, new_cid(), 1, 0, 0));
    env.wait_idle();
    check(ocn_model_pba(0, 1) == 1, "no pending bit while MSI-X was disabled");
    env.sys.msix_en[0] <= 1'b1;
    env.cycles(2100);
    env.wait_idle();
    check(ocn_model_msix_sent(0, 1) == 5, "no MSI-X write after MSI-X was enabled");

    // a CQ without interrupts raises none
    repeat (3) begin
      cid = new_cid();
      env.sw.post(0, 3, sqe(8'h00, cid, 1, 0, 0));
    end
    wait_cqe(0, 3, 3, cid, e);
    env.wait_idle();
    check(ocn_model_msix_sent(0, 3) == 0, "MSI-X write for a CQ with interrupts disabled");
    finish();
  endtask

  task automatic t_db_range();
    tb_cqe e;
    int cid;
    bring_up(0);
    create_cq(0, 2, 4, 1);
    create_sq(0, 2, 8, 2);

    // SQ tail equal to the size, and far beyond it
    env.write32(0, 32'h1000 + 8 * 2, 8);
    env.wait_idle();
    env.write32(0, 32'h1000 + 8 * 2, 32'hFFFF);
    env.wait_idle();
    // CQ head beyond the size, and one past the tail
    env.write32(0, 32'h1000 + 8 * 2 + 4, 4);
    env.wait_idle();
    env.write32(0, 32'h1000 + 8 * 2 + 4, 2);
    env.wait_idle();
    // queues that do not exist
    env.write32(0, 32'h1000 + 8 * 7, 1);
    env.wait_idle();
    env.write32(0, 32'h1000 + 8 * 7 + 4, 1);
    env.wait_idle();
    check(ocn_model_events_seen(0, int'(EVT_SQ_DB_INVALID)) == 3, $sformatf(
          "%0d SQ doorbell events, expected 3", ocn_model_events_seen(0, int'(EVT_SQ_DB_INVALID))));
    check(ocn_model_events_seen(0, int'(EVT_CQ_DB_INVALID)) == 3, $sformatf(
          "%0d CQ doorbell events, expected 3", ocn_model_events_seen(0, int'(EVT_CQ_DB_INVALID))));
    check(env.be.cmd_log.size() == 0, "a command was fetched for an ignored doorbell");

    // the queues still work from where they were
    cid = new_cid();
    env.sw.post(0, 2, sqe(8'h00, cid, 1, 0, 0));
    wait_cqe(0, 2, 2, cid, e);
    finish();
  endtask

  task automatic t_cpl_behind_xfer();
    env.be.cpl_behind = 1'b1;
    bring_up(0);
    create_cq(0, 2, 16, 1);
    create_sq(0, 2, 32, 2);
    for (int i = 0; i < 24; i++) begin
      longint unsigned pages[$];
      longint unsigned lists[$];
      int blocks = 8 * (1 + i % 4);
      int offset = (i % 5) * 32'h200;
      pages_for(offset, 512 * blocks, pages);
      lists.push_back(list_page());
      void'(post_rw(0, 1 + i % 2, i % 3 != 0, pages, offset, blocks, lists));
    end
    env.wait_idle(400000);
    check(env.be.cmd_log.size() == 24, $sformatf(
          "%0d commands reached the back end, expected 24", env.be.cmd_log.size()));
    finish();
  endtask

  task automatic t_hw_reset();
    tb_bar_op cap;
    tb_bar_op cc;
    xfer_msg_t stray;
    longint unsigned value;
    bring_up(0);
    for (int i = 0; i < 12; i++) begin
      longint unsigned pages[$];
      longint unsigned lists[$];
      pages_for(0, 8192, pages);
      void'(post_rw(0, 1, i % 2 == 1, pages, 0, 16, lists));
    end
    env.cycles(1500);
    check(!env.host.idle(), "no host traffic in flight when the reset was applied");

    // reset in mid-traffic, with an access queued on three ports for the first cycle after it
    env.sys.rst_n <= 1'b0;
    env.cycles(2);
    cap = env.bar.read(0, 32'h0, 3);
    env.fw.send_ctl(env.fw.make_ctl(CTL_TICK, 0, 0, 64'd53300, 64'd0));
    stray = env.fw.make_cpl(tag_t'(5), 32'h1, 32'h2, STATUS_OK);
    env.be.xfer_q.push_back(stray);
    env.cycles(18);
    env.sys.rst_n <= 1'b1;
    env.wait_op(cap);
    check(cap.ar_cycle == env.reset_end + 1, $sformatf(
          "BAR read offered at the first cycle after reset was accepted %0d cycles late",
          cap.ar_cycle - env.reset_end - 1
          ));
    check(cap.rdata == 64'h0040_0020_1403_0FFF, $sformatf("CAP reads 0x%016h after reset", cap.rdata
          ));
    check(env.fw.last_ctl_cycle == env.reset_end + 1,
          "control request offered at the first cycle after reset was not accepted in it");
    check(env.be.last_xfer_cycle == env.reset_end + 1,
          "back-end message offered at the first cycle after reset was not accepted in it");
    cc = env.bar.read(0, 32'h10, 3);
    env.wait_op(cc);
    check(cc.rdata == 0, $sformatf("CC and INTMC read 0x%016h after reset", cc.rdata));
    env.read64(0, 32'h18, value);
    check(value == 0, $sformatf("CSTS reads 0x%016h after reset", value));
    env.wait_idle();
    check(ocn_model_events_seen(0, int'(EVT_STRAY_CPL)) == 1,
          "no stray completion event after reset");

    // reset again at idle, with a BAR read queued for the first cycle after it
    env.sys.rst_n <= 1'b0;
    env.cycles(2);
    cap = env.bar.read(0, 32'h0, 3);
    env.cycles(18);
    env.sys.rst_n <= 1'b1;
    env.wait_op(cap);
    check(cap.ar_cycle == env.reset_end + 1, $sformatf(
          "BAR read offered at the first cycle after the idle reset was accepted %0d cycles late",
          cap.ar_cycle - env.reset_end - 1
          ));
    check(cap.rdata == 64'h0040_0020_1403_0FFF, $sformatf(
          "CAP reads 0x%016h after the idle reset", cap.rdata));
    env.wait_idle();

    // the block starts again from nothing
    data_next = DATA_BASE + 64'h100_0000;
    bring_up(0);
    for (int i = 0; i < 6; i++) rw_and_wait(0, 1, 1, i % 2 == 1, 0, 16);
    finish();
  endtask

  task automatic error_rw(bit write, int page, longint unsigned from, longint unsigned length);
    longint unsigned pages[$];
    longint unsigned lists[$];
    tb_cqe e;
    int cid;
    pages_for(0, 12288, pages);
    lists.push_back(list_page());
    env.host.add_error(pages[page] + from, length, write, !write);
    cid = post_rw(0, 1, write, pages, 0, 24, lists);
    wait_cqe(0, 1, 1, cid, e);
    if (e != null)
      check(e.status == mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR), $sformatf(
            "%s with a host %s error completed with status 0x%04h",
            write ? "write" : "read",
            write ? "read" : "write",
            e.status
            ));
  endtask

  task automatic t_host_error();
    tb_cqe e;
    bring_up(0);
    // a read error in the middle page of a write, and a write error in the last page of a read
    error_rw(1'b1, 1, 64'h200, 64'h20);
    error_rw(1'b0, 2, 64'h0, 64'h1000);
    // an error on a PRP list entry
    begin
      longint unsigned pages[$];
      longint unsigned lists[$];
      int cid;
      pages_for(0, 12288, pages);
      lists.push_back(list_page());
      env.host.add_error(lists[0] + 8, 8, 1'b1, 1'b0);
      cid = post_rw(0, 1, 1'b0, pages, 0, 24, lists);
      wait_cqe(0, 1, 1, cid, e);
      if (e != null)
        check(e.status == mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR), $sformatf(
              "list read error status 0x%04h", e.status));
    end
    // the block carries on
    rw_and_wait(0, 1, 1, 1'b0, 0, 16);
    rw_and_wait(0, 1, 1, 1'b1, 0, 16);
    finish();
  endtask

  task automatic t_latency();
    int worst = 0;
    int limit;
    env.host.jitter_pct = 0;
    env.set_stall(0);
    bring_up(0);
    env.wait_idle();
    limit = env.host.latency + 48;
    for (int i = 0; i < 8; i++) begin
      tb_bar_op op;
      tb_cqe e;
      int logged = env.be.cmd_log.size();
      int cid = new_cid();
      int cycles;
      env.sw.post(0, 1, sqe(8'h00, cid, 1, 0, 0), 1'b0);
      op = env.sw.ring_sq(0, 1);
      env.wait_op(op);
      wait_cqe(0, 1, 1, cid, e);
      if (env.be.cmd_log.size() != logged + 1) begin
        tb_fail("latency sample did not dispatch exactly one command");
        return;
      end
      cycles = int'(env.be.cmd_first_valid[logged] - op.w_cycle);
      $display("tb: doorbell to dispatch sample %0d: %0d cycles", i, cycles);
      if (cycles > worst) worst = cycles;
      env.wait_idle();
    end
    $display("measure: doorbell_to_dispatch cycles=%0d host_latency=%0d limit=%0d", worst,
             env.host.latency, limit);
    check(worst <= limit, $sformatf("doorbell to dispatch took %0d cycles, limit %0d", worst, limit
          ));
    finish();
  endtask

endclass
