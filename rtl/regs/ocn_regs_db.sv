module ocn_regs_db
  import ocn_pkg::*;
  import ocn_regs_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // doorbell beat of a ready function
    input logic         i_valid,
    input func_t        i_func,
    input logic  [11:0] i_word,
    input logic         i_sq_wr,
    input logic         i_cq_wr,
    input logic  [15:0] i_sq_value,
    input logic  [15:0] i_cq_value,
    input logic         i_in_range,
    input qidx_t        i_qidx,

    // room in the doorbell queues for the beats in flight ahead of this unit and one more
    input  logic [1:0] i_inflight,
    output logic       o_room,

    // queue context lookup
    output logic    o_db_ctx_rd_valid,
    output qidx_t   o_db_ctx_rd_qidx,
    input  db_ctx_t i_db_ctx_rd_data,
    input  logic [NUM_QSLOT-1:0] i_sq_deleting,

    // checked doorbells and refused ones
    output logic   o_sq_db_valid,
    input  logic   i_sq_db_ready,
    output sq_db_t o_sq_db,
    output logic   o_cq_db_valid,
    input  logic   i_cq_db_ready,
    output cq_db_t o_cq_db,
    output logic   o_sq_evt_valid,
    input  logic   i_sq_evt_ready,
    output evt_t   o_sq_evt,
    output logic   o_cq_evt_valid,
    input  logic   i_cq_evt_ready,
    output evt_t   o_cq_evt,

    // doorbells forwarded, for the reset drain
    input  logic  [FUNCS-1:0] i_func_rst,
    output logic  [      1:0] o_pass_valid,
    output func_t             o_pass_func
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;

  localparam int DEPTH = 8;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int INFO_W = 30;

  typedef struct packed {
    func_t       func;
    logic        sq_wr;
    logic        cq_wr;
    logic        in_range;
    logic [11:0] qid;
    qidx_t       qidx;
    logic [15:0] sq_value;
    logic [15:0] cq_value;
  } db_stage_t;

  logic      [          11:0] qid;
  db_stage_t                  entry;
  logic      [LOOKUP_LAT-1:0] pipe_valid_r;
  db_stage_t                  pipe_r         [LOOKUP_LAT];
  logic                       last_valid;
  db_stage_t                  last;
  logic      [           3:0] inflight;

  logic                       sq_ok;
  logic                       sq_bad;
  logic      [           1:0] sq_reason;
  logic                       cq_ok;
  logic                       cq_bad;
  logic      [           1:0] cq_reason;
  logic                       last_rst;
  logic                       last_deleting;
  logic      [           1:0] pass_valid_r;
  func_t                      pass_func_r;

  logic                       sq_db_in_ready;
  logic      [   COUNT_W-1:0] sq_db_count;
  logic                       cq_db_in_ready;
  logic      [   COUNT_W-1:0] cq_db_count;
  logic      [    FIDX_W-1:0] last_fidx;
  logic      [           1:0] evt_raise;
  logic      [    INFO_W-1:0] evt_info       [         2];
  logic      [           1:0] evt_ready;
  logic      [           1:0] out_valid;
  func_t                      out_func       [         2];
  logic      [    INFO_W-1:0] out_info       [         2];

  assign qid = i_word - 12'h200;

  always_comb begin
    entry.func = i_func;
    entry.sq_wr = i_sq_wr;
    entry.cq_wr = i_cq_wr;
    entry.qid = qid;
    entry.sq_value = i_sq_value;
    entry.cq_value = i_cq_value;
    entry.in_range = i_in_range;
    entry.qidx = i_qidx;
  end

  assign o_db_ctx_rd_valid = i_valid && entry.in_range;
  assign o_db_ctx_rd_qidx  = entry.qidx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[LOOKUP_LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_r[0] <= entry;
    for (int stage = 1; stage < LOOKUP_LAT; stage++) begin
      pipe_r[stage] <= pipe_r[stage-1];
    end
  end

  // static checks with the looked-up context
  assign last_valid = pipe_valid_r[LOOKUP_LAT-1];
  assign last = pipe_r[LOOKUP_LAT-1];

  // A reset may have started after the register stage checked the function.
  // Such a doorbell is dropped here, so none is forwarded once func_rst is high.
  assign last_fidx = FIDX_W'(last.func);
  assign last_rst = i_func_rst[last_fidx];

  // The looked-up deleting flag is a cycle old. The current one is checked as
  // well, so no tail doorbell of an SQ is forwarded once its delete has begun,
  // which the delete marker relies on.
  assign last_deleting = last.in_range && i_sq_deleting[last.qidx];

  always_comb begin
    sq_ok = 1'b0;
    sq_bad = 1'b0;
    sq_reason = DB_NO_QUEUE;
    if (last_valid && last.sq_wr) begin
      if (!last.in_range || !i_db_ctx_rd_data.sq_valid) begin
        sq_bad = 1'b1;
      end else if (i_db_ctx_rd_data.sq_deleting || last_deleting) begin
        sq_bad = 1'b0;
      end else if (last.sq_value[15:12] != '0
          || last.sq_value[11:0] > i_db_ctx_rd_data.sq_size_m1) begin
        sq_bad = 1'b1;
        sq_reason = DB_TOO_LARGE;
      end else begin
        sq_ok = !last_rst;
      end
    end
    cq_ok = 1'b0;
    cq_bad = 1'b0;
    cq_reason = DB_NO_QUEUE;
    if (last_valid && last.cq_wr) begin
      if (!last.in_range || !i_db_ctx_rd_data.cq_valid) begin
        cq_bad = 1'b1;
      end else if (last.cq_value[15:12] != '0
          || last.cq_value[11:0] > i_db_ctx_rd_data.cq_size_m1) begin
        cq_bad = 1'b1;
        cq_reason = DB_TOO_LARGE;
      end else begin
        cq_ok = !last_rst;
      end
    end
  end

  // The pass notice leaves through a flop, a cycle after the doorbell enters
  // its queue. The reset drain and the delete marker wait many cycles longer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= '0;
    end else begin
      pass_valid_r <= {cq_ok, sq_ok};
    end
  end

  always_ff @(posedge i_clk) begin
    pass_func_r <= last.func;
  end

  assign o_pass_valid = pass_valid_r;
  assign o_pass_func = pass_func_r;

  // doorbell queues, each beat may leave one entry in both
  assign inflight = 4'(i_inflight) + 4'($countones(pipe_valid_r));
  assign o_room = 32'(sq_db_count) + 32'(inflight) < DEPTH
      && 32'(cq_db_count) + 32'(inflight) < DEPTH;

  ocn_fifo #(
      .WIDTH($bits(sq_db_t)),
      .DEPTH(DEPTH)
  ) u_sq_db_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (sq_ok),
      .o_in_ready (sq_db_in_ready),
      .i_in_data  ({last.qidx, last.sq_value[QPTR_W-1:0]}),
      .o_out_valid(o_sq_db_valid),
      .i_out_ready(i_sq_db_ready),
      .o_out_data (o_sq_db),
      .o_count    (sq_db_count)
  );

  ocn_fifo #(
      .WIDTH($bits(cq_db_t)),
      .DEPTH(DEPTH)
  ) u_cq_db_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (cq_ok),
      .o_in_ready (cq_db_in_ready),
      .i_in_data  ({last.qidx, last.cq_value[QPTR_W-1:0]}),
      .o_out_valid(o_cq_db_valid),
      .i_out_ready(i_cq_db_ready),
      .o_out_data (o_cq_db),
      .o_count    (cq_db_count)
  );

  // Refused doorbells are held as one pending event per function and queue
  // type, so the BAR never waits on the event path. A refusal meeting a pending
  // one of its function and type is dropped, as the disarmed type would drop it.
  assign evt_raise   = {cq_bad, sq_bad};
  assign evt_info[0] = {last.sq_value, sq_reason, last.qid};
  assign evt_info[1] = {last.cq_value, cq_reason, last.qid};
  assign evt_ready   = {i_cq_evt_ready, i_sq_evt_ready};

  for (genvar kind = 0; kind < 2; kind++) begin : g_evt
    logic [ FUNCS-1:0] pend_r;
    logic              pick_valid;
    logic [ FUNCS-1:0] pick_grant;
    logic [FIDX_W-1:0] pick_index;
    logic              load;
    logic              store;
    logic              out_valid_r;
    logic [FIDX_W-1:0] out_fidx_r;

    assign store = evt_raise[kind] && !pend_r[last_fidx];
    assign load  = pick_valid && (!out_valid_r || evt_ready[kind]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_r <= '0;
      end else begin
        pend_r <= (pend_r & ~(pick_grant &{FUNCS{load}})) | (FUNCS'(store) << last_fidx);
      end
    end

    ocn_rr_pick #(
        .N(FUNCS)
    ) u_pick (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (pend_r),
        .i_advance(load),
        .o_valid  (pick_valid),
        .o_grant  (pick_grant),
        .o_index  (pick_index)
    );

    ocn_ram_1r1w #(
        .WIDTH(INFO_W),
        .DEPTH(FUNCS)
    ) u_info (
        .i_clk    (i_clk),
        .i_wr_en  (store),
        .i_wr_addr(last_fidx),
        .i_wr_data(evt_info[kind]),
        .i_rd_en  (load),
        .i_rd_addr(pick_index),
        .o_rd_data(out_info[kind])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r <= 1'b0;
      end else if (load) begin
        out_valid_r <= 1'b1;
      end else if (evt_ready[kind]) begin
        out_valid_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (load) begin
        out_fidx_r <= pick_index;
      end
    end

    assign out_valid[kind] = out_valid_r;
    assign out_func[kind]  = func_t'(out_fidx_r);
  end

  assign o_sq_evt_valid = out_valid[0];
  assign o_sq_evt = '{
          etype: EVT_SQ_DB_INVALID,
          func: out_func[0],
          info: {out_info[0][INFO_W-1:14], 2'b00, out_info[0][13:0]}
      };
  assign o_cq_evt_valid = out_valid[1];
  assign o_cq_evt = '{
          etype: EVT_CQ_DB_INVALID,
          func: out_func[1],
          info: {out_info[1][INFO_W-1:14], 2'b00, out_info[1][13:0]}
      };

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_ok |-> sq_db_in_ready)
  else $error("ocn_regs_db: sq_db queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cq_ok |-> cq_db_in_ready)
  else $error("ocn_regs_db: cq_db queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sq_db_valid && !i_sq_db_ready |=> o_sq_db_valid && $stable(
      o_sq_db
  ))
  else $error("ocn_regs_db: sq_db changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cq_db_valid && !i_cq_db_ready |=> o_cq_db_valid && $stable(
      o_cq_db
  ))
  else $error("ocn_regs_db: cq_db changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sq_evt_valid && !i_sq_evt_ready |=> o_sq_evt_valid && $stable(
      o_sq_evt
  ))
  else $error("ocn_regs_db: SQ event changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cq_evt_valid && !i_cq_evt_ready |=> o_cq_evt_valid && $stable(
      o_cq_evt
  ))
  else $error("ocn_regs_db: CQ event changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_db_ctx_rd_valid |-> o_db_ctx_rd_qidx < qidx_t'(NUM_QSLOT))
  else $error("ocn_regs_db: doorbell lookup out of range");
`endif

endmodule
