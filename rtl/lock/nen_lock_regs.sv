// Register block of the lock unit: settings, per-channel estimates and status, interrupts and epoch status.
module nen_lock_regs
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter type axil_req_t = nen_pkg::axil_req_t,
    parameter type axil_rsp_t = nen_pkg::axil_rsp_t,
    localparam int unsigned Channels = nen_channels(CFG)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  axil_req_t                     axil_req_i,
    output axil_rsp_t                     axil_rsp_o,
    output lock_chan_cfg_t                chan_cfg_o    [Channels],
    output lock_cfg_t                     cfg_o,
    input  logic                          result_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lock_result_t                  result_i,                  // the record bit is not shown
    /* verilator lint_on UNUSEDSIGNAL */
    input  epoch_status_t                 epoch_status_i,
    output logic           [Channels-1:0] locked_o,
    output logic                          irq_o
);

  localparam int unsigned AddrWidth = 16;
  localparam int unsigned MapWords = (Channels + 31) / 32;
  localparam int unsigned ChannelIndexWidth = $clog2(Channels);
  localparam int unsigned WordIndexWidth = (MapWords > 4) ? $clog2(
      MapWords
  ) : 2;  // epoch words too
  localparam int unsigned MapWidth = MapWords * 32;

  // OFFSETS
  localparam logic [AddrWidth-1:0] RegId = 16'h0000;
  localparam logic [AddrWidth-1:0] RegIntStatus = 16'h0010;
  localparam logic [AddrWidth-1:0] RegIntEnable = 16'h0014;
  localparam logic [AddrWidth-1:0] RegIntPending = 16'h0018;
  // Status and enable words of loss, sync and slip from 0x20 in steps of 0x20, one word per 32 channels.
  localparam logic [AddrWidth-1:0] RegLossStatus = 16'h0020;
  localparam logic [AddrWidth-1:0] RegLockThreshold = 16'h0080;
  localparam logic [AddrWidth-1:0] RegSyncCtrl = 16'h0084;
  localparam logic [AddrWidth-1:0] RegRecordBits = 16'h0088;
  localparam logic [AddrWidth-1:0] RegEpochCompleted = 16'h0090;
  localparam logic [AddrWidth-1:0] RegEpochBands = 16'h0098;
  localparam logic [AddrWidth-1:0] RegLocked = 16'h00A0;
  localparam logic [AddrWidth-1:0] RegSynced = 16'h00B0;
  // Settings, estimates and status of each channel in pages of 0x200 from 0x200.
  localparam logic [AddrWidth-1:0] RegChanCfg = 16'h0200;
  localparam logic [AddrWidth-1:0] RegChanStatus = 16'h0600;
  localparam logic [AddrWidth-1:0] ChannelPage = 16'h0200;

  localparam logic [31:0] IdValue = 32'h4E4C_434B;  // "NLCK"
  localparam lock_chan_cfg_t ChanCfgReset = '{bit_period: 5'd20, window: 4'd12};
  localparam lock_cfg_t CfgReset = '{
      pli_threshold: 16'sh4000,
      cn0_threshold: 16'h1A00,
      sync_minimum: 8'd24,
      sync_margin: 8'd12,
      slip_shift: 2'd1,
      record_bits: 7'd32
  };

  // BUS FRONT
  // The decoder passes the full address, and only the offset within the 64 KB window is decoded.
  axil_req_t request;
  logic reg_valid;
  logic reg_write;
  logic [AddrWidth-1:0] reg_addr;
  logic [31:0] reg_wdata;
  logic reg_illegal;
  logic done_q;
  logic error_q;
  logic [31:0] rdata_q;

  always_comb begin
    request = axil_req_i;
    request.aw_addr[AxilAddrWidth-1:AddrWidth] = '0;
    request.ar_addr[AxilAddrWidth-1:AddrWidth] = '0;
  end

  nen_regs_axil #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .ADDR_WIDTH(AddrWidth)
  ) u_axil (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axil_req_i   (request),
      .axil_rsp_o   (axil_rsp_o),
      .reg_valid_o  (reg_valid),
      .reg_write_o  (reg_write),
      .reg_addr_o   (reg_addr),
      .reg_wdata_o  (reg_wdata),
      .reg_illegal_o(reg_illegal),
      .reg_done_i   (done_q),
      .reg_error_i  (error_q),
      .reg_rdata_i  (rdata_q)
  );

  // STATE
  lock_chan_cfg_t chan_cfg_q[Channels];
  lock_cfg_t cfg_q;
  lock_chan_status_t status_q[Channels];
  logic [MapWidth-1:0] loss_q;
  logic [MapWidth-1:0] sync_q;
  logic [MapWidth-1:0] slip_q;
  logic [MapWidth-1:0] loss_enable_q;
  logic [MapWidth-1:0] sync_enable_q;
  logic [MapWidth-1:0] slip_enable_q;
  logic epoch_drop_q;
  logic epoch_enable_q;
  logic [MapWidth-1:0] channel_mask;
  logic [MapWidth-1:0] locked_map;
  logic [MapWidth-1:0] synced_map;

  for (genvar c = 0; c < MapWidth; c++) begin : g_map
    if (c < Channels) begin : g_channel
      assign channel_mask[c] = 1'b1;
      assign locked_map[c] = status_q[c].locked;
      assign synced_map[c] = status_q[c].synced;
      assign locked_o[c] = status_q[c].locked;
    end else begin : g_spare
      assign channel_mask[c] = 1'b0;
      assign locked_map[c]   = 1'b0;
      assign synced_map[c]   = 1'b0;
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_cfg
    assign chan_cfg_o[c] = chan_cfg_q[c];
  end
  assign cfg_o = cfg_q;

  // DECODE
  typedef enum logic [3:0] {
    AccessNone,
    AccessId,
    AccessIntStatus,
    AccessIntEnable,
    AccessIntPending,
    AccessMapStatus,
    AccessMapEnable,
    AccessLockThreshold,
    AccessSyncCtrl,
    AccessRecordBits,
    AccessEpoch,
    AccessMapRead,
    AccessChanCfg,
    AccessChanEstimate,
    AccessChanStatus
  } access_e;

  access_e access;
  logic [1:0] group;  // loss, sync, slip, or locked and synced for reads
  logic [WordIndexWidth-1:0] word;
  logic [ChannelIndexWidth-1:0] channel;
  logic writable;
  logic readable;
  logic value_illegal;
  logic [31:0] read_value;
  logic [MapWidth-1:0] status_map;
  logic [MapWidth-1:0] enable_map;
  logic [MapWidth-1:0] readonly_map;
  logic [6:0] channel_offset;  // 128 words per page
  logic [MapWidth-1:0] word_mask;
  logic [MapWidth-1:0] word_data;

  assign channel_offset = reg_addr[8:2];

  // Map words are written through whole-width masks, because Verilator runs out of memory on a
  // variable part-select on the left when the map is a single word.
  assign word_mask = MapWidth'(32'hFFFF_FFFF) << (32 * word);
  assign word_data = MapWidth'(reg_wdata) << (32 * word);

  always_comb begin
    access = AccessNone;
    group = '0;
    word = '0;
    channel = '0;
    if (reg_addr == RegId) begin
      access = AccessId;
    end else if (reg_addr == RegIntStatus) begin
      access = AccessIntStatus;
    end else if (reg_addr == RegIntEnable) begin
      access = AccessIntEnable;
    end else if (reg_addr == RegIntPending) begin
      access = AccessIntPending;
    end else if (reg_addr >= RegLossStatus && reg_addr < RegLockThreshold &&
                 32'(reg_addr[3:2]) < MapWords) begin
      group  = 2'(reg_addr[6:5] - 2'd1);
      word   = WordIndexWidth'(reg_addr[3:2]);
      access = reg_addr[4] ? AccessMapEnable : AccessMapStatus;
    end else if (reg_addr == RegLockThreshold) begin
      access = AccessLockThreshold;
    end else if (reg_addr == RegSyncCtrl) begin
      access = AccessSyncCtrl;
    end else if (reg_addr == RegRecordBits) begin
      access = AccessRecordBits;
    end else if (reg_addr >= RegEpochCompleted && reg_addr <= RegEpochBands) begin
      access = AccessEpoch;
      word   = WordIndexWidth'(reg_addr[3:2]);
    end else if ((reg_addr[AddrWidth-1:4] == RegLocked[AddrWidth-1:4] ||
                  reg_addr[AddrWidth-1:4] == RegSynced[AddrWidth-1:4]) &&
                 32'(reg_addr[3:2]) < MapWords) begin
      access = AccessMapRead;
      group  = {1'b0, reg_addr[4]};
      word   = WordIndexWidth'(reg_addr[3:2]);
    end else if (reg_addr >= RegChanCfg && reg_addr < RegChanStatus + ChannelPage &&
                 32'(channel_offset) < Channels) begin
      channel = ChannelIndexWidth'(channel_offset);
      case (reg_addr[10:9])
        2'd1: access = AccessChanCfg;
        2'd2: access = AccessChanEstimate;
        default: access = AccessChanStatus;
      endcase
    end
  end

  always_comb begin
    case (group)
      2'd0: begin
        status_map = loss_q;
        enable_map = loss_enable_q;
      end
      2'd1: begin
        status_map = sync_q;
        enable_map = sync_enable_q;
      end
      default: begin
        status_map = slip_q;
        enable_map = slip_enable_q;
      end
    endcase
    readonly_map = group[0] ? synced_map : locked_map;
  end

  always_comb begin
    writable = 1'b0;
    readable = 1'b1;
    value_illegal = 1'b0;
    read_value = '0;
    case (access)
      AccessId: read_value = IdValue;
      AccessIntStatus: begin
        writable   = 1'b1;
        read_value = {31'b0, epoch_drop_q};
      end
      AccessIntEnable: begin
        writable   = 1'b1;
        read_value = {31'b0, epoch_enable_q};
      end
      AccessIntPending: begin
        read_value = {
          28'b0,
          |(slip_q & slip_enable_q),
          |(sync_q & sync_enable_q),
          |(loss_q & loss_enable_q),
          epoch_drop_q && epoch_enable_q
        };
      end
      AccessMapStatus: begin
        writable   = 1'b1;
        read_value = status_map[32*word+:32];
      end
      AccessMapEnable: begin
        writable   = 1'b1;
        read_value = enable_map[32*word+:32];
      end
      AccessLockThreshold: begin
        writable   = 1'b1;
        read_value = {cfg_q.pli_threshold, cfg_q.cn0_threshold};
      end
      AccessSyncCtrl: begin
        writable   = 1'b1;
        read_value = {14'b0, cfg_q.slip_shift, cfg_q.sync_margin, cfg_q.sync_minimum};
      end
      AccessRecordBits: begin
        writable = 1'b1;
        value_illegal = (reg_wdata[6:0] == '0) || (reg_wdata[6:0] > 7'(LockRecordBits));
        read_value = {25'b0, cfg_q.record_bits};
      end
      AccessEpoch: begin
        case (word)
          2'd0: read_value = epoch_status_i.completed;
          2'd1: read_value = epoch_status_i.dropped;
          default: read_value = 32'(epoch_status_i.band_absent);
        endcase
      end
      AccessMapRead: read_value = readonly_map[32*word+:32];
      AccessChanCfg: begin
        writable = 1'b1;
        value_illegal = (reg_wdata[4:0] > 5'd20) || (reg_wdata[11:8] > 4'(LockWindowMax));
        read_value = {20'b0, chan_cfg_q[channel].window, 3'b0, chan_cfg_q[channel].bit_period};
      end
      AccessChanEstimate: begin
        read_value = {status_q[channel].pli, status_q[channel].cn0};
      end
      AccessChanStatus: begin
        read_value = {
          8'b0,
          status_q[channel].generation,
          status_q[channel].windows,
          status_q[channel].bit_phase,
          status_q[channel].estimate,
          status_q[channel].synced,
          status_q[channel].locked
        };
      end
      default: readable = 1'b0;
    endcase
  end

  // ACCESS
  logic execute;
  logic bad;
  logic do_write;

  assign execute = reg_valid && !done_q;
  assign bad = reg_illegal || (access == AccessNone) || (reg_write && !writable) ||
      (reg_write && value_illegal) || !readable;
  assign do_write = execute && reg_write && !bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      done_q <= execute;
      if (execute) begin
        error_q <= bad;
        rdata_q <= (bad || reg_write) ? '0 : read_value;
      end
    end
  end

  // SETTINGS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
      for (int c = 0; c < Channels; c++) chan_cfg_q[c] <= ChanCfgReset;
      loss_enable_q  <= '0;
      sync_enable_q  <= '0;
      slip_enable_q  <= '0;
      epoch_enable_q <= 1'b0;
    end else if (do_write) begin
      case (access)
        AccessIntEnable: epoch_enable_q <= reg_wdata[0];
        AccessMapEnable: begin
          case (group)
            2'd0: loss_enable_q <= (loss_enable_q & ~word_mask) | (word_data & channel_mask);
            2'd1: sync_enable_q <= (sync_enable_q & ~word_mask) | (word_data & channel_mask);
            default: slip_enable_q <= (slip_enable_q & ~word_mask) | (word_data & channel_mask);
          endcase
        end
        AccessLockThreshold: begin
          cfg_q.cn0_threshold <= reg_wdata[15:0];
          cfg_q.pli_threshold <= reg_wdata[31:16];
        end
        AccessSyncCtrl: begin
          cfg_q.sync_minimum <= reg_wdata[7:0];
          cfg_q.sync_margin  <= reg_wdata[15:8];
          cfg_q.slip_shift   <= reg_wdata[17:16];
        end
        AccessRecordBits: cfg_q.record_bits <= reg_wdata[6:0];
        AccessChanCfg: begin
          chan_cfg_q[channel].bit_period <= reg_wdata[4:0];
          chan_cfg_q[channel].window <= reg_wdata[11:8];
        end
        default: ;
      endcase
    end
  end

  // CHANNEL STATUS
  logic [ChannelIndexWidth-1:0] result_channel;
  /* verilator lint_off UNUSEDSIGNAL */  // the lock flag and window count are read
  lock_chan_status_t old_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MapWidth-1:0] loss_set;
  logic [MapWidth-1:0] sync_set;
  logic [MapWidth-1:0] slip_set;
  logic [MapWidth-1:0] clear;

  assign result_channel = ChannelIndexWidth'(result_i.channel);
  assign old_status = status_q[result_channel];

  always_comb begin
    loss_set = '0;
    sync_set = '0;
    slip_set = '0;
    if (result_valid_i) begin
      loss_set[result_channel] = result_i.window_end && old_status.locked && !result_i.lock;
      sync_set[result_channel] = result_i.sync;
      slip_set[result_channel] = result_i.slip;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Channels; c++) status_q[c] <= '0;
    end else if (result_valid_i) begin
      if (result_i.restart) begin
        status_q[result_channel] <= '{generation: result_i.generation, default: '0};
      end else begin
        if (result_i.window_end) begin
          status_q[result_channel].cn0 <= result_i.cn0;
          status_q[result_channel].pli <= result_i.pli;
          status_q[result_channel].locked <= result_i.lock;
          status_q[result_channel].estimate <= 1'b1;
          status_q[result_channel].windows <= old_status.windows + 1'b1;
        end
        if (result_i.sync) begin
          status_q[result_channel].synced <= 1'b1;
          status_q[result_channel].bit_phase <= result_i.bit_phase;
        end
      end
    end
  end

  // INTERRUPTS
  // A source firing in the cycle of its clear wins.
  always_comb begin
    clear = '0;
    if (do_write && access == AccessMapStatus) clear = word_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_q <= '0;
      sync_q <= '0;
      slip_q <= '0;
      epoch_drop_q <= 1'b0;
    end else begin
      loss_q <= ((group == 2'd0) ? loss_q & ~clear : loss_q) | loss_set;
      sync_q <= ((group == 2'd1) ? sync_q & ~clear : sync_q) | sync_set;
      slip_q <= ((group == 2'd2) ? slip_q & ~clear : slip_q) | slip_set;
      epoch_drop_q <= (epoch_drop_q && !(do_write && access == AccessIntStatus && reg_wdata[0])) ||
          epoch_status_i.drop;
    end
  end

  assign irq_o = |(loss_q & loss_enable_q) || |(sync_q & sync_enable_q) ||
      |(slip_q & slip_enable_q) || (epoch_drop_q && epoch_enable_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  ResultChannelInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i |-> 32'(result_i.channel) < Channels);

  NoSpareBits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((loss_q | sync_q | slip_q | loss_enable_q | sync_enable_q | slip_enable_q) & ~channel_mask) == '0);

  ExclusiveRestart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i && result_i.restart |-> !result_i.window_end && !result_i.sync && !result_i.slip);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
