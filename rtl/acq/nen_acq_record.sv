// Detection test and the bin and result records of a job.
module nen_acq_record
  import nen_pkg::*;
  import nen_acq_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  acq_job_t                                job_i,
    input  acq_status_e                             status_i,
    input  logic                                    captured_i,
    input  logic           [AcqPointCountWidth-1:0] points_i,      // captured by this job
    input  sample_index_t                           index_i,
    input  rec_flags_t                              flags_i,
    input  logic           [                  31:0] cycles_i,      // search cycles so far
    output logic                                    busy_o,
    // search results
    input  acq_bin_peak_t                           best_i,
    input  logic           [       AcqBinWidth-1:0] best_bin_i,
    input  logic           [     AcqNoiseWidth-1:0] noise_i,
    output logic                                    read_o,
    output logic           [       AcqBinWidth-1:0] read_bin_o,
    input  acq_bin_entry_t                          read_entry_i,  // cycle after the read
    // record port
    output logic                                    rec_valid_o,
    input  logic                                    rec_ready_i,
    output record_t                                 rec_o,
    output logic                                    result_o,      // result record handed over
    output logic                                    detected_o
);

  localparam int unsigned EntriesPerRecord = 6;
  localparam int unsigned EntryWidth = 64;
  localparam int unsigned MultiplyBits = AcqThresholdWidth;
  localparam int unsigned LeftWidth = AcqPowerWidth + AcqBinWidth + AcqMaxLog2 + 8;
  localparam int unsigned RightWidth = AcqNoiseWidth + AcqThresholdWidth;

  typedef enum logic [2:0] {
    RecordIdle,
    RecordTest,   // detection products, second peak of the best bin
    RecordFill,   // entries of a bin record
    RecordBins,   // bin record offered
    RecordResult  // result record offered
  } record_state_e;

  record_state_e                            state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // code and capture fields
  acq_job_t                                 job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  acq_status_e                              status_q;
  logic                                     captured_q;
  logic          [  AcqPointCountWidth-1:0] points_q;
  sample_index_t                            index_q;
  rec_flags_t                               flags_q;
  acq_bin_peak_t                            best_q;
  logic          [         AcqBinWidth-1:0] best_bin_q;
  logic          [       AcqNoiseWidth-1:0] noise_q;
  logic          [         AcqBinWidth-1:0] first_bin_q;  // first bin of the record being filled
  logic          [                     2:0] entry_q;
  logic          [         AcqBinWidth-1:0] bins_q;
  logic                                     offer_q;

  logic                                     second_valid_q;
  acq_bin_peak_t                            second_q;

  // ==========================================================================
  // DETECTION
  // ==========================================================================
  // best * bins * 2^(log2 L + 8) > threshold * noise, with both products made one bit per cycle.
  logic          [          RightWidth-1:0] right_q;
  logic          [           LeftWidth-1:0] left_q;
  logic          [$clog2(MultiplyBits)-1:0] bit_q;
  logic                                     multiply_q;
  logic                                     detected_q;
  logic          [   AcqThresholdWidth-1:0] bins_wide;
  logic          [          AcqLog2Width:0] left_shift;

  assign bins_wide = AcqThresholdWidth'(job_q.bin_count);
  assign left_shift = (AcqLog2Width + 1)'(job_q.log2_points) - (AcqLog2Width + 1)'(job_q.half) + 5'd8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_q <= '0;
      left_q <= '0;
      bit_q <= '0;
      multiply_q <= 1'b0;
      detected_q <= 1'b0;
    end else if (start_i) begin
      right_q <= '0;
      left_q <= '0;
      bit_q <= '1;
      multiply_q <= 1'b1;
      detected_q <= 1'b0;
    end else if (multiply_q) begin
      right_q <= (right_q << 1) + (job_q.threshold[bit_q] ? RightWidth'(noise_q) : '0);
      left_q  <= (left_q << 1) + (bins_wide[bit_q] ? LeftWidth'(best_q.peak) : '0);
      bit_q   <= bit_q - 1'b1;
      if (bit_q == '0) begin
        multiply_q <= 1'b0;
      end
    end else begin
      detected_q <= (status_q == AcqDone) && ((RightWidth'(left_q) << left_shift) > right_q);
    end
  end

  // ==========================================================================
  // TABLE READS
  // ==========================================================================
  // The table answers in the next cycle, so each read names the entry taken in the next cycle. The best bin is
  // read while the products are made and taken in the last cycle of RecordTest.
  logic [AcqBinWidth-1:0] next_bin;
  logic                   next_needed;
  logic                   last_record;

  assign last_record = 32'(first_bin_q) + EntriesPerRecord >= 32'(bins_q);

  always_comb begin
    next_needed = 1'b0;
    next_bin = first_bin_q;
    unique case (state_q)
      RecordTest: begin
        next_needed = 1'b1;
        next_bin = multiply_q ? best_bin_q : first_bin_q;
      end
      RecordFill: begin
        next_needed = 32'(entry_q) < EntriesPerRecord - 1;
        next_bin = first_bin_q + AcqBinWidth'(entry_q) + 1'b1;
      end
      RecordBins: begin
        next_needed = !last_record;
        next_bin = first_bin_q + AcqBinWidth'(EntriesPerRecord);
      end
      default: ;
    endcase
  end

  assign read_o = next_needed && (next_bin < bins_q);
  assign read_bin_o = next_bin;

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  logic fill_read;
  logic taken;

  assign taken = offer_q && rec_ready_i;
  assign fill_read = (state_q == RecordFill);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RecordIdle;
      job_q <= '0;
      status_q <= AcqDone;
      captured_q <= 1'b0;
      points_q <= '0;
      index_q <= '0;
      flags_q <= '0;
      best_q <= '0;
      best_bin_q <= '0;
      noise_q <= '0;
      first_bin_q <= '0;
      entry_q <= '0;
      bins_q <= '0;
      offer_q <= 1'b0;
      second_valid_q <= 1'b0;
      second_q <= '0;
    end else begin
      unique case (state_q)
        RecordIdle: begin
          if (start_i) begin
            job_q <= job_i;
            status_q <= status_i;
            captured_q <= captured_i;
            points_q <= points_i;
            index_q <= index_i;
            flags_q <= flags_i;
            first_bin_q <= '0;
            entry_q <= '0;
            second_valid_q <= 1'b0;
            second_q <= '0;
            if (status_i == AcqDone) begin
              best_q <= best_i;
              best_bin_q <= best_bin_i;
              noise_q <= noise_i;
              bins_q <= job_i.bin_count;
              state_q <= RecordTest;
            end else begin
              best_q <= '0;
              best_bin_q <= '0;
              noise_q <= '0;
              bins_q <= '0;
              state_q <= RecordResult;
            end
          end
        end

        RecordTest: begin
          if (!multiply_q) begin
            second_valid_q <= read_entry_i.second_valid;
            second_q <= read_entry_i.second;
            state_q <= RecordFill;
          end
        end

        RecordFill: begin
          entry_q <= entry_q + 1'b1;
          if (32'(entry_q) == EntriesPerRecord - 1) begin
            state_q <= RecordBins;
            offer_q <= 1'b1;
          end
        end

        RecordBins: begin
          if (taken) begin
            offer_q <= 1'b0;
            entry_q <= '0;
            first_bin_q <= first_bin_q + AcqBinWidth'(EntriesPerRecord);
            if (last_record) begin
              state_q <= RecordResult;
            end else begin
              state_q <= RecordFill;
            end
          end
        end

        RecordResult: begin
          if (!offer_q && !multiply_q) begin
            offer_q <= 1'b1;
          end else if (taken) begin
            offer_q <= 1'b0;
            state_q <= RecordIdle;
          end
        end

        default: state_q <= RecordIdle;
      endcase
    end
  end

  // ==========================================================================
  // RECORDS
  // ==========================================================================
  logic [EntriesPerRecord-1:0][EntryWidth-1:0] entries_q;
  logic [31:0] cycles_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      entries_q <= '0;
    end else if (fill_read) begin
      if (32'(first_bin_q) + 32'(entry_q) < 32'(bins_q)) begin
        entries_q[entry_q] <= {
          1'b1,
          5'b0,
          first_bin_q + AcqBinWidth'(entry_q),
          read_entry_i.top.phase,
          read_entry_i.top.peak
        };
      end else begin
        entries_q[entry_q] <= '0;
      end
    end
  end

  // search cycles up to the cycle the result record is first offered
  always_ff @(posedge clk_i) begin
    if (state_q == RecordResult && !offer_q) begin
      cycles_q <= (status_q == AcqDone) ? cycles_i : '0;
    end
  end

  rec_header_t header;
  beat_t       head_beat;

  always_comb begin
    header = '0;
    header.index = index_q;
    header.flags = flags_q;
    header.flags.reserved = '0;
    header.source = job_q.tag;
    header.kind = (state_q == RecordResult) ? RecAcq : RecAcqBins;
    head_beat = beat_t'(header);

    rec_o = '0;
    if (state_q == RecordResult) begin
      head_beat[50:48] = status_q;
      head_beat[51] = detected_q;
      head_beat[52] = second_valid_q;
      head_beat[53] = job_q.half;
      head_beat[54] = captured_q;
      head_beat[59:56] = job_q.log2_points;
      rec_o[0] = head_beat;
      rec_o[1][37:0] = best_q.peak;
      rec_o[1][50:38] = best_q.phase;
      rec_o[1][57:51] = best_bin_q;
      rec_o[1][101:64] = second_q.peak;
      rec_o[1][114:102] = second_q.phase;
      rec_o[1][121:115] = best_bin_q;
      rec_o[2][63:0] = noise_q;
      rec_o[2][95:64] = cycles_q;
      rec_o[2][127:96] = 32'(points_q);
      rec_o[3][31:0] = job_q.doppler_start;
      rec_o[3][63:32] = job_q.doppler_step;
      rec_o[3][70:64] = job_q.bin_count;
      rec_o[3][79:72] = 8'(job_q.coherent);
      rec_o[3][87:80] = 8'(job_q.noncoherent);
      rec_o[3][103:88] = job_q.threshold;
    end else begin
      head_beat[63:48] = 16'(first_bin_q);
      rec_o[0] = head_beat;
      rec_o[1] = {entries_q[1], entries_q[0]};
      rec_o[2] = {entries_q[3], entries_q[2]};
      rec_o[3] = {entries_q[5], entries_q[4]};
    end
  end

  assign rec_valid_o = offer_q;
  assign result_o = taken && (state_q == RecordResult);
  assign detected_o = detected_q;
  assign busy_o = (state_q != RecordIdle);

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  RecordHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));

  StartIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == RecordIdle);

  BestBinEntry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RecordTest && !multiply_q |-> read_entry_i.top == best_q);

  SecondBelowBest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RecordTest && !multiply_q && read_entry_i.second_valid
      |-> read_entry_i.second.peak <= best_q.peak);

  // Each entry taken was read in the cycle before, at the bin it lands in.
  BestBinRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RecordTest && !multiply_q |-> $past(
      read_o
  ) && $past(
      read_bin_o
  ) == best_bin_q);

  FillRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_read && 32'(first_bin_q) + 32'(entry_q) < 32'(bins_q) |-> $past(
      read_o
  ) && $past(
      read_bin_o
  ) == first_bin_q + AcqBinWidth'(entry_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
