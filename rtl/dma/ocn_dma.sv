module ocn_dma
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
  import ocn_pi_pkg::*;
#(
    parameter int FUNCS  = NUM_FUNC,
    parameter bit SGL_EN = 1'b1,
    parameter bit PI_EN  = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_ctl_valid,
    output logic     o_ctl_ready,
    input  ctl_req_t i_ctl,

    output logic     o_ctl_rsp_valid,
    input  logic     i_ctl_rsp_ready,
    output ctl_rsp_t o_ctl_rsp,

    input  logic  i_xfer_valid,
    output logic  o_xfer_ready,
    input  xfer_t i_xfer,

    output logic      o_xfer_end_valid,
    input  logic      i_xfer_end_ready,
    output xfer_end_t o_xfer_end,

    output logic         o_cmd_ctx_rd_valid,
    output tag_t         o_cmd_ctx_rd_tag,
    input  tag_cmd_ctx_t i_cmd_ctx_rd_data,

    output logic   o_prp_chunk_valid,
    input  logic   i_prp_chunk_ready,
    output chunk_t o_prp_chunk,

    input  logic      i_prp_seg_valid,
    output logic      o_prp_seg_ready,
    input  host_seg_t i_prp_seg,

    output logic   o_sgl_chunk_valid,
    input  logic   i_sgl_chunk_ready,
    output chunk_t o_sgl_chunk,

    input  logic      i_sgl_seg_valid,
    output logic      o_sgl_seg_ready,
    input  host_seg_t i_sgl_seg,

    output logic      o_data_rd_valid,
    input  logic      i_data_rd_ready,
    output host_req_t o_data_rd,

    input  logic     i_data_rdata_valid,
    output logic     o_data_rdata_ready,
    input  rd_beat_t i_data_rdata,

    output logic      o_data_aw_valid,
    input  logic      i_data_aw_ready,
    output host_req_t o_data_aw,

    output logic     o_data_w_valid,
    input  logic     i_data_w_ready,
    output wr_beat_t o_data_w,

    input  logic i_data_b_valid,
    output logic o_data_b_ready,
    input  logic i_data_b,

    output logic     o_buf_rd_valid,
    input  logic     i_buf_rd_ready,
    output buf_req_t o_buf_rd,

    input  logic     i_buf_rdata_valid,
    output logic     o_buf_rdata_ready,
    input  rd_beat_t i_buf_rdata,

    output logic     o_buf_wr_valid,
    input  logic     i_buf_wr_ready,
    output buf_req_t o_buf_wr,

    output logic     o_buf_wdata_valid,
    input  logic     i_buf_wdata_ready,
    output wr_beat_t o_buf_wdata,

    input  logic i_buf_b_valid,
    output logic o_buf_b_ready,
    input  logic i_buf_b,

    input  logic [FUNCS-1:0] i_func_rst,
    output logic [FUNCS-1:0] o_dma_idle
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int OUT_DEPTH = 4;
  localparam int CTX_LAT = LOOKUP_LAT + 1;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ACTIVE_W = TAG_W + 1;
  localparam int DONE_W = $clog2(DIR_IDS + 1);

  typedef logic [FIDX_W-1:0] fidx_t;

  // control requests
  quantum_t quantum_r[FUNCS];
  logic ctl_ok;
  logic ctl_take;
  logic ctl_in_ready;
  logic xin_in_ready;
  ctl_rsp_t ctl_rsp;

  // intake
  logic xin_valid;
  logic xin_ready;
  xfer_t xin;

  // per direction
  logic [1:0] s_in_valid;
  logic [1:0] s_in_ready;
  logic [1:0] cut_valid;
  logic [1:0] cut_ready;
  cut_t cut[2];
  logic [1:0] xl_valid[2];
  lid_t xl_id[2][2];
  logic [1:0] xl_err[2];
  logic [1:0] xl_cut;
  clen_t xl_len[2];
  logic [1:0] xl_done;
  logic [1:0] ct_rd_en;
  lid_t ct_rd_id[2];
  dchunk_t ct_rd_data[2];
  logic [1:0] id_free_valid;
  lid_t id_free_id[2];
  logic [1:0] charge_valid;
  logic [1:0] charge_ready;
  charge_t charge[2];
  logic [1:0] term_valid;
  logic [1:0] term_ready;
  term_t term[2];
  logic [1:0] q_valid;
  tag_t q_tag[2];
  err_kind_e q_kind[2];
  logic [1:0] mark_valid;
  tag_t mark_tag[2];
  err_kind_e mark_kind[2];
  logic [1:0] pop_last[2];
  logic [1:0] trk_valid;
  logic [1:0] trk_ready;
  track_t trk[2];
  logic [1:0] end_valid;
  logic [1:0] end_ready;
  xend_t end_entry[2];

  // segment queues per direction, prp and sgl
  logic [1:0] pseg_in_ready;
  logic [1:0] pseg_valid;
  logic [1:0] pseg_ready;
  host_seg_t pseg[2];
  logic [DONE_W-1:0] pdone_r[2];
  logic [1:0] sseg_in_ready;
  logic [1:0] sseg_valid;
  logic [1:0] sseg_ready;
  host_seg_t sseg[2];
  logic [1:0] sseg_go;

  // dispatch
  logic pick_valid;
  logic [1:0] pick_grant;
  logic pick_index;
  logic issue;
  logic lk_req_valid_r;
  (* keep *) tag_t lk_req_tag_r;
  logic [CTX_LAT-1:0] lk_valid_r;
  cut_t lk_cut_r[CTX_LAT];
  logic [$clog2(CTX_LAT+1)-1:0] lk_pend;
  logic [OUT_CNT_W-1:0] prp_count;
  logic [OUT_CNT_W-1:0] sgl_count;
  logic prp_in_ready;
  logic sgl_in_ready;
  logic to_sgl;
  chunk_t lk_chunk;
  logic lk_done;
  cut_t lk_cut;
  logic [BLK_IDX_W-1:0] idx_520_r;
  logic [BLK_IDX_W-1:0] idx_4104_r;
  pi_chunk_t lk_pi;
  pi_chunk_t pi_rd_data[2];

  // ends
  logic end_pick_valid;
  logic [1:0] end_pick_grant;
  logic end_pick_index;
  logic end_in_ready;
  logic end_out_valid;
  xend_t end_out;
  logic [ACTIVE_W-1:0] active_r[FUNCS];

  // request fields and context fields the data mover does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{i_ctl.arg1, i_ctl.arg0[63:QUANTUM_W], i_cmd_ctx_rd_data.func,
                         i_cmd_ctx_rd_data.nsidx, i_cmd_ctx_rd_data.opcode,
                         i_cmd_ctx_rd_data.xdir};
  /* verilator lint_on UNUSEDSIGNAL */

  // no request is taken while in reset
  assign o_ctl_ready = ctl_in_ready;
  assign o_xfer_ready = xin_in_ready;

  // control: DMA weights
  assign ctl_ok = i_ctl.op == CTL_DMA_WEIGHT && 32'(i_ctl.func) < FUNCS &&
      i_ctl.arg0[QUANTUM_W-1:0] >= quantum_t'(MAX_CHUNK_BYTES);
  assign ctl_take = i_ctl_valid && o_ctl_ready;
  always_comb begin
    ctl_rsp = '0;
    ctl_rsp.op = i_ctl.op;
    ctl_rsp.func = i_ctl.func;
    ctl_rsp.index = i_ctl.index;
    ctl_rsp.rc = ctl_ok ? CR_OK : CR_INVALID;
  end

  ocn_skid #(
      .WIDTH($bits(ctl_rsp_t))
  ) u_ctl_rsp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_ctl_valid),
      .o_in_ready (ctl_in_ready),
      .i_in_data  (ctl_rsp),
      .o_out_valid(o_ctl_rsp_valid),
      .i_out_ready(i_ctl_rsp_ready),
      .o_out_data (o_ctl_rsp)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        quantum_r[f] <= quantum_t'(MAX_CHUNK_BYTES);
      end
    end else if (ctl_take && ctl_ok) begin
      quantum_r[fidx_t'(i_ctl.func)] <= i_ctl.arg0[QUANTUM_W-1:0];
    end
  end

  // transfers by direction
  ocn_skid #(
      .WIDTH($bits(xfer_t))
  ) u_xin (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_xfer_valid),
      .o_in_ready (xin_in_ready),
      .i_in_data  (i_xfer),
      .o_out_valid(xin_valid),
      .i_out_ready(xin_ready),
      .o_out_data (xin)
  );

  assign s_in_valid[0] = xin_valid && xin.dir == DIR_H2B;
  assign s_in_valid[1] = xin_valid && xin.dir == DIR_B2H;
  assign xin_ready = s_in_ready[xin.dir];

  for (genvar d = 0; d < 2; d++) begin : g_sched
    ocn_dma_sched #(
        .FUNCS(FUNCS),
        .DIR  (dir_e'(d)),
        .IDS  ((d == 1) ? B2H_IDS : H2B_IDS)
    ) u_sched (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_func_rst      (i_func_rst),
        .i_quantum       (quantum_r),
        .i_in_valid      (s_in_valid[d]),
        .o_in_ready      (s_in_ready[d]),
        .i_in            (xin),
        .o_cut_valid     (cut_valid[d]),
        .i_cut_ready     (cut_ready[d]),
        .o_cut           (cut[d]),
        .i_xl_valid      (xl_valid[d]),
        .i_xl_id         (xl_id[d]),
        .i_xl_err        (xl_err[d]),
        .i_xl_cut        (xl_cut[d]),
        .i_xl_len        (xl_len[d]),
        .o_xl_done       (xl_done[d]),
        .i_ct_rd_en      (ct_rd_en[d]),
        .i_ct_rd_id      (ct_rd_id[d]),
        .o_ct_rd_data    (ct_rd_data[d]),
        .i_id_free_valid (id_free_valid[d]),
        .i_id_free_id    (id_free_id[d]),
        .i_charge_valid  (charge_valid[d]),
        .o_charge_ready  (charge_ready[d]),
        .i_charge        (charge[d]),
        .o_term_valid    (term_valid[d]),
        .i_term_ready    (term_ready[d]),
        .o_term          (term[d]),
        .i_err_q_valid   (q_valid[d]),
        .i_err_q_tag     (q_tag[d]),
        .o_err_q_kind    (q_kind[d]),
        .i_err_mark_valid(mark_valid[d]),
        .i_err_mark_tag  (mark_tag[d]),
        .i_err_mark_kind (mark_kind[d])
    );
  end

  // chunk dispatch: context lookup, then the prp or sgl engine
  ocn_rr_pick #(
      .N(2)
  ) u_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (cut_valid),
      .i_advance(issue),
      .o_valid  (pick_valid),
      .o_grant  (pick_grant),
      .o_index  (pick_index)
  );

  always_comb begin
    lk_pend = '0;
    for (int i = 0; i < CTX_LAT; i++) begin
      lk_pend = lk_pend + $bits(lk_pend)'(lk_valid_r[i]);
    end
  end

  // lookups are issued only with room for their chunk in either engine queue
  assign issue = pick_valid && OUT_CNT_W'(prp_count + OUT_CNT_W'(lk_pend)) < OUT_CNT_W'(OUT_DEPTH) &&
      (!SGL_EN || OUT_CNT_W'(sgl_count + OUT_CNT_W'(lk_pend)) < OUT_CNT_W'(OUT_DEPTH));
  assign cut_ready = issue ? pick_grant : 2'b00;

  // The lookup request leaves from flops, one cycle after the pick, because
  // its tag addresses every bank of the tag pool's context RAMs.
  assign o_cmd_ctx_rd_valid = lk_req_valid_r;
  assign o_cmd_ctx_rd_tag = lk_req_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_req_valid_r <= 1'b0;
      lk_valid_r <= '0;
    end else begin
      lk_req_valid_r <= issue;
      lk_valid_r <= {lk_valid_r[CTX_LAT-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    lk_req_tag_r <= cut[pick_index].tag;
    lk_cut_r[0]  <= cut[pick_index];
    for (int i = 1; i < CTX_LAT; i++) begin
      lk_cut_r[i] <= lk_cut_r[i-1];
    end
  end

  assign lk_done = lk_valid_r[CTX_LAT-1];
  assign lk_cut  = lk_cut_r[CTX_LAT-1];
  assign to_sgl  = SGL_EN && i_cmd_ctx_rd_data.psdt == 2'b01;

  // a command of unknown length takes the end of the transfer as its host length
  always_comb begin
    lk_chunk = '0;
    lk_chunk.id = lk_cut.id;
    lk_chunk.tag = lk_cut.tag;
    lk_chunk.func = lk_cut.func;
    lk_chunk.dir = dir_e'(lk_cut.id[CHUNK_ID_W-1]);
    lk_chunk.offset = lk_cut.offset;
    lk_chunk.length = lk_cut.length;
    lk_chunk.host_len = i_cmd_ctx_rd_data.len_known ? i_cmd_ctx_rd_data.host_len :
        lk_cut.end_offset;
    lk_chunk.psdt = i_cmd_ctx_rd_data.psdt;
    lk_chunk.dptr = i_cmd_ctx_rd_data.dptr;
    lk_chunk.mps = i_cmd_ctx_rd_data.mps;
    lk_chunk.first = lk_cut.first;
    lk_chunk.last = lk_cut.last;
  end

  // block index of the chunk start. The offset is a whole number of host
  // blocks, so for 520 and 4104 byte blocks the divide by 65 or 513 is a
  // multiply by its inverse modulo 2^16.
  always_ff @(posedge i_clk) begin
    idx_520_r <= BLK_IDX_W'(lk_cut_r[CTX_LAT-2].offset[XLEN_W-1:3]) -
        BLK_IDX_W'({lk_cut_r[CTX_LAT-2].offset[XLEN_W-1:3], 6'd0}) +
        BLK_IDX_W'({lk_cut_r[CTX_LAT-2].offset[XLEN_W-1:3], 12'd0});
    idx_4104_r <= BLK_IDX_W'(lk_cut_r[CTX_LAT-2].offset[XLEN_W-1:3]) -
        BLK_IDX_W'({lk_cut_r[CTX_LAT-2].offset[XLEN_W-1:3], 9'd0});
  end

  always_comb begin
    lk_pi = '0;
    lk_pi.tag = lk_cut.tag;
    lk_pi.resume = lk_cut.resume;
    lk_pi.mode = pi_mode(dir_e'(lk_cut.id[CHUNK_ID_W-1]), i_cmd_ctx_rd_data.pi.en,
                         i_cmd_ctx_rd_data.pi.pract);
    lk_pi.blk_4k = i_cmd_ctx_rd_data.pi.blk_4k;
    lk_pi.pi_type = i_cmd_ctx_rd_data.pi.pi_type;
    lk_pi.prchk = i_cmd_ctx_rd_data.pi.prchk;
    lk_pi.ilbrt = i_cmd_ctx_rd_data.pi.ilbrt;
    lk_pi.lbat = i_cmd_ctx_rd_data.pi.lbat;
    lk_pi.lbatm = i_cmd_ctx_rd_data.pi.lbatm;
    unique case ({
      i_cmd_ctx_rd_data.pi.pract, i_cmd_ctx_rd_data.pi.blk_4k
    })
      2'b00:   lk_pi.blk_index = idx_520_r;
      2'b01:   lk_pi.blk_index = idx_4104_r;
      2'b10:   lk_pi.blk_index = BLK_IDX_W'(lk_cut.offset[XLEN_W-1:9]);
      default: lk_pi.blk_index = BLK_IDX_W'(lk_cut.offset[XLEN_W-1:12]);
    endcase
  end

  // PI setup of each chunk, read by the pipe front with the chunk table
  if (PI_EN) begin : g_pi_tab
    for (genvar d = 0; d < 2; d++) begin : g_dir
      localparam int IDS = dir_ids(dir_e'(d));
      localparam int IDX_W = id_index_width(IDS);

      logic [$bits(pi_chunk_t)-1:0] rd_data;

      ocn_ram_1r1w #(
          .WIDTH($bits(pi_chunk_t)),
          .DEPTH(IDS)
      ) u_tab (
          .i_clk    (i_clk),
          .i_wr_en  (lk_done && lk_cut.id[CHUNK_ID_W-1] == 1'(d)),
          .i_wr_addr(IDX_W'(lk_cut.id)),
          .i_wr_data(lk_pi),
          .i_rd_en  (ct_rd_en[d]),
          .i_rd_addr(IDX_W'(ct_rd_id[d])),
          .o_rd_data(rd_data)
      );

      assign pi_rd_data[d] = pi_chunk_t'(rd_data);
    end
  end else begin : g_no_pi_tab
    assign pi_rd_data[0] = '0;
    assign pi_rd_data[1] = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic pi_unused;
    assign pi_unused = ^{lk_pi, i_cmd_ctx_rd_data.pi};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  ocn_fifo #(
      .WIDTH($bits(chunk_t)),
      .DEPTH(OUT_DEPTH)
  ) u_prp_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (lk_done && !to_sgl),
      .o_in_ready (prp_in_ready),
      .i_in_data  (lk_chunk),
      .o_out_valid(o_prp_chunk_valid),
      .i_out_ready(i_prp_chunk_ready),
      .o_out_data (o_prp_chunk),
      .o_count    (prp_count)
  );

  // prp segments by direction
  assign o_prp_seg_ready = pseg_in_ready == 2'b11;

  for (genvar d = 0; d < 2; d++) begin : g_pseg
    logic push;
    assign push = i_prp_seg_valid && o_prp_seg_ready && i_prp_seg.id[CHUNK_ID_W-1] == 1'(d);

    ocn_fifo_ram #(
        .WIDTH($bits(host_seg_t)),
        .DEPTH(prp_seg_depth(dir_e'(d)))
    ) u_q (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (push),
        .o_in_ready (pseg_in_ready[d]),
        .i_in_data  (i_prp_seg),
        .o_out_valid(pseg_valid[d]),
        .i_out_ready(pseg_ready[d]),
        .o_out_data (pseg[d]),
        .o_count    ()
    );

    // chunks whose last segment is queued
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pdone_r[d] <= '0;
      end else if (push && i_prp_seg.last && !pop_last[d][0]) begin
        pdone_r[d] <= pdone_r[d] + 1'b1;
      end else if (pop_last[d][0] && !(push && i_prp_seg.last)) begin
        pdone_r[d] <= pdone_r[d] - 1'b1;
      end
    end

    assign xl_valid[d][0] = push && i_prp_seg.last;
    assign xl_id[d][0] = lid_t'(i_prp_seg.id);
    assign xl_err[d][0] = i_prp_seg.err;
  end

  // sgl engine, present only with SGL_EN
  if (SGL_EN) begin : g_sgl
    ocn_fifo #(
        .WIDTH($bits(chunk_t)),
        .DEPTH(OUT_DEPTH)
    ) u_sgl_out (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (lk_done && to_sgl),
        .o_in_ready (sgl_in_ready),
        .i_in_data  (lk_chunk),
        .o_out_valid(o_sgl_chunk_valid),
        .i_out_ready(i_sgl_chunk_ready),
        .o_out_data (o_sgl_chunk),
        .o_count    (sgl_count)
    );

    assign o_sgl_seg_ready = sseg_in_ready == 2'b11;

    for (genvar d = 0; d < 2; d++) begin : g_sseg
      localparam int IDS = dir_ids(dir_e'(d));
      localparam int IDX_W = id_index_width(IDS);

      logic push;
      logic here;
      logic [DONE_W-1:0] done_r;
      clen_t sum_r;
      clen_t length_r[IDS];
      logic end_valid_r;
      lid_t end_id_r;
      logic end_err_r;
      clen_t end_len_r;

      assign push = i_sgl_seg_valid && o_sgl_seg_ready && i_sgl_seg.id[CHUNK_ID_W-1] == 1'(d);
      assign here = lk_cut.id[CHUNK_ID_W-1] == 1'(d);

      ocn_fifo_ram #(
          .WIDTH($bits(host_seg_t)),
          .DEPTH(SGL_SEG_DEPTH)
      ) u_q (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_in_valid (push),
          .o_in_ready (sseg_in_ready[d]),
          .i_in_data  (i_sgl_seg),
          .o_out_valid(sseg_valid[d]),
          .i_out_ready(sseg_ready[d]),
          .o_out_data (sseg[d]),
          .o_count    ()
      );

      // host bytes of each chunk sent and translated, to find chunks the
      // engine ended at 16 host bursts
      always_ff @(posedge i_clk) begin
        if (lk_done && to_sgl && here) begin
          length_r[IDX_W'(lk_cut.id)] <= lk_cut.length;
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          sum_r <= '0;
          end_valid_r <= 1'b0;
        end else begin
          end_valid_r <= push && i_sgl_seg.last;
          if (push) begin
            sum_r <= i_sgl_seg.last ? '0 : sum_r + i_sgl_seg.length;
          end
        end
      end

      always_ff @(posedge i_clk) begin
        end_id_r  <= lid_t'(i_sgl_seg.id);
        end_err_r <= i_sgl_seg.err;
        end_len_r <= sum_r + i_sgl_seg.length;
      end

      assign xl_valid[d][1] = end_valid_r;
      assign xl_id[d][1] = end_id_r;
      assign xl_err[d][1] = end_err_r;
      assign xl_cut[d] = !end_err_r && end_len_r != length_r[IDX_W'(end_id_r)];
      assign xl_len[d] = end_len_r;

      // a chunk goes to the pipe once the scheduler has settled its length
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          done_r <= '0;
        end else if (xl_done[d] && !pop_last[d][1]) begin
          done_r <= done_r + 1'b1;
        end else if (pop_last[d][1] && !xl_done[d]) begin
          done_r <= done_r - 1'b1;
        end
      end

      assign sseg_go[d] = done_r != '0;
    end
  end else begin : g_no_sgl
    assign sgl_in_ready = 1'b1;
    assign sgl_count = '0;
    assign o_sgl_chunk_valid = 1'b0;
    assign o_sgl_chunk = '0;
    assign o_sgl_seg_ready = 1'b0;
    assign sseg_in_ready = 2'b11;
    for (genvar d = 0; d < 2; d++) begin : g_sseg
      assign sseg_valid[d] = 1'b0;
      assign sseg[d] = '0;
      assign sseg_go[d] = 1'b0;
      assign xl_valid[d][1] = 1'b0;
      assign xl_id[d][1] = '0;
      assign xl_err[d][1] = 1'b0;
      assign xl_cut[d] = 1'b0;
      assign xl_len[d] = '0;
    end

    // the sgl engine is not built, so its inputs are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    logic sgl_unused;
    assign sgl_unused = ^{i_sgl_chunk_ready, i_sgl_seg_valid, i_sgl_seg, sseg_ready, sseg_in_ready,
                          xl_done};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // pipes
  ocn_dma_h2b #(
      .FUNCS(FUNCS),
      .PI_EN(PI_EN)
  ) u_h2b (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_func_rst        (i_func_rst),
      .i_pseg_valid      (pseg_valid[0]),
      .o_pseg_ready      (pseg_ready[0]),
      .i_pseg            (pseg[0]),
      .i_pseg_done       (pdone_r[0] != '0),
      .i_sseg_valid      (sseg_valid[0]),
      .o_sseg_ready      (sseg_ready[0]),
      .i_sseg            (sseg[0]),
      .i_sseg_go         (sseg_go[0]),
      .i_term_valid      (term_valid[0]),
      .o_term_ready      (term_ready[0]),
      .i_term            (term[0]),
      .o_ct_rd_en        (ct_rd_en[0]),
      .o_ct_rd_id        (ct_rd_id[0]),
      .i_ct_rd_data      (ct_rd_data[0]),
      .i_pi_rd_data      (pi_rd_data[0]),
      .o_id_free_valid   (id_free_valid[0]),
      .o_id_free_id      (id_free_id[0]),
      .o_pop_last        (pop_last[0]),
      .o_charge_valid    (charge_valid[0]),
      .i_charge_ready    (charge_ready[0]),
      .o_charge          (charge[0]),
      .o_data_rd_valid   (o_data_rd_valid),
      .i_data_rd_ready   (i_data_rd_ready),
      .o_data_rd         (o_data_rd),
      .i_data_rdata_valid(i_data_rdata_valid),
      .o_data_rdata_ready(o_data_rdata_ready),
      .i_data_rdata      (i_data_rdata),
      .o_buf_wr_valid    (o_buf_wr_valid),
      .i_buf_wr_ready    (i_buf_wr_ready),
      .o_buf_wr          (o_buf_wr),
      .o_buf_wdata_valid (o_buf_wdata_valid),
      .i_buf_wdata_ready (i_buf_wdata_ready),
      .o_buf_wdata       (o_buf_wdata),
      .o_trk_valid       (trk_valid[0]),
      .i_trk_ready       (trk_ready[0]),
      .o_trk             (trk[0])
  );

  ocn_dma_b2h #(
      .FUNCS(FUNCS),
      .PI_EN(PI_EN)
  ) u_b2h (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_func_rst       (i_func_rst),
      .i_pseg_valid     (pseg_valid[1]),
      .o_pseg_ready     (pseg_ready[1]),
      .i_pseg           (pseg[1]),
      .i_pseg_done      (pdone_r[1] != '0),
      .i_sseg_valid     (sseg_valid[1]),
      .o_sseg_ready     (sseg_ready[1]),
      .i_sseg           (sseg[1]),
      .i_sseg_go        (sseg_go[1]),
      .i_term_valid     (term_valid[1]),
      .o_term_ready     (term_ready[1]),
      .i_term           (term[1]),
      .o_ct_rd_en       (ct_rd_en[1]),
      .o_ct_rd_id       (ct_rd_id[1]),
      .i_ct_rd_data     (ct_rd_data[1]),
      .i_pi_rd_data     (pi_rd_data[1]),
      .o_id_free_valid  (id_free_valid[1]),
      .o_id_free_id     (id_free_id[1]),
      .o_pop_last       (pop_last[1]),
      .o_charge_valid   (charge_valid[1]),
      .i_charge_ready   (charge_ready[1]),
      .o_charge         (charge[1]),
      .o_buf_rd_valid   (o_buf_rd_valid),
      .i_buf_rd_ready   (i_buf_rd_ready),
      .o_buf_rd         (o_buf_rd),
      .i_buf_rdata_valid(i_buf_rdata_valid),
      .o_buf_rdata_ready(o_buf_rdata_ready),
      .i_buf_rdata      (i_buf_rdata),
      .o_data_aw_valid  (o_data_aw_valid),
      .i_data_aw_ready  (i_data_aw_ready),
      .o_data_aw        (o_data_aw),
      .o_data_w_valid   (o_data_w_valid),
      .i_data_w_ready   (i_data_w_ready),
      .o_data_w         (o_data_w),
      .o_trk_valid      (trk_valid[1]),
      .i_trk_ready      (trk_ready[1]),
      .o_trk            (trk[1])
  );

  // transfer ends, after the last write response
  ocn_dma_done #(
      .FUNCS   (FUNCS),
      .BUF_SIDE(1'b1)
  ) u_h2b_done (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_func_rst      (i_func_rst),
      .i_trk_valid     (trk_valid[0]),
      .o_trk_ready     (trk_ready[0]),
      .i_trk           (trk[0]),
      .i_b_valid       (i_buf_b_valid),
      .o_b_ready       (o_buf_b_ready),
      .i_b             (i_buf_b),
      .o_err_q_valid   (q_valid[0]),
      .o_err_q_tag     (q_tag[0]),
      .i_err_q_kind    (q_kind[0]),
      .o_err_mark_valid(mark_valid[0]),
      .o_err_mark_tag  (mark_tag[0]),
      .o_err_mark_kind (mark_kind[0]),
      .o_end_valid     (end_valid[0]),
      .i_end_ready     (end_ready[0]),
      .o_end           (end_entry[0])
  );

  ocn_dma_done #(
      .FUNCS   (FUNCS),
      .BUF_SIDE(1'b0)
  ) u_b2h_done (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_func_rst      (i_func_rst),
      .i_trk_valid     (trk_valid[1]),
      .o_trk_ready     (trk_ready[1]),
      .i_trk           (trk[1]),
      .i_b_valid       (i_data_b_valid),
      .o_b_ready       (o_data_b_ready),
      .i_b             (i_data_b),
      .o_err_q_valid   (q_valid[1]),
      .o_err_q_tag     (q_tag[1]),
      .i_err_q_kind    (q_kind[1]),
      .o_err_mark_valid(mark_valid[1]),
      .o_err_mark_tag  (mark_tag[1]),
      .o_err_mark_kind (mark_kind[1]),
      .o_end_valid     (end_valid[1]),
      .i_end_ready     (end_ready[1]),
      .o_end           (end_entry[1])
  );

  ocn_rr_pick #(
      .N(2)
  ) u_end_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (end_valid),
      .i_advance(end_pick_valid && end_in_ready),
      .o_valid  (end_pick_valid),
      .o_grant  (end_pick_grant),
      .o_index  (end_pick_index)
  );

  assign end_ready = end_in_ready ? end_pick_grant : 2'b00;

  ocn_skid #(
      .WIDTH($bits(xend_t))
  ) u_end (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (end_pick_valid),
      .o_in_ready (end_in_ready),
      .i_in_data  (end_entry[end_pick_index]),
      .o_out_valid(end_out_valid),
      .i_out_ready(i_xfer_end_ready),
      .o_out_data (end_out)
  );

  assign o_xfer_end_valid = end_out_valid;
  assign o_xfer_end = end_out.xend;

  // transfers admitted and not ended, per function
  for (genvar f = 0; f < FUNCS; f++) begin : g_active
    logic up;
    logic down;
    assign up   = i_xfer_valid && o_xfer_ready && fidx_t'(i_xfer.func) == fidx_t'(f);
    assign down = end_out_valid && i_xfer_end_ready && fidx_t'(end_out.func) == fidx_t'(f);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[f]   <= '0;
        o_dma_idle[f] <= 1'b1;
      end else begin
        if (up && !down) begin
          active_r[f]   <= active_r[f] + 1'b1;
          o_dma_idle[f] <= 1'b0;
        end else if (down && !up) begin
          active_r[f]   <= active_r[f] - 1'b1;
          o_dma_idle[f] <= active_r[f] == ACTIVE_W'(1);
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xfer_valid |-> PI_EN || !i_xfer.pi_en)
  else $error("ocn_dma: PI transfer in a build without the PI unit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk_done |-> (to_sgl ? sgl_in_ready : prp_in_ready))
  else $error("ocn_dma: engine queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xfer_end_valid && !i_xfer_end_ready |=> o_xfer_end_valid && $stable(
      o_xfer_end
  ))
  else $error("ocn_dma: transfer end changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prp_chunk_valid && !i_prp_chunk_ready |=> o_prp_chunk_valid && $stable(
      o_prp_chunk
  ))
  else $error("ocn_dma: chunk to the prp engine changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sgl_chunk_valid && !i_sgl_chunk_ready |=> o_sgl_chunk_valid && $stable(
      o_sgl_chunk
  ))
  else $error("ocn_dma: chunk to the sgl engine changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_rd_valid && !i_data_rd_ready |=> o_data_rd_valid && $stable(
      o_data_rd
  ))
  else $error("ocn_dma: host read changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_aw_valid && !i_data_aw_ready |=> o_data_aw_valid && $stable(
      o_data_aw
  ))
  else $error("ocn_dma: host write address changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_w_valid && !i_data_w_ready |=> o_data_w_valid && $stable(
      o_data_w
  ))
  else $error("ocn_dma: host write beat changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_buf_rd_valid && !i_buf_rd_ready |=> o_buf_rd_valid && $stable(
      o_buf_rd
  ))
  else $error("ocn_dma: buffer read changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_buf_wr_valid && !i_buf_wr_ready |=> o_buf_wr_valid && $stable(
      o_buf_wr
  ))
  else $error("ocn_dma: buffer write address changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_buf_wdata_valid && !i_buf_wdata_ready |=> o_buf_wdata_valid && $stable(
      o_buf_wdata
  ))
  else $error("ocn_dma: buffer write beat changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl_rsp_valid && !i_ctl_rsp_ready |=> o_ctl_rsp_valid && $stable(
      o_ctl_rsp
  ))
  else $error("ocn_dma: control response changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xfer_end_valid && i_xfer_end_ready |-> active_r[fidx_t'(end_out.func)] != '0)
  else $error("ocn_dma: end of a transfer never admitted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prp_seg_valid && i_prp_seg.last |-> pdone_r[i_prp_seg.id[CHUNK_ID_W-1]] < DONE_W'(DIR_IDS))
  else $error("ocn_dma: more translated chunks than ids");
`endif

endmodule
