module ocn_parse_tables
  import ocn_pkg::*;
#(
    parameter int FUNCS = NUM_FUNC,
    parameter bit PI_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // RAM reads as a message enters
    input logic   i_rd_ns,
    input logic   i_rd_attach,
    input nsidx_t i_rd_nsidx,
    input qidx_t  i_rd_qidx,

    // lookups for the message in stage 1
    input  nsidx_t          i_nsidx,
    input  logic     [ 7:0] i_opcode,
    input  func_t           i_func,
    output op_attr_t        o_attr,
    output logic            o_ns_valid,
    output logic     [63:0] o_nsze,
    output logic            o_blk_4k,
    output logic     [ 1:0] o_pi_type,
    output logic            o_pi_ext,
    output logic            o_attached,
    output qptr_t           o_sq_size_m1,

    // control request in stage 1, applied when i_apply is set
    input  logic     i_apply,
    input  ctl_req_t i_ctl,
    output ctl_rc_e  o_rc,

    // SQ sizes from queue creation
    input logic    i_qbcast_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input qbcast_t i_qbcast
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int QSLOT_W = $clog2(NUM_QSLOT);
  localparam int NUM_OPCODES = 256;

  typedef struct packed {
    logic [63:0] nsze;
    logic        blk_4k;
    logic [1:0]  pi_type;
    logic        pi_ext;
  } ns_word_t;

  op_attr_t [NUM_OPCODES-1:0] attr_r;
  logic     [     NUM_NS-1:0] ns_valid_r;
  logic     [     NUM_NS-1:0] attach_init_r;
  ns_word_t                   ns_wr_word;
  ns_word_t                   ns_word;
  logic     [      FUNCS-1:0] attach_row;
  logic     [      FUNCS-1:0] attach_wr_row;
  logic     [   NUM_FUNC-1:0] attach_row_all;
  logic                       ns_wr;
  logic                       attach_wr;
  logic                       attr_wr;

  function automatic op_attr_t attr_default(logic [7:0] opcode);
    op_attr_t attr;
    attr = '{xdir: XDIR_REQ, lba_based: 1'b0, pi_applies: 1'b0, nsid_bcast: 1'b0};
    case (opcode)
      8'h00: attr = '{xdir: XDIR_NONE, lba_based: 1'b0, pi_applies: 1'b0, nsid_bcast: 1'b1};
      8'h01: attr = '{xdir: XDIR_H2B, lba_based: 1'b1, pi_applies: 1'b1, nsid_bcast: 1'b0};
      8'h02: attr = '{xdir: XDIR_B2H, lba_based: 1'b1, pi_applies: 1'b1, nsid_bcast: 1'b0};
      8'h04: attr = '{xdir: XDIR_NONE, lba_based: 1'b1, pi_applies: 1'b0, nsid_bcast: 1'b0};
      8'h05: attr = '{xdir: XDIR_H2B, lba_based: 1'b1, pi_applies: 1'b1, nsid_bcast: 1'b0};
      8'h08: attr = '{xdir: XDIR_NONE, lba_based: 1'b1, pi_applies: 1'b0, nsid_bcast: 1'b0};
      8'h09: attr = '{xdir: XDIR_H2B, lba_based: 1'b0, pi_applies: 1'b0, nsid_bcast: 1'b1};
      8'h0D, 8'h11, 8'h15: attr.xdir = XDIR_H2B;
      8'h0E: attr.xdir = XDIR_B2H;
      default: ;
    endcase
    return attr;
  endfunction

  // request decode
  always_comb begin
    o_rc = CR_INVALID;
    ns_wr = 1'b0;
    attach_wr = 1'b0;
    attr_wr = 1'b0;
    case (i_ctl.op)
      CTL_NS_FORMAT: begin
        if (i_ctl.index < 16'(NUM_NS)
            && (i_ctl.arg1[3:2] == 2'd0 || (i_ctl.arg1[4] && PI_EN))) begin
          o_rc  = CR_OK;
          ns_wr = i_apply;
        end
      end
      CTL_NS_ATTACH: begin
        if (i_ctl.index < 16'(NUM_NS) && 32'(i_ctl.func) < FUNCS) begin
          o_rc = CR_OK;
          attach_wr = i_apply;
        end
      end
      CTL_OPCODE_ATTR: begin
        o_rc = CR_OK;
        attr_wr = i_apply;
      end
      default: ;
    endcase
  end

  // namespace formats
  assign ns_wr_word = '{
          nsze: i_ctl.arg0,
          blk_4k: i_ctl.arg1[1],
          pi_type: i_ctl.arg1[3:2],
          pi_ext: i_ctl.arg1[4]
      };

  ocn_ram_1r1w #(
      .WIDTH($bits(ns_word_t)),
      .DEPTH(NUM_NS)
  ) u_ns_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ns_wr),
      .i_wr_addr(i_nsidx),
      .i_wr_data(ns_wr_word),
      .i_rd_en  (i_rd_ns),
      .i_rd_addr(i_rd_nsidx),
      .o_rd_data(ns_word)
  );

  // attach bitmap, one row of functions per namespace
  ocn_ram_1r1w #(
      .WIDTH(FUNCS),
      .DEPTH(NUM_NS)
  ) u_attach_ram (
      .i_clk    (i_clk),
      .i_wr_en  (attach_wr),
      .i_wr_addr(i_nsidx),
      .i_wr_data(attach_wr_row),
      .i_rd_en  (i_rd_attach),
      .i_rd_addr(i_rd_nsidx),
      .o_rd_data(attach_row)
  );

  // a row never written since reset reads as detached
  always_comb begin
    attach_wr_row = attach_init_r[i_nsidx] ? attach_row : '0;
    for (int f = 0; f < FUNCS; f++) begin
      if (i_ctl.func == func_t'(f)) begin
        attach_wr_row[f] = i_ctl.arg0[0];
      end
    end
  end

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_row
    if (f < FUNCS) begin : g_have
      assign attach_row_all[f] = attach_row[f];
    end else begin : g_none
      assign attach_row_all[f] = 1'b0;
    end
  end

  // SQ sizes, needed to find the entry before a recorded tail of zero
  ocn_ram_1r1w #(
      .WIDTH(QPTR_W),
      .DEPTH(NUM_QSLOT)
  ) u_size_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_qbcast_valid && i_qbcast.kind == QB_SQ_CREATE),
      .i_wr_addr(i_qbcast.qidx[QSLOT_W-1:0]),
      .i_wr_data(i_qbcast.size_m1),
      .i_rd_en  (i_rd_ns),
      .i_rd_addr(i_rd_qidx[QSLOT_W-1:0]),
      .o_rd_data(o_sq_size_m1)
  );

  // flops with reset values
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int op = 0; op < NUM_OPCODES; op++) begin
        attr_r[op] <= attr_default(8'(op));
      end
      ns_valid_r <= '0;
      attach_init_r <= '0;
    end else begin
      if (attr_wr) begin
        attr_r[i_ctl.index[7:0]] <= '{
            xdir: xdir_e'(i_ctl.arg0[1:0]),
            lba_based: i_ctl.arg0[2],
            pi_applies: i_ctl.arg0[3],
            nsid_bcast: i_ctl.arg0[4]
        };
      end
      if (ns_wr) begin
        ns_valid_r[i_nsidx] <= i_ctl.arg1[0];
      end
      if (attach_wr) begin
        attach_init_r[i_nsidx] <= 1'b1;
      end
    end
  end

  // stage 1 lookups
  assign o_attr = attr_r[i_opcode];
  assign o_ns_valid = ns_valid_r[i_nsidx];
  assign o_nsze = ns_word.nsze;
  assign o_blk_4k = ns_word.blk_4k;
  assign o_pi_type = ns_word.pi_type;
  assign o_pi_ext = ns_word.pi_ext;
  assign o_attached = attach_init_r[i_nsidx] && attach_row_all[i_func];

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({ns_wr, attach_wr, attr_wr}))
  else $error("ocn_parse_tables: two table writes at once");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply |-> !(i_rd_ns || i_rd_attach))
  else $error("ocn_parse_tables: table read in the cycle of a control update");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ns_wr |-> i_ctl.arg1[3:2] == 2'd0 || i_ctl.arg1[4])
  else $error("ocn_parse_tables: PI format without extended metadata");
`endif

endmodule
