// firmware: admin commands, control requests, admin data and events
class tb_fw;
  virtual tb_ocn_fw_if vif;
  tb_axi_mem bufmem;
  int stall_pct;
  bit auto_rearm;
  // admin, done and event readies held low by the test
  bit adm_hold;
  bit done_hold;
  bit evt_hold;

  // control requests and their responses
  ctl_req_t ctl_q[$];
  ctl_req_t internal_q[$];
  ctl_rsp_t rsp_log[$];
  longint last_ctl_cycle;
  // every response with its handshake cycle, kept for the test
  ctl_rsp_t rsp_history[$];
  longint rsp_history_cycle[$];

  // transfer and completion messages
  xfer_msg_t xfer_q[$];
  longint last_xfer_cycle;
  xfer_done_t done_log[$];
  longint cpl_count;

  // admin commands
  adm_cmd_t adm_q[$];
  adm_cmd_t adm_log[$];
  int adm_flush_count;
  tag_t aer_tags[$];
  // admin commands left to the test instead of the handler below
  bit manual;
  adm_cmd_t manual_q[$];
  typedef enum {
    ADM_IDLE,
    ADM_CTL,
    ADM_DONE
  } adm_state_e;
  adm_state_e adm_state;
  adm_cmd_t adm_cur;
  ctl_req_t adm_ctl;
  ctl_req_t adm_ctls[$];
  bit adm_ctl_failed;
  logic [31:0] adm_dw0;
  baddr_t buf_next;

  // admin data sent as several transfers, one at a time
  xfer_msg_t adm_xfers[$];
  status_t adm_xfer_status;

  // held admin commands and asynchronous event requests, by function
  bit hold_opcode[int];
  bit hold_func[int];
  adm_cmd_t held[$];
  func_t aer_funcs[$];
  int aer_completed;

  // what firmware has programmed, for its own answers
  int func_qcount[int];
  int func_vcount[int];
  logic [15:0] func_coal[int];

  // events
  evt_t evt_log[$];

  function new(virtual tb_ocn_fw_if vif, tb_axi_mem bufmem);
    this.vif = vif;
    this.bufmem = bufmem;
    this.auto_rearm = 1'b1;
    this.adm_hold = 1'b0;
    this.done_hold = 1'b0;
    this.evt_hold = 1'b0;
    this.buf_next = 32'h8000_0000;
    this.stall_pct = 0;
    this.last_ctl_cycle = 0;
    this.last_xfer_cycle = 0;
    this.adm_flush_count = 0;
    this.manual = 1'b0;
    this.cpl_count = 0;
    reset();
  endfunction

  function void reset();
    ctl_q.delete();
    internal_q.delete();
    rsp_log.delete();
    rsp_history.delete();
    rsp_history_cycle.delete();
    xfer_q.delete();
    done_log.delete();
    adm_q.delete();
    aer_tags.delete();
    manual_q.delete();
    aer_funcs.delete();
    held.delete();
    adm_ctls.delete();
    adm_xfers.delete();
    func_qcount.delete();
    func_vcount.delete();
    func_coal.delete();
    func_qcount[0] = NUM_IOQ;
    func_vcount[0] = NUM_VEC;
    adm_state = ADM_IDLE;
  endfunction

  function void quiet();
    vif.adm_ready <= 1'b0;
    vif.ctl_valid <= 1'b0;
    vif.ctl_rsp_ready <= 1'b0;
    vif.xfer_valid <= 1'b0;
    vif.done_ready <= 1'b0;
    vif.evt_ready <= 1'b0;
  endfunction

  // held commands and event requests do not count
  function bit idle();
    return ctl_q.size() == 0 && xfer_q.size() == 0 && adm_q.size() == 0 && adm_state == ADM_IDLE &&
        internal_q.size() == 0;
  endfunction

  function int held_of(int func);
    int n = 0;
    foreach (held[i]) if (int'(held[i].func) == func) n++;
    foreach (aer_funcs[i]) if (int'(aer_funcs[i]) == func) n++;
    return n;
  endfunction

  function ctl_req_t make_ctl(ctl_op_e op, int func, int index, longint unsigned arg0,
                              longint unsigned arg1);
    ctl_req_t r;
    r.op = op;
    r.func = func_t'(func);
    r.index = 16'(index);
    r.arg0 = arg0;
    r.arg1 = arg1;
    return r;
  endfunction

  function void send_ctl(ctl_req_t r);
    ctl_q.push_back(r);
  endfunction

  // a request whose response only the model checks
  function void post_ctl(ctl_req_t r);
    ctl_q.push_back(r);
    internal_q.push_back(r);
  endfunction

  // a request whose response the test waits for
  task automatic ctl(input ctl_op_e op, input int func, input int index,
                     input longint unsigned arg0, input longint unsigned arg1, output ctl_rc_e rc);
    ctl_req_t r = make_ctl(op, func, index, arg0, arg1);
    ctl_q.push_back(r);
    forever begin
      @(posedge vif.clk);
      foreach (rsp_log[i])
      if (rsp_log[i].op == r.op && rsp_log[i].func == r.func && rsp_log[i].index == r.index) begin
        rc = rsp_log[i].rc;
        rsp_log.delete(i);
        return;
      end
    end
  endtask

  function xfer_msg_t make_cpl(tag_t tag, logic [31:0] dw0, logic [31:0] dw1, status_t status);
    xfer_msg_t m = '0;
    m.kind = XM_CPL;
    m.tag = tag;
    m.dw0 = dw0;
    m.dw1 = dw1;
    m.status = status;
    return m;
  endfunction

  function xfer_msg_t make_xfer(tag_t tag, dir_e dir, int offset, int length, int total,
                                baddr_t buf_addr);
    xfer_msg_t m = '0;
    m.kind = XM_XFER;
    m.tag = tag;
    m.dir = dir;
    m.offset = xlen_t'(offset);
    m.length = xlen_t'(length);
    m.total_len = xlen_t'(total);
    m.buf_addr = buf_addr;
    return m;
  endfunction

  // held asynchronous event requests complete with no event, so every command gets its CQE
  function void release_aers();
    foreach (aer_tags[i]) xfer_q.push_back(make_cpl(aer_tags[i], 32'd0, 32'd0, STATUS_OK));
    aer_tags.delete();
    aer_funcs.delete();
  endfunction

  // an event of the function completes its oldest asynchronous event request
  function void aer_event(evt_t e);
    logic [2:0] aetype;
    foreach (aer_tags[i])
    if (aer_funcs[i] == e.func) begin
      case (e.etype)
        EVT_SQ_DB_INVALID, EVT_CQ_DB_INVALID: aetype = 3'd0;
        EVT_FATAL, EVT_MSIX_ERROR: aetype = 3'd1;
        default: aetype = 3'd2;
      endcase
      xfer_q.push_back(make_cpl(aer_tags[i], {13'd0, 3'(e.etype), 8'(e.info), 5'd0, aetype}, 32'd0,
                                STATUS_OK));
      aer_tags.delete(i);
      aer_funcs.delete(i);
      aer_completed++;
      return;
    end
  endfunction

  function void release_admin(int func = -1);
    adm_cmd_t keep[$];
    if (func < 0) hold_func.delete();
    else hold_func.delete(func);
    foreach (held[i])
    if (func < 0 || int'(held[i].func) == func)
      xfer_q.push_back(make_cpl(held[i].tag, 32'd0, 32'd0, STATUS_OK));
    else keep.push_back(held[i]);
    held = keep;
  endfunction

  // firmware must complete every tag of a function in reset
  function void flush(int func);
    tag_t tags[$];
    func_t funcs[$];
    adm_cmd_t waiting[$];
    release_admin(func);

    // requests still queued here came before the marker too
    foreach (adm_q[i])
    if (int'(adm_q[i].func) == func && adm_q[i].sqe[7:0] == 8'h0C)
      xfer_q.push_back(make_cpl(adm_q[i].tag, 32'd0, 32'd0, STATUS_OK));
    else waiting.push_back(adm_q[i]);
    adm_q = waiting;

    foreach (aer_tags[i])
    if (int'(aer_funcs[i]) == func) xfer_q.push_back(make_cpl(aer_tags[i], 32'd0, 32'd0, STATUS_OK));
    else begin
      tags.push_back(aer_tags[i]);
      funcs.push_back(aer_funcs[i]);
    end
    aer_tags  = tags;
    aer_funcs = funcs;
  endfunction

  // the control requests behind Set Features, answered once all have responses
  function bit set_features(int func, logic [31:0] cdw10, logic [31:0] cdw11);
    case (cdw10[7:0])
      8'h01: adm_ctls.push_back(make_ctl(CTL_ARB, func, 0, 64'(cdw11), 0));
      8'h07: begin
        int n = func_qcount.exists(func) ? func_qcount[func] : 0;
        n = n > 0 ? n - 1 : 0;
        adm_dw0 = {16'(n), 16'(n)};
      end
      8'h08: begin
        int n = func_vcount.exists(func) ? func_vcount[func] : 0;
        func_coal[func] = cdw11[15:0];
        if (n > 64) n = 64;
        for (int v = 1; v < n; v++)
        adm_ctls.push_back(make_ctl(CTL_VEC_COAL, func, v, 64'(cdw11[15:0]), 0));
      end
      8'h09: begin
        logic [15:0] coal = func_coal.exists(func) ? func_coal[func] : 16'd0;
        adm_ctls.push_back(make_ctl(CTL_VEC_COAL, func, int'(cdw11[15:0]),
                                    64'({cdw11[16], coal}), 0));
      end
      default: ;
    endcase
    return adm_ctls.size() > 0;
  endfunction

  function void start_admin();
    logic [ 7:0] opcode = adm_cur.sqe[7:0];
    logic [31:0] cdw10 = adm_cur.sqe[351:320];
    logic [31:0] cdw11 = adm_cur.sqe[383:352];
    logic [63:0] prp1 = adm_cur.sqe[255:192];
    adm_state = ADM_IDLE;
    adm_dw0 = 32'd0;
    adm_ctl_failed = 1'b0;
    adm_xfers.delete();
    adm_xfer_status = STATUS_OK;
    if (hold_opcode.exists(int'(opcode)) || hold_func.exists(int'(adm_cur.func))) begin
      held.push_back(adm_cur);
      return;
    end
    case (opcode)
      8'h00: adm_ctl = make_ctl(CTL_SQ_DELETE, int'(adm_cur.func), int'(cdw10[15:0]), 0, 0);
      8'h01:
      adm_ctl = make_ctl(
          CTL_SQ_CREATE,
          int'(adm_cur.func),
          int'(cdw10[15:0]),
          prp1,
          {
            30'd0, cdw11[2:1], cdw11[31:16], 4'd0, cdw10[27:16]
          }
      );
      8'h04: adm_ctl = make_ctl(CTL_CQ_DELETE, int'(adm_cur.func), int'(cdw10[15:0]), 0, 0);
      8'h05:
      adm_ctl = make_ctl(
          CTL_CQ_CREATE,
          int'(adm_cur.func),
          int'(cdw10[15:0]),
          prp1,
          {
            31'd0, cdw11[1], 6'd0, cdw11[25:16], 4'd0, cdw10[27:16]
          }
      );
      8'h06: begin
        // identify data from the buffer, written by firmware before the transfer
        baddr_t addr = buf_next + baddr_t'($urandom_range(31));
        buf_next = (addr + 4096 + 64) & ~32'd63;
        if (buf_next > 32'hF000_0000) buf_next = 32'h8000_0000;
        for (int i = 0; i < 4096; i++)
        bufmem.sw_write(longint'(addr) + longint'(i), 8'(i * 7 + int'(adm_cur.tag)));
        xfer_q.push_back(make_xfer(adm_cur.tag, DIR_B2H, 0, 4096, 4096, addr));
        adm_state = ADM_DONE;
        return;
      end
      8'h0C: begin
        aer_tags.push_back(adm_cur.tag);
        aer_funcs.push_back(adm_cur.func);
        return;
      end
      8'h02: begin
        // log page data in pieces of at most 4 KB
        int total = (int'({cdw11[15:0], cdw10[31:16]}) + 1) * 4;
        baddr_t addr;
        if (total > 65536) total = 65536;
        addr = buf_next + baddr_t'($urandom_range(31));
        buf_next = (addr + baddr_t'(total) + 64) & ~32'd63;
        if (buf_next > 32'hF000_0000) buf_next = 32'h8000_0000;
        for (int i = 0; i < total; i++)
        bufmem.sw_write(longint'(addr) + longint'(i), 8'(i * 11 + int'(adm_cur.tag)));
        for (int offset = 0; offset < total; offset += 4096)
        adm_xfers.push_back(make_xfer(adm_cur.tag, DIR_B2H, offset,
                                      total - offset < 4096 ? total - offset : 4096, total,
                                      addr + baddr_t'(offset)));
        xfer_q.push_back(adm_xfers.pop_front());
        adm_state = ADM_DONE;
        return;
      end
      8'h09: begin
        if (set_features(int'(adm_cur.func), cdw10, cdw11)) begin
          foreach (adm_ctls[i]) ctl_q.push_back(adm_ctls[i]);
          adm_state = ADM_CTL;
        end else xfer_q.push_back(make_cpl(adm_cur.tag, adm_dw0, 32'd0, STATUS_OK));
        return;
      end
      default: begin
        xfer_q.push_back(make_cpl(adm_cur.tag, 32'h0000_0000, 32'h0000_0000, STATUS_OK));
        return;
      end
    endcase
    adm_ctls.push_back(adm_ctl);
    ctl_q.push_back(adm_ctl);
    adm_state = ADM_CTL;
  endfunction

  function void step_admin();
    case (adm_state)
      ADM_IDLE:
      if (adm_q.size() > 0) begin
        adm_cur = adm_q.pop_front();
        start_admin();
      end
      ADM_CTL: begin
        foreach (rsp_log[i])
        if (adm_ctls.size() > 0 && rsp_log[i].op == adm_ctls[0].op &&
            rsp_log[i].func == adm_ctls[0].func && rsp_log[i].index == adm_ctls[0].index) begin
          if (rsp_log[i].rc != CR_OK) adm_ctl_failed = 1'b1;
          rsp_log.delete(i);
          void'(adm_ctls.pop_front());
          break;
        end
        if (adm_ctls.size() == 0) begin
          status_t status = adm_ctl_failed ? mk_status(SCT_CMD_SPECIFIC, 8'h01) : STATUS_OK;
          xfer_q.push_back(make_cpl(adm_cur.tag, adm_dw0, 32'd0, status));
          adm_state = ADM_IDLE;
        end
      end
      ADM_DONE:
      foreach (done_log[i])
      if (done_log[i].tag == adm_cur.tag) begin
        if (done_log[i].code == XD_ERROR) adm_xfer_status = done_log[i].status;
        if (done_log[i].code != XD_OK) adm_xfers.delete();
        done_log.delete(i);
        if (adm_xfers.size() > 0) begin
          xfer_q.push_back(adm_xfers.pop_front());
        end else begin
          xfer_q.push_back(make_cpl(adm_cur.tag, 32'd0, 32'd0, adm_xfer_status));
          adm_state = ADM_IDLE;
        end
        break;
      end
      default: adm_state = ADM_IDLE;
    endcase
  endfunction

  function void tick(longint cycle);
    // admin commands
    if (vif.adm_valid && vif.adm_ready) begin
      adm_cmd_t a = vif.adm;
      ocn_model_adm_cmd(cycle, a);
      adm_log.push_back(a);
      if (a.kind == CM_FLUSH) begin
        adm_flush_count++;
        flush(int'(a.func));
      end else if (manual) manual_q.push_back(a);
      else adm_q.push_back(a);
    end

    // control requests
    if (vif.ctl_valid && vif.ctl_ready) begin
      ocn_model_ctl_req(cycle, ctl_q[0]);
      if (ctl_q[0].op == CTL_FUNC_RES) begin
        func_qcount[int'(ctl_q[0].func)] = int'(ctl_q[0].arg0[26:16]);
        func_vcount[int'(ctl_q[0].func)] = int'(ctl_q[0].arg0[58:48]);
      end
      last_ctl_cycle = cycle;
      void'(ctl_q.pop_front());
    end
    if (vif.ctl_rsp_valid && vif.ctl_rsp_ready) begin
      ctl_rsp_t r = vif.ctl_rsp;
      bit internal = 1'b0;
      ocn_model_ctl_rsp(cycle, r);
      rsp_history.push_back(r);
      rsp_history_cycle.push_back(cycle);
      foreach (internal_q[i])
      if (internal_q[i].op == r.op && internal_q[i].func == r.func && internal_q[i].index == r.index) begin
        internal_q.delete(i);
        internal = 1'b1;
        break;
      end
      if (!internal) rsp_log.push_back(r);
    end

    // transfer messages
    if (vif.xfer_valid && vif.xfer_ready) begin
      ocn_model_xfer_msg(cycle, SRC_FW, xfer_q[0]);
      if (xfer_q[0].kind == XM_CPL) cpl_count++;
      last_xfer_cycle = cycle;
      void'(xfer_q.pop_front());
    end
    if (vif.done_valid && vif.done_ready) begin
      ocn_model_xfer_done(cycle, SRC_FW, vif.done);
      done_log.push_back(vif.done);
    end

    // events, rearmed at once
    if (vif.evt_valid && vif.evt_ready) begin
      evt_t e = vif.evt;
      ocn_model_evt(cycle, e);
      evt_log.push_back(e);
      aer_event(e);
      if (auto_rearm) begin
        ctl_req_t r = make_ctl(CTL_EVT_REARM, int'(e.func), int'(e.etype), 0, 0);
        ctl_q.push_back(r);
        internal_q.push_back(r);
      end
    end

    step_admin();

    vif.ctl_valid <= ctl_q.size() > 0;
    if (ctl_q.size() > 0) vif.ctl <= ctl_q[0];
    vif.xfer_valid <= xfer_q.size() > 0;
    if (xfer_q.size() > 0) vif.xfer <= xfer_q[0];
    vif.adm_ready <= !adm_hold && !chance(stall_pct);
    vif.ctl_rsp_ready <= !chance(stall_pct);
    vif.done_ready <= !done_hold && !chance(stall_pct);
    vif.evt_ready <= !evt_hold && !chance(stall_pct);
  endfunction

endclass
