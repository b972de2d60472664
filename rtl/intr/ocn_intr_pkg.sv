package ocn_intr_pkg;

  import ocn_pkg::*;

  // coalescing timer stamps count ticks and wrap
  localparam int TICK_W = 12;
  typedef logic [TICK_W-1:0] tick_t;

  typedef enum logic [2:0] {
    IOP_CQE = 3'd0,
    IOP_SWEEP = 3'd1,
    IOP_CLEAR = 3'd2,
    IOP_TABLE_RD = 3'd3,
    IOP_TABLE_WR = 3'd4,
    IOP_PBA_RD = 3'd5,
    IOP_CFG = 3'd6,
    IOP_SEND = 3'd7
  } intr_op_e;

  // CTL_VEC_COAL settings of one vector
  typedef struct packed {
    logic       coal_off;
    logic [7:0] agg_time;
    logic [7:0] agg_thr;
  } coal_cfg_t;

  localparam coal_cfg_t COAL_CFG_DEFAULT = '{coal_off: 1'b0, agg_time: 8'd0, agg_thr: 8'd0};

  // writes a vector owes, decided and not yet handed to the host port
`ifdef OCN_INTR_OWED_W
  localparam int OWED_W = `OCN_INTR_OWED_W;
`else
  localparam int OWED_W = 8;
`endif
  typedef logic [OWED_W-1:0] owed_t;

  // Rises of a function's mask level are counted in an epoch. It steps at
  // most once per state write of the function, and an owing vector is written
  // at least once per 1,024 sweeps, so the epoch cannot come round to the
  // one a vector holds between two of its writes.
  localparam int EPOCH_W = 14;
  typedef logic [EPOCH_W-1:0] epoch_t;

  // The function is kept with the count, so the sweep knows which masks
  // apply, and so is its epoch as of the last write.
  typedef struct packed {
    func_t      func;
    epoch_t     epoch;
    owed_t      owed;
    logic [7:0] count;
    tick_t      stamp;
    logic       active;
  } coal_state_t;

  // Settings and state share one RAM word, which is too wide to be folded
  // into a macro row and so needs no write mask.
  typedef struct packed {
    coal_cfg_t   cfg;
    coal_state_t state;
  } coal_entry_t;

  localparam coal_entry_t COAL_ENTRY_DEFAULT = '{cfg: COAL_CFG_DEFAULT, state: '0};

  // one operation of the vector pipeline
  typedef struct packed {
    intr_op_e    kind;
    vec_t        vector;
    func_t       func;
    logic        admin;
    logic        flr;
    logic        last;
    logic        in_range;
    logic        half;
    logic [63:0] wdata;
    logic [7:0]  wstrb;
    logic [6:0]  pba_bits;
  } intr_op_t;

  // what stage 2 keeps of an operation
  typedef struct packed {
    intr_op_e   kind;
    vec_t       vector;
    func_t      func;
    logic       last;
    logic       in_range;
    logic       half;
    logic [6:0] pba_bits;
  } intr_late_t;

  // vector range of one function
  typedef struct packed {
    vec_t                   vbase;
    logic [VEC_COUNT_W-1:0] vcount;
  } vec_range_t;

  // one MSI-X table entry, reading zero until first written
  typedef struct packed {
    logic [31:0] addr_high;
    logic [29:0] addr_low;
    logic [31:0] data;
  } msix_entry_t;

  // one MSI-X write
  typedef struct packed {
    haddr_t      addr;
    logic [31:0] data;
    func_t       func;
    vec_t        vector;
    vec_t        local_vector;
  } msix_msg_t;

endpackage
