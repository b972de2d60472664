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
  localparam int BURST_BEATS = 16;

  logic [NUM_TAG-1:0] open_r;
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
  tag_t split_q[$];
  tag_t entry_q[$];
  tag_t burst_q[$];
  tag_t slot_tag_r[IDS];
  logic [IDS-1:0] slot_aw_r;
  longint slot_seq_r[IDS];
  longint aw_seq_r;
  longint w_seq_r;
  tag_t end_tag;
  logic end_rst;
  tag_t req_tag;
  tag_t b_tag;
  int req_bursts;
  logic write_entry;

  // bursts of a request cut at 16-beat boundaries
  function automatic int bursts_of(buf_req_t request);
    int beats;
    int first;
    beats = ((int'(request.addr[4:0]) + int'(request.length) - 1) >> 5) + 1;
    first = int'(request.addr[8:5]);
    return ((first + beats - 1) / BURST_BEATS) + 1;
  endfunction

  assign end_tag = end_out.xend.tag;
  assign end_rst = func_rst[xfer_func_r[end_tag]] || rst_on_r[xfer_func_r[end_tag]] >= start_r[end_tag];
  always_comb req_tag = (split_q.size() != 0) ? split_q[0] : '0;
  assign b_tag = slot_tag_r[b_id];
  assign req_bursts = bursts_of(req);
  assign write_entry = push && !entry.no_b;

  always_ff @(posedge i_clk) begin : track
    tag_t front;
    logic paired;
    front  = req_tag;
    paired = req_take && split_q.size() != 0;
    if (!i_rst_n) begin
      open_r <= '0;
      active_r <= '0;
      b_err_r <= '0;
      chunk_open_r <= 1'b0;
      slot_aw_r <= '0;
      aw_seq_r <= 0;
      w_seq_r <= 0;
      cycle_r <= 0;
      split_q.delete();
      entry_q.delete();
      burst_q.delete();
      for (int t = 0; t < NUM_TAG; t++) begin
        owed_r[t] <= 0;
      end
      for (int f = 0; f < FUNCS; f++) begin
        rst_on_r[f] <= -1;
      end
    end else begin
      cycle_r <= cycle_r + 1;
      for (int f = 0; f < FUNCS; f++) begin
        if (func_rst[f]) rst_on_r[f] <= cycle_r;
      end

      // a transfer opens at its first request or entry and closes at its end
      if (end_take) begin
        open_r[end_tag]   <= 1'b0;
        active_r[end_tag] <= 1'b0;
        b_err_r[end_tag]  <= 1'b0;
      end
      if (req_take && !open_r[front]) begin
        open_r[front]  <= 1'b1;
        start_r[front] <= cycle_r;
      end
      if (push && !open_r[entry.info.tag] && !(req_take && front == entry.info.tag)) begin
        open_r[entry.info.tag]  <= 1'b1;
        start_r[entry.info.tag] <= cycle_r;
      end

      // entries of the transfers
      if (push) begin
        chunk_open_r <= !entry.chunk_end;
        chunk_tag_r  <= entry.info.tag;
        if (!active_r[entry.info.tag]) begin
          active_r[entry.info.tag] <= 1'b1;
          last_r[entry.info.tag] <= entry.info.xfer_last && entry.chunk_end;
          pipe_err_r[entry.info.tag] <= entry.info.err || entry.info.code != XD_OK;
          xfer_func_r[entry.info.tag] <= entry.info.func;
        end else begin
          last_r[entry.info.tag] <= last_r[entry.info.tag] || (entry.info.xfer_last && entry.chunk_end);
          if (entry.info.err || entry.info.code != XD_OK) pipe_err_r[entry.info.tag] <= 1'b1;
        end
      end

      // requests reach the port in split order, and each pairs with the next
      // write entry of the track queue
      if (split_take) begin
        split_q.push_back(split_tag);
      end
      if (paired) begin
        void'(split_q.pop_front());
        entry_q.push_back(front);
        for (int b = 0; b < req_bursts; b++) burst_q.push_back(front);
      end
      if (write_entry && entry_q.size() != 0) begin
        void'(entry_q.pop_front());
      end

      // owed responses: one per burst from its request to its B
      if (paired) begin
        owed_r[front] <= owed_r[front] + req_bursts - ((b_take && b_tag == front) ? 1 : 0);
      end
      if (b_take && !(paired && b_tag == front)) begin
        owed_r[b_tag] <= owed_r[b_tag] - 1;
      end
      if (b_take && b_resp != 2'b00) begin
        b_err_r[b_tag] <= 1'b1;
      end

      // bursts take the AW in request order
      if (aw_take && burst_q.size() != 0) begin
        slot_tag_r[aw_id] <= burst_q.pop_front();
      end
      if (aw_take) begin
        slot_aw_r[aw_id] <= 1'b1;
        slot_seq_r[aw_id] <= aw_seq_r;
        aw_seq_r <= aw_seq_r + 1;
      end
      if (w_last_take) w_seq_r <= w_seq_r + 1;
      if (b_take) slot_aw_r[b_id] <= 1'b0;
    end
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
      end_take && b_err_r[end_tag] && !pipe_err_r[end_tag] && !end_rst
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
  else
    $error(
        "tb_ocn_props_dma_done_buf: end of tag %0d failed without an error (code %0d, status %h)",
        end_tag,
        end_out.xend.code,
        end_out.xend.status
    );

  // assumptions of the proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_take |-> split_q.size() != 0 && req.length != '0
      && 32'(req.addr[8:0]) + 32'(req.length) <= MAX_BURST_BYTES)
  else $error("tb_ocn_props_dma_done_buf: buffer write request without a split or past 512 bytes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_entry |-> entry_q.size() != 0 && entry.info.tag == entry_q[0])
  else
    $error(
        "tb_ocn_props_dma_done_buf: write entry of tag %0d out of request order", entry.info.tag
    );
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
      b_take |-> slot_aw_r[b_id] && w_seq_r > slot_seq_r[b_id])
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
