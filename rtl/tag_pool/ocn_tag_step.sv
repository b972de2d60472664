module ocn_tag_step
  import ocn_pkg::*;
  import ocn_tag_pool_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // event and tag as of this step
    input logic                  i_valid,
    // the queue of an event only matters to the count update
    /* verilator lint_off UNUSEDSIGNAL */
    input event_t                i_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input tag_info_t             i_info,
    input tag_state_t            i_cur,
    input cpl_words_t            i_cur_words,
    input logic                  i_func_rst,
    input logic                  i_count_inc,
    input logic       [XLEN_W:0] i_end,
    input logic                  i_end_le_total,
    input logic                  i_total_ok,
    input blk_ok_t               i_off_blk,
    input blk_ok_t               i_len_blk,

    // new state
    output tag_state_t o_nxt,
    output cpl_words_t o_nxt_words,
    output logic       o_words_wr,

    // results
    output logic       o_do_xfer,
    output xfer_t      o_xfer,
    output logic       o_do_done,
    output logic       o_done_to_fw,
    output xfer_done_t o_done,
    output logic       o_do_cpl,
    output cpl_req_t   o_cpl,
    output logic       o_do_evt,
    output evt_t       o_evt,
    output logic       o_do_free,
    output logic       o_free_counted,
    output logic       o_cnt_inc,
    output logic       o_cnt_dec,
    output logic       o_cnt_clear
);

  logic src_match;
  logic owned;
  logic blk_fit;
  logic rule_ok;

  assign src_match = i_cur.admin == i_event.from_fw;
  assign owned = i_cur.phase == PH_DISP && src_match;

  // whole host blocks when PI applies
  always_comb begin
    case ({
      i_info.pract, i_info.blk_4k
    })
      2'b00:   blk_fit = i_off_blk.b520 && i_len_blk.b520;
      2'b01:   blk_fit = i_off_blk.b4104 && i_len_blk.b4104;
      2'b10:   blk_fit = i_off_blk.b512 && i_len_blk.b512;
      default: blk_fit = i_off_blk.b4k && i_len_blk.b4k;
    endcase
  end

  // admission rules 2 to 6
  always_comb begin
    logic len_ok;
    logic total_ok;
    logic dir_ok;

    if (i_cur.len_fixed) begin
      len_ok   = i_end <= {1'b0, i_cur.host_len};
      total_ok = i_event.total_len == i_cur.host_len;
    end else begin
      len_ok   = i_end_le_total;
      total_ok = i_total_ok;
    end
    case (i_cur.xdir)
      XDIR_REQ: dir_ok = 1'b1;
      XDIR_H2B: dir_ok = i_event.dir == DIR_H2B;
      XDIR_B2H: dir_ok = i_event.dir == DIR_B2H;
      default:  dir_ok = 1'b0;
    endcase
    rule_ok = !i_cur.active && i_event.length != '0 && len_ok && total_ok && dir_ok
        && (!i_info.pi_en || blk_fit);
  end

  always_comb begin
    o_nxt = i_cur;
    o_nxt_words = i_cur_words;
    o_words_wr = 1'b0;
    o_do_xfer = 1'b0;
    o_do_done = 1'b0;
    o_done_to_fw = i_event.from_fw;
    o_do_cpl = 1'b0;
    o_do_evt = 1'b0;
    o_do_free = 1'b0;
    o_free_counted = 1'b0;
    o_cnt_inc = 1'b0;
    o_cnt_dec = 1'b0;
    o_cnt_clear = 1'b0;

    o_xfer = '{
        tag: i_event.tag,
        func: i_info.cpl.func,
        dir: i_event.dir,
        offset: i_event.offset,
        length: i_event.length,
        buf_addr: i_event.buf_addr,
        pi_en: i_info.pi_en,
        pi_strip: i_info.pract,
        blk_4k: i_info.blk_4k
    };
    o_done = '{tag: i_event.tag, code: XD_REJECT, status: '0};
    o_cpl = '{
        tag: i_event.tag,
        ctx: i_info.cpl,
        dw0: i_event.dw0,
        dw1: i_event.dw1,
        status: i_cur.err ? i_cur.err_status : i_event.status
    };
    o_evt = '{
        etype: EVT_STRAY_CPL,
        func: (i_cur.phase == PH_FREE) ? '0 : i_info.cpl.func,
        info: {
          18'd0,
          src_match && (i_cur.phase == PH_HELD || i_cur.phase == PH_DONE),
          i_event.from_fw,
          12'(i_event.tag)
        }
    };

    case (i_event.kind)
      EV_ALLOC: begin
        o_nxt = '0;
        o_nxt.admin = i_info.cpl.admin;
        o_nxt.xdir = i_event.xdir;
        o_nxt.len_fixed = i_event.len_known;
        o_nxt.host_len = i_event.host_len;
        o_cnt_inc = i_count_inc;
        case (i_event.akind)
          TA_DISPATCH: o_nxt.phase = PH_DISP;
          TA_ERROR: begin
            o_nxt.phase = PH_HWCPL;
            o_do_cpl = 1'b1;
            o_cpl.dw0 = '0;
            o_cpl.dw1 = '0;
            o_cpl.status = i_event.status;
          end
          default: begin
            o_nxt.phase = PH_FREE;
            o_do_free   = 1'b1;
          end
        endcase
      end

      // a request past the rules fixes the length and direction, and with an
      // error already recorded it ends at once without moving data
      EV_XFER: begin
        o_do_done = 1'b1;
        if (!owned) begin
          o_done.code = XD_REJECT;
        end else if (i_func_rst) begin
          o_done.code = XD_ABORT;
        end else if (!rule_ok) begin
          o_done.code = XD_REJECT;
        end else begin
          o_nxt.len_fixed = 1'b1;
          o_nxt.host_len = i_cur.len_fixed ? i_cur.host_len : i_event.total_len;
          o_nxt.xdir = (i_event.dir == DIR_B2H) ? XDIR_B2H : XDIR_H2B;
          if (i_cur.err) begin
            o_done.code   = XD_ERROR;
            o_done.status = i_cur.err_status;
          end else begin
            o_do_done = 1'b0;
            o_do_xfer = 1'b1;
            o_nxt.active = 1'b1;
          end
        end
      end

      EV_CPL: begin
        if (!owned) begin
          o_do_evt = 1'b1;
        end else if (i_cur.active) begin
          o_nxt.phase = PH_HELD;
          o_nxt_words = '{dw0: i_event.dw0, dw1: i_event.dw1, status: i_event.status};
          o_words_wr  = 1'b1;
        end else begin
          o_nxt.phase = PH_DONE;
          o_do_cpl = 1'b1;
        end
      end

      // the first error of a tag is kept and wins over the completion's status
      EV_END: begin
        if ((i_cur.phase == PH_DISP || i_cur.phase == PH_HELD) && i_cur.active) begin
          o_nxt.active = 1'b0;
          if (i_event.code == XD_ERROR && !i_cur.err) begin
            o_nxt.err = 1'b1;
            o_nxt.err_status = i_event.status;
          end
          o_do_done = 1'b1;
          o_done_to_fw = i_cur.admin;
          o_done.code = i_event.code;
          o_done.status = (i_event.code == XD_ERROR) ? o_nxt.err_status : '0;
          if (i_cur.phase == PH_HELD) begin
            o_nxt.phase = PH_DONE;
            o_do_cpl = 1'b1;
            o_cpl.dw0 = i_cur_words.dw0;
            o_cpl.dw1 = i_cur_words.dw1;
            o_cpl.status = o_nxt.err ? o_nxt.err_status : i_cur_words.status;
          end
        end
      end

      EV_REL: begin
        if (i_cur.phase == PH_DONE || i_cur.phase == PH_HWCPL) begin
          o_nxt.phase = PH_FREE;
          o_do_free = 1'b1;
          o_free_counted = 1'b1;
          o_cnt_dec = 1'b1;
        end
      end

      default: begin
        o_cnt_clear = 1'b1;
      end
    endcase
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_event.kind == EV_END |-> (i_cur.phase == PH_DISP || i_cur.phase == PH_HELD)
      && i_cur.active)
  else $error("ocn_tag_step: transfer end for a tag without an active transfer");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_event.kind == EV_REL |-> i_cur.phase == PH_DONE || i_cur.phase == PH_HWCPL)
  else $error("ocn_tag_step: release of a tag without a completion");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_event.kind == EV_ALLOC |-> i_cur.phase == PH_FREE)
  else $error("ocn_tag_step: allocation of a tag in use");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_event.kind != EV_QB && i_cur.phase == PH_HELD |-> i_cur.active)
  else $error("ocn_tag_step: held completion without an active transfer");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_do_xfer, o_do_done && i_event.kind == EV_XFER}
  ))
  else $error("ocn_tag_step: request both admitted and answered");
`endif

endmodule
