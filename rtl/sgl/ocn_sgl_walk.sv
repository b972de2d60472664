module ocn_sgl_walk
  import ocn_pkg::*;
  import ocn_sgl_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [FUNCS-1:0] i_func_rst,

    input  logic  i_run_valid,
    input  slot_t i_run_slot,
    output logic  o_run_take,

    output logic                            o_chunk_rd_en,
    output slot_t                           o_chunk_rd_slot,
    input  logic  [$bits(slot_chunk_t)-1:0] i_chunk_rd_data,

    output slot_t  o_view_slot,
    input  logic   i_view_fresh,
    input  logic   i_view_begun,
    input  logic   i_view_abort,
    input  logic   i_view_rd_err,
    input  nseg_t  i_view_nseg,
    input  piece_t i_view_pieces,

    output logic [       BANKS-1:0] o_desc_rd_en,
    output logic [SLOT_W+ROW_W-1:0] o_desc_rd_addr,
    input  logic [            63:0] i_desc_rd_data[BANKS],

    output logic                          o_ring_wr_en,
    output logic      [SLOT_W+RING_W-1:0] o_ring_wr_addr,
    output ring_seg_t                     o_ring_wr_data,

    output logic      o_req_valid,
    input  logic      i_req_room,
    output list_req_t o_req,

    input logic  i_done_valid,
    input func_t i_done_func,

    output logic       o_exit_valid,
    output walk_exit_t o_exit
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int LCNT_W = $clog2(LIST_RD_PER_FUNC + 1);
  localparam int CUR_W = $bits(cursor_t);

  typedef enum logic [4:0] {
    W_IDLE,
    W_LOAD,
    W_CHECK,
    W_STEP0,
    W_STEP1,
    W_STEP2,
    W_LIMIT,
    W_STEP3,
    W_DREAD,
    W_DLOAD,
    W_DECODE,
    W_RQ0,
    W_RQ1,
    W_RQ2,
    W_ISA,
    W_ISB,
    W_PARK,
    W_ERR0,
    W_ERR1,
    W_EXIT
  } walk_state_e;

  walk_state_e state_r;
  slot_t slot_r;

  // cursor in work
  xlen_t off_r;
  haddr_t addr_r;
  logic carry_r;
  logic [31:0] rem_r;
  logic bucket_r;
  haddr_t list_addr_r;
  left_t list_left_r;
  logic list_last_r;
  logic in_list_r;
  win_t win_head_r;
  win_t win_count_r;
  loop_t loops_r;

  // chunk in work
  dir_e dir_r;
  xlen_t coff_r;
  xlen_t cend_r;
  logic [127:0] sgl1_r;
  logic xlast_r;
  func_t func_r;

  // slot flags
  logic fresh_r;
  logic begun_r;
  logic abort_r;
  logic rd_err_r;
  nseg_t nseg_r;
  piece_t pieces_r;
  logic cut_r;

  // step values
  logic emit_r;
  xlen_t bound_r;
  xlen_t take_r;
  clen_t limit_r;
  logic [8:0] lo_r;

  // descriptor in decode
  logic [127:0] desc_r;
  logic desc_last_r;
  logic high_pair_r;

  // list read values
  logic [4:0] count_r;
  logic [9:0] room_r;
  logic [8:0] bytes_r;
  logic [8:0] bytes_a_r;
  logic [8:0] bytes_b_r;
  logic split_r;
  logic [31:0] next_lo_r;
  logic next_carry_r;
  logic [31:0] next_hi_r;
  left_t next_left_r;
  logic [BEAT_W-1:0] beats_a_r;
  logic [BEAT_W-1:0] beats_b_r;

  // exit
  exit_kind_e exit_kind_r;
  logic err_r;
  logic [7:0] sc_r;
  xlen_t err_base_r;
  clen_t err_len_r;

  // list reads outstanding per function
  logic [LCNT_W-1:0] fcnt_r[FUNCS];
  logic [LCNT_W-1:0] fcnt_now;
  logic [FIDX_W-1:0] fidx;
  logic rst_now;

  slot_chunk_t chunk_in;
  cursor_t cur_rd;
  cursor_t cur_wr;
  logic [CUR_W-1:0] cur_rd_data;

  // descriptor fields
  logic [3:0] dtype;
  logic [3:0] dsub;
  logic [31:0] dlen;
  haddr_t daddr;
  logic seg_bad;
  logic [9:0] span_a;
  logic [8:0] bytes;
  logic [8:0] bytes_b;
  logic read_ok;
  logic restart;
  logic [8:0] lo;
  logic cut_now;

  assign chunk_in = slot_chunk_t'(i_chunk_rd_data);
  assign cur_rd = cursor_t'(cur_rd_data);
  assign fidx = FIDX_W'(func_r);
  assign rst_now = i_func_rst[fidx];
  assign fcnt_now = fcnt_r[fidx];

  assign dtype = desc_r[127:124];
  assign dsub = desc_r[123:120];
  assign dlen = desc_r[95:64];
  assign daddr = desc_r[63:0];

  // segment descriptors may only end a list that is not a last segment
  assign seg_bad = (in_list_r && list_last_r) || !desc_last_r || dlen == '0 || dlen[3:0] != '0 ||
      daddr[2:0] != '0 || loops_r == loop_t'(LOOP_LIMIT - 1);

  assign restart = !begun_r && (fresh_r || off_r > coff_r);

  // host bursts: a data piece counts the 512-byte blocks it touches, and a
  // bit bucket counts its length from address 0
  assign lo = bucket_r ? 9'd0 : addr_r[8:0];
  assign cut_now = pieces_r >= piece_t'(CUT_OPEN) && off_r[2:0] == 3'd0;

  assign bytes = {count_r, 4'b0000};
  assign bytes_b = bytes_r - bytes_a_r;
  assign span_a = {5'b00000, list_addr_r[4:0]} + {1'b0, bytes_a_r} - 10'd1;
  assign read_ok = i_req_room &&
      ({1'b0, fcnt_now} + (split_r ? 4'd2 : 4'd1)) <= 4'(LIST_RD_PER_FUNC);

  assign o_run_take = state_r == W_IDLE && i_run_valid;
  assign o_chunk_rd_en = o_run_take;
  assign o_chunk_rd_slot = i_run_slot;
  assign o_view_slot = slot_r;

  // state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= W_IDLE;
    end else begin
      unique case (state_r)
        W_IDLE:  if (i_run_valid) state_r <= W_LOAD;
        W_LOAD:  state_r <= W_CHECK;
        W_CHECK: begin
          if (rst_now || abort_r || rd_err_r) begin
            state_r <= W_ERR0;
          end else if (restart) begin
            state_r <= W_DECODE;
          end else begin
            state_r <= W_STEP0;
          end
        end
        W_STEP0: begin
          if (off_r == cend_r || cut_now) begin
            state_r <= W_EXIT;
          end else if (rst_now) begin
            state_r <= W_ERR0;
          end else if (rem_r != '0) begin
            state_r <= W_STEP1;
          end else if (win_head_r != win_count_r) begin
            state_r <= W_DREAD;
          end else if (in_list_r && list_left_r != '0) begin
            state_r <= W_RQ0;
          end else begin
            state_r <= W_ERR0;
          end
        end
        W_STEP1: state_r <= W_STEP2;
        W_STEP2: state_r <= W_LIMIT;
        W_LIMIT: state_r <= W_STEP3;
        W_STEP3: state_r <= W_STEP0;
        W_DREAD: state_r <= W_DLOAD;
        W_DLOAD: state_r <= W_DECODE;
        W_DECODE: begin
          if (dsub != '0 || dtype > DT_LAST || (dtype == DT_BUCKET && dir_r == DIR_H2B)) begin
            state_r <= W_ERR0;
          end else if (dtype >= DT_SEGMENT && seg_bad) begin
            state_r <= W_ERR0;
          end else begin
            state_r <= W_STEP0;
          end
        end
        W_RQ0:   state_r <= W_RQ1;
        W_RQ1:   state_r <= W_RQ2;
        W_RQ2:   state_r <= read_ok ? W_ISA : W_EXIT;
        W_ISA:   state_r <= split_r ? W_ISB : W_PARK;
        W_ISB:   state_r <= W_PARK;
        W_PARK:  state_r <= W_EXIT;
        W_ERR0:  state_r <= W_ERR1;
        W_ERR1:  state_r <= W_EXIT;
        W_EXIT:  state_r <= W_IDLE;
        default: state_r <= W_IDLE;
      endcase
    end
  end

  // working registers
  always_ff @(posedge i_clk) begin
    unique case (state_r)
      W_IDLE: begin
        slot_r <= i_run_slot;
      end

      W_LOAD: begin
        off_r <= cur_rd.off;
        addr_r <= cur_rd.addr;
        carry_r <= 1'b0;
        rem_r <= cur_rd.rem;
        bucket_r <= cur_rd.bucket;
        list_addr_r <= cur_rd.list_addr;
        list_left_r <= cur_rd.list_left;
        list_last_r <= cur_rd.list_last;
        in_list_r <= cur_rd.in_list;
        win_head_r <= cur_rd.win_head;
        win_count_r <= cur_rd.win_count;
        loops_r <= cur_rd.loops;
        dir_r <= chunk_in.dir;
        coff_r <= chunk_in.off;
        cend_r <= chunk_in.end_off;
        sgl1_r <= chunk_in.sgl1;
        xlast_r <= chunk_in.xfer_last;
        func_r <= chunk_in.func;
        fresh_r <= i_view_fresh;
        begun_r <= i_view_begun;
        abort_r <= i_view_abort;
        rd_err_r <= i_view_rd_err;
        nseg_r <= i_view_nseg;
        pieces_r <= i_view_pieces;
        cut_r <= 1'b0;
        err_r <= 1'b0;
        sc_r <= SC_SUCCESS;
      end

      // restart from sgl1, or resume at the cursor
      W_CHECK: begin
        if (rst_now || abort_r || rd_err_r) begin
          err_r <= 1'b1;
          sc_r  <= SC_DATA_XFER_ERROR;
        end else begin
          begun_r <= 1'b1;
          if (restart) begin
            off_r <= '0;
            rem_r <= '0;
            in_list_r <= 1'b0;
            list_left_r <= '0;
            list_last_r <= 1'b0;
            win_head_r <= '0;
            win_count_r <= '0;
            loops_r <= '0;
            desc_r <= sgl1_r;
            desc_last_r <= 1'b1;
          end
        end
      end

      W_STEP0: begin
        addr_r[63:32] <= addr_r[63:32] + 32'(carry_r);
        carry_r <= 1'b0;
        if (off_r == cend_r || cut_now) begin
          exit_kind_r <= EX_FINAL;
          cut_r <= off_r != cend_r;
        end else if (rst_now) begin
          err_r <= 1'b1;
          sc_r  <= SC_DATA_XFER_ERROR;
        end else if (rem_r == '0 && win_head_r == win_count_r &&
                     !(in_list_r && list_left_r != '0)) begin
          err_r <= 1'b1;
          sc_r  <= SC_SGL_DATA_LEN_INVALID;
        end
      end

      // distance to the chunk start while skipping, else to its end, and the
      // bytes the burst count allows
      W_STEP1: begin
        emit_r  <= off_r >= coff_r;
        bound_r <= (off_r >= coff_r) ? cend_r - off_r : coff_r - off_r;
        lo_r    <= lo;
        if (pieces_r < piece_t'(CUT_OPEN)) begin
          limit_r <= clen_t'({piece_t'(CUT_OPEN) - pieces_r, 9'd0}) - clen_t'(lo);
        end else begin
          limit_r <= clen_t'(13'd8 - clen_t'(off_r[2:0]));
        end
      end

      W_STEP2: begin
        take_r <= (rem_r <= 32'(bound_r)) ? xlen_t'(rem_r) : bound_r;
      end

      W_LIMIT: begin
        if (emit_r && xlen_t'(limit_r) < take_r) begin
          take_r <= xlen_t'(limit_r);
        end
      end

      W_STEP3: begin
        rem_r <= rem_r - 32'(take_r);
        off_r <= off_r + take_r;
        {carry_r, addr_r[31:0]} <= {1'b0, addr_r[31:0]} + 33'(take_r);
        if (emit_r) begin
          nseg_r   <= nseg_r + nseg_t'(1);
          pieces_r <= pieces_r + piece_t'((clen_t'(lo_r) + clen_t'(take_r) + clen_t'(511)) >> 9);
        end
      end

      W_DREAD: begin
        desc_last_r <= list_left_r == '0 && win_head_r + win_t'(1) == win_count_r;
        high_pair_r <= win_head_r[0];
        win_head_r  <= win_head_r + win_t'(1);
      end

      W_DLOAD: begin
        desc_r <= high_pair_r ? {i_desc_rd_data[3], i_desc_rd_data[2]} :
            {i_desc_rd_data[1], i_desc_rd_data[0]};
      end

      W_DECODE: begin
        if (dsub != '0 || dtype > DT_LAST || (dtype == DT_BUCKET && dir_r == DIR_H2B)) begin
          err_r <= 1'b1;
          sc_r  <= SC_SGL_TYPE_INVALID;
        end else if (dtype >= DT_SEGMENT) begin
          if (seg_bad) begin
            err_r <= 1'b1;
            sc_r  <= SC_SGL_SEGMENT_INVALID;
          end else begin
            list_addr_r <= daddr;
            list_left_r <= dlen[31:4];
            list_last_r <= dtype == DT_LAST;
            in_list_r <= 1'b1;
            win_head_r <= '0;
            win_count_r <= '0;
            loops_r <= loops_r + loop_t'(1);
          end
        end else begin
          addr_r <= daddr;
          rem_r <= dlen;
          bucket_r <= dtype == DT_BUCKET;
          if (dtype == DT_DATA && dlen != '0) begin
            loops_r <= '0;
          end
        end
      end

      // window of up to 16 descriptors, split where it crosses 512 bytes
      W_RQ0: begin
        count_r <= (list_left_r < left_t'(WIN_DESC)) ? list_left_r[4:0] : 5'(WIN_DESC);
        room_r  <= 10'd512 - {1'b0, list_addr_r[8:0]};
      end

      W_RQ1: begin
        bytes_r <= bytes;
        split_r <= {1'b0, bytes} > room_r;
        bytes_a_r <= ({1'b0, bytes} > room_r) ? room_r[8:0] : bytes;
        {next_carry_r, next_lo_r} <= {1'b0, list_addr_r[31:0]} + 33'(bytes);
        next_left_r <= list_left_r - left_t'(count_r);
      end

      W_RQ2: begin
        next_hi_r   <= list_addr_r[63:32] + 32'(next_carry_r);
        beats_a_r   <= BEAT_W'(span_a[9:5]) + BEAT_W'(1);
        beats_b_r   <= BEAT_W'((10'(bytes_b) + 10'd31) >> 5);
        bytes_b_r   <= bytes_b;
        exit_kind_r <= EX_RETRY;
      end

      W_PARK: begin
        list_addr_r <= {next_hi_r, next_lo_r};
        list_left_r <= next_left_r;
        win_head_r  <= '0;
        win_count_r <= win_t'(count_r);
        exit_kind_r <= EX_READ;
      end

      W_ERR0: begin
        err_base_r <= (begun_r && off_r > coff_r) ? off_r : coff_r;
      end

      W_ERR1: begin
        err_len_r   <= clen_t'(cend_r - err_base_r);
        exit_kind_r <= EX_FINAL;
      end

      default: ;
    endcase
  end

  // cursors
  always_comb begin
    cur_wr = '0;
    cur_wr.off = off_r;
    cur_wr.addr = addr_r;
    cur_wr.rem = rem_r;
    cur_wr.bucket = bucket_r;
    cur_wr.list_addr = list_addr_r;
    cur_wr.list_left = list_left_r;
    cur_wr.list_last = list_last_r;
    cur_wr.in_list = in_list_r;
    cur_wr.win_head = win_head_r;
    cur_wr.win_count = win_count_r;
    cur_wr.loops = loops_r;
  end

  ocn_ram_1r1w #(
      .WIDTH(CUR_W),
      .DEPTH(SGL_SLOTS)
  ) u_cursor (
      .i_clk    (i_clk),
      .i_wr_en  (state_r == W_EXIT),
      .i_wr_addr(slot_r),
      .i_wr_data(cur_wr),
      .i_rd_en  (o_run_take),
      .i_rd_addr(i_run_slot),
      .o_rd_data(cur_rd_data)
  );

  // descriptor read, one qword pair per descriptor
  for (genvar b = 0; b < BANKS; b++) begin : g_desc_rd
    assign o_desc_rd_en[b] = state_r == W_DREAD && win_head_r[0] == 1'(b / 2);
  end
  assign o_desc_rd_addr = {slot_r, win_head_r[ROW_W:1]};

  // segment ring
  assign o_ring_wr_en = state_r == W_STEP3 && emit_r;
  assign o_ring_wr_addr = {slot_r, nseg_r[RING_W-1:0]};
  assign o_ring_wr_data.addr = bucket_r ? '0 : addr_r;
  assign o_ring_wr_data.length = clen_t'(take_r);
  assign o_ring_wr_data.bucket = bucket_r;

  // list read requests
  assign o_req_valid = state_r == W_ISA || state_r == W_ISB;
  always_comb begin
    o_req = '0;
    o_req.req.func = func_r;
    o_req.trk.slot = slot_r;
    o_req.trk.func = func_r;
    if (state_r == W_ISB) begin
      o_req.req.addr   = {next_hi_r, next_lo_r[31:9], 9'd0};
      o_req.req.length = blen_t'(bytes_b_r);
      o_req.trk.lane   = 2'd0;
      o_req.trk.qbase  = bytes_a_r[QW_W+2:3];
      o_req.trk.qcount = bytes_b_r[QW_W+3:3];
      o_req.trk.beats  = beats_b_r;
      o_req.trk.wake   = 1'b1;
    end else begin
      o_req.req.addr   = list_addr_r;
      o_req.req.length = blen_t'(bytes_a_r);
      o_req.trk.lane   = list_addr_r[4:3];
      o_req.trk.qbase  = '0;
      o_req.trk.qcount = bytes_a_r[QW_W+3:3];
      o_req.trk.beats  = beats_a_r;
      o_req.trk.wake   = !split_r;
    end
  end

  for (genvar f = 0; f < FUNCS; f++) begin : g_fcnt
    logic up;
    logic down;
    assign up   = o_req_valid && fidx == FIDX_W'(f);
    assign down = i_done_valid && FIDX_W'(i_done_func) == FIDX_W'(f);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fcnt_r[f] <= '0;
      end else if (up && !down) begin
        fcnt_r[f] <= fcnt_r[f] + LCNT_W'(1);
      end else if (down && !up) begin
        fcnt_r[f] <= fcnt_r[f] - LCNT_W'(1);
      end
    end
  end

  // exit
  assign o_exit_valid = state_r == W_EXIT;
  always_comb begin
    o_exit = '0;
    o_exit.slot = slot_r;
    o_exit.kind = exit_kind_r;
    o_exit.inval = exit_kind_r == EX_FINAL && (err_r || (xlast_r && !cut_r));
    o_exit.pieces = pieces_r;
    o_exit.rec.nseg = nseg_r;
    o_exit.rec.err = err_r;
    o_exit.rec.sc = sc_r;
    o_exit.rec.err_len = err_len_r;
  end

  // the high halves of the function index and the chunk offsets are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{i_done_func, func_r, desc_r[119:96], span_a[4:0], bytes_a_r[2:0],
                         bytes_b_r[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == W_STEP3 |-> take_r != '0 && 32'(take_r) <= rem_r)
  else $error("ocn_sgl_walk: empty or oversized step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ring_wr_en |-> nseg_r < nseg_t'(RING) && take_r <= xlen_t'(MAX_CHUNK_BYTES + 8))
  else $error("ocn_sgl_walk: ring overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) off_r <= cend_r || state_r inside {
      W_IDLE, W_LOAD, W_CHECK, W_ERR0, W_ERR1, W_EXIT})
  else $error("ocn_sgl_walk: walk passed the chunk end");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> o_req.req.length != '0 && {1'b0, o_req.req.addr[8:0]} + 10'(o_req.req.length) <= 10'd512)
  else $error("ocn_sgl_walk: list read crosses 512 bytes");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> fcnt_now < LCNT_W'(LIST_RD_PER_FUNC))
  else $error("ocn_sgl_walk: list reads over the function limit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == W_STEP3 && emit_r |->
      pieces_r + piece_t'((clen_t'(lo_r) + clen_t'(take_r) + clen_t'(511)) >> 9) <=
      piece_t'(CUT_BURSTS))
  else $error("ocn_sgl_walk: chunk over its host burst limit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == W_DREAD |-> win_head_r < win_count_r)
  else $error("ocn_sgl_walk: descriptor read past the window");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == W_EXIT && exit_kind_r == EX_FINAL && !err_r |-> nseg_r != '0)
  else $error("ocn_sgl_walk: chunk done without segments");
`endif

endmodule
