module tb_ocn_props_fetch
  import ocn_pkg::*;
  import ocn_fetch_arb_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC,
    // cycles of the refill and pick path beyond the other functions' share
    parameter int SERVICE_SLACK = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input arb_cfg_t [FUNCS-1:0] cfg,
    input logic hold,
    input logic [FUNCS-1:0] elig,
    input logic pick_go,
    input logic [(FUNCS > 1 ? $clog2(FUNCS) : 1)-1:0] pick_index,
    input logic pick_valid,
    input pick_t pick,
    input logic [FUNCS-1:0][LISTS-1:0] list_nonempty,
    input logic [FUNCS-1:0] reading,
    input logic [FUNCS-1:0] slot_room,
    input logic ret_valid,
    input credit_ret_t ret,
    input logic done_valid,
    input logic done_ready,
    input grant_done_t done,
    input logic grant_valid,
    input logic grant_ready,
    input grant_t grant
);

  localparam int FLIGHT_W = 7;

  logic [FLIGHT_W-1:0] flight_r[FUNCS];
  logic [FLIGHT_W-1:0] flight_prev_r[FUNCS];
  logic [FUNCS-1:0] done_r;
  logic [FUNCS-1:0] done_late_r;
  logic [31:0] wait_r[FUNCS];
  logic [31:0] bound[FUNCS];

  // longest wait of a function that stays eligible: the others' quanta and
  // refunds, four cycles a pick
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      bound[f] = SERVICE_SLACK;
      for (int g = 0; g < FUNCS; g++) begin
        if (g != f) begin
          bound[f] += 4 * (32'(cfg[g].quantum) +
              (((cfg[g].ab >= 3'd3) ? 8 : (1 << cfg[g].ab)) - 1) * 32'(cfg[g].fetch_limit));
        end
      end
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_func
    logic picked;
    logic finished;

    assign picked = pick_valid && pick.func == func_t'(f);
    assign finished = (done_valid && done_ready && done.func == func_t'(f)) ||
        (ret_valid && ret.slot && ret.func == func_t'(f));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flight_r[f] <= '0;
        flight_prev_r[f] <= '0;
        done_r[f] <= 1'b0;
        done_late_r[f] <= 1'b0;
        wait_r[f] <= '0;
      end else begin
        flight_prev_r[f] <= flight_r[f];
        flight_r[f] <= flight_r[f] + FLIGHT_W'(picked) - FLIGHT_W'(finished);
        done_r[f] <= finished;
        done_late_r[f] <= done_r[f];
        if (picked || !elig[f]) begin
          wait_r[f] <= '0;
        end else if (!hold) begin
          wait_r[f] <= wait_r[f] + 1'b1;
        end
      end
    end

    // assumptions of the service proof
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_prev_r[f] != '0 || done_r[f] || done_late_r[f] |-> reading[f])
    else $error("tb_ocn_props_fetch: function %0d not reading with a grant out", f);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(flight_prev_r[f]) >= 32'(cfg[f].fetch_limit) |-> !slot_room[f])
    else $error("tb_ocn_props_fetch: function %0d has slot room past its limit", f);

    // bounded service
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[f] <= bound[f])
    else
      $error(
          "tb_ocn_props_fetch: function %0d waited %0d cycles, bound %0d", f, wait_r[f], bound[f]
      );
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_valid |-> !ret.slot)
  else $error("tb_ocn_props_fetch: pick of function %0d found its list changed", ret.func);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_go |-> (|list_nonempty[pick_index]) || reading[pick_index])
  else $error("tb_ocn_props_fetch: pick of a function with nothing queued or reading");

endmodule

bind ocn_fetch_arb tb_ocn_props_fetch #(
    .FUNCS(FUNCS)
) u_props_fetch (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .cfg          (cfg),
    .hold         (hold),
    .elig         (u_sel.elig_r),
    .pick_go      (u_sel.pick_go),
    .pick_index   (u_sel.pick_index),
    .pick_valid   (pick_valid),
    .pick         (pick),
    .list_nonempty(list_nonempty),
    .reading      (reading),
    .slot_room    (slot_room),
    .ret_valid    (ret_valid),
    .ret          (ret),
    .done_valid   (done_valid),
    .done_ready   (done_ready),
    .done         (done),
    .grant_valid  (o_grant_valid),
    .grant_ready  (i_grant_ready),
    .grant        (o_grant)
);
