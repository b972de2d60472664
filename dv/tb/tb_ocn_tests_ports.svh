class tb_ocn_tests_ports extends tb_ocn_tests_bar;
  bit virt_en;
  baddr_t admin_buf;

  localparam longint unsigned CAP_RESET = 64'h0040_0020_1403_0FFF;

  function new(tb_ocn_env env);
    super.new(env);
    virt_en   = 1'b1;
    admin_buf = 32'hC000_0000;
  endfunction

  function bit owns_ports(string name);
    case (name)
      "top_sq_create_tags_held", "top_evt_hold_bar", "top_done_hold_sources", "top_flr_bar_edge",
          "top_bar_reserved_window", "top_reset_between_edges", "top_done_hold_fw_full",
          "top_done_hold_be_full", "top_done_hold_one_func", "top_done_hold_fw_long",
          "top_done_hold_owed_limit", "top_flr_bar_rready", "top_flr_bar_bready_unmask",
          "top_flr_bar_bready_cc":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_ports(string name);
    case (name)
      "top_sq_create_tags_held": t_sq_create_tags_held();
      "top_evt_hold_bar": t_evt_hold_bar();
      "top_done_hold_sources": t_done_hold_sources();
      "top_flr_bar_edge": t_flr_bar_edge();
      "top_bar_reserved_window": t_bar_reserved_window();
      "top_reset_between_edges": t_reset_between_edges();
      "top_done_hold_fw_full": t_done_hold_fw_full();
      "top_done_hold_be_full": t_done_hold_be_full();
      "top_done_hold_one_func": t_done_hold_one_func();
      "top_done_hold_fw_long": t_done_hold_fw_long();
      "top_done_hold_owed_limit": t_done_hold_owed_limit();
      "top_flr_bar_rready": t_flr_bar_rready();
      "top_flr_bar_bready_unmask": t_flr_bar_bready(1'b0);
      "top_flr_bar_bready_cc": t_flr_bar_bready(1'b1);
      default: tb_fail($sformatf("unknown test \"%s\"", name));
    endcase
  endtask

  // building blocks

  task automatic answered_within(tb_bar_op op, int limit, string what);
    int n = 0;
    while (!op.done && !failed()) begin
      @(posedge env.sys.clk);
      if (++n > limit) begin
        tb_fail($sformatf(
                "%s at 0x%06h not answered in %0d cycles, expected its %s within them",
                what,
                op.addr,
                limit,
                op.write ? "B response" : "R data"
                ));
        return;
      end
    end
  endtask

  task automatic ctl_within(ctl_op_e op, int func, int index, longint unsigned arg0,
                            longint unsigned arg1, int limit, output ctl_rc_e rc,
                            output bit answered);
    ctl_rc_e got = CR_INVALID;
    bit done = 1'b0;
    fork
      begin
        env.fw.ctl(op, func, index, arg0, arg1, got);
        done = 1'b1;
      end
    join_none
    for (int n = 0; n < limit && !done && !failed(); n++) @(posedge env.sys.clk);
    rc = got;
    answered = done;
  endtask

  // Admin commands of 512 bytes from the buffer to the host. The test takes
  // them in place of firmware and sends their transfers once all have come,
  // so that their dones wait together.
  task automatic admin_post(int func, int count);
    env.fw.manual = 1'b1;
    for (int i = 0; i < count; i++)
      env.sw.post(func, 0, sqe(8'h06, new_cid(), 0, data_page(), 0, 32'h1));
  endtask

  task automatic admin_take(int count, int limit, ref tag_t tags[$]);
    adm_cmd_t taken[$];
    for (int n = 0; n < limit && tags.size() + taken.size() < count && !failed(); n++) begin
      @(posedge env.sys.clk);
      while (env.fw.manual_q.size() > 0) taken.push_back(env.fw.manual_q.pop_front());
    end
    foreach (taken[k]) begin
      baddr_t addr = admin_buf;
      int length = admin_length(taken[k].sqe);
      admin_buf += baddr_t'((length + 1023) / 1024 * 1024);
      for (int i = 0; i < length; i++)
      env.bufm.sw_write(longint'(addr) + longint'(i), 8'(i * 5 + int'(taken[k].tag)));
      env.fw.xfer_q.push_back(env.fw.make_xfer(taken[k].tag, DIR_B2H, 0, length, length, addr));
      tags.push_back(taken[k].tag);
    end
  endtask

  // Get Log Page moves NUMDL + 1 dwords, every other admin command 512 bytes
  function int admin_length(logic [511:0] s);
    return s[7:0] == 8'h02 ? 4 * (int'(s[351:336]) + 1) : 512;
  endfunction

  // a Get Log Page over as many pages as its length needs
  function void log_post(int func, int length);
    longint unsigned pages[$];
    longint unsigned lists[$];
    longint unsigned prp1;
    longint unsigned prp2;
    pages_for(0, length, pages);
    make_prps(pages, 0, length, lists, prp1, prp2);
    env.fw.manual = 1'b1;
    env.sw.post(func, 0, sqe(8'h02, new_cid(), 0, prp1, prp2, 32'h1 | (length / 4 - 1) << 16));
  endfunction

  // the completion of each admin command follows its done
  task automatic admin_complete(tag_t tags[$], int limit);
    int n = 0;
    while (tags.size() > 0 && !failed()) begin
      @(posedge env.sys.clk);
      for (int i = env.fw.done_log.size() - 1; i >= 0; i--) begin
        xfer_done_t d = env.fw.done_log[i];
        int found[$] = tags.find_first_index(t) with (t == d.tag);
        if (found.size() == 0) continue;
        env.fw.xfer_q.push_back(env.fw.make_cpl(
                                d.tag, 32'd0, 32'd0, d.code == XD_ERROR ? d.status : STATUS_OK));
        tags.delete(found[0]);
        env.fw.done_log.delete(i);
      end
      if (++n > limit)
        tb_fail($sformatf("%0d admin transfers had no done in %0d cycles", tags.size(), limit));
    end
    env.fw.manual = 1'b0;
  endtask

  function int dones_of(tag_t tags[$]);
    int n = 0;
    foreach (env.fw.done_log[i]) foreach (tags[k]) if (env.fw.done_log[i].tag == tags[k]) n++;
    return n;
  endfunction

  function int cqes_of(int func, int cq, int sq, int cids[$]);
    int n = 0;
    foreach (cids[i]) if (env.sw.find(func, cq, sq, cids[i]) != null) n++;
    return n;
  endfunction

  task automatic fw_xfers_sent();
    for (int n = 0; n < 20000 && env.fw.xfer_q.size() > 0 && !failed(); n++) @(posedge env.sys.clk);
    check(env.fw.xfer_q.size() == 0, $sformatf(
          "%0d firmware transfer messages not accepted in 20000 cycles", env.fw.xfer_q.size()));
  endtask

  // tests

  // An SQ is created while firmware holds six admin dones, and its first
  // command is fetched before they are taken. Its delete is answered once
  // that command has its CQE.
  task automatic t_sq_create_tags_held();
    tag_t tags[$];
    tb_cqe e;
    ctl_rc_e rc;
    bit answered;
    int cid;
    env.set_stall(0);
    enable(0);
    namespace(0);
    create_cq(0, 1, 16, 1);
    msix_vector(0, 1, 1'b0);
    env.wait_idle();

    env.fw.done_hold = 1'b1;
    admin_post(0, 6);
    admin_take(6, 20000, tags);
    check(tags.size() == 6, $sformatf("%0d of 6 admin commands reached firmware", tags.size()));
    fw_xfers_sent();
    env.cycles(3000);
    check(env.fw.vif.done_valid, "no firmware done waiting after six admin transfers");

    void'(env.sw.add_sq(0, 1, sq_base(0, 1), 16));
    ctl_within(CTL_SQ_CREATE, 0, 1, sq_base(0, 1), 64'd15 | 64'd1 << 16, 2000, rc, answered);
    check(answered && rc == CR_OK, $sformatf(
          "CTL_SQ_CREATE of SQ 1 with six firmware dones held: expected CR_OK, seen %s",
          answered ? rc.name() : "no response in 2000 cycles"
          ));
    cid = io(0, 1, 1'b0, 1);
    env.cycles(2000);

    env.fw.done_hold = 1'b0;
    admin_complete(tags, 20000);
    wait_cqe(0, 1, 1, cid, e, 20000);
    if (e != null)
      check(e.status == STATUS_OK, $sformatf(
            "Read cid %0d on the new SQ: expected status 0, seen 0x%04h", cid, e.status));

    ctl_within(CTL_SQ_DELETE, 0, 1, 0, 0, 2000, rc, answered);
    check(answered && rc == CR_OK, $sformatf(
          "CTL_SQ_DELETE of SQ 1 after its only command had its CQE: expected CR_OK within 2000 cycles, seen %s",
          answered ? rc.name() : "no response"
          ));
    env.sw.remove_sq(0, 1);
    finish();
  endtask

  // Firmware holds its event port while every other function raises doorbell
  // events. Function 30 keeps its BAR and its transfers, and afterwards each
  // function gives one event of each type.
  task automatic t_evt_hold_bar();
    int victim = NUM_FUNC > 30 ? 30 : NUM_FUNC - 1;
    int raised = 0;
    int cid;
    int admin_cid;
    tb_bar_op op;
    tb_cqe e;
    longint unsigned pages[$];
    longint unsigned lists[$];
    env.fw.stall_pct = 0;
    split_funcs(NUM_FUNC);
    for (int f = 0; f < NUM_FUNC; f++) if (f != victim) enable(f);
    up(victim, 16, 16);
    env.wait_idle();
    for (int f = 0; f < NUM_FUNC; f++) if (f != victim) forget(f);

    // SQ 7 and CQ 7 were never created, and a second SQ write finds its type disarmed
    env.fw.evt_hold = 1'b1;
    for (int round = 0; round < 3 && !failed(); round++)
      for (int f = 0; f < NUM_FUNC && !failed(); f++) begin
        if (f == victim) continue;
        op = env.bar.write32(f, 32'h1000 + 8 * 7 + (round == 1 ? 4 : 0), 1 + round);
        answered_within(op, 2000, $sformatf(
                        "invalid %s doorbell of function %0d, %0d events pending before it,",
                        round == 1 ? "CQ head" : "SQ tail",
                        f,
                        raised
                        ));
        if (round < 2) raised++;
      end
    env.cycles(100);
    check(env.fw.vif.evt_valid, "no event offered while firmware holds i_fw_evt_ready low");

    // another function's registers, table and doorbell
    op = env.bar.read(victim, 32'h1C, 2);
    answered_within(op, 2000, $sformatf(
                    "CSTS read of function %0d with %0d events pending", victim, raised));
    check(failed() || op.dword() == 32'h1, $sformatf(
          "CSTS of function %0d reads 0x%08h, expected 1", victim, op.dword()));
    op = env.bar.write32(victim, 32'h8028, 32'h4402);
    answered_within(op, 2000, $sformatf(
                    "MSI-X table write of function %0d with %0d events pending", victim, raised));
    pages_for(0, 512, pages);
    cid = post_rw(victim, 1, 1'b0, pages, 0, 1, lists, 1'b0);
    op  = env.sw.ring_sq(victim, 1);
    answered_within(op, 2000, $sformatf(
                    "valid SQ tail doorbell of function %0d with %0d events pending", victim, raised
                    ));
    wait_cqe(victim, 1, 1, cid, e, 20000);
    if (e != null)
      check(e.status == STATUS_OK, $sformatf(
            "Read cid %0d of function %0d completed with 0x%04h", cid, victim, e.status));

    // an admin command whose data and completion come from firmware
    admin_cid = new_cid();
    env.sw.post(victim, 0, sqe(8'h06, admin_cid, 0, data_page(), 0, 32'h1));
    wait_cqe(victim, 0, 0, admin_cid, e, 20000);
    check(failed() || env.fw.vif.evt_valid, "events taken while firmware held i_fw_evt_ready low");

    env.fw.evt_hold = 1'b0;
    env.wait_idle();
    for (int f = 0; f < NUM_FUNC && !failed(); f++) begin
      int sq_events = events_of(f, EVT_SQ_DB_INVALID);
      int cq_events = events_of(f, EVT_CQ_DB_INVALID);
      if (f == victim) continue;
      check(sq_events == 1 && cq_events == 1, $sformatf(
            "function %0d gave %0d SQ and %0d CQ doorbell events, expected one of each",
            f,
            sq_events,
            cq_events
            ));
    end
    finish();
  endtask

  // A held done queue holds back only the transfers of its own source, each
  // way round. Both ways are run before the test reports.
  task automatic t_done_hold_sources();
    int held = 6;
    int limit = 10000;
    tag_t tags[$];
    int cids[$];
    int done;
    string seen = "";
    env.set_stall(0);
    split_funcs(2);
    up(0);
    enable(1);
    env.wait_idle();

    // firmware holds the dones of function 1, function 0 reads
    env.fw.done_hold = 1'b1;
    admin_post(1, held);
    admin_take(held, 20000, tags);
    check(tags.size() == held, $sformatf(
          "%0d of %0d admin commands of function 1 reached firmware", tags.size(), held));
    fw_xfers_sent();
    env.cycles(3000);
    check(env.fw.vif.done_valid, "no firmware done waiting after the admin transfers");
    for (int i = 0; i < 10; i++) cids.push_back(io(0, 1, 1'b0, 1));
    for (int n = 0; n < limit && cqes_of(0, 1, 1, cids) < 10 && !failed(); n++)
      @(posedge env.sys.clk);
    done = cqes_of(0, 1, 1, cids);
    if (done < 10)
      seen = $sformatf(
          "firmware holding i_fw_done_ready low with %0d dones waiting: %0d of 10 Reads of function 0 had their CQE in %0d cycles, expected 10",
          held,
          done,
          limit
      );
    check(failed() || env.fw.vif.done_valid, "firmware done taken while held");
    env.fw.done_hold = 1'b0;
    admin_complete(tags, 40000);
    env.wait_idle(400000);
    done = cqes_of(0, 1, 1, cids);
    check(done == 10, $sformatf("%0d of 10 Reads of function 0 completed", done));

    // the back end holds the dones of function 0, firmware moves admin data of function 1
    cids.delete();
    tags.delete();
    env.be.done_hold = 1'b1;
    for (int i = 0; i < held; i++) cids.push_back(io(0, 1, 1'b0, 1));
    for (int n = 0; n < 20000 && env.be.wait_cpl.size() < held && !failed(); n++)
      @(posedge env.sys.clk);
    env.cycles(3000);
    check(env.be.vif.done_valid && env.be.xfer_q.size() == 0,
          "no back-end done waiting after the Reads moved");
    admin_post(1, held);
    admin_take(held, limit, tags);
    for (int n = 0; n < limit && dones_of(tags) < held && !failed(); n++) @(posedge env.sys.clk);
    done = dones_of(tags);
    if (done < held)
      seen = {
        seen,
        seen == "" ? "" : "; ",
        $sformatf(
            "back end holding i_be_done_ready low with %0d dones waiting: %0d of %0d admin commands of function 1 reached firmware and %0d had the done of their transfer in %0d cycles, expected %0d",
            held,
            tags.size(),
            held,
            done,
            limit,
            held
        )
      };
    check(failed() || env.be.vif.done_valid, "back-end done taken while held");
    env.be.done_hold = 1'b0;
    admin_take(held, 40000, tags);
    admin_complete(tags, 40000);
    env.wait_idle(400000);
    done = cqes_of(0, 1, 1, cids);
    check(done == held, $sformatf("%0d of %0d Reads of function 0 completed", done, held));
    check(seen == "", seen);
    finish();
  endtask

  // An admin command held by firmware keeps the FLR's drain from ending
  // until the test completes it, so every access given meets the drain.
  task automatic hold_admin(int func, output tag_t tag);
    int n = 0;
    env.fw.manual = 1'b1;
    env.sw.post(func, 0, sqe(8'h0A, new_cid(), 0, 0, 0, 32'h7));
    while (env.fw.manual_q.size() == 0 && !failed()) begin
      @(posedge env.sys.clk);
      if (++n > 20000)
        tb_fail($sformatf("admin command of function %0d did not reach firmware", func));
    end
    tag = env.fw.manual_q.pop_front().tag;
    forget(func);
  endtask

  // CTL_FLR while the BAR accesses queued before it are taken in every cycle
  task automatic flr_across(int func, tag_t held, output longint accepted);
    bit answered = 1'b0;
    env.cycles(24);
    env.fw.send_ctl(env.fw.make_ctl(CTL_FLR, func, 0, 0, 0));
    while (env.fw.ctl_q.size() > 0 && !failed()) @(posedge env.sys.clk);
    accepted = env.fw.last_ctl_cycle;
    bar_drain();
    env.fw.xfer_q.push_back(env.fw.make_cpl(held, 32'd0, 32'd0, STATUS_OK));
    env.fw.manual = 1'b0;
    for (int n = 0; n < 40000 && !answered && !failed(); n++) begin
      @(posedge env.sys.clk);
      foreach (env.fw.rsp_log[i])
      if (env.fw.rsp_log[i].op == CTL_FLR && int'(env.fw.rsp_log[i].func) == func) begin
        check(env.fw.rsp_log[i].rc == CR_OK, $sformatf(
              "CTL_FLR of function %0d answered %s", func, env.fw.rsp_log[i].rc.name()));
        env.fw.rsp_log.delete(i);
        answered = 1'b1;
        break;
      end
    end
    check(answered, $sformatf("CTL_FLR of function %0d not answered in 40000 cycles", func));
  endtask

  task automatic bar_flat_out();
    env.bar.stress = 1'b1;
    env.bar.max_writes = 64;
    env.bar.max_reads = 64;
    env.bar.gap_max = 0;
    env.bar.hold_pct = 0;
    env.bar.id_span = 256;
  endtask

  // BAR reads and MSI-X Message Data writes with handshakes just before an
  // FLR's acceptance are handled as before it
  task automatic t_flr_bar_edge();
    int func = NUM_FUNC > 6 ? 6 : NUM_FUNC - 1;
    tb_bar_op reads[$];
    tb_bar_op writes[$];
    tag_t held;
    longint accepted;
    longint unsigned value;
    logic [31:0] last_before;
    logic [31:0] allowed[$];
    tb_bar_op op;
    string seen = "";
    string early = "";
    string early_cycles = "";
    string last_written = "";
    string around = "";
    split_funcs(func + 1);
    up(func, 16, 16);
    env.wait_idle();

    // reads of CAP and of vector 0's data and control word
    hold_admin(func, held);
    bar_flat_out();
    for (int i = 0; i < 64; i++) begin
      op = env.bar.read(func, i % 2 == 0 ? 32'h0000 : 32'h8008, 3);
      op.check = 1'b0;
      reads.push_back(op);
    end
    flr_across(func, held, accepted);
    env.bar.set_stress(1'b0);
    foreach (reads[i]) begin
      longint unsigned want = reads[i].addr[15:0] == 16'h0 ? CAP_RESET : 64'h0000_0000_0000_4000;
      longint offset = reads[i].ar_cycle - accepted;
      if (offset < 0 && reads[i].rdata != want) begin
        if (early == "")
          early = $sformatf(
              "read of 0x%06h returned 0x%016h, expected 0x%016h",
              reads[i].addr,
              reads[i].rdata,
              want
          );
        early_cycles = {early_cycles, $sformatf(" T%0d", offset)};
      end else if (offset >= 8)
        check(reads[i].rdata == 0, $sformatf(
              "read of 0x%06h with its AR handshake %0d cycles after CTL_FLR's acceptance, in the drain, returned 0x%016h, expected 0",
              reads[i].addr,
              offset,
              reads[i].rdata
              ));
    end
    foreach (reads[i]) begin
      longint offset = reads[i].ar_cycle - accepted;
      if (offset >= -8 && offset < 8)
        around = {around, $sformatf(offset < 0 ? " T%0d" : " T+%0d", offset)};
    end
    $display("tb: CTL_FLR of function %0d accepted at cycle %0d (T), read AR handshakes at%s",
             func, accepted, around);
    if (early != "")
      seen = $sformatf(
          "BAR reads of function %0d with AR handshakes at%s, before CTL_FLR's acceptance at T, were handled as after it (first: %s)",
          func,
          early_cycles,
          early
      );
    check(reads[0].ar_cycle < accepted - 4 && reads[$].ar_cycle >= accepted + 8, $sformatf(
          "reads ran from cycle %0d to %0d, not across the acceptance at %0d",
          reads[0].ar_cycle,
          reads[$].ar_cycle,
          accepted
          ));

    // Message Data writes, each to vector 0
    enable(func);
    env.wait_idle();
    hold_admin(func, held);
    bar_flat_out();
    for (int i = 0; i < 64; i++) writes.push_back(env.bar.write32(func, 32'h8008, 32'h5100 + i));
    flr_across(func, held, accepted);
    env.bar.set_stress(1'b0);
    last_before = 32'h4000;
    foreach (writes[i]) begin
      longint handshake = writes[i].aw_cycle > writes[i].w_cycle ? writes[i].aw_cycle : writes[i].w_cycle;
      if (handshake < accepted) begin
        last_before = writes[i].data[31:0];
        last_written = $sformatf(
            " (its AW at T%0d and W at T%0d)",
            writes[i].aw_cycle - accepted,
            writes[i].w_cycle - accepted
        );
      end else if (handshake < accepted + 8) allowed.push_back(writes[i].data[31:0]);
    end
    allowed.push_back(last_before);
    op = env.bar.read(func, 32'h8008, 3);
    op.check = 1'b0;
    env.wait_op(op);
    value = op.rdata;
    if (!(value[31:0] inside {allowed}))
      seen = {
        seen,
        seen == "" ? "" : "; ",
        $sformatf(
            "vector 0 Message Data of function %0d reads 0x%08h after the FLR, expected 0x%08h, the last write whose handshakes came before CTL_FLR's acceptance%s%s",
            func,
            value[31:0],
            last_before,
            allowed.size() > 1 ? ", or one in the 8 cycles after it" : "",
            last_written
        )
      };
    check(value[63:32] == 32'h1, $sformatf(
          "vector 0 control word of function %0d reads 0x%08h after the FLR, expected 1 (masked)",
          func,
          value[63:32]
          ));
    check(writes[0].w_cycle < accepted - 4 && writes[$].aw_cycle >= accepted + 8, $sformatf(
          "writes ran from cycle %0d to %0d, not across the acceptance at %0d",
          writes[0].w_cycle,
          writes[$].aw_cycle,
          accepted
          ));
    check(seen == "", seen);
    finish();
  endtask

  // CTL_FLR of an idle function while the host holds a BAR ready low. Beats
  // taken before the start hold the drain's end, so the ready rises a fixed
  // time after the acceptance and the response follows it.
  task automatic flr_ready_held(int func, output longint accepted, output longint released,
                                output longint answered);
    bit seen = 1'b0;
    env.fw.send_ctl(env.fw.make_ctl(CTL_FLR, func, 0, 0, 0));
    while (env.fw.ctl_q.size() > 0 && !failed()) @(posedge env.sys.clk);
    accepted = env.fw.last_ctl_cycle;
    answered = accepted;
    while (env.cycle < accepted + 100 && !failed()) @(posedge env.sys.clk);
    env.bar.b_hold = 0;
    env.bar.r_hold = 0;
    released = env.cycle + 1;
    for (int n = 0; n < 2000 && !seen && !failed(); n++) begin
      foreach (env.fw.rsp_log[i])
      if (env.fw.rsp_log[i].op == CTL_FLR && int'(env.fw.rsp_log[i].func) == func) begin
        check(env.fw.rsp_log[i].rc == CR_OK, $sformatf(
              "CTL_FLR of function %0d answered %s", func, env.fw.rsp_log[i].rc.name()));
        env.fw.rsp_log.delete(i);
        seen = 1'b1;
        break;
      end
      if (!seen) @(posedge env.sys.clk);
    end
    check(seen, $sformatf(
          "CTL_FLR of function %0d not answered within 2000 cycles of the BAR ready rising", func));
    foreach (env.fw.rsp_history[i])
    if (env.fw.rsp_history[i].op == CTL_FLR && int'(env.fw.rsp_history[i].func) == func)
      answered = env.fw.rsp_history_cycle[i];
  endtask

  function string at_cycle(longint offset);
    return $sformatf(offset < 0 ? "T%0d" : "T+%0d", offset);
  endfunction

  // Reads of function 6 (0 on the lean build) taken while RREADY is low wait
  // in the block across a whole FLR. Those whose AR handshake came before
  // CTL_FLR's acceptance at T must return the values before it.
  task automatic t_flr_bar_rready();
    int func = !virt_en ? 0 : NUM_FUNC > 6 ? 6 : NUM_FUNC - 1;
    longint unsigned cc_word = longint'(CC_ENABLE) << 32;
    longint unsigned entry_before = 64'h0000_0000_0000_4000;
    longint unsigned entry_after = 64'h0000_0001_0000_4000;
    tb_bar_op reads[$];
    longint accepted;
    longint released;
    longint answered;
    int taken_early = 0;
    string early = "";
    string early_cycles = "";
    string late = "";
    string taken = "";
    if (!$test$plusargs("WATCHDOG=")) env.watchdog = 5000;
    split_funcs(func + 1);
    enable(func);
    env.wait_idle();
    forget(func);

    // CAP four times, then INTMC and CC alternating with vector 0's data and control
    bar_flat_out();
    env.bar.r_hold = 1 << 30;
    for (int i = 0; i < 16; i++) begin
      int unsigned offset = i < 4 ? 32'h0000 : i % 2 == 0 ? 32'h0010 : 32'h8008;
      tb_bar_op op = env.bar.read(func, offset, 3);
      op.check = 1'b0;
      reads.push_back(op);
    end
    env.cycles(50);
    flr_ready_held(func, accepted, released, answered);
    bar_drain(2000);
    env.bar.set_stress(1'b0);

    foreach (reads[i]) begin
      longint offset = reads[i].ar_cycle - accepted;
      int unsigned word = reads[i].addr & 32'hFFFF;
      longint unsigned want_before = word == 0 ? CAP_RESET : word == 32'h10 ? cc_word : entry_before;
      longint unsigned want_after = word == 0 ? CAP_RESET : word == 32'h10 ? 0 : entry_after;
      taken = {taken, " ", at_cycle(offset)};
      if (offset < 0) begin
        taken_early++;
        if (reads[i].rdata != want_before) begin
          if (early == "")
            early = $sformatf(
                "read of 0x%06h returned 0x%016h, expected 0x%016h",
                reads[i].addr,
                reads[i].rdata,
                want_before
            );
          early_cycles = {early_cycles, " ", at_cycle(offset)};
        end
      end else if (offset >= 8 && reads[i].rdata != want_after &&
                   !(reads[i].ar_cycle < answered && reads[i].rdata == 0) && late == "")
        late = $sformatf(
            "read of 0x%06h with its AR handshake at %s returned 0x%016h, expected %s0x%016h",
            reads[i].addr,
            at_cycle(offset),
            reads[i].rdata,
            reads[i].ar_cycle < answered ? "0 or " : "",
            want_after
        );
    end
    $display(
        "tb: CTL_FLR of function %0d accepted at cycle %0d (T), RREADY high from T+%0d, answered at T+%0d, read AR handshakes at%s",
        func, accepted, released - accepted, answered - accepted, taken);
    check(taken_early > 4, $sformatf(
          "the case was not set up: only %0d reads of function %0d were taken before CTL_FLR's acceptance, expected one past the four of CAP",
          taken_early,
          func
          ));
    check(early == "", $sformatf(
          "BAR reads of function %0d with AR handshakes at%s, before CTL_FLR's acceptance at T, waited for RREADY past the FLR and were handled as after it (first: %s)",
          func,
          early_cycles,
          early
          ));
    check(late == "", late);
    finish();
  endtask

  // Message Data writes of vector 1, then an unmask of vector 0 and, with
  // cc_write set, a CC write of its own value, all taken while BREADY is low
  // and waiting in the block across a whole FLR. Every write taken before
  // CTL_FLR's acceptance is undone by the FLR.
  task automatic t_flr_bar_bready(bit cc_write);
    int func = !virt_en ? 0 : NUM_FUNC > 6 ? 6 : NUM_FUNC - 1;
    int data_writes = cc_write ? 6 : 7;
    tb_bar_op writes[$];
    tb_bar_op op;
    longint accepted;
    longint released;
    longint answered;
    longint unsigned value;
    int unsigned last_data = 0;
    bit all_before = 1'b1;
    int events = 0;
    int first_event;
    string taken = "";
    string event_text = "";
    if (!$test$plusargs("WATCHDOG=")) env.watchdog = 5000;
    split_funcs(func + 1);
    enable(func);
    env.wait_idle();
    forget(func);

    bar_flat_out();
    env.bar.b_hold = 1 << 30;
    for (int i = 0; i < data_writes; i++)
      writes.push_back(env.bar.write32(func, 32'h8018, 32'h5100 + i));
    writes.push_back(env.bar.write32(func, 32'h800C, 0));
    if (cc_write) writes.push_back(env.bar.write32(func, 32'h14, CC_ENABLE));
    env.cycles(50);
    first_event = env.fw.evt_log.size();
    flr_ready_held(func, accepted, released, answered);
    bar_drain(2000);
    env.bar.set_stress(1'b0);
    env.cycles(200);

    foreach (writes[i]) begin
      longint handshake = writes[i].aw_cycle > writes[i].w_cycle ? writes[i].aw_cycle : writes[i].w_cycle;
      taken = {taken, " ", at_cycle(handshake - accepted)};
      if (handshake >= accepted) all_before = 1'b0;
      else if (writes[i].addr[15:0] == 16'h8018) last_data = writes[i].data[31:0];
    end
    $display(
        "tb: CTL_FLR of function %0d accepted at cycle %0d (T), BREADY high from T+%0d, answered at T+%0d, write handshakes at%s",
        func, accepted, released - accepted, answered - accepted, taken);
    check(all_before, $sformatf(
          "the case was not set up: not every write of function %0d was taken before CTL_FLR's acceptance at T",
          func
          ));

    // masks set, CC and CSTS cleared, Message Data kept
    op = env.bar.read(func, 32'h8008, 3);
    op.check = 1'b0;
    env.wait_op(op);
    value = op.rdata;
    check(value == 64'h0000_0001_0000_4000, $sformatf(
          "vector 0 data and control word of function %0d reads 0x%016h after the FLR, expected 0x0000000100004000 (mask 1), because its unmask was taken before CTL_FLR's acceptance",
          func,
          value
          ));
    op = env.bar.read(func, 32'h8018, 3);
    op.check = 1'b0;
    env.wait_op(op);
    value = op.rdata;
    check(value == {32'h1, last_data}, $sformatf(
          "vector 1 data and control word of function %0d reads 0x%016h after the FLR, expected 0x%016h",
          func,
          value,
          {32'h1, last_data}
          ));
    op = env.bar.read(func, 32'h10, 3);
    op.check = 1'b0;
    env.wait_op(op);
    value = op.rdata;
    check(value == 0, $sformatf(
          "CC of function %0d reads 0x%08h after the FLR, expected 0, because every CC write was taken before CTL_FLR's acceptance",
          func,
          value[63:32]
          ));
    op = env.bar.read(func, 32'h18, 3);
    op.check = 1'b0;
    env.wait_op(op);
    value = op.rdata;
    check(value[63:32] == 0, $sformatf(
          "CSTS of function %0d reads 0x%08h after the FLR, expected 0", func, value[63:32]));
    for (int i = first_event; i < env.fw.evt_log.size(); i++)
    if (int'(env.fw.evt_log[i].func) == func) begin
      events++;
      if (event_text == "")
        event_text = $sformatf(
            " (first: type %0d info 0x%08h)", int'(env.fw.evt_log[i].etype), env.fw.evt_log[i].info);
    end
    check(events == 0, $sformatf(
          "function %0d raised %0d events after CTL_FLR's acceptance%s, expected none",
          func,
          events,
          event_text
          ));
    finish();
  endtask

  // windows of functions that do not exist read zero and ignore writes
  task automatic t_bar_reserved_window();
    int unsigned offsets[4] = '{32'h0000, 32'h0018, 32'h8008, 32'hC000};
    int funcs[3] = '{1, 2, NUM_FUNC - 1};
    longint unsigned value;
    tb_bar_op op;
    foreach (funcs[k])
      foreach (offsets[i]) begin
        op = env.bar.read(funcs[k], offsets[i], 3);
        answered_within(op, 2000, $sformatf("BAR read of function %0d", funcs[k]));
        if (!virt_en)
          check(op.rdata == 0, $sformatf(
                "BAR read of 0x%06h in a reserved function window returned 0x%016h, expected 0",
                op.addr,
                op.rdata
                ));
      end

    // function 0 keeps its own values
    env.write32(1, 32'h24, 32'h0003_0003);
    env.write32(1, 32'h8008, 32'h0000_7777);
    env.write32(1, 32'h800C, 32'h0);
    env.read64(0, 32'h20, value);
    check(value[63:32] == 0, $sformatf(
          "AQA of function 0 reads 0x%08h after writes to function 1", value[63:32]));
    env.read64(0, 32'h8008, value);
    check(value == 64'h1_0000_0000, $sformatf(
          "vector 0 of function 0 reads 0x%016h after writes to function 1", value));
    bring_up(0);
    rw_and_wait(0, 1, 1, 1'b0, 0, 8);
    finish();
  endtask

  // ready and valid outputs of every port, with their names
  function logic [23:0] handshakes();
    return {
      env.bar.vif.awready,
      env.bar.vif.wready,
      env.bar.vif.arready,
      env.bar.vif.bvalid,
      env.bar.vif.rvalid,
      env.host.vif.rready,
      env.host.vif.bready,
      env.host.vif.arvalid,
      env.host.vif.awvalid,
      env.host.vif.wvalid,
      env.bufm.vif.rready,
      env.bufm.vif.bready,
      env.bufm.vif.arvalid,
      env.bufm.vif.awvalid,
      env.bufm.vif.wvalid,
      env.fw.vif.ctl_ready,
      env.fw.vif.xfer_ready,
      env.fw.vif.adm_valid,
      env.fw.vif.ctl_rsp_valid,
      env.fw.vif.done_valid,
      env.fw.vif.evt_valid,
      env.be.vif.xfer_ready,
      env.be.vif.cmd_valid,
      env.be.vif.done_valid
    };
  endfunction

  function string handshake_names(logic [23:0] which);
    string names[24] = '{
        "o_bar_awready",
        "o_bar_wready",
        "o_bar_arready",
        "o_bar_bvalid",
        "o_bar_rvalid",
        "o_host_rready",
        "o_host_bready",
        "o_host_arvalid",
        "o_host_awvalid",
        "o_host_wvalid",
        "o_buf_rready",
        "o_buf_bready",
        "o_buf_arvalid",
        "o_buf_awvalid",
        "o_buf_wvalid",
        "o_fw_ctl_ready",
        "o_fw_xfer_ready",
        "o_fw_adm_valid",
        "o_fw_ctl_rsp_valid",
        "o_fw_done_valid",
        "o_fw_evt_valid",
        "o_be_xfer_ready",
        "o_be_cmd_valid",
        "o_be_done_valid"
    };
    string text = "";
    for (int i = 0; i < 24; i++) if (which[23-i]) text = {text, text == "" ? "" : " ", names[i]};
    return text;
  endfunction

  // i_rst_n falls half a cycle after an edge, and every output waits for
  // the edge that samples it
  task automatic reset_between_edges(string when);
    logic [23:0] earlier;
    logic [23:0] later;
    @(posedge env.sys.clk);
    #0.5;
    earlier = handshakes();
    env.sys.rst_n = 1'b0;
    #1.4;
    later = handshakes();
    check(later === earlier, $sformatf(
          "%s, i_rst_n low 0.5 ns after an edge: before the next edge %s changed (was %b, now %b), expected no change until that edge",
          when,
          handshake_names(
              later ^ earlier
          ),
          earlier,
          later
          ));
    @(posedge env.sys.clk);
    #0.5;
    later = handshakes();
    check(later === '0, $sformatf(
          "%s, after the edge that sampled i_rst_n low %s still high", when, handshake_names(later)
          ));
    env.cycles(20);
    env.sys.rst_n <= 1'b1;
    @(posedge env.sys.clk);
  endtask

  task automatic t_reset_between_edges();
    longint unsigned value;
    env.cycles(4);
    check(env.bar.vif.awready && env.fw.vif.ctl_ready, "BAR or control port not ready after reset");
    reset_between_edges("idle after reset");

    bring_up(0);
    rw_and_wait(0, 1, 1, 1'b0, 0, 8);
    env.wait_idle();
    reset_between_edges("idle with function 0 enabled");

    // buffer requests waiting on their readies
    data_next = DATA_BASE + 64'h100_0000;
    bring_up(0);
    env.bufm.ar_hold = 1'b1;
    env.bufm.aw_hold = 1'b1;
    env.bufm.w_hold  = 1'b1;
    for (int i = 0; i < 4; i++) void'(io(0, 1, i % 2 == 1, 8));
    for (int n = 0; n < 20000 && !(env.bufm.vif.arvalid && env.bufm.vif.awvalid) && !failed(); n++)
      @(posedge env.sys.clk);
    check(env.bufm.vif.arvalid && env.bufm.vif.awvalid,
          "no buffer read and write waiting on their readies");
    reset_between_edges("buffer AR and AW waiting");
    env.bufm.ar_hold = 1'b0;
    env.bufm.aw_hold = 1'b0;
    env.bufm.w_hold  = 1'b0;

    env.read64(0, 32'h00, value);
    check(value == CAP_RESET, $sformatf("CAP reads 0x%016h after the reset", value));
    data_next = DATA_BASE + 64'h200_0000;
    bring_up(0);
    rw_and_wait(0, 1, 1, 1'b1, 0, 8);
    finish();
  endtask

  // held done queues

  localparam int HELD_WINDOW = 6000;

  task automatic hold_setup(int count);
    if (!$test$plusargs("WATCHDOG=")) env.watchdog = 100_000;
    env.set_stall(0);
    if (count > 1) split_funcs(count);
    for (int f = 0; f < count; f++) up(f);
    env.wait_idle();
  endtask

  // back-end dones of the listed commands, by the tags they were dispatched with
  function int be_dones_of(int func, int cids[$]);
    tag_t tags  [$];
    int   n = 0;
    foreach (env.be.cmd_log[i])
    foreach (cids[k])
    if (int'(env.be.cmd_log[i].func) == func && int'(env.be.cmd_log[i].sqe[31:16]) == cids[k])
      tags.push_back(env.be.cmd_log[i].tag);
    foreach (env.be.done_log[i]) foreach (tags[k]) if (env.be.done_log[i].tag == tags[k]) n++;
    return n;
  endfunction

  task automatic wait_cqes(int func, int cids[$], int limit);
    for (int n = 0; n < limit && cqes_of(func, 1, 1, cids) < cids.size() && !failed(); n++)
      @(posedge env.sys.clk);
  endtask

  task automatic cqes_ok(int func, int cids[$]);
    foreach (cids[i]) begin
      tb_cqe e;
      wait_cqe(func, 1, 1, cids[i], e, 40000);
      if (e != null)
        check(e.status == STATUS_OK, $sformatf(
              "Read cid %0d of function %0d completed with 0x%04h", cids[i], func, e.status));
    end
  endtask

  task automatic be_held_over(int funcs[$], int admin_func);
    tag_t tags[$];
    int cids[int][$];
    int count = 12;
    string sources = funcs.size() > 1 ? "functions 1 and 2" : $sformatf("function %0d", funcs[0]);
    int done;
    env.be.done_hold = 1'b1;
    for (int i = 0; i < count; i++) begin
      int func = funcs[i%funcs.size()];
      cids[func].push_back(io(func, 1, 1'b0, 1));
    end
    for (int n = 0; n < 20000 && env.be.wait_cpl.size() < count && !failed(); n++)
      @(posedge env.sys.clk);
    env.cycles(3000);
    check(env.be.vif.done_valid && env.be.xfer_q.size() == 0,
          "no back-end done waiting after the Reads moved");

    // admin data of another function, or of the same one, past them
    admin_post(admin_func, 5);
    admin_take(5, 20000, tags);
    check(tags.size() == 5, $sformatf(
          "%0d of 5 admin commands of function %0d reached firmware", tags.size(), admin_func));
    for (int n = 0; n < HELD_WINDOW && dones_of(tags) < 5 && !failed(); n++) @(posedge env.sys.clk);
    done = dones_of(tags);
    check(done == 5, $sformatf(
          "back end holding i_be_done_ready low over %0d Reads of %s: %0d of 5 admin transfers of function %0d had their done in %0d cycles, expected 5",
          count,
          sources,
          done,
          admin_func,
          HELD_WINDOW
          ));
    check(failed() || env.be.vif.done_valid, "back-end done taken while held");

    env.be.done_hold = 1'b0;
    admin_complete(tags, 40000);
    env.wait_idle();
    foreach (cids[func]) cqes_ok(func, cids[func]);
  endtask

  task automatic t_done_hold_fw_full();
    tag_t tags [$];
    int   cids [$];
    int   done;
    hold_setup(3);

    env.fw.done_hold = 1'b1;
    admin_post(1, 6);
    admin_post(2, 6);
    admin_take(12, 20000, tags);
    check(tags.size() == 12, $sformatf("%0d of 12 admin commands reached firmware", tags.size()));
    fw_xfers_sent();
    env.cycles(3000);
    check(env.fw.vif.done_valid, "no firmware done waiting after the admin transfers");

    // function 0 reads past them
    for (int i = 0; i < 10; i++) cids.push_back(io(0, 1, 1'b0, 1));
    wait_cqes(0, cids, HELD_WINDOW);
    done = cqes_of(0, 1, 1, cids);
    check(done == 10, $sformatf(
          "firmware holding i_fw_done_ready low over 12 admin transfers of functions 1 and 2: %0d of 10 Reads of function 0 had their CQE and %0d their back-end done in %0d cycles, expected 10",
          done,
          be_dones_of(
              0, cids
          ),
          HELD_WINDOW
          ));
    check(failed() || env.fw.vif.done_valid, "firmware done taken while held");

    env.fw.done_hold = 1'b0;
    admin_complete(tags, 40000);
    env.wait_idle();
    cqes_ok(0, cids);
    finish();
  endtask

  task automatic t_done_hold_be_full();
    hold_setup(3);
    be_held_over('{1, 2}, 0);
    finish();
  endtask

  task automatic t_done_hold_one_func();
    hold_setup(1);
    be_held_over('{0}, 0);
    finish();
  endtask

  // Firmware transfers of 512 bytes to 8 KB move together with Reads of
  // function 0 of 512 bytes to 4 KB, and firmware takes no done until every
  // Read has its CQE or the window ends.
  task automatic t_done_hold_fw_long();
    tag_t tags [$];
    int   cids [$];
    int   done;
    hold_setup(3);

    env.fw.done_hold = 1'b1;
    for (int f = 1; f <= 2; f++) for (int i = 0; i < 6; i++) log_post(f, 512 << (i % 5));
    admin_take(12, 20000, tags);
    check(tags.size() == 12, $sformatf("%0d of 12 admin commands reached firmware", tags.size()));
    for (int i = 0; i < 10; i++) cids.push_back(io(0, 1, 1'b0, 1 << (i % 4)));
    wait_cqes(0, cids, HELD_WINDOW);
    done = cqes_of(0, 1, 1, cids);
    check(done == 10, $sformatf(
          "firmware holding i_fw_done_ready low over 12 admin transfers of 512 bytes to 8 KB of functions 1 and 2: %0d of 10 Reads of function 0 had their CQE and %0d their back-end done in %0d cycles, expected 10",
          done,
          be_dones_of(
              0, cids
          ),
          HELD_WINDOW
          ));
    check(failed() || env.fw.vif.done_valid, "no firmware done waiting at the end of the window");

    env.fw.done_hold = 1'b0;
    admin_complete(tags, 40000);
    env.wait_idle();
    cqes_ok(0, cids);
    finish();
  endtask

  // The back end holds its dones over more Reads than the block may owe it.
  // Its queue must take every request up to the limit and stop within six
  // more, and firmware transfers must still end.
  task automatic t_done_hold_owed_limit();
    int owed_limit = NUM_TAG < 256 ? NUM_TAG : 256;
    int count = owed_limit + 8;
    int func = virt_en ? 1 : 0;
    int cids[$];
    tag_t tags[$];
    longint taken;
    int done;
    if (!$test$plusargs("WATCHDOG=")) env.watchdog = 200_000;
    env.set_stall(0);
    if (virt_en) begin
      split_funcs(2);
      up(0);
    end
    up(func, 512, 512);
    env.wait_idle();

    env.be.done_hold = 1'b1;
    taken = env.be.xfer_taken;
    for (int i = 0; i < count; i++) cids.push_back(io(func, 1, 1'b0, 1, 1'b0));
    void'(env.sw.ring_sq(func, 1));
    for (int n = 0; n < 40000 && env.be.wait_cpl.size() < count && !failed(); n++)
      @(posedge env.sys.clk);
    check(
        env.be.wait_cpl.size() == count, $sformatf(
        "%0d of %0d Reads of function %0d reached the back end", env.be.wait_cpl.size(), count, func
        ));
    for (int n = 0; n < 40000 && env.cycle - env.be.last_xfer_cycle < 2000 && !failed(); n++)
      @(posedge env.sys.clk);
    taken = env.be.xfer_taken - taken;
    $display("tb: %0d of %0d transfer requests taken with back-end dones held", taken, count);
    check(env.be.vif.done_valid, "no back-end done waiting after the Reads moved");

    // firmware transfers past the owed dones
    admin_post(0, 5);
    admin_take(5, 20000, tags);
    check(tags.size() == 5, $sformatf(
          "%0d of 5 admin commands of function 0 reached firmware", tags.size()));
    for (int n = 0; n < HELD_WINDOW && dones_of(tags) < 5 && !failed(); n++) @(posedge env.sys.clk);
    done = dones_of(tags);
    check(done == 5, $sformatf(
          "back end holding i_be_done_ready low with %0d dones owed: %0d of 5 admin transfers of function 0 had their done in %0d cycles, expected 5",
          taken,
          done,
          HELD_WINDOW
          ));
    check(failed() || env.be.vif.done_valid, "back-end done taken while held");
    check(taken >= owed_limit && taken <= owed_limit + 6, $sformatf(
          "back end holding i_be_done_ready low: %0d transfer requests of function %0d taken, expected %0d to %0d",
          taken,
          func,
          owed_limit,
          owed_limit + 6
          ));

    env.be.done_hold = 1'b0;
    admin_complete(tags, 40000);
    env.wait_idle();
    cqes_ok(func, cids);
    finish();
  endtask

endclass
