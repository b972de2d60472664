package ocn_sqe_fetch_pkg;
  import ocn_pkg::*;

  typedef enum logic [1:0] {
    FOP_GRANT  = 2'd0,
    FOP_DELETE = 2'd1,
    FOP_ABORT  = 2'd2,
    FOP_RESET  = 2'd3
  } fetch_op_e;

  // an op of the fetch pipeline, with the fields its kind uses
  typedef struct packed {
    fetch_op_e op;
    qidx_t     qidx;
    func_t     func;
    fcnt_t     count;
    logic      admin_pool;
    logic      create;
    qid_t      sqid;
    logic      found;
    cid_t      cid;
  } fetch_op_t;

  // one read or marker, in the order the SQE stream must follow
  typedef struct packed {
    sqm_kind_e kind;
    qidx_t     qidx;
    qidx_t     cqidx;
    func_t     func;
    qid_t      sqid;
    qptr_t     pos;
    qptr_t     tail;
    qptr_t     size_m1;
    fcnt_t     count;
    logic      admin_pool;
    logic      err;
    cid_t      cid;
  } fetch_entry_t;

endpackage
