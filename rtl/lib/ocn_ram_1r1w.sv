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

  // macro choice
  // Candidates are the platform's register files (128x64, 64x64, 32x46). Words
  // narrower than half a macro row are folded into one row and written through
  // the bit mask, so deep narrow arrays do not waste a macro per few bits.
  function automatic int macro_depth(input int kind);
    return kind == 0 ? 128 : kind == 1 ? 64 : 32;
  endfunction

  function automatic int macro_width(input int kind);
    return kind == 2 ? 46 : 64;
  endfunction

  function automatic int fold_of(input int kind);
    int fold = 1;
    while (2 * fold * WIDTH <= macro_width(kind)) fold = 2 * fold;
    return fold;
  endfunction

  function automatic int macro_count(input int kind);
    int fold = fold_of(kind);
    int slices = (fold * WIDTH + macro_width(kind) - 1) / macro_width(kind);
    int rows = (DEPTH + fold - 1) / fold;
    return slices * ((rows + macro_depth(kind) - 1) / macro_depth(kind));
  endfunction

  function automatic int best_kind();
    int best = 0;
    for (int kind = 1; kind < 3; kind++) begin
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
    localparam int FOLD = fold_of(KIND);
    localparam int FOLD_W = FOLD > 1 ? $clog2(FOLD) : 1;
    localparam int SLICES = (FOLD * WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + FOLD - 1) / FOLD;
    localparam int BANKS = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
    localparam int ROW_BITS = SLICES * MACRO_WIDTH;
    localparam int GROUP_BANKS = 8;
    localparam int GROUPS = (BANKS + GROUP_BANKS - 1) / GROUP_BANKS;
    localparam bit GATE_DATA = FOLD > 1 || GROUPS > 1;

    logic [      FOLD_W-1:0] wr_lane;
    logic [      FOLD_W-1:0] rd_lane;
    logic [      BANK_W-1:0] wr_bank;
    logic [      BANK_W-1:0] rd_bank;
    logic [MACRO_ADDR_W-1:0] wr_row;
    logic [MACRO_ADDR_W-1:0] rd_row;
    logic [    ROW_BITS-1:0] row_data;
    logic [    ROW_BITS-1:0] row_mask;
    logic [    ROW_BITS-1:0] group_data[GROUPS];
    logic [    ROW_BITS-1:0] bank_data [ BANKS];
    logic [      FOLD_W-1:0] rd_lane_r;
    logic [      BANK_W-1:0] rd_bank_r;

    // address split
    // The word index is lane, then row within a macro, then bank.
    always_comb begin
      int wr_index;
      int rd_index;
      wr_index = int'(i_wr_addr);
      rd_index = int'(i_rd_addr);
      wr_lane  = FOLD_W'(wr_index % FOLD);
      rd_lane  = FOLD_W'(rd_index % FOLD);
      wr_row   = MACRO_ADDR_W'((wr_index / FOLD) % MACRO_DEPTH);
      rd_row   = MACRO_ADDR_W'((rd_index / FOLD) % MACRO_DEPTH);
      wr_bank  = BANK_W'(wr_index / (FOLD * MACRO_DEPTH));
      rd_bank  = BANK_W'(rd_index / (FOLD * MACRO_DEPTH));
    end

    // write lanes
    always_comb begin
      row_data = '0;
      row_mask = '0;
      for (int lane = 0; lane < FOLD; lane++) begin
        row_data[lane*WIDTH+:WIDTH] = i_wr_data;
        if (FOLD == 1 || int'(wr_lane) == lane) begin
          row_mask[lane*WIDTH+:WIDTH] = '1;
        end
      end
    end

    // Every 8 banks get their own copy of each lane, gated by the lane and the
    // bank group, so that no data net loads more than 8 macros.
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic sel;

      assign sel = i_wr_en && int'(wr_bank) >= group * GROUP_BANKS &&
          int'(wr_bank) < (group + 1) * GROUP_BANKS;
      assign group_data[group] = GATE_DATA ? row_data & row_mask & {ROW_BITS{sel}} : row_data;
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                    wr_sel;
      logic                    rd_sel;
      logic [MACRO_ADDR_W-1:0] bank_wr_row;
      logic [MACRO_ADDR_W-1:0] bank_rd_row;
      logic [    ROW_BITS-1:0] bank_mask;

      assign wr_sel = i_wr_en && int'(wr_bank) == bank;
      assign rd_sel = i_rd_en && int'(rd_bank) == bank;

      // Each bank gets its own rows and lane mask, gated by its select,
      // because nets into macro pins get no buffers before placement. A macro
      // ignores them while it is not selected.
      assign bank_wr_row = wr_row & {MACRO_ADDR_W{wr_sel}};
      assign bank_rd_row = rd_row & {MACRO_ADDR_W{rd_sel}};
      assign bank_mask = (FOLD > 1) ? row_mask & {ROW_BITS{wr_sel}} : row_mask;

      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        localparam int LOW = slice * MACRO_WIDTH;

        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_sel),
              .raddr_in (bank_rd_row),
              .rdata_out(bank_data[bank][LOW+:MACRO_WIDTH]),
              .wen_in   (wr_sel),
              .waddr_in (bank_wr_row),
              .wdata_in (group_data[bank/GROUP_BANKS][LOW+:MACRO_WIDTH]),
              .wmask_in (bank_mask[LOW+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_sel),
              .raddr_in (bank_rd_row),
              .rdata_out(bank_data[bank][LOW+:MACRO_WIDTH]),
              .wen_in   (wr_sel),
              .waddr_in (bank_wr_row),
              .wdata_in (group_data[bank/GROUP_BANKS][LOW+:MACRO_WIDTH]),
              .wmask_in (bank_mask[LOW+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_sel),
              .raddr_in (bank_rd_row),
              .rdata_out(bank_data[bank][LOW+:MACRO_WIDTH]),
              .wen_in   (wr_sel),
              .waddr_in (bank_wr_row),
              .wdata_in (group_data[bank/GROUP_BANKS][LOW+:MACRO_WIDTH]),
              .wmask_in (bank_mask[LOW+:MACRO_WIDTH])
          );
        end
      end
    end

    // read select
    // Banks that were not read hold their last word, so the bank and lane of
    // the last read are kept and select the output until the next read.
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_bank_r <= rd_bank;
        rd_lane_r <= rd_lane;
      end
    end

    assign o_rd_data = bank_data[rd_bank_r][int'(rd_lane_r)*WIDTH+:WIDTH];
  end else begin : g_flop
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
