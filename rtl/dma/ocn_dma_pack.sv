module ocn_dma_pack
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
#(
    parameter bit BUF_SIDE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic    i_info_valid,
    output logic    o_info_ready,
    input  rdinfo_t i_info,

    input  logic     i_beat_valid,
    output logic     o_beat_ready,
    input  rd_beat_t i_beat,

    output logic   o_out_valid,
    input  logic   i_out_ready,
    output nbeat_t o_out
);

  localparam status_t READ_STATUS = BUF_SIDE ? mk_status(
      SCT_GENERIC, SC_INTERNAL_ERROR
  ) : mk_status(
      SCT_GENERIC, SC_DATA_XFER_ERROR
  );

  // bytes gathered for the next output beat sit on lanes below fill_r
  data_t acc_r;
  logic [4:0] fill_r;
  logic first_r;
  bytes_t left_r;
  logic flush_r;
  logic err_r;
  logic [4:0] err_lane_r;
  status_t status_r;
  logic term_r;

  logic out_ready;
  logic have_in;
  logic step;
  logic [4:0] lane;
  bytes_t left;
  logic [5:0] room;
  logic [5:0] count;
  logic entry_done;
  logic chunk_end;
  data_t in_data;
  logic in_err;
  logic [4:0] shift;
  data_t rotated;
  data_t merged;
  data_t keep_mask;
  strb_t lane_mask;
  logic [5:0] total;
  logic full;
  logic err_now;
  status_t status_now;
  logic term_now;
  logic emit;
  nbeat_t out;

  assign lane = first_r ? i_info.lane : 5'd0;
  assign left = first_r ? i_info.bytes : left_r;
  assign room = 6'd32 - {1'b0, lane};
  assign count = (bytes_t'(room) < left) ? room : 6'(left);
  assign lane_mask = ~({STRB_W{1'b1}} << fill_r);
  assign entry_done = bytes_t'(count) == left;
  assign chunk_end = entry_done && i_info.chunk_end;

  assign o_beat_ready = i_info_valid && !i_info.fill && !flush_r && out_ready;
  assign have_in = i_info_valid && (i_info.fill ? !flush_r && out_ready : o_beat_ready && i_beat_valid);
  assign step = have_in;
  assign o_info_ready = step && entry_done;

  assign in_data = i_info.fill ? '0 : i_beat.data;
  assign in_err = !i_info.fill && i_beat.err;

  // byte at lane "lane" moves to lane fill_r
  assign shift = lane - fill_r;
  assign rotated = data_t'({in_data, in_data} >> {shift, 3'b000});
  for (genvar b = 0; b < STRB_W; b++) begin : g_mask
    assign keep_mask[8*b+:8] = {8{lane_mask[b]}};
  end
  assign merged = (acc_r & keep_mask) | (rotated & ~keep_mask);
  assign total = {1'b0, fill_r} + count;
  assign full = total >= 6'd32;

  // error sideband, kept over the chunk
  assign err_now = err_r || in_err || (i_info.fill && i_info.err);
  assign status_now = err_r ? status_r : (in_err ? READ_STATUS : i_info.status);
  assign term_now = term_r || (i_info.fill && i_info.term);

  assign emit = flush_r ? out_ready : step && (full || chunk_end);

  always_comb begin
    out = '0;
    if (flush_r) begin
      out.data = acc_r;
      out.count = {1'b0, fill_r};
      out.chunk_end = 1'b1;
      out.err = err_r;
      out.err_lane = err_lane_r;
      out.status = status_r;
      out.term = term_r;
    end else begin
      out.data = merged;
      out.count = full ? 6'd32 : total;
      out.chunk_end = chunk_end && total <= 6'd32;
      out.err = err_now;
      out.err_lane = err_r ? err_lane_r : fill_r;
      out.status = status_now;
      out.term = term_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
      first_r <= 1'b1;
      flush_r <= 1'b0;
      err_r <= 1'b0;
      err_lane_r <= '0;
      term_r <= 1'b0;
    end else if (flush_r) begin
      if (out_ready) begin
        flush_r <= 1'b0;
        fill_r <= '0;
        err_r <= 1'b0;
        err_lane_r <= '0;
        term_r <= 1'b0;
      end
    end else if (step) begin
      first_r <= entry_done;
      if (full) begin
        fill_r  <= 5'(total - 6'd32);
        flush_r <= chunk_end && total != 6'd32;
      end else begin
        fill_r <= chunk_end ? 5'd0 : total[4:0];
      end
      if (chunk_end && total <= 6'd32) begin
        err_r  <= 1'b0;
        term_r <= 1'b0;
      end else begin
        err_r  <= err_now;
        term_r <= term_now;
      end

      // the lane is kept only while the beat holding the error start fills
      if (full || chunk_end) begin
        err_lane_r <= '0;
      end else if (!err_r) begin
        err_lane_r <= fill_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      left_r <= left - bytes_t'(count);
      acc_r <= full ? rotated : merged;
      status_r <= status_now;
    end
  end

  ocn_skid #(
      .WIDTH($bits(nbeat_t))
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (emit),
      .o_in_ready (out_ready),
      .i_in_data  (out),
      .o_out_valid(o_out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (o_out)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_info_valid |-> i_info.bytes != '0 && {5'd0, i_info.lane} + i_info.bytes <= 10'd512)
  else $error("ocn_dma_pack: read burst out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_ready && i_beat_valid |-> i_beat.last == entry_done)
  else $error("ocn_dma_pack: read burst length mismatch");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> i_info_valid)
  else $error("ocn_dma_pack: read data without a burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> out.count != '0)
  else $error("ocn_dma_pack: empty output beat");
`endif

endmodule
