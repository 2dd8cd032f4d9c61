// Frame schedule, widths and types shared by the stages of the loop engine.
package nen_loop_pkg;
  import nen_pkg::*;

  localparam int unsigned FrameCycles = 16;
  localparam int unsigned Slots = 4;  // frames a dump spends in flight
  localparam int unsigned Offsets = Slots * FrameCycles;
  localparam int unsigned CordicWidth = 24;
  localparam int unsigned CordicFraction = 5;
  localparam int unsigned ValueWidth = 16;
  localparam int unsigned CrossWidth = 33;
  localparam int unsigned StateWidth = LoopStateWidth;
  localparam int unsigned CodeShift = StateWidth - CodeFracWidth;
  localparam logic [LoopShiftWidth:0] RawShift = 7'd16;  // product taken as it is

  // OFFSETS FROM ISSUE
  localparam int unsigned OffEarlyRead = 1;
  localparam int unsigned OffEarlyData = 2;
  localparam int unsigned OffCoefRead = 2;
  localparam int unsigned OffCoefData = 3;
  localparam int unsigned OffCordicEarly = 1;
  localparam int unsigned OffCordicLate = 2;
  localparam int unsigned OffCordicPrompt = 3;
  localparam int unsigned OffCross0 = 3;  // four products for cross and dot
  localparam int unsigned OffCordicFll = 13;
  localparam int unsigned CordicLatency = 18;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned AddLatency = 2;
  localparam int unsigned OffCordicLinear = OffCordicLate + CordicLatency + 1;
  localparam int unsigned OffMulPll = 23;
  localparam int unsigned OffMulFll = 32;
  localparam int unsigned OffLateRead = 35;
  localparam int unsigned OffMulDllProp = 42;
  localparam int unsigned OffMulAidHigh = 43;
  localparam int unsigned OffMulAidLow = 44;
  localparam int unsigned OffMulDllVel = 45;
  localparam int unsigned OffCheckRead = 52;
  localparam int unsigned OffWriteBack = 54;
  localparam int unsigned PhaseCommit = 8;
  localparam int unsigned PhaseCoef = 10;

  // derived offsets
  localparam int unsigned OffEp = OffCordicPrompt + CordicLatency;
  localparam int unsigned OffEf = OffCordicFll + CordicLatency;
  localparam int unsigned OffEc = OffCordicLinear + CordicLatency;
  localparam int unsigned OffMagEarly = OffCordicEarly + CordicLatency;
  localparam int unsigned OffMagLate = OffCordicLate + CordicLatency;
  localparam int unsigned OffLateData = OffLateRead + 1;
  localparam int unsigned OffCheckData = OffCheckRead + 1;
  localparam int unsigned OffSumU2 = OffMulFll + MulLatency;  // pll_vel + fll_vel terms
  localparam int unsigned OffSumU3 = OffSumU2 + 1;  // pll_acc + fll_acc terms
  localparam int unsigned OffSumV = OffSumU2 + AddLatency;  // F + u2
  localparam int unsigned OffSumRate = OffSumU3 + AddLatency;  // R' = R + u3
  localparam int unsigned OffSumY = OffSumV + AddLatency;  // F + u2 + prop
  localparam int unsigned OffSumFreq = OffSumRate + AddLatency;  // F' = V + R'
  localparam int unsigned OffSumCarr = OffSumY + AddLatency;  // C = Y + R'
  localparam int unsigned OffSumZ1 = OffMulAidHigh + MulLatency;  // dll_prop + aid high
  localparam int unsigned OffSumZ2 = OffMulDllVel + MulLatency;  // + aid low
  localparam int unsigned OffSumCode = OffSumZ2;  // G' = G + dll_vel
  localparam int unsigned OffSumK = OffSumZ2 + AddLatency;  // K = Z2 + G'

  // slot holding the dump at a given offset
  localparam int unsigned SlotPll = (OffMulPll - 1) / FrameCycles;
  localparam int unsigned SlotFllVel = (OffMulFll - 1) / FrameCycles;
  localparam int unsigned SlotCode = (OffMulDllProp - 1) / FrameCycles;
  localparam int unsigned SlotDone = (OffWriteBack - 1) / FrameCycles;

  typedef logic signed [ValueWidth-1:0] value_t;
  typedef logic [StateWidth-1:0] wide_t;
  typedef struct packed {
    channel_t     channel;
    channel_gen_t generation;
    chan_mode_e   mode;
    logic         valid;
  } header_t;

  typedef struct packed {
    value_t early_i;
    value_t early_q;
    value_t prompt_i;
    value_t prompt_q;
    value_t late_i;
    value_t late_q;
  } values_t;

  typedef struct packed {
    header_t header;
    values_t values;
  } entry_t;

  typedef struct packed {
    channel_t     channel;
    channel_gen_t generation;
    chan_mode_e   mode;
    logic         dump_valid;
    logic         changed;     // mode differs from the state
    logic         previous;    // previous prompt usable by the FLL
    value_t       prompt_i;
    value_t       prompt_q;
    loop_coef_t   coef;
  } slot_t;

  typedef struct packed {
    wide_t carr_freq;
    wide_t carr_rate;
    wide_t code_freq;
  } filter_t;

  function automatic logic is_vector(chan_mode_e mode);
    return mode != ModeScalar && mode != ModeHybrid;
  endfunction

  function automatic logic signed [CordicWidth-1:0] to_cordic(value_t value);
    return CordicWidth'(value) <<< CordicFraction;
  endfunction

endpackage
