module tb_lib_ram_1rw_harness #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int CYCLES = 20_000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              wr;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model             [DEPTH];
  bit                written           [DEPTH];
  bit                expect_known;
  logic [ WIDTH-1:0] expect_data;
  int                cycle;
  int                reads_checked;
  int                writes_after_read;
  int                errors;

  ocn_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_en     (en),
      .i_wr     (wr),
      .i_addr   (addr),
      .i_wr_data(wr_data),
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
    writes_after_read = 0;
    errors = 0;
    en = 1'b0;
    wr = 1'b0;
    addr = '0;
    wr_data = '0;
  end

  assign o_done   = cycle >= CYCLES;
  assign o_errors = errors;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;

    // read data holds from the cycle after a read until the next read
    if (expect_known) begin
      if (rd_data !== expect_data) begin
        fail($sformatf("read data %h, expected %h", rd_data, expect_data));
      end
      reads_checked <= reads_checked + 1;
    end

    // a write leaves the read data alone
    if (en && !wr) begin
      expect_known <= written[addr];
      expect_data  <= model[addr];
    end
    if (en && wr) begin
      model[addr]   <= wr_data;
      written[addr] <= 1'b1;
      if (expect_known) begin
        writes_after_read <= writes_after_read + 1;
      end
    end

    // next access, often to the same word
    en      <= $urandom_range(99) < 80;
    wr      <= $urandom_range(99) < 50;
    addr    <= $urandom_range(3) == 0 ? addr : ADDR_W'($urandom_range(DEPTH - 1));
    wr_data <= random_word();

    if (cycle == CYCLES - 1 && (reads_checked < CYCLES / 4 || writes_after_read < CYCLES / 10)) begin
      fail($sformatf("only %0d checks and %0d writes after a read", reads_checked, writes_after_read
           ));
    end
  end

endmodule
