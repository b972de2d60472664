module ocn_tag_free
  import ocn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // tags handed to the parser
    output logic o_free_tag_valid,
    input  logic i_free_tag_ready,
    output tag_t o_free_tag,

    // released tags
    input logic i_push_valid,
    input tag_t i_push_tag
);

  localparam int NEXT_W = TAG_W + 1;
  localparam int COUNT_W = $clog2(NUM_TAG + 1);

  logic [ NEXT_W-1:0] next_r;
  logic               fresh;
  logic               running_r;
  logic               take;
  logic               recycled_valid;
  logic               recycled_ready;
  logic               recycled_in_ready;
  tag_t               recycled_tag;
  logic [COUNT_W-1:0] recycled_count;

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // counter first, then the recycled list, and nothing offered in reset
  assign fresh = !next_r[TAG_W];
  assign o_free_tag_valid = running_r && (fresh || recycled_valid);
  assign o_free_tag = fresh ? next_r[TAG_W-1:0] : recycled_tag;
  assign take = o_free_tag_valid && i_free_tag_ready;
  assign recycled_ready = take && !fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
    end else if (take && fresh) begin
      next_r <= next_r + 1'b1;
    end
  end

  ocn_fifo_ram #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAG)
  ) u_recycled (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_push_valid),
      .o_in_ready (recycled_in_ready),
      .i_in_data  (i_push_tag),
      .o_out_valid(recycled_valid),
      .i_out_ready(recycled_ready),
      .o_out_data (recycled_tag),
      .o_count    (recycled_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> recycled_in_ready)
  else $error("ocn_tag_free: recycled list overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) NEXT_W'(recycled_count) <= next_r)
  else $error("ocn_tag_free: more tags recycled than handed out");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_tag_valid && !i_free_tag_ready |=> o_free_tag_valid && $stable(
      o_free_tag
  ))
  else $error("ocn_tag_free: free tag changed while stalled");
  assert property (@(posedge i_clk) !i_rst_n |=> !o_free_tag_valid)
  else $error("ocn_tag_free: free tag offered in reset");
`endif

endmodule
