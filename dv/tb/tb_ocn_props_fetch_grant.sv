module tb_ocn_props_fetch_grant
  import ocn_pkg::*;
  import ocn_sqe_fetch_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        db_valid,
    input logic        db_take,
    input sq_db_t      db,
    input logic        db_go,
    input qidx_t       db_go_qidx,
    input logic        grant_valid,
    input logic        grant_take,
    input grant_t      grant,
    input logic        done_take,
    input grant_done_t done,
    input logic        qb_valid,
    input logic        qb_take,
    input qbcast_t     qb,
    input logic        mark_valid,
    input logic        mark_take,
    input qidx_t       mark,

    // reads as queued for the host port
    input logic  read_push,
    input qidx_t read_qidx,
    input qptr_t read_pos,
    input fcnt_t read_count,

    input logic     sqe_take,
    input sqe_msg_t sqe,

    input logic [FUNCS-1:0] func_rst
);

  localparam int SLOTS = NUM_QSLOT;

  logic [SLOTS-1:0] exist_r;
  logic [SLOTS-1:0] grant_out_r;
  logic [SLOTS-1:0] marked_r;
  logic [SLOTS-1:0] marker_out_r;
  int credit_r[SLOTS];
  int pend_r[SLOTS];
  int db_pend_r[SLOTS];
  qptr_t size_m1_r[SLOTS];
  qidx_t cq_r[SLOTS];
  qptr_t host_tail_r[SLOTS];
  qptr_t read_pos_r[SLOTS];
  qptr_t emit_pos_r[SLOTS];
  logic sqe_is_sqe;
  logic sqe_is_marker;

  function automatic qptr_t ring_step(qptr_t pos, qptr_t count, qptr_t size_m1);
    logic [QPTR_W:0] sum;
    sum = (QPTR_W + 1)'(pos) + (QPTR_W + 1)'(count);
    return (sum > (QPTR_W + 1)'(size_m1)) ? qptr_t'(sum - (QPTR_W + 1)'(size_m1) - 1'b1) : qptr_t'(sum);
  endfunction

  function automatic qptr_t ring_dist(qptr_t from, qptr_t to, qptr_t size_m1);
    return (to >= from) ? to - from : to + size_m1 + 1'b1 - from;
  endfunction

  assign sqe_is_sqe = sqe_take && sqe.kind == SQM_SQE;
  assign sqe_is_marker = sqe_take && sqe.kind == SQM_DELETE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exist_r <= '0;
      grant_out_r <= '0;
      marked_r <= '0;
      marker_out_r <= '0;
      for (int q = 0; q < SLOTS; q++) begin
        credit_r[q] <= 0;
        pend_r[q] <= 0;
        db_pend_r[q] <= 0;
      end
    end else begin
      for (int q = 0; q < SLOTS; q++) begin
        db_pend_r[q] <= db_pend_r[q] + ((db_take && db.qidx == qidx_t'(q)) ? 1 : 0)
            - ((db_go && db_go_qidx == qidx_t'(q)) ? 1 : 0);
        credit_r[q] <= credit_r[q] + ((grant_take && grant.qidx == qidx_t'(q)) ? int'(grant.count) : 0)
            - ((done_take && done.qidx == qidx_t'(q)) ? int'(done.unused) : 0)
            - ((read_push && read_qidx == qidx_t'(q)) ? int'(read_count) : 0);
        pend_r[q] <= pend_r[q] + ((read_push && read_qidx == qidx_t'(q)) ? int'(read_count) : 0)
            - ((sqe_is_sqe && sqe.qidx == qidx_t'(q)) ? 1 : 0);
      end
      if (done_take) grant_out_r[done.qidx] <= 1'b0;
      if (grant_take) grant_out_r[grant.qidx] <= 1'b1;
      if (mark_take) marked_r[mark] <= 1'b1;
      if (sqe_is_marker) marker_out_r[sqe.qidx] <= 1'b1;
      if (db_take) host_tail_r[db.qidx] <= db.tail;
      if (read_push)
        read_pos_r[read_qidx] <= ring_step(
            read_pos_r[read_qidx], qptr_t'(read_count), size_m1_r[read_qidx]
        );
      if (sqe_is_sqe)
        emit_pos_r[sqe.qidx] <= ring_step(emit_pos_r[sqe.qidx], qptr_t'(1), size_m1_r[sqe.qidx]);
      if (qb_take && qb.kind == QB_SQ_CREATE) begin
        exist_r[qb.qidx] <= 1'b1;
        marked_r[qb.qidx] <= 1'b0;
        marker_out_r[qb.qidx] <= 1'b0;
        size_m1_r[qb.qidx] <= qb.size_m1;
        cq_r[qb.qidx] <= qb.cqidx;
        host_tail_r[qb.qidx] <= '0;
        read_pos_r[qb.qidx] <= '0;
        emit_pos_r[qb.qidx] <= '0;
      end
      if (qb_take && qb.kind == QB_SQ_INVALIDATE) begin
        exist_r[qb.qidx] <= 1'b0;
      end
    end
  end

  // a read only for a grant of its SQ, of granted SQEs posted by the host,
  // from the next unread slot and never across the wrap
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_push |-> read_count != '0 && int'(read_count) <= credit_r[read_qidx]
      && read_pos == read_pos_r[read_qidx] && !marker_out_r[read_qidx]
      && qptr_t'(read_count) <= ring_dist(
      read_pos_r[read_qidx], host_tail_r[read_qidx], size_m1_r[read_qidx]
  ) && (QPTR_W + 1)'(read_pos) + (QPTR_W + 1)'(read_count) <=
      (QPTR_W + 1)'(size_m1_r[read_qidx]) + 1'b1)
  else
    $error(
        "tb_ocn_props_fetch_grant: read of SQ slot %0d at %0d for %0d SQEs without a grant or past the tail",
        read_qidx,
        read_pos,
        read_count
    );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_take |-> grant_out_r[done.qidx] && int'(done.unused) <= credit_r[done.qidx])
  else $error("tb_ocn_props_fetch_grant: grant done of SQ slot %0d without a grant", done.qidx);

  // the delete marker only for a marker request, behind every SQE read for
  // the SQ, and no SQE of the SQ after it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sqe_is_marker |-> marked_r[sqe.qidx] && !marker_out_r[sqe.qidx] && credit_r[sqe.qidx] == 0
      && pend_r[sqe.qidx] == 0 && !grant_out_r[sqe.qidx])
  else $error("tb_ocn_props_fetch_grant: delete marker of SQ slot %0d out of order", sqe.qidx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sqe_is_sqe |-> pend_r[sqe.qidx] != 0 && !marker_out_r[sqe.qidx] && sqe.pos == emit_pos_r[sqe.qidx]
      && sqe.cqidx == cq_r[sqe.qidx])
  else
    $error(
        "tb_ocn_props_fetch_grant: SQE of SQ slot %0d at %0d with CQ %0d, expected %0d at CQ %0d",
        sqe.qidx,
        sqe.pos,
        sqe.cqidx,
        emit_pos_r[sqe.qidx],
        cq_r[sqe.qidx]
    );

  // assumptions of the proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid |-> exist_r[grant.qidx] && !grant_out_r[grant.qidx] && !marked_r[grant.qidx]
      && grant.count != '0 && int'(grant.count) <= MAX_FETCH_SQES)
  else $error("tb_ocn_props_fetch_grant: grant of SQ slot %0d not allowed", grant.qidx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_valid |-> exist_r[mark] && !marked_r[mark] && !grant_out_r[mark]
      && !(grant_valid && grant.qidx == mark))
  else $error("tb_ocn_props_fetch_grant: delete marker request of SQ slot %0d not allowed", mark);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      db_valid |-> exist_r[db.qidx] && db.tail <= size_m1_r[db.qidx]
      && ring_dist(
      emit_pos_r[db.qidx], db.tail, size_m1_r[db.qidx]
  ) >= ring_dist(
      emit_pos_r[db.qidx], host_tail_r[db.qidx], size_m1_r[db.qidx]
  ))
  else $error("tb_ocn_props_fetch_grant: tail doorbell of SQ slot %0d not allowed", db.qidx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qb_valid && qb.kind == QB_SQ_CREATE |-> !exist_r[qb.qidx] && !grant_out_r[qb.qidx]
      && credit_r[qb.qidx] == 0 && pend_r[qb.qidx] == 0 && (!marked_r[qb.qidx] || marker_out_r[qb.qidx])
      && db_pend_r[qb.qidx] == 0 && !(db_valid && db.qidx == qb.qidx)
      && !(grant_valid && grant.qidx == qb.qidx))
  else $error("tb_ocn_props_fetch_grant: SQ slot %0d created while in use", qb.qidx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qb_valid && qb.kind == QB_SQ_INVALIDATE |-> exist_r[qb.qidx] && !grant_out_r[qb.qidx]
      && !(grant_valid && grant.qidx == qb.qidx) && (marker_out_r[qb.qidx] || func_rst[qb.func]))
  else $error("tb_ocn_props_fetch_grant: SQ slot %0d invalidated while in use", qb.qidx);
endmodule

bind ocn_sqe_fetch tb_ocn_props_fetch_grant #(
    .FUNCS(FUNCS)
) u_props_fetch_grant (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .db_valid   (i_sq_db_valid),
    .db_take    (i_sq_db_valid && o_sq_db_ready),
    .db         (i_sq_db),
    .db_go      (db_go),
    .db_go_qidx (db.qidx),
    .grant_valid(i_grant_valid),
    .grant_take (i_grant_valid && o_grant_ready),
    .grant      (i_grant),
    .done_take  (o_grant_done_valid && i_grant_done_ready),
    .done       (o_grant_done),
    .qb_valid   (i_qbcast_valid),
    .qb_take    (i_qbcast_valid && o_qbcast_ready),
    .qb         (i_qbcast),
    .mark_valid (i_del_mark_valid),
    .mark_take  (i_del_mark_valid && o_del_mark_ready),
    .mark       (i_del_mark),
    .read_push  (rd_push),
    .read_qidx  (s3_r.qidx),
    .read_pos   (s3_fptr_r),
    .read_count (s3_count_r),
    .sqe_take   (o_sqe_valid && i_sqe_ready),
    .sqe        (o_sqe),
    .func_rst   (i_func_rst)
);
