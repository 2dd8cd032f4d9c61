// Channel settings of the top-level benches, included in the module after it defines SampleRate and ChipRate.

// early taps ahead of the prompt, half a chip apart, noise tap at four chips
function automatic void default_taps(ref chan_cfg_t cfg);
  cfg.tap_offset[TapVeryEarly] = 10'sd64;
  cfg.tap_offset[TapEarly] = 10'sd32;
  cfg.tap_offset[TapPrompt] = 10'sd0;
  cfg.tap_offset[TapLate] = -10'sd32;
  cfg.tap_offset[TapVeryLate] = -10'sd64;
  cfg.tap_offset[TapNoise] = 10'sd256;
endfunction

// gain per unit of error, scaled by 2^scale, with the largest shift that keeps a 16-bit mantissa
function automatic loop_gain_t make_gain(real value, int scale);
  loop_gain_t gain = '0;
  real target = value * (2.0 ** scale);
  for (int shift = 63; shift >= 0; shift--) begin
    real mant = target / (2.0 ** shift);
    if (mant >= 16384.0 && mant < 32767.5) begin
      gain.mant  = LoopMantWidth'(longint'(mant));
      gain.shift = LoopShiftWidth'(shift);
      return gain;
    end
  end
  return gain;
endfunction

// third-order PLL (15 Hz unless given), first-order 1 Hz DLL at one chip spacing
function automatic loop_coef_t make_coef(real carrier, real integration, real pll_hz = 15.0);
  loop_coef_t coef = '0;
  real t = integration;
  real w = pll_hz / 0.7845;
  coef.pll_prop = make_gain(2.4 * w / SampleRate, 64);
  coef.pll_vel  = make_gain(1.1 * w * w * t / SampleRate, 64);
  coef.pll_acc  = make_gain(w * w * w * t * t / SampleRate, 64);
  coef.dll_prop = make_gain(4.0 * 1.0 * 0.5 / SampleRate, 66);
  coef.code_aid = make_gain(ChipRate / carrier, 48);
  return coef;
endfunction
