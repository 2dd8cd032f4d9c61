// Check count, xorshift random numbers and a watchdog, included in a testbench module.
// The module declares clk and cycle, and sets TbRandomSeed and TbWatchdogCycles before the include.

  // CHECKS
  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "[cycle %0d] %s", cycle, what);
  endfunction

  initial begin
    repeat (TbWatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", TbWatchdogCycles);
  end

  // RANDOM
  int unsigned rand_state = TbRandomSeed;

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic int unsigned pick(int unsigned n);
    return next_random() % n;
  endfunction
