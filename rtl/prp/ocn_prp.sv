module ocn_prp
  import ocn_pkg::*;
  import ocn_prp_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_prp_chunk_valid,
    output logic   o_prp_chunk_ready,
    input  chunk_t i_prp_chunk,

    output logic      o_prp_seg_valid,
    input  logic      i_prp_seg_ready,
    output host_seg_t o_prp_seg,

    output logic      o_prp_list_rd_valid,
    input  logic      i_prp_list_rd_ready,
    output host_req_t o_prp_list_rd,

    input  logic     i_prp_list_rdata_valid,
    output logic     o_prp_list_rdata_ready,
    input  rd_beat_t i_prp_list_rdata,

    input logic [FUNCS-1:0] i_func_rst
);

  localparam int INFO_W = $bits(prp_info_t);
  localparam int ENT_ADDR_W = SLOT_W + ROW_W;

  // cursor slots
  logic       [ PRP_SLOTS-1:0] slot_valid_r;
  logic       [ PRP_SLOTS-1:0] slot_busy_r;
  logic       [ PRP_SLOTS-1:0] slot_err_r;
  prp_err_e                    slot_err_kind_r   [PRP_SLOTS];
  idx_t                        slot_err_index_r  [PRP_SLOTS];
  tag_t                        slot_tag_r        [PRP_SLOTS];
  logic       [           2:0] slot_mps_r        [PRP_SLOTS];
  // packed, so synthesis keeps the slots as registers rather than a RAM
  idx_t       [ PRP_SLOTS-1:0] slot_pos_index_r;
  idx_t       [ PRP_SLOTS-1:0] slot_buf_base_r;
  idx_t       [ PRP_SLOTS-1:0] slot_need_last_r;
  chunk_id_t  [ PRP_SLOTS-1:0] slot_chunk_r;
  logic       [ PRP_SLOTS-1:0] slot_stepped_r;

  // intake stage a
  logic                        a_valid_r;
  chunk_t                      a_chunk_r;
  logic       [           2:0] a_mps_r;
  pos_t                        a_pos_r;
  pos_t                        a_o1_r;
  xlen_t                       a_host_m1_r;
  clen_t                       a_len_m1_r;

  // intake stage b
  logic                        b_valid_r;
  chunk_t                      b_chunk_r;
  logic       [           2:0] b_mps_r;
  pos_t                        b_pos_r;
  pos_t                        b_last_r;
  pos_t                        b_total_last_r;
  logic       [ PRP_SLOTS-1:0] b_match_r;
  idx_t                        b_first_page;
  idx_t                        b_last_page;
  idx_t                        b_total_page;

  // intake stage c
  logic                        c_valid_r;
  chunk_t                      c_chunk_r;
  logic       [           2:0] c_mps_r;
  pos_t                        c_pos_r;
  logic                        c_two_page_r;
  logic                        c_list_r;
  idx_t                        c_first_r;
  idx_t                        c_last_r;
  idx_t                        c_entries_r;
  logic       [ PRP_SLOTS-1:0] c_match_r;
  slot_t                       c_match_slot_r;
  idx_t                        c_match_base_r;
  idx_t                        c_match_pos_r;

  // pipeline control
  logic                        a_adv;
  logic                        b_adv;
  logic                        c_adv;
  logic                        c_go;

  // decide
  logic                        c_matched;
  logic                        c_hit;
  logic                        c_bad_prp2;
  logic                        c_restart;
  slot_t                       c_slot;
  logic                        c_to_gen;
  logic                        c_to_walk;
  logic       [ PRP_SLOTS-1:0] alloc_onehot;
  logic                        alloc;

  // victim pick
  logic       [ PRP_SLOTS-1:0] victim_req;
  logic                        victim_valid;
  logic       [ PRP_SLOTS-1:0] victim_grant;
  slot_t                       victim_slot;

  // stage a inputs
  logic       [           2:0] in_mps;
  pos_t                        in_o1;
  logic       [ PRP_SLOTS-1:0] b_match_in;

  // queues
  logic                        walk_push;
  slot_t                       walk_push_slot;
  logic                        walk_free;
  logic                        walk_out_valid;
  logic                        walk_out_ready;
  slot_t                       walk_out_slot;
  logic                        gen_push;
  chunk_id_t                   gen_push_chunk;
  logic                        gen_free;
  logic                        gen_out_valid;
  logic                        gen_out_ready;
  chunk_id_t                   gen_out_chunk;
  logic                        walk_in_ready;
  logic                        gen_in_ready;

  // slot writes
  logic                        slot_wr;
  logic                        slot_restart;
  logic                        cursor_wr;
  logic                        chain_wr;

  // slot RAMs, read as the walker takes a slot
  logic                        view_rd;
  slot_plan_t                  plan_wr_data;
  slot_plan_t                  plan_rd_data;
  logic                        plan_bypass_hit_r;
  slot_plan_t                  plan_bypass_r;
  slot_plan_t                  plan_view;
  logic                        jump_wr;
  slot_t                       jump_wr_slot;
  haddr_t                      jump_wr_addr;
  haddr_t                      jump_rd_addr;
  logic                        step_wr;
  haddr_t                      step_rd_addr;

  // walker and list side
  slot_t                       walk_view_slot;
  slot_walk_t                  walk_view;
  logic                        upd_valid;
  walk_upd_t                   upd;
  logic                        requeue_valid;
  logic                        requeue_ready;
  slot_t                       requeue_slot;
  logic                        werr_valid;
  logic                        werr_ready;
  slot_t                       werr_slot;
  prp_err_e                    werr_kind;
  slot_t                       proc_view_slot;
  logic                        chain_valid;
  slot_t                       chain_slot;
  haddr_t                      chain_addr;
  logic                        pdone_valid;
  slot_t                       pdone_slot;
  logic                        pdone_continue;
  logic                        pdone_err;
  prp_err_e                    pdone_err_kind;
  idx_t                        pdone_err_index;

  // entry banks
  logic       [     BANKS-1:0] ent_wr_en;
  logic       [ENT_ADDR_W-1:0] ent_wr_addr       [    BANKS];
  haddr_t                      ent_wr_data       [    BANKS];
  logic       [     BANKS-1:0] ent_rd_en;
  logic       [ENT_ADDR_W-1:0] ent_rd_addr;
  haddr_t                      ent_rd_data       [    BANKS];

  // info ram
  logic                        info_wr_en;
  prp_info_t                   info_wr_data;
  logic                        info_rd_en;
  chunk_id_t                   info_rd_addr;
  logic       [    INFO_W-1:0] info_rd_data;

  // generator side
  slot_t                       gen_err_slot;
  logic                        gdone_valid;
  slot_t                       gdone_slot;
  logic                        gdone_inval;

  // input skid
  logic                        in_skid_ready;
  logic                        in_valid;
  logic                        in_ready;
  chunk_t                      in_chunk;

  ocn_skid #(
      .WIDTH($bits(chunk_t))
  ) u_in_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_prp_chunk_valid),
      .o_in_ready (in_skid_ready),
      .i_in_data  (i_prp_chunk),
      .o_out_valid(in_valid),
      .i_out_ready(in_ready),
      .o_out_data (in_chunk)
  );

  // no chunk is taken while in reset
  assign o_prp_chunk_ready = in_skid_ready;

  // fields the engine does not use, and the victim picker's one-hot form
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{c_chunk_r.dir, c_chunk_r.offset, c_chunk_r.length, c_chunk_r.host_len,
                         c_chunk_r.psdt, c_chunk_r.mps, victim_grant};
  /* verilator lint_on UNUSEDSIGNAL */

  // pipeline advance
  assign c_adv = !c_valid_r || c_go;
  assign b_adv = !b_valid_r || c_adv;
  assign a_adv = !a_valid_r || b_adv;
  assign in_ready = a_adv;

  // stage a: page offset of prp1 and positions
  assign in_mps = clamp_mps(in_chunk.mps);
  assign in_o1 = pos_t'(page_offset(in_chunk.dptr[POFF_W-2:0], in_mps));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (a_adv) begin
      a_valid_r <= in_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_adv && in_valid) begin
      a_chunk_r   <= in_chunk;
      a_mps_r     <= in_mps;
      a_o1_r      <= in_o1;
      a_pos_r     <= in_o1 + pos_t'(in_chunk.offset);
      a_host_m1_r <= in_chunk.host_len - xlen_t'(1);
      a_len_m1_r  <= in_chunk.length - clen_t'(1);
    end
  end

  // stage b: last byte positions and tag match
  for (genvar s = 0; s < PRP_SLOTS; s++) begin : g_match
    assign b_match_in[s] = slot_valid_r[s] && slot_tag_r[s] == a_chunk_r.tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (b_adv) begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_adv && a_valid_r) begin
      b_chunk_r      <= a_chunk_r;
      b_mps_r        <= a_mps_r;
      b_pos_r        <= a_pos_r;
      b_last_r       <= a_pos_r + pos_t'(a_len_m1_r);
      b_total_last_r <= a_o1_r + pos_t'(a_host_m1_r);
      b_match_r      <= b_match_in & ~alloc_onehot;
    end else if (alloc) begin
      b_match_r <= b_match_r & ~alloc_onehot;
    end
  end

  // stage c: page indices and the matched slot's window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else if (c_adv) begin
      c_valid_r <= b_valid_r;
    end
  end

  assign b_first_page = idx_t'(b_pos_r >> (12 + b_mps_r));
  assign b_last_page  = idx_t'(b_last_r >> (12 + b_mps_r));
  assign b_total_page = idx_t'(b_total_last_r >> (12 + b_mps_r));

  always_ff @(posedge i_clk) begin
    if (c_adv && b_valid_r) begin
      c_chunk_r <= b_chunk_r;
      c_mps_r <= b_mps_r;
      c_pos_r <= b_pos_r;
      c_two_page_r <= b_total_page == idx_t'(1);
      c_list_r <= b_total_page > idx_t'(1) && b_last_page != '0;
      c_first_r <= (b_first_page == '0) ? '0 : b_first_page - idx_t'(1);
      c_last_r <= b_last_page - idx_t'(1);
      c_entries_r <= b_total_page;
      c_match_r <= b_match_r & ~alloc_onehot;
      c_match_slot_r <= '0;
      c_match_base_r <= '0;
      c_match_pos_r <= '0;
      for (int s = 0; s < PRP_SLOTS; s++) begin
        if (b_match_r[s]) begin
          c_match_slot_r <= slot_t'(s);
          c_match_base_r <= slot_buf_base_r[s];
          c_match_pos_r  <= slot_pos_index_r[s];
        end
      end
    end else if (alloc) begin
      c_match_r <= c_match_r & ~alloc_onehot;
    end
  end

  // stage d: decide between the generator and a walk
  assign c_matched = c_match_r != '0;
  assign c_bad_prp2 = c_chunk_r.dptr[66:64] != 3'd0;
  assign c_hit = c_matched && !c_chunk_r.first && c_first_r >= c_match_base_r &&
      c_last_r < c_match_pos_r;
  assign c_restart = !c_matched || c_chunk_r.first || c_first_r < c_match_base_r;
  assign c_to_gen = !c_list_r || c_hit || c_bad_prp2;
  assign c_to_walk = !c_to_gen;
  assign c_slot = c_matched ? c_match_slot_r : victim_slot;

  assign victim_req = (slot_valid_r != '1) ? ~slot_valid_r : ~slot_busy_r;

  ocn_rr_pick #(
      .N(PRP_SLOTS)
  ) u_victim (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (victim_req),
      .i_advance(alloc && !c_matched),
      .o_valid  (victim_valid),
      .o_grant  (victim_grant),
      .o_index  (victim_slot)
  );

  // queue pushes: list side first, then the walker, then intake
  assign gen_free = !(pdone_valid && !pdone_continue) && !werr_valid;
  assign walk_free = !(pdone_valid && pdone_continue) && !requeue_valid;
  assign c_go = c_valid_r && (c_to_gen ? gen_free && gen_in_ready :
      walk_free && walk_in_ready && (c_matched || victim_valid));
  assign alloc = c_go && c_to_walk;
  assign alloc_onehot = alloc ? (PRP_SLOTS'(1) << c_slot) : '0;

  assign werr_ready = gen_in_ready && !(pdone_valid && !pdone_continue);
  assign requeue_ready = walk_in_ready && !(pdone_valid && pdone_continue);

  always_comb begin
    gen_push = 1'b0;
    gen_push_chunk = c_chunk_r.id;
    if (pdone_valid && !pdone_continue) begin
      gen_push = 1'b1;
      gen_push_chunk = slot_chunk_r[pdone_slot];
    end else if (werr_valid) begin
      gen_push = werr_ready;
      gen_push_chunk = slot_chunk_r[werr_slot];
    end else if (c_go && c_to_gen) begin
      gen_push = 1'b1;
    end
  end

  always_comb begin
    walk_push = 1'b0;
    walk_push_slot = c_slot;
    if (pdone_valid && pdone_continue) begin
      walk_push = 1'b1;
      walk_push_slot = pdone_slot;
    end else if (requeue_valid) begin
      walk_push = requeue_ready;
      walk_push_slot = requeue_slot;
    end else if (alloc) begin
      walk_push = 1'b1;
    end
  end

  ocn_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(PRP_SLOTS)
  ) u_walk_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (walk_push),
      .o_in_ready (walk_in_ready),
      .i_in_data  (walk_push_slot),
      .o_out_valid(walk_out_valid),
      .i_out_ready(walk_out_ready),
      .o_out_data (walk_out_slot),
      .o_count    ()
  );

  ocn_fifo #(
      .WIDTH(CHUNK_ID_W),
      .DEPTH(PRP_SLOTS)
  ) u_gen_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (gen_push),
      .o_in_ready (gen_in_ready),
      .i_in_data  (gen_push_chunk),
      .o_out_valid(gen_out_valid),
      .i_out_ready(gen_out_ready),
      .o_out_data (gen_out_chunk),
      .o_count    ()
  );

  // chunk info
  assign info_wr_en = c_go;
  always_comb begin
    info_wr_data = '0;
    info_wr_data.pos = c_pos_r;
    info_wr_data.length = c_chunk_r.length;
    info_wr_data.prp1 = c_chunk_r.dptr[63:0];
    info_wr_data.prp2 = c_chunk_r.dptr[127:64];
    info_wr_data.mps = c_mps_r;
    info_wr_data.two_page = c_two_page_r;
    info_wr_data.list = c_list_r && !c_bad_prp2;
    info_wr_data.slot = c_slot;
    info_wr_data.xfer_last = c_chunk_r.last;
    info_wr_data.err = c_list_r && c_bad_prp2;
    info_wr_data.err_kind = PE_OFFSET;
  end

  ocn_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(1 << CHUNK_ID_W)
  ) u_info (
      .i_clk    (i_clk),
      .i_wr_en  (info_wr_en),
      .i_wr_addr(c_chunk_r.id),
      .i_wr_data(info_wr_data),
      .i_rd_en  (info_rd_en),
      .i_rd_addr(info_rd_addr),
      .o_rd_data(info_rd_data)
  );

  // slot flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_busy_r  <= '0;
      slot_err_r   <= '0;
    end else begin
      for (int s = 0; s < PRP_SLOTS; s++) begin
        if (c_go && c_list_r && !c_bad_prp2 && c_slot == slot_t'(s)) begin
          slot_valid_r[s] <= 1'b1;
          slot_busy_r[s]  <= 1'b1;
          if (c_to_walk) begin
            slot_err_r[s] <= 1'b0;
          end
        end else if (gdone_valid && gdone_slot == slot_t'(s)) begin
          slot_busy_r[s] <= 1'b0;
          if (gdone_inval) begin
            slot_valid_r[s] <= 1'b0;
          end
        end else if (pdone_valid && pdone_err && pdone_slot == slot_t'(s)) begin
          slot_err_r[s] <= 1'b1;
        end else if (werr_valid && werr_ready && werr_slot == slot_t'(s)) begin
          slot_err_r[s] <= 1'b1;
        end
      end
    end
  end

  // intake takes a slot ahead of the walker, and the walker ahead of the list side
  assign slot_wr = c_go && c_list_r && !c_bad_prp2;
  assign slot_restart = slot_wr && c_to_walk && c_restart;
  assign cursor_wr = upd_valid && !(slot_wr && c_slot == upd.slot);
  assign chain_wr = chain_valid && !(slot_wr && c_slot == chain_slot) &&
      !(upd_valid && upd.slot == chain_slot);

  // slot contents
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < PRP_SLOTS; s++) begin
      if (slot_wr && c_slot == slot_t'(s)) begin
        slot_tag_r[s] <= c_chunk_r.tag;
        slot_chunk_r[s] <= c_chunk_r.id;
        slot_need_last_r[s] <= c_last_r;
        slot_mps_r[s] <= c_mps_r;
        if (c_to_walk && c_restart) begin
          slot_pos_index_r[s] <= '0;
          slot_buf_base_r[s]  <= '0;
        end
      end else if (upd_valid && upd.slot == slot_t'(s)) begin
        slot_pos_index_r[s] <= upd.pos_index;
        slot_buf_base_r[s]  <= upd.buf_base;
      end
      if (pdone_valid && pdone_err && pdone_slot == slot_t'(s)) begin
        slot_err_kind_r[s]  <= pdone_err_kind;
        slot_err_index_r[s] <= pdone_err_index;
      end else if (werr_valid && werr_slot == slot_t'(s)) begin
        slot_err_kind_r[s]  <= werr_kind;
        slot_err_index_r[s] <= '0;
      end
    end
  end

  // list address source, set by a walk step and cleared by a restart or a chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_stepped_r <= '0;
    end else begin
      for (int s = 0; s < PRP_SLOTS; s++) begin
        if (slot_restart && c_slot == slot_t'(s)) begin
          slot_stepped_r[s] <= 1'b0;
        end else if (step_wr && upd.slot == slot_t'(s)) begin
          slot_stepped_r[s] <= 1'b1;
        end else if (chain_wr && chain_slot == slot_t'(s)) begin
          slot_stepped_r[s] <= 1'b0;
        end
      end
    end
  end

  // Fields the walker alone reads sit in RAMs, read as it pops the slot so
  // that the word is there in its load cycle.
  assign view_rd = walk_out_valid && walk_out_ready;

  always_comb begin
    plan_wr_data = '0;
    plan_wr_data.entries = c_entries_r;
    plan_wr_data.mps = c_mps_r;
    plan_wr_data.need_first = c_first_r;
    plan_wr_data.func = c_chunk_r.func;
  end

  ocn_ram_1r1w #(
      .WIDTH($bits(slot_plan_t)),
      .DEPTH(PRP_SLOTS)
  ) u_plan (
      .i_clk    (i_clk),
      .i_wr_en  (slot_wr),
      .i_wr_addr(c_slot),
      .i_wr_data(plan_wr_data),
      .i_rd_en  (view_rd),
      .i_rd_addr(walk_out_slot),
      .o_rd_data(plan_rd_data)
  );

  // A chunk that hits a queued slot can rewrite its plan in the cycle the walker
  // reads it, and the RAM returns the old word, so the write is passed around.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_bypass_hit_r <= 1'b0;
    end else if (view_rd) begin
      plan_bypass_hit_r <= slot_wr && c_slot == walk_out_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (view_rd) begin
      plan_bypass_r <= plan_wr_data;
    end
  end

  assign plan_view = plan_bypass_hit_r ? plan_bypass_r : plan_rd_data;

  // A restart and a chain both push the slot to the walk queue, so they never
  // meet on the jump address RAM.
  assign jump_wr = slot_restart || chain_wr;
  assign jump_wr_slot = slot_restart ? c_slot : chain_slot;
  assign jump_wr_addr = slot_restart ? c_chunk_r.dptr[127:64] : chain_addr;
  assign step_wr = cursor_wr && !upd.chain;

  ocn_ram_1r1w #(
      .WIDTH(HADDR_W),
      .DEPTH(PRP_SLOTS)
  ) u_jump_addr (
      .i_clk    (i_clk),
      .i_wr_en  (jump_wr),
      .i_wr_addr(jump_wr_slot),
      .i_wr_data(jump_wr_addr),
      .i_rd_en  (view_rd),
      .i_rd_addr(walk_out_slot),
      .o_rd_data(jump_rd_addr)
  );

  ocn_ram_1r1w #(
      .WIDTH(HADDR_W),
      .DEPTH(PRP_SLOTS)
  ) u_step_addr (
      .i_clk    (i_clk),
      .i_wr_en  (step_wr),
      .i_wr_addr(upd.slot),
      .i_wr_data(upd.pos_addr),
      .i_rd_en  (view_rd),
      .i_rd_addr(walk_out_slot),
      .o_rd_data(step_rd_addr)
  );

  always_comb begin
    walk_view = '0;
    walk_view.pos_addr = slot_stepped_r[walk_view_slot] ? step_rd_addr : jump_rd_addr;
    walk_view.pos_index = slot_pos_index_r[walk_view_slot];
    walk_view.buf_base = slot_buf_base_r[walk_view_slot];
    walk_view.entries = plan_view.entries;
    walk_view.mps = plan_view.mps;
    walk_view.need_first = plan_view.need_first;
    walk_view.func = plan_view.func;
  end

  ocn_prp_walk #(
      .FUNCS(FUNCS)
  ) u_walk (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_func_rst            (i_func_rst),
      .i_walk_valid          (walk_out_valid),
      .o_walk_ready          (walk_out_ready),
      .i_walk_slot           (walk_out_slot),
      .o_view_slot           (walk_view_slot),
      .i_view                (walk_view),
      .o_upd_valid           (upd_valid),
      .o_upd                 (upd),
      .o_requeue_valid       (requeue_valid),
      .i_requeue_ready       (requeue_ready),
      .o_requeue_slot        (requeue_slot),
      .o_werr_valid          (werr_valid),
      .i_werr_ready          (werr_ready),
      .o_werr_slot           (werr_slot),
      .o_werr_kind           (werr_kind),
      .o_prp_list_rd_valid   (o_prp_list_rd_valid),
      .i_prp_list_rd_ready   (i_prp_list_rd_ready),
      .o_prp_list_rd         (o_prp_list_rd),
      .i_prp_list_rdata_valid(i_prp_list_rdata_valid),
      .o_prp_list_rdata_ready(o_prp_list_rdata_ready),
      .i_prp_list_rdata      (i_prp_list_rdata),
      .o_proc_view_slot      (proc_view_slot),
      .i_proc_mps            (slot_mps_r[proc_view_slot]),
      .i_proc_need_last      (slot_need_last_r[proc_view_slot]),
      .i_proc_pos_index      (slot_pos_index_r[proc_view_slot]),
      .o_chain_valid         (chain_valid),
      .o_chain_slot          (chain_slot),
      .o_chain_addr          (chain_addr),
      .o_done_valid          (pdone_valid),
      .o_done_slot           (pdone_slot),
      .o_done_continue       (pdone_continue),
      .o_done_err            (pdone_err),
      .o_done_err_kind       (pdone_err_kind),
      .o_done_err_index      (pdone_err_index),
      .o_ent_wr_en           (ent_wr_en),
      .o_ent_wr_addr         (ent_wr_addr),
      .o_ent_wr_data         (ent_wr_data)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    ocn_ram_1r1w #(
        .WIDTH(HADDR_W),
        .DEPTH(PRP_SLOTS * ROWS)
    ) u_entries (
        .i_clk    (i_clk),
        .i_wr_en  (ent_wr_en[b]),
        .i_wr_addr(ent_wr_addr[b]),
        .i_wr_data(ent_wr_data[b]),
        .i_rd_en  (ent_rd_en[b]),
        .i_rd_addr(ent_rd_addr),
        .o_rd_data(ent_rd_data[b])
    );
  end

  ocn_prp_gen u_gen (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_gen_valid     (gen_out_valid),
      .o_gen_ready     (gen_out_ready),
      .i_gen_chunk     (gen_out_chunk),
      .o_info_rd_en    (info_rd_en),
      .o_info_rd_addr  (info_rd_addr),
      .i_info_rd_data  (info_rd_data),
      .o_err_slot      (gen_err_slot),
      .i_slot_err      (slot_err_r[gen_err_slot]),
      .i_slot_err_kind (slot_err_kind_r[gen_err_slot]),
      .i_slot_err_index(slot_err_index_r[gen_err_slot]),
      .o_ent_rd_en     (ent_rd_en),
      .o_ent_rd_addr   (ent_rd_addr),
      .i_ent_rd_data   (ent_rd_data),
      .o_done_valid    (gdone_valid),
      .o_done_slot     (gdone_slot),
      .o_done_inval    (gdone_inval),
      .o_prp_seg_valid (o_prp_seg_valid),
      .i_prp_seg_ready (i_prp_seg_ready),
      .o_prp_seg       (o_prp_seg)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_valid_r && !a_adv |=> $stable(
      a_chunk_r
  ))
  else $error("ocn_prp: stalled chunk changed in stage a");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_push |-> walk_in_ready)
  else $error("ocn_prp: walk queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_push |-> gen_in_ready)
  else $error("ocn_prp: generator queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r && c_to_walk && !c_matched |-> victim_valid)
  else $error("ocn_prp: no free cursor slot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !slot_busy_r[c_slot])
  else $error("ocn_prp: busy cursor slot reallocated");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> $onehot0(c_match_r))
  else $error("ocn_prp: tag held by two cursor slots");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_go && c_list_r && !c_bad_prp2 |-> c_last_r - c_first_r < idx_t'(WIN_ENTRIES))
  else $error("ocn_prp: chunk needs more entries than a slot buffers");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gdone_valid |-> slot_busy_r[gdone_slot] || !slot_valid_r[gdone_slot])
  else $error("ocn_prp: done for an idle slot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slot_restart && chain_wr))
  else $error("ocn_prp: restart and chain on the jump address RAM");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      view_rd |-> !(jump_wr && jump_wr_slot == walk_out_slot) &&
      !(step_wr && upd.slot == walk_out_slot))
  else $error("ocn_prp: list address written as the walker reads it");
`endif

endmodule
