module ocn_tag_ctx
  import ocn_pkg::*;
  import ocn_tag_pool_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // command context written at allocation
    input logic         i_ctx_wr_valid,
    input tag_t         i_ctx_wr_tag,
    input tag_cmd_ctx_t i_ctx_wr,

    // length and direction, written at allocation and when a transfer fixes them
    input logic                  i_len_wr_valid,
    input tag_t  [LEN_PARTS-1:0] i_len_wr_tag,
    input logic                  i_len_wr_known,
    input xdir_e                 i_len_wr_xdir,
    input xlen_t                 i_len_wr_host_len,

    // lookup for the data mover
    input  logic         i_cmd_ctx_rd_valid,
    input  tag_t         i_cmd_ctx_rd_tag,
    output tag_cmd_ctx_t o_cmd_ctx_rd_data
);

  typedef struct packed {
    logic  known;
    xdir_e xdir;
    xlen_t host_len;
  } len_word_t;

  localparam int LEN_W = $bits(len_word_t);

  tag_cmd_ctx_t ctx_word;
  len_word_t    len_wr_word;
  len_word_t    len_word;
  logic         rd_valid_r;
  tag_cmd_ctx_t rd_data_r;

  assign len_wr_word = '{
          known: i_len_wr_known,
          xdir: i_len_wr_xdir,
          host_len: i_len_wr_host_len
      };

  ocn_ram_1r1w #(
      .WIDTH($bits(tag_cmd_ctx_t)),
      .DEPTH(NUM_TAG)
  ) u_ctx_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_ctx_wr_valid),
      .i_wr_addr(i_ctx_wr_tag),
      .i_wr_data(i_ctx_wr),
      .i_rd_en  (i_cmd_ctx_rd_valid),
      .i_rd_addr(i_cmd_ctx_rd_tag),
      .o_rd_data(ctx_word)
  );

  // Commands that learn their length and direction from a transfer change
  // them after parse. The word is cut into four RAMs of at most 7 bits, each
  // written through its own copy of the tag, so that each folds eight tags
  // into a macro row and a lane of its write mask drives 28 macro pins.
  for (genvar part = 0; part < LEN_PARTS; part++) begin : g_len
    localparam int LOW = part * LEN_PART_W;
    localparam int WIDTH = (LEN_W - LOW < LEN_PART_W) ? LEN_W - LOW : LEN_PART_W;

    ocn_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(NUM_TAG)
    ) u_len_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_len_wr_valid),
        .i_wr_addr(i_len_wr_tag[part]),
        .i_wr_data(len_wr_word[LOW+:WIDTH]),
        .i_rd_en  (i_cmd_ctx_rd_valid),
        .i_rd_addr(i_cmd_ctx_rd_tag),
        .o_rd_data(len_word[LOW+:WIDTH])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_cmd_ctx_rd_valid;
    end
  end

  // merged lookup result, two cycles after the request
  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      rd_data_r <= ctx_word;
      rd_data_r.len_known <= len_word.known;
      rd_data_r.xdir <= len_word.xdir;
      rd_data_r.host_len <= len_word.host_len;
    end
  end

  assign o_cmd_ctx_rd_data = rd_data_r;

`ifndef SYNTHESIS
  // a lookup in the cycle that fixes the length would see the old length
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_ctx_rd_valid && i_len_wr_valid |-> i_cmd_ctx_rd_tag != i_len_wr_tag[0])
  else $error("ocn_tag_ctx: lookup of a tag whose length is being written");
`endif

endmodule
