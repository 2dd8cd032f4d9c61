module tb_dv_loop_closure;

  timeunit 1ns; timeprecision 1ps;

  import nen_pkg::*;
  import nen_model_dpi::*;
  import nen_gen_dpi::*;

  localparam real SampleRate = 48.0e6;
  localparam real ChipRate = 1.023e6;
  localparam real Carrier = 1575.42e6;
  localparam longint StartBlock = 4;
  localparam longint ChainStep = 2048;  // samples per testbench cycle
  localparam longint RunAhead = 1024;  // samples the channels stay behind the ring

  // Two C/A signals at 45 dB-Hz. Channels 0 and 1 use the default taps, channels 2 and 3 the same
  // taps mirrored (early behind the prompt), each from the same start errors against the truth.
  localparam int unsigned Signals = 2;
  localparam real Cn0 = 45.0;
  localparam real Doppler[Signals] = '{1700.0, -2500.0};
  localparam int PrnStages[Signals][2] = '{'{5, 9}, '{2, 6}};
  localparam int Prn[Signals] = '{4, 1};
  localparam real CodeAtZero = 968.0;

  localparam int unsigned Channels = 4;
  localparam int Signal[Channels] = '{0, 1, 0, 1};
  localparam bit Mirrored[Channels] = '{0, 0, 1, 1};
  localparam real CodeError[Channels] = '{0.2, -0.2, 0.2, -0.2};  // chip
  localparam real FreqError[Channels] = '{4.0, -4.0, 4.0, -4.0};  // Hz

  // LOCK CRITERIA
  // The DLL from make_coef is first order with dll_prop = 4 Bn (1 - d/2) / fs, and the normalized discriminator
  // reads e / (1 - d/2), so a code error decays as e0 exp(-4 Bn t). From 0.2 chip with Bn = 1 Hz it is 0.018 chip
  // at 0.6 s, and the thermal jitter at 45 dB-Hz, d = 1 and T = 1 ms, sqrt(Bn d / (2 C/N0) (1 + 2 / (T C/N0 (2 - d)))),
  // is 0.0041 chip, so the bound is 0.018 + 5 x 0.0041 = 0.04 chip. The 15 Hz third-order PLL (w = Bn / 0.7845 =
  // 19.1 rad/s) has its slow closed-loop poles at w (-0.148 +- 0.673j), so its phase error after a 4 Hz step rings
  // inside 0.104 exp(-2.84 t) cycle, which is 0.025 cycle at 0.5 s. With five times the jitter of
  // sqrt(Bn / C/N0 (1 + 1 / (2 T C/N0))) = 0.0035 cycle the bound is 0.043 cycle around the nearest half cycle,
  // well inside the quarter cycle that a slip would cross.
  localparam real CodeSettle = 0.6;  // s
  localparam real CodeBound = 0.04;  // chip
  localparam real CarrierSettle = 0.5;  // s
  localparam real CarrierBound = 0.043;  // cycle
  localparam real RunTime = 0.7;  // s
  localparam real MirroredGrowth = 2.0;  // times the start error

  localparam int unsigned TbHalfPeriod = 1;
  localparam longint unsigned TbWatchdogCycles = 20_000;

  `include "nen_tb_base.svh"
  `include "nen_chan_setup.svh"

  int unsigned checks;
  int unsigned failures;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("ERROR: %s", what);
    end
  endfunction

  // G2 output mask of a C/A PRN from its two phase selector stages
  function automatic code_cfg_t ca_code(int first_stage, int second_stage);
    code_cfg_t code = CodeCfgGpsCa;
    code.g2_output = LfsrWidth'((1 << (first_stage - 1)) | (1 << (second_stage - 1)));
    return code;
  endfunction

  function automatic real frac_of(real x);
    return x - $floor(x);
  endfunction

  function automatic real wrap(real x, real period);
    return x - period * $floor(x / period + 0.5);
  endfunction

  // Start state from the generator's truth at the first sample of the start block, moved by the code
  // and frequency errors of the channel.
  function automatic chan_cfg_t start_cfg(chandle generator, int k);
    chan_cfg_t cfg = '0;
    int s = Signal[k];
    longint first = StartBlock * 512;
    code_cfg_t code = ca_code(PrnStages[s][0], PrnStages[s][1]);
    real length = real'(code.length);
    real chips = nen_gen_dpi_code_phase(generator, s, first) + CodeError[k];
    real position = chips - length * $floor(chips / length);
    real cycles = nen_gen_dpi_carrier_phase(generator, s, first);
    real doppler = Doppler[s] + FreqError[k];
    cfg.code = code;
    default_taps(cfg);
    if (Mirrored[k]) begin
      for (int t = TapVeryEarly; t <= TapVeryLate; t++) cfg.tap_offset[t] = -cfg.tap_offset[t];
    end
    cfg.mode = ModeScalar;
    cfg.int_periods = IntPeriodsWidth'(1);
    cfg.first_dump_epoch = 32'd1;
    cfg.carr_step = CarrPhaseWidth'(longint'(doppler / SampleRate * 4294967296.0));
    cfg.carr_phase = CarrPhaseWidth'(longint'(frac_of(cycles) * 4294967296.0));
    cfg.code_step = CodeFracWidth'(longint'(ChipRate * (1.0 + doppler / Carrier) / SampleRate * 281474976710656.0));
    cfg.code_chip = CodeChipWidth'(longint'($floor(position)));
    cfg.code_frac = CodeFracWidth'(longint'(frac_of(position) * 281474976710656.0));
    cfg.start_block = block_num_t'(StartBlock);
    cfg.code_state = model_start_state(cfg);
    return cfg;
  endfunction

  // prompt position minus the truth, in chips
  function automatic real code_error_at(chandle generator, chandle model, int k, longint n);
    real chip = real'(nen_model_state_field(model, StateK));
    real fraction = real'(nen_model_state_field(model, StateF)) / 281474976710656.0;
    return wrap(chip + fraction - nen_gen_dpi_code_phase(generator, Signal[k], n), 1023.0);
  endfunction

  // replica carrier phase minus the truth, in cycles
  function automatic real carrier_error_at(chandle generator, chandle model, int k, longint n);
    real whole = real'(int'(nen_model_state_field(model, StateW)));
    real fraction = real'(nen_model_state_field(model, StateP)) / 4294967296.0;
    return whole + fraction - nen_gen_dpi_carrier_phase(generator, Signal[k], n);
  endfunction

  task automatic chain_run();
    string args = "--seed 83";
    chandle gen;
    chandle fe = nen_model_fe_new();
    chandle ring = nen_model_ring_new();
    chandle loop = nen_model_loop_new();
    chandle model[Channels];
    fe_cfg_t fe_cfg = '0;
    longint first = StartBlock * 512;
    longint last = first + longint'(RunTime * SampleRate);
    longint index = 0;
    real code_error[Channels];
    real carrier_error[Channels];
    real worst_code[Channels];
    real worst_carrier[Channels];
    real half_cycle[Channels];
    bit carrier_settled[Channels];
    int code_checks[Channels];
    int carrier_checks[Channels];
    longint report_at = first;

    for (int s = 0; s < Signals; s++) begin
      args = {
        args,
        $sformatf(" --ca prn=%0d,cn0=%.1f,dopp=%.1f,code=%.1f", Prn[s], Cn0, Doppler[s], CodeAtZero)
      };
    end
    gen = nen_gen_dpi_open(args);
    if (gen == null) $fatal(1, "generator refused %s", args);
    fe_cfg.gain = 8'd32;
    model_fe_commit(fe, fe_cfg);

    // CHANNELS
    for (int k = 0; k < Channels; k++) begin
      model[k] = nen_model_chan_new(k);
      if (model_chan_start(model[k], start_cfg(gen, k)) != 0)
        $fatal(1, "channel %0d refused its start", k);
      nen_model_chan_set_generation(model[k], 1);
      model_loop_coef(loop, k, make_coef(Carrier, 1.0e-3));
      nen_model_loop_commit(loop, k, 1);
      worst_code[k] = 0.0;
      worst_carrier[k] = 0.0;
      carrier_settled[k] = 1'b0;
      code_checks[k] = 0;
      carrier_checks[k] = 0;
    end

    // CHAIN
    while (index < last + RunAhead) begin
      longint upto = index + ChainStep;
      longint n;
      real t;
      @(posedge clk);

      for (; index < upto; index++) begin
        byte unsigned s = nen_gen_dpi_next(gen);
        void'(nen_model_fe_feed(fe, ring, index, 1, int'(signed'(s[3:0])), int'(signed'(s[7:4]))));
      end

      for (int k = 0; k < Channels; k++) begin
        int r;
        dump_t d;
        loop_update_t u;
        int waits = 0;
        forever begin
          r = nen_model_chan_run(model[k], ring, upto - RunAhead);
          if (r < 0) $fatal(1, "channel %0d: model run failed", k);
          while (model_dump_pop(
              model[k], d
          )) begin
            if (model_loop_dump(loop, d, u) != 1) $fatal(1, "channel %0d: no loop update", k);
            void'(nen_model_chan_update(
                model[k],
                int'(u.generation),
                int'(u.carr_correction),
                longint'(signed'(u.code_correction))
            ));
          end
          if (r != RunWait) break;
          if (++waits > 4)
            $fatal(1, "channel %0d: still waiting for its update at sample %0d", k, upto);
        end
      end

      // ERRORS AGAINST THE TRUTH
      n = upto - RunAhead;
      t = real'(n - first) / SampleRate;
      if (n <= first) continue;
      for (int k = 0; k < Channels; k++) begin
        real size;
        if (nen_model_state_field(model[k], StateN) != n) begin
          $fatal(1, "channel %0d at sample %0d, expected %0d", k, nen_model_state_field(
                 model[k], StateN), n);
        end
        code_error[k] = code_error_at(gen, model[k], k, n);
        carrier_error[k] = carrier_error_at(gen, model[k], k, n);
        if (Mirrored[k]) continue;

        if (t >= CodeSettle) begin
          size = (code_error[k] < 0.0) ? -code_error[k] : code_error[k];
          if (size > worst_code[k]) worst_code[k] = size;
          code_checks[k]++;
          check(size < CodeBound, $sformatf(
                "channel %0d at %.3f s: code error %.4f chip, bound %.3f",
                k,
                t,
                code_error[k],
                CodeBound
                ));
        end

        if (t >= CarrierSettle) begin
          if (!carrier_settled[k]) begin
            half_cycle[k] = $floor(2.0 * carrier_error[k] + 0.5) / 2.0;
            carrier_settled[k] = 1'b1;
          end
          size = carrier_error[k] - half_cycle[k];
          if (size < 0.0) size = -size;
          if (size > worst_carrier[k]) worst_carrier[k] = size;
          carrier_checks[k]++;
          check(size < CarrierBound, $sformatf(
                "channel %0d at %.3f s: carrier error %.4f cycle from its lock point, bound %.3f",
                k,
                t,
                carrier_error[k] - half_cycle[k],
                CarrierBound
                ));
        end
      end

      if (n >= report_at) begin
        $display(
            "%.3f s: code error %.4f %.4f %.4f %.4f chip, carrier error %.4f %.4f %.4f %.4f cycle",
            t, code_error[0], code_error[1], code_error[2], code_error[3], wrap(carrier_error[0],
                                                                                0.5), wrap(
            carrier_error[1], 0.5), wrap(carrier_error[2], 0.5), wrap(carrier_error[3], 0.5));
        report_at += longint'(0.05 * SampleRate);
      end
    end

    // MIRRORED TAPS
    // The same start with the early taps behind the prompt must push the code error away from zero.
    for (int k = 0; k < Channels; k++) begin
      if (!Mirrored[k]) continue;
      check(code_error[k] / CodeError[k] > MirroredGrowth, $sformatf(
            "channel %0d with mirrored taps: code error %.4f chip at the end, started at %.1f",
            k,
            code_error[k],
            CodeError[k]
            ));
    end

    // SUMMARY
    for (int k = 0; k < Channels; k++) begin
      if (Mirrored[k]) begin
        $display("channel %0d (mirrored taps): start %.1f chip, end %.4f chip", k, CodeError[k],
                 code_error[k]);
      end else begin
        $display(
            "channel %0d: start %.1f chip %.1f Hz, worst code error %.4f chip over %0d checks, worst carrier error %.4f cycle over %0d checks",
            k, CodeError[k], FreqError[k], worst_code[k], code_checks[k], worst_carrier[k],
            carrier_checks[k]);
        check(code_checks[k] > 0 && carrier_checks[k] > 0, $sformatf(
              "channel %0d: no lock checks ran", k));
      end
    end
  endtask

  initial begin
    chain_run();
    if (failures > 0) $fatal(1, "%0d of %0d checks failed", failures, checks);
    $display("%0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule
