module ocn_sgl_fill
  import ocn_pkg::*;
  import ocn_sgl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_req_valid,
    input  list_req_t i_req,
    output logic      o_req_room,

    output logic      o_sgl_list_rd_valid,
    input  logic      i_sgl_list_rd_ready,
    output host_req_t o_sgl_list_rd,

    input  logic     i_sgl_list_rdata_valid,
    output logic     o_sgl_list_rdata_ready,
    input  rd_beat_t i_sgl_list_rdata,

    output logic [       BANKS-1:0] o_desc_wr_en,
    output logic [SLOT_W+ROW_W-1:0] o_desc_wr_addr[BANKS],
    output logic [            63:0] o_desc_wr_data[BANKS],

    output logic       o_done_valid,
    output list_done_t o_done
);

  localparam int REQ_CNT_W = $clog2(REQ_DEPTH + 1);

  logic [REQ_CNT_W-1:0] req_count;
  logic req_in_ready;
  logic req_out_valid;
  logic req_out_ready;
  list_req_t req_out;

  logic trk_in_ready;
  logic trk_out_valid;
  logic trk_out_ready;
  list_trk_t trk;

  logic beat;
  logic beat_last;
  logic [BEAT_W-1:0] beat_cnt_r;
  logic err_r;
  logic err_now;

  logic done_valid_r;
  list_done_t done_r;

  // requests wait here for the host port
  ocn_fifo #(
      .WIDTH($bits(list_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_req_valid),
      .o_in_ready (req_in_ready),
      .i_in_data  (i_req),
      .o_out_valid(req_out_valid),
      .i_out_ready(req_out_ready),
      .o_out_data (req_out),
      .o_count    (req_count)
  );

  // room for a read split in two
  assign o_req_room = req_count <= REQ_CNT_W'(REQ_DEPTH - 2);

  assign o_sgl_list_rd_valid = req_out_valid && trk_in_ready;
  assign o_sgl_list_rd = req_out.req;
  assign req_out_ready = i_sgl_list_rd_ready && trk_in_ready;

  ocn_fifo #(
      .WIDTH($bits(list_trk_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (o_sgl_list_rd_valid && i_sgl_list_rd_ready),
      .o_in_ready (trk_in_ready),
      .i_in_data  (req_out.trk),
      .o_out_valid(trk_out_valid),
      .i_out_ready(trk_out_ready),
      .o_out_data (trk),
      .o_count    ()
  );

  // beats of the read at the head
  assign o_sgl_list_rdata_ready = trk_out_valid;
  assign beat = i_sgl_list_rdata_valid && trk_out_valid;
  assign beat_last = beat_cnt_r == trk.beats - BEAT_W'(1);
  assign trk_out_ready = beat && beat_last;
  assign err_now = err_r || i_sgl_list_rdata.err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_cnt_r <= '0;
      err_r <= 1'b0;
    end else if (beat) begin
      beat_cnt_r <= beat_last ? '0 : beat_cnt_r + BEAT_W'(1);
      err_r <= beat_last ? 1'b0 : err_now;
    end
  end

  // qword w of the window goes to bank w mod 4, row w / 4
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [1:0] lane;
    logic [BEAT_W+2:0] pos;
    logic [QW_W-1:0] index;
    assign lane = 2'(b) - trk.qbase[1:0] + trk.lane;
    assign pos = (BEAT_W + 3)'({beat_cnt_r, lane}) - (BEAT_W + 3)'(trk.lane);
    assign index = trk.qbase + pos[QW_W-1:0];
    assign o_desc_wr_en[b] = beat && !pos[BEAT_W+2] && pos[BEAT_W+1:0] < (BEAT_W + 2)'(trk.qcount);
    assign o_desc_wr_addr[b] = {trk.slot, index[QW_W-1:2]};
    assign o_desc_wr_data[b] = i_sgl_list_rdata.data[64*lane+:64];

    // the bank bits of the index equal b by construction
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_index;
    assign unused_index = ^index[1:0];
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // read done, one cycle behind its last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= trk_out_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trk_out_ready) begin
      done_r.slot <= trk.slot;
      done_r.func <= trk.func;
      done_r.wake <= trk.wake;
      done_r.err  <= err_now;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done = done_r;

  // the last flag of a beat is checked against the beat count only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_last;
  assign unused_last = i_sgl_list_rdata.last;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> req_in_ready)
  else $error("ocn_sgl_fill: request queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sgl_list_rd_valid && !i_sgl_list_rd_ready |=> o_sgl_list_rd_valid && $stable(
      o_sgl_list_rd
  ))
  else $error("ocn_sgl_fill: list read changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sgl_list_rdata_valid |-> trk_out_valid)
  else $error("ocn_sgl_fill: list data without a read");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat |-> i_sgl_list_rdata.last == beat_last)
  else $error("ocn_sgl_fill: burst length mismatch");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trk_out_valid |-> trk.beats != '0 && trk.qcount != '0)
  else $error("ocn_sgl_fill: empty read tracked");
`endif

endmodule
