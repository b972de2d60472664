module ocn_tag_intake
  import ocn_pkg::*;
  import ocn_tag_pool_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // output queues with room for the events in flight
    input room_t i_room,

    // allocations from the parser
    input  logic       i_tag_alloc_valid,
    output logic       o_tag_alloc_ready,
    input  tag_alloc_t i_tag_alloc,

    // transfer requests and completions, transfer ends, releases, broadcasts
    input  logic         i_fw_xfer_valid,
    output logic         o_fw_xfer_ready,
    input  xfer_msg_t    i_fw_xfer,
    input  logic         i_be_xfer_valid,
    output logic         o_be_xfer_ready,
    input  xfer_msg_t    i_be_xfer,
    input  logic         i_xfer_end_valid,
    output logic         o_xfer_end_ready,
    input  xfer_end_t    i_xfer_end,
    input  logic         i_cpl_release_valid,
    output logic         o_cpl_release_ready,
    input  cpl_release_t i_cpl_release,
    input  logic         i_qbcast_valid,
    output logic         o_qbcast_ready,
    input  qbcast_t      i_qbcast,

    // the event admitted this cycle
    output logic      o_event_valid,
    output event_t    o_event,
    output tag_info_t o_info,
    output logic      o_count_inc,
    output logic      o_seen,

    // tags below the mark have had their state written since reset
    output logic [TAG_W:0] o_alloc_mark
);

  localparam int SRC_N = 5;
  localparam int SRC_W = $clog2(SRC_N);
  localparam logic [SRC_W-1:0] SRC_FW = 0;
  localparam logic [SRC_W-1:0] SRC_BE = 1;
  localparam logic [SRC_W-1:0] SRC_END = 2;
  localparam logic [SRC_W-1:0] SRC_REL = 3;
  localparam logic [SRC_W-1:0] SRC_QB = 4;

  logic                     fw_valid;
  logic                     fw_ready;
  xfer_msg_t                fw_msg;
  logic                     be_valid;
  logic                     be_ready;
  xfer_msg_t                be_msg;
  logic                     end_valid;
  logic                     end_ready;
  xfer_end_t                end_msg;
  logic                     rel_valid;
  logic                     rel_ready;
  logic                     qb_valid;
  logic                     qb_ready;
  logic                     qb_create;
  // a release frees the tag whether or not the CQE was posted, and only the
  // kind and queue of a broadcast matter here
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_release_t             rel_msg;
  qbcast_t                  qb_msg;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                     fw_room;
  logic                     be_room;

  logic         [SRC_N-1:0] src_req;
  logic                     src_pick_valid;
  logic         [SRC_N-1:0] src_grant;
  logic         [SRC_W-1:0] src_index;
  logic                     alloc_go;
  logic                     running_r;
  logic                     msg_open;
  logic                     src_go;
  xfer_msg_t                pick_msg;
  logic         [  TAG_W:0] alloc_mark_r;

  // input queues
  ocn_skid #(
      .WIDTH($bits(xfer_msg_t))
  ) u_fw_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_fw_xfer_valid),
      .o_in_ready (o_fw_xfer_ready),
      .i_in_data  (i_fw_xfer),
      .o_out_valid(fw_valid),
      .i_out_ready(fw_ready),
      .o_out_data (fw_msg)
  );

  ocn_skid #(
      .WIDTH($bits(xfer_msg_t))
  ) u_be_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_be_xfer_valid),
      .o_in_ready (o_be_xfer_ready),
      .i_in_data  (i_be_xfer),
      .o_out_valid(be_valid),
      .i_out_ready(be_ready),
      .o_out_data (be_msg)
  );

  ocn_skid #(
      .WIDTH($bits(xfer_end_t))
  ) u_end_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_xfer_end_valid),
      .o_in_ready (o_xfer_end_ready),
      .i_in_data  (i_xfer_end),
      .o_out_valid(end_valid),
      .i_out_ready(end_ready),
      .o_out_data (end_msg)
  );

  ocn_skid #(
      .WIDTH($bits(cpl_release_t))
  ) u_rel_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_cpl_release_valid),
      .o_in_ready (o_cpl_release_ready),
      .i_in_data  (i_cpl_release),
      .o_out_valid(rel_valid),
      .i_out_ready(rel_ready),
      .o_out_data (rel_msg)
  );

  ocn_skid #(
      .WIDTH($bits(qbcast_t))
  ) u_qb_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_qbcast_valid),
      .o_in_ready (o_qbcast_ready),
      .i_in_data  (i_qbcast),
      .o_out_valid(qb_valid),
      .i_out_ready(qb_ready),
      .o_out_data (qb_msg)
  );

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // Room in the queues each event can push. A transfer end needs only
  // completion room, because its done was counted against its source when the
  // request was admitted. Ends of both sources share one input, so an end that
  // waited for a held done queue would stop the other source's ends.
  assign fw_room = (fw_msg.kind == XM_XFER) ? i_room.xfer && i_room.fw_done
      : i_room.cpl && i_room.evt;
  assign be_room = (be_msg.kind == XM_XFER) ? i_room.xfer && i_room.be_done
      : i_room.cpl && i_room.evt;

  // A waiting SQ create goes ahead of allocations. Its count clear would
  // otherwise erase the count of an allocation of the new SQ taken first.
  // Every allocation waits for completion room, not only one with an error
  // status, so the ready has no path from the request.
  assign qb_create = qb_valid && qb_msg.kind == QB_SQ_CREATE;
  assign o_tag_alloc_ready = running_r && !qb_create && i_room.cpl;
  assign alloc_go = i_tag_alloc_valid && o_tag_alloc_ready;

  // Round robin over the other sources. A message can reach the input ahead
  // of the allocation of its tag, so messages and ends wait for a waiting
  // allocation. A release pushes no output queue and frees what the
  // completion engine needs to take the next completion, so it is taken
  // without room and ahead of a waiting allocation. Holding it back behind a
  // full completion queue deadlocks the two units.
  assign msg_open = !i_tag_alloc_valid;
  assign src_req[SRC_FW] = fw_valid && fw_room && msg_open;
  assign src_req[SRC_BE] = be_valid && be_room && msg_open;
  assign src_req[SRC_END] = end_valid && i_room.cpl && msg_open;
  assign src_req[SRC_REL] = rel_valid && !alloc_go;
  assign src_req[SRC_QB] = qb_create;

  ocn_rr_pick #(
      .N(SRC_N)
  ) u_src_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (src_req),
      .i_advance(src_go),
      .o_valid  (src_pick_valid),
      .o_grant  (src_grant),
      .o_index  (src_index)
  );

  assign src_go = src_pick_valid;
  assign fw_ready = src_go && src_grant[SRC_FW];
  assign be_ready = src_go && src_grant[SRC_BE];
  assign end_ready = src_go && src_grant[SRC_END];
  assign rel_ready = src_go && src_grant[SRC_REL];
  // other broadcasts carry nothing for the tag pool
  assign qb_ready = (src_go && src_grant[SRC_QB]) || (qb_valid && qb_msg.kind != QB_SQ_CREATE);

  assign pick_msg = (src_index == SRC_BE) ? be_msg : fw_msg;

  // event record
  always_comb begin
    o_event = '0;
    o_info = '0;
    o_count_inc = 1'b0;
    if (alloc_go) begin
      o_event.kind = EV_ALLOC;
      o_event.tag = i_tag_alloc.tag;
      o_event.akind = i_tag_alloc.kind;
      o_event.status = i_tag_alloc.status;
      o_event.xdir = i_tag_alloc.cmd.xdir;
      o_event.len_known = i_tag_alloc.cmd.len_known;
      o_event.host_len = i_tag_alloc.cmd.host_len;
      o_event.qidx = i_tag_alloc.cpl.sqidx;
      o_info.cpl = i_tag_alloc.cpl;
      o_info.pi_en = i_tag_alloc.cmd.pi.en;
      o_info.pract = i_tag_alloc.cmd.pi.pract;
      o_info.blk_4k = i_tag_alloc.cmd.pi.blk_4k;
      o_count_inc = i_tag_alloc.kind != TA_DROP;
    end else begin
      case (src_index)
        SRC_FW, SRC_BE: begin
          o_event.kind = (pick_msg.kind == XM_XFER) ? EV_XFER : EV_CPL;
          o_event.tag = pick_msg.tag;
          o_event.from_fw = src_index == SRC_FW;
          o_event.dir = pick_msg.dir;
          o_event.offset = pick_msg.offset;
          o_event.length = pick_msg.length;
          o_event.total_len = pick_msg.total_len;
          o_event.buf_addr = pick_msg.buf_addr;
          o_event.dw0 = pick_msg.dw0;
          o_event.dw1 = pick_msg.dw1;
          o_event.status = pick_msg.status;
        end
        SRC_END: begin
          o_event.kind = EV_END;
          o_event.tag = end_msg.tag;
          o_event.code = end_msg.code;
          o_event.status = end_msg.status;
        end
        SRC_REL: begin
          o_event.kind = EV_REL;
          o_event.tag  = rel_msg.tag;
        end
        default: begin
          o_event.kind = EV_QB;
          o_event.qidx = qb_msg.qidx;
        end
      endcase
    end
  end

  assign o_event_valid = alloc_go || src_go;
  assign o_seen = {1'b0, i_tag_alloc.tag} < alloc_mark_r;

  // allocation mark
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_mark_r <= '0;
    end else if (alloc_go && !o_seen) begin
      alloc_mark_r <= {1'b0, i_tag_alloc.tag} + 1'b1;
    end
  end

  assign o_alloc_mark = alloc_mark_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({alloc_go, src_go}))
  else $error("ocn_tag_intake: two events admitted at once");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      src_go && (src_grant[SRC_FW] || src_grant[SRC_BE] || src_grant[SRC_END])
      |-> !i_tag_alloc_valid)
  else $error("ocn_tag_intake: message admitted ahead of an allocation");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_go |-> !qb_create)
  else $error("ocn_tag_intake: allocation admitted ahead of an SQ create");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_go && i_tag_alloc.kind == TA_ERROR |-> i_room.cpl)
  else $error("ocn_tag_intake: error allocation admitted without completion room");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      src_go && src_grant[SRC_END] |-> i_room.cpl)
  else $error("ocn_tag_intake: transfer end admitted without completion room");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_valid && i_room.cpl && !i_tag_alloc_valid |-> src_pick_valid)
  else $error("ocn_tag_intake: transfer end refused with completion room");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      src_go && (src_grant[SRC_FW] || src_grant[SRC_BE]) |-> (o_event.kind == EV_XFER
      ? i_room.xfer && (o_event.from_fw ? i_room.fw_done : i_room.be_done)
      : i_room.cpl && i_room.evt))
  else $error("ocn_tag_intake: message admitted without room");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_go && !o_seen |-> {1'b0, i_tag_alloc.tag} == alloc_mark_r)
  else $error("ocn_tag_intake: fresh tags allocated out of order");
  assert property (@(posedge i_clk) !i_rst_n |=> !o_tag_alloc_ready)
  else $error("ocn_tag_intake: allocation taken in reset");
`endif

endmodule
