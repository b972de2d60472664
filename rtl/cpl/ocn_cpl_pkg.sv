package ocn_cpl_pkg;

  import ocn_pkg::*;

  typedef enum logic [2:0] {
    CO_CPL = 3'd0,
    CO_DB = 3'd1,
    CO_POP = 3'd2,
    CO_FLUSH = 3'd3,
    CO_CREATE = 3'd4
  } cpl_op_e;

  // CQ word, read and rewritten whole by every operation on the CQ. A chain
  // is the run of pops that replays or flushes the park list.
  typedef struct packed {
    qptr_t tail;
    logic  phase;
    logic  park_valid;
    tag_t  park_head;
    tag_t  park_tail;
    logic  chain;
  } cq_state_t;

  // what a parked completion needs to become a CQE
  typedef struct packed {
    qidx_t       sqidx;
    qid_t        sqid;
    cid_t        cid;
    logic [31:0] dw0;
    logic [31:0] dw1;
    status_t     status;
  } cpl_words_t;

  typedef struct packed {
    cpl_op_e    kind;
    qidx_t      cq;
    tag_t       tag;
    cpl_words_t words;
    qptr_t      db_head;
  } cpl_op_t;

  // the next pop of a chain
  typedef struct packed {
    qidx_t cq;
    tag_t  tag;
  } chain_op_t;

  // a CQE write waiting for its response
  typedef struct packed {
    tag_t  tag;
    func_t func;
    qid_t  qid;
    vec_t  vector;
    logic  ien;
    logic  admin;
  } cpl_pend_t;

  typedef struct packed {
    haddr_t addr;
    func_t  func;
    cqe_t   cqe;
  } cqe_out_t;

endpackage
