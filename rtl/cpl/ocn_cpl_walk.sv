module ocn_cpl_walk
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC,
    parameter int MAX_CHAINS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // reset flush of a function's park lists
    input  logic  i_cpl_flush_valid,
    output logic  o_cpl_flush_ready,
    input  func_t i_cpl_flush,
    output logic  o_cpl_flush_done_valid,
    output func_t o_cpl_flush_done,

    // one flush operation per CQ of the function
    output logic  o_op_valid,
    output qidx_t o_op_cq,
    input  logic  i_op_take,
    input  logic  i_op_in_flight,

    // chains started and ended at the decision stage, by function index
    input logic                                       i_chain_up,
    input logic                                       i_chain_down,
    input logic [(FUNCS > 1 ? $clog2(FUNCS) : 1)-1:0] i_chain_fidx,

    input func_res_t [FUNCS-1:0] i_func_res
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int COUNT_W = $clog2(MAX_CHAINS + 1);

  typedef enum logic [1:0] {
    FW_IDLE  = 2'd0,
    FW_RANGE = 2'd1,
    FW_WALK  = 2'd2,
    FW_WAIT  = 2'd3
  } walk_state_e;

  walk_state_e               walk_r;
  logic                      running_r;
  func_t                     func_r;
  qidx_t                     cq_r;
  qidx_t                     end_r;
  logic                      admin_r;
  logic                      done_r;
  logic        [COUNT_W-1:0] chains_r  [FUNCS];
  logic        [ QIDX_W-1:0] io_count;
  logic        [ FIDX_W-1:0] fidx;

  assign fidx = FIDX_W'(func_r);
  assign io_count = QIDX_W'(i_func_res[fidx].qcount);

  // chains per function, so the flush knows when the function's last one ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        chains_r[f] <= '0;
      end
    end else if (i_chain_up) begin
      chains_r[i_chain_fidx] <= chains_r[i_chain_fidx] + 1'b1;
    end else if (i_chain_down) begin
      chains_r[i_chain_fidx] <= chains_r[i_chain_fidx] - 1'b1;
    end
  end

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // the function's I/O CQs, then its admin CQ
  assign o_cpl_flush_ready = running_r && walk_r == FW_IDLE;
  assign o_op_valid = walk_r == FW_WALK;
  assign o_op_cq = cq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= FW_IDLE;
      done_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      unique case (walk_r)
        FW_IDLE: begin
          if (i_cpl_flush_valid && o_cpl_flush_ready) begin
            walk_r <= FW_RANGE;
          end
        end
        FW_RANGE: walk_r <= FW_WALK;
        FW_WALK: begin
          if (i_op_take && admin_r) begin
            walk_r <= FW_WAIT;
          end
        end
        FW_WAIT: begin
          if (!i_op_in_flight && chains_r[fidx] == '0) begin
            walk_r <= FW_IDLE;
            done_r <= 1'b1;
          end
        end
        default:  walk_r <= FW_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cpl_flush_valid && o_cpl_flush_ready) begin
      func_r <= i_cpl_flush;
    end
    if (walk_r == FW_RANGE) begin
      cq_r <= (io_count == '0) ? admin_qidx(func_r) : qidx_t'(i_func_res[fidx].qbase);
      end_r <= qidx_t'(i_func_res[fidx].qbase) + io_count;
      admin_r <= io_count == '0;
    end else if (walk_r == FW_WALK && i_op_take && !admin_r) begin
      if (cq_r + 1'b1 == end_r) begin
        cq_r <= admin_qidx(func_r);
        admin_r <= 1'b1;
      end else begin
        cq_r <= cq_r + 1'b1;
      end
    end
  end

  assign o_cpl_flush_done_valid = done_r;
  assign o_cpl_flush_done = func_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_take |-> o_op_valid)
  else $error("ocn_cpl_walk: flush operation taken while none offered");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_chain_up && i_chain_down))
  else $error("ocn_cpl_walk: chain started and ended in one operation");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chain_down |-> chains_r[i_chain_fidx] != '0)
  else $error("ocn_cpl_walk: chain count underflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpl_flush_valid && o_cpl_flush_ready |-> 32'(i_cpl_flush) < FUNCS)
  else $error("ocn_cpl_walk: flush for an unknown function");
`endif

endmodule
