module ocn_parse_abort
  import ocn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // one table operation per message leaving the check stage
    input logic  i_sqe,
    input logic  i_install,
    input logic  i_delete,
    input logic  i_flush,
    input func_t i_func,
    input qid_t  i_sqid,
    input cid_t  i_cid,
    input qidx_t i_qidx,
    input qptr_t i_pos,
    input qptr_t i_last,

    // sqe reached the abort step
    input logic i_hit_ok,

    // install outcomes decided before the table
    input logic i_invalid,
    input logic i_gone,
    input logic i_empty,

    output logic o_hit,
    output logic o_imm_busy,

    // responses
    output logic     o_rsp_valid,
    input  logic     i_rsp_ready,
    output ctl_rsp_t o_rsp
);

  localparam int N = ABORT_ENTRIES;
  localparam int IDX_W = $clog2(N);

  logic     [    N-1:0] valid_r;
  logic     [    N-1:0] pend_r;
  ctl_rc_e              rc_r           [N];
  func_t                func_r         [N];
  qid_t                 sqid_r         [N];
  cid_t                 cid_r          [N];
  qidx_t                qidx_r         [N];
  qptr_t                last_r         [N];

  logic     [    N-1:0] same_sq;
  logic     [    N-1:0] match;
  logic     [    N-1:0] passed;
  logic     [    N-1:0] same_func;
  logic     [    N-1:0] hit_retire;
  logic     [    N-1:0] miss_retire;
  logic     [    N-1:0] free;
  logic     [    N-1:0] free_first;
  logic     [    N-1:0] install_onehot;
  logic                 any_free;
  logic                 imm_needed;
  ctl_rc_e              imm_rc;

  logic                 imm_valid_r;
  ctl_rsp_t             imm_rsp_r;

  logic     [    N-1:0] pend_first;
  logic     [IDX_W-1:0] pend_index;

  // table compares
  for (genvar e = 0; e < N; e++) begin : g_cmp
    assign same_sq[e] = valid_r[e] && qidx_r[e] == i_qidx;
    assign match[e] = same_sq[e] && cid_r[e] == i_cid;
    assign passed[e] = same_sq[e] && last_r[e] == i_pos;
    assign same_func[e] = valid_r[e] && func_r[e] == i_func;
  end

  assign o_hit = i_hit_ok && (match != '0);

  // a matching command retires its entries as aborted, and the SQE just before
  // the recorded tail, a delete or a flush retires the others as not found
  always_comb begin
    hit_retire  = '0;
    miss_retire = '0;
    if (i_sqe) begin
      hit_retire  = i_hit_ok ? match : '0;
      miss_retire = passed & ~hit_retire;
    end else if (i_delete) begin
      miss_retire = same_sq;
    end else if (i_flush) begin
      miss_retire = same_func;
    end
  end

  // install
  assign free = ~valid_r & ~pend_r;
  assign any_free = free != '0;
  assign free_first = free & ~(free - 1'b1);

  always_comb begin
    imm_needed = 1'b0;
    imm_rc = CR_INVALID;
    install_onehot = '0;
    if (i_install) begin
      imm_needed = 1'b1;
      if (i_invalid) begin
        imm_rc = CR_INVALID;
      end else if (i_gone || i_empty) begin
        imm_rc = CR_NOT_FOUND;
      end else if (!any_free) begin
        imm_rc = CR_BUSY;
      end else begin
        imm_needed = 1'b0;
        install_onehot = free_first;
      end
    end
  end

  // response pick: the immediate answer, then the lowest retired entry
  assign pend_first = pend_r & ~(pend_r - 1'b1);

  always_comb begin
    pend_index = '0;
    for (int e = 0; e < N; e++) begin
      if (pend_first[e]) begin
        pend_index = IDX_W'(e);
      end
    end
  end

  assign o_rsp_valid = imm_valid_r || pend_r != '0;
  assign o_imm_busy  = imm_valid_r;

  always_comb begin
    if (imm_valid_r) begin
      o_rsp = imm_rsp_r;
    end else begin
      o_rsp = '{
          op: CTL_ABORT,
          func: func_r[pend_index],
          index: sqid_r[pend_index],
          rc: rc_r[pend_index],
          data: '0
      };
    end
  end

  // entry flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      pend_r  <= '0;
    end else begin
      valid_r <= (valid_r & ~hit_retire & ~miss_retire) | install_onehot;
      pend_r  <= pend_r | hit_retire | miss_retire;
      if (i_rsp_ready && !imm_valid_r) begin
        pend_r <= (pend_r & ~pend_first) | hit_retire | miss_retire;
      end
    end
  end

  for (genvar e = 0; e < N; e++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (install_onehot[e]) begin
        func_r[e] <= i_func;
        sqid_r[e] <= i_sqid;
        cid_r[e]  <= i_cid;
        qidx_r[e] <= i_qidx;
        last_r[e] <= i_last;
      end
      if (hit_retire[e]) begin
        rc_r[e] <= CR_ABORTED;
      end else if (miss_retire[e]) begin
        rc_r[e] <= CR_NOT_FOUND;
      end
    end
  end

  // immediate answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      imm_valid_r <= 1'b0;
    end else if (imm_needed) begin
      imm_valid_r <= 1'b1;
    end else if (i_rsp_ready) begin
      imm_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (imm_needed) begin
      imm_rsp_r <= '{op: CTL_ABORT, func: i_func, index: i_sqid, rc: imm_rc, data: '0};
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & pend_r) == '0)
  else $error("ocn_parse_abort: entry both active and answering");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) imm_needed |-> !imm_valid_r)
  else $error("ocn_parse_abort: immediate answer overwritten");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_sqe, i_install, i_delete, i_flush}
  ))
  else $error("ocn_parse_abort: two table operations at once");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_ready |-> o_rsp_valid)
  else $error("ocn_parse_abort: response taken while none pending");
`endif

endmodule
