module ocn_fetch_arb_cfg
  import ocn_pkg::*;
  import ocn_fetch_arb_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // control requests
    input  logic     i_ctl_valid,
    output logic     o_ctl_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // arg1 and the upper half of arg0 carry nothing for these operations
    input  ctl_req_t i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_ctl_rsp_valid,
    input  logic     i_ctl_rsp_ready,
    output ctl_rsp_t o_ctl_rsp,

    // settings
    output arb_cfg_t [FUNCS-1:0] o_cfg,
    output tag_cnt_t             o_ovf_pool,
    output logic                 o_settle
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int IO_POOL = NUM_TAG - ADMIN_TAGS * FUNCS;

  // the overflow sum needs this long to see a new partition
  localparam int SETTLE = 8;

  typedef enum logic [1:0] {
    CS_IDLE = 2'd0,
    CS_APPLY = 2'd1,
    CS_RESPOND = 2'd2
  } ctl_state_e;

  ctl_state_e               state_r;
  logic                     running_r;
  ctl_op_e                  req_op_r;
  func_t                    req_func_r;
  logic       [       15:0] req_index_r;
  logic       [       31:0] req_arg_r;
  ctl_rc_e                  rc_r;
  arb_cfg_t   [  FUNCS-1:0] cfg_r;
  tag_cnt_t                 res_sum_r;
  tag_cnt_t                 ovf_pool_r;
  logic       [        3:0] settle_r;

  logic       [ FIDX_W-1:0] func_index;
  logic                     func_ok;
  tag_cnt_t                 new_res;
  tag_cnt_t                 new_cap;
  logic       [TAG_LIM_W:0] new_sum;
  tag_lim_t                 new_tag_limit;
  logic       [       15:0] new_quantum;
  slot_cnt_t                new_limit;
  ctl_rc_e                  rc;
  logic                     write_en;
  arb_cfg_t                 old_cfg;
  arb_cfg_t                 write_cfg;

  assign func_index = req_func_r[FIDX_W-1:0];
  assign func_ok = 32'(req_func_r) < FUNCS;
  assign new_res = req_arg_r[12:0];
  assign new_cap = req_arg_r[28:16];
  assign new_sum = (TAG_LIM_W + 1)'(res_sum_r) - (TAG_LIM_W + 1)'(cfg_r[func_index].tag_res) +
      (TAG_LIM_W + 1)'(new_res);
  assign new_tag_limit = tag_lim_t'(new_res) + tag_lim_t'(new_cap);
  assign new_quantum = req_arg_r[15:0];
  assign new_limit = req_arg_r[5:0];

  // checks of the request
  always_comb begin
    rc = CR_INVALID;
    case (req_op_r)
      CTL_TAG_PART: begin
        if (func_ok && new_sum <= (TAG_LIM_W + 1)'(IO_POOL)) begin
          rc = CR_OK;
        end
      end
      CTL_FETCH_WEIGHT: begin
        if (func_ok && new_quantum != '0) begin
          rc = CR_OK;
        end
      end
      CTL_ARB: begin
        if (func_ok) begin
          rc = CR_OK;
        end
      end
      CTL_FETCH_LIMIT: begin
        if (func_ok && new_limit != '0 && new_limit <= slot_cnt_t'(FETCH_RD_SLOTS)) begin
          rc = CR_OK;
        end
      end
      default: ;
    endcase
  end

  assign write_en = rc == CR_OK;

  // new settings of the request's function
  // Built in one assignment, because the coverage build of Verilator 5.052
  // can drop the upper word of a wide struct filled field by field.
  assign old_cfg = cfg_r[func_index];
  assign write_cfg = '{
          tag_res: (req_op_r == CTL_TAG_PART) ? new_res : old_cfg.tag_res,
          tag_limit: (req_op_r == CTL_TAG_PART) ? new_tag_limit : old_cfg.tag_limit,
          quantum: (req_op_r == CTL_FETCH_WEIGHT) ? new_quantum : old_cfg.quantum,
          ab: (req_op_r == CTL_ARB) ? req_arg_r[2:0] : old_cfg.ab,
          hpw: (req_op_r == CTL_ARB) ? req_arg_r[31:24] : old_cfg.hpw,
          mpw: (req_op_r == CTL_ARB) ? req_arg_r[23:16] : old_cfg.mpw,
          lpw: (req_op_r == CTL_ARB) ? req_arg_r[15:8] : old_cfg.lpw,
          fetch_limit: (req_op_r == CTL_FETCH_LIMIT) ? new_limit : old_cfg.fetch_limit
      };

  // request sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CS_IDLE;
    end else begin
      case (state_r)
        CS_IDLE: begin
          if (i_ctl_valid && o_ctl_ready) begin
            state_r <= CS_APPLY;
          end
        end
        CS_APPLY: state_r <= CS_RESPOND;
        default: begin
          if (i_ctl_rsp_ready) begin
            state_r <= CS_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ctl_valid && o_ctl_ready) begin
      req_op_r <= i_ctl.op;
      req_func_r <= i_ctl.func;
      req_index_r <= i_ctl.index;
      req_arg_r <= i_ctl.arg0[31:0];
    end
    if (state_r == CS_APPLY) begin
      rc_r <= rc;
    end
  end

  // settings, defaults from hardware reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        cfg_r[f] <= '{
            tag_res: '0,
            tag_limit: tag_lim_t'(IO_POOL),
            quantum: 16'd1,
            ab: 3'd0,
            hpw: 8'd0,
            mpw: 8'd0,
            lpw: 8'd0,
            fetch_limit: slot_cnt_t'(DEF_FETCH_LIMIT)
        };
      end
      res_sum_r  <= '0;
      ovf_pool_r <= tag_cnt_t'(IO_POOL);
      settle_r   <= '0;
    end else begin
      if (state_r == CS_APPLY && write_en) begin
        cfg_r[func_index] <= write_cfg;
      end
      if (state_r == CS_APPLY && write_en && req_op_r == CTL_TAG_PART) begin
        res_sum_r  <= tag_cnt_t'(new_sum);
        ovf_pool_r <= tag_cnt_t'((TAG_LIM_W + 1)'(IO_POOL) - new_sum);
        settle_r   <= 4'(SETTLE);
      end else if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end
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

  assign o_ctl_ready = running_r && state_r == CS_IDLE;
  assign o_ctl_rsp_valid = state_r == CS_RESPOND;
  assign o_ctl_rsp = '{op: req_op_r, func: req_func_r, index: req_index_r, rc: rc_r, data: '0};
  assign o_cfg = cfg_r;
  assign o_ovf_pool = ovf_pool_r;
  assign o_settle = settle_r != '0;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl_rsp_valid && !i_ctl_rsp_ready |=> o_ctl_rsp_valid && $stable(
      o_ctl_rsp
  ))
  else $error("ocn_fetch_arb_cfg: response changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_sum_r <= tag_cnt_t'(IO_POOL))
  else $error("ocn_fetch_arb_cfg: reservations exceed the I/O tag pool");
`endif

endmodule
