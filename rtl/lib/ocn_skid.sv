module ocn_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_in_valid,
    output logic             o_in_ready,
    input  logic [WIDTH-1:0] i_in_data,
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [WIDTH-1:0] o_out_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic             running_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             push;
  logic             pop;

  assign o_in_ready = running_r && !skid_valid_r;
  assign o_out_valid = out_valid_r;
  assign o_out_data = out_data_r;

  assign push = i_in_valid && o_in_ready;
  assign pop = out_valid_r && i_out_ready;

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // valid flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (!out_valid_r || pop) begin
        out_valid_r  <= skid_valid_r || push;
        skid_valid_r <= 1'b0;
      end else if (push) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  // data registers
  always_ff @(posedge i_clk) begin
    if (!out_valid_r || pop) begin
      if (skid_valid_r) begin
        out_data_r <= skid_data_r;
      end else if (push) begin
        out_data_r <= i_in_data;
      end
    end
    if (push) begin
      skid_data_r <= i_in_data;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r)
  else $error("ocn_skid: skid entry without output entry");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !skid_valid_r)
  else $error("ocn_skid: push while full");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_data
  ))
  else $error("ocn_skid: output changed while stalled");
  assert property (@(posedge i_clk) !i_rst_n |=> !o_in_ready)
  else $error("ocn_skid: ready in reset");
`endif

endmodule
