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
  logic setup_valid;
  logic cfg_load;
  logic cfg_done;
  logic cfg_valid_r;
  pi_chunk_t setup;
  pi_cfg_t cfg_r;

  // saved state of chunks that end inside a block
  frame_t frame_saved;
  frame_t frame_save;
  logic frame_wr;
  logic guard_rd;
  logic guard_wr;
  crc_t guard_saved;
  crc_t carry;
  logic last_pi_r;
  tag_t last_tag_r;
  logic cont;

  // framing stage
  logic s0_valid;
  logic s0_take;
  nbeat_t s0_beat;
  pos_t pos_r;
  logic first_r;
  reftag_t ref_r;
  pos_t pos;
  reftag_t ref_tag;
  pos_t blk_qw;
  pos_t data_left;
  qcnt_t beat_qw;
  logic has_pi;
  logic blk_end;
  pos_t pos_nxt;
  reftag_t ref_nxt;
  base_e base;
  pi_beat_t s0;

  // pipeline, all stages move together
  logic adv;
  logic s1_valid_r;
  logic s2_valid_r;
  logic s3_valid_r;
  logic s4_valid_r;
  pi_beat_t s1_r;
  pi_beat_t s2_r;
  pi_beat_t s3_r;
  pi_beat_t s4_r;
  tag_t tag_1_r;
  tag_t tag_2_r;
  tag_t tag_3_r;
  base_e base_1_r;
  logic seed_2_r;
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
  logic read_first;
  logic err_r;
  status_t status_r;
  logic term_r;
  nbeat_t merged;
  pack_beat_t pack_in;
  logic pack_ready;
  logic s4_take;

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
      .o_out_valid(setup_valid),
      .i_out_ready(cfg_load),
      .o_out_data (setup),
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
      .i_out_ready(adv && cfg_valid_r),
      .o_out_data (s0_beat)
  );

  // setup in use, with the saved frame of its tag read as it is loaded
  assign s0_take  = s0_valid && cfg_valid_r && adv;
  assign cfg_done = s0_take && s0_beat.chunk_end;
  assign cfg_load = setup_valid && (!cfg_valid_r || cfg_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_valid_r <= 1'b0;
    end else if (cfg_load) begin
      cfg_valid_r <= 1'b1;
    end else if (cfg_done) begin
      cfg_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cfg_load) begin
      cfg_r.tag <= setup.tag;
      cfg_r.resume <= setup.resume;
      cfg_r.mode <= setup.mode;
      cfg_r.blk_4k <= setup.blk_4k;
      cfg_r.pi_type <= setup.pi_type;
      cfg_r.prchk <= setup.prchk;
      cfg_r.start_ref <= (setup.pi_type == PI_TYPE_3) ? setup.ilbrt :
          setup.ilbrt + reftag_t'(setup.blk_index);
      cfg_r.lbat <= setup.lbat;
      cfg_r.lbatm <= setup.lbatm;
    end
  end

  ocn_ram_1r1w #(
      .WIDTH($bits(frame_t)),
      .DEPTH(NUM_TAG)
  ) u_frame (
      .i_clk    (i_clk),
      .i_wr_en  (frame_wr),
      .i_wr_addr(cfg_r.tag),
      .i_wr_data(frame_save),
      .i_rd_en  (cfg_load),
      .i_rd_addr(setup.tag),
      .o_rd_data(frame_saved)
  );

  // place of the beat in its block
  assign blk_qw = cfg_r.blk_4k ? pos_t'(BLK_QW_4K) : pos_t'(BLK_QW_512);
  assign has_pi = cfg_r.mode == PM_CHECK || cfg_r.mode == PM_STRIP;
  assign beat_qw = s0_beat.count[5:3];

  // A chunk that resumes the block of the chunk just before it takes the
  // position, reference tag and guard from the pipeline, because that chunk's
  // saved state is written in the same cycle as it is read.
  assign cont = cfg_r.resume && last_pi_r && last_tag_r == cfg_r.tag;

  always_comb begin
    pos = pos_r;
    ref_tag = ref_r;
    base = BASE_KEEP;
    if (first_r && !cfg_r.resume) begin
      pos = '0;
      ref_tag = cfg_r.start_ref;
      base = BASE_ZERO;
    end else if (first_r && !cont) begin
      pos = frame_saved.pos;
      ref_tag = frame_saved.ref_tag;
      base = BASE_SEED;
    end
  end

  assign data_left = blk_qw - pos;

  always_comb begin
    blk_end = 1'b0;
    if (has_pi) begin
      blk_end = data_left < pos_t'(beat_qw);
    end else if (cfg_r.mode == PM_INSERT) begin
      blk_end = data_left <= pos_t'(beat_qw);
    end
    pos_nxt = blk_end ? pos_t'(beat_qw) - data_left - pos_t'(has_pi) : pos + pos_t'(beat_qw);
    ref_nxt = (blk_end && cfg_r.pi_type != PI_TYPE_3) ? ref_tag + 1'b1 : ref_tag;
  end

  always_comb begin
    s0 = '0;
    s0.beat = s0_beat;
    s0.mode = cfg_r.mode;
    s0.pi_type = cfg_r.pi_type;
    s0.prchk = cfg_r.prchk;
    s0.lbat = cfg_r.lbat;
    s0.lbatm = cfg_r.lbatm;
    s0.reftag = ref_tag;
    s0.pi = has_pi && blk_end;
    s0.cut = qcnt_t'(data_left);
    s0.ins_end = cfg_r.mode == PM_INSERT && blk_end;
    s0.pend = has_pi && !blk_end && data_left == pos_t'(beat_qw);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
      first_r <= 1'b1;
      last_pi_r <= 1'b0;
    end else if (s0_take) begin
      pos_r   <= pos_nxt;
      first_r <= s0_beat.chunk_end;
      if (s0_beat.chunk_end) begin
        last_pi_r <= cfg_r.mode != PM_PASS;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_take) begin
      ref_r <= ref_nxt;
      if (s0_beat.chunk_end) begin
        last_tag_r <= cfg_r.tag;
      end
    end
  end

  assign frame_wr = cfg_done && cfg_r.mode != PM_PASS;
  assign frame_save.pos = pos_nxt;
  assign frame_save.ref_tag = ref_nxt;

  // pipeline registers
  assign s4_take = s4_valid_r && pack_ready;
  assign adv = !s4_valid_r || pack_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else if (adv) begin
      s1_valid_r <= s0_valid && cfg_valid_r;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      s1_r <= s0;
      s2_r <= s1_r;
      s3_r <= s2_r;
      s4_r <= s3_r;
      tag_1_r <= cfg_r.tag;
      tag_2_r <= tag_1_r;
      tag_3_r <= tag_2_r;
      base_1_r <= base;
      seed_2_r <= base_1_r == BASE_SEED;
    end
  end

  // guard, with the saved guard of a resumed block read one stage ahead of
  // the running state
  ocn_pi_crc u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_adv  (adv),
      .i_valid(s1_valid_r),
      .i_data (s1_r.beat.data),
      .i_count(s1_r.beat.count[5:3]),
      .i_end  (s1_r.pi || s1_r.ins_end),
      .i_cut  (s1_r.cut),
      .i_skip (s1_r.pi),
      .i_base (base_1_r),
      .i_seed (guard_saved),
      .o_guard(guard),
      .o_carry(carry)
  );

  assign guard_rd = adv && s2_valid_r && seed_2_r;
  assign guard_wr = adv && s3_valid_r && s3_r.beat.chunk_end && s3_r.mode != PM_PASS;

  ocn_ram_1r1w #(
      .WIDTH(CRC_W),
      .DEPTH(NUM_TAG)
  ) u_guard (
      .i_clk    (i_clk),
      .i_wr_en  (guard_wr),
      .i_wr_addr(tag_3_r),
      .i_wr_data(carry),
      .i_rd_en  (guard_rd),
      .i_rd_addr(tag_2_r),
      .o_rd_data(guard_saved)
  );

  // checks of the PI qword
  always_comb begin
    tuple_qword = '0;
    for (int q = 0; q < QWORDS; q++) begin
      if (s4_r.cut == qcnt_t'(q)) begin
        tuple_qword = s4_r.beat.data[QWORD_W*q+:QWORD_W];
      end
    end
  end

  assign tuple_in = tuple_unpack(tuple_qword);

  // application tag FFFFh turns checking off, for type 3 only with reference
  // tag FFFFFFFFh, and a type 3 reference tag is never compared
  assign escape = tuple_in.app == '1 && (s4_r.pi_type != PI_TYPE_3 || tuple_in.ref_tag == '1);
  assign guard_bad = (s4_r.prchk & PRCHK_GUARD) != '0 && tuple_in.guard != guard;
  assign app_bad = (s4_r.prchk & PRCHK_APP) != '0 && ((tuple_in.app ^ s4_r.lbat) & s4_r.lbatm) != '0;
  assign ref_bad = (s4_r.prchk & PRCHK_REF) != '0 && s4_r.pi_type != PI_TYPE_3 &&
      tuple_in.ref_tag != s4_r.reftag;
  assign fail = s4_r.pi && !escape && (guard_bad || app_bad || ref_bad);
  assign fail_sc = guard_bad ? SC_GUARD_CHECK : (app_bad ? SC_APPTAG_CHECK : SC_REFTAG_CHECK);

  // First error of the chunk in data order. A read error that begins in this
  // beat at or before the last byte of the PI comes ahead of its check.
  assign read_first = s4_r.beat.err && s4_r.beat.err_lane <= {s4_r.cut[QW_W-1:0], 3'b111};

  always_comb begin
    merged = s4_r.beat;
    merged.err = err_r || s4_r.beat.err || fail;
    merged.term = term_r || s4_r.beat.term;
    if (err_r) begin
      merged.status   = status_r;
      merged.err_lane = '0;
    end else if (fail && !read_first) begin
      merged.status   = mk_status(SCT_MEDIA, fail_sc);
      merged.err_lane = {s4_r.cut[QW_W-1:0], 3'b000};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r  <= 1'b0;
      term_r <= 1'b0;
    end else if (s4_take) begin
      err_r  <= merged.err && !s4_r.beat.chunk_end;
      term_r <= merged.term && !s4_r.beat.chunk_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_take) begin
      status_r <= merged.status;
    end
  end

  // repacker input, with the tuple that insertion appends
  always_comb begin
    pack_in.beat = merged;
    pack_in.mode = s4_r.mode;
    pack_in.pi = s4_r.pi;
    pack_in.cut = s4_r.cut;
    pack_in.ins_end = s4_r.ins_end;
    pack_in.pend = s4_r.pend;
    tuple_out.guard = guard;
    tuple_out.app = s4_r.lbat;
    tuple_out.ref_tag = s4_r.reftag;
  end

  assign insert_qword = tuple_pack(tuple_out);

  ocn_pi_pack u_pack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (s4_valid_r),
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
      s0_take && cfg_r.mode != PM_PASS |-> cfg_r.pi_type != 2'd0)
  else $error("ocn_pi: PI chunk without a PI type");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_take && cfg_r.mode != PM_PASS && !s0_beat.chunk_end |-> s0_beat.count == 6'd32)
  else $error("ocn_pi: short beat inside a PI chunk");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_take && cfg_r.mode != PM_PASS |-> s0_beat.count[2:0] == '0)
  else $error("ocn_pi: PI chunk not cut on a qword");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_take && first_r && cfg_r.resume && has_pi |-> pos != '0 && pos <= blk_qw)
  else $error("ocn_pi: resumed chunk not inside a block");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_take && first_r && cfg_r.resume && cfg_r.mode == PM_INSERT |-> pos != '0 && pos < blk_qw)
  else $error("ocn_pi: resumed chunk not inside a block");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_take && first_r && s0_beat.chunk_end && cfg_r.mode == PM_STRIP |-> !(s0.pi && beat_qw == 3'd1))
  else $error("ocn_pi: strip chunk of a PI qword alone");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      guard_rd && guard_wr |-> tag_2_r != tag_3_r)
  else $error("ocn_pi: saved guard read as it is written");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_valid |-> s0_beat.count != '0)
  else $error("ocn_pi: empty beat");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out
  ))
  else $error("ocn_pi: output changed while stalled");
`endif

endmodule
