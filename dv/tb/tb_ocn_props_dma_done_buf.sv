module tb_ocn_props_dma_done_buf
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // h2b pipe and buffer port requests
    input logic     push,
    input track_t   entry,
    input logic     split_take,
    input tag_t     split_tag,
    input logic     req_take,
    input buf_req_t req,

    // buffer write channels
    input logic                aw_take,
    input logic [BUF_ID_W-1:0] aw_id,
    input logic                w_last_take,
    input logic                b_take,
    input logic [BUF_ID_W-1:0] b_id,
    input logic [         1:0] b_resp,

    input logic              end_take,
    input xend_t             end_out,
    input logic  [FUNCS-1:0] func_rst
);

  localparam int IDS = 2 ** BUF_ID_W;

  logic [NUM_TAG-1:0] active_r;
  logic [NUM_TAG-1:0] last_r;
  logic [NUM_TAG-1:0] b_err_r;
  logic [NUM_TAG-1:0] pipe_err_r;
  int owed_r[NUM_TAG];
  func_t xfer_func_r[NUM_TAG];
  longint start_r[NUM_TAG];
  longint cycle_r;
  longint rst_on_r[FUNCS];
  logic chunk_open_r;
  tag_t chunk_tag_r;
  tag_t req_tag_q[$];
  tag_t burst_tag_q[$];
  tag_t slot_tag_r[IDS];
  logic [IDS-1:0] slot_aw_r;
  longint slot_seq_r[IDS];
  longint aw_seq_r;
  longint w_seq_r;
  tag_t end_tag;
  logic end_rst;

  assign end_tag = end_out.xend.tag;
  assign end_rst = func_rst[xfer_func_r[end_tag]] || rst_on_r[xfer_func_r[end_tag]] >= start_r[end_tag];

  // bursts of a request cut at 16-beat boundaries
  function automatic int bursts_of(buf_req_t request);
    int beats;
    int first;
    beats = ((int'(request.addr[4:0]) + int'(request.length) - 1) >> 5) + 1;
    first = int'(request.addr[8:5]);
    return ((first + beats - 1) >> 4) + 1;
  endfunction

  // the bookkeeping runs on working copies, and the assertions read the
  // registered copies, as they were before each edge
  logic [NUM_TAG-1:0] active_w;
  logic [NUM_TAG-1:0] last_w;
  logic [NUM_TAG-1:0] b_err_w;
  logic [NUM_TAG-1:0] pipe_err_w;
  int owed_w[NUM_TAG];
  func_t xfer_func_w[NUM_TAG];
  longint start_w[NUM_TAG];
  longint rst_on_w[FUNCS];
  logic chunk_open_w;
  tag_t chunk_tag_w;
  tag_t slot_tag_w[IDS];
  logic [IDS-1:0] slot_aw_w;
  longint slot_seq_w[IDS];
  longint aw_seq_w;
  longint w_seq_w;
  longint cycle_w;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_w = '0;
      b_err_w = '0;
      chunk_open_w = 1'b0;
      slot_aw_w = '0;
      aw_seq_w = 0;
      w_seq_w = 0;
      cycle_w = 0;
      req_tag_q.delete();
      burst_tag_q.delete();
      for (int t = 0; t < NUM_TAG; t++) begin
        owed_w[t] = 0;
      end
      for (int f = 0; f < FUNCS; f++) begin
        rst_on_w[f] = -1;
      end
    end else begin
      cycle_w = cycle_w + 1;
      for (int f = 0; f < FUNCS; f++) begin
        if (func_rst[f]) rst_on_w[f] = cycle_w;
      end

      // an ended transfer frees its tag, checked by the assertions below on
      // the values before this edge
      if (end_take) begin
        active_w[end_tag] = 1'b0;
        b_err_w[end_tag]  = 1'b0;
      end

      // entries of the transfers
      if (push) begin
        chunk_open_w = !entry.chunk_end;
        chunk_tag_w  = entry.info.tag;
        if (!active_w[entry.info.tag]) begin
          active_w[entry.info.tag] = 1'b1;
          last_w[entry.info.tag] = entry.info.xfer_last && entry.chunk_end;
          pipe_err_w[entry.info.tag] = entry.info.err || entry.info.code != XD_OK;
          xfer_func_w[entry.info.tag] = entry.info.func;
          start_w[entry.info.tag] = cycle_w;
        end else begin
          last_w[entry.info.tag] = last_w[entry.info.tag] || (entry.info.xfer_last && entry.chunk_end);
          if (entry.info.err || entry.info.code != XD_OK) pipe_err_w[entry.info.tag] = 1'b1;
        end
      end

      // requests leave the pipe's split in order, each named by its chunk
      if (split_take) begin
        req_tag_q.push_back(split_tag);
      end
      if (req_take) begin
        assert (req_tag_q.size() != 0)
        else $error("tb_ocn_props_dma_done_buf: buffer write request ahead of the pipe's split");
      end
      if (req_take && req_tag_q.size() != 0) begin
        tag_t tag = req_tag_q.pop_front();
        for (int b = 0; b < bursts_of(req); b++) burst_tag_q.push_back(tag);
        owed_w[tag] = owed_w[tag] + bursts_of(req);
      end

      // bursts take the AW in request order
      if (aw_take && burst_tag_q.size() != 0) begin
        slot_tag_w[aw_id] = burst_tag_q.pop_front();
        slot_aw_w[aw_id]  = 1'b1;
        slot_seq_w[aw_id] = aw_seq_w;
      end
      if (aw_take) aw_seq_w = aw_seq_w + 1;
      if (w_last_take) w_seq_w = w_seq_w + 1;
      if (b_take && 32'(b_id) < IDS) begin
        slot_aw_w[b_id] = 1'b0;
        owed_w[slot_tag_w[b_id]] = owed_w[slot_tag_w[b_id]] - 1;
        if (b_resp != 2'b00) b_err_w[slot_tag_w[b_id]] = 1'b1;
      end
    end

    active_r <= active_w;
    last_r <= last_w;
    b_err_r <= b_err_w;
    pipe_err_r <= pipe_err_w;
    owed_r <= owed_w;
    xfer_func_r <= xfer_func_w;
    start_r <= start_w;
    rst_on_r <= rst_on_w;
    chunk_open_r <= chunk_open_w;
    chunk_tag_r <= chunk_tag_w;
    slot_tag_r <= slot_tag_w;
    slot_aw_r <= slot_aw_w;
    slot_seq_r <= slot_seq_w;
    aw_seq_r <= aw_seq_w;
    w_seq_r <= w_seq_w;
    cycle_r <= cycle_w;
  end

  // the end follows the last entry and the buffer's write response to every
  // burst of the transfer, and carries an error response to its status
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_take |-> active_r[end_tag] && last_r[end_tag] && owed_r[end_tag] == 0
      && end_out.func == xfer_func_r[end_tag])
  else
    $error(
        "tb_ocn_props_dma_done_buf: end of tag %0d with %0d buffer write responses owed",
        end_tag,
        owed_r[end_tag]
    );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_take && b_err_r[end_tag] |-> end_out.xend.code inside {XD_ERROR, XD_ABORT})
  else $error("tb_ocn_props_dma_done_buf: buffer write error of tag %0d not in its end", end_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_take && b_err_r[end_tag] && !pipe_err_r[end_tag] && !end_rst && end_out.xend.code == XD_ERROR
      |-> end_out.xend.status == mk_status(
      SCT_GENERIC, SC_INTERNAL_ERROR
  ))
  else
    $error("tb_ocn_props_dma_done_buf: buffer write error of tag %0d with another status", end_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_take && end_out.xend.code == XD_ERROR |-> end_out.xend.status != STATUS_OK)
  else $error("tb_ocn_props_dma_done_buf: error end of tag %0d without a status", end_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_take && !b_err_r[end_tag] && !pipe_err_r[end_tag] && !end_rst |-> end_out.xend.code == XD_OK)
  else $error("tb_ocn_props_dma_done_buf: end of tag %0d failed without an error", end_tag);

  // assumptions of the proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> !(active_r[entry.info.tag] && last_r[entry.info.tag]))
  else $error("tb_ocn_props_dma_done_buf: entry of tag %0d after its last", entry.info.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && active_r[entry.info.tag] |-> entry.info.func == xfer_func_r[entry.info.tag])
  else $error("tb_ocn_props_dma_done_buf: entry of tag %0d with another function", entry.info.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && entry.info.err |-> entry.info.status != STATUS_OK)
  else $error("tb_ocn_props_dma_done_buf: error entry of tag %0d without a status", entry.info.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && entry.no_b && entry.info.code != XD_OK |-> entry.info.xfer_last)
  else $error("tb_ocn_props_dma_done_buf: terminator of tag %0d not last", entry.info.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && !entry.no_b |-> entry.info.code == XD_OK)
  else
    $error("tb_ocn_props_dma_done_buf: request of tag %0d with a terminator code", entry.info.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && chunk_open_r |-> entry.info.tag == chunk_tag_r)
  else
    $error(
        "tb_ocn_props_dma_done_buf: entry of tag %0d inside a chunk of tag %0d",
        entry.info.tag,
        chunk_tag_r
    );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_take |-> 32'(b_id) < IDS && slot_aw_r[b_id] && w_seq_r > slot_seq_r[b_id])
  else $error("tb_ocn_props_dma_done_buf: B of ID %0d before its address and data", b_id);
