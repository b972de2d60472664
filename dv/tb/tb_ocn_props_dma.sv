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
    input logic [FUNCS-1:0] nonempty
);

  logic [NUM_TAG-1:0] live_r;
  logic [1:0] id_phase_r[DIR_IDS];
  tag_t id_tag_r[DIR_IDS];
  logic [DIR_IDS-1:0] id_end_r;
  logic [31:0] wait_r[FUNCS];
  logic [31:0] bound[FUNCS];
  logic stalled;
  lid_t cut_id;

  assign cut_id  = lid_t'(cut.id);
  assign stalled = (state == 3'd6 && !cut_fire) || (state == 3'd7 && !term_take);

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

  // assumptions of the service proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      intake |-> !i_func_rst[i_in.func] && !live_r[i_in.tag])
  else $error("tb_ocn_props_dma: transfer of tag %0d taken while in reset or still live", i_in.tag);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xl_valid[0] |-> id_phase_r[xl_id[0]] == 2'd1)
  else $error("tb_ocn_props_dma: translation end of a chunk id not out");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xl_valid[1] |-> id_phase_r[xl_id[1]] == 2'd1)
  else $error("tb_ocn_props_dma: translation end of a chunk id not out");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      id_free_valid |-> id_phase_r[id_free_id] == 2'd2)
  else $error("tb_ocn_props_dma: chunk id freed before its translation ended");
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
    .nonempty     (nonempty_r)
);
