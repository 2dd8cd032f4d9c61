// Host registers of the time base, PPS, events, rings and command queue, with interrupts.
module nen_regs
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type axil_req_t = nen_pkg::axil_req_t,
    parameter type axil_rsp_t = nen_pkg::axil_rsp_t,
    localparam int unsigned Rings = CFG.record_rings,
    localparam int unsigned IrqLines = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Host
    input axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,
    output logic [IrqLines-1:0] irq_o,  // time, rings, commands

    // Time base
    output time_cfg_t    time_cfg_o,
    output time_commit_t time_commit_o,
    input  time_status_t time_status_i,

    // Rings
    output ring_cfg_t    ring_cfg_o   [Rings],
    input  ring_status_t ring_status_i[Rings],

    // Command queue
    output logic        cmd_push_o,
    output nco_cmd_t    cmd_o,
    input  logic        cmd_push_done_i,
    input  logic        cmd_push_ok_i,
    input  logic        cmd_status_valid_i,
    input  cmd_status_t cmd_status_i,
    output logic        cmd_status_pop_o,
    input  cmd_level_t  cmd_level_i,
    input  logic        cmd_status_event_i,
    input  logic        cmd_reject_event_i
);

  localparam int unsigned AddrWidth = 16;

  typedef logic [AddrWidth-1:0] addr_t;

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  // global
  localparam addr_t RegId = 16'h0000;
  localparam addr_t RegVersion = 16'h0004;
  localparam addr_t RegIntStatus = 16'h0010;
  localparam addr_t RegIntEnable = 16'h0014;
  localparam addr_t RegIntPending = 16'h0018;

  // time base
  localparam addr_t RegTimeCtrl = 16'h0100;
  localparam addr_t RegTimeCommit = 16'h0104;
  localparam addr_t RegTimeRate = 16'h0108;
  localparam addr_t RegTimeStepFrac = 16'h010c;
  localparam addr_t RegTimeStepLo = 16'h0110;
  localparam addr_t RegTimeStepHi = 16'h0114;
  localparam addr_t RegTimeCapture = 16'h0118;
  localparam addr_t RegTimeNowFrac = 16'h011c;
  localparam addr_t RegTimeNowLo = 16'h0120;
  localparam addr_t RegTimeNowHi = 16'h0124;

  // PPS
  localparam addr_t RegPpsInstantFrac = 16'h0140;
  localparam addr_t RegPpsInstantLo = 16'h0144;
  localparam addr_t RegPpsInstantHi = 16'h0148;
  localparam addr_t RegPpsOffsetLo = 16'h014c;
  localparam addr_t RegPpsOffsetHi = 16'h0150;
  localparam addr_t RegPpsPeriodLo = 16'h0154;
  localparam addr_t RegPpsPeriodHi = 16'h0158;
  localparam addr_t RegPpsPulse = 16'h015c;
  localparam addr_t RegPpsError = 16'h0160;
  localparam addr_t RegPpsStatus = 16'h0164;
  localparam addr_t RegPpsCount = 16'h0168;
  localparam addr_t RegPpsTimeFrac = 16'h016c;
  localparam addr_t RegPpsTimeLo = 16'h0170;
  localparam addr_t RegPpsTimeHi = 16'h0174;
  localparam addr_t RegPpsNextFrac = 16'h0178;
  localparam addr_t RegPpsNextLo = 16'h017c;
  localparam addr_t RegPpsNextHi = 16'h0180;

  // events and epochs
  localparam addr_t RegEventCtrl = 16'h0200;
  localparam addr_t RegEventDropped = 16'h0204;
  localparam addr_t RegEpochFirstLo = 16'h0210;
  localparam addr_t RegEpochFirstHi = 16'h0214;
  localparam addr_t RegEpochPeriod = 16'h0218;
  localparam addr_t RegEpochOffset = 16'h021c;

  // rings, 32 bytes each
  localparam addr_t RegRingBase = 16'h0300;
  localparam addr_t RegRingLast = RegRingBase + addr_t'(Rings * 32 - 1);
  localparam int unsigned RingCtrl = 0;
  localparam int unsigned RingBaseLo = 1;
  localparam int unsigned RingBaseHi = 2;
  localparam int unsigned RingSize = 3;
  localparam int unsigned RingRdPtr = 4;
  localparam int unsigned RingWrPtr = 5;
  localparam int unsigned RingStatus = 6;
  localparam int unsigned RingDropped = 7;

  // command queue
  localparam addr_t RegCmdCtrl = 16'h0400;
  localparam addr_t RegCmdIndexLo = 16'h0404;
  localparam addr_t RegCmdIndexHi = 16'h0408;
  localparam addr_t RegCmdCarrStep = 16'h040c;
  localparam addr_t RegCmdCodeStepLo = 16'h0410;
  localparam addr_t RegCmdCodeStepHi = 16'h0414;
  localparam addr_t RegCmdCarrAdjust = 16'h0418;
  localparam addr_t RegCmdCodeAdjustLo = 16'h041c;
  localparam addr_t RegCmdCodeAdjustHi = 16'h0420;
  localparam addr_t RegCmdPush = 16'h0424;
  localparam addr_t RegCmdLevel = 16'h0428;
  localparam addr_t RegCmdStatus = 16'h0430;
  localparam addr_t RegCmdStatusIndexLo = 16'h0434;
  localparam addr_t RegCmdStatusIndexHi = 16'h0438;
  localparam addr_t RegCmdStatusPop = 16'h043c;

  localparam logic [31:0] IdValue = 32'h4e45_4e41;  // "NENA"
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // interrupt bits and their lines
  localparam int unsigned IntPps = 0;
  localparam int unsigned IntEvent = 1;
  localparam int unsigned IntEventDrop = 2;
  localparam int unsigned IntRingWritten = 4;
  localparam int unsigned IntRingDrop = 8;
  localparam int unsigned IntRingHalt = 12;
  localparam int unsigned IntCmdStatus = 16;
  localparam int unsigned IntCmdReject = 17;
  localparam logic [31:0] IrqTimeMask = 32'h0000_0007;
  localparam logic [31:0] IrqRingMask = 32'h0000_fff0;
  localparam logic [31:0] IrqCmdMask = 32'h0003_0000;
  localparam logic [31:0] IntEnableMask = IrqTimeMask | IrqRingMask | IrqCmdMask;

  // ==========================================================================
  // BUS
  // ==========================================================================
  logic req_valid;
  logic req_write;
  addr_t req_addr;
  logic [31:0] req_wdata;
  logic req_illegal;
  logic req_done;
  logic req_error;
  logic [31:0] req_rdata;

  nen_regs_axil #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .ADDR_WIDTH(AddrWidth)
  ) u_axil (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axil_req_i   (axil_req_i),
      .axil_rsp_o   (axil_rsp_o),
      .reg_valid_o  (req_valid),
      .reg_write_o  (req_write),
      .reg_addr_o   (req_addr),
      .reg_wdata_o  (req_wdata),
      .reg_illegal_o(req_illegal),
      .reg_done_i   (req_done),
      .reg_error_i  (req_error),
      .reg_rdata_i  (req_rdata)
  );

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  logic [31:0] int_status_q;
  logic [31:0] int_enable_q;
  time_cfg_t time_cfg_q;
  time_commit_t commit_q;
  time_t time_now_q;
  ring_cfg_t ring_cfg_q[Rings];
  nco_cmd_t cmd_q;
  logic push_q;  // push issued, waiting for its outcome
  logic pop_q;

  // ring window
  logic in_ring_window;
  logic [$clog2(Rings)-1:0] ring_sel;
  logic [2:0] ring_reg;
  logic ring_locked;  // enabled or still draining

  assign in_ring_window = (req_addr >= RegRingBase) && (req_addr <= RegRingLast);
  assign ring_sel = req_addr[5+:$clog2(Rings)];
  assign ring_reg = req_addr[4:2];
  assign ring_locked = ring_cfg_q[ring_sel].enable || ring_status_i[ring_sel].busy;

  // ==========================================================================
  // READ DECODE
  // ==========================================================================
  // read_ok is set for every readable address; write-only and unmapped
  // addresses answer SLVERR.
  logic read_ok;
  logic [31:0] read_data;

  always_comb begin
    read_ok   = 1'b1;
    read_data = '0;
    if (in_ring_window) begin
      case (ring_reg)
        3'(RingCtrl):    read_data = {31'b0, ring_cfg_q[ring_sel].enable};
        3'(RingBaseLo):  read_data = ring_cfg_q[ring_sel].base[31:0];
        3'(RingBaseHi):  read_data = ring_cfg_q[ring_sel].base[63:32];
        3'(RingSize):    read_data = 32'(ring_cfg_q[ring_sel].size_log2);
        3'(RingRdPtr):   read_data = ring_cfg_q[ring_sel].rd_ptr;
        3'(RingWrPtr):   read_data = ring_status_i[ring_sel].wr_ptr;
        3'(RingStatus): begin
          read_data[1:0]   = ring_status_i[ring_sel].state;
          read_data[2]     = ring_status_i[ring_sel].busy;
          read_data[5:4]   = ring_status_i[ring_sel].error;
          read_data[31:16] = ring_status_i[ring_sel].seq_num;
        end
        3'(RingDropped): read_data = ring_status_i[ring_sel].dropped;
        default:         read_ok = 1'b0;
      endcase
    end else begin
      case (req_addr)
        RegId: read_data = IdValue;
        RegVersion: read_data = VersionValue;
        RegIntStatus: read_data = int_status_q;
        RegIntEnable: read_data = int_enable_q;
        RegIntPending: read_data = int_status_q & int_enable_q;

        RegTimeCtrl: read_data = {30'b0, time_cfg_q.epoch_enable, time_cfg_q.pps_enable};
        RegTimeRate: read_data = time_cfg_q.rate;
        RegTimeStepFrac: read_data = time_cfg_q.phase_step[31:0];
        RegTimeStepLo: read_data = time_cfg_q.phase_step[63:32];
        RegTimeStepHi: read_data = time_cfg_q.phase_step[95:64];
        RegTimeNowFrac: read_data = time_now_q[31:0];
        RegTimeNowLo: read_data = time_now_q[63:32];
        RegTimeNowHi: read_data = time_now_q[95:64];

        RegPpsInstantFrac: read_data = time_cfg_q.pps_instant[31:0];
        RegPpsInstantLo: read_data = time_cfg_q.pps_instant[63:32];
        RegPpsInstantHi: read_data = time_cfg_q.pps_instant[95:64];
        RegPpsOffsetLo: read_data = time_cfg_q.pps_offset[31:0];
        RegPpsOffsetHi: read_data = time_cfg_q.pps_offset[63:32];
        RegPpsPeriodLo: read_data = time_cfg_q.pps_period[31:0];
        RegPpsPeriodHi: read_data = time_cfg_q.pps_period[63:32];
        RegPpsPulse: read_data = time_cfg_q.pps_pulse;
        RegPpsError: read_data = time_status_i.pps_error;
        RegPpsStatus: read_data = {31'b0, time_status_i.pps_late};
        RegPpsCount: read_data = time_status_i.pps_count;
        RegPpsTimeFrac: read_data = time_status_i.pps_time[31:0];
        RegPpsTimeLo: read_data = time_status_i.pps_time[63:32];
        RegPpsTimeHi: read_data = time_status_i.pps_time[95:64];
        RegPpsNextFrac: read_data = time_status_i.pps_next[31:0];
        RegPpsNextLo: read_data = time_status_i.pps_next[63:32];
        RegPpsNextHi: read_data = time_status_i.pps_next[95:64];

        RegEventCtrl: begin
          read_data[MaxEventInputs-1:0] = time_cfg_q.event_enable;
          for (int i = 0; i < MaxEventInputs; i++) begin
            read_data[8+2*i+:2] = time_cfg_q.event_edge[i];
          end
        end
        RegEventDropped: read_data = time_status_i.event_dropped;
        RegEpochFirstLo: read_data = time_cfg_q.epoch_first[31:0];
        RegEpochFirstHi: read_data = time_cfg_q.epoch_first[63:32];
        RegEpochPeriod:  read_data = time_cfg_q.epoch_period;
        RegEpochOffset:  read_data = time_cfg_q.epoch_band1_offset;

        RegCmdCtrl: begin
          read_data[6:0]   = cmd_q.channel;
          read_data[8]     = cmd_q.set_carr_step;
          read_data[9]     = cmd_q.set_code_step;
          read_data[10]    = cmd_q.set_mode;
          read_data[13:12] = cmd_q.mode;
          read_data[31:16] = cmd_q.tag;
        end
        RegCmdIndexLo:       read_data = cmd_q.index[31:0];
        RegCmdIndexHi:       read_data = cmd_q.index[63:32];
        RegCmdCarrStep:      read_data = cmd_q.carr_step;
        RegCmdCodeStepLo:    read_data = cmd_q.code_step[31:0];
        RegCmdCodeStepHi:    read_data = 32'(cmd_q.code_step[CodeFracWidth-1:32]);
        RegCmdCarrAdjust:    read_data = cmd_q.carr_adjust;
        RegCmdCodeAdjustLo:  read_data = cmd_q.code_adjust[31:0];
        RegCmdCodeAdjustHi:  read_data = 32'(cmd_q.code_adjust[CodeAdjWidth-1:32]);
        RegCmdLevel: begin
          read_data[7:0]   = cmd_level_i.queued;
          read_data[15:8]  = cmd_level_i.reserved;
          read_data[23:16] = cmd_level_i.statuses;
        end
        RegCmdStatus: begin
          read_data[0]     = cmd_status_valid_i;
          read_data[6:4]   = cmd_status_valid_i ? cmd_status_i.status : '0;
          read_data[14:8]  = cmd_status_valid_i ? cmd_status_i.channel : '0;
          read_data[31:16] = cmd_status_valid_i ? cmd_status_i.tag : '0;
        end
        RegCmdStatusIndexLo: read_data = cmd_status_valid_i ? cmd_status_i.index[31:0] : '0;
        RegCmdStatusIndexHi: read_data = cmd_status_valid_i ? cmd_status_i.index[63:32] : '0;

        default: read_ok = 1'b0;
      endcase
    end
  end

  // ==========================================================================
  // WRITE DECODE
  // ==========================================================================
  // write_ok is set for every writable address whose value is legal now.
  logic write_ok;
  logic write_push;

  always_comb begin
    write_ok   = 1'b1;
    write_push = 1'b0;
    if (in_ring_window) begin
      case (ring_reg)
        3'(RingCtrl):
        write_ok = !(req_wdata[0] && !ring_cfg_q[ring_sel].enable && ring_status_i[ring_sel].busy);
        3'(RingBaseLo), 3'(RingBaseHi): write_ok = !ring_locked;
        3'(RingSize):
        write_ok = !ring_locked &&
            (req_wdata[RingSizeLog2Width-1:0] >= RingSizeLog2Width'(RingSizeLog2Min));
        3'(RingRdPtr): write_ok = 1'b1;
        default: write_ok = 1'b0;
      endcase
    end else begin
      case (req_addr)
        RegIntStatus, RegIntEnable, RegTimeCtrl, RegTimeCommit, RegTimeRate, RegTimeStepFrac,
            RegTimeStepLo, RegTimeStepHi, RegTimeCapture, RegPpsInstantFrac, RegPpsInstantLo,
            RegPpsInstantHi, RegPpsOffsetLo, RegPpsOffsetHi, RegPpsPeriodLo, RegPpsPeriodHi,
            RegPpsPulse, RegEventCtrl, RegEpochFirstLo, RegEpochFirstHi, RegEpochPeriod,
            RegEpochOffset, RegCmdCtrl, RegCmdIndexLo, RegCmdIndexHi, RegCmdCarrStep,
            RegCmdCodeStepLo, RegCmdCodeStepHi, RegCmdCarrAdjust, RegCmdCodeAdjustLo,
            RegCmdCodeAdjustHi:
        write_ok = 1'b1;
        RegCmdPush: write_push = 1'b1;
        RegCmdStatusPop: write_ok = cmd_status_valid_i;
        default: write_ok = 1'b0;
      endcase
    end
  end

  // ==========================================================================
  // ACCESS
  // ==========================================================================
  // An access completes in the cycle it is presented, except a push, which
  // waits for the queue's outcome.
  logic access;
  logic do_write;

  assign access   = req_valid && !push_q;
  assign do_write = access && req_write && !req_illegal && write_ok && !write_push;

  always_comb begin
    req_done  = 1'b0;
    req_error = 1'b0;
    req_rdata = read_data;
    if (req_valid && push_q) begin
      req_done  = cmd_push_done_i;
      req_error = !cmd_push_ok_i;
    end else if (access && req_write && write_push && !req_illegal) begin
      req_done = 1'b0;
    end else if (access) begin
      req_done  = 1'b1;
      req_error = req_illegal || (req_write ? !write_ok : !read_ok);
    end
  end

  // interrupt sources
  logic [31:0] int_set;

  always_comb begin
    int_set               = '0;
    int_set[IntPps]       = time_status_i.pps_edge;
    int_set[IntEvent]     = |time_status_i.event_seen;
    int_set[IntEventDrop] = time_status_i.event_drop;
    for (int r = 0; r < Rings; r++) begin
      int_set[IntRingWritten+r] = ring_status_i[r].written;
      int_set[IntRingDrop+r]    = ring_status_i[r].drop;
      int_set[IntRingHalt+r]    = ring_status_i[r].halt;
    end
    int_set[IntCmdStatus] = cmd_status_event_i;
    int_set[IntCmdReject] = cmd_reject_event_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q    <= '0;
      int_enable_q    <= '0;
      time_cfg_q      <= '0;
      time_cfg_q.rate <= TimeRateNominal;
      commit_q        <= '0;
      time_now_q      <= '0;
      cmd_q           <= '0;
      push_q          <= 1'b0;
      pop_q           <= 1'b0;
      for (int r = 0; r < Rings; r++) begin
        ring_cfg_q[r]           <= '0;
        ring_cfg_q[r].size_log2 <= RingSizeLog2Width'(RingSizeLog2Min);
      end
    end else begin
      commit_q <= '0;
      pop_q    <= 1'b0;

      // a set wins over a clear in the same cycle
      if (do_write && req_addr == RegIntStatus) begin
        int_status_q <= (int_status_q & ~req_wdata) | int_set;
      end else begin
        int_status_q <= int_status_q | int_set;
      end

      if (access && req_write && write_push && !req_illegal) begin
        push_q <= 1'b1;
      end else if (push_q && cmd_push_done_i) begin
        push_q <= 1'b0;
      end

      if (do_write && in_ring_window) begin
        case (ring_reg)
          3'(RingCtrl): ring_cfg_q[ring_sel].enable <= req_wdata[0];
          3'(RingBaseLo):
          ring_cfg_q[ring_sel].base[31:0] <= {req_wdata[31:RecordBytesLog2], RecordBytesLog2'(0)};
          3'(RingBaseHi): ring_cfg_q[ring_sel].base[63:32] <= req_wdata;
          3'(RingSize): ring_cfg_q[ring_sel].size_log2 <= req_wdata[RingSizeLog2Width-1:0];
          3'(RingRdPtr):
          ring_cfg_q[ring_sel].rd_ptr <= {req_wdata[31:RecordBytesLog2], RecordBytesLog2'(0)};
          default: ;
        endcase
      end else if (do_write) begin
        case (req_addr)
          RegIntEnable:       int_enable_q <= req_wdata & IntEnableMask;
          RegTimeCtrl: begin
            time_cfg_q.pps_enable   <= req_wdata[0];
            time_cfg_q.epoch_enable <= req_wdata[1];
          end
          RegTimeCommit: begin
            commit_q.rate  <= req_wdata[0];
            commit_q.phase <= req_wdata[1];
            commit_q.pps   <= req_wdata[2];
            commit_q.epoch <= req_wdata[3];
          end
          RegTimeRate:        time_cfg_q.rate <= req_wdata;
          RegTimeStepFrac:    time_cfg_q.phase_step[31:0] <= req_wdata;
          RegTimeStepLo:      time_cfg_q.phase_step[63:32] <= req_wdata;
          RegTimeStepHi:      time_cfg_q.phase_step[95:64] <= req_wdata;
          RegTimeCapture:     time_now_q <= time_status_i.now;
          RegPpsInstantFrac:  time_cfg_q.pps_instant[31:0] <= req_wdata;
          RegPpsInstantLo:    time_cfg_q.pps_instant[63:32] <= req_wdata;
          RegPpsInstantHi:    time_cfg_q.pps_instant[95:64] <= req_wdata;
          RegPpsOffsetLo:     time_cfg_q.pps_offset[31:0] <= req_wdata;
          RegPpsOffsetHi:     time_cfg_q.pps_offset[63:32] <= req_wdata;
          RegPpsPeriodLo:     time_cfg_q.pps_period[31:0] <= req_wdata;
          RegPpsPeriodHi:     time_cfg_q.pps_period[63:32] <= req_wdata;
          RegPpsPulse:        time_cfg_q.pps_pulse <= req_wdata;
          RegEventCtrl: begin
            time_cfg_q.event_enable <= req_wdata[MaxEventInputs-1:0];
            for (int i = 0; i < MaxEventInputs; i++) begin
              time_cfg_q.event_edge[i] <= event_edge_e'(req_wdata[8+2*i+:2]);
            end
          end
          RegEpochFirstLo:    time_cfg_q.epoch_first[31:0] <= req_wdata;
          RegEpochFirstHi:    time_cfg_q.epoch_first[63:32] <= req_wdata;
          RegEpochPeriod:     time_cfg_q.epoch_period <= req_wdata;
          RegEpochOffset:     time_cfg_q.epoch_band1_offset <= req_wdata;
          RegCmdCtrl: begin
            cmd_q.channel       <= req_wdata[6:0];
            cmd_q.set_carr_step <= req_wdata[8];
            cmd_q.set_code_step <= req_wdata[9];
            cmd_q.set_mode      <= req_wdata[10];
            cmd_q.mode          <= chan_mode_e'(req_wdata[13:12]);
            cmd_q.tag           <= req_wdata[31:16];
          end
          RegCmdIndexLo:      cmd_q.index[31:0] <= req_wdata;
          RegCmdIndexHi:      cmd_q.index[63:32] <= req_wdata;
          RegCmdCarrStep:     cmd_q.carr_step <= req_wdata;
          RegCmdCodeStepLo:   cmd_q.code_step[31:0] <= req_wdata;
          RegCmdCodeStepHi:   cmd_q.code_step[CodeFracWidth-1:32] <= req_wdata[CodeFracWidth-33:0];
          RegCmdCarrAdjust:   cmd_q.carr_adjust <= req_wdata;
          RegCmdCodeAdjustLo: cmd_q.code_adjust[31:0] <= req_wdata;
          RegCmdCodeAdjustHi: cmd_q.code_adjust[CodeAdjWidth-1:32] <= req_wdata[CodeAdjWidth-33:0];
          RegCmdStatusPop:    pop_q <= 1'b1;
          default:            ;
        endcase
      end
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign irq_o[0] = |(int_status_q & int_enable_q & IrqTimeMask);
  assign irq_o[1] = |(int_status_q & int_enable_q & IrqRingMask);
  assign irq_o[2] = |(int_status_q & int_enable_q & IrqCmdMask);

  assign time_cfg_o = time_cfg_q;
  assign time_commit_o = commit_q;
  assign cmd_push_o = access && req_write && write_push && !req_illegal;
  assign cmd_o = cmd_q;
  assign cmd_status_pop_o = pop_q;

  for (genvar r = 0; r < Rings; r++) begin : g_ring_cfg
    assign ring_cfg_o[r] = ring_cfg_q[r];
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  PushDoneExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_push_done_i |-> push_q);

  PopOnlyValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_status_pop_o |-> cmd_status_valid_i);

  CommitSpaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (time_commit_o != '0) |=> (time_commit_o == '0) ##1 (time_commit_o == '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
