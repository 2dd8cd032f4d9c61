// Shared code RAM with every port, and the read check of one port, included in a testbench module
// after nen_tb_base.svh. The module sets CFG and Ports and declares the counter checks first.

  // CODE RAM
  logic          [Ports-1:0] ram_valid;
  logic          [Ports-1:0] ram_ready;
  code_ram_req_t [Ports-1:0] ram_req;
  code_ram_rsp_t [Ports-1:0] ram_rsp;

  nen_code_ram #(
      .CFG(CFG)
  ) u_ram (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(ram_valid),
      .req_ready_o(ram_ready),
      .req_i      (ram_req),
      .rsp_o      (ram_rsp)
  );

  // CODE RAM READ CHECK
  typedef struct packed {
    longint      due;
    logic [63:0] data;
    logic        known;  // the word was written since time zero
  } code_read_t;

  code_read_t code_reads[Ports][$];  // granted and not yet answered

  // Expected data is taken at the grant, because accesses reach the RAM in grant order.
  function automatic void code_read_granted(int port, logic [63:0] data, bit known = 1'b1);
    code_read_t read;
    read.due   = longint'(cycle) + longint'(CodeRamReadLatency);
    read.data  = data;
    read.known = known;
    code_reads[port].push_back(read);
  endfunction

  function automatic void code_read_check(int port);
    if (ram_rsp[port].valid) begin
      code_read_t read;
      if (code_reads[port].size() == 0) $fatal(1, "port %0d: read data without a read", port);
      read = code_reads[port].pop_front();
      if (read.due != longint'(cycle))
        $fatal(1, "port %0d: read data at cycle %0d, due %0d", port, cycle, read.due);
      if (read.known && ram_rsp[port].rdata !== read.data)
        $fatal(1, "port %0d: read %h, expected %h", port, ram_rsp[port].rdata, read.data);
      checks++;
    end
    if (code_reads[port].size() != 0 && code_reads[port][0].due < longint'(cycle))
      $fatal(1, "port %0d: read data missing", port);
  endfunction
