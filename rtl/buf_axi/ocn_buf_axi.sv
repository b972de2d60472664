module ocn_buf_axi
  import ocn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // b2h buffer reads
    input  logic     i_buf_rd_valid,
    output logic     o_buf_rd_ready,
    input  buf_req_t i_buf_rd,
    output logic     o_buf_rdata_valid,
    input  logic     i_buf_rdata_ready,
    output rd_beat_t o_buf_rdata,

    // h2b buffer writes
    input  logic     i_buf_wr_valid,
    output logic     o_buf_wr_ready,
    input  buf_req_t i_buf_wr,
    input  logic     i_buf_wdata_valid,
    output logic     o_buf_wdata_ready,
    input  wr_beat_t i_buf_wdata,
    output logic     o_buf_b_valid,
    input  logic     i_buf_b_ready,
    output logic     o_buf_b,

    // buffer write channels
    output logic                  o_buf_awvalid,
    input  logic                  i_buf_awready,
    output logic   [BUF_ID_W-1:0] o_buf_awid,
    output baddr_t                o_buf_awaddr,
    output logic   [         7:0] o_buf_awlen,
    output logic   [         2:0] o_buf_awsize,
    output logic   [         1:0] o_buf_awburst,
    output logic                  o_buf_wvalid,
    input  logic                  i_buf_wready,
    output data_t                 o_buf_wdata,
    output strb_t                 o_buf_wstrb,
    output logic                  o_buf_wlast,
    input  logic                  i_buf_bvalid,
    output logic                  o_buf_bready,
    input  logic   [BUF_ID_W-1:0] i_buf_bid,
    input  logic   [         1:0] i_buf_bresp,

    // buffer read channels
    output logic                  o_buf_arvalid,
    input  logic                  i_buf_arready,
    output logic   [BUF_ID_W-1:0] o_buf_arid,
    output baddr_t                o_buf_araddr,
    output logic   [         7:0] o_buf_arlen,
    output logic   [         2:0] o_buf_arsize,
    output logic   [         1:0] o_buf_arburst,
    input  logic                  i_buf_rvalid,
    output logic                  o_buf_rready,
    input  logic   [BUF_ID_W-1:0] i_buf_rid,
    input  data_t                 i_buf_rdata,
    input  logic   [         1:0] i_buf_rresp,
    input  logic                  i_buf_rlast
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int BURST_BEATS = 16;
  localparam int BEAT_W = $clog2(BURST_BEATS);
  localparam int PAGE_SHIFT = 12;

  // Read data lands in a ring of beats reserved in request order. A burst is
  // named by the ring index of its first beat, so IDs stay unique while the
  // ring is smaller than the ID space.
  localparam int RING = 2 ** BUF_ID_W;
  localparam int RING_W = BUF_ID_W;
  localparam int RING_CNT_W = RING_W + 1;
  localparam int WR_SLOTS = 2 ** BUF_ID_W;
  localparam int WR_SLOT_W = BUF_ID_W;
  localparam int WR_CNT_W = WR_SLOT_W + 1;
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int W_ORDER_DEPTH = 8;

  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'(BEAT_SHIFT);

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [RING_W-1:0] ring_idx_t;
  typedef logic [WR_SLOT_W-1:0] wr_slot_t;

  typedef struct packed {
    logic [BUF_ID_W-1:0] id;
    baddr_t              addr;
    beat_t               len;
  } ax_t;

  typedef struct packed {
    logic  err;
    data_t data;
  } ring_word_t;

  typedef struct packed {
    beat_t len;
    logic  final_burst;
  } w_order_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } w_t;

  // read bursts
  logic                                     rd_burst_valid;
  logic                                     rd_burst_ready;
  baddr_t                                   rd_burst_addr;
  beat_t                                    rd_burst_len;
  logic                                     rd_burst_final;
  logic                                     rd_issue;
  ring_idx_t                                ring_tail_r;
  ring_idx_t                                ring_head_r;
  logic       [             RING_CNT_W-1:0] ring_free_r;
  logic       [                   RING-1:0] id_busy_r;
  logic       [                   RING-1:0] ring_valid_r;
  logic       [                   RING-1:0] ring_last_r;
  logic       [                   RING-1:0] ring_valid_set;
  logic       [                   RING-1:0] ring_last_set;
  logic                                     ar_in_ready;
  ax_t                                      ar_in;
  logic                                     ar_out_valid;
  ax_t                                      ar_out;

  // read data
  logic                                     r_valid_r;
  logic       [               BUF_ID_W-1:0] r_id_r;
  data_t                                    r_data_r;
  logic                                     r_err_r;
  logic                                     r_last_r;
  beat_t                                    rcv_beat_r     [RING];
  ring_idx_t                                r_idx;
  ring_word_t                               r_word;
  ring_word_t                               ring_rd_word;
  logic                                     deliver;
  logic                                     credit;
  logic                                     pending_r;
  logic                                     pending_last_r;
  logic       [            OUT_COUNT_W-1:0] out_count;
  logic                                     out_in_ready;
  logic                                     rd_out_valid;
  rd_beat_t                                 out_in;

  // write bursts
  logic                                     wr_burst_valid;
  logic                                     wr_burst_ready;
  baddr_t                                   wr_burst_addr;
  beat_t                                    wr_burst_len;
  logic                                     wr_burst_final;
  logic                                     wr_issue;
  wr_slot_t                                 wr_head_r;
  wr_slot_t                                 wr_tail_r;
  logic       [               WR_CNT_W-1:0] wr_count_r;
  logic       [               WR_SLOTS-1:0] wr_final_r;
  logic       [               WR_SLOTS-1:0] wr_done_r;
  logic       [               WR_SLOTS-1:0] wr_err_r;
  logic                                     aw_in_ready;
  ax_t                                      aw_in;
  logic                                     aw_out_valid;
  ax_t                                      aw_out;
  logic                                     w_order_ready;
  logic                                     w_order_valid;
  w_order_t                                 w_order_in;
  w_order_t                                 w_order_head;
  logic                                     w_order_pop;
  logic       [$clog2(W_ORDER_DEPTH+1)-1:0] w_order_count;
  beat_t                                    w_beat_r;
  logic                                     w_in_ready;
  logic                                     w_push;
  w_t                                       w_in;
  logic                                     w_out_valid;
  w_t                                       w_out;

  // write responses
  logic                                     b_valid_r;
  logic       [               BUF_ID_W-1:0] b_id_r;
  logic                                     b_err_r;
  logic                                     retire;
  logic                                     acc_err_r;
  logic                                     b_out_valid_r;
  logic                                     b_out_err_r;
  logic                                     running_r;

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // read requests into bursts
  ocn_buf_split #(
      .BURST_BEATS(BURST_BEATS)
  ) u_rd_split (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_buf_rd_valid),
      .o_req_ready  (o_buf_rd_ready),
      .i_req        (i_buf_rd),
      .o_burst_valid(rd_burst_valid),
      .i_burst_ready(rd_burst_ready),
      .o_burst_addr (rd_burst_addr),
      .o_burst_len  (rd_burst_len),
      .o_burst_final(rd_burst_final)
  );

  // a burst needs its beats in the ring and its ID back from the last user
  assign rd_burst_ready = ar_in_ready && !id_busy_r[ring_tail_r] &&
      ring_free_r > RING_CNT_W'(rd_burst_len);
  assign rd_issue = rd_burst_valid && rd_burst_ready;

  assign ar_in.id = ring_tail_r;
  assign ar_in.addr = rd_burst_addr;
  assign ar_in.len = rd_burst_len;

  ocn_skid #(
      .WIDTH($bits(ax_t))
  ) u_ar (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (rd_issue),
      .o_in_ready (ar_in_ready),
      .i_in_data  (ar_in),
      .o_out_valid(ar_out_valid),
      .i_out_ready(i_buf_arready),
      .o_out_data (ar_out)
  );

  assign o_buf_arvalid = ar_out_valid;
  assign o_buf_arid = ar_out.id;
  assign o_buf_araddr = ar_out.addr;
  assign o_buf_arlen = 8'(ar_out.len);
  assign o_buf_arsize = AXI_SIZE_BEAT;
  assign o_buf_arburst = AXI_INCR;

  // ring pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_tail_r <= '0;
      ring_head_r <= '0;
      ring_free_r <= RING_CNT_W'(RING);
    end else begin
      if (rd_issue) begin
        ring_tail_r <= ring_tail_r + RING_W'(rd_burst_len) + 1'b1;
      end
      if (deliver) begin
        ring_head_r <= ring_head_r + 1'b1;
      end
      ring_free_r <= ring_free_r + RING_CNT_W'(deliver)
          - (rd_issue ? RING_CNT_W'(rd_burst_len) + 1'b1 : '0);
    end
  end

  // read data into the ring
  assign o_buf_rready = running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_buf_rvalid && o_buf_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    r_id_r   <= i_buf_rid;
    r_data_r <= i_buf_rdata;
    r_err_r  <= i_buf_rresp != AXI_OKAY;
    r_last_r <= i_buf_rlast;
  end

  assign r_idx = ring_idx_t'(r_id_r) + ring_idx_t'(rcv_beat_r[r_id_r]);
  assign r_word.err = r_err_r;
  assign r_word.data = r_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < RING; id++) begin
        rcv_beat_r[id] <= '0;
      end
    end else if (r_valid_r) begin
      rcv_beat_r[r_id_r] <= r_last_r ? '0 : rcv_beat_r[r_id_r] + 1'b1;
    end
  end

  always_comb begin
    ring_valid_set = '0;
    if (r_valid_r) begin
      ring_valid_set[r_idx] = 1'b1;
    end
    ring_last_set = '0;
    if (rd_issue && rd_burst_final) begin
      ring_last_set[ring_tail_r+RING_W'(rd_burst_len)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_busy_r    <= '0;
      ring_valid_r <= '0;
      ring_last_r  <= '0;
    end else begin
      for (int id = 0; id < RING; id++) begin
        if (rd_issue && ring_tail_r == ring_idx_t'(id)) begin
          id_busy_r[id] <= 1'b1;
        end else if (r_valid_r && r_last_r && r_id_r == ring_idx_t'(id)) begin
          id_busy_r[id] <= 1'b0;
        end
        if (ring_valid_set[id]) begin
          ring_valid_r[id] <= 1'b1;
        end else if (deliver && ring_head_r == ring_idx_t'(id)) begin
          ring_valid_r[id] <= 1'b0;
        end
        if (ring_last_set[id]) begin
          ring_last_r[id] <= 1'b1;
        end else if (deliver && ring_head_r == ring_idx_t'(id)) begin
          ring_last_r[id] <= 1'b0;
        end
      end
    end
  end

  ocn_ram_1r1w #(
      .WIDTH($bits(ring_word_t)),
      .DEPTH(RING)
  ) u_ring (
      .i_clk    (i_clk),
      .i_wr_en  (r_valid_r),
      .i_wr_addr(r_idx),
      .i_wr_data(r_word),
      .i_rd_en  (deliver),
      .i_rd_addr(ring_head_r),
      .o_rd_data(ring_rd_word)
  );

  // beats leave the ring in order
  assign credit  = out_count + OUT_COUNT_W'(pending_r) < OUT_COUNT_W'(OUT_DEPTH);
  assign deliver = ring_valid_r[ring_head_r] && credit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= deliver;
    end
  end

  always_ff @(posedge i_clk) begin
    if (deliver) begin
      pending_last_r <= ring_last_r[ring_head_r];
    end
  end

  assign out_in.data = ring_rd_word.data;
  assign out_in.err  = ring_rd_word.err;
  assign out_in.last = pending_last_r;

  ocn_fifo #(
      .WIDTH($bits(rd_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_rd_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (pending_r),
      .o_in_ready (out_in_ready),
      .i_in_data  (out_in),
      .o_out_valid(rd_out_valid),
      .i_out_ready(i_buf_rdata_ready),
      .o_out_data (o_buf_rdata),
      .o_count    (out_count)
  );

  assign o_buf_rdata_valid = rd_out_valid;

  // write requests into bursts
  ocn_buf_split #(
      .BURST_BEATS(BURST_BEATS)
  ) u_wr_split (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_buf_wr_valid),
      .o_req_ready  (o_buf_wr_ready),
      .i_req        (i_buf_wr),
      .o_burst_valid(wr_burst_valid),
      .i_burst_ready(wr_burst_ready),
      .o_burst_addr (wr_burst_addr),
      .o_burst_len  (wr_burst_len),
      .o_burst_final(wr_burst_final)
  );

  assign wr_burst_ready = aw_in_ready && w_order_ready && wr_count_r != WR_CNT_W'(WR_SLOTS);
  assign wr_issue = wr_burst_valid && wr_burst_ready;

  assign aw_in.id = wr_head_r;
  assign aw_in.addr = wr_burst_addr;
  assign aw_in.len = wr_burst_len;

  ocn_skid #(
      .WIDTH($bits(ax_t))
  ) u_aw (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (wr_issue),
      .o_in_ready (aw_in_ready),
      .i_in_data  (aw_in),
      .o_out_valid(aw_out_valid),
      .i_out_ready(i_buf_awready),
      .o_out_data (aw_out)
  );

  assign o_buf_awvalid = aw_out_valid;
  assign o_buf_awid = aw_out.id;
  assign o_buf_awaddr = aw_out.addr;
  assign o_buf_awlen = 8'(aw_out.len);
  assign o_buf_awsize = AXI_SIZE_BEAT;
  assign o_buf_awburst = AXI_INCR;

  // write slots are a ring, retired in issue order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_head_r  <= '0;
      wr_tail_r  <= '0;
      wr_count_r <= '0;
    end else begin
      if (wr_issue) begin
        wr_head_r <= wr_head_r + 1'b1;
      end
      if (retire) begin
        wr_tail_r <= wr_tail_r + 1'b1;
      end
      if (wr_issue && !retire) begin
        wr_count_r <= wr_count_r + 1'b1;
      end else if (retire && !wr_issue) begin
        wr_count_r <= wr_count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_issue) begin
      wr_final_r[wr_head_r] <= wr_burst_final;
    end
  end

  // w beats cut into the bursts
  assign w_order_in.len = wr_burst_len;
  assign w_order_in.final_burst = wr_burst_final;

  ocn_fifo #(
      .WIDTH($bits(w_order_t)),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (wr_issue),
      .o_in_ready (w_order_ready),
      .i_in_data  (w_order_in),
      .o_out_valid(w_order_valid),
      .i_out_ready(w_order_pop),
      .o_out_data (w_order_head),
      .o_count    (w_order_count)
  );

  assign o_buf_wdata_ready = w_order_valid && w_in_ready;
  assign w_push = i_buf_wdata_valid && o_buf_wdata_ready;
  assign w_order_pop = w_push && w_beat_r == w_order_head.len;
  assign w_in.data = i_buf_wdata.data;
  assign w_in.strb = i_buf_wdata.strb;
  assign w_in.last = w_beat_r == w_order_head.len;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (w_order_pop) begin
      w_beat_r <= '0;
    end else if (w_push) begin
      w_beat_r <= w_beat_r + 1'b1;
    end
  end

  ocn_skid #(
      .WIDTH($bits(w_t))
  ) u_w (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (w_push),
      .o_in_ready (w_in_ready),
      .i_in_data  (w_in),
      .o_out_valid(w_out_valid),
      .i_out_ready(i_buf_wready),
      .o_out_data (w_out)
  );

  assign o_buf_wvalid = w_out_valid;
  assign o_buf_wdata  = w_out.data;
  assign o_buf_wstrb  = w_out.strb;
  assign o_buf_wlast  = w_out.last;

  // write responses
  assign o_buf_bready = running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_buf_bvalid && o_buf_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    b_id_r  <= i_buf_bid;
    b_err_r <= i_buf_bresp != AXI_OKAY;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_done_r <= '0;
    end else begin
      for (int slot = 0; slot < WR_SLOTS; slot++) begin
        if (b_valid_r && b_id_r == wr_slot_t'(slot)) begin
          wr_done_r[slot] <= 1'b1;
        end else if (retire && wr_tail_r == wr_slot_t'(slot)) begin
          wr_done_r[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      wr_err_r[b_id_r] <= b_err_r;
    end
  end

  // one response per request, failed if any of its bursts failed
  assign retire = wr_done_r[wr_tail_r] && (!wr_final_r[wr_tail_r] || !b_out_valid_r || i_buf_b_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_err_r     <= 1'b0;
      b_out_valid_r <= 1'b0;
    end else begin
      if (retire) begin
        acc_err_r <= !wr_final_r[wr_tail_r] && (acc_err_r || wr_err_r[wr_tail_r]);
      end
      if (retire && wr_final_r[wr_tail_r]) begin
        b_out_valid_r <= 1'b1;
      end else if (i_buf_b_ready) begin
        b_out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire && wr_final_r[wr_tail_r]) begin
      b_out_err_r <= acc_err_r || wr_err_r[wr_tail_r];
    end
  end

  assign o_buf_b_valid = b_out_valid_r;
  assign o_buf_b = b_out_err_r;

`ifndef SYNTHESIS
  // ar and aw channels
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_buf_arvalid && !i_buf_arready |=> o_buf_arvalid && $stable(
      {o_buf_arid, o_buf_araddr, o_buf_arlen, o_buf_arsize, o_buf_arburst}
  ))
  else $error("ocn_buf_axi: AR changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_buf_awvalid && !i_buf_awready |=> o_buf_awvalid && $stable(
      {o_buf_awid, o_buf_awaddr, o_buf_awlen, o_buf_awsize, o_buf_awburst}
  ))
  else $error("ocn_buf_axi: AW changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_buf_wvalid && !i_buf_wready |=> o_buf_wvalid && $stable(
      {o_buf_wdata, o_buf_wstrb, o_buf_wlast}
  ))
  else $error("ocn_buf_axi: W changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_buf_arvalid |-> o_buf_arburst == AXI_INCR && o_buf_arsize == AXI_SIZE_BEAT &&
      o_buf_araddr[BEAT_SHIFT-1:0] == '0 &&
      {1'b0, o_buf_araddr[PAGE_SHIFT-1:BEAT_SHIFT]} + (PAGE_SHIFT - BEAT_SHIFT + 1)'(o_buf_arlen) <
      (PAGE_SHIFT - BEAT_SHIFT + 1)'(2 ** (PAGE_SHIFT - BEAT_SHIFT)))
  else $error("ocn_buf_axi: AR burst crosses 4 KB");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_buf_awvalid |-> o_buf_awburst == AXI_INCR && o_buf_awsize == AXI_SIZE_BEAT &&
      o_buf_awaddr[BEAT_SHIFT-1:0] == '0 &&
      {1'b0, o_buf_awaddr[PAGE_SHIFT-1:BEAT_SHIFT]} + (PAGE_SHIFT - BEAT_SHIFT + 1)'(o_buf_awlen) <
      (PAGE_SHIFT - BEAT_SHIFT + 1)'(2 ** (PAGE_SHIFT - BEAT_SHIFT)))
  else $error("ocn_buf_axi: AW burst crosses 4 KB");

  // read ring
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> id_busy_r[r_id_r])
  else $error("ocn_buf_axi: R beat for an ID not outstanding");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> !ring_valid_r[r_idx])
  else $error("ocn_buf_axi: R beat overwrites an undelivered beat");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_free_r <= RING_CNT_W'(RING))
  else $error("ocn_buf_axi: ring count out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> out_in_ready)
  else $error("ocn_buf_axi: read output overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_buf_rdata_valid && !i_buf_rdata_ready |=> o_buf_rdata_valid && $stable(
      o_buf_rdata
  ))
  else $error("ocn_buf_axi: read beat changed while stalled");

  // write side
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_push |-> i_buf_wdata.last == (w_order_head.final_burst && w_in.last))
  else $error("ocn_buf_axi: write beat last does not match its request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(w_order_count) <= W_ORDER_DEPTH)
  else $error("ocn_buf_axi: w order overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r |-> !wr_done_r[b_id_r] && (WR_CNT_W'(wr_slot_t'(b_id_r - wr_tail_r)) < wr_count_r))
  else $error("ocn_buf_axi: B for a slot not outstanding");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_buf_b_valid && !i_buf_b_ready |=> o_buf_b_valid && $stable(
      o_buf_b
  ))
  else $error("ocn_buf_axi: write response changed while stalled");
`endif

endmodule
