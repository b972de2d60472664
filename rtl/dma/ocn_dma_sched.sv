module ocn_dma_sched
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
#(
    parameter int   FUNCS = NUM_FUNC,
    parameter dir_e DIR   = DIR_H2B,
    parameter int   IDS   = DIR_IDS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [FUNCS-1:0] i_func_rst,
    input quantum_t             i_quantum [FUNCS],

    input  logic  i_in_valid,
    output logic  o_in_ready,
    input  xfer_t i_in,

    output logic o_cut_valid,
    input  logic i_cut_ready,
    output cut_t o_cut,

    input  logic  [1:0] i_xl_valid,
    input  lid_t        i_xl_id   [2],
    input  logic  [1:0] i_xl_err,
    input  logic        i_xl_cut,
    input  clen_t       i_xl_len,
    output logic        o_xl_done,

    input  logic    i_ct_rd_en,
    input  lid_t    i_ct_rd_id,
    output dchunk_t o_ct_rd_data,

    input logic i_id_free_valid,
    input lid_t i_id_free_id,

    input  logic    i_charge_valid,
    output logic    o_charge_ready,
    input  charge_t i_charge,

    output logic  o_term_valid,
    input  logic  i_term_ready,
    output term_t o_term,

    input  logic      i_err_q_valid,
    input  tag_t      i_err_q_tag,
    output err_kind_e o_err_q_kind,

    input logic      i_err_mark_valid,
    input tag_t      i_err_mark_tag,
    input err_kind_e i_err_mark_kind
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int DESC_W = $bits(desc_t);
  localparam int IDX_W = id_index_width(IDS);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic [FIDX_W-1:0] fidx_t;
  typedef logic [IDX_W-1:0] idx_t;

  typedef enum logic [2:0] {
    SC_IDLE,
    SC_TURN,
    SC_ISSUE,
    SC_READ,
    SC_LEN,
    SC_BLK,
    SC_CUT,
    SC_TERM
  } sc_state_e;

  typedef struct packed {
    tag_t  tag;
    func_t func;
  } append_t;

  // lists and deficits
  tag_t                                head_r        [FUNCS];
  tag_t                                tail_r        [FUNCS];
  logic        [            FUNCS-1:0] nonempty_r;
  deficit_t                            deficit_r     [FUNCS];
  fidx_t                               cur_r;
  logic                                cur_valid_r;

  // pop
  sc_state_e                           state_r;
  fidx_t                               pop_f_r;
  logic                                drain_r;
  tag_t                                pop_tag_r;
  desc_t                               desc_r;
  clen_t                               clen_r;
  xdone_code_e                         term_code_r;
  logic                                pop_lock;

  // chunk ids
  logic        [              IDS-1:0] id_busy_r;
  tag_t                                id_tag_r      [  IDS];
  func_t                               id_func_r     [  IDS];
  logic        [              IDS-1:0] id_more_r;
  logic                                id_any;
  lid_t                                id_free;
  logic        [              IDS-1:0] id_tag_hit;

  // pickers
  logic        [            FUNCS-1:0] drain_req;
  logic                                drain_valid;
  logic        [            FUNCS-1:0] drain_grant;
  fidx_t                               drain_index;
  logic        [            FUNCS-1:0] drr_req;
  logic                                drr_valid;
  logic        [            FUNCS-1:0] drr_grant;
  fidx_t                               drr_index;
  logic                                cur_go;
  logic                                start_turn;

  // rams
  logic                                desc_wr;
  tag_t                                desc_wr_addr;
  desc_t                               desc_wr_data;
  logic        [           DESC_W-1:0] desc_rd_data;
  logic                                link_wr;
  tag_t                                link_wr_addr;
  tag_t                                link_wr_data;
  tag_t                                link_rd_data;
  logic                                err_wr;
  tag_t                                err_wr_addr;
  err_kind_e                           err_wr_data;
  logic        [$bits(err_kind_e)-1:0] err_s_rd_data;
  logic        [$bits(err_kind_e)-1:0] err_q_rd_data;
  logic                                ct_wr;
  dchunk_t                             ct_wr_data;
  logic        [  $bits(dchunk_t)-1:0] ct_rd_data;

  // appends
  logic        [                  1:0] xl_push;
  append_t                             xl_entry      [    2];
  logic        [                  1:0] xl_in_ready;
  logic        [                  1:0] xl_out_valid;
  logic        [                  1:0] xl_out_ready;
  append_t                             xl_out        [    2];
  logic                                app_valid;
  append_t                             app;
  logic                                app_blocked;
  logic                                app_do;
  fidx_t                               app_f;

  // chunks cut short by the sgl engine
  logic                                snap_wr;
  snap_t                               snap_wr_data;
  logic        [    $bits(snap_t)-1:0] snap_rd_data;
  snap_t                               snap;
  logic                                t1_valid_r;
  lid_t                                t1_id_r;
  logic                                t1_err_r;
  logic                                t1_cut_r;
  clen_t                               t1_len_r;
  logic                                t2_valid_r;
  lid_t                                t2_id_r;
  logic                                t2_err_r;
  logic                                t2_cut_r;
  clen_t                               t2_len_r;
  desc_t                               t2_desc_r;
  xlen_t                               t2_end_r;
  xlen_t                               t2_remain_r;
  clen_t                               t2_rest_r;
  clen_t                               t2_sum_r;
  logic                                t3_valid_r;
  lid_t                                t3_id_r;
  logic                                t3_err_r;
  logic                                t3_cut_r;
  clen_t                               t3_len_r;
  desc_t                               t3_desc_r;
  xlen_t                               t3_end_r;
  xlen_t                               t3_remain_r;
  clen_t                               t3_rest_r;
  clen_t                               t3_pos_r;
  clen_t                               t3_buf_len_r;
  logic        [                  9:0] eighths;
  logic signed [                  9:0] mod_520;
  logic signed [                 10:0] mod_4104;
  logic                                cut_wr;

  // cut values
  clen_t                               blk_sum_r;
  clen_t                               cut_max;
  desc_t                               rd_desc;
  clen_t                               buf_len;
  logic                                more;
  logic                                cut_fire;
  logic                                term_fire;
  logic                                cut_in_ready;
  cut_t                                cut_entry;
  logic                                intake;
  logic                                charge_take;
  fidx_t                               charge_f;
  deficit_t                            cur_deficit;

  assign cur_deficit = deficit_r[cur_r];

  // the pickers' one-hot grants and the place inside a block are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{drain_grant, drr_grant, blk_sum_r[8:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // pickers over functions
  assign drain_req = nonempty_r & i_func_rst;
  assign drr_req = nonempty_r & ~i_func_rst;

  ocn_rr_pick #(
      .N(FUNCS)
  ) u_drain_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (drain_req),
      .i_advance(state_r == SC_IDLE && drain_valid),
      .o_valid  (drain_valid),
      .o_grant  (drain_grant),
      .o_index  (drain_index)
  );

  ocn_rr_pick #(
      .N(FUNCS)
  ) u_drr_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (drr_req),
      .i_advance(start_turn),
      .o_valid  (drr_valid),
      .o_grant  (drr_grant),
      .o_index  (drr_index)
  );

  // a function keeps its turn while it has credit and transfers
  assign cur_go = cur_valid_r && nonempty_r[cur_r] && !i_func_rst[cur_r] &&
      !cur_deficit[DEFICIT_W-1] && cur_deficit != '0;
  assign start_turn = state_r == SC_IDLE && !drain_valid && !cur_go && drr_valid;

  // chunk limit of a transfer in host bytes: whole blocks when PI applies
  assign rd_desc = desc_t'(desc_rd_data);
  assign cut_max = !rd_desc.pi_en || rd_desc.pi_strip ? clen_t'(MAX_CHUNK_BYTES) :
      (rd_desc.blk_4k ? clen_t'(4104) : clen_t'(3640));
  // with PRACT the buffer holds 8 more bytes for every block that ends in the
  // chunk, a stage ahead of the address add
  always_ff @(posedge i_clk) begin
    if (state_r == SC_LEN) begin
      blk_sum_r <= desc_r.pos + clen_r;
    end
    if (state_r == SC_BLK) begin
      buf_len <= (desc_r.pi_en && desc_r.pi_strip) ?
          clen_r + (desc_r.blk_4k ? clen_t'({blk_sum_r[CHUNK_LEN_W-1:12], 3'b000}) :
                                    clen_t'({blk_sum_r[CHUNK_LEN_W-1:9], 3'b000})) :
          clen_r;
    end
  end
  assign more = desc_r.remain != xlen_t'(clen_r);

  // lowest free chunk id, among the first IDS
  always_comb begin
    id_any  = 1'b0;
    id_free = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (!id_busy_r[i]) begin
        id_any  = 1'b1;
        id_free = lid_t'(i);
      end
    end
  end

  for (genvar i = 0; i < IDS; i++) begin : g_id_hit
    assign id_tag_hit[i] = id_busy_r[i] && id_tag_r[i] == pop_tag_r;
  end

  assign cut_fire = state_r == SC_CUT && id_any && cut_in_ready && !cut_wr;
  assign term_fire = o_term_valid && i_term_ready;
  assign o_term_valid = state_r == SC_TERM && id_tag_hit == '0;
  assign o_term.tag = pop_tag_r;
  assign o_term.func = desc_r.func;
  assign o_term.code = term_code_r;

  // pop state machine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SC_IDLE;
      cur_valid_r <= 1'b0;
      cur_r <= '0;
    end else begin
      unique case (state_r)
        SC_IDLE: begin
          if (drain_valid) begin
            state_r <= SC_ISSUE;
          end else if (cur_go) begin
            state_r <= SC_ISSUE;
          end else if (drr_valid) begin
            state_r <= SC_TURN;
            cur_r <= drr_index;
            cur_valid_r <= 1'b1;
          end
        end
        SC_TURN:  state_r <= SC_IDLE;
        SC_ISSUE: state_r <= SC_READ;
        SC_READ: begin
          if (drain_r || err_s_rd_data != EK_NONE || rd_desc.remain == '0) begin
            state_r <= SC_TERM;
          end else begin
            state_r <= SC_LEN;
          end
        end
        SC_LEN:   state_r <= SC_BLK;
        SC_BLK:   state_r <= SC_CUT;
        SC_CUT:   if (cut_fire) state_r <= SC_IDLE;
        SC_TERM:  if (term_fire) state_r <= SC_IDLE;
        default:  state_r <= SC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SC_IDLE) begin
      pop_f_r <= drain_valid ? drain_index : cur_r;
      drain_r <= drain_valid;
    end
    if (state_r == SC_ISSUE) begin
      pop_tag_r <= head_r[pop_f_r];
    end
    if (state_r == SC_READ) begin
      desc_r <= rd_desc;
      if (drain_r) begin
        term_code_r <= XD_ABORT;
      end else if (err_s_rd_data != EK_NONE) begin
        term_code_r <= XD_ERROR;
      end else begin
        term_code_r <= XD_OK;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SC_READ) begin
      if (rd_desc.rest != '0) begin
        clen_r <= rd_desc.rest;
      end else begin
        clen_r <= (rd_desc.remain < xlen_t'(cut_max)) ? clen_t'(rd_desc.remain) : cut_max;
      end
    end
  end

  // chunks the sgl engine cut short: the snapshot of the cut gives the rest of
  // the chunk, which is the transfer's next chunk
  assign snap_wr = cut_fire;
  assign snap_wr_data.desc = desc_r;
  assign snap_wr_data.length = clen_r;

  ocn_ram_1r1w #(
      .WIDTH($bits(snap_t)),
      .DEPTH(IDS)
  ) u_snap (
      .i_clk    (i_clk),
      .i_wr_en  (snap_wr),
      .i_wr_addr(idx_t'(id_free)),
      .i_wr_data(snap_wr_data),
      .i_rd_en  (i_xl_valid[1]),
      .i_rd_addr(idx_t'(i_xl_id[1])),
      .o_rd_data(snap_rd_data)
  );

  assign snap = snap_t'(snap_rd_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
      t2_valid_r <= 1'b0;
      t3_valid_r <= 1'b0;
    end else begin
      t1_valid_r <= i_xl_valid[1];
      t2_valid_r <= t1_valid_r;
      t3_valid_r <= t2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    t1_id_r <= i_xl_id[1];
    t1_err_r <= i_xl_err[1];
    t1_cut_r <= i_xl_cut;
    t1_len_r <= i_xl_len;

    t2_id_r <= t1_id_r;
    t2_err_r <= t1_err_r;
    t2_cut_r <= t1_cut_r;
    t2_len_r <= t1_len_r;
    t2_desc_r <= snap.desc;
    t2_end_r <= snap.desc.offset + xlen_t'(t1_len_r);
    t2_remain_r <= snap.desc.remain - xlen_t'(t1_len_r);
    t2_rest_r <= snap.length - t1_len_r;
    t2_sum_r <= snap.desc.pos + t1_len_r;

    t3_id_r <= t2_id_r;
    t3_err_r <= t2_err_r;
    t3_cut_r <= t2_cut_r;
    t3_len_r <= t2_len_r;
    t3_desc_r <= t2_desc_r;
    t3_end_r <= t2_end_r;
    t3_remain_r <= t2_remain_r;
    t3_rest_r <= t2_rest_r;
  end

  // place in the block after the cut. Positions are whole qwords, and modulo
  // 65 or 513 qwords a 64 or 512 qword step counts as minus one.
  assign eighths  = t2_sum_r[CHUNK_LEN_W-1:3];
  assign mod_520  = 10'($signed({1'b0, eighths[5:0]})) - 10'($signed({1'b0, eighths[9:6]}));
  assign mod_4104 = 11'($signed({1'b0, eighths[8:0]})) - 11'($signed({1'b0, eighths[9]}));

  always_ff @(posedge i_clk) begin
    if (!t2_desc_r.pi_en) begin
      t3_pos_r <= '0;
    end else begin
      unique case ({
        t2_desc_r.pi_strip, t2_desc_r.blk_4k
      })
        2'b00:   t3_pos_r <= clen_t'({mod_520 < 0 ? mod_520 + 10'sd65 : mod_520, 3'b000});
        2'b01:   t3_pos_r <= clen_t'({mod_4104 < 0 ? mod_4104 + 11'sd513 : mod_4104, 3'b000});
        2'b10:   t3_pos_r <= clen_t'(t2_sum_r[8:0]);
        default: t3_pos_r <= clen_t'(t2_sum_r[11:0]);
      endcase
    end
    if (t2_desc_r.pi_en && t2_desc_r.pi_strip) begin
      t3_buf_len_r <= t2_len_r + (t2_desc_r.blk_4k ?
          clen_t'({t2_sum_r[CHUNK_LEN_W-1:12], 3'b000}) :
          clen_t'({t2_sum_r[CHUNK_LEN_W-1:9], 3'b000}));
    end else begin
      t3_buf_len_r <= t2_len_r;
    end
  end

  // the rest goes back as the transfer's descriptor, and the chunk table takes
  // the length that was translated
  assign cut_wr = t3_valid_r && t3_cut_r;
  assign o_xl_done = t3_valid_r;

  // appends from translation and intake
  for (genvar e = 0; e < 2; e++) begin : g_xl
    idx_t id;
    logic valid;
    logic err;
    assign id = idx_t'((e == 1) ? t3_id_r : i_xl_id[e]);
    assign valid = (e == 1) ? t3_valid_r : i_xl_valid[e];
    assign err = (e == 1) ? t3_err_r : i_xl_err[e];
    assign xl_entry[e].tag = id_tag_r[id];
    assign xl_entry[e].func = id_func_r[id];
    assign xl_push[e] = valid && !err && (id_more_r[id] || (e == 1 && t3_cut_r));

    ocn_fifo #(
        .WIDTH($bits(append_t)),
        .DEPTH(IDS)
    ) u_xl (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (xl_push[e]),
        .o_in_ready (xl_in_ready[e]),
        .i_in_data  (xl_entry[e]),
        .o_out_valid(xl_out_valid[e]),
        .i_out_ready(xl_out_ready[e]),
        .o_out_data (xl_out[e]),
        .o_count    ()
    );
  end

  // appends wait while their function's head is being popped
  assign pop_lock = state_r == SC_ISSUE || state_r == SC_READ;

  always_comb begin
    app_valid = 1'b0;
    app = xl_out[0];
    if (xl_out_valid[0]) begin
      app_valid = 1'b1;
    end else if (xl_out_valid[1]) begin
      app_valid = 1'b1;
      app = xl_out[1];
    end else begin
      app_valid = i_in_valid && o_in_ready;
      app.tag   = i_in.tag;
      app.func  = i_in.func;
    end
  end

  assign app_f = fidx_t'(app.func);
  assign app_blocked = pop_lock && app_f == pop_f_r;
  assign app_do = app_valid && !app_blocked;
  assign xl_out_ready[0] = xl_out_valid[0] && !app_blocked;
  assign xl_out_ready[1] = !xl_out_valid[0] && xl_out_valid[1] && !app_blocked;

  assign o_in_ready = !xl_out_valid[0] && !xl_out_valid[1] && !cut_fire && !cut_wr &&
      !i_err_mark_valid &&
      !(pop_lock && fidx_t'(i_in.func) == pop_f_r);
  assign intake = i_in_valid && o_in_ready;

  // list heads and tails
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonempty_r <= '0;
    end else begin
      if (state_r == SC_READ && pop_tag_r == tail_r[pop_f_r]) begin
        nonempty_r[pop_f_r] <= 1'b0;
      end
      if (app_do) begin
        nonempty_r[app_f] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SC_READ) begin
      head_r[pop_f_r] <= link_rd_data;
    end
    if (app_do) begin
      tail_r[app_f] <= app.tag;
      if (!nonempty_r[app_f]) begin
        head_r[app_f] <= app.tag;
      end
    end
  end

  assign link_wr = app_do && nonempty_r[app_f];
  assign link_wr_addr = tail_r[app_f];
  assign link_wr_data = app.tag;

  // deficits
  assign o_charge_ready = state_r != SC_TURN && !cut_fire;
  assign charge_take = i_charge_valid && o_charge_ready;
  assign charge_f = fidx_t'(i_charge.func);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        deficit_r[f] <= '0;
      end
    end else if (state_r == SC_TURN) begin
      deficit_r[cur_r] <= (cur_deficit[DEFICIT_W-1] ? cur_deficit : '0) +
          deficit_t'({2'b00, i_quantum[cur_r]});
    end else if (cut_fire) begin
      deficit_r[pop_f_r] <= deficit_r[pop_f_r] - deficit_t'(clen_r);
    end else if (charge_take) begin
      deficit_r[charge_f] <= deficit_r[charge_f] - deficit_t'($signed(i_charge.amount));
    end
  end

  // descriptors
  assign desc_wr = cut_wr || (cut_fire ? more : intake);
  assign desc_wr_addr = cut_wr ? id_tag_r[idx_t'(t3_id_r)] : (cut_fire ? pop_tag_r : i_in.tag);
  always_comb begin
    desc_wr_data = '0;
    if (cut_wr) begin
      desc_wr_data = t3_desc_r;
      desc_wr_data.offset = t3_end_r;
      desc_wr_data.remain = t3_remain_r;
      desc_wr_data.buf_addr = t3_desc_r.buf_addr + baddr_t'(t3_buf_len_r);
      desc_wr_data.started = 1'b1;
      desc_wr_data.rest = t3_rest_r;
      desc_wr_data.pos = t3_pos_r;
    end else if (cut_fire) begin
      desc_wr_data = desc_r;
      desc_wr_data.offset = desc_r.offset + xlen_t'(clen_r);
      desc_wr_data.remain = desc_r.remain - xlen_t'(clen_r);
      desc_wr_data.buf_addr = desc_r.buf_addr + baddr_t'(buf_len);
      desc_wr_data.started = 1'b1;
      desc_wr_data.rest = '0;
      desc_wr_data.pos = '0;
    end else begin
      desc_wr_data.offset = i_in.offset;
      desc_wr_data.remain = i_in.length;
      desc_wr_data.buf_addr = i_in.buf_addr;
      desc_wr_data.func = i_in.func;
      desc_wr_data.started = 1'b0;
      desc_wr_data.pi_en = i_in.pi_en;
      desc_wr_data.pi_strip = i_in.pi_strip;
      desc_wr_data.blk_4k = i_in.blk_4k;
      desc_wr_data.rest = '0;
      desc_wr_data.pos = '0;
    end
  end

  ocn_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(NUM_TAG)
  ) u_desc (
      .i_clk    (i_clk),
      .i_wr_en  (desc_wr),
      .i_wr_addr(desc_wr_addr),
      .i_wr_data(desc_wr_data),
      .i_rd_en  (state_r == SC_ISSUE),
      .i_rd_addr(head_r[pop_f_r]),
      .o_rd_data(desc_rd_data)
  );

  ocn_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAG)
  ) u_link (
      .i_clk    (i_clk),
      .i_wr_en  (link_wr),
      .i_wr_addr(link_wr_addr),
      .i_wr_data(link_wr_data),
      .i_rd_en  (state_r == SC_ISSUE),
      .i_rd_addr(head_r[pop_f_r]),
      .o_rd_data(link_rd_data)
  );

  // error record, one copy for the pops and one for the done unit
  assign err_wr = i_err_mark_valid || intake;
  assign err_wr_addr = i_err_mark_valid ? i_err_mark_tag : i_in.tag;
  assign err_wr_data = i_err_mark_valid ? i_err_mark_kind : EK_NONE;

  ocn_ram_1r1w #(
      .WIDTH($bits(err_kind_e)),
      .DEPTH(NUM_TAG)
  ) u_err_pop (
      .i_clk    (i_clk),
      .i_wr_en  (err_wr),
      .i_wr_addr(err_wr_addr),
      .i_wr_data(err_wr_data),
      .i_rd_en  (state_r == SC_ISSUE),
      .i_rd_addr(head_r[pop_f_r]),
      .o_rd_data(err_s_rd_data)
  );

  ocn_ram_1r1w #(
      .WIDTH($bits(err_kind_e)),
      .DEPTH(NUM_TAG)
  ) u_err_done (
      .i_clk    (i_clk),
      .i_wr_en  (err_wr),
      .i_wr_addr(err_wr_addr),
      .i_wr_data(err_wr_data),
      .i_rd_en  (i_err_q_valid),
      .i_rd_addr(i_err_q_tag),
      .o_rd_data(err_q_rd_data)
  );

  assign o_err_q_kind = err_kind_e'(err_q_rd_data);

  // chunk ids and the chunk table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_busy_r <= '0;
    end else begin
      if (i_id_free_valid) begin
        id_busy_r[idx_t'(i_id_free_id)] <= 1'b0;
      end
      if (cut_fire) begin
        id_busy_r[idx_t'(id_free)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cut_fire) begin
      id_tag_r[idx_t'(id_free)]  <= pop_tag_r;
      id_func_r[idx_t'(id_free)] <= desc_r.func;
      id_more_r[idx_t'(id_free)] <= more;
    end
  end

  assign ct_wr = cut_fire || cut_wr;
  always_comb begin
    ct_wr_data = '0;
    if (cut_wr) begin
      ct_wr_data.tag = id_tag_r[idx_t'(t3_id_r)];
      ct_wr_data.func = t3_desc_r.func;
      ct_wr_data.buf_addr = t3_desc_r.buf_addr;
      ct_wr_data.host_len = t3_len_r;
      ct_wr_data.buf_len = t3_buf_len_r;
      ct_wr_data.xfer_last = 1'b0;
      ct_wr_data.pi_en = t3_desc_r.pi_en;
      ct_wr_data.refund = t3_rest_r;
    end else begin
      ct_wr_data.tag = pop_tag_r;
      ct_wr_data.func = desc_r.func;
      ct_wr_data.buf_addr = desc_r.buf_addr;
      ct_wr_data.host_len = clen_r;
      ct_wr_data.buf_len = buf_len;
      ct_wr_data.xfer_last = !more;
      ct_wr_data.pi_en = desc_r.pi_en;
    end
  end

  ocn_ram_1r1w #(
      .WIDTH($bits(dchunk_t)),
      .DEPTH(IDS)
  ) u_chunks (
      .i_clk    (i_clk),
      .i_wr_en  (ct_wr),
      .i_wr_addr(idx_t'(cut_wr ? t3_id_r : id_free)),
      .i_wr_data(ct_wr_data),
      .i_rd_en  (i_ct_rd_en),
      .i_rd_addr(idx_t'(i_ct_rd_id)),
      .o_rd_data(ct_rd_data)
  );

  assign o_ct_rd_data = dchunk_t'(ct_rd_data);

  // cuts
  always_comb begin
    cut_entry = '0;
    cut_entry.id = {DIR == DIR_B2H, id_free};
    cut_entry.tag = pop_tag_r;
    cut_entry.func = desc_r.func;
    cut_entry.offset = desc_r.offset;
    cut_entry.length = clen_r;
    cut_entry.end_offset = desc_r.offset + desc_r.remain;
    cut_entry.first = !desc_r.started;
    cut_entry.last = !more;
    cut_entry.resume = desc_r.pi_en && desc_r.pos != '0;
  end

  ocn_skid #(
      .WIDTH($bits(cut_t))
  ) u_cut_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (cut_fire),
      .o_in_ready (cut_in_ready),
      .i_in_data  (cut_entry),
      .o_out_valid(o_cut_valid),
      .i_out_ready(i_cut_ready),
      .o_out_data (o_cut)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xl_push[0] |-> xl_in_ready[0])
  else $error("ocn_dma_sched: append queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xl_push[1] |-> xl_in_ready[1])
  else $error("ocn_dma_sched: append queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_id_free_valid |-> 32'(i_id_free_id) < IDS && id_busy_r[idx_t'(i_id_free_id)])
  else $error("ocn_dma_sched: free of an idle chunk id");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_fire |-> 32'(id_free) < IDS)
  else $error("ocn_dma_sched: chunk id beyond the ids in use");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ct_rd_en |-> 32'(i_ct_rd_id) < IDS)
  else $error("ocn_dma_sched: chunk table read beyond the ids in use");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xl_valid[0] |-> 32'(i_xl_id[0]) < IDS && id_busy_r[idx_t'(i_xl_id[0])])
  else $error("ocn_dma_sched: translation of an idle chunk id");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xl_valid[1] |-> 32'(i_xl_id[1]) < IDS && id_busy_r[idx_t'(i_xl_id[1])])
  else $error("ocn_dma_sched: translation of an idle chunk id");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t2_valid_r && t2_cut_r |-> !t2_err_r && t2_len_r != '0 && t2_rest_r != '0 &&
      t2_end_r < t2_desc_r.offset + t2_desc_r.remain)
  else $error("ocn_dma_sched: chunk cut to nothing or past its end");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t2_valid_r && t2_cut_r && t2_desc_r.pi_en |-> t2_sum_r[2:0] == 3'd0)
  else $error("ocn_dma_sched: PI chunk cut off an 8-byte boundary");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid |-> i_in.length != '0 && i_in.dir == DIR)
  else $error("ocn_dma_sched: bad transfer at intake");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_term_valid && !i_term_ready |=> o_term_valid && $stable(
      o_term
  ))
  else $error("ocn_dma_sched: terminator changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SC_CUT |-> clen_r != '0 && xlen_t'(clen_r) <= desc_r.remain)
  else $error("ocn_dma_sched: chunk longer than the transfer");
`endif

endmodule
