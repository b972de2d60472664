module fv_dma_done_buf
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
(
    input logic i_clk,

    // h2b pipe: buffer write requests, each with its track entry, and terminators
    input logic     i_req_valid,
    input buf_req_t i_req,
    input cend_t    i_req_info,
    input logic     i_req_chunk_end,
    input logic     i_term_valid,
    input cend_t    i_term_info,
    input logic     i_w_valid,

    // buffer write channels
    input logic                i_buf_awready,
    input logic                i_buf_wready,
    input logic                i_buf_bvalid,
    input logic [BUF_ID_W-1:0] i_buf_bid,
    input logic [         1:0] i_buf_bresp,

    input logic                i_end_ready,
    input logic [NUM_FUNC-1:0] i_func_rst
);

  localparam int FUNCS = NUM_FUNC;
  localparam int IDS = 2 ** BUF_ID_W;
  localparam int TRACK_DEPTH = 4;
  localparam int TRACK_W = $clog2(TRACK_DEPTH + 1);
  localparam int BURSTS = 2 * TRACK_DEPTH;
  localparam int BURST_CNT_W = $clog2(BURSTS + 1);
  localparam int OWED_W = 4;
  localparam int MAX_REQ_BYTES = 64;

  logic i_rst_n;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign i_rst_n = started_r;

  // buffer port, write side only
  logic                    req_ready;
  logic                    buf_b_valid;
  logic                    buf_b_ready;
  logic                    buf_b;
  logic                    buf_wdata_ready;
  wr_beat_t                wdata;
  logic                    o_buf_rd_ready;
  logic                    o_buf_rdata_valid;
  rd_beat_t                o_buf_rdata;
  logic                    o_buf_awvalid;
  logic     [BUF_ID_W-1:0] o_buf_awid;
  baddr_t                  o_buf_awaddr;
  logic     [         7:0] o_buf_awlen;
  logic     [         2:0] o_buf_awsize;
  logic     [         1:0] o_buf_awburst;
  logic                    o_buf_wvalid;
  data_t                   o_buf_wdata;
  strb_t                   o_buf_wstrb;
  logic                    o_buf_wlast;
  logic                    o_buf_bready;
  logic                    o_buf_arvalid;
  logic     [BUF_ID_W-1:0] o_buf_arid;
  baddr_t                  o_buf_araddr;
  logic     [         7:0] o_buf_arlen;
  logic     [         2:0] o_buf_arsize;
  logic     [         1:0] o_buf_arburst;
  logic                    o_buf_rready;
  logic                    req_take;

  assign wdata = '0;

  ocn_buf_axi u_buf_axi (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_buf_rd_valid   (1'b0),
      .o_buf_rd_ready   (o_buf_rd_ready),
      .i_buf_rd         ('0),
      .o_buf_rdata_valid(o_buf_rdata_valid),
      .i_buf_rdata_ready(1'b1),
      .o_buf_rdata      (o_buf_rdata),
      .i_buf_wr_valid   (i_req_valid),
      .o_buf_wr_ready   (req_ready),
      .i_buf_wr         (i_req),
      .i_buf_wdata_valid(i_w_valid),
      .o_buf_wdata_ready(buf_wdata_ready),
      .i_buf_wdata      (wdata),
      .o_buf_b_valid    (buf_b_valid),
      .i_buf_b_ready    (buf_b_ready),
      .o_buf_b          (buf_b),
      .o_buf_awvalid    (o_buf_awvalid),
      .i_buf_awready    (i_buf_awready),
      .o_buf_awid       (o_buf_awid),
      .o_buf_awaddr     (o_buf_awaddr),
      .o_buf_awlen      (o_buf_awlen),
      .o_buf_awsize     (o_buf_awsize),
      .o_buf_awburst    (o_buf_awburst),
      .o_buf_wvalid     (o_buf_wvalid),
      .i_buf_wready     (i_buf_wready),
      .o_buf_wdata      (o_buf_wdata),
      .o_buf_wstrb      (o_buf_wstrb),
      .o_buf_wlast      (o_buf_wlast),
      .i_buf_bvalid     (i_buf_bvalid),
      .o_buf_bready     (o_buf_bready),
      .i_buf_bid        (i_buf_bid),
      .i_buf_bresp      (i_buf_bresp),
      .o_buf_arvalid    (o_buf_arvalid),
      .i_buf_arready    (1'b0),
      .o_buf_arid       (o_buf_arid),
      .o_buf_araddr     (o_buf_araddr),
      .o_buf_arlen      (o_buf_arlen),
      .o_buf_arsize     (o_buf_arsize),
      .o_buf_arburst    (o_buf_arburst),
      .i_buf_rvalid     (1'b0),
      .o_buf_rready     (o_buf_rready),
      .i_buf_rid        ('0),
      .i_buf_rdata      ('0),
      .i_buf_rresp      ('0),
      .i_buf_rlast      (1'b0)
  );

  // per transfer
  logic [NUM_TAG-1:0] active_r;
  logic [NUM_TAG-1:0] last_r;
  logic [NUM_TAG-1:0] b_err_r;
  logic [NUM_TAG-1:0] pipe_err_r;
  logic [NUM_TAG-1:0] rst_r;
  logic [OWED_W-1:0] owed_r[NUM_TAG];
  func_t xfer_func_r[NUM_TAG];
  logic end_take;

  // track queue of the pipe, one entry per request in request order and one
  // per terminator
  track_t track_r[TRACK_DEPTH];
  logic [TRACK_W-1:0] track_count_r;
  logic trk_valid;
  logic trk_ready;
  logic trk_take;
  logic track_push;
  track_t track_in;

  // record of the first error of a transfer, read one cycle after the query
  logic err_q_valid;
  tag_t err_q_tag;
  err_kind_e err_q_kind_r;
  logic err_mark_valid;
  tag_t err_mark_tag;
  err_kind_e err_mark_kind;
  err_kind_e record_r[NUM_TAG];

  logic end_valid;
  xend_t end_out;

  ocn_dma_done #(
      .FUNCS   (FUNCS),
      .BUF_SIDE(1'b1)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_func_rst      (i_func_rst),
      .i_trk_valid     (trk_valid),
      .o_trk_ready     (trk_ready),
      .i_trk           (track_r[0]),
      .i_b_valid       (buf_b_valid),
      .o_b_ready       (buf_b_ready),
      .i_b             (buf_b),
      .o_err_q_valid   (err_q_valid),
      .o_err_q_tag     (err_q_tag),
      .i_err_q_kind    (err_q_kind_r),
      .o_err_mark_valid(err_mark_valid),
      .o_err_mark_tag  (err_mark_tag),
      .o_err_mark_kind (err_mark_kind),
      .o_end_valid     (end_valid),
      .i_end_ready     (i_end_ready),
      .o_end           (end_out)
  );

  assign trk_valid  = track_count_r != '0;
  assign trk_take   = trk_valid && trk_ready;
  assign req_take   = i_req_valid && req_ready;
  assign track_push = req_take || i_term_valid;

  always_comb begin
    track_in = '0;
    if (req_take) begin
      track_in.chunk_end = i_req_chunk_end;
      track_in.info = i_req_info;
    end else begin
      track_in.no_b = 1'b1;
      track_in.chunk_end = 1'b1;
      track_in.info = i_term_info;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_count_r <= '0;
    end else begin
      track_count_r <= track_count_r + TRACK_W'(track_push) - TRACK_W'(trk_take);
    end
    for (int i = 0; i < TRACK_DEPTH; i++) begin
      if (trk_take) begin
        track_r[i] <= (i + 1 < TRACK_DEPTH) ? track_r[i+1] : track_r[i];
      end
      if (track_push && 32'(track_count_r) - 32'(trk_take) == i) begin
        track_r[i] <= track_in;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_q_valid) begin
      err_q_kind_r <= record_r[err_q_tag];
    end
    if (err_mark_valid) begin
      record_r[err_mark_tag] <= err_mark_kind;
    end
    if (track_push && !active_r[track_in.info.tag]) begin
      record_r[track_in.info.tag] <= EK_NONE;
    end
  end

  // A request is cut into one or two bursts at the 16-beat boundary. The
  // bursts take the buffer's AW in request order, and each B answers one
  // burst whose address and last beat were both taken.
  logic [1:0] req_bursts;
  logic [7:0] req_end_beat;
  tag_t burst_tag_r[BURSTS];
  logic [BURST_CNT_W-1:0] burst_count_r;
  logic slot_busy_r[IDS];
  logic [3:0] slot_seq_r[IDS];
  tag_t slot_tag_r[IDS];
  logic [3:0] aw_seq_r;
  logic [3:0] w_seq_r;
  logic buf_aw_take;
  logic buf_w_take;

  assign req_end_beat = 8'(i_req.addr[8:5]) + ((8'(i_req.addr[4:0]) + 8'(i_req.length) - 8'd1) >> 5);
  assign req_bursts = (req_end_beat >= 8'd16) ? 2'd2 : 2'd1;
  assign buf_aw_take = o_buf_awvalid && i_buf_awready;
  assign buf_w_take = o_buf_wvalid && i_buf_wready && o_buf_wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_count_r <= '0;
      aw_seq_r <= '0;
      w_seq_r <= '0;
      for (int s = 0; s < IDS; s++) begin
        slot_busy_r[s] <= 1'b0;
      end
    end else begin
      burst_count_r <= burst_count_r + (req_take ? BURST_CNT_W'(req_bursts) : '0)
          - BURST_CNT_W'(buf_aw_take);
      aw_seq_r <= aw_seq_r + 4'(buf_aw_take);
      w_seq_r <= w_seq_r + 4'(buf_w_take);
      for (int i = 0; i < BURSTS; i++) begin
        if (buf_aw_take) begin
          burst_tag_r[i] <= (i + 1 < BURSTS) ? burst_tag_r[i+1] : burst_tag_r[i];
        end
        if (req_take && 32'(burst_count_r) - 32'(buf_aw_take) == i) begin
          burst_tag_r[i] <= i_req_info.tag;
        end
        if (req_take && req_bursts == 2'd2 && 32'(burst_count_r) - 32'(buf_aw_take) + 1 == i) begin
          burst_tag_r[i] <= i_req_info.tag;
        end
      end
      if (buf_aw_take) begin
        slot_busy_r[o_buf_awid] <= 1'b1;
        slot_seq_r[o_buf_awid]  <= aw_seq_r;
        slot_tag_r[o_buf_awid]  <= burst_tag_r[0];
      end
      if (i_buf_bvalid) begin
        slot_busy_r[i_buf_bid] <= 1'b0;
      end
    end
  end

  assign end_take = end_valid && i_end_ready;

  for (genvar t = 0; t < NUM_TAG; t++) begin : g_tag
    logic push_now;
    logic b_now;
    logic end_now;
    logic [OWED_W-1:0] add;

    assign push_now = track_push && track_in.info.tag == tag_t'(t);
    assign b_now = i_buf_bvalid && slot_tag_r[i_buf_bid] == tag_t'(t);
    assign end_now = end_take && end_out.xend.tag == tag_t'(t);
    assign add = (push_now && req_take) ? OWED_W'(req_bursts) : '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[t] <= 1'b0;
        owed_r[t]   <= '0;
      end else begin
        owed_r[t] <= owed_r[t] + add - OWED_W'(b_now);
        if (push_now) begin
          active_r[t] <= 1'b1;
        end else if (end_now) begin
          active_r[t] <= 1'b0;
        end
      end
      if (push_now && !active_r[t]) begin
        last_r[t] <= track_in.info.xfer_last && track_in.chunk_end;
        b_err_r[t] <= 1'b0;
        pipe_err_r[t] <= track_in.info.err || track_in.info.code != XD_OK;
        rst_r[t] <= i_func_rst[track_in.info.func];
        xfer_func_r[t] <= track_in.info.func;
      end else begin
        if (push_now) begin
          last_r[t] <= last_r[t] || (track_in.info.xfer_last && track_in.chunk_end);
          pipe_err_r[t] <= pipe_err_r[t] || track_in.info.err || track_in.info.code != XD_OK;
        end
        if (b_now && i_buf_bresp != 2'b00) begin
          b_err_r[t] <= 1'b1;
        end
        if (active_r[t] && i_func_rst[xfer_func_r[t]]) begin
          rst_r[t] <= 1'b1;
        end
      end
    end

    always_comb begin
      if (i_rst_n && end_now) begin
        // the end follows the last entry and the buffer's write response to
        // every burst of the transfer
        assert (active_r[t] && last_r[t]);
        assert (owed_r[t] == '0);
        assert (end_out.func == xfer_func_r[t]);

        // an error response is carried to the transfer's status
        if (b_err_r[t]) begin
          assert (end_out.xend.code == XD_ERROR || end_out.xend.code == XD_ABORT);
        end
        if (b_err_r[t] && !pipe_err_r[t] && !rst_r[t] && !i_func_rst[xfer_func_r[t]]) begin
          assert (end_out.xend.status == mk_status(SCT_GENERIC, SC_INTERNAL_ERROR));
        end
        if (end_out.xend.code == XD_ERROR) begin
          assert (end_out.xend.status != STATUS_OK);
        end
        if (!b_err_r[t] && !pipe_err_r[t] && !rst_r[t] && !i_func_rst[xfer_func_r[t]]) begin
          assert (end_out.xend.code == XD_OK);
        end
      end
    end

    // the pipe sends no entry of a transfer after its last, and keeps the
    // transfer's function
    always_comb begin
      if (i_rst_n && track_in.info.tag == tag_t'(t) && (i_req_valid || i_term_valid)) begin
        assume (!(active_r[t] && last_r[t]));
        assume (!active_r[t] || track_in.info.func == xfer_func_r[t]);
      end
    end
  end

  // the requests of a chunk are pushed together
  logic chunk_open_r;
  tag_t chunk_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_open_r <= 1'b0;
    end else if (track_push) begin
      chunk_open_r <= !track_in.chunk_end;
      chunk_tag_r  <= track_in.info.tag;
    end
  end

  always_comb begin
    if (i_rst_n && chunk_open_r) begin
      assume (!i_term_valid || i_term_info.tag == chunk_tag_r);
      assume (!i_req_valid || i_req_info.tag == chunk_tag_r);
    end
  end

  // environment
  always_comb begin
    if (!i_rst_n) begin
      assume (!i_req_valid && !i_term_valid && !i_w_valid && !i_buf_bvalid);
    end else begin
      // short requests, so that one crosses at most one 16-beat boundary, with
      // room in the track queue
      if (i_req_valid) begin
        assume (i_req.length != '0 && 32'(i_req.length) <= MAX_REQ_BYTES);
        assume (32'(i_req_info.func) < FUNCS);
        assume (i_req_info.code == XD_OK);
        assume (!i_req_info.err || i_req_info.status != STATUS_OK);
        assume (32'(track_count_r) < TRACK_DEPTH);
        assume (!i_term_valid);
      end
      if (i_term_valid) begin
        assume (32'(i_term_info.func) < FUNCS);
        assume (i_term_info.code == XD_OK || i_term_info.xfer_last);
        assume (!i_term_info.err || i_term_info.status != STATUS_OK);
        assume (32'(track_count_r) < TRACK_DEPTH);
      end
      if (i_buf_bvalid) begin
        assume (slot_busy_r[i_buf_bid]);
        assume (w_seq_r - slot_seq_r[i_buf_bid] != 4'd0 && w_seq_r - slot_seq_r[i_buf_bid] <= 4'd8);
      end
    end
  end

  // the cases of interest
  always_comb begin
    if (i_rst_n) begin
      cover (end_take && end_out.xend.code == XD_ERROR && b_err_r[end_out.xend.tag]
          && !pipe_err_r[end_out.xend.tag]);
      cover (end_take && end_out.xend.code == XD_OK && owed_r[end_out.xend.tag] == '0
          && b_err_r == '0 && u_buf_axi.wr_count_r != '0);
      cover (buf_aw_take && burst_count_r > BURST_CNT_W'(1) && burst_tag_r[0] == burst_tag_r[1]);
      cover (err_mark_valid && b_err_r[err_mark_tag]);
    end
  end

endmodule
