module ocn_cmd_parse
  import ocn_pkg::*;
#(
    parameter int FUNCS  = NUM_FUNC,
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN  = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // sqe stream from the fetch engine
    input  logic     i_sqe_valid,
    output logic     o_sqe_ready,
    input  sqe_msg_t i_sqe,

    // tags
    input  logic       i_free_tag_valid,
    output logic       o_free_tag_ready,
    input  tag_t       i_free_tag,
    output logic       o_tag_alloc_valid,
    input  logic       i_tag_alloc_ready,
    output tag_alloc_t o_tag_alloc,

    // command queues
    output logic     o_adm_cmd_valid,
    input  logic     i_adm_cmd_ready,
    output adm_cmd_t o_adm_cmd,
    output logic     o_be_cmd_valid,
    input  logic     i_be_cmd_ready,
    output be_cmd_t  o_be_cmd,

    // function flush markers
    input  logic  i_fmark_valid,
    output logic  o_fmark_ready,
    input  func_t i_fmark,

    // pulses
    output logic  o_del_passed_valid,
    output qidx_t o_del_passed,
    output logic  o_oq_ret_valid,
    output logic  o_oq_ret,

    // queue broadcasts, of which only the SQ size at create is kept
    input  logic    i_qbcast_valid,
    output logic    o_qbcast_ready,
    input  qbcast_t i_qbcast,

    // control requests
    input  logic     i_ctl_valid,
    output logic     o_ctl_ready,
    input  ctl_req_t i_ctl,
    output logic     o_ctl_rsp_valid,
    input  logic     i_ctl_rsp_ready,
    output ctl_rsp_t o_ctl_rsp,

    // levels
    input func_cfg_t [    FUNCS-1:0] i_func_cfg,
    input logic      [    FUNCS-1:0] i_func_rst,
    input logic      [NUM_QSLOT-1:0] i_sq_deleting
);

  localparam int QSLOT_W = $clog2(NUM_QSLOT);
  localparam int HLEN_W = 30;

  typedef enum logic [2:0] {
    PK_SQE    = 3'd0,
    PK_DELETE = 3'd1,
    PK_ABORT  = 3'd2,
    PK_FLUSH  = 3'd3,
    PK_CTL    = 3'd4
  } pkind_e;

  typedef struct packed {
    logic [63:0] nsze;
    logic        blk_4k;
    logic [1:0]  pi_type;
    logic        pi_ext;
  } ns_word_t;

  typedef struct packed {
    pkind_e   kind;
    sqe_msg_t msg;
    tag_t     tag;
    nsidx_t   nsidx;
  } s1_t;

  typedef struct packed {
    pkind_e      kind;
    sqe_msg_t    msg;
    tag_t        tag;
    nsidx_t      nsidx;
    logic        func_rst;
    logic        sq_del;
    logic [3:0]  mps;
    op_attr_t    attr;
    logic        nsid_bcast;
    logic        ns_named;
    logic        ns_usable;
    ns_word_t    ns;
    logic [16:0] blocks;
    logic [32:0] lba_lo;
    qptr_t       last;
  } s2_t;

  typedef struct packed {
    pkind_e            kind;
    sqe_msg_t          msg;
    tag_t              tag;
    logic              io;
    logic              func_rst;
    logic              sq_del;
    logic              hit;
    logic              psdt_bad;
    logic              ns_bad;
    logic              lba;
    logic              prp_bad;
    logic [32:0]       lba_hi;
    logic              lo_ge;
    logic [31:0]       nsze_hi;
    logic [HLEN_W-1:0] host_len;
    tag_cmd_ctx_t      cmd;
    tag_cpl_ctx_t      cpl;
  } s3_t;

  typedef struct packed {
    pkind_e       kind;
    sqe_msg_t     msg;
    tag_t         tag;
    logic         io;
    logic         func_rst;
    logic         sq_del;
    logic         hit;
    logic         psdt_bad;
    logic         ns_bad;
    logic         lba_bad;
    logic         len_bad;
    logic         prp_bad;
    tag_cmd_ctx_t cmd;
    tag_cpl_ctx_t cpl;
  } s4_t;

  // entry
  logic                        gap_r;
  logic                        stall;
  logic                        entry_open;
  logic                        fmark_pend_r;
  func_t                       fmark_func_r;
  logic                        ctl_busy_r;
  logic                        running_r;
  logic                        ctl_pend_r;
  ctl_req_t                    ctl_req_r;
  logic                        tag_valid_r;
  tag_t                        tag_r;
  logic                        pick_fmark;
  logic                        pick_ctl;
  logic                        sqe_go;
  logic                        entry;
  nsidx_t                      entry_nsidx;
  s1_t                         s1_in;

  // tables
  op_attr_t                    tbl_attr;
  logic                        tbl_ns_valid;
  ns_word_t                    tbl_ns;
  logic                        tbl_attached;
  qptr_t                       sq_size_m1;
  ctl_rc_e                     ctl_rc;
  logic                        ctl_apply;
  logic                        ctl_in_s1;

  // pipeline
  logic                        s1_valid_r;
  s1_t                         s1_r;
  logic                        s2_valid_r;
  s2_t                         s2_in;
  s2_t                         s2_r;
  logic                        s3_valid_r;
  s3_t                         s3_in;
  s3_t                         s3_r;
  logic                        s4_valid_r;
  s4_t                         s4_in;
  s4_t                         s4_r;
  logic                        s4_go;
  logic                        s4_fire;

  logic         [NUM_FUNC-1:0] func_rst_all;
  func_cfg_t    [NUM_FUNC-1:0] func_cfg_all;

  // abort table
  logic                        abort_hit;
  logic                        abort_imm_busy;
  logic                        abort_rsp_valid;
  logic                        abort_rsp_ready;
  ctl_rsp_t                    abort_rsp;
  logic                        s2_adv;

  // outputs
  logic                        ta_push;
  logic                        ta_in_ready;
  tag_alloc_t                  ta_data;
  logic                        be_push;
  logic                        be_in_ready;
  be_cmd_t                     be_data;
  logic                        adm_push;
  logic                        adm_in_ready;
  adm_cmd_t                    adm_data;
  logic                        dispatch;
  talloc_kind_e                alloc_kind;
  status_t                     fail_status;
  logic                        oq_ret_valid_r;
  logic                        oq_ret_r;
  logic                        del_passed_valid_r;
  qidx_t                       del_passed_r;
  logic                        ctl_rsp_pend_r;
  ctl_rsp_t                    ctl_rsp_r;
  logic                        rsp_valid_r;
  ctl_rsp_t                    rsp_r;
  logic                        rsp_load;

  // levels widened to the full function range
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_func
    if (f < FUNCS) begin : g_have
      assign func_rst_all[f] = i_func_rst[f];
      assign func_cfg_all[f] = i_func_cfg[f];
    end else begin : g_none
      assign func_rst_all[f] = 1'b0;
      assign func_cfg_all[f] = '0;
    end
  end

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // entry: flush markers, then control requests, then the sqe stream, one
  // message every two cycles
  // a control request in stage 1 writes the tables, so nothing reads them then
  assign ctl_in_s1 = s1_valid_r && s1_r.kind == PK_CTL;
  assign entry_open = !stall && !gap_r && !ctl_in_s1;
  assign pick_fmark = entry_open && fmark_pend_r;
  assign pick_ctl = entry_open && !fmark_pend_r && ctl_pend_r;
  assign o_sqe_ready = entry_open && !fmark_pend_r && !ctl_pend_r && tag_valid_r && running_r;
  assign sqe_go = i_sqe_valid && o_sqe_ready;
  assign entry = pick_fmark || pick_ctl || sqe_go;

  assign o_fmark_ready = !fmark_pend_r && running_r;
  assign o_ctl_ready = !ctl_busy_r && running_r;
  assign o_free_tag_ready = !tag_valid_r && running_r;
  assign o_qbcast_ready = running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r        <= 1'b0;
      fmark_pend_r <= 1'b0;
      ctl_busy_r   <= 1'b0;
      ctl_pend_r   <= 1'b0;
      tag_valid_r  <= 1'b0;
    end else begin
      gap_r <= entry;
      if (i_fmark_valid && o_fmark_ready) begin
        fmark_pend_r <= 1'b1;
      end else if (pick_fmark) begin
        fmark_pend_r <= 1'b0;
      end
      if (i_ctl_valid && o_ctl_ready) begin
        ctl_busy_r <= 1'b1;
        ctl_pend_r <= 1'b1;
      end else begin
        if (pick_ctl) begin
          ctl_pend_r <= 1'b0;
        end
        if (rsp_load && ctl_rsp_pend_r) begin
          ctl_busy_r <= 1'b0;
        end
      end
      if (i_free_tag_valid && o_free_tag_ready) begin
        tag_valid_r <= 1'b1;
      end else if (sqe_go && i_sqe.kind == SQM_SQE) begin
        tag_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fmark_valid && o_fmark_ready) begin
      fmark_func_r <= i_fmark;
    end
    if (i_ctl_valid && o_ctl_ready) begin
      ctl_req_r <= i_ctl;
    end
    if (i_free_tag_valid && o_free_tag_ready) begin
      tag_r <= i_free_tag;
    end
  end

  assign entry_nsidx = i_sqe.sqe[32+:NSIDX_W] - NSIDX_W'(1);

  always_comb begin
    s1_in = '0;
    s1_in.tag = tag_r;
    s1_in.nsidx = entry_nsidx;
    if (pick_fmark) begin
      s1_in.kind = PK_FLUSH;
      s1_in.msg.func = fmark_func_r;
    end else if (pick_ctl) begin
      s1_in.kind  = PK_CTL;
      s1_in.nsidx = ctl_req_r.index[NSIDX_W-1:0];
    end else begin
      s1_in.msg = i_sqe;
      case (i_sqe.kind)
        SQM_DELETE: s1_in.kind = PK_DELETE;
        SQM_ABORT: s1_in.kind = PK_ABORT;
        default: s1_in.kind = PK_SQE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (!stall) begin
      s1_valid_r <= entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stall) begin
      s1_r <= s1_in;
    end
  end

  // stage 1: control requests update the tables in message order
  assign ctl_apply = ctl_in_s1 && !stall;

  ocn_parse_tables #(
      .FUNCS(FUNCS),
      .PI_EN(PI_EN)
  ) u_tables (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_ns       (sqe_go),
      .i_rd_attach   (sqe_go || pick_ctl),
      .i_rd_nsidx    (s1_in.nsidx),
      .i_rd_qidx     (i_sqe.qidx),
      .i_nsidx       (s1_r.nsidx),
      .i_opcode      (s1_r.msg.sqe[7:0]),
      .i_func        (s1_r.msg.func),
      .o_attr        (tbl_attr),
      .o_ns_valid    (tbl_ns_valid),
      .o_nsze        (tbl_ns.nsze),
      .o_blk_4k      (tbl_ns.blk_4k),
      .o_pi_type     (tbl_ns.pi_type),
      .o_pi_ext      (tbl_ns.pi_ext),
      .o_attached    (tbl_attached),
      .o_sq_size_m1  (sq_size_m1),
      .i_apply       (ctl_apply),
      .i_ctl         (ctl_req_r),
      .o_rc          (ctl_rc),
      .i_qbcast_valid(i_qbcast_valid && o_qbcast_ready),
      .i_qbcast      (i_qbcast)
  );

  // stage 1: lookups
  always_comb begin
    logic [31:0] nsid;
    logic [15:0] nlb;

    nsid = s1_r.msg.sqe[63:32];
    nlb = s1_r.msg.sqe[399:384];

    s2_in = '0;
    s2_in.kind = s1_r.kind;
    s2_in.msg = s1_r.msg;
    s2_in.tag = s1_r.tag;
    s2_in.nsidx = s1_r.nsidx;
    s2_in.func_rst = func_rst_all[s1_r.msg.func];
    s2_in.sq_del = 32'(s1_r.msg.qidx) < NUM_QSLOT && i_sq_deleting[s1_r.msg.qidx[QSLOT_W-1:0]];
    s2_in.mps = func_cfg_all[s1_r.msg.func].mps;
    s2_in.attr = tbl_attr;
    s2_in.nsid_bcast = nsid == 32'hFFFF_FFFF;
    s2_in.ns_named = nsid != '0 && nsid <= 32'(NUM_NS);
    if (s2_in.ns_named && tbl_ns_valid) begin
      s2_in.ns = tbl_ns;
    end
    s2_in.ns_usable = s2_in.ns_named && tbl_ns_valid && tbl_attached;
    s2_in.blocks = 17'(nlb) + 17'd1;
    s2_in.lba_lo = 33'(s1_r.msg.sqe[351:320]) + 33'(nlb);
    s2_in.last = (s1_r.msg.tail == '0) ? sq_size_m1 : s1_r.msg.tail - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (!stall) begin
      s2_valid_r <= s1_valid_r && s1_r.kind != PK_CTL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stall) begin
      s2_r <= s2_in;
    end
  end

  // stage 2: field checks, host length, context
  always_comb begin
    logic [7:0] opcode;
    cid_t cid;
    logic [1:0] psdt;
    logic [2:0] prchk;
    logic pract;
    logic pi_on;
    logic extra8;
    logic [HLEN_W-1:0] data_bytes;
    logic [HLEN_W-1:0] meta_bytes;

    opcode = s2_r.msg.sqe[7:0];
    psdt = s2_r.msg.sqe[15:14];
    cid = s2_r.msg.sqe[31:16];
    prchk = s2_r.msg.sqe[412:410];
    pract = s2_r.msg.sqe[413];

    s3_in = '0;
    s3_in.kind = s2_r.kind;
    s3_in.msg = s2_r.msg;
    s3_in.tag = s2_r.tag;
    s3_in.io = !is_admin_qidx(s2_r.msg.qidx);
    s3_in.func_rst = s2_r.func_rst;
    s3_in.sq_del = s2_r.sq_del;
    s3_in.hit = abort_hit;
    s3_in.psdt_bad = s3_in.io ? (psdt[1] || (psdt[0] && !SGL_EN)) : psdt != 2'b00;
    s3_in.ns_bad = s3_in.io && !(s2_r.ns_usable
        || (s2_r.nsid_bcast && s2_r.attr.nsid_bcast && !s2_r.attr.lba_based));
    s3_in.lba = s3_in.io && s2_r.attr.lba_based;
    s3_in.prp_bad = s3_in.io && psdt == 2'b00 && s2_r.attr.xdir != XDIR_NONE
        && s2_r.msg.sqe[193:192] != 2'b00;
    s3_in.lba_hi = 33'(s2_r.msg.sqe[383:352]) + 33'(s2_r.lba_lo[32]);
    s3_in.lo_ge = s2_r.lba_lo[31:0] >= s2_r.ns.nsze[31:0];
    s3_in.nsze_hi = s2_r.ns.nsze[63:32];

    // host length: blocks of 512 or 4096 bytes, plus 8 of metadata each unless
    // PRACT strips it
    pi_on = s3_in.io && s2_r.ns.pi_type != 2'd0 && s2_r.attr.pi_applies;
    extra8 = s2_r.ns.pi_ext && !(pi_on && pract);
    data_bytes = s2_r.ns.blk_4k ? HLEN_W'(s2_r.blocks) << 12 : HLEN_W'(s2_r.blocks) << 9;
    meta_bytes = extra8 ? HLEN_W'(s2_r.blocks) << 3 : '0;
    if (s3_in.lba && s2_r.attr.xdir != XDIR_NONE) begin
      s3_in.host_len = data_bytes + meta_bytes;
    end

    s3_in.cmd.func = s2_r.msg.func;
    s3_in.cmd.nsidx = s2_r.ns_named ? s2_r.nsidx : '0;
    s3_in.cmd.opcode = opcode;
    s3_in.cmd.len_known = s3_in.lba;
    s3_in.cmd.xdir = s3_in.io ? s2_r.attr.xdir : XDIR_REQ;
    s3_in.cmd.host_len = s3_in.host_len[XLEN_W-1:0];
    s3_in.cmd.psdt = psdt;
    s3_in.cmd.dptr = s2_r.msg.sqe[319:192];
    s3_in.cmd.mps = s2_r.mps;
    if (s3_in.io) begin
      s3_in.cmd.pi = '{
          en: pi_on,
          pi_type: s2_r.ns.pi_type,
          pract: pract,
          prchk: prchk,
          blk_4k: s2_r.ns.blk_4k,
          ilbrt: s2_r.msg.sqe[479:448],
          lbat: s2_r.msg.sqe[495:480],
          lbatm: s2_r.msg.sqe[511:496]
      };
    end

    s3_in.cpl = '{
        func: s2_r.msg.func,
        sqidx: s2_r.msg.qidx,
        cqidx: s2_r.msg.cqidx,
        sqid: s2_r.msg.sqid,
        cid: cid,
        admin: !s3_in.io,
        admin_pool: s2_r.msg.admin_pool
    };
  end

  assign s2_adv = s2_valid_r && !stall;

  ocn_parse_abort u_abort (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sqe      (s2_adv && s2_r.kind == PK_SQE),
      .i_install  (s2_adv && s2_r.kind == PK_ABORT),
      .i_delete   (s2_adv && s2_r.kind == PK_DELETE),
      .i_flush    (s2_adv && s2_r.kind == PK_FLUSH),
      .i_func     (s2_r.msg.func),
      .i_sqid     (s2_r.msg.sqid),
      .i_cid      (s2_r.msg.sqe[31:16]),
      .i_qidx     (s2_r.msg.qidx),
      .i_pos      (s2_r.msg.pos),
      .i_last     (s2_r.last),
      .i_hit_ok   (!s2_r.func_rst && !s2_r.sq_del && !s2_r.msg.err),
      .i_invalid  (s2_r.msg.err),
      .i_gone     (s2_r.sq_del || s2_r.func_rst),
      .i_empty    (s2_r.msg.pos == s2_r.msg.tail),
      .o_hit      (abort_hit),
      .o_imm_busy (abort_imm_busy),
      .o_rsp_valid(abort_rsp_valid),
      .i_rsp_ready(abort_rsp_ready),
      .o_rsp      (abort_rsp)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else if (!stall) begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stall) begin
      s3_r <= s3_in;
    end
  end

  // stage 3: range and length compares
  always_comb begin
    s4_in = '{
        kind: s3_r.kind,
        msg: s3_r.msg,
        tag: s3_r.tag,
        io: s3_r.io,
        func_rst: s3_r.func_rst,
        sq_del: s3_r.sq_del,
        hit: s3_r.hit,
        psdt_bad: s3_r.psdt_bad,
        ns_bad: s3_r.ns_bad,
        lba_bad:
        s3_r.lba
        && (
        s3_r.lba_hi[32]
        ||
        s3_r.lba_hi[31:0]
        >
        s3_r.nsze_hi
        || (
        s3_r.lba_hi[31:0] == s3_r.nsze_hi && s3_r.lo_ge
        )
        ),
        len_bad: s3_r.lba && s3_r.host_len > HLEN_W'(MDTS_BYTES),
        prp_bad: s3_r.prp_bad,
        cmd: s3_r.cmd,
        cpl: s3_r.cpl
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else if (!stall) begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stall) begin
      s4_r <= s4_in;
    end
  end

  // stage 4: outcome and output queues
  always_comb begin
    alloc_kind  = TA_ERROR;
    fail_status = '0;
    if (s4_r.func_rst || s4_r.msg.err) begin
      alloc_kind = TA_DROP;
    end else if (s4_r.sq_del) begin
      fail_status = mk_status(SCT_GENERIC, SC_ABORT_SQ_DELETION);
    end else if (s4_r.hit) begin
      fail_status = mk_status(SCT_GENERIC, SC_ABORT_REQUESTED);
    end else if (s4_r.psdt_bad) begin
      fail_status = mk_status(SCT_GENERIC, SC_INVALID_FIELD);
    end else if (s4_r.ns_bad) begin
      fail_status = mk_status(SCT_GENERIC, SC_INVALID_NAMESPACE);
    end else if (s4_r.lba_bad) begin
      fail_status = mk_status(SCT_GENERIC, SC_LBA_OUT_OF_RANGE);
    end else if (s4_r.len_bad) begin
      fail_status = mk_status(SCT_GENERIC, SC_INVALID_FIELD);
    end else if (s4_r.prp_bad) begin
      fail_status = mk_status(SCT_GENERIC, SC_PRP_OFFSET_INVALID);
    end else begin
      alloc_kind = TA_DISPATCH;
    end
  end

  assign dispatch = alloc_kind == TA_DISPATCH;

  // markers wait until the tag pool has taken every earlier allocation, so its
  // counts include those commands by the time the marker is seen downstream
  always_comb begin
    case (s4_r.kind)
      PK_SQE: s4_go = ta_in_ready && (s4_r.io ? be_in_ready : adm_in_ready);
      PK_FLUSH: s4_go = be_in_ready && adm_in_ready && !o_tag_alloc_valid;
      PK_DELETE: s4_go = !o_tag_alloc_valid;
      default: s4_go = 1'b1;
    endcase
  end

  assign stall = (s4_valid_r && !s4_go) || (s2_valid_r && s2_r.kind == PK_ABORT && abort_imm_busy);
  assign s4_fire = s4_valid_r && !stall;

  always_comb begin
    ta_data = '{
        kind: alloc_kind,
        tag: s4_r.tag,
        status: fail_status,
        cmd: s4_r.cmd,
        cpl: s4_r.cpl
    };
    be_data = '{
        kind: CM_CMD,
        func: s4_r.msg.func,
        tag: s4_r.tag,
        sqid: s4_r.msg.sqid,
        nsidx: s4_r.cmd.nsidx,
        host_len: s4_r.cmd.host_len,
        pi_en: s4_r.cmd.pi.en,
        sqe: s4_r.msg.sqe
    };
    adm_data = '{kind: CM_CMD, func: s4_r.msg.func, tag: s4_r.tag, sqe: s4_r.msg.sqe};
    if (s4_r.kind == PK_FLUSH) begin
      be_data = '0;
      be_data.kind = CM_FLUSH;
      be_data.func = s4_r.msg.func;
      adm_data = '0;
      adm_data.kind = CM_FLUSH;
      adm_data.func = s4_r.msg.func;
    end
  end

  assign ta_push = s4_fire && s4_r.kind == PK_SQE;
  assign be_push = s4_fire && ((s4_r.kind == PK_SQE && s4_r.io && dispatch) || s4_r.kind == PK_FLUSH);
  assign adm_push = s4_fire
      && ((s4_r.kind == PK_SQE && !s4_r.io && dispatch) || s4_r.kind == PK_FLUSH);

  ocn_skid #(
      .WIDTH($bits(tag_alloc_t))
  ) u_ta_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (ta_push),
      .o_in_ready (ta_in_ready),
      .i_in_data  (ta_data),
      .o_out_valid(o_tag_alloc_valid),
      .i_out_ready(i_tag_alloc_ready),
      .o_out_data (o_tag_alloc)
  );

  ocn_skid #(
      .WIDTH($bits(be_cmd_t))
  ) u_be_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (be_push),
      .o_in_ready (be_in_ready),
      .i_in_data  (be_data),
      .o_out_valid(o_be_cmd_valid),
      .i_out_ready(i_be_cmd_ready),
      .o_out_data (o_be_cmd)
  );

  ocn_skid #(
      .WIDTH($bits(adm_cmd_t))
  ) u_adm_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (adm_push),
      .o_in_ready (adm_in_ready),
      .i_in_data  (adm_data),
      .o_out_valid(o_adm_cmd_valid),
      .i_out_ready(i_adm_cmd_ready),
      .o_out_data (o_adm_cmd)
  );

  // pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oq_ret_valid_r     <= 1'b0;
      del_passed_valid_r <= 1'b0;
    end else begin
      oq_ret_valid_r     <= ta_push && !dispatch;
      del_passed_valid_r <= s4_fire && s4_r.kind == PK_DELETE;
    end
  end

  always_ff @(posedge i_clk) begin
    oq_ret_r     <= !s4_r.io;
    del_passed_r <= s4_r.msg.qidx;
  end

  assign o_oq_ret_valid = oq_ret_valid_r;
  assign o_oq_ret = oq_ret_r;
  assign o_del_passed_valid = del_passed_valid_r;
  assign o_del_passed = del_passed_r;

  // control responses: table updates first, then abort answers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_rsp_pend_r <= 1'b0;
    end else if (ctl_apply) begin
      ctl_rsp_pend_r <= 1'b1;
    end else if (rsp_load) begin
      ctl_rsp_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctl_apply) begin
      ctl_rsp_r <= '{
          op: ctl_req_r.op,
          func: ctl_req_r.func,
          index: ctl_req_r.index,
          rc: ctl_rc,
          data: '0
      };
    end
  end

  assign rsp_load = !rsp_valid_r || i_ctl_rsp_ready;
  assign abort_rsp_ready = rsp_load && !ctl_rsp_pend_r && abort_rsp_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else if (rsp_load) begin
      rsp_valid_r <= ctl_rsp_pend_r || abort_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_load) begin
      rsp_r <= ctl_rsp_pend_r ? ctl_rsp_r : abort_rsp;
    end
  end

  assign o_ctl_rsp_valid = rsp_valid_r;
  assign o_ctl_rsp = rsp_r;

