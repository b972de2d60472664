module ocn_tag_count
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC,
    parameter int PEND  = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation accepted
    input logic  i_inc_valid,
    input func_t i_inc_func,
    input qidx_t i_inc_qidx,

    // accepted allocations whose count update is still in the pipeline
    input logic  [PEND-1:0] i_pend_valid,
    input qidx_t [PEND-1:0] i_pend_qidx,

    // count read, one cycle ahead of the update
    input logic  i_rd_valid,
    input qidx_t i_rd_qidx,

    // count update
    input logic  i_upd_inc,
    input logic  i_upd_dec,
    input logic  i_upd_clear,
    input qidx_t i_upd_qidx,

    // tag released
    input logic  i_dec_valid,
    input func_t i_dec_func,

    output logic [FUNCS-1:0] o_tags_zero,

    input  logic  i_sq_outst_rd_valid,
    input  qidx_t i_sq_outst_rd_qidx,
    output logic  o_sq_outst_rd_data
);

  localparam int COUNT_W = TAG_W + 1;
  localparam int QSLOT_W = $clog2(NUM_QSLOT);

  typedef logic [COUNT_W-1:0] count_t;

  count_t [    FUNCS-1:0] func_count_r;
  logic   [    FUNCS-1:0] tags_zero_r;

  logic   [NUM_QSLOT-1:0] busy_r;
  logic                   upd;
  count_t                 ram_count;
  count_t                 last_count_r;
  qidx_t                  last_qidx_r;
  logic                   last_valid_r;
  logic                   last_zero_r;
  logic                   last_one_r;
  logic                   last_hit;
  count_t                 cur_count;
  logic                   cur_zero;
  logic                   cur_one;
  count_t                 new_count;
  logic                   busy_next;
  logic                   pend_hit;
  logic                   lookup_valid_r;
  qidx_t                  lookup_qidx_r;
  logic                   lookup_data_r;

  // per-function counts
  for (genvar f = 0; f < FUNCS; f++) begin : g_func
    logic   inc;
    logic   dec;
    count_t next;

    assign inc  = i_inc_valid && i_inc_func == func_t'(f);
    assign dec  = i_dec_valid && i_dec_func == func_t'(f);
    assign next = func_count_r[f] + count_t'(inc) - count_t'(dec);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        func_count_r[f] <= '0;
        tags_zero_r[f]  <= 1'b1;
      end else begin
        func_count_r[f] <= next;
        tags_zero_r[f]  <= next == '0;
      end
    end
  end

  assign o_tags_zero = tags_zero_r;

  // per-SQ counts
  assign upd = (i_upd_inc || i_upd_dec || i_upd_clear) && 32'(i_upd_qidx) < NUM_QSLOT;

  ocn_ram_1r1w #(
      .WIDTH(COUNT_W),
      .DEPTH(NUM_QSLOT)
  ) u_count_ram (
      .i_clk    (i_clk),
      .i_wr_en  (upd),
      .i_wr_addr(i_upd_qidx[QSLOT_W-1:0]),
      .i_wr_data(new_count),
      .i_rd_en  (i_rd_valid && 32'(i_rd_qidx) < NUM_QSLOT),
      .i_rd_addr(i_rd_qidx[QSLOT_W-1:0]),
      .o_rd_data(ram_count)
  );

  // the update of the previous cycle is not in the RAM word read for this one
  assign last_hit  = last_valid_r && last_qidx_r == i_upd_qidx;
  assign cur_count = last_hit ? last_count_r : ram_count;

  // zero and one are compared ahead of the mux, so the busy flag does not wait
  // for the new count
  assign cur_zero  = last_hit ? last_zero_r : ram_count == '0;
  assign cur_one   = last_hit ? last_one_r : ram_count == count_t'(1);

  always_comb begin
    new_count = cur_count;
    if (i_upd_clear) begin
      new_count = '0;
    end else if (i_upd_inc) begin
      new_count = cur_count + 1'b1;
    end else if (i_upd_dec) begin
      new_count = cur_count - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else begin
      last_valid_r <= upd;
    end
  end

  always_ff @(posedge i_clk) begin
    last_qidx_r  <= i_upd_qidx;
    last_count_r <= new_count;
    last_zero_r  <= new_count == '0;
    last_one_r   <= new_count == count_t'(1);
  end

  // an allocation marks its SQ busy when accepted, ahead of its count update, so
  // a release that brings the RAM count to zero, or an SQ create that clears
  // it, keeps the flag while one is pending
  always_comb begin
    pend_hit = 1'b0;
    for (int p = 0; p < PEND; p++) begin
      pend_hit = pend_hit || (i_pend_valid[p] && i_pend_qidx[p] == i_upd_qidx);
    end
  end

  assign busy_next = pend_hit || (!i_upd_clear && (i_upd_inc || (i_upd_dec ? !cur_one : !cur_zero)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (upd && 32'(i_upd_qidx) < NUM_QSLOT) begin
        busy_r[i_upd_qidx[QSLOT_W-1:0]] <= busy_next;
      end
      if (i_inc_valid && 32'(i_inc_qidx) < NUM_QSLOT) begin
        busy_r[i_inc_qidx[QSLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  // sq_outst lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
    end else begin
      lookup_valid_r <= i_sq_outst_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sq_outst_rd_valid) begin
      lookup_qidx_r <= i_sq_outst_rd_qidx;
    end
    if (lookup_valid_r) begin
      lookup_data_r <= 32'(lookup_qidx_r) >= NUM_QSLOT || !busy_r[lookup_qidx_r[QSLOT_W-1:0]];
    end
  end

  assign o_sq_outst_rd_data = lookup_data_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_upd_inc, i_upd_dec, i_upd_clear}
  ))
  else $error("ocn_tag_count: two count updates at once");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_dec |-> cur_count != '0)
  else $error("ocn_tag_count: SQ count underflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd |-> $past(
      i_rd_valid
  ) && $past(
      i_rd_qidx
  ) == i_upd_qidx)
  else $error("ocn_tag_count: update without its read");
  for (genvar f = 0; f < FUNCS; f++) begin : g_func_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dec_valid && i_dec_func == func_t'(f) && !(i_inc_valid && i_inc_func == func_t'(f))
        |-> func_count_r[f] != '0)
    else $error("ocn_tag_count: function count underflow");
  end
`endif

endmodule
