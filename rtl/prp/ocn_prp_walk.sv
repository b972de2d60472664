module ocn_prp_walk
  import ocn_pkg::*;
  import ocn_prp_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [FUNCS-1:0] i_func_rst,

    input  logic  i_walk_valid,
    output logic  o_walk_ready,
    input  slot_t i_walk_slot,

    output slot_t      o_view_slot,
    input  slot_walk_t i_view,

    output logic      o_upd_valid,
    output walk_upd_t o_upd,

    output logic  o_requeue_valid,
    input  logic  i_requeue_ready,
    output slot_t o_requeue_slot,

    output logic     o_werr_valid,
    input  logic     i_werr_ready,
    output slot_t    o_werr_slot,
    output prp_err_e o_werr_kind,

    output logic      o_prp_list_rd_valid,
    input  logic      i_prp_list_rd_ready,
    output host_req_t o_prp_list_rd,

    input  logic     i_prp_list_rdata_valid,
    output logic     o_prp_list_rdata_ready,
    input  rd_beat_t i_prp_list_rdata,

    output slot_t       o_proc_view_slot,
    input  logic  [2:0] i_proc_mps,
    input  idx_t        i_proc_need_last,
    input  idx_t        i_proc_pos_index,

    output logic   o_chain_valid,
    output slot_t  o_chain_slot,
    output haddr_t o_chain_addr,

    output logic     o_done_valid,
    output slot_t    o_done_slot,
    output logic     o_done_continue,
    output logic     o_done_err,
    output prp_err_e o_done_err_kind,
    output idx_t     o_done_err_index,

    output logic   [       BANKS-1:0] o_ent_wr_en,
    output logic   [SLOT_W+ROW_W-1:0] o_ent_wr_addr[BANKS],
    output haddr_t                    o_ent_wr_data[BANKS]
);

  localparam int FUNC_IDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int OUT_W = $clog2(LIST_RD_PER_FUNC + 1);

  typedef enum logic [3:0] {
    WK_IDLE,
    WK_LOAD,
    WK_CHECK,
    WK_SLOTS,
    WK_SPLIT,
    WK_ROOM,
    WK_COUNT,
    WK_ISSUE,
    WK_REQUEUE,
    WK_ERROR
  } wk_state_e;

  wk_state_e state_r;
  wk_state_e state_nxt;
  slot_t slot_r;
  slot_walk_t view_r;
  prp_err_e err_kind_r;

  // walk step values, one stage each
  poff_t off_r;
  idx_t remain_r;
  idx_t skip_r;
  idx_t next_r;
  idx_t slots_r;
  idx_t data_here_r;
  poff_t start_r;
  idx_t keep_r;
  logic need_chain_r;
  idx_t room_r;
  idx_t cap_r;
  logic [6:0] to_boundary_r;
  logic [4:0] count_r;

  logic [OUT_W-1:0] outstanding_r[FUNCS];
  logic [FUNC_IDX_W-1:0] view_func;
  logic func_full;

  // list read
  poff_t read_off;
  blen_t read_len;
  logic issue;
  logic [7:0] beat_span;
  poff_t window_end;
  logic [4:0] count_min;
  idx_t index_base;
  logic [FUNCS-1:0] out_up;
  logic [FUNCS-1:0] out_down;

  // tracking
  logic trk_in_ready;
  logic trk_out_valid;
  logic trk_out_ready;
  list_track_t trk_in;
  list_track_t trk_out;

  // beat processing
  logic beat;
  logic beat_last;
  logic [2:0] beat_cnt_r;
  idx_t index_r;
  logic [4:0] left_r;
  logic err_r;
  logic [1:0] qword_lo;
  logic [4:0] left_now;
  logic [2:0] here;
  haddr_t chain_val_r;
  haddr_t beat_qword[4];

  // done stage
  logic fin_valid_r;
  slot_t fin_slot_r;
  logic fin_chain_r;
  logic fin_err_r;
  haddr_t fin_addr_r;
  idx_t fin_index_r;
  logic [FUNC_IDX_W-1:0] fin_func_r;
  logic fin_bad_chain;

  assign view_func = FUNC_IDX_W'(view_r.func);

  // low and top bits of the read window arithmetic
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{beat_span[4:0], read_off[POFF_W-1], window_end[POFF_W-1]};
  /* verilator lint_on UNUSEDSIGNAL */
  assign func_full   = outstanding_r[view_func] >= OUT_W'(LIST_RD_PER_FUNC);

  // walker
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      WK_IDLE: if (i_walk_valid && trk_in_ready) state_nxt = WK_LOAD;
      WK_LOAD: state_nxt = WK_CHECK;
      WK_CHECK: begin
        if (i_func_rst[view_func]) begin
          state_nxt = WK_ERROR;
        end else if (func_full) begin
          state_nxt = WK_REQUEUE;
        end else begin
          state_nxt = WK_SLOTS;
        end
      end
      WK_SLOTS: state_nxt = WK_SPLIT;
      WK_SPLIT: state_nxt = WK_ROOM;
      WK_ROOM: state_nxt = WK_COUNT;
      WK_COUNT: state_nxt = WK_ISSUE;
      WK_ISSUE: if (issue) state_nxt = WK_IDLE;
      WK_REQUEUE: if (i_requeue_ready) state_nxt = WK_IDLE;
      WK_ERROR: if (i_werr_ready) state_nxt = WK_IDLE;
      default: state_nxt = WK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WK_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_walk_ready = state_r == WK_IDLE && trk_in_ready;
  assign o_view_slot  = slot_r;

  always_ff @(posedge i_clk) begin
    unique case (state_r)
      WK_IDLE: begin
        slot_r <= i_walk_slot;
      end
      WK_LOAD: begin
        view_r <= i_view;
      end
      // offset in the list page, entries left, entries to skip
      WK_CHECK: begin
        off_r <= page_offset(view_r.pos_addr[POFF_W-2:0], view_r.mps);
        remain_r <= view_r.entries - view_r.pos_index;
        if (view_r.need_first > view_r.pos_index) begin
          skip_r <= view_r.need_first - view_r.pos_index;
          next_r <= view_r.need_first;
        end else begin
          skip_r <= '0;
          next_r <= view_r.pos_index;
        end
        err_kind_r <= PE_XFER;
      end
      WK_SLOTS: begin
        slots_r <= idx_t'((page_bytes(view_r.mps) - off_r) >> 3);
      end
      // the last slot of a page chains when more entries follow than it holds
      WK_SPLIT: begin
        data_here_r <= (remain_r > slots_r) ? slots_r - idx_t'(1) : remain_r;
        start_r <= off_r + poff_t'({skip_r, 3'b000});
        keep_r <= next_r - view_r.need_first;
      end
      WK_ROOM: begin
        need_chain_r <= skip_r >= data_here_r;
        room_r <= data_here_r - skip_r;
        cap_r <= idx_t'(WIN_ENTRIES) - keep_r;
        to_boundary_r <= 7'((10'd512 - {1'b0, start_r[8:0]}) >> 3);
      end
      WK_COUNT: begin
        count_r <= ({2'b00, count_min} > to_boundary_r) ? to_boundary_r[4:0] : count_min;
      end
      default: ;
    endcase
  end

  assign count_min = (cap_r < room_r) ? cap_r[4:0] : room_r[4:0];

  // read request

  assign read_off = need_chain_r ? page_bytes(view_r.mps) - poff_t'(8) : start_r;
  assign read_len = need_chain_r ? blen_t'(8) : blen_t'({count_r, 3'b000});
  assign o_prp_list_rd_valid = state_r == WK_ISSUE && trk_in_ready;
  assign o_prp_list_rd.addr = page_join(view_r.pos_addr, read_off[POFF_W-2:0], view_r.mps);
  assign o_prp_list_rd.length = read_len;
  assign o_prp_list_rd.func = view_r.func;
  assign issue = o_prp_list_rd_valid && i_prp_list_rd_ready;

  assign beat_span = 8'({3'b000, read_off[4:0]} + 8'(read_len) - 8'd1);
  always_comb begin
    trk_in = '0;
    trk_in.slot = slot_r;
    trk_in.chain = need_chain_r;
    trk_in.beats = beat_span[7:5] + 3'd1;
    trk_in.first_qword = read_off[4:3];
    trk_in.count = need_chain_r ? 5'd1 : count_r;
    trk_in.first_index = need_chain_r ? o_upd.pos_index : next_r;
    trk_in.func = view_r.func;
  end

  assign window_end  = start_r + poff_t'({count_r, 3'b000});

  // slot update at issue
  assign o_upd_valid = issue;
  always_comb begin
    o_upd = '0;
    o_upd.slot = slot_r;
    o_upd.chain = need_chain_r;
    if (need_chain_r) begin
      o_upd.pos_index = view_r.pos_index + data_here_r;
      o_upd.buf_base  = (data_here_r == '0) ? view_r.buf_base : view_r.pos_index + data_here_r;
      o_upd.pos_addr  = view_r.pos_addr;
    end else begin
      o_upd.pos_index = next_r + idx_t'(count_r);
      o_upd.buf_base  = view_r.need_first;
      o_upd.pos_addr  = page_join(view_r.pos_addr, window_end[POFF_W-2:0], view_r.mps);
    end
  end

  assign o_requeue_valid = state_r == WK_REQUEUE;
  assign o_requeue_slot = slot_r;
  assign o_werr_valid = state_r == WK_ERROR;
  assign o_werr_slot = slot_r;
  assign o_werr_kind = err_kind_r;

  ocn_fifo #(
      .WIDTH($bits(list_track_t)),
      .DEPTH(LIST_TRACK)
  ) u_track (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (issue),
      .o_in_ready (trk_in_ready),
      .i_in_data  (trk_in),
      .o_out_valid(trk_out_valid),
      .i_out_ready(trk_out_ready),
      .o_out_data (trk_out),
      .o_count    ()
  );

  // list data beats
  assign o_prp_list_rdata_ready = trk_out_valid;
  assign beat = i_prp_list_rdata_valid && trk_out_valid;
  assign beat_last = beat_cnt_r == trk_out.beats - 3'd1;
  assign trk_out_ready = beat && beat_last;

  assign qword_lo = (beat_cnt_r == '0) ? trk_out.first_qword : 2'd0;
  assign left_now = (beat_cnt_r == '0) ? trk_out.count : left_r;
  assign here = (left_now < 5'(3'd4 - {1'b0, qword_lo})) ? left_now[2:0] : 3'd4 - {1'b0, qword_lo};

  for (genvar q = 0; q < 4; q++) begin : g_qword
    assign beat_qword[q] = i_prp_list_rdata.data[64*q+:64];
  end

  // entry index j goes to bank j mod 4, row (j mod 16) / 4
  assign index_base = (beat_cnt_r == '0) ? trk_out.first_index : index_r;
  for (genvar b = 0; b < BANKS; b++) begin : g_write
    logic [1:0] delta;
    // the low bits select the bank, which the generate index gives
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROW_W+1:0] index;
    /* verilator lint_on UNUSEDSIGNAL */
    assign delta = 2'(b) - index_base[1:0];
    assign index = index_base[ROW_W+1:0] + (ROW_W + 2)'(delta);
    assign o_ent_wr_en[b] = beat && !trk_out.chain && {1'b0, delta} < here;
    assign o_ent_wr_addr[b] = {trk_out.slot, index[ROW_W+1:2]};
    assign o_ent_wr_data[b] = beat_qword[qword_lo+delta];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_cnt_r <= '0;
      err_r <= 1'b0;
    end else if (beat) begin
      beat_cnt_r <= beat_last ? '0 : beat_cnt_r + 3'd1;
      err_r <= beat_last ? 1'b0 : err_r || i_prp_list_rdata.err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      index_r <= index_base + idx_t'(here);
      left_r  <= left_now - 5'(here);
      if (beat_cnt_r == '0) begin
        chain_val_r <= beat_qword[trk_out.first_qword];
      end
    end
  end

  // done stage, one cycle behind the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_valid_r <= 1'b0;
    end else begin
      fin_valid_r <= trk_out_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trk_out_ready) begin
      fin_slot_r  <= trk_out.slot;
      fin_chain_r <= trk_out.chain;
      fin_err_r   <= err_r || i_prp_list_rdata.err;
      fin_addr_r  <= (beat_cnt_r == '0) ? beat_qword[trk_out.first_qword] : chain_val_r;
      fin_func_r  <= FUNC_IDX_W'(trk_out.func);
      fin_index_r <= trk_out.first_index;
    end
  end

  assign o_proc_view_slot = fin_slot_r;
  assign fin_bad_chain = page_offset(fin_addr_r[POFF_W-2:0], i_proc_mps) != '0;

  assign o_done_valid = fin_valid_r;
  assign o_done_slot = fin_slot_r;
  assign o_done_err = fin_err_r || (fin_chain_r && fin_bad_chain);
  assign o_done_err_kind = fin_err_r ? PE_XFER : PE_OFFSET;
  assign o_done_err_index = fin_index_r;
  assign o_done_continue = !o_done_err && (fin_chain_r || i_proc_need_last >= i_proc_pos_index);
  assign o_chain_valid = fin_valid_r && fin_chain_r && !o_done_err;
  assign o_chain_slot = fin_slot_r;
  assign o_chain_addr = fin_addr_r;

  // list reads outstanding per function
  for (genvar f = 0; f < FUNCS; f++) begin : g_out
    assign out_up[f]   = issue && view_func == FUNC_IDX_W'(f);
    assign out_down[f] = fin_valid_r && fin_func_r == FUNC_IDX_W'(f);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        outstanding_r[f] <= '0;
      end else if (out_up[f] && !out_down[f]) begin
        outstanding_r[f] <= outstanding_r[f] + OUT_W'(1);
      end else if (out_down[f] && !out_up[f]) begin
        outstanding_r[f] <= outstanding_r[f] - OUT_W'(1);
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prp_list_rd_valid && !i_prp_list_rd_ready |=> o_prp_list_rd_valid && $stable(
      o_prp_list_rd
  ))
  else $error("ocn_prp_walk: list read changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prp_list_rd_valid |-> o_prp_list_rd.length != '0 &&
      {1'b0, o_prp_list_rd.addr[8:0]} + 10'(o_prp_list_rd.length) <= 10'd512)
  else $error("ocn_prp_walk: list read crosses 512 bytes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == WK_ISSUE && !need_chain_r |-> count_r != '0)
  else $error("ocn_prp_walk: empty window");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat && beat_last |-> i_prp_list_rdata.last)
  else $error("ocn_prp_walk: burst length mismatch");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prp_list_rdata_valid |-> trk_out_valid)
  else $error("ocn_prp_walk: list data without a read");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trk_out_ready && !trk_out.chain |-> left_now == 5'(here))
  else $error("ocn_prp_walk: window entries left over");
`endif

endmodule
