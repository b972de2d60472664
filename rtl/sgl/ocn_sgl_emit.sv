module ocn_sgl_emit
  import ocn_pkg::*;
  import ocn_sgl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [SGL_SLOTS-1:0] i_rec_valid,

    output slot_t     o_view_slot,
    input  rec_t      i_view_rec,
    input  chunk_id_t i_view_cid,

    output logic                          o_ring_rd_en,
    output logic      [SLOT_W+RING_W-1:0] o_ring_rd_addr,
    input  ring_seg_t                     i_ring_rd_data,

    output logic  o_fin_valid,
    output slot_t o_fin_slot,

    output logic      o_sgl_seg_valid,
    input  logic      i_sgl_seg_ready,
    output host_seg_t o_sgl_seg
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [1:0] {
    E_IDLE,
    E_LOAD,
    E_RUN,
    E_FIN
  } emit_state_e;

  emit_state_e state_r;
  slot_t slot_r;
  rec_t rec_r;
  chunk_id_t cid_r;
  nseg_t index_r;
  logic err_sent_r;

  logic [SGL_SLOTS-1:0] pick_req;
  logic pick_valid;
  logic [SGL_SLOTS-1:0] pick_grant;
  slot_t pick_slot;

  logic [OUT_CNT_W-1:0] out_count;
  logic out_in_ready;
  logic credit;
  logic issue_ring;
  logic issue_err;

  logic pipe_valid_r;
  logic pipe_synth_r;
  logic pipe_last_r;
  host_seg_t seg;

  assign pick_req = i_rec_valid;

  ocn_rr_pick #(
      .N(SGL_SLOTS)
  ) u_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (pick_req),
      .i_advance(state_r == E_IDLE && pick_valid),
      .o_valid  (pick_valid),
      .o_grant  (pick_grant),
      .o_index  (pick_slot)
  );

  assign credit = OUT_CNT_W'(out_count + OUT_CNT_W'(pipe_valid_r)) < OUT_CNT_W'(OUT_DEPTH);
  assign issue_ring = state_r == E_RUN && index_r != rec_r.nseg && credit;
  assign issue_err = state_r == E_RUN && index_r == rec_r.nseg && rec_r.err && !err_sent_r && credit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= E_IDLE;
    end else begin
      unique case (state_r)
        E_IDLE:  if (pick_valid) state_r <= E_LOAD;
        E_LOAD:  state_r <= E_RUN;
        E_RUN: begin
          if (index_r == rec_r.nseg && !(rec_r.err && !err_sent_r)) begin
            state_r <= E_FIN;
          end
        end
        E_FIN:   state_r <= E_IDLE;
        default: state_r <= E_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    unique case (state_r)
      E_IDLE:  slot_r <= pick_slot;
      E_LOAD: begin
        rec_r <= i_view_rec;
        cid_r <= i_view_cid;
        index_r <= '0;
        err_sent_r <= 1'b0;
      end
      E_RUN: begin
        if (issue_ring) begin
          index_r <= index_r + nseg_t'(1);
        end
        if (issue_err) begin
          err_sent_r <= 1'b1;
        end
      end
      default: ;
    endcase
  end

  assign o_view_slot = slot_r;
  assign o_ring_rd_en = issue_ring;
  assign o_ring_rd_addr = {slot_r, index_r[RING_W-1:0]};

  assign o_fin_valid = state_r == E_FIN;
  assign o_fin_slot = slot_r;

  // ring data arrives one cycle after the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= 1'b0;
    end else begin
      pipe_valid_r <= issue_ring || issue_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_ring || issue_err) begin
      pipe_synth_r <= issue_err;
      pipe_last_r  <= issue_err || (!rec_r.err && index_r + nseg_t'(1) == rec_r.nseg);
    end
  end

  always_comb begin
    seg = '0;
    seg.id = cid_r;
    seg.last = pipe_last_r;
    if (pipe_synth_r) begin
      seg.length = rec_r.err_len;
      seg.err = 1'b1;
      seg.status = sgl_status(rec_r.sc);
    end else begin
      seg.addr   = i_ring_rd_data.addr;
      seg.length = i_ring_rd_data.length;
      seg.bucket = i_ring_rd_data.bucket;
      seg.status = STATUS_OK;
    end
  end

  ocn_fifo #(
      .WIDTH($bits(host_seg_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (pipe_valid_r),
      .o_in_ready (out_in_ready),
      .i_in_data  (seg),
      .o_out_valid(o_sgl_seg_valid),
      .i_out_ready(i_sgl_seg_ready),
      .o_out_data (o_sgl_seg),
      .o_count    (out_count)
  );

  // the grant's one-hot form is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_grant;
  assign unused_grant = ^pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_valid_r |-> out_in_ready)
  else $error("ocn_sgl_emit: output queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sgl_seg_valid && !i_sgl_seg_ready |=> o_sgl_seg_valid && $stable(
      o_sgl_seg
  ))
  else $error("ocn_sgl_emit: segment changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sgl_seg_valid |-> o_sgl_seg.length != '0)
  else $error("ocn_sgl_emit: empty segment");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == E_RUN |-> rec_r.nseg <= nseg_t'(RING) && (rec_r.nseg != '0 || rec_r.err))
  else $error("ocn_sgl_emit: record without segments");
`endif

endmodule
