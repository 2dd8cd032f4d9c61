// End of a testbench that counts its checks and errors, included in its module.

  // VERDICT
  task automatic tb_verdict(input int unsigned check_count, input int unsigned error_count);
    if (error_count == 0 && check_count > 0) begin
      $display("%0d checks", check_count);
      $display("PASS");
    end else begin
      $fatal(1, "%0d errors", error_count);
    end
    $finish;
  endtask
