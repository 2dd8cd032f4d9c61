// Check count and xorshift stimulus of a testbench, included in its module after nen_tb_base.svh.
// The module sets TbRandomSeed first. A run with +keep_going reports every failed check and goes on,
// so the module passes only with failures at zero.

  int unsigned checks;
  int unsigned failures;
  bit          keep_going = $test$plusargs("keep_going");
  int unsigned rand_state = TbRandomSeed;

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (ok) return;
    failures++;
    if (keep_going) $display("FAIL [cycle %0d] %s", cycle, what);
    else $fatal(1, "[cycle %0d] %s", cycle, what);
  endfunction
