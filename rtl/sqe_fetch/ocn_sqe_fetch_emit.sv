module ocn_sqe_fetch_emit
  import ocn_pkg::*;
  import ocn_sqe_fetch_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // reads and markers in issue order
    input  logic         i_entry_valid,
    output logic         o_entry_ready,
    input  fetch_entry_t i_entry,

    // whether each read went out or was dropped by the host port
    input  logic i_sent_valid,
    output logic o_sent_ready,
    input  logic i_sent_drop,

    // read data in issue order
    input  logic     i_fetch_rdata_valid,
    output logic     o_fetch_rdata_ready,
    input  rd_beat_t i_fetch_rdata,

    // sqe stream and consumed heads
    output logic     o_sqe_valid,
    input  logic     i_sqe_ready,
    output sqe_msg_t o_sqe,
    output logic     o_sq_head_valid,
    input  logic     i_sq_head_ready,
    output sq_head_t o_sq_head,

    // end of each read
    output logic  o_read_done_valid,
    output func_t o_read_done_func,
    output qid_t  o_read_done_sqid,
    output logic  o_read_err
);

  localparam int HEAD_DEPTH = 4;

  // assembly of one SQE from two beats
  logic     half_r;
  fcnt_t    index_r;
  data_t    low_r;
  logic     low_err_r;
  logic     read_err_r;

  // outputs
  logic     sqe_in_valid;
  logic     sqe_in_ready;
  sqe_msg_t sqe_in;
  logic     head_in_ready;
  logic     pend_valid_r;
  sq_head_t pend_r;
  logic     pend_push;
  logic     head_room;
  logic     done_valid_r;
  func_t    done_func_r;
  qid_t     done_sqid_r;
  logic     done_err_r;

  logic     is_read;
  logic     take;
  data_t    beat_data;
  logic     beat_err;
  logic     marker_go;
  logic     beat_go;
  logic     sqe_go;
  logic     read_end;
  qptr_t    pos;
  qptr_t    head;
  logic     sqe_err;

  // A read waits until the host port has issued or dropped it. The SQEs of a
  // dropped read are made up as zeros without an error, because its function
  // is in reset and the parser drops them, which returns their tag credits.
  assign is_read = i_entry_valid && i_entry.kind == SQM_SQE && i_sent_valid;

  // A head for another SQ may wait in the pending register only while the
  // head queue can take the older one, so the register never drops a head.
  assign head_room = !pend_valid_r || head_in_ready || pend_r.qidx == i_entry.qidx;

  assign take = is_read && (!half_r || (sqe_in_ready && head_room));
  assign o_fetch_rdata_ready = take && !i_sent_drop;
  assign beat_go = take && (i_sent_drop || i_fetch_rdata_valid);
  assign beat_data = i_sent_drop ? '0 : i_fetch_rdata.data;
  assign beat_err = !i_sent_drop && i_fetch_rdata.err;
  assign sqe_go = beat_go && half_r;
  assign read_end = sqe_go && index_r == i_entry.count - 1'b1;
  assign marker_go = i_entry_valid && i_entry.kind != SQM_SQE && sqe_in_ready;

  assign o_entry_ready = marker_go || read_end;
  assign o_sent_ready = read_end;

  // reads never pass the wrap point, so positions within one do not wrap
  assign pos = i_entry.pos + qptr_t'(index_r);
  assign head = (pos == i_entry.size_m1) ? '0 : pos + 1'b1;
  assign sqe_err = low_err_r || beat_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
      index_r <= '0;
      low_err_r <= 1'b0;
      read_err_r <= 1'b0;
    end else begin
      if (beat_go) begin
        half_r <= !half_r;
      end
      if (read_end) begin
        index_r <= '0;
        read_err_r <= 1'b0;
      end else if (sqe_go) begin
        index_r <= index_r + 1'b1;
        read_err_r <= read_err_r || sqe_err;
      end
      if (beat_go && !half_r) begin
        low_err_r <= beat_err;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go && !half_r) begin
      low_r <= beat_data;
    end
  end

  // sqe or marker
  always_comb begin
    sqe_in_valid = sqe_go || marker_go;
    sqe_in = '{
        kind: i_entry.kind,
        qidx: i_entry.qidx,
        cqidx: i_entry.cqidx,
        func: i_entry.func,
        sqid: i_entry.sqid,
        pos: i_entry.pos,
        tail: i_entry.tail,
        admin_pool: i_entry.admin_pool,
        err: i_entry.err,
        sqe: '0
    };
    if (is_read) begin
      sqe_in.pos = pos;
      sqe_in.err = sqe_err;
      sqe_in.sqe = {beat_data, low_r};
    end else begin
      sqe_in.admin_pool = 1'b0;
      sqe_in.sqe[31:16] = i_entry.cid;
    end
  end

  ocn_skid #(
      .WIDTH($bits(sqe_msg_t))
  ) u_sqe_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (sqe_in_valid),
      .o_in_ready (sqe_in_ready),
      .i_in_data  (sqe_in),
      .o_out_valid(o_sqe_valid),
      .i_out_ready(i_sqe_ready),
      .o_out_data (o_sqe)
  );

  // consumed heads, merged per SQ while the queue is busy
  assign pend_push = pend_valid_r && head_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (sqe_go) begin
      pend_valid_r <= 1'b1;
    end else if (pend_push) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sqe_go) begin
      pend_r <= '{qidx: i_entry.qidx, head: head};
    end
  end

  ocn_fifo #(
      .WIDTH($bits(sq_head_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_head_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (pend_push),
      .o_in_ready (head_in_ready),
      .i_in_data  (pend_r),
      .o_out_valid(o_sq_head_valid),
      .i_out_ready(i_sq_head_ready),
      .o_out_data (o_sq_head),
      .o_count    ()
  );

  // read completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= read_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_end) begin
      done_func_r <= i_entry.func;
      done_sqid_r <= i_entry.sqid;
      done_err_r  <= read_err_r || sqe_err;
    end
  end

  assign o_read_done_valid = done_valid_r;
  assign o_read_done_func = done_func_r;
  assign o_read_done_sqid = done_sqid_r;
  assign o_read_err = done_err_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch_rdata_valid |-> i_entry_valid)
  else $error("ocn_sqe_fetch_emit: read data without a read outstanding");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_go && !i_sent_drop |-> i_fetch_rdata.last == (half_r && index_r == i_entry.count - 1'b1))
  else $error("ocn_sqe_fetch_emit: read data length does not match the read");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sent_valid |-> i_entry_valid)
  else $error("ocn_sqe_fetch_emit: read sent without an entry");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_read |-> i_entry.count != '0)
  else $error("ocn_sqe_fetch_emit: read of no SQE");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sqe_in_valid |-> sqe_in_ready)
  else $error("ocn_sqe_fetch_emit: sqe output overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sqe_go |-> head_room)
  else $error("ocn_sqe_fetch_emit: head dropped");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_read |-> i_entry.pos + qptr_t'(i_entry.count) -
      1'b1 <= i_entry.size_m1)
  else $error("ocn_sqe_fetch_emit: read passes the wrap point");
`endif

endmodule
