// Closed-loop jitter testbench: the loop engine tracks correlator outputs from the C model.
module tb_loop_jitter;
  import nen_pkg::*;

  import "DPI-C" function int jitter_open(input string path);
  import "DPI-C" function int jitter_channels();
  import "DPI-C" function int jitter_dumps();
  import "DPI-C" function int jitter_valid(input int channel);
  import "DPI-C" function int jitter_mode(input int channel);
  import "DPI-C" function int jitter_coef(
    input int channel,
    input int k
  );
  import "DPI-C" function void jitter_dump(
    input int channel,
    output int acc[6]
  );
  import "DPI-C" function void jitter_update(
    input int channel,
    input int carr,
    input longint code
  );
  import "DPI-C" function int jitter_close();

  localparam int unsigned TbHalfPeriod = 1;
  localparam longint unsigned TbWatchdogCycles = 5_000_000;
  localparam int Generation = 1;

  `define NEN_TB_LOOP_DPI
  `include "nen_tb_base.svh"

  `include "nen_loop_dut.svh"

  int channels;
  int dumps;
  int expected_carr[72];
  longint expected_code[72];
  bit pending[72];
  int received;
  int checks;

  // UPDATES
  // Each update is checked against the reference model and then steers the correlator model.
  initial begin
    received = 0;
    checks   = 0;
    forever begin
      @(posedge clk);
      if (rst_n && stale_valid) $fatal(1, "loop_jitter: stale drop on channel %0d", stale_channel);
      if (rst_n && update_valid) begin
        int ch;
        ch = int'(update.channel);
        if (!pending[ch]) $fatal(1, "loop_jitter: unexpected update on channel %0d", ch);
        if (int'(update.generation) != Generation || update.carr_correction != expected_carr[ch] ||
            longint'(update.code_correction) != expected_code[ch]) begin
          $fatal(1, "loop_jitter: channel %0d update carr %0d code %0d, model carr %0d code %0d",
                 ch, update.carr_correction, longint'(update.code_correction), expected_carr[ch],
                 expected_code[ch]);
        end
        jitter_update(ch, update.carr_correction, longint'(update.code_correction));
        pending[ch] = 1'b0;
        received++;
        checks++;
      end
    end
  end

  task automatic write_coef(input int channel, input int values[17]);
    @(negedge clk);
    coef_valid = 1'b1;
    coef.channel = channel_t'(channel);
    coef.coef = loop_coef(values);
    while (!coef_ready) @(negedge clk);
    loop_dpi_coef(channel, values);
    @(negedge clk);
    coef_valid = 1'b0;
    @(negedge clk);
    commit_valid = 1'b1;
    commit.channel = channel_t'(channel);
    commit.generation = channel_gen_t'(Generation);
    while (!commit_ready) @(negedge clk);
    loop_dpi_commit(channel, Generation);
    @(negedge clk);
    commit_valid = 1'b0;
  endtask

  initial begin
    string path;
    int values[17];
    int status;

    hold_in_reset();
    foreach (pending[ch]) pending[ch] = 1'b0;
    if (!$value$plusargs("params=%s", path)) $fatal(1, "loop_jitter: no +params file");
    status = jitter_open(path);
    if (status != 0) $fatal(1, "loop_jitter: cannot read %s (%0d)", path, status);
    channels = jitter_channels();
    dumps = jitter_dumps();
    loop_dpi_reset();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int ch = 0; ch < channels; ch++) begin
      for (int k = 0; k < 17; k++) values[k] = jitter_coef(ch, k);
      write_coef(ch, values);
    end

    // one dump per channel, back to back, then wait for every update
    for (int k = 0; k < dumps; k++) begin
      for (int ch = 0; ch < channels; ch++) begin
        int acc  [6];
        int kind;
        int valid;
        int mode;
        valid = jitter_valid(ch);
        mode = jitter_mode(ch);
        jitter_dump(ch, acc);
        dump = '0;
        dump.channel = channel_t'(ch);
        dump.generation = channel_gen_t'(Generation);
        dump.mode = (mode == 2) ? ModeHybrid : ModeScalar;
        dump.flags.valid = 1'(valid);
        dump.dump_count = k + 1;
        dump.acc[TapEarly] = '{i: acc[0], q: acc[1]};
        dump.acc[TapPrompt] = '{i: acc[2], q: acc[3]};
        dump.acc[TapLate] = '{i: acc[4], q: acc[5]};
        dump_valid = 1'b1;
        while (!dump_ready) @(negedge clk);
        kind = loop_dpi_process(ch, Generation, mode, valid, acc, expected_carr[ch], expected_code[ch]);
        if (kind != 1) $fatal(1, "loop_jitter: model gave no update");
        pending[ch] = 1'b1;
        @(negedge clk);
        dump_valid = 1'b0;
      end
      while (received < (k + 1) * channels) @(negedge clk);
    end

    status = jitter_close();
    if (status != 0) $fatal(1, "loop_jitter: cannot write the error log");
    if (checks != dumps * channels)
      $fatal(1, "loop_jitter: %0d updates for %0d dumps", checks, dumps * channels);
    $display("loop_jitter: %0d dumps on %0d channels tracked, every update bit-exact, %0d cycles",
             dumps, channels, cycle);
    $display("PASS");
    $finish;
  end

endmodule
