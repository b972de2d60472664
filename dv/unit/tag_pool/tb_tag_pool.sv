module tb_tag_pool;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam int USED_FUNCS = 8;
  localparam int RST_FUNC = 63;
  localparam int SQS_PER_FUNC = 3;
  localparam longint WATCHDOG = 600_000;
  localparam int MAX_IN_FLIGHT = 40;
  localparam int MAX_PIECES = 4;
  // dones a source can be owed before its queue is held back
  localparam int DONE_LIMIT = (NUM_TAG < 256) ? NUM_TAG : 256;

  typedef enum int {
    M_FREE,
    M_DISP,
    M_HELD,
    M_DONE,
    M_HWCPL
  } mphase_e;

  typedef enum int {
    V_NONE,
    V_BADREQ,
    V_ACTIVE,
    V_AFTERCPL,
    V_DUPCPL,
    V_WRONG_XFER,
    V_WRONG_CPL,
    V_WRONG_LATE,
    V_ERRXFER
  } viol_e;

  typedef enum int {
    CMD_ANY,
    CMD_FW,
    CMD_BE
  } cmd_src_e;

  typedef struct {
    tag_t        tag;
    xdone_code_e code;
    status_t     status;
  } exp_done_t;

  typedef struct {
    tag_t      tag;
    tag_free_t data;
    qidx_t     qidx;
    logic      counted;
  } exp_free_t;

  typedef struct {
    tag_t   tag;
    longint due;
  } timed_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  // dut ports
  logic                     free_tag_valid;
  logic                     free_tag_ready;
  tag_t                     free_tag;
  logic                     tag_alloc_valid;
  logic                     tag_alloc_ready;
  tag_alloc_t               tag_alloc;
  logic                     fw_xfer_valid;
  logic                     fw_xfer_ready;
  xfer_msg_t                fw_xfer;
  logic                     be_xfer_valid;
  logic                     be_xfer_ready;
  xfer_msg_t                be_xfer;
  logic                     fw_done_valid;
  logic                     fw_done_ready;
  xfer_done_t               fw_done;
  logic                     be_done_valid;
  logic                     be_done_ready;
  xfer_done_t               be_done;
  logic                     xfer_valid;
  logic                     xfer_ready;
  xfer_t                    xfer;
  logic                     xfer_end_valid;
  logic                     xfer_end_ready;
  xfer_end_t                xfer_end;
  logic                     cmd_ctx_rd_valid;
  tag_t                     cmd_ctx_rd_tag;
  tag_cmd_ctx_t             cmd_ctx_rd_data;
  logic                     cpl_req_valid;
  logic                     cpl_req_ready;
  cpl_req_t                 cpl_req;
  logic                     cpl_release_valid;
  logic                     cpl_release_ready;
  cpl_release_t             cpl_release;
  logic                     tag_free_valid;
  tag_free_t                tag_free;
  logic                     qbcast_valid;
  logic                     qbcast_ready;
  qbcast_t                  qbcast;
  logic                     sq_outst_rd_valid;
  qidx_t                    sq_outst_rd_qidx;
  logic                     sq_outst_rd_data;
  logic                     evt_valid;
  logic                     evt_ready;
  evt_t                     evt;
  logic         [FUNCS-1:0] func_rst;
  logic         [FUNCS-1:0] tags_zero;

  ocn_tag_pool #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .o_free_tag_valid   (free_tag_valid),
      .i_free_tag_ready   (free_tag_ready),
      .o_free_tag         (free_tag),
      .i_tag_alloc_valid  (tag_alloc_valid),
      .o_tag_alloc_ready  (tag_alloc_ready),
      .i_tag_alloc        (tag_alloc),
      .i_fw_xfer_valid    (fw_xfer_valid),
      .o_fw_xfer_ready    (fw_xfer_ready),
      .i_fw_xfer          (fw_xfer),
      .i_be_xfer_valid    (be_xfer_valid),
      .o_be_xfer_ready    (be_xfer_ready),
      .i_be_xfer          (be_xfer),
      .o_fw_done_valid    (fw_done_valid),
      .i_fw_done_ready    (fw_done_ready),
      .o_fw_done          (fw_done),
      .o_be_done_valid    (be_done_valid),
      .i_be_done_ready    (be_done_ready),
      .o_be_done          (be_done),
      .o_xfer_valid       (xfer_valid),
      .i_xfer_ready       (xfer_ready),
      .o_xfer             (xfer),
      .i_xfer_end_valid   (xfer_end_valid),
      .o_xfer_end_ready   (xfer_end_ready),
      .i_xfer_end         (xfer_end),
      .i_cmd_ctx_rd_valid (cmd_ctx_rd_valid),
      .i_cmd_ctx_rd_tag   (cmd_ctx_rd_tag),
      .o_cmd_ctx_rd_data  (cmd_ctx_rd_data),
      .o_cpl_req_valid    (cpl_req_valid),
      .i_cpl_req_ready    (cpl_req_ready),
      .o_cpl_req          (cpl_req),
      .i_cpl_release_valid(cpl_release_valid),
      .o_cpl_release_ready(cpl_release_ready),
      .i_cpl_release      (cpl_release),
      .o_tag_free_valid   (tag_free_valid),
      .o_tag_free         (tag_free),
      .i_qbcast_valid     (qbcast_valid),
      .o_qbcast_ready     (qbcast_ready),
      .i_qbcast           (qbcast),
      .i_sq_outst_rd_valid(sq_outst_rd_valid),
      .i_sq_outst_rd_qidx (sq_outst_rd_qidx),
      .o_sq_outst_rd_data (sq_outst_rd_data),
      .o_evt_valid        (evt_valid),
      .i_evt_ready        (evt_ready),
      .o_evt              (evt),
      .i_func_rst         (func_rst),
      .o_tags_zero        (tags_zero)
  );

  // model
  mphase_e                  m_phase                       [  NUM_TAG];
  logic                     m_fw                          [  NUM_TAG];
  tag_cmd_ctx_t             m_cmd                         [  NUM_TAG];
  tag_cpl_ctx_t             m_cpl                         [  NUM_TAG];
  logic                     m_active                      [  NUM_TAG];
  logic                     m_err                         [  NUM_TAG];
  status_t                  m_err_status                  [  NUM_TAG];
  logic                     m_len_fixed                   [  NUM_TAG];
  xlen_t                    m_host_len                    [  NUM_TAG];
  xdir_e                    m_xdir                        [  NUM_TAG];
  logic         [     31:0] m_hw0                         [  NUM_TAG];
  logic         [     31:0] m_hw1                         [  NUM_TAG];
  status_t                  m_hstatus                     [  NUM_TAG];
  logic                     m_xfer_exp_v                  [  NUM_TAG];
  xfer_t                    m_xfer_exp                    [  NUM_TAG];
  logic                     m_cpl_exp_v                   [  NUM_TAG];
  cpl_req_t                 m_cpl_exp                     [  NUM_TAG];
  longint                   m_end_cycle                   [  NUM_TAG];
  logic                     m_cpl_early                   [  NUM_TAG];

  exp_done_t                exp_done_fw                   [        $];
  exp_done_t                exp_done_be                   [        $];
  evt_t                     exp_evt                       [        $];
  exp_free_t                exp_free                      [        $];
  tag_t                     recycled                      [        $];
  int                       fresh_next = 0;
  int                       func_count                    [    FUNCS];
  int                       sq_count                      [NUM_QSLOT];
  logic         [FUNCS-1:0] tags_zero_exp;
  logic                     lookup_exp_q                  [        $];
  int                       pend_rel_frees = 0;
  int                       pend_drop_frees = 0;

  // scripts
  logic                     s_live                        [  NUM_TAG];
  logic                     s_fw                          [  NUM_TAG];
  int                       s_pieces                      [  NUM_TAG];
  xlen_t                    s_off                         [  NUM_TAG] [MAX_PIECES];
  xlen_t                    s_len                         [  NUM_TAG] [MAX_PIECES];
  xlen_t                    s_total                       [  NUM_TAG];
  dir_e                     s_dir                         [  NUM_TAG];
  int                       s_step                        [  NUM_TAG];
  int                       s_wait                        [  NUM_TAG];
  logic                     s_cpl_sent                    [  NUM_TAG];
  logic                     s_mode_b                      [  NUM_TAG];
  viol_e                    s_viol                        [  NUM_TAG];
  logic                     s_viol_done                   [  NUM_TAG];
  logic         [     31:0] s_dw0                         [  NUM_TAG];
  logic         [     31:0] s_dw1                         [  NUM_TAG];
  status_t                  s_status                      [  NUM_TAG];
  logic                     s_other_pend                  [  NUM_TAG];
  logic                     s_dup_pend                    [  NUM_TAG];
  logic                     block_end                     [  NUM_TAG];
  logic                     err_plan                      [  NUM_TAG];
  tag_t                     live_tags                     [        $];

  xfer_msg_t                fw_q                          [        $];
  xfer_msg_t                be_q                          [        $];
  tag_alloc_t               alloc_q                       [        $];
  timed_t                   end_q                         [        $];
  xfer_end_t                end_plan                      [  NUM_TAG];
  timed_t                   rel_q                         [        $];

  // control
  int                       cmds_left = 0;
  int                       in_flight = 0;
  logic                     hold_cpl = 1'b0;
  logic                     pace_slow = 1'b0;
  int                       bp_level = 2;
  int                       errors = 0;
  int                       n_held = 0;
  int                       n_cpl = 0;
  int                       n_reject = 0;
  int                       n_abort_done = 0;
  int                       n_err_done = 0;
  int                       n_stray = 0;
  int                       n_xfer = 0;
  int                       n_lookups = 0;
  int                       n_recycled_pops = 0;
  int                       n_drop = 0;
  int                       n_hwcpl = 0;
  int                       n_ctx_checks = 0;
  int                       n_fw_taken = 0;
  int                       n_be_taken = 0;
  logic                     rst_window = 1'b0;
  logic                     focus_on = 1'b0;
  int                       focus_k = 0;
  int                       max_in_flight = MAX_IN_FLIGHT;
  logic                     hold_fw_done = 1'b0;
  logic                     hold_be_done = 1'b0;
  logic                     hold_evt = 1'b0;
  logic                     hold_alloc = 1'b0;
  cmd_src_e                 cmd_source = CMD_ANY;
  logic                     clean = 1'b0;
  int                       ctx_check_pending             [        $];
  tag_t                     ctx_check_tag                 [        $];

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

  function automatic qidx_t io_qidx(int func, int k);
    return qidx_t'(func * SQS_PER_FUNC + k);
  endfunction

  function automatic int used_func(int k);
    return (k == USED_FUNCS - 1) ? 37 : k * 5;
  endfunction

  function automatic status_t rnd_err_status();
    status_t s;
    case (rnd(
        4
    ))
      0: s = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
      1: s = mk_status(SCT_GENERIC, SC_INTERNAL_ERROR);
      2: s = mk_status(SCT_MEDIA, SC_GUARD_CHECK);
      default: s = mk_status(SCT_GENERIC, SC_SGL_TYPE_INVALID);
    endcase
    return s;
  endfunction

  // model steps
  task automatic model_alloc(tag_alloc_t a);
    tag_t t = a.tag;
    if (m_phase[t] != M_FREE) fail($sformatf("allocation of tag %0d in use", t));
    m_cmd[t] = a.cmd;
    m_cpl[t] = a.cpl;
    m_fw[t] = a.cpl.admin;
    m_active[t] = 1'b0;
    m_err[t] = 1'b0;
    m_err_status[t] = '0;
    m_len_fixed[t] = a.cmd.len_known;
    m_host_len[t] = a.cmd.host_len;
    m_xdir[t] = a.cmd.xdir;
    m_xfer_exp_v[t] = 1'b0;
    m_cpl_exp_v[t] = 1'b0;
    m_end_cycle[t] = 0;
    m_cpl_early[t] = 1'b0;
    case (a.kind)
      TA_DISPATCH: m_phase[t] = M_DISP;
      TA_ERROR: begin
        m_phase[t] = M_HWCPL;
        m_cpl_exp_v[t] = 1'b1;
        m_cpl_exp[t] = '{tag: t, ctx: a.cpl, dw0: '0, dw1: '0, status: a.status};
        n_hwcpl++;
      end
      default: begin
        m_phase[t] = M_FREE;
        exp_free.push_back('{tag: t, data: '{func: a.cpl.func, admin_pool: a.cpl.admin_pool},
                           qidx: a.cpl.sqidx, counted: 1'b0});
        pend_drop_frees++;
        n_drop++;
      end
    endcase
    if (a.kind != TA_DROP) begin
      func_count[a.cpl.func]++;
      sq_count[a.cpl.sqidx]++;
    end
  endtask

  task automatic push_done(logic to_fw, tag_t t, xdone_code_e code, status_t status);
    exp_done_t d = '{tag: t, code: code, status: status};
    if (to_fw) exp_done_fw.push_back(d);
    else exp_done_be.push_back(d);
  endtask

  task automatic model_req(logic from_fw, xfer_msg_t m);
    tag_t t = m.tag;
    logic ok;
    xlen_t hl;
    int hbs;
    if (!(m_phase[t] == M_DISP && m_fw[t] == from_fw)) begin
      push_done(from_fw, t, XD_REJECT, '0);
      return;
    end
    if (func_rst[m_cpl[t].func]) begin
      push_done(from_fw, t, XD_ABORT, '0);
      return;
    end
    hl = m_len_fixed[t] ? m_host_len[t] : m.total_len;
    ok = !m_active[t] && m.length != 0;
    ok = ok && (int'(m.offset) + int'(m.length) <= int'(hl));
    if (m_len_fixed[t]) ok = ok && m.total_len == m_host_len[t];
    else ok = ok && m.total_len >= 1 && int'(m.total_len) <= MDTS_BYTES;
    case (m_xdir[t])
      XDIR_REQ: ;
      XDIR_H2B: ok = ok && m.dir == DIR_H2B;
      XDIR_B2H: ok = ok && m.dir == DIR_B2H;
      default:  ok = 1'b0;
    endcase
    if (m_cmd[t].pi.en) begin
      hbs = (m_cmd[t].pi.blk_4k ? 4096 : 512) + (m_cmd[t].pi.pract ? 0 : 8);
      ok  = ok && (int'(m.offset) % hbs == 0) && (int'(m.length) % hbs == 0);
    end
    if (!ok) begin
      push_done(from_fw, t, XD_REJECT, '0);
      return;
    end
    m_len_fixed[t] = 1'b1;
    m_host_len[t] = hl;
    m_xdir[t] = (m.dir == DIR_B2H) ? XDIR_B2H : XDIR_H2B;
    if (m_err[t]) begin
      push_done(from_fw, t, XD_ERROR, m_err_status[t]);
      return;
    end
    m_active[t] = 1'b1;
    m_xfer_exp_v[t] = 1'b1;
    m_xfer_exp[t] = '{
        tag: t,
        func: m_cpl[t].func,
        dir: m.dir,
        offset: m.offset,
        length: m.length,
        buf_addr: m.buf_addr,
        pi_en: m_cmd[t].pi.en,
        pi_strip: m_cmd[t].pi.pract,
        blk_4k: m_cmd[t].pi.blk_4k
    };
  endtask

  task automatic model_cpl(logic from_fw, xfer_msg_t m);
    tag_t t = m.tag;
    if (!(m_phase[t] == M_DISP && m_fw[t] == from_fw)) begin
      evt_t e;
      logic second;
      second  = m_fw[t] == from_fw && (m_phase[t] == M_HELD || m_phase[t] == M_DONE);
      e.etype = EVT_STRAY_CPL;
      e.func  = (m_phase[t] == M_FREE) ? '0 : m_cpl[t].func;
      e.info  = {18'd0, second, from_fw, t};
      exp_evt.push_back(e);
      return;
    end
    if (m_active[t]) begin
      m_phase[t] = M_HELD;
      m_hw0[t] = m.dw0;
      m_hw1[t] = m.dw1;
      m_hstatus[t] = m.status;
      m_cpl_early[t] = 1'b1;
    end else begin
      m_phase[t] = M_DONE;
      m_cpl_exp_v[t] = 1'b1;
      m_cpl_exp[t] = '{
          tag: t,
          ctx: m_cpl[t],
          dw0: m.dw0,
          dw1: m.dw1,
          status: m_err[t] ? m_err_status[t] : m.status
      };
    end
  endtask

  task automatic model_end(xfer_end_t e);
    tag_t t = e.tag;
    if (!m_active[t]) fail($sformatf("test bench ended tag %0d without a transfer", t));
    m_active[t] = 1'b0;
    m_end_cycle[t] = cycle;
    if (e.code == XD_ERROR && !m_err[t]) begin
      m_err[t] = 1'b1;
      m_err_status[t] = e.status;
    end
    push_done(m_fw[t], t, e.code, (e.code == XD_ERROR) ? m_err_status[t] : '0);
    if (m_phase[t] == M_HELD) begin
      m_phase[t] = M_DONE;
      m_cpl_exp_v[t] = 1'b1;
      m_cpl_exp[t] = '{
          tag: t,
          ctx: m_cpl[t],
          dw0: m_hw0[t],
          dw1: m_hw1[t],
          status: m_err[t] ? m_err_status[t] : m_hstatus[t]
      };
    end
  endtask

  task automatic model_release(cpl_release_t r);
    tag_t t = r.tag;
    if (!(m_phase[t] == M_DONE || m_phase[t] == M_HWCPL)) begin
      fail($sformatf("test bench released tag %0d without completion", t));
    end
    m_phase[t] = M_FREE;
    exp_free.push_back('{tag: t, data: '{func: m_cpl[t].func, admin_pool: m_cpl[t].admin_pool},
                       qidx: m_cpl[t].sqidx, counted: 1'b1});
    pend_rel_frees++;
  endtask

  // command generation
  function automatic tag_alloc_t make_cmd(tag_t t);
    tag_alloc_t a;
    int f;
    int kind;
    int blocks;
    int hbs;
    logic admin;

    a = '0;
    a.tag = t;
    f = rst_window ? RST_FUNC : used_func(focus_on ? focus_k : rnd(USED_FUNCS));
    case (cmd_source)
      CMD_FW:  admin = 1'b1;
      CMD_BE:  admin = 1'b0;
      default: admin = !focus_on && chance(20);
    endcase
    a.cpl.func = func_t'(f);
    a.cpl.sqidx = admin ? admin_qidx(func_t'(f)) : io_qidx(f, focus_on ? 0 : rnd(SQS_PER_FUNC));
    a.cpl.cqidx = qidx_t'(rnd(NUM_QSLOT));
    a.cpl.sqid = qid_t'($urandom);
    a.cpl.cid = cid_t'($urandom);
    a.cpl.admin = admin;
    a.cpl.admin_pool = admin ? 1'b1 : chance(5);
    a.cmd.func = func_t'(f);
    a.cmd.nsidx = nsidx_t'($urandom);
    a.cmd.opcode = 8'($urandom);
    a.cmd.psdt = 2'($urandom);
    a.cmd.dptr = {$urandom, $urandom, $urandom, $urandom};
    a.cmd.mps = 4'(rnd(5));
    if (admin) begin
      a.cmd.xdir = XDIR_REQ;
    end else begin
      kind = rnd(10);
      if (kind < 6) begin
        // lba based
        a.cmd.len_known = 1'b1;
        case (rnd(
            8
        ))
          0: a.cmd.xdir = XDIR_NONE;
          1: a.cmd.xdir = XDIR_REQ;
          2, 3, 4: a.cmd.xdir = XDIR_H2B;
          default: a.cmd.xdir = XDIR_B2H;
        endcase
        a.cmd.pi.blk_4k = chance(40);
        if (chance(35)) begin
          a.cmd.pi.en = 1'b1;
          a.cmd.pi.pi_type = 2'(1 + rnd(3));
          a.cmd.pi.pract = chance(50);
          a.cmd.pi.prchk = 3'($urandom);
          a.cmd.pi.ilbrt = $urandom;
          a.cmd.pi.lbat = 16'($urandom);
          a.cmd.pi.lbatm = 16'($urandom);
          hbs = (a.cmd.pi.blk_4k ? 4096 : 512) + (a.cmd.pi.pract ? 0 : 8);
        end else begin
          hbs = (a.cmd.pi.blk_4k ? 4096 : 512) + (chance(20) ? 8 : 0);
        end
        blocks = chance(3) ? (MDTS_BYTES / hbs) : 1 + rnd(24);
        a.cmd.host_len = (a.cmd.xdir == XDIR_NONE) ? '0 : xlen_t'(blocks * hbs);
      end else begin
        case (rnd(
            7
        ))
          0: a.cmd.xdir = XDIR_NONE;
          1, 2: a.cmd.xdir = XDIR_REQ;
          3, 4: a.cmd.xdir = XDIR_H2B;
          default: a.cmd.xdir = XDIR_B2H;
        endcase
      end
    end
    if (clean) begin
      a.kind = TA_DISPATCH;
    end else if (!rst_window && chance(focus_on ? 50 : 8)) begin
      a.kind   = TA_ERROR;
      a.status = rnd_err_status();
    end else if (!rst_window && chance(5)) begin
      a.kind = TA_DROP;
    end else begin
      a.kind = TA_DISPATCH;
    end
    return a;
  endfunction

  // script for a dispatched command, started once its allocation has been taken
  task automatic start_script(tag_t t);
    int hbs;
    int nblocks;
    int left;
    int piece;
    int off;
    xlen_t total;

    s_live[t] = 1'b1;
    s_fw[t] = m_fw[t];
    s_step[t] = 0;
    s_wait[t] = 0;
    s_cpl_sent[t] = 1'b0;
    s_viol_done[t] = 1'b0;
    s_other_pend[t] = 1'b0;
    s_dup_pend[t] = 1'b0;
    block_end[t] = 1'b0;
    err_plan[t] = 1'b0;
    s_dw0[t] = $urandom;
    s_dw1[t] = $urandom;
    s_status[t] = chance(80) ? STATUS_OK : rnd_err_status();

    if (m_cmd[t].len_known) begin
      total = m_cmd[t].host_len;
    end else begin
      total = chance(4) ? xlen_t'(MDTS_BYTES) : xlen_t'(1 + rnd(20000));
    end
    s_total[t] = total;
    case (m_cmd[t].xdir)
      XDIR_H2B: s_dir[t] = DIR_H2B;
      XDIR_B2H: s_dir[t] = DIR_B2H;
      default:  s_dir[t] = dir_e'(rnd(2));
    endcase

    // pieces of the host data, whole blocks when PI applies
    hbs = m_cmd[t].pi.en ? ((m_cmd[t].pi.blk_4k ? 4096 : 512) + (m_cmd[t].pi.pract ? 0 : 8)) : 1;
    nblocks = int'(total) / hbs;
    s_pieces[t] = 0;
    if (m_cmd[t].xdir != XDIR_NONE && total != 0) begin
      s_pieces[t] = 1 + rnd((nblocks < MAX_PIECES - 1) ? nblocks : MAX_PIECES - 1);
      left = nblocks;
      off = 0;
      for (int p = 0; p < s_pieces[t]; p++) begin
        piece = (p == s_pieces[t] - 1) ? left : 1 + rnd(left - (s_pieces[t] - 1 - p));
        s_off[t][p] = xlen_t'(off * hbs);
        s_len[t][p] = xlen_t'(piece * hbs);
        off += piece;
        left -= piece;
      end
    end

    s_mode_b[t] = s_pieces[t] != 0 && chance(45);
    s_viol[t]   = V_NONE;
    if (!clean && chance(40)) begin
      case (rnd(
          8
      ))
        0: s_viol[t] = V_BADREQ;
        1: s_viol[t] = (s_pieces[t] != 0) ? V_ACTIVE : V_BADREQ;
        2: s_viol[t] = V_AFTERCPL;
        3: s_viol[t] = V_DUPCPL;
        4: s_viol[t] = V_WRONG_XFER;
        5: s_viol[t] = V_WRONG_CPL;
        6: s_viol[t] = V_WRONG_LATE;
        default: s_viol[t] = (s_pieces[t] != 0) ? V_ERRXFER : V_DUPCPL;
      endcase
    end
    err_plan[t] = s_viol[t] == V_ERRXFER;
    live_tags.push_back(t);
  endtask

  function automatic xfer_msg_t req_msg(tag_t t, int p);
    xfer_msg_t m = '0;
    m.kind = XM_XFER;
    m.tag = t;
    m.dir = s_dir[t];
    m.offset = s_off[t][p];
    m.length = s_len[t][p];
    m.total_len = s_total[t];
    m.buf_addr = $urandom;
    return m;
  endfunction

  function automatic xfer_msg_t cpl_msg(tag_t t);
    xfer_msg_t m = '0;
    m.kind = XM_CPL;
    m.tag = t;
    m.dw0 = s_dw0[t];
    m.dw1 = s_dw1[t];
    m.status = s_status[t];
    return m;
  endfunction

  // a request that breaks one admission rule, or sometimes none
  function automatic xfer_msg_t bad_msg(tag_t t);
    xfer_msg_t m;
    m = (s_pieces[t] != 0) ? req_msg(t, 0) : req_msg(t, 0);
    if (s_pieces[t] == 0) begin
      m.offset = '0;
      m.length = xlen_t'(1 + rnd(64));
      m.total_len = (s_total[t] == 0) ? xlen_t'(64) : s_total[t];
    end
    case (rnd(
        6
    ))
      0: m.offset = m.total_len;
      1: m.length = '0;
      2: m.total_len = m.total_len + xlen_t'(1 + rnd(3));
      3: m.dir = dir_e'(!m.dir);
      4: m.offset = m.offset + xlen_t'(8);
      default: m.total_len = chance(50) ? '0 : xlen_t'(MDTS_BYTES + 512);
    endcase

    // Half the bad requests of a PI command are whole in offset and range
    // but end one PI tuple short of a block, so only the block rule refuses
    // them.
    if (m_cmd[t].pi.en && s_pieces[t] != 0 && chance(50)) begin
      m = req_msg(t, 0);
      m.length = m.length - xlen_t'(8);
    end
    return m;
  endfunction

  task automatic send(logic to_fw, xfer_msg_t m);
    if (to_fw) fw_q.push_back(m);
    else be_q.push_back(m);
  endtask

  task automatic run_scripts();
    int n = live_tags.size();
    for (int i = 0; i < n; i++) begin
      tag_t t = live_tags.pop_front();
      logic keep = 1'b1;
      if (s_wait[t] == 0 && !s_other_pend[t] && !(pace_slow && chance(70))) begin
        if (s_viol[t] inside {V_WRONG_XFER, V_WRONG_CPL} && !s_viol_done[t]) begin
          xfer_msg_t m = (s_viol[t] == V_WRONG_XFER) ? req_msg(t, 0) : cpl_msg(t);
          if (s_viol[t] == V_WRONG_XFER && s_pieces[t] == 0) m = bad_msg(t);
          send(!s_fw[t], m);
          s_other_pend[t] = 1'b1;
          s_viol_done[t]  = 1'b1;
        end else if (s_viol[t] == V_BADREQ && !s_viol_done[t]) begin
          send(s_fw[t], bad_msg(t));
          s_wait[t]++;
          s_viol_done[t] = 1'b1;
        end else if (s_step[t] < s_pieces[t]) begin
          send(s_fw[t], req_msg(t, s_step[t]));
          s_wait[t]++;
          if (s_viol[t] == V_ACTIVE && !s_viol_done[t]) begin
            block_end[t] = 1'b1;
            send(s_fw[t], req_msg(t, s_step[t]));
            s_wait[t]++;
            s_viol_done[t] = 1'b1;
          end
          s_step[t]++;
          if (s_mode_b[t] && s_step[t] == s_pieces[t] && !hold_cpl) begin
            send(s_fw[t], cpl_msg(t));
            s_cpl_sent[t] = 1'b1;
            if (s_viol[t] == V_DUPCPL) begin
              send(s_fw[t], cpl_msg(t));
              s_dup_pend[t] = 1'b1;
            end
          end
        end else if (!s_cpl_sent[t]) begin
          if (!hold_cpl) begin
            send(s_fw[t], cpl_msg(t));
            s_cpl_sent[t] = 1'b1;
            if (s_viol[t] == V_DUPCPL) begin
              send(s_fw[t], cpl_msg(t));
              s_dup_pend[t] = 1'b1;
            end else if (s_viol[t] == V_AFTERCPL) begin
              send(s_fw[t], (s_pieces[t] != 0) ? req_msg(t, 0) : bad_msg(t));
              s_wait[t]++;
            end
          end
        end else if (s_viol[t] == V_WRONG_LATE && !s_viol_done[t]) begin
          // the other source completes the tag once the owner's completion has gone out
          if (m_phase[t] == M_DONE && !m_cpl_exp_v[t]) begin
            send(!s_fw[t], cpl_msg(t));
            s_other_pend[t] = 1'b1;
            s_viol_done[t]  = 1'b1;
          end
        end else if (!s_dup_pend[t]) begin
          keep = 1'b0;
          s_live[t] = 1'b0;
        end
      end
      if (keep) live_tags.push_back(t);
    end
  endtask

  // checks on outputs
  task automatic take_done(logic is_fw, xfer_done_t d);
    int   idx = -1;
    tag_t t = d.tag;
    if (is_fw) begin
      foreach (exp_done_fw[i]) if (idx < 0 && exp_done_fw[i].tag == t) idx = i;
      if (idx < 0 || exp_done_fw[idx].code != d.code || exp_done_fw[idx].status != d.status) begin
        fail($sformatf("unexpected fw done tag %0d code %0d status %h", t, d.code, d.status));
        return;
      end
      exp_done_fw.delete(idx);
    end else begin
      foreach (exp_done_be[i]) if (idx < 0 && exp_done_be[i].tag == t) idx = i;
      if (idx < 0 || exp_done_be[idx].code != d.code || exp_done_be[idx].status != d.status) begin
        fail($sformatf("unexpected be done tag %0d code %0d status %h", t, d.code, d.status));
        return;
      end
      exp_done_be.delete(idx);
    end
    case (d.code)
      XD_REJECT: n_reject++;
      XD_ABORT:  n_abort_done++;
      XD_ERROR:  n_err_done++;
      default:   ;
    endcase
    // script bookkeeping
    if (s_live[t] && s_fw[t] == is_fw) begin
      if (s_wait[t] == 0) fail($sformatf("done for tag %0d without a request", t));
      else s_wait[t]--;
      if (block_end[t] && d.code == XD_REJECT) block_end[t] = 1'b0;
    end else if (s_live[t] && s_other_pend[t]) begin
      s_other_pend[t] = 1'b0;
    end
  endtask

  task automatic take_evt(evt_t e);
    int   idx = -1;
    tag_t t = e.info[11:0];
    foreach (exp_evt[i]) if (idx < 0 && exp_evt[i] == e) idx = i;
    if (idx < 0) begin
      fail($sformatf("unexpected event type %0d func %0d info %h", e.etype, e.func, e.info));
      return;
    end
    exp_evt.delete(idx);
    n_stray++;
    if (s_live[t]) begin
      if (e.info[13]) s_dup_pend[t] = 1'b0;
      else s_other_pend[t] = 1'b0;
    end
  endtask

  task automatic take_cpl(cpl_req_t c);
    tag_t t = c.tag;
    if (!m_cpl_exp_v[t]) begin
      fail($sformatf("unexpected completion for tag %0d", t));
      return;
    end
    if (c != m_cpl_exp[t]) begin
      fail($sformatf("completion for tag %0d: got %p expected %p", t, c, m_cpl_exp[t]));
    end
    if (m_end_cycle[t] != 0 && cycle <= m_end_cycle[t]) begin
      fail($sformatf("completion for tag %0d before its transfer ended", t));
    end
    if (m_cpl_early[t]) n_held++;
    m_cpl_exp_v[t] = 1'b0;
    n_cpl++;
    rel_q.push_back('{tag: t, due: cycle + 1 + rnd(hold_cpl ? 1 : 30)});
  endtask

  task automatic take_xfer(xfer_t x);
    tag_t t = x.tag;
    if (!m_xfer_exp_v[t] || x != m_xfer_exp[t]) begin
      fail($sformatf("unexpected transfer for tag %0d", t));
      return;
    end
    m_xfer_exp_v[t] = 1'b0;
    n_xfer++;
    end_q.push_back('{tag: t, due: cycle + 2 + rnd(s_mode_b[t] ? 40 : 15)});
    ctx_check_tag.push_back(t);
  endtask

  task automatic take_free(tag_free_t f);
    exp_free_t e;
    if (exp_free.size() == 0) begin
      fail("tag freed without a release or drop");
      return;
    end
    e = exp_free.pop_front();
    if (f != e.data) fail($sformatf("tag_free %p expected %p for tag %0d", f, e.data, e.tag));
    if (e.counted) begin
      func_count[e.data.func]--;
      sq_count[e.qidx]--;
      pend_rel_frees--;
    end else begin
      pend_drop_frees--;
    end
    recycled.push_back(e.tag);
  endtask

  // clocked bench
  int   ctx_wait = 0;
  tag_t ctx_tag_r;
  tag_t ctx_tag_rr;
  logic ctx_v_r;
  logic ctx_v_rr;
  logic lookup_v_r;
  logic lookup_v_rr;
  logic lookup_exp_r;
  logic lookup_exp_rr;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_tag_ready <= 1'b0;
      tag_alloc_valid <= 1'b0;
      fw_xfer_valid <= 1'b0;
      be_xfer_valid <= 1'b0;
      xfer_end_valid <= 1'b0;
      cpl_release_valid <= 1'b0;
      xfer_ready <= 1'b0;
      fw_done_ready <= 1'b0;
      be_done_ready <= 1'b0;
      cpl_req_ready <= 1'b0;
      evt_ready <= 1'b0;
      cmd_ctx_rd_valid <= 1'b0;
      sq_outst_rd_valid <= 1'b0;
      ctx_v_r <= 1'b0;
      ctx_v_rr <= 1'b0;
      lookup_v_r <= 1'b0;
      lookup_v_rr <= 1'b0;
    end else begin
      // input handshakes
      if (tag_alloc_valid && tag_alloc_ready) begin
        model_alloc(tag_alloc);
        if (tag_alloc.kind == TA_DISPATCH) start_script(tag_alloc.tag);
        if (tag_alloc.kind == TA_DROP) in_flight--;
      end
      if (fw_xfer_valid && fw_xfer_ready) begin
        n_fw_taken++;
        if (fw_xfer.kind == XM_XFER) model_req(1'b1, fw_xfer);
        else model_cpl(1'b1, fw_xfer);
      end
      if (be_xfer_valid && be_xfer_ready) begin
        n_be_taken++;
        if (be_xfer.kind == XM_XFER) model_req(1'b0, be_xfer);
        else model_cpl(1'b0, be_xfer);
      end
      if (xfer_end_valid && xfer_end_ready) model_end(xfer_end);
      if (cpl_release_valid && cpl_release_ready) begin
        model_release(cpl_release);
        in_flight--;
      end

      // output handshakes
      if (free_tag_valid && free_tag_ready) begin
        tag_t want;
        if (fresh_next < NUM_TAG) begin
          want = tag_t'(fresh_next);
          fresh_next++;
        end else if (recycled.size() == 0) begin
          fail("free tag handed out with none released");
          want = free_tag;
        end else begin
          want = recycled.pop_front();
          n_recycled_pops++;
        end
        if (free_tag != want) fail($sformatf("free tag %0d expected %0d", free_tag, want));
        alloc_q.push_back(make_cmd(free_tag));
      end
      if (xfer_valid && xfer_ready) take_xfer(xfer);
      if (fw_done_valid && fw_done_ready) take_done(1'b1, fw_done);
      if (be_done_valid && be_done_ready) take_done(1'b0, be_done);
      if (cpl_req_valid && cpl_req_ready) take_cpl(cpl_req);
      if (evt_valid && evt_ready) take_evt(evt);
      if (tag_free_valid) take_free(tag_free);

      // levels, checked against the model as of the previous edge
      if (tags_zero != tags_zero_exp) begin
        fail($sformatf("tags_zero %h expected %h", tags_zero, tags_zero_exp));
      end
      for (int f = 0; f < FUNCS; f++) tags_zero_exp[f] = func_count[f] == 0;

      // lookups return two cycles after the request
      if (lookup_v_rr && sq_outst_rd_data != lookup_exp_rr) begin
        fail($sformatf("sq_outst lookup returned %0d", sq_outst_rd_data));
      end
      lookup_v_rr <= lookup_v_r;
      lookup_exp_rr <= lookup_exp_r;
      lookup_v_r <= sq_outst_rd_valid;
      lookup_exp_r <= sq_count[sq_outst_rd_qidx] == 0;
      if (sq_outst_rd_valid) n_lookups++;

      if (ctx_v_rr) begin
        tag_cmd_ctx_t want;
        want = m_cmd[ctx_tag_rr];
        want.len_known = m_len_fixed[ctx_tag_rr];
        want.host_len = m_host_len[ctx_tag_rr];
        want.xdir = m_xdir[ctx_tag_rr];
        if (cmd_ctx_rd_data != want) begin
          fail($sformatf(
               "cmd_ctx lookup for tag %0d: got %p expected %p", ctx_tag_rr, cmd_ctx_rd_data, want
               ));
        end
        n_ctx_checks++;
      end
      ctx_v_rr <= ctx_v_r;
      ctx_tag_rr <= ctx_tag_r;
      ctx_v_r <= cmd_ctx_rd_valid;
      ctx_tag_r <= cmd_ctx_rd_tag;

      run_scripts();
      drive();
    end
  end

  // next input values
  task automatic drive();
    int   open;
    logic drop_now;
    logic alloc_open;
    drop_now = 1'b0;
    open = (bp_level == 0) ? 100 : (bp_level == 1) ? 70 : 35;

    // free tags, one per command to start
    free_tag_ready <= cmds_left > 0 && in_flight < max_in_flight && !(free_tag_valid && free_tag_ready)
        && alloc_q.size() < 2 && chance(
        60
    );
    if (free_tag_valid && free_tag_ready) begin
      cmds_left--;
      in_flight++;
    end

    // allocation: a drop only while no release waits for its free, and never
    // alongside a release, so that frees have one known order
    if (tag_alloc_valid && tag_alloc_ready) tag_alloc_valid <= 1'b0;
    alloc_open = (!tag_alloc_valid || tag_alloc_ready) && alloc_q.size() != 0 && !hold_alloc;
    if (alloc_open && chance(70)) begin
      if (alloc_q[0].kind != TA_DROP || (pend_rel_frees == 0 && !cpl_release_valid)) begin
        drop_now = alloc_q[0].kind == TA_DROP;
        tag_alloc <= alloc_q.pop_front();
        tag_alloc_valid <= 1'b1;
      end
    end

    if (fw_xfer_valid && fw_xfer_ready) fw_xfer_valid <= 1'b0;
    if ((!fw_xfer_valid || fw_xfer_ready) && fw_q.size() != 0 && chance(80)) begin
      fw_xfer <= fw_q.pop_front();
      fw_xfer_valid <= 1'b1;
    end
    if (be_xfer_valid && be_xfer_ready) be_xfer_valid <= 1'b0;
    if ((!be_xfer_valid || be_xfer_ready) && be_q.size() != 0 && chance(80)) begin
      be_xfer <= be_q.pop_front();
      be_xfer_valid <= 1'b1;
    end

    // transfer ends
    if (xfer_end_valid && xfer_end_ready) xfer_end_valid <= 1'b0;
    if (!xfer_end_valid || xfer_end_ready) begin
      foreach (end_q[i]) begin
        if (end_q[i].due <= cycle && !block_end[end_q[i].tag]) begin
          xfer_end_t e;
          tag_t t = end_q[i].tag;
          e.tag = t;
          e.status = '0;
          if (err_plan[t]) begin
            e.code = XD_ERROR;
            e.status = rnd_err_status();
            err_plan[t] = 1'b0;
          end else begin
            case (rnd(
                20
            ))
              0: begin
                e.code   = XD_ERROR;
                e.status = rnd_err_status();
              end
              1: e.code = XD_ABORT;
              default: e.code = XD_OK;
            endcase
          end
          xfer_end <= e;
          xfer_end_valid <= 1'b1;
          end_q.delete(i);
          break;
        end
      end
    end

    // releases, held back by the scripts that still expect a stray outcome
    if (cpl_release_valid && cpl_release_ready) cpl_release_valid <= 1'b0;
    if ((!cpl_release_valid || cpl_release_ready) && !hold_cpl && pend_drop_frees == 0 && !drop_now
        && !(tag_alloc_valid && !tag_alloc_ready && tag_alloc.kind == TA_DROP)) begin
      foreach (rel_q[i]) begin
        tag_t t = rel_q[i].tag;
        if (rel_q[i].due <= cycle && !s_live[t]) begin
          cpl_release <= '{tag: t, posted: 1'($urandom)};
          cpl_release_valid <= 1'b1;
          rel_q.delete(i);
          break;
        end
      end
    end

    // random back-pressure
    xfer_ready <= chance(open);
    fw_done_ready <= !hold_fw_done && chance(open);
    be_done_ready <= !hold_be_done && chance(open);
    cpl_req_ready <= chance(open);
    evt_ready <= !hold_evt && chance(open);

    // lookups
    sq_outst_rd_valid <= focus_on || chance(50);
    if (focus_on) begin
      sq_outst_rd_qidx <= io_qidx(used_func(focus_k), 0);
    end else begin
      sq_outst_rd_qidx <= (rnd(4) == 0) ? admin_qidx(func_t'(used_func(rnd(USED_FUNCS)))) :
          io_qidx(used_func(rnd(USED_FUNCS)), rnd(SQS_PER_FUNC));
    end
    cmd_ctx_rd_valid <= 1'b0;
    if (ctx_check_tag.size() != 0) begin
      tag_t t = ctx_check_tag.pop_front();
      if (m_active[t]) begin
        cmd_ctx_rd_valid <= 1'b1;
        cmd_ctx_rd_tag   <= t;
      end
    end
  endtask

  // sequence
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic logic quiet();
    return alloc_q.size() == 0 && !tag_alloc_valid && fw_q.size() == 0 && be_q.size() == 0
        && !fw_xfer_valid && !be_xfer_valid && end_q.size() == 0 && !xfer_end_valid
        && exp_done_fw.size() == 0 && exp_done_be.size() == 0 && exp_evt.size() == 0
        && exp_free.size() == 0;
  endfunction

  task automatic wait_quiet();
    int settle = 0;
    while (settle < 30) begin
      @(posedge clk);
      settle = quiet() ? settle + 1 : 0;
    end
  endtask

  task automatic wait_drained();
    while (in_flight != 0 || live_tags.size() != 0 || rel_q.size() != 0 || !quiet()
           || cpl_release_valid) begin
      @(posedge clk);
    end
    wait_quiet();
  endtask

  task automatic check_counts_zero(string where);
    for (int f = 0; f < FUNCS; f++) begin
      if (func_count[f] != 0) fail($sformatf("%s: model count of function %0d", where, f));
      if (!tags_zero[f]) fail($sformatf("%s: tags_zero[%0d] low", where, f));
    end
  endtask

  task automatic traffic(int n, int level, string name);
    $display("phase %s: %0d commands, back-pressure %0d", name, n, level);
    bp_level  = level;
    cmds_left = n;
    while (cmds_left > 0) @(posedge clk);
  endtask

  // every SQ used by the test is created first, so counts start from zero
  task automatic create_queues();
    for (int k = 0; k < USED_FUNCS; k++) begin
      for (int q = 0; q <= SQS_PER_FUNC; q++) begin
        @(negedge clk);
        qbcast_valid = 1'b1;
        qbcast = '0;
        qbcast.kind = QB_SQ_CREATE;
        qbcast.qidx = (q == SQS_PER_FUNC) ? admin_qidx(func_t'(used_func(k))) :
            io_qidx(used_func(k), q);
        qbcast.size_m1 = 12'd63;
        @(posedge clk);
        while (!qbcast_ready) @(posedge clk);
        @(negedge clk);
        qbcast_valid = 1'b0;
        // other broadcasts are taken and ignored
        qbcast_valid = 1'b1;
        qbcast.kind  = QB_CQ_CREATE;
        @(posedge clk);
        while (!qbcast_ready) @(posedge clk);
        @(negedge clk);
        qbcast_valid = 1'b0;
      end
    end
    @(negedge clk);
    qbcast_valid = 1'b1;
    qbcast.kind  = QB_SQ_CREATE;
    qbcast.qidx  = admin_qidx(func_t'(RST_FUNC));
    @(posedge clk);
    while (!qbcast_ready) @(posedge clk);
    @(negedge clk);
    qbcast_valid = 1'b0;
    for (int q = 0; q < SQS_PER_FUNC; q++) begin
      @(negedge clk);
      qbcast_valid = 1'b1;
      qbcast.qidx  = io_qidx(RST_FUNC, q);
      @(posedge clk);
      while (!qbcast_ready) @(posedge clk);
      @(negedge clk);
      qbcast_valid = 1'b0;
    end
  endtask

  // completions for tags that never held a command
  task automatic stray_unknown();
    xfer_msg_t m = '0;
    m.kind = XM_CPL;
    m.tag  = tag_t'(NUM_TAG - 1);
    be_q.push_back(m);
    m.tag = tag_t'(NUM_TAG - 2);
    fw_q.push_back(m);
    m.kind = XM_XFER;
    m.tag = tag_t'(NUM_TAG - 3);
    m.length = 24'd512;
    m.total_len = 24'd512;
    be_q.push_back(m);
    wait_quiet();
  endtask

  // the outstanding counts with commands held before their completion
  task automatic held_checkpoint(int n);
    $display("phase checkpoint: %0d commands held", n);
    hold_cpl  = 1'b1;
    cmds_left = n;
    while (cmds_left > 0) @(posedge clk);
    // every script has finished its transfers and waits to complete
    wait_cycles(400);
    wait_quiet();
    for (int f = 0; f < FUNCS; f++) begin
      if (tags_zero[f] != (func_count[f] == 0)) fail($sformatf("checkpoint tags_zero[%0d]", f));
    end
    hold_cpl = 1'b0;
    wait_drained();
    check_counts_zero("after checkpoint");
  endtask

  // requests of a function in reset get XD_ABORT, completions go through
  task automatic reset_window();
    $display("phase function reset window");
    wait_drained();
    func_rst[RST_FUNC] = 1'b1;
    wait_cycles(4);
    rst_window = 1'b1;
    traffic(12, 1, "reset function");
    rst_window = 1'b0;
    wait_drained();
    wait_cycles(4);
    func_rst[RST_FUNC] = 1'b0;
    wait_cycles(4);
  endtask

  // one SQ emptied and refilled over and over, looked up every cycle, so that
  // releases meet allocations still on their way to the count
  task automatic single_sq();
    wait_drained();
    focus_on = 1'b1;
    focus_k = 2;
    max_in_flight = 2;
    traffic(400, 0, "single SQ");
    wait_drained();
    focus_on = 1'b0;
    max_in_flight = MAX_IN_FLIGHT;
  endtask

  // requests refused into the done queue of one source
  task automatic fill_done(logic to_fw, int n);
    xfer_msg_t m = '0;
    m.kind = XM_XFER;
    m.tag = tag_t'(NUM_TAG - 1);
    m.length = 24'd512;
    m.total_len = 24'd512;
    repeat (n) send(to_fw, m);
  endtask

  // stray completions into the event queue
  task automatic fill_evt(int n);
    xfer_msg_t m = '0;
    m.kind = XM_CPL;
    m.tag  = tag_t'(NUM_TAG - 1);
    repeat (n) fw_q.push_back(m);
  endtask

  // the held allocation is let go in the cycle the create is offered
  task automatic send_create(qidx_t q);
    @(negedge clk);
    hold_alloc = 1'b0;
    qbcast_valid = 1'b1;
    qbcast = '0;
    qbcast.kind = QB_SQ_CREATE;
    qbcast.qidx = q;
    qbcast.size_m1 = 12'd63;
    @(posedge clk);
    while (!qbcast_ready) @(posedge clk);
    @(negedge clk);
    qbcast_valid = 1'b0;
  endtask

  task automatic wait_alloc_ready();
    while (cmds_left > 0 || alloc_q.size() == 0) @(posedge clk);
  endtask

  // An SQ create that waits in the broadcast input must reach the count ahead
  // of an allocation of its SQ, first with the pool held off by a full done
  // queue and then with both offered in the same cycles. The lookups of the SQ
  // in every cycle see a clear that follows the allocation.
  task automatic create_case();
    qidx_t q;
    $display("phase SQ create ahead of its first allocation");
    wait_drained();
    focus_on = 1'b1;
    focus_k = 3;
    clean = 1'b1;
    q = io_qidx(used_func(focus_k), 0);

    hold_fw_done = 1'b1;
    fill_done(1'b1, DONE_LIMIT + 8);
    wait_cycles(2 * DONE_LIMIT + 100);
    hold_alloc = 1'b1;
    cmds_left  = 1;
    wait_alloc_ready();
    send_create(q);
    wait_cycles(300);
    hold_fw_done = 1'b0;
    wait_drained();

    repeat (8) begin
      hold_alloc = 1'b1;
      cmds_left  = 1;
      wait_alloc_ready();
      send_create(q);
      wait_drained();
    end
    focus_on = 1'b0;
    clean = 1'b0;
  endtask

  function automatic logic transfers_settled(cmd_src_e source);
    if (cmds_left != 0 || alloc_q.size() != 0 || tag_alloc_valid || end_q.size() != 0
        || xfer_end_valid) begin
      return 1'b0;
    end
    if (source != CMD_FW && (be_q.size() != 0 || be_xfer_valid)) return 1'b0;
    if (source != CMD_BE && (fw_q.size() != 0 || fw_xfer_valid)) return 1'b0;
    foreach (live_tags[i]) begin
      if (s_step[live_tags[i]] < s_pieces[live_tags[i]] || s_wait[live_tags[i]] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // One output queue is held full by its consumer while commands of the other
  // source, or of both when the event queue is held, move their data. Every
  // transfer must be admitted and answered, and completions wait to the end.
  task automatic isolation_case(string name, logic fw_done_held, logic be_done_held, logic evt_held,
                                cmd_src_e source);
    longint deadline;
    $display("phase %s", name);
    wait_drained();
    bp_level = 0;
    hold_fw_done = fw_done_held;
    hold_be_done = be_done_held;
    hold_evt = evt_held;
    if (evt_held) fill_evt(4);
    else fill_done(fw_done_held, DONE_LIMIT + 8);
    wait_cycles(2 * DONE_LIMIT + 100);

    hold_cpl = 1'b1;
    clean = 1'b1;
    cmd_source = source;
    cmds_left = 10;
    deadline = cycle + 3000;
    while (!transfers_settled(source) && cycle < deadline) @(posedge clk);
    if (!transfers_settled(source)) fail($sformatf("%s: transfers stopped", name));
    cmds_left = 0;
    hold_fw_done = 1'b0;
    hold_be_done = 1'b0;
    hold_evt = 1'b0;
    hold_cpl = 1'b0;
    clean = 1'b0;
    cmd_source = CMD_ANY;
    wait_drained();
  endtask

  function automatic logic source_settled(logic is_fw);
    if (cmds_left != 0 || alloc_q.size() != 0 || tag_alloc_valid) return 1'b0;
    if (is_fw && (fw_q.size() != 0 || fw_xfer_valid)) return 1'b0;
    if (!is_fw && (be_q.size() != 0 || be_xfer_valid)) return 1'b0;
    foreach (live_tags[i]) begin
      tag_t t = live_tags[i];
      if (s_fw[t] == is_fw && (s_step[t] < s_pieces[t] || s_wait[t] != 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Transfers of one source are admitted and then end while that source holds
  // its done queue. Their ends share the end input with the other source, whose
  // transfers must still be admitted and end.
  task automatic held_ends_case(string name, logic held_fw);
    longint deadline;
    $display("phase %s", name);
    wait_drained();
    bp_level = 0;
    hold_fw_done = held_fw;
    hold_be_done = !held_fw;
    hold_cpl = 1'b1;
    clean = 1'b1;
    cmd_source = held_fw ? CMD_FW : CMD_BE;
    cmds_left = 12;
    while (cmds_left > 0) @(posedge clk);
    wait_cycles(300);

    cmd_source = held_fw ? CMD_BE : CMD_FW;
    cmds_left = 10;
    deadline = cycle + 3000;
    while (!source_settled(!held_fw) && cycle < deadline) @(posedge clk);
    if (!source_settled(!held_fw)) fail($sformatf("%s: transfers of the other source stopped", name));
    if (end_q.size() != 0 || xfer_end_valid) fail($sformatf("%s: transfer ends not taken", name));
    cmds_left = 0;
    hold_fw_done = 1'b0;
    hold_be_done = 1'b0;
    hold_cpl = 1'b0;
    clean = 1'b0;
    cmd_source = CMD_ANY;
    wait_drained();
  endtask

  // A source that holds its done queue has at least DONE_LIMIT requests taken,
  // and its queue is held back after at most six more.
  task automatic owed_limit_case(string name, logic held_fw);
    int start;
    int taken;
    $display("phase %s", name);
    wait_drained();
    bp_level = 0;
    hold_fw_done = held_fw;
    hold_be_done = !held_fw;
    start = held_fw ? n_fw_taken : n_be_taken;
    fill_done(held_fw, DONE_LIMIT + 8);
    wait_cycles(2 * DONE_LIMIT + 200);
    taken = (held_fw ? n_fw_taken : n_be_taken) - start;
    if (taken < DONE_LIMIT || taken > DONE_LIMIT + 6) begin
      fail($sformatf("%s: %0d requests taken with %0d dones held", name, taken, DONE_LIMIT));
    end
    hold_fw_done = 1'b0;
    hold_be_done = 1'b0;
    wait_drained();
  endtask

  initial begin
    for (int t = 0; t < NUM_TAG; t++) begin
      m_phase[t] = M_FREE;
      s_live[t] = 1'b0;
      block_end[t] = 1'b0;
      err_plan[t] = 1'b0;
      s_wait[t] = 0;
      s_dup_pend[t] = 1'b0;
      s_other_pend[t] = 1'b0;
      m_xfer_exp_v[t] = 1'b0;
      m_cpl_exp_v[t] = 1'b0;
      m_active[t] = 1'b0;
      m_cmd[t] = '0;
      m_cpl[t] = '0;
      m_fw[t] = 1'b0;
      m_end_cycle[t] = 0;
      m_cpl_early[t] = 1'b0;
      m_len_fixed[t] = 1'b0;
      m_host_len[t] = '0;
      m_xdir[t] = XDIR_NONE;
      s_mode_b[t] = 1'b0;
    end
    for (int f = 0; f < FUNCS; f++) func_count[f] = 0;
    for (int q = 0; q < NUM_QSLOT; q++) sq_count[q] = 0;
    tags_zero_exp = '1;
    func_rst = '0;
    qbcast_valid = 1'b0;
    qbcast = '0;

    // every ready and valid is low while in reset
    rst_n = 1'b0;
    repeat (20) begin
      @(posedge clk);
      @(negedge clk);
      if ({free_tag_valid, tag_alloc_ready, fw_xfer_ready, be_xfer_ready, fw_done_valid,
           be_done_valid, xfer_valid, xfer_end_ready, cpl_req_valid, cpl_release_ready,
           tag_free_valid, qbcast_ready, evt_valid} !== '0)
        fail("a ready or valid is high in reset");
    end
    rst_n = 1'b1;

    create_queues();
    stray_unknown();
    traffic(600, 0, "no back-pressure");
    wait_drained();
    check_counts_zero("after first phase");
    single_sq();
    create_case();
    isolation_case("firmware done queue held", 1'b1, 1'b0, 1'b0, CMD_BE);
    isolation_case("back-end done queue held", 1'b0, 1'b1, 1'b0, CMD_FW);
    isolation_case("event queue held", 1'b0, 1'b0, 1'b1, CMD_ANY);
    held_ends_case("firmware ends behind its held done queue", 1'b1);
    held_ends_case("back-end ends behind its held done queue", 1'b0);
    owed_limit_case("firmware owed dones at the limit", 1'b1);
    owed_limit_case("back-end owed dones at the limit", 1'b0);
    held_checkpoint(30);
    reset_window();
    traffic(1500, 1, "light back-pressure");
    pace_slow = 1'b1;
    traffic(500, 2, "heavy back-pressure, slow sources");
    pace_slow = 1'b0;
    wait_drained();
    held_checkpoint(35);
    // past 4,096 allocations the free list hands out recycled tags
    traffic(2200, 1, "recycled tags");
    wait_drained();
    check_counts_zero("end");

    $display("transfers %0d, completions %0d (held %0d, hardware %0d), drops %0d", n_xfer, n_cpl,
             n_held, n_hwcpl, n_drop);
    $display("rejects %0d, aborts %0d, error dones %0d, stray completions %0d", n_reject,
             n_abort_done, n_err_done, n_stray);
    $display("recycled pops %0d, sq_outst lookups %0d, cmd_ctx checks %0d", n_recycled_pops,
             n_lookups, n_ctx_checks);
    if (errors == 0 && n_held < 20) fail("too few completions held behind a transfer");
    if (errors == 0 && n_recycled_pops < 500) fail("too few recycled tags handed out");
    if (errors == 0 && (n_abort_done == 0 || n_stray < 20 || n_reject < 50 || n_err_done < 5)) begin
      fail("error scenarios not reached");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
