module ocn_fetch_arb_list_store
  import ocn_pkg::*;
  import ocn_fetch_arb_pkg::*;
#(
    parameter int SLOTS = NUM_QSLOT,
    parameter int ENDS_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // SQ metadata, written at create
    input  logic     i_meta_rd_en,
    input  qidx_t    i_meta_rd_addr,
    output sq_meta_t o_meta,
    input  logic     i_meta_wr_en,
    input  qidx_t    i_meta_wr_addr,
    input  sq_meta_t i_meta_wr_data,

    // SQ ready word
    input  logic     i_word_rd_en,
    input  qidx_t    i_word_rd_addr,
    output sq_word_t o_word,
    input  logic     i_word_wr_en,
    input  qidx_t    i_word_wr_addr,
    input  sq_word_t i_word_wr_data,

    // next and previous links, read together
    input  logic  i_link_rd_en,
    input  qidx_t i_link_rd_addr,
    output qidx_t o_next,
    output qidx_t o_prev,
    input  logic  i_next_wr_en,
    input  qidx_t i_next_wr_addr,
    input  qidx_t i_next_wr_data,
    input  logic  i_prev_wr_en,
    input  qidx_t i_prev_wr_addr,
    input  qidx_t i_prev_wr_data,

    // list ends, one word per function and list
    input  logic                                i_ends_rd_en,
    input  logic       [$clog2(ENDS_DEPTH)-1:0] i_ends_rd_addr,
    output list_ends_t                          o_ends,
    input  logic                                i_ends_wr_en,
    input  logic       [$clog2(ENDS_DEPTH)-1:0] i_ends_wr_addr,
    input  list_ends_t                          i_ends_wr_data
);

  localparam int META_W = $bits(sq_meta_t);
  localparam int WORD_W = $bits(sq_word_t);
  localparam int ENDS_W = $bits(list_ends_t);
  localparam int ENDS_ADDR_W = $clog2(ENDS_DEPTH);

  typedef logic [ENDS_ADDR_W-1:0] ends_addr_t;

  logic       [META_W-1:0] meta_rd_data;
  logic       [WORD_W-1:0] word_rd_data;

  // link writes and their forwarding
  qidx_t                   link_rd_addr_r;
  qidx_t                   next_rd_data;
  qidx_t                   prev_rd_data;
  logic                    next_pend_en_r;
  qidx_t                   next_pend_addr_r;
  qidx_t                   next_pend_data_r;
  logic                    prev_pend_en_r;
  qidx_t                   prev_pend_addr_r;
  qidx_t                   prev_pend_data_r;
  logic                    next_last_en_r;
  qidx_t                   next_last_addr_r;
  qidx_t                   next_last_data_r;
  logic                    prev_last_en_r;
  qidx_t                   prev_last_addr_r;
  qidx_t                   prev_last_data_r;

  // list end forwarding
  ends_addr_t              ends_rd_addr_r;
  logic       [ENDS_W-1:0] ends_rd_data;
  logic                    ends_last_en_r;
  ends_addr_t              ends_last_addr_r;
  list_ends_t              ends_last_data_r;

  // metadata and ready word
  // These two are forwarded by the caller, which also holds the valid flags.
  ocn_ram_1r1w #(
      .WIDTH(META_W),
      .DEPTH(SLOTS)
  ) u_meta (
      .i_clk    (i_clk),
      .i_wr_en  (i_meta_wr_en),
      .i_wr_addr(i_meta_wr_addr),
      .i_wr_data(i_meta_wr_data),
      .i_rd_en  (i_meta_rd_en),
      .i_rd_addr(i_meta_rd_addr),
      .o_rd_data(meta_rd_data)
  );

  assign o_meta = sq_meta_t'(meta_rd_data);

  ocn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(SLOTS)
  ) u_word (
      .i_clk    (i_clk),
      .i_wr_en  (i_word_wr_en),
      .i_wr_addr(i_word_wr_addr),
      .i_wr_data(i_word_wr_data),
      .i_rd_en  (i_word_rd_en),
      .i_rd_addr(i_word_rd_addr),
      .o_rd_data(word_rd_data)
  );

  assign o_word = sq_word_t'(word_rd_data);

  // link rams
  // The next and previous link writes are registered and made a cycle late,
  // because their address is a list end picked late in the write stage and
  // drives the row and lane mask pins of every macro bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_pend_en_r <= 1'b0;
      prev_pend_en_r <= 1'b0;
      next_last_en_r <= 1'b0;
      prev_last_en_r <= 1'b0;
    end else begin
      next_pend_en_r <= i_next_wr_en;
      prev_pend_en_r <= i_prev_wr_en;
      next_last_en_r <= next_pend_en_r;
      prev_last_en_r <= prev_pend_en_r;
    end
  end

  always_ff @(posedge i_clk) begin
    next_pend_addr_r <= i_next_wr_addr;
    next_pend_data_r <= i_next_wr_data;
    prev_pend_addr_r <= i_prev_wr_addr;
    prev_pend_data_r <= i_prev_wr_data;
    next_last_addr_r <= next_pend_addr_r;
    next_last_data_r <= next_pend_data_r;
    prev_last_addr_r <= prev_pend_addr_r;
    prev_last_data_r <= prev_pend_data_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_link_rd_en) begin
      link_rd_addr_r <= i_link_rd_addr;
    end
  end

  ocn_ram_1r1w #(
      .WIDTH(QIDX_W),
      .DEPTH(SLOTS)
  ) u_next (
      .i_clk    (i_clk),
      .i_wr_en  (next_pend_en_r),
      .i_wr_addr(next_pend_addr_r),
      .i_wr_data(next_pend_data_r),
      .i_rd_en  (i_link_rd_en),
      .i_rd_addr(i_link_rd_addr),
      .o_rd_data(next_rd_data)
  );

  ocn_ram_1r1w #(
      .WIDTH(QIDX_W),
      .DEPTH(SLOTS)
  ) u_prev (
      .i_clk    (i_clk),
      .i_wr_en  (prev_pend_en_r),
      .i_wr_addr(prev_pend_addr_r),
      .i_wr_data(prev_pend_data_r),
      .i_rd_en  (i_link_rd_en),
      .i_rd_addr(i_link_rd_addr),
      .o_rd_data(prev_rd_data)
  );

  // A link is used the cycle after its read, so the write made in the read
  // cycle and the pending write made now are both replayed over it.
  always_comb begin
    if (next_pend_en_r && next_pend_addr_r == link_rd_addr_r) begin
      o_next = next_pend_data_r;
    end else if (next_last_en_r && next_last_addr_r == link_rd_addr_r) begin
      o_next = next_last_data_r;
    end else begin
      o_next = next_rd_data;
    end
  end

  always_comb begin
    if (prev_pend_en_r && prev_pend_addr_r == link_rd_addr_r) begin
      o_prev = prev_pend_data_r;
    end else if (prev_last_en_r && prev_last_addr_r == link_rd_addr_r) begin
      o_prev = prev_last_data_r;
    end else begin
      o_prev = prev_rd_data;
    end
  end

  // list end ram
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_last_en_r <= 1'b0;
    end else begin
      ends_last_en_r <= i_ends_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    ends_last_addr_r <= i_ends_wr_addr;
    ends_last_data_r <= i_ends_wr_data;
  end

  always_ff @(posedge i_clk) begin
    if (i_ends_rd_en) begin
      ends_rd_addr_r <= i_ends_rd_addr;
    end
  end

  ocn_ram_1r1w #(
      .WIDTH(ENDS_W),
      .DEPTH(ENDS_DEPTH)
  ) u_ends (
      .i_clk    (i_clk),
      .i_wr_en  (i_ends_wr_en),
      .i_wr_addr(i_ends_wr_addr),
      .i_wr_data(i_ends_wr_data),
      .i_rd_en  (i_ends_rd_en),
      .i_rd_addr(i_ends_rd_addr),
      .o_rd_data(ends_rd_data)
  );

  // the write made in the read cycle is replayed over the word read
  assign o_ends = (ends_last_en_r && ends_last_addr_r == ends_rd_addr_r) ? ends_last_data_r :
      list_ends_t'(ends_rd_data);

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_rd_en |-> i_word_rd_addr < QIDX_W'(SLOTS))
  else $error("ocn_fetch_arb_list_store: ready word read out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_rd_en |-> i_link_rd_addr < QIDX_W'(SLOTS))
  else $error("ocn_fetch_arb_list_store: link read out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_next_wr_en |-> i_next_wr_addr < QIDX_W'(SLOTS) && i_next_wr_data < QIDX_W'(SLOTS))
  else $error("ocn_fetch_arb_list_store: next link out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prev_wr_en |-> i_prev_wr_addr < QIDX_W'(SLOTS) && i_prev_wr_data < QIDX_W'(SLOTS))
  else $error("ocn_fetch_arb_list_store: previous link out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ends_wr_en |->
      i_ends_wr_data.head < QIDX_W'(SLOTS) && i_ends_wr_data.tail < QIDX_W'(SLOTS))
  else $error("ocn_fetch_arb_list_store: list end out of range");
`endif

endmodule
