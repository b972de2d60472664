module ocn_regs
  import ocn_pkg::*;
  import ocn_regs_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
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

    // doorbells
    output logic    o_sq_db_valid,
    input  logic    i_sq_db_ready,
    output sq_db_t  o_sq_db,
    output logic    o_cq_db_valid,
    input  logic    i_cq_db_ready,
    output cq_db_t  o_cq_db,
    output logic [1:0] o_db_pass_valid,
    output func_t   o_db_pass_func,
    output logic    o_db_ctx_rd_valid,
    output qidx_t   o_db_ctx_rd_qidx,
    input  db_ctx_t i_db_ctx_rd_data,
    input  logic [NUM_QSLOT-1:0] i_sq_deleting,

    // admin queue create
    output logic     o_adm_create_valid,
    input  logic     i_adm_create_ready,
    output ctl_req_t o_adm_create,
    input  logic     i_adm_create_rsp_valid,
    // only the function and the result of the response are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctl_rsp_t i_adm_create_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // controller reset
    output logic          o_crst_req_valid,
    input  logic          i_crst_req_ready,
    output func_rst_req_t o_crst_req,
    input  logic          i_rst_done_valid,
    input  func_rst_req_t i_rst_done,

    // msix table and pba
    output logic                       o_msix_acc_valid,
    input  logic                       i_msix_acc_ready,
    output msix_acc_t                  o_msix_acc,
    input  logic                       i_msix_rsp_valid,
    input  logic      [BAR_DATA_W-1:0] i_msix_rsp,

    // firmware control requests
    input  logic     i_ctl_valid,
    output logic     o_ctl_ready,
    // the shutdown status request has no second argument
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctl_req_t i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_ctl_rsp_valid,
    input  logic     i_ctl_rsp_ready,
    output ctl_rsp_t o_ctl_rsp,

    // events
    output logic o_evt_valid,
    input  logic i_evt_ready,
    output evt_t o_evt,

    // levels
    input  func_res_t [FUNCS-1:0] i_func_res,
    input  logic      [FUNCS-1:0] i_func_rst,
    input  logic      [FUNCS-1:0] i_func_flr,
    input  logic      [FUNCS-1:0] i_func_cfs,
    output func_cfg_t [FUNCS-1:0] o_func_cfg,

    // beats taken before the reset of their function, still to be handled
    output logic [FUNCS-1:0] o_bar_wait
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int AQ_W = 2 * (HADDR_W - 12);
  localparam int ADM_DEPTH = 2;
  localparam int ADM_COUNT_W = $clog2(ADM_DEPTH + 1);
  localparam int MSIX_DEPTH = 4;
  localparam int MSIX_COUNT_W = $clog2(MSIX_DEPTH + 1);
  localparam int MSIX_PTR_W = $clog2(MSIX_DEPTH);
  localparam int ADM_CNT_W = 2;

  typedef enum logic [2:0] {
    RG_REG  = 3'd0,
    RG_DB   = 3'd1,
    RG_MSIX = 3'd2,
    RG_PBA  = 3'd3,
    RG_NONE = 3'd4
  } region_e;

  typedef struct packed {
    logic [11:0] asqs;
    logic [11:0] acqs;
  } aqa_t;

  typedef struct packed {
    logic [HADDR_W-13:0] asq;
    logic [HADDR_W-13:0] acq;
  } aq_t;

  // per-function registers
  ctrl_state_e                    state_r          [FUNCS];
  cc_t                            cc_r             [FUNCS];
  aqa_t                           aqa_r            [FUNCS];
  logic        [       FUNCS-1:0] rdy_r;
  logic        [             1:0] shst_r           [FUNCS];
  logic        [       FUNCS-1:0] cfs_en_r;
  logic        [       FUNCS-1:0] aq_valid_r;
  logic        [   ADM_CNT_W-1:0] adm_cnt_r        [FUNCS];
  logic        [       FUNCS-1:0] crst_pend_r;
  logic        [       FUNCS-1:0] cc_evt_pend_r;
  logic        [       FUNCS-1:0] fatal_pend_r;
  logic        [       FUNCS-1:0] resetting;

  // beat intake
  logic                           acc_valid;
  logic                           acc_ready;
  logic                           running_r;
  bar_acc_t                       acc;
  logic                           resp_room;
  logic                           acc_take;
  logic                           db_room;
  logic                           db_any;
  logic        [             1:0] db_inflight;
  logic                           new_cc;
  logic                           new_msix;

  // stage 1
  logic                           s1_valid_r;
  bar_acc_t                       s1_r;
  logic                           s1_func_ok;
  logic        [      FIDX_W-1:0] s1_fidx;
  region_e                        s1_region;
  logic                           s1_cc;
  logic                           s1_msix;

  // stage 2
  logic                           s2_valid_r;
  bar_acc_t                       s2_r;
  region_e                        s2_region_r;
  logic                           s2_func_ok_r;
  logic        [            11:0] s1_qid;
  logic        [        QIDX_W:0] s1_qid_sum;
  logic                           s1_db_in_range;
  qidx_t                          s1_db_qidx;
  logic                           s2_db_in_range_r;
  qidx_t                          s2_db_qidx_r;
  logic        [ VEC_COUNT_W-1:0] s2_vcount_r;
  logic                           s2_cc_r;
  logic                           s2_msix_r;
  logic        [      FIDX_W-1:0] s2_fidx;
  logic                           s2_blocked;
  logic                           s2_lo_wr;
  logic                           s2_hi_wr;
  ctrl_state_e                    s2_state;
  cc_t                            s2_cc;
  aqa_t                           s2_aqa;
  logic                           s2_rdy;
  aq_t                            s2_aq;
  aq_t                            aq_rd_data;
  logic                           aq_fwd_valid_r;
  logic        [      FIDX_W-1:0] aq_fwd_fidx_r;
  aq_t                            aq_fwd_r;

  // stage 2 results
  logic        [  BAR_DATA_W-1:0] reg_rdata;
  logic                           b_push;
  bar_b_t                         b_entry;
  logic                           r_push;
  bar_r_t                         r_entry;
  logic                           cc_wr;
  logic                           aq_wr_ok;
  logic                           aqa_wr;
  logic                           asq_wr;
  logic                           acq_wr;
  aq_t                            aq_next;
  cc_t                            cc_new;
  cc_t                            wr_cc;
  ctrl_state_e                    wr_state;
  logic                           wr_apply;
  logic                           wr_enable;
  logic                           wr_fail;
  logic                           wr_crst;
  logic                           wr_cc_evt;
  logic                           enable_ok;
  logic                           adm_push;
  ctl_req_t                       adm_entry;
  logic                           msix_push;
  msix_acc_t                      msix_entry;
  logic        [             7:0] msix_strb;

  // output queues
  logic                           sq_evt_valid;
  evt_t                           sq_evt;
  logic                           sq_evt_pop;
  logic                           cq_evt_valid;
  evt_t                           cq_evt;
  logic                           cq_evt_pop;
  logic                           adm_in_ready;
  logic        [ ADM_COUNT_W-1:0] adm_count;
  logic                           msix_in_ready;
  logic        [MSIX_COUNT_W-1:0] msix_count;

  // controller reset requests
  logic                           crst_pick_valid;
  logic        [       FUNCS-1:0] crst_pick_grant;
  logic        [      FIDX_W-1:0] crst_pick_index;
  logic                           crst_load;
  logic                           crst_valid_r;
  func_t                          crst_func_r;

  // events
  logic                           cc_pick_valid;
  logic        [       FUNCS-1:0] cc_pick_grant;
  logic        [      FIDX_W-1:0] cc_pick_index;
  logic                           fatal_pick_valid;
  logic        [       FUNCS-1:0] fatal_pick_grant;
  logic        [      FIDX_W-1:0] fatal_pick_index;
  logic        [             3:0] src_req;
  logic                           src_valid;
  logic        [             3:0] src_grant;
  logic        [             1:0] src_index;
  logic                           evt_load;
  logic                           evt_valid_r;
  evt_t                           evt_r;
  evt_t                           evt_next;

  // control requests
  logic                           ctl_take;
  logic                           ctl_ok;
  logic                           ctl_func_ok;
  logic        [      FIDX_W-1:0] ctl_fidx;
  logic                           ctl_rsp_valid_r;
  ctl_rsp_t                       ctl_rsp_r;

  // beats held from before a reset
  typedef struct packed {
    func_t func;
    logic  rst;
  } msix_tag_t;

  logic      [     FUNCS-1:0] bar_wait_flr;
  logic      [     FUNCS-1:0] bar_wait_rst;
  logic      [     FUNCS-1:0] wait_flr;
  logic      [     FUNCS-1:0] wait_rst;
  logic      [     FUNCS-1:0] bar_wait_r;
  msix_tag_t                  msix_tag_r    [MSIX_DEPTH];
  logic      [MSIX_PTR_W-1:0] msix_wr_ptr_r;
  logic      [MSIX_PTR_W-1:0] msix_rd_ptr_r;

  // one-hot function of a beat, none for a reserved window
  function automatic logic [FUNCS-1:0] func_bit(func_t func);
    return 32'(func) < FUNCS ? FUNCS'(1) << func : '0;
  endfunction

  // AXI side
  ocn_regs_bar #(
      .FUNCS   (FUNCS),
      .INFLIGHT(3)
  ) u_bar (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bar_awvalid   (i_bar_awvalid),
      .o_bar_awready   (o_bar_awready),
      .i_bar_awid      (i_bar_awid),
      .i_bar_awaddr    (i_bar_awaddr),
      .i_bar_awlen     (i_bar_awlen),
      .i_bar_awsize    (i_bar_awsize),
      .i_bar_awburst   (i_bar_awburst),
      .i_bar_wvalid    (i_bar_wvalid),
      .o_bar_wready    (o_bar_wready),
      .i_bar_wdata     (i_bar_wdata),
      .i_bar_wstrb     (i_bar_wstrb),
      .i_bar_wlast     (i_bar_wlast),
      .o_bar_bvalid    (o_bar_bvalid),
      .i_bar_bready    (i_bar_bready),
      .o_bar_bid       (o_bar_bid),
      .o_bar_bresp     (o_bar_bresp),
      .i_bar_arvalid   (i_bar_arvalid),
      .o_bar_arready   (o_bar_arready),
      .i_bar_arid      (i_bar_arid),
      .i_bar_araddr    (i_bar_araddr),
      .i_bar_arlen     (i_bar_arlen),
      .i_bar_arsize    (i_bar_arsize),
      .i_bar_arburst   (i_bar_arburst),
      .o_bar_rvalid    (o_bar_rvalid),
      .i_bar_rready    (i_bar_rready),
      .o_bar_rid       (o_bar_rid),
      .o_bar_rdata     (o_bar_rdata),
      .o_bar_rresp     (o_bar_rresp),
      .o_bar_rlast     (o_bar_rlast),
      .o_acc_valid     (acc_valid),
      .i_acc_ready     (acc_ready),
      .o_acc           (acc),
      .o_resp_room     (resp_room),
      .i_b_push        (b_push),
      .i_b             (b_entry),
      .i_r_push        (r_push),
      .i_r             (r_entry),
      .i_msix_rsp_valid(i_msix_rsp_valid),
      .i_msix_rsp      (i_msix_rsp),
      .i_func_flr      (i_func_flr),
      .i_func_rst      (i_func_rst | resetting),
      .o_wait_flr      (bar_wait_flr),
      .o_wait_rst      (bar_wait_rst)
  );

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // Beats enter only with room for them in every queue they may fill, so the
  // pipeline never stalls once a beat is in it.
  assign new_cc = acc.write && acc.word == WORD_CC;
  assign new_msix = acc.word >= WORD_MSIX_FIRST;
  assign acc_ready = running_r && resp_room && db_room
      && 32'(adm_count) + 32'(s1_valid_r && s1_cc) + 32'(s2_valid_r && s2_cc_r) + 32'(new_cc)
      <= ADM_DEPTH
      && 32'(msix_count) + 32'(s1_valid_r && s1_msix) + 32'(s2_valid_r && s2_msix_r)
      + 32'(new_msix) <= MSIX_DEPTH;
  assign acc_take = acc_valid && acc_ready;

  // stage 1: region decode and RAM read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= acc_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_take) begin
      s1_r <= acc;
    end
  end

  assign s1_func_ok = 32'(s1_r.func) < FUNCS;
  assign s1_fidx = s1_func_ok ? FIDX_W'(s1_r.func) : '0;
  assign s1_cc = s1_r.write && s1_r.word == WORD_CC;
  assign s1_msix = s1_r.word >= WORD_MSIX_FIRST;

  always_comb begin
    if (!s1_func_ok) begin
      s1_region = RG_NONE;
    end else if (s1_r.word < WORD_DB_FIRST) begin
      s1_region = RG_REG;
    end else if (s1_r.word < WORD_MSIX_FIRST) begin
      s1_region = RG_DB;
    end else if (s1_r.word < WORD_PBA_FIRST) begin
      s1_region = RG_MSIX;
    end else if (s1_r.word < WORD_PBA_END) begin
      s1_region = RG_PBA;
    end else begin
      s1_region = RG_NONE;
    end
  end

  ocn_ram_1r1w #(
      .WIDTH(AQ_W),
      .DEPTH(FUNCS)
  ) u_aq_ram (
      .i_clk    (i_clk),
      .i_wr_en  (asq_wr || acq_wr),
      .i_wr_addr(s2_fidx),
      .i_wr_data(aq_next),
      .i_rd_en  (s1_valid_r && s1_func_ok),
      .i_rd_addr(s1_fidx),
      .o_rd_data(aq_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  // doorbell QID to qidx through the function's range, QID 0 is the admin queue
  assign s1_qid = s1_r.word[11:0] - 12'h200;
  assign s1_qid_sum = (QIDX_W + 1)'(i_func_res[s1_fidx].qbase)
      + (QIDX_W + 1)'(s1_qid[QIDX_W-1:0]) - 1'b1;

  always_comb begin
    if (s1_qid == '0) begin
      s1_db_in_range = 1'b1;
      s1_db_qidx = admin_qidx(s1_r.func);
    end else begin
      s1_db_in_range = 12'(i_func_res[s1_fidx].qcount) >= s1_qid
          && s1_qid_sum < (QIDX_W + 1)'(NUM_IOQ);
      s1_db_qidx = qidx_t'(s1_qid_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_r             <= s1_r;
      s2_region_r      <= s1_region;
      s2_func_ok_r     <= s1_func_ok;
      s2_db_in_range_r <= s1_db_in_range;
      s2_db_qidx_r     <= s1_db_qidx;
      s2_vcount_r      <= i_func_res[s1_fidx].vcount;
      s2_cc_r          <= s1_cc;
      s2_msix_r        <= s1_msix;
    end
  end

  // Stage 2 judges a beat by the FLR and reset state taken at its handshake. A
  // reset that starts later is seen through the controller state, which every
  // beat ahead has already passed.
  assign s2_fidx = s2_func_ok_r ? FIDX_W'(s2_r.func) : '0;
  assign s2_blocked = s2_r.err || s2_r.flr || !s2_func_ok_r;
  assign s2_lo_wr = s2_r.write && &s2_r.wstrb[3:0];
  assign s2_hi_wr = s2_r.write && &s2_r.wstrb[7:4];
  assign s2_state = state_r[s2_fidx];
  assign s2_cc = cc_r[s2_fidx];
  assign s2_aqa = aqa_r[s2_fidx];
  assign s2_rdy = rdy_r[s2_fidx];

  // the previous beat's write has not reached the RAM read of this one
  always_comb begin
    if (!aq_valid_r[s2_fidx]) begin
      s2_aq = '0;
    end else if (aq_fwd_valid_r && aq_fwd_fidx_r == s2_fidx) begin
      s2_aq = aq_fwd_r;
    end else begin
      s2_aq = aq_rd_data;
    end
  end

  // register read data
  always_comb begin
    reg_rdata = '0;
    unique case (s2_r.word)
      WORD_CAP: reg_rdata = CAP_VALUE;
      WORD_VS:  reg_rdata = {32'h0, VS_VALUE};
      WORD_CC:  reg_rdata = {cc_to_dword(s2_cc), 32'h0};
      WORD_CSTS: begin
        reg_rdata[32] = s2_rdy;
        reg_rdata[33] = i_func_cfs[s2_fidx] || cfs_en_r[s2_fidx];
        reg_rdata[35:34] = shst_r[s2_fidx];
      end
      WORD_AQA: reg_rdata = {4'h0, s2_aqa.acqs, 4'h0, s2_aqa.asqs, 32'h0};
      WORD_ASQ: reg_rdata = {s2_aq.asq, 12'h000};
      WORD_ACQ: reg_rdata = {s2_aq.acq, 12'h000};
      default:  reg_rdata = '0;
    endcase
  end

  // read data and write responses
  assign r_push = s2_valid_r && !s2_r.write;
  assign b_push = s2_valid_r && s2_r.write && s2_r.last;

  always_comb begin
    r_entry.id   = s2_r.id;
    r_entry.resp = s2_r.err ? RESP_SLVERR : RESP_OKAY;
    r_entry.last = s2_r.last;
    r_entry.msix = msix_push;
    r_entry.data = (!s2_blocked && s2_region_r == RG_REG) ? reg_rdata : '0;
    b_entry.id   = s2_r.id;
    b_entry.resp = s2_r.err ? RESP_SLVERR : RESP_OKAY;
  end

  // register writes
  assign cc_wr = s2_valid_r && !s2_blocked && !s2_r.rst && s2_region_r == RG_REG
      && s2_r.word == WORD_CC && s2_hi_wr;
  assign aq_wr_ok = s2_valid_r && !s2_blocked && s2_region_r == RG_REG && !s2_cc.en && !s2_rdy;
  assign aqa_wr = aq_wr_ok && s2_r.word == WORD_AQA && s2_hi_wr;
  assign asq_wr = aq_wr_ok && s2_r.word == WORD_ASQ && (s2_lo_wr || s2_hi_wr);
  assign acq_wr = aq_wr_ok && s2_r.word == WORD_ACQ && (s2_lo_wr || s2_hi_wr);

  always_comb begin
    aq_next = s2_aq;
    if (asq_wr) begin
      if (s2_lo_wr) begin
        aq_next.asq[19:0] = s2_r.wdata[31:12];
      end
      if (s2_hi_wr) begin
        aq_next.asq[51:20] = s2_r.wdata[63:32];
      end
    end
    if (acq_wr) begin
      if (s2_lo_wr) begin
        aq_next.acq[19:0] = s2_r.wdata[31:12];
      end
      if (s2_hi_wr) begin
        aq_next.acq[51:20] = s2_r.wdata[63:32];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aq_fwd_valid_r <= 1'b0;
    end else begin
      aq_fwd_valid_r <= asq_wr || acq_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (asq_wr || acq_wr) begin
      aq_fwd_fidx_r <= s2_fidx;
      aq_fwd_r      <= aq_next;
    end
  end

  // CC write against the controller state
  assign cc_new = cc_from_dword(s2_r.wdata[63:32]);
  assign enable_ok = cc_new.css == 3'd0 && cc_new.mps <= 4'd4 && cc_new.ams <= 3'd1
      && s2_aqa.asqs != '0 && s2_aqa.acqs != '0;

  always_comb begin
    wr_apply = 1'b0;
    wr_cc = s2_cc;
    wr_state = s2_state;
    wr_enable = 1'b0;
    wr_fail = 1'b0;
    wr_crst = 1'b0;
    wr_cc_evt = 1'b0;
    if (cc_wr) begin
      unique case (s2_state)
        CS_OFF: begin
          wr_apply = 1'b1;
          wr_cc = cc_new;
          if (cc_new.en && enable_ok) begin
            wr_state  = CS_ENABLING;
            wr_enable = 1'b1;
          end else if (cc_new.en) begin
            wr_state = CS_FAILED;
            wr_fail  = 1'b1;
          end
        end
        CS_ENABLING, CS_READY, CS_FAILED: begin
          // with EN set only EN and SHN change
          wr_apply  = 1'b1;
          wr_cc.en  = cc_new.en;
          wr_cc.shn = cc_new.shn;
          if (s2_cc.en && !cc_new.en) begin
            wr_cc_evt = 1'b1;
            if (s2_state != CS_ENABLING) begin
              wr_state = CS_RESETTING;
              wr_crst  = 1'b1;
            end
          end else if (s2_rdy && cc_new.shn != s2_cc.shn) begin
            wr_cc_evt = 1'b1;
          end
        end
        default: wr_apply = 1'b0;
      endcase
    end
  end

  // admin queue create at enable
  assign adm_push = wr_enable;

  always_comb begin
    adm_entry.op = CTL_ADMIN_CREATE;
    adm_entry.func = s2_r.func;
    adm_entry.index = '0;
    adm_entry.arg0 = {s2_aq.asq, s2_aqa.asqs};
    adm_entry.arg1 = {s2_aq.acq, s2_aqa.acqs};
  end

  ocn_fifo #(
      .WIDTH($bits(ctl_req_t)),
      .DEPTH(ADM_DEPTH)
  ) u_adm_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (adm_push),
      .o_in_ready (adm_in_ready),
      .i_in_data  (adm_entry),
      .o_out_valid(o_adm_create_valid),
      .i_out_ready(i_adm_create_ready),
      .o_out_data (o_adm_create),
      .o_count    (adm_count)
  );

  // msix table and pba, entries past the function's vectors are reserved
  assign msix_strb = {{4{&s2_r.wstrb[7:4]}}, {4{&s2_r.wstrb[3:0]}}};

  always_comb begin
    msix_push = 1'b0;
    if (s2_valid_r && !s2_blocked) begin
      if (s2_region_r == RG_MSIX) begin
        msix_push = RES_VCOUNT_W'(s2_r.word[10:1]) < RES_VCOUNT_W'(s2_vcount_r) && (!s2_r.write || msix_strb != '0);
      end else if (s2_region_r == RG_PBA) begin
        msix_push = !s2_r.write;
      end
    end
    msix_entry.write = s2_r.write;
    msix_entry.func = s2_r.func;
    msix_entry.region_pba = s2_region_r == RG_PBA;
    msix_entry.offset = {1'b0, s2_r.word[10:0], 3'b000};
    msix_entry.wdata = s2_r.write ? s2_r.wdata : '0;
    msix_entry.wstrb = s2_r.write ? msix_strb : '0;
  end

  ocn_fifo #(
      .WIDTH($bits(msix_acc_t)),
      .DEPTH(MSIX_DEPTH)
  ) u_msix_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (msix_push),
      .o_in_ready (msix_in_ready),
      .i_in_data  (msix_entry),
      .o_out_valid(o_msix_acc_valid),
      .i_out_ready(i_msix_acc_ready),
      .o_out_data (o_msix_acc),
      .o_count    (msix_count)
  );

  // doorbells
  assign db_inflight = 2'(s1_valid_r) + 2'(s2_valid_r);
  assign db_any = s2_valid_r && !s2_blocked && s2_region_r == RG_DB && s2_state == CS_READY
      && !s2_r.rst && (s2_lo_wr || s2_hi_wr);

  ocn_regs_db #(
      .FUNCS(FUNCS)
  ) u_db (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (db_any),
      .i_func           (s2_r.func),
      .i_word           (s2_r.word[11:0]),
      .i_sq_wr          (s2_lo_wr),
      .i_cq_wr          (s2_hi_wr),
      .i_sq_value       (s2_r.wdata[15:0]),
      .i_cq_value       (s2_r.wdata[47:32]),
      .i_in_range       (s2_db_in_range_r),
      .i_qidx           (s2_db_qidx_r),
      .i_inflight       (db_inflight),
      .o_room           (db_room),
      .o_db_ctx_rd_valid(o_db_ctx_rd_valid),
      .o_db_ctx_rd_qidx (o_db_ctx_rd_qidx),
      .i_db_ctx_rd_data (i_db_ctx_rd_data),
      .i_sq_deleting    (i_sq_deleting),
      .o_sq_db_valid    (o_sq_db_valid),
      .i_sq_db_ready    (i_sq_db_ready),
      .o_sq_db          (o_sq_db),
      .o_cq_db_valid    (o_cq_db_valid),
      .i_cq_db_ready    (i_cq_db_ready),
      .o_cq_db          (o_cq_db),
      .o_sq_evt_valid   (sq_evt_valid),
      .i_sq_evt_ready   (sq_evt_pop),
      .o_sq_evt         (sq_evt),
      .o_cq_evt_valid   (cq_evt_valid),
      .i_cq_evt_ready   (cq_evt_pop),
      .o_cq_evt         (cq_evt),
      .i_func_rst       (i_func_rst),
      .o_pass_valid     (o_db_pass_valid),
      .o_pass_func      (o_db_pass_func)
  );

  // function of each queued msix access, in queue order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msix_wr_ptr_r <= '0;
      msix_rd_ptr_r <= '0;
    end else begin
      if (msix_push) begin
        msix_wr_ptr_r <= msix_wr_ptr_r + 1'b1;
      end
      if (o_msix_acc_valid && i_msix_acc_ready) begin
        msix_rd_ptr_r <= msix_rd_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (msix_push) begin
      msix_tag_r[msix_wr_ptr_r] <= '{func: s2_r.func, rst: s2_r.rst};
    end
  end

  // Hold the end of a reset while a beat of its function taken before the
  // start is still here, or the beat would see the reset values. Every queued
  // msix access counts for an FLR, so it reaches the interrupt unit ahead of
  // the table clear. New beats of the function carry the reset state and are
  // not counted, so traffic cannot hold the drain.
  always_comb begin
    wait_flr = bar_wait_flr;
    wait_rst = bar_wait_rst;
    if (s1_valid_r && !s1_r.flr) begin
      wait_flr |= func_bit(s1_r.func);
    end
    if (s1_valid_r && !s1_r.rst) begin
      wait_rst |= func_bit(s1_r.func);
    end
    if (s2_valid_r && !s2_r.flr) begin
      wait_flr |= func_bit(s2_r.func);
    end
    if (s2_valid_r && !s2_r.rst) begin
      wait_rst |= func_bit(s2_r.func);
    end
    // an enable from such a beat has its admin queues made before they are removed
    for (int f = 0; f < FUNCS; f++) begin
      if (adm_cnt_r[f] != '0) begin
        wait_flr[f] = 1'b1;
      end
    end
    for (int i = 0; i < MSIX_DEPTH; i++) begin
      if (MSIX_COUNT_W'(MSIX_PTR_W'(i) - msix_rd_ptr_r) < msix_count) begin
        wait_flr |= func_bit(msix_tag_r[i].func);
        if (!msix_tag_r[i].rst) begin
          wait_rst |= func_bit(msix_tag_r[i].func);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bar_wait_r <= '0;
    end else begin
      bar_wait_r <= (i_func_flr & wait_flr) | (i_func_rst & ~i_func_flr & wait_rst);
    end
  end

  assign o_bar_wait = bar_wait_r;

  // control requests: shutdown status
  // one request per response, so the response ready stays off the request port
  assign o_ctl_ready = running_r && !ctl_rsp_valid_r;
  assign ctl_take = i_ctl_valid && o_ctl_ready;
  assign ctl_func_ok = 32'(i_ctl.func) < FUNCS;
  assign ctl_fidx = ctl_func_ok ? FIDX_W'(i_ctl.func) : '0;
  assign ctl_ok = i_ctl.op == CTL_SHN_STATUS && ctl_func_ok && !i_func_flr[ctl_fidx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_rsp_valid_r <= 1'b0;
    end else if (ctl_take) begin
      ctl_rsp_valid_r <= 1'b1;
    end else if (i_ctl_rsp_ready) begin
      ctl_rsp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctl_take) begin
      ctl_rsp_r.op    <= i_ctl.op;
      ctl_rsp_r.func  <= i_ctl.func;
      ctl_rsp_r.index <= i_ctl.index;
      ctl_rsp_r.rc    <= ctl_ok ? CR_OK : CR_INVALID;
      ctl_rsp_r.data  <= '0;
    end
  end

  assign o_ctl_rsp_valid = ctl_rsp_valid_r;
  assign o_ctl_rsp = ctl_rsp_r;

  // per-function controller state
  for (genvar f = 0; f < FUNCS; f++) begin : g_func
    logic        wr_here;
    logic        rsp_here;
    logic        rsp_last;
    logic        done_here;
    logic        shst_here;
    ctrl_state_e state_a;
    cc_t         cc_a;
    logic        rsp_ready;
    logic        rsp_crst;
    logic        rsp_fail;

    assign wr_here = wr_apply && s2_fidx == FIDX_W'(f);
    assign rsp_here = i_adm_create_rsp_valid && i_adm_create_rsp.func == func_t'(f);
    assign rsp_last = rsp_here && adm_cnt_r[f] == ADM_CNT_W'(1) && !(wr_here && wr_enable);
    assign done_here = i_rst_done_valid && i_rst_done.func == func_t'(f);
    assign shst_here = ctl_take && ctl_ok && i_ctl.func == func_t'(f);

    // the write applies first, then the response of the admin create
    assign state_a = wr_here ? wr_state : state_r[f];
    assign cc_a = wr_here ? wr_cc : cc_r[f];
    assign rsp_ready = rsp_last && state_a == CS_ENABLING && cc_a.en
        && i_adm_create_rsp.rc == CR_OK;
    assign rsp_fail = rsp_last && state_a == CS_ENABLING && cc_a.en && i_adm_create_rsp.rc != CR_OK;
    assign rsp_crst = rsp_last && state_a == CS_ENABLING && !cc_a.en;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[f]    <= CS_OFF;
        cc_r[f]       <= '0;
        aqa_r[f]      <= '0;
        rdy_r[f]      <= 1'b0;
        shst_r[f]     <= '0;
        cfs_en_r[f]   <= 1'b0;
        aq_valid_r[f] <= 1'b0;
      end else if (done_here) begin
        // reset end: AQA, ASQ and ACQ survive a controller reset only
        state_r[f]  <= CS_OFF;
        cc_r[f]     <= '0;
        rdy_r[f]    <= 1'b0;
        shst_r[f]   <= '0;
        cfs_en_r[f] <= 1'b0;
        if (i_rst_done.flr) begin
          aqa_r[f]      <= '0;
          aq_valid_r[f] <= 1'b0;
        end
      end else begin
        cc_r[f] <= cc_a;
        if (rsp_ready) begin
          state_r[f] <= CS_READY;
          rdy_r[f]   <= 1'b1;
        end else if (rsp_fail) begin
          state_r[f]  <= CS_FAILED;
          cfs_en_r[f] <= 1'b1;
        end else if (rsp_crst) begin
          state_r[f] <= CS_RESETTING;
        end else begin
          state_r[f] <= state_a;
        end
        if (wr_here && wr_fail) begin
          cfs_en_r[f] <= 1'b1;
        end
        if (aqa_wr && s2_fidx == FIDX_W'(f)) begin
          aqa_r[f].asqs <= s2_r.wdata[43:32];
          aqa_r[f].acqs <= s2_r.wdata[59:48];
        end
        if ((asq_wr || acq_wr) && s2_fidx == FIDX_W'(f)) begin
          aq_valid_r[f] <= 1'b1;
        end
        if (shst_here) begin
          shst_r[f] <= i_ctl.arg0[1:0];
        end
      end
    end

    // admin creates in flight, counted so a stale response after an FLR is recognised
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        adm_cnt_r[f] <= '0;
      end else begin
        adm_cnt_r[f] <= adm_cnt_r[f] + ADM_CNT_W'(wr_here && wr_enable) - ADM_CNT_W'(rsp_here);
      end
    end

    // pending requests and events
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        crst_pend_r[f]   <= 1'b0;
        cc_evt_pend_r[f] <= 1'b0;
        fatal_pend_r[f]  <= 1'b0;
      end else begin
        if ((wr_here && wr_crst) || rsp_crst) begin
          crst_pend_r[f] <= 1'b1;
        end else if (done_here || (crst_load && crst_pick_grant[f])) begin
          crst_pend_r[f] <= 1'b0;
        end
        if ((wr_here && wr_cc_evt) || rsp_ready) begin
          cc_evt_pend_r[f] <= 1'b1;
        end else if (evt_load && src_grant[1] && cc_pick_grant[f]) begin
          cc_evt_pend_r[f] <= 1'b0;
        end
        if ((wr_here && wr_fail) || rsp_fail) begin
          fatal_pend_r[f] <= 1'b1;
        end else if (evt_load && src_grant[0] && fatal_pick_grant[f]) begin
          fatal_pend_r[f] <= 1'b0;
        end
      end
    end

    assign resetting[f] = state_r[f] == CS_RESETTING;
    assign o_func_cfg[f].enabled = rdy_r[f];
    assign o_func_cfg[f].mps = cc_r[f].mps;
    assign o_func_cfg[f].ams = cc_r[f].ams;
  end

  // Controller reset requests wait while their function is in reset. The end
  // of that reset clears them, so a request made during an FLR never reaches
  // the reset manager in the last cycle of the FLR or after it.
  ocn_rr_pick #(
      .N(FUNCS)
  ) u_crst_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (crst_pend_r & ~i_func_rst),
      .i_advance(crst_load),
      .o_valid  (crst_pick_valid),
      .o_grant  (crst_pick_grant),
      .o_index  (crst_pick_index)
  );

  assign crst_load = crst_pick_valid && (!crst_valid_r || i_crst_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crst_valid_r <= 1'b0;
    end else if (crst_load) begin
      crst_valid_r <= 1'b1;
    end else if (i_crst_req_ready) begin
      crst_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (crst_load) begin
      crst_func_r <= func_t'(crst_pick_index);
    end
  end

  assign o_crst_req_valid = crst_valid_r;
  assign o_crst_req.func  = crst_func_r;
  assign o_crst_req.flr   = 1'b0;

  // events: enable refused, CC change, and the two doorbell queues
  ocn_rr_pick #(
      .N(FUNCS)
  ) u_fatal_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (fatal_pend_r),
      .i_advance(evt_load && src_grant[0]),
      .o_valid  (fatal_pick_valid),
      .o_grant  (fatal_pick_grant),
      .o_index  (fatal_pick_index)
  );

  ocn_rr_pick #(
      .N(FUNCS)
  ) u_cc_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (cc_evt_pend_r),
      .i_advance(evt_load && src_grant[1]),
      .o_valid  (cc_pick_valid),
      .o_grant  (cc_pick_grant),
      .o_index  (cc_pick_index)
  );

  assign src_req = {cq_evt_valid, sq_evt_valid, cc_pick_valid, fatal_pick_valid};

  ocn_rr_pick #(
      .N(4)
  ) u_src_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (src_req),
      .i_advance(evt_load),
      .o_valid  (src_valid),
      .o_grant  (src_grant),
      .o_index  (src_index)
  );

  assign evt_load   = src_valid && (!evt_valid_r || i_evt_ready);
  assign sq_evt_pop = evt_load && src_grant[2];
  assign cq_evt_pop = evt_load && src_grant[3];

  always_comb begin
    unique case (src_index)
      2'd0:
      evt_next = '{etype: EVT_FATAL, func: func_t'(fatal_pick_index), info: 32'(FATAL_ENABLE)};
      2'd1:
      evt_next = '{
          etype: EVT_CC_CHANGE,
          func: func_t'(cc_pick_index),
          info: cc_to_dword(cc_r[cc_pick_index])
      };
      2'd2: evt_next = sq_evt;
      default: evt_next = cq_evt;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
    end else if (evt_load) begin
      evt_valid_r <= 1'b1;
    end else if (i_evt_ready) begin
      evt_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (evt_load) begin
      evt_r <= evt_next;
    end
  end

  assign o_evt_valid = evt_valid_r;
  assign o_evt = evt_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adm_create_valid && !i_adm_create_ready |=> o_adm_create_valid && $stable(
      o_adm_create
  ))
  else $error("ocn_regs: adm_create changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msix_acc_valid && !i_msix_acc_ready |=> o_msix_acc_valid && $stable(
      o_msix_acc
  ))
  else $error("ocn_regs: msix_acc changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_push |-> adm_in_ready)
  else $error("ocn_regs: admin create queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) msix_push |-> msix_in_ready)
  else $error("ocn_regs: msix queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && !i_evt_ready |=> o_evt_valid && $stable(
      o_evt
  ))
  else $error("ocn_regs: event changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_crst_req_valid && !i_crst_req_ready |=> o_crst_req_valid && $stable(
      o_crst_req
  ))
  else $error("ocn_regs: crst_req changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl_rsp_valid && !i_ctl_rsp_ready |=> o_ctl_rsp_valid && $stable(
      o_ctl_rsp
  ))
  else $error("ocn_regs: ctl_rsp changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_adm_create_rsp_valid |-> adm_cnt_r[FIDX_W'(i_adm_create_rsp.func)] != '0)
  else $error("ocn_regs: admin create response without a request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_apply && wr_enable |-> adm_cnt_r[s2_fidx] != '1)
  else $error("ocn_regs: admin create count overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_done_valid && !i_rst_done.flr |-> state_r[FIDX_W'(i_rst_done.func)] == CS_RESETTING)
  else $error("ocn_regs: controller reset done without a reset");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_done_valid |-> !(i_rst_done.flr ? wait_flr[FIDX_W'(i_rst_done.func)] : wait_rst[FIDX_W'(
      i_rst_done.func
  )]))
  else $error("ocn_regs: registers reset before a beat taken ahead of the reset");
`endif

endmodule
