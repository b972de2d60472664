module ocn_fetch_arb
  import ocn_pkg::*;
  import ocn_fetch_arb_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // doorbells from the fetch engine
    input  logic  i_sq_notify_valid,
    output logic  o_sq_notify_ready,
    input  qidx_t i_sq_notify,

    // grants to the fetch engine
    output logic        o_grant_valid,
    input  logic        i_grant_ready,
    output grant_t      o_grant,
    input  logic        i_grant_done_valid,
    output logic        o_grant_done_ready,
    input  grant_done_t i_grant_done,
    input  logic        i_fetch_slot_free_valid,
    input  func_t       i_fetch_slot_free,

    // queue create and delete
    input  logic    i_qbcast_valid,
    output logic    o_qbcast_ready,
    input  qbcast_t i_qbcast,
    output logic    o_sq_idle_valid,
    output qidx_t   o_sq_idle,

    // credit returns
    input logic      i_tag_free_valid,
    input tag_free_t i_tag_free,
    input logic      i_adm_pop_valid,
    input logic      i_io_pop_valid,
    input logic      i_oq_ret_valid,
    input logic      i_oq_ret,

    // function state
    input  func_cfg_t [FUNCS-1:0] i_func_cfg,
    input  logic      [FUNCS-1:0] i_func_rst,
    output logic      [FUNCS-1:0] o_func_idle,
    output logic      [FUNCS-1:0] o_credit_idle,

    // control requests
    input  logic     i_ctl_valid,
    output logic     o_ctl_ready,
    input  ctl_req_t i_ctl,
    output logic     o_ctl_rsp_valid,
    input  logic     i_ctl_rsp_ready,
    output ctl_rsp_t o_ctl_rsp
);

  localparam int GRANT_DEPTH = 4;
  localparam int GRANT_CNT_W = $clog2(GRANT_DEPTH + 1);

  // input buffers
  logic                                     notify_in_ready;
  logic                                     done_in_ready;
  logic                                     qbcast_in_ready;
  logic                                     notify_valid;
  logic                                     notify_ready;
  qidx_t                                    notify;
  logic                                     done_valid;
  logic                                     done_ready;
  grant_done_t                              done;
  logic                                     qbcast_valid;
  logic                                     qbcast_ready;
  qbcast_t                                  qbcast;

  // settings
  arb_cfg_t    [      FUNCS-1:0]            cfg;
  tag_cnt_t                                 ovf_pool;
  logic                                     settle;

  // pick and list results
  logic                                     pick_valid;
  pick_t                                    pick;
  logic                                     list_grant_valid;
  grant_t                                   list_grant;
  logic                                     pop_pending;
  logic                                     ret_valid;
  credit_ret_t                              ret;
  list_t                                    ret_list;
  logic        [      FUNCS-1:0][LISTS-1:0] list_nonempty;
  logic                                     grant_in_ready;
  logic        [GRANT_CNT_W-1:0]            grant_count;
  logic                                     hold;
  logic                                     pick_hold;

  // credits
  logic        [      FUNCS-1:0][      3:0] tag_cap;
  logic        [      FUNCS-1:0][      3:0] tag_res;
  logic        [      FUNCS-1:0]            adm_room;
  logic        [      FUNCS-1:0]            slot_room;
  logic                                     service;
  tag_cnt_t                                 ovf_free;
  slot_cnt_t                                slots_used;
  logic        [            4:0]            adm_oq_used;
  logic        [            6:0]            be_oq_used;

  // no input is taken while in reset
  assign o_sq_notify_ready = notify_in_ready;
  assign o_grant_done_ready = done_in_ready;
  assign o_qbcast_ready = qbcast_in_ready;

  ocn_skid #(
      .WIDTH($bits(qidx_t))
  ) u_notify_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_sq_notify_valid),
      .o_in_ready (notify_in_ready),
      .i_in_data  (i_sq_notify),
      .o_out_valid(notify_valid),
      .i_out_ready(notify_ready),
      .o_out_data (notify)
  );

  ocn_skid #(
      .WIDTH($bits(grant_done_t))
  ) u_done_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_grant_done_valid),
      .o_in_ready (done_in_ready),
      .i_in_data  (i_grant_done),
      .o_out_valid(done_valid),
      .i_out_ready(done_ready),
      .o_out_data (done)
  );

  ocn_skid #(
      .WIDTH($bits(qbcast_t))
  ) u_qbcast_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_qbcast_valid),
      .o_in_ready (qbcast_in_ready),
      .i_in_data  (i_qbcast),
      .o_out_valid(qbcast_valid),
      .i_out_ready(qbcast_ready),
      .o_out_data (qbcast)
  );

  ocn_fetch_arb_cfg #(
      .FUNCS(FUNCS)
  ) u_cfg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctl_valid    (i_ctl_valid),
      .o_ctl_ready    (o_ctl_ready),
      .i_ctl          (i_ctl),
      .o_ctl_rsp_valid(o_ctl_rsp_valid),
      .i_ctl_rsp_ready(i_ctl_rsp_ready),
      .o_ctl_rsp      (o_ctl_rsp),
      .o_cfg          (cfg),
      .o_ovf_pool     (ovf_pool),
      .o_settle       (settle)
  );

  // A pick reaches the grant queue two cycles later, so picks stop while the
  // queue could not take it, and while the list unit starts an operation that
  // a pop would meet in its pipeline.
  assign hold = settle || pick_hold || (32'(grant_count) + 32'(pop_pending) >= GRANT_DEPTH);

  ocn_fetch_arb_sel #(
      .FUNCS(FUNCS)
  ) u_sel (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_func_rst     (i_func_rst),
      .i_list_nonempty(list_nonempty),
      .i_tag_cap      (tag_cap),
      .i_tag_res      (tag_res),
      .i_adm_room     (adm_room),
      .i_slot_room    (slot_room),
      .i_ovf_free     (ovf_free),
      .i_slots_used   (slots_used),
      .i_adm_oq_used  (adm_oq_used),
      .i_be_oq_used   (be_oq_used),
      .i_refund_valid (ret_valid),
      .i_refund_func  (ret.func),
      .i_refund_list  (ret_list),
      .i_refund_count (ret.count),
      .i_service      (service),
      .i_func_idle    (o_func_idle),
      .i_hold         (hold),
      .o_pick_valid   (pick_valid),
      .o_pick         (pick)
  );

  // grants between pop and grant done hold off the deficit refill
  assign service = pop_pending || !(&o_func_idle);

  ocn_fetch_arb_list #(
      .FUNCS(FUNCS)
  ) u_list (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_notify_valid (notify_valid),
      .o_notify_ready (notify_ready),
      .i_notify       (notify),
      .i_done_valid   (done_valid),
      .o_done_ready   (done_ready),
      .i_done         (done),
      .i_qbcast_valid (qbcast_valid),
      .o_qbcast_ready (qbcast_ready),
      .i_qbcast       (qbcast),
      .i_pop_valid    (pick_valid),
      .i_pop          (pick),
      .o_pick_hold    (pick_hold),
      .i_func_cfg     (i_func_cfg),
      .i_func_rst     (i_func_rst),
      .o_grant_valid  (list_grant_valid),
      .o_grant        (list_grant),
      .o_pop_pending  (pop_pending),
      .o_ret_valid    (ret_valid),
      .o_ret          (ret),
      .o_ret_list     (ret_list),
      .o_sq_idle_valid(o_sq_idle_valid),
      .o_sq_idle      (o_sq_idle),
      .o_list_nonempty(list_nonempty),
      .o_func_idle    (o_func_idle)
  );

  ocn_fetch_arb_credit #(
      .FUNCS(FUNCS)
  ) u_credit (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg                  (cfg),
      .i_ovf_pool             (ovf_pool),
      .i_take_valid           (pick_valid),
      .i_take                 (pick),
      .i_tag_free_valid       (i_tag_free_valid),
      .i_tag_free             (i_tag_free),
      .i_fetch_slot_free_valid(i_fetch_slot_free_valid),
      .i_fetch_slot_free      (i_fetch_slot_free),
      .i_adm_pop_valid        (i_adm_pop_valid),
      .i_io_pop_valid         (i_io_pop_valid),
      .i_oq_ret_valid         (i_oq_ret_valid),
      .i_oq_ret               (i_oq_ret),
      .i_ret_valid            (ret_valid),
      .i_ret                  (ret),
      .o_tag_cap              (tag_cap),
      .o_tag_res              (tag_res),
      .o_adm_room             (adm_room),
      .o_slot_room            (slot_room),
      .o_reading              (),
      .o_credit_idle          (o_credit_idle),
      .o_ovf_free             (ovf_free),
      .o_slots_used           (slots_used),
      .o_adm_oq_used          (adm_oq_used),
      .o_be_oq_used           (be_oq_used)
  );

  // grant queue
  ocn_fifo #(
      .WIDTH($bits(grant_t)),
      .DEPTH(GRANT_DEPTH)
  ) u_grant_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (list_grant_valid),
      .o_in_ready (grant_in_ready),
      .i_in_data  (list_grant),
      .o_out_valid(o_grant_valid),
      .i_out_ready(i_grant_ready),
      .o_out_data (o_grant),
      .o_count    (grant_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_grant_valid |-> grant_in_ready)
  else $error("ocn_fetch_arb: grant queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid && !i_grant_ready |=> o_grant_valid && $stable(
      o_grant
  ))
  else $error("ocn_fetch_arb: grant changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid |-> o_grant.count != '0)
  else $error("ocn_fetch_arb: grant of no SQE");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid && is_admin_qidx(
      o_grant.qidx
  ) |-> o_grant.count == fcnt_t'(1) && o_grant.admin_pool)
  else $error("ocn_fetch_arb: admin grant of more than one SQE");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid |-> o_grant.count <= fcnt_t'(MAX_FETCH_SQES))
  else $error("ocn_fetch_arb: grant of more SQEs than one read holds");
`endif

endmodule
