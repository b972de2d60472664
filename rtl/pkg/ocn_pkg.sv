package ocn_pkg;

  // sizes, each settable by a define for the reduced builds
`ifdef OCN_NUM_FUNC
  localparam int NUM_FUNC = `OCN_NUM_FUNC;
`else
  localparam int NUM_FUNC = 64;
`endif
`ifdef OCN_NUM_IOQ
  localparam int NUM_IOQ = `OCN_NUM_IOQ;
`else
  localparam int NUM_IOQ = 1024;
`endif
  localparam int NUM_QSLOT = NUM_IOQ + NUM_FUNC;
`ifdef OCN_NUM_VEC
  localparam int NUM_VEC = `OCN_NUM_VEC;
`else
  localparam int NUM_VEC = 1024;
`endif
`ifdef OCN_NUM_NS
  localparam int NUM_NS = `OCN_NUM_NS;
`else
  localparam int NUM_NS = 256;
`endif
`ifdef OCN_NUM_TAG
  localparam int NUM_TAG = `OCN_NUM_TAG;
`else
  localparam int NUM_TAG = 4096;
`endif
`ifdef OCN_FETCH_RD_SLOTS
  localparam int FETCH_RD_SLOTS = `OCN_FETCH_RD_SLOTS;
`else
  localparam int FETCH_RD_SLOTS = 32;
`endif
`ifdef OCN_LIST_RD_SLOTS
  localparam int LIST_RD_SLOTS = `OCN_LIST_RD_SLOTS;
`else
  localparam int LIST_RD_SLOTS = 16;
`endif
`ifdef OCN_DATA_RD_SLOTS
  localparam int DATA_RD_SLOTS = `OCN_DATA_RD_SLOTS;
`else
  localparam int DATA_RD_SLOTS = 80;
`endif
  localparam int HOST_RD_SLOTS = FETCH_RD_SLOTS + LIST_RD_SLOTS + DATA_RD_SLOTS;
`ifdef OCN_HOST_WR_SLOTS
  localparam int HOST_WR_SLOTS = `OCN_HOST_WR_SLOTS;
