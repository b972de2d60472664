module tb_ocn_props_dma
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC,
    // cycles of a turn change and the watched function's own pop start
    parameter int SERVICE_SLACK = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [FUNCS-1:0] i_func_rst,
    input quantum_t i_quantum[FUNCS],
    input logic intake,
    input xfer_t i_in,
    input logic cut_valid,
    input logic cut_ready,
    input cut_t cut,
    input logic [1:0] xl_valid,
    input lid_t xl_id[2],
    input logic [1:0] xl_err,
    input logic id_free_valid,
    input lid_t id_free_id,
    input logic term_take,
    input term_t term,
    input logic [2:0] state,
    input logic drain,
    input logic [(FUNCS > 1 ? $clog2(FUNCS) : 1)-1:0] pop_func,
    input logic cut_fire,
    input logic [FUNCS-1:0] nonempty,
    input logic drain_valid,
    input logic signed [DEFICIT_W-1:0] deficit[FUNCS],
    input logic xl_cut,
    input clen_t xl_len,
    input logic charge_take,
    input charge_t charge
);

  // largest chunk in host bytes, a PI chunk of one 4096-byte block with its
  // metadata
  localparam int CHUNK_MAX = 4104;

  logic [NUM_TAG-1:0] live_r;
  logic [NUM_TAG-1:0] reset_taken_r;
  logic [1:0] id_phase_r[DIR_IDS];
  tag_t id_tag_r[DIR_IDS];
  logic [DIR_IDS-1:0] id_end_r;
  logic [31:0] wait_r[FUNCS];
  logic [31:0] bound[FUNCS];
  logic stalled;
  lid_t cut_id;
  func_t id_func_r[DIR_IDS];
  clen_t id_len_r[DIR_IDS];
  clen_t id_refund_r[DIR_IDS];
  logic [31:0] wait3_r[FUNCS];
  logic [31:0] bound3[FUNCS];
  logic draining;

  // A transfer that the tag pool admitted just before its function's reset
  // started can reach the scheduler after the start. It must be drained.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_taken_r <= '0;
    end else begin
      if (term_take) begin
        reset_taken_r[term.tag] <= 1'b0;
      end
      if (intake) begin
        reset_taken_r[i_in.tag] <= i_func_rst[i_in.func];
      end
    end
  end

  assign cut_id   = lid_t'(cut.id);
  assign stalled  = (state == 3'd6 && !cut_fire) || (state == 3'd7 && !term_take);
  assign draining = (state == 3'd0) ? drain_valid : drain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      for (int i = 0; i < DIR_IDS; i++) begin
        id_phase_r[i] <= 2'd0;
      end
    end else begin
      if (id_free_valid && id_end_r[id_free_id]) begin
        live_r[id_tag_r[id_free_id]] <= 1'b0;
      end
      if (term_take) begin
        live_r[term.tag] <= 1'b0;
      end
      if (intake) begin
        live_r[i_in.tag] <= 1'b1;
      end
      if (id_free_valid) begin
        id_phase_r[id_free_id] <= 2'd0;
      end
      for (int e = 0; e < 2; e++) begin
        if (xl_valid[e]) begin
          id_phase_r[xl_id[e]] <= 2'd2;
        end
      end
      if (cut_valid && cut_ready) begin
        id_phase_r[cut_id] <= 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cut_valid && cut_ready) begin
      id_tag_r[cut_id] <= cut.tag;
      id_end_r[cut_id] <= cut.last;
      id_func_r[cut_id] <= cut.func;
      id_len_r[cut_id] <= cut.length;
      id_refund_r[cut_id] <= '0;
    end
    if (xl_valid[1] && xl_cut) begin
      id_refund_r[xl_id[1]] <= id_len_r[xl_id[1]] - xl_len;
    end
    for (int e = 0; e < 2; e++) begin
      if (xl_valid[e] && xl_err[e]) begin
        id_end_r[xl_id[e]] <= 1'b1;
      end
    end
  end

  // longest wait of a backlogged function: a turn change and six cycles a
  // pop, one pop a byte of the others' quanta
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      bound[f] = SERVICE_SLACK;
      for (int g = 0; g < FUNCS; g++) begin
        if (g != f) begin
          bound[f] += 2 + 6 * 32'(i_quantum[g]);
        end
      end
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_func
    logic served;

    assign served = state == 3'd2 && !drain && 32'(pop_func) == f;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wait_r[f] <= '0;
      end else begin
        // drains of functions in reset come first and are not counted
        if (served || !nonempty[f] || |i_func_rst) begin
          wait_r[f] <= '0;
        end else if (!stalled) begin
          wait_r[f] <= wait_r[f] + 1'b1;
        end
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[f] <= bound[f])
    else
      $error("tb_ocn_props_dma: function %0d waited %0d cycles, bound %0d", f, wait_r[f], bound[f]);
  end

  // wait with charges, cuts and resets: drains and the watched function's
  // own debt do not count, and a hand-back adds at most a chunk less one byte
  // per chunk out
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      bound3[f] = SERVICE_SLACK;
      for (int g = 0; g < FUNCS; g++) begin
        if (g != f) begin
          bound3[f] += 2 + 6 * (32'(i_quantum[g]) + (CHUNK_MAX - 1) * DIR_IDS);
        end
      end
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_func3
    logic served;

    assign served = state == 3'd2 && !drain && 32'(pop_func) == f;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wait3_r[f] <= '0;
      end else if (served || !nonempty[f] || i_func_rst[f]) begin
        wait3_r[f] <= '0;
      end else if (!stalled && !draining && !deficit[f][DEFICIT_W-1]) begin
        wait3_r[f] <= wait3_r[f] + 1'b1;
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait3_r[f] <= bound3[f])
    else
      $error(
          "tb_ocn_props_dma: function %0d waited %0d cycles with resets and charges, bound %0d",
          f,
          wait3_r[f],
          bound3[f]
      );
  end

  // assumptions of the three-function service proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_take |-> id_free_valid && charge.func == id_func_r[id_free_id]
      && $signed(
      charge.amount
  ) >= -$signed(
      {1'b0, id_refund_r[id_free_id]}
  ))
  else
    $error(
        "tb_ocn_props_dma: charge of %0d for function %0d not with its chunk",
        charge.amount,
        charge.func
    );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xl_valid[1] && xl_cut |-> xl_len != '0 && xl_len < id_len_r[xl_id[1]])
  else $error("tb_ocn_props_dma: chunk cut to %0d bytes", xl_len);

  // assumptions of the service proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n) intake |-> !live_r[i_in.tag])
  else $error("tb_ocn_props_dma: transfer of tag %0d taken while still live", i_in.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xl_valid[0] |-> id_phase_r[xl_id[0]] == 2'd1)
  else $error("tb_ocn_props_dma: translation end of a chunk id not out");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xl_valid[1] |-> id_phase_r[xl_id[1]] == 2'd1)
  else $error("tb_ocn_props_dma: translation end of a chunk id not out");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      id_free_valid |-> id_phase_r[id_free_id] == 2'd2)
  else $error("tb_ocn_props_dma: chunk id freed before its translation ended");

  // a transfer taken in reset is drained
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cut_valid && cut_ready |-> !reset_taken_r[cut.tag])
  else $error("tb_ocn_props_dma: chunk cut from tag %0d, taken while in reset", cut.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      term_take && reset_taken_r[term.tag] |-> term.code == XD_ABORT)
  else
    $error(
        "tb_ocn_props_dma: tag %0d, taken while in reset, ended with code %0d", term.tag, term.code
    );
endmodule

bind ocn_dma_sched tb_ocn_props_dma #(
    .FUNCS(FUNCS)
) u_props_dma (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_func_rst   (i_func_rst),
    .i_quantum    (i_quantum),
    .intake       (intake),
    .i_in         (i_in),
    .cut_valid    (o_cut_valid),
    .cut_ready    (i_cut_ready),
    .cut          (o_cut),
    .xl_valid     (i_xl_valid),
    .xl_id        (i_xl_id),
    .xl_err       (i_xl_err),
    .id_free_valid(i_id_free_valid),
    .id_free_id   (i_id_free_id),
    .term_take    (term_fire),
    .term         (o_term),
    .state        (state_r),
    .drain        (drain_r),
    .pop_func     (pop_f_r),
    .cut_fire     (cut_fire),
    .nonempty     (nonempty_r),
    .drain_valid  (drain_valid),
    .deficit      (deficit_r),
    .xl_cut       (i_xl_cut),
    .xl_len       (i_xl_len),
    .charge_take  (charge_take),
    .charge       (i_charge)
);
