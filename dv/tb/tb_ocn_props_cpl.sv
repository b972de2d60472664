`timescale 1ns / 1ps

module tb_ocn_props_cpl
  import ocn_pkg::*;
  import ocn_cpl_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_cpl_req_valid,
    input logic                     o_cpl_req_ready,
    input cpl_req_t                 i_cpl_req,
    input logic                     i_cq_db_valid,
    input logic                     o_cq_db_ready,
    input cq_db_t                   i_cq_db,
    input logic                     o_cq_db_taken,
    input logic                     o_cq_ctx_rd_valid,
    input qidx_t                    o_cq_ctx_rd_qidx,
    input cq_ctx_t                  i_cq_ctx_rd_data,
    input logic                     i_qbcast_valid,
    input qbcast_t                  i_qbcast,
    input logic                     o_cqe_aw_valid,
    input logic                     i_cqe_aw_ready,
    input host_req_t                o_cqe_aw,
    input logic                     o_cqe_w_valid,
    input logic                     i_cqe_w_ready,
    input logic                     i_cqe_b_valid,
    input logic                     o_cqe_b_ready,
    input logic                     i_cqe_b,
    input logic                     o_cpl_release_valid,
    input logic                     i_cpl_release_ready,
    input cpl_release_t             o_cpl_release,
    input logic                     o_intr_evt_valid,
    input logic                     i_intr_evt_ready,
    input logic                     i_cpl_flush_valid,
    input logic                     o_cpl_flush_ready,
    input func_t                    i_cpl_flush,
    input logic                     o_cpl_flush_done_valid,
    input func_t                    o_cpl_flush_done,
    input logic                     s3_cqe_r,
    input qidx_t                    s3_cq_r,
    input logic         [FUNCS-1:0] i_func_rst
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;

  logic cpl_take;
  logic db_take;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic release_take;
  logic intr_take;
  logic cq_create;
  logic cq_invalidate;

  assign cpl_take = i_cpl_req_valid && o_cpl_req_ready;
  assign db_take = i_cq_db_valid && o_cq_db_ready;
  assign aw_take = o_cqe_aw_valid && i_cqe_aw_ready;
  assign w_take = o_cqe_w_valid && i_cqe_w_ready;
  assign b_take = i_cqe_b_valid && o_cqe_b_ready;
  assign release_take = o_cpl_release_valid && i_cpl_release_ready;
  assign intr_take = o_intr_evt_valid && i_intr_evt_ready;
  assign cq_create = i_qbcast_valid && i_qbcast.kind == QB_CQ_CREATE;
  assign cq_invalidate = i_qbcast_valid && i_qbcast.kind == QB_CQ_INVALIDATE;

  function automatic qptr_t next_slot(qptr_t slot, qptr_t size_m1);
    return (slot == size_m1) ? '0 : slot + 1'b1;
  endfunction

  // the head may move to any slot from the current head to the tail
  function automatic logic in_span(qptr_t value, qptr_t low, qptr_t high);
    return (low <= high) ? (value >= low && value <= high) : (value >= low || value <= high);
  endfunction

  // CQs, from the create broadcast
  logic   [NUM_QSLOT-1:0] live_r;
  qptr_t                  size_r       [ NUM_QSLOT];
  func_t                  cq_func_r    [ NUM_QSLOT];
  haddr_t                 base_r       [ NUM_QSLOT];
  logic   [NUM_QSLOT-1:0] base_known_r;
  qptr_t                  head_r       [ NUM_QSLOT];
  qptr_t                  tail_r       [ NUM_QSLOT];
  qptr_t                  pushed_r     [ NUM_QSLOT];
  qidx_t                  ctx_qidx_r   [LOOKUP_LAT];
  logic                   ctx_valid_r  [LOOKUP_LAT];
  localparam int RING_DEPTH = 64;
  qidx_t               ring_r        [RING_DEPTH];
  int                  ring_wr_r;
  int                  ring_rd_r;
  qidx_t               aw_cq;

  // tags from the completion request to the release
  logic  [NUM_TAG-1:0] busy_r;
  qidx_t               tag_cq_r      [   NUM_TAG];
  int                  cq_tags       [ NUM_QSLOT];
  int                  func_tags     [     FUNCS];
  qidx_t               db_cq_r       [         $];
  int                  b_owed_r;
  int                  intr_credit_r;
  logic  [  FUNCS-1:0] flush_done_r;
  logic  [  FUNCS-1:0] may_leave_r;

  function automatic logic db_waits(qidx_t qidx);
    foreach (db_cq_r[i]) if (db_cq_r[i] == qidx) return 1'b1;
    return 1'b0;
  endfunction

  always_comb begin
    for (int q = 0; q < NUM_QSLOT; q++) cq_tags[q] = 0;
    for (int f = 0; f < FUNCS; f++) func_tags[f] = 0;
    for (int t = 0; t < NUM_TAG; t++) begin
      if (busy_r[t]) begin
        cq_tags[tag_cq_r[t]]++;
        func_tags[FIDX_W'(cq_func_r[tag_cq_r[t]])]++;
      end
    end
  end

  assign aw_cq = ring_r[ring_rd_r%RING_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      base_known_r <= '0;
      busy_r <= '0;
      db_cq_r.delete();
      b_owed_r <= 0;
      intr_credit_r <= 0;
      flush_done_r <= '0;
      may_leave_r <= '0;
      ring_wr_r <= 0;
      ring_rd_r <= 0;
      for (int i = 0; i < LOOKUP_LAT; i++) ctx_valid_r[i] <= 1'b0;
    end else begin
      if (cq_create) begin
        live_r[i_qbcast.qidx] <= 1'b1;
        size_r[i_qbcast.qidx] <= i_qbcast.size_m1;
        cq_func_r[i_qbcast.qidx] <= i_qbcast.func;
        base_known_r[i_qbcast.qidx] <= 1'b0;
        head_r[i_qbcast.qidx] <= '0;
        tail_r[i_qbcast.qidx] <= '0;
        pushed_r[i_qbcast.qidx] <= '0;
      end
      if (cq_invalidate) begin
        live_r[i_qbcast.qidx] <= 1'b0;
      end

      // context lookups
      ctx_valid_r[0] <= o_cq_ctx_rd_valid;
      ctx_qidx_r[0]  <= o_cq_ctx_rd_qidx;
      for (int i = 1; i < LOOKUP_LAT; i++) begin
        ctx_valid_r[i] <= ctx_valid_r[i-1];
        ctx_qidx_r[i]  <= ctx_qidx_r[i-1];
      end
      if (ctx_valid_r[LOOKUP_LAT-1] && live_r[ctx_qidx_r[LOOKUP_LAT-1]]) begin
        base_known_r[ctx_qidx_r[LOOKUP_LAT-1]] <= 1'b1;
        base_r[ctx_qidx_r[LOOKUP_LAT-1]] <= i_cq_ctx_rd_data.base;
      end

      // doorbells that lie within the written entries move the host head
      if (db_take && in_span(i_cq_db.head, head_r[i_cq_db.qidx], tail_r[i_cq_db.qidx])) begin
        head_r[i_cq_db.qidx] <= i_cq_db.head;
      end
      // CQs of the doorbells waiting in the unit's input, in order
      if (o_cq_db_taken && db_cq_r.size() > 0) void'(db_cq_r.pop_front());
      if (db_take) db_cq_r.push_back(i_cq_db.qidx);

      // CQEs queued for writing, then written
      if (s3_cqe_r) begin
        ring_r[ring_wr_r%RING_DEPTH] <= s3_cq_r;
        ring_wr_r <= ring_wr_r + 1;
        pushed_r[s3_cq_r] <= next_slot(pushed_r[s3_cq_r], size_r[s3_cq_r]);
      end
      if (aw_take && ring_rd_r != ring_wr_r) begin
        tail_r[aw_cq] <= next_slot(tail_r[aw_cq], size_r[aw_cq]);
        ring_rd_r <= ring_rd_r + 1;
      end

      if (release_take) begin
        busy_r[o_cpl_release.tag] <= 1'b0;
      end
      if (cpl_take) begin
        busy_r[i_cpl_req.tag]   <= 1'b1;
        tag_cq_r[i_cpl_req.tag] <= i_cpl_req.ctx.cqidx;
      end

      b_owed_r <= b_owed_r + int'(w_take) - int'(b_take);
      intr_credit_r <= intr_credit_r + int'(b_take && !i_cqe_b) - int'(intr_take);

      for (int f = 0; f < FUNCS; f++) begin
        if (!i_func_rst[f]) flush_done_r[f] <= 1'b0;
        may_leave_r[f] <= flush_done_r[f] && func_tags[f] == 0;
      end
      if (o_cpl_flush_done_valid) begin
        flush_done_r[FIDX_W'(o_cpl_flush_done)] <= 1'b1;
      end
    end
  end

  // environment of the proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_take |-> !busy_r[i_cpl_req.tag])
  else $error("tb_ocn_props_cpl: completion request for a tag already in the unit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_take |-> live_r[i_cpl_req.ctx.cqidx])
  else $error("tb_ocn_props_cpl: completion request for a CQ that does not exist");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      db_take |-> live_r[i_cq_db.qidx] && i_cq_db.head <= size_r[i_cq_db.qidx])
  else $error("tb_ocn_props_cpl: head doorbell for a missing CQ or beyond its size");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) db_take |-> in_span(
      i_cq_db.head, head_r[i_cq_db.qidx], tail_r[i_cq_db.qidx]
  ) || !in_span(
      i_cq_db.head, head_r[i_cq_db.qidx], pushed_r[i_cq_db.qidx]
  ))
  else $error("tb_ocn_props_cpl: head doorbell covers a CQE not yet written");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cq_create |-> !live_r[i_qbcast.qidx] && cq_tags[i_qbcast.qidx] == 0 && !db_waits(
      i_qbcast.qidx
  ) && !i_func_rst[FIDX_W'(i_qbcast.func)] && i_qbcast.size_m1 != '0)
  else $error("tb_ocn_props_cpl: CQ created while in use");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cq_invalidate |-> cq_tags[i_qbcast.qidx] == 0 &&
      (!i_func_rst[FIDX_W'(cq_func_r[i_qbcast.qidx])] || flush_done_r[FIDX_W'(cq_func_r[i_qbcast.qidx])]))
  else $error("tb_ocn_props_cpl: CQ invalidated while in use");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_valid_r[LOOKUP_LAT-1] && live_r[ctx_qidx_r[LOOKUP_LAT-1]] |->
      i_cq_ctx_rd_data.size_m1 == size_r[ctx_qidx_r[LOOKUP_LAT-1]] &&
      (!base_known_r[ctx_qidx_r[LOOKUP_LAT-1]] ||
       i_cq_ctx_rd_data.base == base_r[ctx_qidx_r[LOOKUP_LAT-1]]))
  else $error("tb_ocn_props_cpl: CQ context changed while the CQ exists");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpl_flush_valid && o_cpl_flush_ready |-> i_func_rst[FIDX_W'(i_cpl_flush)])
  else $error("tb_ocn_props_cpl: park list flush for a function not in reset");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cqe_b_valid |-> b_owed_r > 0)
  else $error("tb_ocn_props_cpl: CQE write response without a write");
  for (genvar f = 0; f < FUNCS; f++) begin : g_func
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
        i_func_rst[f]
    ) |-> may_leave_r[f])
    else $error("tb_ocn_props_cpl: function left reset with completions in the unit");
  end

  // no CQE lands outside the host's free slots, and slots fill in order
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> ring_rd_r != ring_wr_r)
  else $error("tb_ocn_props_cpl: CQE write that was never queued");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_take |-> o_cqe_aw.addr == base_r[aw_cq] + haddr_t'({tail_r[aw_cq], 4'b0000}))
  else $error("tb_ocn_props_cpl: CQE written out of slot order");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> next_slot(
      tail_r[aw_cq], size_r[aw_cq]
  ) != head_r[aw_cq])
  else $error("tb_ocn_props_cpl: CQE written into a full CQ");

  // every interrupt notice follows a CQE write response
  assert property (@(posedge i_clk) disable iff (!i_rst_n) intr_take |-> intr_credit_r > 0)
  else $error("tb_ocn_props_cpl: interrupt notice ahead of its CQE write response");

endmodule

bind ocn_cpl tb_ocn_props_cpl #(.FUNCS(FUNCS)) u_props_cpl (.*);
