// One acquisition FFT engine with its driver and a scoreboard fed by the C model.
module tb_acq_fft_engine #(
    parameter bit Inverse = 1'b0,
    parameter int unsigned Seed = 1
) (
    input  logic clk,
    output logic done
);
  import nen_model_acq_dpi::*;

  localparam int unsigned MinLog2 = 10;
  localparam int unsigned MaxLog2 = 13;
  localparam int unsigned MaxPoints = 2 ** MaxLog2;
  localparam int unsigned DataWidth = 24;
  localparam int RailMax = 2 ** (DataWidth - 1) - 1;
  localparam int RailMin = -(2 ** (DataWidth - 1));
  localparam int unsigned ExtraLatency = 43;  // latency is N + 43 advances
  localparam string Name = Inverse ? "inverse" : "forward";

  import "DPI-C" function void acq_fft_ref_put(
    input int position,
    input int re,
    input int im
  );
  import "DPI-C" function int acq_fft_ref_run(
    input int inverse,
    input int log2n
  );
  import "DPI-C" function void acq_fft_ref_get(
    input  int position,
    output int re,
    output int im
  );

  // Input patterns
  localparam int PatternSmall = 0;  // Q2 samples of the carrier wipe, |x| <= 46
  localparam int PatternBounded = 1;  // largest random values that cannot leave the rail
  localparam int PatternFull = 2;  // any 24-bit value, rails wrap exactly as in the model
  localparam int PatternExtreme = 3;  // constant, alternating and impulse blocks at the rail limits
  localparam int PatternSparse = 4;  // a few large points among zeros
  localparam int Patterns = 5;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic rst_n;
  logic [3:0] log2_points;
  logic advance;
  logic data;
  logic signed [DataWidth-1:0] in_re;
  logic signed [DataWidth-1:0] in_im;
  logic out_valid;
  logic out_first;
  logic signed [DataWidth-1:0] out_re;
  logic signed [DataWidth-1:0] out_im;
  logic idle;

  nen_acq_fft #(
      .CFG      (nen_pkg::NEN_CFG_DEFAULT),
      .Inverse  (Inverse),
      .MinLog2  (MinLog2),
      .DataWidth(DataWidth)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .log2_points_i(log2_points),
      .advance_i    (advance),
      .data_i       (data),
      .in_re_i      (in_re),
      .in_im_i      (in_im),
      .out_valid_o  (out_valid),
      .out_first_o  (out_first),
      .out_re_o     (out_re),
      .out_im_o     (out_im),
      .idle_o       (idle)
  );

  // ==========================================================================
  // RANDOM NUMBERS
  // ==========================================================================

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(Seed);

  `include "nen_tb_rand64.svh"

  function automatic int between(int low, int high);
    return low + int'(below(32'(high - low + 1)));
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // ==========================================================================
  // SCOREBOARD
  // ==========================================================================

  typedef struct {
    int re;
    int im;
    bit first;
  } point_t;

  point_t expected[$];
  longint unsigned advances;  // index of the latest advance
  longint unsigned sent;  // data points taken
  longint unsigned received;
  longint unsigned job_start;  // advance that took the first point of the job
  longint unsigned job_first_out;
  bit job_latency_seen;
  int checked;
  int firsts;
  int handovers;  // jobs whose first point entered with the last output of the job before
  int latency[MaxLog2+1];

  function automatic void fail(string message);
    $fatal(1, "acq_fft %s: %s", Name, message);
  endfunction

  // Outputs are sampled with the values of the cycle before the edge, so a pulse
  // belongs to the advance counted before this edge's one.
  /* verilator lint_off SYNCASYNCNET */  // the monitor only checks outputs during reset
  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        if (out_valid) begin
          fail("out_valid during reset");
        end
      end else begin
        if (out_valid) begin
          point_t e;
          if (expected.size() == 0) begin
            fail($sformatf("output %0d with nothing expected", received));
          end
          e = expected.pop_front();
          if (out_re != DataWidth'(e.re) || out_im != DataWidth'(e.im) || out_first != e.first) begin
            fail($sformatf(
                 "output %0d is (%0d, %0d) first %0b, expected (%0d, %0d) first %0b",
                 received,
                 out_re,
                 out_im,
                 out_first,
                 e.re,
                 e.im,
                 e.first
                 ));
          end
          if (out_first && !job_latency_seen) begin
            job_latency_seen = 1'b1;
            job_first_out = advances;
          end
          received++;
          checked++;
          if (out_first) firsts++;
        end
        if (idle != (sent == received)) begin
          fail($sformatf("idle_o %0b with %0d points inside", idle, sent - received));
        end
        if (advance) begin
          advances++;
          if (data) begin
            if (sent == received && !idle) begin
              fail("data entered while a stream drains");
            end
            if (sent == received && out_valid) begin
              handovers++;
            end
            if (sent == received) begin
              job_start = advances;
              job_latency_seen = 1'b0;
            end
            sent++;
          end
        end
      end
    end
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // DRIVER
  // ==========================================================================

  int block_re[MaxPoints];
  int block_im[MaxPoints];
  int unsigned pause_percent;
  int unsigned pause_burst;  // longest pause in cycles

  function automatic int bounded_amplitude(int unsigned log2n);
    // |X| <= sqrt(2) * N * A plus rounding, kept below 2^23 with a margin
    return int'(real'(RailMax) * 0.98 / (1.4143 * real'(2 ** log2n)));
  endfunction

  function automatic int rail(logic [DataWidth-1:0] v);
    return int'($signed(v));
  endfunction

  function automatic void make_block(int unsigned log2n, int pattern);
    int unsigned n = 2 ** log2n;
    int amplitude = bounded_amplitude(log2n);
    int shape = between(0, 5);
    int where = int'(below(n));
    for (int unsigned p = 0; p < n; p++) begin
      case (pattern)
        PatternSmall: begin
          block_re[p] = between(-46, 46);
          block_im[p] = between(-46, 46);
        end
        PatternBounded: begin
          block_re[p] = between(-amplitude, amplitude);
          block_im[p] = between(-amplitude, amplitude);
        end
        PatternFull: begin
          block_re[p] = rail(DataWidth'(rand32()));
          block_im[p] = rail(DataWidth'(rand32()));
        end
        PatternExtreme: begin
          case (shape)
            0: begin
              block_re[p] = RailMax;
              block_im[p] = RailMax;
            end
            1: begin
              block_re[p] = RailMin;
              block_im[p] = RailMin;
            end
            2: begin
              block_re[p] = p[0] ? RailMin : RailMax;
              block_im[p] = p[1] ? RailMax : RailMin;
            end
            3: begin
              block_re[p] = (p == where) ? RailMin : 0;
              block_im[p] = (p == where) ? RailMax : 0;
            end
            4: begin
              block_re[p] = amplitude;
              block_im[p] = -amplitude;
            end
            default: begin
              block_re[p] = p[0] ? -amplitude : amplitude;
              block_im[p] = (p == where) ? amplitude : 0;
            end
          endcase
        end
        PatternSparse: begin
          block_re[p] = chance(2) ? between(-amplitude * 16, amplitude * 16) : 0;
          block_im[p] = chance(2) ? between(-amplitude * 16, amplitude * 16) : 0;
        end
        default: fail($sformatf("no pattern %0d", pattern));
      endcase
    end
  endfunction

  // Expected stream of one block from the C model, which must agree with the second reference
  task automatic expect_block(int unsigned log2n, int pattern);
    int unsigned n = 2 ** log2n;
    int wraps;
    for (int unsigned p = 0; p < n; p++) begin
      nen_acq_dpi_fft_put(int'(p), block_re[p], block_im[p]);
      acq_fft_ref_put(int'(p), block_re[p], block_im[p]);
    end
    wraps = nen_acq_dpi_fft_run(int'(Inverse), int'(log2n));
    if (wraps < 0) begin
      fail("model refused the size");
    end
    if (wraps != 0 && pattern != PatternFull && pattern != PatternExtreme) begin
      fail($sformatf("pattern %0d left the rail %0d times in the model", pattern, wraps));
    end
    if (acq_fft_ref_run(int'(Inverse), int'(log2n)) != 0) begin
      fail("second reference refused the size");
    end
    for (int unsigned p = 0; p < n; p++) begin
      point_t e;
      int second_re;
      int second_im;
      nen_acq_dpi_fft_get(int'(p), e.re, e.im);
      acq_fft_ref_get(int'(p), second_re, second_im);
      if (e.re != second_re || e.im != second_im) begin
        fail($sformatf(
             "model gives (%0d, %0d) at %0d of N = %0d, second reference (%0d, %0d)",
             e.re,
             e.im,
             p,
             n,
             second_re,
             second_im
             ));
      end
      e.first = (p == 0);
      expected.push_back(e);
    end
  endtask

  task automatic pause();
    if (pause_percent != 0 && chance(pause_percent)) begin
      int unsigned cycles = 1 + below(pause_burst);
      advance = 1'b0;
      repeat (cycles) @(negedge clk);
    end
  endtask

  // One job: blocks back to back, then flush points until idle_o. With back_to_back the next
  // job may start in the cycle idle_o rises, and any output missing from this job shows up as
  // a mismatch there or in the final check.
  task automatic run_job(int unsigned log2n, int unsigned blocks, int pattern,
                         bit back_to_back = 1'b0);
    int unsigned n = 2 ** log2n;
    for (int unsigned b = 0; b < blocks; b++) begin
      int block_pattern = (pattern < 0) ? int'(below(Patterns)) : pattern;
      make_block(log2n, block_pattern);
      expect_block(log2n, block_pattern);
      for (int unsigned p = 0; p < n; p++) begin
        if (!(b == 0 && p == 0)) pause();
        log2_points = 4'(log2n);
        advance = 1'b1;
        data = 1'b1;
        in_re = DataWidth'(block_re[p]);
        in_im = DataWidth'(block_im[p]);
        @(negedge clk);
      end
    end
    flush(back_to_back);
  endtask

  task automatic flush(bit back_to_back = 1'b0);
    while (!idle) begin
      pause();
      advance = 1'b1;
      data = 1'b0;
      in_re = DataWidth'(rand32());
      in_im = DataWidth'(rand32());
      @(negedge clk);
    end
    if (back_to_back) begin
      return;
    end
    // The last point leaves in the cycle idle_o rises and is checked at the next edge.
    advance = 1'b0;
    data = 1'b0;
    @(negedge clk);
    if (expected.size() != 0) begin
      fail($sformatf("idle with %0d points still expected", expected.size()));
    end
  endtask

  task automatic note_latency(int unsigned log2n);
    int measured = int'(job_first_out - job_start);
    if (!job_latency_seen) begin
      fail("no first output seen");
    end
    if (measured != 2 ** log2n + ExtraLatency) begin
      fail($sformatf(
           "latency %0d advances at N = %0d, expected N + %0d", measured, 2 ** log2n, ExtraLatency
           ));
    end
    latency[log2n] = measured;
  endtask

  task automatic idle_cycles(int unsigned cycles);
    advance = 1'b0;
    data = 1'b0;
    repeat (cycles) begin
      log2_points = 4'(between(0, 15));  // free while idle
      advance = chance(30);  // flush points into an idle pipeline
      @(negedge clk);
    end
    advance = 1'b0;
  endtask

  // Reset while a job is in flight, after the given number of cycles. The next job
  // starts in the first cycle after the reset.
  task automatic abort_job(int unsigned log2n, int unsigned cycles);
    fork
      begin
        run_job(log2n, 2, PatternFull);
      end
      begin
        repeat (cycles) @(negedge clk);
      end
    join_any
    disable fork;
    rst_n = 1'b0;
    advance = chance(50);
    data = chance(50);
    repeat (1 + below(3)) @(negedge clk);
    expected.delete();
    sent = 0;
    received = 0;
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================

  initial begin
    // The reset falls after time zero, so the asynchronous reset acts before the first edge
    // whatever the random initial state.
    done  = 1'b0;
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    advance = 1'b0;
    data = 1'b0;
    log2_points = 4'(MinLog2);
    in_re = '0;
    in_im = '0;
    pause_percent = 0;
    pause_burst = 1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every size alone at full rate, the size set with the first point
    for (int unsigned l = MinLog2; l <= MaxLog2; l++) begin
      run_job(l, 1, PatternBounded);
      note_latency(l);
      idle_cycles(below(5));
    end

    // Back-to-back blocks with pauses, every size, sizes changing between jobs
    pause_percent = 20;
    pause_burst   = 3;
    for (int l = int'(MaxLog2); l >= int'(MinLog2); l--) begin
      run_job(l, 3, -1);
      idle_cycles(below(20));
    end

    // Jobs that start in the cycle the previous one goes idle, and a long stream
    for (int unsigned j = 0; j < 4; j++) begin
      run_job(between(MinLog2, MaxLog2 - 1), 1 + below(2), -1, 1'b1);
    end
    run_job(MinLog2, 12, -1);

    // Long pauses, random data of every kind
    pause_percent = 2;
    pause_burst   = 200;
    for (int unsigned j = 0; j < 4; j++) begin
      run_job(between(MinLog2, MaxLog2), 2, -1);
    end

    // Small samples as the search gives them, at the largest size
    pause_percent = 0;
    run_job(MaxLog2, 2, PatternSmall);
    note_latency(MaxLog2);

    // Resets in mid-stream: while filling, in the middle, while draining
    pause_percent = 10;
    pause_burst   = 2;
    abort_job(12, 100);
    run_job(MinLog2, 1, PatternFull);
    abort_job(MinLog2, 1500);
    run_job(13, 1, PatternExtreme);
    abort_job(11, 2 * 2048 + 400);
    run_job(11, 2, -1);

    if (handovers == 0) begin
      fail("no job started in the cycle of the last output before it");
    end
    $display("acq_fft %s: %0d points checked in %0d blocks, %0d jobs started at the last output",
             Name, checked, firsts, handovers);
    for (int unsigned l = MinLog2; l <= MaxLog2; l++) begin
      $display("acq_fft %s: latency at N = %0d is %0d advances", Name, 2 ** l, latency[l]);
    end
    done = 1'b1;
  end

endmodule
