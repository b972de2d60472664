module ocn_qctx
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // firmware control requests
    input  logic     i_ctl_valid,
    output logic     o_ctl_ready,
    input  ctl_req_t i_ctl,
    output logic     o_ctl_rsp_valid,
    input  logic     i_ctl_rsp_ready,
    output ctl_rsp_t o_ctl_rsp,

    // admin queue create from the register unit
    input  logic     i_adm_create_valid,
    output logic     o_adm_create_ready,
    input  ctl_req_t i_adm_create,
    output logic     o_adm_create_rsp_valid,
    output ctl_rsp_t o_adm_create_rsp,

    // context lookups
    input  logic    i_db_ctx_rd_valid,
    input  qidx_t   i_db_ctx_rd_qidx,
    output db_ctx_t o_db_ctx_rd_data,
    input  logic    i_sq_ctx_rd_valid,
    input  qidx_t   i_sq_ctx_rd_qidx,
    output sq_ctx_t o_sq_ctx_rd_data,
    input  logic    i_cq_ctx_rd_valid,
    input  qidx_t   i_cq_ctx_rd_qidx,
    output cq_ctx_t o_cq_ctx_rd_data,

    // queue broadcast
    output logic    o_qbcast_valid,
    input  logic    i_qbcast_ready,
    output qbcast_t o_qbcast,

    // sq delete handshakes
    input  logic                   i_sq_idle_valid,
    input  qidx_t                  i_sq_idle,
    input  logic  [DB_COUNT_W-1:0] i_sq_db_inflight,
    input  logic                   i_sq_db_taken,
    output logic                   o_del_mark_valid,
    input  logic                   i_del_mark_ready,
    output qidx_t                  o_del_mark,
    input  logic                   i_del_passed_valid,
    input  qidx_t                  i_del_passed,
    output logic                   o_sq_outst_rd_valid,
    output qidx_t                  o_sq_outst_rd_qidx,
    input  logic                   i_sq_outst_rd_data,

    // function reset
    input logic [FUNCS-1:0] i_func_rst,
    input logic i_q_inval_valid,
    output logic o_q_inval_ready,
    input func_t i_q_inval,
    output logic o_q_inval_done_valid,
    output func_t o_q_inval_done,

    // levels
    output func_res_t [    FUNCS-1:0] o_func_res,
    output logic      [NUM_QSLOT-1:0] o_sq_deleting
);

  localparam int QSLOTS = NUM_IOQ + FUNCS;
  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int BOUND_W = QIDX_W;
  localparam int DCOUNT_W = QIDX_W;

  typedef struct packed {
    qptr_t             size_m1;
    qidx_t             cqidx;
    qclass_e           qclass;
    func_t             func;
    logic [QIDX_W-1:0] qid;
  } sq_meta_t;

  typedef struct packed {
    qptr_t              size_m1;
    logic [BOUND_W-1:0] bound;
  } cq_meta_t;

  // a delete that finished while its function was in reset
  typedef struct packed {
    func_t       func;
    logic [15:0] index;
  } held_rsp_t;

  typedef enum logic [1:0] {
    JOB_CTL = 2'd0,
    JOB_ADM = 2'd1,
    JOB_FIN = 2'd2
  } job_e;

  typedef enum logic [3:0] {
    E_IDLE = 4'd0,
    E_RES = 4'd1,
    E_ADDR = 4'd2,
    E_READ = 4'd3,
    E_EVAL = 4'd4,
    E_BCAST = 4'd5,
    E_BCAST2 = 4'd6,
    E_RESP = 4'd7,
    E_WALK_RES = 4'd8,
    E_WALK_INIT = 4'd9,
    E_WALK = 4'd10,
    E_WALK_DONE = 4'd11,
    E_READ2 = 4'd12
  } eng_state_e;

  // reset defaults of the resource table: function 0 owns every queue and vector
  function automatic func_res_t res_default(int func);
    func_res_t res;
    res.qbase  = '0;
    res.vbase  = '0;
    res.qcount = (func == 0) ? IOQ_COUNT_W'(NUM_IOQ) : '0;
    res.vcount = (func == 0) ? VEC_COUNT_W'(NUM_VEC) : '0;
    return res;
  endfunction

  // valid state and resource table
  logic       [  QSLOTS-1:0] sq_valid_r;
  logic       [  QSLOTS-1:0] cq_valid_r;
  logic       [  QSLOTS-1:0] sq_deleting_r;
  func_res_t  [   FUNCS-1:0] func_res_r;
  logic       [   FUNCS-1:0] inval_pend_r;
  logic       [DCOUNT_W-1:0] del_count_r        [FUNCS];
  logic       [   FUNCS-1:0] del_none;

  logic                      sq_set;
  logic                      sq_clr;
  qidx_t                     sq_set_qidx;
  qidx_t                     sq_clr_qidx;
  logic                      cq_set;
  logic                      cq_clr;
  qidx_t                     cq_set_qidx;
  qidx_t                     cq_clr_qidx;
  logic                      del_set;

  // control engine
  eng_state_e                state_r;
  job_e                      job_r;
  ctl_req_t                  req_r;
  func_res_t                 res_r;
  qidx_t                     qidx_r;
  qidx_t                     cqidx_r;
  logic                      qid_ok_r;
  logic                      cqid_ok_r;
  logic                      size_ok_r;
  logic                      vec_ok_r;
  logic                      func_ok_r;
  logic                      res_ok_r;
  logic                      base_ok_r;
  logic                      func_rst_q;
  vec_t                      vector_r;
  logic                      sq_valid_q;
  logic                      sq_deleting_q;
  logic                      cq_valid_q;
  logic                      cq_bind_valid_q;
  ctl_rc_e                   rc_r;

  logic                      take_fin;
  logic                      take_held;
  logic                      take_walk;
  logic                      take_adm;
  logic                      take_ctl;
  logic       [    QIDX_W:0] qid_sum;
  logic       [    QIDX_W:0] cqid_sum;
  logic       [        15:0] cqid;
  logic                      qid_in;
  logic                      cqid_in;
  logic                      eval_ok;
  ctl_rc_e                   eval_rc;
  logic                      bcast_free;
  logic                      bcast_load;
  qbcast_t                   bcast_next;
  logic                      bcast_valid_r;
  qbcast_t                   bcast_r;
  logic                      rsp_valid_r;
  ctl_rsp_t                  rsp_r;
  logic                      adm_rsp_valid_r;
  ctl_rsp_t                  adm_rsp_r;
  logic                      inval_done_valid_r;
  func_t                     inval_done_r;

  // context RAM ports
  logic                      ctx_sq_wr;
  logic                      ctx_cq_wr;
  qidx_t                     ctx_sq_wr_qidx;
  qidx_t                     ctx_cq_wr_qidx;
  sq_ctx_t                   ctx_sq_wr_data;
  cq_ctx_t                   ctx_cq_wr_data;
  logic                      sq_meta_wr;
  qidx_t                     sq_meta_wr_qidx;
  sq_meta_t                  sq_meta_wr_data;
  logic                      cq_meta_wr;
  qidx_t                     cq_meta_wr_qidx;
  cq_meta_t                  cq_meta_wr_data;
  logic                      sq_meta_rd;
  logic                      cq_meta_rd;
  qidx_t                     sq_meta_rd_qidx;
  qidx_t                     cq_meta_rd_qidx;
  sq_meta_t                  sq_meta_rd_data;
  cq_meta_t                  cq_meta_rd_data;

  // sq delete queues
  logic                      fin_valid;
  qidx_t                     fin_qidx;
  logic                      held_push;
  logic                      held_in_ready;
  logic                      held_valid;
  held_rsp_t                 held_in;
  held_rsp_t                 held;
  logic                      held_ready;
  logic                      running_r;
  logic       [   FUNCS-1:0] func_rst_r;
  logic                      job_free;
  logic                      adm_seen_r;

  // function reset walk
  logic       [   FUNCS-1:0] walk_req;
  logic                      walk_pick_valid;
  // only the index of the walk pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   FUNCS-1:0] walk_pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [  FIDX_W-1:0] walk_pick_index;
  qidx_t                     walk_ptr_r;
  logic       [  QIDX_W-1:0] walk_left_r;
  logic                      walk_admin_r;
  logic                      walk_item;
  qidx_t                     walk_qidx;
  logic                      walk_move;
  logic                      walk_b_valid_r;
  qidx_t                     walk_b_qidx_r;
  logic                      walk_b_sq_r;
  logic                      walk_b_cq_r;
  logic                      walk_b_free;
  logic       [    QIDX_W:0] walk_room;

  // Job selection: finished deletes, held delete responses, reset walks,
  // admin creates, then firmware. The readies come from flops only. A held
  // response sees the function resets a cycle late, as if it had been taken
  // a cycle before the reset. An admin create is taken a cycle after its
  // valid is seen, and firmware requests wait from then on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      func_rst_r <= '0;
      adm_seen_r <= 1'b0;
    end else begin
      func_rst_r <= i_func_rst;
      adm_seen_r <= i_adm_create_valid && !take_adm;
    end
  end

  assign held_ready = held_valid && !func_rst_r[FIDX_W'(held.func)];
  assign job_free = state_r == E_IDLE && !fin_valid && !held_ready && !walk_pick_valid;
  assign take_fin = state_r == E_IDLE && fin_valid;
  assign take_held = state_r == E_IDLE && !fin_valid && held_ready;
  assign take_walk = state_r == E_IDLE && !fin_valid && !held_ready && walk_pick_valid;
  assign take_adm = running_r && job_free && adm_seen_r && i_adm_create_valid;
  assign take_ctl = running_r && job_free && !adm_seen_r && i_ctl_valid;

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  assign o_ctl_ready = running_r && job_free && !adm_seen_r;
  assign o_adm_create_ready = running_r && job_free && adm_seen_r;
  assign o_q_inval_ready = running_r;

  // queue number decode
  assign cqid = req_r.arg1[31:16];
  assign qid_in = req_r.index != '0 && req_r.index <= 16'(res_r.qcount);
  assign cqid_in = cqid != '0 && cqid <= 16'(res_r.qcount);
  assign qid_sum = (QIDX_W + 1)'(res_r.qbase) + (QIDX_W + 1)'(req_r.index[QIDX_W-1:0]) - 1'b1;
  assign cqid_sum = (QIDX_W + 1)'(res_r.qbase) + (QIDX_W + 1)'(cqid[QIDX_W-1:0]) - 1'b1;

  // verdict of the checked request
  always_comb begin
    eval_ok = 1'b0;
    eval_rc = CR_INVALID;
    if (job_r == JOB_FIN) begin
      eval_ok = 1'b1;
      eval_rc = CR_OK;
    end else if (!func_ok_r) begin
      eval_ok = 1'b0;
    end else if (job_r == JOB_ADM) begin
      eval_ok = size_ok_r;
      eval_rc = size_ok_r ? CR_OK : CR_INVALID;
    end else begin
      // queues of a function in reset are neither created nor deleted
      unique case (req_r.op)
        CTL_SQ_CREATE:
        eval_ok = !func_rst_q && qid_ok_r && !sq_valid_q && cqid_ok_r && cq_bind_valid_q
            && size_ok_r && base_ok_r;
        CTL_CQ_CREATE:
        eval_ok = !func_rst_q && qid_ok_r && !cq_valid_q && vec_ok_r && size_ok_r && base_ok_r;
        CTL_SQ_DELETE: eval_ok = !func_rst_q && qid_ok_r && sq_valid_q && !sq_deleting_q;
        CTL_CQ_DELETE:
        eval_ok = !func_rst_q && qid_ok_r && cq_valid_q && cq_meta_rd_data.bound == '0;
        CTL_FUNC_RES: eval_ok = res_ok_r;
        default: eval_ok = 1'b0;
      endcase
      eval_rc = eval_ok ? CR_OK : CR_INVALID;
    end
  end

  // context and metadata writes
  always_comb begin
    ctx_sq_wr = 1'b0;
    ctx_cq_wr = 1'b0;
    ctx_sq_wr_qidx = qidx_r;
    ctx_cq_wr_qidx = qidx_r;
    ctx_sq_wr_data = '0;
    ctx_cq_wr_data = '0;
    sq_meta_wr = 1'b0;
    sq_meta_wr_qidx = qidx_r;
    sq_meta_wr_data = '0;
    cq_meta_wr = 1'b0;
    cq_meta_wr_qidx = qidx_r;
    cq_meta_wr_data = cq_meta_rd_data;

    if (state_r == E_EVAL && eval_ok) begin
      if (job_r == JOB_ADM) begin
        ctx_sq_wr = 1'b1;
        ctx_cq_wr = 1'b1;
        ctx_sq_wr_data.base = {req_r.arg0[63:12], 12'h000};
        ctx_sq_wr_data.size_m1 = req_r.arg0[QPTR_W-1:0];
        ctx_sq_wr_data.cqidx = qidx_r;
        ctx_sq_wr_data.qid = '0;
        ctx_sq_wr_data.func = req_r.func;
        ctx_sq_wr_data.qclass = CLASS_URGENT;
        ctx_cq_wr_data.base = {req_r.arg1[63:12], 12'h000};
        ctx_cq_wr_data.size_m1 = req_r.arg1[QPTR_W-1:0];
        ctx_cq_wr_data.vector = res_r.vbase;
        ctx_cq_wr_data.ien = 1'b1;
        ctx_cq_wr_data.qid = '0;
        ctx_cq_wr_data.func = req_r.func;
        sq_meta_wr = 1'b1;
        sq_meta_wr_data.size_m1 = req_r.arg0[QPTR_W-1:0];
        sq_meta_wr_data.cqidx = qidx_r;
        sq_meta_wr_data.qclass = CLASS_URGENT;
        sq_meta_wr_data.func = req_r.func;
        sq_meta_wr_data.qid = '0;
        cq_meta_wr = 1'b1;
        cq_meta_wr_data.size_m1 = req_r.arg1[QPTR_W-1:0];
        cq_meta_wr_data.bound = BOUND_W'(1);
      end else if (job_r == JOB_FIN) begin
        cq_meta_wr = 1'b1;
        cq_meta_wr_qidx = cqidx_r;
        cq_meta_wr_data.bound = cq_meta_rd_data.bound - 1'b1;
      end else if (req_r.op == CTL_SQ_CREATE) begin
        ctx_sq_wr = 1'b1;
        ctx_sq_wr_data.base = req_r.arg0;
        ctx_sq_wr_data.size_m1 = req_r.arg1[QPTR_W-1:0];
        ctx_sq_wr_data.cqidx = cqidx_r;
        ctx_sq_wr_data.qid = req_r.index;
        ctx_sq_wr_data.func = req_r.func;
        ctx_sq_wr_data.qclass = qclass_e'(req_r.arg1[33:32]);
        sq_meta_wr = 1'b1;
        sq_meta_wr_data.size_m1 = req_r.arg1[QPTR_W-1:0];
        sq_meta_wr_data.cqidx = cqidx_r;
        sq_meta_wr_data.qclass = qclass_e'(req_r.arg1[33:32]);
        sq_meta_wr_data.func = req_r.func;
        sq_meta_wr_data.qid = req_r.index[QIDX_W-1:0];
        cq_meta_wr = 1'b1;
        cq_meta_wr_qidx = cqidx_r;
        cq_meta_wr_data.bound = cq_meta_rd_data.bound + 1'b1;
      end else if (req_r.op == CTL_CQ_CREATE) begin
        ctx_cq_wr = 1'b1;
        ctx_cq_wr_data.base = req_r.arg0;
        ctx_cq_wr_data.size_m1 = req_r.arg1[QPTR_W-1:0];
        ctx_cq_wr_data.vector = vector_r;
        ctx_cq_wr_data.ien = req_r.arg1[32];
        ctx_cq_wr_data.qid = req_r.index;
        ctx_cq_wr_data.func = req_r.func;
        cq_meta_wr = 1'b1;
        cq_meta_wr_data.size_m1 = req_r.arg1[QPTR_W-1:0];
        cq_meta_wr_data.bound = '0;
      end
    end
  end

  // broadcast of the evaluated request or of the reset walk
  always_comb begin
    bcast_load = 1'b0;
    bcast_next = '0;
    bcast_next.qidx = qidx_r;
    bcast_next.func = req_r.func;
    bcast_next.cqidx = sq_meta_rd_data.cqidx;
    bcast_next.qclass = sq_meta_rd_data.qclass;
    bcast_next.size_m1 = sq_meta_rd_data.size_m1;

    if (state_r == E_EVAL && eval_ok) begin
      if (job_r == JOB_ADM) begin
        bcast_load = 1'b1;
        bcast_next.kind = QB_CQ_CREATE;
        bcast_next.cqidx = qidx_r;
        bcast_next.qclass = CLASS_URGENT;
        bcast_next.size_m1 = req_r.arg1[QPTR_W-1:0];
      end else if (job_r == JOB_FIN) begin
        bcast_load = 1'b1;
        bcast_next.kind = QB_SQ_INVALIDATE;
      end else begin
        unique case (req_r.op)
          CTL_SQ_CREATE: begin
            bcast_load = 1'b1;
            bcast_next.kind = QB_SQ_CREATE;
            bcast_next.cqidx = cqidx_r;
            bcast_next.qclass = qclass_e'(req_r.arg1[33:32]);
            bcast_next.size_m1 = req_r.arg1[QPTR_W-1:0];
          end
          CTL_CQ_CREATE: begin
            bcast_load = 1'b1;
            bcast_next.kind = QB_CQ_CREATE;
            bcast_next.cqidx = qidx_r;
            bcast_next.qclass = CLASS_URGENT;
            bcast_next.size_m1 = req_r.arg1[QPTR_W-1:0];
          end
          CTL_SQ_DELETE: begin
            bcast_load = 1'b1;
            bcast_next.kind = QB_SQ_DELETE_START;
          end
          CTL_CQ_DELETE: begin
            bcast_load = 1'b1;
            bcast_next.kind = QB_CQ_INVALIDATE;
            bcast_next.cqidx = qidx_r;
            bcast_next.qclass = CLASS_URGENT;
            bcast_next.size_m1 = cq_meta_rd_data.size_m1;
          end
          default: bcast_load = 1'b0;
        endcase
      end
    end else if (state_r == E_BCAST && job_r == JOB_ADM && i_qbcast_ready) begin
      bcast_load = 1'b1;
      bcast_next.kind = QB_SQ_CREATE;
      bcast_next.cqidx = qidx_r;
      bcast_next.qclass = CLASS_URGENT;
      bcast_next.size_m1 = req_r.arg0[QPTR_W-1:0];
    end else if (state_r == E_WALK && walk_b_valid_r && bcast_free) begin
      bcast_next.qidx = walk_b_qidx_r;
      if (walk_b_sq_r) begin
        bcast_load = 1'b1;
        bcast_next.kind = QB_SQ_INVALIDATE;
      end else if (walk_b_cq_r) begin
        bcast_load = 1'b1;
        bcast_next.kind = QB_CQ_INVALIDATE;
        bcast_next.cqidx = walk_b_qidx_r;
        bcast_next.qclass = CLASS_URGENT;
        bcast_next.size_m1 = cq_meta_rd_data.size_m1;
      end
    end
  end

  assign bcast_free = !bcast_valid_r || i_qbcast_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_valid_r <= 1'b0;
    end else if (bcast_load) begin
      bcast_valid_r <= 1'b1;
    end else if (i_qbcast_ready) begin
      bcast_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bcast_load) begin
      bcast_r <= bcast_next;
    end
  end

  assign o_qbcast_valid = bcast_valid_r;
  assign o_qbcast = bcast_r;

  // valid bit updates
  always_comb begin
    sq_set = 1'b0;
    sq_clr = 1'b0;
    cq_set = 1'b0;
    cq_clr = 1'b0;
    sq_set_qidx = qidx_r;
    sq_clr_qidx = qidx_r;
    cq_set_qidx = qidx_r;
    cq_clr_qidx = qidx_r;
    del_set = 1'b0;

    // valid bits change once the owners have taken the broadcast
    if (state_r == E_BCAST && i_qbcast_ready) begin
      if (job_r == JOB_FIN) begin
        sq_clr = 1'b1;
      end else if (job_r == JOB_ADM) begin
        cq_set = 1'b1;
      end else if (req_r.op == CTL_SQ_CREATE) begin
        sq_set = 1'b1;
      end else if (req_r.op == CTL_CQ_CREATE) begin
        cq_set = 1'b1;
      end
    end
    if (state_r == E_BCAST2 && i_qbcast_ready) begin
      sq_set = 1'b1;
    end

    if (state_r == E_EVAL && eval_ok) begin
      if (job_r == JOB_CTL && req_r.op == CTL_CQ_DELETE) begin
        cq_clr = 1'b1;
      end else if (job_r == JOB_CTL && req_r.op == CTL_SQ_DELETE) begin
        del_set = 1'b1;
      end
    end

    if (state_r == E_WALK && walk_b_valid_r && bcast_free) begin
      if (walk_b_sq_r) begin
        sq_clr = 1'b1;
        sq_clr_qidx = walk_b_qidx_r;
      end else if (walk_b_cq_r) begin
        cq_clr = 1'b1;
        cq_clr_qidx = walk_b_qidx_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r    <= '0;
      cq_valid_r    <= '0;
      sq_deleting_r <= '0;
    end else begin
      if (sq_set) begin
        sq_valid_r[sq_set_qidx] <= 1'b1;
      end
      if (sq_clr) begin
        sq_valid_r[sq_clr_qidx]    <= 1'b0;
        sq_deleting_r[sq_clr_qidx] <= 1'b0;
      end
      if (del_set) begin
        sq_deleting_r[qidx_r] <= 1'b1;
      end
      if (cq_set) begin
        cq_valid_r[cq_set_qidx] <= 1'b1;
      end
      if (cq_clr) begin
        cq_valid_r[cq_clr_qidx] <= 1'b0;
      end
    end
  end

  assign o_sq_deleting = NUM_QSLOT'(sq_deleting_r);

  // resource table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        func_res_r[f] <= res_default(f);
      end
    end else if (state_r == E_EVAL && eval_ok && job_r == JOB_CTL && req_r.op == CTL_FUNC_RES) begin
      func_res_r[req_r.func].qbase  <= req_r.arg0[0+:IOQ_W];
      func_res_r[req_r.func].qcount <= req_r.arg0[16+:IOQ_COUNT_W];
      func_res_r[req_r.func].vbase  <= req_r.arg0[32+:VEC_W];
      func_res_r[req_r.func].vcount <= req_r.arg0[48+:VEC_COUNT_W];
    end
  end

  assign o_func_res = func_res_r;

  // control engine sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= E_IDLE;
    end else begin
      unique case (state_r)
        E_IDLE: begin
          if (take_walk) begin
            state_r <= E_WALK_RES;
          end else if (take_fin) begin
            state_r <= E_READ;
          end else if (take_held) begin
            state_r <= E_RESP;
          end else if (take_adm || take_ctl) begin
            state_r <= E_RES;
          end
        end
        E_RES: state_r <= E_ADDR;
        E_ADDR: state_r <= E_READ;
        E_READ: state_r <= (job_r == JOB_FIN) ? E_READ2 : E_EVAL;
        E_READ2: state_r <= E_EVAL;
        E_EVAL: state_r <= bcast_load ? E_BCAST : E_RESP;
        E_BCAST: begin
          if (i_qbcast_ready) begin
            if (job_r == JOB_ADM) begin
              state_r <= E_BCAST2;
            end else if (job_r == JOB_CTL && req_r.op == CTL_SQ_DELETE) begin
              state_r <= E_IDLE;
            end else if (held_push) begin
              state_r <= E_IDLE;
            end else begin
              state_r <= E_RESP;
            end
          end
        end
        E_BCAST2: begin
          if (i_qbcast_ready) begin
            state_r <= E_RESP;
          end
        end
        E_RESP: begin
          if (job_r == JOB_ADM || !rsp_valid_r || i_ctl_rsp_ready) begin
            state_r <= E_IDLE;
          end
        end
        E_WALK_RES: state_r <= E_WALK_INIT;
        E_WALK_INIT: state_r <= E_WALK;
        E_WALK: begin
          if (!walk_item && !walk_b_valid_r) begin
            state_r <= E_WALK_DONE;
          end
        end
        E_WALK_DONE: begin
          if (!bcast_valid_r) begin
            state_r <= E_IDLE;
          end
        end
        default: state_r <= E_IDLE;
      endcase
    end
  end

  // request capture and checks
  always_ff @(posedge i_clk) begin
    if (take_fin) begin
      job_r    <= JOB_FIN;
      req_r    <= '0;
      req_r.op <= CTL_SQ_DELETE;
      qidx_r   <= fin_qidx;
    end else if (take_held) begin
      job_r       <= JOB_FIN;
      req_r       <= '0;
      req_r.op    <= CTL_SQ_DELETE;
      req_r.func  <= held.func;
      req_r.index <= held.index;
    end else if (take_walk) begin
      req_r      <= '0;
      req_r.func <= func_t'(walk_pick_index);
    end else if (take_adm) begin
      job_r <= JOB_ADM;
      req_r <= i_adm_create;
    end else if (take_ctl) begin
      job_r <= JOB_CTL;
      req_r <= i_ctl;
    end

    if (state_r == E_RES || state_r == E_WALK_RES) begin
      res_r <= func_res_r[req_r.func];
    end

    if (state_r == E_ADDR) begin
      qid_ok_r <= qid_in && qid_sum < (QIDX_W + 1)'(NUM_IOQ);
      cqid_ok_r <= cqid_in && cqid_sum < (QIDX_W + 1)'(NUM_IOQ);
      func_ok_r <= 32'(req_r.func) < FUNCS;
      res_ok_r  <= req_r.arg0[16+:RES_QCOUNT_W] <= RES_QCOUNT_W'(NUM_IOQ)
          && (RES_QCOUNT_W + 1)'(req_r.arg0[0+:RES_QBASE_W])
          + (RES_QCOUNT_W + 1)'(req_r.arg0[16+:RES_QCOUNT_W])
          <= (RES_QCOUNT_W + 1)'(NUM_IOQ)
          && req_r.arg0[48+:RES_VCOUNT_W] <= RES_VCOUNT_W'(NUM_VEC)
          && (RES_VCOUNT_W + 1)'(req_r.arg0[32+:RES_VBASE_W])
          + (RES_VCOUNT_W + 1)'(req_r.arg0[48+:RES_VCOUNT_W])
          <= (RES_VCOUNT_W + 1)'(NUM_VEC);
      base_ok_r <= req_r.arg0[11:0] == '0;
      vector_r <= res_r.vbase + req_r.arg1[16+:VEC_W];
      vec_ok_r <= (RES_VCOUNT_W + 1)'(req_r.arg1[16+:RES_VBASE_W]) < (RES_VCOUNT_W + 1)'(res_r.vcount);
      if (job_r == JOB_ADM) begin
        size_ok_r <= req_r.arg0[QPTR_W-1:0] != '0 && req_r.arg1[QPTR_W-1:0] != '0;
        qidx_r    <= admin_qidx(req_r.func);
        cqidx_r   <= admin_qidx(req_r.func);
      end else if (job_r == JOB_CTL) begin
        size_ok_r <= req_r.arg1[QPTR_W-1:0] != '0;
        qidx_r    <= (qid_in && qid_sum < (QIDX_W + 1)'(NUM_IOQ)) ? qidx_t'(qid_sum) : '0;
        cqidx_r   <= (cqid_in && cqid_sum < (QIDX_W + 1)'(NUM_IOQ)) ? qidx_t'(cqid_sum) : '0;
      end
    end

    if (state_r == E_READ) begin
      sq_valid_q      <= sq_valid_r[qidx_r];
      sq_deleting_q   <= sq_deleting_r[qidx_r];
      cq_valid_q      <= cq_valid_r[qidx_r];
      cq_bind_valid_q <= cq_valid_r[cqidx_r];
      func_rst_q      <= i_func_rst[FIDX_W'(req_r.func)];
    end

    if (state_r == E_READ2) begin
      req_r.func  <= sq_meta_rd_data.func;
      req_r.index <= 16'(sq_meta_rd_data.qid);
      cqidx_r     <= sq_meta_rd_data.cqidx;
    end

    if (state_r == E_EVAL) begin
      rc_r <= eval_rc;
    end else if (take_held) begin
      rc_r <= CR_OK;
    end
  end

  // metadata RAMs, read by the engine only
  always_comb begin
    sq_meta_rd = 1'b0;
    cq_meta_rd = 1'b0;
    sq_meta_rd_qidx = qidx_r;
    cq_meta_rd_qidx = (job_r == JOB_CTL && req_r.op == CTL_SQ_CREATE) ? cqidx_r : qidx_r;
    if (state_r == E_READ) begin
      sq_meta_rd = 1'b1;
      cq_meta_rd = 1'b1;
    end else if (state_r == E_READ2) begin
      cq_meta_rd = 1'b1;
      cq_meta_rd_qidx = sq_meta_rd_data.cqidx;
    end else if (walk_move) begin
      sq_meta_rd = 1'b1;
      cq_meta_rd = 1'b1;
      sq_meta_rd_qidx = walk_qidx;
      cq_meta_rd_qidx = walk_qidx;
    end
  end

  ocn_ram_1r1w #(
      .WIDTH($bits(sq_meta_t)),
      .DEPTH(QSLOTS)
  ) u_sq_meta (
      .i_clk    (i_clk),
      .i_wr_en  (sq_meta_wr),
      .i_wr_addr(sq_meta_wr_qidx),
      .i_wr_data(sq_meta_wr_data),
      .i_rd_en  (sq_meta_rd),
      .i_rd_addr(sq_meta_rd_qidx),
      .o_rd_data(sq_meta_rd_data)
  );

  ocn_ram_1r1w #(
      .WIDTH($bits(cq_meta_t)),
      .DEPTH(QSLOTS)
  ) u_cq_meta (
      .i_clk    (i_clk),
      .i_wr_en  (cq_meta_wr),
      .i_wr_addr(cq_meta_wr_qidx),
      .i_wr_data(cq_meta_wr_data),
      .i_rd_en  (cq_meta_rd),
      .i_rd_addr(cq_meta_rd_qidx),
      .o_rd_data(cq_meta_rd_data)
  );

  // responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r     <= 1'b0;
      adm_rsp_valid_r <= 1'b0;
    end else begin
      if (state_r == E_RESP && job_r != JOB_ADM && (!rsp_valid_r || i_ctl_rsp_ready)) begin
        rsp_valid_r <= 1'b1;
      end else if (i_ctl_rsp_ready) begin
        rsp_valid_r <= 1'b0;
      end
      adm_rsp_valid_r <= state_r == E_RESP && job_r == JOB_ADM;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == E_RESP && job_r != JOB_ADM && (!rsp_valid_r || i_ctl_rsp_ready)) begin
      rsp_r.op    <= req_r.op;
      rsp_r.func  <= req_r.func;
      rsp_r.index <= req_r.index;
      rsp_r.rc    <= rc_r;
      rsp_r.data  <= '0;
    end
    if (state_r == E_RESP && job_r == JOB_ADM) begin
      adm_rsp_r.op    <= req_r.op;
      adm_rsp_r.func  <= req_r.func;
      adm_rsp_r.index <= req_r.index;
      adm_rsp_r.rc    <= rc_r;
      adm_rsp_r.data  <= '0;
    end
  end

  assign o_ctl_rsp_valid = rsp_valid_r;
  assign o_ctl_rsp = rsp_r;
  assign o_adm_create_rsp_valid = adm_rsp_valid_r;
  assign o_adm_create_rsp = adm_rsp_r;

  // sq delete queues
  ocn_qctx_del #(
      .QSLOTS(QSLOTS)
  ) u_del (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_sq_deleting      (sq_deleting_r),
      .i_sq_idle_valid    (i_sq_idle_valid),
      .i_sq_idle          (i_sq_idle),
      .i_sq_db_inflight   (i_sq_db_inflight),
      .i_sq_db_taken      (i_sq_db_taken),
      .o_del_mark_valid   (o_del_mark_valid),
      .i_del_mark_ready   (i_del_mark_ready),
      .o_del_mark         (o_del_mark),
      .i_del_passed_valid (i_del_passed_valid),
      .i_del_passed       (i_del_passed),
      .o_sq_outst_rd_valid(o_sq_outst_rd_valid),
      .o_sq_outst_rd_qidx (o_sq_outst_rd_qidx),
      .i_sq_outst_rd_data (i_sq_outst_rd_data),
      .o_fin_valid        (fin_valid),
      .o_fin_qidx         (fin_qidx),
      .i_fin_ack          (take_fin)
  );

  // A delete that finishes while its function is in reset is answered only
  // once the reset is over. The walk waits for the function's deletes, so the
  // answer would otherwise go out inside the drain.
  assign held_push = state_r == E_BCAST && i_qbcast_ready && job_r == JOB_FIN
      && i_func_rst[FIDX_W'(req_r.func)];
  assign held_in.func = req_r.func;
  assign held_in.index = req_r.index;

  ocn_fifo_ram #(
      .WIDTH($bits(held_rsp_t)),
      .DEPTH(NUM_IOQ)
  ) u_held_rsp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (held_push),
      .o_in_ready (held_in_ready),
      .i_in_data  (held_in),
      .o_out_valid(held_valid),
      .i_out_ready(take_held),
      .o_out_data (held),
      .o_count    ()
  );

  // deletes in progress per function
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        del_count_r[f] <= '0;
      end
    end else if (state_r == E_EVAL && eval_ok) begin
      if (job_r == JOB_FIN) begin
        del_count_r[FIDX_W'(req_r.func)] <= del_count_r[FIDX_W'(req_r.func)] - 1'b1;
      end else if (job_r == JOB_CTL && req_r.op == CTL_SQ_DELETE) begin
        del_count_r[FIDX_W'(req_r.func)] <= del_count_r[FIDX_W'(req_r.func)] + 1'b1;
      end
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_del_none
    assign del_none[f] = del_count_r[f] == '0;
  end

  // function reset walk, once the function's deletes have finished
  assign walk_req = inval_pend_r & del_none;

  ocn_rr_pick #(
      .N(FUNCS)
  ) u_walk_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (walk_req),
      .i_advance(take_walk),
      .o_valid  (walk_pick_valid),
      .o_grant  (walk_pick_grant),
      .o_index  (walk_pick_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inval_pend_r <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        if (i_q_inval_valid && o_q_inval_ready && i_q_inval == func_t'(f)) begin
          inval_pend_r[f] <= 1'b1;
        end else if (state_r == E_WALK_DONE && !bcast_valid_r && req_r.func == func_t'(f)) begin
          inval_pend_r[f] <= 1'b0;
        end
      end
    end
  end

  // the I/O range is clipped at the end of the pool, then the admin slot follows
  assign walk_room = (QIDX_W + 1)'(NUM_IOQ) - (QIDX_W + 1)'(res_r.qbase);
  assign walk_item = walk_left_r != '0 || walk_admin_r;
  assign walk_qidx = (walk_left_r != '0) ? walk_ptr_r : admin_qidx(req_r.func);
  assign walk_b_free = !walk_b_valid_r
      || (!walk_b_sq_r && !walk_b_cq_r)
      || (bcast_free && (walk_b_sq_r ^ walk_b_cq_r));
  assign walk_move = state_r == E_WALK && walk_item && walk_b_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_b_valid_r <= 1'b0;
    end else if (state_r == E_WALK) begin
      if (walk_move) begin
        walk_b_valid_r <= 1'b1;
      end else if (walk_b_free) begin
        walk_b_valid_r <= 1'b0;
      end
    end else begin
      walk_b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == E_WALK_INIT) begin
      walk_ptr_r <= qidx_t'(res_r.qbase);
      walk_left_r  <= ((QIDX_W + 1)'(res_r.qcount) > walk_room) ? QIDX_W'(walk_room) : QIDX_W'(res_r.qcount);
      walk_admin_r <= 1'b1;
    end else if (walk_move) begin
      if (walk_left_r != '0) begin
        walk_ptr_r  <= walk_ptr_r + 1'b1;
        walk_left_r <= walk_left_r - 1'b1;
      end else begin
        walk_admin_r <= 1'b0;
      end
    end

    if (walk_move) begin
      walk_b_qidx_r <= walk_qidx;
      walk_b_sq_r   <= sq_valid_r[walk_qidx];
      walk_b_cq_r   <= cq_valid_r[walk_qidx];
    end else if (state_r == E_WALK && walk_b_valid_r && bcast_free) begin
      if (walk_b_sq_r) begin
        walk_b_sq_r <= 1'b0;
      end else begin
        walk_b_cq_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inval_done_valid_r <= 1'b0;
    end else begin
      inval_done_valid_r <= state_r == E_WALK_DONE && !bcast_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == E_WALK_DONE) begin
      inval_done_r <= req_r.func;
    end
  end

  assign o_q_inval_done_valid = inval_done_valid_r;
  assign o_q_inval_done = inval_done_r;

  // lookup ports, one RAM replica each
  ocn_qctx_lookup #(
      .QSLOTS(QSLOTS)
  ) u_lookup (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sq_wr          (ctx_sq_wr),
      .i_sq_wr_qidx     (ctx_sq_wr_qidx),
      .i_sq_wr_data     (ctx_sq_wr_data),
      .i_cq_wr          (ctx_cq_wr),
      .i_cq_wr_qidx     (ctx_cq_wr_qidx),
      .i_cq_wr_data     (ctx_cq_wr_data),
      .i_sq_valid       (sq_valid_r),
      .i_sq_deleting    (sq_deleting_r),
      .i_cq_valid       (cq_valid_r),
      .i_db_ctx_rd_valid(i_db_ctx_rd_valid),
      .i_db_ctx_rd_qidx (i_db_ctx_rd_qidx),
      .o_db_ctx_rd_data (o_db_ctx_rd_data),
      .i_sq_ctx_rd_valid(i_sq_ctx_rd_valid),
      .i_sq_ctx_rd_qidx (i_sq_ctx_rd_qidx),
      .o_sq_ctx_rd_data (o_sq_ctx_rd_data),
      .i_cq_ctx_rd_valid(i_cq_ctx_rd_valid),
      .i_cq_ctx_rd_qidx (i_cq_ctx_rd_qidx),
      .o_cq_ctx_rd_data (o_cq_ctx_rd_data)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qbcast_valid && !i_qbcast_ready |=> o_qbcast_valid && $stable(
      o_qbcast
  ))
  else $error("ocn_qctx: qbcast changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl_rsp_valid && !i_ctl_rsp_ready |=> o_ctl_rsp_valid && $stable(
      o_ctl_rsp
  ))
  else $error("ocn_qctx: ctl_rsp changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bcast_load |-> bcast_free)
  else $error("ocn_qctx: broadcast overrun");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sq_deleting_r & ~sq_valid_r) == '0)
  else $error("ocn_qctx: deleting SQ not valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_inval_valid |-> !inval_pend_r[FIDX_W'(i_q_inval)])
  else $error("ocn_qctx: second q_inval for a function already pending");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cq_meta_wr && state_r == E_EVAL && job_r == JOB_FIN |-> cq_meta_rd_data.bound != '0)
  else $error("ocn_qctx: bound SQ count underflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == E_EVAL && job_r == JOB_FIN |-> !del_none[FIDX_W'(req_r.func)])
  else $error("ocn_qctx: delete count underflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_fin |-> sq_deleting_r[fin_qidx])
  else $error("ocn_qctx: finished delete of an SQ not deleting");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_push |-> held_in_ready)
  else $error("ocn_qctx: held delete response queue overflow");
`endif

endmodule
