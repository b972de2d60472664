module ocn_regs_bar
  import ocn_pkg::*;
  import ocn_regs_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC,
    parameter int INFLIGHT = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // bar0 slave
    input  logic                  i_bar_awvalid,
    output logic                  o_bar_awready,
    input  logic [  BAR_ID_W-1:0] i_bar_awid,
    input  logic [BAR_ADDR_W-1:0] i_bar_awaddr,
    input  logic [           7:0] i_bar_awlen,
    input  logic [           2:0] i_bar_awsize,
    input  logic [           1:0] i_bar_awburst,
    input  logic                  i_bar_wvalid,
    output logic                  o_bar_wready,
    input  logic [BAR_DATA_W-1:0] i_bar_wdata,
    input  logic [           7:0] i_bar_wstrb,
    input  logic                  i_bar_wlast,
    output logic                  o_bar_bvalid,
    input  logic                  i_bar_bready,
    output logic [  BAR_ID_W-1:0] o_bar_bid,
    output logic [           1:0] o_bar_bresp,
    input  logic                  i_bar_arvalid,
    output logic                  o_bar_arready,
    input  logic [  BAR_ID_W-1:0] i_bar_arid,
    input  logic [BAR_ADDR_W-1:0] i_bar_araddr,
    input  logic [           7:0] i_bar_arlen,
    input  logic [           2:0] i_bar_arsize,
    input  logic [           1:0] i_bar_arburst,
    output logic                  o_bar_rvalid,
    input  logic                  i_bar_rready,
    output logic [  BAR_ID_W-1:0] o_bar_rid,
    output logic [BAR_DATA_W-1:0] o_bar_rdata,
    output logic [           1:0] o_bar_rresp,
    output logic                  o_bar_rlast,

    // beats to the register pipeline
    output logic     o_acc_valid,
    input  logic     i_acc_ready,
    output bar_acc_t o_acc,
    output logic     o_resp_room,

    // responses from the register pipeline
    input logic   i_b_push,
    input bar_b_t i_b,
    input logic   i_r_push,
    input bar_r_t i_r,

    // msix read data
    input logic                  i_msix_rsp_valid,
    input logic [BAR_DATA_W-1:0] i_msix_rsp,

    // function states that gate accesses, sampled at the handshakes
    input logic [FUNCS-1:0] i_func_flr,
    input logic [FUNCS-1:0] i_func_rst,

    // functions with a beat waiting here that was taken outside FLR, or outside reset
    output logic [FUNCS-1:0] o_wait_flr,
    output logic [FUNCS-1:0] o_wait_rst
);

  localparam int FIDX_W = (FUNCS > 1) ? $clog2(FUNCS) : 1;
  localparam int RESP_DEPTH = 8;
  localparam int COUNT_W = $clog2(RESP_DEPTH + 1);

  typedef struct packed {
    logic [BAR_ID_W-1:0]   id;
    logic [BAR_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  flr;
    logic                  rst;
  } bar_addr_t;

  typedef struct packed {
    logic [BAR_DATA_W-1:0] data;
    logic [7:0]            strb;
    logic                  last;
    logic [FUNCS-1:0]      flr;
    logic [FUNCS-1:0]      rst;
  } bar_w_t;

  logic                       aw_in_ready;
  logic                       aw_valid;
  bar_addr_t                  aw_in;
  bar_addr_t                  aw_q;
  logic                       w_in_ready;
  logic                       w_valid;
  bar_w_t                     w_in;
  bar_w_t                     w_q;
  logic                       ar_in_ready;
  logic                       ar_valid;
  bar_addr_t                  ar_in;
  bar_addr_t                  ar_q;

  logic                       wr_mid_r;
  logic      [BAR_ADDR_W-1:0] wr_addr_r;
  logic      [           7:0] wr_count_r;
  logic      [BAR_ADDR_W-1:0] wr_addr;
  logic                       wr_last;
  logic                       wr_avail;
  logic                       rd_mid_r;
  logic      [BAR_ADDR_W-1:0] rd_addr_r;
  logic      [           7:0] rd_count_r;
  logic      [BAR_ADDR_W-1:0] rd_addr;
  logic                       rd_last;
  logic                       rd_avail;
  logic                       turn_read_r;
  logic                       pick_write;
  logic                       wr_take;
  logic                       rd_take;

  logic                       b_in_ready;
  logic      [   COUNT_W-1:0] b_count;
  bar_b_t                     b_q;
  logic                       r_in_ready;
  logic      [   COUNT_W-1:0] r_count;
  logic                       r_valid;
  bar_r_t                     r_q;
  logic                       r_pop;
  logic                       m_in_ready;
  logic                       m_valid;
  logic      [BAR_DATA_W-1:0] m_q;
  logic                       wr_flr;
  logic                       wr_rst;

  logic                       running_r;
  bar_addr_t                  aw_tail_r;
  bar_addr_t                  ar_tail_r;
  logic      [     FUNCS-1:0] w_tail_flr_r;
  logic      [     FUNCS-1:0] w_tail_rst_r;
  logic                       aw_tail_valid;
  logic                       ar_tail_valid;
  logic                       w_tail_valid;
  logic      [     FUNCS-1:0] w_open_flr;
  logic      [     FUNCS-1:0] w_open_rst;

  // state of the function of an address, 0 for a reserved window
  function automatic logic func_state(logic [FUNCS-1:0] state, func_t func);
    logic [FIDX_W-1:0] index;
    index = 32'(func) < FUNCS ? FIDX_W'(func) : '0;
    return 32'(func) < FUNCS && state[index];
  endfunction

  // one-hot function of an address, none for a reserved window
  function automatic logic [FUNCS-1:0] func_bit(func_t func);
    return 32'(func) < FUNCS ? FUNCS'(1) << func : '0;
  endfunction

  // address of the beat after this one
  function automatic logic [BAR_ADDR_W-1:0] next_addr(logic [BAR_ADDR_W-1:0] addr,
                                                      logic [2:0] size);
    logic [BAR_ADDR_W-1:0] step;
    step = BAR_ADDR_W'(1) << size;
    return (addr & ~(step - 1'b1)) + step;
  endfunction

  // Every address and data beat keeps the FLR and reset state of its function
  // at its handshake, because beats taken before an FLR reaches this unit may
  // still wait here and must be handled as before it.
  assign aw_in = '{
          id: i_bar_awid,
          addr: i_bar_awaddr,
          len: i_bar_awlen,
          size: i_bar_awsize,
          burst: i_bar_awburst,
          flr: func_state(i_func_flr, i_bar_awaddr[BAR_ADDR_W-1:16]),
          rst: func_state(i_func_rst, i_bar_awaddr[BAR_ADDR_W-1:16])
      };
  assign ar_in = '{
          id: i_bar_arid,
          addr: i_bar_araddr,
          len: i_bar_arlen,
          size: i_bar_arsize,
          burst: i_bar_arburst,
          flr: func_state(i_func_flr, i_bar_araddr[BAR_ADDR_W-1:16]),
          rst: func_state(i_func_rst, i_bar_araddr[BAR_ADDR_W-1:16])
      };
  assign w_in = '{
          data: i_bar_wdata,
          strb: i_bar_wstrb,
          last: i_bar_wlast,
          flr: i_func_flr,
          rst: i_func_rst
      };

  ocn_skid #(
      .WIDTH($bits(bar_addr_t))
  ) u_aw_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_bar_awvalid),
      .o_in_ready (aw_in_ready),
      .i_in_data  (aw_in),
      .o_out_valid(aw_valid),
      .i_out_ready(wr_take && wr_last),
      .o_out_data (aw_q)
  );

  ocn_skid #(
      .WIDTH($bits(bar_w_t))
  ) u_w_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_bar_wvalid),
      .o_in_ready (w_in_ready),
      .i_in_data  (w_in),
      .o_out_valid(w_valid),
      .i_out_ready(wr_take),
      .o_out_data (w_q)
  );

  ocn_skid #(
      .WIDTH($bits(bar_addr_t))
  ) u_ar_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_bar_arvalid),
      .o_in_ready (ar_in_ready),
      .i_in_data  (ar_in),
      .o_out_valid(ar_valid),
      .i_out_ready(rd_take && rd_last),
      .o_out_data (ar_q)
  );

  // readies stay low through reset
  assign o_bar_awready = aw_in_ready;
  assign o_bar_wready = w_in_ready;
  assign o_bar_arready = ar_in_ready;

  // burst beats, counted from AxLEN
  assign wr_addr = wr_mid_r ? wr_addr_r : aw_q.addr;
  assign wr_last = wr_count_r == aw_q.len;
  assign wr_avail = aw_valid && w_valid;
  assign rd_addr = rd_mid_r ? rd_addr_r : ar_q.addr;
  assign rd_last = rd_count_r == ar_q.len;
  assign rd_avail = ar_valid;

  // reads and writes alternate when both wait
  assign pick_write = wr_avail && (!rd_avail || !turn_read_r);
  assign wr_take = i_acc_ready && pick_write;
  assign rd_take = i_acc_ready && rd_avail && !pick_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_mid_r    <= 1'b0;
      wr_count_r  <= '0;
      rd_mid_r    <= 1'b0;
      rd_count_r  <= '0;
      turn_read_r <= 1'b0;
    end else begin
      if (wr_take) begin
        wr_mid_r   <= !wr_last;
        wr_count_r <= wr_last ? '0 : wr_count_r + 1'b1;
      end
      if (rd_take) begin
        rd_mid_r   <= !rd_last;
        rd_count_r <= rd_last ? '0 : rd_count_r + 1'b1;
      end
      if (wr_take || rd_take) begin
        turn_read_r <= wr_take;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_take) begin
      wr_addr_r <= next_addr(wr_addr, aw_q.size);
    end
    if (rd_take) begin
      rd_addr_r <= next_addr(rd_addr, ar_q.size);
    end
  end

  assign o_acc_valid = wr_avail || rd_avail;

  // a write takes the state at the later of its AW and W handshakes
  assign wr_flr = aw_q.flr || func_state(w_q.flr, wr_addr[BAR_ADDR_W-1:16]);
  assign wr_rst = aw_q.rst || func_state(w_q.rst, wr_addr[BAR_ADDR_W-1:16]);

  always_comb begin
    o_acc.write = pick_write;
    o_acc.err   = pick_write ? aw_q.burst != BURST_INCR : ar_q.burst != BURST_INCR;
    o_acc.func  = pick_write ? wr_addr[BAR_ADDR_W-1:16] : rd_addr[BAR_ADDR_W-1:16];
    o_acc.word  = pick_write ? wr_addr[15:3] : rd_addr[15:3];
    o_acc.wdata = w_q.data;
    o_acc.wstrb = pick_write ? w_q.strb : '0;
    o_acc.id    = pick_write ? aw_q.id : ar_q.id;
    o_acc.last  = pick_write ? wr_last : rd_last;
    o_acc.flr   = pick_write ? wr_flr : ar_q.flr;
    o_acc.rst   = pick_write ? wr_rst : ar_q.rst;
  end

  // Mirror the second entry of each skid, which holds the data of the last
  // push while the skid refuses input. The reset drain needs every waiting
  // beat, not only the one at the head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bar_awvalid && aw_in_ready) begin
      aw_tail_r <= aw_in;
    end
    if (i_bar_arvalid && ar_in_ready) begin
      ar_tail_r <= ar_in;
    end
    if (i_bar_wvalid && w_in_ready) begin
      w_tail_flr_r <= i_func_flr;
      w_tail_rst_r <= i_func_rst;
    end
  end

  assign aw_tail_valid = running_r && !aw_in_ready;
  assign ar_tail_valid = running_r && !ar_in_ready;
  assign w_tail_valid = running_r && !w_in_ready;

  // A write counts once its data has arrived, since a W handshake inside the
  // reset makes the beat one taken in the reset. Any waiting data of the
  // function is taken as the write's own, which can only make the drain wait
  // longer.
  assign w_open_flr = (w_valid ? ~w_q.flr : '0) | (w_tail_valid ? ~w_tail_flr_r : '0);
  assign w_open_rst = (w_valid ? ~w_q.rst : '0) | (w_tail_valid ? ~w_tail_rst_r : '0);

  always_comb begin
    o_wait_flr = '0;
    o_wait_rst = '0;
    if (aw_valid && !aw_q.flr) begin
      o_wait_flr |= func_bit(aw_q.addr[BAR_ADDR_W-1:16]) & w_open_flr;
    end
    if (aw_valid && !aw_q.rst) begin
      o_wait_rst |= func_bit(aw_q.addr[BAR_ADDR_W-1:16]) & w_open_rst;
    end
    if (aw_tail_valid && !aw_tail_r.flr) begin
      o_wait_flr |= func_bit(aw_tail_r.addr[BAR_ADDR_W-1:16]) & w_open_flr;
    end
    if (aw_tail_valid && !aw_tail_r.rst) begin
      o_wait_rst |= func_bit(aw_tail_r.addr[BAR_ADDR_W-1:16]) & w_open_rst;
    end
    if (ar_valid && !ar_q.flr) begin
      o_wait_flr |= func_bit(ar_q.addr[BAR_ADDR_W-1:16]);
    end
    if (ar_valid && !ar_q.rst) begin
      o_wait_rst |= func_bit(ar_q.addr[BAR_ADDR_W-1:16]);
    end
    if (ar_tail_valid && !ar_tail_r.flr) begin
      o_wait_flr |= func_bit(ar_tail_r.addr[BAR_ADDR_W-1:16]);
    end
    if (ar_tail_valid && !ar_tail_r.rst) begin
      o_wait_rst |= func_bit(ar_tail_r.addr[BAR_ADDR_W-1:16]);
    end
  end

  // response queues, sized so every beat in the pipeline finds room
  assign o_resp_room = 32'(b_count) + INFLIGHT < RESP_DEPTH && 32'(r_count) + INFLIGHT < RESP_DEPTH;

  ocn_fifo #(
      .WIDTH($bits(bar_b_t)),
      .DEPTH(RESP_DEPTH)
  ) u_b_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_b_push),
      .o_in_ready (b_in_ready),
      .i_in_data  (i_b),
      .o_out_valid(o_bar_bvalid),
      .i_out_ready(i_bar_bready),
      .o_out_data (b_q),
      .o_count    (b_count)
  );

  assign o_bar_bid   = b_q.id;
  assign o_bar_bresp = b_q.resp;

  ocn_fifo #(
      .WIDTH($bits(bar_r_t)),
      .DEPTH(RESP_DEPTH)
  ) u_r_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_r_push),
      .o_in_ready (r_in_ready),
      .i_in_data  (i_r),
      .o_out_valid(r_valid),
      .i_out_ready(r_pop),
      .o_out_data (r_q),
      .o_count    (r_count)
  );

  // Every MSI-X read holds an R entry until its data leaves, so this queue
  // can never hold more than the R queue.
  ocn_fifo #(
      .WIDTH(BAR_DATA_W),
      .DEPTH(RESP_DEPTH)
  ) u_msix_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_msix_rsp_valid),
      .o_in_ready (m_in_ready),
      .i_in_data  (i_msix_rsp),
      .o_out_valid(m_valid),
      .i_out_ready(r_pop && r_q.msix),
      .o_out_data (m_q),
      .o_count    ()
  );

  assign o_bar_rvalid = r_valid && (!r_q.msix || m_valid);
  assign r_pop = o_bar_rvalid && i_bar_rready;
  assign o_bar_rid = r_q.id;
  assign o_bar_rdata = r_q.msix ? m_q : r_q.data;
  assign o_bar_rresp = r_q.resp;
  assign o_bar_rlast = r_q.last;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_push |-> b_in_ready)
  else $error("ocn_regs_bar: B queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_push |-> r_in_ready)
  else $error("ocn_regs_bar: R queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msix_rsp_valid |-> m_in_ready)
  else $error("ocn_regs_bar: msix_rsp without a read waiting");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_take |-> w_q.last == wr_last)
  else $error("ocn_regs_bar: WLAST does not match AWLEN");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bar_rvalid && !i_bar_rready |=> o_bar_rvalid && $stable(
      o_bar_rdata
  ) && $stable(
      o_bar_rid
  ))
  else $error("ocn_regs_bar: R changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bar_bvalid && !i_bar_bready |=> o_bar_bvalid && $stable(
      o_bar_bid
  ))
  else $error("ocn_regs_bar: B changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!aw_tail_valid || aw_valid) && (!ar_tail_valid || ar_valid) && (!w_tail_valid || w_valid))
  else $error("ocn_regs_bar: skid mirror out of step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_tail_valid && rd_take && rd_last |=> ar_q == $past(
      ar_tail_r
  ))
  else $error("ocn_regs_bar: AR skid mirror disagrees with the skid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_tail_valid && wr_take && wr_last |=> aw_q == $past(
      aw_tail_r
  ))
  else $error("ocn_regs_bar: AW skid mirror disagrees with the skid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_tail_valid && wr_take |=> w_q.flr == $past(
      w_tail_flr_r
  ) && w_q.rst == $past(
      w_tail_rst_r
  ))
  else $error("ocn_regs_bar: W skid mirror disagrees with the skid");
`endif

endmodule
