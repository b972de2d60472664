module ocn_ram_1rw #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input  logic                                         i_clk,
    input  logic                                         i_en,
    input  logic                                         i_wr,
    input  logic [(DEPTH > 1 ? $clog2(DEPTH) : 1) - 1:0] i_addr,
    input  logic [                            WIDTH-1:0] i_wr_data,
    output logic [                            WIDTH-1:0] o_rd_data
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Behavioural model. Arrays over 4,096 bits are mapped to the platform's
  // single-port SRAM macros by the layout flow, so keep this body a plain array.
  logic [WIDTH-1:0] mem[DEPTH];

  // a write leaves the read register alone
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_wr) begin
        mem[i_addr] <= i_wr_data;
      end else begin
        o_rd_data <= mem[i_addr];
      end
    end
  end

`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDR_W) begin : g_range
    // Enables are random until the caller has seen its first reset edge, so
    // the checks start one edge late.
    bit check_en;
    initial check_en = 1'b0;
    always @(posedge i_clk) check_en <= 1'b1;

    assert property (@(posedge i_clk) disable iff (!check_en) i_en |-> i_addr < ADDR_W'(DEPTH))
    else $error("ocn_ram_1rw: address out of range");
  end
`endif

endmodule
