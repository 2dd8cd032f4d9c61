module tb_dv_model_selftest;

  import nen_pkg::*;
  import nen_model_dpi::*;

  // The C cases run inside one DPI call, which enforces its own CPU-time limit in place of a cycle watchdog.
  import "DPI-C" function int nen_model_selftest(input string path, output int checks);

  int unsigned checks;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "%s", what);
  endfunction

  // The SystemVerilog wrappers carry every field across: a channel started from a chan_cfg_t dumps at the sample the
  // closed form gives, and loop dumps come back with the outcome the loop chapter states.
  task automatic glue_checks();
    chandle    ch = nen_model_chan_new(37);
    chandle    ring = nen_model_ring_new();
    chandle    loop = nen_model_loop_new();
    chan_cfg_t cfg = '0;
    dump_t     d;
    loop_update_t u;
    longint    first;

    for (int w = 0; w < 4; w++) nen_model_code_ram_write(100 + w, 64'h0);
    for (longint n = 512; n < 512 + 2048; n++) nen_model_ring_write(ring, n, 8'h03);
    cfg.code.source = CodeMemory;
    cfg.code.length = 200;
    cfg.code.memory_base = 100;
    cfg.mode = ModeVector;
    cfg.int_periods = 1;
    cfg.first_dump_epoch = 1;
    cfg.code_step = 48'h1000_0000_0000;  // 1/16 chip per sample
    cfg.code_chip = 150;
    cfg.start_block = 1;
    check(model_chan_start(ch, cfg) == 0, "start refused");
    check(nen_model_chan_run(ch, ring, 512 + 2048) == RunDone, "run");
    check(model_dump_pop(ch, d), "no dump");
    first = 512 + 50 * 16;
    check(d.index == sample_index_t'(first) && d.code_epoch == 1 && d.dump_count == 1 && d.channel == 37,
          $sformatf("dump at %0d epoch %0d, expected %0d epoch 1", d.index, d.code_epoch, first));
    check(d.acc[TapPrompt].i == 7 * 3 * 800 && d.acc[TapPrompt].q == -3 * 0 - 0, "prompt accumulator");
    check(d.mode == ModeVector && d.flags.valid, "dump mode and flags");
    check(nen_model_state_field(ch, StateN) == 512 + 2048, "state index");

    nen_model_loop_commit(loop, 37, 4);
    d.generation = 4;
    d.mode = ModeScalar;
    d.acc[TapEarly].i = 1000;
    d.acc[TapLate].i = 1000;
    d.acc[TapPrompt].i = 2000;
    d.acc[TapPrompt].q = 0;
    check(model_loop_dump(loop, d, u) == 1 && u.carr_correction == 0 && u.code_correction == 0 && u.generation == 4,
          "zero-error scalar dump");
    d.mode = ModeVector;
    check(model_loop_dump(loop, d, u) == 0, "vector dump gave an update");
    d.generation = 3;
    check(model_loop_dump(loop, d, u) == -1, "stale dump taken");
  endtask

  initial begin
    int c_checks;
    int failures;
    glue_checks();
    failures = nen_model_selftest("dv/tests/cases/model_selftest.txt", c_checks);
    $display("checks %0d, failures %0d", checks + c_checks, failures);
    if (failures != 0 || c_checks == 0) $fatal(1, "model self-test failed");
    $display("PASS");
    $finish;
  end

endmodule
