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
    int term_beat;
    status_t read_status;
    int fail_beat;
    logic [7:0] fail_sc;
    bit exp_err;
    status_t exp_status;
    bit exp_term;

    function new();
      err_beat = -1;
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
  int seen_pi_first = 0;
  int seen_masked_app = 0;
  int seen_ref_wrap = 0;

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
    if (cfg.prchk[0] && ref_tag != model_ref(cfg, block)) return 8'h84;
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

  function automatic chunk_c make_chunk();
    chunk_c c;
    int blk;
    int length;
    int base;
    int beats;
    int beat;
    logic [15:0] crc;
    logic [15:0] guard;
    logic [15:0] app;
    logic [31:0] ref_tag;
    logic [7:0] sc;
    int fault;
    bytes_q_t in_b;
    bytes_q_t out_b;

    c = new();
    c.cfg = '0;
    c.cfg.mode = pick_mode();
    c.cfg.blk_4k = chance(30);
    c.cfg.pi_type = 2'(rand_range(1, 3));
    c.cfg.prchk = 3'(rand_range(0, 7));
    if (chance(60)) c.cfg.prchk = 3'b111;
    c.cfg.ilbrt = $urandom;
    c.cfg.blk_index = 16'($urandom);
    if (chance(5)) begin
      c.cfg.ilbrt = 32'hFFFF_FFFF - 32'(rand_range(0, 6));
      c.cfg.blk_index = '0;
    end
    c.cfg.lbat = 16'($urandom);
    case (rand_range(
        0, 3
    ))
      0: c.cfg.lbatm = 16'hFFFF;
      1: c.cfg.lbatm = 16'h0000;
      default: c.cfg.lbatm = 16'($urandom);
    endcase
    blk = c.cfg.blk_4k ? 4096 : 512;

    if (c.cfg.mode == PM_PASS) begin
      length = chance(30) ? rand_range(1, 40) : rand_range(1, 4096);
      in_b = block_bytes(length);
      out_b = in_b;
      c.blocks = 0;
    end else begin
      if (c.cfg.blk_4k) c.blocks = 1;
      else if (c.cfg.mode == PM_CHECK) c.blocks = rand_range(1, 7);
      else c.blocks = rand_range(1, 8);
      seen_cfg[c.cfg.mode][c.cfg.blk_4k][c.cfg.pi_type]++;
      if (c.cfg.ilbrt > 32'hFFFF_FFF0 && c.cfg.pi_type != 2'd3) seen_ref_wrap++;
      for (int k = 0; k < c.blocks; k++) begin
        base = in_b.size();
        in_b = {in_b, block_bytes(blk)};
        crc  = crc16_t10(in_b, base, blk);
        for (int i = 0; i < blk; i++) out_b.push_back(in_b[base+i]);
        if (c.cfg.mode == PM_INSERT) begin
          out_b = {out_b, tuple_bytes(crc, c.cfg.lbat, model_ref(c.cfg, k))};
          continue;
        end

        // PI as the host or the media wrote it, then faults and escapes
        guard = crc;
        app = (c.cfg.lbat & c.cfg.lbatm) | (16'($urandom) & ~c.cfg.lbatm);
        ref_tag = model_ref(c.cfg, k);
        if (chance(bad_pct)) begin
          fault = rand_range(0, 4);
          case (fault)
            0: in_b[base+rand_range(0, blk-1)] ^= 8'(1 << rand_range(0, 7));
            1: guard ^= 16'(1 << rand_range(0, 15));
            2: if (c.cfg.lbatm != '0) app ^= c.cfg.lbatm & 16'(1 << rand_range(0, 15));
            3: ref_tag = ref_tag + 32'd1;
            default: ref_tag ^= 32'(1 << rand_range(0, 31));
          endcase
          if (fault == 0) begin
            for (int i = 0; i < blk; i++) out_b[out_b.size()-blk+i] = in_b[base+i];
          end
          if (chance(30)) guard ^= 16'h8000;
        end
        if (chance(escape_pct)) begin
          app = 16'hFFFF;
          if (c.cfg.pi_type == 2'd3 && chance(70)) ref_tag = 32'hFFFF_FFFF;
          if (chance(50)) guard = ~guard;
          if (chance(50)) ref_tag = ref_tag ^ 32'h0000_0100;
        end
        if (app != c.cfg.lbat && c.cfg.lbatm != 16'hFFFF && c.cfg.prchk[1]) seen_masked_app++;
        crc = crc16_t10(in_b, base, blk);
        sc  = model_check(c.cfg, k, crc, guard, app, ref_tag);
        if (app == 16'hFFFF && (c.cfg.pi_type != 2'd3 || ref_tag == 32'hFFFF_FFFF) &&
            (guard != crc || ref_tag != model_ref(
                c.cfg, k
            ))) begin
          seen_escape++;
        end
        in_b = {in_b, tuple_bytes(guard, app, ref_tag)};
        if (c.cfg.mode == PM_CHECK) out_b = {out_b, tuple_bytes(guard, app, ref_tag)};
        if (sc != '0 && c.fail_beat < 0) begin
          c.fail_beat = (in_b.size() - 1) / 32;
          c.fail_sc   = sc;
        end
      end
    end

    c.in_bytes = in_b;
    c.out_bytes = out_b;

    // read errors and terminations from upstream, sticky to the chunk end
    beats = (in_b.size() + 31) / 32;
    if (chance(side_pct)) begin
      c.err_beat = rand_range(0, beats - 1);
      c.read_status = chance(50) ? mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR) :
          mk_status(SCT_GENERIC, SC_INTERNAL_ERROR);
      if (chance(50)) c.term_beat = rand_range(c.err_beat, beats - 1);
    end
    if (c.err_beat >= 0 && (c.fail_beat < 0 || c.err_beat <= c.fail_beat)) begin
      c.exp_err = 1'b1;
      c.exp_status = c.read_status;
      if (c.fail_beat >= 0) seen_read_first++;
    end else if (c.fail_beat >= 0) begin
      c.exp_err = 1'b1;
      c.exp_status = mk_status(SCT_MEDIA, c.fail_sc);
      seen_sc[c.fail_sc]++;
      if (c.err_beat >= 0) seen_pi_first++;
    end
    c.exp_term = c.term_beat >= 0;

    for (beat = 0; beat < beats; beat++) begin
      nbeat_t nb;
      nb.data = {8{$urandom}};
      for (int lane = 0; lane < 32; lane++) begin
        if (beat * 32 + lane < in_b.size()) nb.data[8*lane+:8] = in_b[beat*32+lane];
      end
      nb.count = (beat == beats - 1) ? 6'(in_b.size() - beat * 32) : 6'd32;
      nb.chunk_end = beat == beats - 1;
      nb.err = c.err_beat >= 0 && beat >= c.err_beat;
      nb.status = nb.err ? c.read_status : status_t'(15'($urandom));
      nb.term = c.term_beat >= 0 && beat >= c.term_beat;
      beat_q.push_back(nb);
    end
    return c;
  endfunction

  function automatic void queue_chunk();
    chunk_c c;
    c = make_chunk();
    setup_q.push_back(c.cfg);
    exp_q.push_back(c);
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
        if (beat_q.size() > 0 && !chance(in_gap_pct)) begin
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
    wait_drain();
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

  // queue a whole phase first, so the input never waits on the testbench
  task automatic run_rate(string name, bit input_side);
    setup_gap_pct = 0;
    in_gap_pct = 0;
    ready_pct = 100;
    start_measure();
    for (int n = 0; n < RATE_CHUNKS; n++) queue_chunk();
    wait_drain();
    measure = 1'b0;
    $display(
        "%s: %0d beats in over %0d cycles with %0d input stalls, %0d beats out over %0d cycles with %0d idle",
        name, in_taken, in_last - in_first + 1, in_stalls, out_taken, out_last - out_first + 1,
        out_idle);
    if (input_side && in_stalls != 0)
      fail($sformatf("%s: input stalled %0d cycles", name, in_stalls));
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
    got_bytes.delete();
    got_beats = 0;
    got_err = 1'b0;
    got_short = 1'b0;
    prev_out_valid = 1'b0;
    queue_chunk();
    rst_n = 1'b1;
    setup_valid = 1'b1;
    setup = setup_q[0];
    in_valid = 1'b1;
    in_beat = beat_q[0];
    out_ready = 1'b1;
    last_out = cycle;
    first_after_reset = 1'b1;
    in_reset = 1'b0;
    for (int n = 0; n < 10; n++) queue_chunk();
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
    if (seen_masked_app == 0) fail("no application tag masked by LBATM");
    if (seen_ref_wrap == 0) fail("no reference tag wrap");
    $display(
        "coverage: guard %0d, application %0d, reference %0d, escapes %0d, read first %0d, check first %0d",
        seen_sc[8'h82], seen_sc[8'h83], seen_sc[8'h84], seen_escape, seen_read_first,
        seen_pi_first);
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

    // faults, escapes and upstream errors
    bad_pct = 25;
    escape_pct = 10;
    side_pct = 15;
    run_chunks(RANDOM_CHUNKS - RANDOM_CHUNKS / 3);
    $display("random traffic with faults: %0d chunks", chunks_done);

    bad_pct = 60;
    escape_pct = 25;
    side_pct = 30;
    ready_pct = 40;
    in_gap_pct = 40;
    run_chunks(ERROR_CHUNKS);
    $display("fault-heavy traffic: %0d chunks", chunks_done);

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
    mode_weight = '{1, 1, 1, 1};

    for (int r = 0; r < RESETS; r++) reset_mid_traffic(r);

    check_coverage();
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
