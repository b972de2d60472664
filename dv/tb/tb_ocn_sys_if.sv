interface tb_ocn_sys_if (
    input logic clk
);
  import ocn_pkg::*;

  logic rst_n;
  logic [NUM_FUNC-1:0] msix_en;
  logic [NUM_FUNC-1:0] func_mask;

endinterface
