// back end: one transfer of the whole host length per command, then its completion
class tb_be;
  virtual tb_ocn_be_if vif;
  tb_axi_mem bufmem;
  int stall_pct;
  // send the completion right behind the transfer request instead of after its done
  bit cpl_behind;

  xfer_msg_t xfer_q[$];
  longint last_xfer_cycle;
  xfer_msg_t wait_cpl[int];
  xfer_done_t done_log[$];
  baddr_t buf_next;
  // buffer address of a command's transfer chosen by the test, by CID, with read data already there
  baddr_t buf_at[int];
  // cycle of each completion message handshake, by tag
  longint cpl_cycle[int];
  // a command's data moved in equal parts by CID, each part's buffer range
  // part_stride bytes after the previous, and each sent after the last done
  int parts[int];
  int part_stride[int];
  xfer_msg_t later[int][$];

  be_cmd_t cmd_log[$];
  longint cmd_first_valid[$];
  bit valid_seen;
  longint first_valid;
  int flush_count;

  function new(virtual tb_ocn_be_if vif, tb_axi_mem bufmem);
    this.vif = vif;
    this.bufmem = bufmem;
    this.buf_next = 32'h1000_0000;
    this.stall_pct = 0;
    this.cpl_behind = 1'b0;
    this.last_xfer_cycle = 0;
    this.first_valid = 0;
    this.flush_count = 0;
    reset();
  endfunction

  function void reset();
    xfer_q.delete();
    wait_cpl.delete();
    later.delete();
    valid_seen = 1'b0;
  endfunction

  function void quiet();
    vif.cmd_ready  <= 1'b0;
    vif.xfer_valid <= 1'b0;
    vif.done_ready <= 1'b0;
  endfunction

  function bit idle();
    return xfer_q.size() == 0 && wait_cpl.size() == 0;
  endfunction

  function baddr_t alloc(int length);
    baddr_t addr = buf_next + baddr_t'($urandom_range(31));
    buf_next = (addr + baddr_t'(length) + 64) & ~32'd63;
    if (buf_next > 32'h7000_0000) buf_next = 32'h1000_0000;
    return addr;
  endfunction

  function void handle(be_cmd_t c);
    logic [7:0] opcode = c.sqe[7:0];
    logic [15:0] cid = c.sqe[31:16];
    int length = int'(c.host_len);
    xfer_msg_t cpl = '0;
    cpl.kind = XM_CPL;
    cpl.tag = c.tag;
    cpl.dw0 = {16'hBE00, cid};
    cpl.dw1 = {20'd0, c.tag};
    cpl.status = STATUS_OK;
    if (length > 0 && (opcode == 8'h01 || opcode == 8'h02 || opcode == 8'h05)) begin
      xfer_msg_t x = '0;
      bit placed = buf_at.exists(int'(cid));
      // inserted protection information needs 8 more buffer bytes per 512
      baddr_t addr = placed ? buf_at[int'(cid)] : alloc(c.pi_en ? length + length / 64 : length);
      x.kind = XM_XFER;
      x.tag = c.tag;
      x.dir = opcode == 8'h02 ? DIR_B2H : DIR_H2B;
      x.offset = '0;
      x.length = xlen_t'(length);
      x.total_len = xlen_t'(length);
      x.buf_addr = addr;
      // read data is in the buffer before the request
      buf_at.delete(int'(cid));
      if (x.dir == DIR_B2H && !placed)
        for (int i = 0; i < length; i++)
        bufmem.sw_write(longint'(addr) + longint'(i), 8'((i * 29) ^ (i >> 8) ^ int'(c.tag)));
      if (parts.exists(int'(cid))) begin
        int count = parts[int'(cid)];
        x.length = xlen_t'(length / count);
        for (int k = 1; k < count; k++) begin
          xfer_msg_t part = x;
          part.offset = xlen_t'(k * length / count);
          part.buf_addr = addr + baddr_t'(k * part_stride[int'(cid)]);
          later[int'(c.tag)].push_back(part);
        end
        parts.delete(int'(cid));
        part_stride.delete(int'(cid));
      end
      xfer_q.push_back(x);
      if (cpl_behind) xfer_q.push_back(cpl);
      else wait_cpl[int'(c.tag)] = cpl;
    end else begin
      xfer_q.push_back(cpl);
    end
  endfunction

  function void tick(longint cycle);
    // commands, with the first cycle each one was offered
    if (vif.cmd_valid && !valid_seen) begin
      valid_seen  = 1'b1;
      first_valid = cycle;
    end
    if (vif.cmd_valid && vif.cmd_ready) begin
      be_cmd_t c = vif.cmd;
      ocn_model_be_cmd(cycle, c);
      cmd_log.push_back(c);
      cmd_first_valid.push_back(first_valid);
      valid_seen = 1'b0;
      if (c.kind == CM_FLUSH) flush_count++;
      else handle(c);
    end

    if (vif.xfer_valid && vif.xfer_ready) begin
      ocn_model_xfer_msg(cycle, SRC_BE, xfer_q[0]);
      if (xfer_q[0].kind == XM_CPL) cpl_cycle[int'(xfer_q[0].tag)] = cycle;
      last_xfer_cycle = cycle;
      void'(xfer_q.pop_front());
    end

    if (vif.done_valid && vif.done_ready) begin
      xfer_done_t d = vif.done;
      ocn_model_xfer_done(cycle, SRC_BE, d);
      done_log.push_back(d);
      if (later.exists(int'(d.tag)) && later[int'(d.tag)].size() > 0) begin
        xfer_q.push_back(later[int'(d.tag)].pop_front());
      end else if (wait_cpl.exists(int'(d.tag))) begin
        xfer_q.push_back(wait_cpl[int'(d.tag)]);
        wait_cpl.delete(int'(d.tag));
      end
    end

    vif.xfer_valid <= xfer_q.size() > 0;
    if (xfer_q.size() > 0) vif.xfer <= xfer_q[0];
    vif.cmd_ready  <= !chance(stall_pct);
    vif.done_ready <= !chance(stall_pct);
  endfunction

endclass
