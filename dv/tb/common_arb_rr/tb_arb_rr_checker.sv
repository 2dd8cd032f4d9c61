// Random requests and a pointer model for one round-robin arbiter.
module tb_arb_rr_checker #(
    parameter int unsigned N = 4
) (
    input logic        clk,
    input logic        rst_n,
    input int unsigned density,  // chance of a new request per requester and cycle
    input int unsigned holding,  // chance that a refused requester keeps asking
    input logic        checking
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] req = '0;
  logic [N-1:0] grant;
  logic [IndexWidth-1:0] grant_index;

  nen_arb_rr #(
      .N(N)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (req),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  // MODEL
  // The search starts after the last granted requester, and at 0 after reset.
  int unsigned last = N - 1;
  int unsigned waited[N];
  int unsigned grants = 0;
  int unsigned contended = 0;
  int unsigned longest_wait = 0;

  always @(negedge rst_n) begin
    last = N - 1;
    for (int i = 0; i < N; i++) waited[i] = 0;
  end

  always @(posedge clk) begin
    int expected;
    expected = -1;
    if (checking && rst_n) begin
      for (int k = 1; k <= N; k++) begin
        if (expected < 0 && req[(last+k)%N]) expected = (last + k) % N;
      end
      if (expected < 0) begin
        if (grant != '0) $fatal(1, "grant %b without requests", grant);
      end else begin
        if (grant != N'(1) << expected || grant_index != IndexWidth'(expected)) begin
          $fatal(1, "requests %b after %0d: grant %b index %0d, expected %0d", req, last, grant,
                 grant_index, expected);
        end
        last = expected;
        grants++;
        if ($countones(req) > 1) contended++;
      end

      for (int i = 0; i < N; i++) begin
        waited[i] = (req[i] && !grant[i]) ? waited[i] + 1 : 0;
        if (waited[i] > longest_wait) longest_wait = waited[i];
        if (waited[i] >= N) $fatal(1, "requester %0d waited %0d cycles", i, waited[i]);
      end
    end

    for (int i = 0; i < N; i++) begin
      if (req[i] && !grant[i] && $urandom_range(99) < holding) req[i] <= 1'b1;
      else req[i] <= $urandom_range(99) < density;
    end
  end

endmodule
