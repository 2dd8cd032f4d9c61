  // DRIVE CLOCK
  // Inputs are driven DriveDelay after the rising edge, in the module's own time unit, as from a
  // register. The RAM wrappers on the macro models load their input stage on the falling edge, so
  // a change there would be missed.
  logic drive_clk;
  assign #(DriveDelay) drive_clk = clk;
