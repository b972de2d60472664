module tb_lib_ram_1r1w_harness #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int CYCLES = 20_000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model         [DEPTH];
  bit                written       [DEPTH];
  bit                expect_known;
  logic [ WIDTH-1:0] expect_data;
  int                cycle;
  int                reads_checked;
  int                collisions;
  int                errors;

  ocn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      bits = (bits << 32) | (WIDTH + 32)'($urandom);
    end
    return WIDTH'(bits);
  endfunction

  task automatic fail(string what);
    if (errors == 0) begin
      $display("%m: cycle %0d: %s", cycle, what);
    end
    errors++;
  endtask

  initial begin
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    expect_known = 1'b0;
    cycle = 0;
    reads_checked = 0;
    collisions = 0;
    errors = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
  end

  assign o_done   = cycle >= CYCLES;
  assign o_errors = errors;

  always @(posedge i_clk) begin
    logic [ADDR_W-1:0] shared_addr;
    cycle <= cycle + 1;

    // read data holds from the cycle after a read until the next read
    if (expect_known) begin
      if (rd_data !== expect_data) begin
        fail($sformatf("read data %h, expected %h", rd_data, expect_data));
      end
      reads_checked <= reads_checked + 1;
    end

    // a read of the word being written sees the old contents
    if (rd_en) begin
      expect_known <= written[rd_addr];
      expect_data  <= model[rd_addr];
      if (wr_en && wr_addr == rd_addr && written[rd_addr]) begin
        collisions <= collisions + 1;
      end
    end
    if (wr_en) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
    end

    // next access
    wr_en   <= $urandom_range(99) < 60;
    wr_addr <= ADDR_W'($urandom_range(DEPTH - 1));
    wr_data <= random_word();
    rd_en   <= $urandom_range(99) < 50;
    rd_addr <= ADDR_W'($urandom_range(DEPTH - 1));
    if ($urandom_range(3) == 0) begin
      shared_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_addr <= shared_addr;
      rd_addr <= shared_addr;
    end

    if (cycle == CYCLES - 1 && (reads_checked < CYCLES / 4 || collisions < CYCLES / 100)) begin
      fail($sformatf("only %0d checks and %0d collisions", reads_checked, collisions));
    end
  end

endmodule
