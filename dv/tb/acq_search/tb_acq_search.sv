// Runs a script of register writes, ring publishing and band resets against nen_acq and dumps every record.
`timescale 1ns / 1ps

module tb_acq_search;
  import nen_pkg::*;

  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
  localparam int unsigned Bands = 2;
  localparam int unsigned RingSamples = 1 << 17;  // samples of band 0 the script can publish
  localparam int TbHalfPeriod = 1;
  localparam longint TbWatchdogCycles = 6_000_000;
  localparam int unsigned HostSeed = 3;
  localparam int unsigned RingSeed = 7;
  localparam int unsigned CodeSeed = 11;

  `include "dv/common/nen_tb_base.svh"

  // ==========================================================================
  // DUT AND MODELS
  // ==========================================================================
  `include "dv/common/nen_acq_bench.svh"
  `include "dv/common/nen_acq_models.svh"

  int unsigned record_count = 0;
  int out_file;

  // RECORD SINK
  // Ready is random, and every record taken is written with the cycle of its handover.
  always @(negedge clk) rec_ready = ($urandom % 100) < 70;

  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      $fwrite(out_file, "%0d %032h %032h %032h %032h\n", cycle, rec[0], rec[1], rec[2], rec[3]);
      record_count++;
    end
  end

  // The hold must name the block being read while a stream is open.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < Bands; b++) begin
        if (ring_req[b].pop && !hold_valid[b]) $fatal(1, "band %0d read without a hold", b);
        if (ring_req[b].pop && hold_block[b] != ring_rsp[b].addr.block &&
            hold_block[b] != ring_rsp[b].addr.block + 1) begin
          $fatal(1, "band %0d hold at %0d while reading %0d", b, hold_block[b],
                 ring_rsp[b].addr.block);
        end
      end
    end
  end

  // ==========================================================================
  // SCRIPT
  // ==========================================================================
  logic [7:0] samples_band0[RingSamples];
  logic [7:0] samples[Bands][RingSamples];

  task automatic tick(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic publish(int unsigned band, longint unsigned block);
    for (int k = 0; k < 512; k++) begin
      longint unsigned index = block * 512 + longint'(k);
      if (band == 0) g_ring[0].u_ring.write_sample(index, samples[0][index%RingSamples]);
      else g_ring[1].u_ring.write_sample(index, samples[1][index%RingSamples]);
    end
    if (band == 0) g_ring[0].u_ring.publish(block);
    else g_ring[1].u_ring.publish(block);
    published_valid[band] = 1'b1;
    published_block[band] = block;
  endtask

  task automatic publish_run(int unsigned band, longint unsigned first, longint unsigned last,
                             int unsigned gap);
    for (longint unsigned block = first; block <= last; block++) begin
      publish(band, block);
      tick(gap);
    end
  endtask

  initial begin
    string script_path;
    string out_path;
    string sample_path;
    int script;
    string command;
    int unsigned addr;
    int unsigned data;
    int unsigned band;
    longint unsigned first;
    longint unsigned last;
    int unsigned gap;
    int unsigned count;
    int code;

    if (!$value$plusargs("script=%s", script_path)) $fatal(1, "no +script");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    if (!$value$plusargs("samples=%s", sample_path)) $fatal(1, "no +samples");
    $readmemh(sample_path, samples_band0);
    for (int k = 0; k < RingSamples; k++) begin
      samples[0][k] = samples_band0[k];
      samples[1][k] = samples_band0[(k+12345)%RingSamples];
    end
    out_file = $fopen(out_path, "w");
    script   = $fopen(script_path, "r");
    if (script == 0 || out_file == 0) $fatal(1, "cannot open the script or the output");

    $urandom(17);
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(2);

    while ($fscanf(
        script, "%s", command
    ) == 1) begin
      case (command)
        "w": begin
          code = $fscanf(script, "%h %h", addr, data);
          u_host.write(addr, data, RespOkay);
        end
        "push_refused": begin
          u_host.write(32'h40, 0, RespSlverr);
        end
        "code": begin
          logic [63:0] word;
          code = $fscanf(script, "%h %h", addr, word);
          u_code.load(addr, word);
        end
        "publish": begin
          code = $fscanf(script, "%d %d %d %d", band, first, last, gap);
          fork
            publish_run(band, first, last, gap);
          join_none
        end
        "publish_now": begin
          code = $fscanf(script, "%d %d %d", band, first, last);
          for (longint unsigned block = first; block <= last; block++) publish(band, block);
        end
        "band_reset": begin
          code = $fscanf(script, "%d", band);
          band_reset[band] = 1'b1;
          tick();
          band_reset[band] = 1'b0;
          if (band == 0) g_ring[0].u_ring.flush();
          else g_ring[1].u_ring.flush();
          published_valid[band] = 1'b0;
        end
        "records": begin
          code = $fscanf(script, "%d", count);
          while (record_count < count) tick();
        end
        "cycles": begin
          code = $fscanf(script, "%d", count);
          tick(count);
        end
        default: $fatal(1, "unknown script command %s", command);
      endcase
    end
    tick(100);
    $fclose(out_file);
    $display("acq_search: %0d records in %0d cycles", record_count, cycle);
    $display("SIMULATION DONE");
    $finish;
  end

endmodule