`ifndef SYNTHESIS
  // SQs whose delete marker has entered, until their delete ends
  logic [NUM_QSLOT-1:0] marker_seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_seen_r <= '0;
    end else begin
      marker_seen_r <= marker_seen_r & i_sq_deleting;
      if (sqe_go && i_sqe.kind == SQM_DELETE) begin
        marker_seen_r[i_sqe.qidx] <= 1'b1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sqe_go && i_sqe.kind == SQM_SQE |-> !marker_seen_r[i_sqe.qidx])
  else $error("ocn_cmd_parse: SQE behind the delete marker of its SQ");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sqe_go && i_sqe.kind == SQM_DELETE |-> i_sq_deleting[i_sqe.qidx] && !marker_seen_r[i_sqe.qidx])
  else $error("ocn_cmd_parse: delete marker for an SQ not being deleted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sqe_go && i_sqe.kind == SQM_SQE |-> tag_valid_r)
  else $error("ocn_cmd_parse: sqe taken without a tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl_apply |-> !ctl_rsp_pend_r)
  else $error("ocn_cmd_parse: control response overwritten");
  assert property (@(posedge i_clk)
      !i_rst_n |=> !(o_fmark_ready || o_ctl_ready || o_free_tag_ready || o_qbcast_ready || o_sqe_ready))
  else $error("ocn_cmd_parse: ready while in reset");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({pick_fmark, pick_ctl, sqe_go}))
  else $error("ocn_cmd_parse: two messages entered at once");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry |=> !entry)
  else $error("ocn_cmd_parse: messages closer than two cycles");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |-> !(ta_push || be_push || adm_push))
  else $error("ocn_cmd_parse: output pushed while the pipeline holds");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ta_push |-> ta_in_ready)
  else $error("ocn_cmd_parse: tag allocation queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) be_push |-> be_in_ready)
  else $error("ocn_cmd_parse: back-end queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_push |-> adm_in_ready)
  else $error("ocn_cmd_parse: admin queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl_rsp_valid && !i_ctl_rsp_ready |=> o_ctl_rsp_valid && $stable(
      o_ctl_rsp
  ))
  else $error("ocn_cmd_parse: control response changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_r.kind == PK_CTL |-> ctl_busy_r && !ctl_pend_r)
  else $error("ocn_cmd_parse: control request in the pipeline without its hold");
`endif

endmodule
