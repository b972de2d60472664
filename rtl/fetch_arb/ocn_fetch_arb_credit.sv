module ocn_fetch_arb_credit
  import ocn_pkg::*;
  import ocn_fetch_arb_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    input arb_cfg_t [FUNCS-1:0] i_cfg,
    input tag_cnt_t             i_ovf_pool,

    // credits taken by the pick stage
    input logic  i_take_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the list of a pick does not matter for credits
    input pick_t i_take,
    /* verilator lint_on UNUSEDSIGNAL */

    // credits handed back
    input logic        i_tag_free_valid,
    input tag_free_t   i_tag_free,
    input logic        i_fetch_slot_free_valid,
    input func_t       i_fetch_slot_free,
    input logic        i_adm_pop_valid,
    input logic        i_io_pop_valid,
    input logic        i_oq_ret_valid,
    input logic        i_oq_ret,
    input logic        i_ret_valid,
    input credit_ret_t i_ret,

    // credit state for the pick stage
    output logic      [FUNCS-1:0][3:0] o_tag_cap,
    output logic      [FUNCS-1:0][3:0] o_tag_res,
    output logic      [FUNCS-1:0]      o_adm_room,
    output logic      [FUNCS-1:0]      o_slot_room,
    output logic      [FUNCS-1:0]      o_reading,
    output logic      [FUNCS-1:0]      o_credit_idle,
    output tag_cnt_t                   o_ovf_free,
    output slot_cnt_t                  o_slots_used,
    output logic      [      4:0]      o_adm_oq_used,
    output logic      [      6:0]      o_be_oq_used
);

  localparam int ADM_W = 3;
  localparam int WINDOW = 5;
  localparam int TREE_N = 64;

  // per-function counters
  tag_cnt_t                         io_used_r     [    FUNCS];
  logic        [    ADM_W-1:0]      adm_used_r    [    FUNCS];
  slot_cnt_t                        slots_r       [    FUNCS];

  // global counters
  slot_cnt_t                        slots_used_r;
  logic        [          4:0]      adm_oq_r;
  logic        [          6:0]      be_oq_r;

  // registered views
  logic        [    FUNCS-1:0][3:0] tag_cap_r;
  logic        [    FUNCS-1:0][3:0] tag_res_r;
  logic        [    FUNCS-1:0]      adm_room_r;
  logic        [    FUNCS-1:0]      slot_room_r;
  logic        [    FUNCS-1:0]      reading_r;
  logic        [    FUNCS-1:0]      credit_idle_r;
  logic signed [TAG_LIM_W-1:0]      res_margin_r  [    FUNCS];

  // overflow use summed over functions
  tag_cnt_t                         ovf_use       [   TREE_N];
  logic        [TAG_LIM_W-1:0]      sum4_r        [ TREE_N/4];
  logic        [TAG_LIM_W-1:0]      sum16_r       [TREE_N/16];
  logic        [TAG_LIM_W-1:0]      ovf_used_r;
  logic signed [  TAG_LIM_W:0]      ovf_room_r;
  logic        [          3:0]      take_io;
  logic        [          3:0]      window_r      [   WINDOW];
  logic        [          6:0]      window_sum;
  logic signed [  TAG_LIM_W:0]      ovf_free_nxt;
  tag_cnt_t                         ovf_free_r;

  // credit return, registered
  logic                             ret_valid_r;
  credit_ret_t                      ret_r;

  // global deltas
  logic        [          1:0]      slot_ret_g;
  logic        [          4:0]      adm_oq_ret;
  logic        [          6:0]      be_oq_ret;

  assign take_io = (i_take_valid && !i_take.admin) ? 4'(i_take.count) : 4'd0;

  // The list unit decides a return late in its write stage, so it is
  // registered here and counted a cycle later. Credits held a cycle longer
  // can only delay a grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= i_ret_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ret_valid) begin
      ret_r <= i_ret;
    end
  end

  // per-function counters and their registered views
  for (genvar f = 0; f < FUNCS; f++) begin : g_func
    logic                        take_hit;
    logic                        free_hit;
    logic                        ret_hit;
    logic                        slot_free_hit;
    tag_cnt_t                    io_add;
    tag_cnt_t                    io_sub;
    logic        [    ADM_W-1:0] adm_add;
    logic        [    ADM_W-1:0] adm_sub;
    slot_cnt_t                   slot_add;
    slot_cnt_t                   slot_sub;
    logic signed [  TAG_LIM_W:0] cap_left;
    logic signed [TAG_LIM_W-1:0] res_left;

    assign take_hit = i_take_valid && i_take.func == func_t'(f);
    assign free_hit = i_tag_free_valid && i_tag_free.func == func_t'(f);
    assign ret_hit = ret_valid_r && ret_r.func == func_t'(f);
    assign slot_free_hit = i_fetch_slot_free_valid && i_fetch_slot_free == func_t'(f);

    assign io_add = (take_hit && !i_take.admin) ? tag_cnt_t'(i_take.count) : '0;
    assign io_sub = tag_cnt_t'(free_hit && !i_tag_free.admin_pool) +
        ((ret_hit && !ret_r.pool) ? tag_cnt_t'(ret_r.count) : '0);
    assign adm_add = ADM_W'(take_hit && i_take.admin);
    assign adm_sub = ADM_W'(free_hit && i_tag_free.admin_pool) +
        ((ret_hit && ret_r.pool) ? ADM_W'(ret_r.count) : '0);
    assign slot_add = slot_cnt_t'(take_hit);
    assign slot_sub = slot_cnt_t'(slot_free_hit) + slot_cnt_t'(ret_hit && ret_r.slot);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        io_used_r[f] <= '0;
        adm_used_r[f] <= '0;
        slots_r[f] <= '0;
      end else begin
        io_used_r[f] <= io_used_r[f] + io_add - io_sub;
        adm_used_r[f] <= adm_used_r[f] + adm_add - adm_sub;
        slots_r[f] <= slots_r[f] + slot_add - slot_sub;
      end
    end

    // free tags under the function's limit and under its reservation
    assign cap_left = $signed({1'b0, i_cfg[f].tag_limit}) - $signed({2'b00, io_used_r[f]});
    assign res_left = $signed({1'b0, i_cfg[f].tag_res}) - $signed({1'b0, io_used_r[f]});

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tag_cap_r[f] <= '0;
        tag_res_r[f] <= '0;
        adm_room_r[f] <= 1'b0;
        slot_room_r[f] <= 1'b0;
        reading_r[f] <= 1'b0;
        credit_idle_r[f] <= 1'b1;
        res_margin_r[f] <= '0;
      end else begin
        tag_cap_r[f] <= (cap_left <= 0) ? 4'd0 : ((cap_left >= 8) ? 4'd8 : 4'(cap_left));
        tag_res_r[f] <= (res_left <= 0) ? 4'd0 : ((res_left >= 8) ? 4'd8 : 4'(res_left));
        adm_room_r[f] <= adm_used_r[f] < ADM_W'(ADMIN_TAGS);
        slot_room_r[f] <= slots_r[f] < i_cfg[f].fetch_limit;
        reading_r[f] <= slots_r[f] != '0;
        credit_idle_r[f] <= io_used_r[f] == '0 && adm_used_r[f] == '0;
        res_margin_r[f] <= res_left;
      end
    end

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n) io_used_r[f] + io_add >= io_sub)
    else $error("ocn_fetch_arb_credit: I/O tags returned that were never taken");
    assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_used_r[f] + adm_add >= adm_sub)
    else $error("ocn_fetch_arb_credit: admin tags returned that were never taken");
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_r[f] + slot_add >= slot_sub)
    else $error("ocn_fetch_arb_credit: fetch slot returned that was never taken");
    assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_used_r[f] <= ADM_W'(ADMIN_TAGS))
    else $error("ocn_fetch_arb_credit: admin tags over the limit");
