module tb_top #(
    parameter int SCENARIO = 0
);

  timeunit 1ps; timeprecision 1fs;

  import nen_pkg::*;
  import nen_model_dpi::*;
  import nen_model_time_dpi::*;
  import nen_gen_dpi::*;

  localparam int ScenarioCmds = 1;
  localparam int ScenarioTime = 2;
  localparam int ScenarioAxi = 3;
  localparam int ScenarioReset = 4;
  localparam int ScenarioR1 = 5;
  localparam int Scenario50ms = 6;

  `include "top_env.svh"
  `include "top_cmds.svh"
  `include "top_time.svh"
  `include "top_axi.svh"
  `include "top_reset.svh"
  `include "top_r1.svh"
  `include "top_50ms.svh"

  // A constant scenario leaves the tasks of the others out of the build.
  initial begin
    case (SCENARIO)
      ScenarioCmds: run_cmds();
      ScenarioTime: run_time();
      ScenarioAxi: run_axi();
      ScenarioReset: run_reset();
      ScenarioR1: run_r1();
      Scenario50ms: run_50ms();
      default: $fatal(1, "no scenario %0d", SCENARIO);
    endcase
    check(checks > 0, "no checks ran");
    $display("%0d checks, %0d cycles", checks, cycle);
    $display("PASS");
    $finish;
  end

endmodule
