module ocn_buf_split
  import ocn_pkg::*;
#(
    parameter int BURST_BEATS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // buffer request
    input  logic     i_req_valid,
    output logic     o_req_ready,
    input  buf_req_t i_req,

    // bursts, never crossing a BURST_BEATS boundary
    output logic                             o_burst_valid,
    input  logic                             i_burst_ready,
    output baddr_t                           o_burst_addr,
    output logic   [$clog2(BURST_BEATS)-1:0] o_burst_len,
    output logic                             o_burst_final
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int BEAT_W = $clog2(BURST_BEATS);
  localparam int BEAT_ADDR_W = BADDR_W - BEAT_SHIFT;
  localparam int TOTAL_W = CHUNK_LEN_W - BEAT_SHIFT + 2;
  localparam int ROOM_W = BEAT_W + 1;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [TOTAL_W-1:0]     beats;
  } split_req_t;

  split_req_t                   in_req;
  logic                         q_valid;
  logic                         q_pop;
  split_req_t                   q_req;
  logic                         in_ready;
  logic                         active_r;
  logic       [BEAT_ADDR_W-1:0] beat_addr_r;
  logic       [    TOTAL_W-1:0] left_r;
  logic       [     ROOM_W-1:0] room;
  logic                         fits;
  logic                         fire;

  // beats of the aligned range
  assign in_req.beat_addr = i_req.addr[BADDR_W-1:BEAT_SHIFT];
  assign in_req.beats = TOTAL_W'(((CHUNK_LEN_W + 1)'(i_req.addr[BEAT_SHIFT-1:0]) + (CHUNK_LEN_W + 1)'(i_req.length) -
      1'b1) >> BEAT_SHIFT) + 1'b1;

  ocn_skid #(
      .WIDTH($bits(split_req_t))
  ) u_req_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_req_valid),
      .o_in_ready (in_ready),
      .i_in_data  (in_req),
      .o_out_valid(q_valid),
      .i_out_ready(q_pop),
      .o_out_data (q_req)
  );

  assign o_req_ready = in_ready;

  // cut at the next boundary
  assign room = ROOM_W'(BURST_BEATS) - ROOM_W'(beat_addr_r[BEAT_W-1:0]);
  assign fits = left_r <= TOTAL_W'(room);
  assign fire = active_r && i_burst_ready;
  assign q_pop = q_valid && (!active_r || (fire && fits));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (q_pop) begin
      active_r <= 1'b1;
    end else if (fire && fits) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_pop) begin
      beat_addr_r <= q_req.beat_addr;
      left_r      <= q_req.beats;
    end else if (fire) begin
      beat_addr_r <= {beat_addr_r[BEAT_ADDR_W-1:BEAT_W] + 1'b1, BEAT_W'(0)};
      left_r      <= left_r - TOTAL_W'(room);
    end
  end

  assign o_burst_valid = active_r;
  assign o_burst_addr  = {beat_addr_r, BEAT_SHIFT'(0)};
  assign o_burst_len   = fits ? BEAT_W'(left_r - 1'b1) : BEAT_W'(room - 1'b1);
  assign o_burst_final = fits;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> i_req.length != '0)
  else $error("ocn_buf_split: empty request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> left_r != '0)
  else $error("ocn_buf_split: burst with no beats");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid && !i_burst_ready |=> o_burst_valid && $stable(
      {o_burst_addr, o_burst_len, o_burst_final}
  ))
  else $error("ocn_buf_split: burst changed while stalled");
`endif

endmodule
