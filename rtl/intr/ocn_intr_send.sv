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

    // functions with a write queued or awaiting its response
    output logic [FUNCS-1:0] o_func_busy
);

  // the host port keeps at most 16 MSI-X writes outstanding
  localparam int B_DEPTH = 16;
  localparam logic [BURST_LEN_W-1:0] MSIX_BYTES = BURST_LEN_W'(4);
  localparam int BUSY_W = $clog2(DEPTH + B_DEPTH + 1);

  typedef struct packed {
    func_t func;
    vec_t  local_vector;
  } b_entry_t;

  logic                   msg_ready;
  logic                   head_valid;
  msix_msg_t              head;
  logic                   head_pop;
  logic                   aw_sent_r;
  logic                   aw_take;
  logic                   b_in_ready;
  logic                   b_valid;
  b_entry_t               b_head;
  b_entry_t               b_entry;
  logic                   b_take;
  logic                   evt_in_ready;
  evt_t                   evt_in;

  logic      [BUSY_W-1:0] busy_count_r [FUNCS];

  ocn_fifo #(
      .WIDTH($bits(msix_msg_t)),
      .DEPTH(DEPTH)
  ) u_msg_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_msg_valid),
      .o_in_ready (msg_ready),
      .i_in_data  (i_msg),
      .o_out_valid(head_valid),
      .i_out_ready(head_pop),
      .o_out_data (head),
      .o_count    (o_count)
  );

  // aw first, then the single w beat
  assign o_msix_aw_valid = head_valid && !aw_sent_r && b_in_ready;
  assign aw_take = o_msix_aw_valid && i_msix_aw_ready;
  // One assignment, because Verilator 5.052 with line coverage can drop the
  // upper word of a wide struct filled field by field.
  assign o_msix_aw = '{addr: head.addr, length: MSIX_BYTES, func: head.func};

  assign o_msix_w_valid = head_valid && aw_sent_r;
  assign head_pop = o_msix_w_valid && i_msix_w_ready;
  assign o_msix_w.data = data_t'(head.data) << {head.addr[4:2], 5'b00000};
  assign o_msix_w.strb = strb_t'(4'hf) << {head.addr[4:2], 2'b00};
  assign o_msix_w.last = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_sent_r <= 1'b0;
    end else if (aw_take) begin
      aw_sent_r <= 1'b1;
    end else if (head_pop) begin
      aw_sent_r <= 1'b0;
    end
  end

  // responses come back in issue order
  assign b_entry.func = head.func;
  assign b_entry.local_vector = head.local_vector;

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

  // writes per function from the queue to the response
  for (genvar f = 0; f < FUNCS; f++) begin : g_busy
    logic up;
    logic down;

    assign up   = i_msg_valid && 32'(i_msg.func) == f;
    assign down = b_take && 32'(b_head.func) == f;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_count_r[f] <= '0;
      end else if (up != down) begin
        busy_count_r[f] <= up ? busy_count_r[f] + 1'b1 : busy_count_r[f] - 1'b1;
      end
    end

    assign o_func_busy[f] = busy_count_r[f] != '0;

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n) down |-> busy_count_r[f] != '0)
    else $error("ocn_intr_send: write response of a function with none outstanding");
`endif
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_valid |-> msg_ready)
  else $error("ocn_intr_send: write queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msix_b_valid |-> b_valid)
  else $error("ocn_intr_send: write response without a write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msix_aw_valid && !i_msix_aw_ready |=> o_msix_aw_valid && $stable(
      o_msix_aw
  ))
  else $error("ocn_intr_send: aw changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msix_w_valid && !i_msix_w_ready |=> o_msix_w_valid && $stable(
      o_msix_w
  ))
  else $error("ocn_intr_send: w changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> head.addr[1:0] == 2'b00)
  else $error("ocn_intr_send: unaligned message address");
`endif

endmodule
