module tb_top;

  timeunit 1ps; timeprecision 1fs;

  import nen_pkg::*;
  import nen_model_dpi::*;
  import nen_model_time_dpi::*;
  import nen_gen_dpi::*;

  `include "top_env.svh"
  `include "top_cmds.svh"
  `include "top_time.svh"
  `include "top_axi.svh"
  `include "top_reset.svh"
  `include "top_r1.svh"
  `include "top_50ms.svh"

  // SCENARIO
  typedef enum int {
    ScenarioNone,
    ScenarioCmds,
    ScenarioTime,
    ScenarioAxi,
    ScenarioReset,
    ScenarioR1,
    Scenario50ms,
    ScenarioSmoke,
    ScenarioNotch,
    ScenarioAcq,
    ScenarioEpoch,
    ScenarioLock,
    ScenarioFe,
    ScenarioRegsMap,
    ScenarioCodes,
    ScenarioHold,
    ScenarioHoldAxi,
    ScenarioGate,
    ScenarioIfaceFe,
    ScenarioIfaceTime,
    ScenarioCmdRestart,
    ScenarioCmdLoss,
    ScenarioCmdOrder,
    ScenarioEventOrder,
    ScenarioNotchSnap,
    ScenarioFeCoreReset,
    ScenarioEpochSet,
    ScenarioEpochLoss,
    ScenarioEpochCommit,
    ScenarioEpochStrobe,
    ScenarioEpochFar
  } scenario_e;

  scenario_e scenario = ScenarioNone;

  task automatic finish_scenario();
    check(checks > 0, "no checks ran");
    $display("%0d checks, %0d cycles", checks, cycle);
    $display("PASS");
    $finish;
  endtask

  initial begin
    string name = "";
    void'($value$plusargs("scenario=%s", name));
    case (name)
      "cmds": scenario = ScenarioCmds;
      "time": scenario = ScenarioTime;
      "axi": scenario = ScenarioAxi;
      "reset": scenario = ScenarioReset;
      "r1": scenario = ScenarioR1;
      "50ms": scenario = Scenario50ms;
      "smoke": scenario = ScenarioSmoke;
      "notch": scenario = ScenarioNotch;
      "acq": scenario = ScenarioAcq;
      "epoch": scenario = ScenarioEpoch;
      "lock": scenario = ScenarioLock;
      "fe": scenario = ScenarioFe;
      "regs_map": scenario = ScenarioRegsMap;
      "codes": scenario = ScenarioCodes;
      "hold": scenario = ScenarioHold;
      "hold_axi": scenario = ScenarioHoldAxi;
      "gate": scenario = ScenarioGate;
      "iface_fe": scenario = ScenarioIfaceFe;
      "iface_time": scenario = ScenarioIfaceTime;
      "cmd_restart": scenario = ScenarioCmdRestart;
      "cmd_loss": scenario = ScenarioCmdLoss;
      "cmd_order": scenario = ScenarioCmdOrder;
      "event_order": scenario = ScenarioEventOrder;
      "notch_snap": scenario = ScenarioNotchSnap;
      "fe_core_reset": scenario = ScenarioFeCoreReset;
      "epoch_set": scenario = ScenarioEpochSet;
      "epoch_loss": scenario = ScenarioEpochLoss;
      "epoch_commit": scenario = ScenarioEpochCommit;
      "epoch_strobe": scenario = ScenarioEpochStrobe;
      "epoch_far": scenario = ScenarioEpochFar;
      default:
      $fatal(1, "no scenario '%s' (+scenario=cmds, time, axi, reset, r1, 50ms, smoke, notch, acq, epoch, lock, fe, regs_map, codes, hold, hold_axi, gate, iface_fe, iface_time, cmd_restart, cmd_loss, cmd_order, event_order, notch_snap, fe_core_reset, epoch_set, epoch_loss, epoch_commit, epoch_strobe or epoch_far)",
             name);
    endcase
  end

  // Every test of this bench runs on one build. Each scenario has an initial block of its own
  // and no branch around its task, so Verilator can split the long inlined body into functions
  // of a size that the C++ compiler handles quickly.
  initial begin
    wait (scenario == ScenarioCmds);
    run_cmds();
    finish_scenario();
  end

  initial begin
    wait (scenario == ScenarioTime);
    run_time();
    finish_scenario();
  end

  initial begin
    wait (scenario == ScenarioAxi);
    run_axi();
    finish_scenario();
  end

  initial begin
    wait (scenario == ScenarioReset);
    run_reset();
    finish_scenario();
  end

  initial begin
    wait (scenario == ScenarioR1);
    run_r1();
    finish_scenario();
  end

  initial begin
    wait (scenario == Scenario50ms);
    run_50ms();
    finish_scenario();
  end

  // These scenarios keep their helpers in a generate block each, where a name may differ in
  // meaning from the shared bench's.
  `include "top_smoke.svh"
  `include "top_notch.svh"
  `include "top_acq.svh"
  `include "top_epoch.svh"
  `include "top_lock.svh"
  `include "top_fe.svh"
  `include "regs_map.svh"
  `include "top_codes.svh"
  `include "top_hold.svh"
  `include "top_gate.svh"
  `include "top_iface_fe.svh"
  `include "top_iface_time.svh"
  `include "top_cmd_restart.svh"
  `include "top_cmd_loss.svh"
  `include "top_cmd_order.svh"
  `include "top_event_order.svh"
  `include "top_notch_snap.svh"
  `include "top_fe_core_reset.svh"
  `include "top_epoch_set.svh"
  `include "top_epoch_loss.svh"
  `include "top_epoch_commit.svh"
  `include "top_epoch_strobe.svh"
  `include "top_epoch_far.svh"

endmodule
