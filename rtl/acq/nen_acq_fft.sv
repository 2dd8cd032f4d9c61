// Streaming radix-2^2 single-path delay feedback FFT of the acquisition search, forward or inverse.
module nen_acq_fft
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter bit Inverse = 1'b0,  // 0: DIF_N forward, 1: IDIT_N inverse
    parameter int unsigned MinLog2 = 10,
    parameter int unsigned DataWidth = 24,
    localparam int unsigned MaxLog2 = $clog2(CFG.fft_max_points)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic        [          3:0] log2_points_i,  // held while idle_o is low
    input  logic                        advance_i,      // the whole pipeline steps by one point
    input  logic                        data_i,         // the point stepped in is data, not flush
    input  logic signed [DataWidth-1:0] in_re_i,
    input  logic signed [DataWidth-1:0] in_im_i,
    output logic                        out_valid_o,    // one cycle per data point leaving
    output logic                        out_first_o,    // first point of a block
    output logic signed [DataWidth-1:0] out_re_o,
    output logic signed [DataWidth-1:0] out_im_o,
    output logic                        idle_o          // no data point inside
);

  localparam int unsigned Stages = MaxLog2;
  localparam int unsigned SlotWidth = MaxLog2;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned FeedOffset = 1;  // advances from the input register to the first element
  localparam int unsigned RotateNone = 0;
  localparam int unsigned RotateForward = 1;
  localparam int unsigned RotateInverse = 2;

  typedef logic signed [DataWidth-1:0] rail_t;
  typedef logic [SlotWidth-1:0] slot_t;

  // STRUCTURE
  // Stages run from delay N/2 down to 1 forward and from 1 up to N/2 inverse. An odd MaxLog2
  // leaves the stage of delay 2^(MaxLog2-1) as a radix-2 step outside the pairs.
  function automatic int unsigned delay_log2(int unsigned stage);
    return Inverse ? stage : MaxLog2 - 1 - stage;
  endfunction

  function automatic bit lone(int unsigned stage);
    return (MaxLog2 % 2 == 1) && (delay_log2(stage) == MaxLog2 - 1);
  endfunction

  function automatic bit pair_first(int unsigned stage);
    return !lone(stage) && ((delay_log2(stage) % 2 == 1) != Inverse);
  endfunction

  // Forward multipliers follow the lone stage and the second stage of every pair but the last.
  // Inverse ones precede the lone stage and the first stage of every pair but the first.
  function automatic bit has_mul(int unsigned stage);
    if (stage >= Stages) begin
      return 1'b0;
    end
    if (lone(stage)) begin
      return 1'b1;
    end
    return (pair_first(stage) == Inverse) && (delay_log2(stage) >= 2);
  endfunction

  function automatic int unsigned span_log2(int unsigned stage);
    return lone(stage) ? delay_log2(stage) + 1 : delay_log2(stage) + 2;
  endfunction

  function automatic int unsigned rotation(int unsigned stage);
    if (lone(stage) || pair_first(stage)) begin
      return RotateNone;
    end
    return Inverse ? RotateInverse : RotateForward;
  endfunction

  // LATENCY
  // Offsets count advances from the input register to an element's input register. A stage adds
  // its output register and, when its size uses it, its delay.
  function automatic int unsigned active_delay(int unsigned stage, int unsigned log2n);
    return (delay_log2(stage) < log2n) ? 2 ** delay_log2(stage) : 0;
  endfunction

  function automatic int unsigned block_offset(int unsigned stage, int unsigned log2n);
    int unsigned offset = FeedOffset;
    for (int unsigned j = 0; j < stage; j++) begin
      offset += 1 + active_delay(j, log2n) + (has_mul(j) ? MulLatency : 0);
    end
    return offset;
  endfunction

  function automatic int unsigned stage_offset(int unsigned stage, int unsigned log2n);
    return block_offset(stage, log2n) + ((Inverse && has_mul(stage)) ? MulLatency : 0);
  endfunction

  function automatic int unsigned mul_offset(int unsigned stage, int unsigned log2n);
    return Inverse ? block_offset(stage, log2n) :
        block_offset(stage, log2n) + 1 + active_delay(stage, log2n);
  endfunction

  function automatic int unsigned latency(int unsigned log2n);
    return block_offset(Stages, log2n);
  endfunction

  localparam int unsigned CountWidth = $clog2(latency(MaxLog2) + 1);

  // Between streams a slot counter holds the block position its element sees at the first step
  // of the next stream, which is minus the element's offset. The twiddle address of a multiplier
  // runs three advances ahead of its data. Tables hold one value per size, smallest first.
  localparam int unsigned Sizes = MaxLog2 - MinLog2 + 1;

  typedef logic [Sizes-1:0][SlotWidth-1:0] reload_table_t;
  typedef logic [Sizes-1:0][CountWidth-1:0] latency_table_t;

  function automatic reload_table_t stage_reloads(int unsigned stage);
    reload_table_t table_value;
    for (int unsigned l = MinLog2; l <= MaxLog2; l++) begin
      table_value[l-MinLog2] = slot_t'(-(stage_offset(stage, l) + 1));
    end
    return table_value;
  endfunction

  function automatic reload_table_t mul_reloads(int unsigned stage);
    reload_table_t table_value;
    for (int unsigned l = MinLog2; l <= MaxLog2; l++) begin
      table_value[l-MinLog2] = slot_t'(1 - mul_offset(stage, l));
    end
    return table_value;
  endfunction

  function automatic reload_table_t out_reloads();
    reload_table_t table_value;
    for (int unsigned l = MinLog2; l <= MaxLog2; l++) begin
      table_value[l-MinLog2] = slot_t'(-latency(l));
    end
    return table_value;
  endfunction

  function automatic latency_table_t latencies();
    latency_table_t table_value;
    for (int unsigned l = MinLog2; l <= MaxLog2; l++) begin
      table_value[l-MinLog2] = CountWidth'(latency(l));
    end
    return table_value;
  endfunction

  function automatic slot_t pick_reload(reload_table_t table_value, logic [3:0] log2n);
    slot_t reload = '0;
    for (int unsigned l = MinLog2; l <= MaxLog2; l++) begin
      if (log2n == 4'(l)) begin
        reload = table_value[l-MinLog2];
      end
    end
    return reload;
  endfunction

  localparam reload_table_t OutReloads = out_reloads();
  localparam latency_table_t Latencies = latencies();

  // CONTROL
  logic running_q;  // a data point is inside
  logic ending_q;  // the stream has ended, flush points follow
  logic [CountWidth-1:0] fill_q;  // advances since the stream started, held at the latency
  logic [CountWidth-1:0] drain_q;  // advances since the stream ended
  logic [3:0] size_q;
  logic [CountWidth-1:0] size_latency;
  logic step;
  logic enter;
  logic leaving;
  logic last;
  logic out_valid_q;
  logic out_first_q;
  slot_t out_slot;
  slot_t out_reload;

  always_comb begin
    size_latency = '0;
    for (int unsigned l = MinLog2; l <= MaxLog2; l++) begin
      if (size_q == 4'(l)) begin
        size_latency = Latencies[l-MinLog2];
      end
    end
  end

  assign out_reload = pick_reload(OutReloads, log2_points_i);

  assign enter = advance_i && data_i && !running_q;
  assign step = advance_i && (running_q || data_i);
  assign leaving = running_q && (fill_q == size_latency) && !(ending_q && drain_q >= size_latency);
  assign last = running_q && ending_q && (drain_q == size_latency - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      ending_q  <= 1'b0;
      fill_q    <= '0;
      drain_q   <= '0;
      size_q    <= 4'(MinLog2);
    end else begin
      if (!running_q) begin
        size_q <= log2_points_i;
      end
      if (enter) begin
        running_q <= 1'b1;
        ending_q  <= 1'b0;
        fill_q    <= CountWidth'(1);
        drain_q   <= '0;
      end else if (running_q && advance_i) begin
        if (fill_q != size_latency) begin
          fill_q <= fill_q + 1'b1;
        end
        if (ending_q) begin
          drain_q <= drain_q + 1'b1;
        end else if (!data_i) begin
          ending_q <= 1'b1;
          drain_q  <= CountWidth'(1);
        end
        if (last) begin
          running_q <= 1'b0;
        end
      end
    end
  end

  // INPUT
  rail_t in_re_q;
  rail_t in_im_q;
  rail_t link_re [Stages+1];  // link i feeds stage i
  rail_t link_im [Stages+1];

  always_ff @(posedge clk_i) begin
    if (step) begin
      in_re_q    <= data_i ? in_re_i : '0;
      in_im_q    <= data_i ? in_im_i : '0;
      link_re[0] <= in_re_q;
      link_im[0] <= in_im_q;
    end
  end

  // PIPELINE
  for (genvar i = 0; i < Stages; i++) begin : g_stage
    localparam bit Mul = has_mul(i);
    localparam reload_table_t StageReloads = stage_reloads(i);
    localparam reload_table_t MulReloads = Mul ? mul_reloads(i) : '0;

    rail_t bf_in_re;
    rail_t bf_in_im;
    rail_t bf_out_re;
    rail_t bf_out_im;
    if (Mul && Inverse) begin : g_mul_before
      nen_acq_fft_mul #(
          .SpanLog2 (span_log2(i)),
          .Radix4   (!lone(i)),
          .Inverse  (Inverse),
          .SlotWidth(SlotWidth),
          .DataWidth(DataWidth)
      ) u_mul (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .step_i   (step),
          .running_i(running_q),
          .reload_i (pick_reload(MulReloads, log2_points_i)),
          .size_i   (size_q),
          .in_re_i  (link_re[i]),
          .in_im_i  (link_im[i]),
          .out_re_o (bf_in_re),
          .out_im_o (bf_in_im)
      );
    end else begin : g_direct_in
      assign bf_in_re = link_re[i];
      assign bf_in_im = link_im[i];
    end

    nen_acq_fft_stage #(
        .DelayLog2(delay_log2(i)),
        .Rotation (rotation(i)),
        .SlotWidth(SlotWidth),
        .DataWidth(DataWidth)
    ) u_stage (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .step_i   (step),
        .running_i(running_q),
        .reload_i (pick_reload(StageReloads, log2_points_i)),
        .size_i   (size_q),
        .in_re_i  (bf_in_re),
        .in_im_i  (bf_in_im),
        .out_re_o (bf_out_re),
        .out_im_o (bf_out_im)
    );

    if (Mul && !Inverse) begin : g_mul_after
      nen_acq_fft_mul #(
          .SpanLog2 (span_log2(i)),
          .Radix4   (!lone(i)),
          .Inverse  (Inverse),
          .SlotWidth(SlotWidth),
          .DataWidth(DataWidth)
      ) u_mul (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .step_i   (step),
          .running_i(running_q),
          .reload_i (pick_reload(MulReloads, log2_points_i)),
          .size_i   (size_q),
          .in_re_i  (bf_out_re),
          .in_im_i  (bf_out_im),
          .out_re_o (link_re[i+1]),
          .out_im_o (link_im[i+1])
      );
    end else begin : g_direct_out
      assign link_re[i+1] = bf_out_re;
      assign link_im[i+1] = bf_out_im;
    end
  end

  // OUTPUT
  nen_acq_fft_slot #(
      .SlotWidth(SlotWidth)
  ) u_out_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .step_i   (step),
      .running_i(running_q),
      .reload_i (out_reload),
      .slot_o   (out_slot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
    end else begin
      out_valid_q <= advance_i && leaving;
      out_first_q <= advance_i && leaving && ((out_slot & ~({SlotWidth{1'b1}} << size_q)) == '0);
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q;
  assign out_re_o = link_re[Stages];
  assign out_im_o = link_im[Stages];
  assign idle_o = !running_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  ParametersLegal :
  assert property (@(posedge clk_i)
      MinLog2 >= 2 && MinLog2 <= MaxLog2 && MaxLog2 <= 13 && CFG.fft_max_points == 2 ** MaxLog2);

  ControlKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({advance_i, running_q}));

  DataFlagKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> !$isunknown(data_i));

  SizeLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enter |-> 32'(log2_points_i) >= MinLog2 && 32'(log2_points_i) <= MaxLog2);

  SizeHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_o |-> log2_points_i == size_q);

  // Once flush points have started, data may only enter again after the pipeline is idle.
  NoDataAfterFlush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && data_i && running_q |-> !ending_q);

  FillBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> fill_q <= size_latency);

  DrainBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ending_q && running_q |-> drain_q < size_latency);

  // Streams are whole blocks.
  slot_t taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (enter) begin
      taken_q <= slot_t'(1);
    end else if (advance_i && data_i) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  StreamEndsOnBlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && !data_i && running_q && !ending_q |->
      (taken_q & ~({SlotWidth{1'b1}} << size_q)) == '0);

  OutputPulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_first_q |-> out_valid_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
