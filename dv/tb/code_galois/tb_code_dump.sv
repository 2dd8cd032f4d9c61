// Bench that runs LFSR code jobs from a file through nen_code and writes the chips it produced.
module tb_code_dump;
  timeunit 1ps; timeprecision 1ps;

  import nen_pkg::*;

  localparam longint WatchdogCycles = 5_000_000;
  localparam int MaxJobs = 256;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1302 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  logic           req_valid;
  logic           req_ready;
  code_fill_req_t req;
  logic           rsp_valid;
  logic           rsp_ready;
  code_fill_rsp_t rsp;
  logic           ram_valid;
  code_ram_req_t  ram_req;

  nen_code u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .rsp_valid_o    (rsp_valid),
      .rsp_ready_i    (rsp_ready),
      .rsp_o          (rsp),
      .ram_req_valid_o(ram_valid),
      .ram_req_ready_i(1'b0),
      .ram_req_o      (ram_req),
      .ram_rsp_i      ('0)
  );

  // JOBS
  code_cfg_t       job_cfg                                              [MaxJobs];
  code_gen_state_t job_state                                            [MaxJobs];
  int              job_total                                            [MaxJobs];
  int              jobs = 0;

  // DRIVER
  // One job at a time, in chained fills of random size with random backpressure on both sides.
  int              job = 0;
  int              requested = 0;  // chips asked for in the current job
  int              received = 0;
  bit              running = 0;
  bit              in_flight = 0;
  code_gen_state_t next_state;
  string           chips_text;
  int              out_file;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      rsp_ready <= 1'b0;
    end else if (running) begin
      if (ram_valid) $fatal(1, "an LFSR code read the code RAM");

      if (req_valid && req_ready) begin
        in_flight = 1;
        requested += int'(req.count);
      end

      if (rsp_valid && rsp_ready) begin
        for (int i = 0; i < int'(rsp.count); i++)
        chips_text = {chips_text, rsp.chips[i] ? "1" : "0"};
        received += int'(rsp.count);
        next_state = rsp.state;
        in_flight  = 0;
        if (received == job_total[job]) begin
          $fdisplay(out_file, "%s", chips_text);
          chips_text = "";
          job++;
          requested = 0;
          received  = 0;
          if (job < jobs) next_state = job_state[job];
          else running = 0;
        end
      end

      if (!req_valid || req_ready) begin
        automatic int left = job_total[job] - requested;
        if (running && !in_flight && !(req_valid && req_ready) && left > 0 && $urandom_range(
                0, 3
            ) != 0) begin
          automatic int count = $urandom_range(1, WindowChips);
          req_valid <= 1'b1;
          req.cfg   <= job_cfg[job];
          req.state <= next_state;
          req.count <= WindowCountWidth'((count < left) ? count : left);
        end else begin
          req_valid <= 1'b0;
        end
      end

      rsp_ready <= $urandom_range(0, 3) != 0;
    end
  end

  initial begin
    string jobs_path;
    string out_path;
    int in_file;
    int fields;
    logic [31:0] v[15];

    if (!$value$plusargs("jobs=%s", jobs_path)) $fatal(1, "+jobs=FILE missing");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "+out=FILE missing");
    process::self().srandom(1);

    in_file = $fopen(jobs_path, "r");
    if (in_file == 0) $fatal(1, "cannot open %s", jobs_path);
    while (!$feof(
        in_file
    ) && jobs < MaxJobs) begin
      fields = $fscanf(
          in_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          v[7],
          v[8],
          v[9],
          v[10],
          v[11],
          v[12],
          v[13],
          v[14]
      );
      if (fields != 15) break;
      job_cfg[jobs] = '0;
      job_cfg[jobs].source = CodeLfsr;
      job_cfg[jobs].g1_feedback = LfsrWidth'(v[0]);
      job_cfg[jobs].g1_output = LfsrWidth'(v[1]);
      job_cfg[jobs].g1_init = LfsrWidth'(v[2]);
      job_cfg[jobs].g1_restart = CodeChipWidth'(v[3]);
      job_cfg[jobs].g2_feedback = LfsrWidth'(v[4]);
      job_cfg[jobs].g2_output = LfsrWidth'(v[5]);
      job_cfg[jobs].g2_init = LfsrWidth'(v[6]);
      job_cfg[jobs].g2_restart = CodeChipWidth'(v[7]);
      job_cfg[jobs].length = CodeChipWidth'(v[8]);
      job_state[jobs] = '0;
      job_state[jobs].g1_state = LfsrWidth'(v[9]);
      job_state[jobs].g2_state = LfsrWidth'(v[10]);
      job_state[jobs].g1_count = CodeChipWidth'(v[11]);
      job_state[jobs].g2_count = CodeChipWidth'(v[12]);
      job_state[jobs].chip = CodeChipWidth'(v[13]);
      job_total[jobs] = int'(v[14]);
      jobs++;
    end
    $fclose(in_file);
    if (jobs == 0) $fatal(1, "no jobs in %s", jobs_path);

    out_file = $fopen(out_path, "w");
    if (out_file == 0) $fatal(1, "cannot open %s", out_path);
    chips_text = "";
    next_state = job_state[0];

    repeat (3) @(posedge clk);
    rst_n   = 1'b1;
    running = 1;
    while (running) @(posedge clk);
    $fclose(out_file);
    $display("%0d jobs written", jobs);
    $finish;
  end

endmodule
