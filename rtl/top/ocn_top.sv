module ocn_top
  import ocn_pkg::*;
#(
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN = 1'b1,
    parameter bit VIRT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // bar0 slave
    input  logic                  i_bar_awvalid,
    output logic                  o_bar_awready,
    input  logic [  BAR_ID_W-1:0] i_bar_awid,
    input  logic [BAR_ADDR_W-1:0] i_bar_awaddr,
    input  logic [           7:0] i_bar_awlen,
    input  logic [           2:0] i_bar_awsize,
    input  logic [           1:0] i_bar_awburst,
    input  logic                  i_bar_wvalid,
    output logic                  o_bar_wready,
    input  logic [BAR_DATA_W-1:0] i_bar_wdata,
    input  logic [           7:0] i_bar_wstrb,
    input  logic                  i_bar_wlast,
    output logic                  o_bar_bvalid,
    input  logic                  i_bar_bready,
    output logic [  BAR_ID_W-1:0] o_bar_bid,
    output logic [           1:0] o_bar_bresp,
    input  logic                  i_bar_arvalid,
    output logic                  o_bar_arready,
    input  logic [  BAR_ID_W-1:0] i_bar_arid,
    input  logic [BAR_ADDR_W-1:0] i_bar_araddr,
    input  logic [           7:0] i_bar_arlen,
    input  logic [           2:0] i_bar_arsize,
    input  logic [           1:0] i_bar_arburst,
    output logic                  o_bar_rvalid,
    input  logic                  i_bar_rready,
    output logic [  BAR_ID_W-1:0] o_bar_rid,
    output logic [BAR_DATA_W-1:0] o_bar_rdata,
    output logic [           1:0] o_bar_rresp,
    output logic                  o_bar_rlast,

    // host master
    output logic                 o_host_awvalid,
    input  logic                 i_host_awready,
    output logic [HOST_ID_W-1:0] o_host_awid,
    output haddr_t               o_host_awaddr,
    output logic [          7:0] o_host_awlen,
    output logic [          2:0] o_host_awsize,
    output logic [          1:0] o_host_awburst,
    output func_t                o_host_awuser,
    output logic                 o_host_wvalid,
    input  logic                 i_host_wready,
    output data_t                o_host_wdata,
    output strb_t                o_host_wstrb,
    output logic                 o_host_wlast,
    input  logic                 i_host_bvalid,
    output logic                 o_host_bready,
    input  logic [HOST_ID_W-1:0] i_host_bid,
    input  logic [          1:0] i_host_bresp,
    output logic                 o_host_arvalid,
    input  logic                 i_host_arready,
    output logic [HOST_ID_W-1:0] o_host_arid,
    output haddr_t               o_host_araddr,
    output logic [          7:0] o_host_arlen,
    output logic [          2:0] o_host_arsize,
    output logic [          1:0] o_host_arburst,
    output func_t                o_host_aruser,
    input  logic                 i_host_rvalid,
    output logic                 o_host_rready,
    input  logic [HOST_ID_W-1:0] i_host_rid,
    input  data_t                i_host_rdata,
    input  logic [          1:0] i_host_rresp,
    input  logic                 i_host_rlast,

    // buffer master
    output logic                o_buf_awvalid,
    input  logic                i_buf_awready,
    output logic [BUF_ID_W-1:0] o_buf_awid,
    output baddr_t              o_buf_awaddr,
    output logic [         7:0] o_buf_awlen,
    output logic [         2:0] o_buf_awsize,
    output logic [         1:0] o_buf_awburst,
    output logic                o_buf_wvalid,
    input  logic                i_buf_wready,
    output data_t               o_buf_wdata,
    output strb_t               o_buf_wstrb,
    output logic                o_buf_wlast,
    input  logic                i_buf_bvalid,
    output logic                o_buf_bready,
    input  logic [BUF_ID_W-1:0] i_buf_bid,
    input  logic [         1:0] i_buf_bresp,
    output logic                o_buf_arvalid,
    input  logic                i_buf_arready,
    output logic [BUF_ID_W-1:0] o_buf_arid,
    output baddr_t              o_buf_araddr,
    output logic [         7:0] o_buf_arlen,
    output logic [         2:0] o_buf_arsize,
    output logic [         1:0] o_buf_arburst,
    input  logic                i_buf_rvalid,
    output logic                o_buf_rready,
    input  logic [BUF_ID_W-1:0] i_buf_rid,
    input  data_t               i_buf_rdata,
    input  logic [         1:0] i_buf_rresp,
    input  logic                i_buf_rlast,

    // firmware queues
    output logic       o_fw_adm_valid,
    input  logic       i_fw_adm_ready,
    output adm_cmd_t   o_fw_adm,
    input  logic       i_fw_ctl_valid,
    output logic       o_fw_ctl_ready,
    input  ctl_req_t   i_fw_ctl,
    output logic       o_fw_ctl_rsp_valid,
    input  logic       i_fw_ctl_rsp_ready,
    output ctl_rsp_t   o_fw_ctl_rsp,
    input  logic       i_fw_xfer_valid,
    output logic       o_fw_xfer_ready,
    input  xfer_msg_t  i_fw_xfer,
    output logic       o_fw_done_valid,
    input  logic       i_fw_done_ready,
    output xfer_done_t o_fw_done,
    output logic       o_fw_evt_valid,
    input  logic       i_fw_evt_ready,
    output evt_t       o_fw_evt,

    // back-end queues
    output logic       o_be_cmd_valid,
    input  logic       i_be_cmd_ready,
    output be_cmd_t    o_be_cmd,
    input  logic       i_be_xfer_valid,
    output logic       o_be_xfer_ready,
    input  xfer_msg_t  i_be_xfer,
    output logic       o_be_done_valid,
    input  logic       i_be_done_ready,
    output xfer_done_t o_be_done,

    // pcie configuration levels
    input logic [NUM_FUNC-1:0] i_msix_en,
    input logic [NUM_FUNC-1:0] i_func_mask
);


  localparam int FUNCS = VIRT_EN ? NUM_FUNC : 1;

  // input handshakes held off until the first cycle after reset
  logic active_r;
  logic port_bar_aw_valid;
  logic port_bar_aw_ready;
  logic port_bar_w_valid;
  logic port_bar_w_ready;
  logic port_bar_ar_valid;
  logic port_bar_ar_ready;
  logic port_fw_ctl_valid;
  logic port_fw_ctl_ready;
  logic port_fw_xfer_valid;
  logic port_fw_xfer_ready;
  logic port_be_xfer_valid;
  logic port_be_xfer_ready;
  logic port_host_r_valid;
  logic port_host_r_ready;
  logic port_host_b_valid;
  logic port_host_b_ready;
  logic port_buf_r_valid;
  logic port_buf_r_ready;
  logic port_buf_b_valid;
  logic port_buf_b_ready;

  // levels
  func_cfg_t [    FUNCS-1:0] func_cfg;
  func_res_t [    FUNCS-1:0] func_res;
  logic      [NUM_QSLOT-1:0] sq_deleting;
  logic      [    FUNCS-1:0] func_rst;
  logic      [    FUNCS-1:0] func_flr;
  logic      [    FUNCS-1:0] func_cfs;
  logic      [    FUNCS-1:0] tags_zero;
  logic      [    FUNCS-1:0] rd_idle;
  logic      [    FUNCS-1:0] wr_idle;
  logic      [    FUNCS-1:0] dma_idle;
  logic      [    FUNCS-1:0] fetch_idle;
  logic      [    FUNCS-1:0] credit_idle;
  logic      [    FUNCS-1:0] db_idle;
  logic      [    FUNCS-1:0] bar_wait;
  logic      [DB_COUNT_W-1:0] sq_db_inflight;

  // doorbells
  logic sq_db_valid;
  logic sq_db_ready;
  sq_db_t sq_db;
  logic cq_db_valid;
  logic cq_db_ready;
  cq_db_t cq_db;
  logic cq_db_taken;
  logic [1:0] db_pass_valid;
  func_t db_pass_func;

  // context lookups
  logic db_ctx_rd_valid;
  qidx_t db_ctx_rd_qidx;
  db_ctx_t db_ctx_rd_data;
  logic sq_ctx_rd_valid;
  qidx_t sq_ctx_rd_qidx;
  sq_ctx_t sq_ctx_rd_data;
  logic cq_ctx_rd_valid;
  qidx_t cq_ctx_rd_qidx;
  cq_ctx_t cq_ctx_rd_data;
  logic sq_outst_rd_valid;
  qidx_t sq_outst_rd_qidx;
  logic sq_outst_rd_data;
  logic cmd_ctx_rd_valid;
  tag_t cmd_ctx_rd_tag;
  tag_cmd_ctx_t cmd_ctx_rd_data;

  // queue create and delete
  logic adm_create_valid;
  logic adm_create_ready;
  ctl_req_t adm_create;
  logic adm_create_rsp_valid;
  ctl_rsp_t adm_create_rsp;
  logic qbcast_valid;
  logic qbcast_ready;
  qbcast_t qbcast;
  logic qbcast_ready_arb;
  logic qbcast_ready_fetch;
  logic qbcast_ready_parse;
  logic qbcast_ready_tag;
  logic qbcast_ready_cpl;
  logic sq_idle_valid;
  qidx_t sq_idle;
  logic del_mark_valid;
  logic del_mark_ready;
  qidx_t del_mark;
  logic del_passed_valid;
  qidx_t del_passed;

  // fetch
  logic sq_notify_valid;
  logic sq_notify_ready;
  qidx_t sq_notify;
  logic grant_valid;
  logic grant_ready;
  grant_t grant;
  logic grant_done_valid;
  logic grant_done_ready;
  grant_done_t grant_done;
  logic fetch_slot_free_valid;
  func_t fetch_slot_free;
  logic fetch_fatal_valid;
  func_t fetch_fatal;
  qid_t fetch_fatal_qid;
  logic fetch_rd_valid;
  logic fetch_rd_ready;
  logic fetch_sent_valid;
  logic fetch_sent_drop;
  host_req_t fetch_rd;
  logic fetch_rdata_valid;
  logic fetch_rdata_ready;
  rd_beat_t fetch_rdata;
  logic sqe_valid;
  logic sqe_ready;
  sqe_msg_t sqe;
  logic sq_head_valid;
  logic sq_head_ready;
  sq_head_t sq_head;

  // credits
  logic tag_free_valid;
  tag_free_t tag_free;
  logic adm_pop_valid;
  logic io_pop_valid;
  logic oq_ret_valid;
  logic oq_ret;

  // parser and tag pool
  logic free_tag_valid;
  logic free_tag_ready;
  tag_t free_tag;
  logic tag_alloc_valid;
  logic tag_alloc_ready;
  tag_alloc_t tag_alloc;
  logic adm_cmd_valid;
  logic adm_cmd_ready;
  adm_cmd_t adm_cmd;
  logic be_cmd_valid;
  logic be_cmd_ready;
  be_cmd_t be_cmd;
  logic fmark_valid;
  logic fmark_ready;
  func_t fmark;
  logic fw_xfer_valid;
  logic fw_xfer_ready;
  xfer_msg_t fw_xfer;
  logic be_xfer_valid;
  logic be_xfer_ready;
  xfer_msg_t be_xfer;
  logic fw_done_valid;
  logic fw_done_ready;
  xfer_done_t fw_done;
  logic be_done_valid;
  logic be_done_ready;
  xfer_done_t be_done;

  // data mover
  logic xfer_valid;
  logic xfer_ready;
  xfer_t xfer;
  logic xfer_end_valid;
  logic xfer_end_ready;
  xfer_end_t xfer_end;
  logic prp_chunk_valid;
  logic prp_chunk_ready;
  chunk_t prp_chunk;
  logic prp_seg_valid;
  logic prp_seg_ready;
  host_seg_t prp_seg;
  logic prp_list_rd_valid;
  logic prp_list_rd_ready;
  host_req_t prp_list_rd;
  logic prp_list_rdata_valid;
  logic prp_list_rdata_ready;
  rd_beat_t prp_list_rdata;
  logic sgl_chunk_valid;
  logic sgl_chunk_ready;
  chunk_t sgl_chunk;
  logic sgl_seg_valid;
  logic sgl_seg_ready;
  host_seg_t sgl_seg;
  logic sgl_list_rd_valid;
  logic sgl_list_rd_ready;
  host_req_t sgl_list_rd;
  logic sgl_list_rdata_valid;
  logic sgl_list_rdata_ready;
  rd_beat_t sgl_list_rdata;
  logic data_rd_valid;
  logic data_rd_ready;
  host_req_t data_rd;
  logic data_rdata_valid;
  logic data_rdata_ready;
  rd_beat_t data_rdata;
  logic data_aw_valid;
  logic data_aw_ready;
  host_req_t data_aw;
  logic data_w_valid;
  logic data_w_ready;
  wr_beat_t data_w;
  logic data_b_valid;
  logic data_b_ready;
  logic data_b;
  logic buf_rd_valid;
  logic buf_rd_ready;
  buf_req_t buf_rd;
  logic buf_rdata_valid;
  logic buf_rdata_ready;
  rd_beat_t buf_rdata;
  logic buf_wr_valid;
  logic buf_wr_ready;
  buf_req_t buf_wr;
  logic buf_wdata_valid;
  logic buf_wdata_ready;
  wr_beat_t buf_wdata;
  logic buf_b_valid;
  logic buf_b_ready;
  logic buf_b;

  // completions and interrupts
  logic cpl_req_valid;
  logic cpl_req_ready;
  cpl_req_t cpl_req;
  logic cpl_release_valid;
  logic cpl_release_ready;
  cpl_release_t cpl_release;
  logic cqe_aw_valid;
  logic cqe_aw_ready;
  host_req_t cqe_aw;
  logic cqe_w_valid;
  logic cqe_w_ready;
  wr_beat_t cqe_w;
  logic cqe_b_valid;
  logic cqe_b_ready;
  logic cqe_b;
  logic cqe_w_sent;
  logic intr_evt_valid;
  logic intr_evt_ready;
  intr_evt_t intr_evt;
  logic intr_push_valid;
  func_t intr_push_func;
  logic msix_aw_valid;
  logic msix_aw_ready;
  host_req_t msix_aw;
  logic msix_w_valid;
  logic msix_w_ready;
  wr_beat_t msix_w;
  logic msix_b_valid;
  logic msix_b_ready;
  logic msix_b;
  logic msix_acc_valid;
  logic msix_acc_ready;
  msix_acc_t msix_acc;
  logic msix_rsp_valid;
  logic [BAR_DATA_W-1:0] msix_rsp;

  // resets and errors
  logic crst_req_valid;
  logic crst_req_ready;
  func_rst_req_t crst_req;
  logic rst_done_valid;
  func_rst_req_t rst_done;
  logic cpl_flush_valid;
  logic cpl_flush_ready;
  func_t cpl_flush;
  logic cpl_flush_done_valid;
  func_t cpl_flush_done;
  logic q_inval_valid;
  logic q_inval_ready;
  func_t q_inval;
  logic q_inval_done_valid;
  func_t q_inval_done;
  logic intr_clear_valid;
  logic intr_clear_ready;
  func_rst_req_t intr_clear;
  logic intr_clear_done_valid;
  func_t intr_clear_done;
  logic cpl_fatal_valid;
  func_t cpl_fatal;
  qid_t cpl_fatal_qid;

  // control requests
  logic qctx_ctl_valid;
  logic qctx_ctl_ready;
  ctl_req_t qctx_ctl;
  logic qctx_ctl_rsp_valid;
  logic qctx_ctl_rsp_ready;
  ctl_rsp_t qctx_ctl_rsp;
  logic fetch_arb_ctl_valid;
  logic fetch_arb_ctl_ready;
  ctl_req_t fetch_arb_ctl;
  logic fetch_arb_ctl_rsp_valid;
  logic fetch_arb_ctl_rsp_ready;
  ctl_rsp_t fetch_arb_ctl_rsp;
  logic cmd_parse_ctl_valid;
  logic cmd_parse_ctl_ready;
  ctl_req_t cmd_parse_ctl;
  logic cmd_parse_ctl_rsp_valid;
  logic cmd_parse_ctl_rsp_ready;
  ctl_rsp_t cmd_parse_ctl_rsp;
  logic sqe_fetch_ctl_valid;
  logic sqe_fetch_ctl_ready;
  ctl_req_t sqe_fetch_ctl;
  logic dma_ctl_valid;
  logic dma_ctl_ready;
  ctl_req_t dma_ctl;
  logic dma_ctl_rsp_valid;
  logic dma_ctl_rsp_ready;
  ctl_rsp_t dma_ctl_rsp;
  logic intr_ctl_valid;
  logic intr_ctl_ready;
  ctl_req_t intr_ctl;
  logic intr_ctl_rsp_valid;
  logic intr_ctl_rsp_ready;
  ctl_rsp_t intr_ctl_rsp;
  logic host_rd_ctl_valid;
  logic host_rd_ctl_ready;
  ctl_req_t host_rd_ctl;
  logic host_rd_ctl_rsp_valid;
  logic host_rd_ctl_rsp_ready;
  ctl_rsp_t host_rd_ctl_rsp;
  logic rst_err_ctl_valid;
  logic rst_err_ctl_ready;
  ctl_req_t rst_err_ctl;
  logic rst_err_ctl_rsp_valid;
  logic rst_err_ctl_rsp_ready;
  ctl_rsp_t rst_err_ctl_rsp;
  logic regs_ctl_valid;
  logic regs_ctl_ready;
  ctl_req_t regs_ctl;
  logic regs_ctl_rsp_valid;
  logic regs_ctl_rsp_ready;
  ctl_rsp_t regs_ctl_rsp;

  // events
  logic regs_evt_valid;
  logic regs_evt_ready;
  evt_t regs_evt;
  logic cpl_evt_valid;
  logic cpl_evt_ready;
  evt_t cpl_evt;
  logic tag_evt_valid;
  logic tag_evt_ready;
  evt_t tag_evt;
  logic intr_evt_fw_valid;
  logic intr_evt_fw_ready;
  evt_t intr_evt_fw;
  logic rst_err_evt_valid;
  logic rst_err_evt_ready;
  evt_t rst_err_evt;


  // the units leave reset at the first edge that samples i_rst_n high, and
  // the port handshakes are held off until that edge has passed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign port_bar_aw_valid = i_bar_awvalid && active_r;
  assign o_bar_awready = port_bar_aw_ready && active_r;
  assign port_bar_w_valid = i_bar_wvalid && active_r;
  assign o_bar_wready = port_bar_w_ready && active_r;
  assign port_bar_ar_valid = i_bar_arvalid && active_r;
  assign o_bar_arready = port_bar_ar_ready && active_r;
  assign port_fw_ctl_valid = i_fw_ctl_valid && active_r;
  assign o_fw_ctl_ready = port_fw_ctl_ready && active_r;
  assign port_fw_xfer_valid = i_fw_xfer_valid && active_r;
  assign o_fw_xfer_ready = port_fw_xfer_ready && active_r;
  assign port_be_xfer_valid = i_be_xfer_valid && active_r;
  assign o_be_xfer_ready = port_be_xfer_ready && active_r;
  assign port_host_r_valid = i_host_rvalid && active_r;
  assign o_host_rready = port_host_r_ready && active_r;
  assign port_host_b_valid = i_host_bvalid && active_r;
  assign o_host_bready = port_host_b_ready && active_r;
  assign port_buf_r_valid = i_buf_rvalid && active_r;
  assign o_buf_rready = port_buf_r_ready && active_r;
  assign port_buf_b_valid = i_buf_bvalid && active_r;
  assign o_buf_bready = port_buf_b_ready && active_r;

  // every owner of per-queue state takes a broadcast in the same cycle
  assign qbcast_ready = qbcast_ready_arb && qbcast_ready_fetch && qbcast_ready_parse &&
      qbcast_ready_tag && qbcast_ready_cpl;

  ocn_regs #(
      .FUNCS(FUNCS)
  ) u_regs (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_bar_awvalid         (port_bar_aw_valid),
      .o_bar_awready         (port_bar_aw_ready),
      .i_bar_awid            (i_bar_awid),
      .i_bar_awaddr          (i_bar_awaddr),
      .i_bar_awlen           (i_bar_awlen),
      .i_bar_awsize          (i_bar_awsize),
      .i_bar_awburst         (i_bar_awburst),
      .i_bar_wvalid          (port_bar_w_valid),
      .o_bar_wready          (port_bar_w_ready),
      .i_bar_wdata           (i_bar_wdata),
      .i_bar_wstrb           (i_bar_wstrb),
      .i_bar_wlast           (i_bar_wlast),
      .o_bar_bvalid          (o_bar_bvalid),
      .i_bar_bready          (i_bar_bready),
      .o_bar_bid             (o_bar_bid),
      .o_bar_bresp           (o_bar_bresp),
      .i_bar_arvalid         (port_bar_ar_valid),
      .o_bar_arready         (port_bar_ar_ready),
      .i_bar_arid            (i_bar_arid),
      .i_bar_araddr          (i_bar_araddr),
      .i_bar_arlen           (i_bar_arlen),
      .i_bar_arsize          (i_bar_arsize),
      .i_bar_arburst         (i_bar_arburst),
      .o_bar_rvalid          (o_bar_rvalid),
      .i_bar_rready          (i_bar_rready),
      .o_bar_rid             (o_bar_rid),
      .o_bar_rdata           (o_bar_rdata),
      .o_bar_rresp           (o_bar_rresp),
      .o_bar_rlast           (o_bar_rlast),
      .o_sq_db_valid         (sq_db_valid),
      .i_sq_db_ready         (sq_db_ready),
      .o_sq_db               (sq_db),
      .o_cq_db_valid         (cq_db_valid),
      .i_cq_db_ready         (cq_db_ready),
      .o_cq_db               (cq_db),
      .o_db_pass_valid       (db_pass_valid),
      .o_db_pass_func        (db_pass_func),
      .o_db_ctx_rd_valid     (db_ctx_rd_valid),
      .o_db_ctx_rd_qidx      (db_ctx_rd_qidx),
      .i_db_ctx_rd_data      (db_ctx_rd_data),
      .i_sq_deleting         (sq_deleting),
      .o_adm_create_valid    (adm_create_valid),
      .i_adm_create_ready    (adm_create_ready),
      .o_adm_create          (adm_create),
      .i_adm_create_rsp_valid(adm_create_rsp_valid),
      .i_adm_create_rsp      (adm_create_rsp),
      .o_crst_req_valid      (crst_req_valid),
      .i_crst_req_ready      (crst_req_ready),
      .o_crst_req            (crst_req),
      .i_rst_done_valid      (rst_done_valid),
      .i_rst_done            (rst_done),
      .o_msix_acc_valid      (msix_acc_valid),
      .i_msix_acc_ready      (msix_acc_ready),
      .o_msix_acc            (msix_acc),
      .i_msix_rsp_valid      (msix_rsp_valid),
      .i_msix_rsp            (msix_rsp),
      .i_ctl_valid           (regs_ctl_valid),
      .o_ctl_ready           (regs_ctl_ready),
      .i_ctl                 (regs_ctl),
      .o_ctl_rsp_valid       (regs_ctl_rsp_valid),
      .i_ctl_rsp_ready       (regs_ctl_rsp_ready),
      .o_ctl_rsp             (regs_ctl_rsp),
      .o_evt_valid           (regs_evt_valid),
      .i_evt_ready           (regs_evt_ready),
      .o_evt                 (regs_evt),
      .i_func_res            (func_res),
      .i_func_rst            (func_rst),
      .i_func_flr            (func_flr),
      .i_func_cfs            (func_cfs),
      .o_func_cfg            (func_cfg),
      .o_bar_wait            (bar_wait)
  );

  ocn_qctx #(
      .FUNCS(FUNCS)
  ) u_qctx (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_ctl_valid           (qctx_ctl_valid),
      .o_ctl_ready           (qctx_ctl_ready),
      .i_ctl                 (qctx_ctl),
      .o_ctl_rsp_valid       (qctx_ctl_rsp_valid),
      .i_ctl_rsp_ready       (qctx_ctl_rsp_ready),
      .o_ctl_rsp             (qctx_ctl_rsp),
      .i_adm_create_valid    (adm_create_valid),
      .o_adm_create_ready    (adm_create_ready),
      .i_adm_create          (adm_create),
      .o_adm_create_rsp_valid(adm_create_rsp_valid),
      .o_adm_create_rsp      (adm_create_rsp),
      .i_db_ctx_rd_valid     (db_ctx_rd_valid),
      .i_db_ctx_rd_qidx      (db_ctx_rd_qidx),
      .o_db_ctx_rd_data      (db_ctx_rd_data),
      .i_sq_ctx_rd_valid     (sq_ctx_rd_valid),
      .i_sq_ctx_rd_qidx      (sq_ctx_rd_qidx),
      .o_sq_ctx_rd_data      (sq_ctx_rd_data),
      .i_cq_ctx_rd_valid     (cq_ctx_rd_valid),
      .i_cq_ctx_rd_qidx      (cq_ctx_rd_qidx),
      .o_cq_ctx_rd_data      (cq_ctx_rd_data),
      .o_qbcast_valid        (qbcast_valid),
      .i_qbcast_ready        (qbcast_ready),
      .o_qbcast              (qbcast),
      .i_sq_idle_valid       (sq_idle_valid),
      .i_sq_idle             (sq_idle),
      .i_sq_db_inflight      (sq_db_inflight),
      .i_sq_db_taken         (sq_notify_valid && sq_notify_ready),
      .o_del_mark_valid      (del_mark_valid),
      .i_del_mark_ready      (del_mark_ready),
      .o_del_mark            (del_mark),
      .i_del_passed_valid    (del_passed_valid),
      .i_del_passed          (del_passed),
      .o_sq_outst_rd_valid   (sq_outst_rd_valid),
      .o_sq_outst_rd_qidx    (sq_outst_rd_qidx),
      .i_sq_outst_rd_data    (sq_outst_rd_data),
      .i_func_rst            (func_rst),
      .i_q_inval_valid       (q_inval_valid),
      .o_q_inval_ready       (q_inval_ready),
      .i_q_inval             (q_inval),
      .o_q_inval_done_valid  (q_inval_done_valid),
      .o_q_inval_done        (q_inval_done),
      .o_func_res            (func_res),
      .o_sq_deleting         (sq_deleting)
  );

  ocn_fetch_arb #(
      .FUNCS(FUNCS)
  ) u_fetch_arb (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_sq_notify_valid      (sq_notify_valid),
      .o_sq_notify_ready      (sq_notify_ready),
      .i_sq_notify            (sq_notify),
      .o_grant_valid          (grant_valid),
      .i_grant_ready          (grant_ready),
      .o_grant                (grant),
      .i_grant_done_valid     (grant_done_valid),
      .o_grant_done_ready     (grant_done_ready),
      .i_grant_done           (grant_done),
      .i_fetch_slot_free_valid(fetch_slot_free_valid),
      .i_fetch_slot_free      (fetch_slot_free),
      .i_qbcast_valid         (qbcast_valid && qbcast_ready),
      .o_qbcast_ready         (qbcast_ready_arb),
      .i_qbcast               (qbcast),
      .o_sq_idle_valid        (sq_idle_valid),
      .o_sq_idle              (sq_idle),
      .i_tag_free_valid       (tag_free_valid),
      .i_tag_free             (tag_free),
      .i_adm_pop_valid        (adm_pop_valid),
      .i_io_pop_valid         (io_pop_valid),
      .i_oq_ret_valid         (oq_ret_valid),
      .i_oq_ret               (oq_ret),
      .i_func_cfg             (func_cfg),
      .i_func_rst             (func_rst),
      .o_func_idle            (fetch_idle),
      .o_credit_idle          (credit_idle),
      .i_ctl_valid            (fetch_arb_ctl_valid),
      .o_ctl_ready            (fetch_arb_ctl_ready),
      .i_ctl                  (fetch_arb_ctl),
      .o_ctl_rsp_valid        (fetch_arb_ctl_rsp_valid),
      .i_ctl_rsp_ready        (fetch_arb_ctl_rsp_ready),
      .o_ctl_rsp              (fetch_arb_ctl_rsp)
  );

  ocn_sqe_fetch #(
      .FUNCS(FUNCS)
  ) u_sqe_fetch (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_sq_db_valid          (sq_db_valid),
      .o_sq_db_ready          (sq_db_ready),
      .i_sq_db                (sq_db),
      .o_sq_notify_valid      (sq_notify_valid),
      .i_sq_notify_ready      (sq_notify_ready),
      .o_sq_notify            (sq_notify),
      .i_grant_valid          (grant_valid),
      .o_grant_ready          (grant_ready),
      .i_grant                (grant),
      .o_grant_done_valid     (grant_done_valid),
      .i_grant_done_ready     (grant_done_ready),
      .o_grant_done           (grant_done),
      .o_fetch_slot_free_valid(fetch_slot_free_valid),
      .o_fetch_slot_free      (fetch_slot_free),
      .o_sq_ctx_rd_valid      (sq_ctx_rd_valid),
      .o_sq_ctx_rd_qidx       (sq_ctx_rd_qidx),
      .i_sq_ctx_rd_data       (sq_ctx_rd_data),
      .o_fetch_rd_valid       (fetch_rd_valid),
      .i_fetch_rd_ready       (fetch_rd_ready),
      .o_fetch_rd             (fetch_rd),
      .i_fetch_sent_valid     (fetch_sent_valid),
      .i_fetch_sent_drop      (fetch_sent_drop),
      .i_fetch_rdata_valid    (fetch_rdata_valid),
      .o_fetch_rdata_ready    (fetch_rdata_ready),
      .i_fetch_rdata          (fetch_rdata),
      .o_sqe_valid            (sqe_valid),
      .i_sqe_ready            (sqe_ready),
      .o_sqe                  (sqe),
      .o_sq_head_valid        (sq_head_valid),
      .i_sq_head_ready        (sq_head_ready),
      .o_sq_head              (sq_head),
      .o_fetch_fatal_valid    (fetch_fatal_valid),
      .o_fetch_fatal          (fetch_fatal),
      .o_fetch_fatal_qid      (fetch_fatal_qid),
      .i_qbcast_valid         (qbcast_valid && qbcast_ready),
      .o_qbcast_ready         (qbcast_ready_fetch),
      .i_qbcast               (qbcast),
      .i_del_mark_valid       (del_mark_valid),
      .o_del_mark_ready       (del_mark_ready),
      .i_del_mark             (del_mark),
      .i_ctl_valid            (sqe_fetch_ctl_valid),
      .o_ctl_ready            (sqe_fetch_ctl_ready),
      .i_ctl                  (sqe_fetch_ctl),
      .i_func_res             (func_res),
      .i_func_rst             (func_rst)
  );

  ocn_cmd_parse #(
      .FUNCS (FUNCS),
      .SGL_EN(SGL_EN),
      .PI_EN (PI_EN)
  ) u_cmd_parse (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sqe_valid       (sqe_valid),
      .o_sqe_ready       (sqe_ready),
      .i_sqe             (sqe),
      .i_free_tag_valid  (free_tag_valid),
      .o_free_tag_ready  (free_tag_ready),
      .i_free_tag        (free_tag),
      .o_tag_alloc_valid (tag_alloc_valid),
      .i_tag_alloc_ready (tag_alloc_ready),
      .o_tag_alloc       (tag_alloc),
      .o_adm_cmd_valid   (adm_cmd_valid),
      .i_adm_cmd_ready   (adm_cmd_ready),
      .o_adm_cmd         (adm_cmd),
      .o_be_cmd_valid    (be_cmd_valid),
      .i_be_cmd_ready    (be_cmd_ready),
      .o_be_cmd          (be_cmd),
      .i_fmark_valid     (fmark_valid),
      .o_fmark_ready     (fmark_ready),
      .i_fmark           (fmark),
      .o_del_passed_valid(del_passed_valid),
      .o_del_passed      (del_passed),
      .o_oq_ret_valid    (oq_ret_valid),
      .o_oq_ret          (oq_ret),
      .i_qbcast_valid    (qbcast_valid && qbcast_ready),
      .o_qbcast_ready    (qbcast_ready_parse),
      .i_qbcast          (qbcast),
      .i_ctl_valid       (cmd_parse_ctl_valid),
      .o_ctl_ready       (cmd_parse_ctl_ready),
      .i_ctl             (cmd_parse_ctl),
      .o_ctl_rsp_valid   (cmd_parse_ctl_rsp_valid),
      .i_ctl_rsp_ready   (cmd_parse_ctl_rsp_ready),
      .o_ctl_rsp         (cmd_parse_ctl_rsp),
      .i_func_cfg        (func_cfg),
      .i_func_rst        (func_rst),
      .i_sq_deleting     (sq_deleting)
  );

  ocn_tag_pool #(
      .FUNCS(FUNCS)
  ) u_tag_pool (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_free_tag_valid   (free_tag_valid),
      .i_free_tag_ready   (free_tag_ready),
      .o_free_tag         (free_tag),
      .i_tag_alloc_valid  (tag_alloc_valid),
      .o_tag_alloc_ready  (tag_alloc_ready),
      .i_tag_alloc        (tag_alloc),
      .i_fw_xfer_valid    (fw_xfer_valid),
      .o_fw_xfer_ready    (fw_xfer_ready),
      .i_fw_xfer          (fw_xfer),
      .i_be_xfer_valid    (be_xfer_valid),
      .o_be_xfer_ready    (be_xfer_ready),
      .i_be_xfer          (be_xfer),
      .o_fw_done_valid    (fw_done_valid),
      .i_fw_done_ready    (fw_done_ready),
      .o_fw_done          (fw_done),
      .o_be_done_valid    (be_done_valid),
      .i_be_done_ready    (be_done_ready),
      .o_be_done          (be_done),
      .o_xfer_valid       (xfer_valid),
      .i_xfer_ready       (xfer_ready),
      .o_xfer             (xfer),
      .i_xfer_end_valid   (xfer_end_valid),
      .o_xfer_end_ready   (xfer_end_ready),
      .i_xfer_end         (xfer_end),
      .i_cmd_ctx_rd_valid (cmd_ctx_rd_valid),
      .i_cmd_ctx_rd_tag   (cmd_ctx_rd_tag),
      .o_cmd_ctx_rd_data  (cmd_ctx_rd_data),
      .o_cpl_req_valid    (cpl_req_valid),
      .i_cpl_req_ready    (cpl_req_ready),
      .o_cpl_req          (cpl_req),
      .i_cpl_release_valid(cpl_release_valid),
      .o_cpl_release_ready(cpl_release_ready),
      .i_cpl_release      (cpl_release),
      .o_tag_free_valid   (tag_free_valid),
      .o_tag_free         (tag_free),
      .i_qbcast_valid     (qbcast_valid && qbcast_ready),
      .o_qbcast_ready     (qbcast_ready_tag),
      .i_qbcast           (qbcast),
      .i_sq_outst_rd_valid(sq_outst_rd_valid),
      .i_sq_outst_rd_qidx (sq_outst_rd_qidx),
      .o_sq_outst_rd_data (sq_outst_rd_data),
      .o_evt_valid        (tag_evt_valid),
      .i_evt_ready        (tag_evt_ready),
      .o_evt              (tag_evt),
      .i_func_rst         (func_rst),
      .o_tags_zero        (tags_zero)
  );

  ocn_dma #(
      .FUNCS (FUNCS),
      .SGL_EN(SGL_EN),
      .PI_EN (PI_EN)
  ) u_dma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ctl_valid       (dma_ctl_valid),
      .o_ctl_ready       (dma_ctl_ready),
      .i_ctl             (dma_ctl),
      .o_ctl_rsp_valid   (dma_ctl_rsp_valid),
      .i_ctl_rsp_ready   (dma_ctl_rsp_ready),
      .o_ctl_rsp         (dma_ctl_rsp),
      .i_xfer_valid      (xfer_valid),
      .o_xfer_ready      (xfer_ready),
      .i_xfer            (xfer),
      .o_xfer_end_valid  (xfer_end_valid),
      .i_xfer_end_ready  (xfer_end_ready),
      .o_xfer_end        (xfer_end),
      .o_cmd_ctx_rd_valid(cmd_ctx_rd_valid),
      .o_cmd_ctx_rd_tag  (cmd_ctx_rd_tag),
      .i_cmd_ctx_rd_data (cmd_ctx_rd_data),
      .o_prp_chunk_valid (prp_chunk_valid),
      .i_prp_chunk_ready (prp_chunk_ready),
      .o_prp_chunk       (prp_chunk),
      .i_prp_seg_valid   (prp_seg_valid),
      .o_prp_seg_ready   (prp_seg_ready),
      .i_prp_seg         (prp_seg),
      .o_sgl_chunk_valid (sgl_chunk_valid),
      .i_sgl_chunk_ready (sgl_chunk_ready),
      .o_sgl_chunk       (sgl_chunk),
      .i_sgl_seg_valid   (sgl_seg_valid),
      .o_sgl_seg_ready   (sgl_seg_ready),
      .i_sgl_seg         (sgl_seg),
      .o_data_rd_valid   (data_rd_valid),
      .i_data_rd_ready   (data_rd_ready),
      .o_data_rd         (data_rd),
      .i_data_rdata_valid(data_rdata_valid),
      .o_data_rdata_ready(data_rdata_ready),
      .i_data_rdata      (data_rdata),
      .o_data_aw_valid   (data_aw_valid),
      .i_data_aw_ready   (data_aw_ready),
      .o_data_aw         (data_aw),
      .o_data_w_valid    (data_w_valid),
      .i_data_w_ready    (data_w_ready),
      .o_data_w          (data_w),
      .i_data_b_valid    (data_b_valid),
      .o_data_b_ready    (data_b_ready),
      .i_data_b          (data_b),
      .o_buf_rd_valid    (buf_rd_valid),
      .i_buf_rd_ready    (buf_rd_ready),
      .o_buf_rd          (buf_rd),
      .i_buf_rdata_valid (buf_rdata_valid),
      .o_buf_rdata_ready (buf_rdata_ready),
      .i_buf_rdata       (buf_rdata),
      .o_buf_wr_valid    (buf_wr_valid),
      .i_buf_wr_ready    (buf_wr_ready),
      .o_buf_wr          (buf_wr),
      .o_buf_wdata_valid (buf_wdata_valid),
      .i_buf_wdata_ready (buf_wdata_ready),
      .o_buf_wdata       (buf_wdata),
      .i_buf_b_valid     (buf_b_valid),
      .o_buf_b_ready     (buf_b_ready),
      .i_buf_b           (buf_b),
      .i_func_rst        (func_rst),
      .o_dma_idle        (dma_idle)
  );

  ocn_prp #(
      .FUNCS(FUNCS)
  ) u_prp (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_prp_chunk_valid     (prp_chunk_valid),
      .o_prp_chunk_ready     (prp_chunk_ready),
      .i_prp_chunk           (prp_chunk),
      .o_prp_seg_valid       (prp_seg_valid),
      .i_prp_seg_ready       (prp_seg_ready),
      .o_prp_seg             (prp_seg),
      .o_prp_list_rd_valid   (prp_list_rd_valid),
      .i_prp_list_rd_ready   (prp_list_rd_ready),
      .o_prp_list_rd         (prp_list_rd),
      .i_prp_list_rdata_valid(prp_list_rdata_valid),
      .o_prp_list_rdata_ready(prp_list_rdata_ready),
      .i_prp_list_rdata      (prp_list_rdata),
      .i_func_rst            (func_rst)
  );

  if (SGL_EN) begin : g_sgl
    ocn_sgl #(
        .FUNCS(FUNCS)
    ) u_sgl (
        .i_clk                 (i_clk),
        .i_rst_n               (i_rst_n),
        .i_sgl_chunk_valid     (sgl_chunk_valid),
        .o_sgl_chunk_ready     (sgl_chunk_ready),
        .i_sgl_chunk           (sgl_chunk),
        .o_sgl_seg_valid       (sgl_seg_valid),
        .i_sgl_seg_ready       (sgl_seg_ready),
        .o_sgl_seg             (sgl_seg),
        .o_sgl_list_rd_valid   (sgl_list_rd_valid),
        .i_sgl_list_rd_ready   (sgl_list_rd_ready),
        .o_sgl_list_rd         (sgl_list_rd),
        .i_sgl_list_rdata_valid(sgl_list_rdata_valid),
        .o_sgl_list_rdata_ready(sgl_list_rdata_ready),
        .i_sgl_list_rdata      (sgl_list_rdata),
        .i_func_rst            (func_rst)
    );
  end else begin : g_no_sgl
    // without SGL the data mover sends no chunk here and the list client stays idle
    assign sgl_chunk_ready = 1'b0;
    assign sgl_seg_valid = 1'b0;
    assign sgl_seg = '0;
    assign sgl_list_rd_valid = 1'b0;
    assign sgl_list_rd = '0;
    assign sgl_list_rdata_ready = 1'b1;

    /* verilator lint_off UNUSEDSIGNAL */
    logic sgl_unused;
    assign sgl_unused = ^{sgl_chunk_valid, sgl_chunk, sgl_seg_ready, sgl_list_rd_ready,
                          sgl_list_rdata_valid, sgl_list_rdata};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  ocn_host_rd #(
      .FUNCS(FUNCS)
  ) u_host_rd (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_ctl_valid           (host_rd_ctl_valid),
      .o_ctl_ready           (host_rd_ctl_ready),
      .i_ctl                 (host_rd_ctl),
      .o_ctl_rsp_valid       (host_rd_ctl_rsp_valid),
      .i_ctl_rsp_ready       (host_rd_ctl_rsp_ready),
      .o_ctl_rsp             (host_rd_ctl_rsp),
      .i_fetch_rd_valid      (fetch_rd_valid),
      .o_fetch_rd_ready      (fetch_rd_ready),
      .i_fetch_rd            (fetch_rd),
      .o_fetch_sent_valid    (fetch_sent_valid),
      .o_fetch_sent_drop     (fetch_sent_drop),
      .o_fetch_rdata_valid   (fetch_rdata_valid),
      .i_fetch_rdata_ready   (fetch_rdata_ready),
      .o_fetch_rdata         (fetch_rdata),
      .i_prp_list_rd_valid   (prp_list_rd_valid),
      .o_prp_list_rd_ready   (prp_list_rd_ready),
      .i_prp_list_rd         (prp_list_rd),
      .o_prp_list_rdata_valid(prp_list_rdata_valid),
      .i_prp_list_rdata_ready(prp_list_rdata_ready),
      .o_prp_list_rdata      (prp_list_rdata),
      .i_sgl_list_rd_valid   (sgl_list_rd_valid),
      .o_sgl_list_rd_ready   (sgl_list_rd_ready),
      .i_sgl_list_rd         (sgl_list_rd),
      .o_sgl_list_rdata_valid(sgl_list_rdata_valid),
      .i_sgl_list_rdata_ready(sgl_list_rdata_ready),
      .o_sgl_list_rdata      (sgl_list_rdata),
      .i_data_rd_valid       (data_rd_valid),
      .o_data_rd_ready       (data_rd_ready),
      .i_data_rd             (data_rd),
      .o_data_rdata_valid    (data_rdata_valid),
      .i_data_rdata_ready    (data_rdata_ready),
      .o_data_rdata          (data_rdata),
      .o_host_arvalid        (o_host_arvalid),
      .i_host_arready        (i_host_arready),
      .o_host_arid           (o_host_arid),
      .o_host_araddr         (o_host_araddr),
      .o_host_arlen          (o_host_arlen),
      .o_host_arsize         (o_host_arsize),
      .o_host_arburst        (o_host_arburst),
      .o_host_aruser         (o_host_aruser),
      .i_host_rvalid         (port_host_r_valid),
      .o_host_rready         (port_host_r_ready),
      .i_host_rid            (i_host_rid),
      .i_host_rdata          (i_host_rdata),
      .i_host_rresp          (i_host_rresp),
      .i_host_rlast          (i_host_rlast),
      .i_func_rst            (func_rst),
      .o_rd_idle             (rd_idle)
  );

  ocn_host_wr #(
      .FUNCS(FUNCS)
  ) u_host_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_data_aw_valid(data_aw_valid),
      .o_data_aw_ready(data_aw_ready),
      .i_data_aw      (data_aw),
      .i_data_w_valid (data_w_valid),
      .o_data_w_ready (data_w_ready),
      .i_data_w       (data_w),
      .o_data_b_valid (data_b_valid),
      .i_data_b_ready (data_b_ready),
      .o_data_b       (data_b),
      .i_cqe_aw_valid (cqe_aw_valid),
      .o_cqe_aw_ready (cqe_aw_ready),
      .i_cqe_aw       (cqe_aw),
      .i_cqe_w_valid  (cqe_w_valid),
      .o_cqe_w_ready  (cqe_w_ready),
      .i_cqe_w        (cqe_w),
      .o_cqe_b_valid  (cqe_b_valid),
      .i_cqe_b_ready  (cqe_b_ready),
      .o_cqe_b        (cqe_b),
      .o_cqe_w_sent   (cqe_w_sent),
      .i_msix_aw_valid(msix_aw_valid),
      .o_msix_aw_ready(msix_aw_ready),
      .i_msix_aw      (msix_aw),
      .i_msix_w_valid (msix_w_valid),
      .o_msix_w_ready (msix_w_ready),
      .i_msix_w       (msix_w),
      .o_msix_b_valid (msix_b_valid),
      .i_msix_b_ready (msix_b_ready),
      .o_msix_b       (msix_b),
      .o_host_awvalid (o_host_awvalid),
      .i_host_awready (i_host_awready),
      .o_host_awid    (o_host_awid),
      .o_host_awaddr  (o_host_awaddr),
      .o_host_awlen   (o_host_awlen),
      .o_host_awsize  (o_host_awsize),
      .o_host_awburst (o_host_awburst),
      .o_host_awuser  (o_host_awuser),
      .o_host_wvalid  (o_host_wvalid),
      .i_host_wready  (i_host_wready),
      .o_host_wdata   (o_host_wdata),
      .o_host_wstrb   (o_host_wstrb),
      .o_host_wlast   (o_host_wlast),
      .i_host_bvalid  (port_host_b_valid),
      .o_host_bready  (port_host_b_ready),
      .i_host_bid     (i_host_bid),
      .i_host_bresp   (i_host_bresp),
      .i_func_rst     (func_rst),
      .o_wr_idle      (wr_idle)
  );

  ocn_buf_axi u_buf_axi (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_buf_rd_valid   (buf_rd_valid),
      .o_buf_rd_ready   (buf_rd_ready),
      .i_buf_rd         (buf_rd),
      .o_buf_rdata_valid(buf_rdata_valid),
      .i_buf_rdata_ready(buf_rdata_ready),
      .o_buf_rdata      (buf_rdata),
      .i_buf_wr_valid   (buf_wr_valid),
      .o_buf_wr_ready   (buf_wr_ready),
      .i_buf_wr         (buf_wr),
      .i_buf_wdata_valid(buf_wdata_valid),
      .o_buf_wdata_ready(buf_wdata_ready),
      .i_buf_wdata      (buf_wdata),
      .o_buf_b_valid    (buf_b_valid),
      .i_buf_b_ready    (buf_b_ready),
      .o_buf_b          (buf_b),
      .o_buf_awvalid    (o_buf_awvalid),
      .i_buf_awready    (i_buf_awready),
      .o_buf_awid       (o_buf_awid),
      .o_buf_awaddr     (o_buf_awaddr),
      .o_buf_awlen      (o_buf_awlen),
      .o_buf_awsize     (o_buf_awsize),
      .o_buf_awburst    (o_buf_awburst),
      .o_buf_wvalid     (o_buf_wvalid),
      .i_buf_wready     (i_buf_wready),
      .o_buf_wdata      (o_buf_wdata),
      .o_buf_wstrb      (o_buf_wstrb),
      .o_buf_wlast      (o_buf_wlast),
      .i_buf_bvalid     (port_buf_b_valid),
      .o_buf_bready     (port_buf_b_ready),
      .i_buf_bid        (i_buf_bid),
      .i_buf_bresp      (i_buf_bresp),
      .o_buf_arvalid    (o_buf_arvalid),
      .i_buf_arready    (i_buf_arready),
      .o_buf_arid       (o_buf_arid),
      .o_buf_araddr     (o_buf_araddr),
      .o_buf_arlen      (o_buf_arlen),
      .o_buf_arsize     (o_buf_arsize),
      .o_buf_arburst    (o_buf_arburst),
      .i_buf_rvalid     (port_buf_r_valid),
      .o_buf_rready     (port_buf_r_ready),
      .i_buf_rid        (i_buf_rid),
      .i_buf_rdata      (i_buf_rdata),
      .i_buf_rresp      (i_buf_rresp),
      .i_buf_rlast      (i_buf_rlast)
  );

  ocn_cpl #(
      .FUNCS(FUNCS)
  ) u_cpl (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cpl_req_valid       (cpl_req_valid),
      .o_cpl_req_ready       (cpl_req_ready),
      .i_cpl_req             (cpl_req),
      .o_cpl_release_valid   (cpl_release_valid),
      .i_cpl_release_ready   (cpl_release_ready),
      .o_cpl_release         (cpl_release),
      .i_cq_db_valid         (cq_db_valid),
      .o_cq_db_ready         (cq_db_ready),
      .i_cq_db               (cq_db),
      .o_cq_db_taken         (cq_db_taken),
      .i_sq_head_valid       (sq_head_valid),
      .o_sq_head_ready       (sq_head_ready),
      .i_sq_head             (sq_head),
      .o_cq_ctx_rd_valid     (cq_ctx_rd_valid),
      .o_cq_ctx_rd_qidx      (cq_ctx_rd_qidx),
      .i_cq_ctx_rd_data      (cq_ctx_rd_data),
      .o_cqe_aw_valid        (cqe_aw_valid),
      .i_cqe_aw_ready        (cqe_aw_ready),
      .o_cqe_aw              (cqe_aw),
      .o_cqe_w_valid         (cqe_w_valid),
      .i_cqe_w_ready         (cqe_w_ready),
      .o_cqe_w               (cqe_w),
      .i_cqe_b_valid         (cqe_b_valid),
      .o_cqe_b_ready         (cqe_b_ready),
      .i_cqe_b               (cqe_b),
      .i_cqe_w_sent          (cqe_w_sent),
      .o_intr_evt_valid      (intr_evt_valid),
      .i_intr_evt_ready      (intr_evt_ready),
      .o_intr_evt            (intr_evt),
      .o_intr_push_valid     (intr_push_valid),
      .o_intr_push_func      (intr_push_func),
      .o_evt_valid           (cpl_evt_valid),
      .i_evt_ready           (cpl_evt_ready),
      .o_evt                 (cpl_evt),
      .i_qbcast_valid        (qbcast_valid && qbcast_ready),
      .o_qbcast_ready        (qbcast_ready_cpl),
      .i_qbcast              (qbcast),
      .i_cpl_flush_valid     (cpl_flush_valid),
      .o_cpl_flush_ready     (cpl_flush_ready),
      .i_cpl_flush           (cpl_flush),
      .o_cpl_flush_done_valid(cpl_flush_done_valid),
      .o_cpl_flush_done      (cpl_flush_done),
      .o_cpl_fatal_valid     (cpl_fatal_valid),
      .o_cpl_fatal           (cpl_fatal),
      .o_cpl_fatal_qid       (cpl_fatal_qid),
      .i_func_res            (func_res),
      .i_func_rst            (func_rst)
  );

  ocn_intr #(
      .FUNCS(FUNCS)
  ) u_intr (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_intr_evt_valid       (intr_evt_valid),
      .o_intr_evt_ready       (intr_evt_ready),
      .i_intr_evt             (intr_evt),
      .i_intr_push_valid      (intr_push_valid),
      .i_intr_push_func       (intr_push_func),
      .i_msix_acc_valid       (msix_acc_valid),
      .o_msix_acc_ready       (msix_acc_ready),
      .i_msix_acc             (msix_acc),
      .o_msix_rsp_valid       (msix_rsp_valid),
      .o_msix_rsp             (msix_rsp),
      .o_msix_aw_valid        (msix_aw_valid),
      .i_msix_aw_ready        (msix_aw_ready),
      .o_msix_aw              (msix_aw),
      .o_msix_w_valid         (msix_w_valid),
      .i_msix_w_ready         (msix_w_ready),
      .o_msix_w               (msix_w),
      .i_msix_b_valid         (msix_b_valid),
      .o_msix_b_ready         (msix_b_ready),
      .i_msix_b               (msix_b),
      .i_ctl_valid            (intr_ctl_valid),
      .o_ctl_ready            (intr_ctl_ready),
      .i_ctl                  (intr_ctl),
      .o_ctl_rsp_valid        (intr_ctl_rsp_valid),
      .i_ctl_rsp_ready        (intr_ctl_rsp_ready),
      .o_ctl_rsp              (intr_ctl_rsp),
      .o_evt_valid            (intr_evt_fw_valid),
      .i_evt_ready            (intr_evt_fw_ready),
      .o_evt                  (intr_evt_fw),
      .i_intr_clear_valid     (intr_clear_valid),
      .o_intr_clear_ready     (intr_clear_ready),
      .i_intr_clear           (intr_clear),
      .o_intr_clear_done_valid(intr_clear_done_valid),
      .o_intr_clear_done      (intr_clear_done),
      .i_func_res             (func_res),
      .i_msix_en              (i_msix_en[FUNCS-1:0]),
      .i_func_mask            (i_func_mask[FUNCS-1:0]),
      .i_func_rst             (func_rst)
  );

  // doorbells between the register checks and their last consumer
  ocn_rst_db_track #(
      .FUNCS(FUNCS)
  ) u_db_track (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pass_valid   (db_pass_valid),
      .i_pass_func    (db_pass_func),
      .i_sq_done_valid(sq_notify_valid && sq_notify_ready),
      .i_cq_done_valid(cq_db_taken),
      .o_idle         (db_idle),
      .o_sq_inflight  (sq_db_inflight)
  );

  ocn_rst_err #(
      .FUNCS(FUNCS)
  ) u_rst_err (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_ctl_valid            (rst_err_ctl_valid),
      .o_ctl_ready            (rst_err_ctl_ready),
      .i_ctl                  (rst_err_ctl),
      .o_ctl_rsp_valid        (rst_err_ctl_rsp_valid),
      .i_ctl_rsp_ready        (rst_err_ctl_rsp_ready),
      .o_ctl_rsp              (rst_err_ctl_rsp),
      .i_crst_req_valid       (crst_req_valid),
      .o_crst_req_ready       (crst_req_ready),
      .i_crst_req             (crst_req),
      .o_rst_done_valid       (rst_done_valid),
      .o_rst_done             (rst_done),
      .o_fmark_valid          (fmark_valid),
      .i_fmark_ready          (fmark_ready),
      .o_fmark                (fmark),
      .o_cpl_flush_valid      (cpl_flush_valid),
      .i_cpl_flush_ready      (cpl_flush_ready),
      .o_cpl_flush            (cpl_flush),
      .i_cpl_flush_done_valid (cpl_flush_done_valid),
      .i_cpl_flush_done       (cpl_flush_done),
      .i_tags_zero            (tags_zero),
      .i_rd_idle              (rd_idle),
      .i_wr_idle              (wr_idle),
      .i_dma_idle             (dma_idle),
      .i_fetch_idle           (fetch_idle),
      .i_credit_idle          (credit_idle),
      .i_db_idle              (db_idle),
      .i_bar_wait             (bar_wait),
      .o_q_inval_valid        (q_inval_valid),
      .i_q_inval_ready        (q_inval_ready),
      .o_q_inval              (q_inval),
      .i_q_inval_done_valid   (q_inval_done_valid),
      .i_q_inval_done         (q_inval_done),
      .o_intr_clear_valid     (intr_clear_valid),
      .i_intr_clear_ready     (intr_clear_ready),
      .o_intr_clear           (intr_clear),
      .i_intr_clear_done_valid(intr_clear_done_valid),
      .i_intr_clear_done      (intr_clear_done),
      .i_fetch_fatal_valid    (fetch_fatal_valid),
      .i_fetch_fatal          (fetch_fatal),
      .i_fetch_fatal_qid      (fetch_fatal_qid),
      .i_cpl_fatal_valid      (cpl_fatal_valid),
      .i_cpl_fatal            (cpl_fatal),
      .i_cpl_fatal_qid        (cpl_fatal_qid),
      .o_evt_valid            (rst_err_evt_valid),
      .i_evt_ready            (rst_err_evt_ready),
      .o_evt                  (rst_err_evt),
      .o_func_rst             (func_rst),
      .o_func_flr             (func_flr),
      .o_func_cfs             (func_cfs)
  );

  ocn_fw_if #(
      .FUNCS(FUNCS)
  ) u_fw_if (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_adm_cmd_valid          (adm_cmd_valid),
      .o_adm_cmd_ready          (adm_cmd_ready),
      .i_adm_cmd                (adm_cmd),
      .o_fw_adm_valid           (o_fw_adm_valid),
      .i_fw_adm_ready           (i_fw_adm_ready),
      .o_fw_adm                 (o_fw_adm),
      .o_adm_pop_valid          (adm_pop_valid),
      .i_fw_ctl_valid           (port_fw_ctl_valid),
      .o_fw_ctl_ready           (port_fw_ctl_ready),
      .i_fw_ctl                 (i_fw_ctl),
      .o_fw_ctl_rsp_valid       (o_fw_ctl_rsp_valid),
      .i_fw_ctl_rsp_ready       (i_fw_ctl_rsp_ready),
      .o_fw_ctl_rsp             (o_fw_ctl_rsp),
      .o_qctx_ctl_valid         (qctx_ctl_valid),
      .i_qctx_ctl_ready         (qctx_ctl_ready),
      .o_qctx_ctl               (qctx_ctl),
      .i_qctx_ctl_rsp_valid     (qctx_ctl_rsp_valid),
      .o_qctx_ctl_rsp_ready     (qctx_ctl_rsp_ready),
      .i_qctx_ctl_rsp           (qctx_ctl_rsp),
      .o_fetch_arb_ctl_valid    (fetch_arb_ctl_valid),
      .i_fetch_arb_ctl_ready    (fetch_arb_ctl_ready),
      .o_fetch_arb_ctl          (fetch_arb_ctl),
      .i_fetch_arb_ctl_rsp_valid(fetch_arb_ctl_rsp_valid),
      .o_fetch_arb_ctl_rsp_ready(fetch_arb_ctl_rsp_ready),
      .i_fetch_arb_ctl_rsp      (fetch_arb_ctl_rsp),
      .o_cmd_parse_ctl_valid    (cmd_parse_ctl_valid),
      .i_cmd_parse_ctl_ready    (cmd_parse_ctl_ready),
      .o_cmd_parse_ctl          (cmd_parse_ctl),
      .i_cmd_parse_ctl_rsp_valid(cmd_parse_ctl_rsp_valid),
      .o_cmd_parse_ctl_rsp_ready(cmd_parse_ctl_rsp_ready),
      .i_cmd_parse_ctl_rsp      (cmd_parse_ctl_rsp),
      .o_sqe_fetch_ctl_valid    (sqe_fetch_ctl_valid),
      .i_sqe_fetch_ctl_ready    (sqe_fetch_ctl_ready),
      .o_sqe_fetch_ctl          (sqe_fetch_ctl),
      .o_dma_ctl_valid          (dma_ctl_valid),
      .i_dma_ctl_ready          (dma_ctl_ready),
      .o_dma_ctl                (dma_ctl),
      .i_dma_ctl_rsp_valid      (dma_ctl_rsp_valid),
      .o_dma_ctl_rsp_ready      (dma_ctl_rsp_ready),
      .i_dma_ctl_rsp            (dma_ctl_rsp),
      .o_intr_ctl_valid         (intr_ctl_valid),
      .i_intr_ctl_ready         (intr_ctl_ready),
      .o_intr_ctl               (intr_ctl),
      .i_intr_ctl_rsp_valid     (intr_ctl_rsp_valid),
      .o_intr_ctl_rsp_ready     (intr_ctl_rsp_ready),
      .i_intr_ctl_rsp           (intr_ctl_rsp),
      .o_host_rd_ctl_valid      (host_rd_ctl_valid),
      .i_host_rd_ctl_ready      (host_rd_ctl_ready),
      .o_host_rd_ctl            (host_rd_ctl),
      .i_host_rd_ctl_rsp_valid  (host_rd_ctl_rsp_valid),
      .o_host_rd_ctl_rsp_ready  (host_rd_ctl_rsp_ready),
      .i_host_rd_ctl_rsp        (host_rd_ctl_rsp),
      .o_rst_err_ctl_valid      (rst_err_ctl_valid),
      .i_rst_err_ctl_ready      (rst_err_ctl_ready),
      .o_rst_err_ctl            (rst_err_ctl),
      .i_rst_err_ctl_rsp_valid  (rst_err_ctl_rsp_valid),
      .o_rst_err_ctl_rsp_ready  (rst_err_ctl_rsp_ready),
      .i_rst_err_ctl_rsp        (rst_err_ctl_rsp),
      .o_regs_ctl_valid         (regs_ctl_valid),
      .i_regs_ctl_ready         (regs_ctl_ready),
      .o_regs_ctl               (regs_ctl),
      .i_regs_ctl_rsp_valid     (regs_ctl_rsp_valid),
      .o_regs_ctl_rsp_ready     (regs_ctl_rsp_ready),
      .i_regs_ctl_rsp           (regs_ctl_rsp),
      .i_fw_xfer_valid          (port_fw_xfer_valid),
      .o_fw_xfer_ready          (port_fw_xfer_ready),
      .i_fw_xfer                (i_fw_xfer),
      .o_fw_xfer_valid          (fw_xfer_valid),
      .i_fw_xfer_ready          (fw_xfer_ready),
      .o_fw_xfer                (fw_xfer),
      .i_fw_done_valid          (fw_done_valid),
      .o_fw_done_ready          (fw_done_ready),
      .i_fw_done                (fw_done),
      .o_fw_done_valid          (o_fw_done_valid),
      .i_fw_done_ready          (i_fw_done_ready),
      .o_fw_done                (o_fw_done),
      .i_regs_evt_valid         (regs_evt_valid),
      .o_regs_evt_ready         (regs_evt_ready),
      .i_regs_evt               (regs_evt),
      .i_cpl_evt_valid          (cpl_evt_valid),
      .o_cpl_evt_ready          (cpl_evt_ready),
      .i_cpl_evt                (cpl_evt),
      .i_tag_evt_valid          (tag_evt_valid),
      .o_tag_evt_ready          (tag_evt_ready),
      .i_tag_evt                (tag_evt),
      .i_intr_evt_fw_valid      (intr_evt_fw_valid),
      .o_intr_evt_fw_ready      (intr_evt_fw_ready),
      .i_intr_evt_fw            (intr_evt_fw),
      .i_rst_err_evt_valid      (rst_err_evt_valid),
      .o_rst_err_evt_ready      (rst_err_evt_ready),
      .i_rst_err_evt            (rst_err_evt),
      .o_fw_evt_valid           (o_fw_evt_valid),
      .i_fw_evt_ready           (i_fw_evt_ready),
      .o_fw_evt                 (o_fw_evt)
  );

  ocn_be_if u_be_if (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_be_cmd_valid (be_cmd_valid),
      .o_be_cmd_ready (be_cmd_ready),
      .i_be_cmd       (be_cmd),
      .o_be_cmd_valid (o_be_cmd_valid),
      .i_be_cmd_ready (i_be_cmd_ready),
      .o_be_cmd       (o_be_cmd),
      .o_io_pop_valid (io_pop_valid),
      .i_be_xfer_valid(port_be_xfer_valid),
      .o_be_xfer_ready(port_be_xfer_ready),
      .i_be_xfer      (i_be_xfer),
      .o_be_xfer_valid(be_xfer_valid),
      .i_be_xfer_ready(be_xfer_ready),
      .o_be_xfer      (be_xfer),
      .i_be_done_valid(be_done_valid),
      .o_be_done_ready(be_done_ready),
      .i_be_done      (be_done),
      .o_be_done_valid(o_be_done_valid),
      .i_be_done_ready(i_be_done_ready),
      .o_be_done      (o_be_done)
  );

  // size checks
  // The control request fields, the event info and the fetch arbiter's
  // overflow sum are laid out for the largest sizes, and the host read slot
  // groups must sit on boundaries of their own size because the reorder RAM
  // takes a slot's bank address from the low bits of its ID.
  if (NUM_FUNC < 1 || NUM_FUNC > 64) begin : g_check_func
    $error("ocn_top: NUM_FUNC must be 1 to 64");
  end
  if (NUM_IOQ < 1 || NUM_IOQ > 1024 || NUM_VEC < 1 || NUM_VEC > 1024) begin : g_check_pools
    $error("ocn_top: NUM_IOQ and NUM_VEC must be 1 to 1024");
  end
  if (NUM_NS > 256 || $countones(NUM_NS) != 1) begin : g_check_ns
    $error("ocn_top: NUM_NS must be a power of two up to 256");
  end
  if (NUM_TAG > 4096 || NUM_TAG <= ADMIN_TAGS * NUM_FUNC) begin : g_check_tags
    $error("ocn_top: NUM_TAG must be at most 4096 and leave I/O tags after the admin tags");
  end
  if (FETCH_RD_SLOTS < DEF_FETCH_LIMIT || FETCH_RD_SLOTS > 63
      || DATA_RD_SLOTS < 1 || DATA_RD_SLOTS > 127) begin : g_check_slot_counts
    $error("ocn_top: FETCH_RD_SLOTS must be 6 to 63 and DATA_RD_SLOTS 1 to 127");
  end
  if ($countones(LIST_RD_SLOTS) != 1 || $countones(FETCH_RD_SLOTS) != 1) begin : g_check_slot_size
    $error("ocn_top: LIST_RD_SLOTS and FETCH_RD_SLOTS must be powers of two");
  end
  if (DATA_RD_SLOTS % LIST_RD_SLOTS != 0) begin : g_check_list_base
    $error("ocn_top: DATA_RD_SLOTS must be a multiple of LIST_RD_SLOTS");
  end
  if ((DATA_RD_SLOTS + LIST_RD_SLOTS) % FETCH_RD_SLOTS != 0) begin : g_check_fetch_base
    $error("ocn_top: DATA_RD_SLOTS + LIST_RD_SLOTS must be a multiple of FETCH_RD_SLOTS");
  end

endmodule
