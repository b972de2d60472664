module ocn_cpl_out
  import ocn_pkg::*;
  import ocn_cpl_pkg::*;
#(
    parameter int CQE_DEPTH  = 8,
    parameter int PEND_DEPTH = 32,
    parameter int REL_DEPTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // from the last pipeline stage, pushed against the counts
    input  logic                                 i_cqe_valid,
    input  cqe_out_t                             i_cqe,
    input  cpl_pend_t                            i_pend,
    input  logic                                 i_rel_valid,
    input  tag_t                                 i_rel_tag,
    output logic      [ $clog2(CQE_DEPTH+1)-1:0] o_cqe_count,
    output logic      [$clog2(PEND_DEPTH+1)-1:0] o_pend_count,
    output logic      [ $clog2(REL_DEPTH+1)-1:0] o_rel_count,

    // host write port
    output logic      o_cqe_aw_valid,
    input  logic      i_cqe_aw_ready,
    output host_req_t o_cqe_aw,
    output logic      o_cqe_w_valid,
    input  logic      i_cqe_w_ready,
    output wr_beat_t  o_cqe_w,
    input  logic      i_cqe_b_valid,
    output logic      o_cqe_b_ready,
    input  logic      i_cqe_b,

    // tag release, interrupt notice and fatal status
    output logic         o_cpl_release_valid,
    input  logic         i_cpl_release_ready,
    output cpl_release_t o_cpl_release,
    output logic         o_intr_evt_valid,
    input  logic         i_intr_evt_ready,
    output intr_evt_t    o_intr_evt,
    output logic         o_intr_push_valid,
    output func_t        o_intr_push_func,
    output logic         o_cpl_fatal_valid,
    output func_t        o_cpl_fatal,
    output qid_t         o_cpl_fatal_qid
);

  localparam int PTR_W = $clog2(CQE_DEPTH);
  localparam int INTR_DEPTH = 3;
  localparam logic [BURST_LEN_W-1:0] CQE_BYTES = BURST_LEN_W'(16);

  // CQE ring: aw runs ahead of w, w frees the entry
  cqe_out_t               ring_r         [CQE_DEPTH];
  logic         [PTR_W:0] wr_ptr_r;
  logic         [PTR_W:0] aw_ptr_r;
  logic         [PTR_W:0] w_ptr_r;
  haddr_t                 aw_addr;
  func_t                  aw_func;
  logic                   w_high;
  cqe_t                   w_cqe;
  logic                   aw_take;
  logic                   w_take;

  // responses
  logic                   pend_in_ready;
  logic                   pend_valid;
  cpl_pend_t              pend_head;
  logic                   b_take;
  logic                   rel_b_ready;
  logic                   rel_b_valid;
  cpl_release_t           rel_b;
  logic                   intr_ready;
  logic                   intr_push_r;
  intr_evt_t              intr_in_r;
  logic         [    1:0] intr_count;
  cpl_release_t           rel_b_in;
  intr_evt_t              intr_in;
  logic                   fatal_valid_r;
  func_t                  fatal_func_r;
  qid_t                   fatal_qid_r;

  // releases without a CQE
  logic                   rel_s_ready;
  logic                   rel_s_valid;
  cpl_release_t           rel_s;
  cpl_release_t           rel_s_in;
  logic         [    1:0] rel_req;
  logic                   rel_pick_valid;
  logic         [    1:0] rel_grant;
  logic         [    0:0] rel_index;
  logic                   rel_out_ready;
  logic                   rel_take;

  assign o_cqe_count = ($clog2(CQE_DEPTH + 1))'(wr_ptr_r - w_ptr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      aw_ptr_r <= '0;
      w_ptr_r  <= '0;
    end else begin
      if (i_cqe_valid) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (aw_take) begin
        aw_ptr_r <= aw_ptr_r + 1'b1;
      end
      if (w_take) begin
        w_ptr_r <= w_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cqe_valid) begin
      ring_r[wr_ptr_r[PTR_W-1:0]] <= i_cqe;
    end
  end

  assign aw_addr = ring_r[aw_ptr_r[PTR_W-1:0]].addr;
  assign aw_func = ring_r[aw_ptr_r[PTR_W-1:0]].func;
  assign w_high = ring_r[w_ptr_r[PTR_W-1:0]].addr[4];
  assign w_cqe = ring_r[w_ptr_r[PTR_W-1:0]].cqe;

  assign o_cqe_aw_valid = aw_ptr_r != wr_ptr_r;
  assign aw_take = o_cqe_aw_valid && i_cqe_aw_ready;
  assign o_cqe_aw.addr = aw_addr;
  assign o_cqe_aw.length = CQE_BYTES;
  assign o_cqe_aw.func = aw_func;

  // a beat goes out only after its aw was taken
  assign o_cqe_w_valid = w_ptr_r != aw_ptr_r;
  assign w_take = o_cqe_w_valid && i_cqe_w_ready;
  assign o_cqe_w.data = w_high ? {w_cqe, 128'd0} : {128'd0, w_cqe};
  assign o_cqe_w.strb = w_high ? {16'hffff, 16'd0} : {16'd0, 16'hffff};
  assign o_cqe_w.last = 1'b1;

  // response order follows the ring
  ocn_fifo_ram #(
      .WIDTH($bits(cpl_pend_t)),
      .DEPTH(PEND_DEPTH)
  ) u_pend (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_cqe_valid),
      .o_in_ready (pend_in_ready),
      .i_in_data  (i_pend),
      .o_out_valid(pend_valid),
      .i_out_ready(b_take),
      .o_out_data (pend_head),
      .o_count    (o_pend_count)
  );

  // An error response still frees the tag, as a posted CQE without an interrupt.
  assign o_cqe_b_ready = rel_b_ready && intr_ready;
  assign b_take = i_cqe_b_valid && o_cqe_b_ready;
  assign rel_b_in.tag = pend_head.tag;
  assign rel_b_in.posted = 1'b1;
  assign intr_in.vector = pend_head.vector;
  assign intr_in.func = pend_head.func;
  assign intr_in.admin = pend_head.admin;

  // The interrupt notice leaves through a flop, which the queue keeps room
  // for, so the B handshake stays off the notice port.
  assign intr_ready = 32'(intr_count) + 32'(intr_push_r) < INTR_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intr_push_r <= 1'b0;
    end else begin
      intr_push_r <= b_take && !i_cqe_b && pend_head.ien;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_take) begin
      intr_in_r <= intr_in;
    end
  end

  assign o_intr_push_valid = intr_push_r;
  assign o_intr_push_func  = intr_in_r.func;

  ocn_fifo #(
      .WIDTH($bits(cpl_release_t)),
      .DEPTH(2)
  ) u_rel_b (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (b_take),
      .o_in_ready (rel_b_ready),
      .i_in_data  (rel_b_in),
      .o_out_valid(rel_b_valid),
      .i_out_ready(rel_take && rel_grant[0]),
      .o_out_data (rel_b),
      .o_count    ()
  );

  ocn_fifo #(
      .WIDTH($bits(intr_evt_t)),
      .DEPTH(INTR_DEPTH)
  ) u_intr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (intr_push_r),
      .o_in_ready (),
      .i_in_data  (intr_in_r),
      .o_out_valid(o_intr_evt_valid),
      .i_out_ready(i_intr_evt_ready),
      .o_out_data (o_intr_evt),
      .o_count    (intr_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fatal_valid_r <= 1'b0;
    end else begin
      fatal_valid_r <= b_take && i_cqe_b;
    end
  end

  always_ff @(posedge i_clk) begin
    fatal_func_r <= pend_head.func;
    fatal_qid_r  <= pend_head.qid;
  end

  assign o_cpl_fatal_valid = fatal_valid_r;
  assign o_cpl_fatal = fatal_func_r;
  assign o_cpl_fatal_qid = fatal_qid_r;

  // releases: after the response, or at once without a CQE
  assign rel_s_in.tag = i_rel_tag;
  assign rel_s_in.posted = 1'b0;

  ocn_fifo #(
      .WIDTH($bits(cpl_release_t)),
      .DEPTH(REL_DEPTH)
  ) u_rel_s (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_rel_valid),
      .o_in_ready (rel_s_ready),
      .i_in_data  (rel_s_in),
      .o_out_valid(rel_s_valid),
      .i_out_ready(rel_take && rel_grant[1]),
      .o_out_data (rel_s),
      .o_count    (o_rel_count)
  );

  assign rel_req = {rel_s_valid, rel_b_valid};

  ocn_rr_pick #(
      .N(2)
  ) u_rel_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rel_req),
      .i_advance(rel_take),
      .o_valid  (rel_pick_valid),
      .o_grant  (rel_grant),
      .o_index  (rel_index)
  );

  assign rel_take = rel_pick_valid && rel_out_ready;

  ocn_skid #(
      .WIDTH($bits(cpl_release_t))
  ) u_rel_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (rel_take),
      .o_in_ready (rel_out_ready),
      .i_in_data  (rel_index[0] ? rel_s : rel_b),
      .o_out_valid(o_cpl_release_valid),
      .i_out_ready(i_cpl_release_ready),
      .o_out_data (o_cpl_release)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cqe_valid |-> o_cqe_count < ($clog2(
      CQE_DEPTH + 1
  ))'(CQE_DEPTH) && pend_in_ready)
  else $error("ocn_cpl_out: CQE queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_valid |-> rel_s_ready)
  else $error("ocn_cpl_out: release queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) intr_push_r |-> 32'(intr_count) < INTR_DEPTH)
  else $error("ocn_cpl_out: interrupt notice queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cqe_b_valid |-> pend_valid)
  else $error("ocn_cpl_out: CQE response without a write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cqe_aw_valid && !i_cqe_aw_ready |=> o_cqe_aw_valid && $stable(
      o_cqe_aw
  ))
  else $error("ocn_cpl_out: aw changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cqe_w_valid && !i_cqe_w_ready |=> o_cqe_w_valid && $stable(
      o_cqe_w
  ))
  else $error("ocn_cpl_out: w changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_release_valid && !i_cpl_release_ready |=> o_cpl_release_valid && $stable(
      o_cpl_release
  ))
  else $error("ocn_cpl_out: release changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_intr_evt_valid && !i_intr_evt_ready |=> o_intr_evt_valid && $stable(
      o_intr_evt
  ))
  else $error("ocn_cpl_out: interrupt notice changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(o_pend_count) >= 32'(o_cqe_count) && (aw_ptr_r - w_ptr_r) <= (wr_ptr_r - w_ptr_r))
  else $error("ocn_cpl_out: ring pointers out of order");
`endif

endmodule
