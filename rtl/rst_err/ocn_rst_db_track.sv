module ocn_rst_db_track
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // doorbells forwarded by the register unit, bit 0 tail and bit 1 head
    input logic  [1:0] i_pass_valid,
    input func_t       i_pass_func,

    // tail notify taken by the arbiter, head doorbell taken by the completion engine
    input logic i_sq_done_valid,
    input logic i_cq_done_valid,

    output logic [FUNCS-1:0] o_idle,
    output logic [DB_COUNT_W-1:0] o_sq_inflight
);

  // The tail path holds at most 14 doorbells (8 queued in the register unit,
  // 2 at the fetch engine input and 4 notifies) and the head path at most 10,
  // so an order queue of 16 never fills.
  localparam int ORDER_DEPTH = DB_ORDER_DEPTH;
  localparam int COUNT_W = 5;

  logic  sq_order_ready;
  logic  sq_order_valid;
  func_t sq_order_func;
  logic  cq_order_ready;
  logic  cq_order_valid;
  func_t cq_order_func;

  // function of each doorbell in path order
  ocn_fifo #(
      .WIDTH($bits(func_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_sq_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_pass_valid[0]),
      .o_in_ready (sq_order_ready),
      .i_in_data  (i_pass_func),
      .o_out_valid(sq_order_valid),
      .i_out_ready(i_sq_done_valid),
      .o_out_data (sq_order_func),
      .o_count    (o_sq_inflight)
  );

  ocn_fifo #(
      .WIDTH($bits(func_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_cq_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_pass_valid[1]),
      .o_in_ready (cq_order_ready),
      .i_in_data  (i_pass_func),
      .o_out_valid(cq_order_valid),
      .i_out_ready(i_cq_done_valid),
      .o_out_data (cq_order_func),
      .o_count    ()
  );

  // doorbells in flight per function
  ocn_host_outstanding #(
      .FUNCS  (FUNCS),
      .INCS   (2),
      .DECS   (2),
      .COUNT_W(COUNT_W)
  ) u_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_inc_valid(i_pass_valid),
      .i_inc_func ({i_pass_func, i_pass_func}),
      .i_dec_valid({i_cq_done_valid, i_sq_done_valid}),
      .i_dec_func ({cq_order_func, sq_order_func}),
      .o_idle     (o_idle)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_valid[0] |-> sq_order_ready)
  else $error("ocn_rst_db_track: tail doorbell order queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_valid[1] |-> cq_order_ready)
  else $error("ocn_rst_db_track: head doorbell order queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sq_done_valid |-> sq_order_valid)
  else $error("ocn_rst_db_track: tail notify without a doorbell");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cq_done_valid |-> cq_order_valid)
  else $error("ocn_rst_db_track: head doorbell taken without one forwarded");
`endif

endmodule
