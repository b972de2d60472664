package ocn_tag_pool_pkg;

  import ocn_pkg::*;

  // the length RAMs of the cmd_ctx lookup, and the width of each
  localparam int LEN_PARTS = 4;
  localparam int LEN_PART_W = 7;

  // Each done queue holds every done its source can be owed, counted from the
  // admission of the request. A transfer end therefore never waits for done
  // room, and a source that holds its dones stops only its own requests.
  localparam int DONE_DEPTH = (NUM_TAG < 256) ? NUM_TAG : 256;
  localparam int OWED_W = $clog2(DONE_DEPTH + 1);

  typedef enum logic [2:0] {
    PH_FREE  = 3'd0,
    PH_DISP  = 3'd1,
    PH_HELD  = 3'd2,
    PH_DONE  = 3'd3,
    PH_HWCPL = 3'd4
  } phase_e;

  // per-tag state, read and written by every tag event
  typedef struct packed {
    phase_e  phase;
    logic    admin;
    logic    active;
    logic    err;
    status_t err_status;
    xdir_e   xdir;
    logic    len_fixed;
    xlen_t   host_len;
  } tag_state_t;

  // completion words kept while a completion is held
  typedef struct packed {
    logic [31:0] dw0;
    logic [31:0] dw1;
    status_t     status;
  } cpl_words_t;

  // static part of a tag, written at allocation
  typedef struct packed {
    tag_cpl_ctx_t cpl;
    logic         pi_en;
    logic         pract;
    logic         blk_4k;
  } tag_info_t;

  typedef enum logic [2:0] {
    EV_ALLOC = 3'd0,
    EV_XFER  = 3'd1,
    EV_CPL   = 3'd2,
    EV_END   = 3'd3,
    EV_REL   = 3'd4,
    EV_QB    = 3'd5
  } ev_kind_e;

  typedef struct packed {
    ev_kind_e     kind;
    tag_t         tag;
    logic         from_fw;
    talloc_kind_e akind;
    xdone_code_e  code;
    status_t      status;
    xdir_e        xdir;
    logic         len_known;
    xlen_t        host_len;
    dir_e         dir;
    xlen_t        offset;
    xlen_t        length;
    xlen_t        total_len;
    baddr_t       buf_addr;
    logic [31:0]  dw0;
    logic [31:0]  dw1;
    qidx_t        qidx;
  } event_t;

  // output queues with room for every event in flight
  typedef struct packed {
    logic xfer;
    logic fw_done;
    logic be_done;
    logic cpl;
    logic evt;
  } room_t;

  // block alignment of an offset or length for the four host block sizes
  typedef struct packed {
    logic b512;
    logic b4k;
    logic b520;
    logic b4104;
  } blk_ok_t;

endpackage