endmodule

bind ocn_top tb_ocn_props_dma_done_buf #(
    .FUNCS(FUNCS)
) u_props_dma_done_buf (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .push       (u_dma.u_h2b.trk_valid && u_dma.u_h2b.trk_ready),
    .entry      (u_dma.u_h2b.trk),
    .split_take (u_dma.u_h2b.split_valid && u_dma.u_h2b.split_ready && !u_dma.u_h2b.bjob.marker),
    .split_tag  (u_dma.u_h2b.bjob.info.tag),
    .req_take   (u_buf_axi.i_buf_wr_valid && u_buf_axi.o_buf_wr_ready),
    .req        (u_buf_axi.i_buf_wr),
    .aw_take    (u_buf_axi.o_buf_awvalid && u_buf_axi.i_buf_awready),
    .aw_id      (u_buf_axi.o_buf_awid),
    .w_last_take(u_buf_axi.o_buf_wvalid && u_buf_axi.i_buf_wready && u_buf_axi.o_buf_wlast),
    .b_take     (u_buf_axi.i_buf_bvalid && u_buf_axi.o_buf_bready),
    .b_id       (u_buf_axi.i_buf_bid),
    .b_resp     (u_buf_axi.i_buf_bresp),
    .end_take   (u_dma.u_h2b_done.o_end_valid && u_dma.u_h2b_done.i_end_ready),
    .end_out    (u_dma.u_h2b_done.o_end),
    .func_rst   (u_dma.u_h2b_done.i_func_rst)
);
