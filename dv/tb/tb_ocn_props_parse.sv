module tb_ocn_props_parse
  import ocn_pkg::*;
#(
    parameter int FUNCS   = NUM_FUNC,
    // ready cycles within which an SQE leaves, as in the proof
    parameter int SERVICE = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   sqe_valid,
    input logic                   sqe_take,
    input sqe_msg_t               sqe,
    input logic                   free_valid,
    input tag_t                   free_tag,
    input logic                   tag_take,
    input logic                   ta_take,
    input tag_alloc_t             ta,
    input logic                   be_take,
    input be_cmd_t                be,
    input logic                   adm_take,
    input adm_cmd_t               adm,
    input logic                   all_ready,
    input logic       [FUNCS-1:0] func_rst
);

  logic held_r;
  tag_t held_tag_r;
  logic [NUM_TAG-1:0] open_r;
  logic [NUM_TAG-1:0] ta_done_r;
  logic [NUM_TAG-1:0] be_done_r;
  logic [NUM_TAG-1:0] adm_done_r;
  logic [NUM_TAG-1:0] dispatch_r;
  logic [NUM_TAG-1:0] io_r;
  logic [NUM_TAG-1:0] err_r;
  longint take_cycle_r[NUM_TAG];
  longint cycle_r;
  longint rst_on_r[FUNCS];
  longint rst_off_r[FUNCS];
  logic rst_any;
  logic rst_all;
  func_t tag_func_r[NUM_TAG];
  qidx_t tag_sq_r[NUM_TAG];
  qidx_t tag_cq_r[NUM_TAG];
  cid_t tag_cid_r[NUM_TAG];
  longint stamp_r[NUM_TAG];
  longint ready_count_r;
  tag_t order_q[$];
  logic sqe_new;
  logic ta_close;
  logic be_close;
  logic adm_close;

  assign sqe_new = sqe_take && sqe.kind == SQM_SQE;

  // function reset at some cycle, or at every cycle, from the SQE to its allocation
  assign rst_any = func_rst[tag_func_r[ta.tag]] || rst_on_r[tag_func_r[ta.tag]] >= take_cycle_r[ta.tag];
  assign rst_all = func_rst[tag_func_r[ta.tag]] && rst_off_r[tag_func_r[ta.tag]] < take_cycle_r[ta.tag];

  // the allocation closes a tag that is not dispatched, or one whose command
  // has already left
  assign ta_close = ta.kind != TA_DISPATCH || (io_r[ta.tag] ?
      (be_done_r[ta.tag] || (be_take && be.tag == ta.tag)) :
      (adm_done_r[ta.tag] || (adm_take && adm.tag == ta.tag)));
  assign be_close = ta_done_r[be.tag] || (ta_take && ta.tag == be.tag);
  assign adm_close = ta_done_r[adm.tag] || (ta_take && ta.tag == adm.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      open_r <= '0;
      ready_count_r <= 0;
      cycle_r <= 0;
      for (int f = 0; f < FUNCS; f++) begin
        rst_on_r[f]  <= -1;
        rst_off_r[f] <= -1;
      end
      order_q.delete();
    end else begin
      if (all_ready) begin
        ready_count_r <= ready_count_r + 1;
      end
      if (tag_take) begin
        held_r <= 1'b1;
        held_tag_r <= free_tag;
      end else if (sqe_new) begin
        held_r <= 1'b0;
      end

      cycle_r <= cycle_r + 1;
      for (int f = 0; f < FUNCS; f++) begin
        if (func_rst[f]) begin
          rst_on_r[f] <= cycle_r;
        end else begin
          rst_off_r[f] <= cycle_r;
        end
      end
      if (ta_take) begin
        ta_done_r[ta.tag]  <= 1'b1;
        dispatch_r[ta.tag] <= ta.kind == TA_DISPATCH;
        if (ta_close) open_r[ta.tag] <= 1'b0;
      end
      if (be_take) begin
        be_done_r[be.tag] <= 1'b1;
        if (be_close) open_r[be.tag] <= 1'b0;
      end
      if (adm_take) begin
        adm_done_r[adm.tag] <= 1'b1;
        if (adm_close) open_r[adm.tag] <= 1'b0;
      end
      if (sqe_new) begin
        open_r[held_tag_r] <= 1'b1;
        ta_done_r[held_tag_r] <= 1'b0;
        be_done_r[held_tag_r] <= 1'b0;
        adm_done_r[held_tag_r] <= 1'b0;
        io_r[held_tag_r] <= !is_admin_qidx(sqe.qidx);
        err_r[held_tag_r] <= sqe.err;
        take_cycle_r[held_tag_r] <= cycle_r;
        tag_func_r[held_tag_r] <= sqe.func;
        tag_sq_r[held_tag_r] <= sqe.qidx;
        tag_cq_r[held_tag_r] <= sqe.cqidx;
        tag_cid_r[held_tag_r] <= sqe.sqe[31:16];
        stamp_r[held_tag_r] <= ready_count_r + (all_ready ? 1 : 0);
        order_q.push_back(held_tag_r);
      end

      // the oldest open SQE leaves within the bound, so every younger one does
      while (order_q.size() != 0 && !open_r[order_q[0]]) begin
        void'(order_q.pop_front());
      end
      if (order_q.size() != 0) begin
        assert (ready_count_r - stamp_r[order_q[0]] <= SERVICE)
        else
          $error(
              "tb_ocn_props_parse: SQE of tag %0d still open after %0d ready cycles",
              order_q[0],
              ready_count_r - stamp_r[order_q[0]]
          );
      end
    end
  end

  // assumptions of the proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_valid |-> !open_r[free_tag] && !(held_r && held_tag_r == free_tag))
  else $error("tb_ocn_props_parse: tag %0d offered while the parser holds it", free_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sqe_valid |-> sqe.kind inside {SQM_SQE, SQM_DELETE, SQM_ABORT} && 32'(sqe.func) < FUNCS)
  else $error("tb_ocn_props_parse: SQE message of kind %0d", sqe.kind);

  // one tag per SQE
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sqe_new |-> held_r)
  else $error("tb_ocn_props_parse: SQE taken without a tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_take |-> !held_r)
  else $error("tb_ocn_props_parse: tag taken while one is held");

  // one allocation, of the SQE the tag was given to
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ta_take |-> open_r[ta.tag] && !ta_done_r[ta.tag] && ta.cpl.func == tag_func_r[ta.tag]
      && ta.cpl.sqidx == tag_sq_r[ta.tag] && ta.cpl.cqidx == tag_cq_r[ta.tag]
      && ta.cpl.cid == tag_cid_r[ta.tag])
  else $error("tb_ocn_props_parse: allocation of tag %0d does not match its SQE", ta.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ta_take && ta.kind == TA_DROP |-> err_r[ta.tag] || rst_any)
  else $error("tb_ocn_props_parse: tag %0d dropped outside a function reset", ta.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ta_take && rst_all |-> ta.kind == TA_DROP)
  else $error("tb_ocn_props_parse: tag %0d of a function in reset not dropped", ta.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ta_take && ta.kind != TA_DISPATCH |-> !be_done_r[ta.tag] && !adm_done_r[ta.tag])
  else $error("tb_ocn_props_parse: command out for tag %0d, which is not dispatched", ta.tag);

  // at most one command, only for a dispatched SQE, to the queue of its kind
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      be_take |-> open_r[be.tag] && io_r[be.tag] && !be_done_r[be.tag]
      && (!ta_done_r[be.tag] || dispatch_r[be.tag]) && be.func == tag_func_r[be.tag])
  else $error("tb_ocn_props_parse: back-end command of tag %0d not owed", be.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      adm_take |-> open_r[adm.tag] && !io_r[adm.tag] && !adm_done_r[adm.tag]
      && (!ta_done_r[adm.tag] || dispatch_r[adm.tag]) && adm.func == tag_func_r[adm.tag])
  else $error("tb_ocn_props_parse: admin command of tag %0d not owed", adm.tag);
endmodule

bind ocn_cmd_parse tb_ocn_props_parse #(
    .FUNCS(FUNCS)
) u_props_parse (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .sqe_valid (i_sqe_valid),
    .sqe_take  (i_sqe_valid && o_sqe_ready),
    .sqe       (i_sqe),
    .free_valid(i_free_tag_valid),
    .free_tag  (i_free_tag),
    .tag_take  (i_free_tag_valid && o_free_tag_ready),
    .ta_take   (o_tag_alloc_valid && i_tag_alloc_ready),
    .ta        (o_tag_alloc),
    .be_take   (o_be_cmd_valid && i_be_cmd_ready && o_be_cmd.kind == CM_CMD),
    .be        (o_be_cmd),
    .adm_take  (o_adm_cmd_valid && i_adm_cmd_ready && o_adm_cmd.kind == CM_CMD),
    .adm       (o_adm_cmd),
    .all_ready (i_tag_alloc_ready && i_be_cmd_ready && i_adm_cmd_ready && i_ctl_rsp_ready),
    .func_rst  (i_func_rst)
);
