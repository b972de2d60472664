module ocn_be_if
  import ocn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // i/o commands
    input  logic    i_be_cmd_valid,
    output logic    o_be_cmd_ready,
    input  be_cmd_t i_be_cmd,
    output logic    o_be_cmd_valid,
    input  logic    i_be_cmd_ready,
    output be_cmd_t o_be_cmd,
    output logic    o_io_pop_valid,

    // transfer requests and completions, transfer dones
    input  logic       i_be_xfer_valid,
    output logic       o_be_xfer_ready,
    input  xfer_msg_t  i_be_xfer,
    output logic       o_be_xfer_valid,
    input  logic       i_be_xfer_ready,
    output xfer_msg_t  o_be_xfer,
    input  logic       i_be_done_valid,
    output logic       o_be_done_ready,
    input  xfer_done_t i_be_done,
    output logic       o_be_done_valid,
    input  logic       i_be_done_ready,
    output xfer_done_t o_be_done
);

  logic io_pop_r;

  // command queue, which the fetch arbiter's credits size
  ocn_fifo_ram #(
      .WIDTH($bits(be_cmd_t)),
      .DEPTH(BE_CMD_DEPTH)
  ) u_cmd_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_be_cmd_valid),
      .o_in_ready (o_be_cmd_ready),
      .i_in_data  (i_be_cmd),
      .o_out_valid(o_be_cmd_valid),
      .i_out_ready(i_be_cmd_ready),
      .o_out_data (o_be_cmd),
      .o_count    ()
  );

  // Credits count commands only, so a flush marker leaving the queue returns none.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      io_pop_r <= 1'b0;
    end else begin
      io_pop_r <= o_be_cmd_valid && i_be_cmd_ready && o_be_cmd.kind == CM_CMD;
    end
  end

  assign o_io_pop_valid = io_pop_r;

  // transfers and dones
  ocn_skid #(
      .WIDTH($bits(xfer_msg_t))
  ) u_xfer_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_be_xfer_valid),
      .o_in_ready (o_be_xfer_ready),
      .i_in_data  (i_be_xfer),
      .o_out_valid(o_be_xfer_valid),
      .i_out_ready(i_be_xfer_ready),
      .o_out_data (o_be_xfer)
  );

  ocn_skid #(
      .WIDTH($bits(xfer_done_t))
  ) u_done_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_be_done_valid),
      .o_in_ready (o_be_done_ready),
      .i_in_data  (i_be_done),
      .o_out_valid(o_be_done_valid),
      .i_out_ready(i_be_done_ready),
      .o_out_data (o_be_done)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_be_cmd_valid && !i_be_cmd_ready |=> o_be_cmd_valid && $stable(
      o_be_cmd
  ))
  else $error("ocn_be_if: command changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_be_xfer_valid && !i_be_xfer_ready |=> o_be_xfer_valid && $stable(
      o_be_xfer
  ))
  else $error("ocn_be_if: transfer changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_be_done_valid && !i_be_done_ready |=> o_be_done_valid && $stable(
      o_be_done
  ))
  else $error("ocn_be_if: done changed while stalled");
`endif

endmodule
