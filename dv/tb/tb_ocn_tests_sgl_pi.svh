import "DPI-C" function int ocn_model_crc16_words(
  input bit [32767:0] words,
  input int length
);

// SGL, protection information and feature switch tests
class tb_ocn_tests_sgl_pi extends tb_ocn_tests;
  bit sgl_en;
  bit pi_en;
  longint unsigned seg_next;
  longint unsigned frag_next;
  baddr_t pi_buf_next;
  // segment addresses of the last chain built
  longint unsigned chain_segs[$];

  // commands issued and not yet checked
  int pend_func[$];
  int pend_sqid[$];
  int pend_cid[$];
  status_t pend_want[$];
  string pend_what[$];

  typedef logic [127:0] desc_t;
  typedef byte unsigned bytes_t[$];

  localparam int D_DATA = 0;
  localparam int D_BUCKET = 1;
  localparam int D_SEGMENT = 2;
  localparam int D_LAST = 3;
  localparam int D_KEYED = 4;
  localparam int D_TRANSPORT = 5;

  localparam longint unsigned SEG_BASE = 64'h3000_0000;
  localparam longint unsigned FRAG_BASE = 64'h4000_0000;
  localparam longint unsigned FRAG_END = 64'h5000_0000;
  localparam baddr_t PI_BUF_BASE = 32'h7400_0000;
  localparam longint unsigned NSZE = 64'h10_0000;

  localparam int PRACT = 1 << 29;
  localparam int PRCHK_GUARD = 4 << 26;
  localparam int PRCHK_APPTAG = 2 << 26;
  localparam int PRCHK_REFTAG = 1 << 26;
  localparam int PRCHK_ALL = 7 << 26;

  localparam int F_GUARD = 0;
  localparam int F_APPTAG = 1;
  localparam int F_REFTAG = 2;

  // host data layouts of a PI command
  localparam int L_PRP = 0;
  localparam int L_PRP_SPAN = 1;
  localparam int L_SGL = 2;
  localparam int L_SGL_FRAG = 3;

  function new(tb_ocn_env env);
    super.new(env);
    sgl_en = 1'b1;
    pi_en = 1'b1;
    seg_next = SEG_BASE;
    frag_next = FRAG_BASE;
    pi_buf_next = PI_BUF_BASE;
  endfunction

  task automatic run_named(string name, output bit known);
    known = 1'b1;
    case (name)
      "top_sgl": t_sgl();
      "top_sgl_loop": t_sgl_loop();
      "top_sgl_fairness": t_sgl_fairness();
      "top_pi_formats": t_pi_formats();
      "top_sgl_pi_switches": t_sgl_pi_switches();
      default: known = 1'b0;
    endcase
  endtask

  // descriptors and host layouts

  function desc_t desc(longint unsigned addr, longint unsigned length, int dtype, int subtype = 0);
    desc_t d = '0;
    d[63:0] = addr;
    d[95:64] = length[31:0];
    d[127:124] = 4'(dtype);
    d[123:120] = 4'(subtype);
    return d;
  endfunction

  function void put_desc(longint unsigned addr, desc_t d);
    for (int i = 0; i < 16; i++) env.host.sw_write(addr + longint'(i), d[8*i+:8]);
  endfunction

  // each segment starts a fresh 4 KB page at a varying 8-byte offset, so
  // descriptors may straddle 32-byte beats
  function longint unsigned seg_alloc(int entries);
    longint unsigned addr = seg_next + 8 * longint'($urandom_range(31));
    seg_next = (addr + 16 * longint'(entries) + 64'hFFF) & ~64'hFFF;
    return addr;
  endfunction

  // scattered host data at any byte alignment, never adjacent to the previous piece
  function longint unsigned frag_alloc(int length);
    longint unsigned addr = frag_next + longint'($urandom_range(1, 63));
    frag_next = addr + longint'(length) + 64'd40;
    if (frag_next > FRAG_END - 64'h10_0000) frag_next = FRAG_BASE;
    return addr;
  endfunction

  function void pieces_of(int lengths[$], output desc_t pieces[$]);
    pieces.delete();
    foreach (lengths[i]) pieces.push_back(desc(frag_alloc(lengths[i]), lengths[i], D_DATA));
  endfunction

  // lengths of size bytes cut in turn from the given piece sizes
  function void cut(int size, int sizes[$], output int lengths[$]);
    int k = 0;
    lengths.delete();
    while (size > 0) begin
      int take = sizes[k%sizes.size()] < size ? sizes[k%sizes.size()] : size;
      lengths.push_back(take);
      size -= take;
      k++;
    end
  endfunction

  // SGL1 for the pieces: segment i holds per_segment[i] pieces and then the
  // link to segment i + 1, a Last Segment descriptor for the final one
  function desc_t chain(desc_t pieces[$], int per_segment[$]);
    int count = per_segment.size();
    int next = 0;
    chain_segs.delete();
    if (count == 0) return pieces[0];
    foreach (per_segment[i]) chain_segs.push_back(seg_alloc(per_segment[i] + 1));
    foreach (per_segment[i]) begin
      for (int k = 0; k < per_segment[i]; k++) put_desc(chain_segs[i] + 16 * longint'(k), pieces[next++]);
      if (i < count - 1)
        put_desc(chain_segs[i] + 16 * longint'(per_segment[i]), link(i + 1, per_segment));
    end
    return link(0, per_segment);
  endfunction

  function desc_t link(int i, int per_segment[$]);
    bit last = i == per_segment.size() - 1;
    return desc(chain_segs[i], 16 * (per_segment[i] + (last ? 0 : 1)), last ? D_LAST : D_SEGMENT);
  endfunction

  // segments of at most 31 pieces, so each segment with its link fills 512 bytes
  function void even_segments(int pieces, output int per_segment[$]);
    per_segment.delete();
    while (pieces > 0) begin
      per_segment.push_back(pieces < 31 ? pieces : 31);
      pieces -= 31;
    end
  endfunction

  function void random_bytes(int length, output bytes_t stream);
    stream.delete();
    repeat (length) stream.push_back(8'($urandom));
  endfunction

  // writes the stream over the data pieces in order, bit buckets taking their share
  function void place_pieces(desc_t pieces[$], bytes_t stream);
    int k = 0;
    foreach (pieces[i]) begin
      int length = int'(pieces[i][95:64]);
      if (pieces[i][127:124] == 4'(D_DATA))
        for (int j = 0; j < length && k + j < stream.size(); j++)
        env.host.sw_write(pieces[i][63:0] + longint'(j), stream[k+j]);
      k += length;
    end
  endfunction

  function void place_pages(longint unsigned pages[$], int offset, bytes_t stream);
    int k = 0;
    foreach (pages[i])
    for (int j = i == 0 ? offset : 0; j < 4096 && k < stream.size(); j++)
    env.host.sw_write(pages[i] + longint'(j), stream[k++]);
  endfunction

  function baddr_t place_buffer(bytes_t stream);
    baddr_t addr = pi_buf_next + baddr_t'($urandom_range(31));
    pi_buf_next = (addr + baddr_t'(stream.size()) + 64) & ~32'd63;
    foreach (stream[i]) env.bufm.sw_write(longint'(addr) + longint'(i), stream[i]);
    return addr;
  endfunction

  // commands

  function logic [511:0] io_sqe(logic [7:0] opcode, int nsid, desc_t dptr, int psdt, int blocks,
                                int unsigned cdw12 = 0, int unsigned ilbrt = 0,
                                int unsigned cdw15 = 0);
    int cid = new_cid();
    logic [511:0] s = sqe(
        opcode, cid, nsid, dptr[63:0], dptr[127:64], 32'(cid % 4096 * 64), 0, (blocks - 1) | cdw12, psdt
    );
    s[479:448] = ilbrt;
    s[511:480] = cdw15;
    return s;
  endfunction

  function void issue(int func, int sqid, logic [511:0] s, status_t want, string what);
    env.sw.post(func, sqid, s);
    pend_func.push_back(func);
    pend_sqid.push_back(sqid);
    pend_cid.push_back(int'(s[31:16]));
    pend_want.push_back(want);
    pend_what.push_back(what);
  endfunction

  // every I/O SQ here completes on the CQ with its own QID
  task automatic settle(int limit = 400000);
    tb_cqe e;
    foreach (pend_cid[i]) begin
      wait_cqe(pend_func[i], pend_sqid[i], pend_sqid[i], pend_cid[i], e, limit);
      if (e == null) break;
      check(e.status == pend_want[i], $sformatf(
            "%s: cid %0d completed with status 0x%04h, expected 0x%04h",
            pend_what[i],
            pend_cid[i],
            e.status,
            pend_want[i]
            ));
    end
    pend_func.delete();
    pend_sqid.delete();
    pend_cid.delete();
    pend_want.delete();
    pend_what.delete();
  endtask

  // a read or write of 512-byte blocks whose host data the SGL pieces describe
  function void sgl_issue(bit write, desc_t pieces[$], int per_segment[$], int blocks,
                          status_t want, string what, int func = 0, int parts = 1);
    bytes_t stream;
    desc_t sgl1 = chain(pieces, per_segment);
    logic [511:0] s = io_sqe(write ? 8'h01 : 8'h02, 1, sgl1, 1, blocks);
    if (write) begin
      random_bytes(512 * blocks, stream);
      place_pieces(pieces, stream);
    end
    split(s, parts, 512 * blocks / parts);
    issue(func, 1, s, want, what);
  endfunction

  // the back end moves the command's data in equal parts, one transfer after another
  function void split(logic [511:0] s, int parts, int stride);
    if (parts < 2) return;
    env.be.parts[int'(s[31:16])] = parts;
    env.be.part_stride[int'(s[31:16])] = stride;
  endfunction

  function void sgl_data(bit write, int lengths[$], int per_segment[$], string what);
    desc_t pieces[$];
    int total = 0;
    foreach (lengths[i]) total += lengths[i];
    pieces_of(lengths, pieces);
    sgl_issue(write, pieces, per_segment, total / 512, STATUS_OK, what);
  endfunction

  function desc_t loop_sgl();
    longint unsigned addr = seg_alloc(3);
    put_desc(addr, desc(frag_alloc(1), 0, D_DATA));
    put_desc(addr + 16, desc(frag_alloc(1), 0, D_DATA));
    put_desc(addr + 32, desc(addr, 48, D_SEGMENT));
    return desc(addr, 48, D_SEGMENT);
  endfunction

  function status_t generic(logic [7:0] sc);
    return mk_status(SCT_GENERIC, sc);
  endfunction

  function status_t media(logic [7:0] sc);
    return mk_status(SCT_MEDIA, sc);
  endfunction

  function int dispatched(int func, int from);
    int n = 0;
    for (int i = from; i < env.be.cmd_log.size(); i++)
      if (env.be.cmd_log[i].kind == CM_CMD && int'(env.be.cmd_log[i].func) == func) n++;
    return n;
  endfunction

  // function resources split evenly, 16 queues and 16 vectors each at most
  task automatic split_functions(int count);
    ctl_rc_e rc;
    int queues = NUM_IOQ / count < 16 ? NUM_IOQ / count : 16;
    int vectors = NUM_VEC / count < 16 ? NUM_VEC / count : 16;
    for (int f = 0; f < count; f++) begin
      longint unsigned arg = longint'(queues * f) | longint'(queues) << 16 |
          longint'(vectors * f) << 32 | longint'(vectors) << 48;
      env.fw.ctl(CTL_FUNC_RES, f, 0, arg, 64'd0, rc);
      check(rc == CR_OK, $sformatf("function %0d resources answered %s", f, rc.name()));
    end
  endtask

  // SGL tests

  task automatic t_sgl();
    desc_t pieces[$];
    int per_segment[$];
    int lengths[$];
    tb_cqe e;
    int logged;
    int bad;
    bring_up(0);

    // one data block at an odd address, and one spanning pages
    for (int w = 0; w < 2; w++) begin
      bit write = w == 1;
      sgl_data(write, '{4096}, '{}, "one data block");
      sgl_data(write, '{9216}, '{}, "one data block over three pages");
      // three segments, the last reached by a Last Segment descriptor, of odd lengths
      sgl_data(write, '{1, 100, 3, 517, 255, 77, 583}, '{3, 2, 2}, "three segments");
      // a zero-length data block inside a segment
      sgl_data(write, '{700, 0, 324, 1, 1023}, '{5}, "zero-length data block");
      // many short blocks, each segment full, over 8 KB
      cut(8192, '{1, 2, 31, 33, 64, 5, 129, 17}, lengths);
      even_segments(lengths.size(), per_segment);
      sgl_data(write, lengths, per_segment, "short data blocks");
    end
    settle();

    // the data of one command moved by several transfers, each walking on from SGL1
    pieces_of('{1, 100, 3, 517, 255, 77, 583, 1024, 1536}, pieces);
    sgl_issue(1'b0, pieces, '{3, 2, 4}, 8, STATUS_OK, "three segments in four transfers", 0, 4);
    pieces_of('{1, 100, 3, 517, 255, 77, 583, 1024, 1536}, pieces);
    sgl_issue(1'b1, pieces, '{4, 5}, 8, STATUS_OK, "two segments in two transfers", 0, 2);

    // bit buckets on a read, one of them one byte long
    pieces_of('{100, 512, 1023}, pieces);
    pieces.insert(1, desc(0, 412, D_BUCKET));
    pieces.insert(3, desc(0, 1, D_BUCKET));
    sgl_issue(1'b0, pieces, '{5}, 4, STATUS_OK, "bit buckets on a read");
    pieces_of('{512}, pieces);
    pieces.push_front(desc(0, 1536, D_BUCKET));
    sgl_issue(1'b0, pieces, '{1, 1}, 4, STATUS_OK, "bit bucket at the start");
    pieces_of('{100, 512, 1023}, pieces);
    pieces.insert(1, desc(0, 412, D_BUCKET));
    pieces.insert(3, desc(0, 1, D_BUCKET));
    sgl_issue(1'b0, pieces, '{2, 3}, 4, STATUS_OK, "bit buckets in two transfers", 0, 2);

    // a bit bucket as SGL1 takes a whole read
    sgl_issue(1'b0, '{desc(0, 1024, D_BUCKET)}, '{}, 2, STATUS_OK, "bit bucket as SGL1");

    // a segment reached by a Segment descriptor may end without a link once the data is complete
    pieces_of('{1000, 24}, pieces);
    begin
      desc_t sgl1 = chain(pieces, '{2});
      sgl1[127:124] = 4'(D_SEGMENT);
      issue(0, 1, io_sqe(8'h02, 1, sgl1, 1, 2), STATUS_OK, "segment without a link");
    end

    // an SGL longer than the data: descriptors past the host data length are not used
    pieces_of('{1024, 512}, pieces);
    pieces.push_back(desc(0, 0, 4'hF));
    sgl_issue(1'b0, pieces, '{3}, 2, STATUS_OK, "SGL past the data length");
    pieces_of('{1024, 512}, pieces);
    sgl_issue(1'b1, pieces, '{2}, 2, STATUS_OK, "SGL past the data length");

    // fifteen Segment and Last Segment descriptors without data pass
    pieces.delete();
    per_segment.delete();
    repeat (14) begin
      pieces.push_back(desc(frag_alloc(1), 0, D_DATA));
      per_segment.push_back(1);
    end
    pieces.push_back(desc(frag_alloc(512), 512, D_DATA));
    per_segment.push_back(1);
    sgl_issue(1'b0, pieces, per_segment, 1, STATUS_OK, "fifteen segments without data");
    settle();

    // descriptor type and subtype
    sgl_issue(1'b0, '{desc(frag_alloc(4096), 4096, D_KEYED)}, '{}, 8, generic(SC_SGL_TYPE_INVALID),
              "keyed data block");
    pieces_of('{512, 512}, pieces);
    pieces[1][123:120] = 4'h1;
    sgl_issue(1'b0, pieces, '{2}, 2, generic(SC_SGL_TYPE_INVALID), "data block of offset subtype");
    pieces_of('{512, 512}, pieces);
    pieces[1][127:124] = 4'(D_TRANSPORT);
    sgl_issue(1'b1, pieces, '{2}, 2, generic(SC_SGL_TYPE_INVALID), "transport data block");
    pieces_of('{512}, pieces);
    pieces.push_front(desc(frag_alloc(16), 16, 4'hE));
    sgl_issue(1'b0, pieces, '{2}, 1, generic(SC_SGL_TYPE_INVALID), "reserved descriptor type");
    sgl_issue(1'b0, '{desc(seg_alloc(2), 32, D_LAST, 1)}, '{}, 1, generic(SC_SGL_TYPE_INVALID),
              "Last Segment descriptor of offset subtype");

    // a bit bucket where the direction forbids it
    pieces_of('{512, 512}, pieces);
    pieces.insert(1, desc(0, 512, D_BUCKET));
    sgl_issue(1'b1, pieces, '{3}, 3, generic(SC_SGL_TYPE_INVALID), "bit bucket on a write");

    // descriptors shorter than the command
    sgl_issue(1'b0, '{desc(frag_alloc(4000), 4000, D_DATA)}, '{}, 8, generic(SC_SGL_DATA_LEN_INVALID),
              "data block shorter than the command");
    pieces_of('{300, 211, 489}, pieces);
    sgl_issue(1'b1, pieces, '{1, 2}, 2, generic(SC_SGL_DATA_LEN_INVALID),
              "last segment shorter than the command");
    pieces_of('{512, 88}, pieces);
    pieces.insert(1, desc(0, 400, D_BUCKET));
    sgl_issue(1'b0, pieces, '{3}, 2, generic(SC_SGL_DATA_LEN_INVALID), "bit bucket read one byte short");

    sgl_issue(1'b0, '{desc(frag_alloc(1), 0, D_DATA)}, '{}, 1, generic(SC_SGL_DATA_LEN_INVALID),
              "zero-length data block as SGL1");
    pieces_of('{1000}, pieces);
    begin
      desc_t sgl1 = chain(pieces, '{1});
      sgl1[127:124] = 4'(D_SEGMENT);
      issue(0, 1, io_sqe(8'h01, 1, sgl1, 1, 2), generic(SC_SGL_DATA_LEN_INVALID),
            "segment without a link short of the command");
    end

    // segment descriptor rules
    pieces_of('{100, 412, 512}, pieces);
    pieces.insert(1, desc(seg_alloc(1), 16, D_SEGMENT));
    sgl_issue(1'b0, pieces, '{3, 1}, 2, generic(SC_SGL_SEGMENT_INVALID),
              "Segment descriptor not last in its segment");
    pieces_of('{100}, pieces);
    pieces.push_back(desc(seg_alloc(1), 16, D_SEGMENT));
    sgl_issue(1'b1, pieces, '{2}, 1, generic(SC_SGL_SEGMENT_INVALID), "Segment descriptor in a last segment");
    pieces_of('{100}, pieces);
    pieces.push_back(desc(seg_alloc(1), 16, D_LAST));
    sgl_issue(1'b0, pieces, '{2}, 1, generic(SC_SGL_SEGMENT_INVALID),
              "Last Segment descriptor in a last segment");
    sgl_issue(1'b0, '{desc(seg_alloc(3), 40, D_LAST)}, '{}, 1, generic(SC_SGL_SEGMENT_INVALID),
              "segment length not a multiple of 16");
    sgl_issue(1'b1, '{desc(seg_alloc(3), 0, D_SEGMENT)}, '{}, 1, generic(SC_SGL_SEGMENT_INVALID),
              "segment length zero");
    sgl_issue(1'b0, '{desc(seg_alloc(3) + 4, 32, D_LAST)}, '{}, 1, generic(SC_SGL_SEGMENT_INVALID),
              "segment address not 8-byte aligned");

    // sixteen Segment and Last Segment descriptors without data
    pieces.delete();
    per_segment.delete();
    repeat (15) begin
      pieces.push_back(desc(frag_alloc(1), 0, D_DATA));
      per_segment.push_back(1);
    end
    pieces.push_back(desc(frag_alloc(512), 512, D_DATA));
    per_segment.push_back(1);
    sgl_issue(1'b0, pieces, per_segment, 1, generic(SC_SGL_SEGMENT_INVALID), "sixteen segments without data");
    sgl_issue(1'b1, '{loop_sgl()}, '{}, 1, generic(SC_SGL_SEGMENT_INVALID), "segment linked to itself");

    settle();

    // host read error on the second segment
    pieces_of('{200, 312, 512}, pieces);
    begin
      desc_t sgl1 = chain(pieces, '{1, 2});
      logic [511:0] s = io_sqe(8'h02, 1, sgl1, 1, 2);
      env.host.add_error(chain_segs[1], 48, 1'b1, 1'b0);
      issue(0, 1, s, generic(SC_DATA_XFER_ERROR), "host read error on a segment");
    end
    settle();

    // SGL on an admin command that carries data never reaches firmware
    logged = env.fw.adm_log.size();
    bad = new_cid();
    pieces_of('{4096}, pieces);
    admin(0, sqe(8'h06, bad, 0, pieces[0][63:0], pieces[0][127:64], 32'h1, 0, 0, 1), e);
    if (e != null)
      check(e.status == generic(SC_INVALID_FIELD), $sformatf(
            "Identify with PSDT 01b completed with status 0x%04h", e.status));
    check(env.fw.adm_log.size() == logged, "admin command with PSDT 01b reached firmware");

    // the queue carries on
    sgl_data(1'b0, '{1536}, '{}, "data block after the errors");
    sgl_data(1'b1, '{1000, 536}, '{2}, "segment after the errors");
    settle();
    rw_and_wait(0, 1, 1, 1'b0, 0, 8);
    finish();
  endtask

  task automatic t_sgl_loop();
    ctl_rc_e rc;
    int busy;
    split_functions(2);
    bring_up(0);
    bring_up(1);
    env.host.list_lo = SEG_BASE;
    env.host.list_hi = FRAG_BASE;

    // the walk gives up after sixteen segments without data, in both directions
    issue(1, 1, io_sqe(8'h02, 1, loop_sgl(), 1, 1), generic(SC_SGL_SEGMENT_INVALID), "looping read");
    issue(1, 1, io_sqe(8'h01, 1, loop_sgl(), 1, 8), generic(SC_SGL_SEGMENT_INVALID), "looping write");
    settle();

    // function 1 is reset with looping walks and an SGL read in flight while function 0 moves data
    busy = env.be.cmd_log.size();
    repeat (4) env.sw.post(1, 1, io_sqe(8'h02, 1, loop_sgl(), 1, 4));
    begin
      int lengths[$];
      desc_t pieces[$];
      int per_segment[$];
      cut(8192, '{7, 300, 61}, lengths);
      pieces_of(lengths, pieces);
      even_segments(pieces.size(), per_segment);
      env.sw.post(1, 1, io_sqe(8'h02, 1, chain(pieces, per_segment), 1, 16));
    end
    for (int i = 0; i < 6; i++) begin
      longint unsigned pages[$];
      longint unsigned lists[$];
      pages_for(0, 16384, pages);
      lists.push_back(list_page());
      issue(0, 1, io_sqe(8'h00, 1, '0, 0, 1), STATUS_OK, "flush beside the reset");
      void'(post_rw(0, 1, i % 2 == 0, pages, 0, 32, lists));
    end
    while (dispatched(1, busy) < 5 && !tb_ocn_check_pkg::failed) @(posedge env.sys.clk);
    env.cycles(200);
    env.fw.ctl(CTL_FLR, 1, 0, 64'd0, 64'd0, rc);
    check(rc == CR_OK, $sformatf("FLR of function 1 answered %s", rc.name()));
    env.sw.remove_sq(1, 1);
    env.sw.remove_cq(1, 1);
    env.sw.remove_sq(1, 0);
    env.sw.remove_cq(1, 0);
    settle();
    env.wait_idle();

    // both functions work afterwards
    bring_up(1);
    issue(1, 1, io_sqe(8'h02, 1, loop_sgl(), 1, 1), generic(SC_SGL_SEGMENT_INVALID), "looping read after the reset");
    sgl_data(1'b0, '{1000, 24}, '{2}, "segment on function 0 after the reset");
    settle();
    rw_and_wait(0, 1, 1, 1'b1, 0, 8);
    check(env.host.list_peak[1] <= 4, $sformatf("%0d SGL segment reads outstanding for function 1, limit 4",
                                                env.host.list_peak[1]));
    finish();
  endtask

  // function 0 reads 64 KB at a time through PRP lists, function 1 reads 512
  // bytes at a time through SGLs of one-byte data blocks, and function 2
  // issues one Flush at a time; the data sets are reused once their command
  // has its CQE, so no host byte is expected twice at once
  task automatic t_sgl_fairness();
    int sets = 10;
    int depth = 8;
    int warmup = 5000;
    int window = 30000;
    int limit = env.host.latency + 600;
    longint unsigned prp1[10];
    longint unsigned prp2[10];
    desc_t sgl1[10];
    int prp_cid[10];
    int sgl_cid[10];
    int light_cid;
    longint light_next;
    longint light_cpl[$];
    longint base_prp, base_sgl, prp_bytes, sgl_bytes, bound;
    longint worst_cqe, worst_msix;
    longint unsigned msix_addr = MSIX_BASE + 16;
    longint unsigned cq_lo = cq_base(2, 1);

    split_functions(3);
    for (int f = 0; f < 3; f++) bring_up(f);
    for (int i = 0; i < sets; i++) begin
      longint unsigned pages[$];
      longint unsigned lists[$];
      int lengths[$];
      int per_segment[$];
      desc_t pieces[$];
      pages_for(0, 65536, pages);
      lists.push_back(list_page());
      make_prps(pages, 0, 65536, lists, prp1[i], prp2[i]);
      cut(512, '{1}, lengths);
      pieces_of(lengths, pieces);
      even_segments(pieces.size(), per_segment);
      sgl1[i] = chain(pieces, per_segment);
      prp_cid[i] = -1;
      sgl_cid[i] = -1;
    end
    env.wait_idle();
    env.host.count_lo = DATA_BASE;
    env.host.count_hi = FRAG_END;
    env.host.watch_func = 2;
    env.host.list_lo = SEG_BASE;
    env.host.list_hi = FRAG_BASE;

    light_cid = -1;
    light_next = 0;
    for (int cycle = 0; cycle < warmup + window && !tb_ocn_check_pkg::failed; cycle++) begin
      if (cycle % 16 == 0) begin
        int prp_busy = 0;
        int sgl_busy = 0;
        for (int i = 0; i < sets; i++) begin
          if (prp_cid[i] >= 0 && env.sw.find(0, 1, 1, prp_cid[i]) != null) prp_cid[i] = -1;
          if (sgl_cid[i] >= 0 && env.sw.find(1, 1, 1, sgl_cid[i]) != null) sgl_cid[i] = -1;
          prp_busy += int'(prp_cid[i] >= 0);
          sgl_busy += int'(sgl_cid[i] >= 0);
        end
        for (int i = 0; i < sets; i++) begin
          if (prp_cid[i] < 0 && prp_busy < depth) begin
            logic [511:0] q = io_sqe(8'h02, 1, {prp2[i], prp1[i]}, 0, 128);
            prp_cid[i] = int'(q[31:16]);
            env.sw.post(0, 1, q);
            prp_busy++;
          end
          if (sgl_cid[i] < 0 && sgl_busy < depth) begin
            logic [511:0] q = io_sqe(8'h02, 1, sgl1[i], 1, 1);
            sgl_cid[i] = int'(q[31:16]);
            env.sw.post(1, 1, q);
            sgl_busy++;
          end
        end

        // one light command at a time, its completion cycle taken while the tag is still its own
        if (light_cid >= 0 && env.sw.find(2, 1, 1, light_cid) != null) begin
          for (int i = env.be.cmd_log.size() - 1; i >= 0; i--)
            if (env.be.cmd_log[i].func == 2 && int'(env.be.cmd_log[i].sqe[31:16]) == light_cid) begin
              light_cpl.push_back(env.be.cpl_cycle[int'(env.be.cmd_log[i].tag)]);
              break;
            end
          light_cid  = -1;
          light_next = cycle + 1000;
        end
        if (light_cid < 0 && cycle >= light_next) begin
          logic [511:0] q = io_sqe(8'h00, 1, '0, 0, 1);
          light_cid = int'(q[31:16]);
          env.sw.post(2, 1, q);
        end
      end
      if (cycle == warmup) begin
        base_prp = env.host.data_bytes[0];
        base_sgl = env.host.data_bytes[1];
      end
      @(posedge env.sys.clk);
    end
    prp_bytes = env.host.data_bytes[0] - base_prp;
    sgl_bytes = env.host.data_bytes[1] - base_sgl;
    env.wait_idle(600000);

    // equal charges within one quantum and one chunk, less the charge trailing
    // each SGL transfer's chunk in translation and the host writes in flight
    bound = 256 * sgl_bytes - 4096 - 4096 - 4080 * depth - 64 * 512;
    $display("measure: sgl_fairness window=%0d prp_bytes=%0d sgl_bytes=%0d prp_share=%0.4f bound=%0d",
             window, prp_bytes, sgl_bytes, real'(prp_bytes) / real'(prp_bytes + sgl_bytes), bound);
    check(sgl_bytes > 0 && prp_bytes > 0, "a function moved no data in the measurement window");
    check(prp_bytes >= bound, $sformatf(
          "PRP function moved %0d bytes against %0d of the SGL function, below the bound of %0d",
          prp_bytes,
          sgl_bytes,
          bound
          ));

    // light function: completion message to CQE AW, and CQE B to MSI-X AW
    worst_cqe  = 0;
    worst_msix = 0;
    foreach (light_cpl[k]) begin
      longint cqe_aw = -1;
      longint msix_aw = -1;
      int cqe_seq = -1;
      foreach (env.host.watch_aw[seq])
      if (env.host.watch_addr[seq] >= cq_lo && env.host.watch_addr[seq] < cq_lo + 16 * 64 &&
          env.host.watch_aw[seq] >= light_cpl[k] && (cqe_aw < 0 || env.host.watch_aw[seq] < cqe_aw)) begin
        cqe_aw  = env.host.watch_aw[seq];
        cqe_seq = seq;
      end
      if (cqe_seq < 0 || !env.host.watch_b.exists(cqe_seq)) begin
        tb_fail($sformatf("no CQE write response for light command %0d", k));
        break;
      end
      foreach (env.host.watch_aw[seq])
      if (env.host.watch_addr[seq] == msix_addr && env.host.watch_aw[seq] >= env.host.watch_b[cqe_seq] &&
          (msix_aw < 0 || env.host.watch_aw[seq] < msix_aw))
        msix_aw = env.host.watch_aw[seq];
      if (msix_aw < 0) begin
        tb_fail($sformatf("no MSI-X write for light command %0d", k));
        break;
      end
      if (cqe_aw - light_cpl[k] > worst_cqe) worst_cqe = cqe_aw - light_cpl[k];
      if (msix_aw - env.host.watch_b[cqe_seq] > worst_msix) worst_msix = msix_aw - env.host.watch_b[cqe_seq];
    end
    $display("measure: light_completion samples=%0d cqe_cycles=%0d msix_cycles=%0d limit=%0d",
             light_cpl.size(), worst_cqe, worst_msix, limit);
    // list read limits of the host port
    $display("measure: sgl_list_reads peak_function=%0d peak_total=%0d", env.host.list_peak[1],
             env.host.list_total_peak);
    check(env.host.list_peak[1] <= 4, $sformatf("%0d SGL segment reads outstanding for one function, limit 4",
                                                env.host.list_peak[1]));
    check(light_cpl.size() >= 10, $sformatf("only %0d light commands completed", light_cpl.size()));
    check(worst_cqe <= limit, $sformatf("light CQE AW %0d cycles after its completion, limit %0d",
                                        worst_cqe, limit));
    check(worst_msix <= limit, $sformatf("light MSI-X AW %0d cycles after the CQE response, limit %0d",
                                         worst_msix, limit));
    sgl_burst_charge();
    finish();
  endtask

  // The same PRP reads against 16 KB SGL reads of 128-byte data blocks, each
  // inside one 512-byte block, so every burst of the SGL function is charged
  // 256 bytes for 128 of data. The PRP function gets 4 times the SGL
  // function's quantum. At equal weights the SGL function cannot use its
  // share, since its walks give it only about 5 bytes a cycle, and a wrong
  // charge would not show.
  task automatic sgl_burst_charge();
    int sets = 10;
    int depth = 8;
    int warmup = 5000;
    int window = 30000;
    longint unsigned prp1[10];
    longint unsigned prp2[10];
    desc_t sgl1[10];
    int prp_cid[10];
    int sgl_cid[10];
    longint base_prp, base_sgl, prp_bytes, sgl_bytes, bound;
    longint unsigned block = (frag_next + 64'h1FF) & ~64'h1FF;
    ctl_rc_e rc;

    for (int i = 0; i < sets; i++) begin
      longint unsigned pages[$];
      longint unsigned lists[$];
      int per_segment[$];
      desc_t pieces[$];
      pages_for(0, 65536, pages);
      lists.push_back(list_page());
      make_prps(pages, 0, 65536, lists, prp1[i], prp2[i]);
      for (int k = 0; k < 128; k++) begin
        pieces.push_back(desc(block + longint'($urandom_range(384)), 128, D_DATA));
        block += 64'h400;
      end
      even_segments(pieces.size(), per_segment);
      sgl1[i] = chain(pieces, per_segment);
      prp_cid[i] = -1;
      sgl_cid[i] = -1;
    end
    frag_next = block;
    env.fw.ctl(CTL_DMA_WEIGHT, 0, 0, 64'd16384, 64'd0, rc);
    check(rc == CR_OK, $sformatf("DMA weight of function 0 answered %s", rc.name()));
    env.wait_idle();

    for (int cycle = 0; cycle < warmup + window && !tb_ocn_check_pkg::failed; cycle++) begin
      if (cycle % 16 == 0) begin
        int prp_busy = 0;
        int sgl_busy = 0;
        for (int i = 0; i < sets; i++) begin
          if (prp_cid[i] >= 0 && env.sw.find(0, 1, 1, prp_cid[i]) != null) prp_cid[i] = -1;
          if (sgl_cid[i] >= 0 && env.sw.find(1, 1, 1, sgl_cid[i]) != null) sgl_cid[i] = -1;
          prp_busy += int'(prp_cid[i] >= 0);
          sgl_busy += int'(sgl_cid[i] >= 0);
        end
        for (int i = 0; i < sets; i++) begin
          if (prp_cid[i] < 0 && prp_busy < depth) begin
            logic [511:0] q = io_sqe(8'h02, 1, {prp2[i], prp1[i]}, 0, 128);
            prp_cid[i] = int'(q[31:16]);
            env.sw.post(0, 1, q);
            prp_busy++;
          end
          if (sgl_cid[i] < 0 && sgl_busy < depth) begin
            logic [511:0] q = io_sqe(8'h02, 1, sgl1[i], 1, 32);
            sgl_cid[i] = int'(q[31:16]);
            env.sw.post(1, 1, q);
            sgl_busy++;
          end
        end
      end
      if (cycle == warmup) begin
        base_prp = env.host.data_bytes[0];
        base_sgl = env.host.data_bytes[1];
      end
      @(posedge env.sys.clk);
    end
    prp_bytes = env.host.data_bytes[0] - base_prp;
    sgl_bytes = env.host.data_bytes[1] - base_sgl;
    env.wait_idle(600000);
    env.fw.ctl(CTL_DMA_WEIGHT, 0, 0, 64'd4096, 64'd0, rc);
    check(rc == CR_OK, $sformatf("DMA weight of function 0 answered %s", rc.name()));

    // The SGL function is charged at least twice its bytes, less the charge
    // trailing its chunks in translation. Per quantum the two charges differ
    // by at most one round, a quantum and a chunk of each, and 32 KB is
    // taken off for host writes in flight at the window's edges.
    bound = 4 * (2 * sgl_bytes - 4096 - 4096 - 4080 * depth) - 16384 - 4096 - 64 * 512;
    $display("measure: sgl_burst_charge window=%0d prp_bytes=%0d sgl_bytes=%0d prp_share=%0.4f bound=%0d",
             window, prp_bytes, sgl_bytes, real'(prp_bytes) / real'(prp_bytes + sgl_bytes), bound);
    check(prp_bytes >= bound, $sformatf(
          "PRP function moved %0d bytes against %0d of the 128-byte SGL function, below the bound of %0d",
          prp_bytes,
          sgl_bytes,
          bound
          ));
    check(16 * sgl_bytes >= prp_bytes, $sformatf(
          "the 128-byte SGL function moved only %0d bytes against %0d, too few to show its charge",
          sgl_bytes,
          prp_bytes
          ));
  endtask

  // PI tests

  // blocks of random data, each followed by its protection information when tuple is set
  function void pi_stream(int blocks, int size, bit tuple, int pi_type, int unsigned ilbrt,
                          logic [15:0] apptag, output bytes_t stream);
    bit [32767:0] words;
    stream.delete();
    for (int k = 0; k < blocks; k++) begin
      words = '0;
      for (int i = 0; i < size; i++) begin
        byte unsigned value = 8'($urandom);
        words[8*i+:8] = value;
        stream.push_back(value);
      end
      if (tuple) begin
        logic [15:0] guard = 16'(ocn_model_crc16_words(words, size));
        logic [31:0] reftag = pi_type == 3 ? ilbrt : ilbrt + k;
        stream.push_back(guard[15:8]);
        stream.push_back(guard[7:0]);
        stream.push_back(apptag[15:8]);
        stream.push_back(apptag[7:0]);
        for (int i = 3; i >= 0; i--) stream.push_back(reftag[8*i+:8]);
      end
    end
  endfunction

  // flips the low bit of one field of block k
  function void spoil(ref bytes_t stream, input int size, input int k, input int field);
    int at = k * (size + 8) + size + (field == F_GUARD ? 1 : field == F_APPTAG ? 3 : 7);
    stream[at] = stream[at] ^ 8'h01;
  endfunction

  function void set_tags(ref bytes_t stream, input int size, input int k, input logic [15:0] apptag,
                         input logic [31:0] reftag);
    int at = k * (size + 8) + size + 2;
    stream[at] = apptag[15:8];
    stream[at+1] = apptag[7:0];
    for (int i = 0; i < 4; i++) stream[at+2+i] = reftag[8*(3-i)+:8];
  endfunction

  // one read or write on a PI namespace; stream is the host data of a write or
  // the buffer contents of a read
  function void pi_issue(bit write, int nsid, int size, int blocks, int unsigned cdw12,
                         int unsigned ilbrt, int unsigned cdw15, int layout, bytes_t stream,
                         status_t want, string what, int parts = 1);
    bit pract = cdw12[29];
    int host_len = blocks * (size + (pract ? 0 : 8));
    desc_t dptr;
    int psdt = 0;
    logic [511:0] s;
    if (layout == L_PRP || layout == L_PRP_SPAN) begin
      longint unsigned pages[$];
      longint unsigned lists[$];
      longint unsigned prp1;
      longint unsigned prp2;
      int offset = layout == L_PRP ? 0 : 32'h104;
      pages_for(offset, host_len, pages);
      lists.push_back(list_page());
      make_prps(pages, offset, host_len, lists, prp1, prp2);
      dptr = {prp2, prp1};
      if (write) place_pages(pages, offset, stream);
    end else begin
      int lengths[$];
      int per_segment[$];
      desc_t pieces[$];
      if (layout == L_SGL) cut(host_len, '{host_len / 3 + 1}, lengths);
      else cut(host_len, '{1, 13, 7, 29, 3, 64}, lengths);
      pieces_of(lengths, pieces);
      even_segments(pieces.size(), per_segment);
      dptr = chain(pieces, per_segment);
      psdt = 1;
      if (write) place_pieces(pieces, stream);
    end
    s = io_sqe(write ? 8'h01 : 8'h02, nsid, dptr, psdt, blocks, cdw12, ilbrt, cdw15);
    if (!write) env.be.buf_at[int'(s[31:16])] = place_buffer(stream);
    // the buffer holds every block with its 8 bytes in every mode
    split(s, parts, blocks / parts * (size + 8));
    issue(0, 1, s, want, what);
  endfunction

  // a command whose data carries correct protection information, with one field of one block spoiled when field >= 0
  function void pi_case(bit write, int nsid, int size, int pi_type, int blocks, int unsigned cdw12,
                        int layout, status_t want, string what, int field = -1, int block = 0,
                        int unsigned cdw15 = 32'hFFFF_5A5A, int parts = 1);
    bytes_t stream;
    int unsigned ilbrt = $urandom;
    bit tuple = !(write && cdw12[29]);
    pi_stream(blocks, size, tuple, pi_type, ilbrt, cdw15[15:0], stream);
    if (field >= 0) spoil(stream, size, block, field);
    pi_issue(write, nsid, size, blocks, cdw12, ilbrt, cdw15, layout, stream, want, what, parts);
  endfunction

  task automatic pi_format(int nsidx, bit blk4k, int pi_type);
    ctl_rc_e rc;
    env.fw.ctl(CTL_NS_FORMAT, 0, nsidx, NSZE, 64'd1 | longint'(blk4k) << 1 | longint'(pi_type) << 2 | 64'd1 << 4,
               rc);
    check(rc == CR_OK, $sformatf("PI format of nsidx %0d answered %s", nsidx, rc.name()));
    env.fw.ctl(CTL_NS_ATTACH, 0, nsidx, 64'd1, 64'd0, rc);
    check(rc == CR_OK, $sformatf("attach of nsidx %0d answered %s", nsidx, rc.name()));
  endtask

  task automatic t_pi_formats();
    status_t guard_err = media(SC_GUARD_CHECK);
    status_t apptag_err = media(SC_APPTAG_CHECK);
    status_t reftag_err = media(SC_REFTAG_CHECK);
    bring_up(0);
    // NSID 2 to 7: 512 and 4096 byte blocks, PI types 1 to 3
    for (int n = 0; n < 6; n++) pi_format(n + 1, n >= 3, n % 3 + 1);

    // every type and block size, PRACT 0 and 1, both directions, each with and without a page split
    for (int n = 0; n < 6; n++) begin
      int size = n >= 3 ? 4096 : 512;
      int pi_type = n % 3 + 1;
      int blocks = n >= 3 ? 2 : 5;
      string name = $sformatf("type %0d, %0d-byte blocks", pi_type, size);
      pi_case(1'b1, n + 2, size, pi_type, blocks, PRACT | PRCHK_ALL, L_PRP, STATUS_OK, {name, ", insert"});
      pi_case(1'b0, n + 2, size, pi_type, blocks, PRACT | PRCHK_ALL, L_PRP, STATUS_OK, {name, ", check and strip"});
      pi_case(1'b1, n + 2, size, pi_type, blocks, PRCHK_ALL, L_PRP, STATUS_OK, {name, ", write carried"});
      pi_case(1'b0, n + 2, size, pi_type, blocks, PRCHK_ALL, L_PRP, STATUS_OK, {name, ", read carried"});
      pi_case(1'b1, n + 2, size, pi_type, blocks, PRACT | PRCHK_ALL, L_PRP_SPAN, STATUS_OK,
              {name, ", insert over a page"});
      pi_case(1'b0, n + 2, size, pi_type, blocks, PRACT | PRCHK_ALL, L_PRP_SPAN, STATUS_OK,
              {name, ", strip over a page"});
      pi_case(1'b1, n + 2, size, pi_type, blocks, PRCHK_ALL, L_PRP_SPAN, STATUS_OK,
              {name, ", write carried over a page"});
      pi_case(1'b0, n + 2, size, pi_type, blocks, PRCHK_ALL, L_PRP_SPAN, STATUS_OK,
              {name, ", read carried over a page"});
    end
    settle();

    // fragmented SGLs, so chunks end at 16 bursts inside a block
    for (int n = 0; n < 6; n += 3) begin
      int size = n >= 3 ? 4096 : 512;
      int blocks = n >= 3 ? 2 : 4;
      pi_case(1'b1, n + 2, size, 1, blocks, PRACT | PRCHK_ALL, L_SGL_FRAG, STATUS_OK, "fragmented insert");
      pi_case(1'b0, n + 2, size, 1, blocks, PRACT | PRCHK_ALL, L_SGL_FRAG, STATUS_OK, "fragmented strip");
      pi_case(1'b1, n + 2, size, 1, blocks, PRCHK_ALL, L_SGL_FRAG, STATUS_OK, "fragmented write carried");
      pi_case(1'b0, n + 2, size, 1, blocks, PRCHK_ALL, L_SGL_FRAG, STATUS_OK, "fragmented read carried");
      pi_case(1'b0, n + 2, size, 1, blocks, PRCHK_ALL, L_SGL_FRAG, guard_err, "fragmented guard error", F_GUARD,
              blocks - 1);
      pi_case(1'b1, n + 2, size, 1, blocks, PRCHK_ALL, L_SGL, reftag_err, "SGL reference tag error", F_REFTAG, 1);
    end
    settle();

    // several transfers per command: the block index counts from the start of the command
    pi_case(1'b0, 2, 512, 1, 8, PRACT | PRCHK_ALL, L_PRP, STATUS_OK, "strip in four transfers", -1, 0,
            32'hFFFF_5A5A, 4);
    pi_case(1'b1, 6, 4096, 2, 4, PRACT, L_PRP_SPAN, STATUS_OK, "insert in two transfers", -1, 0, 32'hFFFF_5A5A,
            2);
    pi_case(1'b0, 2, 512, 1, 6, PRCHK_ALL, L_SGL_FRAG, STATUS_OK, "fragmented read in three transfers", -1, 0,
            32'hFFFF_5A5A, 3);
    pi_case(1'b1, 2, 512, 1, 6, PRCHK_ALL, L_PRP, reftag_err, "reference tag error in the third transfer",
            F_REFTAG, 4, 32'hFFFF_5A5A, 3);
    pi_case(1'b0, 3, 512, 2, 4, PRACT | PRCHK_ALL, L_SGL, guard_err, "guard error in the first of two transfers",
            F_GUARD, 1, 32'hFFFF_5A5A, 2);
    settle();

    // each PRCHK bit alone, against each spoiled field, on B2H with PRACT set
    for (int bit_index = 0; bit_index < 3; bit_index++)
      for (int field = 0; field < 3; field++) begin
        int unsigned prchk = 1 << (28 - bit_index);
        bit hit = (bit_index == 0 && field == F_GUARD) || (bit_index == 1 && field == F_APPTAG) ||
            (bit_index == 2 && field == F_REFTAG);
        status_t want = !hit ? STATUS_OK : field == F_GUARD ? guard_err : field == F_APPTAG ? apptag_err : reftag_err;
        pi_case(1'b0, 2, 512, 1, 3, PRACT | prchk, L_PRP, want,
                $sformatf("PRCHK 0x%0h with field %0d spoiled", prchk >> 26, field), field, 1);
      end

    // injected errors in each direction, PRACT clear
    for (int w = 0; w < 2; w++) begin
      pi_case(w == 1, 3, 512, 2, 4, PRCHK_ALL, L_PRP, guard_err, "guard error", F_GUARD, 2);
      pi_case(w == 1, 3, 512, 2, 4, PRCHK_ALL, L_PRP, apptag_err, "application tag error", F_APPTAG, 0);
      pi_case(w == 1, 3, 512, 2, 4, PRCHK_ALL, L_PRP, reftag_err, "reference tag error", F_REFTAG, 3);
      pi_case(w == 1, 6, 4096, 2, 2, PRCHK_ALL, L_PRP_SPAN, guard_err, "guard error over a page", F_GUARD, 1);
    end
    settle();

    // application tag mask: only the bits under LBATM are compared
    begin
      bytes_t stream;
      pi_stream(2, 512, 1'b1, 1, 32'h100, 16'h12FF, stream);
      pi_issue(1'b0, 2, 512, 2, PRACT | PRCHK_ALL, 32'h100, 32'hFF00_1234, L_PRP, stream, STATUS_OK,
               "application tag outside LBATM");
      pi_stream(2, 512, 1'b1, 1, 32'h100, 16'h12FF, stream);
      pi_issue(1'b0, 2, 512, 2, PRACT | PRCHK_ALL, 32'h100, 32'hFFF0_1234, L_PRP, stream, apptag_err,
               "application tag under LBATM");

      // reference tags count on past 2^32
      pi_stream(4, 512, 1'b1, 1, 32'hFFFF_FFFE, 16'h5A5A, stream);
      pi_issue(1'b0, 2, 512, 4, PRACT | PRCHK_ALL, 32'hFFFF_FFFE, 32'hFFFF_5A5A, L_PRP, stream, STATUS_OK,
               "reference tag wrap");
      pi_case(1'b1, 2, 512, 1, 4, PRACT, L_PRP, STATUS_OK, "insert with PRCHK clear");

      // escape values: application tag FFFFh turns checks off for types 1 and 2
      pi_stream(3, 512, 1'b1, 1, 32'h40, 16'h5A5A, stream);
      set_tags(stream, 512, 1, 16'hFFFF, 32'h1234_5678);
      spoil(stream, 512, 1, F_GUARD);
      pi_issue(1'b0, 2, 512, 3, PRACT | PRCHK_ALL, 32'h40, 32'hFFFF_5A5A, L_PRP, stream, STATUS_OK,
               "type 1 escape");
      pi_stream(3, 512, 1'b1, 2, 32'h40, 16'h5A5A, stream);
      set_tags(stream, 512, 2, 16'hFFFF, 32'h0);
      spoil(stream, 512, 2, F_GUARD);
      pi_issue(1'b1, 3, 512, 3, PRCHK_ALL, 32'h40, 32'hFFFF_5A5A, L_PRP, stream, STATUS_OK, "type 2 escape");

      // type 3 needs both escape values, and its reference tag is not compared
      pi_stream(3, 512, 1'b1, 3, 32'h40, 16'h5A5A, stream);
      set_tags(stream, 512, 1, 16'hFFFF, 32'hFFFF_FFFF);
      spoil(stream, 512, 1, F_GUARD);
      pi_issue(1'b0, 4, 512, 3, PRACT | PRCHK_ALL, 32'h40, 32'hFFFF_5A5A, L_PRP, stream, STATUS_OK,
               "type 3 escape");
      pi_stream(3, 512, 1'b1, 3, 32'h40, 16'h5A5A, stream);
      set_tags(stream, 512, 1, 16'hFFFF, 32'h40);
      spoil(stream, 512, 1, F_GUARD);
      pi_issue(1'b0, 4, 512, 3, PRACT | PRCHK_ALL, 32'h40, 32'hFFFF_5A5A, L_PRP, stream, guard_err,
               "type 3 application tag escape alone");
      pi_case(1'b0, 4, 512, 3, 3, PRACT | PRCHK_ALL, L_PRP, STATUS_OK, "type 3 reference tag not compared",
              F_REFTAG, 0);
      pi_case(1'b1, 7, 4096, 3, 2, PRCHK_ALL, L_PRP, STATUS_OK, "type 3 reference tag not compared", F_REFTAG, 1);

      // the first failing block decides, and within a block guard before application tag before reference tag
      pi_stream(4, 512, 1'b1, 1, 32'h80, 16'h5A5A, stream);
      spoil(stream, 512, 1, F_REFTAG);
      spoil(stream, 512, 2, F_GUARD);
      pi_issue(1'b0, 2, 512, 4, PRACT | PRCHK_ALL, 32'h80, 32'hFFFF_5A5A, L_PRP, stream, reftag_err,
               "earlier block first");
      pi_stream(4, 512, 1'b1, 1, 32'h80, 16'h5A5A, stream);
      spoil(stream, 512, 2, F_APPTAG);
      spoil(stream, 512, 2, F_GUARD);
      spoil(stream, 512, 2, F_REFTAG);
      pi_issue(1'b1, 2, 512, 4, PRCHK_ALL, 32'h80, 32'hFFFF_5A5A, L_PRP, stream, guard_err, "guard first");
      pi_stream(4, 512, 1'b1, 1, 32'h80, 16'h5A5A, stream);
      spoil(stream, 512, 3, F_REFTAG);
      spoil(stream, 512, 3, F_APPTAG);
      pi_issue(1'b0, 2, 512, 4, PRCHK_ALL, 32'h80, 32'hFFFF_5A5A, L_PRP, stream, apptag_err,
               "application tag before reference tag");
    end
    settle();

    // metadata without PI travels with the data, and the queue carries on
    begin
      ctl_rc_e rc;
      env.fw.ctl(CTL_NS_FORMAT, 0, 7, NSZE, 64'h11, rc);
      check(rc == CR_OK, $sformatf("metadata format answered %s", rc.name()));
      env.fw.ctl(CTL_NS_ATTACH, 0, 7, 64'd1, 64'd0, rc);
      pi_case(1'b1, 8, 512, 0, 3, 0, L_PRP_SPAN, STATUS_OK, "extended metadata write");
      pi_case(1'b0, 8, 512, 0, 3, 0, L_PRP_SPAN, STATUS_OK, "extended metadata read");
    end
    settle();
    rw_and_wait(0, 1, 1, 1'b0, 0, 8);
    finish();
  endtask

  // the lean build refuses SGLs and PI formats, and the default build takes them
  task automatic t_sgl_pi_switches();
    ctl_rc_e rc;
    bring_up(0);
    sgl_issue(1'b0, '{desc(frag_alloc(1024), 1024, D_DATA)}, '{}, 2,
              sgl_en ? STATUS_OK : generic(SC_INVALID_FIELD), "SGL read");
    settle();
    env.fw.ctl(CTL_NS_FORMAT, 0, 1, NSZE, 64'h15, rc);
    check(rc == (pi_en ? CR_OK : CR_INVALID), $sformatf("PI format answered %s with PI_EN %0d", rc.name(), pi_en));
    env.fw.ctl(CTL_NS_FORMAT, 0, 2, NSZE, 64'h11, rc);
    check(rc == CR_OK, $sformatf("metadata format without PI answered %s", rc.name()));
    rw_and_wait(0, 1, 1, 1'b0, 32'h200, 8);
    rw_and_wait(0, 1, 1, 1'b1, 32'h200, 8);
    finish();
  endtask

endclass
