module tb_ocn_props_arb_delete
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    grant_valid,
    input logic                    grant_take,
    input grant_t                  grant,
    input logic                    done_valid,
    input grant_done_t             done,
    input logic                    done_take,
    input logic                    notify_valid,
    input qidx_t                   notify,
    input logic                    qb_valid,
    input logic                    qb_take,
    input qbcast_t                 qb,
    input logic                    idle_valid,
    input qidx_t                   idle,
    input logic        [FUNCS-1:0] func_rst
);

  logic [NUM_QSLOT-1:0] live_r;
  logic [NUM_QSLOT-1:0] deleting_r;
  logic [NUM_QSLOT-1:0] idle_r;
  logic [NUM_QSLOT-1:0] out_r;
  logic [NUM_QSLOT-1:0] walked_r;
  grant_t granted_r[NUM_QSLOT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      deleting_r <= '0;
      idle_r <= '0;
      out_r <= '0;
      walked_r <= '0;
    end else begin
      if (idle_valid && deleting_r[idle]) begin
        idle_r[idle] <= 1'b1;
      end
      if (done_take) begin
        out_r[done.qidx] <= 1'b0;
      end
      if (grant_take) begin
        out_r[grant.qidx] <= 1'b1;
        granted_r[grant.qidx] <= grant;
      end
      if (qb_take) begin
        case (qb.kind)
          QB_SQ_CREATE: begin
            live_r[qb.qidx] <= 1'b1;
            deleting_r[qb.qidx] <= 1'b0;
            idle_r[qb.qidx] <= 1'b0;
          end
          QB_SQ_DELETE_START: deleting_r[qb.qidx] <= 1'b1;
          QB_SQ_INVALIDATE: begin
            live_r[qb.qidx] <= 1'b0;
            if (!idle_r[qb.qidx]) walked_r[qb.qidx] <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // no grant of an SQ once it is reported idle for its delete, one grant at
  // a time, and none left with the fetch engine at the idle report. An SQ
  // invalidated by a reset walk is left to the reset drain from then on.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_valid && !walked_r[grant.qidx] |-> live_r[grant.qidx] && !idle_r[grant.qidx])
  else $error("tb_ocn_props_arb_delete: grant of SQ slot %0d after its idle report", grant.qidx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_take && !walked_r[grant.qidx] |-> !out_r[grant.qidx])
  else $error("tb_ocn_props_arb_delete: second grant of SQ slot %0d out", grant.qidx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idle_valid && !walked_r[idle] |-> deleting_r[idle] && !out_r[idle])
  else $error("tb_ocn_props_arb_delete: idle report of SQ slot %0d with a grant out", idle);

  // assumptions of the proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid |-> out_r[done.qidx] && done.func == granted_r[done.qidx].func
      && done.admin_pool == granted_r[done.qidx].admin_pool
      && done.unused <= granted_r[done.qidx].count)
  else $error("tb_ocn_props_arb_delete: grant done of SQ slot %0d without its grant", done.qidx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) notify_valid |-> live_r[notify])
  else $error("tb_ocn_props_arb_delete: doorbell of SQ slot %0d, which does not exist", notify);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qb_valid && qb.kind == QB_SQ_CREATE |-> !live_r[qb.qidx] && !out_r[qb.qidx])
  else $error("tb_ocn_props_arb_delete: create of SQ slot %0d while it exists", qb.qidx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qb_valid && qb.kind == QB_SQ_DELETE_START |-> live_r[qb.qidx] && !deleting_r[qb.qidx])
  else $error("tb_ocn_props_arb_delete: delete of SQ slot %0d, which is gone", qb.qidx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qb_valid && qb.kind == QB_SQ_INVALIDATE |-> live_r[qb.qidx]
      && (idle_r[qb.qidx] || func_rst[qb.func]))
  else $error("tb_ocn_props_arb_delete: SQ slot %0d invalidated before its idle report", qb.qidx);
endmodule

bind ocn_fetch_arb tb_ocn_props_arb_delete #(
    .FUNCS(FUNCS)
) u_props_arb_delete (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .grant_valid (o_grant_valid),
    .grant_take  (o_grant_valid && i_grant_ready),
    .grant       (o_grant),
    .done_valid  (i_grant_done_valid),
    .done        (i_grant_done),
    .done_take   (i_grant_done_valid && o_grant_done_ready),
    .notify_valid(i_sq_notify_valid),
    .notify      (i_sq_notify),
    .qb_valid    (i_qbcast_valid),
    .qb_take     (i_qbcast_valid && o_qbcast_ready),
    .qb          (i_qbcast),
    .idle_valid  (o_sq_idle_valid),
    .idle        (o_sq_idle),
    .func_rst    (i_func_rst)
);
