package ocn_qctx_pkg;

  import ocn_pkg::*;

  // doorbell check context returned on the db_ctx lookup
  typedef struct packed {
    logic  sq_valid;
    logic  sq_deleting;
    qptr_t sq_size_m1;
    logic  cq_valid;
    qptr_t cq_size_m1;
  } db_ctx_t;

endpackage
