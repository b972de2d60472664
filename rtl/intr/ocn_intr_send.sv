module ocn_intr_send
  import ocn_pkg::*;
  import ocn_intr_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // writes decided by the vector pipeline, pushed against o_count
    input  logic                            i_msg_valid,
    input  msix_msg_t                       i_msg,
    output logic      [$clog2(DEPTH+1)-1:0] o_count,

    // a vector masked, or cleared by an FLR, while a write of it waits here,
    // or unmasked by a table write that takes its withdrawn writes
    input logic i_mask_valid,
    input vec_t i_mask_vector,
    input logic i_mask_drop,
    input logic i_unmask_valid,

    // a write withdrawn because its vector was masked
    output logic o_pend_valid,
    output vec_t o_pend_vector,

    // a withdrawn write of this vector has yet to set its pending bit
    input  vec_t i_check_vector,
    output logic o_check_pend,

    // host write port
    output logic      o_msix_aw_valid,
    input  logic      i_msix_aw_ready,
    output host_req_t o_msix_aw,
    output logic      o_msix_w_valid,
    input  logic      i_msix_w_ready,
    output wr_beat_t  o_msix_w,
    input  logic      i_msix_b_valid,
    output logic      o_msix_b_ready,
    input  logic      i_msix_b,

    // write errors
    output logic o_evt_valid,
    input  logic i_evt_ready,
    output evt_t o_evt,

    // levels
    input logic [FUNCS-1:0] i_msix_en,
    input logic [FUNCS-1:0] i_func_mask,

    // functions with a write queued or awaiting its response
    output logic [FUNCS-1:0] o_func_busy
);

  // the host port keeps at most 16 MSI-X writes outstanding
  localparam int B_DEPTH = 16;
  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [BURST_LEN_W-1:0] MSIX_BYTES = BURST_LEN_W'(4);
  localparam int BUSY_W = $clog2(DEPTH + B_DEPTH + 1);

  typedef struct packed {
    msix_msg_t msg;
    logic      pend;
    logic      drop;
  } slot_t;

  typedef struct packed {
    func_t func;
    vec_t  local_vector;
  } b_entry_t;

  typedef struct packed {
    logic [2:0]  lane;
    logic [31:0] data;
  } w_entry_t;

  slot_t    [  DEPTH-1:0] slot_r;
  slot_t    [  DEPTH-1:0] slot_next;
  logic     [COUNT_W-1:0] count_r;
  logic                   head_valid;
  slot_t                  head;
  logic                   head_cancel;
  logic                   head_pop;
  slot_t                  in_slot;
  logic                   aw_take;
  logic                   b_in_ready;
  logic                   w_in_ready;
  w_entry_t               w_in;
  w_entry_t               w_head;
  logic                   w_queued;
  logic                   w_load;
  w_entry_t               w_next;
  logic                   w_valid_r;
  data_t                  w_data_r;
  strb_t                  w_strb_r;
  logic                   b_valid;
  b_entry_t               b_head;
  b_entry_t               b_entry;
  logic                   b_take;
  logic                   evt_in_ready;
  evt_t                   evt_in;

  logic     [ BUSY_W-1:0] busy_count_r [FUNCS];

  // a one-function build ignores the function number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic func_off(func_t func);
    return i_func_mask[FIDX_W'(func)] || !i_msix_en[FIDX_W'(func)];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // marks of a waiting write, taken each cycle
  function automatic slot_t mark(slot_t slot);
    slot_t marked;
    marked = slot;
    if (func_off(slot.msg.func)) begin
      marked.pend = 1'b1;
    end
    if (i_mask_valid && i_mask_vector == slot.msg.vector) begin
      if (i_mask_drop) begin
        marked.drop = 1'b1;
      end else begin
        marked.pend = 1'b1;
      end
    end
    if (i_unmask_valid && i_mask_vector == slot.msg.vector && slot.pend) begin
      marked.drop = 1'b1;
    end
    return marked;
  endfunction

  function automatic logic pend_queued(vec_t vector);
    logic found;
    found = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (COUNT_W'(i) < count_r && slot_r[i].pend && !slot_r[i].drop &&
          slot_r[i].msg.vector == vector) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // queue of decided writes, the head at slot 0
  assign head_valid = count_r != '0;
  assign head = slot_r[0];
  assign head_cancel = head_valid && (head.pend || head.drop);
  assign head_pop = aw_take || head_cancel;
  assign o_count = count_r;

  assign in_slot.msg = i_msg;
  assign in_slot.pend = 1'b0;
  assign in_slot.drop = 1'b0;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      slot_next[i] = slot_r[i];
      if (head_pop) begin
        slot_next[i] = (i + 1 < DEPTH) ? slot_r[(i+1)%DEPTH] : slot_r[i];
      end
      if (i_msg_valid && COUNT_W'(i) == count_r - COUNT_W'(head_pop)) begin
        slot_next[i] = in_slot;
      end
      slot_next[i] = mark(slot_next[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(i_msg_valid) - COUNT_W'(head_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r <= slot_next;
  end

  // a write withdrawn before its aw handshake sets the pending bit instead
  assign o_pend_valid = head_valid && head.pend && !head.drop;
  assign o_pend_vector = head.msg.vector;

  assign o_check_pend = pend_queued(i_check_vector);

  // aw, with the w beat queued behind it
  assign o_msix_aw_valid = head_valid && !head.pend && !head.drop && b_in_ready && w_in_ready;
  assign aw_take = o_msix_aw_valid && i_msix_aw_ready;
  // One assignment, because Verilator 5.052 with line coverage can drop the
  // upper word of a wide struct filled field by field.
  assign o_msix_aw = '{addr: head.msg.addr, length: MSIX_BYTES, func: head.msg.func};

  assign w_in.lane = head.msg.addr[4:2];
  assign w_in.data = head.msg.data;

  // The beat leaves from a register, loaded from the queue head or, with the
  // queue empty, straight from the aw, so a beat is offered in the cycle
  // after its aw. Queue and register hold B_DEPTH beats between them.
  assign w_load = !w_valid_r || i_msix_w_ready;
  assign w_next = w_queued ? w_head : w_in;

  ocn_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(B_DEPTH - 1)
  ) u_w_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (aw_take && (w_queued || !w_load)),
      .o_in_ready (w_in_ready),
      .i_in_data  (w_in),
      .o_out_valid(w_queued),
      .i_out_ready(w_load),
      .o_out_data (w_head),
      .o_count    ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (w_load) begin
      w_valid_r <= w_queued || aw_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load && (w_queued || aw_take)) begin
      w_data_r <= data_t'(w_next.data) << {w_next.lane, 5'b00000};
      w_strb_r <= strb_t'(4'hf) << {w_next.lane, 2'b00};
    end
  end

  assign o_msix_w_valid = w_valid_r;
  assign o_msix_w.data = w_data_r;
  assign o_msix_w.strb = w_strb_r;
  assign o_msix_w.last = 1'b1;

  // responses come back in issue order
  assign b_entry.func = head.msg.func;
  assign b_entry.local_vector = head.msg.local_vector;

  ocn_fifo #(
      .WIDTH($bits(b_entry_t)),
      .DEPTH(B_DEPTH)
  ) u_b_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (aw_take),
      .o_in_ready (b_in_ready),
      .i_in_data  (b_entry),
      .o_out_valid(b_valid),
      .i_out_ready(b_take),
      .o_out_data (b_head),
      .o_count    ()
  );

  assign o_msix_b_ready = evt_in_ready;
  assign b_take = i_msix_b_valid && evt_in_ready;

  assign evt_in.etype = EVT_MSIX_ERROR;
  assign evt_in.func = b_head.func;
  assign evt_in.info = 32'(b_head.local_vector);

  ocn_fifo #(
      .WIDTH($bits(evt_t)),
      .DEPTH(2)
  ) u_evt_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (b_take && i_msix_b),
      .o_in_ready (evt_in_ready),
      .i_in_data  (evt_in),
      .o_out_valid(o_evt_valid),
      .i_out_ready(i_evt_ready),
      .o_out_data (o_evt),
      .o_count    ()
  );

  // writes per function from the queue to the response or the withdrawal
  for (genvar f = 0; f < FUNCS; f++) begin : g_busy
    logic up;
    logic down_b;
    logic down_cancel;

    assign up = i_msg_valid && 32'(i_msg.func) == f;
    assign down_b = b_take && 32'(b_head.func) == f;
    assign down_cancel = head_cancel && 32'(head.msg.func) == f;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_count_r[f] <= '0;
      end else begin
        busy_count_r[f] <= busy_count_r[f] + BUSY_W'(up) - BUSY_W'(down_b) - BUSY_W'(down_cancel);
      end
    end

    assign o_func_busy[f] = busy_count_r[f] != '0;

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        BUSY_W'(down_b) + BUSY_W'(down_cancel) <= busy_count_r[f])
    else $error("ocn_intr_send: write of a function with none outstanding");
