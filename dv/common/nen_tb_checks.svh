// Check count, xorshift random numbers and a watchdog of a testbench without nen_tb_base.svh.
// The module declares clk and cycle, sets TbRandomSeed and TbWatchdogCycles before the include, and
// passes only with failures at zero.

  `include "dv/common/nen_tb_check.svh"

  // WATCHDOG
  initial begin
    repeat (TbWatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", TbWatchdogCycles);
  end

  function automatic int unsigned pick(int unsigned n);
    return next_random() % n;
  endfunction
