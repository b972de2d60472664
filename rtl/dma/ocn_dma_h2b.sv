module ocn_dma_h2b
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
  import ocn_pi_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC,
    parameter bit PI_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [FUNCS-1:0] i_func_rst,

    input  logic      i_pseg_valid,
    output logic      o_pseg_ready,
    input  host_seg_t i_pseg,
    input  logic      i_pseg_done,

    input  logic      i_sseg_valid,
    output logic      o_sseg_ready,
    input  host_seg_t i_sseg,
    input  logic      i_sseg_go,

    input  logic  i_term_valid,
    output logic  o_term_ready,
    input  term_t i_term,

    output logic    o_ct_rd_en,
    output lid_t    o_ct_rd_id,
    input  dchunk_t i_ct_rd_data,

    input pi_chunk_t i_pi_rd_data,

    output logic       o_id_free_valid,
    output lid_t       o_id_free_id,
    output logic [1:0] o_pop_last,

    output logic    o_charge_valid,
    input  logic    i_charge_ready,
    output charge_t o_charge,

    output logic      o_data_rd_valid,
    input  logic      i_data_rd_ready,
    output host_req_t o_data_rd,

    input  logic     i_data_rdata_valid,
    output logic     o_data_rdata_ready,
    input  rd_beat_t i_data_rdata,

    output logic     o_buf_wr_valid,
    input  logic     i_buf_wr_ready,
    output buf_req_t o_buf_wr,

    output logic     o_buf_wdata_valid,
    input  logic     i_buf_wdata_ready,
    output wr_beat_t o_buf_wdata,

    output logic   o_trk_valid,
    input  logic   i_trk_ready,
    output track_t o_trk
);

  localparam int RDINFO_DEPTH = H2B_RDINFO_DEPTH;
  localparam int JOB_DEPTH = H2B_JOB_DEPTH;
  localparam int DESC_DEPTH = 16;
  localparam int AW_DEPTH = 8;
  localparam int TRACK_DEPTH = H2B_TRACK_DEPTH;

  logic job_valid;
  logic job_ready;
  bjob_t job;
  logic job_in_ready;
  logic pi_in_ready;
  logic pi_push;
  logic pi_chunk_valid;
  logic pi_chunk_ready;
  pi_chunk_t pi_chunk;
  logic burst_valid;
  logic burst_ready;
  burst_t burst;

  // host read side
  logic rd_in_ready;
  logic info_in_ready;
  logic info_push;
  rdinfo_t info_in;
  logic info_valid;
  logic info_ready;
  rdinfo_t info;
  host_req_t rd_req;

  // buffer write side
  logic bjob_valid;
  logic bjob_ready;
  bjob_t bjob;
  logic split_valid;
  logic split_ready;
  baddr_t split_addr;
  bytes_t split_bytes;
  logic split_last;
  logic aw_in_ready;
  logic desc_in_ready;
  wdesc_t desc_in;
  logic desc_valid;
  logic desc_ready;
  wdesc_t desc;
  buf_req_t aw_req;
  logic [$clog2(AW_DEPTH+DESC_DEPTH+1)-1:0] aw_credit_r;
  logic aw_fire;
  logic aw_use;

  // data path
  logic pack_valid;
  logic pack_ready;
  nbeat_t pack_beat;
  logic pi_valid;
  logic pi_ready;
  nbeat_t pi_beat;
  logic trk_valid;
  logic trk_ready;
  track_t trk;

  ocn_dma_front #(
      .FUNCS(FUNCS),
      .DIR  (DIR_H2B)
  ) u_front (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_func_rst     (i_func_rst),
      .i_pseg_valid   (i_pseg_valid),
      .o_pseg_ready   (o_pseg_ready),
      .i_pseg         (i_pseg),
      .i_pseg_done    (i_pseg_done),
      .i_sseg_valid   (i_sseg_valid),
      .o_sseg_ready   (o_sseg_ready),
      .i_sseg         (i_sseg),
      .i_sseg_go      (i_sseg_go),
      .i_term_valid   (i_term_valid),
      .o_term_ready   (o_term_ready),
      .i_term         (i_term),
      .o_ct_rd_en     (o_ct_rd_en),
      .o_ct_rd_id     (o_ct_rd_id),
      .i_ct_rd_data   (i_ct_rd_data),
      .o_job_valid    (job_valid),
      .i_job_ready    (job_ready),
      .o_job          (job),
      .o_burst_valid  (burst_valid),
      .i_burst_ready  (burst_ready),
      .o_burst        (burst),
      .o_id_free_valid(o_id_free_valid),
      .o_id_free_id   (o_id_free_id),
      .o_pop_last     (o_pop_last),
      .o_charge_valid (o_charge_valid),
      .i_charge_ready (i_charge_ready),
      .o_charge       (o_charge)
  );

  // host reads, or made-up bytes for a skipped segment
  assign burst_ready = info_in_ready && (burst.skip || rd_in_ready);
  assign info_push   = burst_valid && burst_ready;

  always_comb begin
    info_in = '0;
    info_in.lane = burst.skip ? 5'd0 : burst.addr[4:0];
    info_in.bytes = burst.bytes;
    info_in.fill = burst.skip;
    info_in.chunk_end = burst.chunk_end;
    info_in.err = burst.skip && burst.info.err;
    info_in.status = burst.info.status;
    info_in.term = burst.skip && burst.info.err;
    rd_req.addr = burst.addr;
    rd_req.length = blen_t'(burst.bytes);
    rd_req.func = burst.info.func;
  end

  ocn_fifo #(
      .WIDTH($bits(host_req_t)),
      .DEPTH(2)
  ) u_rd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (info_push && !burst.skip),
      .o_in_ready (rd_in_ready),
      .i_in_data  (rd_req),
      .o_out_valid(o_data_rd_valid),
      .i_out_ready(i_data_rd_ready),
      .o_out_data (o_data_rd),
      .o_count    ()
  );

  ocn_fifo_ram #(
      .WIDTH($bits(rdinfo_t)),
      .DEPTH(RDINFO_DEPTH)
  ) u_rdinfo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (info_push),
      .o_in_ready (info_in_ready),
      .i_in_data  (info_in),
      .o_out_valid(info_valid),
      .i_out_ready(info_ready),
      .o_out_data (info),
      .o_count    ()
  );

  // buffer jobs split into write bursts
  // PI setups of data chunks, in the order their beats reach the PI stage
  assign job_ready = job_in_ready && (job.marker || pi_in_ready);
  assign pi_push   = job_valid && job_ready && !job.marker;

  ocn_fifo #(
      .WIDTH($bits(bjob_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (job_valid && (job.marker || pi_in_ready)),
      .o_in_ready (job_in_ready),
      .i_in_data  (job),
      .o_out_valid(bjob_valid),
      .i_out_ready(bjob_ready),
      .o_out_data (bjob),
      .o_count    ()
  );

  ocn_dma_bsplit u_split (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (bjob_valid),
      .o_job_ready (bjob_ready),
      .i_job_addr  (bjob.addr),
      .i_job_length(bjob.length),
      .i_job_marker(bjob.marker),
      .o_valid     (split_valid),
      .i_ready     (split_ready),
      .o_addr      (split_addr),
      .o_bytes     (split_bytes),
      .o_last      (split_last)
  );

  // the last burst of a job marks the chunk end
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits   = bjob.chunk_end;
  /* verilator lint_on UNUSEDSIGNAL */

  assign split_ready   = desc_in_ready && (bjob.marker || aw_in_ready);
  assign aw_req.addr   = split_addr;
  assign aw_req.length = CHUNK_LEN_W'(split_bytes);

  always_comb begin
    desc_in = '0;
    desc_in.kind = bjob.marker ? WD_MARKER : WD_WRITE;
    desc_in.lane = split_addr[4:0];
    desc_in.bytes = split_bytes;
    desc_in.chunk_end = split_last;
    desc_in.info = bjob.info;
  end

  ocn_fifo #(
      .WIDTH($bits(buf_req_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (split_valid && split_ready && !bjob.marker),
      .o_in_ready (aw_in_ready),
      .i_in_data  (aw_req),
      .o_out_valid(o_buf_wr_valid),
      .i_out_ready(i_buf_wr_ready),
      .o_out_data (o_buf_wr),
      .o_count    ()
  );

  ocn_fifo #(
      .WIDTH($bits(wdesc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (split_valid && split_ready),
      .o_in_ready (desc_in_ready),
      .i_in_data  (desc_in),
      .o_out_valid(desc_valid),
      .i_out_ready(desc_ready),
      .o_out_data (desc),
      .o_count    ()
  );

  // write bursts whose address was taken and whose beats have not started
  assign aw_fire = o_buf_wr_valid && i_buf_wr_ready;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_credit_r <= '0;
    end else if (aw_fire && !aw_use) begin
      aw_credit_r <= aw_credit_r + 1'b1;
    end else if (aw_use && !aw_fire) begin
      aw_credit_r <= aw_credit_r - 1'b1;
    end
  end

  ocn_dma_pack #(
      .BUF_SIDE(1'b0)
  ) u_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_info_valid(info_valid),
      .o_info_ready(info_ready),
      .i_info      (info),
      .i_beat_valid(i_data_rdata_valid),
      .o_beat_ready(o_data_rdata_ready),
      .i_beat      (i_data_rdata),
      .o_out_valid (pack_valid),
      .i_out_ready (pack_ready),
      .o_out       (pack_beat)
  );

  // protection information
  if (PI_EN) begin : g_pi
    ocn_fifo_ram #(
        .WIDTH($bits(pi_chunk_t)),
        .DEPTH(JOB_DEPTH)
    ) u_pi_setup (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (pi_push),
        .o_in_ready (pi_in_ready),
        .i_in_data  (i_pi_rd_data),
        .o_out_valid(pi_chunk_valid),
        .i_out_ready(pi_chunk_ready),
        .o_out_data (pi_chunk),
        .o_count    ()
    );

    ocn_pi u_pi (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_pi_chunk_valid(pi_chunk_valid),
        .o_pi_chunk_ready(pi_chunk_ready),
        .i_pi_chunk      (pi_chunk),
        .i_in_valid      (pack_valid),
        .o_in_ready      (pack_ready),
        .i_in            (pack_beat),
        .o_out_valid     (pi_valid),
        .i_out_ready     (pi_ready),
        .o_out           (pi_beat)
    );
  end else begin : g_no_pi
    assign pi_in_ready = 1'b1;
    assign pi_chunk_valid = 1'b0;
    assign pi_chunk_ready = 1'b0;
    assign pi_chunk = '0;

    ocn_skid #(
        .WIDTH($bits(nbeat_t))
    ) u_pi_stage (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (pack_valid),
        .o_in_ready (pack_ready),
        .i_in_data  (pack_beat),
        .o_out_valid(pi_valid),
        .i_out_ready(pi_ready),
        .o_out_data (pi_beat)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    logic pi_unused;
    assign pi_unused = ^{pi_push, pi_chunk_valid, pi_chunk_ready, pi_chunk, i_pi_rd_data};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  ocn_dma_align u_align (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc_valid(desc_valid),
      .o_desc_ready(desc_ready),
      .i_desc      (desc),
      .i_aw_credit (aw_credit_r != '0),
      .o_aw_use    (aw_use),
      .i_in_valid  (pi_valid),
      .o_in_ready  (pi_ready),
      .i_in        (pi_beat),
      .o_w_valid   (o_buf_wdata_valid),
      .i_w_ready   (i_buf_wdata_ready),
      .o_w         (o_buf_wdata),
      .o_trk_valid (trk_valid),
      .i_trk_ready (trk_ready),
      .o_trk       (trk)
  );

  ocn_fifo_ram #(
      .WIDTH($bits(track_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (trk_valid),
      .o_in_ready (trk_ready),
      .i_in_data  (trk),
      .o_out_valid(o_trk_valid),
      .i_out_ready(i_trk_ready),
      .o_out_data (o_trk),
      .o_count    ()
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(burst_valid && burst.marker))
  else $error("ocn_dma_h2b: terminator on the burst path");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_use |-> aw_credit_r != '0)
  else $error("ocn_dma_h2b: write beats before their address");
`endif

endmodule
