module ocn_fetch_arb_list
  import ocn_pkg::*;
  import ocn_fetch_arb_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // list operations
    input  logic        i_notify_valid,
    output logic        o_notify_ready,
    input  qidx_t       i_notify,
    input  logic        i_done_valid,
    output logic        o_done_ready,
    input  grant_done_t i_done,
    input  logic        i_qbcast_valid,
    output logic        o_qbcast_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the broadcast carries CQ fields that the arbiter has no use for
    input  qbcast_t     i_qbcast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_pop_valid,
    input  pick_t       i_pop,
    output logic        o_pick_hold,

    // function state
    input func_cfg_t [FUNCS-1:0] i_func_cfg,
    input logic      [FUNCS-1:0] i_func_rst,

    // results
    output logic                               o_grant_valid,
    output grant_t                             o_grant,
    output logic                               o_pop_pending,
    output logic                               o_ret_valid,
    output credit_ret_t                        o_ret,
    output list_t                              o_ret_list,
    output logic                               o_sq_idle_valid,
    output qidx_t                              o_sq_idle,
    output logic        [FUNCS-1:0][LISTS-1:0] o_list_nonempty,
    output logic        [FUNCS-1:0]            o_func_idle
);

  localparam int SLOTS = NUM_IOQ + FUNCS;
  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int SLOTS_W = $clog2(SLOTS + 1);
  localparam int ENDS_ADDR_W = FIDX_W + LIST_W;
  localparam int ENDS_DEPTH = 2 ** ENDS_ADDR_W;
  localparam int RUN_MAX = 3;
  localparam int RUN_W = 2;

  typedef logic [FIDX_W-1:0] fidx_t;
  typedef logic [ENDS_ADDR_W-1:0] ends_addr_t;

  // flags kept in flops, cleared by reset
  logic         [  SLOTS-1:0]            valid_r;
  logic         [  FUNCS-1:0][LISTS-1:0] nonempty_r;

  // read stage
  logic         [        1:0]            source_req;
  logic         [        1:0]            source_grant;
  logic                                  source_any;
  logic                                  source_open;
  logic                                  qbcast_op;
  list_op_e                              qbcast_kind;
  logic                                  qbcast_take;
  logic                                  nonpop_issue;
  logic         [  RUN_W-1:0]            run_r;
  logic                                  r_valid;
  list_op_e                              r_kind;
  qidx_t                                 r_addr;
  fidx_t                                 pop_fidx;

  // lookup stage
  logic                                  l_valid_r;
  logic                                  l_pop_r;
  list_op_e                              l_kind_r;
  qidx_t                                 l_addr_r;
  grant_done_t                           l_done_r;
  sq_meta_t                              l_meta_new_r;
  pick_t                                 l_pick_r;
  logic                                  l_sq_valid_r;
  logic                                  l_sq_valid;
  logic                                  last_en_r;
  qidx_t                                 last_addr_r;
  sq_word_t                              last_word_r;
  logic                                  last_valid_r;
  logic                                  last_meta_en_r;
  sq_meta_t                              last_meta_r;
  logic                                  l_pop;
  fidx_t                                 l_pick_fidx;
  logic                                  l_pop_hit;
  logic                                  l_pop_last;
  sq_meta_t                              l_meta;
  sq_word_t                              l_word;
  ready_state_e                          l_state;
  logic                                  l_deleting;
  /* verilator lint_off UNUSEDSIGNAL */
  // a build with one function indexes by the low bit only
  func_t                                 l_func;
  /* verilator lint_on UNUSEDSIGNAL */
  fidx_t                                 l_fidx;
  list_t                                 l_append_list;
  list_t                                 l_list;
  logic                                  l_live;
  ready_state_e                          l_state_nxt;
  logic                                  l_valid_nxt;
  logic                                  l_deleting_nxt;
  logic                                  l_append;
  logic                                  l_unlink;
  logic                                  l_idle;
  logic                                  l_ret;
  logic                                  l_list_nonempty;
  logic                                  l_append_empty;

  // write stage
  logic                                  w_valid_r;
  list_op_e                              w_kind_r;
  qidx_t                                 w_addr_r;
  sq_meta_t                              w_meta_new_r;
  list_t                                 w_pick_list_r;
  ready_state_e                          w_state_r;
  logic                                  w_sq_valid_r;
  logic                                  w_deleting_r;
  ready_state_e                          w_state_nxt_r;
  logic                                  w_valid_nxt_r;
  logic                                  w_deleting_nxt_r;
  logic                                  w_append_r;
  logic                                  w_append_empty_r;
  logic                                  w_unlink_r;
  logic                                  w_idle_r;
  logic                                  w_clear;
  list_t                                 w_word_list_r;
  list_t                                 w_append_list_r;
  fidx_t                                 w_fidx_r;
  list_t                                 w_list_r;
  list_ends_t                            w_pop_ends_r;
  logic                                  w_pop_last_r;

  // store ports
  sq_meta_t                              meta_rd_data;
  sq_word_t                              word_rd_data;
  logic                                  word_rd_en;
  logic                                  word_wr_en;
  sq_word_t                              word_wr_data;
  logic                                  link_rd_en;
  qidx_t                                 link_rd_addr;
  qidx_t                                 link_next;
  qidx_t                                 link_prev;
  logic                                  next_wr_en;
  qidx_t                                 next_wr_addr;
  qidx_t                                 next_wr_data;
  logic                                  prev_wr_en;
  qidx_t                                 prev_wr_addr;
  qidx_t                                 prev_wr_data;
  logic                                  meta_wr_en;
  logic                                  ends_rd_en;
  ends_addr_t                            ends_rd_addr;
  list_ends_t                            ends_rd_data;
  logic                                  ends_wr_en;
  list_ends_t                            ends_wr_data;

  // write stage view
  ready_state_e                          state;
  logic                                  sq_valid;
  logic                                  sq_deleting;
  logic                                  is_pop;
  logic                                  act_nonempty;
  qidx_t                                 act_head;
  qidx_t                                 act_tail;

  // write stage actions
  ready_state_e                          state_nxt;
  logic                                  valid_nxt;
  logic                                  deleting_nxt;
  logic                                  do_append;
  logic                                  do_unlink;
  logic                                  idle_pulse;
  logic                                  head_we;
  qidx_t                                 head_nxt;
  logic                                  tail_we;
  qidx_t                                 tail_nxt;
  logic                                  nonempty_we;
  logic                                  nonempty_nxt;
  logic                                  sq_idle_valid_r;
  qidx_t                                 sq_idle_r;
  logic         [SLOTS_W-1:0]            service_count_r  [FUNCS];

  // Operation select. A pop from the pick stage always wins the read stage.
  // Queue broadcasts come next, so a notify never overtakes the create before
  // it, and grant dones and notifies take turns.
  always_comb begin
    qbcast_op   = 1'b1;
    qbcast_kind = LOP_CREATE;
    case (i_qbcast.kind)
      QB_SQ_CREATE:       qbcast_kind = LOP_CREATE;
      QB_SQ_DELETE_START: qbcast_kind = LOP_DELETE;
      QB_SQ_INVALIDATE:   qbcast_kind = LOP_INVAL;
      default:            qbcast_op = 1'b0;
    endcase
  end

  // After RUN_MAX operations in a row one cycle is left free, in which the
  // selector may pick, so a stream of doorbells never stops the grants.
  assign source_open = !i_pop_valid && run_r != RUN_W'(RUN_MAX);
  assign qbcast_take = source_open && i_qbcast_valid;
  assign source_req  = (!source_open || i_qbcast_valid) ? 2'b00 : {i_notify_valid, i_done_valid};

  ocn_rr_pick #(
      .N(2)
  ) u_source (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (source_req),
      .i_advance(source_any),
      .o_valid  (source_any),
      .o_grant  (source_grant),
      .o_index  ()
  );

  assign o_qbcast_ready = qbcast_take;
  assign o_done_ready = source_grant[0];
  assign o_notify_ready = source_grant[1];

  assign nonpop_issue = (qbcast_take && qbcast_op) || source_any;
  assign r_valid = i_pop_valid || nonpop_issue;

  // A pop that follows an operation in the lookup stage would read the list
  // end RAM in the same cycle, so no pick is made in a cycle that issues one.
  assign o_pick_hold = nonpop_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
    end else begin
      run_r <= nonpop_issue ? run_r + 1'b1 : '0;
    end
  end

  always_comb begin
    r_kind = LOP_NOTIFY;
    r_addr = i_notify;
    if (i_pop_valid) begin
      r_kind = LOP_POP;
    end else if (qbcast_take) begin
      r_kind = qbcast_kind;
      r_addr = i_qbcast.qidx;
    end else if (source_grant[0]) begin
      r_kind = LOP_DONE;
      r_addr = i_done.qidx;
    end
  end

  assign pop_fidx = i_pop.func[FIDX_W-1:0];

  // lookup stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l_valid_r <= 1'b0;
    end else begin
      l_valid_r <= r_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_valid) begin
      l_pop_r <= i_pop_valid;
      l_kind_r <= r_kind;
      l_addr_r <= r_addr;
      l_done_r <= i_done;
      l_meta_new_r <= '{func: i_qbcast.func, qclass: i_qbcast.qclass};
      l_pick_r <= i_pop;
      l_sq_valid_r <= valid_r[r_addr];
    end
  end

  // pop: the list ends were read in the read stage
  assign l_pop = l_valid_r && l_pop_r;
  assign l_pick_fidx = l_pick_r.func[FIDX_W-1:0];
  assign l_pop_hit = nonempty_r[l_pick_fidx][l_pick_r.list] && !i_func_rst[l_pick_fidx];
  assign l_pop_last = ends_rd_data.head == ends_rd_data.tail;

  // The SQ words were read a cycle ago, so the write made then and the one
  // being made now are replayed over them. Both are registered values, so
  // operations on one SQ can follow each other in consecutive cycles.
  always_comb begin
    l_meta = meta_rd_data;
    l_word = word_rd_data;
    l_sq_valid = l_sq_valid_r;
    if (last_en_r && last_addr_r == l_addr_r) begin
      l_word = last_word_r;
      l_sq_valid = last_valid_r;
      if (last_meta_en_r) begin
        l_meta = last_meta_r;
      end
    end
    if (w_valid_r && w_addr_r == l_addr_r) begin
      l_word = word_wr_data;
      l_sq_valid = valid_nxt;
      if (meta_wr_en) begin
        l_meta = w_meta_new_r;
      end
    end
  end

  // RAM words are not cleared by reset, so an invalid SQ is seen as idle
  assign l_state = l_sq_valid ? l_word.state : RS_IDLE;
  assign l_deleting = l_sq_valid && l_word.deleting;
  assign l_func = l_meta.func;
  assign l_fidx = l_func[FIDX_W-1:0];

  always_comb begin
    if (is_admin_qidx(l_addr_r)) begin
      l_append_list = LIST_ADMIN;
    end else if (i_func_cfg[l_fidx].ams == AMS_WRR) begin
      l_append_list = list_t'(l_meta.qclass) + LIST_URGENT;
    end else begin
      l_append_list = LIST_RR;
    end
  end

  assign l_live = l_sq_valid && !l_deleting && !i_func_rst[l_fidx];

  // ready state transitions
  always_comb begin
    l_state_nxt = l_state;
    l_valid_nxt = l_sq_valid;
    l_deleting_nxt = l_deleting;
    l_append = 1'b0;
    l_unlink = 1'b0;
    l_idle = 1'b0;
    l_ret = 1'b0;
    case (l_kind_r)
      LOP_NOTIFY: begin
        if (l_live && l_state == RS_IDLE) begin
          l_append = 1'b1;
          l_state_nxt = RS_QUEUED;
        end else if (l_live && l_state == RS_SERVICE) begin
          l_state_nxt = RS_REARM;
        end
      end
      LOP_DONE: begin
        l_ret = l_done_r.unused != '0;
        if (l_state == RS_SERVICE || l_state == RS_REARM) begin
          if (l_live && (l_done_r.more || l_state == RS_REARM)) begin
            l_append = 1'b1;
            l_state_nxt = RS_QUEUED;
          end else begin
            l_state_nxt = RS_IDLE;
            l_idle = l_deleting;
          end
        end
      end
      LOP_DELETE: begin
        l_deleting_nxt = 1'b1;
        case (l_state)
          RS_QUEUED: begin
            l_unlink = 1'b1;
            l_state_nxt = RS_IDLE;
            l_idle = 1'b1;
          end
          RS_IDLE:  l_idle = 1'b1;
          RS_REARM: l_state_nxt = RS_SERVICE;
          default:  ;
        endcase
      end
      LOP_CREATE, LOP_INVAL: begin
        l_unlink = l_state == RS_QUEUED;
        l_state_nxt = RS_IDLE;
        l_valid_nxt = l_kind_r == LOP_CREATE;
        l_deleting_nxt = 1'b0;
      end
      default: ;
    endcase
  end

  assign l_list = l_unlink ? l_word.list : l_append_list;

  // An append to an empty list sets the flag here, a cycle ahead of the list
  // end write, so the selector sees it sooner. The write stage may be
  // emptying the same list in this cycle.
  assign w_clear = w_valid_r && do_unlink && act_head == w_addr_r && act_tail == w_addr_r;
  assign l_list_nonempty = nonempty_r[l_fidx][l_list] && !(w_clear && w_fidx_r == l_fidx &&
      w_list_r == l_list);
  assign l_append_empty = l_valid_r && !l_pop_r && l_append && !l_list_nonempty;

  // store reads
  assign ends_rd_en = i_pop_valid || (l_valid_r && !l_pop_r);
  assign ends_rd_addr = i_pop_valid ? {pop_fidx, i_pop.list} : {l_fidx, l_list};
  assign word_rd_en = nonpop_issue;
  assign link_rd_en = (l_pop && l_pop_hit) || (l_valid_r && !l_pop_r);
  assign link_rd_addr = l_pop_r ? ends_rd_data.head : l_addr_r;

  // write stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else begin
      w_valid_r <= l_valid_r && (!l_pop_r || l_pop_hit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (l_valid_r) begin
      w_kind_r <= l_kind_r;
      w_addr_r <= l_pop_r ? ends_rd_data.head : l_addr_r;
      w_meta_new_r <= l_meta_new_r;
      w_pick_list_r <= l_pick_r.list;
      w_state_r <= l_pop_r ? RS_QUEUED : l_state;
      w_state_nxt_r <= l_pop_r ? RS_SERVICE : l_state_nxt;
      w_valid_nxt_r <= l_pop_r || l_valid_nxt;
      w_deleting_nxt_r <= !l_pop_r && l_deleting_nxt;
      w_sq_valid_r <= l_pop_r || l_sq_valid;
      w_deleting_r <= !l_pop_r && l_deleting;
      w_append_r <= !l_pop_r && l_append;
      w_append_empty_r <= l_append_empty;
      w_unlink_r <= !l_pop_r && l_unlink;
      w_idle_r <= !l_pop_r && l_idle;
      w_word_list_r <= l_word.list;
      w_append_list_r <= l_append_list;
      w_fidx_r <= l_pop_r ? l_pick_fidx : l_fidx;
      w_list_r <= l_pop_r ? l_pick_r.list : l_list;
      w_pop_ends_r <= ends_rd_data;
      w_pop_last_r <= l_pop_last;
    end
  end

  ocn_fetch_arb_list_store #(
      .SLOTS     (SLOTS),
      .ENDS_DEPTH(ENDS_DEPTH)
  ) u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_meta_rd_en  (nonpop_issue),
      .i_meta_rd_addr(r_addr),
      .o_meta        (meta_rd_data),
      .i_meta_wr_en  (meta_wr_en),
      .i_meta_wr_addr(w_addr_r),
      .i_meta_wr_data(w_meta_new_r),
      .i_word_rd_en  (word_rd_en),
      .i_word_rd_addr(r_addr),
      .o_word        (word_rd_data),
      .i_word_wr_en  (word_wr_en),
      .i_word_wr_addr(w_addr_r),
      .i_word_wr_data(word_wr_data),
      .i_link_rd_en  (link_rd_en),
      .i_link_rd_addr(link_rd_addr),
      .o_next        (link_next),
      .o_prev        (link_prev),
      .i_next_wr_en  (next_wr_en),
      .i_next_wr_addr(next_wr_addr),
      .i_next_wr_data(next_wr_data),
      .i_prev_wr_en  (prev_wr_en),
      .i_prev_wr_addr(prev_wr_addr),
      .i_prev_wr_data(prev_wr_data),
      .i_ends_rd_en  (ends_rd_en),
      .i_ends_rd_addr(ends_rd_addr),
      .o_ends        (ends_rd_data),
      .i_ends_wr_en  (ends_wr_en),
      .i_ends_wr_addr({w_fidx_r, w_list_r}),
      .i_ends_wr_data(ends_wr_data)
  );

  // write stage view of the SQ and its list
  assign is_pop = w_kind_r == LOP_POP;
  assign state = w_state_r;
  assign sq_valid = w_sq_valid_r;
  assign sq_deleting = w_deleting_r;
  assign act_nonempty = !w_append_empty_r;
  assign act_head = is_pop ? w_pop_ends_r.head : ends_rd_data.head;
  assign act_tail = is_pop ? w_pop_ends_r.tail : ends_rd_data.tail;
  assign state_nxt = w_state_nxt_r;
  assign valid_nxt = w_valid_nxt_r;
  assign deleting_nxt = w_deleting_nxt_r;
  assign do_append = w_append_r;
  assign do_unlink = w_unlink_r;
  assign idle_pulse = w_idle_r;

  // list and link updates, one list per operation
  always_comb begin
    head_we = 1'b0;
    head_nxt = w_addr_r;
    tail_we = 1'b0;
    tail_nxt = w_addr_r;
    nonempty_we = 1'b0;
    nonempty_nxt = 1'b0;
    next_wr_en = 1'b0;
    next_wr_addr = act_tail;
    next_wr_data = w_addr_r;
    prev_wr_en = 1'b0;
    prev_wr_addr = w_addr_r;
    prev_wr_data = act_tail;
    meta_wr_en = w_valid_r && w_kind_r == LOP_CREATE;
    if (w_valid_r && do_append) begin
      if (!act_nonempty) begin
        head_we = 1'b1;
        tail_we = 1'b1;
      end else begin
        next_wr_en = 1'b1;
        prev_wr_en = 1'b1;
        tail_we = 1'b1;
      end
    end
    if (w_valid_r && do_unlink) begin
      if (act_head == w_addr_r && act_tail == w_addr_r) begin
        nonempty_we = 1'b1;
      end else if (act_head == w_addr_r) begin
        head_we  = 1'b1;
        head_nxt = link_next;
      end else if (act_tail == w_addr_r) begin
        tail_we  = 1'b1;
        tail_nxt = link_prev;
      end else begin
        next_wr_en   = 1'b1;
        next_wr_addr = link_prev;
        next_wr_data = link_next;
        prev_wr_en   = 1'b1;
        prev_wr_addr = link_next;
        prev_wr_data = link_prev;
      end
    end
    // the pop that empties its list cleared the flag in the lookup stage
    if (w_valid_r && is_pop && !w_pop_last_r) begin
      head_we  = 1'b1;
      head_nxt = link_next;
    end
  end

  assign word_wr_en = w_valid_r;
  assign word_wr_data = '{
          list: do_append ? w_append_list_r : (is_pop ? w_pick_list_r : w_word_list_r),
          state: state_nxt,
          deleting: deleting_nxt
      };

  // last SQ word write, for the lookup stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_en_r <= 1'b0;
    end else begin
      last_en_r <= w_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    last_addr_r <= w_addr_r;
    last_word_r <= word_wr_data;
    last_valid_r <= valid_nxt;
    last_meta_en_r <= meta_wr_en;
    last_meta_r <= w_meta_new_r;
  end

  assign ends_wr_en = head_we || tail_we;
  assign ends_wr_data = '{
          head: head_we ? head_nxt : act_head,
          tail: tail_we ? tail_nxt : act_tail
      };

  // The lookup stage sets a flag or clears it for a pop, and the write stage
  // clears one for an unlink. A pop is looked up only while the write stage
  // is empty, and a set in the lookup stage is the later operation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonempty_r <= '0;
    end else begin
      if (nonempty_we) begin
        nonempty_r[w_fidx_r][w_list_r] <= nonempty_nxt;
      end
      if (l_pop && l_pop_hit && l_pop_last) begin
        nonempty_r[l_pick_fidx][l_pick_r.list] <= 1'b0;
      end
      if (l_append_empty) begin
        nonempty_r[l_fidx][l_list] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (w_valid_r) begin
      valid_r[w_addr_r] <= valid_nxt;
    end
  end

  // SQs of each function in service, so a reset drain can wait for them
  for (genvar f = 0; f < FUNCS; f++) begin : g_service
    logic up;
    logic down;

    // Both counts move in the lookup stage, so the refill and the reset
    // drain see a grant done end its service a cycle ahead of its write.
    assign up = l_pop && l_pop_hit && l_pick_fidx == fidx_t'(f);
    assign down = l_valid_r && !l_pop_r && l_kind_r == LOP_DONE && l_fidx == fidx_t'(f)
        && (l_state == RS_SERVICE || l_state == RS_REARM);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        service_count_r[f] <= '0;
      end else if (up != down) begin
        service_count_r[f] <= up ? service_count_r[f] + 1'b1 : service_count_r[f] - 1'b1;
      end
    end

    assign o_func_idle[f] = service_count_r[f] == '0;

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n) down |-> service_count_r[f] != '0)
    else $error("ocn_fetch_arb_list: service count underflow");
