module ocn_sgl
  import ocn_pkg::*;
  import ocn_sgl_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_sgl_chunk_valid,
    output logic   o_sgl_chunk_ready,
    input  chunk_t i_sgl_chunk,

    output logic      o_sgl_seg_valid,
    input  logic      i_sgl_seg_ready,
    output host_seg_t o_sgl_seg,

    output logic      o_sgl_list_rd_valid,
    input  logic      i_sgl_list_rd_ready,
    output host_req_t o_sgl_list_rd,

    input  logic     i_sgl_list_rdata_valid,
    output logic     o_sgl_list_rdata_ready,
    input  rd_beat_t i_sgl_list_rdata,

    input logic [FUNCS-1:0] i_func_rst
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int CHUNK_W = $bits(slot_chunk_t);
  localparam int DESC_ADDR_W = SLOT_W + ROW_W;
  localparam int RING_ADDR_W = SLOT_W + RING_W;

  // slot flags
  logic        [  SGL_SLOTS-1:0] valid_r;
  logic        [  SGL_SLOTS-1:0] busy_r;
  logic        [  SGL_SLOTS-1:0] pend_r;
  logic        [  SGL_SLOTS-1:0] rd_err_r;
  logic        [  SGL_SLOTS-1:0] fresh_r;
  logic        [  SGL_SLOTS-1:0] begun_r;
  logic        [  SGL_SLOTS-1:0] abort_r;
  logic        [  SGL_SLOTS-1:0] rdwait_r;
  logic        [  SGL_SLOTS-1:0] runnable_r;
  logic        [  SGL_SLOTS-1:0] rec_valid_r;

  // slot contents
  tag_t                          tag_r         [SGL_SLOTS];
  func_t                         func_r        [SGL_SLOTS];
  chunk_id_t                     cid_r         [SGL_SLOTS];
  nseg_t                         nseg_r        [SGL_SLOTS];
  piece_t                        pieces_r      [SGL_SLOTS];
  rec_t                          rec_r         [SGL_SLOTS];
  logic        [  SGL_SLOTS-1:0] rst_slot;

  // intake
  logic                          in_skid_ready;
  logic                          in_valid;
  logic                          in_ready;
  chunk_t                        in_chunk;
  logic        [  SGL_SLOTS-1:0] match_in;
  logic                          m_valid_r;
  chunk_t                        m_chunk_r;
  xlen_t                         m_end_r;
  logic        [  SGL_SLOTS-1:0] m_match_r;
  logic                          m_adv;
  logic        [  SGL_SLOTS-1:0] m_vec;
  logic                          matched;
  slot_t                         m_slot;
  logic                          m_ok;
  logic        [  SGL_SLOTS-1:0] free_vec;
  logic        [  SGL_SLOTS-1:0] evict_vec;
  logic                          free_valid;
  logic        [  SGL_SLOTS-1:0] free_grant;
  slot_t                         free_slot;
  logic                          evict_valid;
  logic        [  SGL_SLOTS-1:0] evict_grant;
  slot_t                         evict_slot;
  logic                          alloc;
  slot_t                         alloc_slot;
  logic        [  SGL_SLOTS-1:0] alloc_onehot;
  slot_chunk_t                   chunk_wr;

  // run picker
  logic                          run_valid;
  logic        [  SGL_SLOTS-1:0] run_grant;
  slot_t                         run_slot;
  logic                          run_take;

  // walker
  logic                          chunk_rd_en;
  slot_t                         chunk_rd_slot;
  logic        [    CHUNK_W-1:0] chunk_rd_data;
  slot_t                         walk_view;
  logic        [      BANKS-1:0] desc_rd_en;
  logic        [DESC_ADDR_W-1:0] desc_rd_addr;
  logic        [           63:0] desc_rd_data  [    BANKS];
  logic                          ring_wr_en;
  logic        [RING_ADDR_W-1:0] ring_wr_addr;
  ring_seg_t                     ring_wr_data;
  logic                          req_valid;
  logic                          req_room;
  list_req_t                     req;
  logic                          exit_valid;
  walk_exit_t                    walk_exit;

  // fill
  logic        [      BANKS-1:0] desc_wr_en;
  logic        [DESC_ADDR_W-1:0] desc_wr_addr  [    BANKS];
  logic        [           63:0] desc_wr_data  [    BANKS];
  logic                          done_valid;
  list_done_t                    done;

  // emitter
  slot_t                         emit_view;
  logic                          ring_rd_en;
  logic        [RING_ADDR_W-1:0] ring_rd_addr;
  ring_seg_t                     ring_rd_data;
  logic                          fin_valid;
  slot_t                         fin_slot;

  ocn_skid #(
      .WIDTH($bits(chunk_t))
  ) u_in_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_sgl_chunk_valid),
      .o_in_ready (in_skid_ready),
      .i_in_data  (i_sgl_chunk),
      .o_out_valid(in_valid),
      .i_out_ready(in_ready),
      .o_out_data (in_chunk)
  );

  assign o_sgl_chunk_ready = in_skid_ready;

  // intake stage: tag match and chunk end
  for (genvar s = 0; s < SGL_SLOTS; s++) begin : g_match
    assign match_in[s] = valid_r[s] && tag_r[s] == in_chunk.tag;
  end

  assign m_adv = !m_valid_r || alloc;
  assign in_ready = m_adv;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= 1'b0;
    end else if (m_adv) begin
      m_valid_r <= in_valid;
    end
  end

  // a slot taken in this cycle no longer holds the tag it was matched on
  always_ff @(posedge i_clk) begin
    if (m_adv && in_valid) begin
      m_chunk_r <= in_chunk;
      m_end_r   <= in_chunk.offset + xlen_t'(in_chunk.length);
      m_match_r <= match_in & ~alloc_onehot;
    end
  end

  // allocation: the tag's own slot, else a free one, else a victim
  assign m_vec   = m_match_r & valid_r;
  assign matched = m_vec != '0;

  always_comb begin
    m_slot = '0;
    for (int s = 0; s < SGL_SLOTS; s++) begin
      if (m_vec[s]) begin
        m_slot = slot_t'(s);
      end
    end
  end

  assign free_vec = ~valid_r & ~busy_r & ~pend_r;
  assign evict_vec = valid_r & ~busy_r & ~pend_r;
  assign m_ok = (m_vec & evict_vec) != '0;

  ocn_rr_pick #(
      .N(SGL_SLOTS)
  ) u_free (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (free_vec),
      .i_advance(alloc && !matched && free_valid),
      .o_valid  (free_valid),
      .o_grant  (free_grant),
      .o_index  (free_slot)
  );

  ocn_rr_pick #(
      .N(SGL_SLOTS)
  ) u_evict (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (evict_vec),
      .i_advance(alloc && !matched && !free_valid),
      .o_valid  (evict_valid),
      .o_grant  (evict_grant),
      .o_index  (evict_slot)
  );

  assign alloc = m_valid_r && (matched ? m_ok : (free_valid || evict_valid));

  always_comb begin
    if (matched) begin
      alloc_slot = m_slot;
    end else if (free_valid) begin
      alloc_slot = free_slot;
    end else begin
      alloc_slot = evict_slot;
    end
  end

  always_comb begin
    alloc_onehot = '0;
    if (alloc) begin
      if (matched) begin
        alloc_onehot = m_vec;
      end else if (free_valid) begin
        alloc_onehot = free_grant;
      end else begin
        alloc_onehot = evict_grant;
      end
    end
  end

  always_comb begin
    chunk_wr = '0;
    chunk_wr.dir = m_chunk_r.dir;
    chunk_wr.off = m_chunk_r.offset;
    chunk_wr.end_off = m_end_r;
    chunk_wr.sgl1 = m_chunk_r.dptr;
    chunk_wr.xfer_last = m_chunk_r.last;
    chunk_wr.func = m_chunk_r.func;
  end

  ocn_ram_1r1w #(
      .WIDTH(CHUNK_W),
      .DEPTH(SGL_SLOTS)
  ) u_chunk (
      .i_clk    (i_clk),
      .i_wr_en  (alloc),
      .i_wr_addr(alloc_slot),
      .i_wr_data(chunk_wr),
      .i_rd_en  (chunk_rd_en),
      .i_rd_addr(chunk_rd_slot),
      .o_rd_data(chunk_rd_data)
  );

  // runnable slots go to the walker in turn
  ocn_rr_pick #(
      .N(SGL_SLOTS)
  ) u_run (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (runnable_r),
      .i_advance(run_take),
      .o_valid  (run_valid),
      .o_grant  (run_grant),
      .o_index  (run_slot)
  );

  // slot flags
  for (genvar s = 0; s < SGL_SLOTS; s++) begin : g_slot
    logic take;
    logic alloc_here;
    logic exit_here;
    logic fin_here;
    logic done_here;
    logic wake;
    logic rst_wake;

    assign rst_slot[s] = i_func_rst[FIDX_W'(func_r[s])];
    assign take = run_take && run_slot == slot_t'(s);
    assign alloc_here = alloc_onehot[s];
    assign exit_here = exit_valid && walk_exit.slot == slot_t'(s);
    assign fin_here = fin_valid && fin_slot == slot_t'(s);
    assign done_here = done_valid && done.slot == slot_t'(s);

    // a walk parked on a read resumes when the read is in, or at once on a reset
    assign rst_wake = rdwait_r[s] && rst_slot[s];
    assign wake = rdwait_r[s] && (!pend_r[s] || rst_slot[s]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[s] <= 1'b0;
        busy_r[s] <= 1'b0;
        pend_r[s] <= 1'b0;
        rd_err_r[s] <= 1'b0;
        fresh_r[s] <= 1'b0;
        begun_r[s] <= 1'b0;
        abort_r[s] <= 1'b0;
        rdwait_r[s] <= 1'b0;
        runnable_r[s] <= 1'b0;
        rec_valid_r[s] <= 1'b0;
      end else begin
        runnable_r[s] <= (runnable_r[s] && !take) || alloc_here || wake ||
            (exit_here && walk_exit.kind == EX_RETRY);

        if (alloc_here) begin
          rdwait_r[s] <= 1'b0;
        end else if (exit_here && walk_exit.kind == EX_READ) begin
          rdwait_r[s] <= 1'b1;
        end else if (wake) begin
          rdwait_r[s] <= 1'b0;
        end

        if (req_valid && req.trk.slot == slot_t'(s)) begin
          pend_r[s] <= 1'b1;
        end else if (done_here && done.wake) begin
          pend_r[s] <= 1'b0;
        end

        if (alloc_here) begin
          rd_err_r[s] <= 1'b0;
        end else if (done_here && done.err) begin
          rd_err_r[s] <= 1'b1;
        end else if (exit_here) begin
          rd_err_r[s] <= 1'b0;
        end

        if (alloc_here) begin
          abort_r[s] <= 1'b0;
        end else if (rst_wake) begin
          abort_r[s] <= 1'b1;
        end

        if (alloc_here) begin
          fresh_r[s] <= !matched || m_chunk_r.first;
          begun_r[s] <= 1'b0;
        end else if (exit_here) begin
          fresh_r[s] <= 1'b0;
          begun_r[s] <= 1'b1;
        end

        if (alloc_here) begin
          valid_r[s] <= 1'b1;
        end else if (exit_here && walk_exit.inval) begin
          valid_r[s] <= 1'b0;
        end

        if (alloc_here) begin
          busy_r[s] <= 1'b1;
        end else if (fin_here) begin
          busy_r[s] <= 1'b0;
        end

        if (exit_here && walk_exit.kind == EX_FINAL) begin
          rec_valid_r[s] <= 1'b1;
        end else if (fin_here) begin
          rec_valid_r[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (alloc_here) begin
        tag_r[s] <= m_chunk_r.tag;
        func_r[s] <= m_chunk_r.func;
        cid_r[s] <= m_chunk_r.id;
        nseg_r[s] <= '0;
        pieces_r[s] <= '0;
      end else if (exit_here) begin
        nseg_r[s]   <= walk_exit.rec.nseg;
        pieces_r[s] <= walk_exit.pieces;
      end
      if (exit_here) begin
        rec_r[s] <= walk_exit.rec;
      end
    end
  end

  ocn_sgl_walk #(
      .FUNCS(FUNCS)
  ) u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_func_rst     (i_func_rst),
      .i_run_valid    (run_valid),
      .i_run_slot     (run_slot),
      .o_run_take     (run_take),
      .o_chunk_rd_en  (chunk_rd_en),
      .o_chunk_rd_slot(chunk_rd_slot),
      .i_chunk_rd_data(chunk_rd_data),
      .o_view_slot    (walk_view),
      .i_view_fresh   (fresh_r[walk_view]),
      .i_view_begun   (begun_r[walk_view]),
      .i_view_abort   (abort_r[walk_view]),
      .i_view_rd_err  (rd_err_r[walk_view]),
      .i_view_nseg    (nseg_r[walk_view]),
      .i_view_pieces  (pieces_r[walk_view]),
      .o_desc_rd_en   (desc_rd_en),
      .o_desc_rd_addr (desc_rd_addr),
      .i_desc_rd_data (desc_rd_data),
      .o_ring_wr_en   (ring_wr_en),
      .o_ring_wr_addr (ring_wr_addr),
      .o_ring_wr_data (ring_wr_data),
      .o_req_valid    (req_valid),
      .i_req_room     (req_room),
      .o_req          (req),
      .i_done_valid   (done_valid),
      .i_done_func    (done.func),
      .o_exit_valid   (exit_valid),
      .o_exit         (walk_exit)
  );

  ocn_sgl_fill u_fill (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_req_valid           (req_valid),
      .i_req                 (req),
      .o_req_room            (req_room),
      .o_sgl_list_rd_valid   (o_sgl_list_rd_valid),
      .i_sgl_list_rd_ready   (i_sgl_list_rd_ready),
      .o_sgl_list_rd         (o_sgl_list_rd),
      .i_sgl_list_rdata_valid(i_sgl_list_rdata_valid),
      .o_sgl_list_rdata_ready(o_sgl_list_rdata_ready),
      .i_sgl_list_rdata      (i_sgl_list_rdata),
      .o_desc_wr_en          (desc_wr_en),
      .o_desc_wr_addr        (desc_wr_addr),
      .o_desc_wr_data        (desc_wr_data),
      .o_done_valid          (done_valid),
      .o_done                (done)
  );

  // descriptor windows, one qword bank per address bits 4:3 of the window
  for (genvar b = 0; b < BANKS; b++) begin : g_desc
    ocn_ram_1r1w #(
        .WIDTH(64),
        .DEPTH(SGL_SLOTS * ROWS)
    ) u_window (
        .i_clk    (i_clk),
        .i_wr_en  (desc_wr_en[b]),
        .i_wr_addr(desc_wr_addr[b]),
        .i_wr_data(desc_wr_data[b]),
        .i_rd_en  (desc_rd_en[b]),
        .i_rd_addr(desc_rd_addr),
        .o_rd_data(desc_rd_data[b])
    );
  end

  ocn_ram_1r1w #(
      .WIDTH($bits(ring_seg_t)),
      .DEPTH(SGL_SLOTS * RING)
  ) u_ring (
      .i_clk    (i_clk),
      .i_wr_en  (ring_wr_en),
      .i_wr_addr(ring_wr_addr),
      .i_wr_data(ring_wr_data),
      .i_rd_en  (ring_rd_en),
      .i_rd_addr(ring_rd_addr),
      .o_rd_data(ring_rd_data)
  );

  ocn_sgl_emit u_emit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rec_valid    (rec_valid_r),
      .o_view_slot    (emit_view),
      .i_view_rec     (rec_r[emit_view]),
      .i_view_cid     (cid_r[emit_view]),
      .o_ring_rd_en   (ring_rd_en),
      .o_ring_rd_addr (ring_rd_addr),
      .i_ring_rd_data (ring_rd_data),
      .o_fin_valid    (fin_valid),
      .o_fin_slot     (fin_slot),
      .o_sgl_seg_valid(o_sgl_seg_valid),
      .i_sgl_seg_ready(i_sgl_seg_ready),
      .o_sgl_seg      (o_sgl_seg)
  );

  // fields the engine has no use for, and the run picker's one-hot form
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{m_chunk_r.host_len, m_chunk_r.psdt, m_chunk_r.mps, run_grant};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_valid_r |-> $onehot0(m_vec))
  else $error("ocn_sgl: tag held by two slots");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> $onehot(
      alloc_onehot
  ) && alloc_onehot == (SGL_SLOTS'(1) << alloc_slot) && !busy_r[alloc_slot] && !pend_r[alloc_slot])
  else $error("ocn_sgl: busy slot reallocated");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_valid_r |-> m_chunk_r.length != '0 && m_chunk_r.length <= clen_t'(MAX_CHUNK_BYTES + 8))
  else $error("ocn_sgl: chunk length out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (runnable_r & rdwait_r) == '0)
  else $error("ocn_sgl: slot both runnable and parked");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((runnable_r | rdwait_r | rec_valid_r) & ~busy_r) == '0)
  else $error("ocn_sgl: idle slot in work");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exit_valid && walk_exit.kind == EX_FINAL |-> !rec_valid_r[walk_exit.slot])
  else $error("ocn_sgl: record overwritten");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fin_valid |-> rec_valid_r[fin_slot] && busy_r[fin_slot])
  else $error("ocn_sgl: emitted slot without a record");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_take |-> busy_r[run_slot])
  else $error("ocn_sgl: walk of an idle slot");
`endif

endmodule