`endif
  end

  // overflow tags in use, one adder tree over every function
  for (genvar f = 0; f < TREE_N; f++) begin : g_ovf
    if (f < FUNCS) begin : g_used
      assign ovf_use[f] = (res_margin_r[f] < 0) ? tag_cnt_t'(-res_margin_r[f]) : '0;
    end else begin : g_pad
      assign ovf_use[f] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < TREE_N / 4; i++) begin
        sum4_r[i] <= '0;
      end
      for (int i = 0; i < TREE_N / 16; i++) begin
        sum16_r[i] <= '0;
      end
      ovf_used_r <= '0;
    end else begin
      for (int i = 0; i < TREE_N / 4; i++) begin
        sum4_r[i] <= TAG_LIM_W'(ovf_use[4*i]) + TAG_LIM_W'(ovf_use[4*i+1]) +
            TAG_LIM_W'(ovf_use[4*i+2]) + TAG_LIM_W'(ovf_use[4*i+3]);
      end
      for (int i = 0; i < TREE_N / 16; i++) begin
        sum16_r[i] <= sum4_r[4*i] + sum4_r[4*i+1] + sum4_r[4*i+2] + sum4_r[4*i+3];
      end
      ovf_used_r <= sum16_r[0] + sum16_r[1] + sum16_r[2] + sum16_r[3];
    end
  end

  // A take reaches ovf_room_r six cycles after it is made. Until then it is
  // counted from this window, so the free count can only run low, never high.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < WINDOW; i++) begin
        window_r[i] <= '0;
      end
    end else begin
      window_r[0] <= take_io;
      for (int i = 1; i < WINDOW; i++) begin
        window_r[i] <= window_r[i-1];
      end
    end
  end

  always_comb begin
    window_sum = 7'(take_io);
    for (int i = 0; i < WINDOW; i++) begin
      window_sum = window_sum + 7'(window_r[i]);
    end
  end

  assign ovf_free_nxt = ovf_room_r - $signed({8'b0, window_sum});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovf_room_r <= '0;
      ovf_free_r <= '0;
    end else begin
      ovf_room_r <= $signed({2'b00, i_ovf_pool}) - $signed({1'b0, ovf_used_r});
      ovf_free_r <= (ovf_free_nxt <= 0) ? '0 : tag_cnt_t'(ovf_free_nxt);
    end
  end

  // global fetch slots and command queue space
  assign slot_ret_g = 2'(i_fetch_slot_free_valid) + 2'(ret_valid_r && ret_r.slot);
  assign adm_oq_ret = 5'(i_adm_pop_valid) + 5'(i_oq_ret_valid && i_oq_ret) +
      ((ret_valid_r && ret_r.admin) ? 5'(ret_r.count) : 5'd0);
  assign be_oq_ret = 7'(i_io_pop_valid) + 7'(i_oq_ret_valid && !i_oq_ret) +
      ((ret_valid_r && !ret_r.admin) ? 7'(ret_r.count) : 7'd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_used_r <= '0;
      adm_oq_r <= '0;
      be_oq_r <= '0;
    end else begin
      slots_used_r <= slots_used_r + slot_cnt_t'(i_take_valid) - slot_cnt_t'(slot_ret_g);
      adm_oq_r <= adm_oq_r + 5'(i_take_valid && i_take.admin) - adm_oq_ret;
      be_oq_r <= be_oq_r + 7'(take_io) - be_oq_ret;
    end
  end

  assign o_tag_cap = tag_cap_r;
  assign o_tag_res = tag_res_r;
  assign o_adm_room = adm_room_r;
  assign o_slot_room = slot_room_r;
  assign o_credit_idle = credit_idle_r;
  assign o_reading = reading_r;
  assign o_ovf_free = ovf_free_r;
  assign o_slots_used = slots_used_r;
  assign o_adm_oq_used = adm_oq_r;
  assign o_be_oq_used = be_oq_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slots_used_r + slot_cnt_t'(i_take_valid) >= slot_cnt_t'(slot_ret_g))
  else $error("ocn_fetch_arb_credit: fetch slots returned that were never taken");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_used_r <= slot_cnt_t'(FETCH_RD_SLOTS))
  else $error("ocn_fetch_arb_credit: more fetch reads than fetch slots");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      adm_oq_r + 5'(i_take_valid && i_take.admin) >= adm_oq_ret)
  else $error("ocn_fetch_arb_credit: admin queue credits returned that were never taken");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_oq_r <= 5'(ADM_CMD_DEPTH))
  else $error("ocn_fetch_arb_credit: admin queue credits over its depth");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) be_oq_r + 7'(take_io) >= be_oq_ret)
  else $error("ocn_fetch_arb_credit: back-end queue credits returned that were never taken");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) be_oq_r <= 7'(BE_CMD_DEPTH))
  else $error("ocn_fetch_arb_credit: back-end queue credits over its depth");
`endif

endmodule
