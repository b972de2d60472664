module fv_dma_done
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
(
    input logic i_clk,

    // b2h pipe: one-beat bursts, each with its track entry, and terminators
    input logic      i_burst_valid,
    input host_req_t i_burst,
    input cend_t     i_burst_info,
    input logic      i_burst_chunk_end,
    input logic      i_term_valid,
    input cend_t     i_term_info,
    input logic      i_w_valid,
    input wr_beat_t  i_w,

    // host write channels
    input logic                 i_host_awready,
    input logic                 i_host_wready,
    input logic                 i_host_bvalid,
    input logic [HOST_ID_W-1:0] i_host_bid,
    input logic [          1:0] i_host_bresp,

    input logic                i_end_ready,
    input logic [NUM_FUNC-1:0] i_func_rst
);

  localparam int FUNCS = NUM_FUNC;
  localparam int SLOTS = HOST_WR_SLOTS;
  localparam int TRACK_DEPTH = 4;
  localparam int TRACK_W = $clog2(TRACK_DEPTH + 1);
  localparam int OWED_W = 4;

  logic i_rst_n;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign i_rst_n = started_r;

  // write port, data client only
  logic                   o_data_aw_ready;
  logic                   o_data_w_ready;
  logic                   data_b_valid;
  logic                   data_b_ready;
  logic                   data_b;
  logic                   o_cqe_aw_ready;
  logic                   o_cqe_w_ready;
  logic                   o_cqe_b_valid;
  logic                   o_cqe_b;
  logic                   o_msix_aw_ready;
  logic                   o_msix_w_ready;
  logic                   o_msix_b_valid;
  logic                   o_msix_b;
  logic                   o_host_awvalid;
  logic   [HOST_ID_W-1:0] o_host_awid;
  haddr_t                 o_host_awaddr;
  logic   [          7:0] o_host_awlen;
  logic   [          2:0] o_host_awsize;
  logic   [          1:0] o_host_awburst;
  func_t                  o_host_awuser;
  logic                   o_host_wvalid;
  data_t                  o_host_wdata;
  strb_t                  o_host_wstrb;
  logic                   o_host_wlast;
  logic                   o_host_bready;
  logic   [    FUNCS-1:0] o_wr_idle;
  logic                   burst_take;

  ocn_host_wr #(
      .FUNCS(FUNCS)
  ) u_host_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_data_aw_valid(i_burst_valid),
      .o_data_aw_ready(o_data_aw_ready),
      .i_data_aw      (i_burst),
      .i_data_w_valid (i_w_valid),
      .o_data_w_ready (o_data_w_ready),
      .i_data_w       (i_w),
      .o_data_b_valid (data_b_valid),
      .i_data_b_ready (data_b_ready),
      .o_data_b       (data_b),
      .i_cqe_aw_valid (1'b0),
      .o_cqe_aw_ready (o_cqe_aw_ready),
      .i_cqe_aw       ('0),
      .i_cqe_w_valid  (1'b0),
      .o_cqe_w_ready  (o_cqe_w_ready),
      .i_cqe_w        ('0),
      .o_cqe_b_valid  (o_cqe_b_valid),
      .i_cqe_b_ready  (1'b1),
      .o_cqe_b        (o_cqe_b),
      .i_msix_aw_valid(1'b0),
      .o_msix_aw_ready(o_msix_aw_ready),
      .i_msix_aw      ('0),
      .i_msix_w_valid (1'b0),
      .o_msix_w_ready (o_msix_w_ready),
      .i_msix_w       ('0),
      .o_msix_b_valid (o_msix_b_valid),
      .i_msix_b_ready (1'b1),
      .o_msix_b       (o_msix_b),
      .o_host_awvalid (o_host_awvalid),
      .i_host_awready (i_host_awready),
      .o_host_awid    (o_host_awid),
      .o_host_awaddr  (o_host_awaddr),
      .o_host_awlen   (o_host_awlen),
      .o_host_awsize  (o_host_awsize),
      .o_host_awburst (o_host_awburst),
      .o_host_awuser  (o_host_awuser),
      .o_host_wvalid  (o_host_wvalid),
      .i_host_wready  (i_host_wready),
      .o_host_wdata   (o_host_wdata),
      .o_host_wstrb   (o_host_wstrb),
      .o_host_wlast   (o_host_wlast),
      .i_host_bvalid  (i_host_bvalid),
      .o_host_bready  (o_host_bready),
      .i_host_bid     (i_host_bid),
      .i_host_bresp   (i_host_bresp),
      // The port never sees a function in reset here, so no write is dropped,
      // because the proof counts each burst's response at the host B channel.
      .i_func_rst     ('0),
      .o_wr_idle      (o_wr_idle)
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

  // track queue of the pipe, one entry per burst in burst order and one per
  // terminator
  track_t track_r[TRACK_DEPTH];
  logic [TRACK_W-1:0] track_count_r;
  logic trk_valid;
  logic trk_ready;
  logic trk_take;
  logic track_push;
  track_t track_in;

  // record of the first error of a transfer, read one cycle after the query
  // as the scheduler's RAM is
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
      .BUF_SIDE(1'b0)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_func_rst      (i_func_rst),
      .i_trk_valid     (trk_valid),
      .o_trk_ready     (trk_ready),
      .i_trk           (track_r[0]),
      .i_b_valid       (data_b_valid),
      .o_b_ready       (data_b_ready),
      .i_b             (data_b),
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
  assign burst_take = i_burst_valid && o_data_aw_ready;
  assign track_push = burst_take || i_term_valid;

  always_comb begin
    track_in = '0;
    if (burst_take) begin
      track_in.chunk_end = i_burst_chunk_end;
      track_in.info = i_burst_info;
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

  // host side: W beats follow AW order, and a B answers a slot whose address
  // and beat were both taken
  logic slot_busy_r[SLOTS];
  logic [3:0] slot_seq_r[SLOTS];
  tag_t slot_tag_r[SLOTS];
  tag_t aw_tag_r[SLOTS];
  logic [3:0] aw_tag_count_r;
  logic [3:0] aw_seq_r;
  logic [3:0] w_seq_r;
  logic host_aw_take;
  logic host_w_take;

  assign host_aw_take = o_host_awvalid && i_host_awready;
  assign host_w_take  = o_host_wvalid && i_host_wready && o_host_wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_tag_count_r <= '0;
      aw_seq_r <= '0;
      w_seq_r <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_busy_r[s] <= 1'b0;
      end
    end else begin
      aw_tag_count_r <= aw_tag_count_r + 4'(burst_take) - 4'(host_aw_take);
      aw_seq_r <= aw_seq_r + 4'(host_aw_take);
      w_seq_r <= w_seq_r + 4'(host_w_take);
      for (int i = 0; i < SLOTS; i++) begin
        if (host_aw_take) begin
          aw_tag_r[i] <= (i + 1 < SLOTS) ? aw_tag_r[i+1] : aw_tag_r[i];
        end
        if (burst_take && 32'(aw_tag_count_r) - 32'(host_aw_take) == i) begin
          aw_tag_r[i] <= i_burst_info.tag;
        end
      end
      if (host_aw_take) begin
        slot_busy_r[o_host_awid] <= 1'b1;
        slot_seq_r[o_host_awid]  <= aw_seq_r;
        slot_tag_r[o_host_awid]  <= (aw_tag_count_r == '0) ? i_burst_info.tag : aw_tag_r[0];
      end
      if (i_host_bvalid) begin
        slot_busy_r[i_host_bid] <= 1'b0;
      end
    end
  end

  assign end_take = end_valid && i_end_ready;

  for (genvar t = 0; t < NUM_TAG; t++) begin : g_tag
    logic push_now;
    logic b_now;
    logic end_now;

    assign push_now = track_push && track_in.info.tag == tag_t'(t);
    assign b_now = i_host_bvalid && slot_tag_r[i_host_bid] == tag_t'(t);
    assign end_now = end_take && end_out.xend.tag == tag_t'(t);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[t] <= 1'b0;
        owed_r[t]   <= '0;
      end else begin
        owed_r[t] <= owed_r[t] + OWED_W'(push_now && burst_take) - OWED_W'(b_now);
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
        if (b_now && i_host_bresp != 2'b00) begin
          b_err_r[t] <= 1'b1;
        end
        if (active_r[t] && i_func_rst[xfer_func_r[t]]) begin
          rst_r[t] <= 1'b1;
        end
      end
    end

    always_comb begin
      if (i_rst_n && end_now) begin
        // the end follows the last entry and every write response of the
        // transfer's data
        assert (active_r[t] && last_r[t]);
        assert (owed_r[t] == '0);
        assert (end_out.func == xfer_func_r[t]);

        // an error response is carried to the transfer's status
        if (b_err_r[t]) begin
          assert (end_out.xend.code == XD_ERROR || end_out.xend.code == XD_ABORT);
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
      if (i_rst_n && track_in.info.tag == tag_t'(t) && (i_burst_valid || i_term_valid)) begin
        assume (!(active_r[t] && last_r[t]));
        assume (!active_r[t] || track_in.info.func == xfer_func_r[t]);
      end
    end
  end

  // the bursts of a chunk are pushed together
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
      assume (!i_burst_valid || i_burst_info.tag == chunk_tag_r);
    end
  end

  // environment
  always_comb begin
    if (!i_rst_n) begin
      assume (!i_burst_valid && !i_term_valid && !i_w_valid && !i_host_bvalid);
    end else begin
      // legal bursts, with room in the track queue
      if (i_burst_valid) begin
        assume (i_burst.length != '0 && i_burst.length <= blen_t'(MAX_BURST_BYTES));
        assume (10'(i_burst.addr[8:0]) + 10'(i_burst.length) <= 10'(MAX_BURST_BYTES));
        assume (32'(i_burst_info.func) < FUNCS);
        assume (i_burst_info.code == XD_OK);
        assume (!i_burst_info.err || i_burst_info.status != STATUS_OK);
        assume (32'(track_count_r) < TRACK_DEPTH);
        assume (!i_term_valid);
      end
      if (i_term_valid) begin
        assume (32'(i_term_info.func) < FUNCS);
        assume (i_term_info.code == XD_OK || i_term_info.xfer_last);
        assume (!i_term_info.err || i_term_info.status != STATUS_OK);
        assume (32'(track_count_r) < TRACK_DEPTH);
      end
      if (i_host_bvalid) begin
        assume (32'(i_host_bid) < SLOTS && slot_busy_r[i_host_bid]);
        assume (w_seq_r - slot_seq_r[i_host_bid] != 4'd0 && w_seq_r - slot_seq_r[i_host_bid] <= 4'd8);
      end
    end
  end

  // beats of the data client: no more than its accepted bursts hold
  logic [7:0] w_owed_r;
  logic [4:0] burst_beats;

  assign burst_beats = 5'((10'(i_burst.addr[4:0]) + 10'(i_burst.length) - 10'd1) >> 5) + 5'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_owed_r <= '0;
    end else begin
      w_owed_r <= w_owed_r + (burst_take ? 8'(burst_beats) : 8'd0)
          - 8'(i_w_valid && o_data_w_ready);
    end
  end

  always_comb begin
    if (i_rst_n && i_w_valid) begin
      assume (w_owed_r != '0);
    end
  end

  // the cases of interest
  always_comb begin
    if (i_rst_n) begin
      cover (end_take && end_out.xend.code == XD_ERROR && b_err_r[end_out.xend.tag]);
      cover (end_take && end_out.xend.code == XD_OK && owed_r[end_out.xend.tag] == '0
          && b_err_r == '0);
      cover (end_take && end_out.xend.code == XD_ERROR && u_dut.mark_valid_r == 1'b0
          && u_dut.recorded != EK_NONE);
      cover (err_mark_valid && b_err_r[err_mark_tag]);
    end
  end

endmodule
