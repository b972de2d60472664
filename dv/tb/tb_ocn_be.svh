// one command held by the back end in random mode
class tb_be_job;
  be_cmd_t cmd;
  int func;
  longint key;
  dir_e dir;
  int total;
  // transfer pieces not yet sent, as offset and length
  int piece_offset[$];
  int piece_length[$];
  bit reject_next;
  xfer_msg_t cpl;
  longint ready;
  bit waiting_done;
  bit held;
  baddr_t buf_addr;
  int buf_length;
  // host block size of a PI command, and whether the buffer holds 8 bytes more per block
  int pi_block;
  bit pi_pract;
endclass

// back end: commands in, transfer requests and completions out on one ordered queue
class tb_be;
  virtual tb_ocn_be_if vif;
  tb_axi_mem bufmem;
  int stall_pct;
  // done ready held low by the test
  bit done_hold;
  // send the completion right behind the transfer request instead of after its done
  bit cpl_behind;
  // commands of these functions wait here until released or flushed
  logic [NUM_FUNC-1:0] hold;
  be_cmd_t held[$];

  // random mode: every command runs as a job with random delays, so completions
  // leave out of order
  bit random;
  int delay_max;
  int split_max;
  int err_pct;
  int reject_pct;
  int gap_pct;
  // transfers placed in buffer ranges that answer every access with an error
  int bad_buf_pct;
  longint bad_next;
  int bad_count;
  bit hold_func[int];
  bit hold_key[longint];
  // B2H data of PI commands carries valid PI, with one field spoiled in this percentage
  int pi_spoil_pct;
  status_t err_key[longint];
  tb_be_job jobs[$];
  tb_be_job parked[$];
  int held_count;
  longint now;

  // buffer ring of random mode; an allocation never overlaps a live one
  baddr_t ring_base;
  int ring_size;
  longint ring_next;
  longint live_start[$];
  longint live_end[$];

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
  longint cmd_cycle[$];
  bit valid_seen;
  longint first_valid;
  int flush_count;
  longint cpl_count;
  longint xfer_count;
  longint xfer_taken;

  function new(virtual tb_ocn_be_if vif, tb_axi_mem bufmem);
    this.vif = vif;
    this.bufmem = bufmem;
    this.buf_next = 32'h1000_0000;
    this.stall_pct = 0;
    this.done_hold = 1'b0;
    this.cpl_behind = 1'b0;
    this.random = 1'b0;
    this.delay_max = 400;
    this.split_max = 4;
    this.err_pct = 0;
    this.reject_pct = 0;
    this.gap_pct = 0;
    this.bad_buf_pct = 0;
    this.pi_spoil_pct = 0;
    this.bad_count = 0;
    this.bad_next = longint'(32'h7F00_0000);
    this.ring_base = 32'h7800_0000;
    this.ring_size = 4 << 20;
    this.ring_next = longint'(32'h7800_0000);
    this.last_xfer_cycle = 0;
    this.first_valid = 0;
    this.flush_count = 0;
    this.hold = '0;
    this.cpl_count = 0;
    this.xfer_count = 0;
    this.xfer_taken = 0;
    this.held_count = 0;
    reset();
  endfunction

  function void reset();
    xfer_q.delete();
    wait_cpl.delete();
    held.delete();
    jobs.delete();
    parked.delete();
    live_start.delete();
    live_end.delete();
    held_count = 0;
    later.delete();
    valid_seen = 1'b0;
  endfunction

  function void quiet();
    vif.cmd_ready  <= 1'b0;
    vif.xfer_valid <= 1'b0;
    vif.done_ready <= 1'b0;
  endfunction

  // held commands do not count, so a test can wait for idle around them
  function bit idle();
    return xfer_q.size() == 0 && wait_cpl.size() == 0 && held.size() == 0 && jobs.size() == 0;
  endfunction

  static function longint cmd_key(int func, int sqid, int cid);
    return (longint'(func) << 32) | (longint'(sqid) << 16) | longint'(cid);
  endfunction

  function baddr_t alloc(int length);
    baddr_t addr = buf_next + baddr_t'($urandom_range(31));
    buf_next = (addr + baddr_t'(length) + 64) & ~32'd63;
    if (buf_next > 32'h7000_0000) buf_next = 32'h1000_0000;
    return addr;
  endfunction

  function bit ring_alloc(int length, output baddr_t addr);
    longint start;
    longint stop;
    longint ring_end = longint'(ring_base) + longint'(ring_size);
    bit wrapped = 1'b0;
    forever begin
      bit clash = 1'b0;
      start = ring_next + longint'($urandom_range(31));
      stop  = start + longint'(length);
      if (stop > ring_end) begin
        if (wrapped) return 1'b0;
        wrapped   = 1'b1;
        ring_next = longint'(ring_base);
        continue;
      end
      foreach (live_start[i])
      if (start < live_end[i] + 64 && live_start[i] < stop + 64) begin
        ring_next = (live_end[i] + 127) & ~64'd63;
        clash = 1'b1;
        break;
      end
      if (!clash) break;
    end
    live_start.push_back(start);
    live_end.push_back(stop);
    ring_next = (stop + 127) & ~64'd63;
    addr = baddr_t'(start);
    return 1'b1;
  endfunction

  function void ring_free(baddr_t addr);
    foreach (live_start[i])
    if (live_start[i] == longint'(addr)) begin
      live_start.delete(i);
      live_end.delete(i);
      return;
    end
  endfunction

  // read data is in the buffer before the request
  function void fill(baddr_t addr, int length, tag_t tag);
    for (int i = 0; i < length; i++)
    bufmem.sw_write(longint'(addr) + longint'(i), 8'((i * 29) ^ (i >> 8) ^ int'(tag)));
  endfunction

  // T10 guard, bit by bit
  static function logic [15:0] crc16(byte unsigned data[$], int first, int length);
    logic [15:0] crc = '0;
    for (int i = first; i < first + length; i++) begin
      crc ^= {data[i], 8'd0};
      repeat (8) crc = crc[15] ? (crc << 1) ^ 16'h8BB7 : crc << 1;
    end
    return crc;
  endfunction

  // buffer blocks of a PI transfer: data, then guard, LBAT and ILBRT plus the block index,
  // big-endian; block counts blocks from the start of the command
  function void pi_fill(baddr_t addr, int blocks, int size, int block, be_cmd_t c);
    byte unsigned data[$];
    logic [15:0] lbat = c.sqe[495:480];
    logic [31:0] ilbrt = c.sqe[479:448];
    int spoil = chance(pi_spoil_pct) ? int'($urandom_range(blocks * 3 - 1)) : -1;
    for (int k = 0; k < blocks; k++) begin
      logic [15:0] guard;
      logic [31:0] ref_tag = ilbrt + 32'(block + k);
      data.delete();
      for (int i = 0; i < size; i++) data.push_back(8'((i * 13) ^ (i >> 7) ^ int'(c.tag) ^ (block + k)));
      guard = crc16(data, 0, size);
      if (spoil == 3 * k) guard ^= 16'h0100;
      if (spoil == 3 * k + 1) lbat = ~lbat;
      if (spoil == 3 * k + 2) ref_tag ^= 32'h0000_0010;
      data.push_back(guard[15:8]);
      data.push_back(guard[7:0]);
      data.push_back(lbat[15:8]);
      data.push_back(lbat[7:0]);
      for (int i = 3; i >= 0; i--) data.push_back(ref_tag[8*i+:8]);
      if (spoil == 3 * k + 1) lbat = ~lbat;
      foreach (data[i]) bufmem.sw_write(longint'(addr) + longint'(k * (size + 8) + i), data[i]);
    end
  endfunction

  function xfer_msg_t make_cpl(be_cmd_t c);
    xfer_msg_t cpl = '0;
    cpl.kind = XM_CPL;
    cpl.tag = c.tag;
    cpl.dw0 = {16'hBE00, c.sqe[31:16]};
    cpl.dw1 = {20'd0, c.tag};
    cpl.status = STATUS_OK;
    return cpl;
  endfunction

  function void handle(be_cmd_t c);
    logic [7:0] opcode = c.sqe[7:0];
    logic [15:0] cid = c.sqe[31:16];
    int length = int'(c.host_len);
    xfer_msg_t cpl = make_cpl(c);
    if (random) begin
      add_job(c);
      return;
    end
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
      buf_at.delete(int'(cid));
      if (x.dir == DIR_B2H && !placed) fill(addr, length, c.tag);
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

  function void release_held(int func);
    be_cmd_t keep[$];
    foreach (held[i]) begin
      if (int'(held[i].func) == func) handle(held[i]);
      else keep.push_back(held[i]);
    end
    held = keep;
  endfunction

  // data length and direction as the back end decodes them: the host length
  // for LBA commands, the range count of Dataset Management, and a dword count
  // in CDW10 for vendor opcodes; opcode bits 1:0 give the direction
  static function int data_length(be_cmd_t c);
    logic [7:0] opcode = c.sqe[7:0];
    logic [31:0] cdw10 = c.sqe[351:320];
    if (opcode[1:0] == 2'b00 || opcode[1:0] == 2'b11) return 0;
    if (c.host_len != 0) return int'(c.host_len);
    if (opcode == 8'h09) return (int'(cdw10[7:0]) + 1) * 16;
    if (opcode >= 8'h80) return int'(cdw10[18:0]) * 4;
    return 0;
  endfunction

  function void add_job(be_cmd_t c);
    tb_be_job j = new;
    int pieces;
    int cuts[$];
    j.cmd = c;
    j.func = int'(c.func);
    j.key = cmd_key(int'(c.func), int'(c.sqid), int'(c.sqe[31:16]));
    j.total = data_length(c);
    j.dir = c.sqe[1:0] == 2'b10 ? DIR_B2H : DIR_H2B;
    j.cpl = make_cpl(c);
    if (err_key.exists(j.key)) j.cpl.status = err_key[j.key];
    else if (chance(err_pct)) j.cpl.status = random_status();
    j.ready = now + longint'($urandom_range(delay_max));
    j.held = hold_func.exists(j.func) || hold_key.exists(j.key);

    // cut points at random bytes, or at block boundaries when PI applies, pieces sent in random order
    if (c.pi_en && j.total > 0) begin
      int nlb = int'(c.sqe[399:384]) + 1;
      j.pi_block = j.total / nlb;
      j.pi_pract = c.sqe[413];
    end
    pieces = j.total == 0 ? 0 : 1 + int'($urandom_range(split_max - 1));
    if (pieces > j.total) pieces = j.total;
    if (j.pi_block > 0 && pieces > j.total / j.pi_block) pieces = j.total / j.pi_block;
    if (pieces > 0) begin
      cuts.push_back(0);
      for (int i = 1; i < pieces; i++)
      if (j.pi_block > 0) cuts.push_back(j.pi_block * (1 + int'($urandom_range(j.total / j.pi_block - 1))));
      else cuts.push_back(1 + int'($urandom_range(j.total - 1)));
      cuts.push_back(j.total);
      cuts.sort();
      for (int i = 0; i < pieces; i++)
      if (cuts[i+1] > cuts[i]) begin
        j.piece_offset.push_back(cuts[i]);
        j.piece_length.push_back(cuts[i+1] - cuts[i]);
      end
      for (int i = j.piece_offset.size() - 1; i > 0; i--) begin
        int k = int'($urandom_range(i));
        int o = j.piece_offset[i];
        int l = j.piece_length[i];
        j.piece_offset[i] = j.piece_offset[k];
        j.piece_length[i] = j.piece_length[k];
        j.piece_offset[k] = o;
        j.piece_length[k] = l;
      end
    end
    j.reject_next = chance(reject_pct) && j.total > 0;
    if (j.held) begin
      parked.push_back(j);
      held_count++;
    end else jobs.push_back(j);
  endfunction

  function status_t random_status();
    status_t s;
    case ($urandom_range(3))
      0: s = mk_status(SCT_MEDIA, 8'h81);
      1: s = mk_status(SCT_MEDIA, 8'h86);
      2: s = mk_status(SCT_GENERIC, SC_INVALID_OPCODE);
      default: begin
        // retryable, with More and a retry delay, copied unchanged into the CQE
        s = mk_status(SCT_GENERIC, SC_INTERNAL_ERROR);
        s.dnr = 1'b0;
        s.more = 1'b1;
        s.crd = 2'd2;
      end
    endcase
    return s;
  endfunction

  function void release_func(int func);
    tb_be_job keep[$];
    hold_func.delete(func);
    foreach (parked[i])
    if (parked[i].func == func) begin
      parked[i].held = 1'b0;
      jobs.push_back(parked[i]);
    end else keep.push_back(parked[i]);
    parked = keep;
    held_count = parked.size();
  endfunction

  function void release_all();
    hold_func.delete();
    hold_key.delete();
    foreach (parked[i]) begin
      parked[i].held = 1'b0;
      jobs.push_back(parked[i]);
    end
    parked.delete();
    held_count = 0;
  endfunction

  function int held_of(int func);
    int n = 0;
    foreach (parked[i]) if (parked[i].func == func) n++;
    return n;
  endfunction

  // one step of each job that is due: the next transfer, or the completion
  function void step_jobs(longint cycle);
    for (int i = 0; i < jobs.size(); i++) begin
      tb_be_job j = jobs[i];
      if (j.waiting_done || cycle < j.ready) continue;
      if (j.piece_offset.size() > 0) begin
        xfer_msg_t x = '0;
        int length = j.piece_length[0];
        int blocks = j.pi_block > 0 ? length / j.pi_block : 0;
        // with PRACT set the buffer holds 8 bytes of PI after each block
        int buf_length = j.pi_block > 0 && j.pi_pract ? length + 8 * blocks : length;
        // PI jobs stay clear of erroring buffer ranges, so one transfer has one kind of error
        if (j.pi_block == 0 && length <= 65536 && bad_count < 64 && chance(bad_buf_pct)) begin
          // every erroring transfer gets buffer bytes of its own, never used again
          j.buf_addr = baddr_t'(bad_next) + baddr_t'($urandom_range(31));
          bad_next += 65536 + 128;
          bad_count++;
          bufmem.add_error(longint'(j.buf_addr), length, 1'b1, 1'b1);
        end else if (!ring_alloc(buf_length, j.buf_addr)) continue;
        j.buf_length = buf_length;
        x.kind = XM_XFER;
        x.tag = j.cmd.tag;
        x.dir = j.dir;
        x.offset = xlen_t'(j.piece_offset[0]);
        x.length = xlen_t'(length);
        x.total_len = xlen_t'(j.total);
        x.buf_addr = j.buf_addr;
        // an out-of-range request is rejected and leaves the command as it was
        if (j.reject_next) begin
          x.length = xlen_t'(j.total - j.piece_offset[0] + 1);
          j.reject_next = 1'b0;
        end else begin
          void'(j.piece_offset.pop_front());
          void'(j.piece_length.pop_front());
        end
        if (j.dir == DIR_B2H && j.pi_block > 0 && x.length == xlen_t'(length))
          pi_fill(j.buf_addr, blocks, j.pi_block & ~15, int'(x.offset) / j.pi_block, j.cmd);
        else if (j.dir == DIR_B2H)
          fill(j.buf_addr, int'(x.length) < length ? int'(x.length) : length, j.cmd.tag);
        xfer_q.push_back(x);
        xfer_count++;
        j.waiting_done = 1'b1;
        continue;
      end
      xfer_q.push_back(j.cpl);
      jobs.delete(i);
      i--;
    end
  endfunction

  function void job_done(xfer_done_t d, longint cycle);
    foreach (jobs[i])
    if (jobs[i].waiting_done && jobs[i].cmd.tag == d.tag) begin
      tb_be_job j = jobs[i];
      ring_free(j.buf_addr);
      j.waiting_done = 1'b0;
      j.ready = cycle + longint'($urandom_range(delay_max));
      // after an error or an abort the rest of the data is skipped
      if (d.code == XD_ERROR || d.code == XD_ABORT) begin
        j.piece_offset.delete();
        j.piece_length.delete();
      end
      return;
    end
  endfunction

  // the back end must complete every command of a function in reset
  function void flush(int func);
    release_func(func);
    foreach (hold_key[k]) if (int'(k >> 32) == func) hold_key.delete(k);
  endfunction

  function void tick(longint cycle);
    now = cycle;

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
      cmd_cycle.push_back(cycle);
      valid_seen = 1'b0;
      if (c.kind == CM_FLUSH) begin
        flush_count++;
        release_held(int'(c.func));
        if (random) flush(int'(c.func));
      end else if (hold[c.func]) begin
        held.push_back(c);
      end else begin
        handle(c);
      end
    end

    if (vif.xfer_valid && vif.xfer_ready) begin
      ocn_model_xfer_msg(cycle, SRC_BE, xfer_q[0]);
      if (xfer_q[0].kind == XM_CPL) begin
        cpl_count++;
        cpl_cycle[int'(xfer_q[0].tag)] = cycle;
      end else begin
        xfer_taken++;
      end
      last_xfer_cycle = cycle;
      void'(xfer_q.pop_front());
    end

    if (vif.done_valid && vif.done_ready) begin
      xfer_done_t d = vif.done;
      ocn_model_xfer_done(cycle, SRC_BE, d);
      done_log.push_back(d);
      if (random) job_done(d, cycle);
      if (later.exists(int'(d.tag)) && later[int'(d.tag)].size() > 0) begin
        xfer_q.push_back(later[int'(d.tag)].pop_front());
      end else if (wait_cpl.exists(int'(d.tag))) begin
        xfer_q.push_back(wait_cpl[int'(d.tag)]);
        wait_cpl.delete(int'(d.tag));
      end
    end

    if (random) step_jobs(cycle);

    // valid holds once raised; random gaps only delay the next message
    if (xfer_q.size() == 0) vif.xfer_valid <= 1'b0;
    else if (vif.xfer_valid || !chance(gap_pct)) begin
      vif.xfer_valid <= 1'b1;
      vif.xfer <= xfer_q[0];
    end
    vif.cmd_ready  <= !chance(stall_pct);
    vif.done_ready <= !done_hold && !chance(stall_pct);
  endfunction

endclass
