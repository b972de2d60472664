module ocn_host_wr
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // b2h data client
    input  logic      i_data_aw_valid,
    output logic      o_data_aw_ready,
    input  host_req_t i_data_aw,
    input  logic      i_data_w_valid,
    output logic      o_data_w_ready,
    input  wr_beat_t  i_data_w,
    output logic      o_data_b_valid,
    input  logic      i_data_b_ready,
    output logic      o_data_b,

    // cqe client
    input  logic      i_cqe_aw_valid,
    output logic      o_cqe_aw_ready,
    input  host_req_t i_cqe_aw,
    input  logic      i_cqe_w_valid,
    output logic      o_cqe_w_ready,
    input  wr_beat_t  i_cqe_w,
    output logic      o_cqe_b_valid,
    input  logic      i_cqe_b_ready,
    output logic      o_cqe_b,
    output logic      o_cqe_w_sent,

    // msi-x client
    input  logic      i_msix_aw_valid,
    output logic      o_msix_aw_ready,
    input  host_req_t i_msix_aw,
    input  logic      i_msix_w_valid,
    output logic      o_msix_w_ready,
    input  wr_beat_t  i_msix_w,
    output logic      o_msix_b_valid,
    input  logic      i_msix_b_ready,
    output logic      o_msix_b,

    // host write channels
    output logic                   o_host_awvalid,
    input  logic                   i_host_awready,
    output logic   [HOST_ID_W-1:0] o_host_awid,
    output haddr_t                 o_host_awaddr,
    output logic   [          7:0] o_host_awlen,
    output logic   [          2:0] o_host_awsize,
    output logic   [          1:0] o_host_awburst,
    output func_t                  o_host_awuser,
    output logic                   o_host_wvalid,
    input  logic                   i_host_wready,
    output data_t                  o_host_wdata,
    output strb_t                  o_host_wstrb,
    output logic                   o_host_wlast,
    input  logic                   i_host_bvalid,
    output logic                   o_host_bready,
    input  logic   [HOST_ID_W-1:0] i_host_bid,
    input  logic   [          1:0] i_host_bresp,

    // function state
    input  logic [FUNCS-1:0] i_func_rst,
    output logic [FUNCS-1:0] o_wr_idle
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int BURST_BEATS = MAX_BURST_BYTES / BEAT_BYTES;
  localparam int BEAT_W = $clog2(BURST_BEATS);
  localparam int OFFSET_W = $clog2(MAX_BURST_BYTES);
  localparam int SLOTS = HOST_WR_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);

  // Clients, with a cap on the slots each may hold. Data always leaves an
  // eighth of the slots to CQEs and MSI-X writes. Their caps of 24 and 16 are
  // cut only to the slot count, because a CQE write held back keeps its tag,
  // which the fetch arbiter then lacks for whole bursts.
  localparam int CLIENTS = 3;
  localparam int CL_DATA = 0;
  localparam int CL_CQE = 1;
  localparam int CL_MSIX = 2;
  localparam int CLIENT_W = 2;
  localparam int CAP_W = $clog2(SLOTS + 1);
  localparam int MIN_SLOTS = 8;
  localparam int CLIENT_CAP[CLIENTS] = '{
      SLOTS - SLOTS / 8, (SLOTS < 24) ? SLOTS : 24, (SLOTS < 16) ? SLOTS : 16
  };

  // data goes ahead of waiting CQE and MSI-X writes after this many of them
  localparam int SMALL_RUN = 4;
  localparam int SMALL_RUN_W = $clog2(SMALL_RUN + 1);
  localparam int W_ORDER_DEPTH = 16;
  localparam int W_QUEUE_DEPTH = W_ORDER_DEPTH - 1;
  localparam int W_QUEUE_W = $clog2(W_QUEUE_DEPTH + 1);
  localparam int OUTST_W = $clog2(SLOTS + 2 * CLIENTS + 1);
  localparam int FUNC_IDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;

  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'(BEAT_SHIFT);

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    host_req_t req;
    beat_t     len;
  } wr_req_t;

  typedef struct packed {
    slot_t  slot;
    haddr_t addr;
    beat_t  len;
    func_t  user;
    logic   msix;
  } aw_t;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    beat_t               len;
    logic                drop;
    slot_t               slot;
  } w_order_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
    logic  cqe;
    logic  drop;
    slot_t slot;
  } w_t;

  function automatic beat_t burst_len(logic [OFFSET_W-1:0] offset, blen_t length);
    return beat_t'(({1'b0, offset} + (OFFSET_W + 1)'(length) - 1'b1) >> BEAT_SHIFT) -
        offset[OFFSET_W-1:BEAT_SHIFT];
  endfunction

  // a one-function build ignores the function number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FUNC_IDX_W-1:0] func_index(func_t func);
    return (FUNCS > 1) ? FUNC_IDX_W'(func) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // client ports as arrays
  logic      [    CLIENTS-1:0] aw_valid;
  host_req_t                   aw_req           [CLIENTS];
  logic      [    CLIENTS-1:0] w_valid;
  wr_beat_t                    w_beat           [CLIENTS];
  logic      [    CLIENTS-1:0] w_ready;
  logic      [    CLIENTS-1:0] b_ready;

  // request queues and arbitration
  logic      [    CLIENTS-1:0] aw_in_ready;
  logic      [    CLIENTS-1:0] q_valid;
  wr_req_t                     q_req            [CLIENTS];
  logic      [    CLIENTS-1:0] client_ok;
  logic      [    CLIENTS-1:0] head_in_rst;
  logic      [    CLIENTS-1:0] cand;
  logic                        drop;
  logic      [    CLIENTS-1:0] pick;
  logic      [      CAP_W-1:0] client_count_r   [CLIENTS];
  logic                        data_first;
  logic                        pick_small;
  logic                        pick_any;
  logic                        grant_ready;
  logic      [SMALL_RUN_W-1:0] small_run_nxt;
  logic      [SMALL_RUN_W-1:0] small_run_r;
  logic                        msix_turn;
  logic                        msix_ready_r;
  logic                        slot_room_nxt;
  logic                        cap_room_nxt;
  logic                        w_queue_room_nxt;
  logic                        aw_room_nxt;
  logic                        data_turn_nxt;
  wr_req_t                     pick_req;
  logic      [   CLIENT_W-1:0] pick_client;

  // slots
  logic      [      SLOTS-1:0] free_nxt;
  logic      [      SLOTS-1:0] free_r;
  slot_t                       free_pick;
  logic      [      SLOTS-1:0] resp_done_r;
  logic      [      SLOTS-1:0] resp_err_r;
  func_t                       slot_func_r      [  SLOTS];

  // aw and w
  logic                        aw_in_valid;
  aw_t                         aw_in;
  logic                        aw_skid_ready;
  logic                        aw_out_valid;
  aw_t                         aw_out;
  w_order_t                    w_order_in;
  logic                        w_order_pop;
  logic                        w_queue_ready;
  logic                        w_queue_valid;
  logic                        w_queue_push;
  logic                        w_queue_pop;
  w_order_t                    w_queue_head;
  logic      [  W_QUEUE_W-1:0] w_queue_count;
  logic                        w_head_load;
  logic                        w_head_bypass;
  logic                        w_head_valid_r;
  logic      [    CLIENTS-1:0] w_head_client_r;
  w_order_t                    w_head_r;
  beat_t                       w_beat_r;
  logic                        w_in_ready;
  logic                        w_sel_valid;
  wr_beat_t                    w_sel;
  logic                        w_head_skip;
  logic                        w_take;
  logic                        w_push;
  w_t                          w_in;
  logic                        w_out_valid;
  w_t                          w_out;
  logic                        w_out_take;
  logic                        cqe_w_sent_r;
  logic                        data_drop_done;
  logic                        cqe_drop_done;

  // b
  logic                        b_valid_r;
  logic      [  HOST_ID_W-1:0] b_id_r;
  slot_t                       b_slot;
  logic                        running_r;
  logic                        b_err_r;
  logic      [    CLIENTS-1:0] b_order_ready;
  logic      [    CLIENTS-1:0] b_order_valid;
  slot_t                       b_order_slot     [CLIENTS];
  logic      [    CLIENTS-1:0] b_load;
  logic      [    CLIENTS-1:0] b_out_valid_r;
  logic      [    CLIENTS-1:0] b_out_err_r;
  func_t                       b_out_func_r     [CLIENTS];
  logic      [    CLIENTS-1:0] accept_valid;
  func_t     [    CLIENTS-1:0] accept_func;
  logic      [    CLIENTS-1:0] release_valid;
  func_t     [    CLIENTS-1:0] release_func;

  assign aw_valid[CL_DATA] = i_data_aw_valid;
  assign aw_valid[CL_CQE] = i_cqe_aw_valid;
  assign aw_valid[CL_MSIX] = i_msix_aw_valid;
  assign aw_req[CL_DATA] = i_data_aw;
  assign aw_req[CL_CQE] = i_cqe_aw;
  assign aw_req[CL_MSIX] = i_msix_aw;
  assign w_valid[CL_DATA] = i_data_w_valid;
  assign w_valid[CL_CQE] = i_cqe_w_valid;
  assign w_valid[CL_MSIX] = i_msix_w_valid;
  assign w_beat[CL_DATA] = i_data_w;
  assign w_beat[CL_CQE] = i_cqe_w;
  assign w_beat[CL_MSIX] = i_msix_w;
  assign b_ready[CL_DATA] = i_data_b_ready;
  assign b_ready[CL_CQE] = i_cqe_b_ready;
  assign b_ready[CL_MSIX] = i_msix_b_ready;

  assign o_data_aw_ready = aw_in_ready[CL_DATA];
  assign o_cqe_aw_ready = aw_in_ready[CL_CQE];
  assign o_msix_aw_ready = aw_in_ready[CL_MSIX];
  assign o_data_w_ready = w_ready[CL_DATA];
  assign o_cqe_w_ready = w_ready[CL_CQE];
  assign o_msix_w_ready = w_ready[CL_MSIX];
  assign o_data_b_valid = b_out_valid_r[CL_DATA];
  assign o_cqe_b_valid = b_out_valid_r[CL_CQE];
  assign o_msix_b_valid = b_out_valid_r[CL_MSIX];
  assign o_data_b = b_out_err_r[CL_DATA];
  assign o_cqe_b = b_out_err_r[CL_CQE];
  assign o_msix_b = b_out_err_r[CL_MSIX];

  // per-client request queue, slot count and b order
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    wr_req_t                                    in_req;
    logic    [$clog2(CLIENT_CAP[client]+1)-1:0] order_count;

    assign in_req.req = aw_req[client];
    assign in_req.len = burst_len(aw_req[client].addr[OFFSET_W-1:0], aw_req[client].length);

    // An MSI-X request is taken only into the AW register, because the
    // interrupt unit withdraws a request whose vector is masked before then.
    // Its ready is the turn reserved a cycle ahead.
    if (client == CL_MSIX) begin : g_direct
      assign q_valid[client] = aw_valid[client];
      assign q_req[client] = in_req;
      assign aw_in_ready[client] = msix_ready_r;
    end else begin : g_queued
      ocn_skid #(
          .WIDTH($bits(wr_req_t))
      ) u_aw_q (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_in_valid (aw_valid[client]),
          .o_in_ready (aw_in_ready[client]),
          .i_in_data  (in_req),
          .o_out_valid(q_valid[client]),
          .i_out_ready(pick[client]),
          .o_out_data (q_req[client])
      );
    end

    assign client_ok[client] = q_valid[client] && free_r != '0 &&
        client_count_r[client] != CAP_W'(CLIENT_CAP[client]);

    // MSI-X writes of a function in reset still go out, because its timers
    // may fire during the drain
    if (client == CL_MSIX) begin : g_keep
      assign head_in_rst[client] = 1'b0;
      assign cand[client] = msix_ready_r && q_valid[client];
    end else begin : g_drop
      assign head_in_rst[client] = i_func_rst[func_index(q_req[client].req.func)];
      assign cand[client] = client_ok[client] && (head_in_rst[client] == drop);
    end

    ocn_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(CLIENT_CAP[client])
    ) u_b_order (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (pick[client]),
        .o_in_ready (b_order_ready[client]),
        .i_in_data  (free_pick),
        .o_out_valid(b_order_valid[client]),
        .i_out_ready(b_load[client]),
        .o_out_data (b_order_slot[client]),
        .o_count    (order_count)
    );

    // b responses leave in issue order
    assign b_load[client] = b_order_valid[client] && resp_done_r[b_order_slot[client]] &&
        (!b_out_valid_r[client] || b_ready[client]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        client_count_r[client] <= '0;
        b_out_valid_r[client]  <= 1'b0;
      end else begin
        if (pick[client] && !b_load[client]) begin
          client_count_r[client] <= client_count_r[client] + 1'b1;
        end else if (b_load[client] && !pick[client]) begin
          client_count_r[client] <= client_count_r[client] - 1'b1;
        end
        if (b_load[client]) begin
          b_out_valid_r[client] <= 1'b1;
        end else if (b_ready[client]) begin
          b_out_valid_r[client] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (b_load[client]) begin
        b_out_err_r[client]  <= resp_err_r[b_order_slot[client]];
        b_out_func_r[client] <= slot_func_r[b_order_slot[client]];
      end
    end

    assign accept_valid[client] = aw_valid[client] && aw_in_ready[client];
    assign accept_func[client] = aw_req[client].func;
    assign release_valid[client] = b_out_valid_r[client] && b_ready[client];
    assign release_func[client] = b_out_func_r[client];

    assign w_ready[client] = w_head_client_r[client] && (w_in_ready || w_head_skip);
  end

  // Data and CQE writes of a function in reset are dropped at the queue head
  // rather than issued, so after the start only writes already in the AW
  // register go out. A drop takes a slot and its place in the B order as
  // usual, and needs no AW room, so a host holding AWREADY low cannot hold it.
  // It waits out a cycle reserved for MSI-X.
  assign drop = w_queue_ready && !pick[CL_MSIX] && (client_ok & head_in_rst) != '0;

  // aw arbitration: msi-x in its reserved cycle, then cqe, data after a run
  // of cqe and msi-x writes
  assign grant_ready = w_queue_ready && (aw_skid_ready || drop);
  assign data_first = cand[CL_DATA] && small_run_r == SMALL_RUN_W'(SMALL_RUN);
  assign pick[CL_MSIX] = cand[CL_MSIX];
  assign pick[CL_DATA] = grant_ready && !pick[CL_MSIX] && cand[CL_DATA] &&
      (!cand[CL_CQE] || data_first);
  assign pick[CL_CQE] = grant_ready && !pick[CL_MSIX] && cand[CL_CQE] && !pick[CL_DATA];
  assign pick_small = pick[CL_CQE] || pick[CL_MSIX];
  assign pick_any = pick[CL_DATA] || pick_small;

  always_comb begin
    small_run_nxt = small_run_r;
    if (pick[CL_DATA] || !client_ok[CL_DATA]) begin
      small_run_nxt = '0;
    end else if (pick_small && small_run_r != SMALL_RUN_W'(SMALL_RUN)) begin
      small_run_nxt = small_run_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      small_run_r <= '0;
    end else begin
      small_run_r <= small_run_nxt;
    end
  end

  // The MSI-X turn is reserved a cycle ahead on the room of the next state,
  // so o_msix_aw_ready is a flop. The room counts this cycle's pick and frees,
  // because data takes room as soon as it frees up. No turn follows a taken
  // request or goes over a data write whose turn has come.
  assign slot_room_nxt = free_nxt != '0;
  assign cap_room_nxt = client_count_r[CL_MSIX] != CAP_W'(CLIENT_CAP[CL_MSIX]) || b_load[CL_MSIX];
  assign w_queue_room_nxt = {1'b0, w_queue_count} + (W_QUEUE_W + 1)'(w_queue_push) <
      (W_QUEUE_W + 1)'(W_QUEUE_DEPTH) + (W_QUEUE_W + 1)'(w_queue_pop);
  assign aw_room_nxt = !aw_out_valid || i_host_awready || (aw_skid_ready && !aw_in_valid);
  assign data_turn_nxt = client_ok[CL_DATA] && !pick[CL_DATA] &&
      small_run_nxt == SMALL_RUN_W'(SMALL_RUN);
  assign msix_turn = q_valid[CL_MSIX] && !msix_ready_r && slot_room_nxt && cap_room_nxt &&
      w_queue_room_nxt && aw_room_nxt && !data_turn_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msix_ready_r <= 1'b0;
    end else begin
      msix_ready_r <= msix_turn;
    end
  end

  always_comb begin
    pick_req    = q_req[CL_DATA];
    pick_client = CLIENT_W'(CL_DATA);
    if (pick[CL_CQE]) begin
      pick_req    = q_req[CL_CQE];
      pick_client = CLIENT_W'(CL_CQE);
    end else if (pick[CL_MSIX]) begin
      pick_req    = q_req[CL_MSIX];
      pick_client = CLIENT_W'(CL_MSIX);
    end
  end

  // lowest free slot
  always_comb begin
    free_pick = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (free_r[slot]) begin
        free_pick = slot_t'(slot);
      end
    end
  end

  always_comb begin
    free_nxt = free_r;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (pick_any && free_pick == slot_t'(slot)) begin
        free_nxt[slot] = 1'b0;
      end
      for (int client = 0; client < CLIENTS; client++) begin
        if (b_load[client] && b_order_slot[client] == slot_t'(slot)) begin
          free_nxt[slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= free_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_any) begin
      slot_func_r[free_pick] <= pick_req.req.func;
    end
  end

  // aw channel
  assign aw_in_valid = pick_any && !drop;
  assign aw_in.slot  = free_pick;
  assign aw_in.addr  = pick_req.req.addr;
  assign aw_in.len   = pick_req.len;
  assign aw_in.user  = pick_req.req.func;
  assign aw_in.msix  = pick[CL_MSIX];

  ocn_skid #(
      .WIDTH($bits(aw_t))
  ) u_aw (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (aw_in_valid),
      .o_in_ready (aw_skid_ready),
      .i_in_data  (aw_in),
      .o_out_valid(aw_out_valid),
      .i_out_ready(i_host_awready),
      .o_out_data (aw_out)
  );

  assign o_host_awvalid = aw_out_valid;
  assign o_host_awid = HOST_ID_W'(aw_out.slot);
  assign o_host_awaddr = aw_out.addr;
  assign o_host_awlen = 8'(aw_out.len);
  assign o_host_awsize = AXI_SIZE_BEAT;
  assign o_host_awburst = AXI_INCR;
  assign o_host_awuser = aw_out.user;

  // w beats follow aw order
  assign w_order_in.client = pick_client;
  assign w_order_in.len = pick_req.len;
  assign w_order_in.drop = drop;
  assign w_order_in.slot = free_pick;

  // A pick goes straight to the head register when the queue is empty and
  // the head is free or leaving.
  assign w_head_load = !w_head_valid_r || w_order_pop;
  assign w_queue_pop = w_head_load && w_queue_valid;
  assign w_head_bypass = w_head_load && !w_queue_valid && pick_any;
  assign w_queue_push = pick_any && !w_head_bypass;

  ocn_fifo #(
      .WIDTH($bits(w_order_t)),
      .DEPTH(W_QUEUE_DEPTH)
  ) u_w_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (w_queue_push),
      .o_in_ready (w_queue_ready),
      .i_in_data  (w_order_in),
      .o_out_valid(w_queue_valid),
      .i_out_ready(w_queue_pop),
      .o_out_data (w_queue_head),
      .o_count    (w_queue_count)
  );

  // w order head, with a valid flag per client so that the client W readies
  // come from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_head_valid_r  <= 1'b0;
      w_head_client_r <= '0;
    end else if (w_head_load) begin
      w_head_valid_r <= w_queue_valid || pick_any;
      for (int client = 0; client < CLIENTS; client++) begin
        w_head_client_r[client] <= w_queue_valid ?
            w_queue_head.client == CLIENT_W'(client) : pick[client];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_head_load) begin
      w_head_r <= w_queue_valid ? w_queue_head : w_order_in;
    end
  end

  always_comb begin
    w_sel_valid = w_valid[CL_DATA];
    w_sel = w_beat[CL_DATA];
    if (w_head_r.client == CLIENT_W'(CL_CQE)) begin
      w_sel_valid = w_valid[CL_CQE];
      w_sel = w_beat[CL_CQE];
    end else if (w_head_r.client == CLIENT_W'(CL_MSIX)) begin
      w_sel_valid = w_valid[CL_MSIX];
      w_sel = w_beat[CL_MSIX];
    end
  end

  // Beats of a dropped data burst are taken and discarded here. A dropped
  // CQE beat goes on through the W register, so the completion engine learns
  // of it in order with the CQE beats ahead of it.
  assign w_head_skip = w_head_r.drop && w_head_client_r[CL_DATA];
  assign w_take = w_head_valid_r && w_sel_valid && (w_in_ready || w_head_skip);
  assign w_push = w_take && !w_head_skip;
  assign w_order_pop = w_take && w_beat_r == w_head_r.len;
  assign w_in.data = w_sel.data;
  assign w_in.strb = w_sel.strb;
  assign w_in.last = w_beat_r == w_head_r.len;
  assign w_in.cqe = w_head_r.client == CLIENT_W'(CL_CQE);
  assign w_in.drop = w_head_r.drop;
  assign w_in.slot = w_head_r.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (w_order_pop) begin
      w_beat_r <= '0;
    end else if (w_take) begin
      w_beat_r <= w_beat_r + 1'b1;
    end
  end

  ocn_skid #(
      .WIDTH($bits(w_t))
  ) u_w (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (w_push),
      .o_in_ready (w_in_ready),
      .i_in_data  (w_in),
      .o_out_valid(w_out_valid),
      .i_out_ready(i_host_wready || w_out.drop),
      .o_out_data (w_out)
  );

  assign w_out_take = w_out_valid && (i_host_wready || w_out.drop);
  assign o_host_wvalid = w_out_valid && !w_out.drop;
  assign o_host_wdata = w_out.data;
  assign o_host_wstrb = w_out.strb;
  assign o_host_wlast = w_out.last;

  // The completion engine counts a CQE as written a cycle after its beat is
  // taken here. The flop keeps the W ready off this port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cqe_w_sent_r <= 1'b0;
    end else begin
      cqe_w_sent_r <= w_out_take && w_out.cqe;
    end
  end

  assign o_cqe_w_sent = cqe_w_sent_r;

  // a dropped burst is answered OKAY once its beats are taken
  assign data_drop_done = w_order_pop && w_head_skip;
  assign cqe_drop_done  = w_out_take && w_out.drop && w_out.last;

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // write responses: B is always taken
  assign b_slot = slot_t'(b_id_r);
  assign o_host_bready = running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_host_bvalid && o_host_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    b_id_r  <= i_host_bid;
    b_err_r <= i_host_bresp != AXI_OKAY;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_done_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((b_valid_r && b_slot == slot_t'(slot)) ||
            (data_drop_done && w_head_r.slot == slot_t'(slot)) ||
            (cqe_drop_done && w_out.slot == slot_t'(slot))) begin
          resp_done_r[slot] <= 1'b1;
        end
        for (int client = 0; client < CLIENTS; client++) begin
          if (b_load[client] && b_order_slot[client] == slot_t'(slot)) begin
            resp_done_r[slot] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      resp_err_r[b_slot] <= b_err_r;
    end
    if (data_drop_done) begin
      resp_err_r[w_head_r.slot] <= 1'b0;
    end
    if (cqe_drop_done) begin
      resp_err_r[w_out.slot] <= 1'b0;
    end
  end

  // outstanding writes per function, from aw accepted to b taken
  ocn_host_outstanding #(
      .FUNCS  (FUNCS),
      .INCS   (CLIENTS),
      .DECS   (CLIENTS),
      .COUNT_W(OUTST_W)
  ) u_outstanding (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_inc_valid(accept_valid),
      .i_inc_func (accept_func),
      .i_dec_valid(release_valid),
      .i_dec_func (release_func),
      .o_idle     (o_wr_idle)
  );

  // below 8 slots data would leave no slot to the other two clients
  if (SLOTS < MIN_SLOTS) begin : g_slots_check
    $error("ocn_host_wr: HOST_WR_SLOTS below %0d", MIN_SLOTS);
  end

`ifndef SYNTHESIS
  function automatic logic req_legal(logic [OFFSET_W-1:0] offset, blen_t length);
    return length != '0 && length <= blen_t'(MAX_BURST_BYTES) &&
        {1'b0, offset} + (OFFSET_W + 1)'(length) <= (OFFSET_W + 1)'(MAX_BURST_BYTES);
  endfunction

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_valid[client] |-> req_legal(
        aw_req[client].addr[OFFSET_W-1:0], aw_req[client].length
    ))
    else $error("ocn_host_wr: illegal write request from client %0d", client);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(g_client[client].order_count) == 32'(client_count_r[client]))
    else $error("ocn_host_wr: b order of client %0d does not match its slot count", client);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pick[client] |-> b_order_ready[client])
    else $error("ocn_host_wr: b order overflow on client %0d", client);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        client_count_r[client] <= CAP_W'(CLIENT_CAP[client]))
    else $error("ocn_host_wr: client %0d over its slot cap", client);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        b_out_valid_r[client] && !b_ready[client] |=> b_out_valid_r[client] && $stable(
        b_out_err_r[client]
    ))
    else $error("ocn_host_wr: b response changed while stalled");
  end

  // aw and w channels
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_awvalid && !i_host_awready |=> o_host_awvalid && $stable(
      {o_host_awid, o_host_awaddr, o_host_awlen, o_host_awsize, o_host_awburst, o_host_awuser}
  ))
  else $error("ocn_host_wr: AW changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_awvalid |-> o_host_awburst == AXI_INCR && o_host_awsize == AXI_SIZE_BEAT &&
      o_host_awlen < 8'(BURST_BEATS) &&
      {1'b0, o_host_awaddr[OFFSET_W-1:BEAT_SHIFT]} + o_host_awlen[BEAT_W:0] < (BEAT_W + 1)'(BURST_BEATS))
  else $error("ocn_host_wr: AW burst crosses 512 bytes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_wvalid && !i_host_wready |=> o_host_wvalid && $stable(
      {o_host_wdata, o_host_wstrb, o_host_wlast}
  ))
  else $error("ocn_host_wr: W changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_take |-> w_sel.last == w_in.last)
  else $error("ocn_host_wr: client last beat does not match its burst");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(w_queue_count) <= W_QUEUE_DEPTH)
  else $error("ocn_host_wr: w order overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_any |-> w_queue_ready && (aw_skid_ready || drop))
  else $error("ocn_host_wr: grant without room");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_head_client_r == (w_head_valid_r ? CLIENTS'(1) << w_head_r.client : '0))
  else $error("ocn_host_wr: w head client flags do not match the head");

  // msi-x turn
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      msix_ready_r |-> free_r != '0 && w_queue_ready && aw_skid_ready &&
      client_count_r[CL_MSIX] != CAP_W'(CLIENT_CAP[CL_MSIX]))
  else $error("ocn_host_wr: MSI-X turn without room");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick[CL_MSIX] |-> !drop && !pick[CL_DATA]
      && !pick[CL_CQE])
  else $error("ocn_host_wr: MSI-X turn shared");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) msix_ready_r |=> !msix_ready_r)
  else $error("ocn_host_wr: MSI-X turn in two cycles running");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_first |-> !msix_ready_r)
  else $error("ocn_host_wr: MSI-X turn over a data write due first");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_any |-> free_r[free_pick])
  else $error("ocn_host_wr: slot taken twice");

  // b channel
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r |-> b_id_r[HOST_ID_W-1:SLOT_W] == '0 && !free_r[b_slot] && !resp_done_r[b_slot])
  else $error("ocn_host_wr: B for a slot not outstanding");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r && data_drop_done |-> b_slot != w_head_r.slot)
  else $error("ocn_host_wr: B for the slot of a dropped data write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r && cqe_drop_done |-> b_slot != w_out.slot)
  else $error("ocn_host_wr: B for the slot of a dropped CQE write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cqe_drop_done |-> w_out.cqe)
  else $error("ocn_host_wr: dropped beat of a data write reached the W register");

  // data and CQE writes of a function issued on AW while it is in reset,
  // which can only be writes already in the AW register at the start
  localparam int AW_DEPTH = 2;
  logic aw_late;
  logic pick_in_rst;
  logic [1:0] late_write_r[FUNCS];

  assign aw_late = o_host_awvalid && i_host_awready && !aw_out.msix && i_func_rst[func_index(
      o_host_awuser
  )];
  assign pick_in_rst = pick_any && !pick[CL_MSIX] && i_func_rst[func_index(pick_req.req.func)];

  always_ff @(posedge i_clk) begin
    for (int func = 0; func < FUNCS; func++) begin
      if (!i_rst_n || !i_func_rst[func]) begin
        late_write_r[func] <= '0;
      end else if (aw_late && func_index(o_host_awuser) == FUNC_IDX_W'(func)) begin
        late_write_r[func] <= late_write_r[func] + 1'b1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_late |-> late_write_r[func_index(
      o_host_awuser
  )] < 2'(AW_DEPTH))
  else $error("ocn_host_wr: write issued after its function's reset started");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_in_rst == drop)
  else $error("ocn_host_wr: write of a function in reset picked for AW, or a drop outside a reset");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      free_r
  ) + 32'(client_count_r[CL_DATA]) + 32'(client_count_r[CL_CQE]) + 32'(client_count_r[CL_MSIX]) ==
      SLOTS)
  else $error("ocn_host_wr: write slot lost");
`endif

endmodule
