module ocn_cpl_sent
  import ocn_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // CQEs decided, in write order
    input logic  i_push_valid,
    input qidx_t i_push_cq,
    input qptr_t i_push_slot,

    // CQE beats taken on the host W channel, in the same order
    input logic i_sent,

    output logic [$clog2(DEPTH+1)-1:0] o_count,

    // oldest CQE of one CQ still waiting for its W beat
    input  qidx_t i_find_cq,
    output logic  o_find_hit,
    output qptr_t o_find_slot
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    qidx_t cq;
    qptr_t slot;
  } entry_t;

  // entry 0 is the oldest, so the search is a priority pick from the bottom
  entry_t               entry_r    [DEPTH];
  logic   [COUNT_W-1:0] count_r;
  logic   [COUNT_W-1:0] push_index;
  logic   [  DEPTH-1:0] match;
  logic                 pop;

  assign pop = i_sent && count_r != '0;
  assign push_index = count_r - COUNT_W'(pop);
  assign o_count = count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(i_push_valid) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (pop && i + 1 < DEPTH) begin
        entry_r[i] <= entry_r[(i+1)%DEPTH];
      end
      if (i_push_valid && push_index == COUNT_W'(i)) begin
        entry_r[i].cq   <= i_push_cq;
        entry_r[i].slot <= i_push_slot;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      match[i] = COUNT_W'(i) < count_r && entry_r[i].cq == i_find_cq;
    end
    o_find_hit  = match != '0;
    o_find_slot = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (match[i]) begin
        o_find_slot = entry_r[i].slot;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sent |-> count_r != '0)
  else $error("ocn_cpl_sent: CQE beat sent that was never decided");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_valid |-> 32'(count_r) - 32'(pop) < DEPTH)
  else $error("ocn_cpl_sent: queue overflow");
`endif

endmodule
