`timescale 1ns / 1ps

module tb_ocn_props_tag
  import ocn_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         o_free_tag_valid,
    input logic         i_free_tag_ready,
    input tag_t         o_free_tag,
    input logic         i_tag_alloc_valid,
    input logic         o_tag_alloc_ready,
    input tag_alloc_t   i_tag_alloc,
    input logic         o_xfer_valid,
    input logic         i_xfer_ready,
    input xfer_t        o_xfer,
    input logic         i_xfer_end_valid,
    input logic         o_xfer_end_ready,
    input xfer_end_t    i_xfer_end,
    input logic         o_cpl_req_valid,
    input logic         i_cpl_req_ready,
    input cpl_req_t     o_cpl_req,
    input logic         i_cpl_release_valid,
    input logic         o_cpl_release_ready,
    input cpl_release_t i_cpl_release
);

  logic free_take;
  logic alloc_take;
  logic xfer_take;
  logic end_take;
  logic cpl_take;
  logic release_take;

  assign free_take = o_free_tag_valid && i_free_tag_ready;
  assign alloc_take = i_tag_alloc_valid && o_tag_alloc_ready;
  assign xfer_take = o_xfer_valid && i_xfer_ready;
  assign end_take = i_xfer_end_valid && o_xfer_end_ready;
  assign cpl_take = o_cpl_req_valid && i_cpl_req_ready;
  assign release_take = i_cpl_release_valid && o_cpl_release_ready;

  // tags with the parser, transfers with the data mover, completions with
  // the completion engine
  logic [NUM_TAG-1:0] taken_r;
  logic [NUM_TAG-1:0] moving_r;
  logic [NUM_TAG-1:0] completing_r;
  tag_t               order_r      [NUM_TAG];
  int                 order_wr_r;
  int                 order_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r      <= '0;
      moving_r     <= '0;
      completing_r <= '0;
      order_wr_r   <= 0;
      order_rd_r   <= 0;
    end else begin
      if (free_take) begin
        taken_r[o_free_tag] <= 1'b1;
        order_r[order_wr_r%NUM_TAG] <= o_free_tag;
        order_wr_r <= order_wr_r + 1;
      end
      if (alloc_take) order_rd_r <= order_rd_r + 1;
      if (alloc_take) taken_r[i_tag_alloc.tag] <= 1'b0;
      if (xfer_take) moving_r[o_xfer.tag] <= 1'b1;
      if (end_take) moving_r[i_xfer_end.tag] <= 1'b0;
      if (cpl_take) completing_r[o_cpl_req.tag] <= 1'b1;
      if (release_take) completing_r[i_cpl_release.tag] <= 1'b0;
    end
  end

  // environment of the proof
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_take |-> taken_r[i_tag_alloc.tag])
  else $error("tb_ocn_props_tag: allocation of a tag the free list did not hand out");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_take |-> order_rd_r != order_wr_r && i_tag_alloc.tag == order_r[order_rd_r%NUM_TAG])
  else $error("tb_ocn_props_tag: tags allocated out of the order the free list handed them out");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_take && alloc_take |-> i_tag_alloc.tag != o_free_tag)
  else $error("tb_ocn_props_tag: tag allocated in the cycle it was handed out");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_take |-> moving_r[i_xfer_end.tag])
  else $error("tb_ocn_props_tag: transfer end for a tag without a transfer");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_take |-> completing_r[i_cpl_release.tag])
  else $error("tb_ocn_props_tag: release of a tag without a completion request");

  // no completion request while a transfer of the tag is with the data
  // mover, and no transfer handed out once the completion request is
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_req_valid |-> !moving_r[o_cpl_req.tag])
  else $error("tb_ocn_props_tag: completion request while its transfer moves data");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xfer_valid |-> !completing_r[o_xfer.tag])
  else $error("tb_ocn_props_tag: transfer handed out after its completion request");

endmodule

bind ocn_tag_pool tb_ocn_props_tag u_props_tag (.*);
