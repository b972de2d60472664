package ocn_regs_pkg;

  import ocn_pkg::*;

  localparam int WORD_W = 13;

  // one beat of a BAR burst, addressed by its aligned 64-bit word
  typedef struct packed {
    logic                  write;
    logic                  err;
    func_t                 func;
    logic [WORD_W-1:0]     word;
    logic [BAR_DATA_W-1:0] wdata;
    logic [7:0]            wstrb;
    logic [BAR_ID_W-1:0]   id;
    logic                  last;
    logic                  flr;
    logic                  rst;
  } bar_acc_t;

  typedef struct packed {
    logic [BAR_ID_W-1:0] id;
    logic [1:0]          resp;
  } bar_b_t;

  typedef struct packed {
    logic [BAR_ID_W-1:0]   id;
    logic [BAR_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
    logic                  msix;
  } bar_r_t;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // window regions by word offset
  localparam logic [WORD_W-1:0] WORD_DB_FIRST = 13'h0200;
  localparam logic [WORD_W-1:0] WORD_MSIX_FIRST = 13'h1000;
  localparam logic [WORD_W-1:0] WORD_PBA_FIRST = 13'h1800;
  localparam logic [WORD_W-1:0] WORD_PBA_END = 13'h1810;

  // controller register words
  localparam logic [WORD_W-1:0] WORD_CAP = 13'h0000;
  localparam logic [WORD_W-1:0] WORD_VS = 13'h0001;
  localparam logic [WORD_W-1:0] WORD_CC = 13'h0002;
  localparam logic [WORD_W-1:0] WORD_CSTS = 13'h0003;
  localparam logic [WORD_W-1:0] WORD_AQA = 13'h0004;
  localparam logic [WORD_W-1:0] WORD_ASQ = 13'h0005;
  localparam logic [WORD_W-1:0] WORD_ACQ = 13'h0006;

  localparam logic [63:0] CAP_VALUE = 64'h0040_0020_1403_0FFF;
  localparam logic [31:0] VS_VALUE = 32'h0001_0400;

  // writable CC fields
  typedef struct packed {
    logic [3:0] iocqes;
    logic [3:0] iosqes;
    logic [1:0] shn;
    logic [2:0] ams;
    logic [3:0] mps;
    logic [2:0] css;
    logic       en;
  } cc_t;

  // reserved CC bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cc_t cc_from_dword(logic [31:0] value);
    cc_t cc;
    cc.iocqes = value[23:20];
    cc.iosqes = value[19:16];
    cc.shn = value[15:14];
    cc.ams = value[13:11];
    cc.mps = value[10:7];
    cc.css = value[6:4];
    cc.en = value[0];
    return cc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] cc_to_dword(cc_t cc);
    return {8'h00, cc.iocqes, cc.iosqes, cc.shn, cc.ams, cc.mps, cc.css, 3'b000, cc.en};
  endfunction

  // controller state of one function
  typedef enum logic [2:0] {
    CS_OFF = 3'd0,
    CS_ENABLING = 3'd1,
    CS_READY = 3'd2,
    CS_FAILED = 3'd3,
    CS_RESETTING = 3'd4
  } ctrl_state_e;

  // doorbell event reasons
  localparam logic [1:0] DB_NO_QUEUE = 2'd0;
  localparam logic [1:0] DB_TOO_LARGE = 2'd1;

  localparam logic [3:0] FATAL_ENABLE = 4'd3;

endpackage
