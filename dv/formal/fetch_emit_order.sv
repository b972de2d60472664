module fv_fetch_emit_order
  import ocn_pkg::*;
  import ocn_sqe_fetch_pkg::*;
#(
    parameter int READS_MAX = 3
) (
    input logic i_clk,

    input logic      i_entry_valid,
    input sqm_kind_e i_entry_kind,
    input qidx_t     i_entry_qidx,
    input fcnt_t     i_entry_count,
    input logic      i_entry_wrap,

    input logic     i_fetch_rdata_valid,
    input rd_beat_t i_fetch_rdata,

    input logic i_sqe_ready,
    input logic i_sq_head_ready
);

  localparam int COUNT_W = 6;

  logic rst_n = 1'b0;
  fetch_entry_t i_entry;

  // Only the fields that steer the order are free. A read of a wrapping
  // entry ends exactly at the wrap point.
  always_comb begin
    i_entry = '0;
    i_entry.kind = i_entry_kind;
    i_entry.qidx = i_entry_qidx;
    i_entry.count = i_entry_count;
    i_entry.size_m1 = i_entry_wrap ? qptr_t'(i_entry_count) - 1'b1 : '1;
  end

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  logic entry_ready;
  logic rdata_ready;
  logic sqe_valid;
  sqe_msg_t sqe;
  logic sq_head_valid;
  sq_head_t sq_head;
  logic read_done_valid;
  func_t read_done_func;
  qid_t read_done_sqid;
  logic read_err;
  rd_beat_t rdata;

  ocn_sqe_fetch_emit dut (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_entry_valid      (i_entry_valid),
      .o_entry_ready      (entry_ready),
      .i_entry            (i_entry),
      .i_fetch_rdata_valid(i_fetch_rdata_valid),
      .o_fetch_rdata_ready(rdata_ready),
      .i_fetch_rdata      (rdata),
      .o_sqe_valid        (sqe_valid),
      .i_sqe_ready        (i_sqe_ready),
      .o_sqe              (sqe),
      .o_sq_head_valid    (sq_head_valid),
      .i_sq_head_ready    (i_sq_head_ready),
      .o_sq_head          (sq_head),
      .o_read_done_valid  (read_done_valid),
      .o_read_done_func   (read_done_func),
      .o_read_done_sqid   (read_done_sqid),
      .o_read_err         (read_err)
  );

  // entry stream and the beats of the read at its head
  logic entry_valid_r;
  logic entry_ready_r;
  sqm_kind_e entry_kind_r;
  qidx_t entry_qidx_r;
  fcnt_t entry_count_r;
  logic entry_wrap_r;
  logic [4:0] beat_r;
  logic beat_take;
  logic entry_take;
  logic is_read;

  assign is_read = i_entry_valid && i_entry.kind == SQM_SQE;
  assign beat_take = i_fetch_rdata_valid && rdata_ready;
  assign entry_take = i_entry_valid && entry_ready;

  always_comb begin
    rdata = i_fetch_rdata;
    rdata.last = beat_r == {i_entry.count, 1'b0} - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      entry_valid_r <= 1'b0;
      beat_r <= '0;
    end else begin
      entry_valid_r <= i_entry_valid;
      if (entry_take) begin
        beat_r <= '0;
      end else if (beat_take) begin
        beat_r <= beat_r + 1'b1;
      end
    end
    entry_ready_r <= entry_ready;
    entry_kind_r  <= i_entry_kind;
    entry_qidx_r  <= i_entry_qidx;
    entry_count_r <= i_entry_count;
    entry_wrap_r  <= i_entry_wrap;
  end

  // The watched SQ is slot 0. The unit compares slots only for equality, so
  // the result holds for every slot.
  localparam qidx_t WATCH = '0;

  logic [COUNT_W-1:0] expected_r;
  logic [COUNT_W-1:0] out_r;
  logic [1:0] reads_r;
  logic marker_in_r;
  logic marker_out_r;
  logic watch_read;
  logic watch_marker;
  logic sqe_take;
  logic out_sqe;
  logic out_marker;

  assign watch_read = is_read && i_entry.qidx == WATCH;
  assign watch_marker = i_entry_valid && i_entry.kind == SQM_DELETE && i_entry.qidx == WATCH;
  assign sqe_take = sqe_valid && i_sqe_ready;
  assign out_sqe = sqe_take && sqe.kind == SQM_SQE && sqe.qidx == WATCH;
  assign out_marker = sqe_take && sqe.kind == SQM_DELETE && sqe.qidx == WATCH;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      expected_r <= '0;
      out_r <= '0;
      reads_r <= '0;
      marker_in_r <= 1'b0;
      marker_out_r <= 1'b0;
    end else begin
      if (entry_take && watch_read) begin
        expected_r <= expected_r + COUNT_W'(i_entry.count);
        reads_r <= reads_r + 1'b1;
      end
      if (entry_take && watch_marker) begin
        marker_in_r <= 1'b1;
      end
      if (out_sqe) begin
        out_r <= out_r + 1'b1;
      end
      if (out_marker) begin
        marker_out_r <= 1'b1;
      end
    end
  end

  // A stream holds its entry until taken. Reads are 1 to 8 SQEs short of the
  // wrap, and the fetch engine issues no read of an SQ behind its marker.
  always_comb begin
    if (rst_n) begin
      if (entry_valid_r && !entry_ready_r) begin
        assume (i_entry_valid && i_entry_kind == entry_kind_r && i_entry_qidx == entry_qidx_r &&
                i_entry_count == entry_count_r && i_entry_wrap == entry_wrap_r);
      end
      if (i_fetch_rdata_valid) begin
        assume (is_read);
      end
      if (is_read) begin
        assume (i_entry.count != '0 && i_entry.count <= fcnt_t'(MAX_FETCH_SQES));
      end
      assume (i_entry.kind != 2'd3);
      if (watch_read) begin
        assume (!marker_in_r && !watch_marker);
        assume (reads_r < 2'(READS_MAX) || !entry_take);
      end
      if (watch_marker) begin
        assume (!marker_in_r);
      end
    end
  end

  // the marker leaves behind every SQE of the reads ahead of it, and no SQE
  // of the SQ follows it
  always_comb begin
    if (rst_n) begin
      if (out_marker) begin
        assert (out_r == expected_r && marker_in_r && !marker_out_r);
      end
      if (out_sqe) begin
        assert (!marker_out_r);
        assert (out_r < expected_r + COUNT_W'(is_read && i_entry.qidx == WATCH ? i_entry.count : 0));
      end
    end
  end

endmodule
