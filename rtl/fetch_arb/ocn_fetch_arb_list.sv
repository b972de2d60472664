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
  localparam int META_W = $bits(sq_meta_t);
  localparam int SLOTS_W = $clog2(SLOTS + 1);

  typedef logic [FIDX_W-1:0] fidx_t;

  // per-SQ state
  ready_state_e                          state_r          [SLOTS];
  logic         [  SLOTS-1:0]            valid_r;
  logic         [  SLOTS-1:0]            deleting_r;

  // list ends, qualified by the non-empty flags
  qidx_t                                 head_r           [FUNCS] [LISTS];
  qidx_t                                 tail_r           [FUNCS] [LISTS];
  logic         [  FUNCS-1:0][LISTS-1:0] nonempty_r;

  // operation select
  logic         [        1:0]            source_req;
  logic         [        1:0]            source_grant;
  logic                                  source_any;
  logic                                  source_valid;
  logic                                  r_valid;
  list_op_e                              r_kind;
  qidx_t                                 r_addr;
  fidx_t                                 pop_func;

  // write stage registers
  logic                                  w_valid_r;
  list_op_e                              w_kind_r;
  qidx_t                                 w_addr_r;
  grant_done_t                           w_done_r;
  sq_meta_t                              w_meta_new_r;
  pick_t                                 w_pop_r;
  logic                                  r_same_sq;
  ready_state_e                          w_state_r;
  logic                                  w_sq_valid_r;
  logic                                  w_sq_deleting_r;

  // link rams and their last writes
  qidx_t                                 next_rd_data;
  qidx_t                                 prev_rd_data;
  list_t                                 list_rd_data;
  logic         [ META_W-1:0]            meta_rd_data;
  logic                                  next_wr_en;
  qidx_t                                 next_wr_addr;
  qidx_t                                 next_wr_data;
  logic                                  prev_wr_en;
  qidx_t                                 prev_wr_addr;
  qidx_t                                 prev_wr_data;
  logic                                  list_wr_en;
  list_t                                 list_wr_data;
  logic                                  meta_wr_en;
  logic                                  next_pend_en_r;
  qidx_t                                 next_pend_addr_r;
  qidx_t                                 next_pend_data_r;
  logic                                  prev_pend_en_r;
  qidx_t                                 prev_pend_addr_r;
  qidx_t                                 prev_pend_data_r;
  logic                                  next_last_en_r;
  qidx_t                                 next_last_addr_r;
  qidx_t                                 next_last_data_r;
  logic                                  prev_last_en_r;
  qidx_t                                 prev_last_addr_r;
  qidx_t                                 prev_last_data_r;
  logic                                  list_last_en_r;
  qidx_t                                 list_last_addr_r;
  list_t                                 list_last_data_r;
  logic                                  meta_last_en_r;
  qidx_t                                 meta_last_addr_r;
  sq_meta_t                              meta_last_data_r;

  // write stage view
  sq_meta_t                              meta;
  list_t                                 link_list;
  qidx_t                                 link_next;
  qidx_t                                 link_prev;
  ready_state_e                          state;
  logic                                  sq_valid;
  logic                                  sq_deleting;
  logic                                  is_pop;
  logic                                  unlink_sel;
  /* verilator lint_off UNUSEDSIGNAL */
  // a build with one function indexes by the low bit only
  func_t                                 act_func;
  /* verilator lint_on UNUSEDSIGNAL */
  fidx_t                                 act_fidx;
  list_t                                 act_list;
  list_t                                 append_list;
  logic                                  act_nonempty;
  qidx_t                                 act_head;
  qidx_t                                 act_tail;
  logic                                  func_in_rst;
  logic                                  sq_live;

  // write stage actions
  ready_state_e                          state_nxt;
  logic                                  valid_nxt;
  logic                                  deleting_nxt;
  logic                                  do_append;
  logic                                  do_unlink;
  logic                                  pop_hit;
  logic                                  idle_pulse;
  logic                                  ret_valid;
  logic                                  head_we;
  qidx_t                                 head_nxt;
  logic                                  tail_we;
  qidx_t                                 tail_nxt;
  logic                                  nonempty_we;
  logic                                  nonempty_nxt;
  logic                                  sq_idle_valid_r;
  qidx_t                                 sq_idle_r;
  logic         [SLOTS_W-1:0]            service_count_r  [FUNCS];

  // Operation select. A pop from the pick stage always wins the slot. Queue
  // broadcasts come next, so a notify never overtakes the create before it,
  // and grant dones and notifies take turns.
  assign source_req = (i_pop_valid || i_qbcast_valid) ? 2'b00 : {i_notify_valid, i_done_valid};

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

  assign source_valid = !i_pop_valid && (i_qbcast_valid || source_any);
  assign o_qbcast_ready = !i_pop_valid && i_qbcast_valid;
  assign o_done_ready = source_grant[0];
  assign o_notify_ready = source_grant[1];

  assign pop_func = i_pop.func[FIDX_W-1:0];

  always_comb begin
    r_valid = 1'b0;
    r_kind  = LOP_NOTIFY;
    r_addr  = i_notify;
    if (i_pop_valid) begin
      r_valid = 1'b1;
      r_kind  = LOP_POP;
      r_addr  = nonempty_r[pop_func][i_pop.list] ? head_r[pop_func][i_pop.list] : '0;
    end else if (i_qbcast_valid) begin
      r_addr = i_qbcast.qidx;
      case (i_qbcast.kind)
        QB_SQ_CREATE: begin
          r_valid = 1'b1;
          r_kind  = LOP_CREATE;
        end
        QB_SQ_DELETE_START: begin
          r_valid = 1'b1;
          r_kind  = LOP_DELETE;
        end
        QB_SQ_INVALIDATE: begin
          r_valid = 1'b1;
          r_kind  = LOP_INVAL;
        end
        default: r_valid = 1'b0;
      endcase
    end else if (source_grant[0]) begin
      r_valid = 1'b1;
      r_kind  = LOP_DONE;
      r_addr  = i_done.qidx;
    end else if (source_grant[1]) begin
      r_valid = 1'b1;
      r_kind  = LOP_NOTIFY;
      r_addr  = i_notify;
    end
  end

  // write stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else begin
      w_valid_r <= r_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_valid) begin
      w_kind_r <= r_kind;
      w_addr_r <= r_addr;
      w_done_r <= i_done;
      w_meta_new_r <= '{func: i_qbcast.func, qclass: i_qbcast.qclass};
      w_pop_r <= i_pop;
    end
  end

  // The SQ state is read out in the read stage, which keeps the 1,088-way select
  // out of the write stage. An op on the SQ being written takes the new state.
  assign r_same_sq = w_valid_r && w_addr_r == r_addr;

  always_ff @(posedge i_clk) begin
    if (r_valid) begin
      w_state_r <= r_same_sq ? state_nxt : state_r[r_addr];
      w_sq_valid_r <= r_same_sq ? valid_nxt : valid_r[r_addr];
      w_sq_deleting_r <= r_same_sq ? deleting_nxt : deleting_r[r_addr];
    end
  end

  // link rams
  // The next and previous link writes are registered and made a cycle late,
  // because their address is a list end picked late in the write stage and
  // drives the row and lane mask pins of every macro bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_pend_en_r <= 1'b0;
      prev_pend_en_r <= 1'b0;
    end else begin
      next_pend_en_r <= next_wr_en;
      prev_pend_en_r <= prev_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    next_pend_addr_r <= next_wr_addr;
    next_pend_data_r <= next_wr_data;
    prev_pend_addr_r <= prev_wr_addr;
    prev_pend_data_r <= prev_wr_data;
  end

  ocn_ram_1r1w #(
      .WIDTH(QIDX_W),
      .DEPTH(SLOTS)
  ) u_next (
      .i_clk    (i_clk),
      .i_wr_en  (next_pend_en_r),
      .i_wr_addr(next_pend_addr_r),
      .i_wr_data(next_pend_data_r),
      .i_rd_en  (r_valid),
      .i_rd_addr(r_addr),
      .o_rd_data(next_rd_data)
  );

  ocn_ram_1r1w #(
      .WIDTH(QIDX_W),
      .DEPTH(SLOTS)
  ) u_prev (
      .i_clk    (i_clk),
      .i_wr_en  (prev_pend_en_r),
      .i_wr_addr(prev_pend_addr_r),
      .i_wr_data(prev_pend_data_r),
      .i_rd_en  (r_valid),
      .i_rd_addr(r_addr),
      .o_rd_data(prev_rd_data)
  );

  ocn_ram_1r1w #(
      .WIDTH(LIST_W),
      .DEPTH(SLOTS)
  ) u_list (
      .i_clk    (i_clk),
      .i_wr_en  (list_wr_en),
      .i_wr_addr(w_addr_r),
      .i_wr_data(list_wr_data),
      .i_rd_en  (r_valid),
      .i_rd_addr(r_addr),
      .o_rd_data(list_rd_data)
  );

  ocn_ram_1r1w #(
      .WIDTH(META_W),
      .DEPTH(SLOTS)
  ) u_meta (
      .i_clk    (i_clk),
      .i_wr_en  (meta_wr_en),
      .i_wr_addr(w_addr_r),
      .i_wr_data(w_meta_new_r),
      .i_rd_en  (r_valid),
      .i_rd_addr(r_addr),
      .o_rd_data(meta_rd_data)
  );

  // The write stage reads what the read stage fetched a cycle earlier, so
  // the write made in that same cycle is replayed from these registers. The
  // link writes land a cycle late, so the pending one is replayed as well.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_last_en_r <= 1'b0;
      prev_last_en_r <= 1'b0;
      list_last_en_r <= 1'b0;
      meta_last_en_r <= 1'b0;
    end else begin
      next_last_en_r <= next_pend_en_r;
      prev_last_en_r <= prev_pend_en_r;
      list_last_en_r <= list_wr_en;
      meta_last_en_r <= meta_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    next_last_addr_r <= next_pend_addr_r;
    next_last_data_r <= next_pend_data_r;
    prev_last_addr_r <= prev_pend_addr_r;
    prev_last_data_r <= prev_pend_data_r;
    list_last_addr_r <= w_addr_r;
    list_last_data_r <= list_wr_data;
    meta_last_addr_r <= w_addr_r;
    meta_last_data_r <= w_meta_new_r;
  end

  always_comb begin
    if (next_pend_en_r && next_pend_addr_r == w_addr_r) begin
      link_next = next_pend_data_r;
    end else if (next_last_en_r && next_last_addr_r == w_addr_r) begin
      link_next = next_last_data_r;
    end else begin
      link_next = next_rd_data;
    end
  end

  always_comb begin
    if (prev_pend_en_r && prev_pend_addr_r == w_addr_r) begin
      link_prev = prev_pend_data_r;
    end else if (prev_last_en_r && prev_last_addr_r == w_addr_r) begin
      link_prev = prev_last_data_r;
    end else begin
      link_prev = prev_rd_data;
    end
  end

  assign link_list = (list_last_en_r && list_last_addr_r == w_addr_r) ? list_last_data_r : list_rd_data;
  assign meta = (meta_last_en_r && meta_last_addr_r == w_addr_r) ? meta_last_data_r : sq_meta_t'(meta_rd_data);

  // write stage view of the SQ and its list
  assign state = w_state_r;
  assign sq_valid = w_sq_valid_r;
  assign sq_deleting = w_sq_deleting_r;
  assign is_pop = w_kind_r == LOP_POP;
  assign unlink_sel = (w_kind_r == LOP_DELETE || w_kind_r == LOP_CREATE || w_kind_r == LOP_INVAL) &&
      state == RS_QUEUED;

  assign act_func = is_pop ? w_pop_r.func : meta.func;
  assign act_fidx = act_func[FIDX_W-1:0];

  always_comb begin
    if (is_admin_qidx(w_addr_r)) begin
      append_list = LIST_ADMIN;
    end else if (i_func_cfg[act_fidx].ams == AMS_WRR) begin
      append_list = list_t'(meta.qclass) + LIST_URGENT;
    end else begin
      append_list = LIST_RR;
    end
  end

  assign act_list = is_pop ? w_pop_r.list : (unlink_sel ? link_list : append_list);
  assign act_nonempty = nonempty_r[act_fidx][act_list];
  assign act_head = head_r[act_fidx][act_list];
  assign act_tail = tail_r[act_fidx][act_list];
  assign func_in_rst = i_func_rst[act_fidx];
  assign sq_live = sq_valid && !sq_deleting && !func_in_rst;

  // ready state transitions
  always_comb begin
    state_nxt = state;
    valid_nxt = sq_valid;
    deleting_nxt = sq_deleting;
    do_append = 1'b0;
    do_unlink = 1'b0;
    pop_hit = 1'b0;
    idle_pulse = 1'b0;
    ret_valid = 1'b0;
    case (w_kind_r)
      LOP_NOTIFY: begin
        if (sq_live && state == RS_IDLE) begin
          do_append = 1'b1;
          state_nxt = RS_QUEUED;
        end else if (sq_live && state == RS_SERVICE) begin
          state_nxt = RS_REARM;
        end
      end
      LOP_DONE: begin
        ret_valid = w_done_r.unused != '0;
        if (state == RS_SERVICE || state == RS_REARM) begin
          if (sq_live && (w_done_r.more || state == RS_REARM)) begin
            do_append = 1'b1;
            state_nxt = RS_QUEUED;
          end else begin
            state_nxt  = RS_IDLE;
            idle_pulse = sq_deleting;
          end
        end
      end
      LOP_POP: begin
        // the list may have changed since the pick, so the grant is dropped
        // and its credits handed back when the head moved
        pop_hit = act_nonempty && act_head == w_addr_r && !func_in_rst;
        if (pop_hit) begin
          state_nxt = RS_SERVICE;
        end else begin
          ret_valid = 1'b1;
        end
      end
      LOP_DELETE: begin
        deleting_nxt = 1'b1;
        case (state)
          RS_QUEUED: begin
            do_unlink  = 1'b1;
            state_nxt  = RS_IDLE;
            idle_pulse = 1'b1;
          end
          RS_IDLE:  idle_pulse = 1'b1;
          RS_REARM: state_nxt = RS_SERVICE;
          default:  ;
        endcase
      end
      LOP_CREATE, LOP_INVAL: begin
        do_unlink = state == RS_QUEUED;
        state_nxt = RS_IDLE;
        valid_nxt = w_kind_r == LOP_CREATE;
        deleting_nxt = 1'b0;
      end
      default: ;
    endcase
  end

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
    list_wr_en = 1'b0;
    list_wr_data = append_list;
    meta_wr_en = w_valid_r && w_kind_r == LOP_CREATE;
    if (w_valid_r && do_append) begin
      list_wr_en = 1'b1;
      if (!act_nonempty) begin
        head_we = 1'b1;
        tail_we = 1'b1;
        nonempty_we = 1'b1;
        nonempty_nxt = 1'b1;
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
    if (w_valid_r && pop_hit) begin
      if (act_tail == w_addr_r) begin
        nonempty_we = 1'b1;
      end else begin
        head_we  = 1'b1;
        head_nxt = link_next;
      end
    end
  end

  // list ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonempty_r <= '0;
    end else if (nonempty_we) begin
      nonempty_r[act_fidx][act_list] <= nonempty_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_we) begin
      head_r[act_fidx][act_list] <= head_nxt;
    end
    if (tail_we) begin
      tail_r[act_fidx][act_list] <= tail_nxt;
    end
  end

  // per-SQ state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        state_r[slot] <= RS_IDLE;
      end
      valid_r <= '0;
      deleting_r <= '0;
    end else if (w_valid_r) begin
      state_r[w_addr_r] <= state_nxt;
      valid_r[w_addr_r] <= valid_nxt;
      deleting_r[w_addr_r] <= deleting_nxt;
    end
  end

  // SQs of each function in service, so a reset drain can wait for them
  for (genvar f = 0; f < FUNCS; f++) begin : g_service
    logic up;
    logic down;

    assign up = w_valid_r && pop_hit && act_fidx == fidx_t'(f);
    assign down = w_valid_r && w_kind_r == LOP_DONE && act_fidx == fidx_t'(f)
        && (state == RS_SERVICE || state == RS_REARM);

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
  assign o_grant_valid = w_valid_r && is_pop && pop_hit;
  assign o_grant = '{
          qidx: w_addr_r,
          func: w_pop_r.func,
          count: w_pop_r.count,
          admin_pool: w_pop_r.admin
      };
  assign o_pop_pending = w_valid_r && is_pop;

  assign o_ret_valid = w_valid_r && ret_valid;
  assign o_ret_list = is_pop ? w_pop_r.list : append_list;

  always_comb begin
    if (is_pop) begin
      o_ret = '{
          func: w_pop_r.func,
          count: w_pop_r.count,
          admin: w_pop_r.admin,
          pool: w_pop_r.admin,
          slot: 1'b1
      };
    end else begin
      o_ret = '{
          func: w_done_r.func,
          count: w_done_r.unused,
          admin: is_admin_qidx(w_done_r.qidx),
          pool: w_done_r.admin_pool,
          slot: 1'b0
      };
    end
  end

  assign o_sq_idle_valid = sq_idle_valid_r;
  assign o_sq_idle = sq_idle_r;
  assign o_list_nonempty = nonempty_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> i_pop.list < LIST_W'(LISTS))
  else $error("ocn_fetch_arb_list: pop of a list that does not exist");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid |-> r_addr < QIDX_W'(SLOTS))
  else $error("ocn_fetch_arb_list: queue slot out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r |-> state == state_r[w_addr_r] &&
      sq_valid == valid_r[w_addr_r] && sq_deleting == deleting_r[w_addr_r])
  else $error("ocn_fetch_arb_list: SQ state lookup missed a write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && pop_hit |-> state == RS_QUEUED)
  else $error("ocn_fetch_arb_list: list head not queued");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && do_unlink |-> act_nonempty)
  else $error("ocn_fetch_arb_list: queued SQ on an empty list");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_kind_r == LOP_DONE |-> state == RS_SERVICE || state == RS_REARM)
  else $error("ocn_fetch_arb_list: grant done for an SQ not in service");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && do_append |-> state != RS_QUEUED)
  else $error("ocn_fetch_arb_list: SQ linked twice");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && do_unlink |-> link_list < LIST_W'(LISTS))
  else $error("ocn_fetch_arb_list: unlink from a list that does not exist");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r && is_pop && pop_hit |-> w_pop_r.admin == is_admin_qidx(
      w_addr_r
  ))
  else $error("ocn_fetch_arb_list: admin credits on an I/O SQ or the reverse");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_pop_valid, source_valid}))
  else $error("ocn_fetch_arb_list: two operations in one slot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_qbcast_ready, o_done_ready, o_notify_ready}
  ))
  else $error("ocn_fetch_arb_list: two sources served in one slot");
`endif

endmodule
