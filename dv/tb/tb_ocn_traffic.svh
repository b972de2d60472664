// xorshift generator, so traffic decisions depend only on the test's own seed
class tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // lo to hi, both included
  function int range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(next() % longint'(hi - lo + 1));
  endfunction

  function bit percent(int p);
    return range(0, 99) < p;
  endfunction
endclass

// host port traffic counted by function: data write bytes by strobe, data read bytes by beat
class tb_host_monitor;
  virtual tb_ocn_axi_if vif;
  longint unsigned data_lo;
  longint unsigned data_hi;
  bit on;
  longint wbytes[int];
  longint rbytes[int];
  int aw_func[$];
  bit aw_data[$];
  logic [31:0] w_strb[$];
  bit w_last[$];
  int ar_func[int];
  bit ar_data[int];
  // every CQ of the traffic tests sits below the data pool
  longint cq_writes;

  function new(virtual tb_ocn_axi_if vif, longint unsigned data_lo, longint unsigned data_hi);
    this.vif = vif;
    this.data_lo = data_lo;
    this.data_hi = data_hi;
    this.on = 1'b0;
    this.cq_writes = 0;
  endfunction

  function void clear();
    wbytes.delete();
    rbytes.delete();
  endfunction

  function bit is_data(longint unsigned addr);
    return addr >= data_lo && addr < data_hi;
  endfunction

  function void sample();
    if (!vif.rst_n) return;
    if (vif.awvalid && vif.awready) begin
      aw_func.push_back(int'(vif.awuser));
      aw_data.push_back(is_data(vif.awaddr));
      if (vif.awaddr < data_lo) cq_writes++;
    end
    if (vif.wvalid && vif.wready) begin
      w_strb.push_back(vif.wstrb);
      w_last.push_back(vif.wlast);
    end
    while (aw_func.size() > 0 && w_strb.size() > 0) begin
      logic [31:0] strb = w_strb.pop_front();
      bit last = w_last.pop_front();
      if (on && aw_data[0]) wbytes[aw_func[0]] += longint'($countones(strb));
      if (last) begin
        void'(aw_func.pop_front());
        void'(aw_data.pop_front());
      end
    end
    if (vif.arvalid && vif.arready) begin
      ar_func[int'(vif.arid)] = int'(vif.aruser);
      ar_data[int'(vif.arid)] = is_data(vif.araddr);
    end
    if (vif.rvalid && vif.rready && on && ar_data.exists(int'(vif.rid)) && ar_data[int'(vif.rid)])
      rbytes[ar_func[int'(vif.rid)]] += 32;
  endfunction

  task automatic run();
    forever begin
      @(posedge vif.clk);
      sample();
    end
  endtask

  // data bytes of a function: read by the host port for H2B, written for B2H
  function longint bytes(bit h2b, int func);
    if (h2b) return rbytes.exists(func) ? rbytes[func] : 0;
    return wbytes.exists(func) ? wbytes[func] : 0;
  endfunction

  function longint total(bit write);
    longint sum = 0;
    if (write) foreach (wbytes[f]) sum += wbytes[f];
    else foreach (rbytes[f]) sum += rbytes[f];
    return sum;
  endfunction
endclass

// one I/O command of the traffic, until its CQE
class tb_io;
  int func;
  int sqid;
  int cid;
  longint unsigned pages[$];
  longint unsigned lists[$];
  longint post_cycle;
  longint ring_cycle;
endclass

// I/O queue layout of one function
class tb_func_cfg;
  int func;
  int qbase;
  int qcount;
  int vbase;
  int vcount;
  bit wrr;
  int arb;
  // CC.MPS, page size 4 KB << mps
  int mps;
  int cq_size[int];
  int cq_vector[int];
  bit cq_ien[int];
  int sq_size[int];
  int sq_cq[int];
  int sq_class[int];
  int sq_ids[$];
  int cq_ids[$];
  int ns_attached[$];
endclass
