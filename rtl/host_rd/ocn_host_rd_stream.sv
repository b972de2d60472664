module ocn_host_rd_stream
  import ocn_pkg::*;
#(
    parameter int BEAT_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // burst at the head of the client order
    input logic               i_head_ready,
    input logic  [BEAT_W-1:0] i_head_len,
    input logic               i_head_err,
    input logic               i_head_zero,
    input func_t              i_head_func,

    // reorder ram read port
    output logic               o_rd_req,
    input  logic               i_rd_grant,
    output logic  [BEAT_W-1:0] o_rd_beat,
    output logic               o_pop,
    input  data_t              i_rd_data,

    // client
    output logic     o_rdata_valid,
    input  logic     i_rdata_ready,
    output rd_beat_t o_rdata,

    // last beat handed over
    output logic  o_done_valid,
    output func_t o_done_func
);

  // Three entries cover one beat in the RAM read and two in the queue, so the
  // stream keeps one beat per cycle without looking at the client ready.
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic  last;
    logic  err;
    logic  zero;
    func_t func;
  } meta_t;

  typedef struct packed {
    rd_beat_t beat;
    func_t    func;
  } out_t;

  logic  [     BEAT_W-1:0] beat_r;
  logic                    pending_r;
  meta_t                   pending_meta_r;
  logic                    fire;
  logic                    credit;
  logic  [OUT_COUNT_W-1:0] out_count;
  logic                    out_in_ready;
  out_t                    out_in;
  logic                    out_valid;
  out_t                    out_data;

  assign credit = out_count + OUT_COUNT_W'(pending_r) < OUT_COUNT_W'(OUT_DEPTH);
  assign o_rd_req = i_head_ready && credit;
  assign fire = o_rd_req && i_rd_grant;
  assign o_rd_beat = beat_r;
  assign o_pop = fire && beat_r == i_head_len;

  // beat position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r    <= '0;
      pending_r <= 1'b0;
    end else begin
      if (o_pop) begin
        beat_r <= '0;
      end else if (fire) begin
        beat_r <= beat_r + 1'b1;
      end
      pending_r <= fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      pending_meta_r.last <= beat_r == i_head_len;
      pending_meta_r.err  <= i_head_err;
      pending_meta_r.zero <= i_head_zero;
      pending_meta_r.func <= i_head_func;
    end
  end

  // output queue
  assign out_in.beat.data = pending_meta_r.zero ? '0 : i_rd_data;
  assign out_in.beat.last = pending_meta_r.last;
  assign out_in.beat.err = pending_meta_r.err;
  assign out_in.func = pending_meta_r.func;

  ocn_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (pending_r),
      .o_in_ready (out_in_ready),
      .i_in_data  (out_in),
      .o_out_valid(out_valid),
      .i_out_ready(i_rdata_ready),
      .o_out_data (out_data),
      .o_count    (out_count)
  );

  assign o_rdata_valid = out_valid;
  assign o_rdata = out_data.beat;
  assign o_done_valid = out_valid && i_rdata_ready && out_data.beat.last;
  assign o_done_func = out_data.func;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> out_in_ready)
  else $error("ocn_host_rd_stream: output queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> beat_r <= i_head_len)
  else $error("ocn_host_rd_stream: beat past the burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_rd_req)
  else $error("ocn_host_rd_stream: grant without request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rdata_valid && !i_rdata_ready |=> o_rdata_valid && $stable(
      o_rdata
  ))
  else $error("ocn_host_rd_stream: client beat changed while stalled");
`endif

endmodule
