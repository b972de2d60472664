package tb_ocn_check_pkg;

  bit failed = 1'b0;
  string fail_text = "";

  // the first failure is the one reported
  function automatic void tb_fail(string text);
    if (!failed) begin
      failed = 1'b1;
      fail_text = text;
      $display("tb: %s", text);
    end
  endfunction

endpackage
