module tb_pi;
  import ocn_pkg::*;
  import ocn_dma_pkg::*;
  import ocn_pi_pkg::*;

  localparam longint WATCHDOG = 3_000_000;
  localparam longint STALL_LIMIT = 4000;
  localparam int RANDOM_CHUNKS = 1500;
  localparam int ERROR_CHUNKS = 800;
  localparam int RATE_CHUNKS = 300;
  localparam int RESETS = 4;

  typedef byte unsigned bytes_q_t[$];

  // one chunk as the model sees it
  /* verilator lint_off DECLFILENAME */
  class chunk_c;
    pi_chunk_t cfg;
    int blocks;
    bytes_q_t in_bytes;
    bytes_q_t out_bytes;
    int err_beat;
    int err_lane;
    int term_beat;
    status_t read_status;
    int fail_beat;
    int fail_qw;
    logic [7:0] fail_sc;
    bit exp_err;
    status_t exp_status;
    bit exp_term;

    function new();
      err_beat = -1;
      err_lane = 0;
      term_beat = -1;
      fail_beat = -1;
      fail_sc = '0;
      read_status = STATUS_OK;
      exp_err = 1'b0;
      exp_status = STATUS_OK;
      exp_term = 1'b0;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic setup_valid = 1'b0;
  logic setup_ready;
  pi_chunk_t setup = '0;
  logic in_valid = 1'b0;
  logic in_ready;
  nbeat_t in_beat = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  nbeat_t out_beat;

  ocn_pi dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_pi_chunk_valid(setup_valid),
      .o_pi_chunk_ready(setup_ready),
      .i_pi_chunk      (setup),
      .i_in_valid      (in_valid),
      .o_in_ready      (in_ready),
      .i_in            (in_beat),
      .o_out_valid     (out_valid),
      .i_out_ready     (out_ready),
      .o_out           (out_beat)
  );

  // phase knobs
  int setup_gap_pct = 0;
  int in_gap_pct = 0;
  int ready_pct = 100;
  int bad_pct = 0;
  int escape_pct = 0;
  int side_pct = 0;
  int mode_weight[4] = '{1, 1, 1, 1};
  int cut_pct = 0;
  int abandon_pct = 0;
  int max_active = 1;
  bit hold_beats = 1'b0;

  // stimulus and scoreboard
  pi_chunk_t setup_q[$];
  nbeat_t beat_q[$];
  chunk_c exp_q[$];
  bytes_q_t got_bytes;
  int got_beats = 0;
  bit got_err = 1'b0;
  bit got_short = 1'b0;
  longint cycle = 0;
  longint last_out = 0;
  int chunks_done = 0;
  bit failed = 1'b0;
  bit in_reset = 1'b1;
  bit first_after_reset = 1'b0;

  // rate measurement
  bit measure = 1'b0;
  longint in_first = -1;
  longint in_last = -1;
  longint in_stalls = 0;
  longint out_first = -1;
  longint out_last = -1;
  longint out_idle = 0;
  longint in_taken = 0;
  longint out_taken = 0;
  bit prev_out_valid = 1'b0;
  bit prev_out_ready = 1'b0;
  nbeat_t prev_out_beat;

  // coverage of the cases the test is meant to reach
  int seen_cfg[4][2][4];
  int seen_sc[256];
  int seen_escape = 0;
  int seen_read_first = 0;
  int seen_same_read_first = 0;
  int seen_same_pi_first = 0;
  int seen_pi_first = 0;
  int seen_masked_app = 0;
  int seen_ref_wrap = 0;
  int seen_cut[4][2][513];
  int seen_resume_next[4];
  int seen_resume_other[4];
  int seen_split_sc[4][256];
  int seen_type3_ref = 0;
  int seen_prchk_alone[3];
  int seen_reuse = 0;

  // transfers in the model
  int last_tag = -1;
  int strip_open_ends = 0;
  bit abandoned[4096];

  function automatic void fail(string msg);
    if (!failed) $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    failed = 1'b1;
    $finish;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // T10-DIF CRC-16, one message bit at a time
  function automatic logic [15:0] crc16_t10(bytes_q_t data, int first, int length);
    logic [15:0] crc;
    logic feedback;
    crc = 16'h0000;
    for (int i = first; i < first + length; i++) begin
      for (int b = 7; b >= 0; b--) begin
        feedback = crc[15] ^ data[i][b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h8BB7;
      end
    end
    return crc;
  endfunction

  function automatic logic [31:0] model_ref(pi_chunk_t cfg, int block);
    if (cfg.pi_type == 2'd3) return cfg.ilbrt;
    return cfg.ilbrt + 32'(cfg.blk_index) + 32'(block);
  endfunction

  function automatic bytes_q_t tuple_bytes(logic [15:0] guard, logic [15:0] app,
                                           logic [31:0] ref_tag);
    bytes_q_t q;
    q.push_back(guard[15:8]);
    q.push_back(guard[7:0]);
    q.push_back(app[15:8]);
    q.push_back(app[7:0]);
    q.push_back(ref_tag[31:24]);
    q.push_back(ref_tag[23:16]);
    q.push_back(ref_tag[15:8]);
    q.push_back(ref_tag[7:0]);
    return q;
  endfunction

  // status code of one block's checks, 0 when it passes
  function automatic logic [7:0] model_check(pi_chunk_t cfg, int block, logic [15:0] crc,
                                             logic [15:0] guard, logic [15:0] app,
                                             logic [31:0] ref_tag);
    if (app == 16'hFFFF && (cfg.pi_type != 2'd3 || ref_tag == 32'hFFFF_FFFF)) return 8'h00;
    if (cfg.prchk[2] && guard != crc) return 8'h82;
    if (cfg.prchk[1] && ((app ^ cfg.lbat) & cfg.lbatm) != 16'h0000) return 8'h83;
    if (cfg.prchk[0] && cfg.pi_type != 2'd3 && ref_tag != model_ref(cfg, block)) return 8'h84;
    return 8'h00;
  endfunction

  function automatic pi_mode_e pick_mode();
    int total;
    int pick;
    total = 0;
    for (int m = 0; m < 4; m++) total += mode_weight[m];
    pick = rand_range(0, total - 1);
    for (int m = 0; m < 4; m++) begin
      if (pick < mode_weight[m]) return pi_mode_e'(m);
      pick -= mode_weight[m];
    end
    return PM_PASS;
  endfunction

  function automatic bytes_q_t block_bytes(int length);
    bytes_q_t q;
    int pattern;
    pattern = rand_range(0, 9);
    for (int i = 0; i < length; i++) begin
      case (pattern)
        0: q.push_back(8'h00);
        1: q.push_back(8'hFF);
        2: q.push_back((i == length / 3) ? 8'h01 : 8'h00);
        default: q.push_back(8'($urandom));
      endcase
    end
    return q;
  endfunction

  // one transfer as the model sees it, cut into chunks as it is queued
  /* verilator lint_off DECLFILENAME */
  class xfer_c;
    pi_chunk_t cfg;
    int blocks;
    int blk_qw;
    int stream_qw;
    bytes_q_t in_bytes;
    bytes_q_t out_bytes;
    int out_at[];
    int pi_at[];
    logic [7:0] sc[];
    int next_qw;
    int first_cut;
  endclass
  /* verilator lint_on DECLFILENAME */

  xfer_c active[$];
  xfer_c sweep;

  function automatic pi_chunk_t random_cfg(pi_mode_e mode, int size);
    pi_chunk_t cfg;
    cfg = '0;
    cfg.mode = mode;
    cfg.tag = tag_t'($urandom);
    cfg.blk_4k = (size < 0) ? chance(30) : size[0];
    cfg.pi_type = 2'(rand_range(1, 3));
    cfg.prchk = 3'(rand_range(0, 7));
    if (chance(60)) cfg.prchk = 3'b111;
    cfg.ilbrt = $urandom;
    cfg.blk_index = 16'($urandom);
    if (chance(5)) begin
      cfg.ilbrt = 32'hFFFF_FFFF - 32'(rand_range(0, 6));
      cfg.blk_index = '0;
    end
    cfg.lbat = 16'($urandom);
    case (rand_range(
        0, 3
    ))
      0: cfg.lbatm = 16'hFFFF;
      1: cfg.lbatm = 16'h0000;
      default: cfg.lbatm = 16'($urandom);
    endcase
    return cfg;
  endfunction

  // the whole transfer's bytes in and out, and the result of every block's checks
  function automatic xfer_c make_xfer(pi_mode_e mode, int blocks, int size);
    xfer_c x;
    int blk;
    int base;
    int qw;
    logic [15:0] crc;
    logic [15:0] guard;
    logic [15:0] app;
    logic [31:0] ref_tag;
    int fault;

    x = new();
    x.cfg = random_cfg(mode, size);
    x.blocks = blocks;
    blk = x.cfg.blk_4k ? 4096 : 512;
    x.blk_qw = blk / 8;
    x.stream_qw = x.blk_qw + ((mode == PM_INSERT) ? 0 : 1);
    x.out_at = new[blocks * x.stream_qw + 1];
    x.pi_at = new[blocks];
    x.sc = new[blocks];
    x.next_qw = 0;
    x.first_cut = -1;
    x.out_at[0] = 0;
    qw = 0;
    seen_cfg[mode][x.cfg.blk_4k][x.cfg.pi_type]++;
    if (x.cfg.ilbrt > 32'hFFFF_FFF0 && x.cfg.pi_type != 2'd3) seen_ref_wrap++;

    for (int k = 0; k < blocks; k++) begin
      base = x.in_bytes.size();
      x.in_bytes = {x.in_bytes, block_bytes(blk)};
      crc = crc16_t10(x.in_bytes, base, blk);
      for (int i = 0; i < blk; i++) x.out_bytes.push_back(x.in_bytes[base+i]);
      x.sc[k] = '0;
      x.pi_at[k] = -1;
      if (mode == PM_INSERT) begin
        x.out_bytes = {x.out_bytes, tuple_bytes(crc, x.cfg.lbat, model_ref(x.cfg, k))};
        for (int j = 0; j < x.blk_qw; j++, qw++) begin
          x.out_at[qw+1] = x.out_at[qw] + ((j == x.blk_qw - 1) ? 16 : 8);
        end
        continue;
      end

      // PI as the host or the media wrote it, then faults and escapes
      guard = crc;
      app = (x.cfg.lbat & x.cfg.lbatm) | (16'($urandom) & ~x.cfg.lbatm);
      ref_tag = model_ref(x.cfg, k);
      if (chance(bad_pct)) begin
        fault = rand_range(0, 4);
        case (fault)
          0: x.in_bytes[base+rand_range(0, blk-1)] ^= 8'(1 << rand_range(0, 7));
          1: guard ^= 16'(1 << rand_range(0, 15));
          2: if (x.cfg.lbatm != '0) app ^= x.cfg.lbatm & 16'(1 << rand_range(0, 15));
          3: ref_tag = ref_tag + 32'd1;
          default: ref_tag ^= 32'(1 << rand_range(0, 31));
        endcase
        if (fault == 0) begin
          for (int i = 0; i < blk; i++) x.out_bytes[x.out_bytes.size()-blk+i] = x.in_bytes[base+i];
        end
        if (chance(30)) guard ^= 16'h8000;
      end
      if (chance(escape_pct)) begin
        app = 16'hFFFF;
        if (x.cfg.pi_type == 2'd3 && chance(70)) ref_tag = 32'hFFFF_FFFF;
        if (chance(50)) guard = ~guard;
        if (chance(50)) ref_tag = ref_tag ^ 32'h0000_0100;
      end
      if (app != x.cfg.lbat && x.cfg.lbatm != 16'hFFFF && x.cfg.prchk[1]) seen_masked_app++;
      crc = crc16_t10(x.in_bytes, base, blk);
      x.sc[k] = model_check(x.cfg, k, crc, guard, app, ref_tag);
      if (app == 16'hFFFF && (x.cfg.pi_type != 2'd3 || ref_tag == 32'hFFFF_FFFF) &&
          (guard != crc || ref_tag != model_ref(
              x.cfg, k
          ))) begin
        seen_escape++;
      end
      if (x.cfg.pi_type == 2'd3 && x.cfg.prchk[0] && x.sc[k] == '0 && ref_tag != x.cfg.ilbrt &&
          ref_tag != 32'hFFFF_FFFF) begin
        seen_type3_ref++;
      end
      x.in_bytes = {x.in_bytes, tuple_bytes(guard, app, ref_tag)};
      if (mode == PM_CHECK) x.out_bytes = {x.out_bytes, tuple_bytes(guard, app, ref_tag)};
      for (int j = 0; j <= x.blk_qw; j++, qw++) begin
        x.out_at[qw+1] = x.out_at[qw] + ((j == x.blk_qw && mode == PM_STRIP) ? 0 : 8);
      end
      x.pi_at[k] = qw - 1;
    end
    return x;
  endfunction

  // read errors and terminations from upstream, sticky to the chunk end, then the beats
  function automatic void finish_chunk(chunk_c c);
    int beats;
    beats = (c.in_bytes.size() + 31) / 32;
    if (chance(side_pct)) begin
      c.err_beat = (c.fail_beat >= 0 && chance(50)) ? c.fail_beat : rand_range(0, beats - 1);
      c.err_lane = rand_range(0, ((c.err_beat == beats - 1) ? c.in_bytes.size() - c.err_beat * 32 : 32) - 1);
      c.read_status = chance(50) ? mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR) :
          mk_status(SCT_GENERIC, SC_INTERNAL_ERROR);
      if (chance(50)) c.term_beat = rand_range(c.err_beat, beats - 1);
    end
    // a read error counts from its first byte and a check at the last byte of its PI
    if (c.err_beat >= 0 && (c.fail_beat < 0 || c.err_beat < c.fail_beat ||
        (c.err_beat == c.fail_beat && c.err_lane <= c.fail_qw * 8 + 7))) begin
      c.exp_err = 1'b1;
      c.exp_status = c.read_status;
      if (c.fail_beat >= 0) seen_read_first++;
      if (c.err_beat == c.fail_beat) seen_same_read_first++;
    end else if (c.fail_beat >= 0) begin
      c.exp_err = 1'b1;
      c.exp_status = mk_status(SCT_MEDIA, c.fail_sc);
      seen_sc[c.fail_sc]++;
      for (int b = 0; b < 3; b++) if (c.cfg.prchk == 3'(1 << b)) seen_prchk_alone[b]++;
      if (c.err_beat >= 0) seen_pi_first++;
      if (c.err_beat == c.fail_beat) seen_same_pi_first++;
    end
    c.exp_term = c.term_beat >= 0;

    for (int beat = 0; beat < beats; beat++) begin
      nbeat_t nb;
      nb.data = {8{$urandom}};
      for (int lane = 0; lane < 32; lane++) begin
        if (beat * 32 + lane < c.in_bytes.size()) nb.data[8*lane+:8] = c.in_bytes[beat*32+lane];
      end
      nb.count = (beat == beats - 1) ? 6'(c.in_bytes.size() - beat * 32) : 6'd32;
      nb.chunk_end = beat == beats - 1;
      nb.err = c.err_beat >= 0 && beat >= c.err_beat;
      nb.err_lane = (beat == c.err_beat) ? 5'(c.err_lane) : '0;
      nb.status = nb.err ? c.read_status : status_t'(15'($urandom));
      nb.term = c.term_beat >= 0 && beat >= c.term_beat;
      beat_q.push_back(nb);
    end
    setup_q.push_back(c.cfg);
    exp_q.push_back(c);
  endfunction

  // chunk without PI, of any byte length, and a tag that may belong to a PI transfer
  function automatic void queue_pass();
    chunk_c c;
    int length;
    c = new();
    c.cfg = random_cfg(PM_PASS, -1);
    if (chance(50) && active.size() > 0) c.cfg.tag = active[rand_range(0, active.size()-1)].cfg.tag;
    c.cfg.resume = chance(50);
    length = chance(30) ? rand_range(1, 40) : rand_range(1, 4096);
    c.in_bytes = block_bytes(length);
    c.out_bytes = c.in_bytes;
    c.blocks = 0;
    finish_chunk(c);
    last_tag = -1;
  endfunction

  // qwords of the next chunk: a forced first cut, up to a block boundary, or
  // a cut anywhere
  function automatic int pick_length(xfer_c x);
    int total;
    int first;
    int length;
    total = x.blocks * x.stream_qw;
    first = x.next_qw;
    if (x.first_cut >= 0 && first == 0) begin
      length = x.first_cut;
    end else if (!chance(cut_pct)) begin
      length = x.stream_qw - first % x.stream_qw + x.stream_qw * rand_range(0, x.blocks);
    end else begin
      case (rand_range(
          0, 3
      ))
        0: length = total - first;
        1: length = rand_range(1, 8);
        default: length = rand_range(1, 2 * x.stream_qw);
      endcase
    end
    if (length > total - first) length = total - first;

    // a strip chunk never holds a PI qword alone
    if (x.cfg.mode == PM_STRIP) begin
      if (length == 1 && first % x.stream_qw == x.blk_qw) length = 2;
      if (first + length == total - 1) length = total - first;
    end
    return length;
  endfunction

  function automatic void queue_xfer_chunk(xfer_c x);
    chunk_c c;
    int first;
    int length;
    int pos;

    first = x.next_qw;
    length = pick_length(x);
    x.next_qw = first + length;

    c = new();
    c.cfg = x.cfg;
    c.blocks = x.blocks;
    c.cfg.resume = first % x.stream_qw != 0;
    c.cfg.blk_index = c.cfg.resume ? 16'($urandom) : x.cfg.blk_index + 16'(first / x.stream_qw);
    for (int i = first * 8; i < (first + length) * 8; i++) c.in_bytes.push_back(x.in_bytes[i]);
    for (int i = x.out_at[first]; i < x.out_at[first+length]; i++) begin
      c.out_bytes.push_back(x.out_bytes[i]);
    end

    // first failing block whose PI is in the chunk
    for (int k = 0; k < x.blocks && c.fail_beat < 0; k++) begin
      if (x.pi_at[k] >= first && x.pi_at[k] < first + length && x.sc[k] != '0) begin
        c.fail_beat = (x.pi_at[k] - first) / 4;
        c.fail_qw   = (x.pi_at[k] - first) % 4;
        c.fail_sc   = x.sc[k];
        if (k * x.stream_qw < first) seen_split_sc[x.cfg.mode][x.sc[k]]++;
      end
    end

    // cut positions inside a block, and what passed between the two halves
    pos = x.next_qw % x.stream_qw;
    if (pos != 0) seen_cut[x.cfg.mode][x.cfg.blk_4k][pos]++;
    if (pos != 0 && x.cfg.mode == PM_STRIP) strip_open_ends++;
    if (c.cfg.resume) begin
      if (last_tag == int'(x.cfg.tag)) seen_resume_next[x.cfg.mode]++;
      else seen_resume_other[x.cfg.mode]++;
    end
    finish_chunk(c);
    last_tag = int'(x.cfg.tag);
  endfunction

  function automatic bit tag_busy(tag_t tag, xfer_c skip);
    foreach (active[i]) if (active[i] != skip && active[i].cfg.tag == tag) return 1'b1;
    if (sweep != null && sweep != skip && sweep.cfg.tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic xfer_c new_xfer(pi_mode_e mode, int blocks, int size);
    xfer_c x;
    x = make_xfer(mode, blocks, size);
    x.cfg.tag = tag_t'(chance(70) ? rand_range(0, 7) : int'($urandom % 4096));
    while (tag_busy(x.cfg.tag, x)) x.cfg.tag = x.cfg.tag + 1'b1;
    if (abandoned[x.cfg.tag]) seen_reuse++;
    abandoned[x.cfg.tag] = 1'b0;
    return x;
  endfunction

  // next chunk of a random active transfer, or a chunk without PI
  function automatic void queue_chunk();
    pi_mode_e mode;
    int pick;
    xfer_c x;
    mode = pick_mode();
    if (mode == PM_PASS) begin
      queue_pass();
      return;
    end
    if (active.size() == 0 || (active.size() < max_active && chance(30))) begin
      active.push_back(new_xfer(mode, chance(30) ? rand_range(1, 2) : rand_range(1, 8), -1));
    end
    pick = rand_range(0, active.size() - 1);
    x = active[pick];
    queue_xfer_chunk(x);
    if (x.next_qw == x.blocks * x.stream_qw) begin
      active.delete(pick);
    end else if (x.next_qw % x.stream_qw != 0 && chance(abandon_pct)) begin
      abandoned[x.cfg.tag] = 1'b1;
      active.delete(pick);
    end
  endfunction

  function automatic void finish_active();
    while (active.size() > 0) begin
      queue_xfer_chunk(active[0]);
      if (active[0].next_qw == active[0].blocks * active[0].stream_qw) active.delete(0);
    end
  endfunction

  // output beat against the head chunk of the model
  function automatic void check_beat(nbeat_t beat);
    chunk_c c;
    if (exp_q.size() == 0) begin
      fail("output beat with no chunk expected");
      return;
    end
    c = exp_q[0];
    if (beat.count == '0 || beat.count > 6'd32)
      fail($sformatf("output beat count %0d", beat.count));
    if (got_short) fail("short output beat before the chunk end");
    if (beat.count != 6'd32) got_short = 1'b1;
    for (int lane = 0; lane < int'(beat.count); lane++) got_bytes.push_back(beat.data[8*lane+:8]);
    got_beats++;
    if (beat.err) got_err = 1'b1;
    if (got_bytes.size() > c.out_bytes.size()) begin
      fail($sformatf(
           "chunk %0d mode %0d: %0d bytes out before its end, expected %0d",
           chunks_done,
           c.cfg.mode,
           got_bytes.size(),
           c.out_bytes.size()
           ));
    end
    if (!beat.chunk_end) return;

    if (got_bytes.size() != c.out_bytes.size()) begin
      fail($sformatf(
           "chunk %0d mode %0d: %0d bytes out, expected %0d",
           chunks_done,
           c.cfg.mode,
           got_bytes.size(),
           c.out_bytes.size()
           ));
    end
    for (int i = 0; i < c.out_bytes.size() && !failed; i++) begin
      if (got_bytes[i] != c.out_bytes[i]) begin
        fail($sformatf(
             "chunk %0d mode %0d type %0d 4k %0d: byte %0d is %02h, expected %02h",
             chunks_done,
             c.cfg.mode,
             c.cfg.pi_type,
             c.cfg.blk_4k,
             i,
             got_bytes[i],
             c.out_bytes[i]
             ));
      end
    end
    if (beat.err != c.exp_err) begin
      fail($sformatf(
           "chunk %0d mode %0d: error %0b, expected %0b (pi beat %0d sc %02h, read beat %0d)",
           chunks_done,
           c.cfg.mode,
           beat.err,
           c.exp_err,
           c.fail_beat,
           c.fail_sc,
           c.err_beat
           ));
    end
    if (c.exp_err && beat.status != c.exp_status) begin
      fail($sformatf(
           "chunk %0d mode %0d: status %0d/%02h, expected %0d/%02h",
           chunks_done,
           c.cfg.mode,
           beat.status.sct,
           beat.status.sc,
           c.exp_status.sct,
           c.exp_status.sc
           ));
    end
    if (!c.exp_err && got_err)
      fail($sformatf("chunk %0d: error on a chunk without one", chunks_done));
    if (beat.term != c.exp_term)
      fail($sformatf("chunk %0d: term %0b, expected %0b", chunks_done, beat.term, c.exp_term));
    void'(exp_q.pop_front());
    got_bytes.delete();
    got_beats = 0;
    got_err   = 1'b0;
    got_short = 1'b0;
    chunks_done++;
  endfunction

  // drive and check at every edge, outputs sampled before the edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) fail("watchdog");

    if (!in_reset) begin
      if (first_after_reset && (!in_ready || !setup_ready)) begin
        fail("not ready in the first cycle after reset");
      end
      first_after_reset = 1'b0;

      if (prev_out_valid && !prev_out_ready && (!out_valid || out_beat !== prev_out_beat)) begin
        fail("output changed while stalled");
      end
      prev_out_valid = out_valid;
      prev_out_ready = out_ready;
      prev_out_beat  = out_beat;

      if (setup_valid && setup_ready) void'(setup_q.pop_front());
      if (!setup_valid || setup_ready) begin
        if (setup_q.size() > 0 && !chance(setup_gap_pct)) begin
          setup_valid <= 1'b1;
          setup <= setup_q[0];
        end else begin
          setup_valid <= 1'b0;
        end
      end

      if (measure && in_valid) begin
        if (in_ready) begin
          if (in_first < 0) in_first = cycle;
          in_last = cycle;
          in_taken++;
        end else begin
          in_stalls++;
        end
      end
      if (in_valid && in_ready) void'(beat_q.pop_front());
      if (!in_valid || in_ready) begin
        if (beat_q.size() > 0 && !hold_beats && !chance(in_gap_pct)) begin
          in_valid <= 1'b1;
          in_beat  <= beat_q[0];
        end else begin
          in_valid <= 1'b0;
        end
      end

      if (measure) begin
        if (out_valid) begin
          if (out_first < 0) out_first = cycle;
          out_last = cycle;
          out_taken++;
        end else if (out_first >= 0 && exp_q.size() > 0) begin
          out_idle++;
        end
      end
      if (out_valid && out_ready) begin
        check_beat(out_beat);
        last_out = cycle;
      end
      out_ready <= chance(ready_pct);

      if (exp_q.size() == 0) last_out = cycle;
      if (cycle - last_out > STALL_LIMIT) fail("no output for too long");
    end
  end

  task automatic wait_drain();
    while (exp_q.size() > 0 || beat_q.size() > 0 || setup_q.size() > 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic run_chunks(int count);
    for (int n = 0; n < count; n++) begin
      while (exp_q.size() > 8) @(posedge clk);
      queue_chunk();
    end
    finish_active();
    wait_drain();
  endtask

  // A first cut at every qword of a block in each mode and size, with other
  // tags between the two chunks. Strip takes a second 4 KB block so that a cut
  // just ahead of the first PI leaves more than the PI to the next chunk.
  task automatic run_sweep();
    pi_mode_e modes[3];
    int limit;
    int count;
    modes = '{PM_CHECK, PM_INSERT, PM_STRIP};
    count = 0;
    for (int size = 0; size < 2; size++) begin
      foreach (modes[m]) begin
        limit = ((size != 0) ? 512 : 64) + ((modes[m] == PM_INSERT) ? 0 : 1);
        for (int cut = 1; cut < limit; cut++) begin
          while (exp_q.size() > 8) @(posedge clk);
          sweep = new_xfer(modes[m], (size == 0 || modes[m] == PM_STRIP) ? 2 : 1, size);
          sweep.first_cut = cut;
          queue_xfer_chunk(sweep);
          repeat (rand_range(0, 2)) queue_chunk();
          while (sweep.next_qw < sweep.blocks * sweep.stream_qw) queue_xfer_chunk(sweep);
          sweep = null;
          count++;
        end
      end
    end
    finish_active();
    wait_drain();
    $display("cut sweep: %0d split transfers, %0d chunks in all", count, chunks_done);
  endtask

  task automatic start_measure();
    measure   = 1'b1;
    in_first  = -1;
    in_last   = -1;
    in_stalls = 0;
    out_first = -1;
    out_last  = -1;
    out_idle  = 0;
    in_taken  = 0;
    out_taken = 0;
  endtask

  // Queue a whole phase first, so the input never waits on the testbench. A
  // strip chunk that ends inside a block may flush its last qwords in one more
  // output cycle, and only those may stall the input.
  task automatic run_rate(string name, bit input_side);
    int open_ends;
    open_ends = strip_open_ends;
    setup_gap_pct = 0;
    in_gap_pct = 0;
    ready_pct = 100;
    start_measure();
    hold_beats = 1'b1;
    for (int n = 0; n < RATE_CHUNKS; n++) queue_chunk();
    finish_active();
    repeat (3) @(posedge clk);
    hold_beats = 1'b0;
    wait_drain();
    measure = 1'b0;
    $display(
        "%s: %0d beats in over %0d cycles with %0d input stalls, %0d beats out over %0d cycles with %0d idle, %0d strip chunks ending inside a block",
        name, in_taken, in_last - in_first + 1, in_stalls, out_taken, out_last - out_first + 1,
        out_idle, strip_open_ends - open_ends);
    open_ends = strip_open_ends - open_ends;
    if (input_side && in_stalls > open_ends) begin
      fail($sformatf(
           "%s: input stalled %0d cycles with %0d strip chunks ending inside a block",
           name,
           in_stalls,
           open_ends
           ));
    end
    if (!input_side && out_idle != 0) fail($sformatf("%s: output idle %0d cycles", name, out_idle));
  endtask

  // reset in the middle of traffic, then a setup and a beat in the first cycle after it
  task automatic reset_mid_traffic(int index);
    int hold;
    setup_gap_pct = 20;
    in_gap_pct = 20;
    ready_pct = 60;
    for (int n = 0; n < 6; n++) queue_chunk();
    repeat (rand_range(20, 400)) @(posedge clk);

    // the testbench changes reset and its own inputs between edges, away from the sampling
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    hold = rand_range(2, 6);
    for (int n = 0; n < hold; n++) begin
      @(negedge clk);
      if (in_ready || setup_ready) fail("ready while in reset");
      if (out_valid) fail("output valid while in reset");
    end
    setup_q.delete();
    beat_q.delete();
    exp_q.delete();
    active.delete();
    last_tag = -1;
    got_bytes.delete();
    got_beats = 0;
    got_err = 1'b0;
    got_short = 1'b0;
    prev_out_valid = 1'b0;
    queue_chunk();
    rst_n = 1'b1;
    #1;
    if (in_ready || setup_ready) fail("ready before the edge that samples the end of reset");
    @(negedge clk);
    setup_valid = 1'b1;
    setup = setup_q[0];
    in_valid = 1'b1;
    in_beat = beat_q[0];
    out_ready = 1'b1;
    last_out = cycle;
    first_after_reset = 1'b1;
    in_reset = 1'b0;
    for (int n = 0; n < 10; n++) queue_chunk();
    finish_active();
    wait_drain();
    $display("reset %0d: held %0d cycles, traffic after it checked", index, hold);
  endtask

  task automatic check_model();
    bytes_q_t q;
    string text;
    text = "123456789";
    for (int i = 0; i < text.len(); i++) q.push_back(text[i]);
    if (crc16_t10(q, 0, q.size()) != 16'hD0DB) begin
      fail($sformatf("model CRC of 123456789 is %04h, expected d0db", crc16_t10(q, 0, q.size())));
    end

    // chunk mode from direction, PI applies and PRACT
    if (pi_mode(
            DIR_H2B, 1'b0, 1'b1
        ) != PM_PASS || pi_mode(
            DIR_B2H, 1'b0, 1'b0
        ) != PM_PASS || pi_mode(
            DIR_H2B, 1'b1, 1'b0
        ) != PM_CHECK || pi_mode(
            DIR_B2H, 1'b1, 1'b0
        ) != PM_CHECK || pi_mode(
            DIR_H2B, 1'b1, 1'b1
        ) != PM_INSERT || pi_mode(
            DIR_B2H, 1'b1, 1'b1
        ) != PM_STRIP) begin
      fail("chunk mode helper disagrees with PRACT and direction");
    end
  endtask

  task automatic check_coverage();
    for (int m = 1; m < 4; m++) begin
      for (int size = 0; size < 2; size++) begin
        for (int t = 1; t < 4; t++) begin
          if (seen_cfg[m][size][t] == 0) begin
            fail($sformatf("no chunk of mode %0d, 4k %0d, type %0d", m, size, t));
          end
        end
      end
    end
    if (seen_sc[8'h82] == 0 || seen_sc[8'h83] == 0 || seen_sc[8'h84] == 0) begin
      fail("a PI check error was never reported");
    end
    if (seen_escape == 0) fail("no escape value hid a fault");
    if (seen_read_first == 0 || seen_pi_first == 0) fail("error order cases not reached");
    if (seen_same_read_first == 0 || seen_same_pi_first == 0)
      fail("a read error and a check in one beat not reached in both orders");
    if (seen_masked_app == 0) fail("no application tag masked by LBATM");
    if (seen_ref_wrap == 0) fail("no reference tag wrap");
    if (seen_type3_ref == 0) fail("no type 3 reference tag left uncompared");
    if (seen_reuse == 0) fail("no tag reused after a transfer left a block open");
    for (int m = 1; m < 4; m++) begin
      for (int size = 0; size < 2; size++) begin
        for (
            int cut = 1;
            cut < ((size != 0) ? 512 : 64) + ((pi_mode_e'(m) == PM_INSERT) ? 0 : 1);
            cut++
        ) begin
          if (seen_cut[m][size][cut] == 0) begin
            fail($sformatf("mode %0d, 4k %0d: no cut after qword %0d of a block", m, size, cut));
          end
        end
      end
      if (seen_resume_next[m] == 0 || seen_resume_other[m] == 0) begin
        fail($sformatf("mode %0d: resumes behind the same and another tag not both seen", m));
      end
    end
    for (int m = 1; m < 4; m += 2) begin
      if (seen_split_sc[m][8'h82] == 0 || seen_split_sc[m][8'h83] == 0 ||
          seen_split_sc[m][8'h84] == 0) begin
        fail($sformatf("mode %0d: a check error of a split block was never reported", m));
      end
    end
    for (int b = 0; b < 3; b++) begin
      if (seen_prchk_alone[b] == 0)
        fail($sformatf("PRCHK bit %0d never alone on a failing block", b));
    end
    $display(
        "coverage: guard %0d, application %0d, reference %0d, escapes %0d, read first %0d, check first %0d",
        seen_sc[8'h82], seen_sc[8'h83], seen_sc[8'h84], seen_escape, seen_read_first,
        seen_pi_first);
    $display(
        "split blocks: check %0d/%0d/%0d, strip %0d/%0d/%0d errors, resumes behind own tag %0d, behind others %0d, type 3 tags left %0d",
        seen_split_sc[1][8'h82], seen_split_sc[1][8'h83], seen_split_sc[1][8'h84],
        seen_split_sc[3][8'h82], seen_split_sc[3][8'h83], seen_split_sc[3][8'h84],
        seen_resume_next[1] + seen_resume_next[2] + seen_resume_next[3],
        seen_resume_other[1] + seen_resume_other[2] + seen_resume_other[3], seen_type3_ref);
  endtask

  initial begin
    for (int m = 0; m < 4; m++)
    for (int size = 0; size < 2; size++) for (int t = 0; t < 4; t++) seen_cfg[m][size][t] = 0;
    for (int i = 0; i < 256; i++) seen_sc[i] = 0;

    check_model();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    last_out = cycle;

    // clean traffic, every mode, random stalls on both sides
    setup_gap_pct = 20;
    in_gap_pct = 15;
    ready_pct = 70;
    bad_pct = 0;
    escape_pct = 0;
    side_pct = 0;
    run_chunks(RANDOM_CHUNKS / 3);
    $display("clean traffic: %0d chunks", chunks_done);

    // faults, escapes and upstream errors, with chunks of several transfers
    // cut inside blocks
    bad_pct = 25;
    escape_pct = 10;
    side_pct = 15;
    cut_pct = 40;
    max_active = 4;
    abandon_pct = 3;
    run_chunks(RANDOM_CHUNKS - RANDOM_CHUNKS / 3);
    $display("random traffic with faults: %0d chunks", chunks_done);

    bad_pct = 60;
    escape_pct = 25;
    side_pct = 30;
    ready_pct = 40;
    in_gap_pct = 40;
    run_chunks(ERROR_CHUNKS);
    $display("fault-heavy traffic: %0d chunks", chunks_done);

    bad_pct = 20;
    escape_pct = 5;
    side_pct = 5;
    ready_pct = 70;
    in_gap_pct = 15;
    run_sweep();

    cut_pct = 0;
    max_active = 1;
    abandon_pct = 0;

    // full rate: the input never waits without insertion, the output never idles without stripping
    bad_pct = 10;
    escape_pct = 5;
    side_pct = 5;
    mode_weight = '{1, 2, 0, 2};
    run_rate("check, pass and strip", 1'b1);
    mode_weight = '{1, 2, 2, 0};
    run_rate("insert, check and pass", 1'b0);
    mode_weight = '{0, 0, 1, 0};
    run_rate("insert only", 1'b0);
    mode_weight = '{0, 0, 0, 1};
    run_rate("strip only", 1'b1);

    // the same with chunks cut inside blocks and transfers interleaved
    cut_pct = 60;
    max_active = 4;
    mode_weight = '{1, 2, 0, 0};
    run_rate("check and pass, cut", 1'b1);
    mode_weight = '{0, 0, 1, 0};
    run_rate("insert only, cut", 1'b0);
    mode_weight = '{0, 0, 0, 1};
    run_rate("strip only, cut", 1'b1);
    cut_pct = 0;
    max_active = 1;
    mode_weight = '{1, 1, 1, 1};

    for (int r = 0; r < RESETS; r++) reset_mid_traffic(r);

    check_coverage();
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
