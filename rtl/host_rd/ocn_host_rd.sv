module ocn_host_rd
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC
) (
    input logic i_clk,
    input logic i_rst_n,

    // control requests
    input  logic     i_ctl_valid,
    output logic     o_ctl_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the host limits fields of a request are read
    input  ctl_req_t i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_ctl_rsp_valid,
    input  logic     i_ctl_rsp_ready,
    output ctl_rsp_t o_ctl_rsp,

    // sqe fetch client
    input  logic      i_fetch_rd_valid,
    output logic      o_fetch_rd_ready,
    input  host_req_t i_fetch_rd,
    output logic      o_fetch_sent_valid,
    output logic      o_fetch_sent_drop,
    output logic      o_fetch_rdata_valid,
    input  logic      i_fetch_rdata_ready,
    output rd_beat_t  o_fetch_rdata,

    // prp list client
    input  logic      i_prp_list_rd_valid,
    output logic      o_prp_list_rd_ready,
    input  host_req_t i_prp_list_rd,
    output logic      o_prp_list_rdata_valid,
    input  logic      i_prp_list_rdata_ready,
    output rd_beat_t  o_prp_list_rdata,

    // sgl list client
    input  logic      i_sgl_list_rd_valid,
    output logic      o_sgl_list_rd_ready,
    input  host_req_t i_sgl_list_rd,
    output logic      o_sgl_list_rdata_valid,
    input  logic      i_sgl_list_rdata_ready,
    output rd_beat_t  o_sgl_list_rdata,

    // h2b data client
    input  logic      i_data_rd_valid,
    output logic      o_data_rd_ready,
    input  host_req_t i_data_rd,
    output logic      o_data_rdata_valid,
    input  logic      i_data_rdata_ready,
    output rd_beat_t  o_data_rdata,

    // host read channels
    output logic                   o_host_arvalid,
    input  logic                   i_host_arready,
    output logic   [HOST_ID_W-1:0] o_host_arid,
    output haddr_t                 o_host_araddr,
    output logic   [          7:0] o_host_arlen,
    output logic   [          2:0] o_host_arsize,
    output logic   [          1:0] o_host_arburst,
    output func_t                  o_host_aruser,
    input  logic                   i_host_rvalid,
    output logic                   o_host_rready,
    input  logic   [HOST_ID_W-1:0] i_host_rid,
    input  data_t                  i_host_rdata,
    input  logic   [          1:0] i_host_rresp,
    input  logic                   i_host_rlast,

    input  logic [FUNCS-1:0] i_func_rst,
    output logic [FUNCS-1:0] o_rd_idle
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int BURST_BEATS = MAX_BURST_BYTES / BEAT_BYTES;
  localparam int BEAT_W = $clog2(BURST_BEATS);
  localparam int OFFSET_W = $clog2(MAX_BURST_BYTES);
  localparam int SLOTS = HOST_RD_SLOTS;

  // Slot map: data reads own IDs 0 to 79, list reads 80 to 95 and SQE
  // fetches 96 to 127, so each group has its own bank of the reorder RAM.
  localparam int LIST_BASE = DATA_RD_SLOTS;
  localparam int FETCH_BASE = DATA_RD_SLOTS + LIST_RD_SLOTS;
  localparam int DATA_IDX_W = $clog2(DATA_RD_SLOTS);
  localparam int LIST_IDX_W = $clog2(LIST_RD_SLOTS);
  localparam int FETCH_IDX_W = $clog2(FETCH_RD_SLOTS);
  localparam int DATA_CNT_W = $clog2(DATA_RD_SLOTS + 1);
  localparam int FETCH_CNT_W = $clog2(FETCH_RD_SLOTS + 1);
  localparam int LIST_PER_FUNC = 4;
  localparam int LIST_CNT_W = $clog2(LIST_PER_FUNC + 1);
  localparam int FUNC_IDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int OUTST_W = $clog2(SLOTS + 8 + 1);

  // data byte limit and the room left under it, both in beats
  localparam int LIMIT_W = 16 - BEAT_SHIFT;
  localparam int ROOM_W = LIMIT_W + 2;
  localparam logic [LIMIT_W-1:0] DEF_LIMIT_BEATS = LIMIT_W'(DEF_DATA_RD_BYTES / BEAT_BYTES);

  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'(BEAT_SHIFT);

  typedef logic [HOST_ID_W-1:0] id_t;
  typedef logic [BEAT_W-1:0] beat_t;

  typedef struct packed {
    host_req_t req;
    beat_t     len;
  } rd_req_t;

  typedef struct packed {
    id_t    id;
    haddr_t addr;
    beat_t  len;
    func_t  user;
  } ar_t;

  // beats of the aligned range minus one
  function automatic beat_t burst_len(logic [OFFSET_W-1:0] offset, blen_t length);
    return beat_t'(({1'b0, offset} + (OFFSET_W + 1)'(length) - 1'b1) >> BEAT_SHIFT) -
        offset[OFFSET_W-1:BEAT_SHIFT];
  endfunction

  // a one-function build ignores the function number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FUNC_IDX_W-1:0] func_index(func_t func);
    return (FUNCS > 1) ? FUNC_IDX_W'(func) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // control
  logic                            ctl_take;
  logic                            ctl_ok;
  logic                            ctl_rsp_valid_r;
  logic                            running_r;
  ctl_rsp_t                        ctl_rsp_r;
  logic        [   DATA_CNT_W-1:0] slot_limit_r;
  logic        [      LIMIT_W-1:0] limit_beats_r;
  logic        [      LIMIT_W-1:0] ctl_limit_beats;
  logic signed [       ROOM_W-1:0] delta_r;
  logic signed [       ROOM_W-1:0] room_r;

  // client request queues
  rd_req_t                         fetch_in;
  rd_req_t                         prp_in;
  rd_req_t                         sgl_in;
  rd_req_t                         data_in;
  logic                            fetch_in_ready;
  logic                            prp_in_ready;
  logic                            sgl_in_ready;
  logic                            data_in_ready;
  logic                            fetch_q_valid;
  logic                            prp_q_valid;
  logic                            sgl_q_valid;
  logic                            data_q_valid;
  rd_req_t                         fetch_q;
  rd_req_t                         prp_q;
  rd_req_t                         sgl_q;
  rd_req_t                         data_q;

  // arbitration
  logic                            ar_in_ready;
  logic                            ar_in_valid;
  ar_t                             ar_in;
  logic                            ar_out_valid;
  ar_t                             ar_out;
  logic                            fetch_ok;
  logic                            fetch_drop;
  logic                            fetch_sent_valid_r;
  logic                            fetch_sent_drop_r;
  func_t                           fetch_sent_func_r;
  logic                            prp_func_full;
  logic                            sgl_func_full;
  logic                            data_fits;
  logic                            prp_ok;
  logic                            sgl_ok;
  logic                            data_ok;
  logic                            prp_in_rst;
  logic                            sgl_in_rst;
  logic                            data_in_rst;
  logic                            drop;
  logic                            go;
  logic                            cand_prp;
  logic                            cand_sgl;
  logic                            cand_data;
  logic                            pick_any;
  logic                            pick_fetch;
  logic                            pick_prp;
  logic                            pick_sgl;
  logic                            pick_list;
  logic                            pick_data;
  logic                            list_turn_r;
  rd_req_t                         pick_req;
  id_t                             pick_id;

  // slot groups
  logic        [  FETCH_IDX_W-1:0] fetch_head_r;
  logic        [  FETCH_CNT_W-1:0] fetch_count_r;
  logic        [   DATA_IDX_W-1:0] data_head_r;
  logic        [   DATA_CNT_W-1:0] data_count_r;
  logic        [LIST_RD_SLOTS-1:0] list_free_r;
  logic        [   LIST_IDX_W-1:0] list_pick;
  logic        [   LIST_CNT_W-1:0] list_cnt_r         [FUNCS];

  // reorder side
  logic                            fetch_pop;
  logic                            data_pop;
  beat_t                           data_pop_len;
  logic                            list_pop;
  logic        [   LIST_IDX_W-1:0] list_pop_slot;
  func_t                           list_pop_func;
  logic        [              3:0] done_valid;
  func_t       [              3:0] done_func;
  logic        [              3:0] accept_valid;
  func_t       [              3:0] accept_func;

  // control requests
  assign ctl_take = i_ctl_valid && o_ctl_ready;
  assign ctl_ok = i_ctl.op == CTL_HOST_LIMITS && i_ctl.arg0[6:0] != '0 &&
      i_ctl.arg0[6:0] <= 7'(DATA_RD_SLOTS);
  assign ctl_limit_beats = i_ctl.arg0[31:16+BEAT_SHIFT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_rsp_valid_r <= 1'b0;
      slot_limit_r    <= DATA_CNT_W'(DATA_RD_SLOTS);
      limit_beats_r   <= DEF_LIMIT_BEATS;
      delta_r         <= '0;
    end else begin
      delta_r <= '0;
      if (ctl_take) begin
        ctl_rsp_valid_r <= 1'b1;
        if (ctl_ok) begin
          slot_limit_r  <= DATA_CNT_W'(i_ctl.arg0[6:0]);
          limit_beats_r <= ctl_limit_beats;
          delta_r       <= ROOM_W'(ctl_limit_beats) - ROOM_W'(limit_beats_r);
        end
      end else if (i_ctl_rsp_ready) begin
        ctl_rsp_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctl_take) begin
      ctl_rsp_r.op    <= i_ctl.op;
      ctl_rsp_r.func  <= i_ctl.func;
      ctl_rsp_r.index <= i_ctl.index;
      ctl_rsp_r.rc    <= ctl_ok ? CR_OK : CR_INVALID;
      ctl_rsp_r.data  <= '0;
    end
  end

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  assign o_ctl_ready = !ctl_rsp_valid_r && running_r;
  assign o_ctl_rsp_valid = ctl_rsp_valid_r;
  assign o_ctl_rsp = ctl_rsp_r;

  // client request queues
  assign fetch_in.req = i_fetch_rd;
  assign fetch_in.len = burst_len(i_fetch_rd.addr[OFFSET_W-1:0], i_fetch_rd.length);
  assign prp_in.req = i_prp_list_rd;
  assign prp_in.len = burst_len(i_prp_list_rd.addr[OFFSET_W-1:0], i_prp_list_rd.length);
  assign sgl_in.req = i_sgl_list_rd;
  assign sgl_in.len = burst_len(i_sgl_list_rd.addr[OFFSET_W-1:0], i_sgl_list_rd.length);
  assign data_in.req = i_data_rd;
  assign data_in.len = burst_len(i_data_rd.addr[OFFSET_W-1:0], i_data_rd.length);

  ocn_skid #(
      .WIDTH($bits(rd_req_t))
  ) u_fetch_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_fetch_rd_valid),
      .o_in_ready (fetch_in_ready),
      .i_in_data  (fetch_in),
      .o_out_valid(fetch_q_valid),
      .i_out_ready(pick_fetch || fetch_drop),
      .o_out_data (fetch_q)
  );

  ocn_skid #(
      .WIDTH($bits(rd_req_t))
  ) u_prp_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_prp_list_rd_valid),
      .o_in_ready (prp_in_ready),
      .i_in_data  (prp_in),
      .o_out_valid(prp_q_valid),
      .i_out_ready(pick_prp),
      .o_out_data (prp_q)
  );

  ocn_skid #(
      .WIDTH($bits(rd_req_t))
  ) u_sgl_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_sgl_list_rd_valid),
      .o_in_ready (sgl_in_ready),
      .i_in_data  (sgl_in),
      .o_out_valid(sgl_q_valid),
      .i_out_ready(pick_sgl),
      .o_out_data (sgl_q)
  );

  ocn_skid #(
      .WIDTH($bits(rd_req_t))
  ) u_data_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_data_rd_valid),
      .o_in_ready (data_in_ready),
      .i_in_data  (data_in),
      .o_out_valid(data_q_valid),
      .i_out_ready(pick_data),
      .o_out_data (data_q)
  );

  assign o_fetch_rd_ready = fetch_in_ready;
  assign o_prp_list_rd_ready = prp_in_ready;
  assign o_sgl_list_rd_ready = sgl_in_ready;
  assign o_data_rd_ready = data_in_ready;

  // ar arbitration: fetch, then list, then data
  always_comb begin
    list_pick = '0;
    for (int slot = LIST_RD_SLOTS - 1; slot >= 0; slot--) begin
      if (list_free_r[slot]) begin
        list_pick = LIST_IDX_W'(slot);
      end
    end
  end

  // Reads of a function in reset are dropped here rather than issued, so
  // after the start only reads already in the AR register go out. The fetch
  // engine learns of each fetch read leaving the queue, in order and a cycle
  // later, and makes up the SQEs of a dropped one. A dropped list or data
  // read takes its slot as usual and is answered from the reorder side with
  // zero data marked as failed, in its place in the client order.
  assign fetch_drop = fetch_q_valid && i_func_rst[func_index(fetch_q.req.func)];
  assign fetch_ok   = fetch_q_valid && !fetch_drop && fetch_count_r != FETCH_CNT_W'(FETCH_RD_SLOTS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_sent_valid_r <= 1'b0;
      fetch_sent_drop_r  <= 1'b0;
    end else begin
      fetch_sent_valid_r <= pick_fetch || fetch_drop;
      fetch_sent_drop_r  <= fetch_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_sent_func_r <= fetch_q.req.func;
  end

  assign o_fetch_sent_valid = fetch_sent_valid_r;
  assign o_fetch_sent_drop = fetch_sent_drop_r;
  assign prp_func_full = list_cnt_r[func_index(prp_q.req.func)] == LIST_CNT_W'(LIST_PER_FUNC);
  assign sgl_func_full = list_cnt_r[func_index(sgl_q.req.func)] == LIST_CNT_W'(LIST_PER_FUNC);
  assign prp_ok = prp_q_valid && list_free_r != '0 && !prp_func_full;
  assign sgl_ok = sgl_q_valid && list_free_r != '0 && !sgl_func_full;

  // A data read that does not fit the byte limit still goes when no data read
  // is outstanding, so a limit below one burst cannot stall the client.
  assign data_fits = room_r > $signed(ROOM_W'(data_q.len)) || data_count_r == '0;
  assign data_ok = data_q_valid && data_count_r < slot_limit_r && data_fits;

  assign prp_in_rst = i_func_rst[func_index(prp_q.req.func)];
  assign sgl_in_rst = i_func_rst[func_index(sgl_q.req.func)];
  assign data_in_rst = i_func_rst[func_index(data_q.req.func)];

  // a drop needs no AR room and takes the slot pick ahead of any issue
  assign drop = (prp_ok && prp_in_rst) || (sgl_ok && sgl_in_rst) || (data_ok && data_in_rst);
  assign go = ar_in_ready || drop;
  assign cand_prp = prp_ok && (prp_in_rst == drop);
  assign cand_sgl = sgl_ok && (sgl_in_rst == drop);
  assign cand_data = data_ok && (data_in_rst == drop);

  assign pick_fetch = go && !drop && fetch_ok;
  assign pick_list = go && !pick_fetch && (cand_prp || cand_sgl);
  assign pick_sgl = pick_list && cand_sgl && (!cand_prp || list_turn_r);
  assign pick_prp = pick_list && !pick_sgl;
  assign pick_data = go && !pick_fetch && !(cand_prp || cand_sgl) && cand_data;
  assign pick_any = pick_fetch || pick_list || pick_data;

  always_comb begin
    pick_req = data_q;
    pick_id  = id_t'(data_head_r);
    if (pick_fetch) begin
      pick_req = fetch_q;
      pick_id  = id_t'(FETCH_BASE) + id_t'(fetch_head_r);
    end else if (pick_prp) begin
      pick_req = prp_q;
      pick_id  = id_t'(LIST_BASE) + id_t'(list_pick);
    end else if (pick_sgl) begin
      pick_req = sgl_q;
      pick_id  = id_t'(LIST_BASE) + id_t'(list_pick);
    end
  end

  assign ar_in_valid = pick_any && !drop;
  assign ar_in.id = pick_id;
  assign ar_in.addr = pick_req.req.addr;
  assign ar_in.len = pick_req.len;
  assign ar_in.user = pick_req.req.func;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_turn_r <= 1'b0;
    end else if (pick_list) begin
      list_turn_r <= pick_prp;
    end
  end

  ocn_skid #(
      .WIDTH($bits(ar_t))
  ) u_ar (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (ar_in_valid),
      .o_in_ready (ar_in_ready),
      .i_in_data  (ar_in),
      .o_out_valid(ar_out_valid),
      .i_out_ready(i_host_arready),
      .o_out_data (ar_out)
  );

  assign o_host_arvalid = ar_out_valid;
  assign o_host_arid = ar_out.id;
  assign o_host_araddr = ar_out.addr;
  assign o_host_arlen = 8'(ar_out.len);
  assign o_host_arsize = AXI_SIZE_BEAT;
  assign o_host_arburst = AXI_INCR;
  assign o_host_aruser = ar_out.user;

  // fetch and data slots are rings, freed in issue order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_head_r  <= '0;
      fetch_count_r <= '0;
      data_head_r   <= '0;
      data_count_r  <= '0;
    end else begin
      if (pick_fetch) begin
        fetch_head_r <= fetch_head_r + 1'b1;
      end
      if (pick_fetch && !fetch_pop) begin
        fetch_count_r <= fetch_count_r + 1'b1;
      end else if (fetch_pop && !pick_fetch) begin
        fetch_count_r <= fetch_count_r - 1'b1;
      end

      if (pick_data) begin
        data_head_r <= (data_head_r == DATA_IDX_W'(DATA_RD_SLOTS - 1)) ? '0 : data_head_r + 1'b1;
      end
      if (pick_data && !data_pop) begin
        data_count_r <= data_count_r + 1'b1;
      end else if (data_pop && !pick_data) begin
        data_count_r <= data_count_r - 1'b1;
      end
    end
  end

  // data bytes in flight, as room left under the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= ROOM_W'(DEF_LIMIT_BEATS);
    end else begin
      room_r <= room_r + delta_r
          + (data_pop ? ROOM_W'(data_pop_len) + 1'b1 : '0)
          - (pick_data ? ROOM_W'(data_q.len) + 1'b1 : '0);
    end
  end

  // list slots are shared, freed in any order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_free_r <= '1;
    end else begin
      for (int slot = 0; slot < LIST_RD_SLOTS; slot++) begin
        if (list_pop && list_pop_slot == LIST_IDX_W'(slot)) begin
          list_free_r[slot] <= 1'b1;
        end else if (pick_list && list_pick == LIST_IDX_W'(slot)) begin
          list_free_r[slot] <= 1'b0;
        end
      end
    end
  end

  for (genvar func = 0; func < FUNCS; func++) begin : g_list_cnt
    logic inc;
    logic dec;

    assign inc = pick_list && func_index(pick_req.req.func) == FUNC_IDX_W'(func);
    assign dec = list_pop && func_index(list_pop_func) == FUNC_IDX_W'(func);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        list_cnt_r[func] <= '0;
      end else if (inc && !dec) begin
        list_cnt_r[func] <= list_cnt_r[func] + 1'b1;
      end else if (dec && !inc) begin
        list_cnt_r[func] <= list_cnt_r[func] - 1'b1;
      end
    end
  end

  // read data, reorder RAM and client streams
  assign o_host_rready = running_r;

  ocn_host_rd_reorder #(
      .BEAT_W(BEAT_W)
  ) u_reorder (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_alloc_valid         (pick_any),
      .i_alloc_drop          (drop),
      .i_alloc_id            (pick_id),
      .i_alloc_len           (pick_req.len),
      .i_alloc_func          (pick_req.req.func),
      .i_alloc_prp           (pick_prp),
      .i_alloc_sgl           (pick_sgl),
      .o_fetch_pop           (fetch_pop),
      .o_data_pop            (data_pop),
      .o_data_pop_len        (data_pop_len),
      .o_list_pop            (list_pop),
      .o_list_pop_slot       (list_pop_slot),
      .o_list_pop_func       (list_pop_func),
      .i_host_rvalid         (i_host_rvalid && o_host_rready),
      .i_host_rid            (i_host_rid),
      .i_host_rdata          (i_host_rdata),
      .i_host_rresp          (i_host_rresp),
      .i_host_rlast          (i_host_rlast),
      .o_fetch_rdata_valid   (o_fetch_rdata_valid),
      .i_fetch_rdata_ready   (i_fetch_rdata_ready),
      .o_fetch_rdata         (o_fetch_rdata),
      .o_prp_list_rdata_valid(o_prp_list_rdata_valid),
      .i_prp_list_rdata_ready(i_prp_list_rdata_ready),
      .o_prp_list_rdata      (o_prp_list_rdata),
      .o_sgl_list_rdata_valid(o_sgl_list_rdata_valid),
      .i_sgl_list_rdata_ready(i_sgl_list_rdata_ready),
      .o_sgl_list_rdata      (o_sgl_list_rdata),
      .o_data_rdata_valid    (o_data_rdata_valid),
      .i_data_rdata_ready    (i_data_rdata_ready),
      .o_data_rdata          (o_data_rdata),
      .o_done_valid          (done_valid),
      .o_done_func           (done_func)
  );

  // outstanding reads per function, from request accepted to last beat taken
  // or to the drop of a fetch read
  assign accept_valid = {
    i_data_rd_valid && o_data_rd_ready,
    i_sgl_list_rd_valid && o_sgl_list_rd_ready,
    i_prp_list_rd_valid && o_prp_list_rd_ready,
    i_fetch_rd_valid && o_fetch_rd_ready
  };
  assign accept_func = {i_data_rd.func, i_sgl_list_rd.func, i_prp_list_rd.func, i_fetch_rd.func};

  ocn_host_outstanding #(
      .FUNCS  (FUNCS),
      .INCS   (4),
      .DECS   (5),
      .COUNT_W(OUTST_W)
  ) u_outstanding (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_inc_valid(accept_valid),
      .i_inc_func (accept_func),
      .i_dec_valid({fetch_sent_drop_r, done_valid}),
      .i_dec_func ({fetch_sent_func_r, done_func}),
      .o_idle     (o_rd_idle)
  );

`ifndef SYNTHESIS
  // data beats in flight, kept only to check the room count
  logic [ROOM_W-1:0] data_beats_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_beats_r <= '0;
    end else begin
      data_beats_r <= data_beats_r
          + (pick_data ? ROOM_W'(data_q.len) + 1'b1 : '0)
          - (data_pop ? ROOM_W'(data_pop_len) + 1'b1 : '0);
    end
  end

  function automatic int list_held();
    int held = 0;
    for (int func = 0; func < FUNCS; func++) held += int'(list_cnt_r[func]);
    return held;
  endfunction

  function automatic logic req_legal(logic [OFFSET_W-1:0] offset, blen_t length);
    return length != '0 && length <= blen_t'(MAX_BURST_BYTES) &&
        {1'b0, offset} + (OFFSET_W + 1)'(length) <= (OFFSET_W + 1)'(MAX_BURST_BYTES);
  endfunction

  // client requests
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch_rd_valid |-> req_legal(
      i_fetch_rd.addr[OFFSET_W-1:0], i_fetch_rd.length
  ))
  else $error("ocn_host_rd: illegal fetch read");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prp_list_rd_valid |-> req_legal(
      i_prp_list_rd.addr[OFFSET_W-1:0], i_prp_list_rd.length
  ))
  else $error("ocn_host_rd: illegal prp list read");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sgl_list_rd_valid |-> req_legal(
      i_sgl_list_rd.addr[OFFSET_W-1:0], i_sgl_list_rd.length
  ))
  else $error("ocn_host_rd: illegal sgl list read");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_rd_valid |-> req_legal(
      i_data_rd.addr[OFFSET_W-1:0], i_data_rd.length
  ))
  else $error("ocn_host_rd: illegal data read");

  // ar channel
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_arvalid && !i_host_arready |=> o_host_arvalid && $stable(
      {o_host_arid, o_host_araddr, o_host_arlen, o_host_arsize, o_host_arburst, o_host_aruser}
  ))
  else $error("ocn_host_rd: AR changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_arvalid |-> o_host_arburst == AXI_INCR && o_host_arsize == AXI_SIZE_BEAT &&
      o_host_arlen < 8'(BURST_BEATS) &&
      {1'b0, o_host_araddr[OFFSET_W-1:BEAT_SHIFT]} + o_host_arlen[BEAT_W:0] < (BEAT_W + 1)'(BURST_BEATS))
  else $error("ocn_host_rd: AR burst crosses 512 bytes");

  // reads of a function issued on AR while it is in reset, which can only be
  // reads already in the AR register at the start
  localparam int AR_DEPTH = 2;
  logic ar_fire;
  logic [1:0] late_read_r[FUNCS];

  assign ar_fire = o_host_arvalid && i_host_arready;

  always_ff @(posedge i_clk) begin
    for (int func = 0; func < FUNCS; func++) begin
      if (!i_rst_n || !i_func_rst[func]) begin
        late_read_r[func] <= '0;
      end else if (ar_fire && func_index(o_host_aruser) == FUNC_IDX_W'(func)) begin
        late_read_r[func] <= late_read_r[func] + 1'b1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire && i_func_rst[func_index(
      o_host_aruser
  )] |-> late_read_r[func_index(
      o_host_aruser
  )] < 2'(AR_DEPTH))
  else $error("ocn_host_rd: read issued after its function's reset started");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_in_valid |-> !i_func_rst[func_index(
      pick_req.req.func
  )])
  else $error("ocn_host_rd: read of a function in reset picked for AR");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> pick_any && (pick_list ||
      pick_data) && i_func_rst[func_index(
      pick_req.req.func
  )])
  else $error("ocn_host_rd: drop of a read outside a reset");

  // slots
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_count_r <= FETCH_CNT_W'(FETCH_RD_SLOTS) && data_count_r <= DATA_CNT_W'(DATA_RD_SLOTS))
  else $error("ocn_host_rd: ring overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      list_free_r
  ) + list_held() == LIST_RD_SLOTS)
  else $error("ocn_host_rd: list slot lost");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_list |-> list_free_r[list_pick])
  else $error("ocn_host_rd: list slot taken twice");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_r == $signed(
      ROOM_W'(limit_beats_r) - data_beats_r
  ) - delta_r)
  else $error("ocn_host_rd: data room count wrong");
  for (genvar func = 0; func < FUNCS; func++) begin : g_list_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        list_cnt_r[func] <= LIST_CNT_W'(LIST_PER_FUNC))
    else $error("ocn_host_rd: list slots per function exceeded");
  end

  // control
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl_rsp_valid && !i_ctl_rsp_ready |=> o_ctl_rsp_valid && $stable(
      o_ctl_rsp
  ))
  else $error("ocn_host_rd: control response changed while stalled");
`endif

endmodule
