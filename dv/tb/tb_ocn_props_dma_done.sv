module tb_ocn_props_dma_done
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // b2h pipe and write port, data client
    input logic                                  push,
    input track_t                                entry,
    input logic                                  burst_valid,
    input host_req_t                             burst,
    input logic                                  pick,
    input logic      [$clog2(HOST_WR_SLOTS)-1:0] pick_slot,
    input logic                                  drop_take,
    input logic      [$clog2(HOST_WR_SLOTS)-1:0] drop_slot,

    // host write channels
    input logic                 aw_take,
    input logic [HOST_ID_W-1:0] aw_id,
    input logic                 w_last_take,
    input logic                 b_take,
    input logic [HOST_ID_W-1:0] b_id,
    input logic [          1:0] b_resp,

    input logic              end_take,
    input xend_t             end_out,
    input logic  [FUNCS-1:0] func_rst
);

  localparam int SLOTS = HOST_WR_SLOTS;

  logic [NUM_TAG-1:0] active_r;
  logic [NUM_TAG-1:0] last_r;
  logic [NUM_TAG-1:0] b_err_r;
  logic [NUM_TAG-1:0] pipe_err_r;
  int owed_r[NUM_TAG];
  func_t xfer_func_r[NUM_TAG];
  longint start_r[NUM_TAG];
  longint cycle_r;
  longint rst_on_r[FUNCS];
  tag_t burst_q[$];
  int pick_q[$];
  tag_t slot_tag_r[SLOTS];
  logic [SLOTS-1:0] slot_mapped_r;
  logic [SLOTS-1:0] slot_data_r;
  logic [SLOTS-1:0] slot_aw_r;
  longint slot_seq_r[SLOTS];
  longint aw_seq_r;
  longint w_seq_r;
  tag_t end_tag;
  logic end_rst;
  logic data_b;
  int change[tag_t];
  logic [SLOTS-1:0] drop_pend_r;
  logic chunk_open_r;
  tag_t chunk_tag_r;

  assign end_tag = end_out.xend.tag;
  assign data_b = b_take && slot_data_r[b_id];
  assign end_rst = func_rst[xfer_func_r[end_tag]] || rst_on_r[xfer_func_r[end_tag]] >= start_r[end_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      chunk_open_r <= 1'b0;
      slot_mapped_r <= '0;
      slot_data_r <= '0;
      slot_aw_r <= '0;
      drop_pend_r <= '0;
      aw_seq_r <= 0;
      w_seq_r <= 0;
      cycle_r <= 0;
      burst_q.delete();
      pick_q.delete();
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

      // entries of the transfers
      if (push) begin
        chunk_open_r <= !entry.chunk_end;
        chunk_tag_r  <= entry.info.tag;
        if (!active_r[entry.info.tag]) begin
          active_r[entry.info.tag] <= 1'b1;
          last_r[entry.info.tag] <= entry.info.xfer_last && entry.chunk_end;
          b_err_r[entry.info.tag] <= 1'b0;
          pipe_err_r[entry.info.tag] <= entry.info.err || entry.info.code != XD_OK;
          xfer_func_r[entry.info.tag] <= entry.info.func;
          start_r[entry.info.tag] <= cycle_r;
        end else begin
          last_r[entry.info.tag] <= last_r[entry.info.tag] || (entry.info.xfer_last && entry.chunk_end);
          if (entry.info.err || entry.info.code != XD_OK) pipe_err_r[entry.info.tag] <= 1'b1;
        end
      end
      if (end_take) begin
        active_r[end_tag] <= 1'b0;
      end

      // A dropped burst can end before its entry pairs with its slot, so its
      // response is counted once the pairing shows. The slot cannot be picked
      // again before the drop ends, and a later pairing of it overrides the
      // release below.
      change.delete();
      if (drop_take) begin
        drop_pend_r[drop_slot] <= 1'b1;
        slot_data_r[drop_slot] <= 1'b0;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (drop_pend_r[slot] && slot_mapped_r[slot]) begin
          change[slot_tag_r[slot]] = (change.exists(slot_tag_r[slot]) ? change[slot_tag_r[slot]] : 0) - 1;
          drop_pend_r[slot]   <= 1'b0;
          slot_mapped_r[slot] <= 1'b0;
        end
      end

      // bursts pair with write slots in the order the write port picks them
      if (push && !entry.no_b) begin
        burst_q.push_back(entry.info.tag);
      end
      if (pick) begin
        pick_q.push_back(int'(pick_slot));
        slot_data_r[pick_slot] <= 1'b1;
      end
      if (burst_q.size() != 0 && pick_q.size() != 0) begin
        slot_tag_r[pick_q[0]] <= burst_q[0];
        slot_mapped_r[pick_q[0]] <= 1'b1;
        void'(burst_q.pop_front());
        void'(pick_q.pop_front());
      end

      // owed responses: one per burst from its entry to its B on the host,
      // or to the drop of a burst whose function is in reset
      if (push && !entry.no_b) begin
        change[entry.info.tag] = (change.exists(entry.info.tag) ? change[entry.info.tag] : 0) + 1;
      end
      if (data_b) begin
        change[slot_tag_r[b_id]] = (change.exists(slot_tag_r[b_id]) ? change[slot_tag_r[b_id]] : 0) - 1;
      end
      foreach (change[t]) begin
        owed_r[t] <= owed_r[t] + change[t];
      end
      if (b_take) begin
        slot_mapped_r[b_id] <= 1'b0;
        slot_data_r[b_id] <= 1'b0;
        slot_aw_r[b_id] <= 1'b0;
      end
      if (data_b && b_resp != 2'b00) begin
        b_err_r[slot_tag_r[b_id]] <= 1'b1;
      end

      if (aw_take) begin
        slot_aw_r[aw_id] <= 1'b1;
        slot_seq_r[aw_id] <= aw_seq_r;
        aw_seq_r <= aw_seq_r + 1;
      end
      if (w_last_take) begin
        w_seq_r <= w_seq_r + 1;
      end
    end
  end

  // the end follows the last entry and every write response of the
  // transfer's data, and carries an error response to its status
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_take |-> active_r[end_tag] && last_r[end_tag] && owed_r[end_tag] == 0
      && end_out.func == xfer_func_r[end_tag])
  else
    $error(
        "tb_ocn_props_dma_done: end of tag %0d with %0d write responses owed",
        end_tag,
        owed_r[end_tag]
    );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_take && b_err_r[end_tag] |-> end_out.xend.code inside {XD_ERROR, XD_ABORT})
  else $error("tb_ocn_props_dma_done: write error of tag %0d not in its end", end_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_take && end_out.xend.code == XD_ERROR |-> end_out.xend.status != STATUS_OK)
  else $error("tb_ocn_props_dma_done: error end of tag %0d without a status", end_tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_take && !b_err_r[end_tag] && !pipe_err_r[end_tag] && !end_rst |-> end_out.xend.code == XD_OK)
  else $error("tb_ocn_props_dma_done: end of tag %0d failed without an error", end_tag);

  // assumptions of the proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_valid |-> burst.length != '0 && burst.length <= blen_t'(MAX_BURST_BYTES)
      && 10'(burst.addr[8:0]) + 10'(burst.length) <= 10'(MAX_BURST_BYTES))
  else $error("tb_ocn_props_dma_done: illegal burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> !(active_r[entry.info.tag] && last_r[entry.info.tag]))
  else $error("tb_ocn_props_dma_done: entry of tag %0d after its last", entry.info.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && active_r[entry.info.tag] |-> entry.info.func == xfer_func_r[entry.info.tag])
  else $error("tb_ocn_props_dma_done: entry of tag %0d with another function", entry.info.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && entry.info.err |-> entry.info.status != STATUS_OK)
  else $error("tb_ocn_props_dma_done: error entry of tag %0d without a status", entry.info.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && entry.no_b && entry.info.code != XD_OK |-> entry.info.xfer_last)
  else $error("tb_ocn_props_dma_done: terminator of tag %0d not last", entry.info.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && !entry.no_b |-> entry.info.code == XD_OK)
  else $error("tb_ocn_props_dma_done: burst of tag %0d with a terminator code", entry.info.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && chunk_open_r |-> entry.info.tag == chunk_tag_r)
  else
    $error(
        "tb_ocn_props_dma_done: entry of tag %0d inside a chunk of tag %0d",
        entry.info.tag,
        chunk_tag_r
    );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_take |-> slot_aw_r[b_id] && w_seq_r > slot_seq_r[b_id] && (slot_mapped_r[b_id] || !slot_data_r[b_id]))
  else $error("tb_ocn_props_dma_done: B of slot %0d before its address and data", b_id);
endmodule

bind ocn_top tb_ocn_props_dma_done #(
    .FUNCS(FUNCS)
) u_props_dma_done (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .push       (u_dma.u_b2h.trk_valid && u_dma.u_b2h.trk_ready),
    .entry      (u_dma.u_b2h.trk),
    .burst_valid(u_host_wr.i_data_aw_valid),
    .burst      (u_host_wr.i_data_aw),
    .pick       (u_host_wr.pick[0]),
    .pick_slot  (u_host_wr.free_pick),
    .drop_take  (u_host_wr.data_drop_done),
    .drop_slot  (u_host_wr.w_head_r.slot),
    .aw_take    (u_host_wr.o_host_awvalid && u_host_wr.i_host_awready),
    .aw_id      (u_host_wr.o_host_awid),
    .w_last_take(u_host_wr.o_host_wvalid && u_host_wr.i_host_wready && u_host_wr.o_host_wlast),
    .b_take     (u_host_wr.i_host_bvalid && u_host_wr.o_host_bready),
    .b_id       (u_host_wr.i_host_bid),
    .b_resp     (u_host_wr.i_host_bresp),
    .end_take   (u_dma.u_b2h_done.o_end_valid && u_dma.u_b2h_done.i_end_ready),
    .end_out    (u_dma.u_b2h_done.o_end),
    .func_rst   (u_dma.u_b2h_done.i_func_rst)
);
