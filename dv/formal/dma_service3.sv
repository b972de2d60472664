module fv_dma_service3
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
#(
    parameter int FUNCS = 3,
    parameter int QUANTUM_MAX = 1,
    parameter int LEN_MAX = 2,
    // chunks out at once
    parameter int CHUNKS_OUT = 1,
    parameter int SLACK = 8
) (
    input logic i_clk,

    input logic  i_in_valid,
    input xfer_t i_in,

    input logic i_cut_ready,

    input logic  [1:0] i_xl_valid,
    input lid_t        i_xl_id0,
    input lid_t        i_xl_id1,
    input logic  [1:0] i_xl_err,
    input clen_t       i_xl_len,

    input logic i_xl_cut,
    input logic i_id_free_valid,
    input lid_t i_id_free_id,
    input logic i_charge_valid,
    input logic signed [CHARGE_W-1:0] i_charge_amount,
    input logic [FUNCS-1:0] i_func_rst,

    input logic  [FUNCS-1:0][1:0] i_quantum_seed,
    input func_t                  i_watch_seed,

    input logic i_term_ready
);

  typedef enum logic [1:0] {
    ID_IDLE,
    ID_OUT,
    ID_DONE
  } id_phase_e;

  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // quanta and the watched function, taken in the reset cycle and held
  logic [FUNCS-1:0][1:0] quantum_r;
  func_t watch_r;
  quantum_t quantum[FUNCS];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      quantum_r <= i_quantum_seed;
      watch_r   <= i_watch_seed;
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_quantum
    assign quantum[f] = quantum_t'(quantum_r[f]);
  end

  logic in_ready;
  logic cut_valid;
  cut_t cut;
  logic xl_done;
  logic charge_ready;
  logic term_valid;
  term_t term;
  dchunk_t ct_rd_data;
  err_kind_e err_q_kind;
  lid_t xl_id[2];
  charge_t charge;
  logic charge_take;

  assign xl_id[0] = i_xl_id0;
  assign xl_id[1] = i_xl_id1;

  ocn_dma_sched #(
      .FUNCS(FUNCS),
      .DIR  (DIR_H2B)
  ) dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_func_rst      (i_func_rst),
      .i_quantum       (quantum),
      .i_in_valid      (i_in_valid),
      .o_in_ready      (in_ready),
      .i_in            (i_in),
      .o_cut_valid     (cut_valid),
      .i_cut_ready     (i_cut_ready),
      .o_cut           (cut),
      .i_xl_valid      (i_xl_valid),
      .i_xl_id         (xl_id),
      .i_xl_err        (i_xl_err),
      .i_xl_cut        (i_xl_cut),
      .i_xl_len        (i_xl_len),
      .o_xl_done       (xl_done),
      .i_ct_rd_en      (1'b0),
      .i_ct_rd_id      ('0),
      .o_ct_rd_data    (ct_rd_data),
      .i_id_free_valid (i_id_free_valid),
      .i_id_free_id    (i_id_free_id),
      .i_charge_valid  (i_charge_valid),
      .o_charge_ready  (charge_ready),
      .i_charge        (charge),
      .o_term_valid    (term_valid),
      .i_term_ready    (i_term_ready),
      .o_term          (term),
      .i_err_q_valid   (1'b0),
      .i_err_q_tag     ('0),
      .o_err_q_kind    (err_q_kind),
      .i_err_mark_valid(1'b0),
      .i_err_mark_tag  ('0),
      .i_err_mark_kind (EK_NONE)
  );

  // transfers and chunk ids as the data mover and tag pool see them
  logic [NUM_TAG-1:0] live_r;
  id_phase_e id_phase_r[DIR_IDS];
  tag_t id_tag_r[DIR_IDS];
  logic [DIR_IDS-1:0] id_end_r;
  func_t id_func_r[DIR_IDS];
  clen_t id_len_r[DIR_IDS];
  clen_t id_refund_r[DIR_IDS];
  logic [$clog2(DIR_IDS+1)-1:0] ids_out;
  logic intake;
  logic cut_take;
  lid_t cut_id;
  logic term_take;

  // the pipe front charges a chunk when it frees its id
  assign charge.func = id_func_r[i_id_free_id];
  assign charge.amount = i_charge_amount;
  assign charge_take = i_charge_valid && charge_ready;

  assign intake = i_in_valid && in_ready;
  assign cut_take = cut_valid && i_cut_ready;
  assign cut_id = lid_t'(cut.id);
  assign term_take = term_valid && i_term_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      live_r <= '0;
      for (int i = 0; i < DIR_IDS; i++) begin
        id_phase_r[i] <= ID_IDLE;
      end
    end else begin
      if (i_id_free_valid && id_end_r[i_id_free_id]) begin
        live_r[id_tag_r[i_id_free_id]] <= 1'b0;
      end
      if (term_take) begin
        live_r[term.tag] <= 1'b0;
      end
      if (intake) begin
        live_r[i_in.tag] <= 1'b1;
      end
      if (i_id_free_valid) begin
        id_phase_r[i_id_free_id] <= ID_IDLE;
      end
      for (int e = 0; e < 2; e++) begin
        if (i_xl_valid[e]) begin
          id_phase_r[xl_id[e]] <= ID_DONE;
        end
      end
      if (cut_take) begin
        id_phase_r[cut_id] <= ID_OUT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cut_take) begin
      id_tag_r[cut_id] <= cut.tag;
      id_end_r[cut_id] <= cut.last;
      id_func_r[cut_id] <= cut.func;
      id_len_r[cut_id] <= cut.length;
      id_refund_r[cut_id] <= '0;
    end
    if (i_xl_valid[1] && i_xl_cut) begin
      id_refund_r[xl_id[1]] <= id_len_r[xl_id[1]] - i_xl_len;
    end
    for (int e = 0; e < 2; e++) begin
      if (i_xl_valid[e] && i_xl_err[e]) begin
        id_end_r[xl_id[e]] <= 1'b1;
      end
    end
  end

  // wait of the watched function, in cycles the scheduler is not held by its
  // outputs and drains no function in reset, while the watched function owes
  // no bytes
  logic [7:0] wait_r;
  logic [7:0] bound;
  logic waiting;
  logic served;
  logic stalled;
  logic draining;

  assign waiting  = dut.nonempty_r[watch_r] && !i_func_rst[watch_r];
  // scheduler states by value: idle 0, issue 2, cut 6, terminate 7
  assign served   = dut.state_r == 3'd2 && !dut.drain_r && dut.pop_f_r == watch_r;
  assign stalled  = (dut.state_r == 3'd6 && !dut.cut_fire) || (dut.state_r == 3'd7 && !term_take);
  assign draining = (dut.state_r == 3'd0) ? dut.drain_valid : dut.drain_r;

  always_comb begin
    bound = 8'(SLACK);
    for (int g = 0; g < FUNCS; g++) begin
      if (g != 32'(watch_r)) begin
        bound += 8'(2 + 6 * (32'(quantum_r[g]) + (LEN_MAX - 1) * CHUNKS_OUT));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || served || !waiting) begin
      wait_r <= '0;
    end else if (!stalled && !draining && !dut.deficit_r[watch_r][DEFICIT_W-1] && wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  always_comb begin
    ids_out = '0;
    for (int i = 0; i < DIR_IDS; i++) begin
      if (id_phase_r[i] != ID_IDLE) ids_out += 1'b1;
    end
  end

  // environment
  always_comb begin
    if (rst_n) begin
      assume (32'(watch_r) < FUNCS);
      for (int f = 0; f < FUNCS; f++) begin
        assume (quantum_r[f] != '0 && 32'(quantum_r[f]) <= QUANTUM_MAX);
      end
      if (i_in_valid) begin
        assume (32'(i_in.func) < FUNCS);
        assume (!live_r[i_in.tag]);
        assume (i_in.dir == DIR_H2B);
        assume (i_in.length != '0 && i_in.length <= xlen_t'(LEN_MAX));
        assume (!i_in.pi_en);
      end
      if (i_cut_ready) begin
        assume (32'(ids_out) < CHUNKS_OUT);
      end
      if (i_xl_valid[1] && i_xl_cut) begin
        assume (i_xl_len != '0 && i_xl_len < id_len_r[xl_id[1]]);
      end
      if (i_charge_valid) begin
        assume (i_id_free_valid && charge_ready);
        assume (i_charge_amount >= -$signed({1'b0, id_refund_r[i_id_free_id]}));
      end
      for (int e = 0; e < 2; e++) begin
        if (i_xl_valid[e]) begin
          assume (id_phase_r[xl_id[e]] == ID_OUT);
        end
      end
      assume (!(i_xl_valid == 2'b11 && i_xl_id0 == i_xl_id1));
      if (i_id_free_valid) begin
        assume (id_phase_r[i_id_free_id] == ID_DONE);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (wait_r <= bound);
      cover (charge_take && i_charge_amount < 0);
      cover (served && wait_r > 8'd16);
    end
  end

  // a transfer taken in reset, a drain pop in reset, a chunk cut short and a
  // charge of every function
  for (genvar f = 0; f < FUNCS; f++) begin : g_cover
    always_comb begin
      if (rst_n) begin
        cover (intake && i_func_rst[f] && 32'(i_in.func) == f);
        cover (dut.state_r == 3'd2 && dut.drain_r && 32'(dut.pop_f_r) == f);
        cover (dut.cut_wr && 32'(dut.t3_desc_r.func) == f);
        cover (charge_take && 32'(charge.func) == f);
      end
    end
  end

endmodule
