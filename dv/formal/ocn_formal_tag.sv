module ocn_formal_tag
  import ocn_pkg::*;
  import ocn_tag_pool_pkg::*;
#(
    // assert the invariants of the unbounded proof
    parameter bit INDUCT = 1'b0
) (
    input logic i_clk,

    // free stimulus
    input logic         i_free_tag_ready,
    input logic         i_tag_alloc_valid,
    input tag_alloc_t   i_tag_alloc,
    input logic         i_fw_xfer_valid,
    input xfer_msg_t    i_fw_xfer,
    input logic         i_be_xfer_valid,
    input xfer_msg_t    i_be_xfer,
    input logic         i_fw_done_ready,
    input logic         i_be_done_ready,
    input logic         i_xfer_ready,
    input logic         i_xfer_end_valid,
    input xfer_end_t    i_xfer_end,
    input logic         i_cmd_ctx_rd_valid,
    input tag_t         i_cmd_ctx_rd_tag,
    input logic         i_cpl_req_ready,
    input logic         i_cpl_release_valid,
    input cpl_release_t i_cpl_release,
    input logic         i_qbcast_valid,
    input qbcast_t      i_qbcast,
    input logic         i_sq_outst_rd_valid,
    input qidx_t        i_sq_outst_rd_qidx,
    input logic         i_evt_ready,
    input logic         i_func_rst,
    input tag_t         i_watch
);

  localparam int FUNCS = 1;

  logic i_rst_n;
  logic rst_n;
  logic started_r = 1'b0;

  logic o_free_tag_valid;
  tag_t o_free_tag;
  logic o_tag_alloc_ready;
  logic o_fw_xfer_ready;
  logic o_be_xfer_ready;
  logic o_fw_done_valid;
  xfer_done_t o_fw_done;
  logic o_be_done_valid;
  xfer_done_t o_be_done;
  logic o_xfer_valid;
  xfer_t o_xfer;
  logic o_xfer_end_ready;
  tag_cmd_ctx_t o_cmd_ctx_rd_data;
  logic o_cpl_req_valid;
  cpl_req_t o_cpl_req;
  logic o_cpl_release_ready;
  logic o_tag_free_valid;
  tag_free_t o_tag_free;
  logic o_qbcast_ready;
  logic o_sq_outst_rd_data;
  logic o_evt_valid;
  evt_t o_evt;
  logic [FUNCS-1:0] o_tags_zero;

  // one reset cycle, then run
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign i_rst_n = started_r;
  assign rst_n   = started_r;

  ocn_tag_pool #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_free_tag_valid   (o_free_tag_valid),
      .i_free_tag_ready   (i_free_tag_ready),
      .o_free_tag         (o_free_tag),
      .i_tag_alloc_valid  (i_tag_alloc_valid),
      .o_tag_alloc_ready  (o_tag_alloc_ready),
      .i_tag_alloc        (i_tag_alloc),
      .i_fw_xfer_valid    (i_fw_xfer_valid),
      .o_fw_xfer_ready    (o_fw_xfer_ready),
      .i_fw_xfer          (i_fw_xfer),
      .i_be_xfer_valid    (i_be_xfer_valid),
      .o_be_xfer_ready    (o_be_xfer_ready),
      .i_be_xfer          (i_be_xfer),
      .o_fw_done_valid    (o_fw_done_valid),
      .i_fw_done_ready    (i_fw_done_ready),
      .o_fw_done          (o_fw_done),
      .o_be_done_valid    (o_be_done_valid),
      .i_be_done_ready    (i_be_done_ready),
      .o_be_done          (o_be_done),
      .o_xfer_valid       (o_xfer_valid),
      .i_xfer_ready       (i_xfer_ready),
      .o_xfer             (o_xfer),
      .i_xfer_end_valid   (i_xfer_end_valid),
      .o_xfer_end_ready   (o_xfer_end_ready),
      .i_xfer_end         (i_xfer_end),
      .i_cmd_ctx_rd_valid (i_cmd_ctx_rd_valid),
      .i_cmd_ctx_rd_tag   (i_cmd_ctx_rd_tag),
      .o_cmd_ctx_rd_data  (o_cmd_ctx_rd_data),
      .o_cpl_req_valid    (o_cpl_req_valid),
      .i_cpl_req_ready    (i_cpl_req_ready),
      .o_cpl_req          (o_cpl_req),
      .i_cpl_release_valid(i_cpl_release_valid),
      .o_cpl_release_ready(o_cpl_release_ready),
      .i_cpl_release      (i_cpl_release),
      .o_tag_free_valid   (o_tag_free_valid),
      .o_tag_free         (o_tag_free),
      .i_qbcast_valid     (i_qbcast_valid),
      .o_qbcast_ready     (o_qbcast_ready),
      .i_qbcast           (i_qbcast),
      .i_sq_outst_rd_valid(i_sq_outst_rd_valid),
      .i_sq_outst_rd_qidx (i_sq_outst_rd_qidx),
      .o_sq_outst_rd_data (o_sq_outst_rd_data),
      .o_evt_valid        (o_evt_valid),
      .i_evt_ready        (i_evt_ready),
      .o_evt              (o_evt),
      .i_func_rst         (i_func_rst),
      .o_tags_zero        (o_tags_zero)
  );

  // handshakes
  logic free_take;
  logic alloc_take;
  logic xfer_take;
  logic end_take;
  logic cpl_take;
  logic release_take;

  assign free_take = o_free_tag_valid && i_free_tag_ready;
  assign alloc_take = i_tag_alloc_valid && o_tag_alloc_ready;
  assign xfer_take = o_xfer_valid && i_xfer_ready;
  assign end_take = i_xfer_end_valid && o_xfer_end_ready;
  assign cpl_take = o_cpl_req_valid && i_cpl_req_ready;
  assign release_take = i_cpl_release_valid && o_cpl_release_ready;

  // names taken by the shared invariants
  tag_t take_tag;
  tag_t alloc_tag;
  talloc_kind_e alloc_kind;
  logic alloc;
  logic take;
  tag_t cpl_tag;
  tag_t release_tag;
  logic push;
  tag_t push_tag;
  tag_t xfer_tag;
  tag_t end_tag;

  assign take = free_take;
  assign take_tag = o_free_tag;
  assign alloc = alloc_take;
  assign alloc_tag = i_tag_alloc.tag;
  assign alloc_kind = i_tag_alloc.kind;
  assign cpl_tag = o_cpl_req.tag;
  assign release_tag = i_cpl_release.tag;
  assign push = dut.u_free.i_push_valid;
  assign push_tag = dut.u_free.i_push_tag;
  assign xfer_tag = o_xfer.tag;
  assign end_tag = i_xfer_end.tag;

  `include "ocn_formal_tag_inv.svh"

  // tags with the parser and completions with the completion engine
  logic [NUM_TAG-1:0] taken_r;
  logic [NUM_TAG-1:0] completing_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r      <= '0;
      completing_r <= '0;
    end else begin
      if (free_take) taken_r[o_free_tag] <= 1'b1;
      if (alloc_take) taken_r[i_tag_alloc.tag] <= 1'b0;
      if (cpl_take) completing_r[o_cpl_req.tag] <= 1'b1;
      if (release_take) completing_r[i_cpl_release.tag] <= 1'b0;
    end
  end

  // watched tag, taken in the reset cycle and held
  tag_t watch_r;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_r <= i_watch;
    end
  end

  // environment
  always_comb begin
    if (!i_rst_n) begin
      assume (!i_tag_alloc_valid && !i_fw_xfer_valid && !i_be_xfer_valid && !i_xfer_end_valid);
      assume (!i_cpl_release_valid && !i_qbcast_valid);
    end else begin
      if (i_tag_alloc_valid) begin
        assume (taken_r[i_tag_alloc.tag]);
        assume (i_tag_alloc.cmd.func == '0 && i_tag_alloc.cpl.func == '0);
        assume (i_tag_alloc.cpl.sqidx < NUM_QSLOT && i_tag_alloc.cpl.cqidx < NUM_QSLOT);
      end
      // the parser holds one tag at a time and allocates it next
      if (free_take) begin
        assume (taken_r == '0 || alloc_take);
        assume (!(alloc_take && i_tag_alloc.tag == o_free_tag));
      end
      if (i_xfer_end_valid) begin
        assume (moving_r[i_xfer_end.tag]);
      end
      if (i_cpl_release_valid) begin
        assume (completing_r[i_cpl_release.tag]);
      end
      if (i_qbcast_valid) begin
        assume (o_qbcast_ready && i_qbcast.qidx < NUM_QSLOT && i_qbcast.func == '0);
      end
      if (i_sq_outst_rd_valid) begin
        assume (i_sq_outst_rd_qidx < NUM_QSLOT);
      end
    end
  end

  // no completion request while a transfer of the tag is with the data
  // mover, and no transfer handed out once the completion request is
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (o_cpl_req_valid && o_cpl_req.tag == watch_r) begin
        assert (!moving_r[watch_r]);
      end
      if (o_xfer_valid && o_xfer.tag == watch_r) begin
        assert (!completing_r[watch_r]);
      end
    end
  end

  // a transfer end waits for completion room and allocations only
  always_comb begin
    if (i_rst_n && dut.u_intake.end_valid && dut.room.cpl && !i_tag_alloc_valid) begin
      assert (dut.u_intake.src_pick_valid);
    end
  end

  // the harness sets agree with the reference phases
  always_comb begin
    if (INDUCT && i_rst_n) begin
      for (int t = 0; t < NUM_TAG; t++) begin
        assert (taken_r[t] == (phase_r[t] == TS_TAKEN));
        assert (completing_r[t] == (phase_r[t] == TS_CPL_OUT));
      end
      assert ($countones(taken_r) <= 1);
    end
  end

  // reachability
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (dut.p3_valid_r && dut.do_cpl && dut.p3_r.kind == EV_END && dut.p3_r.tag == watch_r);
      cover (end_take && i_xfer_end.tag == watch_r && completing_r == '0 && moving_r[watch_r]);
    end
  end

endmodule
