module ocn_pi_pack
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
  import ocn_pi_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_in_valid,
    output logic       o_in_ready,
    input  pack_beat_t i_in,
    input  qword_t     i_tuple,

    output logic   o_out_valid,
    input  logic   i_out_ready,
    output nbeat_t o_out
);

  localparam int STREAM = 2 * QWORDS;

  // qwords waiting for the next output beat
  qbeat_t res_r;
  qcnt_t res_count_r;
  logic extra_r;
  logic extra_end_r;
  logic side_err_r;
  status_t side_status_r;
  logic side_term_r;

  logic repack;
  logic take;
  qbeat_t beat_q;
  qword_t [QWORDS:0] in_q;
  logic [QCNT_W:0] in_count;
  qword_t [STREAM-1:0] stream;
  logic [QCNT_W:0] total;
  logic [QCNT_W:0] rest;
  logic emit;
  qcnt_t out_qwords;
  nbeat_t out;

  assign repack = i_in.mode == PM_INSERT || i_in.mode == PM_STRIP;
  assign o_in_ready = i_out_ready && !extra_r;
  assign take = i_in_valid && o_in_ready;
  assign beat_q = qbeat_t'(i_in.beat.data);

  // qwords this beat adds: the PI qword dropped or put in at the cut
  always_comb begin
    in_q = '0;
    in_count = (QCNT_W + 1)'(i_in.beat.count[5:3]);
    for (int k = 0; k < QWORDS; k++) begin
      in_q[k] = beat_q[k];
    end
    if (i_in.mode == PM_STRIP && i_in.pi) begin
      for (int k = 0; k < QWORDS - 1; k++) begin
        in_q[k] = (qcnt_t'(k) < i_in.cut) ? beat_q[k] : beat_q[k+1];
      end
      in_count = in_count - 1'b1;
    end else if (i_in.mode == PM_INSERT && i_in.ins_end) begin
      for (int k = 1; k <= QWORDS; k++) begin
        if (qcnt_t'(k) > i_in.cut) begin
          in_q[k] = beat_q[k-1];
        end
      end
      for (int k = 0; k <= QWORDS; k++) begin
        if (qcnt_t'(k) == i_in.cut) begin
          in_q[k] = i_tuple;
        end
      end
      in_count = in_count + 1'b1;
    end
  end

  // held qwords first, then the new ones
  always_comb begin
    for (int m = 0; m < STREAM; m++) begin
      stream[m] = '0;
      for (int held = 0; held <= QWORDS; held++) begin
        if (int'(res_count_r) == held) begin
          if (m < held) begin
            stream[m] = res_r[m];
          end else if (m - held <= QWORDS) begin
            stream[m] = in_q[m-held];
          end
        end
      end
    end
  end

  assign total = (QCNT_W + 1)'(res_count_r) + in_count;
  assign rest = (total > (QCNT_W + 1)'(QWORDS)) ? total - (QCNT_W + 1)'(QWORDS) : '0;

  // a strip beat whose block's data ends with it waits for the PI, so the beat
  // that closes the chunk can carry the last check
  assign emit = i_in.beat.chunk_end || total > (QCNT_W + 1)'(QWORDS) ||
      (total == (QCNT_W + 1)'(QWORDS) && !i_in.pend);
  assign out_qwords = (total < (QCNT_W + 1)'(QWORDS)) ? qcnt_t'(total) : qcnt_t'(QWORDS);

  always_comb begin
    out = i_in.beat;
    if (extra_r) begin
      out.data = data_t'(res_r);
      out.count = {res_count_r, 3'b000};
      out.chunk_end = extra_end_r;
      out.err = side_err_r;
      out.err_lane = '0;
      out.status = side_status_r;
      out.term = side_term_r;
    end else if (repack) begin
      for (int k = 0; k < QWORDS; k++) begin
        out.data[QWORD_W*k+:QWORD_W] = stream[k];
      end
      out.count = {out_qwords, 3'b000};
      out.chunk_end = i_in.beat.chunk_end && rest == '0;
    end
  end

  assign o_out_valid = extra_r || (i_in_valid && (!repack || emit));
  assign o_out = out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_count_r <= '0;
      extra_r <= 1'b0;
      extra_end_r <= 1'b0;
    end else if (extra_r) begin
      if (i_out_ready) begin
        res_count_r <= '0;
        extra_r <= 1'b0;
        extra_end_r <= 1'b0;
      end
    end else if (take && repack) begin
      if (emit) begin
        res_count_r <= qcnt_t'(rest);
        extra_r <= rest == (QCNT_W + 1)'(QWORDS) || (i_in.beat.chunk_end && rest != '0);
        extra_end_r <= i_in.beat.chunk_end && rest != '0;
      end else begin
        res_count_r <= qcnt_t'(total);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && repack) begin
      for (int k = 0; k < QWORDS; k++) begin
        res_r[k] <= emit ? stream[k+QWORDS] : stream[k];
      end
      side_err_r <= i_in.beat.err;
      side_status_r <= i_in.beat.status;
      side_term_r <= i_in.beat.term;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && repack |-> total <= (QCNT_W + 1)'(STREAM))
  else $error("ocn_pi_pack: more qwords than the stream holds");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_count_r <= qcnt_t'(QWORDS))
  else $error("ocn_pi_pack: residue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid && !extra_r && res_count_r == qcnt_t'(QWORDS) |-> i_in.mode == PM_STRIP && i_in.pi)
  else $error("ocn_pi_pack: held beat not followed by its PI");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && !repack |-> res_count_r == '0)
  else $error("ocn_pi_pack: pass-through beat behind held qwords");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out
  ))
  else $error("ocn_pi_pack: output changed while stalled");
`endif

endmodule
