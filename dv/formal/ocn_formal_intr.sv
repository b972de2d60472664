module ocn_formal_intr
  import ocn_pkg::*;
  import ocn_intr_pkg::*;
(
    input logic i_clk,

    // free stimulus
    input logic          i_intr_evt_valid,
    input intr_evt_t     i_intr_evt,
    input logic          i_intr_push_valid,
    input logic          i_msix_acc_valid,
    input msix_acc_t     i_msix_acc,
    input logic          i_msix_aw_ready,
    input logic          i_msix_w_ready,
    input logic          i_msix_b_valid,
    input logic          i_msix_b,
    input logic          i_ctl_valid,
    input ctl_req_t      i_ctl,
    input logic          i_ctl_rsp_ready,
    input logic          i_evt_ready,
    input logic          i_intr_clear_valid,
    input func_rst_req_t i_intr_clear,
    input logic          i_msix_en,
    input logic          i_func_mask,
    input logic          i_func_rst,
    input vec_t          i_watch
);

  localparam int FUNCS = 1;
  localparam int B_OWED_W = 5;
  localparam int USED_VEC = 4;

  logic i_rst_n;
  logic started_r = 1'b0;

  logic o_intr_evt_ready;
  logic o_msix_acc_ready;
  logic o_msix_rsp_valid;
  logic [BAR_DATA_W-1:0] o_msix_rsp;
  logic o_msix_aw_valid;
  host_req_t o_msix_aw;
  logic o_msix_w_valid;
  wr_beat_t o_msix_w;
  logic o_msix_b_ready;
  logic o_ctl_ready;
  logic o_ctl_rsp_valid;
  ctl_rsp_t o_ctl_rsp;
  logic o_evt_valid;
  evt_t o_evt;
  logic o_intr_clear_ready;
  logic o_intr_clear_done_valid;
  func_t o_intr_clear_done;
  func_res_t [FUNCS-1:0] func_res;

  // one reset cycle, then run
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign i_rst_n = started_r;

  assign func_res[0].qbase = '0;
  assign func_res[0].qcount = qidx_t'(NUM_IOQ);
  assign func_res[0].vbase = '0;
  assign func_res[0].vcount = (VEC_W + 1)'(USED_VEC);

  ocn_intr #(
      .FUNCS(FUNCS)
  ) u_dut (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_intr_evt_valid       (i_intr_evt_valid),
      .o_intr_evt_ready       (o_intr_evt_ready),
      .i_intr_evt             (i_intr_evt),
      .i_intr_push_valid      (i_intr_push_valid),
      .i_intr_push_func       (func_t'(0)),
      .i_msix_acc_valid       (i_msix_acc_valid),
      .o_msix_acc_ready       (o_msix_acc_ready),
      .i_msix_acc             (i_msix_acc),
      .o_msix_rsp_valid       (o_msix_rsp_valid),
      .o_msix_rsp             (o_msix_rsp),
      .o_msix_aw_valid        (o_msix_aw_valid),
      .i_msix_aw_ready        (i_msix_aw_ready),
      .o_msix_aw              (o_msix_aw),
      .o_msix_w_valid         (o_msix_w_valid),
      .i_msix_w_ready         (i_msix_w_ready),
      .o_msix_w               (o_msix_w),
      .i_msix_b_valid         (i_msix_b_valid),
      .o_msix_b_ready         (o_msix_b_ready),
      .i_msix_b               (i_msix_b),
      .i_ctl_valid            (i_ctl_valid),
      .o_ctl_ready            (o_ctl_ready),
      .i_ctl                  (i_ctl),
      .o_ctl_rsp_valid        (o_ctl_rsp_valid),
      .i_ctl_rsp_ready        (i_ctl_rsp_ready),
      .o_ctl_rsp              (o_ctl_rsp),
      .o_evt_valid            (o_evt_valid),
      .i_evt_ready            (i_evt_ready),
      .o_evt                  (o_evt),
      .i_intr_clear_valid     (i_intr_clear_valid),
      .o_intr_clear_ready     (o_intr_clear_ready),
      .i_intr_clear           (i_intr_clear),
      .o_intr_clear_done_valid(o_intr_clear_done_valid),
      .o_intr_clear_done      (o_intr_clear_done),
      .i_func_res             (func_res),
      .i_msix_en              (i_msix_en),
      .i_func_mask            (i_func_mask),
      .i_func_rst             (i_func_rst)
  );

  // handshakes
  logic evt_take;
  logic w_take;
  logic b_take;
  logic aw_take;

  assign evt_take = i_intr_evt_valid && o_intr_evt_ready;
  assign aw_take  = o_msix_aw_valid && i_msix_aw_ready;
  assign w_take   = o_msix_w_valid && i_msix_w_ready;
  assign b_take   = i_msix_b_valid && o_msix_b_ready;

  // The completion engine counts an event in when it queues it, a cycle or
  // more before the event arrives here, with at most two queued.
  logic [1:0] queued_r;
  logic [B_OWED_W-1:0] b_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
      b_owed_r <= '0;
    end else begin
      queued_r <= queued_r + 2'(i_intr_push_valid) - 2'(evt_take);
      b_owed_r <= b_owed_r + B_OWED_W'(w_take) - B_OWED_W'(b_take);
    end
  end

  // watched vector, fixed for the run
  localparam int CREDIT_W = OWED_W + 2;
  vec_t watch_r;
  logic [CREDIT_W-1:0] credit_r;
  logic [2:0] decided_r;
  logic watch_cqe_op;
  logic watch_queue;
  logic watch_aw;
  logic watch_withdraw;

  // taken in the reset cycle and held, which makes it a free constant
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_r <= i_watch;
    end
  end

  // a CQE operation of the vector enters the pipeline, and a write of it is
  // queued, put on AW or withdrawn
  assign watch_cqe_op = u_dut.pick_cqe && u_dut.cqe.vector == watch_r;
  assign watch_queue = u_dut.s2_send_r && u_dut.s2_r.vector == watch_r;
  assign watch_aw = aw_take && u_dut.u_send.head.msg.vector == watch_r;
  assign watch_withdraw = u_dut.u_send.head_cancel && u_dut.u_send.head.msg.vector == watch_r;

  // Each CQE operation of the vector pays for one write. The count saturates
  // above any number of writes the vector can hold, which can only make the
  // check stricter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r  <= '0;
      decided_r <= '0;
    end else begin
      if (watch_cqe_op && !watch_aw && credit_r != '1) begin
        credit_r <= credit_r + 1'b1;
      end else if (watch_aw && !watch_cqe_op && credit_r != '0) begin
        credit_r <= credit_r - 1'b1;
      end
      decided_r <= decided_r + 3'(watch_queue) - 3'(watch_aw || watch_withdraw);
    end
  end

  // environment
  always_comb begin
    assume (32'(watch_r) < USED_VEC);
    if (!i_rst_n) begin
      assume (!i_intr_evt_valid && !i_intr_push_valid && !i_msix_acc_valid && !i_msix_b_valid);
      assume (!i_ctl_valid && !i_intr_clear_valid);
    end else begin
      if (i_intr_push_valid) begin
        assume (queued_r < 2'd2);
      end
      if (i_intr_evt_valid) begin
        assume (queued_r != '0);
        assume (i_intr_evt.func == '0);
      end
      if (i_msix_acc_valid) begin
        assume (i_msix_acc.func == '0);
      end
      if (i_ctl_valid) begin
        assume (i_ctl.func == '0);
      end
      if (i_intr_clear_valid) begin
        assume (i_intr_clear.func == '0);
      end
      if (i_msix_b_valid) begin
        assume (b_owed_r != '0);
      end
    end
  end

  // the writes of the vector never outnumber its CQE operations, every MSI-X
  // write put on AW was decided, and none goes out while the entry is masked
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (watch_aw) begin
        assert (credit_r != '0);
        assert (decided_r != '0);
        assert (!u_dut.mask_r[watch_r]);
      end
    end
  end

`ifdef OCN_FORMAL_BOUNDED
  // After a mask by the function levels the vector queues one write for its
  // pending bit, and one more for each write it owes after the mask. A write
  // queued in the first cycle of the mask was decided before it. This is
  // checked to the bounded depth only, because its induction would need the
  // order of the epoch stamps, which no short trace bounds.
  logic level_off;
  logic level_off_r;
  logic level_rise;
  logic masked_seen_r;
  logic [CREDIT_W-1:0] allow_r;
  logic watch_owe;

  assign level_off  = i_func_mask || !i_msix_en;
  assign level_rise = level_off && !level_off_r;
  assign watch_owe  = u_dut.s1_owe && u_dut.s1_r.vector == watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_off_r   <= 1'b0;
      masked_seen_r <= 1'b0;
      allow_r       <= '0;
    end else begin
      level_off_r <= level_off;
      if (level_rise) begin
        masked_seen_r <= 1'b1;
        allow_r       <= CREDIT_W'(1);
      end else if (watch_owe && !watch_queue && allow_r != '1) begin
        allow_r <= allow_r + 1'b1;
      end else if (watch_queue && !watch_owe && allow_r != '0) begin
        allow_r <= allow_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && masked_seen_r && watch_queue && !level_rise) begin
      assert (allow_r != '0);
    end
  end

  // After any mask of the vector, by a table write or a level, it queues one
  // write for its pending bit and one more for each firing since the mask,
  // however its withdrawn writes meet a later unmask.
  logic watch_mask;
  logic watch_fire;
  logic fire_seen_r;
  logic [CREDIT_W-1:0] fire_allow_r;

  assign watch_mask = level_rise || (u_dut.s1_mask_event && u_dut.s1_r.vector == watch_r);
  assign watch_fire = u_dut.s1_fire && u_dut.s1_r.vector == watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fire_seen_r  <= 1'b0;
      fire_allow_r <= '0;
    end else begin
      if (watch_mask) begin
        fire_seen_r  <= 1'b1;
        fire_allow_r <= CREDIT_W'(1);
      end else if (watch_fire && !watch_queue && fire_allow_r != '1) begin
        fire_allow_r <= fire_allow_r + 1'b1;
      end else if (watch_queue && !watch_fire && fire_allow_r != '0) begin
        fire_allow_r <= fire_allow_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && fire_seen_r && watch_queue && !watch_mask) begin
      assert (fire_allow_r != '0);
    end
  end
`endif

  // helper invariants for the unbounded proof
  logic last_hit;
  logic prev_hit;
  coal_entry_t arch_entry;
  coal_state_t arch_state;
  logic arch_ok;
  logic [CREDIT_W-1:0] writes_held;
  logic [2:0] queued_watch;
  logic [2:0] queued_live;

  assign last_hit = u_dut.last_wr_valid_r && u_dut.last_wr_vector_r == watch_r;
  assign prev_hit = u_dut.prev_wr_valid_r && u_dut.prev_wr_vector_r == watch_r;
  assign arch_entry = last_hit ? u_dut.last_wr_entry_r : u_dut.u_coal.g_flop.mem[watch_r];
  assign arch_state = arch_entry.state;
  assign arch_ok = last_hit || u_dut.state_ok_r[watch_r];

  // a dropped write never reaches AW, so only the others are held
  always_comb begin
    queued_watch = '0;
    queued_live  = '0;
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < 3'(u_dut.u_send.count_r) && u_dut.u_send.slot_r[i].msg.vector == watch_r) begin
        queued_watch = queued_watch + 1'b1;
        queued_live  = queued_live + 3'(!u_dut.u_send.slot_r[i].drop);
      end
    end
  end

  assign writes_held = CREDIT_W'(u_dut.s1_valid_r && u_dut.s1_r.kind == IOP_CQE && u_dut.s1_r.vector == watch_r)
      + CREDIT_W'(u_dut.pba_r[watch_r]) + CREDIT_W'(arch_ok && arch_state.active)
      + (arch_ok ? CREDIT_W'(arch_state.owed) : '0) + CREDIT_W'(watch_queue)
      + CREDIT_W'(queued_live);

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (credit_r >= writes_held);
      assert (decided_r == queued_watch);
      assert (!u_dut.bar_valid_r || u_dut.bar_op_r.kind inside {IOP_TABLE_RD, IOP_TABLE_WR, IOP_PBA_RD});
      assert (!u_dut.s2_send_r || (u_dut.s2_valid_r && u_dut.s2_r.kind == IOP_SEND));
      assert (!(watch_queue && u_dut.mask_r[watch_r]));
      for (int i = 0; i < 4; i++) begin
        if (3'(i) < 3'(u_dut.u_send.count_r) && u_dut.u_send.slot_r[i].msg.vector == watch_r &&
            u_dut.mask_r[watch_r]) begin
          assert (u_dut.u_send.slot_r[i].pend || u_dut.u_send.slot_r[i].drop);
        end
      end
      assert (3'(u_dut.u_send.count_r) + 3'(u_dut.s1_valid_r && u_dut.s1_r.kind == IOP_SEND) +
              3'(u_dut.s2_valid_r && u_dut.s2_r.kind == IOP_SEND) <= 3'd4);
      assert (u_dut.owed_r[watch_r] == (arch_ok && arch_state.owed != '0));
      if (u_dut.s1_valid_r && u_dut.s1_r.vector == watch_r && !last_hit && !prev_hit) begin
        assert (u_dut.u_coal.o_rd_data == u_dut.u_coal.g_flop.mem[watch_r]);
      end
    end
  end

  // reachability
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (watch_aw);
      cover (watch_withdraw);
      cover (u_dut.s1_owe && u_dut.s1_r.kind == IOP_SWEEP && u_dut.s1_r.vector == watch_r);
      cover (u_dut.s1_owe && u_dut.s1_r.kind == IOP_TABLE_WR && u_dut.s1_r.vector == watch_r);
      cover (u_dut.s1_absorb && u_dut.s1_check_pend && u_dut.s1_r.vector == watch_r);
    end
  end

endmodule
