`timescale 1ns / 100ps

module tb_dma;

  import ocn_pkg::*;

  localparam int FUNCS = 8;
  localparam int WATCHDOG = 3_000_000;
  parameter bit SGL = 1'b1;

  // error kinds placed on a transfer
  localparam int X_NONE = 0;
  localparam int X_HOST_RD = 1;
  localparam int X_HOST_WR = 2;
  localparam int X_BUF = 3;
  localparam int X_PRP = 4;
  localparam int X_LIST = 5;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // dut ports
  logic ctl_valid;
  logic ctl_ready;
  ctl_req_t ctl;
  logic ctl_rsp_valid;
  logic ctl_rsp_ready;
  ctl_rsp_t ctl_rsp;
  logic xfer_valid;
  logic xfer_ready;
  xfer_t xfer;
  logic end_valid;
  logic end_ready;
  xfer_end_t xend;
  logic ctx_rd_valid;
  tag_t ctx_rd_tag;
  tag_cmd_ctx_t ctx_rd_data;
  logic prp_chunk_valid;
  logic prp_chunk_ready;
  chunk_t prp_chunk;
  logic prp_seg_valid;
  logic prp_seg_ready;
  host_seg_t prp_seg;
  logic sgl_chunk_valid;
  logic sgl_chunk_ready;
  chunk_t sgl_chunk;
  logic sgl_seg_valid;
  logic sgl_seg_ready;
  host_seg_t sgl_seg;
  logic list_rd_valid;
  logic list_rd_ready;
  host_req_t list_rd;
  logic list_rdata_valid;
  logic list_rdata_ready;
  rd_beat_t list_rdata;
  logic data_rd_valid;
  logic data_rd_ready;
  host_req_t data_rd;
  logic data_rdata_valid;
  logic data_rdata_ready;
  rd_beat_t data_rdata;
  logic data_aw_valid;
  logic data_aw_ready;
  host_req_t data_aw;
  logic data_w_valid;
  logic data_w_ready;
  wr_beat_t data_w;
  logic data_b_valid;
  logic data_b_ready;
  logic data_b;
  logic buf_rd_valid;
  logic buf_rd_ready;
  buf_req_t buf_rd;
  logic buf_rdata_valid;
  logic buf_rdata_ready;
  rd_beat_t buf_rdata;
  logic buf_wr_valid;
  logic buf_wr_ready;
  buf_req_t buf_wr;
  logic buf_wdata_valid;
  logic buf_wdata_ready;
  wr_beat_t buf_wdata;
  logic buf_b_valid;
  logic buf_b_ready;
  logic buf_b;
  logic [FUNCS-1:0] func_rst;
  logic [FUNCS-1:0] dma_idle;

  ocn_dma #(
      .FUNCS (FUNCS),
      .SGL_EN(SGL),
      .PI_EN (1'b1)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_ctl_valid       (ctl_valid),
      .o_ctl_ready       (ctl_ready),
      .i_ctl             (ctl),
      .o_ctl_rsp_valid   (ctl_rsp_valid),
      .i_ctl_rsp_ready   (ctl_rsp_ready),
      .o_ctl_rsp         (ctl_rsp),
      .i_xfer_valid      (xfer_valid),
      .o_xfer_ready      (xfer_ready),
      .i_xfer            (xfer),
      .o_xfer_end_valid  (end_valid),
      .i_xfer_end_ready  (end_ready),
      .o_xfer_end        (xend),
      .o_cmd_ctx_rd_valid(ctx_rd_valid),
      .o_cmd_ctx_rd_tag  (ctx_rd_tag),
      .i_cmd_ctx_rd_data (ctx_rd_data),
      .o_prp_chunk_valid (prp_chunk_valid),
      .i_prp_chunk_ready (prp_chunk_ready),
      .o_prp_chunk       (prp_chunk),
      .i_prp_seg_valid   (prp_seg_valid),
      .o_prp_seg_ready   (prp_seg_ready),
      .i_prp_seg         (prp_seg),
      .o_sgl_chunk_valid (sgl_chunk_valid),
      .i_sgl_chunk_ready (sgl_chunk_ready),
      .o_sgl_chunk       (sgl_chunk),
      .i_sgl_seg_valid   (sgl_seg_valid),
      .o_sgl_seg_ready   (sgl_seg_ready),
      .i_sgl_seg         (sgl_seg),
      .o_data_rd_valid   (data_rd_valid),
      .i_data_rd_ready   (data_rd_ready),
      .o_data_rd         (data_rd),
      .i_data_rdata_valid(data_rdata_valid),
      .o_data_rdata_ready(data_rdata_ready),
      .i_data_rdata      (data_rdata),
      .o_data_aw_valid   (data_aw_valid),
      .i_data_aw_ready   (data_aw_ready),
      .o_data_aw         (data_aw),
      .o_data_w_valid    (data_w_valid),
      .i_data_w_ready    (data_w_ready),
      .o_data_w          (data_w),
      .i_data_b_valid    (data_b_valid),
      .o_data_b_ready    (data_b_ready),
      .i_data_b          (data_b),
      .o_buf_rd_valid    (buf_rd_valid),
      .i_buf_rd_ready    (buf_rd_ready),
      .o_buf_rd          (buf_rd),
      .i_buf_rdata_valid (buf_rdata_valid),
      .o_buf_rdata_ready (buf_rdata_ready),
      .i_buf_rdata       (buf_rdata),
      .o_buf_wr_valid    (buf_wr_valid),
      .i_buf_wr_ready    (buf_wr_ready),
      .o_buf_wr          (buf_wr),
      .o_buf_wdata_valid (buf_wdata_valid),
      .i_buf_wdata_ready (buf_wdata_ready),
      .o_buf_wdata       (buf_wdata),
      .i_buf_b_valid     (buf_b_valid),
      .o_buf_b_ready     (buf_b_ready),
      .i_buf_b           (buf_b),
      .i_func_rst        (func_rst),
      .o_dma_idle        (dma_idle)
  );

  ocn_prp #(
      .FUNCS(FUNCS)
  ) u_prp (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_prp_chunk_valid     (prp_chunk_valid),
      .o_prp_chunk_ready     (prp_chunk_ready),
      .i_prp_chunk           (prp_chunk),
      .o_prp_seg_valid       (prp_seg_valid),
      .i_prp_seg_ready       (prp_seg_ready),
      .o_prp_seg             (prp_seg),
      .o_prp_list_rd_valid   (list_rd_valid),
      .i_prp_list_rd_ready   (list_rd_ready),
      .o_prp_list_rd         (list_rd),
      .i_prp_list_rdata_valid(list_rdata_valid),
      .o_prp_list_rdata_ready(list_rdata_ready),
      .i_prp_list_rdata      (list_rdata),
      .i_func_rst            (func_rst)
  );

  // one command: its data pointer and how host bytes map to addresses
  class cmd_c;
    int tag;
    int func;
    int sgl;
    int mps;
    longint unsigned page;
    longint unsigned host_len;
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned pages[$];
    longint unsigned d_addr[$];
    longint unsigned d_off[$];
    longint unsigned d_len[$];
    bit d_bucket[$];
    dir_e dir;
    bit pi;
    bit pract;
    bit blk_4k;
    bit [31:0] ilbrt;
    bit [15:0] lbat;

    // host address of command byte off, or -1 in a bit bucket
    function longint host_addr(longint unsigned off);
      if (sgl == 0) begin
        longint unsigned pos;
        pos = (prp1 & (page - 1)) + off;
        return longint'(pages[pos/page] + pos % page);
      end
      for (int i = 0; i < d_off.size(); i++) begin
        if (off >= d_off[i] && off < d_off[i] + d_len[i]) begin
          return d_bucket[i] ? -1 : longint'(d_addr[i] + off - d_off[i]);
        end
      end
      return -2;
    endfunction
  endclass

  class xfer_c;
    cmd_c cmd;
    int tag;
    int func;
    dir_e dir;
    longint unsigned offset;
    longint unsigned length;
    longint unsigned buf_addr;
    int err_kind;
    int pi_bad;
    longint unsigned err_addr;
    xdone_code_e exp_code;
    status_t exp_status;
    longint sent_at;
    int expect_bytes;
    int got_bytes;
    int bad_bytes;
    bit ended;
    bit rst_hit;
  endclass

  typedef struct {
    int  tag;
    byte value;
  } expect_t;

  longint cycle;
  int fails;
  int ends_ok;
  int ends_err;
  int ends_abort;
  int bytes_moved;
  longint unsigned used_region[longint unsigned];
  longint unsigned buf_next;
  longint unsigned qmem[longint unsigned];
  bit list_bad[longint unsigned];
  byte hmem[longint unsigned];
  byte bmem[longint unsigned];
  expect_t exp_host[longint unsigned];
  expect_t exp_buf[longint unsigned];
  xfer_c active[int];
  cmd_c cmds[int];
  int outstanding[int];
  int tb_active[FUNCS];
  xfer_c send_q[$];
  bit tag_busy[4096];
  longint unsigned rd_err_addr[$];
  longint unsigned wr_err_addr[$];
  longint unsigned bufrd_err_addr[$];
  longint unsigned bufwr_err_addr[$];
  longint rst_start[FUNCS];

  // knobs
  int bp;
  int host_lat_min;
  int host_lat_max;
  int wr_lat;
  bit xfer_gap;
  bit prp_only;
  bit w_slow;

  // measurements
  bit measure;
  longint w_beats;
  longint w_cycles;
  longint func_bytes[FUNCS];

  function automatic void fail(string msg);
    if (fails < 30) $display("[%0d] ERROR %s", cycle, msg);
    fails++;
  endfunction

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic byte host_init(longint unsigned a);
    longint unsigned h;
    h = a * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h >> 56);
  endfunction

  function automatic byte buf_init(longint unsigned a);
    longint unsigned h;
    h = (a + 64'h5555) * 64'hC2B2_AE3D_27D4_EB4F;
    return byte'(h >> 53);
  endfunction

  function automatic byte host_byte(longint unsigned a);
    return hmem.exists(a) ? hmem[a] : host_init(a);
  endfunction

  function automatic byte buf_byte(longint unsigned a);
    return bmem.exists(a) ? bmem[a] : buf_init(a);
  endfunction

  // a 64 KB region nobody else uses
  function automatic longint unsigned new_region();
    longint unsigned r;
    do begin
      r = rand64() & 64'h0000_FFFF_FFFF_0000;
    end while (used_region.exists(
        r >> 16
    ) || r == 0);
    used_region[r>>16] = r;
    return r;
  endfunction

  function automatic longint unsigned new_page(int mps);
    return new_region() & ~((64'd1 << (12 + mps)) - 1);
  endfunction

  // prp command, with a list when it needs one
  function automatic cmd_c make_prp(int func, int mps, longint unsigned host_len, int o1, int o2,
                                    int bad_page);
    cmd_c c;
    longint unsigned slot_addr;
    longint unsigned slots;
    longint unsigned list_page;
    int remaining;
    int entry;
    int npages;
    c = new();
    c.func = func;
    c.sgl = 0;
    c.mps = mps;
    c.page = 64'd1 << (12 + mps);
    c.host_len = host_len;
    c.pages.push_back(new_page(mps));
    c.prp1 = c.pages[0] + longint'(o1);
    npages = int'((longint'(o1) + host_len + c.page - 1) / c.page);
    for (int i = 1; i < npages; i++) c.pages.push_back(new_page(mps));
    if (npages == 1) begin
      c.prp2 = 0;
    end else if (npages == 2) begin
      c.prp2 = c.pages[1];
    end else begin
      list_page = new_page(mps);
      c.prp2 = list_page + longint'(o2);
      slot_addr = c.prp2;
      slots = (c.page - longint'(o2)) / 8;
      remaining = npages - 1;
      entry = 0;
      while (remaining > 0) begin
        if (remaining > int'(slots)) begin
          for (longint unsigned s = 0; s < slots - 1; s++) begin
            qmem[slot_addr>>3] = c.pages[entry+1];
            slot_addr += 8;
            entry++;
            remaining--;
          end
          list_page = new_page(mps);
          qmem[slot_addr>>3] = list_page;
          slot_addr = list_page;
          slots = c.page / 8;
        end else begin
          for (int s = 0; s < remaining; s++) begin
            qmem[slot_addr>>3] = c.pages[entry+1];
            if (entry + 1 == bad_page) qmem[slot_addr>>3] = c.pages[entry+1] + 64'h40;
            slot_addr += 8;
            entry++;
          end
          remaining = 0;
        end
      end
    end
    return c;
  endfunction

  // sgl command: byte-aligned data blocks, some tiny, buckets only for B2H
  function automatic cmd_c make_sgl(int func, longint unsigned host_len, dir_e dir,
                                    int tiny_mode = -1);
    cmd_c c;
    longint unsigned off;
    bit tiny;
    c = new();
    c.func = func;
    c.sgl = 1;
    c.mps = 0;
    c.page = 4096;
    c.host_len = host_len;
    off = 0;
    // some lists are all tiny blocks, so a chunk has more segments than its queue holds
    tiny = (tiny_mode < 0) ? $urandom_range(0, 7) == 0 : tiny_mode != 0;
    while (off < host_len) begin
      longint unsigned len;
      longint unsigned region;
      case (tiny ? 0 : $urandom_range(
          0, 5
      ))
        0: len = longint'($urandom_range(1, 40));
        1: len = longint'($urandom_range(1, 600));
        default: len = longint'($urandom_range(200, 9000));
      endcase
      if (len > host_len - off) len = host_len - off;
      region = new_region();
      c.d_addr.push_back(region + longint'($urandom_range(0, 40000)));
      c.d_off.push_back(off);
      c.d_len.push_back(len);
      c.d_bucket.push_back(dir == DIR_B2H && $urandom_range(0, 9) == 0);
      off += len;
    end
    return c;
  endfunction

  function automatic status_t st(logic [7:0] sc);
    return mk_status(SCT_GENERIC, sc);
  endfunction

  // protection information: T10 CRC-16 guard, application tag LBAT, type 1
  // reference tag ILBRT plus the block index
  function automatic bit [15:0] crc16(byte unsigned data[$]);
    bit [15:0] crc;
    crc = '0;
    foreach (data[i]) begin
      crc = crc ^ {data[i], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h8BB7) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic int data_blk(cmd_c c);
    return c.blk_4k ? 4096 : 512;
  endfunction

  function automatic int host_blk(cmd_c c);
    return data_blk(c) + (c.pract ? 0 : 8);
  endfunction

  function automatic byte pi_byte(cmd_c c, longint unsigned k, byte unsigned data[$], int i);
    bit [63:0] tuple;
    tuple = {crc16(data), c.lbat, c.ilbrt + 32'(k)};
    return byte'(tuple[63-8*i-:8]);
  endfunction

  // expectations of a PI transfer, with the PI of the source made valid except
  // in the block chosen to fail its guard
  function automatic void arm_pi(xfer_c x);
    cmd_c c;
    longint unsigned bsize;
    longint unsigned hsize;
    longint unsigned blocks;
    c = x.cmd;
    bsize = longint'(data_blk(c));
    hsize = longint'(host_blk(c));
    blocks = x.length / hsize;
    x.expect_bytes = 0;
    for (longint unsigned kb = 0; kb < blocks; kb++) begin
      byte unsigned data[$];
      longint unsigned k;
      longint unsigned bbase;
      longint unsigned hbase;
      k = x.offset / hsize + kb;
      bbase = x.buf_addr + kb * (bsize + 8);
      hbase = x.offset + kb * hsize;
      data.delete();
      for (longint unsigned r = 0; r < bsize; r++) begin
        longint h;
        h = c.host_addr(hbase + r);
        if (x.dir == DIR_H2B) data.push_back(host_byte(longint'(h)));
        else data.push_back(buf_byte(bbase + r));
      end
      for (int i = 0; i < 8; i++) begin
        byte value;
        value = pi_byte(c, k, data, i);
        if (i == 0 && longint'(kb) == longint'(x.pi_bad)) value = value ^ 8'h01;
        if (x.dir == DIR_H2B && !c.pract) hmem[c.host_addr(hbase+bsize+longint'(i))] = value;
        if (x.dir == DIR_B2H) bmem[bbase+bsize+longint'(i)] = value;
      end
      for (longint unsigned j = 0; j < bsize + 8; j++) begin
        expect_t e;
        longint h;
        e.tag = x.tag;
        if (x.dir == DIR_H2B) begin
          if (j < bsize) e.value = data[j];
          else if (c.pract) e.value = pi_byte(c, k, data, int'(j - bsize));
          else e.value = host_byte(longint'(c.host_addr(hbase + j)));
          exp_buf[bbase+j] = e;
          x.expect_bytes++;
        end else if (j < bsize || !c.pract) begin
          h = c.host_addr(hbase + j);
          if (h >= 0) begin
            e.value = buf_byte(bbase + j);
            exp_host[longint'(h)] = e;
            x.expect_bytes++;
          end
        end
      end
    end
  endfunction

  // set up what a transfer must produce
  function automatic xfer_c make_xfer(cmd_c c, dir_e dir, longint unsigned off,
                                      longint unsigned len, int buf_lane, int err_kind);
    xfer_c x;
    x = new();
    x.cmd = c;
    x.tag = c.tag;
    x.func = c.func;
    x.dir = dir;
    x.offset = off;
    x.length = len;
    if (buf_next + len + 64'h2000 > 64'h1_0000_0000) buf_next = 64'h10_0000;
    x.buf_addr = buf_next + longint'(buf_lane);
    buf_next   = (buf_next + len + 64'h2000) & ~64'hfff;
    if (err_kind == X_HOST_RD && dir == DIR_B2H) err_kind = X_HOST_WR;
    else if (err_kind == X_HOST_WR && dir == DIR_H2B) err_kind = X_HOST_RD;
    x.err_kind   = err_kind;
    x.exp_code   = XD_OK;
    x.exp_status = STATUS_OK;
    case (err_kind)
      X_HOST_RD, X_HOST_WR: begin
        longint a;
        int tries;
        tries = 0;
        do begin
          a = c.host_addr(off + longint'($urandom_range(0, int'(len - 1))));
          tries++;
        end while (a < 0 && tries < 50);
        if (a >= 0) begin
          x.err_addr = longint'(a);
          if (err_kind == X_HOST_RD) rd_err_addr.push_back(x.err_addr);
          else wr_err_addr.push_back(x.err_addr);
          x.exp_code   = XD_ERROR;
          x.exp_status = st(SC_DATA_XFER_ERROR);
        end else begin
          x.err_kind = X_NONE;
        end
      end
      X_BUF: begin
        x.err_addr = x.buf_addr + longint'($urandom_range(0, int'(len - 1)));
        if (dir == DIR_H2B) bufwr_err_addr.push_back(x.err_addr);
        else bufrd_err_addr.push_back(x.err_addr);
        x.exp_code   = XD_ERROR;
        x.exp_status = st(SC_INTERNAL_ERROR);
      end
      X_PRP: begin
        x.exp_code   = XD_ERROR;
        x.exp_status = st(SC_PRP_OFFSET_INVALID);
      end
      X_LIST: begin
        x.exp_code   = XD_ERROR;
        x.exp_status = st(SC_DATA_XFER_ERROR);
      end
      default: ;
    endcase
    return x;
  endfunction

  // expectations go in when the transfer is handed to the block
  function automatic void arm(xfer_c x);
    if (x.cmd.pi) begin
      arm_pi(x);
      return;
    end
    x.expect_bytes = 0;
    for (longint unsigned j = 0; j < x.length; j++) begin
      longint  h;
      expect_t e;
      h = x.cmd.host_addr(x.offset + j);
      if (h == -2) fail($sformatf("tag %0d byte %0d outside the command", x.tag, x.offset + j));
      e.tag = x.tag;
      if (x.dir == DIR_H2B) begin
        e.value = (h >= 0) ? host_byte(longint'(h)) : 8'h00;
        exp_buf[x.buf_addr+j] = e;
        x.expect_bytes++;
      end else if (h >= 0) begin
        e.value = buf_byte(x.buf_addr + j);
        exp_host[longint'(h)] = e;
        x.expect_bytes++;
      end
    end
  endfunction

  function automatic void disarm(xfer_c x);
    if (x.cmd.pi && x.dir == DIR_H2B) begin
      longint unsigned bufs;
      bufs = x.length / longint'(host_blk(x.cmd)) * longint'(data_blk(x.cmd) + 8);
      for (longint unsigned j = 0; j < bufs; j++) exp_buf.delete(x.buf_addr + j);
      return;
    end
    for (longint unsigned j = 0; j < x.length; j++) begin
      longint h;
      if (x.dir == DIR_H2B) begin
        exp_buf.delete(x.buf_addr + j);
      end else begin
        h = x.cmd.host_addr(x.offset + j);
        if (h >= 0) exp_host.delete(longint'(h));
      end
    end
  endfunction

  function automatic bit hits(ref longint unsigned q[$], input longint unsigned a,
                              input longint unsigned n);
    foreach (q[i]) if (q[i] >= a && q[i] < a + n) return 1'b1;
    return 1'b0;
  endfunction

  // clock count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("active transfers %0d, queued %0d", active.size(), send_q.size());
      foreach (active[t])
      $display(
          "  tag %0d func %0d dir %0d len %0d got %0d",
          t,
          active[t].func,
          active[t].dir,
          active[t].length,
          active[t].got_bytes
      );
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic bit bp_ready();
    return bp == 0 ? 1'b1 : ($urandom_range(0, 3) != 0);
  endfunction

  // transfer requests
  function automatic void present(xfer_c x);
    arm(x);
    xfer_valid <= 1'b1;
    xfer.tag <= tag_t'(x.tag);
    xfer.func <= func_t'(x.func);
    xfer.dir <= x.dir;
    xfer.offset <= xlen_t'(x.offset);
    xfer.length <= xlen_t'(x.length);
    xfer.buf_addr <= baddr_t'(x.buf_addr);
    xfer.pi_en <= x.cmd.pi;
    xfer.pi_strip <= x.cmd.pract;
    xfer.blk_4k <= x.cmd.blk_4k;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      xfer_valid <= 1'b0;
    end else begin
      bit busy;
      busy = xfer_valid;
      if (xfer_valid && xfer_ready) begin
        xfer_c x;
        x = send_q.pop_front();
        x.sent_at = cycle;
        active[x.tag] = x;
        tb_active[x.func]++;
        busy = 1'b0;
      end
      if (!busy && send_q.size() != 0 && (!xfer_gap || $urandom_range(0, 2) == 0)) begin
        present(send_q[0]);
      end else if (!busy) begin
        xfer_valid <= 1'b0;
      end
    end
  end

  // command context lookup, two cycles
  tag_t ctx_tag_q;
  logic ctx_valid_q;
  always @(posedge clk) begin
    ctx_valid_q <= ctx_rd_valid;
    ctx_tag_q   <= ctx_rd_tag;
    if (ctx_valid_q && rst_n) begin
      cmd_c c;
      if (!cmds.exists(int'(ctx_tag_q))) begin
        fail($sformatf("lookup of unknown tag %0d", ctx_tag_q));
        ctx_rd_data <= '0;
      end else begin
        c = cmds[int'(ctx_tag_q)];
        ctx_rd_data <= '0;
        ctx_rd_data.func <= func_t'(c.func);
        ctx_rd_data.len_known <= 1'b1;
        ctx_rd_data.host_len <= xlen_t'(c.host_len);
        ctx_rd_data.psdt <= c.sgl ? 2'b01 : 2'b00;
        ctx_rd_data.dptr <= {c.prp2, c.prp1};
        ctx_rd_data.mps <= 4'(c.mps);
        ctx_rd_data.pi <= '{
            en: c.pi,
            pi_type: 2'd1,
            pract: c.pract,
            prchk: 3'b111,
            blk_4k: c.blk_4k,
            ilbrt: c.ilbrt,
            lbat: c.lbat,
            lbatm: 16'hFFFF
        };
      end
    end
  end

  // transfer ends
  always @(posedge clk) begin
    if (!rst_n) begin
      end_ready <= 1'b0;
    end else begin
      end_ready <= bp_ready();
      if (end_valid && end_ready) begin
        xfer_c x;
        if (!active.exists(int'(xend.tag))) begin
          fail($sformatf("end for idle tag %0d", xend.tag));
        end else begin
          x = active[int'(xend.tag)];
          if (outstanding.exists(x.tag) && outstanding[x.tag] != 0)
            fail($sformatf("tag %0d ended with %0d writes unanswered", x.tag, outstanding[x.tag]));
          if (func_rst[x.func] && cycle > rst_start[x.func] + 8) begin
            if (xend.code != XD_ABORT)
              fail($sformatf("tag %0d of a function in reset ended with code %0d", x.tag, xend.code
                   ));
          end else if (xend.code == XD_ABORT && !x.rst_hit) begin
            fail($sformatf("tag %0d aborted outside a reset", x.tag));
          end else if (xend.code != XD_ABORT) begin
            if (xend.code != x.exp_code || xend.status != x.exp_status)
              fail($sformatf(
                   "tag %0d dir %0d err %0d ended %0d/%h expected %0d/%h",
                   x.tag,
                   x.dir,
                   x.err_kind,
                   xend.code,
                   xend.status,
                   x.exp_code,
                   x.exp_status
                   ));
            if (xend.code == XD_OK && (x.got_bytes != x.expect_bytes || x.bad_bytes != 0))
              fail($sformatf(
                   "tag %0d dir %0d len %0d: %0d of %0d bytes, %0d wrong",
                   x.tag,
                   x.dir,
                   x.length,
                   x.got_bytes,
                   x.expect_bytes,
                   x.bad_bytes
                   ));
          end
          if (xend.code == XD_OK) ends_ok++;
          else if (xend.code == XD_ABORT) ends_abort++;
          else ends_err++;
          disarm(x);
          x.ended = 1'b1;
          active.delete(x.tag);
          tag_busy[x.tag] = 1'b0;
          tb_active[x.func]--;
        end
      end
    end
  end

  // level export follows the transfers in flight
  always @(negedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        if (dma_idle[f] != (tb_active[f] == 0))
          fail($sformatf("function %0d idle %0d with %0d transfers", f, dma_idle[f], tb_active[f]));
      end
    end
  end

  // control responses
  always @(posedge clk) begin
    if (!rst_n) ctl_rsp_ready <= 1'b0;
    else ctl_rsp_ready <= 1'b1;
  end

  // prp list reads, in order
  typedef struct {
    host_req_t req;
    longint ready_at;
  } lreq_t;
  lreq_t lq[$];
  int lbeat;

  always @(posedge clk) begin
    if (!rst_n) begin
      list_rd_ready <= 1'b0;
      list_rdata_valid <= 1'b0;
      lq.delete();
      lbeat = 0;
    end else begin
      list_rd_ready <= bp_ready();
      if (list_rd_valid && list_rd_ready) begin
        lreq_t r;
        r.req = list_rd;
        r.ready_at = cycle + $urandom_range(host_lat_min, host_lat_max);
        lq.push_back(r);
      end
      if (list_rdata_valid && list_rdata_ready) begin
        if (list_rdata.last) begin
          void'(lq.pop_front());
          lbeat = 0;
        end else begin
          lbeat++;
        end
      end
      if (!list_rdata_valid || list_rdata_ready) list_rdata_valid <= 1'b0;
      if ((!list_rdata_valid || list_rdata_ready) && lq.size() != 0 && lq[0].ready_at <= cycle && (bp == 0 || $urandom_range(
              0, 3
          ) != 0)) begin
        longint unsigned b;
        longint unsigned last;
        b = (lq[0].req.addr & ~64'h1f) + 64'(lbeat) * 32;
        last = (lq[0].req.addr + lq[0].req.length - 1) & ~64'h1f;
        list_rdata_valid <= 1'b1;
        for (int q = 0; q < 4; q++) begin
          longint unsigned qa;
          qa = (b >> 3) + longint'(q);
          list_rdata.data[64*q+:64] <= qmem.exists(qa) ? qmem[qa] : 64'hdead_beef_0000_0000;
        end
        list_rdata.last <= b == last;
        list_rdata.err  <= list_bad.exists(b >> 12);
      end
    end
  end

  // host data reads, in order
  typedef struct {
    longint unsigned addr;
    int length;
    int func;
    longint ready_at;
    bit err;
  } rreq_t;
  rreq_t hq[$];
  int hbeat;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_rd_ready <= 1'b0;
      data_rdata_valid <= 1'b0;
      hq.delete();
      hbeat = 0;
    end else begin
      data_rd_ready <= bp_ready();
      if (data_rd_valid && data_rd_ready) begin
        rreq_t r;
        r.addr = data_rd.addr;
        r.length = int'(data_rd.length);
        r.func = int'(data_rd.func);
        r.ready_at = cycle + $urandom_range(host_lat_min, host_lat_max);
        r.err = hits(rd_err_addr, r.addr, longint'(r.length));
        if (r.length == 0 || r.length > 512 || (r.addr % 512) + longint'(r.length) > 512)
          fail($sformatf("bad host read %h+%0d", r.addr, r.length));
        if (func_rst[r.func] && cycle > rst_start[r.func] + 16)
          fail($sformatf("host read for function %0d in reset", r.func));
        hq.push_back(r);
      end
      if (data_rdata_valid && data_rdata_ready) begin
        if (data_rdata.last) begin
          void'(hq.pop_front());
          hbeat = 0;
        end else begin
          hbeat++;
        end
      end
      if (!data_rdata_valid || data_rdata_ready) data_rdata_valid <= 1'b0;
      if ((!data_rdata_valid || data_rdata_ready) && hq.size() != 0 && hq[0].ready_at <= cycle && (bp == 0 || $urandom_range(
              0, 5
          ) != 0)) begin
        longint unsigned b;
        longint unsigned last;
        b = (hq[0].addr & ~64'h1f) + 64'(hbeat) * 32;
        last = (hq[0].addr + 64'(hq[0].length) - 1) & ~64'h1f;
        data_rdata_valid <= 1'b1;
        for (int k = 0; k < 32; k++) data_rdata.data[8*k+:8] <= host_byte(b + 64'(k));
        data_rdata.last <= b == last;
        data_rdata.err  <= hq[0].err;
      end
    end
  end

  // host writes: address, beats, responses in order
  typedef struct {
    longint unsigned addr;
    int length;
    int func;
    int tag;
    int beat;
  } wreq_t;
  typedef struct {
    int tag;
    longint ready_at;
    bit err;
  } bresp_t;
  wreq_t hw_q[$];
  bresp_t hb_q[$];
  bit hw_err_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_aw_ready <= 1'b0;
      data_w_ready  <= 1'b0;
      data_b_valid  <= 1'b0;
      hw_q.delete();
      hb_q.delete();
    end else begin
      data_aw_ready <= bp_ready();
      data_w_ready  <= bp_ready() && (!w_slow || $urandom_range(0, 15) == 0);
      if (data_aw_valid && data_aw_ready) begin
        wreq_t w;
        w.addr = data_aw.addr;
        w.length = int'(data_aw.length);
        w.func = int'(data_aw.func);
        w.beat = 0;
        w.tag = exp_host.exists(w.addr) ? exp_host[w.addr].tag : -1;
        if (w.tag < 0) fail($sformatf("host write at %h outside any transfer", w.addr));
        if (w.length == 0 || w.length > 512 || (w.addr % 512) + longint'(w.length) > 512)
          fail($sformatf("bad host write %h+%0d", w.addr, w.length));
        // writes already queued at the port when the reset started may still go out
        if (func_rst[w.func] && cycle > rst_start[w.func] + 64)
          fail($sformatf("host write for function %0d in reset", w.func));
        if (w.tag >= 0) outstanding[w.tag] = outstanding.exists(w.tag) ? outstanding[w.tag] + 1 : 1;
        hw_q.push_back(w);
      end
      if (data_w_valid && data_w_ready) begin
        if (hw_q.size() == 0) begin
          fail("host write beat before its address");
        end else begin
          wreq_t w;
          longint unsigned b;
          longint unsigned lo;
          longint unsigned hi;
          int beats;
          w = hw_q[0];
          b = (w.addr & ~64'h1f) + 64'(w.beat) * 32;
          lo = w.addr;
          hi = w.addr + 64'(w.length);
          beats = int'(((w.addr + 64'(w.length) - 1) >> 5) - (w.addr >> 5)) + 1;
          for (int k = 0; k < 32; k++) begin
            bit want;
            want = (b + 64'(k)) >= lo && (b + 64'(k)) < hi;
            if (data_w.strb[k] != want)
              fail($sformatf("host write strobe %0d at %h is %0d", k, b, data_w.strb[k]));
            if (data_w.strb[k]) begin
              longint unsigned a;
              a = b + 64'(k);
              if (!exp_host.exists(a)) begin
                fail($sformatf("host byte %h written outside any transfer", a));
              end else if (active.exists(exp_host[a].tag)) begin
                xfer_c x;
                x = active[exp_host[a].tag];
                x.got_bytes++;
                if (data_w.data[8*k+:8] != exp_host[a].value) x.bad_bytes++;
              end
              hmem[a] = data_w.data[8*k+:8];
              if (measure) func_bytes[w.func]++;
            end
          end
          if (data_w.last != (w.beat == beats - 1))
            fail($sformatf("host write last flag at beat %0d of %0d", w.beat, beats));
          if (measure) w_beats++;
          if (w.beat == beats - 1 || data_w.last) begin
            bresp_t r;
            r.tag = w.tag;
            r.ready_at = cycle + wr_lat + $urandom_range(0, 20);
            r.err = hits(wr_err_addr, w.addr, longint'(w.length));
            hb_q.push_back(r);
            void'(hw_q.pop_front());
          end else begin
            hw_q[0].beat++;
          end
        end
      end
      if (data_b_valid && data_b_ready) begin
        if (hb_q[0].tag >= 0) outstanding[hb_q[0].tag]--;
        void'(hb_q.pop_front());
      end
      if (!data_b_valid || data_b_ready) begin
        data_b_valid <= 1'b0;
        if (hb_q.size() != 0 && hb_q[0].ready_at <= cycle && (bp == 0 || $urandom_range(
                0, 3
            ) != 0)) begin
          data_b_valid <= 1'b1;
          data_b <= hb_q[0].err;
        end
      end
      if (measure) w_cycles++;
    end
  end

  // buffer reads
  typedef struct {
    longint unsigned addr;
    int length;
    longint ready_at;
    bit err;
  } breq_t;
  breq_t bq[$];
  int bbeat;

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_rd_ready <= 1'b0;
      buf_rdata_valid <= 1'b0;
      bq.delete();
      bbeat = 0;
    end else begin
      buf_rd_ready <= bp_ready();
      if (buf_rd_valid && buf_rd_ready) begin
        breq_t r;
        r.addr = 64'(buf_rd.addr);
        r.length = int'(buf_rd.length);
        r.ready_at = cycle + $urandom_range(2, 12);
        r.err = hits(bufrd_err_addr, r.addr, longint'(r.length));
        if (r.length == 0 || (r.addr % 4096) + longint'(r.length) > 4096)
          fail($sformatf("bad buffer read %h+%0d", r.addr, r.length));
        bq.push_back(r);
      end
      if (buf_rdata_valid && buf_rdata_ready) begin
        if (buf_rdata.last) begin
          void'(bq.pop_front());
          bbeat = 0;
        end else begin
          bbeat++;
        end
      end
      if (!buf_rdata_valid || buf_rdata_ready) buf_rdata_valid <= 1'b0;
      if ((!buf_rdata_valid || buf_rdata_ready) && bq.size() != 0 && bq[0].ready_at <= cycle && (bp == 0 || $urandom_range(
              0, 5
          ) != 0)) begin
        longint unsigned b;
        longint unsigned last;
        b = (bq[0].addr & ~64'h1f) + 64'(bbeat) * 32;
        last = (bq[0].addr + 64'(bq[0].length) - 1) & ~64'h1f;
        buf_rdata_valid <= 1'b1;
        for (int k = 0; k < 32; k++) buf_rdata.data[8*k+:8] <= buf_byte(b + 64'(k));
        buf_rdata.last <= b == last;
        buf_rdata.err  <= bq[0].err;
      end
    end
  end

  // buffer writes
  wreq_t  bw_q[$];
  bresp_t bb_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_wr_ready <= 1'b0;
      buf_wdata_ready <= 1'b0;
      buf_b_valid <= 1'b0;
      bw_q.delete();
      bb_q.delete();
    end else begin
      buf_wr_ready <= bp_ready();
      buf_wdata_ready <= bp_ready();
      if (buf_wr_valid && buf_wr_ready) begin
        wreq_t w;
        w.addr = 64'(buf_wr.addr);
        w.length = int'(buf_wr.length);
        w.beat = 0;
        w.tag = exp_buf.exists(w.addr) ? exp_buf[w.addr].tag : -1;
        if (w.tag < 0) fail($sformatf("buffer write at %h outside any transfer", w.addr));
        if (w.length == 0 || (w.addr % 4096) + longint'(w.length) > 4096)
          fail($sformatf("bad buffer write %h+%0d", w.addr, w.length));
        if (w.tag >= 0) outstanding[w.tag] = outstanding.exists(w.tag) ? outstanding[w.tag] + 1 : 1;
        bw_q.push_back(w);
      end
      if (buf_wdata_valid && buf_wdata_ready) begin
        if (bw_q.size() == 0) begin
          fail("buffer write beat before its address");
        end else begin
          wreq_t w;
          longint unsigned b;
          int beats;
          w = bw_q[0];
          b = (w.addr & ~64'h1f) + 64'(w.beat) * 32;
          beats = int'(((w.addr + 64'(w.length) - 1) >> 5) - (w.addr >> 5)) + 1;
          for (int k = 0; k < 32; k++) begin
            bit want;
            want = (b + 64'(k)) >= w.addr && (b + 64'(k)) < w.addr + 64'(w.length);
            if (buf_wdata.strb[k] != want)
              fail($sformatf("buffer write strobe %0d at %h is %0d", k, b, buf_wdata.strb[k]));
            if (buf_wdata.strb[k]) begin
              longint unsigned a;
              a = b + 64'(k);
              if (!exp_buf.exists(a)) begin
                fail($sformatf("buffer byte %h written outside any transfer", a));
              end else if (active.exists(exp_buf[a].tag)) begin
                xfer_c x;
                x = active[exp_buf[a].tag];
                x.got_bytes++;
                if (buf_wdata.data[8*k+:8] != exp_buf[a].value) x.bad_bytes++;
              end
              bmem[a] = buf_wdata.data[8*k+:8];
            end
          end
          if (buf_wdata.last != (w.beat == beats - 1))
            fail($sformatf("buffer write last flag at beat %0d of %0d", w.beat, beats));
          if (w.beat == beats - 1 || buf_wdata.last) begin
            bresp_t r;
            r.tag = w.tag;
            r.ready_at = cycle + $urandom_range(2, 15);
            r.err = hits(bufwr_err_addr, w.addr, longint'(w.length));
            bb_q.push_back(r);
            void'(bw_q.pop_front());
          end else begin
            bw_q[0].beat++;
          end
        end
      end
      if (buf_b_valid && buf_b_ready) begin
        if (bb_q[0].tag >= 0) outstanding[bb_q[0].tag]--;
        void'(bb_q.pop_front());
      end
      if (!buf_b_valid || buf_b_ready) begin
        buf_b_valid <= 1'b0;
        if (bb_q.size() != 0 && bb_q[0].ready_at <= cycle && (bp == 0 || $urandom_range(
                0, 3
            ) != 0)) begin
          buf_b_valid <= 1'b1;
          buf_b <= bb_q[0].err;
        end
      end
    end
  end

  // sgl engine model: segments of one chunk back to back, chunks in order
  chunk_t sq[$];
  host_seg_t sseg_q[$];
  int sgl_wait;
  int sgl_cuts;

  always @(posedge clk) begin
    if (!rst_n) begin
      sgl_chunk_ready <= 1'b0;
      sgl_seg_valid   <= 1'b0;
      sq.delete();
      sseg_q.delete();
      sgl_wait = 0;
    end else begin
      sgl_chunk_ready <= bp_ready();
      if (sgl_chunk_valid && sgl_chunk_ready) sq.push_back(sgl_chunk);
      if (sgl_seg_valid && sgl_seg_ready) void'(sseg_q.pop_front());
      if (sseg_q.size() == 0 && sq.size() != 0) begin
        chunk_t c;
        cmd_c m;
        longint unsigned off;
        longint unsigned left;
        int bursts;
        c = sq.pop_front();
        m = cmds[int'(c.tag)];
        off = c.offset;
        left = c.length;
        bursts = 0;
        // the engine ends a chunk at 16 host bursts: pieces stop the count at
        // 9, and from there the chunk ends at the next 8-byte boundary
        while (left > 0) begin
          host_seg_t s;
          int i;
          longint unsigned lo;
          longint unsigned room;
          i = 0;
          while (!(off >= m.d_off[i] && off < m.d_off[i] + m.d_len[i])) i++;
          s = '0;
          s.id = c.id;
          s.addr = m.d_addr[i] + off - m.d_off[i];
          s.length = clen_t'((m.d_off[i] + m.d_len[i] - off < left) ? m.d_off[i] + m.d_len[i] - off : left);
          s.bucket = m.d_bucket[i];
          lo = s.bucket ? 0 : s.addr % 512;
          room = (bursts < 9) ? longint'(9 - bursts) * 512 - lo : 8 - off % 8;
          if (longint'(s.length) > room) s.length = clen_t'(room);
          bursts += int'((lo + longint'(s.length) + 511) / 512);
          off += longint'(s.length);
          left -= longint'(s.length);
          if (bursts >= 9 && off % 8 == 0) left = 0;
          s.last = left == 0;
          sseg_q.push_back(s);
          if (bursts > 16) fail($sformatf("model chunk of %0d bursts", bursts));
        end
        if (off != c.offset + c.length) sgl_cuts++;
        sgl_wait = ($urandom_range(0, 7) == 0) ? $urandom_range(50, 400) : 0;
      end
      if (sgl_wait > 0) sgl_wait--;
      if (!sgl_seg_valid || sgl_seg_ready) begin
        sgl_seg_valid <= 1'b0;
        if (sgl_wait == 0 && sseg_q.size() != 0) begin
          sgl_seg_valid <= 1'b1;
          sgl_seg <= sseg_q[0];
        end
      end
    end
  end

  // commands and transfers
  function automatic int free_tag();
    int t;
    do t = $urandom_range(0, 4095); while (tag_busy[t]);
    tag_busy[t] = 1'b1;
    return t;
  endfunction

  function automatic xfer_c new_xfer(int func, dir_e dir, longint unsigned len, int err_kind);
    cmd_c c;
    xfer_c x;
    int mps;
    int o1;
    int o2;
    int bad;
    longint unsigned host_len;
    longint unsigned off;
    int tag;
    tag = free_tag();
    off = ($urandom_range(0, 2) == 0) ? longint'($urandom_range(0, 20000)) : 0;
    host_len = off + len + (($urandom_range(0, 2) == 0) ? longint'($urandom_range(0, 5000)) : 0);
    if (err_kind == X_PRP || err_kind == X_LIST || prp_only || (!SGL || $urandom_range(
            0, 3
        ) != 0)) begin
      mps = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 0;
      o1  = 4 * $urandom_range(0, (4096 << mps) / 4 - 1);
      if ($urandom_range(0, 2) == 0) o1 = 0;
      o2 = ($urandom_range(0, 1) == 0) ? 0 : 8 * $urandom_range(0, (4096 << mps) / 8 - 1);
      if ($urandom_range(0, 3) == 0) o2 = (4096 << mps) - 8 * $urandom_range(1, 8);
      bad = -1;
      c   = make_prp(func, mps, host_len, o1, o2, -1);
      if (err_kind == X_PRP || err_kind == X_LIST) begin
        int npages;
        int first;
        int last;
        npages = c.pages.size();
        first  = int'(((c.prp1 & (c.page - 1)) + off) / c.page);
        last   = int'(((c.prp1 & (c.page - 1)) + off + len - 1) / c.page);
        if (npages <= 2 || last < 1) begin
          err_kind = X_NONE;
        end else begin
          int k;
          k = $urandom_range(first > 1 ? first : 1, last);
          if (err_kind == X_PRP) begin
            // rewrite the entry of page k with an offset
            for (longint unsigned a = 0; a < 1; a++) begin
              foreach (qmem[q]) begin
                if (qmem[q] == c.pages[k]) begin
                  qmem[q] = c.pages[k] + 64'h40;
                  break;
                end
              end
            end
          end else begin
            // every list page reads with an error
            foreach (qmem[q]) begin
              if (qmem[q] == c.pages[k]) list_bad[(q<<3)>>12] = 1'b1;
            end
          end
        end
      end
    end else begin
      c = make_sgl(func, host_len, dir);
    end
    c.tag = tag;
    c.dir = dir;
    cmds[tag] = c;
    x = make_xfer(c, dir, off, len, $urandom_range(0, 31), err_kind);
    return x;
  endfunction

  task automatic wait_idle(int limit);
    int n;
    n = 0;
    while ((active.size() != 0 || send_q.size() != 0) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (active.size() != 0 || send_q.size() != 0) fail("transfers did not drain");
  endtask

  task automatic set_weight(int func, int quantum);
    @(negedge clk);
    ctl_valid = 1'b1;
    ctl = '0;
    ctl.op = CTL_DMA_WEIGHT;
    ctl.func = func_t'(func);
    ctl.arg0 = 64'(quantum);
    do @(negedge clk); while (!ctl_taken);
    ctl_valid = 1'b0;
  endtask

  logic ctl_taken;
  logic xfer_taken;
  always @(posedge clk) begin
    ctl_taken  <= ctl_valid && ctl_ready;
    xfer_taken <= xfer_valid && xfer_ready;
  end

  // PI transfers of both block sizes and both PRACT settings, on fragmented
  // SGLs whose chunks are cut inside blocks, on other SGLs and on PRPs, with
  // a guard error in some of those that check
  int pi_resumes;
  always @(posedge clk) begin
    if (rst_n && u_dut.lk_done && u_dut.lk_pi.resume && u_dut.lk_pi.mode != ocn_pi_pkg::PM_PASS)
      pi_resumes++;
  end

  task automatic pi_phase(int count);
    int first_resumes;
    first_resumes = pi_resumes;
    for (int i = 0; i < count; i++) begin
      cmd_c c;
      xfer_c x;
      dir_e dir;
      int func;
      int tag;
      int hsize;
      int cmd_blocks;
      int k0;
      int nblk;
      int layout;
      bit pract;
      bit blk_4k;
      dir = dir_e'($urandom_range(0, 1));
      func = $urandom_range(0, FUNCS - 1);
      pract = 1'($urandom_range(0, 1));
      blk_4k = $urandom_range(0, 3) == 0;
      hsize = (blk_4k ? 4096 : 512) + (pract ? 0 : 8);
      cmd_blocks = blk_4k ? $urandom_range(1, 3) : $urandom_range(1, 12);
      layout = $urandom_range(0, 3);
      if (layout == 0 || !SGL) begin
        int o1;
        o1 = 4 * $urandom_range(0, 1023);
        c = make_prp(func, 0, longint'(cmd_blocks * hsize), o1, 0, -1);
      end else begin
        c = make_sgl(func, longint'(cmd_blocks * hsize), dir, layout == 1 ? 0 : 1);
      end
      tag = free_tag();
      c.tag = tag;
      c.dir = dir;
      c.pi = 1'b1;
      c.pract = pract;
      c.blk_4k = blk_4k;
      c.ilbrt = $urandom();
      c.lbat = 16'($urandom_range(0, 16'hFFFE));
      cmds[tag] = c;
      k0 = $urandom_range(0, cmd_blocks - 1);
      nblk = $urandom_range(1, cmd_blocks - k0);
      x = make_xfer(c, dir, longint'(k0 * hsize), longint'(nblk * hsize), $urandom_range(0, 31),
                    X_NONE);
      x.pi_bad = -1;
      if ((dir == DIR_B2H || !pract) && $urandom_range(0, 3) == 0) begin
        x.pi_bad = $urandom_range(0, nblk - 1);
        x.exp_code = XD_ERROR;
        x.exp_status = mk_status(SCT_MEDIA, SC_GUARD_CHECK);
      end
      send_q.push_back(x);
    end
    wait_idle(400000);
    $display("[%0d] pi: %0d transfers, %0d chunks resumed inside a block", cycle, count,
             pi_resumes - first_resumes);
    if (pi_resumes == first_resumes) fail("no PI chunk started inside a block");
  endtask

  // B2H transfers of eight 512-byte blocks, one chunk each, with a guard error
  // and a host write error at least a block apart: the first in data order wins
  task automatic two_error_phase(int count);
    for (int i = 0; i < count; i++) begin
      cmd_c c;
      xfer_c x;
      int tag;
      int bad;
      int wr_blk;
      longint a;
      c = make_prp($urandom_range(0, FUNCS - 1), 0, 64'd4096, 0, 0, -1);
      tag = free_tag();
      c.tag = tag;
      c.dir = DIR_B2H;
      c.pi = 1'b1;
      c.pract = 1'b1;
      c.blk_4k = 1'b0;
      c.ilbrt = $urandom();
      c.lbat = 16'($urandom_range(0, 16'hFFFE));
      cmds[tag] = c;
      x = make_xfer(c, DIR_B2H, 0, 64'd4096, $urandom_range(0, 31), X_NONE);
      if (i % 2 == 0) begin
        bad = $urandom_range(0, 5);
        wr_blk = $urandom_range(bad + 2, 7);
        x.exp_status = mk_status(SCT_MEDIA, SC_GUARD_CHECK);
      end else begin
        wr_blk = $urandom_range(0, 5);
        bad = $urandom_range(wr_blk + 2, 7);
        x.exp_status = mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
      end
      x.pi_bad = bad;
      x.exp_code = XD_ERROR;
      a = c.host_addr(longint'(wr_blk * 512 + $urandom_range(0, 511)));
      x.err_addr = longint'(a);
      wr_err_addr.push_back(x.err_addr);
      send_q.push_back(x);
    end
    wait_idle(400000);
  endtask

  // random traffic
  task automatic random_phase(int count, int max_len, int err_pct);
    for (int i = 0; i < count; i++) begin
      xfer_c x;
      int err;
      longint unsigned len;
      dir_e dir;
      dir = dir_e'($urandom_range(0, 1));
      case ($urandom_range(
          0, 4
      ))
        0: len = longint'($urandom_range(1, 64));
        1: len = longint'($urandom_range(1, 4096));
        2: len = longint'($urandom_range(4096, 9000));
        default: len = longint'($urandom_range(1, max_len));
      endcase
      err = X_NONE;
      if ($urandom_range(0, 99) < err_pct) err = $urandom_range(1, 5);
      x = new_xfer($urandom_range(0, FUNCS - 1), dir, len, err);
      while (send_q.size() > 24) @(negedge clk);
      send_q.push_back(x);
    end
    wait_idle(400000);
  endtask

  // DRR shares on B2H with every function backlogged
  task automatic share_phase(int weights[4], int sizes[4], real tol);
    longint total;
    real wsum;
    for (int f = 0; f < 4; f++) set_weight(f, weights[f]);
    prp_only = 1'b1;
    bp = 0;
    host_lat_min = 300;
    host_lat_max = 300;
    wr_lat = 300;
    for (int f = 0; f < FUNCS; f++) func_bytes[f] = 0;
    measure = 1'b0;
    fork
      begin
        for (int n = 0; n < 60000; n++) begin
          for (int f = 0; f < 4; f++) begin
            int queued;
            queued = 0;
            foreach (send_q[i]) if (send_q[i].func == f) queued++;
            if (queued < 2 && tb_active[f] < (sizes[f] <= 8192 ? 16 : 6)) begin
              send_q.push_back(new_xfer(f, DIR_B2H, longint'(sizes[f]), X_NONE));
            end
          end
          if (n == 10000) measure = 1'b1;
          @(negedge clk);
        end
        measure = 1'b0;
      end
    join
    wait_idle(400000);
    total = 0;
    wsum  = 0;
    for (int f = 0; f < 4; f++) begin
      total += func_bytes[f];
      wsum += weights[f];
    end
    for (int f = 0; f < 4; f++) begin
      real share;
      real want;
      share = real'(func_bytes[f]) / real'(total);
      want  = real'(weights[f]) / wsum;
      $display("[%0d] function %0d weight %0d size %0d: %0.2f%% of %0d bytes (target %0.2f%%)",
               cycle, f, weights[f], sizes[f], share * 100.0, total, want * 100.0);
      if (share < want - tol || share > want + tol)
        fail($sformatf("function %0d share %0.3f outside %0.3f +- %0.3f", f, share, want, tol));
    end
    for (int f = 0; f < 4; f++) set_weight(f, 4096);
    prp_only = 1'b0;
  endtask

  // B2H 4 KB chunks back to back keep the write channel busy
  task automatic rate_phase();
    real rate;
    prp_only = 1'b1;
    bp = 0;
    host_lat_min = 533;
    host_lat_max = 533;
    wr_lat = 533;
    w_beats = 0;
    w_cycles = 0;
    fork
      begin
        for (int n = 0; n < 30000; n++) begin
          if (send_q.size() < 8 && active.size() < 40) begin
            xfer_c x;
            x = new_xfer($urandom_range(0, 3), DIR_B2H, 64'd4096, X_NONE);
            // buffer and host page aligned
            x.buf_addr = x.buf_addr & ~64'h1f;
            x.cmd.prp1 = x.cmd.pages[0];
            x.offset = 0;
            x.cmd.host_len = 4096;
            send_q.push_back(x);
          end
          if (n == 6000) measure = 1'b1;
          @(negedge clk);
        end
        measure = 1'b0;
      end
    join
    wait_idle(200000);
    rate = real'(w_beats) / real'(w_cycles);
    $display("[%0d] B2H rate: %0d W beats in %0d cycles, %0.1f%%", cycle, w_beats, w_cycles,
             rate * 100.0);
    if (rate < 0.95) fail($sformatf("B2H write channel only %0.3f busy", rate));
    prp_only = 1'b0;
  endtask

  // small B2H transfers behind a slow write channel, so PI setups back up
  // while buffer jobs still drain
  task automatic slow_write_phase(int count);
    prp_only = 1'b1;
    xfer_gap = 1'b0;
    w_slow = 1'b1;
    for (int n = 0; n < count; n++) begin
      send_q.push_back(new_xfer($urandom_range(0, 3), DIR_B2H, $urandom_range(1, 96), X_NONE));
    end
    wait_idle(200000);
    w_slow = 1'b0;
    xfer_gap = 1'b1;
    prp_only = 1'b0;
  endtask

  // function reset with transfers queued and in flight
  task automatic reset_phase();
    int f;
    f = 5;
    bp = 1;
    host_lat_min = 50;
    host_lat_max = 200;
    wr_lat = 100;
    for (int i = 0; i < 30; i++) begin
      send_q.push_back(new_xfer(f, dir_e'(i % 2), longint'($urandom_range(1, 40000)), X_NONE));
      send_q.push_back(new_xfer(i % 4, dir_e'(i % 2), longint'($urandom_range(1, 20000)), X_NONE));
    end
    while (send_q.size() > 20) @(negedge clk);
    repeat (200) @(negedge clk);
    rst_start[f] = cycle;
    func_rst[f]  = 1'b1;
    foreach (active[t]) if (active[t].func == f) active[t].rst_hit = 1'b1;
    // transfers not yet handed over are dropped, as the tag pool would
    for (int i = send_q.size() - 1; i >= 0; i--) begin
      if (send_q[i].func == f && i > 0) begin
        tag_busy[send_q[i].tag] = 1'b0;
        send_q.delete(i);
      end else if (send_q[i].func == f) begin
        send_q[i].rst_hit = 1'b1;
      end
    end
    while (!dma_idle[f] || tb_active[f] != 0) @(negedge clk);
    func_rst[f] = 1'b0;
    $display("[%0d] function %0d reset drained in %0d cycles", cycle, f, cycle - rst_start[f]);
    wait_idle(200000);
    rst_start[f] = 0;
    for (int i = 0; i < 10; i++) send_q.push_back(new_xfer(f, dir_e'(i % 2), 5000, X_NONE));
    wait_idle(200000);
  endtask

  // hardware reset in mid-traffic, then a transfer in the first cycle after it
  task automatic hw_reset_phase();
    xfer_c x;
    for (int i = 0; i < 20; i++)
      send_q.push_back(new_xfer(i % FUNCS, dir_e'(i % 2), longint'($urandom_range(1, 30000)), X_NONE
                       ));
    repeat (600) @(negedge clk);
    rst_n = 1'b0;
    repeat (16) @(negedge clk);
    send_q.delete();
    active.delete();
    outstanding.delete();
    for (int t = 0; t < 4096; t++) tag_busy[t] = 1'b0;
    for (int f = 0; f < FUNCS; f++) tb_active[f] = 0;
    exp_host.delete();
    exp_buf.delete();
    x = new_xfer(1, DIR_H2B, 3000, X_NONE);
    send_q.push_back(x);
    arm(x);
    rst_n = 1'b1;
    #0.5;
    if (xfer_ready || ctl_ready) fail("ready before the edge that samples the end of reset");
    @(negedge clk);
    xfer_valid = 1'b1;
    xfer.tag = tag_t'(x.tag);
    xfer.func = func_t'(x.func);
    xfer.dir = x.dir;
    xfer.offset = xlen_t'(x.offset);
    xfer.length = xlen_t'(x.length);
    xfer.buf_addr = baddr_t'(x.buf_addr);
    xfer.pi_en = 1'b0;
    xfer.pi_strip = 1'b0;
    xfer.blk_4k = 1'b0;
    @(negedge clk);
    if (!xfer_taken) fail("transfer not taken in the first cycle after reset");
    wait_idle(100000);
    $display("[%0d] hardware reset in mid-traffic, first transfer after it %s", cycle,
             x.ended ? "ended" : "LOST");
  endtask

  initial begin
    int w[4];
    int s[4];
    rst_n = 1'b0;
    ctl_valid = 1'b0;
    ctl = '0;
    func_rst = '0;
    cycle = 0;
    fails = 0;
    buf_next = 64'h10_0000;
    bp = 1;
    host_lat_min = 20;
    host_lat_max = 120;
    wr_lat = 40;
    xfer_gap = 1'b1;
    prp_only = 1'b0;
    w_slow = 1'b0;
    measure = 1'b0;
    for (int f = 0; f < FUNCS; f++) begin
      tb_active[f] = 0;
      rst_start[f] = 0;
    end
    for (int t = 0; t < 4096; t++) tag_busy[t] = 1'b0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;

    // directed: both directions, small and odd sizes
    send_q.push_back(new_xfer(0, DIR_H2B, 1, X_NONE));
    send_q.push_back(new_xfer(0, DIR_B2H, 1, X_NONE));
    send_q.push_back(new_xfer(1, DIR_H2B, 4096, X_NONE));
    send_q.push_back(new_xfer(1, DIR_B2H, 4096, X_NONE));
    send_q.push_back(new_xfer(2, DIR_H2B, 70000, X_NONE));
    send_q.push_back(new_xfer(2, DIR_B2H, 70001, X_NONE));
    wait_idle(100000);
    $display("[%0d] directed: ok %0d, errors %0d", cycle, ends_ok, fails);

    begin
      byte unsigned check[$];
      string text;
      text = "123456789";
      for (int i = 0; i < text.len(); i++) check.push_back(text[i]);
      if (crc16(check) != 16'hD0DB) fail($sformatf("guard model gives %h", crc16(check)));
    end
    pi_phase(120);
    two_error_phase(16);

    slow_write_phase(80);
    $display("[%0d] slow write: ok %0d, errors %0d", cycle, ends_ok, fails);

    random_phase(300, 40000, 12);
    $display("[%0d] random: ok %0d, error ends %0d, abort %0d", cycle, ends_ok, ends_err,
             ends_abort);
    reset_phase();
    xfer_gap = 1'b0;
    w = '{4096, 8192, 12288, 16384};
    s = '{16384, 16384, 16384, 16384};
    share_phase(w, s, 0.02);
    w = '{4096, 4096, 4096, 4096};
    s = '{4096, 4096, 131072, 131072};
    share_phase(w, s, 0.015);
    rate_phase();
    bp = 1;
    host_lat_min = 20;
    host_lat_max = 120;
    wr_lat = 40;
    xfer_gap = 1'b1;
    hw_reset_phase();

    repeat (20) @(negedge clk);
    $display("ends: ok %0d, error %0d, abort %0d, sgl chunks cut at 16 bursts %0d", ends_ok,
             ends_err, ends_abort, sgl_cuts);
    if (ends_ok < 100 || ends_err < 5) fail("too few transfers checked");
    if (sgl_cuts == 0) fail("no sgl chunk cut at 16 host bursts");
    if (fails == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", fails);
    $finish;
  end

endmodule
