module ocn_dma_align
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_desc_valid,
    output logic   o_desc_ready,
    input  wdesc_t i_desc,

    input  logic i_aw_credit,
    output logic o_aw_use,

    input  logic   i_in_valid,
    output logic   o_in_ready,
    input  nbeat_t i_in,

    output logic     o_w_valid,
    input  logic     i_w_ready,
    output wr_beat_t o_w,

    output logic   o_trk_valid,
    input  logic   i_trk_ready,
    output track_t o_trk
);

  // two-beat window of the normalized stream, ptr_r bytes of cur already used
  nbeat_t cur_r;
  logic cur_valid_r;
  nbeat_t nxt_r;
  logic nxt_valid_r;
  logic [4:0] ptr_r;

  // position in the head descriptor
  logic first_r;
  bytes_t left_r;

  logic is_marker;
  logic is_write;
  logic [4:0] lane;
  bytes_t left;
  logic [5:0] room;
  logic [5:0] count;
  logic last;
  logic [6:0] reach;
  logic need_nxt;
  logic data_ok;
  logic w_ready;
  logic trk_in_ready;
  logic trk_need;
  logic step;
  logic advance;
  logic drop_both;
  logic in_fire;
  logic [5:0] shift;
  logic [2*DATA_W-1:0] window;
  data_t rotated;
  logic end_err;
  status_t end_status;

  // the error lane orders errors within the pipe and is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lanes;
  assign unused_lanes = ^{cur_r.err_lane, nxt_r.err_lane};
  /* verilator lint_on UNUSEDSIGNAL */
  logic end_term;
  wr_beat_t w_beat;
  track_t trk;

  assign is_marker = i_desc.kind == WD_MARKER;
  assign is_write = i_desc.kind == WD_WRITE;
  assign lane = (first_r && is_write) ? i_desc.lane : 5'd0;
  assign left = first_r ? i_desc.bytes : left_r;
  assign room = 6'd32 - {1'b0, lane};
  assign count = (bytes_t'(room) < left) ? room : 6'(left);
  assign last = bytes_t'(count) == left;
  assign reach = {2'b00, ptr_r} + {1'b0, count};
  assign need_nxt = reach > {1'b0, cur_r.count};
  assign data_ok = cur_valid_r && (!need_nxt || nxt_valid_r);
  assign trk_need = is_marker || (last && (is_write || i_desc.chunk_end));

  always_comb begin
    step = 1'b0;
    if (i_desc_valid) begin
      if (is_marker) begin
        step = trk_in_ready;
      end else begin
        step = data_ok && (!trk_need || trk_in_ready) &&
            (!is_write || (w_ready && (!first_r || i_aw_credit)));
      end
    end
  end

  assign o_desc_ready = step && (is_marker || last);
  assign o_aw_use = step && is_write && first_r;
  assign advance = step && !is_marker && reach >= {1'b0, cur_r.count};
  assign drop_both = advance && need_nxt && reach == {1'b0, cur_r.count} + {1'b0, nxt_r.count};

  // the window takes a beat whenever a slot frees in the same cycle
  assign o_in_ready = !nxt_valid_r || advance;
  assign in_fire = i_in_valid && o_in_ready;

  // output lane L takes stream byte ptr + L - lane
  assign shift = {1'b0, ptr_r} - {1'b0, lane};
  assign window = {nxt_r.data, cur_r.data};
  assign rotated = DATA_W'({window, window} >> {shift, 3'b000});

  always_comb begin
    w_beat = '0;
    w_beat.data = rotated;
    for (int b = 0; b < STRB_W; b++) begin
      w_beat.strb[b] = 6'(b) >= {1'b0, lane} && 6'(b) < {1'b0, lane} + count;
    end
    w_beat.last = last;
  end

  // chunk end carries the sticky error of the beat holding its last byte
  assign end_err = need_nxt ? nxt_r.err : cur_r.err;
  assign end_status = need_nxt ? nxt_r.status : cur_r.status;
  assign end_term = need_nxt ? nxt_r.term : cur_r.term;
  always_comb begin
    trk = '0;
    trk.no_b = !is_write;
    trk.chunk_end = i_desc.chunk_end;
    trk.info = i_desc.info;
    if (!is_marker) begin
      trk.info.err = i_desc.info.err || end_err;
      trk.info.status = i_desc.info.err ? i_desc.info.status : end_status;
      trk.info.xfer_last = i_desc.info.xfer_last || end_term;
    end
  end

  // the window drops one beat, or two when the bytes end a short final beat in nxt
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      nxt_valid_r <= 1'b0;
      ptr_r <= '0;
      first_r <= 1'b1;
    end else begin
      if (step && !is_marker) begin
        first_r <= last;
        if (drop_both) begin
          ptr_r <= '0;
        end else if (advance) begin
          ptr_r <= 5'(reach - {1'b0, cur_r.count});
        end else begin
          ptr_r <= 5'(reach);
        end
      end
      if (drop_both) begin
        cur_valid_r <= in_fire;
        nxt_valid_r <= 1'b0;
      end else if (advance) begin
        cur_valid_r <= nxt_valid_r || in_fire;
        nxt_valid_r <= nxt_valid_r && in_fire;
      end else if (in_fire) begin
        cur_valid_r <= 1'b1;
        nxt_valid_r <= cur_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step && !is_marker) begin
      left_r <= left - bytes_t'(count);
    end
    if (drop_both) begin
      cur_r <= i_in;
    end else if (advance) begin
      if (nxt_valid_r) begin
        cur_r <= nxt_r;
        nxt_r <= i_in;
      end else begin
        cur_r <= i_in;
      end
    end else if (in_fire) begin
      if (cur_valid_r) begin
        nxt_r <= i_in;
      end else begin
        cur_r <= i_in;
      end
    end
  end

  ocn_skid #(
      .WIDTH($bits(wr_beat_t))
  ) u_w (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (step && is_write),
      .o_in_ready (w_ready),
      .i_in_data  (w_beat),
      .o_out_valid(o_w_valid),
      .i_out_ready(i_w_ready),
      .o_out_data (o_w)
  );

  ocn_skid #(
      .WIDTH($bits(track_t))
  ) u_trk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (step && trk_need),
      .o_in_ready (trk_in_ready),
      .i_in_data  (trk),
      .o_out_valid(o_trk_valid),
      .i_out_ready(i_trk_ready),
      .o_out_data (o_trk)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && !is_marker |-> reach <= 7'd32 + {1'b0, cur_r.count} &&
      (!need_nxt || cur_r.count == 6'd32))
  else $error("ocn_dma_align: burst runs past the chunk's bytes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid && !is_marker |-> i_desc.bytes != '0)
  else $error("ocn_dma_align: empty burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && cur_r.chunk_end |-> reach == {1'b0, cur_r.count})
  else $error("ocn_dma_align: chunk bytes left over");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_both |-> nxt_r.chunk_end)
  else $error("ocn_dma_align: full beat dropped with its neighbour");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nxt_valid_r |-> cur_valid_r)
  else $error("ocn_dma_align: window out of order");
`endif

endmodule
