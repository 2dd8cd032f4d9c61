// Time base under test with its clock, and the epoch schedule stimulus and expectation, included in
// a testbench module that imports nen_pkg.

  // DEVICE UNDER TEST
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  time_cfg_t cfg;
  time_commit_t commit;
  time_t time_base;
  logic pps;
  logic pps_edge;
  logic [PpsErrorWidth-1:0] pps_error;
  time_status_t status;
  logic [NEN_CFG_DEFAULT.event_inputs-1:0] event_pins = '0;
  logic rec_valid;
  logic rec_ready;
  record_t rec;
  epoch_sched_t epoch;
  logic epoch_advance = 1'b0;

  always #1.3 clk = !clk;

  nen_time #(
      .CFG(NEN_CFG_DEFAULT)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .commit_i       (commit),
      .time_o         (time_base),
      .pps_o          (pps),
      .pps_edge_o     (pps_edge),
      .pps_error_o    (pps_error),
      .status_o       (status),
      .event_i        (event_pins),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready),
      .rec_o          (rec),
      .epoch_o        (epoch),
      .epoch_advance_i(epoch_advance)
  );

  task automatic tick(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  // EPOCH SCHEDULE
  // expectation, set by the stimulus in the cycle it acts
  bit epoch_expect_valid = 0;
  int unsigned epoch_number;
  longint unsigned epoch_index;
  longint epoch_offset;

  // The epoch output against the expectation, empty when it matches.
  function automatic string epoch_mismatch();
    if (epoch.valid !== epoch_expect_valid) begin
      return $sformatf("epoch valid %b, expected %b", epoch.valid, epoch_expect_valid);
    end
    if (epoch.valid && (epoch.number !== epoch_number || epoch.band0_index !== epoch_index ||
                        epoch.band1_index !== epoch_index + epoch_offset)) begin
      return $sformatf("epoch %0d %h %h, expected %0d %h %h", epoch.number, epoch.band0_index,
                       epoch.band1_index, epoch_number, epoch_index, epoch_index + epoch_offset);
    end
    return "";
  endfunction

  task automatic epoch_commit(bit enable, longint unsigned first, int unsigned period, int offset);
    cfg.epoch_enable = enable;
    cfg.epoch_first = first;
    cfg.epoch_period = period;
    cfg.epoch_band1_offset = offset;
    commit = '0;
    commit.epoch = 1'b1;
    tick();
    commit = '0;
    epoch_expect_valid = 0;
    tick();
    // valid two cycles after the commit
    epoch_expect_valid = enable;
    epoch_number = 0;
    epoch_index = first;
    epoch_offset = longint'(offset);
  endtask

  task automatic epoch_step();
    epoch_advance = 1'b1;
    tick();
    epoch_advance = 1'b0;
    epoch_expect_valid = 0;
    tick();
    epoch_expect_valid = 1;
    epoch_number++;
    epoch_index += longint'(cfg.epoch_period);
  endtask
