module ocn_cpl
  import ocn_pkg::*;
  import ocn_cpl_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // completions from the tag pool
    input  logic     i_cpl_req_valid,
    output logic     o_cpl_req_ready,
    input  cpl_req_t i_cpl_req,

    // CQ head doorbells
    input  logic   i_cq_db_valid,
    output logic   o_cq_db_ready,
    input  cq_db_t i_cq_db,
    output logic   o_cq_db_taken,

    // SQ heads from the fetch engine
    input  logic     i_sq_head_valid,
    output logic     o_sq_head_ready,
    input  sq_head_t i_sq_head,

    // CQ static context
    output logic    o_cq_ctx_rd_valid,
    output qidx_t   o_cq_ctx_rd_qidx,
    input  cq_ctx_t i_cq_ctx_rd_data,

    // queue create and delete
    input  logic    i_qbcast_valid,
    output logic    o_qbcast_ready,
    // only the kind and the slot matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  qbcast_t i_qbcast,
    /* verilator lint_on UNUSEDSIGNAL */

    // CQE writes
    output logic      o_cqe_aw_valid,
    input  logic      i_cqe_aw_ready,
    output host_req_t o_cqe_aw,
    output logic      o_cqe_w_valid,
    input  logic      i_cqe_w_ready,
    output wr_beat_t  o_cqe_w,
    input  logic      i_cqe_b_valid,
    output logic      o_cqe_b_ready,
    input  logic      i_cqe_b,
    input  logic      i_cqe_w_sent,

    // tag release and interrupt notice
    output logic         o_cpl_release_valid,
    input  logic         i_cpl_release_ready,
    output cpl_release_t o_cpl_release,
    output logic         o_intr_evt_valid,
    input  logic         i_intr_evt_ready,
    output intr_evt_t    o_intr_evt,
    output logic         o_intr_push_valid,
    output func_t        o_intr_push_func,

    // events
    output logic o_evt_valid,
    input  logic i_evt_ready,
    output evt_t o_evt,

    // function reset and fatal status
    input  logic  i_cpl_flush_valid,
    output logic  o_cpl_flush_ready,
    input  func_t i_cpl_flush,
    output logic  o_cpl_flush_done_valid,
    output func_t o_cpl_flush_done,
    output logic  o_cpl_fatal_valid,
    output func_t o_cpl_fatal,
    output qid_t  o_cpl_fatal_qid,

    // levels
    input logic      [FUNCS-1:0] i_func_rst,
    input func_res_t [FUNCS-1:0] i_func_res
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int CQE_DEPTH = 8;
  localparam int PEND_DEPTH = 32;
  localparam int REL_DEPTH = 8;
  localparam int EVT_DEPTH = 4;
  localparam int SENT_DEPTH = 16;
  localparam int MAX_CHAINS = 16;
  localparam int CHAIN_W = $clog2(MAX_CHAINS + 1);
  localparam logic [1:0] DB_REASON_RANGE = 2'd2;
  localparam int LIVE_LOW_W = 5;
  localparam int LIVE_GROUPS = (NUM_QSLOT + 2 ** LIVE_LOW_W - 1) / 2 ** LIVE_LOW_W;

  // intake
  logic                                  cpl_valid;
  cpl_req_t                              cpl;
  logic                                  db_valid;
  cq_db_t                                db;
  logic                                  qb_valid;
  qb_kind_e                              qb_kind;
  qidx_t                                 qb_qidx;
  logic                                  qb_sq_create;
  logic                                  running_r;
  logic                                  qb_pop;

  // issue
  logic                                  pop_valid;
  chain_op_t                             pop;
  logic                                  flush_valid;
  qidx_t                                 flush_cq;
  logic                                  pop_starved_r;
  logic                                  room_cqe_r;
  logic                                  room_db_r;
  logic                                  room_chain_r;
  logic                                  issue_cqe;
  logic                                  issue_chain;
  logic       [                     1:0] inflight_cqe;
  logic       [                     1:0] inflight_db;
  logic       [                     1:0] inflight_chain;
  logic       [ $clog2(CQE_DEPTH+1)-1:0] cqe_count;
  logic       [$clog2(PEND_DEPTH+1)-1:0] pend_count;
  logic       [ $clog2(REL_DEPTH+1)-1:0] rel_count;
  logic       [ $clog2(EVT_DEPTH+1)-1:0] evt_count;
  logic       [$clog2(SENT_DEPTH+1)-1:0] sent_count;
  logic       [             CHAIN_W-1:0] chains_r;
  logic                                  pick_pop;
  logic                                  pick_flush;
  logic                                  pick_qb;
  logic                                  pick_db;
  logic                                  pick_cpl;
  logic                                  issue;
  cpl_op_t                               issue_op;

  // stage 1
  logic                                  s1_valid_r;
  cpl_op_t                               s1_r;
  tag_t                                  s1_link_tag_r;
  tag_t                                  s1_words_tag_r;
  cq_state_t                             ram_state;
  qptr_t                                 ram_head;
  tag_t                                  ram_link;
  cpl_words_t                            ram_words;
  logic                                  sent_find_hit;
  qptr_t                                 sent_find_slot;

  // stage 2
  logic                                  s2_valid_r;
  cpl_op_t                               s2_r;
  cq_state_t                             s2_state_r;
  qptr_t                                 s2_head_r;
  logic                                  s2_unsent_r;
  qptr_t                                 s2_unsent_slot_r;
  qptr_t                                 written_tail;
  cq_ctx_t                               ctx;
  cq_state_t                             state;
  qptr_t                                 head;
  tag_t                                  link;
  cpl_words_t                            words;
  qptr_t                                 tail_next;
  logic                                  tail_wrap;
  logic                                  full;
  logic                                  full_after_db;
  logic                                  in_reset;
  logic                                  cq_live;
  logic       [           NUM_QSLOT-1:0] cq_live_r;
  qidx_t                                 live_rd_cq_r;
  logic       [          LIVE_LOW_W-1:0] create_low_r;
  logic       [         LIVE_GROUPS-1:0] create_group_r;
  logic                                  db_in_range;
  cq_state_t                             state_next;
  logic                                  state_wr;
  logic                                  head_wr;
  qptr_t                                 head_next;
  logic                                  link_wr;
  logic                                  words_wr;
  logic                                  act_cqe;
  logic                                  act_release;
  logic                                  act_evt;
  logic                                  chain_up;
  logic                                  chain_down;
  logic                                  chain_next;
  tag_t                                  chain_tag;
  logic       [                    17:0] addr_low;
  logic                                  w1_valid_r;
  logic                                  w2_valid_r;
  qidx_t                                 w1_cq_r;
  qidx_t                                 w2_cq_r;
  cq_state_t                             w1_state_r;
  cq_state_t                             w2_state_r;
  logic                                  w1_head_r;
  logic                                  w2_head_r;
  qptr_t                                 w1_head_value_r;
  qptr_t                                 w2_head_value_r;
  logic                                  w1_link_r;
  logic                                  w2_link_r;
  tag_t                                  w1_link_addr_r;
  tag_t                                  w2_link_addr_r;
  tag_t                                  w1_link_value_r;
  tag_t                                  w2_link_value_r;
  tag_t                                  link_wr_addr_r;
  logic                                  chain_in_ready;
  chain_op_t                             chain_in;
  logic                                  chain_head_load;
  logic                                  chain_q_push;
  logic                                  chain_q_pop;
  logic                                  chain_q_valid;
  chain_op_t                             chain_q_out;

  // stage 3
  logic                                  s3_cqe_r;
  logic                                  s3_release_r;
  logic                                  s3_evt_r;
  qidx_t                                 s3_cq_r;
  tag_t                                  s3_tag_r;
  qid_t                                  s3_sqid_r;
  cid_t                                  s3_cid_r;
  logic       [                    31:0] s3_dw0_r;
  logic       [                    31:0] s3_dw1_r;
  status_t                               s3_status_r;
  logic                                  s3_phase_r;
  logic       [                    16:0] s3_addr_low_r;
  logic                                  s3_carry_r;
  logic       [                    46:0] s3_base_high_r;
  func_t                                 s3_func_r;
  vec_t                                  s3_vector_r;
  logic                                  s3_ien_r;
  logic       [                    11:0] s3_qid_r;
  qptr_t                                 s3_db_head_r;
  qptr_t                                 s3_slot_r;
  qptr_t                                 sq_head;
  cqe_out_t                              cqe_out;
  cpl_pend_t                             pend;
  evt_t                                  evt_in;
  logic                                  evt_in_ready;

  // inputs
  ocn_skid #(
      .WIDTH($bits(cpl_req_t))
  ) u_cpl_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_cpl_req_valid),
      .o_in_ready (o_cpl_req_ready),
      .i_in_data  (i_cpl_req),
      .o_out_valid(cpl_valid),
      .i_out_ready(pick_cpl),
      .o_out_data (cpl)
  );

  ocn_skid #(
      .WIDTH($bits(cq_db_t))
  ) u_db_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_cq_db_valid),
      .o_in_ready (o_cq_db_ready),
      .i_in_data  (i_cq_db),
      .o_out_valid(db_valid),
      .i_out_ready(pick_db),
      .o_out_data (db)
  );

  ocn_skid #(
      .WIDTH($bits(qb_kind_e) + QIDX_W)
  ) u_qb_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_qbcast_valid),
      .o_in_ready (o_qbcast_ready),
      .i_in_data  ({i_qbcast.kind, i_qbcast.qidx}),
      .o_out_valid(qb_valid),
      .i_out_ready(qb_pop),
      .o_out_data ({qb_kind, qb_qidx})
  );

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // An SQ create clears the head copy through the write port of the head
  // messages, which wait for that cycle.
  assign qb_sq_create = qb_valid && qb_kind == QB_SQ_CREATE;
  assign qb_pop = pick_qb || (qb_valid && qb_kind != QB_CQ_CREATE);
  assign o_sq_head_ready = running_r && !qb_sq_create;

  ocn_ram_1r1w #(
      .WIDTH(QPTR_W),
      .DEPTH(NUM_QSLOT)
  ) u_sq_head (
      .i_clk    (i_clk),
      .i_wr_en  (qb_sq_create || (i_sq_head_valid && o_sq_head_ready)),
      .i_wr_addr(qb_sq_create ? qb_qidx : i_sq_head.qidx),
      .i_wr_data(qb_sq_create ? '0 : i_sq_head.head),
      .i_rd_en  (act_cqe),
      .i_rd_addr(words.sqidx),
      .o_rd_data(sq_head)
  );

  // issue: room for whatever the operations in flight may push or start
  always_comb begin
    inflight_cqe   = '0;
    inflight_db    = '0;
    inflight_chain = '0;
    if (s1_valid_r && s1_r.kind inside {CO_CPL, CO_POP}) inflight_cqe++;
    if (s2_valid_r && s2_r.kind inside {CO_CPL, CO_POP}) inflight_cqe++;
    if (s1_valid_r && s1_r.kind == CO_DB) inflight_db++;
    if (s2_valid_r && s2_r.kind == CO_DB) inflight_db++;
    if (s1_valid_r && s1_r.kind inside {CO_DB, CO_FLUSH}) inflight_chain++;
    if (s2_valid_r && s2_r.kind inside {CO_DB, CO_FLUSH}) inflight_chain++;
  end

  // Stage 3 pushes what stage 2 decided, so three operations may be ahead.
  // The room flags are registered to keep the sums off the context read
  // port. They count the operation issued now, and a queue pop shows a
  // cycle later.
  assign issue_cqe   = pick_cpl || pick_pop;
  assign issue_chain = pick_db || pick_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_cqe_r   <= 1'b1;
      room_db_r    <= 1'b1;
      room_chain_r <= 1'b1;
    end else begin
      room_cqe_r <=
          32'(cqe_count) + 32'(inflight_cqe) + 32'(s3_cqe_r) + 32'(issue_cqe) < CQE_DEPTH &&
          32'(pend_count) + 32'(inflight_cqe) + 32'(s3_cqe_r) + 32'(issue_cqe) < PEND_DEPTH &&
          32'(rel_count) + 32'(inflight_cqe) + 32'(s3_release_r) + 32'(issue_cqe) < REL_DEPTH &&
          32'(sent_count) + 32'(inflight_cqe) + 32'(s3_cqe_r) + 32'(issue_cqe) < SENT_DEPTH;
      room_db_r <= 32'(evt_count) + 32'(inflight_db) + 32'(s3_evt_r) + 32'(pick_db) < EVT_DEPTH;
      room_chain_r <= 32'(chains_r) + 32'(inflight_chain) + 32'(issue_chain) < MAX_CHAINS;
    end
  end

  // chain pops get every other slot at least, then creates, flushes,
  // doorbells and completions
  always_comb begin
    pick_pop   = 1'b0;
    pick_flush = 1'b0;
    pick_qb    = 1'b0;
    pick_db    = 1'b0;
    pick_cpl   = 1'b0;
    if (pop_valid && room_cqe_r && pop_starved_r) begin
      pick_pop = 1'b1;
    end else if (qb_valid && qb_kind == QB_CQ_CREATE) begin
      pick_qb = 1'b1;
    end else if (flush_valid && room_chain_r) begin
      pick_flush = 1'b1;
    end else if (db_valid && room_db_r && room_chain_r) begin
      pick_db = 1'b1;
    end else if (cpl_valid && room_cqe_r) begin
      pick_cpl = 1'b1;
    end else if (pop_valid && room_cqe_r) begin
      pick_pop = 1'b1;
    end
  end

  assign issue = pick_pop || pick_flush || pick_qb || pick_db || pick_cpl;
  assign o_cq_db_taken = pick_db;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_starved_r <= 1'b0;
    end else begin
      pop_starved_r <= pop_valid && !pick_pop;
    end
  end

  always_comb begin
    issue_op = '0;
    if (pick_pop) begin
      issue_op.kind = CO_POP;
      issue_op.cq   = pop.cq;
      issue_op.tag  = pop.tag;
    end else if (pick_flush) begin
      issue_op.kind = CO_FLUSH;
      issue_op.cq   = flush_cq;
    end else if (pick_qb) begin
      issue_op.kind = CO_CREATE;
      issue_op.cq   = qb_qidx;
    end else if (pick_db) begin
      issue_op.kind = CO_DB;
      issue_op.cq = db.qidx;
      issue_op.db_head = db.head;
    end else begin
      issue_op.kind = CO_CPL;
      issue_op.cq = cpl.ctx.cqidx;
      issue_op.tag = cpl.tag;
      issue_op.words.sqidx = cpl.ctx.sqidx;
      issue_op.words.sqid = cpl.ctx.sqid;
      issue_op.words.cid = cpl.ctx.cid;
      issue_op.words.dw0 = cpl.dw0;
      issue_op.words.dw1 = cpl.dw1;
      issue_op.words.status = cpl.status;
    end
  end

  assign o_cq_ctx_rd_valid = issue;
  assign o_cq_ctx_rd_qidx  = issue_op.cq;

  // stage 0 reads the CQ word and the head
  ocn_ram_1r1w #(
      .WIDTH($bits(cq_state_t)),
      .DEPTH(NUM_QSLOT)
  ) u_state (
      .i_clk    (i_clk),
      .i_wr_en  (state_wr),
      .i_wr_addr(s2_r.cq),
      .i_wr_data(state_next),
      .i_rd_en  (issue),
      .i_rd_addr(issue_op.cq),
      .o_rd_data(ram_state)
  );

  ocn_ram_1r1w #(
      .WIDTH(QPTR_W),
      .DEPTH(NUM_QSLOT)
  ) u_head (
      .i_clk    (i_clk),
      .i_wr_en  (head_wr),
      .i_wr_addr(s2_r.cq),
      .i_wr_data(head_next),
      .i_rd_en  (issue),
      .i_rd_addr(issue_op.cq),
      .o_rd_data(ram_head)
  );

  // stage 1 reads the link and words of a popped tag
  // The tag RAMs span 8 and 64 macros, so their addresses come from register
  // copies of their own and not from the chain queue. A link is written a
  // cycle after its decision, so the two forwarded writes still cover it.
  ocn_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAG)
  ) u_link (
      .i_clk    (i_clk),
      .i_wr_en  (w1_link_r),
      .i_wr_addr(link_wr_addr_r),
      .i_wr_data(w1_link_value_r),
      .i_rd_en  (s1_valid_r && s1_r.kind == CO_POP),
      .i_rd_addr(s1_link_tag_r),
      .o_rd_data(ram_link)
  );

  ocn_ram_1r1w #(
      .WIDTH($bits(cpl_words_t)),
      .DEPTH(NUM_TAG)
  ) u_words (
      .i_clk    (i_clk),
      .i_wr_en  (words_wr),
      .i_wr_addr(s2_r.tag),
      .i_wr_data(s2_r.words),
      .i_rd_en  (s1_valid_r && s1_r.kind == CO_POP),
      .i_rd_addr(s1_words_tag_r),
      .o_rd_data(ram_words)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
    end
  end

  // Stage 1 loads whether or not it is valid, which keeps the issue pick off
  // a wide enable. Every use of it is qualified by its valid.
  always_ff @(posedge i_clk) begin
    s1_r <= issue_op;
    if (s1_valid_r) begin
      s2_r <= s1_r;
      s2_state_r <= ram_state;
      s2_head_r <= ram_head;
    end
  end

  // CQEs decided and not yet sent on the host W channel
  ocn_cpl_sent #(
      .DEPTH(SENT_DEPTH)
  ) u_sent (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(s3_cqe_r),
      .i_push_cq   (s3_cq_r),
      .i_push_slot (s3_slot_r),
      .i_sent      (i_cqe_w_sent),
      .o_count     (sent_count),
      .i_find_cq   (s1_r.cq),
      .o_find_hit  (sent_find_hit),
      .o_find_slot (sent_find_slot)
  );

  // The stage 1 search misses the CQEs of the two operations ahead, now in
  // stages 2 and 3, so they are compared here. Both are newer than any entry
  // of the queue.
  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_unsent_r <= sent_find_hit || (s3_cqe_r && s3_cq_r == s1_r.cq) ||
          (act_cqe && s2_r.cq == s1_r.cq);
      if (sent_find_hit) begin
        s2_unsent_slot_r <= sent_find_slot;
      end else if (s3_cqe_r && s3_cq_r == s1_r.cq) begin
        s2_unsent_slot_r <= s3_slot_r;
      end else begin
        s2_unsent_slot_r <= state.tail;
      end
    end
  end

  // Address copies for the tag RAMs and the live flags. A create has
  // its slot decoded by groups of 32 a stage ahead of the flag write.
  (* keep *)
  always_ff @(posedge i_clk) begin
    s1_link_tag_r  <= issue_op.tag;
    s1_words_tag_r <= issue_op.tag;
    if (s1_valid_r && s1_r.kind == CO_FLUSH) begin
      live_rd_cq_r <= s1_r.cq;
    end
    if (s1_valid_r && s1_r.kind == CO_CREATE) begin
      create_low_r   <= LIVE_LOW_W'(s1_r.cq);
      create_group_r <= LIVE_GROUPS'(1) << (int'(s1_r.cq) >> LIVE_LOW_W);
    end
  end

  // Stage 2 decides. The RAM reads miss the writes of the two operations
  // ahead, which are forwarded here.
  assign ctx = i_cq_ctx_rd_data;

  always_comb begin
    state = s2_state_r;
    if (w1_valid_r && w1_cq_r == s2_r.cq) begin
      state = w1_state_r;
    end else if (w2_valid_r && w2_cq_r == s2_r.cq) begin
      state = w2_state_r;
    end
    head = s2_head_r;
    if (w1_head_r && w1_cq_r == s2_r.cq) begin
      head = w1_head_value_r;
    end else if (w2_head_r && w2_cq_r == s2_r.cq) begin
      head = w2_head_value_r;
    end
    link = ram_link;
    if (w1_link_r && w1_link_addr_r == s2_r.tag) begin
      link = w1_link_value_r;
    end else if (w2_link_r && w2_link_addr_r == s2_r.tag) begin
      link = w2_link_value_r;
    end
  end

  assign words = (s2_r.kind == CO_POP) ? ram_words : s2_r.words;
  assign tail_wrap = state.tail == ctx.size_m1;
  assign tail_next = tail_wrap ? '0 : state.tail + 1'b1;
  assign full = tail_next == head;
  assign full_after_db = tail_next == s2_r.db_head;
  assign in_reset = i_func_rst[FIDX_W'(ctx.func)];
  assign cq_live = cq_live_r[live_rd_cq_r];

  // The new head lies between the old head and the oldest CQE whose W beat
  // has not gone out, both ends included. Slots past that were decided but
  // the host cannot have seen them.
  assign written_tail = s2_unsent_r ? s2_unsent_slot_r : state.tail;
  assign db_in_range = (head <= written_tail) ?
      (s2_r.db_head >= head && s2_r.db_head <= written_tail) :
      (s2_r.db_head >= head || s2_r.db_head <= written_tail);

  always_comb begin
    state_next = state;
    state_wr = 1'b0;
    head_wr = 1'b0;
    head_next = s2_r.db_head;
    link_wr = 1'b0;
    words_wr = 1'b0;
    act_cqe = 1'b0;
    act_release = 1'b0;
    act_evt = 1'b0;
    chain_up = 1'b0;
    chain_down = 1'b0;
    chain_next = 1'b0;
    chain_tag = state.park_head;
    if (s2_valid_r) begin
      state_wr = 1'b1;
      unique case (s2_r.kind)
        CO_CPL: begin
          if (in_reset) begin
            act_release = 1'b1;
          end else if (state.park_valid || full) begin
            // park behind the entries already waiting
            words_wr = 1'b1;
            state_next.park_tail = s2_r.tag;
            if (state.park_valid) begin
              link_wr = 1'b1;
            end else begin
              state_next.park_valid = 1'b1;
              state_next.park_head  = s2_r.tag;
            end
          end else begin
            act_cqe = 1'b1;
          end
        end
        CO_DB: begin
          if (db_in_range) begin
            head_wr = 1'b1;
            if (!in_reset && state.park_valid && !state.chain && !full_after_db) begin
              state_next.chain = 1'b1;
              chain_up = 1'b1;
              chain_next = 1'b1;
            end
          end else begin
            act_evt = 1'b1;
          end
        end
        CO_POP: begin
          // a chain stops on a full CQ until the next head doorbell restarts it
          if (!in_reset && full) begin
            state_next.chain = 1'b0;
            chain_down = 1'b1;
          end else begin
            act_release = in_reset;
            act_cqe = !in_reset;
            if (s2_r.tag == state.park_tail) begin
              state_next.park_valid = 1'b0;
              state_next.chain = 1'b0;
              chain_down = 1'b1;
            end else begin
              state_next.park_head = link;
              chain_next = 1'b1;
              chain_tag = link;
            end
          end
        end
        CO_FLUSH: begin
          state_wr = cq_live;
          if (cq_live && state.park_valid && !state.chain) begin
            state_next.chain = 1'b1;
            chain_up = 1'b1;
            chain_next = 1'b1;
          end
        end
        CO_CREATE: begin
          state_next.tail = '0;
          state_next.phase = 1'b1;
          state_next.park_valid = 1'b0;
          state_next.chain = 1'b0;
          head_wr = 1'b1;
          head_next = '0;
        end
        default: state_wr = 1'b0;
      endcase
      if (act_cqe) begin
        state_next.tail  = tail_next;
        state_next.phase = state.phase ^ tail_wrap;
      end
    end
  end

  // The CQ word is valid only between create and invalidate, which matters
  // to the flush walk over every queue slot of a function.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cq_live_r <= '0;
    end else begin
      if (s2_valid_r && s2_r.kind == CO_CREATE) begin
        for (int slot = 0; slot < NUM_QSLOT; slot++) begin
          if (create_group_r[slot>>LIVE_LOW_W] && create_low_r == LIVE_LOW_W'(slot)) begin
            cq_live_r[slot] <= 1'b1;
          end
        end
      end
      if (qb_valid && qb_kind == QB_CQ_INVALIDATE) begin
        cq_live_r[qb_qidx] <= 1'b0;
      end
    end
  end

  // forwarding of the last two writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
      w1_head_r  <= 1'b0;
      w2_head_r  <= 1'b0;
      w1_link_r  <= 1'b0;
      w2_link_r  <= 1'b0;
    end else begin
      w1_valid_r <= state_wr;
      w2_valid_r <= w1_valid_r;
      w1_head_r  <= head_wr;
      w2_head_r  <= w1_head_r;
      w1_link_r  <= link_wr;
      w2_link_r  <= w1_link_r;
    end
  end

  always_ff @(posedge i_clk) begin
    w1_cq_r <= s2_r.cq;
    w2_cq_r <= w1_cq_r;
    w1_state_r <= state_next;
    w2_state_r <= w1_state_r;
    w1_head_value_r <= head_next;
    w2_head_value_r <= w1_head_value_r;
    w1_link_addr_r <= state.park_tail;
    w2_link_addr_r <= w1_link_addr_r;
    w1_link_value_r <= s2_r.tag;
    w2_link_value_r <= w1_link_value_r;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    link_wr_addr_r <= state.park_tail;
  end

  // chains: the next pop of each active chain waits here, one per chain
  assign chain_in.cq = s2_r.cq;
  assign chain_in.tag = chain_tag;

  // The oldest pop sits in a head register in front of the queue, so the
  // issue pick and the context lookup index start at flops. A pop decided
  // while the queue is empty goes straight to the head, which keeps a chain
  // at one pass every three cycles.
  assign chain_head_load = !pop_valid || pick_pop;
  assign chain_q_pop = chain_head_load && chain_q_valid;
  assign chain_q_push = chain_next && !(chain_head_load && !chain_q_valid);

  ocn_fifo #(
      .WIDTH($bits(chain_op_t)),
      .DEPTH(MAX_CHAINS)
  ) u_chain (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (chain_q_push),
      .o_in_ready (chain_in_ready),
      .i_in_data  (chain_in),
      .o_out_valid(chain_q_valid),
      .i_out_ready(chain_q_pop),
      .o_out_data (chain_q_out),
      .o_count    ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_valid <= 1'b0;
    end else if (chain_head_load) begin
      pop_valid <= chain_q_valid || chain_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chain_head_load) begin
      pop <= chain_q_valid ? chain_q_out : chain_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chains_r <= '0;
    end else if (chain_up) begin
      chains_r <= chains_r + 1'b1;
    end else if (chain_down) begin
      chains_r <= chains_r - 1'b1;
    end
  end

  ocn_cpl_walk #(
      .FUNCS     (FUNCS),
      .MAX_CHAINS(MAX_CHAINS)
  ) u_walk (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cpl_flush_valid(i_cpl_flush_valid),
      .o_cpl_flush_ready(o_cpl_flush_ready),
      .i_cpl_flush(i_cpl_flush),
      .o_cpl_flush_done_valid(o_cpl_flush_done_valid),
      .o_cpl_flush_done(o_cpl_flush_done),
      .o_op_valid(flush_valid),
      .o_op_cq(flush_cq),
      .i_op_take(pick_flush),
      .i_op_in_flight        ((s1_valid_r && s1_r.kind == CO_FLUSH) ||
                              (s2_valid_r && s2_r.kind == CO_FLUSH)),
      .i_chain_up(chain_up),
      .i_chain_down(chain_down),
      .i_chain_fidx(FIDX_W'(ctx.func)),
      .i_func_res(i_func_res)
  );

  // base + 16 x slot, the upper bits added in stage 3 (CQ bases are 4 KB aligned)
  assign addr_low = {1'b0, ctx.base[16:0]} + {2'b00, state.tail, 4'b0000};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_cqe_r <= 1'b0;
      s3_release_r <= 1'b0;
      s3_evt_r <= 1'b0;
    end else begin
      s3_cqe_r <= act_cqe;
      s3_release_r <= act_release;
      s3_evt_r <= act_evt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_cq_r <= s2_r.cq;
      s3_tag_r <= s2_r.tag;
      s3_sqid_r <= words.sqid;
      s3_cid_r <= words.cid;
      s3_dw0_r <= words.dw0;
      s3_dw1_r <= words.dw1;
      s3_status_r <= words.status;
      s3_phase_r <= state.phase;
      s3_addr_low_r <= addr_low[16:0];
      s3_carry_r <= addr_low[17];
      s3_base_high_r <= ctx.base[63:17];
      s3_func_r <= ctx.func;
      s3_vector_r <= ctx.vector;
      s3_ien_r <= ctx.ien;
      s3_qid_r <= ctx.qid[11:0];
      s3_db_head_r <= s2_r.db_head;
      s3_slot_r <= state.tail;
    end
  end

  // stage 3: build and send
  assign cqe_out.addr = {s3_base_high_r + 47'(s3_carry_r), s3_addr_low_r};
  assign cqe_out.func = s3_func_r;
  assign cqe_out.cqe = {
    s3_status_r, s3_phase_r, s3_cid_r, s3_sqid_r, 16'(sq_head), s3_dw1_r, s3_dw0_r
  };
  assign pend.tag = s3_tag_r;
  assign pend.func = s3_func_r;
  assign pend.qid = qid_t'(s3_qid_r);
  assign pend.vector = s3_vector_r;
  assign pend.ien = s3_ien_r;
  assign pend.admin = is_admin_qidx(s3_cq_r);

  ocn_cpl_out #(
      .CQE_DEPTH (CQE_DEPTH),
      .PEND_DEPTH(PEND_DEPTH),
      .REL_DEPTH (REL_DEPTH)
  ) u_out (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cqe_valid        (s3_cqe_r),
      .i_cqe              (cqe_out),
      .i_pend             (pend),
      .i_rel_valid        (s3_release_r),
      .i_rel_tag          (s3_tag_r),
      .o_cqe_count        (cqe_count),
      .o_pend_count       (pend_count),
      .o_rel_count        (rel_count),
      .o_cqe_aw_valid     (o_cqe_aw_valid),
      .i_cqe_aw_ready     (i_cqe_aw_ready),
      .o_cqe_aw           (o_cqe_aw),
      .o_cqe_w_valid      (o_cqe_w_valid),
      .i_cqe_w_ready      (i_cqe_w_ready),
      .o_cqe_w            (o_cqe_w),
      .i_cqe_b_valid      (i_cqe_b_valid),
      .o_cqe_b_ready      (o_cqe_b_ready),
      .i_cqe_b            (i_cqe_b),
      .o_cpl_release_valid(o_cpl_release_valid),
      .i_cpl_release_ready(i_cpl_release_ready),
      .o_cpl_release      (o_cpl_release),
      .o_intr_evt_valid   (o_intr_evt_valid),
      .i_intr_evt_ready   (i_intr_evt_ready),
      .o_intr_evt         (o_intr_evt),
      .o_intr_push_valid  (o_intr_push_valid),
      .o_intr_push_func   (o_intr_push_func),
      .o_cpl_fatal_valid  (o_cpl_fatal_valid),
      .o_cpl_fatal        (o_cpl_fatal),
      .o_cpl_fatal_qid    (o_cpl_fatal_qid)
  );

  // rejected head doorbells
  assign evt_in.etype = EVT_CQ_DB_INVALID;
  assign evt_in.func  = s3_func_r;
  assign evt_in.info  = {16'(s3_db_head_r), 2'b00, DB_REASON_RANGE, s3_qid_r};

  ocn_fifo #(
      .WIDTH($bits(evt_t)),
      .DEPTH(EVT_DEPTH)
  ) u_evt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (s3_evt_r),
      .o_in_ready (evt_in_ready),
      .i_in_data  (evt_in),
      .o_out_valid(o_evt_valid),
      .i_out_ready(i_evt_ready),
      .o_out_data (o_evt),
      .o_count    (evt_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_evt_r |-> evt_in_ready)
  else $error("ocn_cpl: event queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_q_push |-> chain_in_ready)
  else $error("ocn_cpl: chain queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_q_valid |-> pop_valid)
  else $error("ocn_cpl: chain queue entry behind an empty head");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(chains_r) <= MAX_CHAINS)
  else $error("ocn_cpl: too many chains");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && !i_evt_ready |=> o_evt_valid && $stable(
      o_evt
  ))
  else $error("ocn_cpl: event changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {pick_pop, pick_flush, pick_qb, pick_db, pick_cpl}
  ))
  else $error("ocn_cpl: two operations issued in one slot");

  // pipeline invariants
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.kind == CO_CREATE |->
      create_low_r == LIVE_LOW_W'(s2_r.cq)
      && create_group_r == LIVE_GROUPS'(1) << (int'(s2_r.cq) >> LIVE_LOW_W))
  else $error("ocn_cpl: predecoded create slot out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.kind == CO_FLUSH |-> live_rd_cq_r == s2_r.cq)
  else $error("ocn_cpl: live flag read for the wrong slot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.kind == CO_DB |-> ((head <= state.tail) ?
      (written_tail >= head && written_tail <= state.tail) :
      (written_tail >= head || written_tail <= state.tail)))
  else $error("ocn_cpl: unsent CQE outside the range from head to tail");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_cqe |-> !full)
  else $error("ocn_cpl: CQE written into a full CQ");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.kind == CO_POP |->
      state.chain && state.park_valid && state.park_head == s2_r.tag)
  else $error("ocn_cpl: chain pop away from the head of the park list");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_cqe && s2_r.kind == CO_CPL |-> !state.park_valid)
  else $error("ocn_cpl: completion passed parked entries");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_wr && cq_live && state_next.chain |-> state_next.park_valid)
  else $error("ocn_cpl: chain without a park list");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.kind == CO_CPL |-> 32'(ctx.func) < FUNCS)
  else $error("ocn_cpl: completion for an unknown function");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.kind inside {CO_CPL, CO_POP} |-> ctx.base[11:0] == '0)
  else $error("ocn_cpl: CQ base not 4 KB aligned");
`endif

endmodule
