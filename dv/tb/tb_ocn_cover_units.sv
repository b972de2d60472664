// cover points inside the units, bound by module name so that the top-level
// build and the unit testbenches that read this file both sample them

module tb_ocn_cover_cpl
  import ocn_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  park_on_full,
    input logic  park_replay,
    input logic  park_release,
    input logic  db_meets_cpl,
    input qidx_t park_cq,
    input qid_t  park_sqid,
    input logic  cqe_issue,
    input logic  cqe_wrap,
    input qptr_t cqe_size_m1,
    input qidx_t cqe_cq,
    input qid_t  cqe_sqid
);

  // the SQ of the last CQE written to the CQ that parks next
  qidx_t last_cq_r;
  qid_t  last_sqid_r;
  logic  last_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (cqe_issue) begin
      last_valid_r <= 1'b1;
      last_cq_r <= cqe_cq;
      last_sqid_r <= cqe_sqid;
    end
  end

  cov_cq_full: cover property (@(posedge i_clk) disable iff (!i_rst_n) park_on_full);
  cov_cq_shared_full: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      park_on_full && last_valid_r && last_cq_r == park_cq && last_sqid_r != park_sqid);
  cov_cq_parked_replay: cover property (@(posedge i_clk) disable iff (!i_rst_n) park_replay);
  cov_cq_reset_parked_release: cover property (@(posedge i_clk) disable iff (!i_rst_n) park_release);
  cov_cq_db_meets_cpl: cover property (@(posedge i_clk) disable iff (!i_rst_n) db_meets_cpl);
  cov_cq_wrap_min: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      cqe_wrap && cqe_size_m1 == qptr_t'(1));
  cov_cq_wrap_max: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      cqe_wrap && cqe_size_m1 == qptr_t'(4095));

endmodule

bind ocn_cpl tb_ocn_cover_cpl u_cover_cpl (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .park_on_full(s2_valid_r && s2_r.kind == CO_CPL && !in_reset && !state.park_valid && full),
    .park_replay (s2_valid_r && s2_r.kind == CO_POP && !in_reset && !full),
    .park_release(s2_valid_r && s2_r.kind == CO_POP && in_reset),
    .db_meets_cpl(s1_valid_r && s2_valid_r && s1_r.cq == s2_r.cq &&
        ((s1_r.kind == CO_DB && s2_r.kind == CO_CPL) || (s1_r.kind == CO_CPL && s2_r.kind == CO_DB))),
    .park_cq     (s2_r.cq),
    .park_sqid   (s2_r.words.sqid),
    .cqe_issue   (s2_valid_r && act_cqe),
    .cqe_wrap    (s2_valid_r && act_cqe && tail_wrap),
    .cqe_size_m1 (ctx.size_m1),
    .cqe_cq      (s2_r.cq),
    .cqe_sqid    (words.sqid)
);

module tb_ocn_cover_parse
  import ocn_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       error,
    input status_t    status
);

  function automatic logic is_status(sct_e sct, logic [7:0] sc);
    return error && status.sct == sct && status.sc == sc;
  endfunction

  cov_status_sq_deletion: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      is_status(SCT_GENERIC, SC_ABORT_SQ_DELETION));
  cov_status_abort_requested: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      is_status(SCT_GENERIC, SC_ABORT_REQUESTED));
  cov_status_invalid_field: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      is_status(SCT_GENERIC, SC_INVALID_FIELD));
  cov_status_invalid_namespace: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      is_status(SCT_GENERIC, SC_INVALID_NAMESPACE));
  cov_status_lba_out_of_range: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      is_status(SCT_GENERIC, SC_LBA_OUT_OF_RANGE));
  cov_status_prp_offset_parse: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      is_status(SCT_GENERIC, SC_PRP_OFFSET_INVALID));

endmodule

bind ocn_cmd_parse tb_ocn_cover_parse u_cover_parse (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .error  (o_tag_alloc_valid && i_tag_alloc_ready && o_tag_alloc.kind == TA_ERROR),
    .status (o_tag_alloc.status)
);

