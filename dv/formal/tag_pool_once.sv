module fv_tag_pool_once
  import ocn_pkg::*;
  import ocn_tag_pool_pkg::*;
(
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

  typedef enum logic [2:0] {
    TS_FREE,
    TS_TAKEN,
    TS_OPEN,
    TS_DROPPED,
    TS_CPL_OUT,
    TS_RELEASED
  } tag_phase_e;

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

  // reference phase of every tag
  tag_phase_e phase_r[NUM_TAG];
  logic [NUM_TAG-1:0] moving_r;
  logic take;
  logic alloc;
  logic cpl_take;
  logic release_take;
  logic push;
  tag_t push_tag;
  logic xfer_take;
  logic end_take;

  assign take = free_tag_valid && i_free_tag_ready;
  assign alloc = i_tag_alloc_valid && tag_alloc_ready;
  assign cpl_take = cpl_req_valid && i_cpl_req_ready;
  assign release_take = i_cpl_release_valid && cpl_release_ready;
  assign push = dut.u_free.i_push_valid;
  assign push_tag = dut.u_free.i_push_tag;
  assign xfer_take = xfer_valid && i_xfer_ready;
  assign end_take = i_xfer_end_valid && xfer_end_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAG; t++) begin
        phase_r[t] <= TS_FREE;
      end
      moving_r <= '0;
    end else begin
      if (take) begin
        phase_r[free_tag] <= TS_TAKEN;
      end
      if (alloc) begin
        phase_r[i_tag_alloc_tag] <= (i_tag_alloc_kind == TA_DROP) ? TS_DROPPED : TS_OPEN;
      end
      if (cpl_take) begin
        phase_r[cpl_req.tag] <= TS_CPL_OUT;
      end
      if (release_take) begin
        phase_r[i_cpl_release.tag] <= TS_RELEASED;
      end
      if (push) begin
        phase_r[push_tag] <= TS_FREE;
      end
      if (xfer_take) begin
        moving_r[xfer.tag] <= 1'b1;
      end
      if (end_take) begin
        moving_r[i_xfer_end.tag] <= 1'b0;
      end
    end
  end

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

endmodule
