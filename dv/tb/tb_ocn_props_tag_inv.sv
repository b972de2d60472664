`timescale 1ns / 1ps

module tb_ocn_props_tag_inv
  import ocn_pkg::*;
  import ocn_tag_pool_pkg::*;
#(
    parameter int OUT_DEPTH = 8
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         o_free_tag_valid,
    input logic         i_free_tag_ready,
    input tag_t         o_free_tag,
    input logic         i_tag_alloc_valid,
    input logic         o_tag_alloc_ready,
    input tag_alloc_t   i_tag_alloc,
    input logic         o_xfer_valid,
    input logic         i_xfer_ready,
    input xfer_t        o_xfer,
    input logic         i_xfer_end_valid,
    input logic         o_xfer_end_ready,
    input xfer_end_t    i_xfer_end,
    input logic         o_cpl_req_valid,
    input logic         i_cpl_req_ready,
    input cpl_req_t     o_cpl_req,
    input logic         i_cpl_release_valid,
    input logic         o_cpl_release_ready,
    input cpl_release_t i_cpl_release,

    // pipeline and history
    input logic       p1_valid_r,
    input event_t     p1_r,
    input logic       p1_seen_r,
    input tag_info_t  p1_info_r,
    input tag_t       p1_state_tag_r,
    input tag_t       p1_info_tag_r,
    input tag_t       p1_words_tag_r,
    input tag_t       p1_ctx_tag_r,
    input logic       p2_valid_r,
    input event_t     p2_r,
    input logic       p2_known_r,
    input tag_info_t  p2_info_r,
    input logic       p2_fwd1,
    input logic       p2_fwd2,
    input logic       p2_fwd3,
    input tag_state_t state_ram,
    input tag_info_t  info_ram,
    input logic       p3_valid_r,
    input event_t     p3_r,
    input logic       p3_known_r,
    input tag_info_t  p3_info_r,
    input tag_t       p3_words_tag_r,
    input tag_state_t cur,
    input logic       hist1_valid_r,
    input tag_t       hist1_tag_r,
    input tag_state_t hist1_state_r,
    input logic       hist2_valid_r,
    input tag_t       hist2_tag_r,
    input tag_state_t hist2_state_r,
    input logic       p4_cpl_r,
    input cpl_req_t   p4_cpl_data_r,
    input logic       p4_xfer_r,
    input logic       p4_free_r,
    input tag_t       p4_tag_r,
    input tag_state_t state_mem     [NUM_TAG],
    input tag_info_t  info_mem      [NUM_TAG],

    // output queues, free list and input skids
    input logic         [$clog2(OUT_DEPTH+1)-1:0] cpl_count,
    input logic         [  $clog2(OUT_DEPTH)-1:0] cpl_wr_ptr,
    input logic         [  $clog2(OUT_DEPTH)-1:0] cpl_rd_ptr,
    input cpl_req_t                               cpl_mem        [OUT_DEPTH],
    input logic         [$clog2(OUT_DEPTH+1)-1:0] xfer_count,
    input logic         [  $clog2(OUT_DEPTH)-1:0] xfer_wr_ptr,
    input logic         [  $clog2(OUT_DEPTH)-1:0] xfer_rd_ptr,
    input xfer_t                                  xfer_mem       [OUT_DEPTH],
    input logic         [                TAG_W:0] next_r,
    input logic         [                TAG_W:0] alloc_mark,
    input logic         [  $clog2(NUM_TAG+1)-1:0] free_count,
    input logic         [  $clog2(NUM_TAG+1)-1:0] free_ram_count,
    input logic         [              TAG_W-1:0] free_wr_ptr,
    input logic         [              TAG_W-1:0] free_ram_wr_ptr,
    input logic         [              TAG_W-1:0] free_rd_ptr,
    input logic                                   free_rd_pending,
    input tag_t                                   free_rd_data,
    input logic                                   free_head_valid,
    input tag_t                                   free_head,
    input logic                                   free_next_valid,
    input tag_t                                   free_next,
    input tag_t                                   free_mem       [  NUM_TAG],
    input logic                                   rel_out_valid,
    input cpl_release_t                           rel_out,
    input logic                                   rel_skid_valid,
    input cpl_release_t                           rel_skid,
    input logic                                   end_out_valid,
    input xfer_end_t                              end_out,
    input logic                                   end_skid_valid,
    input xfer_end_t                              end_skid
);

  localparam int PTR_W = $clog2(OUT_DEPTH);
  localparam int CNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    TS_FREE,
    TS_TAKEN,
    TS_OPEN,
    TS_DROPPED,
    TS_CPL_OUT,
    TS_RELEASED
  } tag_phase_e;

  logic take;
  logic alloc;
  logic cpl_take;
  logic release_take;
  logic xfer_take;
  logic end_take;

  assign take = o_free_tag_valid && i_free_tag_ready;
  assign alloc = i_tag_alloc_valid && o_tag_alloc_ready;
  assign cpl_take = o_cpl_req_valid && i_cpl_req_ready;
  assign release_take = i_cpl_release_valid && o_cpl_release_ready;
  assign xfer_take = o_xfer_valid && i_xfer_ready;
  assign end_take = i_xfer_end_valid && o_xfer_end_ready;

  // reference phase and context of every tag
  tag_phase_e                 phase_r  [NUM_TAG];
  tag_cpl_ctx_t               ctx_r    [NUM_TAG];
  logic         [NUM_TAG-1:0] moving_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TAG; t++) phase_r[t] <= TS_FREE;
      moving_r <= '0;
    end else begin
      if (take) phase_r[o_free_tag] <= TS_TAKEN;
      if (alloc) begin
        phase_r[i_tag_alloc.tag] <= (i_tag_alloc.kind inside {TA_DISPATCH, TA_ERROR}) ?
            TS_OPEN : TS_DROPPED;
        ctx_r[i_tag_alloc.tag] <= i_tag_alloc.cpl;
      end
      if (cpl_take) phase_r[o_cpl_req.tag] <= TS_CPL_OUT;
      if (release_take) phase_r[i_cpl_release.tag] <= TS_RELEASED;
      if (p4_free_r) phase_r[p4_tag_r] <= TS_FREE;
      if (xfer_take) moving_r[o_xfer.tag] <= 1'b1;
      if (end_take) moving_r[i_xfer_end.tag] <= 1'b0;
    end
  end

  // queue bookkeeping
  int cpl_pushers;
  int xfer_pushers;

  function automatic logic cpl_pusher(event_t ev);
    return ev.kind inside {EV_CPL, EV_END} || (ev.kind == EV_ALLOC && ev.akind == TA_ERROR);
  endfunction

  always_comb begin
    cpl_pushers  = int'(p4_cpl_r);
    xfer_pushers = int'(p4_xfer_r);
    if (p1_valid_r && cpl_pusher(p1_r)) cpl_pushers++;
    if (p2_valid_r && cpl_pusher(p2_r)) cpl_pushers++;
    if (p3_valid_r && cpl_pusher(p3_r)) cpl_pushers++;
    if (p1_valid_r && p1_r.kind == EV_XFER) xfer_pushers++;
    if (p2_valid_r && p2_r.kind == EV_XFER) xfer_pushers++;
    if (p3_valid_r && p3_r.kind == EV_XFER) xfer_pushers++;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cpl_count <= CNT_W'(OUT_DEPTH) && PTR_W'(cpl_wr_ptr - cpl_rd_ptr) == cpl_count[PTR_W-1:0]
      && int'(cpl_count) + cpl_pushers <= OUT_DEPTH)
  else $error("tb_ocn_props_tag_inv: completion queue count out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xfer_count <= CNT_W'(OUT_DEPTH) && PTR_W'(xfer_wr_ptr - xfer_rd_ptr) == xfer_count[PTR_W-1:0]
      && int'(xfer_count) + xfer_pushers <= OUT_DEPTH)
  else $error("tb_ocn_props_tag_inv: transfer queue count out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count == free_ram_count + $bits(
      free_count
  )'(free_rd_pending) + $bits(
      free_count
  )'(free_head_valid) + $bits(
      free_count
  )'(free_next_valid) && (!free_next_valid || free_head_valid) &&
      !(free_rd_pending && free_head_valid && free_next_valid) && free_ram_wr_ptr == free_wr_ptr &&
      TAG_W'(free_wr_ptr - free_rd_ptr) == TAG_W'(free_ram_count))
  else $error("tb_ocn_props_tag_inv: free list count out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!rel_skid_valid || rel_out_valid) && (!end_skid_valid || end_out_valid)
      && next_r <= (TAG_W + 1)'(NUM_TAG) && alloc_mark <= next_r)
  else $error("tb_ocn_props_tag_inv: skid or tag counter out of step");

  // latest state word of a tag
  function automatic tag_state_t eff(tag_t t);
    return (hist1_valid_r && hist1_tag_r == t) ? hist1_state_r : state_mem[t];
  endfunction

  function automatic int stage_count(tag_t t, ev_kind_e kind);
    int n = 0;
    if (p1_valid_r && p1_r.kind == kind && p1_r.tag == t) n++;
    if (p2_valid_r && p2_r.kind == kind && p2_r.tag == t) n++;
    if (p3_valid_r && p3_r.kind == kind && p3_r.tag == t) n++;
    return n;
  endfunction

  function automatic int cpl_occ(tag_t t);
    int n = int'(p4_cpl_r && p4_tag_r == t);
    for (int i = 0; i < OUT_DEPTH; i++) begin
      if (CNT_W'(i) < cpl_count && cpl_mem[PTR_W'(cpl_rd_ptr+PTR_W'(i))].tag == t) n++;
    end
    return n;
  endfunction

  function automatic int xfer_occ(tag_t t);
    int n = int'(p4_xfer_r && p4_tag_r == t);
    for (int i = 0; i < OUT_DEPTH; i++) begin
      if (CNT_W'(i) < xfer_count && xfer_mem[PTR_W'(xfer_rd_ptr+PTR_W'(i))].tag == t) n++;
    end
    return n;
  endfunction

  function automatic int free_occ(tag_t t);
    int n = 0;
    if (free_head_valid && free_head == t) n++;
    if (free_next_valid && free_next == t) n++;
    if (free_rd_pending && free_rd_data == t) n++;
    for (int i = 0; i < NUM_TAG; i++) begin
      if (i < int'(free_ram_count) && free_mem[TAG_W'(free_rd_ptr+TAG_W'(i))] == t) n++;
    end
    return n;
  endfunction

  // The invariants of the unbounded tag pool proofs, checked for every tag
  // that an event names in the cycle. They scan queues, so they are immediate
  // assertions in a clocked block.
  function automatic void check_tag(tag_t t);
    tag_state_t s = eff(t);
    int rel_fly = stage_count(
        t, EV_REL
    ) + int'(rel_out_valid && rel_out.tag == t) + int'(rel_skid_valid && rel_skid.tag == t);
    int end_fly = stage_count(
        t, EV_END
    ) + int'(end_out_valid && end_out.tag == t) + int'(end_skid_valid && end_skid.tag == t);
    int alloc_fly = stage_count(t, EV_ALLOC);
    int cpl_n = cpl_occ(t);
    int moves = xfer_occ(t) + int'(moving_r[t]) + end_fly;
    logic freeing = p4_free_r && p4_tag_r == t;

    assert (cpl_n <= 1 && moves <= 1 && rel_fly <= 1 && alloc_fly <= 1)
    else $error("tb_ocn_props_tag_inv: tag %0d held twice in a queue", t);
    if ({1'b0, t} >= alloc_mark) begin
      assert ((phase_r[t] == TS_FREE || phase_r[t] == TS_TAKEN) && cpl_n == 0 && moves == 0
          && rel_fly == 0 && alloc_fly == 0 && !freeing)
      else $error("tb_ocn_props_tag_inv: tag %0d in use before its first allocation", t);
    end else if (alloc_fly != 0) begin
      assert (moves == 0 && cpl_n == 0 && rel_fly == 0 && !freeing)
      else $error("tb_ocn_props_tag_inv: tag %0d in use while being allocated", t);
    end else begin
      assert ((s.phase != PH_HELD || s.active)
          && (!s.active || s.phase == PH_DISP || s.phase == PH_HELD)
          && ((moves == 1) == s.active))
      else $error("tb_ocn_props_tag_inv: tag %0d active flag out of step", t);
      unique case (phase_r[t])
        TS_FREE, TS_TAKEN:
        assert (s.phase == PH_FREE && cpl_n == 0 && rel_fly == 0 && !freeing)
        else $error("tb_ocn_props_tag_inv: free tag %0d in use", t);
        TS_OPEN:
        assert (rel_fly == 0 && s.phase != PH_FREE && !freeing
            && ((cpl_n == 1) == (s.phase == PH_DONE || s.phase == PH_HWCPL)))
        else $error("tb_ocn_props_tag_inv: open tag %0d out of step", t);
        TS_DROPPED:
        assert (cpl_n == 0 && rel_fly == 0 && s.phase == PH_FREE && freeing)
        else $error("tb_ocn_props_tag_inv: dropped tag %0d out of step", t);
        TS_CPL_OUT:
        assert ((s.phase == PH_DONE || s.phase == PH_HWCPL) && cpl_n == 0 && rel_fly == 0
            && !freeing)
        else $error("tb_ocn_props_tag_inv: completing tag %0d out of step", t);
        TS_RELEASED:
        assert (cpl_n == 0 && (rel_fly == 1 ? (s.phase == PH_DONE || s.phase == PH_HWCPL)
            && !freeing : s.phase == PH_FREE && freeing))
        else $error("tb_ocn_props_tag_inv: released tag %0d out of step", t);
        default: ;
      endcase
      if (phase_r[t] != TS_FREE && phase_r[t] != TS_TAKEN) begin
        assert (info_mem[t].cpl == ctx_r[t])
        else $error("tb_ocn_props_tag_inv: tag %0d context changed in the info RAM", t);
      end
    end
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (p3_valid_r && p3_r.kind != EV_QB) check_tag(p3_r.tag);
      if (p4_free_r || p4_cpl_r || p4_xfer_r) check_tag(p4_tag_r);
      if (o_cpl_req_valid) check_tag(o_cpl_req.tag);
      if (o_xfer_valid) check_tag(o_xfer.tag);
      if (take) begin
        check_tag(o_free_tag);
        assert ({1'b0, o_free_tag} >= next_r || free_occ(o_free_tag) == 1)
        else
          $error(
              "tb_ocn_props_tag_inv: tag %0d handed out while not in the free list once", o_free_tag
          );
      end
      if (alloc) check_tag(i_tag_alloc.tag);
    end
  end

  // the forwarded state word, the known mark and the completion context on
  // their way through the pipeline
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && p3_r.kind != EV_QB && p3_known_r |-> cur == eff(
      p3_r.tag
  ))
  else $error("tb_ocn_props_tag_inv: step saw a stale state word");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hist2_valid_r |-> state_mem[hist2_tag_r] == hist2_state_r)
  else $error("tb_ocn_props_tag_inv: state RAM missed a write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && p2_r.kind != EV_QB && !p2_fwd1 && !p2_fwd2 |->
      (p2_fwd3 ? hist2_state_r : state_ram) == state_mem[p2_r.tag])
  else $error("tb_ocn_props_tag_inv: state word read out of step with the RAM");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && !(p2_r.kind inside {EV_QB, EV_ALLOC}) |->
      (p2_known_r ? {1'b0, p2_r.tag} < alloc_mark : ({1'b0, p2_r.tag} >= alloc_mark
      || (p1_valid_r && p1_r.kind == EV_ALLOC && p1_r.tag == p2_r.tag && !p1_seen_r))))
  else $error("tb_ocn_props_tag_inv: known mark out of step in stage 2");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && !(p3_r.kind inside {EV_QB, EV_ALLOC}) |->
      (p3_known_r ? {1'b0, p3_r.tag} < alloc_mark : ({1'b0, p3_r.tag} >= alloc_mark
      || (p1_valid_r && p1_r.kind == EV_ALLOC && p1_r.tag == p3_r.tag && !p1_seen_r)
      || (p2_valid_r && p2_r.kind == EV_ALLOC && p2_r.tag == p3_r.tag && !p2_known_r))))
  else $error("tb_ocn_props_tag_inv: known mark out of step in stage 3");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_valid_r && p1_r.kind == EV_ALLOC |-> phase_r[p1_r.tag] == ((p1_r.akind inside
      {TA_DISPATCH, TA_ERROR}) ? TS_OPEN : TS_DROPPED) && p1_info_r.cpl == ctx_r[p1_r.tag]
      && (!p1_seen_r || eff(
      p1_r.tag
  ).phase == PH_FREE && !eff(
      p1_r.tag
  ).active))
  else $error("tb_ocn_props_tag_inv: allocation in stage 1 out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && p2_r.kind == EV_ALLOC |-> phase_r[p2_r.tag] == ((p2_r.akind inside
      {TA_DISPATCH, TA_ERROR}) ? TS_OPEN : TS_DROPPED) && p2_info_r.cpl == ctx_r[p2_r.tag]
      && {1'b0, p2_r.tag} < alloc_mark
      && (!p2_known_r || eff(
      p2_r.tag
  ).phase == PH_FREE && !eff(
      p2_r.tag
  ).active))
  else $error("tb_ocn_props_tag_inv: allocation in stage 2 out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && p3_r.kind == EV_ALLOC |-> phase_r[p3_r.tag] == ((p3_r.akind inside
      {TA_DISPATCH, TA_ERROR}) ? TS_OPEN : TS_DROPPED) && {1'b0, p3_r.tag} < alloc_mark
      && (!p3_known_r || eff(
      p3_r.tag
  ).phase == PH_FREE && !eff(
      p3_r.tag
  ).active))
  else $error("tb_ocn_props_tag_inv: allocation in stage 3 out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_valid_r |-> p1_state_tag_r == p1_r.tag && p1_info_tag_r == p1_r.tag
      && p1_words_tag_r == p1_r.tag && p1_ctx_tag_r == p1_r.tag)
  else $error("tb_ocn_props_tag_inv: RAM address copy out of step in stage 1");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r |-> p3_words_tag_r == p3_r.tag)
  else $error("tb_ocn_props_tag_inv: RAM address copy out of step in stage 3");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_valid_r && p1_r.kind == EV_ALLOC && !p1_seen_r |->
      !(p2_valid_r && p2_r.tag == p1_r.tag && p2_known_r)
      && !(p3_valid_r && p3_r.tag == p1_r.tag && p3_known_r))
  else $error("tb_ocn_props_tag_inv: event ahead of a first allocation marked known");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && p2_r.kind == EV_ALLOC && !p2_known_r |->
      !(p3_valid_r && p3_r.tag == p2_r.tag && p3_known_r))
  else $error("tb_ocn_props_tag_inv: event ahead of a first allocation marked known");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r && p2_r.kind != EV_ALLOC |-> info_ram == info_mem[p2_r.tag])
  else $error("tb_ocn_props_tag_inv: info word read out of step with the RAM");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_valid_r && p3_r.kind inside {EV_ALLOC, EV_CPL, EV_END} && phase_r[p3_r.tag] == TS_OPEN
      && !(p1_valid_r && p1_r.kind == EV_ALLOC && p1_r.tag == p3_r.tag)
      && !(p2_valid_r && p2_r.kind == EV_ALLOC && p2_r.tag == p3_r.tag)
      |-> p3_info_r.cpl == ctx_r[p3_r.tag])
  else $error("tb_ocn_props_tag_inv: step saw a stale completion context");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p4_cpl_r |-> p4_cpl_data_r.ctx == ctx_r[p4_tag_r])
  else $error("tb_ocn_props_tag_inv: completion queued with another context");

  // event kinds in range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!p1_valid_r || p1_r.kind <= EV_QB) && (!p2_valid_r || p2_r.kind <= EV_QB)
      && (!p3_valid_r || p3_r.kind <= EV_QB))
  else $error("tb_ocn_props_tag_inv: pipeline event of no known kind");

  // completion requests keep their context in the queue
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int i = 0; i < OUT_DEPTH; i++) begin
        if (CNT_W'(i) < cpl_count) begin
          assert (cpl_mem[PTR_W'(cpl_rd_ptr+PTR_W'(i))].ctx
              == ctx_r[cpl_mem[PTR_W'(cpl_rd_ptr+PTR_W'(i))].tag])
          else
            $error(
                "tb_ocn_props_tag_inv: tag %0d queued with another context",
                cpl_mem[PTR_W'(cpl_rd_ptr+PTR_W'(i))].tag
            );
        end
      end
    end
  end

  // the completion request carries the context written at allocation
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cpl_take |-> o_cpl_req.ctx == ctx_r[o_cpl_req.tag])
  else $error("tb_ocn_props_tag_inv: completion request with another context");

endmodule

bind ocn_tag_pool tb_ocn_props_tag_inv #(
    .OUT_DEPTH(OUT_DEPTH)
) u_props_tag_inv (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .o_free_tag_valid   (o_free_tag_valid),
    .i_free_tag_ready   (i_free_tag_ready),
    .o_free_tag         (o_free_tag),
    .i_tag_alloc_valid  (i_tag_alloc_valid),
    .o_tag_alloc_ready  (o_tag_alloc_ready),
    .i_tag_alloc        (i_tag_alloc),
    .o_xfer_valid       (o_xfer_valid),
    .i_xfer_ready       (i_xfer_ready),
    .o_xfer             (o_xfer),
    .i_xfer_end_valid   (i_xfer_end_valid),
    .o_xfer_end_ready   (o_xfer_end_ready),
    .i_xfer_end         (i_xfer_end),
    .o_cpl_req_valid    (o_cpl_req_valid),
    .i_cpl_req_ready    (i_cpl_req_ready),
    .o_cpl_req          (o_cpl_req),
    .i_cpl_release_valid(i_cpl_release_valid),
    .o_cpl_release_ready(o_cpl_release_ready),
    .i_cpl_release      (i_cpl_release),
    .p1_valid_r         (p1_valid_r),
    .p1_r               (p1_r),
    .p1_seen_r          (p1_seen_r),
    .p1_info_r          (p1_info_r),
    .p1_state_tag_r     (p1_state_tag_r),
    .p1_info_tag_r      (p1_info_tag_r),
    .p1_words_tag_r     (p1_words_tag_r),
    .p1_ctx_tag_r       (p1_ctx_tag_r),
    .p2_valid_r         (p2_valid_r),
    .p2_r               (p2_r),
    .p2_known_r         (p2_known_r),
    .p2_info_r          (p2_info_r),
    .p2_fwd1            (p2_fwd1),
    .p2_fwd2            (p2_fwd2),
    .p2_fwd3            (p2_fwd3),
    .state_ram          (state_ram),
    .info_ram           (info_ram),
    .p3_valid_r         (p3_valid_r),
    .p3_r               (p3_r),
    .p3_known_r         (p3_known_r),
    .p3_info_r          (p3_info_r),
    .p3_words_tag_r     (p3_words_tag_r),
    .cur                (cur),
    .hist1_valid_r      (hist1_valid_r),
    .hist1_tag_r        (hist1_tag_r),
    .hist1_state_r      (hist1_state_r),
    .hist2_valid_r      (hist2_valid_r),
    .hist2_tag_r        (hist2_tag_r),
    .hist2_state_r      (hist2_state_r),
    .p4_cpl_r           (p4_cpl_r),
    .p4_cpl_data_r      (p4_cpl_data_r),
    .p4_xfer_r          (p4_xfer_r),
    .p4_free_r          (p4_free_r),
    .p4_tag_r           (p4_tag_r),
    .state_mem          (u_state_ram.g_flop.mem),
    .info_mem           (u_info_ram.g_flop.mem),
    .cpl_count          (u_cpl_fifo.count_r),
    .cpl_wr_ptr         (u_cpl_fifo.wr_ptr_r),
    .cpl_rd_ptr         (u_cpl_fifo.rd_ptr_r),
    .cpl_mem            (u_cpl_fifo.mem_r),
    .xfer_count         (u_xfer_fifo.count_r),
    .xfer_wr_ptr        (u_xfer_fifo.wr_ptr_r),
    .xfer_rd_ptr        (u_xfer_fifo.rd_ptr_r),
    .xfer_mem           (u_xfer_fifo.mem_r),
    .next_r             (u_free.next_r),
    .alloc_mark         (alloc_mark),
    .free_count         (u_free.u_recycled.count_r),
    .free_ram_count     (u_free.u_recycled.ram_count_r),
    .free_wr_ptr        (u_free.u_recycled.wr_ptr_r),
    .free_ram_wr_ptr    (u_free.u_recycled.ram_wr_ptr_r),
    .free_rd_ptr        (u_free.u_recycled.rd_ptr_r),
    .free_rd_pending    (u_free.u_recycled.rd_pending_r),
    .free_rd_data       (u_free.u_recycled.u_ram.o_rd_data),
    .free_head_valid    (u_free.u_recycled.head_valid_r),
    .free_head          (u_free.u_recycled.head_data_r),
    .free_next_valid    (u_free.u_recycled.next_valid_r),
    .free_next          (u_free.u_recycled.next_data_r),
    .free_mem           (u_free.u_recycled.u_ram.g_flop.mem),
    .rel_out_valid      (u_intake.u_rel_skid.out_valid_r),
    .rel_out            (u_intake.u_rel_skid.out_data_r),
    .rel_skid_valid     (u_intake.u_rel_skid.skid_valid_r),
    .rel_skid           (u_intake.u_rel_skid.skid_data_r),
    .end_out_valid      (u_intake.u_end_skid.out_valid_r),
    .end_out            (u_intake.u_end_skid.out_data_r),
    .end_skid_valid     (u_intake.u_end_skid.skid_valid_r),
    .end_skid           (u_intake.u_end_skid.skid_data_r)
);
