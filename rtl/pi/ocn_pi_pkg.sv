package ocn_pi_pkg;

  import ocn_pkg::*;
  import ocn_dma_pkg::*;

  // beats as qwords, because every block and PI boundary falls on 8 bytes
  localparam int QWORD_W = 64;
  localparam int QWORDS = DATA_W / QWORD_W;
  localparam int QW_W = $clog2(QWORDS);
  localparam int QCNT_W = QW_W + 1;

  localparam int CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h8BB7;
  localparam int APPTAG_W = 16;
  localparam int REFTAG_W = 32;
  localparam int BLK_IDX_W = 16;

  // qword position within a block, up to the PI qword of a 4 KB block
  localparam int POS_W = 10;
  localparam int BLK_QW_512 = 512 / 8;
  localparam int BLK_QW_4K = 4096 / 8;

  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [QWORD_W-1:0] qword_t;
  typedef logic [APPTAG_W-1:0] apptag_t;
  typedef logic [REFTAG_W-1:0] reftag_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [QW_W-1:0] qlane_t;
  typedef logic [QCNT_W-1:0] qcnt_t;
  typedef logic [QWORDS-1:0][QWORD_W-1:0] qbeat_t;

  // XOR network of the guard: one mask row per guard bit
  typedef logic [CRC_W-1:0][QWORD_W-1:0] qmask_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] smask_t;

  typedef enum logic [1:0] {
    PM_PASS   = 2'd0,
    PM_CHECK  = 2'd1,
    PM_INSERT = 2'd2,
    PM_STRIP  = 2'd3
  } pi_mode_e;

  // what one chunk does, sent by the data mover ahead of the chunk's beats.
  // resume marks a chunk that starts inside a block, and the guard, reference
  // tag and position saved under its tag at the end of the previous chunk are
  // taken instead of blk_index.
  typedef struct packed {
    tag_t tag;
    logic resume;
    pi_mode_e mode;
    logic blk_4k;
    logic [1:0] pi_type;
    logic [2:0] prchk;
    reftag_t ilbrt;
    logic [BLK_IDX_W-1:0] blk_index;
    apptag_t lbat;
    apptag_t lbatm;
  } pi_chunk_t;

  // setup in use, with the first block's reference tag worked out
  typedef struct packed {
    tag_t tag;
    logic resume;
    pi_mode_e mode;
    logic blk_4k;
    logic [1:0] pi_type;
    logic [2:0] prchk;
    reftag_t start_ref;
    apptag_t lbat;
    apptag_t lbatm;
  } pi_cfg_t;

  // where the guard of a chunk's first beat starts from
  typedef enum logic [1:0] {
    BASE_ZERO = 2'd0,
    BASE_SEED = 2'd1,
    BASE_KEEP = 2'd2
  } base_e;

  // beat inside the unit, with its chunk's setup and its place in the block.
  // cut is the qword where the block's data ends: the PI qword in check and
  // strip, the insertion point in insert.
  typedef struct packed {
    nbeat_t beat;
    pi_mode_e mode;
    logic [1:0] pi_type;
    logic [2:0] prchk;
    apptag_t lbat;
    apptag_t lbatm;
    reftag_t reftag;
    logic pi;
    qcnt_t cut;
    logic ins_end;
    logic pend;
  } pi_beat_t;

  // what the repacker needs of a beat
  typedef struct packed {
    nbeat_t beat;
    pi_mode_e mode;
    logic pi;
    qcnt_t cut;
    logic ins_end;
    logic pend;
  } pack_beat_t;

  // state saved at a chunk end for a chunk that resumes the block
  typedef struct packed {
    pos_t pos;
    reftag_t ref_tag;
  } frame_t;

  localparam logic [2:0] PRCHK_GUARD = 3'b100;
  localparam logic [2:0] PRCHK_APP = 3'b010;
  localparam logic [2:0] PRCHK_REF = 3'b001;
  localparam logic [1:0] PI_TYPE_3 = 2'd3;

  function automatic pi_mode_e pi_mode(dir_e dir, logic pi_en, logic pract);
    if (!pi_en) return PM_PASS;
    if (!pract) return PM_CHECK;
    return (dir == DIR_H2B) ? PM_INSERT : PM_STRIP;
  endfunction

  typedef struct packed {
    crc_t guard;
    apptag_t app;
    reftag_t ref_tag;
  } pi_tuple_t;

  // PI tuple as it sits in a qword, byte 0 on bits 7:0 and every field big-endian
  function automatic qword_t tuple_pack(pi_tuple_t tuple);
    qword_t value;
    for (int b = 0; b < QWORD_W / 8; b++) begin
      value[8*b+:8] = tuple[QWORD_W-8-8*b+:8];
    end
    return value;
  endfunction

  function automatic pi_tuple_t tuple_unpack(qword_t value);
    pi_tuple_t tuple;
    for (int b = 0; b < QWORD_W / 8; b++) begin
      tuple[QWORD_W-8-8*b+:8] = value[8*b+:8];
    end
    return tuple;
  endfunction

  // x^n modulo the guard polynomial, for the constant masks only
  function automatic crc_t crc_xpow(int n);
    crc_t value;
    value = crc_t'(1);
    for (int step = 0; step < n; step++) begin
      value = {value[CRC_W-2:0], 1'b0} ^ (value[CRC_W-1] ? CRC_POLY : '0);
    end
    return value;
  endfunction

  // guard of one qword absorbed into a zero state, lane 0 and bit 7 of each byte first
  function automatic qmask_t crc_qword_masks();
    qmask_t mask;
    crc_t   column;
    for (int k = 0; k < QWORD_W; k++) begin
      column = crc_xpow(CRC_W + 8 * (7 - k / 8) + k % 8);
      for (int row = 0; row < CRC_W; row++) begin
        mask[row][k] = column[row];
      end
    end
    return mask;
  endfunction

  // state times x^n, which is the state carried over n more message bits
  function automatic smask_t crc_shift_masks(int n);
    smask_t mask;
    crc_t   column;
    for (int k = 0; k < CRC_W; k++) begin
      column = crc_xpow(k + n);
      for (int row = 0; row < CRC_W; row++) begin
        mask[row][k] = column[row];
      end
    end
    return mask;
  endfunction

  function automatic crc_t crc_qword(qmask_t mask, qword_t value);
    crc_t result;
    for (int row = 0; row < CRC_W; row++) begin
      result[row] = ^(value & mask[row]);
    end
    return result;
  endfunction

  function automatic crc_t crc_shift(smask_t mask, crc_t value);
    crc_t result;
    for (int row = 0; row < CRC_W; row++) begin
      result[row] = ^(value & mask[row]);
    end
    return result;
  endfunction

endpackage
