module ocn_rst_err
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // firmware control requests: FLR
    input  logic     i_ctl_valid,
    output logic     o_ctl_ready,
    // FLR has no arguments
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctl_req_t i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_ctl_rsp_valid,
    input  logic     i_ctl_rsp_ready,
    output ctl_rsp_t o_ctl_rsp,

    // controller reset from the register unit
    input  logic          i_crst_req_valid,
    output logic          o_crst_req_ready,
    input  func_rst_req_t i_crst_req,
    output logic          o_rst_done_valid,
    output func_rst_req_t o_rst_done,

    // drain steps
    output logic                      o_fmark_valid,
    input  logic                      i_fmark_ready,
    output func_t                     o_fmark,
    output logic                      o_cpl_flush_valid,
    input  logic                      i_cpl_flush_ready,
    output func_t                     o_cpl_flush,
    input  logic                      i_cpl_flush_done_valid,
    input  func_t                     i_cpl_flush_done,
    input  logic          [FUNCS-1:0] i_tags_zero,
    input  logic          [FUNCS-1:0] i_rd_idle,
    input  logic          [FUNCS-1:0] i_wr_idle,
    input  logic          [FUNCS-1:0] i_dma_idle,
    input  logic          [FUNCS-1:0] i_fetch_idle,
    input  logic          [FUNCS-1:0] i_credit_idle,
    input  logic          [FUNCS-1:0] i_db_idle,
    input  logic          [FUNCS-1:0] i_bar_wait,
    output logic                      o_q_inval_valid,
    input  logic                      i_q_inval_ready,
    output func_t                     o_q_inval,
    input  logic                      i_q_inval_done_valid,
    input  func_t                     i_q_inval_done,
    output logic                      o_intr_clear_valid,
    input  logic                      i_intr_clear_ready,
    output func_rst_req_t             o_intr_clear,
    input  logic                      i_intr_clear_done_valid,
    input  func_t                     i_intr_clear_done,

    // fatal errors
    input logic  i_fetch_fatal_valid,
    input func_t i_fetch_fatal,
    input logic  i_cpl_fatal_valid,
    input func_t i_cpl_fatal,
    // a local QID is below 4096, so the event carries its low 12 bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input qid_t  i_fetch_fatal_qid,
    input qid_t  i_cpl_fatal_qid,
    /* verilator lint_on UNUSEDSIGNAL */

    // events
    output logic o_evt_valid,
    input  logic i_evt_ready,
    output evt_t o_evt,

    // levels
    output logic [FUNCS-1:0] o_func_rst,
    output logic [FUNCS-1:0] o_func_flr,
    output logic [FUNCS-1:0] o_func_cfs
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam logic [3:0] CAUSE_FETCH = 4'd1;
  localparam logic [3:0] CAUSE_CQE = 4'd2;
  localparam int EVT_QID_W = 12;

  typedef logic [EVT_QID_W-1:0] evt_qid_t;

  typedef enum logic [3:0] {
    RS_IDLE = 4'd0,
    RS_FMARK = 4'd1,
    RS_FLUSH = 4'd2,
    RS_FLUSH_WAIT = 4'd3,
    RS_DRAIN = 4'd4,
    RS_INVAL = 4'd5,
    RS_INVAL_WAIT = 4'd6,
    RS_CLEAR = 4'd7,
    RS_CLEAR_WAIT = 4'd8,
    RS_DONE = 4'd9,
    RS_RELEASE = 4'd10,
    RS_FMARK_WAIT = 4'd11
  } rst_state_e;

  rst_state_e                 state_r          [FUNCS];
  logic          [ FUNCS-1:0] flr_r;
  logic          [ FUNCS-1:0] flr_pend_r;
  logic          [ FUNCS-1:0] clear_flr_r;
  logic          [ FUNCS-1:0] cfs_r;
  logic          [ FUNCS-1:0] done_evt_pend_r;
  logic          [ FUNCS-1:0] fetch_evt_pend_r;
  logic          [ FUNCS-1:0] cpl_evt_pend_r;
  evt_qid_t                   fetch_evt_qid_r  [FUNCS];
  evt_qid_t                   cpl_evt_qid_r    [FUNCS];
  logic          [ FUNCS-1:0] flr_rsp_pend_r;

  // request decode
  logic                       crst_take;
  logic                       running_r;
  logic          [FIDX_W-1:0] crst_fidx;
  logic                       ctl_take;
  logic          [FIDX_W-1:0] ctl_fidx;
  logic                       ctl_is_flr;
  logic                       ctl_func_ok;
  rst_state_e                 ctl_state;
  logic                       flr_start;
  logic                       flr_over;
  logic                       flr_later;
  logic                       flr_busy;
  logic                       ctl_finishing;
  logic                       imm_load;
  logic                       imm_valid_r;
  ctl_rsp_t                   imm_rsp_r;

  // step queues
  logic          [ FUNCS-1:0] fmark_req;
  logic          [ FUNCS-1:0] flush_req;
  logic          [ FUNCS-1:0] inval_req;
  logic          [ FUNCS-1:0] clear_req;
  logic          [ FUNCS-1:0] done_req;
  logic                       fmark_pick_valid;
  logic          [ FUNCS-1:0] fmark_pick_grant;
  logic          [FIDX_W-1:0] fmark_pick_index;
  logic                       fmark_load;
  logic                       fmark_valid_r;
  func_t                      fmark_r;
  logic                       flush_pick_valid;
  logic          [ FUNCS-1:0] flush_pick_grant;
  logic          [FIDX_W-1:0] flush_pick_index;
  logic                       flush_load;
  logic                       flush_valid_r;
  func_t                      flush_r;
  logic                       inval_pick_valid;
  logic          [ FUNCS-1:0] inval_pick_grant;
  logic          [FIDX_W-1:0] inval_pick_index;
  logic                       inval_load;
  logic                       inval_valid_r;
  func_t                      inval_r;
  logic                       clear_pick_valid;
  logic          [ FUNCS-1:0] clear_pick_grant;
  logic          [FIDX_W-1:0] clear_pick_index;
  logic                       clear_load;
  logic                       clear_valid_r;
  func_rst_req_t              clear_r;
  logic                       done_pick_valid;
  logic          [ FUNCS-1:0] done_pick_grant;
  logic          [FIDX_W-1:0] done_pick_index;
  logic                       rst_done_valid_r;
  func_rst_req_t              rst_done_r;

  // responses
  logic                       rsp_valid_r;
  ctl_rsp_t                   rsp_r;
  logic                       rsp_free;
  logic                       rsp_pick_valid;
  logic          [ FUNCS-1:0] rsp_pick_grant;
  logic          [FIDX_W-1:0] rsp_pick_index;
  logic                       rsp_read;
  logic                       rsp_read_r;
  func_t                      rsp_func_r;
  logic          [      15:0] flr_index;

  // events
  logic                       done_evt_valid;
  logic          [ FUNCS-1:0] done_evt_grant;
  logic          [FIDX_W-1:0] done_evt_index;
  logic                       fetch_evt_valid;
  logic          [ FUNCS-1:0] fetch_evt_grant;
  logic          [FIDX_W-1:0] fetch_evt_index;
  logic                       cpl_evt_valid;
  logic          [ FUNCS-1:0] cpl_evt_grant;
  logic          [FIDX_W-1:0] cpl_evt_index;
  logic          [       2:0] src_req;
  logic                       src_valid;
  logic          [       2:0] src_grant;
  logic          [       1:0] src_index;
  logic                       evt_load;
  logic                       evt_valid_r;
  evt_t                       evt_r;
  evt_t                       evt_next;

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // controller reset requests are always taken, a drain in progress absorbs them
  assign o_crst_req_ready = running_r;
  assign crst_take = i_crst_req_valid && running_r;
  assign crst_fidx = FIDX_W'(i_crst_req.func);

  // FLR requests: start, take over a controller reset, or follow a reset in its last cycle
  assign o_ctl_ready = running_r && !imm_valid_r;
  assign ctl_take = i_ctl_valid && o_ctl_ready;
  assign ctl_fidx = FIDX_W'(i_ctl.func);
  assign ctl_is_flr = i_ctl.op == CTL_FLR;
  assign ctl_func_ok = 32'(i_ctl.func) < FUNCS;
  assign ctl_state = state_r[ctl_fidx];

  // an FLR stays in progress until its response has gone out
  assign flr_busy = (flr_r[ctl_fidx] && ctl_state != RS_IDLE) || flr_pend_r[ctl_fidx]
      || flr_rsp_pend_r[ctl_fidx] || (rsp_read_r && rsp_func_r == i_ctl.func)
      || (rsp_valid_r && rsp_r.op == CTL_FLR && rsp_r.rc == CR_OK && rsp_r.func == i_ctl.func);
  assign ctl_finishing = done_pick_valid && done_pick_grant[ctl_fidx];
  assign flr_start = ctl_take && ctl_is_flr && ctl_func_ok && !flr_busy && ctl_state == RS_IDLE;
  assign flr_over = ctl_take && ctl_is_flr && ctl_func_ok && !flr_busy
      && ctl_state != RS_IDLE && ctl_state != RS_RELEASE && !ctl_finishing;
  assign flr_later = ctl_take && ctl_is_flr && ctl_func_ok && !flr_busy
      && (ctl_state == RS_RELEASE || ctl_finishing);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      imm_valid_r <= 1'b0;
    end else if (ctl_take && !(ctl_is_flr && ctl_func_ok && !flr_busy)) begin
      imm_valid_r <= 1'b1;
    end else if (imm_load) begin
      imm_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctl_take) begin
      imm_rsp_r.op    <= i_ctl.op;
      imm_rsp_r.func  <= i_ctl.func;
      imm_rsp_r.index <= i_ctl.index;
      imm_rsp_r.rc    <= (ctl_is_flr && ctl_func_ok) ? CR_BUSY : CR_INVALID;
      imm_rsp_r.data  <= '0;
    end
  end

  // the request index is echoed in the FLR response
  ocn_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(FUNCS)
  ) u_flr_index (
      .i_clk    (i_clk),
      .i_wr_en  (flr_start || flr_over || flr_later),
      .i_wr_addr(ctl_fidx),
      .i_wr_data(i_ctl.index),
      .i_rd_en  (rsp_read),
      .i_rd_addr(rsp_pick_index),
      .o_rd_data(flr_index)
  );

  // per-function drain
  for (genvar f = 0; f < FUNCS; f++) begin : g_func
    logic crst_here;
    logic start_here;
    logic over_here;
    logic later_here;
    logic drained;
    logic finish;

    assign crst_here = crst_take && crst_fidx == FIDX_W'(f);
    assign start_here = flr_start && ctl_fidx == FIDX_W'(f);
    assign over_here = flr_over && ctl_fidx == FIDX_W'(f);
    assign later_here = flr_later && ctl_fidx == FIDX_W'(f);
    assign drained = i_tags_zero[f] && i_rd_idle[f] && i_wr_idle[f] && i_dma_idle[f]
        && i_fetch_idle[f] && i_credit_idle[f] && i_db_idle[f] && !i_bar_wait[f];
    assign finish = done_pick_valid && done_pick_grant[f];

    assign fmark_req[f] = state_r[f] == RS_FMARK;
    assign flush_req[f] = state_r[f] == RS_FLUSH;
    assign inval_req[f] = state_r[f] == RS_INVAL;
    // An FLR that takes over after the drain step may still find beats of the
    // controller reset in the register unit, so the clear and the end wait too.
    assign clear_req[f] = state_r[f] == RS_CLEAR && !i_bar_wait[f];
    // an FLR that took over after a plain interrupt clear sends another one
    assign done_req[f] = state_r[f] == RS_DONE && !(flr_r[f] && !clear_flr_r[f]) && !i_bar_wait[f];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[f] <= RS_IDLE;
      end else begin
        unique case (state_r[f])
          RS_IDLE: begin
            if (start_here || crst_here) begin
              state_r[f] <= RS_FMARK;
            end
          end
          RS_FMARK: begin
            if (fmark_load && fmark_pick_grant[f]) begin
              state_r[f] <= RS_FMARK_WAIT;
            end
          end
          RS_FMARK_WAIT: begin
            if (fmark_valid_r && i_fmark_ready && fmark_r == func_t'(f)) begin
              state_r[f] <= RS_FLUSH;
            end
          end
          RS_FLUSH: begin
            if (flush_load && flush_pick_grant[f]) begin
              state_r[f] <= RS_FLUSH_WAIT;
            end
          end
          RS_FLUSH_WAIT: begin
            if (i_cpl_flush_done_valid && i_cpl_flush_done == func_t'(f)) begin
              state_r[f] <= RS_DRAIN;
            end
          end
          RS_DRAIN: begin
            if (drained) begin
              state_r[f] <= RS_INVAL;
            end
          end
          RS_INVAL: begin
            if (inval_load && inval_pick_grant[f]) begin
              state_r[f] <= RS_INVAL_WAIT;
            end
          end
          RS_INVAL_WAIT: begin
            if (i_q_inval_done_valid && i_q_inval_done == func_t'(f)) begin
              state_r[f] <= RS_CLEAR;
            end
          end
          RS_CLEAR: begin
            if (clear_load && clear_pick_grant[f]) begin
              state_r[f] <= RS_CLEAR_WAIT;
            end
          end
          RS_CLEAR_WAIT: begin
            if (i_intr_clear_done_valid && i_intr_clear_done == func_t'(f)) begin
              state_r[f] <= RS_DONE;
            end
          end
          RS_DONE: begin
            if (finish) begin
              state_r[f] <= RS_RELEASE;
            end else if (flr_r[f] && !clear_flr_r[f]) begin
              state_r[f] <= RS_CLEAR;
            end
          end
          RS_RELEASE: state_r[f] <= (flr_pend_r[f] || later_here) ? RS_FMARK : RS_IDLE;
          default: state_r[f] <= RS_IDLE;
        endcase
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flr_r[f]       <= 1'b0;
        flr_pend_r[f]  <= 1'b0;
        clear_flr_r[f] <= 1'b0;
      end else begin
        if (start_here || over_here) begin
          flr_r[f] <= 1'b1;
        end else if (state_r[f] == RS_IDLE && crst_here) begin
          flr_r[f] <= 1'b0;
        end else if (state_r[f] == RS_RELEASE) begin
          flr_r[f] <= flr_pend_r[f] || later_here;
        end
        if (state_r[f] == RS_RELEASE) begin
          flr_pend_r[f] <= 1'b0;
        end else if (later_here) begin
          flr_pend_r[f] <= 1'b1;
        end
        if (clear_load && clear_pick_grant[f]) begin
          clear_flr_r[f] <= flr_r[f];
        end
      end
    end

    // fatal status, cleared when a reset of the function ends
    logic fetch_fatal_here;
    logic cpl_fatal_here;

    assign fetch_fatal_here = i_fetch_fatal_valid && i_fetch_fatal == func_t'(f);
    assign cpl_fatal_here   = i_cpl_fatal_valid && i_cpl_fatal == func_t'(f);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cfs_r[f]            <= 1'b0;
        fetch_evt_pend_r[f] <= 1'b0;
        cpl_evt_pend_r[f]   <= 1'b0;
      end else begin
        if (fetch_fatal_here || cpl_fatal_here) begin
          cfs_r[f] <= 1'b1;
        end else if (finish) begin
          cfs_r[f] <= 1'b0;
        end
        if (fetch_fatal_here) begin
          fetch_evt_pend_r[f] <= 1'b1;
        end else if (evt_load && src_grant[1] && fetch_evt_grant[f]) begin
          fetch_evt_pend_r[f] <= 1'b0;
        end
        if (cpl_fatal_here) begin
          cpl_evt_pend_r[f] <= 1'b1;
        end else if (evt_load && src_grant[2] && cpl_evt_grant[f]) begin
          cpl_evt_pend_r[f] <= 1'b0;
        end
      end
    end

    // A pending event keeps the queue of the first error behind it. An error
    // in the cycle its event is loaded starts the next event.
    always_ff @(posedge i_clk) begin
      if (fetch_fatal_here && (!fetch_evt_pend_r[f] || (evt_load && src_grant[1] && fetch_evt_grant[f]))) begin
        fetch_evt_qid_r[f] <= evt_qid_t'(i_fetch_fatal_qid);
      end
      if (cpl_fatal_here && (!cpl_evt_pend_r[f] || (evt_load && src_grant[2] && cpl_evt_grant[f]))) begin
        cpl_evt_qid_r[f] <= evt_qid_t'(i_cpl_fatal_qid);
      end
    end

    // notices at the end: EVT_RESET_DONE for a controller reset, the response for an FLR
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        done_evt_pend_r[f] <= 1'b0;
        flr_rsp_pend_r[f]  <= 1'b0;
      end else begin
        if (finish && !flr_r[f]) begin
          done_evt_pend_r[f] <= 1'b1;
        end else if (evt_load && src_grant[0] && done_evt_grant[f]) begin
          done_evt_pend_r[f] <= 1'b0;
        end
        if (finish && flr_r[f]) begin
          flr_rsp_pend_r[f] <= 1'b1;
        end else if (rsp_read && rsp_pick_grant[f]) begin
          flr_rsp_pend_r[f] <= 1'b0;
        end
      end
    end

    assign o_func_rst[f] = state_r[f] != RS_IDLE;
    assign o_func_flr[f] = state_r[f] != RS_IDLE && flr_r[f];
    assign o_func_cfs[f] = cfs_r[f];
  end

  // flush markers
  ocn_rr_pick #(
      .N(FUNCS)
  ) u_fmark_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (fmark_req),
      .i_advance(fmark_load),
      .o_valid  (fmark_pick_valid),
      .o_grant  (fmark_pick_grant),
      .o_index  (fmark_pick_index)
  );

  assign fmark_load = fmark_pick_valid && (!fmark_valid_r || i_fmark_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fmark_valid_r <= 1'b0;
    end else if (fmark_load) begin
      fmark_valid_r <= 1'b1;
    end else if (i_fmark_ready) begin
      fmark_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fmark_load) begin
      fmark_r <= func_t'(fmark_pick_index);
    end
  end

  assign o_fmark_valid = fmark_valid_r;
  assign o_fmark = fmark_r;

  // completion flushes
  ocn_rr_pick #(
      .N(FUNCS)
  ) u_flush_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (flush_req),
      .i_advance(flush_load),
      .o_valid  (flush_pick_valid),
      .o_grant  (flush_pick_grant),
      .o_index  (flush_pick_index)
  );

  assign flush_load = flush_pick_valid && (!flush_valid_r || i_cpl_flush_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_valid_r <= 1'b0;
    end else if (flush_load) begin
      flush_valid_r <= 1'b1;
    end else if (i_cpl_flush_ready) begin
      flush_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (flush_load) begin
      flush_r <= func_t'(flush_pick_index);
    end
  end

  assign o_cpl_flush_valid = flush_valid_r;
  assign o_cpl_flush = flush_r;

  // queue invalidation
  ocn_rr_pick #(
      .N(FUNCS)
  ) u_inval_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (inval_req),
      .i_advance(inval_load),
      .o_valid  (inval_pick_valid),
      .o_grant  (inval_pick_grant),
      .o_index  (inval_pick_index)
  );

  assign inval_load = inval_pick_valid && (!inval_valid_r || i_q_inval_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inval_valid_r <= 1'b0;
    end else if (inval_load) begin
      inval_valid_r <= 1'b1;
    end else if (i_q_inval_ready) begin
      inval_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (inval_load) begin
      inval_r <= func_t'(inval_pick_index);
    end
  end

  assign o_q_inval_valid = inval_valid_r;
  assign o_q_inval = inval_r;

  // interrupt state clear
  ocn_rr_pick #(
      .N(FUNCS)
  ) u_clear_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (clear_req),
      .i_advance(clear_load),
      .o_valid  (clear_pick_valid),
      .o_grant  (clear_pick_grant),
      .o_index  (clear_pick_index)
  );

  assign clear_load = clear_pick_valid && (!clear_valid_r || i_intr_clear_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_valid_r <= 1'b0;
    end else if (clear_load) begin
      clear_valid_r <= 1'b1;
    end else if (i_intr_clear_ready) begin
      clear_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear_load) begin
      clear_r.func <= func_t'(clear_pick_index);
      clear_r.flr  <= flr_r[clear_pick_index];
    end
  end

  assign o_intr_clear_valid = clear_valid_r;
  assign o_intr_clear = clear_r;

  // end of the drain, one function per cycle
  ocn_rr_pick #(
      .N(FUNCS)
  ) u_done_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (done_req),
      .i_advance(done_pick_valid),
      .o_valid  (done_pick_valid),
      .o_grant  (done_pick_grant),
      .o_index  (done_pick_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rst_done_valid_r <= 1'b0;
    end else begin
      rst_done_valid_r <= done_pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_pick_valid) begin
      rst_done_r.func <= func_t'(done_pick_index);
      rst_done_r.flr  <= flr_r[done_pick_index];
    end
  end

  assign o_rst_done_valid = rst_done_valid_r;
  assign o_rst_done = rst_done_r;

  // responses: FLR completions read their index on the way, immediate answers fill the gaps
  assign rsp_free = !rsp_valid_r || i_ctl_rsp_ready;

  ocn_rr_pick #(
      .N(FUNCS)
  ) u_rsp_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (flr_rsp_pend_r),
      .i_advance(rsp_read),
      .o_valid  (rsp_pick_valid),
      .o_grant  (rsp_pick_grant),
      .o_index  (rsp_pick_index)
  );

  assign rsp_read = rsp_pick_valid && rsp_free && !rsp_read_r;
  assign imm_load = imm_valid_r && rsp_free && !rsp_read_r && !rsp_pick_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_read_r  <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_read_r <= rsp_read;
      if (rsp_read_r || imm_load) begin
        rsp_valid_r <= 1'b1;
      end else if (i_ctl_rsp_ready) begin
        rsp_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_read) begin
      rsp_func_r <= func_t'(rsp_pick_index);
    end
    if (rsp_read_r) begin
      rsp_r.op    <= CTL_FLR;
      rsp_r.func  <= rsp_func_r;
      rsp_r.index <= flr_index;
      rsp_r.rc    <= CR_OK;
      rsp_r.data  <= '0;
    end else if (imm_load) begin
      rsp_r <= imm_rsp_r;
    end
  end

  assign o_ctl_rsp_valid = rsp_valid_r;
  assign o_ctl_rsp = rsp_r;

  // events: reset done and the two fatal causes
  ocn_rr_pick #(
      .N(FUNCS)
  ) u_done_evt_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (done_evt_pend_r),
      .i_advance(evt_load && src_grant[0]),
      .o_valid  (done_evt_valid),
      .o_grant  (done_evt_grant),
      .o_index  (done_evt_index)
  );

  ocn_rr_pick #(
      .N(FUNCS)
  ) u_fetch_evt_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (fetch_evt_pend_r),
      .i_advance(evt_load && src_grant[1]),
      .o_valid  (fetch_evt_valid),
      .o_grant  (fetch_evt_grant),
      .o_index  (fetch_evt_index)
  );

  ocn_rr_pick #(
      .N(FUNCS)
  ) u_cpl_evt_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (cpl_evt_pend_r),
      .i_advance(evt_load && src_grant[2]),
      .o_valid  (cpl_evt_valid),
      .o_grant  (cpl_evt_grant),
      .o_index  (cpl_evt_index)
  );

  assign src_req = {cpl_evt_valid, fetch_evt_valid, done_evt_valid};

  ocn_rr_pick #(
      .N(3)
  ) u_src_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (src_req),
      .i_advance(evt_load),
      .o_valid  (src_valid),
      .o_grant  (src_grant),
      .o_index  (src_index)
  );

  assign evt_load = src_valid && (!evt_valid_r || i_evt_ready);

  always_comb begin
    unique case (src_index)
      2'd0: evt_next = '{etype: EVT_RESET_DONE, func: func_t'(done_evt_index), info: '0};
      2'd1:
      evt_next = '{
          etype: EVT_FATAL,
          func: func_t'(fetch_evt_index),
          info: {4'd0, fetch_evt_qid_r[fetch_evt_index], 12'd0, CAUSE_FETCH}
      };
      default:
      evt_next = '{
          etype: EVT_FATAL,
          func: func_t'(cpl_evt_index),
          info: {4'd0, cpl_evt_qid_r[cpl_evt_index], 12'd0, CAUSE_CQE}
      };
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
      o_fmark_valid && !i_fmark_ready |=> o_fmark_valid && $stable(
      o_fmark
  ))
  else $error("ocn_rst_err: fmark changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_flush_valid && !i_cpl_flush_ready |=> o_cpl_flush_valid && $stable(
      o_cpl_flush
  ))
  else $error("ocn_rst_err: cpl_flush changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_q_inval_valid && !i_q_inval_ready |=> o_q_inval_valid && $stable(
      o_q_inval
  ))
  else $error("ocn_rst_err: q_inval changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_intr_clear_valid && !i_intr_clear_ready |=> o_intr_clear_valid && $stable(
      o_intr_clear
  ))
  else $error("ocn_rst_err: intr_clear changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl_rsp_valid && !i_ctl_rsp_ready |=> o_ctl_rsp_valid && $stable(
      o_ctl_rsp
  ))
  else $error("ocn_rst_err: ctl_rsp changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && !i_evt_ready |=> o_evt_valid && $stable(
      o_evt
  ))
  else $error("ocn_rst_err: event changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpl_flush_done_valid |-> state_r[FIDX_W'(i_cpl_flush_done)] == RS_FLUSH_WAIT)
  else $error("ocn_rst_err: cpl_flush_done without a flush");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_inval_done_valid |-> state_r[FIDX_W'(i_q_inval_done)] == RS_INVAL_WAIT)
  else $error("ocn_rst_err: q_inval_done without a request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_intr_clear_done_valid |-> state_r[FIDX_W'(i_intr_clear_done)] == RS_CLEAR_WAIT)
  else $error("ocn_rst_err: intr_clear_done without a request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      crst_take |-> state_r[crst_fidx] != RS_RELEASE && !i_crst_req.flr)
  else $error("ocn_rst_err: controller reset request at the end of a reset");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_read_r |-> !rsp_valid_r)
  else $error("ocn_rst_err: response overrun");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_pick_valid |-> (done_pick_grant & i_bar_wait) == '0)
  else $error("ocn_rst_err: reset ends with a BAR beat from before its start");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_load |-> (clear_pick_grant & i_bar_wait) == '0)
  else $error("ocn_rst_err: interrupt clear ahead of a BAR beat from before the reset");
`endif

endmodule
