module ocn_dma_done
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
#(
    parameter int FUNCS    = NUM_FUNC,
    parameter bit BUF_SIDE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [FUNCS-1:0] i_func_rst,

    input  logic   i_trk_valid,
    output logic   o_trk_ready,
    input  track_t i_trk,

    input  logic i_b_valid,
    output logic o_b_ready,
    input  logic i_b,

    output logic      o_err_q_valid,
    output tag_t      o_err_q_tag,
    input  err_kind_e i_err_q_kind,

    output logic      o_err_mark_valid,
    output tag_t      o_err_mark_tag,
    output err_kind_e o_err_mark_kind,

    output logic  o_end_valid,
    input  logic  i_end_ready,
    output xend_t o_end
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int END_DEPTH = 4;
  localparam status_t B_STATUS = BUF_SIDE ? mk_status(
      SCT_GENERIC, SC_INTERNAL_ERROR
  ) : mk_status(
      SCT_GENERIC, SC_DATA_XFER_ERROR
  );

  // error seen so far in the chunk
  logic acc_err_r;
  status_t acc_status_r;

  // chunk end waiting for the error record
  logic d1_valid_r;
  cend_t d1_info_r;
  logic d1_err_r;
  status_t d1_status_r;

  // last mark, forwarded over the record's read latency
  logic mark_valid_r;
  tag_t mark_tag_r;
  err_kind_e mark_kind_r;

  logic [$clog2(END_DEPTH+1)-1:0] end_count;
  logic end_in_ready;
  logic room;
  logic take;
  logic b_err;
  logic now_err;
  status_t now_status;
  err_kind_e recorded;
  logic abort;
  logic fail;
  xend_t end_entry;
  logic end_push;

  // the chunk's own status travels in d1_status_r
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{d1_info_r.err, d1_info_r.status};
  /* verilator lint_on UNUSEDSIGNAL */

  assign room = end_count + 3'(d1_valid_r) < 3'(END_DEPTH);
  assign o_trk_ready = room && (i_trk.no_b || i_b_valid);
  assign o_b_ready = room && i_trk_valid && !i_trk.no_b;
  assign take = i_trk_valid && o_trk_ready;

  // Entries come in data order, and each carries the errors of the pipe up to
  // its last byte, so the first error of the transfer is the one kept. An
  // error of the pipe in the bytes of a burst wins over that burst's response.
  assign b_err = !i_trk.no_b && i_b;
  assign now_err = acc_err_r || b_err || i_trk.info.err;
  assign now_status = acc_err_r ? acc_status_r : (i_trk.info.err ? i_trk.info.status : B_STATUS);

  assign o_err_q_valid = take && i_trk.chunk_end;
  assign o_err_q_tag = i_trk.info.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_err_r  <= 1'b0;
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= take && i_trk.chunk_end;
      if (take) begin
        acc_err_r <= i_trk.chunk_end ? 1'b0 : now_err;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      acc_status_r <= now_status;
      d1_info_r <= i_trk.info;
      d1_err_r <= now_err;
      d1_status_r <= now_status;
    end
  end

  // decide the end
  assign recorded = (mark_valid_r && mark_tag_r == d1_info_r.tag) ? mark_kind_r : i_err_q_kind;
  assign abort = d1_info_r.code == XD_ABORT || i_func_rst[FIDX_W'(d1_info_r.func)];
  assign fail = recorded != EK_NONE || d1_err_r || d1_info_r.code == XD_ERROR;

  always_comb begin
    end_entry = '0;
    end_entry.xend.tag = d1_info_r.tag;
    end_entry.func = d1_info_r.func;
    if (abort) begin
      end_entry.xend.code   = XD_ABORT;
      end_entry.xend.status = STATUS_OK;
    end else if (fail) begin
      end_entry.xend.code = XD_ERROR;
      if (recorded != EK_NONE) begin
        end_entry.xend.status = err_status(recorded);
      end else if (d1_err_r) begin
        end_entry.xend.status = d1_status_r;
      end else begin
        end_entry.xend.status = err_status(EK_XFER);
      end
    end else begin
      end_entry.xend.code   = XD_OK;
      end_entry.xend.status = STATUS_OK;
    end
  end

  assign end_push = d1_valid_r && d1_info_r.xfer_last;
  assign o_err_mark_valid = d1_valid_r && !d1_info_r.xfer_last && d1_err_r && recorded == EK_NONE;
  assign o_err_mark_tag = d1_info_r.tag;
  assign o_err_mark_kind = err_kind(d1_status_r.sct, d1_status_r.sc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
    end else begin
      mark_valid_r <= o_err_mark_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_err_mark_valid) begin
      mark_tag_r  <= o_err_mark_tag;
      mark_kind_r <= o_err_mark_kind;
    end
  end

  ocn_fifo #(
      .WIDTH($bits(xend_t)),
      .DEPTH(END_DEPTH)
  ) u_end (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (end_push),
      .o_in_ready (end_in_ready),
      .i_in_data  (end_entry),
      .o_out_valid(o_end_valid),
      .i_out_ready(i_end_ready),
      .o_out_data (o_end),
      .o_count    (end_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_push |-> end_in_ready)
  else $error("ocn_dma_done: end queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trk_valid && i_trk.no_b |-> i_trk.chunk_end)
  else $error("ocn_dma_done: entry without a response or an end");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trk_valid && i_trk.info.code != XD_OK |-> i_trk.no_b && i_trk.info.xfer_last)
  else $error("ocn_dma_done: terminator with data");
`endif

endmodule
