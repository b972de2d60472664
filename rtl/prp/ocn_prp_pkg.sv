package ocn_prp_pkg;

  import ocn_pkg::*;

  // cursor cache
  localparam int PRP_SLOTS = 32;
  localparam int SLOT_W = $clog2(PRP_SLOTS);
  localparam int WIN_ENTRIES = 16;
  localparam int BANKS = 4;
  localparam int ROWS = WIN_ENTRIES / BANKS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int LIST_TRACK = 16;
  localparam int LIST_RD_PER_FUNC = 4;

  // list entry index, byte position from the start of PRP1's page, page offset
  localparam int IDX_W = 14;
  localparam int POS_W = XLEN_W + 1;
  localparam int POFF_W = 17;
  localparam int MPS_MAX = 4;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [POFF_W-1:0] poff_t;

  typedef enum logic {
    PE_XFER   = 1'b0,
    PE_OFFSET = 1'b1
  } prp_err_e;

  // slot fields written only at intake, kept in a RAM for the walker
  typedef struct packed {
    idx_t entries;
    logic [2:0] mps;
    idx_t need_first;
    func_t func;
  } slot_plan_t;

  // walk state of one cursor slot as the walker reads it
  typedef struct packed {
    haddr_t pos_addr;
    idx_t pos_index;
    idx_t buf_base;
    idx_t entries;
    logic [2:0] mps;
    idx_t need_first;
    func_t func;
  } slot_walk_t;

  // chunk held between intake and the segment generator
  typedef struct packed {
    pos_t pos;
    clen_t length;
    haddr_t prp1;
    haddr_t prp2;
    logic [2:0] mps;
    logic two_page;
    logic list;
    slot_t slot;
    logic xfer_last;
    logic err;
    prp_err_e err_kind;
  } prp_info_t;

  // list read in flight
  typedef struct packed {
    slot_t slot;
    logic chain;
    logic [2:0] beats;
    logic [1:0] first_qword;
    logic [4:0] count;
    idx_t first_index;
    func_t func;
  } list_track_t;

  // slot update written when a walk step issues its read
  typedef struct packed {
    slot_t  slot;
    logic   chain;
    idx_t   pos_index;
    idx_t   buf_base;
    haddr_t pos_addr;
  } walk_upd_t;

  function automatic poff_t page_bytes(logic [2:0] mps);
    return poff_t'(1) << (12 + mps);
  endfunction

  function automatic logic [POFF_W-2:0] page_mask(logic [2:0] mps);
    return (POFF_W - 1)'((page_bytes(mps) - poff_t'(1)));
  endfunction

  function automatic poff_t page_offset(logic [POFF_W-2:0] addr, logic [2:0] mps);
    return {1'b0, addr & page_mask(mps)};
  endfunction

  function automatic haddr_t page_join(haddr_t base, logic [POFF_W-2:0] offset, logic [2:0] mps);
    return {
      base[HADDR_W-1:POFF_W-1], (base[POFF_W-2:0] & ~page_mask(mps)) | (offset & page_mask(mps))
    };
  endfunction

  function automatic logic [2:0] clamp_mps(logic [3:0] mps);
    return (mps > 4'(MPS_MAX)) ? 3'(MPS_MAX) : mps[2:0];
  endfunction

  function automatic status_t prp_status(prp_err_e kind);
    return (kind == PE_OFFSET) ? mk_status(SCT_GENERIC, SC_PRP_OFFSET_INVALID) :
        mk_status(SCT_GENERIC, SC_DATA_XFER_ERROR);
  endfunction

endpackage
