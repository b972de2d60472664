module tb_ocn_props_fetch
  import ocn_pkg::*;
  import ocn_fetch_arb_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    input arb_cfg_t [FUNCS-1:0] cfg,
    input logic [FUNCS-1:0] elig,
    input logic refill_done,
    input logic pick_valid,
    input pick_t pick,
    input logic [FUNCS-1:0] slot_room,
    input logic service,
    input logic ret_valid,
    input credit_ret_t ret,
    input logic done_valid,
    input logic done_ready,
    input grant_done_t done
);

  // grants out per function, answered by a grant done in the list unit's
  // write stage or by a pop that found its list changed
  typedef struct {
    int count;
    longint picked;
    bit urgent;
  } grant_rec_t;

  grant_rec_t grants[FUNCS][$];
  longint cycle;
  logic done_w_r;
  grant_done_t done_w_r_msg;
  logic pick_prev_r;
  pick_t pick_prev_r_msg;
  logic [FUNCS-1:0] done_prev_r;
  int flight_prev[FUNCS];
  arb_cfg_t [FUNCS-1:0] cfg_r;
  logic settled_r;

  // service window of each function
  int sqes[FUNCS];
  int given[FUNCS];
  longint start[FUNCS];
  int bound[FUNCS];

  function automatic int largest_grant(arb_cfg_t c);
    return (c.ab >= 3'd3) ? 8 : (1 << c.ab);
  endfunction

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      bound[f] = 0;
      for (int g = 0; g < FUNCS; g++) begin
        if (g != f) begin
          bound[f] += 32'(cfg[g].quantum) + largest_grant(cfg[g]) - 1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_w_r <= 1'b0;
      pick_prev_r <= 1'b0;
      done_prev_r <= '0;
      settled_r <= 1'b0;
      cycle <= 0;
      for (int f = 0; f < FUNCS; f++) begin
        grants[f].delete();
        flight_prev[f] <= 0;
        sqes[f] <= 0;
        given[f] <= 0;
        start[f] <= 0;
      end
    end else begin
      logic answered;
      int answered_func;
      grant_rec_t rec;
      logic any_elig;
      logic [FUNCS-1:0] open;
      logic [FUNCS-1:0] restart;
      int out;

      cycle <= cycle + 1;
      done_w_r <= done_valid && done_ready;
      done_w_r_msg <= done;
      pick_prev_r <= pick_valid;
      pick_prev_r_msg <= pick;
      cfg_r <= cfg;

      // Settings changed: the bound counts again from the next refill, which
      // brings every deficit within the new weight.
      if (cfg != cfg_r) begin
        settled_r <= 1'b0;
      end else if (refill_done) begin
        settled_r <= 1'b1;
      end

      // a grant out holds off the refill
      out = 0;
      for (int f = 0; f < FUNCS; f++) out += grants[f].size();
      assert (out == 0 || service)
      else $error("tb_ocn_props_fetch: %0d grants out with no grant in service", out);

      any_elig = |elig;
      for (int f = 0; f < FUNCS; f++) begin
        flight_prev[f] <= grants[f].size();
        open[f] = elig[f] || grants[f].size() != 0 || done_prev_r[f] || !any_elig;
        restart[f] = !open[f] || !settled_r || cfg != cfg_r || (pick_valid && int'(pick.func) == f);
      end

      // the grant answered in this cycle
      answered = 1'b0;
      answered_func = 0;
      rec = '{count: 0, picked: 0, urgent: 1'b0};
      if (ret_valid && ret.slot) begin
        answered_func = int'(ret.func);
        assert (pick_prev_r && pick_prev_r_msg.func == ret.func && pick_prev_r_msg.count == ret.count &&
                grants[answered_func].size() != 0)
        else
          $error(
              "tb_ocn_props_fetch: pop of function %0d found its list changed without a pick of its count",
              ret.func
          );
        if (grants[answered_func].size() != 0) begin
          rec = grants[answered_func].pop_back();
          answered = 1'b1;
        end
      end else if (done_w_r) begin
        answered_func = int'(done_w_r_msg.func);
        assert (grants[answered_func].size() != 0)
        else
          $error(
              "tb_ocn_props_fetch: grant done of function %0d with no grant out", done_w_r_msg.func
          );
        if (grants[answered_func].size() != 0) begin
          rec = grants[answered_func].pop_front();
          answered = 1'b1;
        end
        assert (!ret_valid || (ret.func == done_w_r_msg.func && ret.count == done_w_r_msg.unused))
        else $error("tb_ocn_props_fetch: refund of function %0d not from its grant done", ret.func);
        assert (answered == 1'b0 || 32'(done_w_r_msg.unused) <= rec.count)
        else
          $error(
              "tb_ocn_props_fetch: function %0d refunds %0d SQEs of a grant of %0d",
              done_w_r_msg.func,
              done_w_r_msg.unused,
              rec.count
          );
      end else begin
        assert (!ret_valid)
        else $error("tb_ocn_props_fetch: refund of function %0d without a grant done", ret.func);
      end

      for (int f = 0; f < FUNCS; f++) begin
        done_prev_r[f] <= answered && answered_func == f;
      end

      // SQEs and grants of the other functions since each function's window began
      for (int f = 0; f < FUNCS; f++) begin
        int sqes_nxt;
        int given_nxt;
        sqes_nxt  = sqes[f];
        given_nxt = given[f];
        if (pick_valid && int'(pick.func) != f) begin
          sqes_nxt += int'(pick.count);
          given_nxt++;
        end
        if (answered && answered_func != f && rec.picked >= start[f] && ret_valid) begin
          sqes_nxt -= int'(ret.count);
        end
        if (restart[f]) begin
          sqes[f]  <= 0;
          given[f] <= 0;
          start[f] <= cycle + 1;
        end else begin
          sqes[f]  <= sqes_nxt;
          given[f] <= given_nxt;
          assert (sqes_nxt <= bound[f] && given_nxt <= bound[f])
          else
            $error(
                "tb_ocn_props_fetch: while function %0d waited the others got %0d SQEs in %0d grants, bound %0d",
                f,
                sqes_nxt,
                given_nxt,
                bound[f]
            );
        end
      end

      // no weighted class is picked while an urgent grant of its function is out
      if (pick_valid && !pick.admin && pick.list >= LIST_HIGH) begin
        foreach (grants[int'(pick.func)][i]) begin
          assert (!grants[int'(pick.func)][i].urgent)
          else
            $error(
                "tb_ocn_props_fetch: function %0d picked class list %0d with an urgent grant out",
                pick.func,
                pick.list
            );
        end
      end

      if (pick_valid) begin
        grants[int'(pick.func)].push_back('{count: int'(pick.count), picked: cycle,
                                          urgent: !pick.admin && pick.list == LIST_URGENT});
      end
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_func
    // assumptions of the service proof
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_prev[f] >= 32'(cfg[f].fetch_limit) |-> !slot_room[f])
    else $error("tb_ocn_props_fetch: function %0d has slot room past its limit", f);
  end

endmodule

bind ocn_fetch_arb tb_ocn_props_fetch #(
    .FUNCS(FUNCS)
) u_props_fetch (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .cfg        (cfg),
    .elig       (u_sel.elig_r),
    .refill_done(u_sel.apply_r),
    .pick_valid (pick_valid),
    .pick       (pick),
    .slot_room  (slot_room),
    .service    (service),
    .ret_valid  (ret_valid),
    .ret        (ret),
    .done_valid (done_valid),
    .done_ready (done_ready),
    .done       (done)
);
