module ocn_fetch_arb_sel
  import ocn_pkg::*;
  import ocn_fetch_arb_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC,
    // low bits of the fetch quantum in use, fewer only in small proofs
    parameter int QUANTUM_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // settings and function state
    input arb_cfg_t [FUNCS-1:0] i_cfg,
    input logic     [FUNCS-1:0] i_func_rst,

    // ready lists
    input logic [FUNCS-1:0][LISTS-1:0] i_list_nonempty,

    // credits
    input logic      [FUNCS-1:0][3:0] i_tag_cap,
    input logic      [FUNCS-1:0][3:0] i_tag_res,
    input logic      [FUNCS-1:0]      i_adm_room,
    input logic      [FUNCS-1:0]      i_slot_room,
    input tag_cnt_t                   i_ovf_free,
    input slot_cnt_t                  i_slots_used,
    input logic      [      4:0]      i_adm_oq_used,
    input logic      [      6:0]      i_be_oq_used,

    // deficit refunds of SQEs not fetched
    input logic  i_refund_valid,
    input func_t i_refund_func,
    input list_t i_refund_list,
    input fcnt_t i_refund_count,

    // a pop or a granted SQ has not had its grant done yet
    input logic             i_service,
    input logic [FUNCS-1:0] i_func_idle,

    // no pick while the grant queue may fill or settings settle
    input logic i_hold,

    output logic  o_pick_valid,
    output pick_t o_pick
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int WCLASSES = 3;
  localparam int WEIGHT_W = 9;
  localparam int CLASS_CREDIT_W = 12;
  // a deficit of -7 to the quantum, and up to the quantum plus 7 handed back
  localparam int DEFICIT_BITS = (QUANTUM_W + 2 > 5) ? QUANTUM_W + 2 : 5;

  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic signed [CLASS_CREDIT_W-1:0] class_credit_t;
  typedef logic signed [DEFICIT_BITS-1:0] func_deficit_t;

  // candidate stage
  logic          [   FUNCS-1:0]               elig_r;
  logic          [   FUNCS-1:0]               queued_r;
  pick_t                                      cand_r         [FUNCS];

  // pick stage
  logic          [   FUNCS-1:0]               lock;
  logic          [   FUNCS-1:0]               positive;
  logic          [   FUNCS-1:0]               pick_req;
  logic          [   FUNCS-1:0]               pick_win;
  logic          [  FIDX_W-1:0]               pick_index;
  logic                                       pick_any;
  logic                                       pick_slot;
  logic                                       pick_go;
  logic                                       busy;
  logic          [   FUNCS-1:0]               holding;
  logic          [         1:0]               service_r;
  logic          [   FUNCS-1:0]               handed_back;
  logic                                       refill_go;
  logic                                       pick_valid_r;
  pick_t                                      pick_r;
  logic                                       refill_r;
  logic                                       apply_r;

  // least recently granted order, bit g of row f set when g goes before f
  logic          [   FUNCS-1:0]               before_r       [FUNCS];

  // refunds, applied a cycle after they arrive
  logic          [   FUNCS-1:0]               refund_hit_r;
  list_t                                      refund_list_r;
  fcnt_t                                      refund_count_r;

  // per-function arbitration state
  logic          [         1:0]               lock_r         [FUNCS];
  func_deficit_t                              deficit_r      [FUNCS];
  func_deficit_t                              back_r         [FUNCS];
  func_deficit_t                              total_r        [FUNCS];
  class_credit_t [WCLASSES-1:0]               class_credit_r [FUNCS];
  logic          [   FUNCS-1:0][WCLASSES-1:0] class_ready;
  logic          [   FUNCS-1:0]               urgent_r;
  logic          [   FUNCS-1:0]               urgent_hold;

  // credits left after the pick still being applied
  logic          [         3:0]               take_io;
  logic                                       take_adm;
  logic signed   [         7:0]               be_free;
  logic          [         3:0]               be_room;
  logic                                       adm_oq_room;
  logic                                       slots_room;
  logic signed   [ TAG_LIM_W:0]               ovf_free;
  logic          [         3:0]               ovf_room;

  function automatic logic [3:0] min4(logic [3:0] a, logic [3:0] b);
    return (a < b) ? a : b;
  endfunction

  assign take_io = (pick_valid_r && !pick_r.admin) ? 4'(pick_r.count) : 4'd0;
  assign take_adm = pick_valid_r && pick_r.admin;

  // global rooms, net of the pick made in the previous cycle
  assign be_free = 8'(BE_CMD_DEPTH) - $signed({1'b0, i_be_oq_used}) - $signed({4'b0, take_io});
  assign be_room = (be_free <= 0) ? 4'd0 : ((be_free >= 8) ? 4'd8 : 4'(be_free));
  assign adm_oq_room = 6'(i_adm_oq_used) + 6'(take_adm) < 6'(ADM_CMD_DEPTH);
  assign slots_room = 7'(i_slots_used) + 7'(pick_valid_r) < 7'(FETCH_RD_SLOTS);
  assign ovf_free = $signed({2'b00, i_ovf_free}) - $signed({11'b0, take_io});
  assign ovf_room = (ovf_free <= 0) ? 4'd0 : ((ovf_free >= 8) ? 4'd8 : 4'(ovf_free));

  // candidate stage: what each function would be granted
  for (genvar f = 0; f < FUNCS; f++) begin : g_cand
    logic [3:0] tags;
    logic [3:0] res_ovf;
    logic [3:0] burst;
    logic [3:0] io_count;
    logic io_ok;
    logic adm_ok;
    logic [WCLASSES-1:0] wrr_ready;
    logic wrr_any;
    list_t wrr_list;
    logic [LISTS-1:0] nonempty;
    pick_t cand;
    logic elig;

    assign nonempty = i_list_nonempty[f];
    assign res_ovf = (5'(i_tag_res[f]) + 5'(ovf_room) >= 5'd8) ? 4'd8 : i_tag_res[f] + ovf_room;
    assign tags = min4(i_tag_cap[f], res_ovf);

    // A grant is one read of at most 8 SQEs, so an Arbitration Burst above 8
    // (AB 3 to 7, 7 meaning no limit) is served as several turns of 8.
    assign burst = (i_cfg[f].ab >= 3'd3) ? 4'd8 : 4'(4'd1 << i_cfg[f].ab);
    assign io_count = min4(min4(burst, tags), be_room);
    assign io_ok = io_count != '0 && i_slot_room[f] && slots_room;
    assign adm_ok = i_adm_room[f] && adm_oq_room && i_slot_room[f] && slots_room;

    // weighted classes with credit left, high first
    for (genvar c = 0; c < WCLASSES; c++) begin : g_wrr_ready
      assign wrr_ready[c] = nonempty[int'(LIST_HIGH)+c] && class_credit_r[f][c] > 0;
    end

    assign class_ready[f] = wrr_ready;
    assign wrr_any = |wrr_ready;
    assign wrr_list = wrr_ready[0] ? LIST_HIGH : (wrr_ready[1] ? LIST_MEDIUM : LIST_LOW);

    // admin first, then urgent (every I/O SQ under round robin), then the classes
    always_comb begin
      cand = '{func: func_t'(f), list: LIST_ADMIN, count: fcnt_t'(1), admin: 1'b1};
      elig = 1'b0;
      if (nonempty[LIST_ADMIN] && adm_ok) begin
        elig = 1'b1;
      end else if (io_ok && nonempty[LIST_URGENT]) begin
        elig = 1'b1;
        cand = '{func: func_t'(f), list: LIST_URGENT, count: fcnt_t'(io_count), admin: 1'b0};
      end else if (io_ok && wrr_any && !urgent_hold[f]) begin
        elig = 1'b1;
        cand = '{func: func_t'(f), list: wrr_list, count: fcnt_t'(io_count), admin: 1'b0};
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        elig_r[f]   <= 1'b0;
        queued_r[f] <= 1'b0;
      end else begin
        elig_r[f]   <= elig && !i_func_rst[f];
        queued_r[f] <= (|nonempty) && !i_func_rst[f];
      end
    end

    always_ff @(posedge i_clk) begin
      cand_r[f] <= cand;
    end

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        elig_r[f] |-> cand_r[f].count != '0 && cand_r[f].count <= fcnt_t'(MAX_FETCH_SQES))
    else $error("ocn_fetch_arb_sel: grant count out of range");
