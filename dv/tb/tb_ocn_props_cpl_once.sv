module tb_ocn_props_cpl_once
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     cpl_take,
    input cpl_req_t                 cpl,
    input logic                     queue_cqe,
    input tag_t                     queue_tag,
    input qidx_t                    queue_cq,
    input logic                     w_take,
    input wr_beat_t                 w,
    input logic                     release_take,
    input cpl_release_t             rel,
    input logic         [FUNCS-1:0] func_rst
);

  logic [NUM_TAG-1:0] req_r;
  logic [NUM_TAG-1:0] cqe_r;
  func_t req_func_r[NUM_TAG];
  qidx_t req_cq_r[NUM_TAG];
  cid_t req_cid_r[NUM_TAG];
  longint req_cycle_r[NUM_TAG];
  longint cycle_r;
  longint rst_on_r[FUNCS];
  longint rst_off_r[FUNCS];
  tag_t w_q[$];
  tag_t w_tag;
  cid_t w_cid;
  logic rel_rst_any;
  logic w_rst_all;

  // CQEs leave on W in the order they were queued
  assign w_tag = (w_q.size() != 0) ? w_q[0] : '0;
  assign w_cid = w.strb[0] ? w.data[96+:16] : w.data[128+96+:16];
  assign rel_rst_any = func_rst[req_func_r[rel.tag]]
      || rst_on_r[req_func_r[rel.tag]] >= req_cycle_r[rel.tag];
  assign w_rst_all = func_rst[req_func_r[w_tag]]
      && rst_off_r[req_func_r[w_tag]] < req_cycle_r[w_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r   <= '0;
      cycle_r <= 0;
      w_q.delete();
      for (int f = 0; f < FUNCS; f++) begin
        rst_on_r[f]  <= -1;
        rst_off_r[f] <= -1;
      end
    end else begin
      cycle_r <= cycle_r + 1;
      for (int f = 0; f < FUNCS; f++) begin
        if (func_rst[f]) begin
          rst_on_r[f] <= cycle_r;
        end else begin
          rst_off_r[f] <= cycle_r;
        end
      end
      if (w_take && w_q.size() != 0) begin
        void'(w_q.pop_front());
      end
      if (queue_cqe) begin
        w_q.push_back(queue_tag);
      end
      if (w_take) begin
        cqe_r[w_tag] <= 1'b1;
      end
      if (release_take) begin
        req_r[rel.tag] <= 1'b0;
      end
      if (cpl_take) begin
        req_r[cpl.tag] <= 1'b1;
        cqe_r[cpl.tag] <= 1'b0;
        req_func_r[cpl.tag] <= cpl.ctx.func;
        req_cq_r[cpl.tag] <= cpl.ctx.cqidx;
        req_cid_r[cpl.tag] <= cpl.ctx.cid;
        req_cycle_r[cpl.tag] <= cycle_r;
      end
    end
  end

  // one CQE at most, on the CQ of the request
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_cqe |-> req_r[queue_tag] && queue_cq == req_cq_r[queue_tag])
  else
    $error(
        "tb_ocn_props_cpl_once: CQE of tag %0d queued for the wrong CQ or no request", queue_tag
    );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_take |-> w_q.size() != 0 && req_r[w_tag] && !cqe_r[w_tag] && w_cid == req_cid_r[w_tag])
  else $error("tb_ocn_props_cpl_once: second or foreign CQE for tag %0d", w_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_take |-> !w_rst_all)
  else $error("tb_ocn_props_cpl_once: CQE of tag %0d while its function stayed in reset", w_tag);

  // one release, posted after its CQE or discarded without one, and discarded
  // only while its function was in reset
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_take |-> req_r[rel.tag] && rel.posted == cqe_r[rel.tag] && (rel.posted || rel_rst_any))
  else $error("tb_ocn_props_cpl_once: release of tag %0d does not match its request", rel.tag);
endmodule

bind ocn_cpl tb_ocn_props_cpl_once #(
    .FUNCS(FUNCS)
) u_props_cpl_once (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .cpl_take    (i_cpl_req_valid && o_cpl_req_ready),
    .cpl         (i_cpl_req),
    .queue_cqe   (s3_cqe_r),
    .queue_tag   (s3_tag_r),
    .queue_cq    (s3_cq_r),
    .w_take      (o_cqe_w_valid && i_cqe_w_ready),
    .w           (o_cqe_w),
    .release_take(o_cpl_release_valid && i_cpl_release_ready),
    .rel         (o_cpl_release),
    .func_rst    (i_func_rst)
);
