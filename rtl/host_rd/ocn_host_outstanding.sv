module ocn_host_outstanding
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC,
    parameter int INCS = 1,
    parameter int DECS = 1,
    parameter int COUNT_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [INCS-1:0] i_inc_valid,
    input func_t [INCS-1:0] i_inc_func,
    input logic  [DECS-1:0] i_dec_valid,
    input func_t [DECS-1:0] i_dec_func,

    output logic [FUNCS-1:0] o_idle
);

  localparam int INC_SUM_W = $clog2(INCS + 1);
  localparam int DEC_SUM_W = $clog2(DECS + 1);

  logic [COUNT_W-1:0] count_r[FUNCS];
  logic [  FUNCS-1:0] idle_r;

  assign o_idle = idle_r;

  for (genvar func = 0; func < FUNCS; func++) begin : g_func
    logic [INC_SUM_W-1:0] inc_sum;
    logic [DEC_SUM_W-1:0] dec_sum;
    logic [  COUNT_W-1:0] count_nxt;

    // events of this function
    always_comb begin
      inc_sum = '0;
      for (int event_idx = 0; event_idx < INCS; event_idx++) begin
        if (i_inc_valid[event_idx] && i_inc_func[event_idx] == func_t'(func)) begin
          inc_sum = inc_sum + 1'b1;
        end
      end
      dec_sum = '0;
      for (int event_idx = 0; event_idx < DECS; event_idx++) begin
        if (i_dec_valid[event_idx] && i_dec_func[event_idx] == func_t'(func)) begin
          dec_sum = dec_sum + 1'b1;
        end
      end
    end

    assign count_nxt = count_r[func] + COUNT_W'(inc_sum) - COUNT_W'(dec_sum);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[func] <= '0;
        idle_r[func]  <= 1'b1;
      end else begin
        count_r[func] <= count_nxt;
        idle_r[func]  <= count_nxt == '0;
      end
    end

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {1'b0, count_r[func]} + (COUNT_W + 1)'(inc_sum) >= (COUNT_W + 1)'(dec_sum))
    else $error("ocn_host_outstanding: count underflow on function %0d", func);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {1'b0, count_r[func]} + (COUNT_W + 1)'(inc_sum) <= (COUNT_W + 1)'(2 ** COUNT_W - 1))
    else $error("ocn_host_outstanding: count overflow on function %0d", func);
`endif
  end

`ifndef SYNTHESIS
  for (genvar event_idx = 0; event_idx < INCS; event_idx++) begin : g_inc_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_inc_valid[event_idx] |-> int'(i_inc_func[event_idx]) < FUNCS)
    else $error("ocn_host_outstanding: function out of range");
  end
`endif

endmodule
