module ocn_prp_gen
  import ocn_pkg::*;
  import ocn_prp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_gen_valid,
    output logic      o_gen_ready,
    input  chunk_id_t i_gen_chunk,

    output logic                              o_info_rd_en,
    output chunk_id_t                         o_info_rd_addr,
    input  logic      [$bits(prp_info_t)-1:0] i_info_rd_data,

    output slot_t    o_err_slot,
    input  logic     i_slot_err,
    input  prp_err_e i_slot_err_kind,
    input  idx_t     i_slot_err_index,

    output logic   [       BANKS-1:0] o_ent_rd_en,
    output logic   [SLOT_W+ROW_W-1:0] o_ent_rd_addr,
    input  haddr_t                    i_ent_rd_data[BANKS],

    output logic  o_done_valid,
    output slot_t o_done_slot,
    output logic  o_done_inval,

    output logic      o_prp_seg_valid,
    input  logic      i_prp_seg_ready,
    output host_seg_t o_prp_seg
);

  typedef enum logic [2:0] {
    GN_IDLE,
    GN_LOAD,
    GN_INIT,
    GN_STEP,
    GN_EMIT
  } gn_state_e;

  typedef enum logic [1:0] {
    SRC_PRP1,
    SRC_PRP2,
    SRC_LIST
  } gn_src_e;

  gn_state_e state_r;
  gn_state_e state_nxt;
  chunk_id_t chunk_r;
  prp_info_t info;
  prp_info_t info_r;
  logic [POFF_W-2:0] mask_r;
  pos_t pos_r;
  clen_t rem_r;
  idx_t page_r;
  poff_t space_r;
  clen_t seg_len_r;
  gn_src_e src_r;
  logic [1:0] bank_r;
  logic err_r;
  prp_err_e err_kind_r;
  idx_t err_index_r;
  logic err_here_r;
  idx_t entry;

  // only the bank and row bits of the entry index address the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{
    entry[IDX_W-1:ROW_W+2], info_r.pos, info_r.length, info_r.err, info_r.err_kind
  };
  /* verilator lint_on UNUSEDSIGNAL */

  haddr_t base;
  logic bad_offset;
  logic fail;
  logic seg_last;
  logic seg_push;
  logic seg_ready;
  host_seg_t seg;

  assign info = prp_info_t'(i_info_rd_data);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      GN_IDLE: if (i_gen_valid) state_nxt = GN_LOAD;
      GN_LOAD: state_nxt = GN_INIT;
      GN_INIT: state_nxt = GN_STEP;
      GN_STEP: state_nxt = GN_EMIT;
      GN_EMIT: if (seg_push) state_nxt = seg_last ? GN_IDLE : GN_STEP;
      default: state_nxt = GN_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= GN_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_gen_ready = state_r == GN_IDLE;
  assign o_info_rd_en = state_r == GN_IDLE && i_gen_valid;
  assign o_info_rd_addr = i_gen_chunk;
  assign o_err_slot = info.slot;

  assign entry = page_r - idx_t'(1);

  always_ff @(posedge i_clk) begin
    unique case (state_r)
      GN_IDLE: chunk_r <= i_gen_chunk;
      GN_LOAD: begin
        info_r <= info;
        mask_r <= page_mask(info.mps);
        pos_r <= info.pos;
        rem_r <= info.length;
        page_r <= idx_t'(info.pos >> (12 + info.mps));
        err_r <= info.err || (info.list && i_slot_err);
        err_kind_r <= info.err ? info.err_kind : i_slot_err_kind;
        err_index_r <= info.err ? '0 : i_slot_err_index;
      end
      GN_INIT: space_r <= page_bytes(info_r.mps) - page_offset(pos_r[POFF_W-2:0], info_r.mps);
      GN_STEP: begin
        seg_len_r <= (poff_t'(rem_r) < space_r) ? rem_r : clen_t'(space_r);
        bank_r <= entry[1:0];
        err_here_r <= err_r && page_r > err_index_r;
        if (page_r == '0) begin
          src_r <= SRC_PRP1;
        end else if (info_r.two_page) begin
          src_r <= SRC_PRP2;
        end else begin
          src_r <= SRC_LIST;
        end
      end
      GN_EMIT: begin
        if (seg_push) begin
          pos_r   <= pos_r + pos_t'(seg_len_r);
          rem_r   <= rem_r - seg_len_r;
          page_r  <= page_r + idx_t'(1);
          space_r <= page_bytes(info_r.mps);
        end
      end
      default: ;
    endcase
  end

  // entry read for pages after the first
  for (genvar b = 0; b < BANKS; b++) begin : g_rd
    assign o_ent_rd_en[b] = state_r == GN_STEP && page_r != '0 && !info_r.two_page &&
        entry[1:0] == 2'(b);
  end
  assign o_ent_rd_addr = {info_r.slot, entry[ROW_W+1:2]};

  // segment
  always_comb begin
    unique case (src_r)
      SRC_PRP1: base = info_r.prp1;
      SRC_PRP2: base = info_r.prp2;
      default:  base = i_ent_rd_data[bank_r];
    endcase
  end

  assign bad_offset = !err_here_r && src_r != SRC_PRP1 && (base[POFF_W-2:0] & mask_r) != '0;
  assign fail = err_here_r || bad_offset;
  assign seg_last = fail || rem_r == seg_len_r;
  assign seg_push = state_r == GN_EMIT && seg_ready;

  always_comb begin
    seg = '0;
    seg.id = chunk_r;
    seg.addr = page_join(base, pos_r[POFF_W-2:0], info_r.mps);
    seg.length = fail ? rem_r : seg_len_r;
    seg.last = seg_last;
    seg.err = fail;
    seg.status = fail ? prp_status(err_here_r ? err_kind_r : PE_OFFSET) : STATUS_OK;
  end

  ocn_skid #(
      .WIDTH($bits(host_seg_t))
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (state_r == GN_EMIT),
      .o_in_ready (seg_ready),
      .i_in_data  (seg),
      .o_out_valid(o_prp_seg_valid),
      .i_out_ready(i_prp_seg_ready),
      .o_out_data (o_prp_seg)
  );

  // the slot is released with the chunk's last segment
  assign o_done_valid = seg_push && seg_last && info_r.list;
  assign o_done_slot  = info_r.slot;
  assign o_done_inval = info_r.xfer_last || fail;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == GN_EMIT && !seg_ready |=> state_r == GN_EMIT && $stable(
      seg
  ))
  else $error("ocn_prp_gen: segment changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == GN_EMIT && !fail |-> seg_len_r != '0 && seg_len_r <= rem_r)
  else $error("ocn_prp_gen: segment length out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == GN_EMIT && !err_here_r && src_r == SRC_PRP2 |-> page_r == idx_t'(1))
  else $error("ocn_prp_gen: prp2 used beyond the second page");
`endif

endmodule
