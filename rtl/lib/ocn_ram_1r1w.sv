module ocn_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input  logic                                         i_clk,
    input  logic                                         i_wr_en,
    input  logic [(DEPTH > 1 ? $clog2(DEPTH) : 1) - 1:0] i_wr_addr,
    input  logic [                            WIDTH-1:0] i_wr_data,
    input  logic                                         i_rd_en,
    input  logic [(DEPTH > 1 ? $clog2(DEPTH) : 1) - 1:0] i_rd_addr,
    output logic [                            WIDTH-1:0] o_rd_data
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Behavioural model. Arrays over 4,096 bits are mapped to the platform's
  // register-file macros by the layout flow, so keep this body a plain array.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= i_wr_data;
    end
  end

  // a read of the address being written returns the old word
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= mem[i_rd_addr];
    end
  end

`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDR_W) begin : g_range
    // Enables are random until the caller has seen its first reset edge, so
    // the checks start one edge late.
    bit check_en;
    initial check_en = 1'b0;
    always @(posedge i_clk) check_en <= 1'b1;

    assert property (@(posedge i_clk) disable iff (!check_en) i_wr_en |-> i_wr_addr < ADDR_W'(DEPTH))
    else $error("ocn_ram_1r1w: write address out of range");
    assert property (@(posedge i_clk) disable iff (!check_en) i_rd_en |-> i_rd_addr < ADDR_W'(DEPTH))
    else $error("ocn_ram_1r1w: read address out of range");
  end
`endif

endmodule
