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
  localparam int OWED_W = 5;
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
  assign aw_take = o_msix_aw_valid && i_msix_aw_ready;
  assign w_take = o_msix_w_valid && i_msix_w_ready;
  assign b_take = i_msix_b_valid && o_msix_b_ready;

  // The completion engine counts an event in when it queues it, a cycle or
  // more before the event arrives here, with at most two queued.
  logic [1:0] queued_r;
  logic [OWED_W-1:0] b_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
      b_owed_r <= '0;
    end else begin
      queued_r <= queued_r + 2'(i_intr_push_valid) - 2'(evt_take);
      b_owed_r <= b_owed_r + OWED_W'(w_take) - OWED_W'(b_take);
    end
  end

  // watched vector, fixed for the run
  vec_t watch_r;
  logic [2:0] credit_r;
  logic [2:0] decided_r;
  logic watch_cqe_op;
  logic watch_decide;
  logic watch_queue;
  logic watch_aw;

  // taken in the reset cycle and held, which makes it a free constant
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_r <= i_watch;
    end
  end

  // a CQE operation of the vector enters the pipeline, a write is decided,
  // queued and put on AW
  assign watch_cqe_op = u_dut.pick_cqe && u_dut.cqe.vector == watch_r;
  assign watch_decide = u_dut.s1_valid_r && u_dut.s1_send && u_dut.s1_r.vector == watch_r;
  assign watch_queue = u_dut.s2_send_r && u_dut.s2_r.vector == watch_r;
  assign watch_aw = aw_take && u_dut.u_send.head.local_vector == watch_r;

  // Each CQE operation of the vector pays for one write. The count saturates,
  // which can only make the check stricter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r  <= '0;
      decided_r <= '0;
    end else begin
      if (watch_cqe_op && !watch_decide && credit_r != '1) begin
        credit_r <= credit_r + 1'b1;
      end else if (watch_decide && !watch_cqe_op && credit_r != '0) begin
        credit_r <= credit_r - 1'b1;
      end
      decided_r <= decided_r + 3'(watch_queue) - 3'(watch_aw);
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

  // the writes decided for the vector never outnumber its CQE operations,
  // and every MSI-X write put on AW was decided
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (watch_decide) begin
        assert (credit_r != '0);
      end
      if (watch_aw) begin
        assert (decided_r != '0);
      end
    end
  end

  // helper invariants for the unbounded proof
  logic last_hit;
  logic prev_hit;
  logic arch_active;
  logic [1:0] owed;
  logic [2:0] queued_watch;

  assign last_hit = u_dut.last_wr_valid_r && u_dut.last_wr_vector_r == watch_r;
  assign prev_hit = u_dut.prev_wr_valid_r && u_dut.prev_wr_vector_r == watch_r;
  assign arch_active = last_hit ? u_dut.last_wr_entry_r.state.active :
      coal_entry_t'(u_dut.u_coal.g_flop.mem[watch_r]).state.active;
  assign owed = 2'(u_dut.s1_valid_r && u_dut.s1_r.kind == IOP_CQE && u_dut.s1_r.vector == watch_r)
      + 2'(u_dut.pba_r[watch_r]) + 2'(u_dut.state_ok_r[watch_r] && arch_active);

  always_comb begin
    queued_watch = '0;
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < 3'(u_dut.u_send.u_msg_q.count_r) &&
          msix_msg_t'(u_dut.u_send.u_msg_q.mem_r[2'(u_dut.u_send.u_msg_q.rd_ptr_r + 2'(i))]).local_vector == watch_r) begin
        queued_watch = queued_watch + 1'b1;
      end
    end
    if (u_dut.u_send.aw_sent_r && u_dut.u_send.head.local_vector == watch_r) begin
      queued_watch = queued_watch - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert ({1'b0, credit_r} >= 4'(owed));
      assert (decided_r == queued_watch);
      if (u_dut.s1_valid_r && u_dut.s1_r.vector == watch_r && !last_hit && !prev_hit) begin
        assert (u_dut.u_coal.o_rd_data == u_dut.u_coal.g_flop.mem[watch_r]);
      end
    end
  end

  // reachability
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (watch_aw);
      cover (watch_decide && u_dut.s1_r.kind == IOP_SWEEP);
      cover (watch_decide && u_dut.s1_r.kind == IOP_TABLE_WR);
    end
  end

endmodule
