package ocn_sgl_pkg;

  import ocn_pkg::*;

  // cursor slots
  localparam int SGL_SLOTS = 32;
  localparam int SLOT_W = $clog2(SGL_SLOTS);

  // descriptor window of a slot, kept as qwords in four banks
  localparam int WIN_DESC = 16;
  localparam int WIN_QW = 2 * WIN_DESC;
  localparam int BANKS = 4;
  localparam int ROWS = WIN_QW / BANKS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int WIN_W = $clog2(WIN_DESC + 1);
  localparam int QW_W = $clog2(WIN_QW);

  // segments buffered per slot before the emitter drains them
  localparam int RING = 16;
  localparam int RING_W = $clog2(RING);
  localparam int NSEG_W = $clog2(RING + 1);

  // list reads
  localparam int LIST_RD_PER_FUNC = 4;
  localparam int REQ_DEPTH = 4;
  localparam int TRACK_DEPTH = 16;
  localparam int BEAT_W = 4;

  // host bursts of a chunk, and the count after which the chunk ends at the
  // next 8-byte boundary of host data
  localparam int CUT_BURSTS = 16;
  localparam int CUT_OPEN = CUT_BURSTS - 7;
  localparam int PIECE_W = $clog2(CUT_BURSTS + 1);

  // segment descriptors in a row without data before a walk fails
  localparam int LOOP_LIMIT = 16;
  localparam int LOOP_W = $clog2(LOOP_LIMIT);

  // descriptors left in a list, from a 32-bit byte length
  localparam int LEFT_W = 28;

  localparam logic [3:0] DT_DATA = 4'd0;
  localparam logic [3:0] DT_BUCKET = 4'd1;
  localparam logic [3:0] DT_SEGMENT = 4'd2;
  localparam logic [3:0] DT_LAST = 4'd3;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [WIN_W-1:0] win_t;
  typedef logic [NSEG_W-1:0] nseg_t;
  typedef logic [LEFT_W-1:0] left_t;
  typedef logic [LOOP_W-1:0] loop_t;
  typedef logic [PIECE_W-1:0] piece_t;

  // walk position of one slot
  typedef struct packed {
    xlen_t off;
    haddr_t addr;
    logic [31:0] rem;
    logic bucket;
    haddr_t list_addr;
    left_t list_left;
    logic list_last;
    logic in_list;
    win_t win_head;
    win_t win_count;
    loop_t loops;
  } cursor_t;

  // chunk held for the walker
  typedef struct packed {
    dir_e dir;
    xlen_t off;
    xlen_t end_off;
    logic [127:0] sgl1;
    logic xfer_last;
    func_t func;
  } slot_chunk_t;

  typedef struct packed {
    haddr_t addr;
    clen_t  length;
    logic   bucket;
  } ring_seg_t;

  // list read in flight and where its qwords go in the window
  typedef struct packed {
    slot_t slot;
    logic [1:0] lane;
    logic [QW_W-1:0] qbase;
    logic [QW_W:0] qcount;
    logic [BEAT_W-1:0] beats;
    func_t func;
    logic wake;
  } list_trk_t;

  typedef struct packed {
    host_req_t req;
    list_trk_t trk;
  } list_req_t;

  typedef struct packed {
    slot_t slot;
    func_t func;
    logic  wake;
    logic  err;
  } list_done_t;

  // how a walk leaves the walker
  typedef enum logic [1:0] {
    EX_READ  = 2'd0,
    EX_RETRY = 2'd1,
    EX_FINAL = 2'd2
  } exit_kind_e;

  // segments ready for the emitter
  typedef struct packed {
    nseg_t nseg;
    logic err;
    logic [7:0] sc;
    clen_t err_len;
  } rec_t;

  typedef struct packed {
    slot_t slot;
    exit_kind_e kind;
    logic inval;
    piece_t pieces;
    rec_t rec;
  } walk_exit_t;

  function automatic status_t sgl_status(logic [7:0] sc);
    return mk_status(SCT_GENERIC, sc);
  endfunction

endpackage