module tb_ocn_cover_fetch (
    input logic i_clk,
    input logic i_rst_n,
    input logic cut_at_boundary,
    input logic wrap_min,
    input logic wrap_max,
    input logic same_cycle,
    input logic delete_behind_read
);

  cov_fetch_cut_at_boundary: cover property (@(posedge i_clk) disable iff (!i_rst_n) cut_at_boundary);
  cov_sq_wrap_min: cover property (@(posedge i_clk) disable iff (!i_rst_n) wrap_min);
  cov_sq_wrap_max: cover property (@(posedge i_clk) disable iff (!i_rst_n) wrap_max);
  cov_fetch_db_grant_data: cover property (@(posedge i_clk) disable iff (!i_rst_n) same_cycle);
  cov_fetch_delete_behind_read: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      delete_behind_read);

endmodule

bind ocn_sqe_fetch tb_ocn_cover_fetch u_cover_fetch (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .cut_at_boundary   (s2_valid_r && s2_r.op == FOP_GRANT && fetch_ok && count == to_align &&
        s2_r.count > to_align && (QPTR_W + 1)'(to_align) < to_tail),
    .wrap_min          (rd_push && s3_end == (QPTR_W + 1)'(s3_size_m1_r) + 1'b1 && s3_size_m1_r == 12'd1),
    .wrap_max          (rd_push && s3_end == (QPTR_W + 1)'(s3_size_m1_r) + 1'b1 && s3_size_m1_r == 12'd4095),
    .same_cycle        (i_sq_db_valid && o_sq_db_ready && i_grant_valid && o_grant_ready &&
        i_fetch_rdata_valid && o_fetch_rdata_ready),
    .delete_behind_read(i_del_mark_valid && o_del_mark_ready && entry_count != '0)
);

module tb_ocn_cover_list (
    input logic i_clk,
    input logic i_rst_n,
    input logic unlink,
    input logic at_head,
    input logic at_tail,
    input logic delete_in_service
);

  cov_list_unlink_head: cover property (@(posedge i_clk) disable iff (!i_rst_n) unlink && at_head && !at_tail);
  cov_list_unlink_middle: cover property (@(posedge i_clk) disable iff (!i_rst_n) unlink && !at_head && !at_tail);
  cov_list_unlink_tail: cover property (@(posedge i_clk) disable iff (!i_rst_n) unlink && !at_head && at_tail);
  cov_list_delete_in_service: cover property (@(posedge i_clk) disable iff (!i_rst_n) delete_in_service);

endmodule

bind ocn_fetch_arb_list tb_ocn_cover_list u_cover_list (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .unlink           (w_valid_r && do_unlink && w_kind_r == LOP_DELETE),
    .at_head          (act_head == w_addr_r),
    .at_tail          (act_tail == w_addr_r),
    .delete_in_service(w_valid_r && w_kind_r == LOP_DELETE && (state == RS_SERVICE || state == RS_REARM))
);

module tb_ocn_cover_credit #(
    parameter int FUNCS = 1
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [FUNCS-1:0][3:0] tag_cap,
    input logic [FUNCS-1:0]      credit_idle,
    input logic [FUNCS-1:0]      adm_room,
    input logic                  ovf_exhausted,
    input logic                  admin_take_exhausted
);

  logic func_exhausted;
  logic admin_full;

  always_comb begin
    func_exhausted = 1'b0;
    admin_full = 1'b0;
    for (int f = 0; f < FUNCS; f++) begin
      if (tag_cap[f] == '0 && !credit_idle[f]) func_exhausted = 1'b1;
      if (!adm_room[f]) admin_full = 1'b1;
    end
  end

  cov_tags_func_exhausted: cover property (@(posedge i_clk) disable iff (!i_rst_n) func_exhausted);
  cov_tags_overflow_exhausted: cover property (@(posedge i_clk) disable iff (!i_rst_n) ovf_exhausted);
  cov_tags_admin_all_held: cover property (@(posedge i_clk) disable iff (!i_rst_n) admin_full);
  cov_tags_admin_grant_io_exhausted: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      admin_take_exhausted);

endmodule

bind ocn_fetch_arb_credit tb_ocn_cover_credit #(
    .FUNCS(FUNCS)
) u_cover_credit (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .tag_cap             (o_tag_cap),
    .credit_idle         (o_credit_idle),
    .adm_room            (o_adm_room),
    .ovf_exhausted       (i_ovf_pool != '0 && o_ovf_free == '0 && ovf_used_r != '0),
    .admin_take_exhausted(i_take_valid && i_take.admin && o_tag_cap[i_take.func] == '0 &&
        !o_credit_idle[i_take.func])
);

module tb_ocn_cover_tags (
    input logic i_clk,
    input logic i_rst_n,
    input logic none_free
);

  // every tag handed out, which takes 4,096 commands in flight
  logic up_r;
  always_ff @(posedge i_clk) up_r <= i_rst_n;

  cov_tags_all_in_flight: cover property (@(posedge i_clk) disable iff (!i_rst_n) up_r && none_free);

endmodule

bind ocn_tag_free tb_ocn_cover_tags u_cover_tags (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .none_free(!o_free_tag_valid)
);

module tb_ocn_cover_host_rd (
    input logic i_clk,
    input logic i_rst_n,
    input logic fetch_slots_full,
    input logic data_byte_cap,
    input logic data_slot_cap
);

  cov_fetch_slots_full: cover property (@(posedge i_clk) disable iff (!i_rst_n) fetch_slots_full);
  cov_data_read_byte_cap: cover property (@(posedge i_clk) disable iff (!i_rst_n) data_byte_cap);
  cov_data_read_slot_cap: cover property (@(posedge i_clk) disable iff (!i_rst_n) data_slot_cap);

endmodule

bind ocn_host_rd tb_ocn_cover_host_rd u_cover_host_rd (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .fetch_slots_full(fetch_q_valid && !fetch_ok),
    .data_byte_cap   (data_q_valid && data_count_r < slot_limit_r && !data_fits),
    .data_slot_cap   (data_q_valid && data_count_r >= slot_limit_r)
);

module tb_ocn_cover_intr (
    input logic i_clk,
    input logic i_rst_n,
    input logic threshold,
    input logic timer,
    input logic sweep_starved,
    input logic flr_clear
);

  cov_coalesce_threshold: cover property (@(posedge i_clk) disable iff (!i_rst_n) threshold);
  cov_coalesce_timer: cover property (@(posedge i_clk) disable iff (!i_rst_n) timer);
  cov_coalesce_sweep_starved: cover property (@(posedge i_clk) disable iff (!i_rst_n) sweep_starved);
  cov_coalesce_flr_clear: cover property (@(posedge i_clk) disable iff (!i_rst_n) flr_clear);

endmodule

bind ocn_intr tb_ocn_cover_intr u_cover_intr (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .threshold    (s1_valid_r && s1_r.kind == IOP_CQE && !s1_r.admin && !cfg.coal_off &&
        cfg.agg_time != '0 && count_next > {1'b0, cfg.agg_thr}),
    .timer        (s1_valid_r && s1_r.kind == IOP_SWEEP && state_ok && state.active && !cfg.coal_off &&
        cfg.agg_time != '0 && elapsed >= tick_t'(cfg.agg_time)),
    .sweep_starved(sweep_starved_r && pick_sweep),
    .flr_clear    (s1_valid_r && s1_r.kind == IOP_CLEAR && s1_r.in_range && s1_r.flr && state_ok &&
        state.active)
);

module tb_ocn_cover_prp (
    input logic i_clk,
    input logic i_rst_n,
    input logic chain
);

  cov_prp_chain: cover property (@(posedge i_clk) disable iff (!i_rst_n) chain);

endmodule

bind ocn_prp_walk tb_ocn_cover_prp u_cover_prp (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .chain  (o_chain_valid)
);

module tb_ocn_cover_sgl (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       decode,
    input logic [3:0] dtype,
    input logic       b2h,
    input logic       loop_limit,
    input logic       burst_cut
);

  cov_sgl_data_h2b: cover property (@(posedge i_clk) disable iff (!i_rst_n) decode && dtype == 4'd0 && !b2h);
  cov_sgl_data_b2h: cover property (@(posedge i_clk) disable iff (!i_rst_n) decode && dtype == 4'd0 && b2h);
  cov_sgl_bucket_h2b: cover property (@(posedge i_clk) disable iff (!i_rst_n) decode && dtype == 4'd1 && !b2h);
  cov_sgl_bucket_b2h: cover property (@(posedge i_clk) disable iff (!i_rst_n) decode && dtype == 4'd1 && b2h);
  cov_sgl_segment_h2b: cover property (@(posedge i_clk) disable iff (!i_rst_n) decode && dtype == 4'd2 && !b2h);
  cov_sgl_segment_b2h: cover property (@(posedge i_clk) disable iff (!i_rst_n) decode && dtype == 4'd2 && b2h);
  cov_sgl_last_h2b: cover property (@(posedge i_clk) disable iff (!i_rst_n) decode && dtype == 4'd3 && !b2h);
  cov_sgl_last_b2h: cover property (@(posedge i_clk) disable iff (!i_rst_n) decode && dtype == 4'd3 && b2h);
  cov_sgl_type_invalid: cover property (@(posedge i_clk) disable iff (!i_rst_n) decode && dtype > 4'd3);
  cov_sgl_segment_loop_limit: cover property (@(posedge i_clk) disable iff (!i_rst_n) loop_limit);
  cov_sgl_burst_cut: cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_cut);

endmodule

bind ocn_sgl_walk tb_ocn_cover_sgl u_cover_sgl (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .decode    (state_r == W_DECODE),
    .dtype     (dtype),
    .b2h       (dir_r == DIR_B2H),
    .loop_limit(state_r == W_DECODE && dsub == '0 && (dtype == DT_SEGMENT || dtype == DT_LAST) &&
        loops_r == loop_t'(LOOP_LIMIT - 1)),
    .burst_cut (cut_now)
);

module tb_ocn_cover_pi #(
    parameter bit B2H = 1'b0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       chunk,
    input logic [1:0] pi_type,
    input logic       blk_4k
);

  if (B2H) begin : g_b2h
    cov_pi_type1_b2h: cover property (@(posedge i_clk) disable iff (!i_rst_n) chunk && pi_type == 2'd1);
    cov_pi_type2_b2h: cover property (@(posedge i_clk) disable iff (!i_rst_n) chunk && pi_type == 2'd2);
    cov_pi_type3_b2h: cover property (@(posedge i_clk) disable iff (!i_rst_n) chunk && pi_type == 2'd3);
    cov_pi_4k_b2h: cover property (@(posedge i_clk) disable iff (!i_rst_n) chunk && blk_4k);
    cov_pi_512_b2h: cover property (@(posedge i_clk) disable iff (!i_rst_n) chunk && !blk_4k);
  end else begin : g_h2b
    cov_pi_type1_h2b: cover property (@(posedge i_clk) disable iff (!i_rst_n) chunk && pi_type == 2'd1);
    cov_pi_type2_h2b: cover property (@(posedge i_clk) disable iff (!i_rst_n) chunk && pi_type == 2'd2);
    cov_pi_type3_h2b: cover property (@(posedge i_clk) disable iff (!i_rst_n) chunk && pi_type == 2'd3);
    cov_pi_4k_h2b: cover property (@(posedge i_clk) disable iff (!i_rst_n) chunk && blk_4k);
    cov_pi_512_h2b: cover property (@(posedge i_clk) disable iff (!i_rst_n) chunk && !blk_4k);
  end

endmodule

bind ocn_dma_h2b tb_ocn_cover_pi #(
    .B2H(1'b0)
) u_cover_pi (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .chunk  (pi_chunk_valid && pi_chunk_ready && pi_chunk.mode != ocn_pi_pkg::PM_PASS),
    .pi_type(pi_chunk.pi_type),
    .blk_4k (pi_chunk.blk_4k)
);

bind ocn_dma_b2h tb_ocn_cover_pi #(
    .B2H(1'b1)
) u_cover_pi (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .chunk  (pi_chunk_valid && pi_chunk_ready && pi_chunk.mode != ocn_pi_pkg::PM_PASS),
    .pi_type(pi_chunk.pi_type),
    .blk_4k (pi_chunk.blk_4k)
);
