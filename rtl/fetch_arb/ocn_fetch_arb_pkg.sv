package ocn_fetch_arb_pkg;
  import ocn_pkg::*;

  // ready lists of one function: the admin SQ, then one list per class
  localparam int LISTS = 5;
  localparam int LIST_W = 3;
  typedef logic [LIST_W-1:0] list_t;

  localparam list_t LIST_ADMIN = 3'd0;
  localparam list_t LIST_URGENT = 3'd1;
  localparam list_t LIST_HIGH = 3'd2;
  localparam list_t LIST_MEDIUM = 3'd3;
  localparam list_t LIST_LOW = 3'd4;

  // under round robin every I/O SQ of the function shares one list
  localparam list_t LIST_RR = LIST_URGENT;

  localparam logic [2:0] AMS_WRR = 3'b001;

  typedef enum logic [1:0] {
    RS_IDLE = 2'd0,
    RS_QUEUED = 2'd1,
    RS_SERVICE = 2'd2,
    RS_REARM = 2'd3
  } ready_state_e;

  typedef enum logic [2:0] {
    LOP_NOTIFY = 3'd0,
    LOP_DONE = 3'd1,
    LOP_POP = 3'd2,
    LOP_CREATE = 3'd3,
    LOP_DELETE = 3'd4,
    LOP_INVAL = 3'd5
  } list_op_e;

  // per-SQ static data kept by the arbiter
  typedef struct packed {
    func_t   func;
    qclass_e qclass;
  } sq_meta_t;

  // per-SQ ready word, rewritten whole by every operation on the SQ
  typedef struct packed {
    list_t        list;
    ready_state_e state;
    logic         deleting;
  } sq_word_t;

  // ends of one ready list, meaningful while its non-empty flag is set
  typedef struct packed {
    qidx_t head;
    qidx_t tail;
  } list_ends_t;

  // one arbitration decision: the list to pop and the credits taken for it
  typedef struct packed {
    func_t func;
    list_t list;
    fcnt_t count;
    logic  admin;
  } pick_t;

  // credits handed back by a grant done or by a pop that found its list changed
  typedef struct packed {
    func_t func;
    fcnt_t count;
    logic  admin;
    logic  pool;
    logic  slot;
  } credit_ret_t;

  // tag counts
  localparam int TAG_CNT_W = 13;
  localparam int TAG_LIM_W = 14;
  typedef logic [TAG_CNT_W-1:0] tag_cnt_t;
  typedef logic [TAG_LIM_W-1:0] tag_lim_t;

  localparam int SLOT_CNT_W = 6;
  typedef logic [SLOT_CNT_W-1:0] slot_cnt_t;

  localparam int DEFICIT_W = 18;
  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  // per-function settings from control requests
  typedef struct packed {
    tag_cnt_t tag_res;
    tag_lim_t tag_limit;
    logic [15:0] quantum;
    logic [2:0] ab;
    logic [7:0] hpw;
    logic [7:0] mpw;
    logic [7:0] lpw;
    slot_cnt_t fetch_limit;
  } arb_cfg_t;

endpackage
