module ocn_qctx_del
  import ocn_pkg::*;
#(
    parameter int QSLOTS = NUM_QSLOT
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [QSLOTS-1:0] i_sq_deleting,

    // arbiter, fetch engine, parser and tag pool
    input logic i_sq_idle_valid,
    input qidx_t i_sq_idle,
    input logic [DB_COUNT_W-1:0] i_sq_db_inflight,
    input logic i_sq_db_taken,
    output logic o_del_mark_valid,
    input logic i_del_mark_ready,
    output qidx_t o_del_mark,
    input logic i_del_passed_valid,
    input qidx_t i_del_passed,
    output logic o_sq_outst_rd_valid,
    output qidx_t o_sq_outst_rd_qidx,
    input logic i_sq_outst_rd_data,

    // drained SQs back to the control engine
    output logic  o_fin_valid,
    output qidx_t o_fin_qidx,
    input  logic  i_fin_ack
);

  // Every deleting SQ sits in at most one of these queues at a time, so none
  // of them can overflow at the size of the I/O pool.
  localparam int DEPTH = NUM_IOQ;

  logic                   idle_push;
  logic                   idle_in_ready;
  logic                   idle_valid;
  qidx_t                  idle_qidx;
  logic                   idle_pop;
  logic                   mark_valid_r;
  qidx_t                  mark_qidx_r;
  logic  [DB_COUNT_W-1:0] mark_wait_r;
  logic                   mark_fire;
  logic                   passed_push;
  logic                   passed_in_ready;
  logic                   passed_valid;
  qidx_t                  passed_qidx;
  logic                   passed_pop;
  logic                   retry_push;
  logic                   retry_in_ready;
  logic                   retry_valid;
  qidx_t                  retry_qidx;
  logic                   retry_pop;
  logic                   fin_push;
  logic                   fin_in_ready;

  logic                   turn_retry_r;
  logic                   poll_valid_r;
  qidx_t                  poll_qidx_r;
  logic  [LOOKUP_LAT-1:0] pipe_valid_r;
  qidx_t                  pipe_qidx_r     [LOOKUP_LAT];
  logic                   result_valid;
  qidx_t                  result_qidx;

  // pulses for SQs that are not being deleted are ignored
  assign idle_push = i_sq_idle_valid && 32'(i_sq_idle) < QSLOTS && i_sq_deleting[i_sq_idle];
  assign passed_push = i_del_passed_valid && 32'(i_del_passed) < QSLOTS
      && i_sq_deleting[i_del_passed];

  // idle SQs wait here for their delete marker
  ocn_fifo_ram #(
      .WIDTH($bits(qidx_t)),
      .DEPTH(DEPTH)
  ) u_idle_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (idle_push),
      .o_in_ready (idle_in_ready),
      .i_in_data  (i_sq_idle),
      .o_out_valid(idle_valid),
      .i_out_ready(idle_pop),
      .o_out_data (idle_qidx),
      .o_count    ()
  );

  // The marker waits for every tail doorbell in flight when its SQ leaves the
  // idle queue. Those include every doorbell of the SQ, because the register
  // unit forwards none once the SQ is marked deleting, and the path keeps
  // doorbell order, so a count of notifies taken is enough.
  assign mark_fire = mark_valid_r && mark_wait_r == '0 && i_del_mark_ready;
  assign idle_pop  = idle_valid && (!mark_valid_r || mark_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
      mark_wait_r  <= '0;
    end else begin
      if (idle_pop) begin
        mark_valid_r <= 1'b1;
        mark_wait_r  <= i_sq_db_inflight - DB_COUNT_W'(i_sq_db_taken);
      end else begin
        if (mark_fire) begin
          mark_valid_r <= 1'b0;
        end
        if (mark_valid_r && i_sq_db_taken && mark_wait_r != '0) begin
          mark_wait_r <= mark_wait_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (idle_pop) begin
      mark_qidx_r <= idle_qidx;
    end
  end

  assign o_del_mark_valid = mark_valid_r && mark_wait_r == '0;
  assign o_del_mark = mark_qidx_r;

  // SQs whose marker has left the parser, and SQs polled with commands left
  ocn_fifo_ram #(
      .WIDTH($bits(qidx_t)),
      .DEPTH(DEPTH)
  ) u_passed_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (passed_push),
      .o_in_ready (passed_in_ready),
      .i_in_data  (i_del_passed),
      .o_out_valid(passed_valid),
      .i_out_ready(passed_pop),
      .o_out_data (passed_qidx),
      .o_count    ()
  );

  ocn_fifo_ram #(
      .WIDTH($bits(qidx_t)),
      .DEPTH(DEPTH)
  ) u_retry_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (retry_push),
      .o_in_ready (retry_in_ready),
      .i_in_data  (result_qidx),
      .o_out_valid(retry_valid),
      .i_out_ready(retry_pop),
      .o_out_data (retry_qidx),
      .o_count    ()
  );

  // one outstanding count lookup per cycle, new SQs and retries in turn
  assign retry_pop  = retry_valid && (!passed_valid || turn_retry_r);
  assign passed_pop = passed_valid && !retry_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_retry_r <= 1'b0;
      poll_valid_r <= 1'b0;
      pipe_valid_r <= '0;
    end else begin
      if (passed_pop || retry_pop) begin
        turn_retry_r <= passed_pop;
      end
      poll_valid_r <= passed_pop || retry_pop;
      pipe_valid_r <= {pipe_valid_r[LOOKUP_LAT-2:0], poll_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (passed_pop || retry_pop) begin
      poll_qidx_r <= retry_pop ? retry_qidx : passed_qidx;
    end
    pipe_qidx_r[0] <= poll_qidx_r;
    for (int stage = 1; stage < LOOKUP_LAT; stage++) begin
      pipe_qidx_r[stage] <= pipe_qidx_r[stage-1];
    end
  end

  assign o_sq_outst_rd_valid = poll_valid_r;
  assign o_sq_outst_rd_qidx = poll_qidx_r;

  assign result_valid = pipe_valid_r[LOOKUP_LAT-1];
  assign result_qidx = pipe_qidx_r[LOOKUP_LAT-1];
  assign fin_push = result_valid && i_sq_outst_rd_data;
  assign retry_push = result_valid && !i_sq_outst_rd_data;

  // drained SQs wait for the control engine
  ocn_fifo_ram #(
      .WIDTH($bits(qidx_t)),
      .DEPTH(DEPTH)
  ) u_fin_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (fin_push),
      .o_in_ready (fin_in_ready),
      .i_in_data  (result_qidx),
      .o_out_valid(o_fin_valid),
      .i_out_ready(i_fin_ack),
      .o_out_data (o_fin_qidx),
      .o_count    ()
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_del_mark_valid && !i_del_mark_ready |=> o_del_mark_valid && $stable(
      o_del_mark
  ))
  else $error("ocn_qctx_del: del_mark changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sq_db_taken |-> i_sq_db_inflight != '0)
  else $error("ocn_qctx_del: doorbell notify taken with none in flight");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_valid_r && mark_wait_r != '0 |-> mark_wait_r <= i_sq_db_inflight)
  else $error("ocn_qctx_del: marker waits for more doorbells than are in flight");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_push |-> idle_in_ready)
  else $error("ocn_qctx_del: idle queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_push |-> passed_in_ready)
  else $error("ocn_qctx_del: passed queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry_push |-> retry_in_ready)
  else $error("ocn_qctx_del: retry queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fin_push |-> fin_in_ready)
  else $error("ocn_qctx_del: finish queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fin_ack |-> o_fin_valid)
  else $error("ocn_qctx_del: finish taken while empty");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_push |-> !is_admin_qidx(i_sq_idle))
  else $error("ocn_qctx_del: admin SQ in a delete");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_del_passed_valid |-> passed_push)
  else $error("ocn_qctx_del: del_passed for an SQ not being deleted");
`endif

endmodule
