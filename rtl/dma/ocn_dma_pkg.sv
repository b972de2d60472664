package ocn_dma_pkg;

  import ocn_pkg::*;

  // chunk ids: bit 4 is the direction, so each direction owns sixteen
  localparam int DIR_IDS = 16;

  // Chunk ids in use per direction, in proportion to the slots that bound the
  // pipe (16 at the default 64 write and 80 data read slots). More ids only
  // queue more chunks ahead of the slots, and chunks that wait for a list read
  // are overtaken there, so the byte shares seen at the host drift from the
  // weights over a window.
  localparam int MIN_IDS = 4;
  localparam int FULL_WR_SLOTS = 64;
  localparam int FULL_DATA_RD_SLOTS = 80;

  function automatic int scaled_ids(int slots, int full_slots);
    int ids;
    ids = DIR_IDS * slots / full_slots;
    if (ids < MIN_IDS) return MIN_IDS;
    if (ids > DIR_IDS) return DIR_IDS;
    return ids;
  endfunction

  localparam int H2B_IDS = scaled_ids(DATA_RD_SLOTS, FULL_DATA_RD_SLOTS);
  localparam int B2H_IDS = scaled_ids(HOST_WR_SLOTS, FULL_WR_SLOTS);
  localparam int LID_W = CHUNK_ID_W - 1;

  function automatic int min_of(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max_of(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int dir_ids(dir_e dir);
    return (dir == DIR_B2H) ? B2H_IDS : H2B_IDS;
  endfunction

  function automatic int id_index_width(int ids);
    return (ids > 1) ? $clog2(ids) : 1;
  endfunction

  // segment queues: 3 segments per PRP chunk at 4 KB pages for every id in
  // use, and two SGL chunks of 16 bursts so that the next chunk is queued
  // while the front splits one
  localparam int PRP_CHUNK_SEGS = 3;
  localparam int SGL_CHUNK_SEGS = 16;
  localparam int SGL_SEG_DEPTH = 2 * SGL_CHUNK_SEGS;

  function automatic int prp_seg_depth(dir_e dir);
    return PRP_CHUNK_SEGS * dir_ids(dir);
  endfunction

  // h2b reads: the data read slots plus the 9 reads queued on the way to the
  // pack stage, capped where 24 KB in flight binds first
  localparam int H2B_RDINFO_DEPTH = min_of(DATA_RD_SLOTS + 9, 64);
  localparam int H2B_JOB_DEPTH = max_of(min_of(DATA_RD_SLOTS, 32), 4);
  localparam int H2B_TRACK_DEPTH = 16;

  // b2h writes: the data client's cap at the host write port plus 8 chunk
  // ends and discards
  localparam int DATA_WR_CAP = 56;
  localparam int B2H_TRACK_DEPTH = min_of(HOST_WR_SLOTS, DATA_WR_CAP) + 8;
  localparam int BYTES_W = 10;
  localparam int CHARGE_W = 14;
  localparam int DEFICIT_W = 26;
  localparam int QUANTUM_W = 24;
  localparam int MIN_BURST_CHARGE = 256;

  typedef logic [LID_W-1:0] lid_t;
  typedef logic [BYTES_W-1:0] bytes_t;
  typedef logic [QUANTUM_W-1:0] quantum_t;

  // hardware error recorded for a transfer
  typedef enum logic [2:0] {
    EK_NONE = 3'd0,
    EK_XFER = 3'd1,
    EK_INTERNAL = 3'd2,
    EK_GUARD = 3'd3,
    EK_APPTAG = 3'd4,
    EK_REFTAG = 3'd5
  } err_kind_e;

  // queued transfer
  typedef struct packed {
    xlen_t  offset;
    xlen_t  remain;
    baddr_t buf_addr;
    func_t  func;
    logic   started;
    logic   pi_en;
    logic   pi_strip;
    logic   blk_4k;
    clen_t  rest;
    clen_t  pos;
  } desc_t;

  // chunk as the pipes see it
  typedef struct packed {
    tag_t   tag;
    func_t  func;
    baddr_t buf_addr;
    clen_t  host_len;
    clen_t  buf_len;
    logic   xfer_last;
    logic   pi_en;
    clen_t  refund;
  } dchunk_t;

  // chunk as it was cut, kept until its translation ends
  typedef struct packed {
    desc_t desc;
    clen_t length;
  } snap_t;

  // chunk cut by a scheduler, before the context lookup
  typedef struct packed {
    chunk_id_t id;
    tag_t tag;
    func_t func;
    xlen_t offset;
    clen_t length;
    xlen_t end_offset;
    logic first;
    logic last;
    logic resume;
  } cut_t;

  // end of a transfer without data, in order behind its chunks
  typedef struct packed {
    tag_t tag;
    func_t func;
    xdone_code_e code;
  } term_t;

  // what a chunk's end reports
  typedef struct packed {
    tag_t tag;
    func_t func;
    logic xfer_last;
    xdone_code_e code;
    logic err;
    status_t status;
  } cend_t;

  // host burst from the front of a pipe
  typedef struct packed {
    haddr_t addr;
    bytes_t bytes;
    logic   skip;
    logic   marker;
    logic   chunk_end;
    cend_t  info;
  } burst_t;

  // bytes expected from one read burst, or made up when fill is set
  typedef struct packed {
    logic [4:0] lane;
    bytes_t bytes;
    logic fill;
    logic chunk_end;
    logic err;
    status_t status;
    logic term;
  } rdinfo_t;

  // beat with the chunk's first byte on lane 0, and the lane where an error
  // that begins in this beat begins
  typedef struct packed {
    data_t data;
    logic [5:0] count;
    logic chunk_end;
    logic err;
    logic [4:0] err_lane;
    status_t status;
    logic term;
  } nbeat_t;

  typedef enum logic [1:0] {
    WD_WRITE   = 2'd0,
    WD_DISCARD = 2'd1,
    WD_MARKER  = 2'd2
  } wkind_e;

  // write burst for the aligner
  typedef struct packed {
    wkind_e kind;
    logic [4:0] lane;
    bytes_t bytes;
    logic chunk_end;
    cend_t info;
  } wdesc_t;

  // write waiting for its response, or a chunk end without one
  typedef struct packed {
    logic  no_b;
    logic  chunk_end;
    cend_t info;
  } track_t;

  // bytes charged after a chunk, negative when a cut chunk hands bytes back
  typedef struct packed {
    func_t func;
    logic signed [CHARGE_W-1:0] amount;
  } charge_t;

  typedef struct packed {
    xfer_end_t xend;
    func_t func;
  } xend_t;

  typedef struct packed {
    baddr_t addr;
    clen_t  length;
    logic   marker;
    logic   chunk_end;
    cend_t  info;
  } bjob_t;

  function automatic status_t err_status(err_kind_e kind);
    unique case (kind)
      EK_INTERNAL: return mk_status(SCT_GENERIC, SC_INTERNAL_ERROR);
      EK_GUARD: return mk_status(SCT_MEDIA, SC_GUARD_CHECK);
      EK_APPTAG: return mk_status(SCT_MEDIA, SC_APPTAG_CHECK);
      EK_REFTAG: return mk_status(SCT_MEDIA, SC_REFTAG_CHECK);
      default: return mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
    endcase
  endfunction

  // PI check failures keep their status when later chunks of the transfer are skipped
  function automatic err_kind_e err_kind(sct_e sct, logic [7:0] sc);
    if (sct == SCT_MEDIA) begin
      unique case (sc)
        SC_GUARD_CHECK: return EK_GUARD;
        SC_APPTAG_CHECK: return EK_APPTAG;
        default: return EK_REFTAG;
      endcase
    end
    return (sc == SC_INTERNAL_ERROR) ? EK_INTERNAL : EK_XFER;
  endfunction

  // bytes of a burst from addr that stays within its 512-byte block
  function automatic bytes_t burst_bytes(logic [8:0] addr_lo, clen_t left);
    logic [9:0] room;
    room = 10'd512 - {1'b0, addr_lo};
    return (clen_t'(room) < left) ? room : bytes_t'(left);
  endfunction

endpackage
