module fv_fetch_arb_service
  import ocn_pkg::*;
  import ocn_fetch_arb_pkg::*;
#(
    parameter int FUNCS = 2,
    parameter int QUANTUM_MAX = 2,
    parameter int BURST_MAX = 2,
    parameter int LIMIT = 1,
    parameter int BOUND = 20
) (
    input logic i_clk,

    input logic [FUNCS-1:0] i_func_rst,

    input logic [FUNCS-1:0][LISTS-1:0] i_list_nonempty,

    input logic      [FUNCS-1:0][3:0] i_tag_cap,
    input logic      [FUNCS-1:0][3:0] i_tag_res,
    input logic      [FUNCS-1:0]      i_adm_room,
    input logic      [FUNCS-1:0]      i_slot_room,
    input logic      [FUNCS-1:0]      i_reading,
    input tag_cnt_t                   i_ovf_free,
    input slot_cnt_t                  i_slots_used,
    input logic      [      4:0]      i_adm_oq_used,
    input logic      [      6:0]      i_be_oq_used,

    input logic  i_refund_valid,
    input func_t i_refund_func,
    input list_t i_refund_list,
    input fcnt_t i_refund_count,

    input logic  i_hold,
    input logic  i_done_valid,
    input func_t i_done_func,

    input logic  [FUNCS-1:0][1:0] i_quantum_seed,
    input logic  [FUNCS-1:0][1:0] i_ab_seed,
    input logic  [FUNCS-1:0][2:0] i_weight_seed,
    input func_t                  i_watch_seed
);

  localparam int OWED_W = 8;
  localparam int FLIGHT_W = 4;

  logic  rst_n = 1'b0;
  logic  pick_valid;
  pick_t pick;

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
      .FUNCS(FUNCS)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_func_rst     (i_func_rst),
      .i_list_nonempty(i_list_nonempty),
      .i_tag_cap      (i_tag_cap),
      .i_tag_res      (i_tag_res),
      .i_adm_room     (i_adm_room),
      .i_slot_room    (i_slot_room),
      .i_reading      (i_reading),
      .i_ovf_free     (i_ovf_free),
      .i_slots_used   (i_slots_used),
      .i_adm_oq_used  (i_adm_oq_used),
      .i_be_oq_used   (i_be_oq_used),
      .i_refund_valid (i_refund_valid),
      .i_refund_func  (i_refund_func),
      .i_refund_list  (i_refund_list),
      .i_refund_count (i_refund_count),
      .i_hold         (i_hold),
      .o_pick_valid   (pick_valid),
      .o_pick         (pick)
  );

  // shadow state
  logic [FUNCS-1:0] backlog_r;
  logic [OWED_W-1:0] owed_r[FUNCS];
  logic [7:0] wait_r;
  logic served;
  logic waiting;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FUNCS; f++) begin
      backlog_r[f] <= (|i_list_nonempty[f]) || i_reading[f];
    end
  end

  // grants in flight and their refundable SQEs, each grant at most one short
  logic [FLIGHT_W-1:0] flight_r[FUNCS];
  logic [FLIGHT_W-1:0] flight_prev_r[FUNCS];
  logic [FUNCS-1:0] done_r;
  logic [FUNCS-1:0] done_late_r;

  for (genvar f = 0; f < FUNCS; f++) begin : g_owed
    logic picked;
    logic done;
    logic [OWED_W:0] sum;
    logic [OWED_W:0] cap;
    logic [FLIGHT_W-1:0] flight_nxt;

    assign picked = pick_valid && pick.func == func_t'(f);
    assign done = i_done_valid && i_done_func == func_t'(f);
    assign flight_nxt = flight_r[f] + FLIGHT_W'(picked) - FLIGHT_W'(done);
    assign sum = (OWED_W + 1)'(owed_r[f]) +
        (picked ? (OWED_W + 1)'(pick.count) : '0) -
        ((i_refund_valid && i_refund_func == func_t'(f)) ? (OWED_W + 1)'(i_refund_count) : '0);
    assign cap = (OWED_W + 1)'(8 * flight_nxt);

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        owed_r[f] <= '0;
        flight_r[f] <= '0;
        done_r[f] <= 1'b0;
        done_late_r[f] <= 1'b0;
        flight_prev_r[f] <= '0;
      end else begin
        flight_prev_r[f] <= flight_r[f];
        done_r[f] <= done;
        done_late_r[f] <= done_r[f];
        owed_r[f] <= (sum > cap) ? OWED_W'(cap) : OWED_W'(sum);
        flight_r[f] <= flight_nxt;
      end
    end
  end

  assign served  = pick_valid && pick.func == watch_r;
  assign waiting = dut.elig_r[watch_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n || served || !waiting) begin
      wait_r <= '0;
    end else if (!i_hold && wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // environment
  always_comb begin
    if (rst_n) begin
      assume (32'(watch_r) < FUNCS);
      assume (!(i_refund_valid && 32'(i_refund_func) >= FUNCS));
      assume (!(i_done_valid && 32'(i_done_func) >= FUNCS));
      assume (!i_refund_valid || (i_done_valid && i_done_func == i_refund_func));
      for (int f = 0; f < FUNCS; f++) begin
        assume (quantum_r[f] != '0 && 32'(quantum_r[f]) <= QUANTUM_MAX);
        assume ((1 << ab_r[f]) <= BURST_MAX);
        // the credit unit registers its slot count before reading and room
        if (flight_prev_r[f] >= FLIGHT_W'(LIMIT)) begin
          assume (!i_slot_room[f]);
        end
        if (flight_prev_r[f] != '0 || done_r[f] || done_late_r[f]) begin
          assume (i_reading[f]);
        end
        if (i_done_valid && i_done_func == func_t'(f)) begin
          assume (flight_r[f] != '0);
        end
        if (i_refund_valid && i_refund_func == func_t'(f)) begin
          assume (OWED_W'(i_refund_count) <= owed_r[f]);
        end
        if (pick_valid && pick.func == func_t'(f)) begin
          assume (backlog_r[f]);
        end
      end
    end
  end

  // property
  always_comb begin
    if (rst_n) begin
      assert (wait_r <= 8'(BOUND));
    end
  end

endmodule
