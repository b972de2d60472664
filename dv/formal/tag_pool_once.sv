module fv_tag_pool_once
  import ocn_pkg::*;
  import ocn_tag_pool_pkg::*;
#(
    // assert the invariants of the unbounded proof
    parameter bit INDUCT = 1'b0
) (
    input logic i_clk,

    input logic i_free_tag_ready,

    input logic         i_tag_alloc_valid,
    input talloc_kind_e i_tag_alloc_kind,
    input tag_t         i_tag_alloc_tag,
    input status_t      i_tag_alloc_status,
    input tag_cmd_ctx_t i_tag_alloc_cmd,
    input tag_cpl_ctx_t i_tag_alloc_cpl,

    input logic      i_fw_xfer_valid,
    input xfer_msg_t i_fw_xfer,
    input logic      i_be_xfer_valid,
    input xfer_msg_t i_be_xfer,

    input logic i_fw_done_ready,
    input logic i_be_done_ready,

    input logic      i_xfer_ready,
    input logic      i_xfer_end_valid,
    input xfer_end_t i_xfer_end,

    input logic         i_cpl_req_ready,
    input logic         i_cpl_release_valid,
    input cpl_release_t i_cpl_release,

    input logic i_evt_ready,

    input logic [NUM_FUNC-1:0] i_func_rst
);

  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  logic free_tag_valid;
  tag_t free_tag;
  logic tag_alloc_ready;
  tag_alloc_t tag_alloc;
  logic fw_xfer_ready;
  logic be_xfer_ready;
  logic fw_done_valid;
  xfer_done_t fw_done;
  logic be_done_valid;
  xfer_done_t be_done;
  logic xfer_valid;
  xfer_t xfer;
  logic xfer_end_ready;
  tag_cmd_ctx_t cmd_ctx;
  logic cpl_req_valid;
  cpl_req_t cpl_req;
  logic cpl_release_ready;
  logic tag_free_valid;
  tag_free_t tag_free;
  logic qbcast_ready;
  logic sq_outst;
  logic evt_valid;
  evt_t evt;
  logic [NUM_FUNC-1:0] tags_zero;

  assign tag_alloc = '{
          kind: i_tag_alloc_kind,
          tag: i_tag_alloc_tag,
          status: i_tag_alloc_status,
          cmd: i_tag_alloc_cmd,
          cpl: i_tag_alloc_cpl
      };

  ocn_tag_pool #(
      .FUNCS(NUM_FUNC)
  ) dut (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .o_free_tag_valid   (free_tag_valid),
      .i_free_tag_ready   (i_free_tag_ready),
      .o_free_tag         (free_tag),
      .i_tag_alloc_valid  (i_tag_alloc_valid),
      .o_tag_alloc_ready  (tag_alloc_ready),
      .i_tag_alloc        (tag_alloc),
      .i_fw_xfer_valid    (i_fw_xfer_valid),
      .o_fw_xfer_ready    (fw_xfer_ready),
      .i_fw_xfer          (i_fw_xfer),
      .i_be_xfer_valid    (i_be_xfer_valid),
      .o_be_xfer_ready    (be_xfer_ready),
      .i_be_xfer          (i_be_xfer),
      .o_fw_done_valid    (fw_done_valid),
      .i_fw_done_ready    (i_fw_done_ready),
      .o_fw_done          (fw_done),
      .o_be_done_valid    (be_done_valid),
      .i_be_done_ready    (i_be_done_ready),
      .o_be_done          (be_done),
      .o_xfer_valid       (xfer_valid),
      .i_xfer_ready       (i_xfer_ready),
      .o_xfer             (xfer),
      .i_xfer_end_valid   (i_xfer_end_valid),
      .o_xfer_end_ready   (xfer_end_ready),
      .i_xfer_end         (i_xfer_end),
      .i_cmd_ctx_rd_valid (1'b0),
      .i_cmd_ctx_rd_tag   ('0),
      .o_cmd_ctx_rd_data  (cmd_ctx),
      .o_cpl_req_valid    (cpl_req_valid),
      .i_cpl_req_ready    (i_cpl_req_ready),
      .o_cpl_req          (cpl_req),
      .i_cpl_release_valid(i_cpl_release_valid),
      .o_cpl_release_ready(cpl_release_ready),
      .i_cpl_release      (i_cpl_release),
      .o_tag_free_valid   (tag_free_valid),
      .o_tag_free         (tag_free),
      .i_qbcast_valid     (1'b0),
      .o_qbcast_ready     (qbcast_ready),
      .i_qbcast           ('0),
      .i_sq_outst_rd_valid(1'b0),
      .i_sq_outst_rd_qidx ('0),
      .o_sq_outst_rd_data (sq_outst),
      .o_evt_valid        (evt_valid),
      .i_evt_ready        (i_evt_ready),
      .o_evt              (evt),
      .i_func_rst         (i_func_rst),
      .o_tags_zero        (tags_zero)
  );

  // handshakes
  logic take;
  tag_t take_tag;
  logic alloc;
  tag_t alloc_tag;
  talloc_kind_e alloc_kind;
  logic cpl_take;
  tag_t cpl_tag;
  logic release_take;
  tag_t release_tag;
  logic push;
  tag_t push_tag;
  logic xfer_take;
  tag_t xfer_tag;
  logic end_take;
  tag_t end_tag;

  assign take = free_tag_valid && i_free_tag_ready;
  assign take_tag = free_tag;
  assign alloc = i_tag_alloc_valid && tag_alloc_ready;
  assign alloc_tag = i_tag_alloc_tag;
  assign alloc_kind = i_tag_alloc_kind;
  assign cpl_take = cpl_req_valid && i_cpl_req_ready;
  assign cpl_tag = cpl_req.tag;
  assign release_take = i_cpl_release_valid && cpl_release_ready;
  assign release_tag = i_cpl_release.tag;
  assign push = dut.u_free.i_push_valid;
  assign push_tag = dut.u_free.i_push_tag;
  assign xfer_take = xfer_valid && i_xfer_ready;
  assign xfer_tag = xfer.tag;
  assign end_take = i_xfer_end_valid && xfer_end_ready;
  assign end_tag = i_xfer_end.tag;

`include "ocn_formal_tag_inv.svh"

  // tags taken and not yet allocated, oldest first
  tag_t order_r[NUM_TAG];
  logic [TAG_W:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      count_r <= '0;
    end else begin
      if (alloc) begin
        for (int i = 0; i < NUM_TAG - 1; i++) begin
          order_r[i] <= order_r[i+1];
        end
      end
      if (take) begin
        order_r[count_r-(TAG_W+1)'(alloc)] <= free_tag;
      end
      count_r <= count_r + (TAG_W + 1)'(take) - (TAG_W + 1)'(alloc);
    end
  end

  // the parser allocates the tag it took, the data mover ends only transfers
  // it was given, and the completion engine releases each completion once
  always_comb begin
    if (rst_n) begin
      if (i_tag_alloc_valid) begin
        assume (phase_r[i_tag_alloc_tag] == TS_TAKEN);
        assume (i_tag_alloc_kind != 2'd3);
        assume (32'(i_tag_alloc_cpl.func) < NUM_FUNC);
      end
      // The parser allocates tags in the order it took them, which the
      // allocation mark relies on.
      if (i_tag_alloc_valid) begin
        assume (count_r != '0 && i_tag_alloc_tag == order_r[0]);
      end
      if (i_xfer_end_valid) begin
        assume (moving_r[i_xfer_end.tag]);
      end
      if (i_cpl_release_valid) begin
        assume (phase_r[i_cpl_release.tag] == TS_CPL_OUT);
      end
    end
  end

  // a tag is handed out only when free, completed once and only after it was
  // allocated for a command, and freed only after its release or a drop
  always_comb begin
    if (rst_n) begin
      if (take) begin
        assert (phase_r[free_tag] == TS_FREE);
      end
      if (cpl_take) begin
        assert (phase_r[cpl_req.tag] == TS_OPEN);
      end
      if (push) begin
        assert (phase_r[push_tag] == TS_DROPPED || phase_r[push_tag] == TS_RELEASED);
      end
    end
  end

  // completion context of every tag as allocated
  tag_cpl_ctx_t ctx_r[NUM_TAG];

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      ctx_r[i_tag_alloc_tag] <= i_tag_alloc_cpl;
    end
  end

  // the completion request carries the context written at allocation
  always_ff @(posedge i_clk) begin
    if (rst_n && cpl_take) begin
      assert (cpl_req.ctx == ctx_r[cpl_req.tag]);
    end
  end

  // the context on its way, in the info RAM and in the completion queue
  always_comb begin
    if (INDUCT && rst_n) begin
      if (dut.p1_valid_r && dut.p1_r.kind == EV_ALLOC) begin
        assert (dut.p1_info_r.cpl == ctx_r[dut.p1_r.tag]);
      end
      if (dut.p2_valid_r && dut.p2_r.kind == EV_ALLOC) begin
        assert (dut.p2_info_r.cpl == ctx_r[dut.p2_r.tag]);
      end
      if (dut.p2_valid_r && dut.p2_r.kind != EV_ALLOC) begin
        assert (dut.info_ram == tag_info_t'(dut.u_info_ram.g_flop.mem[dut.p2_r.tag]));
      end
      // events that entered ahead of the allocation of their tag see the old context
      if (dut.p3_valid_r && dut.p3_r.kind inside {EV_ALLOC, EV_CPL, EV_END}
          && phase_r[dut.p3_r.tag] == TS_OPEN
          && !(dut.p1_valid_r && dut.p1_r.kind == EV_ALLOC && dut.p1_r.tag == dut.p3_r.tag)
          && !(dut.p2_valid_r && dut.p2_r.kind == EV_ALLOC && dut.p2_r.tag == dut.p3_r.tag)) begin
        assert (dut.p3_info_r.cpl == ctx_r[dut.p3_r.tag]);
      end
      if (dut.p4_cpl_r) begin
        assert (dut.p4_cpl_data_r.ctx == ctx_r[dut.p4_tag_r]);
      end
      for (int i = 0; i < 8; i++) begin
        if (4'(i) < dut.u_cpl_fifo.count_r) begin
          assert (cpl_req_t'(dut.u_cpl_fifo.mem_r[3'(dut.u_cpl_fifo.rd_ptr_r + 3'(i))]).ctx
              == ctx_r[cpl_req_t'(dut.u_cpl_fifo.mem_r[3'(dut.u_cpl_fifo.rd_ptr_r + 3'(i))]).tag]);
        end
      end
      for (int t = 0; t < NUM_TAG; t++) begin
        if (phase_r[t] inside {TS_OPEN, TS_DROPPED, TS_CPL_OUT, TS_RELEASED}
            && !(dut.p1_valid_r && dut.p1_r.kind == EV_ALLOC && dut.p1_r.tag == tag_t'(t))) begin
          assert (tag_info_t'(dut.u_info_ram.g_flop.mem[t]).cpl == ctx_r[t]);
        end
      end
    end
  end

  // the taken tags are the queue, and fresh ones sit in it in counter order
  always_comb begin
    if (INDUCT && rst_n) begin
      logic [TAG_W:0] taken_count;
      taken_count = '0;
      for (int t = 0; t < NUM_TAG; t++) begin
        taken_count = taken_count + (TAG_W + 1)'(phase_r[t] == TS_TAKEN);
      end
      assert (count_r == taken_count);
      for (int i = 0; i < NUM_TAG; i++) begin
        if ((TAG_W + 1)'(i) < count_r) begin
          assert (phase_r[order_r[i]] == TS_TAKEN);
          for (int j = i + 1; j < NUM_TAG; j++) begin
            if ((TAG_W + 1)'(j) < count_r) begin
              assert (order_r[i] != order_r[j]);
              if ({1'b0, order_r[i]} >= dut.alloc_mark && {1'b0, order_r[j]} >= dut.alloc_mark) begin
                assert (order_r[i] < order_r[j]);
              end
            end
          end
        end
      end
    end
  end

endmodule
