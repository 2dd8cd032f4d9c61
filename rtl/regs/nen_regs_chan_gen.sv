// Copy of every channel's generation, raised by each commit, and the loop commits that carry it.
module nen_regs_chan_gen
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    localparam int unsigned Channels = nen_channels(CFG)
) (
    input logic clk_i,
    input logic rst_ni,

    // host commit, counted in the cycle it is handed on
    input logic     host_valid_i,
    input channel_t host_channel_i,

    // generation per channel, and channels whose loop commit has not been taken
    output channel_gen_t [Channels-1:0] generation_o,
    output logic         [Channels-1:0] loop_pending_o,

    // loop engine
    output logic         loop_commit_valid_o,
    input  logic         loop_commit_ready_i,
    output loop_commit_t loop_commit_o
);

  localparam int unsigned ChannelIndexWidth = $clog2(Channels);

  typedef logic [ChannelIndexWidth-1:0] chan_index_t;

  // ==========================================================================
  // MIRROR
  // ==========================================================================
  // A lane raises a generation at every commit it takes and at nothing else, so counting the
  // commits handed on keeps an exact copy.
  channel_gen_t [Channels-1:0] generation_q;
  logic         [Channels-1:0] raise;
  logic         [Channels-1:0] pending_q;
  logic         [Channels-1:0] taken;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    assign raise[c] = host_valid_i && (32'(host_channel_i) == c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        generation_q[c] <= '0;
      end else if (raise[c]) begin
        generation_q[c] <= generation_q[c] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // LOOP COMMITS
  // ==========================================================================
  // The newest generation is always the one to send, so a channel raised again while its
  // commit waits is simply sent once more.
  logic         commit_valid_q;
  chan_index_t  commit_index_q;
  loop_commit_t commit_q;
  logic         found;
  chan_index_t  first;

  always_comb begin
    found = 1'b0;
    first = '0;
    for (int c = Channels - 1; c >= 0; c--) begin
      if (pending_q[c]) begin
        found = 1'b1;
        first = chan_index_t'(c);
      end
    end
  end

  always_comb begin
    taken = '0;
    if (commit_valid_q && loop_commit_ready_i) begin
      taken[commit_index_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      commit_valid_q <= 1'b0;
      commit_index_q <= '0;
      commit_q       <= '0;
    end else begin
      pending_q <= (pending_q & ~taken) | raise;
      if (commit_valid_q) begin
        if (loop_commit_ready_i) begin
          commit_valid_q <= 1'b0;
        end
      end else if (found) begin
        commit_valid_q      <= 1'b1;
        commit_index_q      <= first;
        commit_q.channel    <= channel_t'(first);
        commit_q.generation <= generation_q[first];
      end
    end
  end

  assign generation_o = generation_q;
  assign loop_pending_o = pending_q;
  assign loop_commit_valid_o = commit_valid_q;
  assign loop_commit_o = commit_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
`ifndef SYNTHESIS
  CommitHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_commit_valid_o && !loop_commit_ready_i |=> loop_commit_valid_o && $stable(
      loop_commit_o
  ));

  CommitPending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_commit_valid_o |-> pending_q[commit_index_q]);

  HostChannelValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_valid_i |-> 32'(host_channel_i) < Channels);

`endif

endmodule
