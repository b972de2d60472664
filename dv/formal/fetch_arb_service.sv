module fv_fetch_arb_service
  import ocn_pkg::*;
  import ocn_fetch_arb_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC,
    parameter int QUANTUM_MAX = 2,
    parameter int AB_MAX = 1,
    parameter int LIMIT = 1,
    // 0 keeps the weighted class lists empty
    parameter bit CLASSES = 1'b1
) (
    input logic i_clk,

    input logic [FUNCS-1:0] i_func_rst,

    input logic [FUNCS-1:0][LISTS-1:0] i_list_nonempty,

    input logic      [FUNCS-1:0][3:0] i_tag_cap,
    input logic      [FUNCS-1:0][3:0] i_tag_res,
    input logic      [FUNCS-1:0]      i_adm_room,
    input logic      [FUNCS-1:0]      i_slot_room,
    input tag_cnt_t                   i_ovf_free,
    input slot_cnt_t                  i_slots_used,
    input logic      [      4:0]      i_adm_oq_used,
    input logic      [      6:0]      i_be_oq_used,

    input logic  i_refund_valid,
    input func_t i_refund_func,
    input list_t i_refund_list,
    input fcnt_t i_refund_count,
    input logic  i_service,

    input logic        i_hold,
    input logic        i_done_valid,
    input func_t       i_done_func,
    input logic  [1:0] i_done_entry,

    input logic  [FUNCS-1:0][1:0] i_quantum_seed,
    input logic  [FUNCS-1:0][1:0] i_ab_seed,
    input logic  [FUNCS-1:0][2:0] i_weight_seed,
    input func_t                  i_watch_seed
);

  localparam int COUNT_W = 8;

  logic rst_n = 1'b0;
  logic pick_valid;
  pick_t pick;
  logic [FUNCS-1:0][LISTS-1:0] list_nonempty;
  logic [FUNCS-1:0] func_idle;

  always_comb begin
    list_nonempty = i_list_nonempty;
    if (!CLASSES) begin
      for (int f = 0; f < FUNCS; f++) begin
        list_nonempty[f][LIST_LOW:LIST_HIGH] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // settings and the watched function, taken in the reset cycle and held
  logic [FUNCS-1:0][1:0] quantum_r;
  logic [FUNCS-1:0][1:0] ab_r;
  logic [FUNCS-1:0][2:0] weight_r;
  func_t watch_r;
  arb_cfg_t [FUNCS-1:0] cfg;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      quantum_r <= i_quantum_seed;
      ab_r <= i_ab_seed;
      weight_r <= i_weight_seed;
      watch_r <= i_watch_seed;
    end
  end

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      cfg[f] = '0;
      cfg[f].quantum = 16'(quantum_r[f]);
      cfg[f].ab = 3'(ab_r[f]);
      cfg[f].hpw = 8'(weight_r[f][0]);
      cfg[f].mpw = 8'(weight_r[f][1]);
      cfg[f].lpw = 8'(weight_r[f][2]);
    end
  end

  ocn_fetch_arb_sel #(
      .FUNCS    (FUNCS),
      .QUANTUM_W($clog2(QUANTUM_MAX + 1))
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_func_rst     (i_func_rst),
      .i_list_nonempty(list_nonempty),
      .i_tag_cap      (i_tag_cap),
      .i_tag_res      (i_tag_res),
      .i_adm_room     (i_adm_room),
      .i_slot_room    (i_slot_room),
      .i_ovf_free     (i_ovf_free),
      .i_slots_used   (i_slots_used),
      .i_adm_oq_used  (i_adm_oq_used),
      .i_be_oq_used   (i_be_oq_used),
      .i_refund_valid (i_refund_valid),
      .i_refund_func  (i_refund_func),
      .i_refund_list  (i_refund_list),
      .i_refund_count (i_refund_count),
      .i_service      (i_service),
      .i_func_idle    (func_idle),
      .i_hold         (i_hold),
      .o_pick_valid   (pick_valid),
      .o_pick         (pick)
  );

  // Grants out, each with its count and whether it was made in the watched
  // function's window. A grant done may answer any grant out of its function,
  // because a pop that finds its list changed answers the last pick at once.
  logic                ent_valid_r  [FUNCS][LIMIT];
  fcnt_t               ent_count_r  [FUNCS][LIMIT];
  logic                ent_window_r [FUNCS][LIMIT];
  logic                ent_urgent_r [FUNCS][LIMIT];
  logic  [  FUNCS-1:0] busy;
  logic  [  FUNCS-1:0] urgent_out;
  logic  [  FUNCS-1:0] full_prev_r;
  logic  [  FUNCS-1:0] done_prev_r;
  logic  [  FUNCS-1:0] idle_seen_r;

  // the watched function's window
  logic                open;
  logic                restart;
  logic                served;
  logic  [COUNT_W-1:0] sqes_r;
  logic  [COUNT_W-1:0] grants_r;
  logic  [COUNT_W-1:0] bound;
  logic                whole_refund;
  logic                comeback;

  assign served = pick_valid && pick.func == watch_r;
  assign open = dut.elig_r[watch_r] || busy[watch_r] || done_prev_r[watch_r] || dut.elig_r == '0;
  assign restart = !open || served;

  always_comb begin
    bound = '0;
    for (int g = 0; g < FUNCS; g++) begin
      if (func_t'(g) != watch_r) begin
        bound = bound + COUNT_W'(quantum_r[g]) + COUNT_W'((1 << ab_r[g]) - 1);
      end
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_grant
    logic picked;
    logic done;
    logic [$clog2(LIMIT+1)-1:0] free_index;
    logic free_any;

    assign picked = pick_valid && pick.func == func_t'(f);
    assign done   = i_done_valid && i_done_func == func_t'(f);

    always_comb begin
      free_any = 1'b0;
      free_index = '0;
      busy[f] = 1'b0;
      urgent_out[f] = 1'b0;
      for (int e = LIMIT - 1; e >= 0; e--) begin
        if (!ent_valid_r[f][e]) begin
          free_any   = 1'b1;
          free_index = ($clog2(LIMIT + 1))'(e);
        end
        busy[f] = busy[f] || ent_valid_r[f][e];
        urgent_out[f] = urgent_out[f] || (ent_valid_r[f][e] && ent_urgent_r[f][e]);
      end
    end

    assign func_idle[f] = !busy[f];

    always_comb begin
      if (rst_n && picked) begin
        assert (free_any);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        full_prev_r[f] <= 1'b0;
        done_prev_r[f] <= 1'b0;
        idle_seen_r[f] <= 1'b0;
        for (int e = 0; e < LIMIT; e++) begin
          ent_valid_r[f][e]  <= 1'b0;
          ent_window_r[f][e] <= 1'b0;
          ent_urgent_r[f][e] <= 1'b0;
          ent_count_r[f][e]  <= '0;
        end
      end else begin
        full_prev_r[f] <= !free_any;
        done_prev_r[f] <= done;
        idle_seen_r[f] <= !restart && (idle_seen_r[f] || (!busy[f] && list_nonempty[f] == '0));
        for (int e = 0; e < LIMIT; e++) begin
          if (restart) begin
            ent_window_r[f][e] <= 1'b0;
          end
          if (done && 32'(i_done_entry) == e) begin
            ent_valid_r[f][e] <= 1'b0;
          end
        end
        if (picked) begin
          ent_valid_r[f][free_index]  <= 1'b1;
          ent_count_r[f][free_index]  <= pick.count;
          ent_window_r[f][free_index] <= !restart;
          ent_urgent_r[f][free_index] <= !pick.admin && pick.list == LIST_URGENT;
        end
      end
    end
  end

  // SQEs fetched and grants made for the other functions in the window
  assign whole_refund = i_refund_valid && i_refund_func != watch_r &&
      ent_window_r[i_done_func][i_done_entry] && i_refund_count == ent_count_r[i_done_func][i_done_entry];
  assign comeback = pick_valid && pick.func != watch_r && idle_seen_r[pick.func] && !restart;

  always_ff @(posedge i_clk) begin
    if (!rst_n || restart) begin
      sqes_r   <= '0;
      grants_r <= '0;
    end else begin
      sqes_r <= sqes_r + ((pick_valid && !served) ? COUNT_W'(pick.count) : '0) -
          ((i_refund_valid && i_refund_func != watch_r && ent_window_r[i_done_func][i_done_entry]) ?
          COUNT_W'(i_refund_count) : '0);
      grants_r <= grants_r + COUNT_W'(pick_valid && !served);
    end
  end

  // environment
  always_comb begin
    if (rst_n) begin
      assume (32'(watch_r) < FUNCS);
      assume (!(i_done_valid && (32'(i_done_func) >= FUNCS || 32'(i_done_entry) >= LIMIT)));
      assume (!i_refund_valid || (i_done_valid && i_done_func == i_refund_func));
      if (i_done_valid && 32'(i_done_func) < FUNCS && 32'(i_done_entry) < LIMIT) begin
        assume (ent_valid_r[i_done_func][i_done_entry]);
        if (i_refund_valid) begin
          assume (i_refund_count <= ent_count_r[i_done_func][i_done_entry]);
        end
      end
      assume (busy == '0 || i_service);
      for (int f = 0; f < FUNCS; f++) begin
        assume (quantum_r[f] != '0 && 32'(quantum_r[f]) <= QUANTUM_MAX);
        assume (32'(ab_r[f]) <= AB_MAX);
        // the credit unit registers its slot count before the slot room
        if (full_prev_r[f]) begin
          assume (!i_slot_room[f]);
        end
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      assert (sqes_r <= bound);
      assert (grants_r <= bound);
    end
  end

  // no weighted class is picked while an urgent grant of its function is out
  always_comb begin
    if (rst_n && pick_valid && !pick.admin && pick.list >= LIST_HIGH && 32'(pick.func) < FUNCS) begin
      assert (!urgent_out[pick.func]);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (comeback && sqes_r != '0);
      cover (whole_refund && grants_r != '0);
      cover (dut.apply_r && !restart && sqes_r != '0);
      cover (sqes_r == bound);
      cover (served && grants_r >= COUNT_W'(FUNCS));
    end
  end

endmodule
