module ocn_tag_pool
  import ocn_pkg::*;
  import ocn_tag_pool_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // free list
    output logic o_free_tag_valid,
    input  logic i_free_tag_ready,
    output tag_t o_free_tag,

    // allocation from the parser
    input  logic       i_tag_alloc_valid,
    output logic       o_tag_alloc_ready,
    input  tag_alloc_t i_tag_alloc,

    // transfer requests and completions
    input  logic      i_fw_xfer_valid,
    output logic      o_fw_xfer_ready,
    input  xfer_msg_t i_fw_xfer,
    input  logic      i_be_xfer_valid,
    output logic      o_be_xfer_ready,
    input  xfer_msg_t i_be_xfer,

    // transfer dones
    output logic       o_fw_done_valid,
    input  logic       i_fw_done_ready,
    output xfer_done_t o_fw_done,
    output logic       o_be_done_valid,
    input  logic       i_be_done_ready,
    output xfer_done_t o_be_done,

    // data mover
    output logic         o_xfer_valid,
    input  logic         i_xfer_ready,
    output xfer_t        o_xfer,
    input  logic         i_xfer_end_valid,
    output logic         o_xfer_end_ready,
    input  xfer_end_t    i_xfer_end,
    input  logic         i_cmd_ctx_rd_valid,
    input  tag_t         i_cmd_ctx_rd_tag,
    output tag_cmd_ctx_t o_cmd_ctx_rd_data,

    // completion engine
    output logic         o_cpl_req_valid,
    input  logic         i_cpl_req_ready,
    output cpl_req_t     o_cpl_req,
    input  logic         i_cpl_release_valid,
    output logic         o_cpl_release_ready,
    input  cpl_release_t i_cpl_release,

    // fetch arbiter credits
    output logic      o_tag_free_valid,
    output tag_free_t o_tag_free,

    // queue context
    input  logic    i_qbcast_valid,
    output logic    o_qbcast_ready,
    input  qbcast_t i_qbcast,
    input  logic    i_sq_outst_rd_valid,
    input  qidx_t   i_sq_outst_rd_qidx,
    output logic    o_sq_outst_rd_data,

    // events
    output logic o_evt_valid,
    input  logic i_evt_ready,
    output evt_t o_evt,

    // levels
    input  logic [FUNCS-1:0] i_func_rst,
    output logic [FUNCS-1:0] o_tags_zero
);

  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  // events in the four pipeline stages plus the one being admitted
  localparam int OUT_ROOM = 5;
  localparam int BLK_W = 11;

  // admission
  logic         [OUT_COUNT_W-1:0] xfer_count;
  logic         [     OWED_W-1:0] fw_done_count;
  logic         [     OWED_W-1:0] be_done_count;
  logic         [     OWED_W-1:0] fw_owed_r;
  logic         [     OWED_W-1:0] be_owed_r;
  logic                           fw_owed_up;
  logic                           be_owed_up;
  logic                           fw_owed_down;
  logic                           be_owed_down;
  logic                           fw_done_room;
  logic                           be_done_room;
  logic         [OUT_COUNT_W-1:0] cpl_count;
  logic         [OUT_COUNT_W-1:0] evt_count;
  room_t                          room;
  logic                           a_valid;
  event_t                         a_event;
  tag_info_t                      a_info;
  logic                           a_count_inc;
  logic                           a_seen;
  logic         [        TAG_W:0] alloc_mark;

  // pipeline
  logic                           p1_valid_r;
  event_t                         p1_r;
  tag_t                           p1_state_tag_r;
  tag_t                           p1_info_tag_r;
  tag_t                           p1_words_tag_r;
  tag_t                           p1_ctx_tag_r;
  tag_info_t                      p1_info_r;
  tag_cmd_ctx_t                   p1_cmd_r;
  logic                           p1_count_inc_r;
  logic                           p1_seen_r;
  logic                           p1_known;
  logic         [       XLEN_W:0] p1_end;
  logic                           p1_total_ok;
  blk_ok_t                        p1_off_blk;
  blk_ok_t                        p1_len_blk;

  logic                           p2_valid_r;
  event_t                         p2_r;
  tag_info_t                      p2_info_r;
  logic                           p2_count_inc_r;
  logic                           p2_known_r;
  logic         [       XLEN_W:0] p2_end_r;
  logic                           p2_total_ok_r;
  blk_ok_t                        p2_off_blk_r;
  blk_ok_t                        p2_len_blk_r;
  tag_state_t                     state_ram;
  tag_info_t                      info_ram;
  cpl_words_t                     words_ram;
  tag_info_t                      p2_info;
  logic                           p2_fwd1;
  logic                           p2_fwd2;
  logic                           p2_fwd3;
  logic                           p2_func_rst;
  logic         [   NUM_FUNC-1:0] func_rst_all;

  logic                           p3_valid_r;
  event_t                         p3_r;
  tag_t                           p3_words_tag_r;
  logic                           p3_count_inc_r;
  logic                           p3_known_r;
  logic         [       XLEN_W:0] p3_end_r;
  logic                           p3_end_le_total_r;
  logic                           p3_total_ok_r;
  blk_ok_t                        p3_off_blk_r;
  blk_ok_t                        p3_len_blk_r;
  tag_state_t                     p3_state_ram_r;
  cpl_words_t                     p3_words_ram_r;
  tag_info_t                      p3_info_r;
  logic                           p3_fwd1_r;
  logic                           p3_fwd2_r;
  logic                           p3_fwd3_r;
  logic                           p3_words_fwd1_r;
  logic                           p3_words_fwd2_r;
  logic                           p3_func_rst_r;
  qidx_t                          p3_qidx;
  logic                           p3_tag_event;

  // recently written tag state and words, newest first
  logic                           hist1_valid_r;
  tag_t                           hist1_tag_r;
  tag_state_t                     hist1_state_r;
  cpl_words_t                     hist1_words_r;
  logic                           hist2_valid_r;
  tag_t                           hist2_tag_r;
  tag_state_t                     hist2_state_r;
  cpl_words_t                     hist2_words_r;
  tag_state_t                     hist3_state_r;
  logic                           len_wr_r;
  tag_t         [  LEN_PARTS-1:0] len_wr_tag_r;

  // step results
  tag_state_t                     cur;
  cpl_words_t                     cur_words;
  tag_state_t                     nxt;
  cpl_words_t                     nxt_words;
  logic                           words_wr;
  logic                           do_xfer;
  xfer_t                          xfer_out;
  logic                           do_done;
  logic                           done_to_fw;
  xfer_done_t                     done_out;
  logic                           do_cpl;
  cpl_req_t                       cpl_out;
  logic                           do_evt;
  evt_t                           evt_out;
  logic                           do_free;
  logic                           free_counted;
  logic                           cnt_inc;
  logic                           cnt_dec;
  logic                           cnt_clear;

  logic                           p4_xfer_r;
  xfer_t                          p4_xfer_data_r;
  logic                           p4_done_r;
  logic                           p4_done_fw_r;
  xfer_done_t                     p4_done_data_r;
  logic                           p4_cpl_r;
  cpl_req_t                       p4_cpl_data_r;
  logic                           p4_evt_r;
  evt_t                           p4_evt_data_r;
  logic                           p4_free_r;
  logic                           p4_free_counted_r;
  tag_t                           p4_tag_r;
  tag_free_t                      p4_free_data_r;
  logic                           p4_cnt_inc_r;
  logic                           p4_cnt_dec_r;
  logic                           p4_cnt_clear_r;
  qidx_t                          p4_qidx_r;

  logic                           xfer_in_ready;
  logic                           fw_done_in_ready;
  logic                           be_done_in_ready;
  logic                           fw_done_q_valid;
  logic                           fw_done_q_ready;
  xfer_done_t                     fw_done_q;
  logic                           be_done_q_valid;
  logic                           be_done_q_ready;
  xfer_done_t                     be_done_q;
  logic                           cpl_in_ready;
  logic                           evt_in_ready;

  // Admission. Each output queue keeps room for every event in flight, and an
  // event needs room only in the queues it can push. The owed counts take a
  // request from stage 1, so a request still in stage 1 is added here.
  assign fw_done_room = fw_owed_up ? fw_owed_r < OWED_W'(DONE_DEPTH - 1)
      : fw_owed_r < OWED_W'(DONE_DEPTH);
  assign be_done_room = be_owed_up ? be_owed_r < OWED_W'(DONE_DEPTH - 1)
      : be_owed_r < OWED_W'(DONE_DEPTH);
  assign room = '{
          xfer: xfer_count <= OUT_COUNT_W'(OUT_DEPTH - OUT_ROOM),
          fw_done: fw_done_room,
          be_done: be_done_room,
          cpl: cpl_count <= OUT_COUNT_W'(OUT_DEPTH - OUT_ROOM),
          evt: evt_count <= OUT_COUNT_W'(OUT_DEPTH - OUT_ROOM)
      };

  ocn_tag_intake u_intake (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_room             (room),
      .i_tag_alloc_valid  (i_tag_alloc_valid),
      .o_tag_alloc_ready  (o_tag_alloc_ready),
      .i_tag_alloc        (i_tag_alloc),
      .i_fw_xfer_valid    (i_fw_xfer_valid),
      .o_fw_xfer_ready    (o_fw_xfer_ready),
      .i_fw_xfer          (i_fw_xfer),
      .i_be_xfer_valid    (i_be_xfer_valid),
      .o_be_xfer_ready    (o_be_xfer_ready),
      .i_be_xfer          (i_be_xfer),
      .i_xfer_end_valid   (i_xfer_end_valid),
      .o_xfer_end_ready   (o_xfer_end_ready),
      .i_xfer_end         (i_xfer_end),
      .i_cpl_release_valid(i_cpl_release_valid),
      .o_cpl_release_ready(o_cpl_release_ready),
      .i_cpl_release      (i_cpl_release),
      .i_qbcast_valid     (i_qbcast_valid),
      .o_qbcast_ready     (o_qbcast_ready),
      .i_qbcast           (i_qbcast),
      .o_event_valid      (a_valid),
      .o_event            (a_event),
      .o_info             (a_info),
      .o_count_inc        (a_count_inc),
      .o_seen             (a_seen),
      .o_alloc_mark       (alloc_mark)
  );

  // stage 1: RAM reads, allocation writes, range arithmetic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r     <= 1'b0;
      p1_count_inc_r <= 1'b0;
    end else begin
      p1_valid_r     <= a_valid;
      p1_count_inc_r <= a_count_inc;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_seen_r <= a_seen;
    p1_r      <= a_event;
    p1_info_r <= a_info;
    p1_cmd_r  <= i_tag_alloc.cmd;
  end

  // RAM address copies
  // Each tag RAM is a bank of 32 to 128 macros, so each gets its own copy of
  // the tag register. The keep attribute stops synthesis from merging them.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (a_valid) begin
      p1_state_tag_r <= a_event.tag;
      p1_info_tag_r  <= a_event.tag;
      p1_words_tag_r <= a_event.tag;
      p1_ctx_tag_r   <= a_event.tag;
    end
  end

  ocn_ram_1r1w #(
      .WIDTH($bits(tag_state_t)),
      .DEPTH(NUM_TAG)
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_wr_en  (hist1_valid_r),
      .i_wr_addr(hist1_tag_r),
      .i_wr_data(hist1_state_r),
      .i_rd_en  (p1_valid_r),
      .i_rd_addr(p1_state_tag_r),
      .o_rd_data(state_ram)
  );

  ocn_ram_1r1w #(
      .WIDTH($bits(tag_info_t)),
      .DEPTH(NUM_TAG)
  ) u_info_ram (
      .i_clk    (i_clk),
      .i_wr_en  (p1_valid_r && p1_r.kind == EV_ALLOC),
      .i_wr_addr(p1_info_tag_r),
      .i_wr_data(p1_info_r),
      .i_rd_en  (p1_valid_r),
      .i_rd_addr(p1_info_tag_r),
      .o_rd_data(info_ram)
  );

  ocn_ram_1r1w #(
      .WIDTH($bits(cpl_words_t)),
      .DEPTH(NUM_TAG)
  ) u_words_ram (
      .i_clk    (i_clk),
      .i_wr_en  (p3_valid_r && words_wr),
      .i_wr_addr(p3_words_tag_r),
      .i_wr_data(nxt_words),
      .i_rd_en  (p1_valid_r),
      .i_rd_addr(p1_words_tag_r),
      .o_rd_data(words_ram)
  );

  ocn_tag_ctx u_ctx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ctx_wr_valid(p1_valid_r && p1_r.kind == EV_ALLOC),
      .i_ctx_wr_tag(p1_ctx_tag_r),
      .i_ctx_wr(p1_cmd_r),
      .i_len_wr_valid(len_wr_r),
      .i_len_wr_tag(len_wr_tag_r),
      .i_len_wr_known(hist1_state_r.len_fixed),
      .i_len_wr_xdir(hist1_state_r.xdir),
      .i_len_wr_host_len(hist1_state_r.host_len),
      .i_cmd_ctx_rd_valid(i_cmd_ctx_rd_valid),
      .i_cmd_ctx_rd_tag(i_cmd_ctx_rd_tag),
      .o_cmd_ctx_rd_data(o_cmd_ctx_rd_data)
  );

  function automatic blk_ok_t blk_aligned(xlen_t value);
    blk_ok_t ok;
    logic [XLEN_W-4:0] eighths;
    logic signed [BLK_W-1:0] sum65;
    logic signed [BLK_W-1:0] sum513;

    // 64 and 512 are -1 modulo 65 and 513, so alternating digit sums decide
    // divisibility by 520 = 8 * 65 and 4104 = 8 * 513 without a divider
    eighths = value[XLEN_W-1:3];
    sum65 = BLK_W'(eighths[5:0]) - BLK_W'(eighths[11:6]) + BLK_W'(eighths[17:12])
        - BLK_W'(eighths[20:18]);
    sum513 = BLK_W'(eighths[8:0]) - BLK_W'(eighths[17:9]) + BLK_W'(eighths[20:18]);
    ok.b512 = value[8:0] == '0;
    ok.b4k = value[11:0] == '0;
    ok.b520 = value[2:0] == '0 && (sum65 == 0 || sum65 == 65 || sum65 == -65);
    ok.b4104 = value[2:0] == '0 && (sum513 == 0 || sum513 == 513);
    return ok;
  endfunction

  // an allocation has moved the mark past its own tag already
  assign p1_known = (p1_r.kind == EV_ALLOC) ? p1_seen_r : {1'b0, p1_r.tag} < alloc_mark;
  assign p1_end = {1'b0, p1_r.offset} + {1'b0, p1_r.length};
  assign p1_total_ok = p1_r.total_len != '0 && p1_r.total_len <= xlen_t'(MDTS_BYTES);
  assign p1_off_blk = blk_aligned(p1_r.offset);
  assign p1_len_blk = blk_aligned(p1_r.length);

  // stage 2: RAM data, function reset lookup, forwarding selects
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r     <= 1'b0;
      p2_count_inc_r <= 1'b0;
    end else begin
      p2_valid_r     <= p1_valid_r;
      p2_count_inc_r <= p1_valid_r && p1_count_inc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_r          <= p1_r;
    p2_info_r     <= p1_info_r;
    p2_known_r    <= p1_known;
    p2_end_r      <= p1_end;
    p2_total_ok_r <= p1_total_ok;
    p2_off_blk_r  <= p1_off_blk;
    p2_len_blk_r  <= p1_len_blk;
  end

  assign p2_info = (p2_r.kind == EV_ALLOC) ? p2_info_r : info_ram;
  assign p3_tag_event = p3_r.kind != EV_QB;

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_func_rst
    if (f < FUNCS) begin : g_have
      assign func_rst_all[f] = i_func_rst[f];
    end else begin : g_none
      assign func_rst_all[f] = 1'b0;
    end
  end

  assign p2_func_rst = func_rst_all[p2_info.cpl.func];

  // The state word read in stage 1 misses the writes of the three events
  // ahead, which are in stage 3 now and in the two newest history entries.
  // The state RAM is written from the newest entry a cycle after the step,
  // because the step result cannot drive the macro pins in the same cycle.
  assign p2_fwd1 = p3_valid_r && p3_tag_event && p3_r.tag == p2_r.tag;
  assign p2_fwd2 = hist1_valid_r && hist1_tag_r == p2_r.tag;
  assign p2_fwd3 = hist2_valid_r && hist2_tag_r == p2_r.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r     <= 1'b0;
      p3_count_inc_r <= 1'b0;
    end else begin
      p3_valid_r     <= p2_valid_r;
      p3_count_inc_r <= p2_count_inc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p3_r              <= p2_r;
    p3_known_r        <= p2_known_r;
    p3_end_r          <= p2_end_r;
    p3_end_le_total_r <= p2_end_r <= {1'b0, p2_r.total_len};
    p3_total_ok_r     <= p2_total_ok_r;
    p3_off_blk_r      <= p2_off_blk_r;
    p3_len_blk_r      <= p2_len_blk_r;
    p3_state_ram_r    <= state_ram;
    p3_words_ram_r    <= words_ram;
    p3_info_r         <= p2_info;
    p3_func_rst_r     <= p2_func_rst;
  end

  // stage 3 address and forwarding copies
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      p3_words_tag_r <= p2_r.tag;
    end
    p3_fwd1_r       <= p2_fwd1;
    p3_fwd2_r       <= p2_fwd2;
    p3_fwd3_r       <= p2_fwd3;
    p3_words_fwd1_r <= p2_fwd1;
    p3_words_fwd2_r <= p2_fwd2;
  end

  // stage 3: state step
  always_comb begin
    cur = p3_fwd1_r ? hist1_state_r
        : (p3_fwd2_r ? hist2_state_r : (p3_fwd3_r ? hist3_state_r : p3_state_ram_r));
    cur_words = p3_words_fwd1_r ? hist1_words_r
        : (p3_words_fwd2_r ? hist2_words_r : p3_words_ram_r);
    if (!p3_known_r) begin
      cur.phase = PH_FREE;
    end
  end

  ocn_tag_step u_step (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (p3_valid_r),
      .i_event       (p3_r),
      .i_info        (p3_info_r),
      .i_cur         (cur),
      .i_cur_words   (cur_words),
      .i_func_rst    (p3_func_rst_r),
      .i_count_inc   (p3_count_inc_r),
      .i_end         (p3_end_r),
      .i_end_le_total(p3_end_le_total_r),
      .i_total_ok    (p3_total_ok_r),
      .i_off_blk     (p3_off_blk_r),
      .i_len_blk     (p3_len_blk_r),
      .o_nxt         (nxt),
      .o_nxt_words   (nxt_words),
      .o_words_wr    (words_wr),
      .o_do_xfer     (do_xfer),
      .o_xfer        (xfer_out),
      .o_do_done     (do_done),
      .o_done_to_fw  (done_to_fw),
      .o_done        (done_out),
      .o_do_cpl      (do_cpl),
      .o_cpl         (cpl_out),
      .o_do_evt      (do_evt),
      .o_evt         (evt_out),
      .o_do_free     (do_free),
      .o_free_counted(free_counted),
      .o_cnt_inc     (cnt_inc),
      .o_cnt_dec     (cnt_dec),
      .o_cnt_clear   (cnt_clear)
  );

  assign p3_qidx = (p3_r.kind == EV_QB) ? p3_r.qidx : p3_info_r.cpl.sqidx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist1_valid_r <= 1'b0;
      hist2_valid_r <= 1'b0;
      len_wr_r      <= 1'b0;
    end else begin
      hist1_valid_r <= p3_valid_r && p3_tag_event;
      hist2_valid_r <= hist1_valid_r;
      len_wr_r      <= p3_valid_r && (p3_r.kind == EV_ALLOC || (p3_r.kind == EV_XFER
          && (nxt.len_fixed != cur.len_fixed || nxt.xdir != cur.xdir)));
    end
  end

  always_ff @(posedge i_clk) begin
    hist1_tag_r   <= p3_r.tag;
    hist1_state_r <= nxt;
    hist1_words_r <= nxt_words;
    hist2_tag_r   <= hist1_tag_r;
    hist2_state_r <= hist1_state_r;
    hist2_words_r <= hist1_words_r;
    hist3_state_r <= hist2_state_r;
  end

  // the length RAMs are written with the state RAM, from the newest entry
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (p3_valid_r) begin
      for (int part = 0; part < LEN_PARTS; part++) begin
        len_wr_tag_r[part] <= p3_r.tag;
      end
    end
  end

  // stage 4: outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_xfer_r         <= 1'b0;
      p4_done_r         <= 1'b0;
      p4_cpl_r          <= 1'b0;
      p4_evt_r          <= 1'b0;
      p4_free_r         <= 1'b0;
      p4_free_counted_r <= 1'b0;
      p4_cnt_inc_r      <= 1'b0;
      p4_cnt_dec_r      <= 1'b0;
      p4_cnt_clear_r    <= 1'b0;
    end else begin
      p4_xfer_r         <= p3_valid_r && do_xfer;
      p4_done_r         <= p3_valid_r && do_done;
      p4_cpl_r          <= p3_valid_r && do_cpl;
      p4_evt_r          <= p3_valid_r && do_evt;
      p4_free_r         <= p3_valid_r && do_free;
      p4_free_counted_r <= p3_valid_r && free_counted;
      p4_cnt_inc_r      <= p3_valid_r && cnt_inc;
      p4_cnt_dec_r      <= p3_valid_r && cnt_dec;
      p4_cnt_clear_r    <= p3_valid_r && cnt_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    p4_xfer_data_r <= xfer_out;
    p4_done_fw_r   <= done_to_fw;
    p4_done_data_r <= done_out;
    p4_cpl_data_r  <= cpl_out;
    p4_evt_data_r  <= evt_out;
    p4_tag_r       <= p3_r.tag;
    p4_free_data_r <= '{func: p3_info_r.cpl.func, admin_pool: p3_info_r.cpl.admin_pool};
    p4_qidx_r      <= p3_qidx;
  end

  ocn_fifo #(
      .WIDTH($bits(xfer_t)),
      .DEPTH(OUT_DEPTH)
  ) u_xfer_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (p4_xfer_r),
      .o_in_ready (xfer_in_ready),
      .i_in_data  (p4_xfer_data_r),
      .o_out_valid(o_xfer_valid),
      .i_out_ready(i_xfer_ready),
      .o_out_data (o_xfer),
      .o_count    (xfer_count)
  );

  // dones owed to each source
  assign fw_owed_up   = p1_valid_r && p1_r.kind == EV_XFER && p1_r.from_fw;
  assign be_owed_up   = p1_valid_r && p1_r.kind == EV_XFER && !p1_r.from_fw;
  assign fw_owed_down = o_fw_done_valid && i_fw_done_ready;
  assign be_owed_down = o_be_done_valid && i_be_done_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fw_owed_r <= '0;
      be_owed_r <= '0;
    end else begin
      fw_owed_r <= fw_owed_r + OWED_W'(fw_owed_up) - OWED_W'(fw_owed_down);
      be_owed_r <= be_owed_r + OWED_W'(be_owed_up) - OWED_W'(be_owed_down);
    end
  end

  ocn_fifo_ram #(
      .WIDTH($bits(xfer_done_t)),
      .DEPTH(DONE_DEPTH)
  ) u_fw_done_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (p4_done_r && p4_done_fw_r),
      .o_in_ready (fw_done_in_ready),
      .i_in_data  (p4_done_data_r),
      .o_out_valid(fw_done_q_valid),
      .i_out_ready(fw_done_q_ready),
      .o_out_data (fw_done_q),
      .o_count    (fw_done_count)
  );

  // The done ports leave through skids. In a folded RAM queue the pop decides
  // whether a push bypasses the RAM, so a ready input straight into the queue
  // would reach every write mask pin in the same cycle.
  ocn_skid #(
      .WIDTH($bits(xfer_done_t))
  ) u_fw_done_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (fw_done_q_valid),
      .o_in_ready (fw_done_q_ready),
      .i_in_data  (fw_done_q),
      .o_out_valid(o_fw_done_valid),
      .i_out_ready(i_fw_done_ready),
      .o_out_data (o_fw_done)
  );

  ocn_fifo_ram #(
      .WIDTH($bits(xfer_done_t)),
      .DEPTH(DONE_DEPTH)
  ) u_be_done_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (p4_done_r && !p4_done_fw_r),
      .o_in_ready (be_done_in_ready),
      .i_in_data  (p4_done_data_r),
      .o_out_valid(be_done_q_valid),
      .i_out_ready(be_done_q_ready),
      .o_out_data (be_done_q),
      .o_count    (be_done_count)
  );

  ocn_skid #(
      .WIDTH($bits(xfer_done_t))
  ) u_be_done_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (be_done_q_valid),
      .o_in_ready (be_done_q_ready),
      .i_in_data  (be_done_q),
      .o_out_valid(o_be_done_valid),
      .i_out_ready(i_be_done_ready),
      .o_out_data (o_be_done)
  );

  ocn_fifo #(
      .WIDTH($bits(cpl_req_t)),
      .DEPTH(OUT_DEPTH)
  ) u_cpl_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (p4_cpl_r),
      .o_in_ready (cpl_in_ready),
      .i_in_data  (p4_cpl_data_r),
      .o_out_valid(o_cpl_req_valid),
      .i_out_ready(i_cpl_req_ready),
      .o_out_data (o_cpl_req),
      .o_count    (cpl_count)
  );

  ocn_fifo #(
      .WIDTH($bits(evt_t)),
      .DEPTH(OUT_DEPTH)
  ) u_evt_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (p4_evt_r),
      .o_in_ready (evt_in_ready),
      .i_in_data  (p4_evt_data_r),
      .o_out_valid(o_evt_valid),
      .i_out_ready(i_evt_ready),
      .o_out_data (o_evt),
      .o_count    (evt_count)
  );

  ocn_tag_free u_free (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_free_tag_valid(o_free_tag_valid),
      .i_free_tag_ready(i_free_tag_ready),
      .o_free_tag      (o_free_tag),
      .i_push_valid    (p4_free_r),
      .i_push_tag      (p4_tag_r)
  );

  assign o_tag_free_valid = p4_free_r;
  assign o_tag_free = p4_free_data_r;

  ocn_tag_count #(
      .FUNCS(FUNCS),
      .PEND (3)
  ) u_count (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_inc_valid        (a_valid && a_count_inc),
      .i_inc_func         (i_tag_alloc.cpl.func),
      .i_inc_qidx         (i_tag_alloc.cpl.sqidx),
      .i_pend_valid       ({p1_valid_r && p1_count_inc_r, p2_count_inc_r, p3_count_inc_r}),
      .i_pend_qidx        ({p1_r.qidx, p2_r.qidx, p3_r.qidx}),
      .i_rd_valid         (p3_valid_r && (p3_r.kind inside {EV_ALLOC, EV_REL, EV_QB})),
      .i_rd_qidx          (p3_qidx),
      .i_upd_inc          (p4_cnt_inc_r),
      .i_upd_dec          (p4_cnt_dec_r),
      .i_upd_clear        (p4_cnt_clear_r),
      .i_upd_qidx         (p4_qidx_r),
      .i_dec_valid        (p4_free_counted_r),
      .i_dec_func         (p4_free_data_r.func),
      .o_tags_zero        (o_tags_zero),
      .i_sq_outst_rd_valid(i_sq_outst_rd_valid),
      .i_sq_outst_rd_qidx (i_sq_outst_rd_qidx),
      .o_sq_outst_rd_data (o_sq_outst_rd_data)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p4_xfer_r |-> xfer_in_ready)
  else $error("ocn_tag_pool: transfer queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p4_done_r |-> (p4_done_fw_r ? fw_done_in_ready : be_done_in_ready))
  else $error("ocn_tag_pool: done queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fw_owed_r <= OWED_W'(DONE_DEPTH) && be_owed_r <= OWED_W'(DONE_DEPTH))
  else $error("ocn_tag_pool: more dones owed than the done queue holds");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fw_done_count <= fw_owed_r && be_done_count <= be_owed_r)
  else $error("ocn_tag_pool: done queued that was never owed");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(fw_owed_r == '0 && fw_owed_down) && !(be_owed_r == '0 && be_owed_down))
  else $error("ocn_tag_pool: owed count underflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p4_cpl_r |-> cpl_in_ready)
  else $error("ocn_tag_pool: completion queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p4_evt_r |-> evt_in_ready)
  else $error("ocn_tag_pool: event queue overflow");
`endif

endmodule
