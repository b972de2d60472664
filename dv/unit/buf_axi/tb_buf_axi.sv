module tb_buf_axi;
  import ocn_pkg::*;

  localparam int IDS = 2 ** BUF_ID_W;
  localparam int MAX_REQ_BYTES = 4104;
  localparam longint WATCHDOG = 400_000;

  typedef logic [BADDR_W-6:0] beat_idx_t;

  typedef struct {
    baddr_t addr;
    int     len;
    int     beats;
    int     seq;
  } rq_t;

  typedef struct {
    bit        active;
    beat_idx_t first;
    int        len;
    longint    ready_at;
    int        beat;
  } rb_t;

  typedef struct {
    int        id;
    beat_idx_t first;
    int        len;
  } aw_rec_t;

  typedef struct {
    data_t data;
    strb_t strb;
    logic  last;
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

  logic                    rd_valid;
  logic                    rd_ready;
  buf_req_t                rd;
  logic                    rdata_valid;
  logic                    rdata_ready;
  rd_beat_t                rdata;
  logic                    wr_valid;
  logic                    wr_ready;
  buf_req_t                wr;
  logic                    wdata_valid;
  logic                    wdata_ready;
  wr_beat_t                wdata;
  logic                    b_valid;
  logic                    b_ready;
  logic                    b;

  logic                    awvalid;
  logic                    awready;
  logic     [BUF_ID_W-1:0] awid;
  baddr_t                  awaddr;
  logic     [         7:0] awlen;
  logic     [         2:0] awsize;
  logic     [         1:0] awburst;
  logic                    wvalid;
  logic                    wready;
  data_t                   wdata_bus;
  strb_t                   wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic     [BUF_ID_W-1:0] bid;
  logic     [         1:0] bresp;
  logic                    arvalid;
  logic                    arready;
  logic     [BUF_ID_W-1:0] arid;
  baddr_t                  araddr;
  logic     [         7:0] arlen;
  logic     [         2:0] arsize;
  logic     [         1:0] arburst;
  logic                    rvalid;
  logic                    rready;
  logic     [BUF_ID_W-1:0] rid;
  data_t                   rdata_bus;
  logic     [         1:0] rresp;
  logic                    rlast;

  ocn_buf_axi dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_buf_rd_valid   (rd_valid),
      .o_buf_rd_ready   (rd_ready),
      .i_buf_rd         (rd),
      .o_buf_rdata_valid(rdata_valid),
      .i_buf_rdata_ready(rdata_ready),
      .o_buf_rdata      (rdata),
      .i_buf_wr_valid   (wr_valid),
      .o_buf_wr_ready   (wr_ready),
      .i_buf_wr         (wr),
      .i_buf_wdata_valid(wdata_valid),
      .o_buf_wdata_ready(wdata_ready),
      .i_buf_wdata      (wdata),
      .o_buf_b_valid    (b_valid),
      .i_buf_b_ready    (b_ready),
      .o_buf_b          (b),
      .o_buf_awvalid    (awvalid),
      .i_buf_awready    (awready),
      .o_buf_awid       (awid),
      .o_buf_awaddr     (awaddr),
      .o_buf_awlen      (awlen),
      .o_buf_awsize     (awsize),
      .o_buf_awburst    (awburst),
      .o_buf_wvalid     (wvalid),
      .i_buf_wready     (wready),
      .o_buf_wdata      (wdata_bus),
      .o_buf_wstrb      (wstrb),
      .o_buf_wlast      (wlast),
      .i_buf_bvalid     (bvalid),
      .o_buf_bready     (bready),
      .i_buf_bid        (bid),
      .i_buf_bresp      (bresp),
      .o_buf_arvalid    (arvalid),
      .i_buf_arready    (arready),
      .o_buf_arid       (arid),
      .o_buf_araddr     (araddr),
      .o_buf_arlen      (arlen),
      .o_buf_arsize     (arsize),
      .o_buf_arburst    (arburst),
      .i_buf_rvalid     (rvalid),
      .o_buf_rready     (rready),
      .i_buf_rid        (rid),
      .i_buf_rdata      (rdata_bus),
      .i_buf_rresp      (rresp),
      .i_buf_rlast      (rlast)
  );

  // phase knobs
  int lat_min = 10;
  int lat_max = 40;
  int arready_pct = 85;
  int awready_pct = 85;
  int wready_pct = 85;
  int interleave_pct = 30;
  bit in_order = 1'b0;
  int rdy_pct = 80;
  int b_rdy_pct = 80;
  int rd_gap_pct = 20;
  int wr_gap_pct = 20;
  int w_gap_pct = 10;
  int rd_to_send = 0;
  int wr_to_send = 0;
  int err_pct = 0;
  int len_max = MAX_REQ_BYTES;
  bit readback = 1'b0;

  // models: exp_mem is what the buffer must hold, slave_mem what it holds
  data_t exp_mem[beat_idx_t];
  data_t slave_mem[beat_idx_t];
  bit bad_rd[beat_idx_t];
  bit bad_wr[beat_idx_t];
  rq_t rd_ar_q[$];
  beat_idx_t rd_ar_next;
  int rd_ar_left = 0;
  rq_t rd_dq[$];
  int rd_pos = 0;
  rq_t wr_aw_q[$];
  beat_idx_t wr_aw_next;
  int wr_aw_left = 0;
  rq_t wq[$];
  int w_pos = 0;
  rq_t bq[$];
  rq_t written[$];
  rb_t rb[IDS];
  int r_cur = -1;
  aw_rec_t aw_list[$];
  w_rec_t w_list[$];
  int w_match_pos = 0;
  bit w_match_err = 1'b0;
  b_rec_t b_pend[$];
  bit b_busy = 1'b0;
  bit wid_busy[IDS];
  int req_seq = 0;
  longint cycle = 0;
  bit release_next = 1'b0;
  bit expect_first = 1'b0;
  bit measure_r = 1'b0;
  bit measure_w = 1'b0;
  longint meas_first, meas_last;
  int meas_beats;
  longint rd_beats = 0;
  longint err_beats = 0;
  longint b_count = 0;
  longint b_errs = 0;
  int rd_outstanding = 0;
  int max_rd_outstanding = 0;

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

  function automatic data_t hash_beat(logic [63:0] key);
    data_t value;
    for (int word = 0; word < 8; word++) begin
      value[word*32+:32] = hash32(key + 64'(word) * 64'h9E3779B97F4A7C15);
    end
    return value;
  endfunction

  // a buffer beat never written holds a function of its address
  function automatic data_t exp_beat(beat_idx_t idx);
    return exp_mem.exists(idx) ? exp_mem[idx] : hash_beat(64'(idx));
  endfunction

  function automatic data_t slave_beat(beat_idx_t idx);
    return slave_mem.exists(idx) ? slave_mem[idx] : hash_beat(64'(idx));
  endfunction

  function automatic data_t merge(data_t old, data_t value, strb_t strb);
    data_t result;
    for (int lane = 0; lane < 32; lane++)
    result[lane*8+:8] = strb[lane] ? value[lane*8+:8] : old[lane*8+:8];
    return result;
  endfunction

  function automatic strb_t beat_strb(rq_t r, int beat);
    strb_t strb;
    longint first, last, lane_addr;
    first = longint'(r.addr);
    last  = first + longint'(r.len) - 1;
    for (int lane = 0; lane < 32; lane++) begin
      lane_addr  = longint'({r.addr[31:5], 5'd0}) + longint'(beat) * 32 + longint'(lane);
      strb[lane] = lane_addr >= first && lane_addr <= last;
    end
    return strb;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic rq_t gen_req(bit is_write);
    rq_t r;
    r.len  = rand_range(0, 3) == 0 ? rand_range(1, 64) : rand_range(1, len_max);
    r.addr = {is_write ? 2'b01 : 2'b00, 30'($urandom)};
    if (rand_range(0, 3) == 0) r.addr[11:0] = 12'(4096 - rand_range(1, 64));
    r.beats = (int'(r.addr[4:0]) + r.len - 1) / 32 + 1;
    r.seq   = req_seq++;
    return r;
  endfunction

  function automatic beat_idx_t first_beat(rq_t r);
    return beat_idx_t'(r.addr >> 5);
  endfunction

  task automatic clear_models();
    rd_ar_q.delete();
    rd_dq.delete();
    wr_aw_q.delete();
    wq.delete();
    bq.delete();
    aw_list.delete();
    w_list.delete();
    b_pend.delete();
    rd_ar_left = 0;
    wr_aw_left = 0;
    rd_pos = 0;
    w_pos = 0;
    w_match_pos = 0;
    w_match_err = 1'b0;
    b_busy = 1'b0;
    r_cur = -1;
    rd_to_send = 0;
    wr_to_send = 0;
    rd_outstanding = 0;
    for (int id = 0; id < IDS; id++) begin
      rb[id].active = 1'b0;
      wid_busy[id]  = 1'b0;
    end
  endtask

  // ar bursts cover each request's aligned range in order, inside 4 KB pages
  task automatic take_ar();
    beat_idx_t first;
    if (rd_ar_left == 0) begin
      if (rd_ar_q.size() == 0) fail("AR with no read pending");
      rd_ar_next = first_beat(rd_ar_q[0]);
      rd_ar_left = rd_ar_q[0].beats;
      void'(rd_ar_q.pop_front());
    end
    first = beat_idx_t'(araddr >> 5);
    if (araddr[4:0] != 5'd0) fail("ARADDR not beat aligned");
    if (first != rd_ar_next) fail("AR does not continue the request");
    if (int'(arlen) + 1 > rd_ar_left) fail("AR past the end of the request");
    if (int'(araddr[11:5]) + int'(arlen) > 127) fail("AR crosses 4 KB");
    if (arsize != 3'd5 || arburst != 2'b01) fail("ARSIZE or ARBURST wrong");
    if (rb[arid].active) fail($sformatf("ARID %0d reused while outstanding", arid));
    rd_ar_next = rd_ar_next + beat_idx_t'(arlen) + 1;
    rd_ar_left -= int'(arlen) + 1;
    rb[arid].active = 1'b1;
    rb[arid].first = first;
    rb[arid].len = int'(arlen);
    rb[arid].ready_at = cycle + longint'(rand_range(lat_min, lat_max));
    rb[arid].beat = 0;
    rd_outstanding++;
    if (rd_outstanding > max_rd_outstanding) max_rd_outstanding = rd_outstanding;
  endtask

  task automatic take_r();
    rb[rid].beat++;
    if (rlast) begin
      rb[rid].active = 1'b0;
      r_cur = -1;
      rd_outstanding--;
    end
  endtask

  task automatic drive_r();
    int ready_ids[$];
    int pick;
    longint best;
    beat_idx_t idx;
    pick = -1;
    if (r_cur >= 0 && (in_order || rand_range(0, 99) >= interleave_pct)) begin
      pick = r_cur;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (rb[id].active && rb[id].ready_at <= cycle) ready_ids.push_back(id);
      end
      if (ready_ids.size() != 0) begin
        if (in_order) begin
          pick = ready_ids[0];
          best = rb[pick].ready_at;
          foreach (ready_ids[i]) begin
            if (rb[ready_ids[i]].ready_at < best) begin
              best = rb[ready_ids[i]].ready_at;
              pick = ready_ids[i];
            end
          end
        end else begin
          pick = ready_ids[rand_range(0, ready_ids.size()-1)];
        end
      end
    end
    if (pick < 0) begin
      rvalid <= 1'b0;
    end else begin
      r_cur = pick;
      idx   = rb[pick].first + beat_idx_t'(rb[pick].beat);
      rvalid <= 1'b1;
      rid <= BUF_ID_W'(pick);
      rdata_bus <= slave_beat(idx);
      rresp <= bad_rd.exists(idx) ? 2'b10 : 2'b00;
      rlast <= rb[pick].beat == rb[pick].len;
    end
  endtask

  task automatic take_rdata();
    rq_t head;
    beat_idx_t idx;
    if (rd_dq.size() == 0) fail("read beat with no request");
    head = rd_dq[0];
    idx  = first_beat(head) + beat_idx_t'(rd_pos);
    if (rdata.data != exp_beat(idx)) fail($sformatf("read data wrong at beat %h", idx));
    if (rdata.err != bad_rd.exists(idx)) fail($sformatf("read err wrong at beat %h", idx));
    if (rdata.last != (rd_pos == head.beats - 1)) fail("read last wrong");
    rd_beats++;
    if (rdata.err) err_beats++;
    if (measure_r) begin
      if (meas_beats == 0) meas_first = cycle;
      meas_last = cycle;
      meas_beats++;
    end
    if (rd_pos == head.beats - 1) begin
      void'(rd_dq.pop_front());
      rd_pos = 0;
    end else begin
      rd_pos++;
    end
  endtask

  task automatic take_aw();
    beat_idx_t first;
    aw_rec_t   rec;
    if (wr_aw_left == 0) begin
      if (wr_aw_q.size() == 0) fail("AW with no write pending");
      wr_aw_next = first_beat(wr_aw_q[0]);
      wr_aw_left = wr_aw_q[0].beats;
      void'(wr_aw_q.pop_front());
    end
    first = beat_idx_t'(awaddr >> 5);
    if (awaddr[4:0] != 5'd0) fail("AWADDR not beat aligned");
    if (first != wr_aw_next) fail("AW does not continue the request");
    if (int'(awlen) + 1 > wr_aw_left) fail("AW past the end of the request");
    if (int'(awaddr[11:5]) + int'(awlen) > 127) fail("AW crosses 4 KB");
    if (awsize != 3'd5 || awburst != 2'b01) fail("AWSIZE or AWBURST wrong");
    if (wid_busy[awid]) fail($sformatf("AWID %0d reused while outstanding", awid));
    wid_busy[awid] = 1'b1;
    wr_aw_next = wr_aw_next + beat_idx_t'(awlen) + 1;
    wr_aw_left -= int'(awlen) + 1;
    rec.id = int'(awid);
    rec.first = first;
    rec.len = int'(awlen);
    aw_list.push_back(rec);
  endtask

  // the buffer applies W beats to the AWs in order
  task automatic match_w();
    aw_rec_t head;
    w_rec_t beat;
    b_rec_t resp;
    beat_idx_t idx;
    while (aw_list.size() != 0 && w_list.size() != 0) begin
      head = aw_list[0];
      beat = w_list.pop_front();
      idx = head.first + beat_idx_t'(w_match_pos);
      slave_mem[idx] = merge(slave_beat(idx), beat.data, beat.strb);
      if (bad_wr.exists(idx)) w_match_err = 1'b1;
      if (beat.last != (w_match_pos == head.len)) fail("WLAST wrong");
      if (w_match_pos == head.len) begin
        void'(aw_list.pop_front());
        resp.id = head.id;
        resp.err = w_match_err;
        resp.ready_at = cycle + longint'(rand_range(lat_min, lat_max));
        b_pend.push_back(resp);
        w_match_pos = 0;
        w_match_err = 1'b0;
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
      wid_busy[bid] = 1'b0;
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
      bid <= BUF_ID_W'(b_pend[pick].id);
      bresp <= b_pend[pick].err ? 2'b10 : 2'b00;
      b_busy = 1'b1;
    end
  endtask

  task automatic drive_rd(bit force_new);
    rq_t r;
    if (force_new || (rd_to_send > 0 && rand_range(0, 99) >= rd_gap_pct)) begin
      if (readback) begin
        r = written.pop_front();
      end else begin
        r = gen_req(1'b0);
        if (rand_range(0, 99) < err_pct)
          bad_rd[first_beat(r)+beat_idx_t'(rand_range(0, r.beats-1))] = 1'b1;
      end
      rd_valid  <= 1'b1;
      rd.addr   <= r.addr;
      rd.length <= clen_t'(r.len);
      if (!force_new) rd_to_send--;
    end else begin
      rd_valid <= 1'b0;
    end
  endtask

  task automatic drive_wr();
    rq_t r;
    if (wr_to_send > 0 && rand_range(0, 99) >= wr_gap_pct) begin
      r = gen_req(1'b1);
      if (rand_range(0, 99) < err_pct)
        bad_wr[first_beat(r)+beat_idx_t'(rand_range(0, r.beats-1))] = 1'b1;
      wr_valid  <= 1'b1;
      wr.addr   <= r.addr;
      wr.length <= clen_t'(r.len);
      wr_to_send--;
    end else begin
      wr_valid <= 1'b0;
    end
  endtask

  function automatic rq_t req_of(buf_req_t value);
    rq_t r;
    r.addr  = value.addr;
    r.len   = int'(value.length);
    r.beats = (int'(value.addr[4:0]) + r.len - 1) / 32 + 1;
    r.seq   = req_seq++;
    return r;
  endfunction

  // write beats are presented only for accepted requests
  task automatic drive_w();
    rq_t head;
    if (wq.size() != 0 && rand_range(0, 99) >= w_gap_pct) begin
      head = wq[0];
      wdata_valid <= 1'b1;
      wdata.data  <= hash_beat(64'(head.seq) * 64'h1_0000 + 64'(w_pos));
      wdata.strb  <= beat_strb(head, w_pos);
      wdata.last  <= w_pos == head.beats - 1;
    end else begin
      wdata_valid <= 1'b0;
    end
  endtask

  task automatic take_w();
    beat_idx_t idx;
    idx = first_beat(wq[0]) + beat_idx_t'(w_pos);
    exp_mem[idx] = merge(exp_beat(idx), wdata.data, wdata.strb);
    if (measure_w) begin
      if (meas_beats == 0) meas_first = cycle;
      meas_last = cycle;
      meas_beats++;
    end
    if (w_pos == wq[0].beats - 1) begin
      void'(wq.pop_front());
      w_pos = 0;
    end else begin
      w_pos++;
    end
  endtask

  task automatic take_b();
    rq_t head;
    bit  err;
    if (bq.size() == 0) fail("write response with no request");
    head = bq.pop_front();
    err  = 1'b0;
    for (int beat = 0; beat < head.beats; beat++) begin
      if (bad_wr.exists(first_beat(head) + beat_idx_t'(beat))) err = 1'b1;
    end
    if (b != err) fail("write response error flag wrong");
    b_count++;
    if (b) b_errs++;
    if (written.size() < 400) written.push_back(head);
  endtask

  task automatic check_reset_outputs();
    if (awvalid || wvalid || bready || arvalid || rready) fail("AXI output high in reset");
    if (rd_ready || rdata_valid || wr_ready || wdata_ready || b_valid)
      fail("client output high in reset");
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
      if (!rst_n_seen) check_reset_outputs();
      clear_models();
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rd_valid <= 1'b0;
      wr_valid <= 1'b0;
      wdata_valid <= 1'b0;
      rdata_ready <= 1'b0;
      b_ready <= 1'b0;
      if (release_next && rst_n) begin
        release_next = 1'b0;
        expect_first = 1'b1;
        drive_rd(1'b1);
      end
    end else begin
      if (!rready || !bready) fail("R or B not accepted");
      if (expect_first) begin
        expect_first = 1'b0;
        if (!(rd_valid && rd_ready)) fail("no transfer in the first cycle after reset");
        if (!wr_ready) fail("write request not ready in the first cycle after reset");
      end

      // transfers of this edge
      if (arvalid && arready) take_ar();
      if (rvalid && rready) take_r();
      if (awvalid && awready) take_aw();
      if (wvalid && wready) w_list.push_back('{wdata_bus, wstrb, wlast});
      match_w();
      if (rd_valid && rd_ready) begin
        rd_ar_q.push_back(req_of(rd));
        rd_dq.push_back(req_of(rd));
      end
      if (rdata_valid && rdata_ready) take_rdata();
      if (wr_valid && wr_ready) begin
        wr_aw_q.push_back(req_of(wr));
        wq.push_back(req_of(wr));
        bq.push_back(req_of(wr));
      end
      if (wdata_valid && wdata_ready) take_w();
      if (b_valid && b_ready) take_b();

      // next values
      arready <= rand_range(0, 99) < arready_pct;
      awready <= rand_range(0, 99) < awready_pct;
      wready  <= rand_range(0, 99) < wready_pct;
      drive_r();
      if (!bvalid || bready) drive_b();
      if (!rd_valid || rd_ready) drive_rd(1'b0);
      if (!wr_valid || wr_ready) drive_wr();
      if (!wdata_valid || wdata_ready) drive_w();
      rdata_ready <= rand_range(0, 99) < rdy_pct;
      b_ready <= rand_range(0, 99) < b_rdy_pct;
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit drained();
    return rd_to_send == 0 && wr_to_send == 0 && !rd_valid && !wr_valid && rd_dq.size() == 0 &&
        bq.size() == 0;
  endfunction

  task automatic wait_drain(string phase);
    longint start;
    start = cycle;
    wait_cycles(2);
    while (!drained()) begin
      @(posedge clk);
      if (cycle - start > 150_000) fail({"phase did not drain: ", phase});
    end
    wait_cycles(4);
  endtask

  task automatic do_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    #1 release_next = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata_bus = '0;
    rresp = '0;
    rlast = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    rd_valid = 1'b0;
    rd = '0;
    wr_valid = 1'b0;
    wr = '0;
    wdata_valid = 1'b0;
    wdata = '0;
    rdata_ready = 1'b0;
    b_ready = 1'b0;
    wait_cycles(5);
    do_reset(3);
    wait_drain("first request");

    // reads and writes at once, out of order, errors, back-pressure everywhere
    err_pct = 10;
    rd_to_send = 500;
    wr_to_send = 500;
    wait_drain("mixed");
    lat_min = 1;
    lat_max = 8;
    interleave_pct = 60;
    rd_to_send = 500;
    wr_to_send = 500;
    wait_drain("mixed short latency");

    // read back what was written
    err_pct = 0;
    readback = 1'b1;
    rd_to_send = written.size();
    wait_drain("read back");
    readback = 1'b0;

    // reads at one beat per cycle behind a 20-cycle buffer
    lat_min = 20;
    lat_max = 20;
    in_order = 1'b1;
    arready_pct = 100;
    awready_pct = 100;
    wready_pct = 100;
    rdy_pct = 100;
    b_rdy_pct = 100;
    rd_gap_pct = 0;
    wr_gap_pct = 0;
    w_gap_pct = 0;
    meas_beats = 0;
    measure_r = 1'b1;
    rd_to_send = 60;
    wait_drain("read throughput");
    measure_r = 1'b0;
    $display("buffer reads: %0d beats in %0d cycles, %0d bursts outstanding at most", meas_beats,
             meas_last - meas_first + 1, max_rd_outstanding);
    if (real'(meas_beats) / real'(meas_last - meas_first + 1) < 0.95)
      fail("buffer reads below one beat per cycle");
    len_max = 32;
    meas_beats = 0;
    measure_r = 1'b1;
    rd_to_send = 600;
    wait_drain("short read throughput");
    measure_r = 1'b0;
    $display("short buffer reads: %0d beats in %0d cycles", meas_beats, meas_last - meas_first + 1);
    if (real'(meas_beats) / real'(meas_last - meas_first + 1) < 0.95)
      fail("short buffer reads below one beat per cycle");
    len_max = MAX_REQ_BYTES;
    meas_beats = 0;
    measure_w = 1'b1;
    wr_to_send = 60;
    wait_drain("write throughput");
    measure_w = 1'b0;
    $display("buffer writes: %0d beats in %0d cycles", meas_beats, meas_last - meas_first + 1);
    if (real'(meas_beats) / real'(meas_last - meas_first + 1) < 0.95)
      fail("buffer writes below one beat per cycle");

    // reset in mid-traffic, then traffic again
    in_order = 1'b0;
    lat_min = 5;
    lat_max = 40;
    arready_pct = 80;
    awready_pct = 80;
    wready_pct = 80;
    rdy_pct = 70;
    b_rdy_pct = 70;
    rd_gap_pct = 10;
    wr_gap_pct = 10;
    w_gap_pct = 10;
    err_pct = 10;
    rd_to_send = 200;
    wr_to_send = 200;
    wait_cycles(700);
    do_reset(4);
    wait_cycles(2);
    rd_to_send = 200;
    wr_to_send = 200;
    wait_drain("after reset");

    if (err_beats == 0 || b_errs == 0) fail("no error was injected");
    $display("read beats %0d (%0d with err), write responses %0d (%0d with error)", rd_beats,
             err_beats, b_count, b_errs);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
