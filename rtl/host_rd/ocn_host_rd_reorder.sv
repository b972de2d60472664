module ocn_host_rd_reorder
  import ocn_pkg::*;
#(
    parameter int BEAT_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot taken at AR issue
    input logic                  i_alloc_valid,
    input logic                  i_alloc_drop,
    input logic  [HOST_ID_W-1:0] i_alloc_id,
    input logic  [   BEAT_W-1:0] i_alloc_len,
    input func_t                 i_alloc_func,
    input logic                  i_alloc_prp,
    input logic                  i_alloc_sgl,

    // slots released once their last beat leaves the RAM
    output logic                              o_fetch_pop,
    output logic                              o_data_pop,
    output logic  [               BEAT_W-1:0] o_data_pop_len,
    output logic                              o_list_pop,
    output logic  [$clog2(LIST_RD_SLOTS)-1:0] o_list_pop_slot,
    output func_t                             o_list_pop_func,

    // host read data
    input logic                  i_host_rvalid,
    input logic  [HOST_ID_W-1:0] i_host_rid,
    input data_t                 i_host_rdata,
    input logic  [          1:0] i_host_rresp,
    input logic                  i_host_rlast,

    // clients
    output logic     o_fetch_rdata_valid,
    input  logic     i_fetch_rdata_ready,
    output rd_beat_t o_fetch_rdata,
    output logic     o_prp_list_rdata_valid,
    input  logic     i_prp_list_rdata_ready,
    output rd_beat_t o_prp_list_rdata,
    output logic     o_sgl_list_rdata_valid,
    input  logic     i_sgl_list_rdata_ready,
    output rd_beat_t o_sgl_list_rdata,
    output logic     o_data_rdata_valid,
    input  logic     i_data_rdata_ready,
    output rd_beat_t o_data_rdata,

    // last beats handed over, for the outstanding counts
    output logic  [3:0] o_done_valid,
    output func_t [3:0] o_done_func
);

  localparam int BURST_BEATS = 2 ** BEAT_W;
  localparam int SLOTS = HOST_RD_SLOTS;
  localparam int LIST_BASE = DATA_RD_SLOTS;
  localparam int FETCH_BASE = DATA_RD_SLOTS + LIST_RD_SLOTS;
  localparam int DATA_IDX_W = $clog2(DATA_RD_SLOTS);
  localparam int LIST_IDX_W = $clog2(LIST_RD_SLOTS);
  localparam int FETCH_IDX_W = $clog2(FETCH_RD_SLOTS);

  localparam logic [1:0] AXI_OKAY = 2'b00;

  typedef logic [HOST_ID_W-1:0] id_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [LIST_IDX_W-1:0] list_idx_t;

  // per-slot state
  logic      [      SLOTS-1:0] done_r;
  logic      [      SLOTS-1:0] err_r;
  logic      [      SLOTS-1:0] drop_r;
  logic      [      SLOTS-1:0] done_set;
  logic      [      SLOTS-1:0] done_clear;
  beat_t                       rcv_beat_r      [SLOTS];
  beat_t                       slot_len_r      [SLOTS];
  func_t                       slot_func_r     [SLOTS];

  // read data
  logic                        r_valid_r;
  id_t                         r_id_r;
  data_t                       r_data_r;
  logic                        r_err_r;
  logic                        r_last_r;
  beat_t                       r_beat;
  logic                        r_to_data;
  logic                        r_to_list;
  logic                        r_to_fetch;

  // client order
  logic      [FETCH_IDX_W-1:0] fetch_tail_r;
  logic      [ DATA_IDX_W-1:0] data_tail_r;
  list_idx_t                   alloc_list_idx;
  logic                        prp_order_ready;
  logic                        sgl_order_ready;
  logic                        prp_order_valid;
  logic                        sgl_order_valid;
  list_idx_t                   prp_order_slot;
  list_idx_t                   sgl_order_slot;
  logic      [   LIST_IDX_W:0] prp_order_count;
  logic      [   LIST_IDX_W:0] sgl_order_count;

  // streams
  id_t                         fetch_head_id;
  id_t                         data_head_id;
  id_t                         prp_head_id;
  id_t                         sgl_head_id;
  logic                        fetch_rd_req;
  logic                        data_rd_req;
  logic                        prp_rd_req;
  logic                        sgl_rd_req;
  logic                        prp_rd_grant;
  logic                        sgl_rd_grant;
  logic                        list_rd_turn_r;
  beat_t                       fetch_rd_beat;
  beat_t                       data_rd_beat;
  beat_t                       prp_rd_beat;
  beat_t                       sgl_rd_beat;
  logic                        prp_pop;
  logic                        sgl_pop;
  data_t                       fetch_ram_data;
  data_t                       data_ram_data;
  data_t                       list_ram_data;

  // slot descriptors, written at issue
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      slot_len_r[i_alloc_id]  <= i_alloc_len;
      slot_func_r[i_alloc_id] <= i_alloc_func;
      drop_r[i_alloc_id]      <= i_alloc_drop;
    end
  end

  // read data lands by ID and beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_host_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    r_id_r   <= i_host_rid;
    r_data_r <= i_host_rdata;
    r_err_r  <= i_host_rresp != AXI_OKAY;
    r_last_r <= i_host_rlast;
  end

  assign r_beat = rcv_beat_r[r_id_r];
  assign r_to_data = r_id_r < id_t'(LIST_BASE);
  assign r_to_fetch = r_id_r >= id_t'(FETCH_BASE);
  assign r_to_list = !r_to_data && !r_to_fetch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        rcv_beat_r[slot] <= '0;
      end
      err_r <= '0;
    end else begin
      if (r_valid_r) begin
        rcv_beat_r[r_id_r] <= r_last_r ? '0 : r_beat + 1'b1;
        err_r[r_id_r] <= (r_beat != '0 && err_r[r_id_r]) || r_err_r;
      end
      if (i_alloc_valid && i_alloc_drop) begin
        err_r[i_alloc_id] <= 1'b1;
      end
    end
  end

  // a slot is done from its last R beat, or from the drop of its read, until
  // its last beat is read out
  always_comb begin
    done_set = '0;
    if (r_valid_r && r_last_r) begin
      done_set[r_id_r] = 1'b1;
    end
    if (i_alloc_valid && i_alloc_drop) begin
      done_set[i_alloc_id] = 1'b1;
    end
    done_clear = '0;
    if (o_fetch_pop) begin
      done_clear[fetch_head_id] = 1'b1;
    end
    if (o_data_pop) begin
      done_clear[data_head_id] = 1'b1;
    end
    if (prp_pop) begin
      done_clear[prp_head_id] = 1'b1;
    end
    if (sgl_pop) begin
      done_clear[sgl_head_id] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      done_r <= (done_r & ~done_clear) | done_set;
    end
  end

  // one bank per slot group, so each group reads at full rate
  ocn_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(FETCH_RD_SLOTS * BURST_BEATS)
  ) u_fetch_ram (
      .i_clk    (i_clk),
      .i_wr_en  (r_valid_r && r_to_fetch),
      .i_wr_addr({r_id_r[FETCH_IDX_W-1:0], r_beat}),
      .i_wr_data(r_data_r),
      .i_rd_en  (fetch_rd_req),
      .i_rd_addr({fetch_tail_r, fetch_rd_beat}),
      .o_rd_data(fetch_ram_data)
  );

  ocn_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(LIST_RD_SLOTS * BURST_BEATS)
  ) u_list_ram (
      .i_clk    (i_clk),
      .i_wr_en  (r_valid_r && r_to_list),
      .i_wr_addr({r_id_r[LIST_IDX_W-1:0], r_beat}),
      .i_wr_data(r_data_r),
      .i_rd_en  (prp_rd_grant || sgl_rd_grant),
      .i_rd_addr(sgl_rd_grant ? {sgl_order_slot, sgl_rd_beat} : {prp_order_slot, prp_rd_beat}),
      .o_rd_data(list_ram_data)
  );

  ocn_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DATA_RD_SLOTS * BURST_BEATS)
  ) u_data_ram (
      .i_clk    (i_clk),
      .i_wr_en  (r_valid_r && r_to_data),
      .i_wr_addr({r_id_r[DATA_IDX_W-1:0], r_beat}),
      .i_wr_data(r_data_r),
      .i_rd_en  (data_rd_req),
      .i_rd_addr({data_tail_r, data_rd_beat}),
      .o_rd_data(data_ram_data)
  );

  // fetch and data slots are rings, list slots keep an order per client
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_tail_r <= '0;
      data_tail_r  <= '0;
    end else begin
      if (o_fetch_pop) begin
        fetch_tail_r <= fetch_tail_r + 1'b1;
      end
      if (o_data_pop) begin
        data_tail_r <= (data_tail_r == DATA_IDX_W'(DATA_RD_SLOTS - 1)) ? '0 : data_tail_r + 1'b1;
      end
    end
  end

  assign alloc_list_idx = list_idx_t'(i_alloc_id - id_t'(LIST_BASE));

  ocn_fifo #(
      .WIDTH(LIST_IDX_W),
      .DEPTH(LIST_RD_SLOTS)
  ) u_prp_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_alloc_prp),
      .o_in_ready (prp_order_ready),
      .i_in_data  (alloc_list_idx),
      .o_out_valid(prp_order_valid),
      .i_out_ready(prp_pop),
      .o_out_data (prp_order_slot),
      .o_count    (prp_order_count)
  );

  ocn_fifo #(
      .WIDTH(LIST_IDX_W),
      .DEPTH(LIST_RD_SLOTS)
  ) u_sgl_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_alloc_sgl),
      .o_in_ready (sgl_order_ready),
      .i_in_data  (alloc_list_idx),
      .o_out_valid(sgl_order_valid),
      .i_out_ready(sgl_pop),
      .o_out_data (sgl_order_slot),
      .o_count    (sgl_order_count)
  );

  assign fetch_head_id = id_t'(FETCH_BASE) + id_t'(fetch_tail_r);
  assign data_head_id  = id_t'(data_tail_r);
  assign prp_head_id   = id_t'(LIST_BASE) + id_t'(prp_order_slot);
  assign sgl_head_id   = id_t'(LIST_BASE) + id_t'(sgl_order_slot);

  // the two list clients share the list bank, alternating when both read
  assign prp_rd_grant  = prp_rd_req && (!sgl_rd_req || !list_rd_turn_r);
  assign sgl_rd_grant  = sgl_rd_req && !prp_rd_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_rd_turn_r <= 1'b0;
    end else if (prp_rd_req && sgl_rd_req) begin
      list_rd_turn_r <= prp_rd_grant;
    end
  end

  assign o_data_pop_len = slot_len_r[data_head_id];
  assign o_list_pop = prp_pop || sgl_pop;
  assign o_list_pop_slot = sgl_pop ? sgl_order_slot : prp_order_slot;
  assign o_list_pop_func = sgl_pop ? slot_func_r[sgl_head_id] : slot_func_r[prp_head_id];

  ocn_host_rd_stream #(
      .BEAT_W(BEAT_W)
  ) u_fetch_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head_ready (done_r[fetch_head_id]),
      .i_head_len   (slot_len_r[fetch_head_id]),
      .i_head_err   (err_r[fetch_head_id]),
      .i_head_zero  (drop_r[fetch_head_id]),
      .i_head_func  (slot_func_r[fetch_head_id]),
      .o_rd_req     (fetch_rd_req),
      .i_rd_grant   (fetch_rd_req),
      .o_rd_beat    (fetch_rd_beat),
      .o_pop        (o_fetch_pop),
      .i_rd_data    (fetch_ram_data),
      .o_rdata_valid(o_fetch_rdata_valid),
      .i_rdata_ready(i_fetch_rdata_ready),
      .o_rdata      (o_fetch_rdata),
      .o_done_valid (o_done_valid[0]),
      .o_done_func  (o_done_func[0])
  );

  ocn_host_rd_stream #(
      .BEAT_W(BEAT_W)
  ) u_prp_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head_ready (prp_order_valid && done_r[prp_head_id]),
      .i_head_len   (slot_len_r[prp_head_id]),
      .i_head_err   (err_r[prp_head_id]),
      .i_head_zero  (drop_r[prp_head_id]),
      .i_head_func  (slot_func_r[prp_head_id]),
      .o_rd_req     (prp_rd_req),
      .i_rd_grant   (prp_rd_grant),
      .o_rd_beat    (prp_rd_beat),
      .o_pop        (prp_pop),
      .i_rd_data    (list_ram_data),
      .o_rdata_valid(o_prp_list_rdata_valid),
      .i_rdata_ready(i_prp_list_rdata_ready),
      .o_rdata      (o_prp_list_rdata),
      .o_done_valid (o_done_valid[1]),
      .o_done_func  (o_done_func[1])
  );

  ocn_host_rd_stream #(
      .BEAT_W(BEAT_W)
  ) u_sgl_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head_ready (sgl_order_valid && done_r[sgl_head_id]),
      .i_head_len   (slot_len_r[sgl_head_id]),
      .i_head_err   (err_r[sgl_head_id]),
      .i_head_zero  (drop_r[sgl_head_id]),
      .i_head_func  (slot_func_r[sgl_head_id]),
      .o_rd_req     (sgl_rd_req),
      .i_rd_grant   (sgl_rd_grant),
      .o_rd_beat    (sgl_rd_beat),
      .o_pop        (sgl_pop),
      .i_rd_data    (list_ram_data),
      .o_rdata_valid(o_sgl_list_rdata_valid),
      .i_rdata_ready(i_sgl_list_rdata_ready),
      .o_rdata      (o_sgl_list_rdata),
      .o_done_valid (o_done_valid[2]),
      .o_done_func  (o_done_func[2])
  );

  ocn_host_rd_stream #(
      .BEAT_W(BEAT_W)
  ) u_data_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head_ready (done_r[data_head_id]),
      .i_head_len   (slot_len_r[data_head_id]),
      .i_head_err   (err_r[data_head_id]),
      .i_head_zero  (drop_r[data_head_id]),
      .i_head_func  (slot_func_r[data_head_id]),
      .o_rd_req     (data_rd_req),
      .i_rd_grant   (data_rd_req),
      .o_rd_beat    (data_rd_beat),
      .o_pop        (o_data_pop),
      .i_rd_data    (data_ram_data),
      .o_rdata_valid(o_data_rdata_valid),
      .i_rdata_ready(i_data_rdata_ready),
      .o_rdata      (o_data_rdata),
      .o_done_valid (o_done_valid[3]),
      .o_done_func  (o_done_func[3])
  );

