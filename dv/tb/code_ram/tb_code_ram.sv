// Testbench of the shared memory-code RAM arbitration, data and reset behaviour.
module tb_code_ram;
  timeunit 1ps; timeprecision 1ps;

  import nen_pkg::*;

  localparam nen_cfg_t CFG = NEN_CFG_DEFAULT;
  localparam int Lanes = CFG.bands * CFG.lanes_per_band;
  localparam int Ports = Lanes + 2;
  localparam int PortHost = Lanes + 1;
  localparam int Words = 4096;
  localparam int FullLoadCycles = 20000;
  localparam int TbHalfPeriod = 1302;
  localparam longint TbWatchdogCycles = 400_000;

  int unsigned checks = 0;

  `include "dv/common/nen_tb_base.svh"
  `include "dv/common/nen_code_ram_bench.svh"

  // PORT DRIVERS
  // Mode 0 idle, 1 random reads at pct, 2 reads on every cycle, 3 host load of the whole RAM.
  logic [63:0] model[Words];
  bit written[Words];
  int mode[Ports];
  int pct[Ports];
  int grants[Ports];
  int waited[Ports];
  int max_waited[Ports];
  longint last_grant[Ports];
  int load_next = 0;
  bit request_in_reset = 0;
  bit full_load = 0;
  int full_load_idle = 0;  // cycles without a grant while every port requested

  for (genvar p = 0; p < Ports; p++) begin : g_port
    always @(posedge clk) begin
      if (!rst_n) begin
        ram_valid[p] <= request_in_reset;
        ram_req[p] <= '0;
        ram_req[p].addr <= CodeRamAddrWidth'($urandom);
        code_reads[p].delete();
        waited[p] = 0;
      end else begin
        if (ram_valid[p] && ram_ready[p]) begin
          if (full_load && last_grant[p] != 0 && cycle - last_grant[p] != Ports) begin
            $fatal(1, "port %0d: granted %0d cycles after its previous grant under full load", p,
                   cycle - last_grant[p]);
          end
          last_grant[p] = cycle;
          grants[p]++;
          waited[p] = 0;
          if (ram_req[p].write) begin
            model[ram_req[p].addr]   = ram_req[p].wdata;
            written[ram_req[p].addr] = 1;
          end else begin
            code_read_granted(p, model[ram_req[p].addr], written[ram_req[p].addr]);
          end
        end else if (ram_valid[p] && !first_cycle) begin
          waited[p]++;
          if (waited[p] > max_waited[p]) max_waited[p] = waited[p];
          if (waited[p] >= Ports) $fatal(1, "port %0d waited %0d cycles", p, waited[p]);
        end

        code_read_check(p);

        if (!ram_valid[p] || ram_ready[p]) begin
          automatic code_ram_req_t next = '0;
          automatic bit go = 0;
          case (mode[p])
            1: begin
              go = $urandom_range(0, 99) < pct[p];
              next.addr = CodeRamAddrWidth'($urandom);
              if (p == PortHost && $urandom_range(0, 3) == 0) begin
                next.write = 1'b1;
                next.wdata = {$urandom, $urandom};
              end
            end
            2: begin
              go = 1;
              next.addr = CodeRamAddrWidth'($urandom);
            end
            3: begin
              go = load_next < Words;
              next.write = 1'b1;
              next.addr = CodeRamAddrWidth'(load_next);
              next.wdata = {$urandom, $urandom};
              if (go) load_next++;
            end
            default: go = 0;
          endcase
          ram_valid[p] <= go;
          ram_req[p]   <= next;
        end
      end
    end
  end

  // Every cycle under full load must carry a grant.
  always @(posedge clk) begin
    if (rst_n && full_load) begin
      if (ram_ready == '0) full_load_idle++;
      if (!$onehot0(ram_ready)) $fatal(1, "more than one grant in a cycle");
      checks++;
    end
    if ((!rst_n || first_cycle) && cycle > 1 && ram_ready != '0)
      $fatal(1, "grant in reset or just after it");
  end

  // FAIRNESS
  // A port that requests is granted within one turn of every other port. The first cycle after a reset grants
  // nothing and is not counted.
  logic first_cycle = 1'b0;

  always @(posedge clk) first_cycle <= !rst_n;

  for (genvar p = 0; p < Ports; p++) begin : g_fair
    Served :
    assert property (@(posedge clk) disable iff (!rst_n || first_cycle)
        ram_valid[p] |-> ##[0:Ports-1] ram_ready[p]);
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_modes(int m, int percent);
    for (int p = 0; p < Ports; p++) begin
      mode[p] = m;
      pct[p]  = percent;
    end
  endtask

  task automatic drain();
    bit busy;
    do begin
      @(posedge clk);
      busy = 0;
      for (int p = 0; p < Ports; p++) if (ram_valid[p] || code_reads[p].size() != 0) busy = 1;
    end while (busy);
  endtask

  task automatic reset_pulse(int cycles);
    @(negedge clk);
    tb_reset(0, cycles, TbHalfPeriod);
  endtask

  initial begin
    int unsigned seed = 1;
    rst_n = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    foreach (written[a]) written[a] = 0;
    for (int p = 0; p < Ports; p++) begin
      mode[p] = 0;
      pct[p] = 0;
      grants[p] = 0;
      max_waited[p] = 0;
      last_grant[p] = 0;
    end

    wait_cycles(3);
    rst_n = 1'b1;

    // Host load while every reader requests at random
    set_modes(1, 50);
    mode[PortHost] = 3;
    while (load_next < Words) @(posedge clk);
    set_modes(0, 0);
    drain();

    // Every port requesting on every cycle
    for (int p = 0; p < Ports; p++) begin
      grants[p] = 0;
      last_grant[p] = 0;
    end
    set_modes(2, 100);
    wait_cycles(Ports);
    full_load = 1;
    wait_cycles(FullLoadCycles);
    full_load = 0;
    set_modes(0, 0);
    drain();
    for (int p = 0; p < Ports; p++) begin
      if (grants[p] < (FullLoadCycles / Ports) - 1)
        $fatal(1, "port %0d granted only %0d times", p, grants[p]);
      checks++;
    end
    if (full_load_idle != 0)
      $fatal(1, "%0d cycles without a grant under full load", full_load_idle);
    $display("full load: %0d grants per port over %0d cycles", grants[0], FullLoadCycles + Ports);

    // Random traffic with host writes and read-back
    for (int round = 0; round < 8; round++) begin
      for (int p = 0; p < Ports; p++) begin
        mode[p] = 1;
        pct[p]  = $urandom_range(5, 100);
      end
      wait_cycles(3000);
    end

    // Reset in mid-traffic, requests held through it, then traffic again
    reset_pulse(4);
    set_modes(0, 0);
    request_in_reset = 1;
    reset_pulse(4);
    request_in_reset = 0;
    for (int p = 0; p < Ports; p++) grants[p] = 0;
    wait_cycles(Ports + 2);
    for (int p = 0; p < Ports; p++) begin
      if (grants[p] != 1)
        $fatal(1, "port %0d: request held through reset granted %0d times", p, grants[p]);
      checks++;
    end
    drain();
    set_modes(1, 60);
    wait_cycles(5000);
    set_modes(0, 0);
    drain();

    for (int p = 0; p < Ports; p++) $display("port %0d: longest wait %0d cycles", p, max_waited[p]);
    if (checks == 0) $fatal(1, "no checks ran");
    $display("%0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule
