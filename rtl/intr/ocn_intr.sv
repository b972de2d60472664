module ocn_intr
  import ocn_pkg::*;
  import ocn_intr_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // posted CQEs, and each one as the completion engine queues it
    input  logic      i_intr_evt_valid,
    output logic      o_intr_evt_ready,
    input  intr_evt_t i_intr_evt,
    input  logic      i_intr_push_valid,
    input  func_t     i_intr_push_func,

    // msix table and pba accesses
    input  logic                       i_msix_acc_valid,
    output logic                       o_msix_acc_ready,
    input  msix_acc_t                  i_msix_acc,
    output logic                       o_msix_rsp_valid,
    output logic      [BAR_DATA_W-1:0] o_msix_rsp,

    // msix writes
    output logic      o_msix_aw_valid,
    input  logic      i_msix_aw_ready,
    output host_req_t o_msix_aw,
    output logic      o_msix_w_valid,
    input  logic      i_msix_w_ready,
    output wr_beat_t  o_msix_w,
    input  logic      i_msix_b_valid,
    output logic      o_msix_b_ready,
    input  logic      i_msix_b,

    // firmware control requests
    input  logic     i_ctl_valid,
    output logic     o_ctl_ready,
    // coalescing settings and the tick have no second argument
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctl_req_t i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_ctl_rsp_valid,
    input  logic     i_ctl_rsp_ready,
    output ctl_rsp_t o_ctl_rsp,

    // events
    output logic o_evt_valid,
    input  logic i_evt_ready,
    output evt_t o_evt,

    // function reset
    input  logic          i_intr_clear_valid,
    output logic          o_intr_clear_ready,
    input  func_rst_req_t i_intr_clear,
    output logic          o_intr_clear_done_valid,
    output func_t         o_intr_clear_done,

    // levels
    input func_res_t [FUNCS-1:0] i_func_res,
    input logic      [FUNCS-1:0] i_msix_en,
    input logic      [FUNCS-1:0] i_func_mask,
    input logic      [FUNCS-1:0] i_func_rst
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int SEND_DEPTH = 4;
  localparam int SEND_COUNT_W = $clog2(SEND_DEPTH + 1);
  localparam int GROUP_W = 6;
  localparam int GROUP_SIZE = 2 ** GROUP_W;
  localparam int GROUPS = (NUM_VEC + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int FLAG_BITS = GROUPS * GROUP_SIZE;
  localparam int GROUP_IDX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int WORD_BITS = (NUM_VEC < GROUP_SIZE) ? NUM_VEC : GROUP_SIZE;
  localparam int LEFT_W = ((VEC_W > 10) ? VEC_W : 10) + 2;

  localparam int OWED_LIMIT = 2 ** OWED_W - 1;

  function automatic logic op_may_owe(intr_op_e kind);
    return kind == IOP_CQE || kind == IOP_SWEEP || kind == IOP_TABLE_WR;
  endfunction

  // operations that judge the writes a vector owes
  function automatic logic op_visits(intr_op_e kind);
    return kind == IOP_CQE || kind == IOP_SWEEP || kind == IOP_TABLE_WR || kind == IOP_SEND;
  endfunction

  // per-vector flag picked by one-hot group and entry selects
  function automatic logic flag_at(logic [NUM_VEC-1:0] flags, logic [GROUPS-1:0] group_hot,
                                   logic [GROUP_SIZE-1:0] entry_hot);
    logic [GROUPS-1:0] group_bits;
    logic [FLAG_BITS-1:0] padded;
    padded = FLAG_BITS'(flags);
    for (int group = 0; group < GROUPS; group++) begin
      group_bits[group] = |(padded[group*GROUP_SIZE+:GROUP_SIZE] & entry_hot);
    end
    return |(group_bits & group_hot);
  endfunction

  // intake
  vec_range_t  [       FUNCS-1:0] range_r;
  logic                           cqe_in_valid;
  intr_evt_t                      cqe_in;
  logic                           cqe_in_pop;
  logic        [         VEC_W:0] cqe_local;
  logic                           cqe_owned;
  logic                           cqe_func_rst;
  logic                           cqe_valid;
  intr_evt_t                      cqe;
  logic        [             1:0] cqe_gone_valid;
  logic        [       FUNCS-1:0] cqe_idle;
  logic                           acc_valid;
  msix_acc_t                      acc;
  logic                           acc_pop;
  logic                           acc_keep;
  vec_t                           acc_vbase;
  logic        [         VEC_W:0] acc_vcount;
  logic        [             9:0] acc_entry;
  logic        [             3:0] acc_word;
  logic        [      LEFT_W-1:0] acc_left;
  logic                           bar_valid_r;
  intr_op_t                       bar_op_r;
  intr_op_t                       bar_next;

  // clear walk
  logic                           clear_busy_r;
  logic                           clear_start_r;
  func_t                          clear_func_r;
  logic                           clear_flr_r;
  logic        [         VEC_W:0] clear_next_r;
  logic        [         VEC_W:0] clear_end_r;
  logic                           clear_valid;
  logic                           clear_go;
  intr_op_t                       clear_op;

  // issue
  logic                           owe_room;
  logic                           send_room;
  logic                           cqe_go;
  logic                           send_go;
  logic                           send_turn_r;
  logic                           sweep_starved_r;
  vec_t                           sweep_vector_r;
  logic                           pick_sweep;
  logic                           pick_bar;
  logic                           pick_clear;
  logic                           pick_cfg;
  logic                           pick_cqe;
  logic                           pick_send;
  logic                           issue;
  intr_op_t                       issue_op;
  intr_op_t                       sweep_op;
  intr_op_t                       cqe_op;
  intr_op_t                       cfg_op;
  intr_op_t                       send_op;

  // owed writes: one flag per vector, picked in turn
  logic        [     NUM_VEC-1:0] owed_r;
  logic        [   FLAG_BITS-1:0] owed_flags;
  logic        [      GROUPS-1:0] owed_groups;
  owed_t                          owed_total_r;
  vec_t                           turn_vector_r;
  logic        [   WORD_BITS-1:0] turn_word;
  logic        [   WORD_BITS-1:0] turn_above;
  logic        [ GROUP_IDX_W-1:0] turn_group;
  logic        [      GROUPS-1:0] group_after;
  logic        [ GROUP_IDX_W-1:0] find_group;
  logic        [   WORD_BITS-1:0] find_word;
  logic                           find_any;
  logic                           find_valid_r;
  logic        [ GROUP_IDX_W-1:0] find_group_r;
  logic        [   WORD_BITS-1:0] find_word_r;
  logic        [     GROUP_W-1:0] find_entry;
  logic                           cand_load;
  logic                           cand_valid_r;
  vec_t                           cand_vector_r;

  // stage 1: state and flags
  logic                           s1_valid_r;
  intr_op_t                       s1_r;
  logic        [      GROUPS-1:0] s1_group_hot_r;
  logic        [  GROUP_SIZE-1:0] s1_entry_hot_r;
  logic        [      GROUPS-1:0] s1_pba_hot_r;
  logic        [     NUM_VEC-1:0] s1_hit;
  coal_entry_t                    entry_ram;
  coal_entry_t                    entry;
  coal_state_t                    state;
  logic                           state_ok;
  coal_cfg_t                      cfg;
  logic                           last_wr_valid_r;
  vec_t                           last_wr_vector_r;
  coal_entry_t                    last_wr_entry_r;
  owed_t                          last_wr_owed_r;
  logic                           prev_wr_valid_r;
  vec_t                           prev_wr_vector_r;
  coal_entry_t                    prev_wr_entry_r;
  logic                           state_wr;
  logic                           coal_wr;
  coal_state_t                    state_next;
  coal_entry_t                    entry_next;
  logic        [             8:0] count_next;
  tick_t                          elapsed;
  func_t                          s1_func;
  logic        [      FIDX_W-1:0] s1_fidx;
  logic                           s1_entry_mask;
  logic                           s1_masked;
  logic                           s1_fire;
  logic                           s1_pending;
  logic                           s1_owe;
  logic                           s1_drop_owed;
  logic                           s1_send;
  logic                           s1_visit;
  logic                           s1_stale;
  logic                           s1_revive;
  logic                           s1_check_pend;
  logic                           s1_absorb;
  epoch_t                         s1_epoch;
  logic                           s1_epoch_step;
  owed_t                          owed_next;
  logic                           s1_mask_event;
  logic                           s1_flr_event;
  logic                           table_wr_lo;
  logic                           table_wr_hi;
  logic                           table_wr_data;
  logic                           table_wr_mask;
  logic        [            63:0] pba_low;
  logic        [            63:0] pba_high;
  logic        [     NUM_VEC-1:0] mask_r;
  logic        [     NUM_VEC-1:0] pba_r;
  logic        [   FLAG_BITS-1:0] pba_flags;
  logic        [     NUM_VEC-1:0] written_r;
  logic        [     NUM_VEC-1:0] state_ok_r;

  // mask level epochs
  logic        [       FUNCS-1:0] func_off;
  logic        [       FUNCS-1:0] func_off_r;
  logic        [       FUNCS-1:0] func_rise;
  logic        [       FUNCS-1:0] func_written;
  logic        [       FUNCS-1:0] written_since_r;
  logic        [       FUNCS-1:0] epoch_step;
  epoch_t      [       FUNCS-1:0] epoch_r;

  // stage 2: table data, writes and read answers
  logic                           s2_valid_r;
  intr_late_t                     s2_r;
  logic                           s2_send_r;
  logic                           s2_written_r;
  logic                           s2_mask_r;
  logic        [           127:0] s2_pba_r;
  logic                           s2_lo_wr_r;
  logic                           s2_hi_wr_r;
  logic                           s2_data_wr_r;
  logic        [            63:0] s2_wdata_r;
  msix_entry_t                    table_ram;
  msix_entry_t                    table_entry;
  msix_entry_t                    table_next;
  logic                           table_wr;
  logic                           table_fwd_valid_r;
  vec_t                           table_fwd_vector_r;
  msix_entry_t                    table_fwd_r;
  logic        [            63:0] pba_word;
  logic        [            63:0] pba_keep;
  msix_msg_t                      send_msg;
  logic        [SEND_COUNT_W-1:0] send_count;
  logic                           rsp_valid_r;
  logic        [            63:0] rsp_r;
  logic                           clear_wait_r;
  logic                           clear_done_r;
  logic                           clear_idle;
  logic        [       FUNCS-1:0] send_busy;
  logic                           send_pend_valid;
  logic                           send_check_pend;
  vec_t                           send_pend_vector;
  logic        [      GROUPS-1:0] pend_group_hot;
  logic        [  GROUP_SIZE-1:0] pend_entry_hot;
  logic        [             1:0] owed_edge;
  logic        [       FUNCS-1:0] owed_idle;
  func_t                          clear_done_func_r;

  // coalescing tick
  logic        [            31:0] tick_cycles_m1_r;
  logic        [            31:0] tick_left_r;
  tick_t                          tick_now_r;

  // control requests
  logic                           ctl_busy_r;
  logic                           running_r;
  logic                           ctl_step_r;
  logic                           ctl_apply_r;
  ctl_op_e                        ctl_op_r;
  func_t                          ctl_func_r;
  logic        [      FIDX_W-1:0] ctl_fidx;
  logic        [            15:0] ctl_index_r;
  logic        [            31:0] ctl_arg_r;
  vec_t                           ctl_vbase;
  logic        [         VEC_W:0] ctl_vcount;
  vec_t                           ctl_vector;
  logic                           ctl_vec_ok;
  vec_t                           ctl_vector_r;
  logic                           ctl_vec_ok_r;
  logic                           ctl_tick_ok;
  logic                           ctl_rsp_valid_r;
  ctl_rsp_t                       ctl_rsp_r;
  logic                           cfg_go;
  logic                           cfg_valid_r;
  logic                           ctl_done;
  logic                           tick_load;

  // The vector ranges are taken a cycle late, to keep the resource port off
  // the CQE counts. The copy has no reset, so it leaves reset holding the
  // ranges the resource table resets to.
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FUNCS; f++) begin
      range_r[f].vbase  <= i_func_res[f].vbase;
      range_r[f].vcount <= i_func_res[f].vcount;
    end
  end

  // cqe events
  ocn_skid #(
      .WIDTH($bits(intr_evt_t))
  ) u_cqe_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_intr_evt_valid),
      .o_in_ready (o_intr_evt_ready),
      .i_in_data  (i_intr_evt),
      .o_out_valid(cqe_in_valid),
      .i_out_ready(cqe_in_pop),
      .o_out_data (cqe_in)
  );

  // The admin CQ of a function without vectors still reports its CQEs, and
  // they are dropped here. So are CQE events of a function in reset, which
  // could otherwise reach a vector after the clear walk has passed it and
  // leave a count or a PBA bit behind the reset.
  assign cqe_local = {1'b0, cqe_in.vector - range_r[FIDX_W'(cqe_in.func)].vbase};
  assign cqe_owned = cqe_local < (VEC_W + 1)'(range_r[FIDX_W'(cqe_in.func)].vcount);
  assign cqe_in_pop = cqe_in_valid && (!cqe_valid || pick_cqe || cqe_func_rst);
  assign cqe_func_rst = i_func_rst[FIDX_W'(cqe.func)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cqe_valid <= 1'b0;
    end else if (cqe_in_pop) begin
      cqe_valid <= cqe_owned && !i_func_rst[FIDX_W'(cqe_in.func)];
    end else if (pick_cqe || cqe_func_rst) begin
      cqe_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cqe_in_pop) begin
      cqe <= cqe_in;
    end
  end

  // Events per function from the completion engine's queue until picked or
  // dropped. The clear waits for none, because an event of a CQE posted before
  // the reset that is still queued when the reset ends would fire its vector.
  assign cqe_gone_valid[0] = cqe_in_pop && !(cqe_owned && !i_func_rst[FIDX_W'(cqe_in.func)]);
  assign cqe_gone_valid[1] = cqe_valid && (pick_cqe || cqe_func_rst);

  ocn_host_outstanding #(
      .FUNCS  (FUNCS),
      .INCS   (1),
      .DECS   (2),
      .COUNT_W(3)
  ) u_cqe_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_inc_valid(i_intr_push_valid),
      .i_inc_func (i_intr_push_func),
      .i_dec_valid(cqe_gone_valid),
      .i_dec_func ({cqe.func, cqe_in.func}),
      .o_idle     (cqe_idle)
  );

  // bar accesses: local to global vector
  ocn_skid #(
      .WIDTH($bits(msix_acc_t))
  ) u_acc_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_msix_acc_valid),
      .o_in_ready (o_msix_acc_ready),
      .i_in_data  (i_msix_acc),
      .o_out_valid(acc_valid),
      .i_out_ready(acc_pop),
      .o_out_data (acc)
  );

  assign acc_vbase  = range_r[FIDX_W'(acc.func)].vbase;
  assign acc_vcount = (VEC_W + 1)'(range_r[FIDX_W'(acc.func)].vcount);
  assign acc_entry  = acc.offset[13:4];
  assign acc_word   = acc.offset[6:3];
  assign acc_left   = LEFT_W'(acc_vcount) - LEFT_W'({acc_word, 6'd0});

  always_comb begin
    bar_next = '0;
    bar_next.func = acc.func;
    bar_next.half = acc.offset[3];
    bar_next.wdata = acc.wdata;
    bar_next.wstrb = acc.wstrb;
    if (acc.region_pba) begin
      bar_next.kind = IOP_PBA_RD;
      bar_next.vector = acc_vbase + VEC_W'({acc_word, 6'd0});
      bar_next.in_range = acc.offset[14:7] == '0 && !acc_left[LEFT_W-1] && acc_left != '0;
      bar_next.pba_bits = (acc_left >= LEFT_W'(64)) ? 7'd64 : 7'(acc_left);
    end else begin
      bar_next.kind = acc.write ? IOP_TABLE_WR : IOP_TABLE_RD;
      bar_next.vector = acc_vbase + VEC_W'(acc_entry);
      bar_next.in_range = LEFT_W'(acc_entry) < LEFT_W'(acc_vcount) && acc.offset[14] == 1'b0;
    end
  end

  // writes outside the function's vectors, and to the PBA, are dropped here
  assign acc_pop  = acc_valid && (!bar_valid_r || pick_bar);
  assign acc_keep = !acc.write || (!acc.region_pba && bar_next.in_range);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bar_valid_r <= 1'b0;
    end else if (acc_pop) begin
      bar_valid_r <= acc_keep;
    end else if (pick_bar) begin
      bar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_pop) begin
      bar_op_r <= bar_next;
    end
  end

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // clear walk over the function's vectors
  assign o_intr_clear_ready = running_r && !clear_busy_r && !clear_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r  <= 1'b0;
      clear_start_r <= 1'b0;
    end else begin
      clear_start_r <= i_intr_clear_valid && o_intr_clear_ready;
      if (i_intr_clear_valid && o_intr_clear_ready) begin
        clear_busy_r <= 1'b1;
      end else if (pick_clear && clear_op.last) begin
        clear_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_intr_clear_valid && o_intr_clear_ready) begin
      clear_func_r <= i_intr_clear.func;
      clear_flr_r  <= i_intr_clear.flr;
    end
    if (clear_start_r) begin
      clear_next_r <= {1'b0, range_r[FIDX_W'(clear_func_r)].vbase};
      clear_end_r <= {1'b0, range_r[FIDX_W'(clear_func_r)].vbase} +
          (VEC_W + 1)'(range_r[FIDX_W'(clear_func_r)].vcount);
    end else if (pick_clear) begin
      clear_next_r <= clear_next_r + 1'b1;
    end
  end

  // a function without vectors still passes one empty operation for its done
  assign clear_valid = clear_busy_r && !clear_start_r;

  always_comb begin
    clear_op = '0;
    clear_op.kind = IOP_CLEAR;
    clear_op.vector = vec_t'(clear_next_r);
    clear_op.func = clear_func_r;
    clear_op.flr = clear_flr_r;
    clear_op.in_range = clear_next_r != clear_end_r;
    clear_op.last = clear_next_r + 1'b1 >= clear_end_r;
  end

  // issue: the sweep gets every other slot at least. Firings never wait for
  // the host port, only for room in the owed total, which keeps every count
  // of owed writes within its field.
  assign owe_room = 32'(owed_total_r) + 32'(last_wr_valid_r) + 32'(s1_valid_r && op_may_owe(
      s1_r.kind
  )) < OWED_LIMIT;
  assign send_room = 32'(send_count) + 32'(s1_valid_r && s1_r.kind == IOP_SEND) +
      32'(s2_valid_r && s2_r.kind == IOP_SEND) < SEND_DEPTH;
  assign cqe_go = cqe_valid && !cqe_func_rst && owe_room;
  assign send_go = cand_valid_r && send_room;

  // A clear waits behind every BAR access already taken, which may be a table
  // write of its function from before the reset. A write held for owed room
  // still goes, because sends free the room and need none of it.
  assign clear_go = clear_valid && !acc_valid && !bar_valid_r;

  always_comb begin
    pick_sweep = 1'b0;
    pick_bar   = 1'b0;
    pick_clear = 1'b0;
    pick_cqe   = 1'b0;
    pick_cfg   = 1'b0;
    pick_send  = 1'b0;
    if (sweep_starved_r && owe_room) begin
      pick_sweep = 1'b1;
    end else if (bar_valid_r && (owe_room || !op_may_owe(bar_op_r.kind))) begin
      pick_bar = 1'b1;
    end else if (cfg_valid_r) begin
      pick_cfg = 1'b1;
    end else if (clear_go) begin
      pick_clear = 1'b1;
    end else if (send_go && (!cqe_go || send_turn_r)) begin
      pick_send = 1'b1;
    end else if (cqe_go) begin
      pick_cqe = 1'b1;
    end else if (owe_room) begin
      pick_sweep = 1'b1;
    end
  end

  assign issue = pick_sweep || pick_bar || pick_clear || pick_cqe || pick_cfg || pick_send;

  always_comb begin
    sweep_op = '0;
    sweep_op.kind = IOP_SWEEP;
    sweep_op.vector = sweep_vector_r;
    // Built in one assignment because, with line coverage, Verilator 5.052
    // merged separate field writes from cqe into one shift and dropped the
    // upper word of the operation (vector bits 9:6).
    cqe_op = '{
        kind: IOP_CQE,
        vector: cqe.vector,
        func: cqe.func,
        admin: cqe.admin,
        default: '0
    };
    cfg_op = '0;
    cfg_op.kind = IOP_CFG;
    cfg_op.vector = ctl_vector_r;
    cfg_op.func = ctl_func_r;
    cfg_op.wdata = 64'(ctl_arg_r[$bits(coal_cfg_t)-1:0]);
    send_op = '0;
    send_op.kind = IOP_SEND;
    send_op.vector = cand_vector_r;
    issue_op = sweep_op;
    if (pick_bar) begin
      issue_op = bar_op_r;
    end else if (pick_cfg) begin
      issue_op = cfg_op;
    end else if (pick_clear) begin
      issue_op = clear_op;
    end else if (pick_cqe) begin
      issue_op = cqe_op;
    end else if (pick_send) begin
      issue_op = send_op;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_starved_r <= 1'b0;
      sweep_vector_r  <= '0;
    end else begin
      sweep_starved_r <= !pick_sweep;
      if (pick_sweep) begin
        sweep_vector_r <= sweep_vector_r + 1'b1;
      end
    end
  end

  // CQE events and sends alternate when both wait
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_turn_r <= 1'b0;
    end else if (pick_cqe || pick_send) begin
      send_turn_r <= pick_cqe;
    end
  end

  // Owed vectors are taken in turn from the last one sent. The search runs
  // over two cycles, a group of 64 vectors first and then the vector in it,
  // and restarts after each candidate so that it always starts from the
  // latest turn. A candidate whose writes have gone meanwhile sends nothing.
  assign owed_flags = FLAG_BITS'(owed_r);

  for (genvar group = 0; group < GROUPS; group++) begin : g_owed_group
    assign owed_groups[group] = |owed_flags[group*GROUP_SIZE+:GROUP_SIZE];
  end

  always_comb begin
    turn_group = GROUP_IDX_W'(int'(turn_vector_r) >> GROUP_W);
    turn_word = owed_flags[turn_group*GROUP_SIZE+:WORD_BITS];
    turn_above = turn_word & ~WORD_BITS'((GROUP_SIZE'(2) << GROUP_W'(turn_vector_r)) - GROUP_SIZE'(1));
    for (int step = 0; step < GROUPS; step++) begin
      group_after[step] = owed_groups[(int'(turn_group)+1+step)%GROUPS];
    end
    find_group = turn_group;
    find_word  = turn_above;
    find_any   = turn_above != '0;
    if (!find_any) begin
      for (int step = GROUPS - 1; step >= 0; step--) begin
        if (group_after[step]) begin
          find_group = GROUP_IDX_W'((int'(turn_group) + 1 + step) % GROUPS);
        end
      end
      find_any  = group_after != '0;
      find_word = owed_flags[find_group*GROUP_SIZE+:WORD_BITS];
    end
  end

  always_comb begin
    find_entry = '0;
    for (int bit_index = WORD_BITS - 1; bit_index >= 0; bit_index--) begin
      if (find_word_r[bit_index]) begin
        find_entry = GROUP_W'(bit_index);
      end
    end
  end

  assign cand_load = find_valid_r && (!cand_valid_r || pick_send);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      find_valid_r  <= 1'b0;
      cand_valid_r  <= 1'b0;
      turn_vector_r <= '0;
    end else begin
      find_valid_r <= find_any && !cand_load;
      if (cand_load) begin
        cand_valid_r  <= 1'b1;
        turn_vector_r <= vec_t'(int'(find_group_r) * GROUP_SIZE + int'(find_entry));
      end else if (pick_send) begin
        cand_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    find_group_r <= find_group;
    find_word_r  <= find_word;
    if (cand_load) begin
      cand_vector_r <= vec_t'(int'(find_group_r) * GROUP_SIZE + int'(find_entry));
    end
  end

  // coalescing settings and state
  ocn_ram_1r1w #(
      .WIDTH($bits(coal_entry_t)),
      .DEPTH(NUM_VEC)
  ) u_coal (
      .i_clk    (i_clk),
      .i_wr_en  (last_wr_valid_r),
      .i_wr_addr(last_wr_vector_r),
      .i_wr_data(last_wr_entry_r),
      .i_rd_en  (issue),
      .i_rd_addr(issue_op.vector),
      .o_rd_data(entry_ram)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
    end
  end

  // The flag arrays are read through one-hot selects decoded here, because a
  // binary vector would drive thousands of multiplexer inputs in stage 1.
  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_r <= issue_op;
      s1_group_hot_r <= GROUPS'(1) << (int'(issue_op.vector) >> GROUP_W);
      s1_entry_hot_r <= GROUP_SIZE'(1) << GROUP_W'(issue_op.vector);
      s1_pba_hot_r <= (issue_op.kind == IOP_PBA_RD) ? GROUPS'(1) << (int'(issue_op.vector) >> GROUP_W) : '0;
    end
  end

  for (genvar v = 0; v < NUM_VEC; v++) begin : g_hit
    assign s1_hit[v] = s1_group_hot_r[v/GROUP_SIZE] && s1_entry_hot_r[v%GROUP_SIZE];
  end

  // stage 1: writes land a cycle late, so the RAM misses the last two
  always_comb begin
    entry = entry_ram;
    state_ok = flag_at(state_ok_r, s1_group_hot_r, s1_entry_hot_r);
    if (prev_wr_valid_r && prev_wr_vector_r == s1_r.vector) begin
      entry = prev_wr_entry_r;
      state_ok = 1'b1;
    end
    if (last_wr_valid_r && last_wr_vector_r == s1_r.vector) begin
      entry = last_wr_entry_r;
      state_ok = 1'b1;
    end
    if (!state_ok) begin
      entry = COAL_ENTRY_DEFAULT;
    end
  end

  assign state = entry.state;
  assign cfg = entry.cfg;

  assign count_next = 9'(state_ok ? state.count : 8'd0) + 9'd1;
  assign elapsed = tick_now_r - state.stamp;
  assign s1_func = (s1_r.kind == IOP_SWEEP || s1_r.kind == IOP_SEND) ? state.func : s1_r.func;
  assign s1_fidx = FIDX_W'(s1_func);
  assign s1_entry_mask = table_wr_mask ? s1_r.wdata[32] : flag_at(
      mask_r, s1_group_hot_r, s1_entry_hot_r
  );
  assign s1_masked = s1_entry_mask || i_func_mask[s1_fidx] || !i_msix_en[s1_fidx];

  always_comb begin
    state_wr = 1'b0;
    state_next = state;
    state_next.func = s1_func;
    s1_fire = 1'b0;
    s1_pending = 1'b0;
    if (s1_valid_r) begin
      unique case (s1_r.kind)
        IOP_CQE: begin
          state_wr = 1'b1;
          s1_fire = s1_r.admin || cfg.coal_off || cfg.agg_time == '0 ||
              count_next > {1'b0, cfg.agg_thr};
          state_next.count = '0;
          state_next.active = 1'b0;
          state_next.stamp = '0;
          if (!s1_fire) begin
            state_next.count  = count_next[7:0];
            state_next.active = 1'b1;
            state_next.stamp  = (state_ok && state.active) ? state.stamp : tick_now_r;
          end
        end
        IOP_SWEEP: begin
          s1_fire = state_ok && state.active &&
              (cfg.coal_off || cfg.agg_time == '0 || elapsed >= tick_t'(cfg.agg_time));
          state_wr = s1_fire;
          s1_pending = state_ok && flag_at(pba_r, s1_group_hot_r, s1_entry_hot_r) && !s1_check_pend;
          if (s1_fire) begin
            state_next.count  = '0;
            state_next.active = 1'b0;
            state_next.stamp  = '0;
          end
        end
        IOP_CLEAR: begin
          state_wr = s1_r.in_range;
          state_next = '0;
          state_next.func = s1_func;
          state_next.owed = s1_r.flr ? '0 : state.owed;
        end
        IOP_CFG: begin
          state_wr = 1'b1;
        end
        IOP_TABLE_WR: begin
          s1_pending = table_wr_mask &&
              (flag_at(pba_r, s1_group_hot_r, s1_entry_hot_r) || s1_check_pend || s1_stale);
        end
        default: ;
      endcase
    end
  end

  // Writes owed across a rise of the function's mask level are stale, even
  // if the level has fallen again since. They become the pending bit, which
  // an unmasked vector turns straight into one write. While a withdrawn write
  // of the vector still waits in the queue, the sweep and other visits leave
  // the bit for a later visit, so the two cannot give a write each.
  assign s1_epoch = epoch_r[s1_fidx];
  assign s1_epoch_step = epoch_step[s1_fidx];
  assign s1_check_pend = send_check_pend;
  assign s1_visit = s1_valid_r && op_visits(s1_r.kind);
  assign s1_stale = s1_visit && state_ok && state.owed != '0 && state.epoch != s1_epoch;

  // A table write that leaves the entry unmasked takes the PBA bit, the
  // stale writes and every withdrawn write still queued as one owed write,
  // and the queue drops those withdrawn writes. The levels are looked up by
  // the function of the operation, the same as s1_func for a table write,
  // to keep the coalescing RAM read out of the queue marks.
  assign s1_absorb = table_wr_mask && !s1_r.wdata[32] && !i_func_mask[FIDX_W'(s1_r.func)] &&
      i_msix_en[FIDX_W'(s1_r.func)];

  // A firing, or a pending bit of an unmasked vector, owes one write. A
  // masked vector turns the writes it owes into its pending bit.
  assign s1_owe = (s1_fire || s1_pending) && !s1_masked;
  assign s1_drop_owed = s1_visit && state.owed != '0 &&
      (s1_masked || (s1_stale && s1_check_pend && !s1_absorb));
  assign s1_revive = s1_stale && !s1_masked && (!s1_check_pend || s1_absorb);
  assign s1_send = s1_valid_r && s1_r.kind == IOP_SEND && state.owed != '0 && !s1_drop_owed;

  // an owing vector is written at every visit to keep its epoch current
  assign coal_wr = state_wr || s1_owe || (s1_visit && state.owed != '0);

  always_comb begin
    owed_next = state_next.owed;
    if (s1_drop_owed) begin
      owed_next = owed_t'(s1_owe);
    end else if (s1_revive) begin
      owed_next = owed_t'(s1_r.kind != IOP_SEND);
    end else if (s1_owe) begin
      owed_next = state.owed + 1'b1;
    end else if (s1_send) begin
      owed_next = state.owed - 1'b1;
    end
  end

  always_comb begin
    entry_next.cfg = cfg;
    entry_next.state = state_next;
    entry_next.state.owed = owed_next;
    entry_next.state.epoch = state.epoch;
    if (s1_visit) begin
      entry_next.state.epoch = s1_epoch + epoch_t'(s1_epoch_step);
    end
    if (s1_r.kind == IOP_CFG) begin
      entry_next.cfg = s1_r.wdata[$bits(coal_cfg_t)-1:0];
    end
  end

  // A rise of a function's level steps its epoch, unless none of its vectors
  // has been written since the last step. A visit in the cycle of the rise
  // already sees the level, so it takes the stepped epoch.
  assign func_off  = i_func_mask | ~i_msix_en;
  assign func_rise = func_off & ~func_off_r;

  for (genvar f = 0; f < FUNCS; f++) begin : g_epoch
    assign epoch_step[f]   = func_rise[f] && written_since_r[f];
    assign func_written[f] = coal_wr && s1_visit && s1_fidx == FIDX_W'(f);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        func_off_r[f] <= 1'b0;
        written_since_r[f] <= 1'b0;
        epoch_r[f] <= '0;
      end else begin
        func_off_r[f] <= func_off[f];
        if (epoch_step[f]) begin
          written_since_r[f] <= func_written[f];
          epoch_r[f] <= epoch_r[f] + 1'b1;
        end else if (func_written[f]) begin
          written_since_r[f] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_wr_valid_r <= 1'b0;
      prev_wr_valid_r <= 1'b0;
    end else begin
      last_wr_valid_r <= coal_wr;
      prev_wr_valid_r <= last_wr_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    last_wr_vector_r <= s1_r.vector;
    last_wr_entry_r  <= entry_next;
    last_wr_owed_r   <= state.owed;
    prev_wr_vector_r <= last_wr_vector_r;
    prev_wr_entry_r  <= last_wr_entry_r;
  end

  // per-vector flags
  assign table_wr_lo = s1_valid_r && s1_r.kind == IOP_TABLE_WR && !s1_r.half && s1_r.wstrb[0];
  assign table_wr_hi = s1_valid_r && s1_r.kind == IOP_TABLE_WR && !s1_r.half && s1_r.wstrb[4];
  assign table_wr_data = s1_valid_r && s1_r.kind == IOP_TABLE_WR && s1_r.half && s1_r.wstrb[0];
  assign table_wr_mask = s1_valid_r && s1_r.kind == IOP_TABLE_WR && s1_r.half && s1_r.wstrb[4];

  // a write withdrawn at the host port sets the pending bit of its vector
  assign pend_group_hot = GROUPS'(1) << (int'(send_pend_vector) >> GROUP_W);
  assign pend_entry_hot = GROUP_SIZE'(1) << GROUP_W'(send_pend_vector);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r     <= '1;
      pba_r      <= '0;
      owed_r     <= '0;
      written_r  <= '0;
      state_ok_r <= '0;
    end else begin
      for (int v = 0; v < NUM_VEC; v++) begin
        if (send_pend_valid && pend_group_hot[v/GROUP_SIZE] && pend_entry_hot[v%GROUP_SIZE]) begin
          pba_r[v] <= 1'b1;
        end
        if (s1_hit[v]) begin
          if (coal_wr) begin
            state_ok_r[v] <= 1'b1;
            owed_r[v] <= owed_next != '0;
          end
          if (s1_valid_r && s1_r.kind == IOP_TABLE_WR) begin
            written_r[v] <= 1'b1;
          end
          if (table_wr_mask) begin
            mask_r[v] <= s1_r.wdata[32];
          end
          if ((s1_fire && s1_masked) || s1_drop_owed) begin
            pba_r[v] <= 1'b1;
          end else if (s1_owe || s1_revive) begin
            pba_r[v] <= 1'b0;
          end
          if (s1_valid_r && s1_r.kind == IOP_CLEAR && s1_r.in_range && s1_r.flr) begin
            mask_r[v] <= 1'b1;
            pba_r[v]  <= 1'b0;
          end
        end
      end
    end
  end

  // msix table, read in stage 1 and written back whole in stage 2
  ocn_ram_1r1w #(
      .WIDTH($bits(msix_entry_t)),
      .DEPTH(NUM_VEC)
  ) u_table (
      .i_clk    (i_clk),
      .i_wr_en  (table_wr),
      .i_wr_addr(s2_r.vector),
      .i_wr_data(table_next),
      .i_rd_en  (s1_valid_r),
      .i_rd_addr(s1_r.vector),
      .o_rd_data(table_ram)
  );

  // pba words around the function's first vector of the read
  assign pba_flags = FLAG_BITS'(pba_r);

  always_comb begin
    pba_low  = '0;
    pba_high = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (s1_pba_hot_r[group]) begin
        pba_low  = pba_flags[group*GROUP_SIZE+:GROUP_SIZE];
        pba_high = pba_flags[((group+1)%GROUPS)*GROUP_SIZE+:GROUP_SIZE];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_send_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_send_r  <= s1_valid_r && s1_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_r.kind <= s1_r.kind;
      s2_r.vector <= s1_r.vector;
      s2_r.func <= s1_func;
      s2_r.last <= s1_r.last;
      s2_r.in_range <= s1_r.in_range;
      s2_r.half <= s1_r.half;
      s2_r.pba_bits <= s1_r.pba_bits;
      s2_written_r <= flag_at(written_r, s1_group_hot_r, s1_entry_hot_r);
      s2_mask_r <= flag_at(mask_r, s1_group_hot_r, s1_entry_hot_r);
      s2_pba_r <= {pba_high, pba_low};
      s2_lo_wr_r <= table_wr_lo;
      s2_hi_wr_r <= table_wr_hi;
      s2_data_wr_r <= table_wr_data;
      s2_wdata_r <= s1_r.wdata;
    end
  end

  // stage 2: table write-back, send and answer
  // The write of the operation ahead reaches the RAM at the edge that samples
  // this operation's read, so it is forwarded.
  always_comb begin
    table_entry = table_ram;
    if (table_fwd_valid_r && table_fwd_vector_r == s2_r.vector) begin
      table_entry = table_fwd_r;
    end
    if (!s2_written_r) begin
      table_entry = '0;
    end
    table_next = table_entry;
    if (s2_lo_wr_r) begin
      table_next.addr_low = s2_wdata_r[31:2];
    end
    if (s2_hi_wr_r) begin
      table_next.addr_high = s2_wdata_r[63:32];
    end
    if (s2_data_wr_r) begin
      table_next.data = s2_wdata_r[31:0];
    end
  end

  assign table_wr = s2_valid_r && s2_r.kind == IOP_TABLE_WR;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_fwd_valid_r <= 1'b0;
    end else begin
      table_fwd_valid_r <= table_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (table_wr) begin
      table_fwd_vector_r <= s2_r.vector;
      table_fwd_r <= table_next;
    end
  end

  // a send reads the entry as the latest table write left it
  assign send_msg.addr = {table_next.addr_high, table_next.addr_low, 2'b00};
  assign send_msg.data = table_next.data;
  assign send_msg.func = s2_r.func;
  assign send_msg.vector = s2_r.vector;
  assign send_msg.local_vector = s2_r.vector - range_r[FIDX_W'(s2_r.func)].vbase;

  // writes waiting at the host port are withdrawn by a mask and dropped by an FLR
  assign s1_mask_event = table_wr_mask && s1_r.wdata[32];
  assign s1_flr_event = s1_valid_r && s1_r.kind == IOP_CLEAR && s1_r.in_range && s1_r.flr;

  ocn_intr_send #(
      .DEPTH(SEND_DEPTH),
      .FUNCS(FUNCS)
  ) u_send (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_msg_valid    (s2_send_r),
      .i_msg          (send_msg),
      .o_count        (send_count),
      .i_mask_valid   (s1_mask_event || s1_flr_event),
      .i_mask_vector  (s1_r.vector),
      .i_mask_drop    (s1_flr_event),
      .i_unmask_valid (s1_absorb),
      .o_pend_valid   (send_pend_valid),
      .o_pend_vector  (send_pend_vector),
      .i_check_vector (s1_r.vector),
      .o_check_pend   (send_check_pend),
      .o_msix_aw_valid(o_msix_aw_valid),
      .i_msix_aw_ready(i_msix_aw_ready),
      .o_msix_aw      (o_msix_aw),
      .o_msix_w_valid (o_msix_w_valid),
      .i_msix_w_ready (i_msix_w_ready),
      .o_msix_w       (o_msix_w),
      .i_msix_b_valid (i_msix_b_valid),
      .o_msix_b_ready (o_msix_b_ready),
      .i_msix_b       (i_msix_b),
      .o_evt_valid    (o_evt_valid),
      .i_evt_ready    (i_evt_ready),
      .o_evt          (o_evt),
      .i_msix_en      (i_msix_en),
      .i_func_mask    (i_func_mask),
      .o_func_busy    (send_busy)
  );

  // Owed total, and functions with a vector that owes writes, both counted
  // from the registered write a cycle after stage 1 to keep stage 1 short.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_total_r <= '0;
    end else if (last_wr_valid_r) begin
      owed_total_r <= owed_total_r + last_wr_entry_r.state.owed - last_wr_owed_r;
    end
  end

  assign owed_edge[0] = last_wr_valid_r && last_wr_owed_r == '0 && last_wr_entry_r.state.owed != '0;
  assign owed_edge[1] = last_wr_valid_r && last_wr_owed_r != '0 && last_wr_entry_r.state.owed == '0;

  ocn_host_outstanding #(
      .FUNCS  (FUNCS),
      .INCS   (1),
      .DECS   (1),
      .COUNT_W(VEC_W + 1)
  ) u_owed_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_inc_valid(owed_edge[0]),
      .i_inc_func (last_wr_entry_r.state.func),
      .i_dec_valid(owed_edge[1]),
      .i_dec_func (last_wr_entry_r.state.func),
      .o_idle     (owed_idle)
  );

  assign pba_word = 64'(s2_pba_r >> GROUP_W'(s2_r.vector));
  assign pba_keep = (s2_r.pba_bits[6]) ? '1 : ((64'd1 << s2_r.pba_bits[5:0]) - 64'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= s2_valid_r && (s2_r.kind == IOP_TABLE_RD || s2_r.kind == IOP_PBA_RD);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      if (!s2_r.in_range) begin
        rsp_r <= '0;
      end else if (s2_r.kind == IOP_PBA_RD) begin
        rsp_r <= pba_word & pba_keep;
      end else if (s2_r.half) begin
        rsp_r <= {31'd0, s2_mask_r, table_entry.data};
      end else begin
        rsp_r <= {table_entry.addr_high, table_entry.addr_low, 2'b00};
      end
    end
  end

  assign o_msix_rsp_valid = rsp_valid_r;
  assign o_msix_rsp = rsp_r;

  // The clear is done once its last vector is written, every MSI-X write of
  // the function is sent and has its response and none of its CQE events is
  // queued, so none is issued after the drain.
  assign clear_idle = !send_busy[FIDX_W'(clear_done_func_r)] && !owed_edge[0] &&
      owed_idle[FIDX_W'(clear_done_func_r)] && cqe_idle[FIDX_W'(clear_done_func_r)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_wait_r <= 1'b0;
      clear_done_r <= 1'b0;
    end else begin
      if (s2_valid_r && s2_r.kind == IOP_CLEAR && s2_r.last) begin
        clear_wait_r <= 1'b1;
      end else if (clear_wait_r && clear_idle) begin
        clear_wait_r <= 1'b0;
      end
      clear_done_r <= clear_wait_r && clear_idle;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r && s2_r.kind == IOP_CLEAR && s2_r.last) begin
      clear_done_func_r <= s2_r.func;
    end
  end

  assign o_intr_clear_done_valid = clear_done_r;
  assign o_intr_clear_done = clear_done_func_r;

  // the tick request carries no function
  assign ctl_fidx = 32'(ctl_func_r) < FUNCS ? FIDX_W'(ctl_func_r) : '0;

  // coalescing tick
  // a new tick length starts a fresh tick at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_left_r <= 32'(DEF_TICK_CYCLES - 1);
      tick_now_r  <= '0;
    end else if (tick_load) begin
      tick_left_r <= ctl_arg_r - 1'b1;
    end else if (tick_left_r == '0) begin
      tick_left_r <= tick_cycles_m1_r;
      tick_now_r  <= tick_now_r + 1'b1;
    end else begin
      tick_left_r <= tick_left_r - 1'b1;
    end
  end

  // control requests: coalescing settings and the tick
  assign o_ctl_ready = running_r && !ctl_busy_r;
  assign ctl_vbase = range_r[ctl_fidx].vbase;
  assign ctl_vcount = (VEC_W + 1)'(range_r[ctl_fidx].vcount);
  assign ctl_vector = ctl_vbase + ctl_index_r[VEC_W-1:0];
  assign ctl_vec_ok = 32'(ctl_func_r) < FUNCS && ctl_index_r < 16'(ctl_vcount);
  assign ctl_tick_ok = ctl_arg_r != '0;
  assign tick_load = ctl_apply_r && ctl_op_r == CTL_TICK && ctl_tick_ok;

  // A setting is written by its own operation in the vector pipeline and
  // answered as that operation issues, so every later operation sees it.
  assign cfg_go = ctl_apply_r && ctl_op_r == CTL_VEC_COAL && ctl_vec_ok_r;
  assign ctl_done = (ctl_apply_r && !cfg_go) || pick_cfg;

  always_ff @(posedge i_clk) begin
    if (ctl_step_r) begin
      ctl_vector_r <= ctl_vector;
      ctl_vec_ok_r <= ctl_vec_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_busy_r <= 1'b0;
      ctl_step_r <= 1'b0;
      ctl_apply_r <= 1'b0;
      cfg_valid_r <= 1'b0;
      ctl_rsp_valid_r <= 1'b0;
      tick_cycles_m1_r <= 32'(DEF_TICK_CYCLES - 1);
    end else begin
      ctl_step_r  <= i_ctl_valid && o_ctl_ready;
      ctl_apply_r <= ctl_step_r;
      if (cfg_go) begin
        cfg_valid_r <= 1'b1;
      end else if (pick_cfg) begin
        cfg_valid_r <= 1'b0;
      end
      if (i_ctl_valid && o_ctl_ready) begin
        ctl_busy_r <= 1'b1;
      end else if (ctl_rsp_valid_r && i_ctl_rsp_ready) begin
        ctl_busy_r <= 1'b0;
      end
      if (ctl_done) begin
        ctl_rsp_valid_r <= 1'b1;
      end else if (i_ctl_rsp_ready) begin
        ctl_rsp_valid_r <= 1'b0;
      end
      if (tick_load) begin
        tick_cycles_m1_r <= ctl_arg_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ctl_valid && o_ctl_ready) begin
      ctl_op_r    <= i_ctl.op;
      ctl_func_r  <= i_ctl.func;
      ctl_index_r <= i_ctl.index;
      ctl_arg_r   <= i_ctl.arg0[31:0];
    end
    if (ctl_done) begin
      ctl_rsp_r.op <= ctl_op_r;
      ctl_rsp_r.func <= ctl_func_r;
      ctl_rsp_r.index <= ctl_index_r;
      ctl_rsp_r.data <= '0;
      if (ctl_op_r == CTL_VEC_COAL) begin
        ctl_rsp_r.rc <= ctl_vec_ok_r ? CR_OK : CR_INVALID;
      end else if (ctl_op_r == CTL_TICK) begin
        ctl_rsp_r.rc <= ctl_tick_ok ? CR_OK : CR_INVALID;
      end else begin
        ctl_rsp_r.rc <= CR_INVALID;
      end
    end
  end

  assign o_ctl_rsp_valid = ctl_rsp_valid_r;
  assign o_ctl_rsp = ctl_rsp_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl_rsp_valid && !i_ctl_rsp_ready |=> o_ctl_rsp_valid && $stable(
      o_ctl_rsp
  ))
  else $error("ocn_intr: control response changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_send_r |-> 32'(send_count) < SEND_DEPTH)
  else $error("ocn_intr: write queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {pick_sweep, pick_bar, pick_clear, pick_cqe, pick_cfg, pick_send}
  ))
  else $error("ocn_intr: two operations issued in one slot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_starved_r && owe_room |-> pick_sweep)
  else $error("ocn_intr: sweep passed over twice");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_owe |-> state.owed != owed_t'(OWED_LIMIT))
  else $error("ocn_intr: owed write count overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> owed_r[s1_r.vector] == (state.owed != '0))
  else $error("ocn_intr: owed flag out of step with the state word");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_send |-> !s1_masked)
  else $error("ocn_intr: write sent for a masked vector");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_send_r |-> !func_off_r[FIDX_W'(s2_r.func)])
  else $error("ocn_intr: write queued although its function was masked when it was sent");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_stale |-> owed_next <= owed_t'(1))
  else $error("ocn_intr: writes owed before a mask kept after it");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_r.kind == IOP_CQE |-> 32'(s1_r.func) < FUNCS)
  else $error("ocn_intr: CQE event for an unknown function");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_intr_clear_valid && o_intr_clear_ready |-> 32'(i_intr_clear.func) < FUNCS)
  else $error("ocn_intr: clear for an unknown function");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_clear |-> !acc_valid && !bar_valid_r)
  else $error("ocn_intr: clear issued ahead of a waiting BAR access");
`endif

endmodule
