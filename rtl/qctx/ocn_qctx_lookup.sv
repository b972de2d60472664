module ocn_qctx_lookup
  import ocn_pkg::*;
#(
    parameter int QSLOTS = NUM_QSLOT
) (
    input logic i_clk,
    input logic i_rst_n,

    // context writes from the control engine
    input logic    i_sq_wr,
    input qidx_t   i_sq_wr_qidx,
    input sq_ctx_t i_sq_wr_data,
    input logic    i_cq_wr,
    input qidx_t   i_cq_wr_qidx,
    input cq_ctx_t i_cq_wr_data,

    input logic [QSLOTS-1:0] i_sq_valid,
    input logic [QSLOTS-1:0] i_sq_deleting,
    input logic [QSLOTS-1:0] i_cq_valid,

    // lookup ports
    input  logic    i_db_ctx_rd_valid,
    input  qidx_t   i_db_ctx_rd_qidx,
    output db_ctx_t o_db_ctx_rd_data,
    input  logic    i_sq_ctx_rd_valid,
    input  qidx_t   i_sq_ctx_rd_qidx,
    output sq_ctx_t o_sq_ctx_rd_data,
    input  logic    i_cq_ctx_rd_valid,
    input  qidx_t   i_cq_ctx_rd_qidx,
    output cq_ctx_t o_cq_ctx_rd_data
);

  // The key is registered and the RAM read a cycle later, two cycles in all.
  // Valid bits are sampled with the RAM read, and the engine sets them only
  // after the context write, so a lookup never pairs a new valid bit with an
  // old context.
  logic  db_rd_r;
  qidx_t db_qidx_r;
  logic  db_sq_valid_r;
  logic  db_sq_deleting_r;
  logic  db_cq_valid_r;
  qptr_t db_sq_size;
  qptr_t db_cq_size;
  logic  sq_rd_r;
  qidx_t sq_qidx_r;
  logic  cq_rd_r;
  qidx_t cq_qidx_r;

  // db_ctx for the register unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      db_rd_r <= 1'b0;
      sq_rd_r <= 1'b0;
      cq_rd_r <= 1'b0;
    end else begin
      db_rd_r <= i_db_ctx_rd_valid;
      sq_rd_r <= i_sq_ctx_rd_valid;
      cq_rd_r <= i_cq_ctx_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_db_ctx_rd_valid) begin
      db_qidx_r <= i_db_ctx_rd_qidx;
    end
    if (i_sq_ctx_rd_valid) begin
      sq_qidx_r <= i_sq_ctx_rd_qidx;
    end
    if (i_cq_ctx_rd_valid) begin
      cq_qidx_r <= i_cq_ctx_rd_qidx;
    end
    if (db_rd_r) begin
      db_sq_valid_r <= i_sq_valid[db_qidx_r];
      db_sq_deleting_r <= i_sq_deleting[db_qidx_r];
      db_cq_valid_r <= i_cq_valid[db_qidx_r];
    end
  end

  ocn_ram_1r1w #(
      .WIDTH(QPTR_W),
      .DEPTH(QSLOTS)
  ) u_db_sq_size (
      .i_clk    (i_clk),
      .i_wr_en  (i_sq_wr),
      .i_wr_addr(i_sq_wr_qidx),
      .i_wr_data(i_sq_wr_data.size_m1),
      .i_rd_en  (db_rd_r),
      .i_rd_addr(db_qidx_r),
      .o_rd_data(db_sq_size)
  );

  ocn_ram_1r1w #(
      .WIDTH(QPTR_W),
      .DEPTH(QSLOTS)
  ) u_db_cq_size (
      .i_clk    (i_clk),
      .i_wr_en  (i_cq_wr),
      .i_wr_addr(i_cq_wr_qidx),
      .i_wr_data(i_cq_wr_data.size_m1),
      .i_rd_en  (db_rd_r),
      .i_rd_addr(db_qidx_r),
      .o_rd_data(db_cq_size)
  );

  assign o_db_ctx_rd_data.sq_valid = db_sq_valid_r;
  assign o_db_ctx_rd_data.sq_deleting = db_sq_deleting_r;
  assign o_db_ctx_rd_data.sq_size_m1 = db_sq_size;
  assign o_db_ctx_rd_data.cq_valid = db_cq_valid_r;
  assign o_db_ctx_rd_data.cq_size_m1 = db_cq_size;

  // sq_ctx and cq_ctx replicas
  ocn_ram_1r1w #(
      .WIDTH($bits(sq_ctx_t)),
      .DEPTH(QSLOTS)
  ) u_sq_ctx (
      .i_clk    (i_clk),
      .i_wr_en  (i_sq_wr),
      .i_wr_addr(i_sq_wr_qidx),
      .i_wr_data(i_sq_wr_data),
      .i_rd_en  (sq_rd_r),
      .i_rd_addr(sq_qidx_r),
      .o_rd_data(o_sq_ctx_rd_data)
  );

  ocn_ram_1r1w #(
      .WIDTH($bits(cq_ctx_t)),
      .DEPTH(QSLOTS)
  ) u_cq_ctx (
      .i_clk    (i_clk),
      .i_wr_en  (i_cq_wr),
      .i_wr_addr(i_cq_wr_qidx),
      .i_wr_data(i_cq_wr_data),
      .i_rd_en  (cq_rd_r),
      .i_rd_addr(cq_qidx_r),
      .o_rd_data(o_cq_ctx_rd_data)
  );

`ifndef SYNTHESIS
  initial
    assert (LOOKUP_LAT == 2)
    else $fatal(1, "ocn_qctx_lookup: built for a lookup latency of two");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sq_ctx_rd_valid |-> i_sq_ctx_rd_qidx < QIDX_W'(QSLOTS))
  else $error("ocn_qctx_lookup: sq_ctx lookup out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cq_ctx_rd_valid |-> i_cq_ctx_rd_qidx < QIDX_W'(QSLOTS))
  else $error("ocn_qctx_lookup: cq_ctx lookup out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_db_ctx_rd_valid |-> i_db_ctx_rd_qidx < QIDX_W'(QSLOTS))
  else $error("ocn_qctx_lookup: db_ctx lookup out of range");
`endif

endmodule
