module tb_host_wr;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam int CLIENTS = 3;
  localparam int CL_DATA = 0;
  localparam int CL_CQE = 1;
  localparam int CL_MSIX = 2;
  localparam int IDS = 2 ** HOST_ID_W;
  // a waiting data write goes after at most this many CQE and MSI-X writes,
  // plus the AW output queue
  localparam int SMALL_RUN = 4;
  localparam int AW_BUFFER = 2;
  localparam longint WATCHDOG = 400_000;
  // longest burst, plus the reserved cycle and the AW register
  localparam int MSIX_WAIT = 16 + 3;

  typedef struct {
    logic [63:0] addr;
    int          len;
    int          func;
    bit          err;
    int          beats;
    bit          in_rst;
  } rq_t;

  typedef struct {
    int  client;
    int  id;
    rq_t r;
  } aw_rec_t;

  typedef struct {
    data_t data;
    strb_t strb;
    logic  last;
    logic  cqe_sent;
  } w_rec_t;

  typedef struct {
    int     id;
    longint ready_at;
    bit     err;
  } b_rec_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_n_seen = 1'b1;
  always #5 clk = ~clk;

  logic                      aw_valid[CLIENTS];
  logic                      aw_ready[CLIENTS];
  host_req_t                 aw      [CLIENTS];
  logic                      w_valid [CLIENTS];
  logic                      w_ready [CLIENTS];
  wr_beat_t                  w       [CLIENTS];
  logic                      b_valid [CLIENTS];
  logic                      b_ready [CLIENTS];
  logic                      b       [CLIENTS];

  logic                      awvalid;
  logic                      awready;
  logic      [HOST_ID_W-1:0] awid;
  haddr_t                    awaddr;
  logic      [          7:0] awlen;
  logic      [          2:0] awsize;
  logic      [          1:0] awburst;
  func_t                     awuser;
  logic                      wvalid;
  logic                      wready;
  data_t                     wdata;
  strb_t                     wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic      [HOST_ID_W-1:0] bid;
  logic      [          1:0] bresp;
  logic      [    FUNCS-1:0] wr_idle;
  logic      [    FUNCS-1:0] func_rst = '0;
  logic                      cqe_w_sent;

  ocn_host_wr #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_data_aw_valid(aw_valid[CL_DATA]),
      .o_data_aw_ready(aw_ready[CL_DATA]),
      .i_data_aw      (aw[CL_DATA]),
      .i_data_w_valid (w_valid[CL_DATA]),
      .o_data_w_ready (w_ready[CL_DATA]),
      .i_data_w       (w[CL_DATA]),
      .o_data_b_valid (b_valid[CL_DATA]),
      .i_data_b_ready (b_ready[CL_DATA]),
      .o_data_b       (b[CL_DATA]),
      .i_cqe_aw_valid (aw_valid[CL_CQE]),
      .o_cqe_aw_ready (aw_ready[CL_CQE]),
      .i_cqe_aw       (aw[CL_CQE]),
      .i_cqe_w_valid  (w_valid[CL_CQE]),
      .o_cqe_w_ready  (w_ready[CL_CQE]),
      .i_cqe_w        (w[CL_CQE]),
      .o_cqe_b_valid  (b_valid[CL_CQE]),
      .i_cqe_b_ready  (b_ready[CL_CQE]),
      .o_cqe_b        (b[CL_CQE]),
      .o_cqe_w_sent   (cqe_w_sent),
      .i_msix_aw_valid(aw_valid[CL_MSIX]),
      .o_msix_aw_ready(aw_ready[CL_MSIX]),
      .i_msix_aw      (aw[CL_MSIX]),
      .i_msix_w_valid (w_valid[CL_MSIX]),
      .o_msix_w_ready (w_ready[CL_MSIX]),
      .i_msix_w       (w[CL_MSIX]),
      .o_msix_b_valid (b_valid[CL_MSIX]),
      .i_msix_b_ready (b_ready[CL_MSIX]),
      .o_msix_b       (b[CL_MSIX]),
      .o_host_awvalid (awvalid),
      .i_host_awready (awready),
      .o_host_awid    (awid),
      .o_host_awaddr  (awaddr),
      .o_host_awlen   (awlen),
      .o_host_awsize  (awsize),
      .o_host_awburst (awburst),
      .o_host_awuser  (awuser),
      .o_host_wvalid  (wvalid),
      .i_host_wready  (wready),
      .o_host_wdata   (wdata),
      .o_host_wstrb   (wstrb),
      .o_host_wlast   (wlast),
      .i_host_bvalid  (bvalid),
      .o_host_bready  (bready),
      .i_host_bid     (bid),
      .i_host_bresp   (bresp),
      .i_func_rst     (func_rst),
      .o_wr_idle      (wr_idle)
  );

  // phase knobs
  int lat_min = 20;
  int lat_max = 400;
  int awready_pct = 85;
  int wready_pct = 85;
  int b_rdy_pct[CLIENTS] = '{80, 80, 80};
  int aw_gap_pct[CLIENTS] = '{20, 20, 20};
  int w_gap_pct[CLIENTS] = '{15, 15, 15};
  int to_send[CLIENTS] = '{0, 0, 0};
  bit full_len = 1'b0;
  int err_pct = 0;

  // models
  rq_t aw_exp[CLIENTS][$];
  rq_t wq[CLIENTS][$];
  int w_pos[CLIENTS];
  bit b_exp[CLIENTS][$];
  int bexp_func[CLIENTS][$];
  aw_rec_t aw_list[$];
  w_rec_t w_list[$];
  int w_match_pos = 0;
  b_rec_t b_pend[$];
  bit id_busy[IDS];
  int idle_cnt[FUNCS];
  longint cycle = 0;
  bit release_next = 1'b0;
  bit rst_phase = 1'b0;
  bit w_held = 1'b0;
  w_rec_t w_held_beat;
  bit expect_first = 1'b0;
  bit rec_on = 1'b0;
  int rec_cls[$];
  bit measure = 1'b0;
  longint meas_first, meas_last;
  int meas_beats;
  longint b_count[CLIENTS];
  longint b_errs = 0;
  bit b_busy = 1'b0;
  bit withdraw_msix = 1'b0;
  int msix_taken = 0;
  int msix_wait = 0;
  int msix_wait_max = 0;
  bit msix_measure = 1'b0;

  // writes of functions in reset: dropped ones, and those still issued on AW
  int dropped[CLIENTS] = '{0, 0, 0};
  int late_aw[FUNCS];
  int cqe_sent_owed = 0;
  longint cqe_accepted = 0;
  longint cqe_sent_seen = 0;

  bit failed = 1'b0;

  // report only the first failure of the cycle
  task automatic fail(string msg);
    if (!failed) $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    failed = 1'b1;
    $finish;
  endtask

  function automatic logic [31:0] hash32(logic [63:0] value);
    logic [63:0] x;
    x = value ^ (value >> 29);
    x = x * 64'hBF58476D1CE4E5B9;
    x = x ^ (x >> 32);
    x = x * 64'h94D049BB133111EB;
    return x[63:32] ^ x[31:0];
  endfunction

  function automatic data_t beat_data(logic [63:0] addr, int beat);
    data_t value;
    for (int word = 0; word < 8; word++) begin
      value[word*32+:32] =
          hash32(addr + 64'(beat) * 64'h1_0000_0001 + 64'(word) * 64'h9E3779B97F4A7C15);
    end
    return value;
  endfunction

  // byte strobes of one beat of the request
  function automatic strb_t beat_strb(rq_t r, int beat);
    strb_t strb;
    longint first, last, lane_addr;
    first = longint'(r.addr[8:0]);
    last  = first + longint'(r.len) - 1;
    for (int lane = 0; lane < 32; lane++) begin
      lane_addr  = longint'({r.addr[8:5], 5'd0}) + longint'(beat) * 32 + longint'(lane);
      strb[lane] = lane_addr >= first && lane_addr <= last;
    end
    return strb;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // tag bits 63:60 name the client, bit 59 asks the slave for an error
  function automatic rq_t gen_req(int client);
    rq_t r;
    int offset;
    logic [49:0] page;
    page = 50'({$urandom, $urandom});
    case (client)
      CL_CQE: begin
        offset = rand_range(0, 31) * 16;
        r.len  = 16;
      end
      CL_MSIX: begin
        offset = rand_range(0, 127) * 4;
        r.len  = 4;
      end
      default: begin
        if (full_len) begin
          offset = 0;
          r.len  = MAX_BURST_BYTES;
        end else begin
          offset = rand_range(0, MAX_BURST_BYTES - 1);
          r.len  = rand_range(1, MAX_BURST_BYTES - offset);
        end
      end
    endcase
    r.err   = rand_range(0, 99) < err_pct;
    r.addr  = {4'(client + 1), r.err, page, 9'(offset)};
    r.func  = rand_range(0, FUNCS - 1);
    r.beats = ((offset % 32) + r.len - 1) / 32 + 1;
    return r;
  endfunction

  task automatic clear_models();
    for (int c = 0; c < CLIENTS; c++) begin
      aw_exp[c].delete();
      wq[c].delete();
      b_exp[c].delete();
      bexp_func[c].delete();
      w_pos[c]   = 0;
      to_send[c] = 0;
    end
    aw_list.delete();
    w_list.delete();
    w_held = 1'b0;
    b_pend.delete();
    w_match_pos = 0;
    for (int c = 0; c < CLIENTS; c++) begin
      held[c] = 0;
      b_shown[c] = 1'b0;
    end
    b_busy = 1'b0;
    for (int id = 0; id < IDS; id++) id_busy[id] = 1'b0;
    for (int f = 0; f < FUNCS; f++) idle_cnt[f] = 0;
  endtask

  // slots a client may hold: seven eighths of the slots for data, and for
  // CQEs and MSI-X writes 24 and 16 or every slot when there are fewer
  function automatic int client_cap(int client);
    case (client)
      CL_DATA: return HOST_WR_SLOTS - HOST_WR_SLOTS / 8;
      CL_CQE: return (HOST_WR_SLOTS < 24) ? HOST_WR_SLOTS : 24;
      default: return (HOST_WR_SLOTS < 16) ? HOST_WR_SLOTS : 16;
    endcase
  endfunction

  // a slot is held from its AW to its B response on the client port, which
  // the port shows as soon as it frees the slot
  int held[CLIENTS] = '{0, 0, 0};
  int held_max[CLIENTS] = '{0, 0, 0};
  bit b_shown[CLIENTS] = '{0, 0, 0};

  task automatic take_aw();
    int cls;
    aw_rec_t rec;
    cls = int'(awaddr[63:60]) - 1;
    if (cls < 0 || cls >= CLIENTS) fail("AW address with no client tag");
    // data and CQE writes that met their function in reset may have been dropped
    while (cls != CL_MSIX && aw_exp[cls].size() != 0 && aw_exp[cls][0].addr != awaddr &&
           aw_exp[cls][0].in_rst) begin
      skip_dropped(cls);
    end
    if (aw_exp[cls].size() == 0) fail("AW with no request pending");
    rec.r = aw_exp[cls].pop_front();
    if (cls != CL_MSIX && func_rst[rec.r.func]) begin
      late_aw[rec.r.func]++;
      if (late_aw[rec.r.func] > AW_BUFFER)
        fail($sformatf("%0d writes of function %0d issued during its reset, at most %0d may",
                       late_aw[rec.r.func], rec.r.func, AW_BUFFER));
    end
    rec.client = cls;
    rec.id = int'(awid);
    if (awaddr != rec.r.addr) fail("AW address wrong");
    if (int'(awlen) != rec.r.beats - 1) fail("AWLEN wrong");
    if (int'(awuser) != rec.r.func) fail("AWUSER is not the function");
    if (awsize != 3'd5 || awburst != 2'b01) fail("AWSIZE or AWBURST wrong");
    if (int'(awaddr[8:5]) + int'(awlen) > 15) fail("AW crosses 512 bytes");
    if (awid >= HOST_ID_W'(HOST_WR_SLOTS)) fail("AWID outside the write slots");
    if (id_busy[awid]) fail($sformatf("AWID %0d reused while outstanding", awid));
    id_busy[awid] = 1'b1;
    held[cls]++;
    if (held[cls] > held_max[cls]) held_max[cls] = held[cls];
    if (held[cls] > client_cap(cls))
      fail($sformatf("client %0d holds %0d write slots, over its cap of %0d", cls, held[cls],
                     client_cap(cls)));
    aw_list.push_back(rec);
    if (rec_on) rec_cls.push_back(cls);
  endtask

  task automatic skip_dropped(int client);
    void'(aw_exp[client].pop_front());
    dropped[client]++;
    // the slot it held was given back with its B response
    held[client]++;
    if (client == CL_CQE) cqe_sent_owed++;
  endtask

  // W beats belong to AWs in AW order, whichever arrives first
  task automatic match_w();
    aw_rec_t head;
    w_rec_t  beat;
    b_rec_t  resp;
    while (aw_list.size() != 0 && w_list.size() != 0) begin
      head = aw_list[0];
      beat = w_list.pop_front();
      if (beat.data != beat_data(head.r.addr, w_match_pos)) fail("W data does not follow AW order");
      if (beat.strb != beat_strb(head.r, w_match_pos)) fail("W strobes wrong");
      if (beat.last != (w_match_pos == head.r.beats - 1)) fail("WLAST wrong");
      if (beat.cqe_sent != (head.client == CL_CQE))
        fail($sformatf("CQE sent flag %0d on a beat of client %0d", beat.cqe_sent, head.client));
      if (w_match_pos == head.r.beats - 1) begin
        void'(aw_list.pop_front());
        w_match_pos = 0;
        resp.id = head.id;
        resp.err = head.r.err;
        resp.ready_at = cycle + longint'(rand_range(lat_min, lat_max));
        b_pend.push_back(resp);
      end else begin
        w_match_pos++;
      end
    end
  endtask

  task automatic drive_b();
    int ready_idx[$];
    int pick;
    if (b_busy) begin
      pick = -1;
      foreach (b_pend[i]) begin
        if (b_pend[i].id == int'(bid)) pick = i;
      end
      id_busy[bid] = 1'b0;
      b_pend.delete(pick);
      b_busy = 1'b0;
    end
    foreach (b_pend[i]) begin
      if (b_pend[i].ready_at <= cycle) ready_idx.push_back(i);
    end
    if (ready_idx.size() == 0) begin
      bvalid <= 1'b0;
    end else begin
      pick = ready_idx[rand_range(0, ready_idx.size()-1)];
      bvalid <= 1'b1;
      bid <= HOST_ID_W'(b_pend[pick].id);
      bresp <= b_pend[pick].err ? (rand_range(0, 1) != 0 ? 2'b10 : 2'b11) : 2'b00;
      b_busy = 1'b1;
    end
  endtask

  task automatic drive_aw(int client, bit force_new);
    rq_t r;
    if (force_new || (to_send[client] > 0 && rand_range(0, 99) >= aw_gap_pct[client])) begin
      r = gen_req(client);
      aw_valid[client]  <= 1'b1;
      aw[client].addr   <= r.addr;
      aw[client].length <= blen_t'(r.len);
      aw[client].func   <= func_t'(r.func);
      if (!force_new) to_send[client]--;
    end else begin
      aw_valid[client] <= 1'b0;
    end
  endtask

  task automatic take_client_aw(int client);
    rq_t r;
    r.addr  = aw[client].addr;
    r.len   = int'(aw[client].length);
    r.func  = int'(aw[client].func);
    r.err   = r.addr[59];
    r.beats = (int'(r.addr[4:0]) + r.len - 1) / 32 + 1;
    r.in_rst = func_rst[r.func];
    aw_exp[client].push_back(r);
    wq[client].push_back(r);
    b_exp[client].push_back(r.err);
    bexp_func[client].push_back(r.func);
    idle_cnt[r.func]++;
    if (client == CL_CQE) cqe_accepted++;
  endtask

  // a client presents W only for AWs already accepted
  task automatic drive_w(int client);
    rq_t head;
    if (wq[client].size() != 0 && rand_range(0, 99) >= w_gap_pct[client]) begin
      head = wq[client][0];
      w_valid[client] <= 1'b1;
      w[client].data  <= beat_data(head.addr, w_pos[client]);
      w[client].strb  <= beat_strb(head, w_pos[client]);
      w[client].last  <= w_pos[client] == head.beats - 1;
    end else begin
      w_valid[client] <= 1'b0;
    end
  endtask

  task automatic take_client_w(int client);
    if (w_pos[client] == wq[client][0].beats - 1) begin
      void'(wq[client].pop_front());
      w_pos[client] = 0;
    end else begin
      w_pos[client]++;
    end
  endtask

  task automatic take_client_b(int client);
    int func;
    if (b_exp[client].size() == 0) fail("B response with no write outstanding");
    if (b[client] != b_exp[client].pop_front())
      fail($sformatf("client %0d B error flag wrong", client));
    func = bexp_func[client].pop_front();
    idle_cnt[func]--;
    b_shown[client] = 1'b0;
    b_count[client]++;
    if (b[client]) b_errs++;
  endtask

  task automatic check_reset_outputs();
    if (awvalid || wvalid || bready) fail("AXI output high in reset");
    for (int c = 0; c < CLIENTS; c++) begin
      if (aw_ready[c] || w_ready[c] || b_valid[c]) fail("client output high in reset");
    end
  endtask

  // outputs follow the reset sampled at the edge that began the cycle
  always @(negedge clk) begin
    if (!rst_n_seen) check_reset_outputs();
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) fail("watchdog");
    rst_n_seen <= rst_n;
    if (!rst_n || !rst_n_seen) begin
      if (!rst_n_seen) begin
        check_reset_outputs();
        // the sent flag is a flop, cleared by the reset edge
        if (cqe_w_sent) fail("CQE sent flag high in reset");
      end
      clear_models();
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      for (int c = 0; c < CLIENTS; c++) begin
        aw_valid[c] <= 1'b0;
        w_valid[c]  <= 1'b0;
        b_ready[c]  <= 1'b0;
      end
      if (release_next && rst_n) begin
        release_next = 1'b0;
        expect_first = 1'b1;
        drive_aw(CL_CQE, 1'b1);
      end
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        if (wr_idle[f] != (idle_cnt[f] == 0)) fail($sformatf("wr_idle[%0d] wrong", f));
      end
      if (!bready) fail("B not accepted");
      if (expect_first) begin
        expect_first = 1'b0;
        if (!(aw_valid[CL_CQE] && aw_ready[CL_CQE]))
          fail("no transfer in the first cycle after reset");
      end

      // transfers of this edge
      for (int c = 0; c < CLIENTS; c++) begin
        if (b_valid[c] && !b_shown[c]) begin
          held[c]--;
          b_shown[c] = 1'b1;
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        foreach (aw_exp[c][i]) begin
          if (func_rst[aw_exp[c][i].func]) aw_exp[c][i].in_rst = 1'b1;
        end
      end
      for (int f = 0; f < FUNCS; f++) begin
        if (!func_rst[f]) late_aw[f] = 0;
      end
      if (cqe_w_sent) cqe_sent_seen++;
      if (awvalid && awready) take_aw();
      // The sent flag follows its beat by a cycle. A dropped CQE is reported
      // sent without a W beat, possibly before the next AW shows that it was
      // dropped.
      if (cqe_w_sent && !w_held) begin
        if (cqe_sent_owed > 0) cqe_sent_owed--;
        else if (!(|func_rst) && !rst_phase) fail("CQE sent flag without a W handshake");
      end
      if (w_held) begin
        w_held_beat.cqe_sent = cqe_w_sent;
        w_list.push_back(w_held_beat);
        w_held = 1'b0;
      end
      if (wvalid && wready) begin
        w_held_beat = '{wdata, wstrb, wlast, 1'b0};
        w_held = 1'b1;
        if (measure) begin
          if (meas_beats == 0) meas_first = cycle;
          meas_last = cycle;
          meas_beats++;
        end
      end
      match_w();
      if (aw_valid[CL_MSIX] && aw_ready[CL_MSIX]) msix_taken++;
      if (!aw_valid[CL_MSIX] || aw_ready[CL_MSIX]) begin
        if (msix_measure && msix_wait > msix_wait_max) msix_wait_max = msix_wait;
        msix_wait = 0;
      end else begin
        msix_wait++;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (aw_valid[c] && aw_ready[c]) take_client_aw(c);
        if (w_valid[c] && w_ready[c]) take_client_w(c);
        if (b_valid[c] && b_ready[c]) take_client_b(c);
      end

      // next values
      awready <= rand_range(0, 99) < awready_pct;
      wready  <= rand_range(0, 99) < wready_pct;
      if (!bvalid || bready) drive_b();
      for (int c = 0; c < CLIENTS; c++) begin
        if (!aw_valid[c] || aw_ready[c]) drive_aw(c, 1'b0);
        if (!w_valid[c] || w_ready[c]) drive_w(c);
        b_ready[c] <= rand_range(0, 99) < b_rdy_pct[c];
      end
      if (withdraw_msix && !(aw_valid[CL_MSIX] && aw_ready[CL_MSIX])) aw_valid[CL_MSIX] <= 1'b0;
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit drained();
    for (int c = 0; c < CLIENTS; c++) begin
      if (to_send[c] != 0 || b_exp[c].size() != 0 || aw_valid[c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // requests still expected on AW after a drain can only be dropped ones
  task automatic settle_dropped(string phase);
    for (int c = 0; c < CLIENTS; c++) begin
      while (aw_exp[c].size() != 0) begin
        if (c == CL_MSIX || !aw_exp[c][0].in_rst)
          fail($sformatf("client %0d write lost in %s", c, phase));
        skip_dropped(c);
      end
    end
    if (cqe_sent_seen != cqe_accepted)
      fail($sformatf("%0d CQEs reported sent of %0d accepted in %s", cqe_sent_seen, cqe_accepted,
                     phase));
  endtask

  task automatic wait_drain(string phase);
    longint start;
    start = cycle;
    wait_cycles(2);
    while (!drained()) begin
      @(posedge clk);
      if (cycle - start > 150_000) fail({"phase did not drain: ", phase});
    end
    wait_cycles(4);
    for (int f = 0; f < FUNCS; f++) begin
      if (!wr_idle[f]) fail($sformatf("wr_idle[%0d] low after %s", f, phase));
    end
  endtask

  task automatic do_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    #1 release_next = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic start_all(int data_n, int cqe_n, int msix_n);
    to_send[CL_DATA] = data_n;
    to_send[CL_CQE]  = cqe_n;
    to_send[CL_MSIX] = msix_n;
  endtask

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      aw_valid[c] = 1'b0;
      aw[c] = '0;
      w_valid[c] = 1'b0;
      w[c] = '0;
      b_ready[c] = 1'b0;
      b_count[c] = 0;
    end
    wait_cycles(5);
    do_reset(3);
    wait_drain("first request");

    // three clients with back-pressure, out-of-order B and errors
    err_pct = 12;
    start_all(600, 600, 600);
    wait_drain("mixed long latency");
    lat_min = 1;
    lat_max = 12;
    start_all(600, 600, 600);
    wait_drain("mixed short latency");

    // full rate: 4 KB of data plus one CQE and one MSI-X per transfer, no bubble
    err_pct = 0;
    lat_min = 10;
    lat_max = 150;
    awready_pct = 100;
    wready_pct = 100;
    aw_gap_pct = '{0, 0, 0};
    w_gap_pct = '{0, 0, 0};
    b_rdy_pct = '{100, 100, 100};
    full_len = 1'b1;
    meas_beats = 0;
    measure = 1'b1;
    start_all(128, 16, 16);
    wait_drain("full rate");
    measure = 1'b0;
    $display("W channel: %0d beats in %0d cycles", meas_beats, meas_last - meas_first + 1);
    if (meas_beats != 128 * 16 + 32) fail("full-rate phase lost beats");
    if (meas_last - meas_first + 1 != longint'(meas_beats)) fail("bubble on the W channel");

    // Sparse MSI-X writes beside data that keeps the W order full. Each
    // waiting request gets the next W order entry freed, and one frees at
    // least every burst of 16 beats.
    aw_gap_pct = '{0, 0, 95};
    msix_wait_max = 0;
    msix_measure = 1'b1;
    start_all(200, 0, 24);
    wait_drain("MSI-X beside full-rate data");
    msix_measure = 1'b0;
    $display("MSI-X wait for AW ready beside full-rate data: at most %0d cycles", msix_wait_max);
    if (msix_wait_max > MSIX_WAIT) fail("MSI-X request held off by data");
    aw_gap_pct = '{0, 0, 0};

    // cqe and msi-x go first, data still gets its turn
    lat_min  = 1;
    lat_max  = 4;
    full_len = 1'b0;
    rec_cls.delete();
    rec_on = 1'b1;
    start_all(100, 300, 300);
    wait_cycles(600);
    rec_on = 1'b0;
    begin
      int run, max_run, data_n;
      run = 0;
      max_run = 0;
      data_n = 0;
      foreach (rec_cls[i]) begin
        if (rec_cls[i] == CL_DATA) begin
          data_n++;
          run = 0;
        end else begin
          run++;
          if (run > max_run) max_run = run;
        end
      end
      $display("AW mix under load: %0d of %0d data, longest run without data %0d", data_n,
               rec_cls.size(), max_run);
      if (max_run > SMALL_RUN + AW_BUFFER) fail("data starved by CQE and MSI-X writes");
      if (data_n * (SMALL_RUN + 1) > rec_cls.size() + SMALL_RUN + AW_BUFFER)
        fail("data went ahead of waiting CQE and MSI-X writes");
    end
    wait_drain("priority");

    // An MSI-X request is taken only as it enters the AW register, so while
    // the host holds AWREADY low at most the register's two are taken, and a
    // request withdrawn before then never reaches AW.
    awready_pct = 0;
    msix_taken = 0;
    start_all(0, 0, 4);
    wait_cycles(100);
    $display("MSI-X requests taken with AWREADY held low: %0d", msix_taken);
    if (msix_taken > AW_BUFFER) fail("MSI-X request taken ahead of the AW register");
    to_send[CL_MSIX] = 0;
    withdraw_msix = 1'b1;
    wait_cycles(2);
    withdraw_msix = 1'b0;
    awready_pct = 100;
    wait_drain("withdrawn MSI-X request");

    // reset in mid-traffic, then traffic again
    awready_pct = 80;
    wready_pct = 80;
    aw_gap_pct = '{10, 10, 10};
    w_gap_pct = '{10, 10, 10};
    b_rdy_pct = '{70, 70, 70};
    lat_min = 5;
    lat_max = 200;
    err_pct = 10;
    start_all(300, 300, 300);
    wait_cycles(500);
    do_reset(4);
    wait_cycles(2);
    start_all(300, 300, 300);
    wait_drain("after reset");

    // functions in reset: their data and CQE writes are dropped at the port
    // while MSI-X writes and every other function go on
    lat_min = 20;
    lat_max = 400;
    awready_pct = 70;
    wready_pct = 85;
    aw_gap_pct = '{5, 20, 20};
    w_gap_pct = '{5, 10, 10};
    b_rdy_pct = '{90, 90, 90};
    err_pct = 0;
    cqe_accepted = 0;
    cqe_sent_seen = 0;
    cqe_sent_owed = 0;
    rst_phase = 1'b1;
    start_all(1500, 1500, 1500);
    repeat (6) begin
      wait_cycles(rand_range(200, 800));
      func_rst <= {$urandom, $urandom} & {$urandom, $urandom};
      wait_cycles(rand_range(50, 600));
      func_rst <= '0;
    end
    wait_drain("function reset");
    settle_dropped("function reset");
    rst_phase = 1'b0;
    $display("writes dropped for functions in reset: data %0d cqe %0d msix %0d", dropped[CL_DATA],
             dropped[CL_CQE], dropped[CL_MSIX]);
    if (dropped[CL_DATA] == 0 || dropped[CL_CQE] == 0)
      fail("no data or CQE write was dropped in the reset phase");

    if (b_errs == 0) fail("no error was injected");
    $display("write slots held at most: data %0d cqe %0d msix %0d", held_max[0], held_max[1],
             held_max[2]);
    $display("B responses: data %0d cqe %0d msix %0d, %0d with error", b_count[0], b_count[1],
             b_count[2], b_errs);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