`endif
  end

  // Deficit round robin across functions, one grant a turn, the least
  // recently granted function first. A function picked in the last three
  // cycles is locked, because its candidate does not show that pick yet.
  assign pick_req  = elig_r & positive & ~lock;
  assign pick_slot = !pick_valid_r && !refill_r && !apply_r;
  assign pick_go   = pick_slot && !i_hold && pick_any;
  assign pick_any  = |pick_req;

  for (genvar f = 0; f < FUNCS; f++) begin : g_age
    assign pick_win[f] = pick_req[f] && !(|(before_r[f] & pick_req));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        before_r[f] <= FUNCS'((64'd1 << f) - 64'd1);
      end else if (pick_go && pick_win[f]) begin
        before_r[f] <= ~(FUNCS'(1) << f);
      end else if (pick_go) begin
        before_r[f] <= before_r[f] & ~pick_win;
      end
    end
  end

  always_comb begin
    pick_index = '0;
    for (int f = 0; f < FUNCS; f++) begin
      if (pick_win[f]) begin
        pick_index = pick_index | FIDX_W'(f);
      end
    end
  end

  // Refill only once no grant is in service, so a function whose one SQ is
  // in service cannot miss its turn while the others are refilled twice, and
  // every refund of the round is handed back at the refill. Once every
  // deficit is positive and nothing is handed back, a refill changes
  // nothing, so none is made and an idle arbiter takes a new SQ at once.
  // An SQ requeued by its grant done shows as eligible two cycles after the
  // service ends, so the refill waits that long to find its function there.
  // While no function is eligible, a function with SQs queued and deficit
  // left also holds off the refill. A stall of a shared room (back-end
  // queue, read slots) blocks every function alike, and a refill then would
  // put the others ahead of it.
  assign busy = pick_valid_r || (|lock) || i_service || (|service_r) || (|refund_hit_r);
  assign holding = (elig_r == '0) ? queued_r : elig_r;
  assign refill_go = pick_slot && !busy && !(|(holding & positive)) && (|(~positive | handed_back));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      refill_r <= 1'b0;
      apply_r <= 1'b0;
      service_r <= '0;
    end else begin
      pick_valid_r <= pick_go;
      refill_r <= refill_go;
      apply_r <= refill_r;
      service_r <= {service_r[0], i_service};
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_go) begin
      pick_r <= cand_r[pick_index];
    end
  end

  // A refund is decoded into a per-function hit and registered before it
  // reaches the deficit and class credit adders, because it is formed late
  // in the list unit's write stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refund_hit_r <= '0;
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        refund_hit_r[f] <= i_refund_valid && i_refund_func == func_t'(f);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    refund_list_r  <= i_refund_list;
    refund_count_r <= i_refund_count;
  end

  // per-function state, updated from the pick and refill registers
  for (genvar f = 0; f < FUNCS; f++) begin : g_state
    logic hit;
    logic [3:0] take;
    logic [3:0] refund;
    func_deficit_t quantum;
    func_deficit_t deficit_refill;

    assign hit = pick_valid_r && pick_r.func == func_t'(f);
    assign take = hit ? 4'(pick_r.count) : 4'd0;
    assign refund = refund_hit_r[f] ? 4'(refund_count_r) : 4'd0;
    assign quantum = func_deficit_t'({2'b00, i_cfg[f].quantum[QUANTUM_W-1:0]});

    // The refill adds the weight to a deficit of zero or less and raises it to
    // at least 1, and lowers a positive one to the weight.
    always_comb begin
      if (total_r[f] > 0) begin
        deficit_refill = (total_r[f] > quantum) ? quantum : total_r[f];
      end else if (total_r[f] <= -quantum) begin
        deficit_refill = func_deficit_t'(1);
      end else begin
        deficit_refill = total_r[f] + quantum;
      end
    end

    // Refunds are kept apart until the refill, so a deficit only falls during
    // a round, and a grant that fetches nothing still ends its function's turn.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lock_r[f] <= '0;
        deficit_r[f] <= '0;
        back_r[f] <= '0;
      end else begin
        lock_r[f] <= hit ? 2'd2 : (lock[f] ? lock_r[f] - 1'b1 : 2'd0);
        deficit_r[f] <= apply_r ? deficit_refill : deficit_r[f] - func_deficit_t'({1'b0, take});
        back_r[f] <= refill_r ? '0 : back_r[f] + func_deficit_t'({1'b0, refund});
      end
    end

    always_ff @(posedge i_clk) begin
      if (refill_r) begin
        total_r[f] <= deficit_r[f] + back_r[f];
      end
    end

    assign lock[f] = lock_r[f] != '0;

    // An urgent grant holds back the weighted classes until the function has
    // no grant in service, because its SQ is off the urgent list until its
    // grant done requeues it. The service count rises two cycles after the
    // pick, which the lock covers.
    assign urgent_hold[f] = urgent_r[f] && !(i_func_idle[f] && !lock[f]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        urgent_r[f] <= 1'b0;
      end else begin
        urgent_r[f] <= (hit && !pick_r.admin && pick_r.list == LIST_URGENT) || urgent_hold[f];
      end
    end

    assign positive[f] = deficit_r[f] > 0;
    assign handed_back[f] = back_r[f] != '0;

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        deficit_r[f] >= -func_deficit_t'(MAX_FETCH_SQES - 1) &&
        deficit_r[f] < func_deficit_t'(1 << QUANTUM_W))
    else $error("ocn_fetch_arb_sel: deficit out of range");
    assert property (@(posedge i_clk) disable iff (!i_rst_n) back_r[f] >= 0)
    else $error("ocn_fetch_arb_sel: refund store negative");
`endif

    // Class credit is charged the granted count at the pick and refunded the
    // unfetched SQEs at the grant done, so a class pays for what it fetched.
    // An empty class is capped at two weights at a refill, which keeps refunds
    // that arrive while its SQs are all in service but stops an idle class
    // from saving up a long burst.
    logic [WCLASSES-1:0] class_nonempty;
    logic class_refill_r;

    assign class_nonempty = i_list_nonempty[f][LIST_LOW:LIST_HIGH];

    // class refill, blocked for the cycle in which the last one lands
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        class_refill_r <= 1'b0;
      end else begin
        class_refill_r <= |class_nonempty && !(|class_ready[f]) && !class_refill_r && !i_func_rst[f];
      end
    end

    for (genvar c = 0; c < WCLASSES; c++) begin : g_class
      weight_t weight;
      class_credit_t charge;
      class_credit_t credit_back;
      class_credit_t refilled;

      if (c == 0) begin : g_high
        assign weight = weight_t'(i_cfg[f].hpw) + 1'b1;
      end else if (c == 1) begin : g_medium
        assign weight = weight_t'(i_cfg[f].mpw) + 1'b1;
      end else begin : g_low
        assign weight = weight_t'(i_cfg[f].lpw) + 1'b1;
      end
      assign charge = (hit && pick_r.list == list_t'(int'(LIST_HIGH) + c)) ?
          class_credit_t'(pick_r.count) : '0;
      assign credit_back = (refund_hit_r[f] && refund_list_r == list_t'(int'(LIST_HIGH) + c)) ?
          class_credit_t'(refund_count_r) : '0;

      always_comb begin
        refilled = class_credit_r[f][c];
        if (class_refill_r) begin
          if (!class_nonempty[c] && class_credit_r[f][c] > class_credit_t'(weight)) begin
            refilled = class_credit_t'({weight, 1'b0});
          end else begin
            refilled = class_credit_r[f][c] + class_credit_t'(weight);
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          class_credit_r[f][c] <= '0;
        end else if (i_func_rst[f]) begin
          class_credit_r[f][c] <= '0;
        end else begin
          class_credit_r[f][c] <= refilled - charge + credit_back;
        end
      end

`ifndef SYNTHESIS
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          class_credit_r[f][c] > -class_credit_t'(MAX_FETCH_SQES) &&
          class_credit_r[f][c] < class_credit_t'(1 << (CLASS_CREDIT_W - 2)))
      else $error("ocn_fetch_arb_sel: class credit out of range");
`endif
    end
  end

  assign o_pick_valid = pick_valid_r;
  assign o_pick = pick_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_go |-> !refill_go)
  else $error("ocn_fetch_arb_sel: pick and refill together");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r |=> !pick_valid_r)
  else $error("ocn_fetch_arb_sel: picks in back-to-back cycles");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_go |-> elig_r[pick_index] && !lock[pick_index])
  else $error("ocn_fetch_arb_sel: pick of a function that is not eligible");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_any |-> $onehot(pick_win))
  else $error("ocn_fetch_arb_sel: no single oldest requester");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refund_valid |-> i_service)
  else $error("ocn_fetch_arb_sel: refund with no grant in service");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refill_r || apply_r |-> !pick_valid_r && refund_hit_r == '0)
  else $error("ocn_fetch_arb_sel: deficit changed during a refill");
`endif

endmodule
