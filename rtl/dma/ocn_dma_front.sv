module ocn_dma_front
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
#(
    parameter int   FUNCS = NUM_FUNC,
    parameter dir_e DIR   = DIR_H2B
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

    output logic  o_job_valid,
    input  logic  i_job_ready,
    output bjob_t o_job,

    output logic   o_burst_valid,
    input  logic   i_burst_ready,
    output burst_t o_burst,

    output logic o_id_free_valid,
    output lid_t o_id_free_id,

    output logic [1:0] o_pop_last,

    output logic    o_charge_valid,
    input  logic    i_charge_ready,
    output charge_t o_charge
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;

  typedef enum logic [2:0] {
    FR_IDLE,
    FR_TERM,
    FR_INFO,
    FR_JOB,
    FR_LOAD,
    FR_BURST,
    FR_DONE
  } fr_state_e;

  localparam int SRC_PRP = 0;
  localparam int SRC_SGL = 1;
  localparam int SRC_TERM = 2;

  fr_state_e state_r;
  logic [2:0] src_req;
  logic src_valid;
  logic [2:0] src_grant;
  logic [1:0] src_index;
  logic sgl_r;
  lid_t id_r;
  dchunk_t chunk_r;
  term_t term_r;

  // segment being split
  host_seg_t seg_in;
  logic seg_in_valid;
  logic seg_pop;
  logic [HADDR_W-10:0] hi_r;
  logic [8:0] lo_r;
  clen_t left_r;
  logic seg_skip_r;
  logic skip_r;
  logic seg_last_r;
  logic seg_err_r;
  status_t seg_status_r;
  bytes_t blen;
  logic skip_now;
  logic burst_fire;
  logic chunk_burst_fire;
  logic seg_end;
  logic signed [CHARGE_W-1:0] charge_r;

  assign src_req[SRC_PRP]  = i_pseg_valid && i_pseg_done;
  assign src_req[SRC_SGL]  = i_sseg_valid && i_sseg_go;
  assign src_req[SRC_TERM] = i_term_valid;

  ocn_rr_pick #(
      .N(3)
  ) u_src (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (src_req),
      .i_advance(state_r == FR_IDLE && src_valid),
      .o_valid  (src_valid),
      .o_grant  (src_grant),
      .o_index  (src_index)
  );

  // the picker's index and the chunk's lengths are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{src_index, chunk_r.host_len, chunk_r.pi_en, chunk_r.refund};
  /* verilator lint_on UNUSEDSIGNAL */

  assign seg_in = sgl_r ? i_sseg : i_pseg;
  assign seg_in_valid = sgl_r ? i_sseg_valid : i_pseg_valid;
  assign seg_pop = state_r == FR_LOAD && seg_in_valid;
  assign o_pseg_ready = seg_pop && !sgl_r;
  assign o_sseg_ready = seg_pop && sgl_r;
  assign o_pop_last = {seg_pop && sgl_r && seg_in.last, seg_pop && !sgl_r && seg_in.last};

  // chunk table read for the chosen chunk
  assign o_ct_rd_en = state_r == FR_IDLE && src_valid && !src_grant[SRC_TERM];
  assign o_ct_rd_id = src_grant[SRC_SGL] ? lid_t'(i_sseg.id) : lid_t'(i_pseg.id);

  // terminators take the job path for H2B and the burst path for B2H
  assign o_term_ready = state_r == FR_TERM && (DIR == DIR_H2B ? i_job_ready : i_burst_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FR_IDLE;
    end else begin
      unique case (state_r)
        FR_IDLE: begin
          if (src_valid) begin
            state_r <= src_grant[SRC_TERM] ? FR_TERM : FR_INFO;
          end
        end
        FR_TERM:  if (o_term_ready) state_r <= FR_IDLE;
        FR_INFO:  state_r <= FR_JOB;
        FR_JOB:   if (i_job_ready) state_r <= FR_LOAD;
        FR_LOAD:  if (seg_in_valid) state_r <= FR_BURST;
        FR_BURST: if (burst_fire && seg_end) state_r <= seg_last_r ? FR_DONE : FR_LOAD;
        FR_DONE:  if (charge_r == '0 || i_charge_ready) state_r <= FR_IDLE;
        default:  state_r <= FR_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == FR_IDLE && src_valid) begin
      sgl_r  <= src_grant[SRC_SGL];
      id_r   <= o_ct_rd_id;
      term_r <= i_term;
    end
    if (state_r == FR_INFO) begin
      chunk_r <= i_ct_rd_data;
    end
  end

  // buffer job for the chunk, or a marker for an H2B terminator
  always_comb begin
    o_job_valid = 1'b0;
    o_job = '0;
    if (state_r == FR_TERM && DIR == DIR_H2B) begin
      o_job_valid = 1'b1;
      o_job.marker = 1'b1;
      o_job.chunk_end = 1'b1;
      o_job.info.tag = term_r.tag;
      o_job.info.func = term_r.func;
      o_job.info.xfer_last = 1'b1;
      o_job.info.code = term_r.code;
    end else if (state_r == FR_JOB) begin
      o_job_valid = 1'b1;
      o_job.addr = chunk_r.buf_addr;
      o_job.length = chunk_r.buf_len;
      o_job.chunk_end = 1'b1;
      o_job.info.tag = chunk_r.tag;
      o_job.info.func = chunk_r.func;
      o_job.info.xfer_last = chunk_r.xfer_last;
      o_job.info.code = XD_OK;
    end
  end

  // segment split into bursts within 512-byte blocks
  always_ff @(posedge i_clk) begin
    if (seg_pop) begin
      hi_r <= seg_in.addr[HADDR_W-1:9];
      lo_r <= seg_in.addr[8:0];
      left_r <= seg_in.length;
      seg_skip_r <= seg_in.err || seg_in.bucket;
      skip_r <= seg_in.err || seg_in.bucket || i_func_rst[FIDX_W'(chunk_r.func)];
      seg_last_r <= seg_in.last;
      seg_err_r <= seg_in.err;
      seg_status_r <= seg_in.status;
    end else if (chunk_burst_fire) begin
      skip_r <= seg_skip_r || i_func_rst[FIDX_W'(chunk_r.func)];
      left_r <= left_r - clen_t'(blen);
      if ({1'b0, lo_r} + blen == 10'd512) begin
        hi_r <= hi_r + 1'b1;
        lo_r <= '0;
      end else begin
        lo_r <= lo_r + blen[8:0];
      end
    end
  end

  // a function in reset gets no new host burst, sampled between bursts so a stalled one holds
  assign skip_now = skip_r;
  assign blen = burst_bytes(lo_r, left_r);
  assign seg_end = clen_t'(blen) == left_r;
  assign burst_fire = o_burst_valid && i_burst_ready;
  assign chunk_burst_fire = burst_fire && state_r == FR_BURST;

  always_comb begin
    o_burst_valid = 1'b0;
    o_burst = '0;
    if (state_r == FR_TERM && DIR == DIR_B2H) begin
      o_burst_valid = 1'b1;
      o_burst.marker = 1'b1;
      o_burst.chunk_end = 1'b1;
      o_burst.info.tag = term_r.tag;
      o_burst.info.func = term_r.func;
      o_burst.info.xfer_last = 1'b1;
      o_burst.info.code = term_r.code;
    end else if (state_r == FR_BURST) begin
      o_burst_valid = 1'b1;
      o_burst.addr = {hi_r, lo_r};
      o_burst.bytes = blen;
      o_burst.skip = skip_now;
      o_burst.chunk_end = seg_last_r && seg_end;
      o_burst.info.tag = chunk_r.tag;
      o_burst.info.func = chunk_r.func;
      o_burst.info.xfer_last = chunk_r.xfer_last || seg_err_r;
      o_burst.info.code = XD_OK;
      o_burst.info.err = seg_err_r;
      o_burst.info.status = seg_status_r;
    end
  end

  // every host burst is charged at least 256 bytes, and the bytes of a chunk
  // that the sgl engine cut short go back, because its rest is charged again
  always_ff @(posedge i_clk) begin
    if (state_r == FR_INFO) begin
      charge_r <= -CHARGE_W'(i_ct_rd_data.refund);
    end else if (chunk_burst_fire && !skip_now && blen < bytes_t'(MIN_BURST_CHARGE)) begin
      charge_r <= charge_r + CHARGE_W'(bytes_t'(MIN_BURST_CHARGE) - blen);
    end
  end

  assign o_charge_valid = state_r == FR_DONE && charge_r != '0;
  assign o_charge.func = chunk_r.func;
  assign o_charge.amount = charge_r;

  assign o_id_free_valid = state_r == FR_DONE && (charge_r == '0 || i_charge_ready);
  assign o_id_free_id = id_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid && !i_burst_ready |=> o_burst_valid && $stable(
      o_burst
  ))
  else $error("ocn_dma_front: burst changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ))
  else $error("ocn_dma_front: job changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_pop |-> seg_in.id[CHUNK_ID_W-1] == (DIR == DIR_B2H) && lid_t'(seg_in.id) == id_r)
  else $error("ocn_dma_front: segment of another chunk");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_pop |-> seg_in.length != '0)
  else $error("ocn_dma_front: empty segment");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chunk_burst_fire && !skip_now && blen < bytes_t'(MIN_BURST_CHARGE) |->
      charge_r < CHARGE_W'(2 ** (CHARGE_W - 1) - MIN_BURST_CHARGE))
  else $error("ocn_dma_front: burst charge overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid && !o_burst.marker |-> o_burst.bytes != '0 &&
      {1'b0, o_burst.addr[8:0]} + o_burst.bytes <= 10'd512)
  else $error("ocn_dma_front: burst crosses 512 bytes");
`endif

endmodule
