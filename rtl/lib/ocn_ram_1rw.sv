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

  // macro choice
  // Candidates are four of the platform's single-port SRAMs (256x32, 256x256,
  // 2048x39, 128x64). They have no write mask, so words are never folded.
  function automatic int macro_depth(input int kind);
    return kind == 2 ? 2048 : kind == 3 ? 128 : 256;
  endfunction

  function automatic int macro_width(input int kind);
    return kind == 0 ? 32 : kind == 1 ? 256 : kind == 2 ? 39 : 64;
  endfunction

  function automatic int macro_count(input int kind);
    int slices = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return slices * ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind));
  endfunction

  function automatic int best_kind();
    int best = 0;
    for (int kind = 1; kind < 4; kind++) begin
      if (macro_count(kind) < macro_count(best)) best = kind;
    end
    return best;
  endfunction

`ifdef OCN_RAM_MACROS
  // The read multiplexer of a flop array grows with its depth, so deep arrays
  // go to macros from a quarter of the flop limit.
  localparam int FLOP_BITS_MAX = 4096;
  localparam int DEEP_BITS_MAX = 1024;
  localparam int DEEP_DEPTH = 32;
  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_BITS_MAX ||
      (WIDTH * DEPTH > DEEP_BITS_MAX && DEPTH >= DEEP_DEPTH);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
    localparam int KIND = best_kind();
    localparam int MACRO_DEPTH = macro_depth(KIND);
    localparam int MACRO_WIDTH = macro_width(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
    localparam int ROW_BITS = SLICES * MACRO_WIDTH;

    logic [      BANK_W-1:0] bank;
    logic [MACRO_ADDR_W-1:0] row;
    logic [    ROW_BITS-1:0] row_data;
    logic [    ROW_BITS-1:0] bank_data [BANKS];
    logic [      BANK_W-1:0] rd_bank_r;

    assign bank = BANK_W'(int'(i_addr) / MACRO_DEPTH);
    assign row = MACRO_ADDR_W'(int'(i_addr) % MACRO_DEPTH);
    assign row_data = ROW_BITS'(i_wr_data);

    for (genvar index = 0; index < BANKS; index++) begin : g_bank
      logic                    sel;
      logic                    bank_wr;
      logic [MACRO_ADDR_W-1:0] bank_row;

      // per-bank copies gated by the select, so no unbuffered net loads every macro
      assign sel = i_en && int'(bank) == index;
      assign bank_wr = i_wr && sel;
      assign bank_row = row & {MACRO_ADDR_W{sel}};

      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        localparam int LOW = slice * MACRO_WIDTH;

        if (KIND == 0) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (sel),
              .we_in  (bank_wr),
              .addr_in(bank_row),
              .wd_in  (row_data[LOW+:MACRO_WIDTH]),
              .rd_out (bank_data[index][LOW+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (sel),
              .we_in  (bank_wr),
              .addr_in(bank_row),
              .wd_in  (row_data[LOW+:MACRO_WIDTH]),
              .rd_out (bank_data[index][LOW+:MACRO_WIDTH])
          );
        end else if (KIND == 2) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (sel),
              .we_in  (bank_wr),
              .addr_in(bank_row),
              .wd_in  (row_data[LOW+:MACRO_WIDTH]),
              .rd_out (bank_data[index][LOW+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (sel),
              .we_in  (bank_wr),
              .addr_in(bank_row),
              .wd_in  (row_data[LOW+:MACRO_WIDTH]),
              .rd_out (bank_data[index][LOW+:MACRO_WIDTH])
          );
        end
      end
    end

    // read select
    // A write leaves every macro output alone, so the bank of the last read
    // selects the output until the next read.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_wr) begin
        rd_bank_r <= bank;
      end
    end

    assign o_rd_data = bank_data[rd_bank_r][WIDTH-1:0];
  end else begin : g_flop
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
