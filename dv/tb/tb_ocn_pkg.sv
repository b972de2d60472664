package tb_ocn_pkg;
  import ocn_pkg::*;
  import tb_ocn_check_pkg::*;

  // reference model
  import "DPI-C" function void ocn_model_sizes(
    input int num_func,
    input int num_ioq,
    input int num_vec,
    input int num_ns,
    input int num_tag,
    input int fetch_slots,
    input int data_slots
  );
  import "DPI-C" function void ocn_model_init(
    input int sgl_en,
    input int pi_en,
    input int virt_en
  );
  import "DPI-C" function void ocn_model_hw_reset(input longint cycle);
  import "DPI-C" function void ocn_model_set_verbose(input int level);
  import "DPI-C" function int ocn_model_error_count();
  import "DPI-C" function string ocn_model_error(input int index);
  import "DPI-C" function int ocn_model_pending();
  import "DPI-C" function string ocn_model_pending_text();
  import "DPI-C" function int ocn_model_final();
  import "DPI-C" function void ocn_model_host_sw_write(
    input longint addr,
    input int value
  );
  import "DPI-C" function void ocn_model_buf_sw_write(
    input longint addr,
    input int value
  );
  import "DPI-C" function void ocn_model_host_error_range(
    input longint addr,
    input longint length,
    input int on_read,
    input int on_write
  );
  import "DPI-C" function void ocn_model_buf_error_range(
    input longint addr,
    input longint length,
    input int on_read,
    input int on_write
  );
  import "DPI-C" function void ocn_model_host_final_byte(
    input longint addr,
    input int value
  );
  import "DPI-C" function void ocn_model_buf_final_byte(
    input longint addr,
    input int value
  );
  import "DPI-C" function void ocn_model_bar_write(
    input longint cycle,
    input int addr,
    input longint data,
    input int strb
  );
  import "DPI-C" function void ocn_model_bar_read(
    input longint cycle,
    input int addr,
    input longint data
  );
  import "DPI-C" function void ocn_model_bar_read_at(
    input longint cycle,
    input longint ar_cycle,
    input int addr,
    input longint data
  );
  import "DPI-C" function void ocn_model_levels(
    input longint cycle,
    input longint msix_en,
    input longint func_mask
  );
  import "DPI-C" function void ocn_model_ctl_req(
    input longint cycle,
    input bit [$bits(ctl_req_t)-1:0] req
  );
  import "DPI-C" function void ocn_model_ctl_rsp(
    input longint cycle,
    input bit [$bits(ctl_rsp_t)-1:0] rsp
  );
  import "DPI-C" function void ocn_model_adm_cmd(
    input longint cycle,
    input bit [$bits(adm_cmd_t)-1:0] msg
  );
  import "DPI-C" function void ocn_model_be_cmd(
    input longint cycle,
    input bit [$bits(be_cmd_t)-1:0] msg
  );
  import "DPI-C" function void ocn_model_xfer_msg(
    input longint cycle,
    input int source,
    input bit [$bits(xfer_msg_t)-1:0] msg
  );
  import "DPI-C" function void ocn_model_xfer_done(
    input longint cycle,
    input int source,
    input bit [$bits(xfer_done_t)-1:0] msg
  );
  import "DPI-C" function void ocn_model_evt(
    input longint cycle,
    input bit [$bits(evt_t)-1:0] msg
  );
  import "DPI-C" function void ocn_model_host_wbeat(
    input longint cycle,
    input int seq,
    input longint aw_cycle,
    input longint addr,
    input int func,
    input bit [255:0] data,
    input bit [31:0] strb,
    input int last
  );
  import "DPI-C" function void ocn_model_host_b(
    input longint cycle,
    input int seq,
    input int resp
  );
  import "DPI-C" function void ocn_model_host_aw(
    input longint cycle,
    input int seq,
    input int beats
  );
  import "DPI-C" function void ocn_model_host_cycle(
    input longint cycle,
    input int aw_stall
  );
  import "DPI-C" function void ocn_model_buf_wbeat(
    input longint cycle,
    input int seq,
    input longint aw_cycle,
    input longint addr,
    input bit [255:0] data,
    input bit [31:0] strb,
    input int last
  );
  import "DPI-C" function void ocn_model_buf_b(
    input longint cycle,
    input int seq,
    input int resp
  );
  import "DPI-C" function void ocn_model_host_ar(
    input longint cycle,
    input longint addr,
    input int beats,
    input int func
  );
  import "DPI-C" function void ocn_model_host_rlast(
    input longint cycle,
    input longint addr,
    input int func
  );
  import "DPI-C" function int ocn_model_csts(input int func);
  import "DPI-C" function int ocn_model_msix_sent(
    input int func,
    input int vector
  );
  import "DPI-C" function int ocn_model_msix_expected(
    input int func,
    input int vector
  );
  import "DPI-C" function int ocn_model_pba(
    input int func,
    input int vector
  );
  import "DPI-C" function int ocn_model_events_seen(
    input int func,
    input int etype
  );
  import "DPI-C" function int ocn_model_cq_peak(
    input int func,
    input int qid
  );

  localparam int SRC_BE = 0;
  localparam int SRC_FW = 1;

  // percent chance of a random event in one cycle
  function automatic bit chance(int percent);
    return percent > 0 && int'($urandom_range(99)) < percent;
  endfunction

  `include "tb_ocn_axi_mem.svh"
  `include "tb_ocn_bar.svh"
  `include "tb_ocn_fw.svh"
  `include "tb_ocn_be.svh"
  `include "tb_ocn_host_sw.svh"
  `include "tb_ocn_env.svh"
  `include "tb_ocn_tests.svh"
  `include "tb_ocn_tests_sgl_pi.svh"
  `include "tb_ocn_traffic.svh"
  `include "tb_ocn_tests_traffic.svh"
  `include "tb_ocn_tests_random.svh"

endpackage
