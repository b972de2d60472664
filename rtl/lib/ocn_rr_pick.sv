module ocn_rr_pick #(
    parameter int N = 8
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic [                        N-1:0] i_req,
    input  logic                                 i_advance,
    output logic                                 o_valid,
    output logic [                        N-1:0] o_grant,
    output logic [(N > 1 ? $clog2(N) : 1) - 1:0] o_index
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  // Requests at or above the pointer are thermometer coded in prio_mask_r.
  // An all-zero mask means the pointer is at 0.
  logic [  N-1:0] prio_mask_r;
  logic [2*N-1:0] wide_req;
  logic [2*N-1:0] wide_first;
  logic [  N-1:0] grant_above;

  // Lowest set bit of {req, req & mask} by a log-depth prefix OR, so the
  // grant path stays short at N = 64.
  function automatic logic [2*N-1:0] prefix_or_wide(logic [2*N-1:0] bits);
    logic [2*N-1:0] acc;
    acc = bits;
    for (int level = 0; level < $clog2(2 * N); level++) begin
      acc = acc | (acc << (1 << level));
    end
    return acc;
  endfunction

  function automatic logic [N-1:0] prefix_or(logic [N-1:0] bits);
    logic [N-1:0] acc;
    acc = bits;
    for (int level = 0; level < $clog2(N); level++) begin
      acc = acc | (acc << (1 << level));
    end
    return acc;
  endfunction

  assign wide_req = {i_req, i_req & prio_mask_r};
  assign wide_first = wide_req & ~(prefix_or_wide(wide_req) << 1);

  assign o_grant = wide_first[N-1:0] | wide_first[2*N-1:N];
  assign o_valid = |i_req;

  // one-hot to index, one OR tree per bit
  for (genvar bit_pos = 0; bit_pos < INDEX_W; bit_pos++) begin : g_index
    logic [N-1:0] select;
    for (genvar req = 0; req < N; req++) begin : g_select
      assign select[req] = ((req >> bit_pos) % 2) == 1;
    end
    assign o_index[bit_pos] = |(o_grant & select);
  end

  // the pointer moves to just past the grant
  // a concatenation, because a shift by one is out of range at N = 1
  assign grant_above = N'({prefix_or(o_grant), 1'b0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_mask_r <= '0;
    end else if (i_advance && o_valid) begin
      prio_mask_r <= grant_above;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("ocn_rr_pick: grant not one-hot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("ocn_rr_pick: grant without request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_grant != '0))
  else $error("ocn_rr_pick: valid does not match grant");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_valid)
  else $error("ocn_rr_pick: advance without request");
`endif

endmodule
