`timescale 1ns / 1ps

module tb_ocn_props_cpl_tail
  import ocn_pkg::*;
  import ocn_cpl_pkg::*;
#(
    parameter int CHAIN_DEPTH = 16
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_cpl_req_valid,
    input logic     o_cpl_req_ready,
    input cpl_req_t i_cpl_req,
    input logic     i_cq_db_valid,
    input logic     o_cq_db_ready,
    input cq_db_t   i_cq_db,
    input logic     i_qbcast_valid,
    input qbcast_t  i_qbcast,
    input logic     i_cqe_b_valid,
    input logic     o_cqe_b_ready,
    input logic     i_cqe_b,
    input logic     o_intr_evt_valid,
    input logic     i_intr_evt_ready,

    // pipeline
    input logic      s1_valid_r,
    input cpl_op_t   s1_r,
    input logic      s2_valid_r,
    input cpl_op_t   s2_r,
    input cq_state_t state,
    input qptr_t     head,
    input logic      s3_cqe_r,
    input qidx_t     s3_cq_r,

    // input skids
    input logic                                   cpl_out_valid,
    input cpl_req_t                               cpl_out,
    input logic                                   cpl_skid_valid,
    input cpl_req_t                               cpl_skid,
    input logic                                   db_out_valid,
    input cq_db_t                                 db_out,
    input logic                                   db_skid_valid,
    input cq_db_t                                 db_skid,
    input logic                                   qb_out_valid,
    input logic     [$bits(qb_kind_e)+QIDX_W-1:0] qb_out,
    input logic                                   qb_skid_valid,
    input logic     [$bits(qb_kind_e)+QIDX_W-1:0] qb_skid,

    // chain queue, live flags and interrupt notice queue
    input logic      [$clog2(CHAIN_DEPTH+1)-1:0] chain_count,
    input logic      [  $clog2(CHAIN_DEPTH)-1:0] chain_wr_ptr,
    input logic      [  $clog2(CHAIN_DEPTH)-1:0] chain_rd_ptr,
    input chain_op_t                             chain_mem       [CHAIN_DEPTH],
    input logic                                  chain_head_valid,
    input chain_op_t                             chain_head,
    input logic      [            NUM_QSLOT-1:0] cq_live_r,
    input logic      [                      1:0] intr_count
);

  localparam int PTR_W = $clog2(CHAIN_DEPTH);

  logic cpl_take;
  logic db_take;
  logic cq_create;
  logic cq_invalidate;

  assign cpl_take = i_cpl_req_valid && o_cpl_req_ready;
  assign db_take = i_cq_db_valid && o_cq_db_ready;
  assign cq_create = i_qbcast_valid && i_qbcast.kind == QB_CQ_CREATE;
  assign cq_invalidate = i_qbcast_valid && i_qbcast.kind == QB_CQ_INVALIDATE;

  function automatic qptr_t next_slot(qptr_t slot, qptr_t size_m1);
    return (slot == size_m1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic in_span(qptr_t value, qptr_t low, qptr_t high);
    return (low <= high) ? (value >= low && value <= high) : (value >= low || value <= high);
  endfunction

  // CQs created since reset, the tail of CQEs queued and the host head
  logic  [NUM_QSLOT-1:0] created_r;
  qptr_t                 size_r        [NUM_QSLOT];
  qptr_t                 pushed_r      [NUM_QSLOT];
  qptr_t                 head_r        [NUM_QSLOT];
  int                    intr_credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      created_r <= '0;
      intr_credit_r <= 0;
    end else begin
      if (cq_create) begin
        created_r[i_qbcast.qidx] <= 1'b1;
        size_r[i_qbcast.qidx] <= i_qbcast.size_m1;
        pushed_r[i_qbcast.qidx] <= '0;
        head_r[i_qbcast.qidx] <= '0;
      end
      // the unbounded proof takes only heads within the CQEs queued
      if (db_take && in_span(i_cq_db.head, head_r[i_cq_db.qidx], pushed_r[i_cq_db.qidx])) begin
        head_r[i_cq_db.qidx] <= i_cq_db.head;
      end
      if (s3_cqe_r) begin
        pushed_r[s3_cq_r] <= next_slot(pushed_r[s3_cq_r], size_r[s3_cq_r]);
      end
      intr_credit_r <= intr_credit_r + int'(i_cqe_b_valid && o_cqe_b_ready && !i_cqe_b)
          - int'(o_intr_evt_valid && i_intr_evt_ready);
    end
  end

  // operations of each CQ in flight, and creates on their way
  logic [NUM_QSLOT-1:0] op_s1;
  logic [NUM_QSLOT-1:0] op_s2;
  logic [NUM_QSLOT-1:0] op_s3;
  logic [NUM_QSLOT-1:0] op_chain;
  logic [NUM_QSLOT-1:0] op_input;
  logic [NUM_QSLOT-1:0] create_skid;
  logic [NUM_QSLOT-1:0] create_s1;
  logic [NUM_QSLOT-1:0] create_s2;

  always_comb begin
    op_s1 = '0;
    op_s2 = '0;
    op_s3 = '0;
    op_chain = '0;
    op_input = '0;
    create_skid = '0;
    create_s1 = '0;
    create_s2 = '0;
    if (s1_valid_r && s1_r.kind inside {CO_CPL, CO_POP, CO_DB}) op_s1[s1_r.cq] = 1'b1;
    if (s2_valid_r && s2_r.kind inside {CO_CPL, CO_POP, CO_DB}) op_s2[s2_r.cq] = 1'b1;
    if (s3_cqe_r) op_s3[s3_cq_r] = 1'b1;
    for (int i = 0; i < CHAIN_DEPTH; i++) begin
      if ($clog2(CHAIN_DEPTH + 1)'(i) < chain_count) begin
        op_chain[chain_mem[PTR_W'(chain_rd_ptr+PTR_W'(i))].cq] = 1'b1;
      end
    end
    if (chain_head_valid) op_chain[chain_head.cq] = 1'b1;
    if (cpl_out_valid) op_input[cpl_out.ctx.cqidx] = 1'b1;
    if (cpl_skid_valid) op_input[cpl_skid.ctx.cqidx] = 1'b1;
    if (db_out_valid) op_input[db_out.qidx] = 1'b1;
    if (db_skid_valid) op_input[db_skid.qidx] = 1'b1;
    if (qb_out_valid && qb_out[QIDX_W+:$bits(qb_kind_e)] == QB_CQ_CREATE) begin
      create_skid[qb_out[QIDX_W-1:0]] = 1'b1;
    end
    if (qb_skid_valid && qb_skid[QIDX_W+:$bits(qb_kind_e)] == QB_CQ_CREATE) begin
      create_skid[qb_skid[QIDX_W-1:0]] = 1'b1;
    end
    if (s1_valid_r && s1_r.kind == CO_CREATE) create_s1[s1_r.cq] = 1'b1;
    if (s2_valid_r && s2_r.kind == CO_CREATE) create_s2[s2_r.cq] = 1'b1;
  end

  // environment of the unbounded proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cq_invalidate && cpl_take |-> i_cpl_req.ctx.cqidx != i_qbcast.qidx)
  else $error("tb_ocn_props_cpl_tail: CQ invalidated in the cycle a completion for it arrives");

  // queue bookkeeping
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_count <= ($clog2(
      CHAIN_DEPTH + 1
  ))'(CHAIN_DEPTH) && PTR_W'(chain_wr_ptr - chain_rd_ptr) == chain_count[PTR_W-1:0])
  else $error("tb_ocn_props_cpl_tail: chain queue count out of step with its pointers");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(intr_count) <= intr_credit_r)
  else $error("tb_ocn_props_cpl_tail: interrupt notices queued beyond the write responses");

  // nothing of a CQ before its create or ahead of it
  for (genvar q = 0; q < NUM_QSLOT; q++) begin : g_cq
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !created_r[q] |-> !op_s1[q] && !op_s2[q] && !op_s3[q] && !op_chain[q] && !op_input[q]
        && !cq_live_r[q])
    else $error("tb_ocn_props_cpl_tail: operation of a CQ never created");
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        create_skid[q] |-> !op_s1[q] && !op_s2[q] && !op_s3[q] && !op_chain[q])
    else $error("tb_ocn_props_cpl_tail: operation ahead of its CQ's create");
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        create_s1[q] |-> !op_s2[q] && !op_s3[q] && !op_chain[q])
    else $error("tb_ocn_props_cpl_tail: operation ahead of its CQ's create");
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        create_s2[q] |-> !op_s3[q] && !op_chain[q])
    else $error("tb_ocn_props_cpl_tail: operation ahead of its CQ's create");
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        create_skid[q] || create_s1[q] || create_s2[q] |-> pushed_r[q] == '0 && head_r[q] == '0)
    else $error("tb_ocn_props_cpl_tail: shadow head or tail moved before the create");
  end

  // the CQ word and head seen by the decision stage agree with the shadow
  // tail and head
  logic  s2_shadow;
  qptr_t s2_tail;

  assign s2_shadow = s2_valid_r && s2_r.kind inside {CO_CPL, CO_POP, CO_DB}
      && created_r[s2_r.cq] && !create_skid[s2_r.cq] && !create_s1[s2_r.cq];
  assign s2_tail = (s3_cqe_r && s3_cq_r == s2_r.cq) ? next_slot(
      pushed_r[s2_r.cq], size_r[s2_r.cq]
  ) : pushed_r[s2_r.cq];

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_shadow |-> state.tail == s2_tail && in_span(
      head_r[s2_r.cq], head, state.tail
  ))
  else $error("tb_ocn_props_cpl_tail: CQ word out of step with the CQEs queued");

endmodule

bind ocn_cpl tb_ocn_props_cpl_tail #(
    .CHAIN_DEPTH(MAX_CHAINS)
) u_props_cpl_tail (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cpl_req_valid (i_cpl_req_valid),
    .o_cpl_req_ready (o_cpl_req_ready),
    .i_cpl_req       (i_cpl_req),
    .i_cq_db_valid   (i_cq_db_valid),
    .o_cq_db_ready   (o_cq_db_ready),
    .i_cq_db         (i_cq_db),
    .i_qbcast_valid  (i_qbcast_valid),
    .i_qbcast        (i_qbcast),
    .i_cqe_b_valid   (i_cqe_b_valid),
    .o_cqe_b_ready   (o_cqe_b_ready),
    .i_cqe_b         (i_cqe_b),
    .o_intr_evt_valid(o_intr_evt_valid),
    .i_intr_evt_ready(i_intr_evt_ready),
    .s1_valid_r      (s1_valid_r),
    .s1_r            (s1_r),
    .s2_valid_r      (s2_valid_r),
    .s2_r            (s2_r),
    .state           (state),
    .head            (head),
    .s3_cqe_r        (s3_cqe_r),
    .s3_cq_r         (s3_cq_r),
    .cpl_out_valid   (u_cpl_in.out_valid_r),
    .cpl_out         (u_cpl_in.out_data_r),
    .cpl_skid_valid  (u_cpl_in.skid_valid_r),
    .cpl_skid        (u_cpl_in.skid_data_r),
    .db_out_valid    (u_db_in.out_valid_r),
    .db_out          (u_db_in.out_data_r),
    .db_skid_valid   (u_db_in.skid_valid_r),
    .db_skid         (u_db_in.skid_data_r),
    .qb_out_valid    (u_qb_in.out_valid_r),
    .qb_out          (u_qb_in.out_data_r),
    .qb_skid_valid   (u_qb_in.skid_valid_r),
    .qb_skid         (u_qb_in.skid_data_r),
    .chain_count     (u_chain.count_r),
    .chain_wr_ptr    (u_chain.wr_ptr_r),
    .chain_rd_ptr    (u_chain.rd_ptr_r),
    .chain_mem       (u_chain.mem_r),
    .chain_head_valid(pop_valid),
    .chain_head      (pop),
    .cq_live_r       (cq_live_r),
    .intr_count      (u_out.u_intr.count_r)
);
