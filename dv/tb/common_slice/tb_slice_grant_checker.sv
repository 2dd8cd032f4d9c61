// Requesters, a random arbiter and a fixed-latency responder around request and grant slices.
module tb_slice_grant_checker #(
    parameter int unsigned PORTS   = 3,
    parameter int unsigned LATENCY = 3
) (
    input logic        clk,
    input logic        rst_n,
    input int unsigned request_percent,
    input int unsigned grant_percent,
    input logic        checking
);
  timeunit 1ps; timeprecision 1ps;

  typedef struct packed {
    logic [11:0] addr;
    logic [7:0]  tag;
  } req_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] data;
  } rsp_t;

  function automatic logic [31:0] word_of(req_t req);
    return {req.tag, req.addr, 12'h5A3} ^ {req.addr, req.tag, req.addr};
  endfunction

  logic [PORTS-1:0] in_valid;
  logic [PORTS-1:0] in_ready;
  req_t             in_req    [PORTS];
  rsp_t             in_rsp    [PORTS];
  logic [PORTS-1:0] out_valid;
  logic [PORTS-1:0] out_ready;
  req_t             out_req   [PORTS];
  rsp_t             out_rsp   [PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    nen_slice_grant #(
        .req_t(req_t),
        .rsp_t(rsp_t)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid[p]),
        .in_ready_o (in_ready[p]),
        .in_req_i   (in_req[p]),
        .in_rsp_o   (in_rsp[p]),
        .out_valid_o(out_valid[p]),
        .out_ready_i(out_ready[p]),
        .out_req_o  (out_req[p]),
        .out_rsp_i  (out_rsp[p])
    );
  end

  // ARBITER AND RESPONDER
  // One offered request is granted at random, and its word returns LATENCY cycles after the grant.
  logic        [PORTS-1:0] grant;
  logic        [PORTS-1:0] flight_port[LATENCY];
  logic        [     31:0] flight_word[LATENCY];
  int unsigned             start;

  always_comb begin
    grant = '0;
    for (int unsigned i = 0; i < PORTS; i++) begin
      if (grant == '0 && out_valid[(start+i)%PORTS]) grant[(start+i)%PORTS] = 1'b1;
    end
  end

  logic grant_allowed = 1'b0;

  assign out_ready = grant_allowed ? grant : '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < LATENCY; s++) flight_port[s] <= '0;
    end else begin
      flight_port[0] <= out_ready;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (out_ready[p]) flight_word[0] <= word_of(out_req[p]);
      end
      for (int unsigned s = 1; s < LATENCY; s++) begin
        flight_port[s] <= flight_port[s-1];
        flight_word[s] <= flight_word[s-1];
      end
    end
  end

  always @(posedge clk) begin
    start <= $urandom_range(PORTS - 1);
    grant_allowed <= $urandom_range(99) < grant_percent;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_rsp
    assign out_rsp[p].valid = flight_port[LATENCY-1][p];
    assign out_rsp[p].data  = flight_word[LATENCY-1];
  end

  // REQUESTERS
  int unsigned grants = 0;
  int unsigned responses = 0;
  int unsigned fastest = 1000;  // cycles from a new request to its grant
  int unsigned shortest_gap = 1000;  // cycles between grants of one port
  int unsigned back_to_back = 0;

  for (genvar p = 0; p < PORTS; p++) begin : g_requester
    logic [31:0] expected_word[LATENCY+1];
    logic [LATENCY:0] expected;
    int unsigned waited;
    int unsigned since_grant;
    logic valid_q;
    req_t req_q;

    assign in_valid[p] = valid_q;
    assign in_req[p]   = req_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q  <= 1'b0;
        expected <= '0;
        waited = 0;
        since_grant = 1000;
      end else begin
        since_grant++;

        if (in_rsp[p].valid != expected[LATENCY-1]) begin
          $fatal(1, "port %0d: response valid %b, expected %b", p, in_rsp[p].valid,
                 expected[LATENCY-1]);
        end
        if (in_rsp[p].valid) begin
          if (in_rsp[p].data != expected_word[LATENCY-1]) begin
            $fatal(1, "port %0d: word %h, expected %h", p, in_rsp[p].data,
                   expected_word[LATENCY-1]);
          end
          responses++;
        end

        expected <= {expected[LATENCY-1:0], in_valid[p] && in_ready[p]};
        expected_word[0] <= word_of(in_req[p]);
        for (int unsigned s = 1; s <= LATENCY; s++) expected_word[s] <= expected_word[s-1];

        if (in_valid[p] && in_ready[p]) begin
          grants++;
          if (waited < fastest) fastest = waited;
          if (since_grant < shortest_gap) shortest_gap = since_grant;
          if (since_grant == 3) back_to_back++;
          since_grant = 0;
        end
        if (in_ready[p] && !in_valid[p]) $fatal(1, "port %0d: grant without a request", p);

        // A new request may start in the cycle of the previous grant, as the code generator does.
        if (!in_valid[p] || in_ready[p]) begin
          valid_q <= $urandom_range(99) < request_percent;
          req_q   <= req_t'($urandom());
          waited = 0;
        end else begin
          waited++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (checking && rst_n) begin
      if (out_ready != '0 && !$onehot(out_ready)) $fatal(1, "two grants");
    end
  end

endmodule