`ifndef SYNTHESIS
  function automatic logic is_list_id(id_t id);
    return id >= id_t'(LIST_BASE) && id < id_t'(FETCH_BASE);
  endfunction

  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> !done_r[r_id_r])
  else $error("ocn_host_rd_reorder: R beat for a slot not outstanding");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> !drop_r[r_id_r])
  else $error("ocn_host_rd_reorder: R beat for a dropped read");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_drop |-> i_alloc_valid && i_alloc_id < id_t'(FETCH_BASE))
  else $error("ocn_host_rd_reorder: drop of a fetch read");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_valid_r |-> (r_last_r ? r_beat == slot_len_r[r_id_r] : r_beat < slot_len_r[r_id_r]))
  else $error("ocn_host_rd_reorder: RLAST does not match ARLEN");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !done_r[i_alloc_id] && rcv_beat_r[i_alloc_id] == '0)
  else $error("ocn_host_rd_reorder: slot issued while in use");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc_prp || i_alloc_sgl) |-> i_alloc_valid && is_list_id(
      i_alloc_id
  ))
  else $error("ocn_host_rd_reorder: list order for a slot outside the list group");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_prp |-> prp_order_ready)
  else $error("ocn_host_rd_reorder: prp order overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_sgl |-> sgl_order_ready)
  else $error("ocn_host_rd_reorder: sgl order overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(prp_order_count) + 32'(sgl_order_count) <= LIST_RD_SLOTS)
  else $error("ocn_host_rd_reorder: more list reads than list slots");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(prp_pop && sgl_pop))
  else $error("ocn_host_rd_reorder: two list slots released at once");
`endif

endmodule