`endif
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_valid |-> 32'(count_r) < DEPTH)
  else $error("ocn_intr_send: write queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msix_b_valid |-> b_valid)
  else $error("ocn_intr_send: write response without a write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msix_aw_valid && !i_msix_aw_ready && !slot_next[0].pend && !slot_next[0].drop
      |=> o_msix_aw_valid && $stable(
      o_msix_aw
  ))
  else $error("ocn_intr_send: aw changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msix_w_valid && !i_msix_w_ready |=> o_msix_w_valid && $stable(
      o_msix_w
  ))
  else $error("ocn_intr_send: w changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_queued |-> w_valid_r)
  else $error("ocn_intr_send: w beat queued behind an empty register");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid |-> head.msg.addr[1:0] == 2'b00)
  else $error("ocn_intr_send: unaligned message address");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unmask_valid |=> !pend_queued(
      $past(i_mask_vector)
  ))
  else $error("ocn_intr_send: withdrawn write kept after the unmask that took it");

  logic [FUNCS-1:0] off_seen_r;

  always_ff @(posedge i_clk) begin
    off_seen_r <= i_func_mask | ~i_msix_en;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && off_seen_r[FIDX_W'(head.msg.func)] |-> head.pend || head.drop)
  else $error("ocn_intr_send: write of a masked function offered on AW");
`endif

endmodule
