// one BAR0 access of a single beat
class tb_bar_op;
  bit write;
  int unsigned addr;
  longint unsigned data;
  byte unsigned strb;
  int size;
  // model check of read data
  bit check;

  bit done;
  bit lost;
  longint unsigned rdata;
  int resp;
  longint aw_cycle;
  longint w_cycle;
  longint b_cycle;
  longint ar_cycle;
  longint r_cycle;

  function new(bit write, int unsigned addr, longint unsigned data, byte unsigned strb, int size);
    this.write = write;
    this.addr = addr;
    this.data = data;
    this.strb = strb;
    this.size = size;
    this.check = 1'b1;
    this.done = 1'b0;
    this.lost = 1'b0;
    this.rdata = 0;
    this.resp = 0;
    this.aw_cycle = 0;
    this.w_cycle = 0;
    this.b_cycle = 0;
    this.ar_cycle = 0;
    this.r_cycle = 0;
  endfunction

  // the dword this access read at its own address
  function int unsigned dword();
    return addr[2] ? rdata[63:32] : rdata[31:0];
  endfunction
endclass

class tb_bar;
  virtual tb_ocn_bar_if vif;
  tb_bar_op q[$];
  tb_bar_op cur;
  bit aw_done;
  bit w_done;
  bit ar_done;
  bit told;
  int id;

  function new(virtual tb_ocn_bar_if vif);
    this.vif = vif;
    this.cur = null;
    this.aw_done = 1'b0;
    this.w_done = 1'b0;
    this.ar_done = 1'b0;
    this.told = 1'b0;
    this.id = 0;
  endfunction

  function tb_bar_op write32(int func, int unsigned offset, int unsigned value);
    int unsigned addr = (int'(func) << 16) | offset;
    tb_bar_op op = new(
        1'b1, addr, addr[2] ? {value, 32'd0} : {32'd0, value}, addr[2] ? 8'hF0 : 8'h0F, 2
    );
    q.push_back(op);
    return op;
  endfunction

  function tb_bar_op write64(int func, int unsigned offset, longint unsigned value);
    tb_bar_op op = new(1'b1, (int'(func) << 16) | offset, value, 8'hFF, 3);
    q.push_back(op);
    return op;
  endfunction

  function tb_bar_op read(int func, int unsigned offset, int size);
    tb_bar_op op = new(1'b0, (int'(func) << 16) | offset, 0, 0, size);
    q.push_back(op);
    return op;
  endfunction

  function bit idle();
    return cur == null && q.size() == 0;
  endfunction

  // queued accesses survive a reset, so one can be offered in the first cycle after it
  function void reset();
    if (cur != null) begin
      cur.lost = 1'b1;
      cur.done = 1'b1;
    end
    cur = null;
  endfunction

  function void quiet();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
  endfunction

  function void tick(longint cycle);
    if (cur != null && cur.write) begin
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        cur.aw_cycle = cycle;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        cur.w_cycle = cycle;
      end
      if (aw_done && w_done && !told) begin
        ocn_model_bar_write(cycle, int'(cur.addr), longint'(cur.data), int'(cur.strb));
        told = 1'b1;
      end
      if (vif.bvalid && vif.bready) begin
        if (!told) tb_fail("BAR B response before the write's address and data handshakes");
        if (vif.bid != 8'(id)) tb_fail($sformatf("BAR B id %0d, expected %0d", vif.bid, id));
        if (vif.bresp != 2'd0)
          tb_fail($sformatf("BAR write to 0x%06h answered %0d", cur.addr, vif.bresp));
        cur.resp = int'(vif.bresp);
        cur.b_cycle = cycle;
        cur.done = 1'b1;
        cur = null;
      end
    end else if (cur != null) begin
      if (vif.arvalid && vif.arready) begin
        ar_done = 1'b1;
        cur.ar_cycle = cycle;
      end
      if (vif.rvalid && vif.rready) begin
        if (!ar_done) tb_fail("BAR R data before the read's address handshake");
        if (vif.rid != 8'(id)) tb_fail($sformatf("BAR R id %0d, expected %0d", vif.rid, id));
        if (vif.rresp != 2'd0)
          tb_fail($sformatf("BAR read of 0x%06h answered %0d", cur.addr, vif.rresp));
        if (!vif.rlast) tb_fail("BAR R of a single-beat read without RLAST");
        cur.rdata = vif.rdata;
        cur.resp = int'(vif.rresp);
        cur.r_cycle = cycle;
        if (cur.check) ocn_model_bar_read(cycle, int'(cur.addr), longint'(vif.rdata));
        cur.done = 1'b1;
        cur = null;
      end
    end

    if (cur == null && q.size() > 0) begin
      cur = q.pop_front();
      aw_done = 1'b0;
      w_done = 1'b0;
      ar_done = 1'b0;
      told = 1'b0;
      id = (id + 1) % 256;
    end

    vif.awvalid <= cur != null && cur.write && !aw_done;
    vif.wvalid  <= cur != null && cur.write && !w_done;
    vif.arvalid <= cur != null && !cur.write && !ar_done;
    if (cur != null) begin
      vif.awid   <= 8'(id);
      vif.arid   <= 8'(id);
      vif.awaddr <= ocn_pkg::BAR_ADDR_W'(cur.addr);
      vif.araddr <= ocn_pkg::BAR_ADDR_W'(cur.addr);
      vif.awsize <= 3'(cur.size);
      vif.arsize <= 3'(cur.size);
      vif.wdata  <= cur.data;
      vif.wstrb  <= cur.strb;
    end
    vif.awlen   <= 8'd0;
    vif.arlen   <= 8'd0;
    vif.awburst <= 2'd1;
    vif.arburst <= 2'd1;
    vif.wlast   <= 1'b1;
    vif.bready  <= 1'b1;
    vif.rready  <= 1'b1;
  endfunction

endclass