`else
  localparam int HOST_WR_SLOTS = 64;
`endif
  localparam int ABORT_ENTRIES = 16;
  localparam int MAX_FETCH_SQES = 8;

  // index width of a count, at least one bit
  function automatic int index_width(int count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  // fixed latency of every context lookup port, request to data
  localparam int LOOKUP_LAT = 2;

  // admin-only tags per function: four asynchronous event requests plus two others
  localparam int AER_LIMIT = 4;
  localparam int ADMIN_TAGS = AER_LIMIT + 2;

  // output queue depths, which bound the fetch arbiter's queue credits
  localparam int ADM_CMD_DEPTH = 16;
  localparam int BE_CMD_DEPTH = 64;

  // reset defaults of programmable limits
  localparam int DEF_FETCH_LIMIT = 6;
  localparam int DEF_DATA_RD_BYTES = 24 * 1024;
  localparam int DEF_TICK_CYCLES = 53300;

  // widths
  localparam int FUNC_W = index_width(NUM_FUNC);
  localparam int QIDX_W = index_width(NUM_QSLOT);
  localparam int VEC_W = index_width(NUM_VEC);
  localparam int TAG_W = index_width(NUM_TAG);
  localparam int NSIDX_W = index_width(NUM_NS);
  localparam int IOQ_W = index_width(NUM_IOQ);
  localparam int IOQ_COUNT_W = index_width(NUM_IOQ + 1);
  localparam int VEC_COUNT_W = index_width(NUM_VEC + 1);
  localparam int QPTR_W = 12;
  localparam int QID_W = 16;
  localparam int CID_W = 16;
  localparam int HADDR_W = 64;
  localparam int BADDR_W = 32;
  localparam int DATA_W = 256;
  localparam int STRB_W = DATA_W / 8;
  localparam int XLEN_W = 24;
  localparam int BURST_LEN_W = 10;
  localparam int CHUNK_LEN_W = 13;
  localparam int SQE_W = 512;
  localparam int CQE_W = 128;
  localparam int FCNT_W = 4;
  localparam int HOST_ID_W = index_width((HOST_RD_SLOTS > HOST_WR_SLOTS) ? HOST_RD_SLOTS : HOST_WR_SLOTS);
  localparam int BUF_ID_W = 6;
  localparam int BAR_ADDR_W = 16 + FUNC_W;
  localparam int BAR_DATA_W = 64;
  localparam int BAR_ID_W = 8;

  // MDTS of 2 MB
  localparam int MDTS_BYTES = 2 * 1024 * 1024;
  localparam int MAX_BURST_BYTES = 512;
  localparam int MAX_CHUNK_BYTES = 4096;

  typedef logic [FUNC_W-1:0] func_t;
  typedef logic [QIDX_W-1:0] qidx_t;
  typedef logic [VEC_W-1:0] vec_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [NSIDX_W-1:0] nsidx_t;
  typedef logic [QPTR_W-1:0] qptr_t;
  typedef logic [QID_W-1:0] qid_t;
  typedef logic [CID_W-1:0] cid_t;
  typedef logic [HADDR_W-1:0] haddr_t;
  typedef logic [BADDR_W-1:0] baddr_t;
  typedef logic [XLEN_W-1:0] xlen_t;
  typedef logic [BURST_LEN_W-1:0] blen_t;
  typedef logic [CHUNK_LEN_W-1:0] clen_t;
  typedef logic [FCNT_W-1:0] fcnt_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [SQE_W-1:0] sqe_t;
  typedef logic [CQE_W-1:0] cqe_t;

  // the admin queue of function f sits at qidx NUM_IOQ + f
  function automatic qidx_t admin_qidx(func_t func);
    return qidx_t'(NUM_IOQ) + qidx_t'(func);
  endfunction

  function automatic logic is_admin_qidx(qidx_t qidx);
    return qidx >= qidx_t'(NUM_IOQ);
  endfunction

  // nvme status field: status code type and status code
  typedef enum logic [2:0] {
    SCT_GENERIC = 3'd0,
    SCT_CMD_SPECIFIC = 3'd1,
    SCT_MEDIA = 3'd2,
    SCT_PATH = 3'd3
  } sct_e;

  localparam logic [7:0] SC_SUCCESS = 8'h00;
  localparam logic [7:0] SC_INVALID_OPCODE = 8'h01;
  localparam logic [7:0] SC_INVALID_FIELD = 8'h02;
  localparam logic [7:0] SC_DATA_XFER_ERROR = 8'h04;
  localparam logic [7:0] SC_INTERNAL_ERROR = 8'h06;
  localparam logic [7:0] SC_ABORT_REQUESTED = 8'h07;
  localparam logic [7:0] SC_ABORT_SQ_DELETION = 8'h08;
  localparam logic [7:0] SC_INVALID_NAMESPACE = 8'h0B;
  localparam logic [7:0] SC_SGL_SEGMENT_INVALID = 8'h0D;
  localparam logic [7:0] SC_SGL_DATA_LEN_INVALID = 8'h0F;
  localparam logic [7:0] SC_SGL_TYPE_INVALID = 8'h11;
  localparam logic [7:0] SC_PRP_OFFSET_INVALID = 8'h13;
  localparam logic [7:0] SC_SGL_OFFSET_INVALID = 8'h16;
  localparam logic [7:0] SC_LBA_OUT_OF_RANGE = 8'h80;
  localparam logic [7:0] SC_GUARD_CHECK = 8'h82;
  localparam logic [7:0] SC_APPTAG_CHECK = 8'h83;
  localparam logic [7:0] SC_REFTAG_CHECK = 8'h84;

  typedef struct packed {
    logic dnr;
    logic more;
    logic [1:0] crd;
    sct_e sct;
    logic [7:0] sc;
  } status_t;

  localparam status_t STATUS_OK = '{dnr: 1'b0, more: 1'b0, crd: 2'd0, sct: SCT_GENERIC, sc: SC_SUCCESS};

  function automatic status_t mk_status(sct_e sct, logic [7:0] sc);
    status_t status;
    status.dnr = (sc != SC_SUCCESS);
    status.more = 1'b0;
    status.crd = 2'd0;
    status.sct = sct;
    status.sc = sc;
    return status;
  endfunction

  function automatic logic status_is_error(status_t status);
    return (status.sct != SCT_GENERIC) || (status.sc != SC_SUCCESS);
  endfunction

  // data direction of a transfer
  typedef enum logic {
    DIR_H2B = 1'b0,
    DIR_B2H = 1'b1
  } dir_e;

  // io opcode attributes, one entry per opcode
  typedef enum logic [1:0] {
    XDIR_NONE = 2'd0,
    XDIR_H2B = 2'd1,
    XDIR_B2H = 2'd2,
    XDIR_REQ = 2'd3
  } xdir_e;

  typedef struct packed {
    xdir_e xdir;
    logic lba_based;
    logic pi_applies;
    logic nsid_bcast;
  } op_attr_t;

  // namespace format
  typedef struct packed {
    logic valid;
    logic [63:0] nsze;
    logic blk_4k;
    logic [1:0] pi_type;
    logic pi_ext;
  } ns_fmt_t;

  // per-function controller settings seen by other units
  typedef struct packed {
    logic enabled;
    logic [3:0] mps;
    logic [2:0] ams;
  } func_cfg_t;

  // function resource ranges
  typedef struct packed {
    logic [IOQ_W-1:0] qbase;
    logic [IOQ_COUNT_W-1:0] qcount;
    vec_t vbase;
    logic [VEC_COUNT_W-1:0] vcount;
  } func_res_t;

  // doorbells
  typedef struct packed {
    qidx_t qidx;
    qptr_t tail;
  } sq_db_t;

  typedef struct packed {
    qidx_t qidx;
    qptr_t head;
  } cq_db_t;

  // queue static contexts
  typedef enum logic [1:0] {
    CLASS_URGENT = 2'd0,
    CLASS_HIGH = 2'd1,
    CLASS_MEDIUM = 2'd2,
    CLASS_LOW = 2'd3
  } qclass_e;

  typedef struct packed {
    haddr_t base;
    qptr_t size_m1;
    qidx_t cqidx;
    qid_t qid;
    func_t func;
    qclass_e qclass;
  } sq_ctx_t;

  typedef struct packed {
    haddr_t base;
    qptr_t size_m1;
    vec_t vector;
    logic ien;
    qid_t qid;
    func_t func;
  } cq_ctx_t;

  // doorbell check context returned on the db_ctx lookup
  typedef struct packed {
    logic  sq_valid;
    logic  sq_deleting;
    qptr_t sq_size_m1;
    logic  cq_valid;
    qptr_t cq_size_m1;
  } db_ctx_t;

  // queue create and delete broadcast to every owner of per-queue state
  typedef enum logic [2:0] {
    QB_SQ_CREATE = 3'd0,
    QB_CQ_CREATE = 3'd1,
    QB_SQ_DELETE_START = 3'd2,
    QB_SQ_INVALIDATE = 3'd3,
    QB_CQ_INVALIDATE = 3'd4
  } qb_kind_e;

  typedef struct packed {
    qb_kind_e kind;
    qidx_t qidx;
    func_t func;
    qclass_e qclass;
    qidx_t cqidx;
    qptr_t size_m1;
  } qbcast_t;

  // fetch arbiter and sqe fetch engine
  typedef struct packed {
    qidx_t qidx;
    func_t func;
    fcnt_t count;
    logic admin_pool;
  } grant_t;

  typedef struct packed {
    qidx_t qidx;
    func_t func;
    logic more;
    fcnt_t unused;
    logic admin_pool;
  } grant_done_t;

  typedef enum logic [1:0] {
    SQM_SQE = 2'd0,
    SQM_DELETE = 2'd1,
    SQM_ABORT = 2'd2
  } sqm_kind_e;

  // sqe stream from the fetch engine to the parser, in queue order
  typedef struct packed {
    sqm_kind_e kind;
    qidx_t qidx;
    qidx_t cqidx;
    func_t func;
    qid_t sqid;
    qptr_t pos;
    qptr_t tail;
    logic admin_pool;
    logic err;
    sqe_t sqe;
  } sqe_msg_t;

  typedef struct packed {
    qidx_t qidx;
    qptr_t head;
  } sq_head_t;

  // tag contexts written at parse
  typedef struct packed {
    logic en;
    logic [1:0] pi_type;
    logic pract;
    logic [2:0] prchk;
    logic blk_4k;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
  } pi_ctx_t;

  typedef struct packed {
    func_t func;
    nsidx_t nsidx;
    logic [7:0] opcode;
    logic len_known;
    xdir_e xdir;
    xlen_t host_len;
    logic [1:0] psdt;
    logic [127:0] dptr;
    logic [3:0] mps;
    pi_ctx_t pi;
  } tag_cmd_ctx_t;

  typedef struct packed {
    func_t func;
    qidx_t sqidx;
    qidx_t cqidx;
    qid_t sqid;
    cid_t cid;
    logic admin;
    logic admin_pool;
  } tag_cpl_ctx_t;

  typedef enum logic [1:0] {
    TA_DISPATCH = 2'd0,
    TA_ERROR = 2'd1,
    TA_DROP = 2'd2
  } talloc_kind_e;

  typedef struct packed {
    talloc_kind_e kind;
    tag_t tag;
    status_t status;
    tag_cmd_ctx_t cmd;
    tag_cpl_ctx_t cpl;
  } tag_alloc_t;

  typedef struct packed {
    func_t func;
    logic admin_pool;
  } tag_free_t;

  // output queue credit returns
  typedef struct packed {
    logic admin;
    fcnt_t count;
  } oq_credit_t;

  // transfer requests and completions from firmware or the back end, on one ordered queue
  typedef enum logic {
    XM_XFER = 1'b0,
    XM_CPL = 1'b1
  } xm_kind_e;

  typedef struct packed {
    xm_kind_e kind;
    tag_t tag;
    dir_e dir;
    xlen_t offset;
    xlen_t length;
    xlen_t total_len;
    baddr_t buf_addr;
    logic [31:0] dw0;
    logic [31:0] dw1;
    status_t status;
  } xfer_msg_t;

  typedef enum logic [1:0] {
    XD_OK = 2'd0,
    XD_ERROR = 2'd1,
    XD_REJECT = 2'd2,
    XD_ABORT = 2'd3
  } xdone_code_e;

  typedef struct packed {
    tag_t tag;
    xdone_code_e code;
    status_t status;
  } xfer_done_t;

  // admitted transfer from the tag pool to the data mover
  typedef struct packed {
    tag_t tag;
    func_t func;
    dir_e dir;
    xlen_t offset;
    xlen_t length;
    baddr_t buf_addr;
    logic pi_en;
    logic pi_strip;
    logic blk_4k;
  } xfer_t;

  typedef struct packed {
    tag_t tag;
    xdone_code_e code;
    status_t status;
  } xfer_end_t;

  // chunk translation between the data mover and the prp or sgl engine
  localparam int CHUNK_ID_W = 5;
  typedef logic [CHUNK_ID_W-1:0] chunk_id_t;

  typedef struct packed {
    chunk_id_t id;
    tag_t tag;
    func_t func;
    dir_e dir;
    xlen_t offset;
    clen_t length;
    xlen_t host_len;
    logic [1:0] psdt;
    logic [127:0] dptr;
    logic [3:0] mps;
    logic first;
    logic last;
  } chunk_t;

  typedef struct packed {
    chunk_id_t id;
    haddr_t addr;
    clen_t length;
    logic bucket;
    logic last;
    logic err;
    status_t status;
  } host_seg_t;

  // host and buffer port clients
  typedef struct packed {
    haddr_t addr;
    blen_t length;
    func_t func;
  } host_req_t;

  typedef struct packed {
    data_t data;
    logic last;
    logic err;
  } rd_beat_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic last;
  } wr_beat_t;

  typedef struct packed {
    baddr_t addr;
    logic [CHUNK_LEN_W-1:0] length;
  } buf_req_t;

  // completion path
  typedef struct packed {
    tag_t tag;
    tag_cpl_ctx_t ctx;
    logic [31:0] dw0;
    logic [31:0] dw1;
    status_t status;
  } cpl_req_t;

  typedef struct packed {
    tag_t tag;
    logic posted;
  } cpl_release_t;

  typedef struct packed {
    vec_t vector;
    func_t func;
    logic admin;
  } intr_evt_t;

  // bar accesses forwarded to the interrupt unit
  typedef struct packed {
    logic write;
    func_t func;
    logic region_pba;
    logic [14:0] offset;
    logic [63:0] wdata;
    logic [7:0] wstrb;
  } msix_acc_t;

  // firmware control requests
  typedef enum logic [4:0] {
    CTL_SQ_CREATE = 5'd0,
    CTL_CQ_CREATE = 5'd1,
    CTL_SQ_DELETE = 5'd2,
    CTL_CQ_DELETE = 5'd3,
    CTL_FUNC_RES = 5'd4,
    CTL_TAG_PART = 5'd5,
    CTL_FETCH_WEIGHT = 5'd6,
    CTL_DMA_WEIGHT = 5'd7,
    CTL_ARB = 5'd8,
    CTL_FETCH_LIMIT = 5'd9,
    CTL_NS_FORMAT = 5'd10,
    CTL_NS_ATTACH = 5'd11,
    CTL_OPCODE_ATTR = 5'd12,
    CTL_VEC_COAL = 5'd13,
    CTL_ABORT = 5'd14,
    CTL_FLR = 5'd15,
    CTL_SHN_STATUS = 5'd16,
    CTL_EVT_REARM = 5'd17,
    CTL_HOST_LIMITS = 5'd18,
    CTL_TICK = 5'd19,
    CTL_ADMIN_CREATE = 5'd20
  } ctl_op_e;

  // fields of CTL_FUNC_RES, sized for the largest pools
  localparam int RES_QBASE_W = 10;
  localparam int RES_QCOUNT_W = 11;
  localparam int RES_VBASE_W = 10;
  localparam int RES_VCOUNT_W = 11;

  typedef struct packed {
    ctl_op_e op;
    func_t func;
    logic [15:0] index;
    logic [63:0] arg0;
    logic [63:0] arg1;
  } ctl_req_t;

  typedef enum logic [2:0] {
    CR_OK = 3'd0,
    CR_INVALID = 3'd1,
    CR_BUSY = 3'd2,
    CR_ABORTED = 3'd3,
    CR_NOT_FOUND = 3'd4
  } ctl_rc_e;

  typedef struct packed {
    ctl_op_e op;
    func_t func;
    logic [15:0] index;
    ctl_rc_e rc;
    logic [31:0] data;
  } ctl_rsp_t;

  // events to firmware
  typedef enum logic [2:0] {
    EVT_SQ_DB_INVALID = 3'd0,
    EVT_CQ_DB_INVALID = 3'd1,
    EVT_CC_CHANGE = 3'd2,
    EVT_STRAY_CPL = 3'd3,
    EVT_MSIX_ERROR = 3'd4,
    EVT_FATAL = 3'd5,
    EVT_RESET_DONE = 3'd6
  } evt_type_e;

  localparam int NUM_EVT_TYPES = 7;

  typedef struct packed {
    evt_type_e etype;
    func_t func;
    logic [31:0] info;
  } evt_t;

  // queues to firmware and the back end
  typedef enum logic {
    CM_CMD = 1'b0,
    CM_FLUSH = 1'b1
  } cm_kind_e;

  typedef struct packed {
    cm_kind_e kind;
    func_t func;
    tag_t tag;
    sqe_t sqe;
  } adm_cmd_t;

  typedef struct packed {
    cm_kind_e kind;
    func_t func;
    tag_t tag;
    qid_t sqid;
    nsidx_t nsidx;
    xlen_t host_len;
    logic pi_en;
    sqe_t sqe;
  } be_cmd_t;

  // reset drain requests
  typedef struct packed {
    func_t func;
    logic flr;
  } func_rst_req_t;

endpackage