`endif
  end

  // idle report for a deleting SQ
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_idle_valid_r <= 1'b0;
    end else begin
      sq_idle_valid_r <= w_valid_r && idle_pulse;
    end
  end

  always_ff @(posedge i_clk) begin
    sq_idle_r <= w_addr_r;
  end

  // results
  // grants and credit returns leave from the lookup stage
  assign o_grant_valid = l_pop && l_pop_hit;
  assign o_grant = '{
          qidx: ends_rd_data.head,
          func: l_pick_r.func,
          count: l_pick_r.count,
          admin_pool: l_pick_r.admin
      };
  assign o_pop_pending = l_pop;

  assign o_ret_valid = (l_pop && !l_pop_hit) || (l_valid_r && !l_pop_r && l_ret);
  assign o_ret_list = l_pop ? l_pick_r.list : l_append_list;

  always_comb begin
    if (l_pop) begin
      o_ret = '{
          func: l_pick_r.func,
          count: l_pick_r.count,
          admin: l_pick_r.admin,
          pool: l_pick_r.admin,
          slot: 1'b1
      };
    end else begin
      o_ret = '{
          func: l_done_r.func,
          count: l_done_r.unused,
          admin: is_admin_qidx(l_done_r.qidx),
          pool: l_done_r.admin_pool,
          slot: 1'b0
      };
    end
  end

  assign o_sq_idle_valid = sq_idle_valid_r;
  assign o_sq_idle = sq_idle_r;
  assign o_list_nonempty = nonempty_r;

`ifndef SYNTHESIS
  // Reference copy of every RAM word and flag, written as the write stage
  // decides, so that each forwarding path is checked against it.
  ready_state_e ref_state[SLOTS];
  logic ref_deleting[SLOTS];
  list_t ref_list[SLOTS];
  qidx_t ref_next[SLOTS];
  qidx_t ref_prev[SLOTS];
  list_ends_t ref_ends[ENDS_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        ref_state[slot] <= RS_IDLE;
        ref_deleting[slot] <= 1'b0;
      end
    end else begin
      if (word_wr_en) begin
        ref_state[w_addr_r] <= state_nxt;
        ref_deleting[w_addr_r] <= deleting_nxt;
        ref_list[w_addr_r] <= word_wr_data.list;
      end
      if (next_wr_en) begin
        ref_next[next_wr_addr] <= next_wr_data;
      end
      if (prev_wr_en) begin
        ref_prev[prev_wr_addr] <= prev_wr_data;
      end
      if (ends_wr_en) begin
        ref_ends[{w_fidx_r, w_list_r}] <= ends_wr_data;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> i_pop.list < LIST_W'(LISTS))
  else $error("ocn_fetch_arb_list: pop of a list that does not exist");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nonpop_issue |-> r_addr < QIDX_W'(SLOTS))
  else $error("ocn_fetch_arb_list: queue slot out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> !(l_valid_r && !l_pop_r))
  else $error("ocn_fetch_arb_list: pop behind an operation in the lookup stage");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_pop |-> !w_valid_r)
  else $error("ocn_fetch_arb_list: pop looked up beside a write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && !is_pop |->
      state == ref_state[w_addr_r] && sq_deleting == ref_deleting[w_addr_r] &&
      sq_valid == valid_r[w_addr_r])
  else $error("ocn_fetch_arb_list: SQ state lookup missed a write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && is_pop |->
      ref_state[w_addr_r] == RS_QUEUED && !ref_deleting[w_addr_r] &&
      ref_list[w_addr_r] == w_pick_list_r && valid_r[w_addr_r])
  else $error("ocn_fetch_arb_list: list head not queued");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l_pop && l_pop_hit |->
      ends_rd_data == ref_ends[{l_pick_fidx, l_pick_r.list}])
  else $error("ocn_fetch_arb_list: pop read a stale list end");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && act_nonempty &&
      (do_append || do_unlink) |-> act_head == ref_ends[{w_fidx_r, w_list_r}].head &&
      act_tail == ref_ends[{w_fidx_r, w_list_r}].tail)
  else $error("ocn_fetch_arb_list: operation read a stale list end");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && is_pop && !w_pop_last_r |->
      link_next == ref_next[w_addr_r])
  else $error("ocn_fetch_arb_list: pop read a stale next link");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && do_unlink |->
      (act_head == w_addr_r || link_prev == ref_prev[w_addr_r]) &&
      (act_tail == w_addr_r || link_next == ref_next[w_addr_r]))
  else $error("ocn_fetch_arb_list: unlink read a stale link");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && (do_unlink || do_append) |->
      nonempty_r[w_fidx_r][w_list_r])
  else $error("ocn_fetch_arb_list: queued SQ on an empty list");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_kind_r == LOP_DONE |-> state == RS_SERVICE || state == RS_REARM)
  else $error("ocn_fetch_arb_list: grant done for an SQ not in service");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && do_append |-> state != RS_QUEUED)
  else $error("ocn_fetch_arb_list: SQ linked twice");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && do_unlink |-> w_word_list_r < LIST_W'(LISTS))
  else $error("ocn_fetch_arb_list: unlink from a list that does not exist");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid |-> l_pick_r.admin == is_admin_qidx(
      ends_rd_data.head
  ))
  else $error("ocn_fetch_arb_list: admin credits on an I/O SQ or the reverse");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_qbcast_ready, o_done_ready, o_notify_ready}
  ))
  else $error("ocn_fetch_arb_list: two sources served in one slot");
`endif

endmodule
