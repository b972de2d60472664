module tb_cmd_parse #(
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN  = 1'b1
);
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam longint WATCHDOG = 400_000;
  localparam int NFUNC_USED = 6;
  localparam int IOQ_PER_FUNC = 2;

  typedef struct {ctl_rsp_t rsp;} exp_rsp_t;

  typedef struct {
    logic  valid;
    func_t func;
    qid_t  sqid;
    cid_t  cid;
    qidx_t qidx;
    qptr_t last;
  } entry_t;

  typedef struct {
    logic [63:0] nsze;
    logic        blk_4k;
    logic [1:0]  pi_type;
    logic        pi_ext;
  } ns_t;

  typedef struct {
    func_t func;
    qid_t  sqid;
    qidx_t cqidx;
    int    size;
    int    pos;
    logic  admin_pool;
  } sq_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  // dut ports
  logic                       sqe_valid;
  logic                       sqe_ready;
  sqe_msg_t                   sqe;
  logic                       free_tag_valid;
  logic                       free_tag_ready;
  tag_t                       free_tag;
  logic                       tag_alloc_valid;
  logic                       tag_alloc_ready;
  tag_alloc_t                 tag_alloc;
  logic                       adm_cmd_valid;
  logic                       adm_cmd_ready;
  adm_cmd_t                   adm_cmd;
  logic                       be_cmd_valid;
  logic                       be_cmd_ready;
  be_cmd_t                    be_cmd;
  logic                       fmark_valid;
  logic                       fmark_ready;
  func_t                      fmark;
  logic                       del_passed_valid;
  qidx_t                      del_passed;
  logic                       oq_ret_valid;
  logic                       oq_ret;
  logic                       qbcast_valid;
  logic                       qbcast_ready;
  qbcast_t                    qbcast;
  logic                       ctl_valid;
  logic                       ctl_ready;
  ctl_req_t                   ctl;
  logic                       ctl_rsp_valid;
  logic                       ctl_rsp_ready;
  ctl_rsp_t                   ctl_rsp;
  func_cfg_t  [    FUNCS-1:0] func_cfg;
  logic       [    FUNCS-1:0] func_rst;
  logic       [NUM_QSLOT-1:0] sq_deleting;

  ocn_cmd_parse #(
      .FUNCS (FUNCS),
      .SGL_EN(SGL_EN),
      .PI_EN (PI_EN)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_sqe_valid       (sqe_valid),
      .o_sqe_ready       (sqe_ready),
      .i_sqe             (sqe),
      .i_free_tag_valid  (free_tag_valid),
      .o_free_tag_ready  (free_tag_ready),
      .i_free_tag        (free_tag),
      .o_tag_alloc_valid (tag_alloc_valid),
      .i_tag_alloc_ready (tag_alloc_ready),
      .o_tag_alloc       (tag_alloc),
      .o_adm_cmd_valid   (adm_cmd_valid),
      .i_adm_cmd_ready   (adm_cmd_ready),
      .o_adm_cmd         (adm_cmd),
      .o_be_cmd_valid    (be_cmd_valid),
      .i_be_cmd_ready    (be_cmd_ready),
      .o_be_cmd          (be_cmd),
      .i_fmark_valid     (fmark_valid),
      .o_fmark_ready     (fmark_ready),
      .i_fmark           (fmark),
      .o_del_passed_valid(del_passed_valid),
      .o_del_passed      (del_passed),
      .o_oq_ret_valid    (oq_ret_valid),
      .o_oq_ret          (oq_ret),
      .i_qbcast_valid    (qbcast_valid),
      .o_qbcast_ready    (qbcast_ready),
      .i_qbcast          (qbcast),
      .i_ctl_valid       (ctl_valid),
      .o_ctl_ready       (ctl_ready),
      .i_ctl             (ctl),
      .o_ctl_rsp_valid   (ctl_rsp_valid),
      .i_ctl_rsp_ready   (ctl_rsp_ready),
      .o_ctl_rsp         (ctl_rsp),
      .i_func_cfg        (func_cfg),
      .i_func_rst        (func_rst),
      .i_sq_deleting     (sq_deleting)
  );

  // model state
  op_attr_t   m_attr                [          256];
  logic       m_ns_valid            [       NUM_NS];
  ns_t        m_ns                  [       NUM_NS];
  logic       m_attach              [        FUNCS] [NUM_NS];
  int         m_sq_size             [    NUM_QSLOT];
  entry_t     m_entry               [ABORT_ENTRIES];

  tag_alloc_t exp_ta                [            $];
  be_cmd_t    exp_be                [            $];
  adm_cmd_t   exp_adm               [            $];
  logic       exp_oq                [            $];
  qidx_t      exp_del               [            $];
  int         exp_del_ta            [            $];
  int         exp_be_flush_ta       [            $];
  int         exp_adm_flush_ta      [            $];
  ctl_rsp_t   exp_rsp               [            $];
  tag_t       popped                [            $];
  int         ta_accepted = 0;
  int         ta_expected_total = 0;

  // stimulus queues
  sqe_msg_t   sqe_q                 [            $];
  func_t      fmark_q               [            $];
  ctl_req_t   ctl_q                 [            $];
  sq_t        sqs                   [            $];
  int         tag_next = 0;

  int         errors = 0;
  logic       trace = 1'b0;
  initial trace = $test$plusargs("trace");
  int bp_pct = 0;
  int sqe_gap_pct = 0;
  logic tag_gaps = 1'b0;
  logic ta_block = 1'b0;
  int n_sqe = 0;
  int n_status[string];
  int n_rsp[ctl_rc_e];
  int n_be = 0;
  int n_adm = 0;
  int n_flush = 0;
  int n_del = 0;
  longint last_accept = -1;
  int accept_gap_max = 0;
  logic track_gaps = 1'b0;
  int track_count = 0;

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic logic chance(int percent);
    return rnd(100) < percent;
  endfunction

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cycle, msg);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED: %s", msg);
      $finish;
    end
  endtask

  // reset attribute table of the NVM command set
  function automatic op_attr_t attr_reset(int op);
    op_attr_t a = '{xdir: XDIR_REQ, lba_based: 1'b0, pi_applies: 1'b0, nsid_bcast: 1'b0};
    case (op)
      'h00: a = '{xdir: XDIR_NONE, lba_based: 1'b0, pi_applies: 1'b0, nsid_bcast: 1'b1};
      'h01: a = '{xdir: XDIR_H2B, lba_based: 1'b1, pi_applies: 1'b1, nsid_bcast: 1'b0};
      'h02: a = '{xdir: XDIR_B2H, lba_based: 1'b1, pi_applies: 1'b1, nsid_bcast: 1'b0};
      'h04: a = '{xdir: XDIR_NONE, lba_based: 1'b1, pi_applies: 1'b0, nsid_bcast: 1'b0};
      'h05: a = '{xdir: XDIR_H2B, lba_based: 1'b1, pi_applies: 1'b1, nsid_bcast: 1'b0};
      'h08: a = '{xdir: XDIR_NONE, lba_based: 1'b1, pi_applies: 1'b0, nsid_bcast: 1'b0};
      'h09: a = '{xdir: XDIR_H2B, lba_based: 1'b0, pi_applies: 1'b0, nsid_bcast: 1'b1};
      'h0D, 'h11, 'h15: a.xdir = XDIR_H2B;
      'h0E: a.xdir = XDIR_B2H;
      default: ;
    endcase
    return a;
  endfunction

  // model steps
  task automatic model_ctl(ctl_req_t r);
    ctl_rc_e rc = CR_INVALID;
    int idx = int'(r.index);
    case (r.op)
      CTL_NS_FORMAT: begin
        if (idx < NUM_NS && (r.arg1[3:2] == 0 || (r.arg1[4] && PI_EN))) begin
          rc = CR_OK;
          m_ns_valid[idx] = r.arg1[0];
          m_ns[idx] = '{
              nsze: r.arg0,
              blk_4k: r.arg1[1],
              pi_type: r.arg1[3:2],
              pi_ext: r.arg1[4]
          };
        end
      end
      CTL_NS_ATTACH: begin
        if (idx < NUM_NS) begin
          rc = CR_OK;
          m_attach[r.func][idx] = r.arg0[0];
        end
      end
      CTL_OPCODE_ATTR: begin
        rc = CR_OK;
        m_attr[r.index[7:0]] = '{
            xdir: xdir_e'(r.arg0[1:0]),
            lba_based: r.arg0[2],
            pi_applies: r.arg0[3],
            nsid_bcast: r.arg0[4]
        };
      end
      default: ;
    endcase
    exp_rsp.push_back('{op: r.op, func: r.func, index: r.index, rc: rc, data: '0});
  endtask

  task automatic abort_rsp(func_t f, qid_t sqid, ctl_rc_e rc);
    exp_rsp.push_back('{op: CTL_ABORT, func: f, index: sqid, rc: rc, data: '0});
  endtask

  function automatic int entries_in_use();
    int n = 0;
    foreach (m_entry[e]) if (m_entry[e].valid) n++;
    return n;
  endfunction

  task automatic model_abort(sqe_msg_t m);
    int free_e = -1;
    if (m.err) begin
      abort_rsp(m.func, m.sqid, CR_INVALID);
      return;
    end
    // the fetch engine refuses an abort asked for during a reset, so one that
    // reaches the parser in a reset was asked for before it
    if (func_rst[m.func] || sq_deleting[m.qidx] || m.pos == m.tail) begin
      abort_rsp(m.func, m.sqid, CR_NOT_FOUND);
      return;
    end
    foreach (m_entry[e]) if (free_e < 0 && !m_entry[e].valid) free_e = e;
    if (free_e < 0) begin
      abort_rsp(m.func, m.sqid, CR_BUSY);
      return;
    end
    m_entry[free_e] = '{
        valid: 1'b1,
        func: m.func,
        sqid: m.sqid,
        cid: m.sqe[31:16],
        qidx: m.qidx,
        last: qptr_t'((int'(m.tail) + m_sq_size[m.qidx] - 1) % m_sq_size[m.qidx])
    };
  endtask

  function automatic int exp_rsp_aborts();
    int n = 0;
    foreach (exp_rsp[i]) if (exp_rsp[i].op == CTL_ABORT) n++;
    return n;
  endfunction

  task automatic retire_where(logic by_func, func_t f, qidx_t q);
    foreach (m_entry[e]) begin
      if (m_entry[e].valid && (by_func ? m_entry[e].func == f : m_entry[e].qidx == q)) begin
        m_entry[e].valid = 1'b0;
        abort_rsp(m_entry[e].func, m_entry[e].sqid, CR_NOT_FOUND);
      end
    end
  endtask

  task automatic model_sqe(sqe_msg_t m, tag_t tag);
    logic io;
    logic [7:0] opcode;
    logic [1:0] psdt;
    cid_t cid;
    logic [31:0] nsid;
    logic named;
    int nsidx;
    ns_t ns;
    logic ns_ok_named;
    op_attr_t attr;
    logic hit;
    logic lba;
    logic pi_on;
    logic pract;
    logic extra8;
    longint blocks;
    longint hl;
    logic [64:0] last_lba;
    tag_alloc_t ta;
    string outcome;

    io = !is_admin_qidx(m.qidx);
    opcode = m.sqe[7:0];
    psdt = m.sqe[15:14];
    cid = m.sqe[31:16];
    nsid = m.sqe[63:32];
    pract = m.sqe[413];
    attr = m_attr[opcode];
    named = nsid >= 1 && nsid <= NUM_NS;
    nsidx = named ? int'(nsid) - 1 : 0;
    ns = '{nsze: '0, blk_4k: 1'b0, pi_type: 2'd0, pi_ext: 1'b0};
    if (named && m_ns_valid[nsidx]) ns = m_ns[nsidx];
    ns_ok_named = named && m_ns_valid[nsidx] && m_attach[m.func][nsidx];

    // abort table: a match at step 3, then the entry just before the recorded tail
    hit = 1'b0;
    if (!func_rst[m.func] && !sq_deleting[m.qidx] && !m.err) begin
      foreach (m_entry[e]) begin
        if (m_entry[e].valid && m_entry[e].qidx == m.qidx && m_entry[e].cid == cid) begin
          hit = 1'b1;
          m_entry[e].valid = 1'b0;
          abort_rsp(m_entry[e].func, m_entry[e].sqid, CR_ABORTED);
        end
      end
    end
    foreach (m_entry[e]) begin
      if (m_entry[e].valid && m_entry[e].qidx == m.qidx && m_entry[e].last == m.pos) begin
        m_entry[e].valid = 1'b0;
        abort_rsp(m_entry[e].func, m_entry[e].sqid, CR_NOT_FOUND);
      end
    end

    lba = io && attr.lba_based;
    pi_on = io && ns.pi_type != 0 && attr.pi_applies;
    extra8 = ns.pi_ext && !(pi_on && pract);
    blocks = longint'(m.sqe[399:384]) + 1;
    hl = (lba && attr.xdir != XDIR_NONE) ? blocks * ((ns.blk_4k ? 4096 : 512) + (extra8 ? 8 : 0)) : 0;
    last_lba = 65'(m.sqe[383:320]) + 65'(m.sqe[399:384]);

    ta = '0;
    ta.tag = tag;
    ta.cmd.func = m.func;
    ta.cmd.nsidx = nsidx_t'(nsidx);
    ta.cmd.opcode = opcode;
    ta.cmd.len_known = lba;
    ta.cmd.xdir = io ? attr.xdir : XDIR_REQ;
    ta.cmd.host_len = xlen_t'(hl);
    ta.cmd.psdt = psdt;
    ta.cmd.dptr = m.sqe[319:192];
    ta.cmd.mps = func_cfg[m.func].mps;
    if (io) begin
      ta.cmd.pi = '{
          en: pi_on,
          pi_type: ns.pi_type,
          pract: pract,
          prchk: m.sqe[412:410],
          blk_4k: ns.blk_4k,
          ilbrt: m.sqe[479:448],
          lbat: m.sqe[495:480],
          lbatm: m.sqe[511:496]
      };
    end
    ta.cpl = '{
        func: m.func,
        sqidx: m.qidx,
        cqidx: m.cqidx,
        sqid: m.sqid,
        cid: cid,
        admin: !io,
        admin_pool: m.admin_pool
    };

    ta.kind = TA_ERROR;
    if (func_rst[m.func] || m.err) begin
      ta.kind = TA_DROP;
      outcome = "dropped";
    end else if (sq_deleting[m.qidx]) begin
      ta.status = mk_status(SCT_GENERIC, SC_ABORT_SQ_DELETION);
      outcome   = "sq deletion";
    end else if (hit) begin
      ta.status = mk_status(SCT_GENERIC, SC_ABORT_REQUESTED);
      outcome   = "abort requested";
    end else if (io ? (psdt[1] || (psdt[0] && !SGL_EN)) : psdt != 0) begin
      ta.status = mk_status(SCT_GENERIC, SC_INVALID_FIELD);
      outcome   = "psdt";
    end else if (io && !(ns_ok_named || (nsid == 32'hFFFF_FFFF && attr.nsid_bcast && !attr.lba_based))) begin
      ta.status = mk_status(SCT_GENERIC, SC_INVALID_NAMESPACE);
      outcome   = "namespace";
    end else if (lba && last_lba >= 65'(ns.nsze)) begin
      ta.status = mk_status(SCT_GENERIC, SC_LBA_OUT_OF_RANGE);
      outcome   = "lba range";
    end else if (lba && hl > MDTS_BYTES) begin
      ta.status = mk_status(SCT_GENERIC, SC_INVALID_FIELD);
      outcome   = "length";
    end else if (io && psdt == 0 && attr.xdir != XDIR_NONE && m.sqe[193:192] != 0) begin
      ta.status = mk_status(SCT_GENERIC, SC_PRP_OFFSET_INVALID);
      outcome   = "prp offset";
    end else begin
      ta.kind = TA_DISPATCH;
      outcome = io ? "io dispatch" : "admin dispatch";
    end
    n_status[outcome] = n_status.exists(outcome) ? n_status[outcome] + 1 : 1;

    exp_ta.push_back(ta);
    ta_expected_total++;
    if (ta.kind == TA_DISPATCH) begin
      if (io) begin
        exp_be.push_back('{kind: CM_CMD, func: m.func, tag: tag, sqid: m.sqid,
                         nsidx: nsidx_t'(nsidx), host_len: xlen_t'(hl), pi_en: pi_on, sqe: m.sqe
                         });
        exp_be_flush_ta.push_back(-1);
      end else begin
        exp_adm.push_back('{kind: CM_CMD, func: m.func, tag: tag, sqe: m.sqe});
        exp_adm_flush_ta.push_back(-1);
      end
    end else begin
      exp_oq.push_back(!io);
    end
  endtask

  task automatic model_stream(sqe_msg_t m);
    case (m.kind)
      SQM_SQE: begin
        tag_t tag;
        if (popped.size() == 0) begin
          fail("sqe accepted before any tag was taken");
          tag = '0;
        end else begin
          tag = popped.pop_front();
        end
        model_sqe(m, tag);
        n_sqe++;
      end
      SQM_DELETE: begin
        retire_where(1'b0, '0, m.qidx);
        exp_del.push_back(m.qidx);
        exp_del_ta.push_back(ta_expected_total);
      end
      default: model_abort(m);
    endcase
  endtask

  task automatic model_fmark(func_t f);
    retire_where(1'b1, f, '0);
    exp_be.push_back('{kind: CM_FLUSH, func: f, default: '0});
    exp_adm.push_back('{kind: CM_FLUSH, func: f, default: '0});
    exp_be_flush_ta.push_back(ta_expected_total);
    exp_adm_flush_ta.push_back(ta_expected_total);
  endtask

  // output checks
  task automatic take_rsp(ctl_rsp_t r);
    int idx = -1;
    foreach (exp_rsp[i]) if (idx < 0 && exp_rsp[i] == r) idx = i;
    if (idx < 0) begin
      fail($sformatf(
           "unexpected control response op %0d func %0d index %0d rc %0d",
           r.op,
           r.func,
           r.index,
           r.rc
           ));
      return;
    end
    exp_rsp.delete(idx);
    n_rsp[r.rc] = n_rsp.exists(r.rc) ? n_rsp[r.rc] + 1 : 1;
  endtask

  // clocked bench
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sqe_valid <= 1'b0;
      free_tag_valid <= 1'b0;
      fmark_valid <= 1'b0;
      ctl_valid <= 1'b0;
      tag_alloc_ready <= 1'b0;
      be_cmd_ready <= 1'b0;
      adm_cmd_ready <= 1'b0;
      ctl_rsp_ready <= 1'b0;
    end else begin
      // inputs, in the order the parser takes them within one cycle
      if (free_tag_valid && free_tag_ready) popped.push_back(free_tag);
      if (sqe_valid && sqe_ready) begin
        if (trace)
          $display(
              "%0d accept kind %0d qidx %0d pos %0d popped %p",
              cycle,
              sqe.kind,
              sqe.qidx,
              sqe.pos,
              popped
          );
        model_stream(sqe);
        if (track_gaps) begin
          if (last_accept >= 0 && cycle - last_accept > accept_gap_max) begin
            accept_gap_max = int'(cycle - last_accept);
          end
          track_count++;
        end
        last_accept = cycle;
      end
      if (fmark_valid && fmark_ready) model_fmark(fmark);
      if (ctl_valid && ctl_ready) model_ctl(ctl);

      // outputs
      if (trace && tag_alloc_valid && tag_alloc_ready)
        $display("%0d alloc tag %0d kind %0d", cycle, tag_alloc.tag, tag_alloc.kind);
      if (trace && ctl_valid && ctl_ready) $display("%0d ctl op %0d", cycle, ctl.op);
      if (trace && fmark_valid && fmark_ready) $display("%0d fmark", cycle);
      if (tag_alloc_valid && tag_alloc_ready) begin
        if (exp_ta.size() == 0) fail("unexpected tag allocation");
        else begin
          tag_alloc_t want;
          want = exp_ta.pop_front();
          if (tag_alloc != want) begin
            fail($sformatf(
                 "tag_alloc tag %0d: got kind %0d status %h, expected kind %0d status %h",
                 want.tag,
                 tag_alloc.kind,
                 tag_alloc.status,
                 want.kind,
                 want.status
                 ));
            if (tag_alloc.cmd != want.cmd)
              $display("  cmd got %p\n  cmd exp %p", tag_alloc.cmd, want.cmd);
            if (tag_alloc.cpl != want.cpl)
              $display("  cpl got %p\n  cpl exp %p", tag_alloc.cpl, want.cpl);
            if (tag_alloc.tag != want.tag) $display("  tag got %0d", tag_alloc.tag);
          end
        end
        ta_accepted++;
      end
      if (be_cmd_valid && be_cmd_ready) begin
        if (exp_be.size() == 0) fail("unexpected back-end command");
        else begin
          be_cmd_t want;
          int ta_before;
          want = exp_be.pop_front();
          ta_before = exp_be_flush_ta.pop_front();
          if (want.kind == CM_FLUSH) begin
            if (be_cmd.kind != CM_FLUSH || be_cmd.func != want.func) fail("back-end flush marker");
            if (ta_accepted < ta_before) fail("back-end flush marker ahead of earlier allocations");
            n_flush++;
          end else if (be_cmd != want) begin
            fail($sformatf(
                 "back-end command tag %0d: got kind %0d tag %0d", want.tag, be_cmd.kind, be_cmd.tag
                 ));
          end else begin
            n_be++;
          end
        end
      end
      if (adm_cmd_valid && adm_cmd_ready) begin
        if (exp_adm.size() == 0) fail("unexpected admin command");
        else begin
          adm_cmd_t want;
          int ta_before;
          want = exp_adm.pop_front();
          ta_before = exp_adm_flush_ta.pop_front();
          if (want.kind == CM_FLUSH) begin
            if (adm_cmd.kind != CM_FLUSH || adm_cmd.func != want.func) fail("admin flush marker");
            if (ta_accepted < ta_before) fail("admin flush marker ahead of earlier allocations");
          end else if (adm_cmd != want) begin
            fail($sformatf(
                 "admin command tag %0d: got kind %0d tag %0d", want.tag, adm_cmd.kind, adm_cmd.tag
                 ));
          end else begin
            n_adm++;
          end
        end
      end
      if (oq_ret_valid) begin
        if (exp_oq.size() == 0) fail("unexpected credit return");
        else if (oq_ret != exp_oq.pop_front()) fail("credit returned to the wrong queue");
      end
      if (del_passed_valid) begin
        if (exp_del.size() == 0) fail("unexpected del_passed");
        else begin
          int ta_before;
          ta_before = exp_del_ta.pop_front();
          if (del_passed != exp_del.pop_front()) fail("del_passed for the wrong queue");
          if (ta_accepted < ta_before) fail("del_passed ahead of earlier allocations");
          n_del++;
        end
      end
      if (ctl_rsp_valid && ctl_rsp_ready) take_rsp(ctl_rsp);

      drive();
    end
  end

  task automatic drive();
    // tags: mostly always there, as the arbiter's credit promises
    if (free_tag_valid && free_tag_ready) free_tag_valid <= 1'b0;
    if (!free_tag_valid || free_tag_ready) begin
      if (!tag_gaps || chance(70)) begin
        free_tag_valid <= 1'b1;
        free_tag <= tag_t'(tag_next);
        tag_next = (tag_next * 5 + 3) % NUM_TAG;
      end
    end

    if (sqe_valid && sqe_ready) sqe_valid <= 1'b0;
    if ((!sqe_valid || sqe_ready) && sqe_q.size() != 0 && !chance(sqe_gap_pct)) begin
      sqe <= sqe_q.pop_front();
      sqe_valid <= 1'b1;
    end
    if (fmark_valid && fmark_ready) fmark_valid <= 1'b0;
    if ((!fmark_valid || fmark_ready) && fmark_q.size() != 0 && chance(50)) begin
      fmark <= fmark_q.pop_front();
      fmark_valid <= 1'b1;
    end
    if (ctl_valid && ctl_ready) ctl_valid <= 1'b0;
    if ((!ctl_valid || ctl_ready) && ctl_q.size() != 0 && chance(50)) begin
      ctl <= ctl_q.pop_front();
      ctl_valid <= 1'b1;
    end

    tag_alloc_ready <= !ta_block && !chance(bp_pct);
    be_cmd_ready <= !chance(bp_pct);
    adm_cmd_ready <= !chance(bp_pct);
    ctl_rsp_ready <= !chance(bp_pct);
  endtask

  // stimulus
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic logic idle();
    return sqe_q.size() == 0 && !sqe_valid && fmark_q.size() == 0 && !fmark_valid
        && ctl_q.size() == 0 && !ctl_valid && exp_ta.size() == 0 && exp_be.size() == 0
        && exp_adm.size() == 0 && exp_oq.size() == 0 && exp_del.size() == 0;
  endfunction

  task automatic wait_idle();
    int settle = 0;
    while (settle < 20) begin
      @(posedge clk);
      settle = idle() ? settle + 1 : 0;
    end
  endtask

  task automatic wait_responses();
    int waited = 0;
    while (exp_rsp.size() != 0 || !idle()) begin
      @(posedge clk);
      waited++;
      if (waited == 20000) begin
        $display("TEST FAILED: %0d control responses and %0d outputs still missing",
                 exp_rsp.size(), exp_ta.size() + exp_be.size() + exp_adm.size());
        $finish;
      end
    end
    wait_idle();
  endtask

  function automatic ctl_req_t ctl_req(ctl_op_e op, int func, int index, logic [63:0] arg0,
                                       logic [63:0] arg1);
    return '{op: op, func: func_t'(func), index: 16'(index), arg0: arg0, arg1: arg1};
  endfunction

  function automatic int fn(int k);
    return (k * 11 + 2) % FUNCS;
  endfunction

  // an SQE with the given fields and random filler elsewhere
  function automatic sqe_t make_sqe(logic [7:0] opcode, logic [1:0] psdt, cid_t cid,
                                    logic [31:0] nsid, logic [63:0] prp1, logic [63:0] slba,
                                    logic [15:0] nlb, logic [3:0] prinfo);
    sqe_t s;
    for (int w = 0; w < 16; w++) s[32*w+:32] = $urandom;
    s[7:0] = opcode;
    s[15:14] = psdt;
    s[31:16] = cid;
    s[63:32] = nsid;
    s[255:192] = prp1;
    s[383:320] = slba;
    s[399:384] = nlb;
    s[413:410] = prinfo;
    return s;
  endfunction

  function automatic logic [7:0] pick_opcode(logic admin);
    if (admin) return 8'($urandom);
    case (rnd(
        14
    ))
      0: return 8'h00;
      1, 2, 3: return 8'h01;
      4, 5, 6: return 8'h02;
      7: return 8'h04;
      8: return 8'h05;
      9: return 8'h08;
      10: return 8'h09;
      11: return chance(50) ? 8'h0D : 8'h0E;
      12: return 8'h81;
      default: return 8'($urandom);
    endcase
  endfunction

  // a random SQE aimed at the checks, valid most of the time
  function automatic sqe_t random_sqe(int sq, cid_t cid);
    logic admin = is_admin_qidx(qidx_t'(sq));
    logic [7:0] opcode = pick_opcode(admin);
    logic [1:0] psdt = chance(85) ? 2'b00 : (chance(60) ? 2'b01 : 2'($urandom));
    logic [31:0] nsid;
    logic [63:0] prp1 = {$urandom, $urandom & 32'hFFFF_F000} + (chance(
        90
    ) ? 64'd0 : 64'(1 + rnd(
        3
    )));
    logic [63:0] slba;
    logic [15:0] nlb;
    int n = rnd(20);
    if (n < 12) nsid = 32'(1 + rnd(8));
    else if (n < 14) nsid = 32'(9 + rnd(8));
    else if (n == 14) nsid = 32'h0;
    else if (n == 15) nsid = 32'hFFFF_FFFF;
    else if (n == 16) nsid = 32'(NUM_NS);
    else if (n == 17) nsid = 32'(NUM_NS + 1 + rnd(1000));
    else nsid = $urandom;
    case (rnd(
        10
    ))
      0: nlb = 16'hFFFF;
      1: nlb = 16'(rnd(4096));
      2: nlb = 16'(500 + rnd(20));
      default: nlb = 16'(rnd(64));
    endcase
    case (rnd(
        10
    ))
      0: slba = {$urandom, $urandom};
      1: slba = 64'hFFFF_FFFF_FFFF_FFFF - 64'(rnd(100));
      2: slba = 64'h0000_0000_FFFF_FF00 + 64'(rnd(512));
      default: slba = 64'(rnd(200000));
    endcase
    return make_sqe(opcode, psdt, cid, nsid, prp1, slba, nlb, 4'($urandom));
  endfunction

  function automatic sqe_msg_t stream_msg(int k, sqm_kind_e kind, sqe_t body, int tail_ahead);
    sqe_msg_t m = '0;
    m.kind = kind;
    m.qidx = sq_qidx(k);
    m.func = sqs[k].func;
    m.sqid = sqs[k].sqid;
    m.cqidx = sqs[k].cqidx;
    m.admin_pool = sqs[k].admin_pool;
    m.pos = qptr_t'(sqs[k].pos);
    m.tail = qptr_t'((sqs[k].pos + tail_ahead) % sqs[k].size);
    m.sqe = body;
    return m;
  endfunction

  function automatic qidx_t sq_qidx(int k);
    int f = k / (IOQ_PER_FUNC + 1);
    int q = k % (IOQ_PER_FUNC + 1);
    return (q == IOQ_PER_FUNC) ? admin_qidx(func_t'(fn(f))) : qidx_t'(fn(f) * 8 + q);
  endfunction

  // the next SQE of queue k
  task automatic push_sqe(int k, sqe_t body, logic err = 1'b0);
    sqe_msg_t m = stream_msg(k, SQM_SQE, body, 1 + rnd(3));
    m.err = err;
    sqe_q.push_back(m);
    sqs[k].pos = (sqs[k].pos + 1) % sqs[k].size;
  endtask

  task automatic push_abort(int k, cid_t cid, int tail_ahead, logic err = 1'b0);
    sqe_msg_t m = stream_msg(k, SQM_ABORT, '0, tail_ahead);
    m.sqe[31:16] = cid;
    m.err = err;
    sqe_q.push_back(m);
  endtask

  task automatic push_delete(int k);
    sqe_q.push_back(stream_msg(k, SQM_DELETE, '0, 0));
  endtask

  task automatic create_sq(int k, int size);
    sqs[k].size = size;
    sqs[k].pos = 0;
    m_sq_size[sq_qidx(k)] = size;
    @(negedge clk);
    qbcast_valid = 1'b1;
    qbcast = '0;
    qbcast.kind = QB_SQ_CREATE;
    qbcast.qidx = sq_qidx(k);
    qbcast.func = sqs[k].func;
    qbcast.size_m1 = qptr_t'(size - 1);
    @(negedge clk);
    qbcast.kind = QB_CQ_CREATE;
    qbcast.size_m1 = '0;
    @(negedge clk);
    qbcast_valid = 1'b0;
  endtask

  task automatic setup();
    for (int f = 0; f < NFUNC_USED; f++) begin
      for (int q = 0; q <= IOQ_PER_FUNC; q++) begin
        sq_t s;
        s.func = func_t'(fn(f));
        s.sqid = (q == IOQ_PER_FUNC) ? '0 : qid_t'(q + 1);
        s.cqidx = qidx_t'(rnd(NUM_QSLOT));
        s.admin_pool = q == IOQ_PER_FUNC;
        s.size = 2;
        s.pos = 0;
        sqs.push_back(s);
      end
    end
    foreach (sqs[k]) create_sq(k, (k % 3 == 0) ? 2 + rnd(6) : 16 + rnd(100));

    // namespaces 1 to 16: formats of every kind, the first twelve attached to most functions
    for (int n = 0; n < 16; n++) begin
      logic [63:0] nsze;
      logic [63:0] fmt;
      case (n % 4)
        0: nsze = 64'd100000;
        1: nsze = 64'hFFFF_FFFF_FFFF_FFF0;
        2: nsze = 64'h0000_0001_0000_0010;
        default: nsze = 64'(1000 + rnd(100000));
      endcase
      fmt = '0;
      fmt[0] = n != 7;
      fmt[1] = n % 3 == 1;
      if (n % 5 == 2) begin
        fmt[4]   = 1'b1;
        fmt[3:2] = 2'(1 + n % 3);
      end else if (n % 5 == 4) begin
        fmt[4] = 1'b1;
      end
      ctl_q.push_back(ctl_req(CTL_NS_FORMAT, 0, n, nsze, fmt));
    end
    for (int f = 0; f < NFUNC_USED; f++) begin
      for (int n = 0; n < 12; n++) begin
        if ((n + f) % 7 != 3) ctl_q.push_back(ctl_req(CTL_NS_ATTACH, fn(f), n, 64'd1, '0));
      end
    end
    // a vendor opcode made LBA based with PI, and PRP misuse on one made bidirectional
    ctl_q.push_back(ctl_req(CTL_OPCODE_ATTR, 0, 'h81, 64'h0E, '0));
    ctl_q.push_back(ctl_req(CTL_OPCODE_ATTR, 0, 'h0182, 64'h13, '0));
    // requests that are refused
    ctl_q.push_back(ctl_req(CTL_NS_FORMAT, 0, 256, 64'd10, 64'd1));
    ctl_q.push_back(ctl_req(CTL_NS_FORMAT, 0, 20, 64'd10, 64'h5));
    ctl_q.push_back(ctl_req(CTL_NS_ATTACH, 3, 300, 64'd1, '0));
    ctl_q.push_back(ctl_req(CTL_ARB, 3, 0, 64'd1, '0));
    ctl_q.push_back(ctl_req(CTL_NS_FORMAT, 0, 21, 64'd1000, 64'h19));
    wait_responses();
  endtask

  task automatic random_traffic(int n, int bp, int gap, string name);
    $display("phase %s: %0d messages, back-pressure %0d%%", name, n, bp);
    bp_pct = bp;
    sqe_gap_pct = gap;
    for (int i = 0; i < n; i++) begin
      int k = rnd(sqs.size());
      int r = rnd(100);
      while (sqe_q.size() > 8) @(posedge clk);
      if (r < 3 && entries_in_use() + exp_rsp_aborts() < 8) begin
        // abort of one of the next few entries, or of an entry that is not there
        push_abort(k, cid_t'(rnd(8)), rnd(5), chance(5));
      end else if (r < 5) begin
        ctl_req_t c;
        case (rnd(
            3
        ))
          0: c = ctl_req(CTL_NS_ATTACH, fn(rnd(NFUNC_USED)), rnd(16), 64'(rnd(2)), '0);
          1: c = ctl_req(CTL_OPCODE_ATTR, 0, chance(50) ? 'h81 : 'h02, 64'($urandom & 5'h1F), '0);
          default:
          c = ctl_req(CTL_NS_FORMAT, 0, 8 + rnd(8), 64'(rnd(300000)), 64'($urandom & 5'h1F));
        endcase
        ctl_q.push_back(c);
      end else begin
        push_sqe(k, random_sqe(int'(sq_qidx(k)), cid_t'(rnd(8))), chance(1));
      end
    end
    wait_responses();
  endtask

  // every SQE passes in two cycles with nothing held back
  task automatic throughput();
    $display("phase throughput");
    bp_pct = 0;
    sqe_gap_pct = 0;
    tag_gaps = 1'b0;
    wait_idle();
    for (int i = 0; i < 300; i++) begin
      int k = 1 + 3 * rnd(NFUNC_USED);
      push_sqe(k, make_sqe(8'h02, 2'b00, cid_t'(i), 32'd1, 64'h1000, 64'(i), 16'd7, 4'd0));
    end
    track_gaps = 1'b1;
    track_count = 0;
    accept_gap_max = 0;
    last_accept = -1;
    wait_idle();
    track_gaps = 1'b0;
    if (track_count != 300 || accept_gap_max != 2) begin
      fail($sformatf("throughput: %0d sqes, largest gap %0d cycles", track_count, accept_gap_max));
    end
  endtask

  // aborts of a command still in the SQ, of one already dispatched, and reuse of its CID
  task automatic abort_cases();
    int k = 3 * 2 + 1;
    int a = 3 * 3;
    int b = 3 * 3 + 1;
    $display("phase abort");
    bp_pct = 20;
    wait_responses();
    // still in the SQ: five entries posted, the third carries CID 0x77
    push_abort(k, 16'h77, 5);
    for (int i = 0; i < 5; i++) begin
      push_sqe(k, make_sqe(
               8'h01, 2'b00, (i == 2) ? 16'h77 : 16'(i), 32'd1, 64'h2000, 64'(i), 16'd0, 4'd0));
    end
    wait_responses();
    // already dispatched: CID 0x55 passed before the abort, which retires at the tail
    push_sqe(k, make_sqe(8'h01, 2'b00, 16'h55, 32'd1, 64'h2000, 64'd9, 16'd0, 4'd0));
    push_abort(k, 16'h55, 3);
    push_sqe(k, make_sqe(8'h02, 2'b00, 16'h60, 32'd1, 64'h2000, 64'd9, 16'd0, 4'd0));
    push_sqe(k, make_sqe(8'h02, 2'b00, 16'h61, 32'd1, 64'h2000, 64'd9, 16'd0, 4'd0));
    push_sqe(k, make_sqe(8'h02, 2'b00, 16'h62, 32'd1, 64'h2000, 64'd9, 16'd0, 4'd0));
    // the host reuses CID 0x55 after the recorded tail: it runs normally
    push_sqe(k, make_sqe(8'h02, 2'b00, 16'h55, 32'd1, 64'h2000, 64'd9, 16'd0, 4'd0));
    wait_responses();
    // nothing left to fetch
    push_abort(k, 16'h99, 0);
    // a recorded tail of zero: the last entry before it is at size - 1
    while (sqs[a].pos != sqs[a].size - 2) push_sqe(a, random_sqe(int'(sq_qidx(a)), 16'h1));
    push_abort(a, 16'h42, 2);
    push_sqe(a, make_sqe(8'h00, 2'b00, 16'h43, 32'hFFFF_FFFF, '0, '0, '0, 4'd0));
    push_sqe(a, make_sqe(8'h00, 2'b00, 16'h44, 32'hFFFF_FFFF, '0, '0, '0, 4'd0));
    push_sqe(a, make_sqe(8'h00, 2'b00, 16'h42, 32'hFFFF_FFFF, '0, '0, '0, 4'd0));
    // an abort for a queue that does not exist
    push_abort(k, 16'h1, 2, 1'b1);
    wait_responses();
    // table full
    bp_pct = 0;
    for (int i = 0; i < ABORT_ENTRIES + 2; i++) push_abort(b, 16'(16'h100 + i), 1 + (i % 3));
    wait_responses();
    // the delete marker retires every entry of the queue
    sq_deleting[sq_qidx(b)] = 1'b1;
    push_delete(b);
    wait_responses();
    sq_deleting[sq_qidx(b)] = 1'b0;
    for (int i = 0; i < 3; i++) push_abort(k, 16'(16'h200 + i), 2);
    fmark_q.push_back(sqs[k].func);
    wait_responses();
  endtask

  // SQ deletion and function reset, each set while the parser is idle
  task automatic delete_and_reset();
    int k = 3 * 4 + 1;
    int kf = 3 * 5 + 1;
    func_t f = sqs[kf].func;
    $display("phase delete and reset");
    bp_pct = 30;
    wait_responses();
    push_abort(k, 16'h5, 6);
    wait_responses();
    sq_deleting[sq_qidx(k)] = 1'b1;
    wait_cycles(3);
    for (int i = 0; i < 4; i++) push_sqe(k, random_sqe(int'(sq_qidx(k)), 16'h5));
    push_abort(k, 16'h6, 4);
    push_delete(k);
    wait_responses();
    sq_deleting[sq_qidx(k)] = 1'b0;
    create_sq(k, 40);

    // commands before the reset, then the flush marker behind them
    push_abort(kf, 16'h7, 5);
    for (int i = 0; i < 6; i++)
      push_sqe(kf - 1 + (i % 3), random_sqe(int'(sq_qidx(kf - 1 + (i % 3))), 16'h1));
    wait_responses();
    for (int i = 0; i < 6; i++)
      push_sqe(kf - 1 + (i % 3), random_sqe(int'(sq_qidx(kf - 1 + (i % 3))), 16'h2));
    wait_idle();
    func_rst[f] = 1'b1;
    wait_cycles(3);
    for (int i = 0; i < 6; i++)
      push_sqe(kf - 1 + (i % 3), random_sqe(int'(sq_qidx(kf - 1 + (i % 3))), 16'h7));
    push_abort(kf, 16'h8, 3);
    fmark_q.push_back(f);
    for (int i = 0; i < 20; i++) push_sqe(rnd(sqs.size()), random_sqe(0, 16'h3));
    wait_responses();
    func_rst[f] = 1'b0;
    wait_cycles(3);
  endtask

  // SLBA + NLB + 1 just below, at and above NSZE, across the 32-bit halves and at 2^64
  task automatic lba_edges();
    int k = 1;
    func_t f = sqs[k].func;
    $display("phase lba edges");
    bp_pct = 10;
    wait_responses();
    for (int n = 0; n < 12; n++) begin
      logic [63:0] nsze = m_ns[n].nsze;
      if (!m_ns_valid[n] || !m_attach[f][n]) continue;
      for (int d = -2; d <= 1; d++) begin
        logic [15:0] nlb = 16'(rnd(8));
        logic [63:0] slba = nsze - 64'(nlb) + 64'(d) - 64'd1;
        push_sqe(k, make_sqe(8'h02, 2'b00, 16'(d + 5), 32'(n + 1), 64'h3000, slba, nlb, 4'd0));
      end
      push_sqe(k, make_sqe(
               8'h01, 2'b00, 16'h9, 32'(n + 1), 64'h3000, 64'hFFFF_FFFF_FFFF_FFFF, 16'd1, 4'd0));
      push_sqe(k, make_sqe(
               8'h01, 2'b00, 16'h9, 32'(n + 1), 64'h3000, 64'hFFFF_FFFF_FFFF_FFFE, 16'd0, 4'd0));
      push_sqe(k, make_sqe(
               8'h08, 2'b00, 16'h9, 32'(n + 1), 64'h3000, 64'hFFFF_FFFF - 64'd3, 16'd7, 4'd0));
    end
    wait_responses();
  endtask

  // flush and delete markers leave only after the allocations ahead of them
  task automatic marker_wait();
    int k = 3 * 2 + 1;
    $display("phase markers behind allocations");
    bp_pct = 0;
    wait_responses();
    ta_block = 1'b1;
    push_sqe(k, make_sqe(8'h02, 2'b00, 16'h31, 32'd1, 64'h1000, 64'd5, 16'd0, 4'd0));
    push_sqe(k + 1, make_sqe(8'h06, 2'b00, 16'h32, 32'd0, 64'h1000, 64'd5, 16'd0, 4'd0));
    wait_cycles(20);
    fmark_q.push_back(sqs[k].func);
    wait_cycles(40);
    sq_deleting[sq_qidx(k-1)] = 1'b1;
    push_delete(k - 1);
    wait_cycles(40);
    ta_block = 1'b0;
    wait_responses();
    sq_deleting[sq_qidx(k-1)] = 1'b0;
  endtask

  initial begin
    for (int op = 0; op < 256; op++) m_attr[op] = attr_reset(op);
    for (int n = 0; n < NUM_NS; n++) begin
      m_ns_valid[n] = 1'b0;
      m_ns[n] = '{nsze: '0, blk_4k: 1'b0, pi_type: 2'd0, pi_ext: 1'b0};
      for (int f = 0; f < FUNCS; f++) m_attach[f][n] = 1'b0;
    end
    foreach (m_entry[e]) m_entry[e].valid = 1'b0;
    for (int q = 0; q < NUM_QSLOT; q++) m_sq_size[q] = 1;
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f] = '{enabled: 1'b1, mps: 4'(f % 5), ams: 3'd0};
    end
    func_rst = '0;
    sq_deleting = '0;
    qbcast_valid = 1'b0;
    qbcast = '0;

    rst_n = 1'b0;
    wait_cycles(20);
    @(negedge clk);
    rst_n = 1'b1;

    setup();
    throughput();
    random_traffic(2000, 0, 0, "no back-pressure");
    abort_cases();
    lba_edges();
    marker_wait();
    delete_and_reset();
    tag_gaps = 1'b1;
    random_traffic(3000, 30, 30, "back-pressure");
    random_traffic(1500, 70, 10, "heavy back-pressure");
    tag_gaps = 1'b0;
    throughput();
    wait_responses();

    foreach (m_entry[e]) if (m_entry[e].valid) $display("note: abort entry %0d still active", e);
    $display("sqes %0d, io dispatched %0d, admin dispatched %0d, flush markers %0d, deletes %0d",
             n_sqe, n_be, n_adm, n_flush, n_del);
    foreach (n_status[s]) $display("  outcome %-16s %0d", s, n_status[s]);
    foreach (n_rsp[r]) $display("  response rc %0d: %0d", r, n_rsp[r]);
    if (errors == 0) begin
      string must[$] = '{
          "dropped",
          "sq deletion",
          "abort requested",
          "psdt",
          "namespace",
          "lba range",
          "length",
          "prp offset",
          "io dispatch",
          "admin dispatch"
      };
      foreach (must[i])
      if (!n_status.exists(must[i])) fail($sformatf("outcome %s never seen", must[i]));
      if (!n_rsp.exists(
              CR_ABORTED
          ) || !n_rsp.exists(
              CR_NOT_FOUND
          ) || !n_rsp.exists(
              CR_BUSY
          ) || !n_rsp.exists(
              CR_INVALID
          )) begin
        fail("an abort answer was never seen");
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
