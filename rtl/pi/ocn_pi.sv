module ocn_pi
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
  import ocn_pi_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_pi_chunk_valid,
    output logic      o_pi_chunk_ready,
    input  pi_chunk_t i_pi_chunk,

    input  logic   i_in_valid,
    output logic   o_in_ready,
    input  nbeat_t i_in,

    output logic   o_out_valid,
    input  logic   i_out_ready,
    output nbeat_t o_out
);

  localparam int CHUNK_DEPTH = 2;

  // chunk setup
  logic cfg_valid;
  logic cfg_pop;
  pi_chunk_t cfg;

  // framing stage
  logic s0_valid;
  logic s0_take;
  nbeat_t s0_beat;
  pos_t pos_r;
  logic first_r;
  reftag_t ref_r;
  pos_t blk_qw;
  logic has_pi;
  pi_beat_t s0;

  // pipeline, all stages move together
  logic adv;
  logic s1_valid_r;
  logic s2_valid_r;
  logic s3_valid_r;
  pi_beat_t s1_r;
  pi_beat_t s2_r;
  pi_beat_t s3_r;
  crc_t guard;

  // checks and chunk status
  qword_t tuple_qword;
  pi_tuple_t tuple_in;
  pi_tuple_t tuple_out;
  qword_t insert_qword;
  logic escape;
  logic guard_bad;
  logic app_bad;
  logic ref_bad;
  logic fail;
  logic [7:0] fail_sc;
  logic err_r;
  status_t status_r;
  logic term_r;
  nbeat_t merged;
  pack_beat_t pack_in;
  logic pack_ready;
  logic s3_take;

  logic pack_valid;
  logic skid_ready;
  nbeat_t pack_beat;

  ocn_fifo #(
      .WIDTH($bits(pi_chunk_t)),
      .DEPTH(CHUNK_DEPTH)
  ) u_chunk (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_pi_chunk_valid),
      .o_in_ready (o_pi_chunk_ready),
      .i_in_data  (i_pi_chunk),
      .o_out_valid(cfg_valid),
      .i_out_ready(cfg_pop),
      .o_out_data (cfg),
      .o_count    ()
  );

  ocn_skid #(
      .WIDTH($bits(nbeat_t))
  ) u_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_in_valid),
      .o_in_ready (o_in_ready),
      .i_in_data  (i_in),
      .o_out_valid(s0_valid),
      .i_out_ready(adv && cfg_valid),
      .o_out_data (s0_beat)
  );

  assign s0_take = s0_valid && cfg_valid && adv;
  assign cfg_pop = s0_take && s0_beat.chunk_end;

  // place of the beat in its block
  assign blk_qw  = cfg.blk_4k ? pos_t'(BLK_QW_4K) : pos_t'(BLK_QW_512);
  assign has_pi  = cfg.mode == PM_CHECK || cfg.mode == PM_STRIP;

  always_comb begin
    s0 = '0;
    s0.beat = s0_beat;
    s0.mode = cfg.mode;
    s0.pi_type = cfg.pi_type;
    s0.prchk = cfg.prchk;
    s0.lbat = cfg.lbat;
    s0.lbatm = cfg.lbatm;
    s0.reftag = ref_r;
    s0.pi = has_pi && pos_r >= blk_qw - pos_t'(QWORDS - 1);
    s0.lane = qlane_t'(blk_qw - pos_r);
    s0.ins_end = cfg.mode == PM_INSERT && pos_r == blk_qw - pos_t'(QWORDS);
    s0.pend = has_pi && pos_r == blk_qw - pos_t'(QWORDS);
  end

  // the first block's reference tag is loaded with the chunk's first beat, and
  // no block ends in that beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r   <= '0;
      first_r <= 1'b1;
    end else if (s0_take) begin
      first_r <= s0_beat.chunk_end;
      if (s0_beat.chunk_end || s0.ins_end) begin
        pos_r <= '0;
      end else if (s0.pi) begin
        pos_r <= pos_t'(QWORDS - 1) - pos_t'(s0.lane);
      end else begin
        pos_r <= pos_r + pos_t'(QWORDS);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_take) begin
      if (first_r) begin
        ref_r <= (cfg.pi_type == PI_TYPE_3) ? cfg.ilbrt : cfg.ilbrt + reftag_t'(cfg.blk_index);
      end else if ((s0.pi || s0.ins_end) && cfg.pi_type != PI_TYPE_3) begin
        ref_r <= ref_r + 1'b1;
      end
    end
  end

  // pipeline registers
  assign s3_take = s3_valid_r && pack_ready;
  assign adv = !s3_valid_r || pack_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else if (adv) begin
      s1_valid_r <= s0_valid && cfg_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      s1_r <= s0;
      s2_r <= s1_r;
      s3_r <= s2_r;
    end
  end

  ocn_pi_crc u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_adv  (adv),
      .i_valid(s1_valid_r),
      .i_data (s1_r.beat.data),
      .i_pi   (s1_r.pi),
      .i_lane (s1_r.lane),
      .i_clear(s1_r.beat.chunk_end || s1_r.ins_end || s1_r.mode == PM_PASS),
      .o_guard(guard)
  );

  // checks of the PI qword
  always_comb begin
    tuple_qword = '0;
    for (int q = 0; q < QWORDS; q++) begin
      if (s3_r.lane == qlane_t'(q)) begin
        tuple_qword = s3_r.beat.data[QWORD_W*q+:QWORD_W];
      end
    end
  end

  assign tuple_in = tuple_unpack(tuple_qword);

  // application tag FFFFh turns checking off, for type 3 only with reference tag FFFFFFFFh
  assign escape = tuple_in.app == '1 && (s3_r.pi_type != PI_TYPE_3 || tuple_in.ref_tag == '1);
  assign guard_bad = (s3_r.prchk & PRCHK_GUARD) != '0 && tuple_in.guard != guard;
  assign app_bad = (s3_r.prchk & PRCHK_APP) != '0 && ((tuple_in.app ^ s3_r.lbat) & s3_r.lbatm) != '0;
  assign ref_bad = (s3_r.prchk & PRCHK_REF) != '0 && tuple_in.ref_tag != s3_r.reftag;
  assign fail = s3_r.pi && !escape && (guard_bad || app_bad || ref_bad);
  assign fail_sc = guard_bad ? SC_GUARD_CHECK : (app_bad ? SC_APPTAG_CHECK : SC_REFTAG_CHECK);

  // first error of the chunk, a read error ahead of a check in the same beat
  always_comb begin
    merged = s3_r.beat;
    merged.err = err_r || s3_r.beat.err || fail;
    merged.term = term_r || s3_r.beat.term;
    if (err_r) begin
      merged.status = status_r;
    end else if (!s3_r.beat.err) begin
      merged.status = fail ? mk_status(SCT_MEDIA, fail_sc) : s3_r.beat.status;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r  <= 1'b0;
      term_r <= 1'b0;
    end else if (s3_take) begin
      err_r  <= merged.err && !s3_r.beat.chunk_end;
      term_r <= merged.term && !s3_r.beat.chunk_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_take) begin
      status_r <= merged.status;
    end
  end

  // repacker input, with the tuple that insertion appends
  always_comb begin
    pack_in.beat = merged;
    pack_in.mode = s3_r.mode;
    pack_in.pi = s3_r.pi;
    pack_in.lane = s3_r.lane;
    pack_in.ins_end = s3_r.ins_end;
    pack_in.pend = s3_r.pend;
    tuple_out.guard = guard;
    tuple_out.app = s3_r.lbat;
    tuple_out.ref_tag = s3_r.reftag;
  end

  assign insert_qword = tuple_pack(tuple_out);

  ocn_pi_pack u_pack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (s3_valid_r),
      .o_in_ready (pack_ready),
      .i_in       (pack_in),
      .i_tuple    (insert_qword),
      .o_out_valid(pack_valid),
      .i_out_ready(skid_ready),
      .o_out      (pack_beat)
  );

  ocn_skid #(
      .WIDTH($bits(nbeat_t))
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (pack_valid),
      .o_in_ready (skid_ready),
      .i_in_data  (pack_beat),
      .o_out_valid(o_out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (o_out)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_take && cfg.mode != PM_PASS |-> cfg.pi_type != 2'd0)
  else $error("ocn_pi: PI chunk without a PI type");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_take && cfg.mode != PM_PASS && !s0_beat.chunk_end |-> s0_beat.count == 6'd32)
  else $error("ocn_pi: short beat inside a PI chunk");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_take && has_pi && s0_beat.chunk_end |->
      s0.pi && s0_beat.count == {1'b0, s0.lane, 3'b000} + 6'd8)
  else $error("ocn_pi: chunk does not end with a block's PI");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_take && cfg.mode == PM_INSERT && s0_beat.chunk_end |-> s0.ins_end)
  else $error("ocn_pi: chunk does not end on a block boundary");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_take && first_r |-> pos_r == '0)
  else $error("ocn_pi: chunk starts inside a block");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_valid |-> s0_beat.count != '0)
  else $error("ocn_pi: empty beat");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out
  ))
  else $error("ocn_pi: output changed while stalled");
`endif

endmodule
