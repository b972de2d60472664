module ocn_sqe_fetch
  import ocn_pkg::*;
  import ocn_sqe_fetch_pkg::*;
#(
    parameter int FUNCS       = NUM_FUNC,
    parameter int ENTRY_DEPTH = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // tail doorbells
    input  logic   i_sq_db_valid,
    output logic   o_sq_db_ready,
    input  sq_db_t i_sq_db,
    output logic   o_sq_notify_valid,
    input  logic   i_sq_notify_ready,
    output qidx_t  o_sq_notify,

    // grants
    input  logic        i_grant_valid,
    output logic        o_grant_ready,
    input  grant_t      i_grant,
    output logic        o_grant_done_valid,
    input  logic        i_grant_done_ready,
    output grant_done_t o_grant_done,
    output logic        o_fetch_slot_free_valid,
    output func_t       o_fetch_slot_free,

    // sq context lookup
    output logic    o_sq_ctx_rd_valid,
    output qidx_t   o_sq_ctx_rd_qidx,
    input  sq_ctx_t i_sq_ctx_rd_data,

    // host reads
    output logic      o_fetch_rd_valid,
    input  logic      i_fetch_rd_ready,
    output host_req_t o_fetch_rd,
    input  logic      i_fetch_sent_valid,
    input  logic      i_fetch_sent_drop,
    input  logic      i_fetch_rdata_valid,
    output logic      o_fetch_rdata_ready,
    input  rd_beat_t  i_fetch_rdata,

    // sqe stream to the parser and heads to the completion engine
    output logic     o_sqe_valid,
    input  logic     i_sqe_ready,
    output sqe_msg_t o_sqe,
    output logic     o_sq_head_valid,
    input  logic     i_sq_head_ready,
    output sq_head_t o_sq_head,
    output logic     o_fetch_fatal_valid,
    output func_t    o_fetch_fatal,
    output qid_t     o_fetch_fatal_qid,

    // queue create and delete
    input  logic    i_qbcast_valid,
    output logic    o_qbcast_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the context lookup supplies everything but the slot and the kind
    input  qbcast_t i_qbcast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    i_del_mark_valid,
    output logic    o_del_mark_ready,
    input  qidx_t   i_del_mark,

    // abort requests
    input  logic     i_ctl_valid,
    output logic     o_ctl_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // an abort carries only the CID in arg0
    input  ctl_req_t i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */

    // function state
    /* verilator lint_off UNUSEDSIGNAL */
    // only the queue range maps an abort's SQID
    input func_res_t [FUNCS-1:0] i_func_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [FUNCS-1:0] i_func_rst
);

  localparam int SLOTS = NUM_IOQ + FUNCS;
  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int OUT_DEPTH = 8;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ENTRY_CNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam int ENTRY_W = $bits(fetch_entry_t);

  // ops in flight behind the issue stage, each of which may push every queue
  localparam int IN_FLIGHT = 4;

  typedef logic [FIDX_W-1:0] fidx_t;

  // input buffers
  logic                           sq_db_in_ready;
  logic                           grant_in_ready;
  logic                           qbcast_in_ready;
  logic                           del_mark_in_ready;
  logic                           ctl_in_ready;
  logic                           db_valid;
  logic                           db_ready;
  sq_db_t                         db;
  logic                           grant_valid;
  logic                           grant_ready;
  grant_t                         grant;
  logic                           qb_valid;
  logic                           qb_ready;
  qb_kind_e                       qb_kind;
  qidx_t                          qb_qidx;
  logic                           mark_valid;
  logic                           mark_ready;
  qidx_t                          mark;
  logic                           ctl_valid;
  logic                           ctl_ready;
  ctl_op_e                        ctl_op;
  func_t                          ctl_func;
  qid_t                           ctl_sqid;
  cid_t                           ctl_cid;

  // abort request mapped to its queue slot
  logic                           abort_valid_r;
  fetch_op_t                      abort_r;
  fidx_t                          ctl_fidx;
  logic         [      IOQ_W-1:0] ctl_qbase;
  logic         [IOQ_COUNT_W-1:0] ctl_qcount;
  logic                           ctl_func_ok;
  logic                           ctl_io_ok;
  logic                           ctl_found;
  qidx_t                          ctl_qidx;

  // reads in issue order, each either issued or dropped by the host port
  logic                           sent_valid;
  logic                           sent_drop;
  logic                           sent_pop;
  logic                           sent_in_ready;

  // per-slot and per-function flags
  logic         [      SLOTS-1:0] valid_r;
  logic         [      FUNCS-1:0] fatal_r;

  // issue stage
  logic                           qb_op;
  logic                           issue_room;
  logic                           issue_valid;
  fetch_op_t                      issue;
  logic                           issue_go;
  logic                           issue_clash;
  logic                           db_go;

  // stage 0: lookups
  logic                           s0_valid_r;
  fetch_op_t                      s0_r;
  logic                           ctx_rd_valid_r;
  qidx_t                          ctx_rd_qidx_r;

  // pointer rams
  logic                           tail_set;
  qidx_t                          tail_set_addr;
  qptr_t                          tail_set_data;
  logic                           tail_wr_en_r;
  qidx_t                          tail_wr_addr_r;
  qptr_t                          tail_wr_data_r;
  qptr_t                          tail_rd_data;
  logic                           tail_last_en_r;
  qidx_t                          tail_last_addr_r;
  qptr_t                          tail_last_data_r;
  logic                           fptr_wr_en;
  qptr_t                          fptr_wr_data;
  qptr_t                          fptr_rd_data;
  logic                           fptr_last_en_r;
  qidx_t                          fptr_last_addr_r;
  qptr_t                          fptr_last_data_r;

  // stage 1: pointers
  logic                           s1_valid_r;
  fetch_op_t                      s1_r;
  qptr_t                          s1_tail;
  qptr_t                          s1_fptr;

  // stage 2: context and count
  logic                           s2_valid_r;
  fetch_op_t                      s2_r;
  qptr_t                          s2_tail_r;
  qptr_t                          s2_fptr_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the class of an SQ matters only to the arbiter
  sq_ctx_t                        ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  fidx_t                          s2_fidx;
  logic         [       QPTR_W:0] size;
  logic         [       QPTR_W:0] to_wrap;
  logic         [       QPTR_W:0] to_tail;
  fcnt_t                          to_align;
  fcnt_t                          count;
  logic                           fetch_ok;
  logic         [           32:0] addr_low;

  // stage 3: read, done and entry
  logic                           s3_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // create and found are used up by stage 2
  fetch_op_t                      s3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  qptr_t                          s3_tail_r;
  qptr_t                          s3_fptr_r;
  qptr_t                          s3_size_m1_r;
  fcnt_t                          s3_count_r;
  logic         [           32:0] s3_addr_low_r;
  logic         [           31:0] s3_base_high_r;
  qidx_t                          s3_cqidx_r;
  qid_t                           s3_sqid_r;
  func_t                          s3_func_r;
  logic                           s3_found_r;
  logic         [       QPTR_W:0] s3_end;
  qptr_t                          s3_fptr_new;

  // output queues
  logic                           rd_push;
  host_req_t                      rd_req;
  logic                           rd_in_ready;
  logic         [  OUT_CNT_W-1:0] rd_count;
  logic                           done_push;
  grant_done_t                    done_msg;
  logic                           done_in_ready;
  logic         [  OUT_CNT_W-1:0] done_count;
  logic                           zero_push;
  logic                           zero_in_ready;
  logic         [  OUT_CNT_W-1:0] zero_count;
  logic                           zero_valid;
  logic                           zero_pop;
  func_t                          zero_func;
  logic                           entry_push;
  fetch_entry_t                   entry_in;
  logic                           entry_in_ready;
  logic         [ENTRY_CNT_W-1:0] entry_count;
  logic                           entry_valid;
  logic                           entry_ready;
  logic         [    ENTRY_W-1:0] entry_bits;
  logic                           notify_in_ready;

  // read ends
  logic                           read_done_valid;
  func_t                          read_done_func;
  qid_t                           read_done_sqid;
  logic                           read_err;
  logic                           slot_free_valid_r;
  func_t                          slot_free_r;
  logic                           fatal_valid_r;
  func_t                          fatal_func_r;
  qid_t                           fatal_qid_r;

  // input buffers
  ocn_skid #(
      .WIDTH($bits(sq_db_t))
  ) u_db_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_sq_db_valid),
      .o_in_ready (sq_db_in_ready),
      .i_in_data  (i_sq_db),
      .o_out_valid(db_valid),
      .i_out_ready(db_ready),
      .o_out_data (db)
  );

  ocn_skid #(
      .WIDTH($bits(grant_t))
  ) u_grant_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_grant_valid),
      .o_in_ready (grant_in_ready),
      .i_in_data  (i_grant),
      .o_out_valid(grant_valid),
      .i_out_ready(grant_ready),
      .o_out_data (grant)
  );

  ocn_skid #(
      .WIDTH($bits(qb_kind_e) + QIDX_W)
  ) u_qbcast_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_qbcast_valid),
      .o_in_ready (qbcast_in_ready),
      .i_in_data  ({i_qbcast.kind, i_qbcast.qidx}),
      .o_out_valid(qb_valid),
      .i_out_ready(qb_ready),
      .o_out_data ({qb_kind, qb_qidx})
  );

  ocn_skid #(
      .WIDTH($bits(qidx_t))
  ) u_mark_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_del_mark_valid),
      .o_in_ready (del_mark_in_ready),
      .i_in_data  (i_del_mark),
      .o_out_valid(mark_valid),
      .i_out_ready(mark_ready),
      .o_out_data (mark)
  );

  ocn_skid #(
      .WIDTH($bits(ctl_op_e) + FUNC_W + QID_W + CID_W)
  ) u_ctl_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_ctl_valid),
      .o_in_ready (ctl_in_ready),
      .i_in_data  ({i_ctl.op, i_ctl.func, i_ctl.index, i_ctl.arg0[CID_W-1:0]}),
      .o_out_valid(ctl_valid),
      .i_out_ready(ctl_ready),
      .o_out_data ({ctl_op, ctl_func, ctl_sqid, ctl_cid})
  );

  // no input is taken while in reset
  assign o_sq_db_ready = sq_db_in_ready;
  assign o_grant_ready = grant_in_ready;
  assign o_qbcast_ready = qbcast_in_ready;
  assign o_del_mark_ready = del_mark_in_ready;
  assign o_ctl_ready = ctl_in_ready;

  // abort: local SQID to queue slot
  assign ctl_fidx = ctl_func[FIDX_W-1:0];
  assign ctl_qbase = i_func_res[ctl_fidx].qbase;
  assign ctl_qcount = i_func_res[ctl_fidx].qcount;
  assign ctl_func_ok = 32'(ctl_func) < FUNCS;
  assign ctl_io_ok = ctl_sqid <= qid_t'(ctl_qcount) && 17'(ctl_qbase) + 17'(ctl_sqid) <= 17'(NUM_IOQ);

  assign ctl_found = ctl_func_ok && (ctl_sqid == '0 || ctl_io_ok);

  always_comb begin
    if (ctl_sqid == '0) begin
      ctl_qidx = admin_qidx(ctl_func);
    end else begin
      ctl_qidx = qidx_t'(ctl_qbase) + qidx_t'(ctl_sqid) - 1'b1;
    end
  end

  // other operations are not routed here and are dropped
  assign ctl_ready = !abort_valid_r || (issue_go && issue.op == FOP_ABORT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_valid_r <= 1'b0;
    end else if (ctl_valid && ctl_ready) begin
      abort_valid_r <= ctl_op == CTL_ABORT;
    end else if (issue_go && issue.op == FOP_ABORT) begin
      abort_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctl_valid && ctl_ready) begin
      abort_r <= '{
          op: FOP_ABORT,
          qidx: ctl_found ? ctl_qidx : '0,
          func: ctl_func,
          count: '0,
          admin_pool: 1'b0,
          create: 1'b0,
          sqid: ctl_sqid,
          found: ctl_found,
          cid: ctl_cid
      };
    end
  end

  // Issue stage. Queue resets come first, then delete markers, aborts and
  // grants. An op on the slot one stage ahead waits a cycle, so pointer
  // forwarding only ever looks two and three ops back.
  assign qb_op = qb_kind == QB_SQ_CREATE || qb_kind == QB_SQ_INVALIDATE;

  assign issue_room = 32'(rd_count) <= OUT_DEPTH - IN_FLIGHT - 1 &&
      32'(done_count) <= OUT_DEPTH - IN_FLIGHT - 1 &&
      32'(zero_count) <= OUT_DEPTH - IN_FLIGHT - 1 &&
      32'(entry_count) <= ENTRY_DEPTH - IN_FLIGHT - 1;

  always_comb begin
    issue_valid = 1'b1;
    issue = '{
        op: FOP_GRANT,
        qidx: grant.qidx,
        func: grant.func,
        count: grant.count,
        admin_pool: grant.admin_pool,
        create: 1'b0,
        sqid: '0,
        found: 1'b0,
        cid: '0
    };
    if (qb_valid && qb_op) begin
      issue = '{
          op: FOP_RESET,
          qidx: qb_qidx,
          func: '0,
          count: '0,
          admin_pool: 1'b0,
          create: qb_kind == QB_SQ_CREATE,
          sqid: '0,
          found: 1'b0,
          cid: '0
      };
    end else if (mark_valid) begin
      issue = '{
          op: FOP_DELETE,
          qidx: mark,
          func: '0,
          count: '0,
          admin_pool: 1'b0,
          create: 1'b0,
          sqid: '0,
          found: 1'b0,
          cid: '0
      };
    end else if (abort_valid_r) begin
      issue = abort_r;
    end else if (!grant_valid) begin
      issue_valid = 1'b0;
    end
  end

  // a queue reset pushes no queue, so it waits only for the slot ahead
  assign issue_clash = s0_valid_r && s0_r.qidx == issue.qidx;
  assign issue_go = issue_valid && (issue_room || issue.op == FOP_RESET) && !issue_clash;

  assign qb_ready = qb_valid && (!qb_op || (issue_go && issue.op == FOP_RESET));
  assign mark_ready = issue_go && issue.op == FOP_DELETE;
  assign grant_ready = issue_go && issue.op == FOP_GRANT;

  // A grant issued from the cycle the notify is queued on sees the new tail. A
  // doorbell waits behind a pending queue reset, which would otherwise clear it.
  assign db_go = db_valid && notify_in_ready && !(qb_valid && qb_op);
  assign db_ready = db_go;

  // Stage 0 makes the context lookup and the pointer reads from the issue
  // register, so the lookup port is driven from flops. The lookup address has
  // its own register to keep the load of the pointer RAM decode off the port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
      ctx_rd_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= issue_go;
      ctx_rd_valid_r <= issue_go && issue.op != FOP_RESET;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_go) begin
      s0_r <= issue;
    end
    ctx_rd_qidx_r <= issue.qidx;
  end

  assign o_sq_ctx_rd_valid = ctx_rd_valid_r;
  assign o_sq_ctx_rd_qidx  = ctx_rd_qidx_r;

  ocn_fifo #(
      .WIDTH($bits(qidx_t)),
      .DEPTH(4)
  ) u_notify_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (db_go),
      .o_in_ready (notify_in_ready),
      .i_in_data  (db.qidx),
      .o_out_valid(o_sq_notify_valid),
      .i_out_ready(i_sq_notify_ready),
      .o_out_data (o_sq_notify),
      .o_count    ()
  );

  // tail ram: doorbells and queue resets
  always_comb begin
    tail_set      = db_go;
    tail_set_addr = db.qidx;
    tail_set_data = db.tail;
    if (issue_go && issue.op == FOP_RESET) begin
      tail_set      = 1'b1;
      tail_set_addr = qb_qidx;
      tail_set_data = '0;
    end
  end

  // The write is registered, because the lane mask of the macro is a heavy
  // load that the issue decision cannot also drive in one cycle. Stage 1
  // forwards this write and the one before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_wr_en_r <= 1'b0;
    end else begin
      tail_wr_en_r <= tail_set;
    end
  end

  always_ff @(posedge i_clk) begin
    tail_wr_addr_r <= tail_set_addr;
    tail_wr_data_r <= tail_set_data;
  end

  ocn_ram_1r1w #(
      .WIDTH(QPTR_W),
      .DEPTH(SLOTS)
  ) u_tail (
      .i_clk    (i_clk),
      .i_wr_en  (tail_wr_en_r),
      .i_wr_addr(tail_wr_addr_r),
      .i_wr_data(tail_wr_data_r),
      .i_rd_en  (s0_valid_r),
      .i_rd_addr(s0_r.qidx),
      .o_rd_data(tail_rd_data)
  );

  // fetch pointer ram: written only by stage 3
  ocn_ram_1r1w #(
      .WIDTH(QPTR_W),
      .DEPTH(SLOTS)
  ) u_fptr (
      .i_clk    (i_clk),
      .i_wr_en  (fptr_wr_en),
      .i_wr_addr(s3_r.qidx),
      .i_wr_data(fptr_wr_data),
      .i_rd_en  (s0_valid_r),
      .i_rd_addr(s0_r.qidx),
      .o_rd_data(fptr_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_last_en_r <= 1'b0;
      fptr_last_en_r <= 1'b0;
    end else begin
      tail_last_en_r <= tail_wr_en_r;
      fptr_last_en_r <= fptr_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    tail_last_addr_r <= tail_wr_addr_r;
    tail_last_data_r <= tail_wr_data_r;
    fptr_last_addr_r <= s3_r.qidx;
    fptr_last_data_r <= fptr_wr_data;
  end

  // stage 1: the ram read missed the write made in the stage 0 cycle, and
  // the op two ahead has not written its fetch pointer yet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      s1_r <= s0_r;
    end
  end

  always_comb begin
    s1_tail = tail_rd_data;
    if (tail_last_en_r && tail_last_addr_r == s1_r.qidx) begin
      s1_tail = tail_last_data_r;
    end
    if (tail_wr_en_r && tail_wr_addr_r == s1_r.qidx) begin
      s1_tail = tail_wr_data_r;
    end
  end

  always_comb begin
    s1_fptr = fptr_rd_data;
    if (fptr_last_en_r && fptr_last_addr_r == s1_r.qidx) begin
      s1_fptr = fptr_last_data_r;
    end
    if (fptr_wr_en && s3_r.qidx == s1_r.qidx) begin
      s1_fptr = fptr_wr_data;
    end
  end

  // stage 2: context arrives, count and low address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_r <= s1_r;
      s2_tail_r <= s1_tail;
      s2_fptr_r <= s1_fptr;
    end
  end

  assign ctx = i_sq_ctx_rd_data;
  assign s2_fidx = s2_r.func[FIDX_W-1:0];
  assign size = (QPTR_W + 1)'(ctx.size_m1) + 1'b1;
  assign to_wrap = size - (QPTR_W + 1)'(s2_fptr_r);
  assign to_tail = (s2_tail_r >= s2_fptr_r) ? (QPTR_W + 1)'(s2_tail_r - s2_fptr_r) : to_wrap;
  assign to_align = fcnt_t'(MAX_FETCH_SQES) - fcnt_t'(s2_fptr_r[2:0]);
  assign fetch_ok = valid_r[s2_r.qidx] && !fatal_r[s2_fidx] && !i_func_rst[s2_fidx];

  // the smallest of the grant, the entries before the tail, before the wrap
  // and before the next 8-entry boundary, so a read never crosses 512 B
  always_comb begin
    count = s2_r.count;
    if (to_align < count) begin
      count = to_align;
    end
    if (to_wrap < (QPTR_W + 1)'(count)) begin
      count = fcnt_t'(to_wrap);
    end
    if (to_tail < (QPTR_W + 1)'(count)) begin
      count = fcnt_t'(to_tail);
    end
    if (!fetch_ok) begin
      count = '0;
    end
  end

  assign addr_low = {1'b0, ctx.base[31:0]} + 33'({s2_fptr_r, 6'b0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (s2_valid_r && s2_r.op == FOP_RESET) begin
      valid_r[s2_r.qidx] <= s2_r.create;
    end
  end

  // stage 3: fetch pointer update, read, grant done and entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_r <= s2_r;
      s3_tail_r <= s2_tail_r;
      s3_fptr_r <= s2_fptr_r;
      s3_size_m1_r <= ctx.size_m1;
      s3_count_r <= count;
      s3_addr_low_r <= addr_low;
      s3_base_high_r <= ctx.base[63:32];
      s3_cqidx_r <= ctx.cqidx;
      s3_sqid_r <= ctx.qid;
      s3_func_r <= ctx.func;
      s3_found_r <= s2_r.found && valid_r[s2_r.qidx];
    end
  end

  assign s3_end = (QPTR_W + 1)'(s3_fptr_r) + (QPTR_W + 1)'(s3_count_r);
  assign s3_fptr_new = (s3_end == (QPTR_W + 1)'(s3_size_m1_r) + 1'b1) ? '0 : s3_end[QPTR_W-1:0];

  assign fptr_wr_en = s3_valid_r && (s3_r.op == FOP_RESET || (s3_r.op == FOP_GRANT && s3_count_r != '0));
  assign fptr_wr_data = (s3_r.op == FOP_RESET) ? '0 : s3_fptr_new;

  assign rd_push = s3_valid_r && s3_r.op == FOP_GRANT && s3_count_r != '0;
  assign rd_req = '{
          addr: {s3_base_high_r + 32'(s3_addr_low_r[32]), s3_addr_low_r[31:0]},
          length: blen_t'({s3_count_r, 6'b0}),
          func: s3_r.func
      };

  assign done_push = s3_valid_r && s3_r.op == FOP_GRANT;
  assign done_msg = '{
          qidx: s3_r.qidx,
          func: s3_r.func,
          more: s3_fptr_new != s3_tail_r,
          unused: s3_r.count - s3_count_r,
          admin_pool: s3_r.admin_pool
      };

  // the arbiter took a fetch slot for the grant, so one that reads nothing
  // hands it back here
  assign zero_push = s3_valid_r && s3_r.op == FOP_GRANT && s3_count_r == '0;

  assign entry_push = s3_valid_r && (rd_push || s3_r.op == FOP_DELETE || s3_r.op == FOP_ABORT);

  always_comb begin
    entry_in = '{
        kind: SQM_SQE,
        qidx: s3_r.qidx,
        cqidx: s3_cqidx_r,
        func: s3_r.func,
        sqid: s3_sqid_r,
        pos: s3_fptr_r,
        tail: s3_tail_r,
        size_m1: s3_size_m1_r,
        count: s3_count_r,
        admin_pool: s3_r.admin_pool,
        err: 1'b0,
        cid: '0
    };
    if (s3_r.op == FOP_DELETE) begin
      entry_in.kind = SQM_DELETE;
      entry_in.func = s3_func_r;
      entry_in.admin_pool = 1'b0;
    end else if (s3_r.op == FOP_ABORT) begin
      entry_in.kind = SQM_ABORT;
      entry_in.sqid = s3_r.sqid;
      entry_in.admin_pool = 1'b0;
      // an abort asked for during a reset of its function is refused here, one
      // asked for before it retires as not found at the parser
      entry_in.err = !s3_found_r || i_func_rst[FIDX_W'(s3_r.func)];
      entry_in.cid = s3_r.cid;
    end
  end

  ocn_fifo #(
      .WIDTH($bits(host_req_t)),
      .DEPTH(OUT_DEPTH)
  ) u_rd_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (rd_push),
      .o_in_ready (rd_in_ready),
      .i_in_data  (rd_req),
      .o_out_valid(o_fetch_rd_valid),
      .i_out_ready(i_fetch_rd_ready),
      .o_out_data (o_fetch_rd),
      .o_count    (rd_count)
  );

  ocn_fifo #(
      .WIDTH($bits(grant_done_t)),
      .DEPTH(OUT_DEPTH)
  ) u_done_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (done_push),
      .o_in_ready (done_in_ready),
      .i_in_data  (done_msg),
      .o_out_valid(o_grant_done_valid),
      .i_out_ready(i_grant_done_ready),
      .o_out_data (o_grant_done),
      .o_count    (done_count)
  );

  ocn_fifo #(
      .WIDTH($bits(func_t)),
      .DEPTH(OUT_DEPTH)
  ) u_zero_slot (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (zero_push),
      .o_in_ready (zero_in_ready),
      .i_in_data  (s3_r.func),
      .o_out_valid(zero_valid),
      .i_out_ready(zero_pop),
      .o_out_data (zero_func),
      .o_count    (zero_count)
  );

  ocn_fifo_ram #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (entry_push),
      .o_in_ready (entry_in_ready),
      .i_in_data  (entry_in),
      .o_out_valid(entry_valid),
      .i_out_ready(entry_ready),
      .o_out_data (entry_bits),
      .o_count    (entry_count)
  );

  // Every read sent keeps its entry until its end, so the queue never fills.
  // The RAM queue registers its head, which keeps the drop flag off a deep
  // read mux on its way to the read data ready.
  ocn_fifo_ram #(
      .WIDTH(1),
      .DEPTH(ENTRY_DEPTH)
  ) u_sent (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_fetch_sent_valid),
      .o_in_ready (sent_in_ready),
      .i_in_data  (i_fetch_sent_drop),
      .o_out_valid(sent_valid),
      .i_out_ready(sent_pop),
      .o_out_data (sent_drop),
      .o_count    ()
  );

  ocn_sqe_fetch_emit u_emit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_entry_valid      (entry_valid),
      .o_entry_ready      (entry_ready),
      .i_entry            (fetch_entry_t'(entry_bits)),
      .i_sent_valid       (sent_valid),
      .o_sent_ready       (sent_pop),
      .i_sent_drop        (sent_drop),
      .i_fetch_rdata_valid(i_fetch_rdata_valid),
      .o_fetch_rdata_ready(o_fetch_rdata_ready),
      .i_fetch_rdata      (i_fetch_rdata),
      .o_sqe_valid        (o_sqe_valid),
      .i_sqe_ready        (i_sqe_ready),
      .o_sqe              (o_sqe),
      .o_sq_head_valid    (o_sq_head_valid),
      .i_sq_head_ready    (i_sq_head_ready),
      .o_sq_head          (o_sq_head),
      .o_read_done_valid  (read_done_valid),
      .o_read_done_func   (read_done_func),
      .o_read_done_sqid   (read_done_sqid),
      .o_read_err         (read_err)
  );

  // fetch slot returns: read ends first, then grants that read nothing
  assign zero_pop = zero_valid && !read_done_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_valid_r <= 1'b0;
      fatal_valid_r <= 1'b0;
    end else begin
      slot_free_valid_r <= read_done_valid || zero_valid;
      fatal_valid_r <= read_done_valid && read_err;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_free_r  <= read_done_valid ? read_done_func : zero_func;
    fatal_func_r <= read_done_func;
    fatal_qid_r  <= read_done_sqid;
  end

  // no further fetch for a function after a read error, until its reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fatal_r <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        if (i_func_rst[f]) begin
          fatal_r[f] <= 1'b0;
        end else if (read_done_valid && read_err && read_done_func == func_t'(f)) begin
          fatal_r[f] <= 1'b1;
        end
      end
    end
  end

  assign o_fetch_slot_free_valid = slot_free_valid_r;
  assign o_fetch_slot_free = slot_free_r;
  assign o_fetch_fatal_valid = fatal_valid_r;
  assign o_fetch_fatal = fatal_func_r;
  assign o_fetch_fatal_qid = fatal_qid_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch_sent_valid |-> sent_in_ready)
  else $error("ocn_sqe_fetch: sent read queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_push |-> rd_in_ready)
  else $error("ocn_sqe_fetch: read queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_push |-> done_in_ready)
  else $error("ocn_sqe_fetch: grant done queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero_push |-> zero_in_ready)
  else $error("ocn_sqe_fetch: slot return queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_push |-> entry_in_ready)
  else $error("ocn_sqe_fetch: read order queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_push |-> 32'(rd_req.addr[8:0]) + 32'(rd_req.length) <= MAX_BURST_BYTES)
  else $error("ocn_sqe_fetch: read crosses 512 bytes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> s3_count_r <= s3_r.count)
  else $error("ocn_sqe_fetch: read of more SQEs than granted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_go |-> issue.qidx < QIDX_W'(SLOTS))
  else $error("ocn_sqe_fetch: queue slot out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_rd_valid && !i_fetch_rd_ready |=> o_fetch_rd_valid && $stable(
      o_fetch_rd
  ))
  else $error("ocn_sqe_fetch: read request changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_done_valid && !i_grant_done_ready |=> o_grant_done_valid && $stable(
      o_grant_done
  ))
  else $error("ocn_sqe_fetch: grant done changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sqe_valid && !i_sqe_ready |=> o_sqe_valid && $stable(
      o_sqe
  ))
  else $error("ocn_sqe_fetch: sqe changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sq_head_valid && !i_sq_head_ready |=> o_sq_head_valid && $stable(
      o_sq_head
  ))
  else $error("ocn_sqe_fetch: head changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sq_notify_valid && !i_sq_notify_ready |=> o_sq_notify_valid && $stable(
      o_sq_notify
  ))
  else $error("ocn_sqe_fetch: notify changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_push |-> s3_addr_low_r[5:0] == '0)
  else $error("ocn_sqe_fetch: SQ base not aligned");
`endif

endmodule
