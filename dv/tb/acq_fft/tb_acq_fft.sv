// Unit testbench of the forward and inverse acquisition FFT engines against the C model.
module tb_acq_fft;

  localparam longint unsigned Watchdog = 1_500_000;

  logic clk;
  logic forward_done;
  logic inverse_done;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  tb_acq_fft_engine #(
      .Inverse(1'b0),
      .Seed   (11)
  ) u_forward (
      .clk (clk),
      .done(forward_done)
  );

  tb_acq_fft_engine #(
      .Inverse(1'b1),
      .Seed   (23)
  ) u_inverse (
      .clk (clk),
      .done(inverse_done)
  );

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > Watchdog) begin
        $fatal(1, "acq_fft: watchdog expired");
      end
      if (forward_done && inverse_done) begin
        $display("acq_fft: %0d cycles", cycle);
        $display("PASS");
        $finish;
      end
    end
  end

endmodule
