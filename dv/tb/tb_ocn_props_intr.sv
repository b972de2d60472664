`timescale 1ns / 1ps

module tb_ocn_props_intr
  import ocn_pkg::*;
  import ocn_intr_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_intr_evt_valid,
    input logic                     o_intr_evt_ready,
    input intr_evt_t                i_intr_evt,
    input logic                     i_intr_push_valid,
    input func_t                    i_intr_push_func,
    input logic                     o_msix_aw_valid,
    input logic                     i_msix_aw_ready,
    input logic                     o_msix_w_valid,
    input logic                     i_msix_w_ready,
    input logic                     i_msix_b_valid,
    input logic                     o_msix_b_ready,
    input logic                     pick_cqe,
    input intr_evt_t                cqe,
    input logic                     s2_send_r,
    input intr_late_t               s2_r,
    input logic                     s1_fire,
    input logic                     s1_mask_event,
    input vec_t                     s1_vector,
    input func_t                    s1_func,
    input vec_t                     send_head_vector,
    input func_t                    send_head_func,
    input logic                     send_withdraw,
    input logic       [NUM_VEC-1:0] mask_r,
    input logic       [  FUNCS-1:0] i_msix_en,
    input logic       [  FUNCS-1:0] i_func_mask
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;

  logic evt_take;
  logic aw_take;
  logic w_take;
  logic b_take;
  logic [FUNCS-1:0] msix_en_r;
  logic [FUNCS-1:0] func_mask_r;
  logic func_off_past;

  assign evt_take = i_intr_evt_valid && o_intr_evt_ready;
  assign aw_take  = o_msix_aw_valid && i_msix_aw_ready;
  assign w_take   = o_msix_w_valid && i_msix_w_ready;
  assign b_take   = i_msix_b_valid && o_msix_b_ready;

  // the levels a cycle ago, which the queued writes have been marked with
  always_ff @(posedge i_clk) begin
    msix_en_r   <= i_msix_en;
    func_mask_r <= i_func_mask;
  end

  assign func_off_past = func_mask_r[FIDX_W'(send_head_func)] || !msix_en_r[FIDX_W'(send_head_func)];

  int queued_r [  FUNCS];
  int b_owed_r;
  int credit_r [NUM_VEC];
  int decided_r[NUM_VEC];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FUNCS; f++) queued_r[f] <= 0;
      for (int v = 0; v < NUM_VEC; v++) decided_r[v] <= 0;
      b_owed_r <= 0;
      for (int v = 0; v < NUM_VEC; v++) credit_r[v] <= 0;
    end else begin
      if (i_intr_push_valid) begin
        queued_r[FIDX_W'(i_intr_push_func)] <= queued_r[FIDX_W'(i_intr_push_func)] + 1
            - int'(evt_take && i_intr_evt.func == i_intr_push_func);
      end
      if (evt_take && !(i_intr_push_valid && i_intr_evt.func == i_intr_push_func)) begin
        queued_r[FIDX_W'(i_intr_evt.func)] <= queued_r[FIDX_W'(i_intr_evt.func)] - 1;
      end
      b_owed_r <= b_owed_r + int'(w_take) - int'(b_take);

      // each CQE operation pays for one write of its vector
      for (int v = 0; v < NUM_VEC; v++) begin
        credit_r[v] <= credit_r[v] + int'(pick_cqe && cqe.vector == vec_t'(v))
            - int'(aw_take && send_head_vector == vec_t'(v));
        decided_r[v] <= decided_r[v] + int'(s2_send_r && s2_r.vector == vec_t'(v))
            - int'((aw_take || send_withdraw) && send_head_vector == vec_t'(v));
      end
    end
  end

  // After a mask of a vector, by a table write or a rise of its function's
  // level, the vector queues one write for its pending bit and one more per
  // firing. A vector is brought up to date only at its own operations, from
  // the rises of its function counted meanwhile, to keep the check to two
  // vectors per cycle.
  logic [FUNCS-1:0] func_off;
  logic [FUNCS-1:0] func_off_r;
  logic [FUNCS-1:0] rise;
  int rise_count_r[FUNCS];
  int rise_seen_r[NUM_VEC];
  func_t rise_func_r[NUM_VEC];
  bit mask_seen_r[NUM_VEC];
  int fire_allow_r[NUM_VEC];
  vec_t event_vector[2];
  func_t event_func[2];
  bit event_fire[2];
  bit event_mask[2];
  bit event_queue[2];
  bit event_seen[2];
  int event_allow[2];
  bit mask_overrun;

  assign func_off = i_func_mask | ~i_msix_en;
  assign rise = func_off & ~func_off_r;

  // a write queued by stage 2 is taken with a firing or mask of its vector in stage 1
  always_comb begin
    event_vector[0] = s1_vector;
    event_func[0]   = s1_func;
    event_fire[0]   = s1_fire;
    event_mask[0]   = s1_mask_event;
    event_queue[0]  = s2_send_r && s2_r.vector == s1_vector && (s1_fire || s1_mask_event);
    event_vector[1] = s2_r.vector;
    event_func[1]   = s2_r.func;
    event_fire[1]   = 1'b0;
    event_mask[1]   = 1'b0;
    event_queue[1]  = s2_send_r && !(s2_r.vector == s1_vector && (s1_fire || s1_mask_event));
    mask_overrun    = 1'b0;
    for (int e = 0; e < 2; e++) begin
      vec_t  v;
      func_t f;
      bit    known;
      bit    rose;
      v = event_vector[e];
      f = event_func[e];
      known = mask_seen_r[v] && rise_func_r[v] == f;
      rose = rise_func_r[v] == f && rise_seen_r[v] != rise_count_r[FIDX_W'(f)];
      event_seen[e] = known || rose;
      event_allow[e] = rose ? 1 : known ? fire_allow_r[v] : 0;
      if (event_queue[e] && !event_mask[e] && !rise[FIDX_W'(f)] && event_seen[e] &&
          event_allow[e] == 0)
        mask_overrun = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      func_off_r <= '0;
      for (int f = 0; f < FUNCS; f++) rise_count_r[f] <= 0;
      for (int v = 0; v < NUM_VEC; v++) begin
        rise_seen_r[v]  <= 0;
        rise_func_r[v]  <= '0;
        mask_seen_r[v]  <= 1'b0;
        fire_allow_r[v] <= 0;
      end
    end else begin
      func_off_r <= func_off;
      for (int f = 0; f < FUNCS; f++) rise_count_r[f] <= rise_count_r[f] + int'(rise[f]);
      for (int e = 0; e < 2; e++) begin
        if (event_fire[e] || event_mask[e] || event_queue[e]) begin
          if (event_mask[e] || rise[FIDX_W'(event_func[e])]) begin
            mask_seen_r[event_vector[e]]  <= 1'b1;
            fire_allow_r[event_vector[e]] <= 1;
          end else begin
            mask_seen_r[event_vector[e]] <= event_seen[e];
            fire_allow_r[event_vector[e]] <= event_allow[e] + int'(event_fire[e]) -
                int'(event_queue[e] && event_allow[e] > 0);
          end
          rise_seen_r[event_vector[e]] <= rise_count_r[FIDX_W'(event_func[e])] +
              int'(rise[FIDX_W'(event_func[e])]);
          rise_func_r[event_vector[e]] <= event_func[e];
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mask_overrun)
  else $error("tb_ocn_props_intr: vector queued more writes than its masks and firings");

  // environment of the proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evt_take |-> queued_r[FIDX_W'(i_intr_evt.func)] > 0 && 32'(i_intr_evt.func) < FUNCS)
  else $error("tb_ocn_props_intr: CQE event that was never counted in");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msix_b_valid |-> b_owed_r > 0)
  else $error("tb_ocn_props_intr: MSI-X write response without a write");

  // the writes of a vector never outnumber its CQE operations, every write
  // goes out as decided, and none goes out for a masked vector
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_take |-> credit_r[send_head_vector] > 0)
  else $error("tb_ocn_props_intr: MSI-X write without a CQE");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_take |-> decided_r[send_head_vector] > 0)
  else $error("tb_ocn_props_intr: MSI-X write that was never decided");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_take |-> !mask_r[send_head_vector] && !func_off_past)
  else $error("tb_ocn_props_intr: MSI-X write of a masked vector");

endmodule

bind ocn_intr tb_ocn_props_intr #(
    .FUNCS(FUNCS)
) u_props_intr (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_intr_evt_valid (i_intr_evt_valid),
    .o_intr_evt_ready (o_intr_evt_ready),
    .i_intr_evt       (i_intr_evt),
    .i_intr_push_valid(i_intr_push_valid),
    .i_intr_push_func (i_intr_push_func),
    .o_msix_aw_valid  (o_msix_aw_valid),
    .i_msix_aw_ready  (i_msix_aw_ready),
    .o_msix_w_valid   (o_msix_w_valid),
    .i_msix_w_ready   (i_msix_w_ready),
    .i_msix_b_valid   (i_msix_b_valid),
    .o_msix_b_ready   (o_msix_b_ready),
    .pick_cqe         (pick_cqe),
    .cqe              (cqe),
    .s2_send_r        (s2_send_r),
    .s2_r             (s2_r),
    .s1_fire          (s1_fire),
    .s1_mask_event    (s1_mask_event),
    .s1_vector        (s1_r.vector),
    .s1_func          (s1_func),
    .send_head_vector (u_send.head.msg.vector),
    .send_head_func   (u_send.head.msg.func),
    .send_withdraw    (u_send.head_cancel),
    .mask_r           (mask_r),
    .i_msix_en        (i_msix_en),
    .i_func_mask      (i_func_mask)
);
