module ocn_dma_bsplit
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_job_valid,
    output logic   o_job_ready,
    input  baddr_t i_job_addr,
    input  clen_t  i_job_length,
    input  logic   i_job_marker,

    output logic   o_valid,
    input  logic   i_ready,
    output baddr_t o_addr,
    output bytes_t o_bytes,
    output logic   o_last
);

  logic   first_r;
  baddr_t addr_r;
  clen_t  left_r;
  clen_t  left;
  logic   fire;

  assign o_valid = i_job_valid;
  assign o_addr = first_r ? i_job_addr : addr_r;
  assign left = first_r ? i_job_length : left_r;
  assign o_bytes = i_job_marker ? '0 : burst_bytes(o_addr[8:0], left);
  assign o_last = i_job_marker || clen_t'(o_bytes) == left;
  assign fire = o_valid && i_ready;
  assign o_job_ready = fire && o_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
    end else if (fire) begin
      first_r <= o_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      addr_r <= o_addr + baddr_t'(o_bytes);
      left_r <= left - clen_t'(o_bytes);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid |-> i_job_marker || i_job_length != '0)
  else $error("ocn_dma_bsplit: empty buffer job");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_job_marker |-> {1'b0, o_addr[8:0]} + o_bytes <= 10'd512)
  else $error("ocn_dma_bsplit: buffer burst crosses 512 bytes");
`endif

endmodule
