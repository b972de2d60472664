module tb_regs;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam int WATCHDOG = 200000;

  // register offsets and fixed values
  localparam logic [63:0] CAP_EXP = 64'h0040_0020_1403_0FFF;
  localparam logic [31:0] VS_EXP = 32'h0001_0400;
  localparam int OFF_CAP = 'h00;
  localparam int OFF_VS = 'h08;
  localparam int OFF_INTMS = 'h0C;
  localparam int OFF_INTMC = 'h10;
  localparam int OFF_CC = 'h14;
  localparam int OFF_CSTS = 'h1C;
  localparam int OFF_NSSR = 'h20;
  localparam int OFF_AQA = 'h24;
  localparam int OFF_ASQ = 'h28;
  localparam int OFF_ACQ = 'h30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic i_bar_awvalid;
  logic o_bar_awready;
  logic [7:0] i_bar_awid;
  logic [21:0] i_bar_awaddr;
  logic [7:0] i_bar_awlen;
  logic [2:0] i_bar_awsize;
  logic [1:0] i_bar_awburst;
  logic i_bar_wvalid;
  logic o_bar_wready;
  logic [63:0] i_bar_wdata;
  logic [7:0] i_bar_wstrb;
  logic i_bar_wlast;
  logic o_bar_bvalid;
  logic i_bar_bready;
  logic [7:0] o_bar_bid;
  logic [1:0] o_bar_bresp;
  logic i_bar_arvalid;
  logic o_bar_arready;
  logic [7:0] i_bar_arid;
  logic [21:0] i_bar_araddr;
  logic [7:0] i_bar_arlen;
  logic [2:0] i_bar_arsize;
  logic [1:0] i_bar_arburst;
  logic o_bar_rvalid;
  logic i_bar_rready;
  logic [7:0] o_bar_rid;
  logic [63:0] o_bar_rdata;
  logic [1:0] o_bar_rresp;
  logic o_bar_rlast;
  logic o_sq_db_valid;
  logic i_sq_db_ready;
  sq_db_t o_sq_db;
  logic o_cq_db_valid;
  logic i_cq_db_ready;
  cq_db_t o_cq_db;
  logic o_db_ctx_rd_valid;
  qidx_t o_db_ctx_rd_qidx;
  db_ctx_t i_db_ctx_rd_data;
  logic [NUM_QSLOT-1:0] i_sq_deleting;
  logic o_adm_create_valid;
  logic i_adm_create_ready;
  ctl_req_t o_adm_create;
  logic i_adm_create_rsp_valid;
  ctl_rsp_t i_adm_create_rsp;
  logic o_crst_req_valid;
  logic i_crst_req_ready;
  func_rst_req_t o_crst_req;
  logic i_rst_done_valid;
  func_rst_req_t i_rst_done;
  logic o_msix_acc_valid;
  logic i_msix_acc_ready;
  msix_acc_t o_msix_acc;
  logic i_msix_rsp_valid;
  logic [63:0] i_msix_rsp;
  logic i_ctl_valid;
  logic o_ctl_ready;
  ctl_req_t i_ctl;
  logic o_ctl_rsp_valid;
  logic i_ctl_rsp_ready;
  ctl_rsp_t o_ctl_rsp;
  logic o_evt_valid;
  logic i_evt_ready;
  evt_t o_evt;
  func_res_t [FUNCS-1:0] i_func_res;
  logic [FUNCS-1:0] i_func_rst;
  logic [FUNCS-1:0] i_func_flr;
  logic [FUNCS-1:0] i_func_cfs;
  func_cfg_t [FUNCS-1:0] o_func_cfg;
  logic [FUNCS-1:0] o_bar_wait;

  ocn_regs #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_bar_awvalid         (i_bar_awvalid),
      .o_bar_awready         (o_bar_awready),
      .i_bar_awid            (i_bar_awid),
      .i_bar_awaddr          (i_bar_awaddr),
      .i_bar_awlen           (i_bar_awlen),
      .i_bar_awsize          (i_bar_awsize),
      .i_bar_awburst         (i_bar_awburst),
      .i_bar_wvalid          (i_bar_wvalid),
      .o_bar_wready          (o_bar_wready),
      .i_bar_wdata           (i_bar_wdata),
      .i_bar_wstrb           (i_bar_wstrb),
      .i_bar_wlast           (i_bar_wlast),
      .o_bar_bvalid          (o_bar_bvalid),
      .i_bar_bready          (i_bar_bready),
      .o_bar_bid             (o_bar_bid),
      .o_bar_bresp           (o_bar_bresp),
      .i_bar_arvalid         (i_bar_arvalid),
      .o_bar_arready         (o_bar_arready),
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
      .o_sq_db_valid         (o_sq_db_valid),
      .i_sq_db_ready         (i_sq_db_ready),
      .o_sq_db               (o_sq_db),
      .o_cq_db_valid         (o_cq_db_valid),
      .i_cq_db_ready         (i_cq_db_ready),
      .o_cq_db               (o_cq_db),
      .o_db_pass_valid       (),
      .o_db_pass_func        (),
      .o_db_ctx_rd_valid     (o_db_ctx_rd_valid),
      .o_db_ctx_rd_qidx      (o_db_ctx_rd_qidx),
      .i_db_ctx_rd_data      (i_db_ctx_rd_data),
      .i_sq_deleting         (i_sq_deleting),
      .o_adm_create_valid    (o_adm_create_valid),
      .i_adm_create_ready    (i_adm_create_ready),
      .o_adm_create          (o_adm_create),
      .i_adm_create_rsp_valid(i_adm_create_rsp_valid),
      .i_adm_create_rsp      (i_adm_create_rsp),
      .o_crst_req_valid      (o_crst_req_valid),
      .i_crst_req_ready      (i_crst_req_ready),
      .o_crst_req            (o_crst_req),
      .i_rst_done_valid      (i_rst_done_valid),
      .i_rst_done            (i_rst_done),
      .o_msix_acc_valid      (o_msix_acc_valid),
      .i_msix_acc_ready      (i_msix_acc_ready),
      .o_msix_acc            (o_msix_acc),
      .i_msix_rsp_valid      (i_msix_rsp_valid),
      .i_msix_rsp            (i_msix_rsp),
      .i_ctl_valid           (i_ctl_valid),
      .o_ctl_ready           (o_ctl_ready),
      .i_ctl                 (i_ctl),
      .o_ctl_rsp_valid       (o_ctl_rsp_valid),
      .i_ctl_rsp_ready       (i_ctl_rsp_ready),
      .o_ctl_rsp             (o_ctl_rsp),
      .o_evt_valid           (o_evt_valid),
      .i_evt_ready           (i_evt_ready),
      .o_evt                 (o_evt),
      .i_func_res            (i_func_res),
      .i_func_rst            (i_func_rst),
      .i_func_flr            (i_func_flr),
      .i_func_cfs            (i_func_cfs),
      .o_func_cfg            (o_func_cfg),
      .o_bar_wait            (o_bar_wait)
  );

  // one-function build: reads of the reserved windows of functions 1 to 63
  logic one_arvalid;
  logic one_arready;
  logic [21:0] one_araddr;
  logic one_rvalid;
  logic [63:0] one_rdata;
  logic [1:0] one_rresp;

  ocn_regs #(
      .FUNCS(1)
  ) dut_one (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_bar_awvalid         (1'b0),
      .o_bar_awready         (),
      .i_bar_awid            ('0),
      .i_bar_awaddr          ('0),
      .i_bar_awlen           ('0),
      .i_bar_awsize          ('0),
      .i_bar_awburst         ('0),
      .i_bar_wvalid          (1'b0),
      .o_bar_wready          (),
      .i_bar_wdata           ('0),
      .i_bar_wstrb           ('0),
      .i_bar_wlast           (1'b0),
      .o_bar_bvalid          (),
      .i_bar_bready          (1'b1),
      .o_bar_bid             (),
      .o_bar_bresp           (),
      .i_bar_arvalid         (one_arvalid),
      .o_bar_arready         (one_arready),
      .i_bar_arid            ('0),
      .i_bar_araddr          (one_araddr),
      .i_bar_arlen           ('0),
      .i_bar_arsize          (3'd3),
      .i_bar_arburst         (2'b01),
      .o_bar_rvalid          (one_rvalid),
      .i_bar_rready          (1'b1),
      .o_bar_rid             (),
      .o_bar_rdata           (one_rdata),
      .o_bar_rresp           (one_rresp),
      .o_bar_rlast           (),
      .o_sq_db_valid         (),
      .i_sq_db_ready         (1'b1),
      .o_sq_db               (),
      .o_cq_db_valid         (),
      .i_cq_db_ready         (1'b1),
      .o_cq_db               (),
      .o_db_pass_valid       (),
      .o_db_pass_func        (),
      .o_db_ctx_rd_valid     (),
      .o_db_ctx_rd_qidx      (),
      .i_db_ctx_rd_data      ('0),
      .i_sq_deleting         ('0),
      .o_adm_create_valid    (),
      .i_adm_create_ready    (1'b1),
      .o_adm_create          (),
      .i_adm_create_rsp_valid(1'b0),
      .i_adm_create_rsp      ('0),
      .o_crst_req_valid      (),
      .i_crst_req_ready      (1'b1),
      .o_crst_req            (),
      .i_rst_done_valid      (1'b0),
      .i_rst_done            ('0),
      .o_msix_acc_valid      (),
      .i_msix_acc_ready      (1'b1),
      .o_msix_acc            (),
      .i_msix_rsp_valid      (1'b0),
      .i_msix_rsp            ('0),
      .i_ctl_valid           (1'b0),
      .o_ctl_ready           (),
      .i_ctl                 ('0),
      .o_ctl_rsp_valid       (),
      .i_ctl_rsp_ready       (1'b1),
      .o_ctl_rsp             (),
      .o_evt_valid           (),
      .i_evt_ready           (1'b1),
      .o_evt                 (),
      .i_func_res            ('0),
      .i_func_rst            ('0),
      .i_func_flr            ('0),
      .i_func_cfs            ('0),
      .o_func_cfg            (),
      .o_bar_wait            ()
  );

  int errors = 0;
  int cycle = 0;
  int checks = 0;
  bit gaps = 1;
  bit hold_b = 0;
  bit hold_r = 0;
  bit busy_out = 1;
  bit evt_hold = 0;

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cycle, msg);
    errors++;
  endtask

  always @(posedge clk) cycle++;

  // register model
  typedef enum {
    M_OFF,
    M_ENABLING,
    M_READY,
    M_FAILED,
    M_RESETTING
  } mstate_e;

  typedef struct {
    mstate_e state;
    logic [31:0] cc;
    bit rdy;
    bit cfs;
    logic [1:0] shst;
    logic [31:0] aqa;
    logic [63:0] asq;
    logic [63:0] acq;
    bit en_cleared;
  } fm_t;

  typedef struct {
    bit sq_valid;
    bit sq_deleting;
    int sq_size_m1;
    bit cq_valid;
    int cq_size_m1;
  } qm_t;

  fm_t fm[FUNCS];
  qm_t qm[NUM_QSLOT];

  // expected outputs
  sq_db_t sq_exp[$];
  cq_db_t cq_exp[$];
  evt_t sq_evt_exp[$];
  evt_t cq_evt_exp[$];
  time sq_evt_time[$];
  time cq_evt_time[$];
  time db_evt_out[2][FUNCS];
  evt_t evt_seen[$];
  ctl_req_t adm_exp[$];
  int crst_exp[$];
  msix_acc_t msix_exp[$];
  int adm_pending[$];
  int crst_seen[$];

  localparam logic [31:0] CC_MASK = 32'h00FF_FFF1;

  function automatic void model_reset();
    for (int f = 0; f < FUNCS; f++) begin
      fm[f] = '{
          state: M_OFF,
          cc: 0,
          rdy: 0,
          cfs: 0,
          shst: 0,
          aqa: 0,
          asq: 0,
          acq: 0,
          en_cleared: 0
      };
    end
    for (int q = 0; q < NUM_QSLOT; q++) qm[q] = '{default: 0};
    sq_exp.delete();
    cq_exp.delete();
    sq_evt_exp.delete();
    cq_evt_exp.delete();
    sq_evt_time.delete();
    cq_evt_time.delete();
    foreach (db_evt_out[kind, f]) db_evt_out[kind][f] = 0;
    evt_seen.delete();
    adm_exp.delete();
    crst_exp.delete();
    msix_exp.delete();
  endfunction

  function automatic logic [31:0] csts_of(int f);
    return {28'h0, fm[f].shst, fm[f].cfs | i_func_cfs[f], fm[f].rdy};
  endfunction

  // value of the aligned 64-bit word the host reads
  function automatic logic [63:0] model_read(int f, int off);
    int w;
    w = off & ~7;
    if (i_func_flr[f]) return '0;
    unique case (w)
      'h00: return CAP_EXP;
      'h08: return {32'h0, VS_EXP};
      'h10: return {fm[f].cc, 32'h0};
      'h18: return {csts_of(f), 32'h0};
      'h20: return {fm[f].aqa & 32'h0FFF_0FFF, 32'h0};
      'h28: return fm[f].asq & ~64'hFFF;
      'h30: return fm[f].acq & ~64'hFFF;
      default: return '0;
    endcase
  endfunction

  function automatic void doorbell(int f, int qid, bit is_cq, logic [31:0] value);
    int   qidx;
    bit   in_range;
    evt_t e;
    if (!(fm[f].state == M_READY && !i_func_rst[f] && !i_func_flr[f])) return;
    if (qid == 0) begin
      qidx = NUM_IOQ + f;
      in_range = 1;
    end else begin
      in_range = qid <= i_func_res[f].qcount;
      qidx = i_func_res[f].qbase + qid - 1;
    end
    e.etype = is_cq ? EVT_CQ_DB_INVALID : EVT_SQ_DB_INVALID;
    e.func  = func_t'(f);
    e.info  = {value[15:0], 2'b00, 2'd0, 12'(qid)};
    if (!is_cq) begin
      if (!in_range || !qm[qidx].sq_valid) begin
        sq_evt_exp.push_back(e);
        sq_evt_time.push_back($time);
      end else if (qm[qidx].sq_deleting) begin
        return;
      end else if (value[15:0] > qm[qidx].sq_size_m1) begin
        e.info[13:12] = 2'd1;
        sq_evt_exp.push_back(e);
        sq_evt_time.push_back($time);
      end else begin
        sq_exp.push_back('{qidx: qidx_t'(qidx), tail: qptr_t'(value)});
      end
    end else begin
      if (!in_range || !qm[qidx].cq_valid) begin
        cq_evt_exp.push_back(e);
        cq_evt_time.push_back($time);
      end else if (value[15:0] > qm[qidx].cq_size_m1) begin
        e.info[13:12] = 2'd1;
        cq_evt_exp.push_back(e);
        cq_evt_time.push_back($time);
      end else begin
        cq_exp.push_back('{qidx: qidx_t'(qidx), head: qptr_t'(value)});
      end
    end
  endfunction

  function automatic void cc_write(int f, logic [31:0] value);
    logic [31:0] old;
    old = fm[f].cc;
    unique case (fm[f].state)
      M_RESETTING: return;
      M_OFF: begin
        fm[f].cc = value & CC_MASK;
        if (value[0]) begin
          if (value[6:4] == 0 && value[10:7] <= 4 && value[13:11] <= 1 && fm[f].aqa[11:0] != 0
              && fm[f].aqa[27:16] != 0) begin
            ctl_req_t r;
            fm[f].state = M_ENABLING;
            fm[f].en_cleared = 0;
            r.op = CTL_ADMIN_CREATE;
            r.func = func_t'(f);
            r.index = 0;
            r.arg0 = (fm[f].asq & ~64'hFFF) | 64'(fm[f].aqa[11:0]);
            r.arg1 = (fm[f].acq & ~64'hFFF) | 64'(fm[f].aqa[27:16]);
            adm_exp.push_back(r);
          end else begin
            fm[f].state = M_FAILED;
            fm[f].cfs   = 1;
          end
        end
      end
      default: begin
        fm[f].cc[0] = value[0];
        fm[f].cc[15:14] = value[15:14];
        if (old[0] && !value[0]) begin
          if (fm[f].state == M_ENABLING) fm[f].en_cleared = 1;
          else begin
            fm[f].state = M_RESETTING;
            crst_exp.push_back(f);
          end
        end
      end
    endcase
  endfunction

  function automatic void model_write(int f, int off, logic [63:0] data, logic [7:0] strb);
    int w;
    bit lo;
    bit hi;
    w  = off & ~7;
    lo = &strb[3:0];
    hi = &strb[7:4];
    if (i_func_flr[f]) return;
    if (w >= 'h1000 && w < 'h8000) begin
      if (lo) doorbell(f, (w - 'h1000) / 8, 0, data[31:0]);
      if (hi) doorbell(f, (w - 'h1000) / 8, 1, data[63:32]);
      return;
    end
    if (w >= 'h8000 && w < 'hC000) begin
      if ((w - 'h8000) / 16 < i_func_res[f].vcount && (lo || hi)) begin
        msix_exp.push_back('{write: 1, func: func_t'(f), region_pba: 0, offset: 15'(w - 'h8000),
                           wdata: data, wstrb: {{4{hi}}, {4{lo}}}});
      end
      return;
    end
    if (w == 'h10 && hi) cc_write(f, data[63:32]);
    if (!fm[f].cc[0] && !fm[f].rdy) begin
      if (w == 'h20 && hi) fm[f].aqa = data[63:32] & 32'h0FFF_0FFF;
      if (w == 'h28) begin
        if (lo) fm[f].asq[31:0] = data[31:0] & ~32'hFFF;
        if (hi) fm[f].asq[63:32] = data[63:32];
      end
      if (w == 'h30) begin
        if (lo) fm[f].acq[31:0] = data[31:0] & ~32'hFFF;
        if (hi) fm[f].acq[63:32] = data[63:32];
      end
    end
  endfunction

  // AXI master
  typedef struct {
    logic [7:0]  id;
    logic [21:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } ax_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } w_t;

  typedef struct {
    logic [7:0] id;
    logic [1:0] resp;
  } b_exp_t;

  ax_t aw_q[$];
  ax_t ar_q[$];
  w_t w_q[$];
  b_exp_t b_exp[$];
  int b_done = 0;
  int b_issued = 0;
  int r_issued = 0;
  int r_beats = 0;
  logic [63:0] r_data[int];
  logic [1:0] r_resp[int];
  int r_seq_beats[$];
  int w_beats = 0;
  int w_first_cycle = -1;
  int w_last_cycle = -1;

  initial begin
    i_bar_awvalid = 0;
    forever begin
      bit fired;
      @(posedge clk);
      fired = rst_n && i_bar_awvalid && o_bar_awready;
      @(negedge clk);
      if (fired) void'(aw_q.pop_front());
      if (!rst_n) begin
        i_bar_awvalid = 0;
      end else if (fired || !i_bar_awvalid) begin
        i_bar_awvalid = 0;
        if (aw_q.size() != 0 && (!gaps || $urandom_range(3) != 0)) begin
          i_bar_awvalid = 1;
          i_bar_awid = aw_q[0].id;
          i_bar_awaddr = aw_q[0].addr;
          i_bar_awlen = aw_q[0].len;
          i_bar_awsize = aw_q[0].size;
          i_bar_awburst = aw_q[0].burst;
        end
      end
    end
  end

  initial begin
    i_bar_wvalid = 0;
    forever begin
      bit fired;
      @(posedge clk);
      fired = rst_n && i_bar_wvalid && o_bar_wready;
      if (fired) begin
        w_beats++;
        if (w_first_cycle < 0) w_first_cycle = cycle;
        w_last_cycle = cycle;
      end
      @(negedge clk);
      if (fired) void'(w_q.pop_front());
      if (!rst_n) begin
        i_bar_wvalid = 0;
      end else if (fired || !i_bar_wvalid) begin
        i_bar_wvalid = 0;
        if (w_q.size() != 0 && (!gaps || $urandom_range(3) != 0)) begin
          i_bar_wvalid = 1;
          i_bar_wdata  = w_q[0].data;
          i_bar_wstrb  = w_q[0].strb;
          i_bar_wlast  = w_q[0].last;
        end
      end
    end
  end

  initial begin
    i_bar_arvalid = 0;
    forever begin
      bit fired;
      @(posedge clk);
      fired = rst_n && i_bar_arvalid && o_bar_arready;
      @(negedge clk);
      if (fired) void'(ar_q.pop_front());
      if (!rst_n) begin
        i_bar_arvalid = 0;
      end else if (fired || !i_bar_arvalid) begin
        i_bar_arvalid = 0;
        if (ar_q.size() != 0 && (!gaps || $urandom_range(3) != 0)) begin
          i_bar_arvalid = 1;
          i_bar_arid = ar_q[0].id;
          i_bar_araddr = ar_q[0].addr;
          i_bar_arlen = ar_q[0].len;
          i_bar_arsize = ar_q[0].size;
          i_bar_arburst = ar_q[0].burst;
        end
      end
    end
  end

  // B and R collection with random back-pressure
  initial begin
    i_bar_bready = 0;
    i_bar_rready = 0;
    forever begin
      @(negedge clk);
      i_bar_bready = !hold_b && (!gaps || $urandom_range(3) != 0);
      i_bar_rready = !hold_r && (!gaps || $urandom_range(3) != 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && o_bar_bvalid && i_bar_bready) begin
      if (b_exp.size() == 0) fail("B response without a write");
      else begin
        if (o_bar_bid != b_exp[0].id || o_bar_bresp != b_exp[0].resp)
          fail($sformatf(
               "B id %0h resp %0d, expected %0h %0d",
               o_bar_bid,
               o_bar_bresp,
               b_exp[0].id,
               b_exp[0].resp
               ));
        void'(b_exp.pop_front());
        b_done++;
      end
    end
    if (rst_n && o_bar_rvalid && i_bar_rready) begin
      if (r_seq_beats.size() == 0) fail("R beat without a read");
      else begin
        int seq;
        seq = r_seq_beats.pop_front();
        if (o_bar_rid != 8'(seq)) fail($sformatf("R id %0h for read %0d", o_bar_rid, seq));
        if (o_bar_rlast != (r_seq_beats.size() == 0 || r_seq_beats[0] != seq))
          fail("RLAST misplaced");
        r_data[r_beats] = o_bar_rdata;
        r_resp[r_beats] = o_bar_rresp;
        r_beats++;
      end
    end
  end

  // posted write of one burst; the model sees each beat in order
  task automatic post_write(int f, int off, logic [63:0] data[$], logic [7:0] strb, int size = 3,
                            logic [1:0] burst = 2'b01);
    ax_t a;
    int  addr;
    a.id = 8'(b_issued);
    a.addr = 22'((f << 16) | off);
    a.len = 8'(data.size() - 1);
    a.size = 3'(size);
    a.burst = burst;
    aw_q.push_back(a);
    addr = off;
    foreach (data[i]) begin
      w_q.push_back('{data: data[i], strb: strb, last: i == data.size() - 1});
      if (burst == 2'b01) model_write(f, addr, data[i], strb);
      addr = (addr & ~((1 << size) - 1)) + (1 << size);
    end
    b_exp.push_back('{id: a.id, resp: burst == 2'b01 ? 2'b00 : 2'b10});
    b_issued++;
  endtask

  task automatic wait_writes();
    int guard = 0;
    while (b_done != b_issued && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 5000) fail("write responses missing");
  endtask

  task automatic bar_write(int f, int off, logic [63:0] data, logic [7:0] strb = 8'hFF);
    logic [63:0] d[$];
    d.push_back(data);
    post_write(f, off, d, strb);
    wait_writes();
  endtask

  task automatic bar_write32(int f, int off, logic [31:0] data);
    logic [63:0] d[$];
    d.push_back((off & 4) ? {data, 32'h0} : {32'h0, data});
    post_write(f, off, d, (off & 4) ? 8'hF0 : 8'h0F, 2);
  endtask

  // read of len+1 beats, returns the first beat
  task automatic bar_read(int f, int off, output logic [63:0] data, input int beats = 1,
                          input int size = 3, input logic [1:0] burst = 2'b01,
                          output logic [63:0] all[$]);
    ax_t a;
    int  first;
    int  guard = 0;
    a.id = 8'(r_issued);
    a.addr = 22'((f << 16) | off);
    a.len = 8'(beats - 1);
    a.size = 3'(size);
    a.burst = burst;
    first = r_beats + r_seq_beats.size();
    for (int i = 0; i < beats; i++) r_seq_beats.push_back(r_issued);
    r_issued++;
    ar_q.push_back(a);
    while (r_beats < first + beats && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 5000) fail("read data missing");
    all.delete();
    for (int i = 0; i < beats; i++) all.push_back(r_data[first+i]);
    data = all[0];
    if (r_resp[first] != (burst == 2'b01 ? 2'b00 : 2'b10)) fail("read response code");
  endtask

  task automatic check_read(int f, int off, string what);
    logic [63:0] got;
    logic [63:0] all [$];
    logic [63:0] exp;
    exp = model_read(f, off);
    bar_read(f, off, got, 1, 3, 2'b01, all);
    checks++;
    if (got !== exp)
      fail($sformatf("%s: function %0d offset %0h read %h, expected %h", what, f, off, got, exp));
  endtask

  // output monitors
  initial begin
    forever begin
      @(negedge clk);
      i_sq_db_ready = !busy_out || $urandom_range(3) != 0;
      i_cq_db_ready = !busy_out || $urandom_range(3) != 0;
      i_evt_ready = !evt_hold && (!busy_out || $urandom_range(2) != 0);
      i_crst_req_ready = !busy_out || $urandom_range(1) != 0;
      i_adm_create_ready = !busy_out || $urandom_range(1) != 0;
      i_msix_acc_ready = !busy_out || $urandom_range(2) != 0;
      i_ctl_rsp_ready = !busy_out || $urandom_range(1) != 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && o_sq_db_valid && i_sq_db_ready) begin
      checks++;
      if (sq_exp.size() == 0)
        fail($sformatf("unexpected sq_db qidx %0d tail %0d", o_sq_db.qidx, o_sq_db.tail));
      else if (o_sq_db != sq_exp[0])
        fail($sformatf(
             "sq_db qidx %0d tail %0d, expected %0d %0d",
             o_sq_db.qidx,
             o_sq_db.tail,
             sq_exp[0].qidx,
             sq_exp[0].tail
             ));
      if (sq_exp.size() != 0) void'(sq_exp.pop_front());
    end
    if (rst_n && o_cq_db_valid && i_cq_db_ready) begin
      checks++;
      if (cq_exp.size() == 0)
        fail($sformatf("unexpected cq_db qidx %0d head %0d", o_cq_db.qidx, o_cq_db.head));
      else if (o_cq_db != cq_exp[0])
        fail($sformatf(
             "cq_db qidx %0d head %0d, expected %0d %0d",
             o_cq_db.qidx,
             o_cq_db.head,
             cq_exp[0].qidx,
             cq_exp[0].head
             ));
      if (cq_exp.size() != 0) void'(cq_exp.pop_front());
    end
    if (rst_n && o_evt_valid && i_evt_ready) begin
      evt_t e;
      e = o_evt;
      if (e.etype == EVT_SQ_DB_INVALID || e.etype == EVT_CQ_DB_INVALID) begin
        checks++;
        if (e.etype == EVT_SQ_DB_INVALID) begin
          if (!db_evt_take(sq_evt_exp, sq_evt_time, 0, e))
            fail($sformatf("SQ doorbell event func %0d info %h", e.func, e.info));
        end else begin
          if (!db_evt_take(cq_evt_exp, cq_evt_time, 1, e))
            fail($sformatf("CQ doorbell event func %0d info %h", e.func, e.info));
        end
      end else begin
        evt_seen.push_back(e);
      end
    end
    if (rst_n && o_msix_acc_valid && i_msix_acc_ready) begin
      checks++;
      if (msix_exp.size() == 0) fail("unexpected msix access");
      else if (o_msix_acc != msix_exp[0])
        fail($sformatf(
             "msix access write %0b func %0d pba %0b offset %h strb %h",
             o_msix_acc.write,
             o_msix_acc.func,
             o_msix_acc.region_pba,
             o_msix_acc.offset,
             o_msix_acc.wstrb
             ));
      if (msix_exp.size() != 0) void'(msix_exp.pop_front());
    end
    if (rst_n && o_adm_create_valid && i_adm_create_ready) begin
      checks++;
      if (adm_exp.size() == 0) fail("unexpected admin create");
      else if (o_adm_create != adm_exp[0])
        fail($sformatf(
             "admin create func %0d arg0 %h arg1 %h, expected %h %h",
             o_adm_create.func,
             o_adm_create.arg0,
             o_adm_create.arg1,
             adm_exp[0].arg0,
             adm_exp[0].arg1
             ));
      if (adm_exp.size() != 0) void'(adm_exp.pop_front());
      adm_pending.push_back(int'(o_adm_create.func));
    end
    if (rst_n && o_crst_req_valid && i_crst_req_ready) begin
      int k;
      checks++;
      k = -1;
      foreach (crst_exp[i]) if (crst_exp[i] == int'(o_crst_req.func)) k = i;
      if (k < 0 || o_crst_req.flr) fail($sformatf("unexpected crst_req func %0d", o_crst_req.func));
      else crst_exp.delete(k);
      crst_seen.push_back(int'(o_crst_req.func));
    end
  end

  // Doorbell events go out in raise order within a function and type. One
  // raised while an earlier one of its function and type was still pending is
  // dropped, so it may be skipped if it came before that one went out.
  function automatic bit db_evt_take(ref evt_t exp[$], ref time raised[$], input int kind,
                                     input evt_t e);
    int f;
    f = int'(e.func);
    for (int i = 0; i < exp.size(); i++) begin
      if (exp[i].func == e.func) begin
        if (exp[i] == e) begin
          exp.delete(i);
          raised.delete(i);
          db_evt_out[kind][f] = $time;
          return 1;
        end
        if (raised[i] >= db_evt_out[kind][f]) return 0;
        exp.delete(i);
        raised.delete(i);
        i--;
      end
    end
    return 0;
  endfunction

  // events still expected that a pending one of theirs absorbed
  function automatic void db_evt_drop_merged(ref evt_t exp[$], ref time raised[$], input int kind);
    for (int i = exp.size() - 1; i >= 0; i--) begin
      if (raised[i] < db_evt_out[kind][int'(exp[i].func)]) begin
        exp.delete(i);
        raised.delete(i);
      end
    end
  endfunction

  // event look-up for the directed checks
  task automatic expect_evt(evt_type_e t, int f, logic [31:0] info, int limit = 200);
    int guard = 0;
    bit found = 0;
    while (!found && guard < limit) begin
      foreach (evt_seen[i]) begin
        if (!found && evt_seen[i].etype == t && int'(evt_seen[i].func) == f
            && evt_seen[i].info == info) begin
          evt_seen.delete(i);
          found = 1;
        end
      end
      if (!found) @(posedge clk);
      guard++;
    end
    checks++;
    if (!found) fail($sformatf("event type %0d func %0d info %h missing", t, f, info));
  endtask

  task automatic expect_no_evt();
    repeat (40) @(posedge clk);
    foreach (evt_seen[i])
      fail($sformatf(
           "unexpected event type %0d func %0d info %h",
           evt_seen[i].etype,
           evt_seen[i].func,
           evt_seen[i].info
           ));
    evt_seen.delete();
    db_evt_drop_merged(sq_evt_exp, sq_evt_time, 0);
    db_evt_drop_merged(cq_evt_exp, cq_evt_time, 1);
    if (sq_evt_exp.size() != 0 || cq_evt_exp.size() != 0) fail("doorbell events missing");
    if (sq_exp.size() != 0 || cq_exp.size() != 0) fail("doorbells missing");
    if (msix_exp.size() != 0) fail("msix accesses missing");
    if (adm_exp.size() != 0) fail("admin creates missing");
    if (crst_exp.size() != 0) fail("controller reset requests missing");
  endtask

  // qctx, rst_err and intr roles
  bit adm_hold = 0;
  ctl_rc_e adm_rc = CR_OK;
  bit auto_reset = 1;
  int reset_delay = 30;

  initial begin
    i_adm_create_rsp_valid = 0;
    i_adm_create_rsp = '0;
    forever begin
      @(negedge clk);
      i_adm_create_rsp_valid = 0;
      if (rst_n && adm_pending.size() != 0 && !adm_hold && $urandom_range(3) == 0) begin
        int f;
        f = adm_pending.pop_front();
        i_adm_create_rsp_valid = 1;
        i_adm_create_rsp = '{
            op: CTL_ADMIN_CREATE,
            func: func_t'(f),
            index: 0,
            rc: adm_rc,
            data: 0
        };
        model_adm_rsp(f, adm_rc);
      end
    end
  end

  function automatic void model_adm_rsp(int f, ctl_rc_e rc);
    if (fm[f].state != M_ENABLING) return;
    // a reset in progress absorbs the controller reset the answer asks for
    if (fm[f].en_cleared && i_func_rst[f]) begin
      fm[f].state = M_RESETTING;
    end else if (fm[f].en_cleared) begin
      fm[f].state = M_RESETTING;
      crst_exp.push_back(f);
    end else if (rc == CR_OK) begin
      fm[f].state = M_READY;
      fm[f].rdy   = 1;
    end else begin
      fm[f].state = M_FAILED;
      fm[f].cfs   = 1;
    end
  endfunction

  function automatic void model_rst_done(int f, bit flr);
    fm[f].state = M_OFF;
    fm[f].cc = 0;
    fm[f].rdy = 0;
    fm[f].cfs = 0;
    fm[f].shst = 0;
    if (flr) begin
      fm[f].aqa = 0;
      fm[f].asq = 0;
      fm[f].acq = 0;
    end
  endfunction

  task automatic pulse_rst_done(int f, bit flr);
    @(negedge clk);
    i_rst_done_valid = 1;
    i_rst_done = '{func: func_t'(f), flr: flr};
    model_rst_done(f, flr);
    @(negedge clk);
    i_rst_done_valid = 0;
    i_func_rst[f] = 0;
    i_func_flr[f] = 0;
  endtask

  // controller resets drain after a delay, as the reset manager would
  initial begin
    i_rst_done_valid = 0;
    i_rst_done = '0;
    forever begin
      @(negedge clk);
      if (rst_n && auto_reset && crst_seen.size() != 0) begin
        int f;
        f = crst_seen.pop_front();
        i_func_rst[f] = 1;
        repeat (reset_delay) @(negedge clk);
        pulse_rst_done(f, 0);
      end
    end
  end

  // interrupt unit: table reads answered from a model of written entries
  logic [63:0] msix_mem[int];
  msix_acc_t msix_rd_q[$];

  always @(posedge clk) begin
    if (rst_n && o_msix_acc_valid && i_msix_acc_ready) begin
      if (!o_msix_acc.write) msix_rd_q.push_back(o_msix_acc);
      else begin
        int key;
        logic [63:0] v;
        key = int'(o_msix_acc.func) * 65536 + int'(o_msix_acc.offset);
        v   = msix_mem.exists(key) ? msix_mem[key] : 64'h0;
        for (int b = 0; b < 8; b++) if (o_msix_acc.wstrb[b]) v[b*8+:8] = o_msix_acc.wdata[b*8+:8];
        msix_mem[key] = v;
      end
    end
  end

  function automatic logic [63:0] msix_value(int f, int off, bit pba);
    int key;
    key = f * 65536 + off;
    if (pba) return {32'hBA00_0000 | 32'(f), 32'(off)};
    return msix_mem.exists(key) ? msix_mem[key] : 64'h0;
  endfunction

  initial begin
    i_msix_rsp_valid = 0;
    i_msix_rsp = '0;
    forever begin
      @(negedge clk);
      i_msix_rsp_valid = 0;
      if (rst_n && msix_rd_q.size() != 0 && $urandom_range(2) == 0) begin
        msix_acc_t a;
        a = msix_rd_q.pop_front();
        i_msix_rsp_valid = 1;
        i_msix_rsp = msix_value(int'(a.func), int'(a.offset), a.region_pba);
      end
    end
  end

  // db_ctx lookup answered from the queue model, LOOKUP_LAT cycles later
  logic  lk_v[LOOKUP_LAT];
  qidx_t lk_q[LOOKUP_LAT];

  always @(posedge clk) begin
    lk_v[0] <= o_db_ctx_rd_valid;
    lk_q[0] <= o_db_ctx_rd_qidx;
    for (int s = 1; s < LOOKUP_LAT; s++) begin
      lk_v[s] <= lk_v[s-1];
      lk_q[s] <= lk_q[s-1];
    end
  end

  // the deleting level follows the model's queue table
  always @(negedge clk) begin
    for (int q = 0; q < NUM_QSLOT; q++) i_sq_deleting[q] = qm[q].sq_deleting;
  end

  initial begin
    forever begin
      @(negedge clk);
      if (lk_v[LOOKUP_LAT-1]) begin
        qm_t m;
        m = qm[lk_q[LOOKUP_LAT-1]];
        i_db_ctx_rd_data = '{
            sq_valid: m.sq_valid,
            sq_deleting: m.sq_deleting,
            sq_size_m1: qptr_t'(m.sq_size_m1),
            cq_valid: m.cq_valid,
            cq_size_m1: qptr_t'(m.cq_size_m1)
        };
      end else begin
        i_db_ctx_rd_data = db_ctx_t'($urandom);
      end
    end
  end

  // control requests
  task automatic ctl_send(ctl_op_e op, int f, logic [63:0] arg0, ctl_rc_e exp_rc);
    int guard = 0;
    @(negedge clk);
    i_ctl_valid = 1;
    i_ctl = '{op: op, func: func_t'(f), index: 16'h5A, arg0: arg0, arg1: 0};
    @(posedge clk);
    while (!o_ctl_ready) @(posedge clk);
    @(negedge clk);
    i_ctl_valid = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!(o_ctl_rsp_valid && i_ctl_rsp_ready) && guard < 200);
    checks++;
    if (!(o_ctl_rsp_valid && i_ctl_rsp_ready) || o_ctl_rsp.rc != exp_rc || o_ctl_rsp.op != op
        || int'(o_ctl_rsp.func) != f || o_ctl_rsp.index != 16'h5A)
      fail($sformatf(
           "control op %0d func %0d answered rc %0d, expected %0d", op, f, o_ctl_rsp.rc, exp_rc));
    if (exp_rc == CR_OK && op == CTL_SHN_STATUS) fm[f].shst = arg0[1:0];
  endtask

  // helpers
  function automatic void set_res(int f, int qbase, int qcount, int vbase, int vcount);
    i_func_res[f].qbase  = 10'(qbase);
    i_func_res[f].qcount = 11'(qcount);
    i_func_res[f].vbase  = 10'(vbase);
    i_func_res[f].vcount = 11'(vcount);
  endfunction

  task automatic setup_admin(int f, logic [63:0] asq, logic [63:0] acq, int asqs, int acqs);
    bar_write(f, OFF_AQA - 4, {4'h0, 12'(acqs), 4'h0, 12'(asqs), 32'h0}, 8'hF0);
    bar_write(f, OFF_ASQ, asq);
    bar_write(f, OFF_ACQ, acq);
  endtask

  task automatic enable(int f, logic [31:0] cc);
    int guard = 0;
    bar_write(f, OFF_CC - 4, {cc, 32'h0}, 8'hF0);
    while (fm[f].state == M_ENABLING && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    if (fm[f].state == M_READY) expect_evt(EVT_CC_CHANGE, f, fm[f].cc);
    repeat (2) @(posedge clk);
  endtask

  task automatic disable_ctrl(int f);
    int guard = 0;
    bar_write(f, OFF_CC - 4, {fm[f].cc & ~32'h1, 32'h0}, 8'hF0);
    expect_evt(EVT_CC_CHANGE, f, fm[f].cc);
    while (fm[f].state == M_RESETTING && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic read_all_regs(int f, string what);
    check_read(f, OFF_CAP, what);
    check_read(f, OFF_VS, what);
    check_read(f, OFF_INTMC, what);
    check_read(f, OFF_CSTS, what);
    check_read(f, OFF_NSSR, what);
    check_read(f, OFF_ASQ, what);
    check_read(f, OFF_ACQ, what);
    check_read(f, 'h38, what);
    check_read(f, 'hFF8, what);
  endtask

  function automatic logic [63:0] db_data(logic [15:0] sq_tail, logic [15:0] cq_head);
    return {16'h0, cq_head, 16'h0, sq_tail};
  endfunction

  // test sequences
  task automatic t_reset_values();
    for (int f = 0; f < 3; f++) read_all_regs(f, "reset value");
    read_all_regs(63, "reset value");
    // 32-bit reads return the whole word, and a doorbell and reserved space read zero
    begin
      logic [63:0] got;
      logic [63:0] all [$];
      bar_read(0, OFF_CC, got, 1, 2, 2'b01, all);
      if (got !== model_read(0, OFF_CC)) fail("32-bit read of CC");
      bar_read(0, 'h1008, got, 1, 3, 2'b01, all);
      if (got !== 0) fail("doorbell read not zero");
      bar_read(0, 'hC080, got, 1, 3, 2'b01, all);
      if (got !== 0) fail("reserved space after the PBA not zero");
      bar_read(0, 'hFFF8, got, 1, 3, 2'b01, all);
      if (got !== 0) fail("end of the window not zero");
      // a burst across the first registers
      bar_read(1, 0, got, 7, 3, 2'b01, all);
      for (int i = 0; i < 7; i++)
      if (all[i] !== model_read(1, i * 8)) fail($sformatf("burst read beat %0d", i));
      // an unsupported burst type is refused
      bar_read(1, 0, got, 2, 3, 2'b10, all);
      if (all[0] !== 0 && all[0] !== CAP_EXP) fail("wrap burst data");
    end
    if (o_func_cfg[0] != '0) fail("func_cfg after reset");
    expect_no_evt();
  endtask

  task automatic t_admin_regs();
    logic [63:0] d[$];
    // 64-bit and 32-bit writes, partial strobes leave a dword alone
    setup_admin(1, 64'h1234_5678_9ABC_D000, 64'h0FED_CBA9_8765_4321, 15, 31);
    bar_write32(1, OFF_ASQ, 32'hAAAA_A123);
    bar_write32(1, OFF_ASQ + 4, 32'h0000_0042);
    bar_write(1, OFF_ACQ, 64'hFFFF_FFFF_FFFF_FFFF, 8'h7F);
    bar_write(1, OFF_ACQ, 64'h5555_5555_6666_6666, 8'hF0);
    wait_writes();
    read_all_regs(1, "admin registers");
    check_read(1, OFF_AQA, "AQA");
    // a FIXED burst is answered SLVERR and changes nothing
    d.push_back(64'h1);
    post_write(1, OFF_ASQ, d, 8'hFF, 3, 2'b00);
    wait_writes();
    check_read(1, OFF_ASQ, "ASQ after a FIXED burst");
    // a burst writing AQA, ASQ and ACQ in one go
    d.delete();
    d.push_back({4'h0, 12'h7, 4'h0, 12'h3, 32'hFFFF_FFFF});
    d.push_back(64'h0000_0001_0000_0000);
    d.push_back(64'h0000_0002_0000_0000);
    post_write(2, OFF_NSSR, d, 8'hFF);
    wait_writes();
    check_read(2, OFF_AQA, "AQA from a burst");
    check_read(2, OFF_ASQ, "ASQ from a burst");
    check_read(2, OFF_ACQ, "ACQ from a burst");
    expect_no_evt();
  endtask

  task automatic t_enable_disable();
    logic [31:0] cc;
    set_res(1, 100, 8, 40, 4);
    // enable with MPS 2, AMS WRR, IOSQES 6, IOCQES 4
    cc = 32'h0046_0901;
    adm_hold = 1;
    bar_write(1, OFF_CC - 4, {cc, 32'h0}, 8'hF0);
    repeat (20) @(posedge clk);
    check_read(1, OFF_CSTS, "CSTS while enabling");
    check_read(1, OFF_CC, "CC while enabling");
    if (o_func_cfg[1].enabled) fail("enabled before the admin create response");
    adm_hold = 0;
    while (fm[1].state == M_ENABLING) @(posedge clk);
    expect_evt(EVT_CC_CHANGE, 1, cc & CC_MASK);
    repeat (3) @(posedge clk);
    check_read(1, OFF_CSTS, "CSTS after enable");
    if (!o_func_cfg[1].enabled || o_func_cfg[1].mps != 2 || o_func_cfg[1].ams != 1)
      fail("func_cfg after enable");
    // with EN set only EN and SHN change, AQA, ASQ and ACQ are read-only
    bar_write(1, OFF_CC - 4, {32'h0046_0001, 32'h0}, 8'hF0);
    bar_write(1, OFF_AQA - 4, {32'h0001_0001, 32'h0}, 8'hF0);
    bar_write(1, OFF_ASQ, 64'h9999_0000);
    read_all_regs(1, "writes while enabled");
    check_read(1, OFF_AQA, "AQA while enabled");
    // shutdown notification raises one event with the new CC
    bar_write(1, OFF_CC - 4, {cc | 32'h4000, 32'h0}, 8'hF0);
    expect_evt(EVT_CC_CHANGE, 1, (cc | 32'h4000) & CC_MASK);
    ctl_send(CTL_SHN_STATUS, 1, 64'h2, CR_OK);
    check_read(1, OFF_CSTS, "SHST");
    ctl_send(CTL_TAG_PART, 1, 64'h2, CR_INVALID);
    expect_no_evt();

    // controller reset: CC writes ignored and RDY reads 1 until the end, then AQA, ASQ and
    // ACQ are kept
    auto_reset = 0;
    bar_write(1, OFF_CC - 4, {32'h0000_4000, 32'h0}, 8'hF0);
    expect_evt(EVT_CC_CHANGE, 1, fm[1].cc);
    repeat (10) @(posedge clk);
    if (crst_seen.size() != 1 || crst_seen[0] != 1) fail("no controller reset request");
    crst_seen.delete();
    i_func_rst[1] = 1;
    bar_write(1, OFF_CC - 4, {32'h0000_0001, 32'h0}, 8'hF0);
    check_read(1, OFF_CSTS, "CSTS during the reset");
    check_read(1, OFF_CC, "CC during the reset");
    pulse_rst_done(1, 0);
    auto_reset = 1;
    read_all_regs(1, "after controller reset");
    check_read(1, OFF_AQA, "AQA kept across controller reset");
    if (o_func_cfg[1].enabled) fail("enabled after the reset");
    expect_no_evt();

    // a CC write after the end starts an enable with the kept queues
    enable(1, 32'h0046_0001);
    check_read(1, OFF_CSTS, "CSTS after re-enable");
    disable_ctrl(1);
    read_all_regs(1, "after second reset");

    // enable refused: CSS not NVM, then MPS above 4, then ASQS 0
    enable(1, 32'h0046_0011);
    check_read(1, OFF_CSTS, "CSTS after refused enable");
    expect_evt(EVT_FATAL, 1, 32'h3);
    disable_ctrl(1);
    check_read(1, OFF_CSTS, "CSTS after reset of a refused enable");
    enable(1, 32'h0046_0281);
    expect_evt(EVT_FATAL, 1, 32'h3);
    disable_ctrl(1);
    bar_write(1, OFF_AQA - 4, {32'h0007_0000, 32'h0}, 8'hF0);
    enable(1, 32'h0046_0001);
    expect_evt(EVT_FATAL, 1, 32'h3);
    disable_ctrl(1);
    bar_write(1, OFF_AQA - 4, {32'h0007_0003, 32'h0}, 8'hF0);

    // EN cleared during the enable sequence: the reset follows and RDY is never seen set
    adm_hold = 1;
    bar_write(1, OFF_CC - 4, {32'h0046_0001, 32'h0}, 8'hF0);
    repeat (5) @(posedge clk);
    bar_write(1, OFF_CC - 4, {32'h0046_0000, 32'h0}, 8'hF0);
    expect_evt(EVT_CC_CHANGE, 1, 32'h0046_0000);
    adm_hold = 0;
    begin
      int guard = 0;
      while (fm[1].state != M_OFF && guard < 2000) begin
        if (o_func_cfg[1].enabled) fail("RDY set during an aborted enable");
        @(posedge clk);
        guard++;
      end
    end
    check_read(1, OFF_CSTS, "CSTS after aborted enable");
    expect_no_evt();

    // the fatal status level shows in CSTS.CFS
    i_func_cfs[1] = 1;
    check_read(1, OFF_CSTS, "CSTS.CFS from the level");
    i_func_cfs[1] = 0;
  endtask

  task automatic t_flr();
    logic [63:0] d[$];
    setup_admin(3, 64'h3000_0000, 64'h3100_0000, 7, 7);
    set_res(3, 300, 4, 0, 2);
    enable(3, 32'h0046_0001);
    i_func_flr[3] = 1;
    i_func_rst[3] = 1;
    repeat (2) @(posedge clk);
    read_all_regs(3, "during FLR");
    bar_write(3, OFF_AQA - 4, {32'h0001_0001, 32'h0}, 8'hF0);
    bar_write(3, 'h8000, 64'h1111);
    ctl_send(CTL_SHN_STATUS, 3, 64'h1, CR_INVALID);
    // a doorbell of the function is ignored
    bar_write(3, 'h1000, db_data(1, 1));
    pulse_rst_done(3, 1);
    read_all_regs(3, "after FLR");
    check_read(3, OFF_AQA, "AQA cleared by FLR");
    if (o_func_cfg[3] != '0) fail("func_cfg after FLR");
    expect_no_evt();
  endtask

  // CC.EN cleared while the admin queues are created, and an FLR before the
  // create is answered: the controller reset that the answer asks for is not
  // requested, also when the answer comes in the cycle before the FLR ends
  task automatic t_crst_in_flr();
    for (int gap = 0; gap < 3; gap++) begin
      setup_admin(6, 64'h6000_0000, 64'h6100_0000, 7, 7);
      set_res(6, 320, 4, 0, 2);
      adm_hold = 1;
      bar_write(6, OFF_CC - 4, {32'h0046_0001, 32'h0}, 8'hF0);
      while (adm_pending.size() == 0) @(posedge clk);
      bar_write(6, OFF_CC - 4, {32'h0046_0000, 32'h0}, 8'hF0);
      expect_evt(EVT_CC_CHANGE, 6, fm[6].cc);
      i_func_flr[6] = 1;
      i_func_rst[6] = 1;
      repeat (5) @(posedge clk);
      adm_hold = 0;
      while (adm_pending.size() != 0) @(posedge clk);
      repeat (gap) @(negedge clk);
      pulse_rst_done(6, 1);
      repeat (20) @(posedge clk);
      if (crst_seen.size() != 0) fail("controller reset requested after an FLR absorbed it");
      crst_seen.delete();
      read_all_regs(6, "after an FLR that absorbed a controller reset");
    end
    expect_no_evt();
  endtask

  task automatic t_doorbells();
    logic [63:0] d[$];
    int t0;
    // function 4: 64 queues from qidx 400, some of them absent, full or being deleted
    set_res(4, 400, 64, 0, 0);
    for (int q = 405; q < 464; q++)
      qm[q] = '{sq_valid: 1, sq_deleting: 0, sq_size_m1: 255, cq_valid: 1, cq_size_m1: 255};
    setup_admin(4, 64'h4000_0000, 64'h4100_0000, 31, 31);
    enable(4, 32'h0046_0001);
    qm[NUM_IOQ+4] = '{
        sq_valid: 1,
        sq_deleting: 0,
        sq_size_m1: 31,
        cq_valid: 1,
        cq_size_m1: 31
    };
    qm[400] = '{sq_valid: 1, sq_deleting: 0, sq_size_m1: 63, cq_valid: 1, cq_size_m1: 127};
    qm[401] = '{sq_valid: 1, sq_deleting: 0, sq_size_m1: 4095, cq_valid: 0, cq_size_m1: 0};
    qm[402] = '{sq_valid: 0, sq_deleting: 0, sq_size_m1: 0, cq_valid: 1, cq_size_m1: 15};
    qm[403] = '{sq_valid: 1, sq_deleting: 1, sq_size_m1: 15, cq_valid: 1, cq_size_m1: 15};
    // single doorbells, valid and not
    bar_write(4, 'h1000, db_data(5, 7), 8'h0F);
    bar_write(4, 'h1004, db_data(0, 9) >> 32 << 32, 8'hF0);
    bar_write(4, 'h1008, db_data(63, 127));
    bar_write(4, 'h1008, db_data(64, 128));
    bar_write(4, 'h1010, db_data(4095, 1));
    bar_write(4, 'h1010, {32'h0, 32'hFFFF_0FFF}, 8'h0F);
    bar_write(4, 'h1018, db_data(1, 15));
    bar_write(4, 'h1018, db_data(1, 16));
    bar_write(4, 'h1020, db_data(3, 3));
    bar_write(4, 'h1028, db_data(0, 0));
    bar_write(4, 'h1000 + 8 * 65, db_data(2, 2));
    bar_write(4, 'h1000 + 8 * 3583, db_data(1, 1));
    bar_write(4, 'h1008, {32'h0, 32'hABCD_0010}, 8'h0F);
    // partial strobes leave the doorbell alone
    bar_write(4, 'h1008, db_data(3, 3), 8'h3F);
    bar_write32(4, 'h100C, 32'h0000_0011);
    wait_writes();
    expect_no_evt();

    // doorbells while not ready or in reset are ignored without events
    bar_write(5, 'h1000, db_data(1, 1));
    i_func_rst[4] = 1;
    bar_write(4, 'h1008, db_data(2, 2));
    i_func_rst[4] = 0;
    expect_no_evt();

    // back-to-back doorbells, one W beat per cycle with nothing in the way
    gaps = 0;
    busy_out = 0;
    repeat (20) @(posedge clk);
    w_first_cycle = -1;
    w_beats = 0;
    for (int i = 0; i < 64; i++) begin
      d.delete();
      d.push_back(db_data(16'(i % 64), 16'(i % 128)));
      post_write(4, 'h1008, d, (i % 3 == 0) ? 8'h0F : 8'hFF);
    end
    wait_writes();
    checks++;
    if (w_last_cycle - w_first_cycle > 64 + 2)
      fail($sformatf("64 doorbell writes took %0d cycles", w_last_cycle - w_first_cycle + 1));
    $display("64 single-beat doorbell writes in %0d cycles", w_last_cycle - w_first_cycle + 1);
    // one long burst over every queue of the function
    w_first_cycle = -1;
    d.delete();
    for (int i = 0; i < 64; i++) d.push_back(db_data(16'(i), 16'(i)));
    post_write(4, 'h1000, d, 8'hFF);
    wait_writes();
    checks++;
    if (w_last_cycle - w_first_cycle > 64 + 2)
      fail($sformatf("64-beat doorbell burst took %0d cycles", w_last_cycle - w_first_cycle + 1));
    gaps = 1;
    busy_out = 1;
    // 32-bit beats of one burst step through both doorbells of a queue
    d.delete();
    for (int i = 0; i < 4; i++) d.push_back((i % 2) ? {32'(i + 2), 32'h0} : {32'h0, 32'(i + 2)});
    post_write(4, 'h1000, d, 8'hFF, 2);
    wait_writes();
    expect_no_evt();
  endtask

  task automatic t_msix();
    logic [63:0] got;
    logic [63:0] all [$];
    set_res(6, 0, 0, 16, 3);
    // table writes are forwarded with whole-dword strobes only
    bar_write(6, 'h8000, 64'h0000_0001_FEE0_0000);
    bar_write(6, 'h8008, 64'h0000_0000_0000_1234, 8'h0F);
    bar_write(6, 'h8018, 64'h0000_0001_0000_5678, 8'h3F);
    bar_write(6, 'h8020, 64'h1234, 8'h03);
    // vector 3 and up are reserved
    bar_write(6, 'h8030, 64'h5555);
    // the PBA is read-only
    bar_write(6, 'hC000, 64'hFFFF);
    wait_writes();
    repeat (10) @(posedge clk);
    msix_exp.push_back('{write: 0, func: 6, region_pba: 0, offset: 0, wdata: 0, wstrb: 0});
    bar_read(6, 'h8000, got, 1, 3, 2'b01, all);
    if (got !== 64'h0000_0001_FEE0_0000) fail($sformatf("msix table read %h", got));
    msix_exp.push_back('{write: 0, func: 6, region_pba: 0, offset: 8, wdata: 0, wstrb: 0});
    bar_read(6, 'h8008, got, 1, 3, 2'b01, all);
    if (got !== 64'h1234) fail($sformatf("msix table read %h", got));
    bar_read(6, 'h8030, got, 1, 3, 2'b01, all);
    if (got !== 0) fail("reserved msix entry read");
    msix_exp.push_back('{write: 0, func: 6, region_pba: 1, offset: 8, wdata: 0, wstrb: 0});
    bar_read(6, 'hC008, got, 1, 3, 2'b01, all);
    if (got !== msix_value(6, 8, 1)) fail($sformatf("PBA read %h", got));
    // a burst of table reads mixed with register data
    msix_exp.push_back('{write: 0, func: 6, region_pba: 0, offset: 0, wdata: 0, wstrb: 0});
    msix_exp.push_back('{write: 0, func: 6, region_pba: 0, offset: 8, wdata: 0, wstrb: 0});
    bar_read(6, 'h8000, got, 2, 3, 2'b01, all);
    if (all[1] !== 64'h1234) fail("msix burst read");
    repeat (10) @(posedge clk);
    expect_no_evt();
  endtask

  // firmware holding its event port holds back neither writes nor reads
  task automatic t_evt_hold();
    int t0;
    evt_hold = 1;
    for (int i = 0; i < 24; i++) begin
      logic [63:0] d[$];
      d.push_back(db_data(16'(i), 16'(i + 1)));
      post_write(4, 'h1000 + 8 * 65, d, 8'hFF);
    end
    t0 = cycle;
    wait_writes();
    check_read(4, OFF_CSTS, "read while events are held");
    checks++;
    if (cycle - t0 > 200) fail($sformatf("writes and read took %0d cycles", cycle - t0));
    $display("24 refused doorbells and a read in %0d cycles with events held", cycle - t0);
    repeat (50) @(posedge clk);
    evt_hold = 0;
    expect_no_evt();
  endtask

  // AR handshake of the next read, or W handshake of the next last beat
  task automatic wait_handshake(bit read);
    bit fired;
    do begin
      @(posedge clk);
      fired = read ? i_bar_arvalid && o_bar_arready : i_bar_wvalid && o_bar_wready && i_bar_wlast;
    end while (!fired);
  endtask

  // An FLR reaching the unit just after an access's handshake, while the beat
  // still waits in the pipeline, does not touch the access.
  task automatic t_flr_order();
    logic [63:0] got;
    logic [63:0] all [$];
    gaps = 0;
    for (int lag = 0; lag < 3; lag++) begin
      int first;
      logic [63:0] d[$];
      first = r_beats;
      r_seq_beats.push_back(r_issued);
      ar_q.push_back('{id: 8'(r_issued), addr: 22'((6 << 16) | OFF_CAP), len: 0, size: 3,
                     burst: 1});
      r_issued++;
      wait_handshake(1);
      repeat (lag) @(posedge clk);
      @(negedge clk);
      i_func_flr[6] = 1;
      i_func_rst[6] = 1;
      while (r_beats == first) @(posedge clk);
      checks++;
      if (r_data[first] !== CAP_EXP)
        fail($sformatf("CAP read %h with the FLR %0d cycles behind its AR", r_data[first], lag + 1
             ));
      check_read(6, OFF_CAP, "CAP read during the FLR");
      pulse_rst_done(6, 1);
      repeat (5) @(posedge clk);

      d.push_back(64'(32'h00AB_0000 + lag));
      post_write(6, 'h8008, d, 8'h0F);
      wait_handshake(0);
      repeat (lag) @(posedge clk);
      @(negedge clk);
      i_func_flr[6] = 1;
      i_func_rst[6] = 1;
      wait_writes();
      repeat (10) @(posedge clk);
      checks++;
      if (msix_exp.size() != 0)
        fail($sformatf("msix write lost with the FLR %0d cycles behind its W", lag + 1));
      msix_exp.delete();
      pulse_rst_done(6, 1);
      repeat (5) @(posedge clk);
    end
    gaps = 1;
    expect_no_evt();
  endtask

  // A CC write taken during a controller reset stays ignored when the reset
  // ends before the write reaches the register stage.
  task automatic t_crst_order();
    logic [63:0] d[$];
    int guard = 0;
    setup_admin(7, 64'h7000_0000, 64'h7100_0000, 7, 7);
    enable(7, 32'h0046_0001);
    auto_reset = 0;
    bar_write(7, OFF_CC - 4, {fm[7].cc & ~32'h1, 32'h0}, 8'hF0);
    expect_evt(EVT_CC_CHANGE, 7, fm[7].cc);
    while (crst_seen.size() == 0 && guard < 200) begin
      @(posedge clk);
      guard++;
    end
    crst_seen.delete();
    i_func_rst[7] = 1;
    repeat (10) @(posedge clk);
    gaps = 0;
    d.push_back({32'h0046_0001, 32'h0});
    post_write(7, OFF_CC - 4, d, 8'hF0);
    wait_handshake(0);
    pulse_rst_done(7, 0);
    wait_writes();
    repeat (20) @(posedge clk);
    gaps = 1;
    auto_reset = 1;
    read_all_regs(7, "after a CC write at the end of the reset");
    expect_no_evt();
  endtask

  // The unit keeps o_bar_wait up while beats taken before the FLR wait behind
  // a held response channel, so the FLR ends only after they are handled.
  task automatic flr_behind_host(int f, bit read);
    int guard = 0;
    repeat (50) @(posedge clk);
    @(negedge clk);
    checks++;
    if (aw_q.size() != 0 || w_q.size() != 0 || ar_q.size() != 0)
      fail("accesses still waiting for their handshake before the FLR");
    i_func_flr[f] = 1;
    i_func_rst[f] = 1;
    // the level is registered on its way out
    repeat (2) @(posedge clk);
    repeat (100) begin
      @(posedge clk);
      checks++;
      if (!o_bar_wait[f]) fail($sformatf("FLR may end with %0s beats held", read ? "read" : "write"));
    end
    @(negedge clk);
    hold_b = 0;
    hold_r = 0;
    while (o_bar_wait[f] && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 2000) fail("beats from before the FLR never handled");
    while (msix_rd_q.size() != 0) @(posedge clk);
    pulse_rst_done(f, 1);
    // the interrupt unit sets every mask bit of the function at the end
    for (int v = 0; v < 2; v++) begin
      int key;
      key = f * 65536 + v * 16 + 8;
      msix_mem[key] = (msix_mem.exists(key) ? msix_mem[key] : 64'h0) | 64'h1_0000_0000;
    end
  endtask

  task automatic t_flr_held();
    localparam int F = 13;
    logic [63:0] exp[$];
    logic [63:0] d[$];
    int first;
    int guard = 0;
    set_res(F, 360, 4, 40, 2);
    setup_admin(F, 64'hD000_0000, 64'hD100_0000, 7, 7);
    enable(F, 32'h0046_0001);
    bar_write(F, 'h8008, 64'h0, 8'hF0);
    wait_writes();
    repeat (10) @(posedge clk);
    gaps = 0;

    // reads held behind R
    hold_r = 1;
    first = r_beats;
    for (int i = 0; i < 8; i++) begin
      int off;
      off = (i < 4) ? OFF_CAP : ((i % 2 == 0) ? OFF_INTMC : 'h8008);
      r_seq_beats.push_back(r_issued);
      ar_q.push_back('{id: 8'(r_issued), addr: 22'((F << 16) | off), len: 0, size: 3, burst: 1});
      r_issued++;
      if (off == 'h8008) begin
        msix_exp.push_back('{write: 0, func: func_t'(F), region_pba: 0, offset: 8, wdata: 0,
                           wstrb: 0});
        exp.push_back(msix_value(F, 8, 0));
      end else begin
        exp.push_back(model_read(F, off));
      end
    end
    flr_behind_host(F, 1);
    while (r_beats < first + 8 && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    foreach (exp[i]) begin
      checks++;
      if (r_data[first+i] !== exp[i])
        fail($sformatf("read %0d from before the FLR returned %h, expected %h", i, r_data[first+i],
                       exp[i]));
    end
    read_all_regs(F, "after an FLR behind held reads");
    msix_exp.push_back('{write: 0, func: func_t'(F), region_pba: 0, offset: 8, wdata: 0, wstrb: 0});
    begin
      logic [63:0] got;
      logic [63:0] all [$];
      bar_read(F, 'h8008, got, 1, 3, 2'b01, all);
      checks++;
      if (!got[32]) fail("vector 0 unmasked after the FLR");
    end

    // writes held behind B, the second time with a CC write of its own value
    for (int pass = 0; pass < 2; pass++) begin
      setup_admin(F, 64'hD000_0000, 64'hD100_0000, 7, 7);
      enable(F, 32'h0046_0001);
      hold_b = 1;
      for (int i = 0; i < 7 - pass; i++) bar_write32(F, 'h8018, 32'h0000_5000 + i);
      bar_write32(F, 'h800C, 32'h0);
      if (pass == 1) bar_write32(F, OFF_CC, fm[F].cc);
      flr_behind_host(F, 0);
      wait_writes();
      checks++;
      if (msix_exp.size() != 0) fail("msix writes from before the FLR not forwarded");
      repeat (20) @(posedge clk);
      read_all_regs(F, "after an FLR behind held writes");
      if (o_func_cfg[F] != '0) fail("func_cfg after an FLR behind held writes");
    end
    gaps = 1;
    expect_no_evt();
  endtask

  // random doorbells and register reads over several enabled functions
  task automatic t_random(int n);
    for (int f = 8; f < 12; f++) begin
      set_res(f, 500 + (f - 8) * 8, 6, 0, 0);
      setup_admin(f, 64'(f) << 20, 64'(f) << 24, 15, 15);
      enable(f, 32'h0046_0001);
      // functions above 7 sit past the low 64 bits of o_func_cfg
      if (!o_func_cfg[f].enabled || o_func_cfg[f].mps != fm[f].cc[10:7]
          || o_func_cfg[f].ams != fm[f].cc[13:11])
        fail("func_cfg after enable");
      for (int q = 0; q < 7; q++) begin
        int qidx;
        qidx = (q == 0) ? NUM_IOQ + f : 500 + (f - 8) * 8 + q - 1;
        qm[qidx] = '{
            sq_valid: $urandom_range(4) != 0,
            sq_deleting: $urandom_range(5) == 0,
            sq_size_m1: $urandom_range(1, 40),
            cq_valid: $urandom_range(4) != 0,
            cq_size_m1: $urandom_range(1, 40)
        };
      end
    end
    for (int i = 0; i < n; i++) begin
      int f;
      int k;
      logic [63:0] d[$];
      f = 8 + $urandom_range(3);
      k = $urandom_range(9);
      if (k < 7) begin
        int beats;
        beats = (k == 0) ? $urandom_range(1, 8) : 1;
        for (int b = 0; b < beats; b++)
        d.push_back(db_data(16'($urandom_range(48)), 16'($urandom_range(48))));
        post_write(f, 'h1000 + 8 * $urandom_range(8 - beats), d, ($urandom_range(3
                   ) == 0) ? 8'h0F : (($urandom_range(3) == 0) ? 8'hF0 : 8'hFF));
      end else begin
        wait_writes();
        check_read(f, ($urandom_range(1)) ? OFF_CSTS : OFF_AQA, "random read");
      end
    end
    wait_writes();
    expect_no_evt();
  endtask

  // A read of a function the build does not have reads zero, and reads no RAM
  // or per-function input out of range.
  task automatic t_one_function();
    for (int f = 0; f < 64; f += 9) begin
      int guard = 0;
      @(negedge clk);
      one_arvalid = 1;
      one_araddr  = 22'((f << 16) | OFF_CAP);
      do @(posedge clk); while (!one_arready);
      @(negedge clk);
      one_arvalid = 0;
      while (!one_rvalid && guard < 100) begin
        @(posedge clk);
        guard++;
      end
      checks++;
      if (!one_rvalid || one_rresp != 2'b00 || one_rdata !== ((f == 0) ? CAP_EXP : 64'h0))
        fail($sformatf("one-function build: CAP of function %0d read %h", f, one_rdata));
      @(posedge clk);
    end
  endtask

  // run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

  initial begin
    logic [63:0] got;
    logic [63:0] all [$];
    i_ctl_valid = 0;
    i_ctl = '0;
    one_arvalid = 0;
    one_araddr = '0;
    i_func_rst = '0;
    i_func_flr = '0;
    i_func_cfs = '0;
    for (int f = 0; f < FUNCS; f++) set_res(f, 0, (f == 0) ? 1024 : 0, 0, (f == 0) ? 1024 : 0);
    model_reset();
    repeat (20) @(posedge clk);

    // an access in the first cycle after reset
    @(negedge clk);
    rst_n = 1;
    #0.5;
    if (o_bar_awready || o_bar_wready || o_bar_arready || o_ctl_ready)
      fail("ready before the edge that samples the end of reset");
    @(negedge clk);
    gaps = 0;
    begin
      logic [63:0] d[$];
      d.push_back({4'h0, 12'h5, 4'h0, 12'h6, 32'h0});
      post_write(0, OFF_AQA - 4, d, 8'hF0);
    end
    r_seq_beats.push_back(r_issued);
    ar_q.push_back('{id: 8'(r_issued), addr: 22'(OFF_CAP), len: 0, size: 3, burst: 1});
    r_issued++;
    // the drivers present both in this cycle
    i_bar_awvalid = 1;
    i_bar_awid = aw_q[0].id;
    i_bar_awaddr = aw_q[0].addr;
    i_bar_awlen = 0;
    i_bar_awsize = 3;
    i_bar_awburst = 1;
    i_bar_wvalid = 1;
    i_bar_wdata = w_q[0].data;
    i_bar_wstrb = w_q[0].strb;
    i_bar_wlast = 1;
    i_bar_arvalid = 1;
    i_bar_arid = ar_q[0].id;
    i_bar_araddr = ar_q[0].addr;
    i_bar_arlen = 0;
    i_bar_arsize = 3;
    i_bar_arburst = 1;
    @(posedge clk);
    if (!o_bar_awready || !o_bar_wready || !o_bar_arready || !o_ctl_ready)
      fail("ready low in the first cycle after reset");
    wait_writes();
    while (r_beats < 1) @(posedge clk);
    if (r_data[0] !== CAP_EXP) fail("first read after reset");
    gaps = 1;
    check_read(0, OFF_AQA, "AQA written in the first cycle");

    t_one_function();
    t_reset_values();
    t_admin_regs();
    t_enable_disable();
    t_flr();
    t_crst_in_flr();
    t_doorbells();
    t_msix();
    t_evt_hold();
    t_flr_order();
    t_crst_order();
    t_flr_held();
    t_random(600);

    // reset in mid-traffic, then an access in the first cycle after it
    begin
      logic [63:0] d[$];
      for (int i = 0; i < 16; i++) d.push_back(db_data(16'(i), 16'(i)));
      post_write(8, 'h1000, d, 8'hFF);
      repeat (6) @(posedge clk);
      @(negedge clk);
      rst_n = 0;
      repeat (3) @(negedge clk);
      if (o_bar_awready || o_bar_wready || o_bar_arready || o_ctl_ready || o_bar_bvalid
          || o_bar_rvalid || o_sq_db_valid || o_cq_db_valid || o_evt_valid || o_crst_req_valid
          || o_adm_create_valid || o_msix_acc_valid || o_ctl_rsp_valid)
        fail("handshake output high during reset");
      aw_q.delete();
      w_q.delete();
      ar_q.delete();
      b_exp.delete();
      r_seq_beats.delete();
      adm_pending.delete();
      crst_seen.delete();
      msix_rd_q.delete();
      b_done = b_issued;
      model_reset();
      for (int f = 0; f < FUNCS; f++) set_res(f, 0, (f == 0) ? 1024 : 0, 0, (f == 0) ? 1024 : 0);
      i_func_rst = '0;
      i_func_flr = '0;
      rst_n = 1;
      #0.5;
      if (o_bar_arready) fail("AR ready before the edge that samples the end of the second reset");
      @(negedge clk);
      r_seq_beats.push_back(r_issued);
      ar_q.push_back('{id: 8'(r_issued), addr: 22'((8 << 16) | OFF_CSTS), len: 0, size: 3,
                     burst: 1});
      r_issued++;
      i_bar_arvalid = 1;
      i_bar_arid = ar_q[0].id;
      i_bar_araddr = ar_q[0].addr;
      i_bar_arlen = 0;
      i_bar_arsize = 3;
      i_bar_arburst = 1;
      @(posedge clk);
      if (!o_bar_arready) fail("AR not ready in the first cycle after the second reset");
      begin
        int first;
        first = r_beats;
        while (r_beats == first) @(posedge clk);
        if (r_data[first] !== 0) fail("CSTS not clear after reset");
      end
      read_all_regs(8, "after the second reset");
      expect_no_evt();
    end

    repeat (50) @(posedge clk);
    $display("%0d checks in %0d cycles", checks, cycle);
    if (errors == 0 && checks > 500) $display("TEST PASSED");
    else if (errors == 0) $display("TEST FAILED: only %0d checks", checks);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
