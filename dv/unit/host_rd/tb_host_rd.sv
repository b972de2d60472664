module tb_host_rd;
  import ocn_pkg::*;

  localparam int FUNCS = NUM_FUNC;
  localparam int CLIENTS = 4;
  localparam int CL_FETCH = 0;
  localparam int CL_PRP = 1;
  localparam int CL_SGL = 2;
  localparam int CL_DATA = 3;
  localparam int IDS = 2 ** HOST_ID_W;
  localparam int LIST_PER_FUNC = 4;
  // requests already past arbitration when AR stalls (the AR output queue)
  localparam int AR_BUFFER = 2;
  localparam longint WATCHDOG = 600_000;

  typedef struct {
    logic [63:0] addr;
    int          len;
    int          func;
    bit          err;
    int          beats;
  } rq_t;

  typedef struct {
    bit          active;
    logic [63:0] addr;
    int          len;
    int          func;
    int          cls;
    longint      ready_at;
    int          beat;
    int          err_beat;
    logic [1:0]  err_resp;
  } sb_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_n_seen = 1'b1;
  always #5 clk = ~clk;

  // client ports
  logic                      req_valid     [CLIENTS];
  logic                      req_ready     [CLIENTS];
  host_req_t                 req           [CLIENTS];
  logic                      rdata_valid   [CLIENTS];
  logic                      rdata_ready   [CLIENTS];
  rd_beat_t                  rdata         [CLIENTS];

  // control
  logic                      ctl_valid;
  logic                      ctl_ready;
  ctl_req_t                  ctl;
  logic                      ctl_rsp_valid;
  logic                      ctl_rsp_ready;
  ctl_rsp_t                  ctl_rsp;

  // axi
  logic                      arvalid;
  logic                      arready;
  logic      [HOST_ID_W-1:0] arid;
  haddr_t                    araddr;
  logic      [          7:0] arlen;
  logic      [          2:0] arsize;
  logic      [          1:0] arburst;
  func_t                     aruser;
  logic                      rvalid;
  logic                      rready;
  logic      [HOST_ID_W-1:0] rid;
  data_t                     rdata_bus;
  logic      [          1:0] rresp;
  logic                      rlast;
  logic      [    FUNCS-1:0] rd_idle;
  logic      [    FUNCS-1:0] func_rst = '0;
  logic      [    FUNCS-1:0] rst_prev = '0;
  logic                      sent_valid;
  logic                      sent_drop;

  ocn_host_rd #(
      .FUNCS(FUNCS)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_ctl_valid           (ctl_valid),
      .o_ctl_ready           (ctl_ready),
      .i_ctl                 (ctl),
      .o_ctl_rsp_valid       (ctl_rsp_valid),
      .i_ctl_rsp_ready       (ctl_rsp_ready),
      .o_ctl_rsp             (ctl_rsp),
      .i_fetch_rd_valid      (req_valid[CL_FETCH]),
      .o_fetch_rd_ready      (req_ready[CL_FETCH]),
      .i_fetch_rd            (req[CL_FETCH]),
      .o_fetch_sent_valid    (sent_valid),
      .o_fetch_sent_drop     (sent_drop),
      .o_fetch_rdata_valid   (rdata_valid[CL_FETCH]),
      .i_fetch_rdata_ready   (rdata_ready[CL_FETCH]),
      .o_fetch_rdata         (rdata[CL_FETCH]),
      .i_prp_list_rd_valid   (req_valid[CL_PRP]),
      .o_prp_list_rd_ready   (req_ready[CL_PRP]),
      .i_prp_list_rd         (req[CL_PRP]),
      .o_prp_list_rdata_valid(rdata_valid[CL_PRP]),
      .i_prp_list_rdata_ready(rdata_ready[CL_PRP]),
      .o_prp_list_rdata      (rdata[CL_PRP]),
      .i_sgl_list_rd_valid   (req_valid[CL_SGL]),
      .o_sgl_list_rd_ready   (req_ready[CL_SGL]),
      .i_sgl_list_rd         (req[CL_SGL]),
      .o_sgl_list_rdata_valid(rdata_valid[CL_SGL]),
      .i_sgl_list_rdata_ready(rdata_ready[CL_SGL]),
      .o_sgl_list_rdata      (rdata[CL_SGL]),
      .i_data_rd_valid       (req_valid[CL_DATA]),
      .o_data_rd_ready       (req_ready[CL_DATA]),
      .i_data_rd             (req[CL_DATA]),
      .o_data_rdata_valid    (rdata_valid[CL_DATA]),
      .i_data_rdata_ready    (rdata_ready[CL_DATA]),
      .o_data_rdata          (rdata[CL_DATA]),
      .o_host_arvalid        (arvalid),
      .i_host_arready        (arready),
      .o_host_arid           (arid),
      .o_host_araddr         (araddr),
      .o_host_arlen          (arlen),
      .o_host_arsize         (arsize),
      .o_host_arburst        (arburst),
      .o_host_aruser         (aruser),
      .i_host_rvalid         (rvalid),
      .o_host_rready         (rready),
      .i_host_rid            (rid),
      .i_host_rdata          (rdata_bus),
      .i_host_rresp          (rresp),
      .i_host_rlast          (rlast),
      .i_func_rst            (func_rst),
      .o_rd_idle             (rd_idle)
  );

  // phase knobs
  int lat_min = 200;
  int lat_max = 700;
  int arready_pct = 85;
  int interleave_pct = 30;
  bit in_order = 1'b0;
  int rdy_pct[CLIENTS] = '{80, 80, 80, 80};
  int gap_pct[CLIENTS] = '{20, 20, 20, 20};
  int to_send[CLIENTS] = '{0, 0, 0, 0};
  int func_mode[CLIENTS] = '{-1, -1, -1, -1};
  bit full_len[CLIENTS] = '{0, 0, 0, 0};
  int err_pct = 0;

  // models
  rq_t ar_q[CLIENTS][$];
  rq_t dq[CLIENTS][$];
  int beat_pos[CLIENTS];
  sb_t sb[IDS];
  int r_cur = -1;
  int idle_cnt[FUNCS];
  int data_bursts, data_beats, list_total, fetch_out;
  int list_func[FUNCS];
  int slot_limit = DATA_RD_SLOTS;
  int byte_limit = DEF_DATA_RD_BYTES;
  int max_data_bursts, max_data_beats, max_list_total, max_fetch;
  int max_list_func[FUNCS];
  longint cycle = 0;
  longint delivered[CLIENTS];
  longint err_beats = 0;
  bit rec_on = 1'b0;
  int rec_cls[$];
  bit release_next = 1'b0;
  bit expect_first = 1'b0;
  bit measure = 1'b0;
  longint meas_first, meas_last;
  int meas_beats;

  // fetch reads in the order they leave the request queue, issued or dropped
  rq_t fetch_unsent[$];
  int late_fetch = 0;
  int dropped = 0;

  // list and data reads: issued ones by address, and those of a function in
  // reset that were answered without an AR
  bit issued[logic [63:0]];
  int late_reads = 0;
  int dropped_reads = 0;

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

  // host memory: each 32-byte beat is a function of its address
  function automatic data_t mem_beat(logic [63:0] beat_addr);
    data_t beat;
    for (int word = 0; word < 8; word++) begin
      beat[word*32+:32] = hash32(beat_addr + 64'(word) * 64'h9E3779B97F4A7C15);
    end
    return beat;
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
    if (full_len[client]) begin
      offset = 0;
      r.len  = MAX_BURST_BYTES;
    end else begin
      offset = rand_range(0, MAX_BURST_BYTES - 1);
      r.len  = rand_range(1, MAX_BURST_BYTES - offset);
    end
    r.err   = rand_range(0, 99) < err_pct;
    r.addr  = {4'(client + 1), r.err, page, 9'(offset)};
    r.func  = (func_mode[client] >= 0) ? func_mode[client] : rand_range(0, FUNCS - 1);
    r.beats = ((offset % 32) + r.len - 1) / 32 + 1;
    return r;
  endfunction

  function automatic int class_of(logic [63:0] addr);
    return int'(addr[63:60]) - 1;
  endfunction

  task automatic clear_models();
    for (int c = 0; c < CLIENTS; c++) begin
      ar_q[c].delete();
      dq[c].delete();
      beat_pos[c] = 0;
      to_send[c]  = 0;
    end
    for (int id = 0; id < IDS; id++) sb[id].active = 1'b0;
    fetch_unsent.delete();
    issued.delete();
    for (int f = 0; f < FUNCS; f++) begin
      idle_cnt[f]  = 0;
      list_func[f] = 0;
    end
    r_cur = -1;
    data_bursts = 0;
    data_beats = 0;
    list_total = 0;
    fetch_out = 0;
  endtask

  task automatic reset_max();
    max_data_bursts = 0;
    max_data_beats = 0;
    max_list_total = 0;
    max_fetch = 0;
    for (int f = 0; f < FUNCS; f++) max_list_func[f] = 0;
  endtask

  // ar channel: check against the client order and the limits
  task automatic take_ar();
    int  cls;
    rq_t exp_r;
    cls = class_of(araddr);
    if (cls < 0 || cls >= CLIENTS) fail("AR address with no client tag");
    if (ar_q[cls].size() == 0) fail("AR with no request pending");
    // list and data reads of a function in reset ahead of this one were dropped
    while (cls != CL_FETCH && ar_q[cls].size() > 1 && ar_q[cls][0].addr != araddr &&
           func_rst[ar_q[cls][0].func])
      void'(ar_q[cls].pop_front());
    exp_r = ar_q[cls].pop_front();
    if (func_rst[exp_r.func]) late_reads++;
    if (cls != CL_FETCH) issued[araddr] = 1'b1;
    if (araddr != exp_r.addr) fail($sformatf("AR address %h, expected %h", araddr, exp_r.addr));
    if (int'(arlen) != exp_r.beats - 1)
      fail($sformatf("ARLEN %0d, expected %0d", arlen, exp_r.beats - 1));
    if (int'(aruser) != exp_r.func) fail("ARUSER is not the function");
    if (arsize != 3'd5 || arburst != 2'b01) fail("ARSIZE or ARBURST wrong");
    if (int'(araddr[8:5]) + int'(arlen) > 15) fail("AR crosses 512 bytes");
    if (sb[arid].active) fail($sformatf("ARID %0d reused while outstanding", arid));
    sb[arid].active = 1'b1;
    sb[arid].addr = araddr;
    sb[arid].len = int'(arlen);
    sb[arid].func = int'(aruser);
    sb[arid].cls = cls;
    sb[arid].ready_at = cycle + longint'(rand_range(lat_min, lat_max));
    sb[arid].beat = 0;
    sb[arid].err_beat = araddr[59] ? rand_range(0, int'(arlen)) : -1;
    sb[arid].err_resp = rand_range(0, 1) != 0 ? 2'b10 : 2'b11;
    if (rec_on) rec_cls.push_back(cls);
    case (cls)
      CL_FETCH: begin
        if (func_rst[sb[arid].func]) late_fetch++;
        fetch_out++;
        if (fetch_out > FETCH_RD_SLOTS) fail("more than 32 fetch reads outstanding");
        if (fetch_out > max_fetch) max_fetch = fetch_out;
      end
      CL_PRP, CL_SGL: begin
        list_total++;
        list_func[sb[arid].func]++;
        if (list_total > LIST_RD_SLOTS) fail("more than 16 list reads outstanding");
        if (list_func[sb[arid].func] > LIST_PER_FUNC)
          fail("more than 4 list reads for one function");
        if (list_total > max_list_total) max_list_total = list_total;
        if (list_func[sb[arid].func] > max_list_func[sb[arid].func])
          max_list_func[sb[arid].func] = list_func[sb[arid].func];
      end
      default: begin
        data_bursts++;
        data_beats += int'(arlen) + 1;
        if (data_bursts > slot_limit) fail($sformatf("%0d data reads outstanding", data_bursts));
        if (data_beats * 32 > byte_limit && data_bursts > 1)
          fail($sformatf("%0d data bytes in flight", data_beats * 32));
        if (data_bursts > max_data_bursts) max_data_bursts = data_bursts;
        if (data_beats > max_data_beats) max_data_beats = data_beats;
      end
    endcase
  endtask

  task automatic take_r();
    int id;
    id = int'(rid);
    sb[id].beat++;
    if (rlast) begin
      sb[id].active = 1'b0;
      r_cur = -1;
      case (sb[id].cls)
        CL_FETCH: fetch_out--;
        CL_PRP, CL_SGL: begin
          list_total--;
          list_func[sb[id].func]--;
        end
        default: begin
          data_bursts--;
          data_beats -= sb[id].len + 1;
        end
      endcase
    end
  endtask

  // next R beat: out of order across IDs, interleaved at random
  task automatic drive_r();
    int ready_ids[$];
    int pick;
    longint best;
    pick = -1;
    if (r_cur >= 0 && (in_order || rand_range(0, 99) >= interleave_pct)) begin
      pick = r_cur;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (sb[id].active && sb[id].ready_at <= cycle) ready_ids.push_back(id);
      end
      if (ready_ids.size() != 0) begin
        if (in_order) begin
          best = sb[ready_ids[0]].ready_at;
          pick = ready_ids[0];
          foreach (ready_ids[i]) begin
            if (sb[ready_ids[i]].ready_at < best) begin
              best = sb[ready_ids[i]].ready_at;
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
      rvalid <= 1'b1;
      rid <= HOST_ID_W'(pick);
      rdata_bus <= mem_beat({sb[pick].addr[63:5], 5'd0} + 64'(sb[pick].beat) * 32);
      rresp <= (sb[pick].beat == sb[pick].err_beat) ? sb[pick].err_resp : 2'b00;
      rlast <= sb[pick].beat == sb[pick].len;
    end
  endtask

  // client beats against the model
  task automatic take_rdata(int client);
    rq_t head;
    logic [63:0] beat_addr;
    if (dq[client].size() == 0) fail($sformatf("client %0d got a beat it did not ask for", client));
    head = dq[client][0];
    beat_addr = {head.addr[63:5], 5'd0} + 64'(beat_pos[client]) * 32;
    if (client != CL_FETCH && !issued.exists(head.addr)) begin
      // a dropped read: zero data marked as failed, and never on AR
      if (!func_rst[head.func])
        fail($sformatf("client %0d read at %h answered without an AR outside a reset", client,
                       head.addr));
      if (rdata[client].data != '0 || !rdata[client].err)
        fail($sformatf("client %0d dropped read at %h not answered as failed", client, head.addr));
      if (beat_pos[client] == 0) begin
        foreach (ar_q[client][i]) begin
          if (ar_q[client][i].addr == head.addr) begin
            ar_q[client].delete(i);
            break;
          end
        end
        dropped_reads++;
      end
    end else begin
      if (rdata[client].data != mem_beat(beat_addr))
        fail($sformatf("client %0d data wrong at %h", client, beat_addr));
      if (rdata[client].err != head.err)
        fail($sformatf("client %0d err wrong at %h", client, beat_addr));
    end
    if (rdata[client].last != (beat_pos[client] == head.beats - 1))
      fail($sformatf("client %0d last wrong", client));
    delivered[client]++;
    if (rdata[client].err) err_beats++;
    if (measure && client == CL_DATA) begin
      if (meas_beats == 0) meas_first = cycle;
      meas_last = cycle;
      meas_beats++;
    end
    if (beat_pos[client] == head.beats - 1) begin
      void'(dq[client].pop_front());
      if (issued.exists(head.addr)) issued.delete(head.addr);
      beat_pos[client] = 0;
      idle_cnt[head.func]--;
    end else begin
      beat_pos[client]++;
    end
  endtask

  task automatic take_req(int client);
    rq_t r;
    r.addr  = req[client].addr;
    r.len   = int'(req[client].length);
    r.func  = int'(req[client].func);
    r.err   = r.addr[59];
    r.beats = ((int'(r.addr[4:0])) + r.len - 1) / 32 + 1;
    ar_q[client].push_back(r);
    dq[client].push_back(r);
    idle_cnt[r.func]++;
    if (client == CL_FETCH) fetch_unsent.push_back(r);
  endtask

  // a fetch read of a function in reset is dropped, any other one is issued
  task automatic take_sent();
    rq_t r;
    if (fetch_unsent.size() == 0) fail("fetch read sent that was never requested");
    r = fetch_unsent.pop_front();
    // the notice follows the cycle of the decision
    if (sent_drop != rst_prev[r.func])
      fail($sformatf("fetch read of function %0d %s with its reset flag at %0d", r.func,
                     sent_drop ? "dropped" : "issued", rst_prev[r.func]));
    if (sent_drop) begin
      foreach (ar_q[CL_FETCH][i]) begin
        if (ar_q[CL_FETCH][i].addr == r.addr) begin
          ar_q[CL_FETCH].delete(i);
          break;
        end
      end
      foreach (dq[CL_FETCH][i]) begin
        if (dq[CL_FETCH][i].addr == r.addr) begin
          if (i == 0 && beat_pos[CL_FETCH] != 0) fail("fetch read dropped after its data began");
          dq[CL_FETCH].delete(i);
          break;
        end
      end
      idle_cnt[r.func]--;
      dropped++;
    end
  endtask

  task automatic drive_req(int client, bit force_new);
    rq_t r;
    if (force_new || (to_send[client] > 0 && rand_range(0, 99) >= gap_pct[client])) begin
      r = gen_req(client);
      req_valid[client]  <= 1'b1;
      req[client].addr   <= r.addr;
      req[client].length <= blen_t'(r.len);
      req[client].func   <= func_t'(r.func);
      if (!force_new) to_send[client]--;
    end else begin
      req_valid[client] <= 1'b0;
    end
  endtask

  task automatic check_reset_outputs();
    if (arvalid || rready || ctl_ready || ctl_rsp_valid)
      fail("AXI or control output high in reset");
    for (int c = 0; c < CLIENTS; c++) begin
      if (req_ready[c] || rdata_valid[c]) fail("client output high in reset");
    end
  endtask

  // outputs follow the reset sampled at the edge that began the cycle
  always @(negedge clk) begin
    if (!rst_n_seen) check_reset_outputs();
  end

  // one process per edge keeps the model updates in order
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) fail("watchdog");
    rst_n_seen <= rst_n;
    if (!rst_n || !rst_n_seen) begin
      if (!rst_n_seen) check_reset_outputs();
      clear_models();
      arready <= 1'b0;
      rvalid  <= 1'b0;
      for (int c = 0; c < CLIENTS; c++) begin
        req_valid[c]   <= 1'b0;
        rdata_ready[c] <= 1'b0;
      end
      if (release_next && rst_n) begin
        release_next = 1'b0;
        expect_first = 1'b1;
        drive_req(CL_FETCH, 1'b1);
        arready <= 1'b1;
      end
    end else begin
      // level exports and R acceptance
      for (int f = 0; f < FUNCS; f++) begin
        if (rd_idle[f] != (idle_cnt[f] == 0)) fail($sformatf("rd_idle[%0d] wrong", f));
      end
      if (!rready) fail("R not accepted at full rate");
      if (expect_first) begin
        expect_first = 1'b0;
        if (!(req_valid[CL_FETCH] && req_ready[CL_FETCH]))
          fail("no transfer in the first cycle after reset");
        if (!ctl_ready) fail("control not ready in the first cycle after reset");
      end

      // transfers of this edge
      if (arvalid && arready) take_ar();
      if (sent_valid) take_sent();
      rst_prev = func_rst;
      if (rvalid && rready) take_r();
      for (int c = 0; c < CLIENTS; c++) begin
        if (req_valid[c] && req_ready[c]) take_req(c);
        if (rdata_valid[c] && rdata_ready[c]) take_rdata(c);
      end

      // next values
      arready <= rand_range(0, 99) < arready_pct;
      drive_r();
      for (int c = 0; c < CLIENTS; c++) begin
        if (!req_valid[c] || req_ready[c]) drive_req(c, 1'b0);
        rdata_ready[c] <= rand_range(0, 99) < rdy_pct[c];
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit drained();
    for (int c = 0; c < CLIENTS; c++) begin
      if (to_send[c] != 0 || ar_q[c].size() != 0 || dq[c].size() != 0 || req_valid[c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_drain(string phase);
    longint start;
    start = cycle;
    wait_cycles(2);
    while (!drained()) begin
      @(posedge clk);
      if (cycle - start > 200_000) fail({"phase did not drain: ", phase});
    end
    wait_cycles(4);
    for (int f = 0; f < FUNCS; f++) begin
      if (!rd_idle[f]) fail($sformatf("rd_idle[%0d] low after %s", f, phase));
    end
  endtask

  task automatic ctl_send(ctl_op_e op, logic [63:0] arg0, ctl_rc_e rc);
    ctl.op <= op;
    ctl.func <= func_t'(5);
    ctl.index <= 16'h1234;
    ctl.arg0 <= arg0;
    ctl.arg1 <= '0;
    ctl_valid <= 1'b1;
    do @(posedge clk); while (!ctl_ready);
    ctl_valid <= 1'b0;
    ctl_rsp_ready <= 1'b0;
    wait_cycles(3);
    ctl_rsp_ready <= 1'b1;
    do @(posedge clk); while (!ctl_rsp_valid);
    if (ctl_rsp.op != op || ctl_rsp.func != func_t'(5) || ctl_rsp.index != 16'h1234 || ctl_rsp.rc != rc)
      fail($sformatf("control response %p", ctl_rsp));
    @(posedge clk);
    if (ctl_rsp_valid) fail("second control response");
  endtask

  task automatic set_limits(int slots, int bytes);
    ctl_send(CTL_HOST_LIMITS, {32'd0, 16'(bytes), 9'd0, 7'(slots)}, CR_OK);
    slot_limit = slots;
    byte_limit = (bytes / 32) * 32;
  endtask

  task automatic start_all(int fetch_n, int prp_n, int sgl_n, int data_n);
    to_send[CL_FETCH] = fetch_n;
    to_send[CL_PRP]   = prp_n;
    to_send[CL_SGL]   = sgl_n;
    to_send[CL_DATA]  = data_n;
  endtask

  task automatic do_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    #1 release_next = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    slot_limit = DATA_RD_SLOTS;
    byte_limit = DEF_DATA_RD_BYTES;
  endtask

  function automatic bit class_sorted(int skip);
    for (int i = skip + 1; i < rec_cls.size(); i++) begin
      if (rec_cls[i] == CL_FETCH && rec_cls[i-1] != CL_FETCH) return 1'b0;
      if ((rec_cls[i] == CL_PRP || rec_cls[i] == CL_SGL) && rec_cls[i-1] == CL_DATA) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    ctl_valid = 1'b0;
    ctl_rsp_ready = 1'b1;
    ctl = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata_bus = '0;
    rresp = '0;
    rlast = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      req_valid[c] = 1'b0;
      req[c] = '0;
      rdata_ready[c] = 1'b0;
      delivered[c] = 0;
    end
    wait_cycles(5);
    do_reset(3);
    wait_cycles(10);
    wait_drain("first request");

    // control requests
    ctl_send(CTL_HOST_LIMITS, 64'h0000_0000_6000_0000, CR_INVALID);
    ctl_send(CTL_HOST_LIMITS, 64'h0000_0000_6000_0051, CR_INVALID);
    ctl_send(CTL_FLR, 64'h0, CR_INVALID);

    // all four clients, long latency, errors, back-pressure everywhere
    reset_max();
    err_pct = 12;
    start_all(600, 300, 300, 800);
    wait_drain("mixed long latency");

    // short latency with heavy interleaving
    lat_min = 1;
    lat_max = 20;
    interleave_pct = 60;
    start_all(600, 400, 400, 800);
    wait_drain("mixed short latency");

    // list reads of one function each on prp and sgl
    lat_min = 300;
    lat_max = 500;
    interleave_pct = 30;
    reset_max();
    func_mode[CL_PRP] = 7;
    func_mode[CL_SGL] = 7;
    gap_pct[CL_PRP]   = 0;
    gap_pct[CL_SGL]   = 0;
    start_all(0, 40, 40, 0);
    wait_drain("list one function");
    if (max_list_func[7] != LIST_PER_FUNC)
      fail($sformatf("list reads of one function peaked at %0d", max_list_func[7]));
    func_mode[CL_SGL] = 9;
    reset_max();
    start_all(0, 40, 40, 0);
    wait_drain("list two functions");
    if (max_list_func[7] != LIST_PER_FUNC || max_list_func[9] != LIST_PER_FUNC || max_list_total != 8)
      fail("list reads of two functions did not reach four each");
    func_mode[CL_PRP] = -1;
    func_mode[CL_SGL] = -1;
    reset_max();
    start_all(0, 100, 100, 0);
    wait_drain("list many functions");
    if (max_list_total != LIST_RD_SLOTS)
      fail($sformatf("list reads peaked at %0d", max_list_total));

    // data limits: reset default 24 KB, then slots, then a small programmed pair
    err_pct = 0;
    lat_min = 700;
    lat_max = 700;
    gap_pct[CL_DATA] = 0;
    rdy_pct[CL_DATA] = 100;
    full_len[CL_DATA] = 1'b1;
    reset_max();
    start_all(0, 0, 0, 150);
    wait_drain("data byte limit");
    if (max_data_beats * 32 < DEF_DATA_RD_BYTES - MAX_BURST_BYTES || max_data_beats * 32 > DEF_DATA_RD_BYTES)
      fail($sformatf("data bytes in flight peaked at %0d", max_data_beats * 32));
    set_limits(DATA_RD_SLOTS, 65535);
    reset_max();
    start_all(0, 0, 0, 200);
    wait_drain("data slot limit");
    if (max_data_bursts != DATA_RD_SLOTS)
      fail($sformatf("data reads peaked at %0d", max_data_bursts));
    set_limits(10, 4000);
    full_len[CL_DATA] = 1'b0;
    reset_max();
    start_all(0, 0, 0, 200);
    wait_drain("programmed limits");
    if (max_data_bursts > 10 || max_data_beats * 32 > 4000) fail("programmed limits exceeded");
    set_limits(DATA_RD_SLOTS, DEF_DATA_RD_BYTES);

    // limits lowered below the reads already in flight
    arready_pct = 100;
    full_len[CL_DATA] = 1'b1;
    reset_max();
    start_all(0, 0, 0, 120);
    wait_cycles(300);
    set_limits(12, 2048);
    wait_drain("lowered limits");
    if (max_data_beats * 32 < 20000) fail("data reads did not fill the default limit");
    set_limits(DATA_RD_SLOTS, DEF_DATA_RD_BYTES);
    arready_pct = 85;
    full_len[CL_DATA] = 1'b0;

    // fetch first, then list, then data, once AR opens
    lat_min = 50;
    lat_max = 80;
    arready_pct = 0;
    gap_pct = '{0, 0, 0, 0};
    func_mode[CL_PRP] = 1;
    func_mode[CL_SGL] = 2;
    start_all(0, 4, 4, 6);
    wait_cycles(30);
    to_send[CL_FETCH] = 4;
    wait_cycles(30);
    rec_cls.delete();
    rec_on = 1'b1;
    arready_pct = 100;
    wait_drain("priority");
    rec_on = 1'b0;
    if (rec_cls.size() != 18 || !class_sorted(AR_BUFFER)) fail($sformatf("AR order %p", rec_cls));
    func_mode[CL_PRP] = -1;
    func_mode[CL_SGL] = -1;

    // fetch reads queued when their function's reset starts: those already
    // in the AR register go out, the others are dropped
    arready_pct = 0;
    func_mode[CL_FETCH] = 5;
    to_send[CL_FETCH] = 8;
    wait_cycles(30);
    func_rst[5] <= 1'b1;
    arready_pct = 100;
    wait_drain("fetch reads in reset");
    func_rst[5] <= 1'b0;
    func_mode[CL_FETCH] = -1;
    if (late_fetch != AR_BUFFER || dropped != 8 - AR_BUFFER)
      fail($sformatf("%0d fetch reads issued and %0d dropped after the reset started", late_fetch,
                     dropped));

    // list and data reads queued when their function's reset starts, and
    // those requested after it: two go out from the AR register, the others
    // come back failed in their place in each client's order
    arready_pct = 0;
    func_mode[CL_PRP] = 5;
    func_mode[CL_SGL] = 5;
    func_mode[CL_DATA] = 5;
    start_all(0, 6, 6, 10);
    wait_cycles(30);
    late_reads = 0;
    dropped_reads = 0;
    func_rst[5] <= 1'b1;
    arready_pct = 100;
    wait_drain("list and data reads in reset");
    func_rst[5] <= 1'b0;
    if (late_reads != AR_BUFFER || dropped_reads != 22 - AR_BUFFER)
      fail($sformatf("%0d list and data reads issued and %0d dropped after the reset started",
                     late_reads, dropped_reads));

    // the same in mid-traffic of every function, one of them reset
    func_mode = '{-1, -1, -1, -1};
    arready_pct = 85;
    lat_min = 50;
    lat_max = 400;
    err_pct = 10;
    start_all(200, 150, 150, 300);
    wait_cycles(400);
    @(posedge clk);
    late_reads = 0;
    dropped_reads = 0;
    func_rst[3] <= 1'b1;
    wait_drain("reads in reset under traffic");
    func_rst[3] <= 1'b0;
    $display("reads of the function in reset: %0d issued, %0d dropped", late_reads,
             dropped_reads);
    if (late_reads > AR_BUFFER)
      fail($sformatf("%0d reads issued after the reset started", late_reads));
    if (dropped_reads == 0) fail("no read of the function in reset was dropped under traffic");
    err_pct = 0;
    gap_pct = '{0, 0, 0, 0};
    arready_pct = 100;

    // 4 KB data reads at the host latency: one beat per cycle
    lat_min = 533;
    lat_max = 533;
    in_order = 1'b1;
    full_len[CL_DATA] = 1'b1;
    meas_beats = 0;
    measure = 1'b1;
    start_all(0, 0, 0, 128);
    wait_drain("throughput");
    measure = 1'b0;
    $display("data throughput: %0d beats in %0d cycles", meas_beats, meas_last - meas_first + 1);
    if (meas_beats != 128 * 16) fail("throughput phase lost beats");
    if (real'(meas_beats) / real'(meas_last - meas_first + 1) < 0.97)
      fail("data reads below one beat per cycle");

    // reset in mid-traffic, then traffic again
    in_order = 1'b0;
    full_len[CL_DATA] = 1'b0;
    rdy_pct = '{70, 70, 70, 70};
    gap_pct = '{10, 10, 10, 10};
    arready_pct = 85;
    lat_min = 20;
    lat_max = 300;
    err_pct = 10;
    start_all(100, 100, 100, 100);
    wait_cycles(400);
    do_reset(4);
    wait_cycles(2);
    start_all(200, 100, 100, 200);
    wait_drain("after reset");

    for (int c = 0; c < CLIENTS; c++) begin
      if (delivered[c] == 0) fail("a client received nothing");
    end
    if (err_beats == 0) fail("no error was injected");
    $display("beats delivered: fetch %0d prp %0d sgl %0d data %0d, %0d with err", delivered[0],
             delivered[1], delivered[2], delivered[3], err_beats);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
