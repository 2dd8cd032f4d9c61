// Host memory behind the write-only AXI4 record master, with backpressure, error injection and rule checks.
module nen_axi_mem #(
    parameter int unsigned SEED = 1,
    parameter int unsigned BEAT_BYTES = nen_pkg::AxiDataWidth / 8,
    parameter int unsigned MAX_LEN = 15,
    parameter int unsigned MAX_OUTSTANDING = 4
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  nen_pkg::axi_req_t req_i,
    output nen_pkg::axi_rsp_t rsp_o
);

  timeunit 1ps;
  timeprecision 1fs;

  import nen_pkg::*;

  typedef struct {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    int unsigned             len;
    int unsigned             number;
  } burst_t;

  typedef struct {
    logic [AxiDataWidth-1:0]   data[$];
    logic [AxiDataWidth/8-1:0] strb[$];
  } wdata_t;

  // one completed burst, for scoreboards
  typedef struct {
    logic [AxiIdWidth-1:0]     id;
    logic [AxiAddrWidth-1:0]   addr;
    int unsigned               len;
    int unsigned               number;
    axi_resp_e                 resp;
    logic [AxiDataWidth-1:0]   data[$];
    logic [AxiDataWidth/8-1:0] strb[$];
  } write_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    axi_resp_e             resp;
    int unsigned           delay;
  } bresp_t;

  // KNOBS
  int unsigned aw_ready_permille = 1000;
  int unsigned w_ready_permille = 1000;
  int unsigned b_delay_max = 0;
  bit          fatal_on_violation = 1'b1;
  axi_resp_e   error_burst[int unsigned];  // burst number to response
  logic [AxiAddrWidth-1:0] error_lo = '1;  // address range answered with SLVERR
  logic [AxiAddrWidth-1:0] error_hi = '0;

  // STATE AND STATISTICS
  logic [AxiDataWidth-1:0] mem[longint unsigned];
  write_t                  completed[$];
  burst_t                  aw_queue[$];
  wdata_t                  w_queue[$];
  wdata_t                  w_open;
  bresp_t                  b_queue[$];
  int unsigned             violations;
  int unsigned             bursts_accepted;
  int unsigned             beats_accepted;
  int unsigned             bursts_done;
  int unsigned             error_responses;
  int unsigned             outstanding;
  int unsigned             rand_state;
  axi_req_t                req_q;
  logic                    held_aw;
  logic                    held_w;

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic bit chance(int unsigned permille);
    return (next_random() % 1000) < permille;
  endfunction

  function automatic void violation(string what);
    violations++;
    if (fatal_on_violation) $fatal(1, "axi_mem: %s", what);
    else $display("axi_mem: rule broken (expected by the test): %s", what);
  endfunction

  function automatic logic [AxiDataWidth-1:0] read_beat(logic [AxiAddrWidth-1:0] addr);
    longint unsigned key = longint'(addr) / BEAT_BYTES;
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  function automatic bit written(logic [AxiAddrWidth-1:0] addr);
    return mem.exists(longint'(addr) / BEAT_BYTES);
  endfunction

  function automatic void inject_error(int unsigned burst_number, axi_resp_e resp);
    error_burst[burst_number] = resp;
  endfunction

  // AW RULES
  function automatic void check_aw(axi_req_t r);
    longint unsigned first = longint'(r.aw_addr);
    longint unsigned last = first + (longint'(r.aw_len) + 1) * BEAT_BYTES - 1;
    if (r.aw_burst != 2'b01) violation($sformatf("burst type %0d is not INCR", r.aw_burst));
    if (r.aw_len > MAX_LEN) violation($sformatf("len %0d above %0d", r.aw_len, MAX_LEN));
    if (r.aw_size != 3'($clog2(BEAT_BYTES))) violation($sformatf("size %0d is not the bus width", r.aw_size));
    if (first % BEAT_BYTES != 0) violation($sformatf("address %h not beat aligned", r.aw_addr));
    if ((first >> 12) != (last >> 12)) violation($sformatf("burst at %h len %0d crosses 4 KB", r.aw_addr, r.aw_len));
  endfunction

  // PAIR ADDRESS AND DATA
  function automatic void match_bursts();
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      burst_t  b = aw_queue.pop_front();
      wdata_t  w = w_queue.pop_front();
      write_t  done;
      bresp_t  br;
      axi_resp_e resp = RespOkay;
      if (w.data.size() != b.len + 1)
        violation($sformatf("burst %0d has %0d W beats for len %0d", b.number, w.data.size(), b.len));
      if (error_burst.exists(b.number)) resp = error_burst[b.number];
      else if (b.addr >= error_lo && b.addr <= error_hi) resp = RespSlverr;
      if (resp == RespOkay) begin
        foreach (w.data[k]) begin
          longint unsigned key = longint'(b.addr) / BEAT_BYTES + longint'(k);
          logic [AxiDataWidth-1:0] old = mem.exists(key) ? mem[key] : '0;
          for (int s = 0; s < AxiDataWidth / 8; s++) if (w.strb[k][s]) old[8*s+:8] = w.data[k][8*s+:8];
          mem[key] = old;
        end
      end else begin
        error_responses++;
      end
      done.id = b.id;
      done.addr = b.addr;
      done.len = b.len;
      done.number = b.number;
      done.resp = resp;
      done.data = w.data;
      done.strb = w.strb;
      completed.push_back(done);
      br.id = b.id;
      br.resp = resp;
      br.delay = (b_delay_max == 0) ? 0 : next_random() % (b_delay_max + 1);
      b_queue.push_back(br);
      bursts_done++;
    end
  endfunction

  initial begin
    rand_state = SEED * 32'h2545f491 + 32'h1;
    if (rand_state == 0) rand_state = 1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      w_open.data.delete();
      w_open.strb.delete();
      outstanding = 0;
      held_aw = 1'b0;
      held_w = 1'b0;
      req_q = '0;
    end else begin
      automatic axi_rsp_t next = rsp_o;

      // valid and payload held until the handshake
      if (held_aw) begin
        if (!req_i.aw_valid) violation("aw_valid dropped before aw_ready");
        else if (req_i.aw_id != req_q.aw_id || req_i.aw_addr != req_q.aw_addr || req_i.aw_len != req_q.aw_len ||
                 req_i.aw_size != req_q.aw_size || req_i.aw_burst != req_q.aw_burst)
          violation("AW payload changed while waiting");
      end
      if (held_w) begin
        if (!req_i.w_valid) violation("w_valid dropped before w_ready");
        else if (req_i.w_data != req_q.w_data || req_i.w_strb != req_q.w_strb || req_i.w_last != req_q.w_last)
          violation("W payload changed while waiting");
      end

      // AW handshake
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        burst_t b;
        check_aw(req_i);
        b.id = req_i.aw_id;
        b.addr = req_i.aw_addr;
        b.len = int'(req_i.aw_len);
        b.number = bursts_accepted++;
        aw_queue.push_back(b);
        outstanding++;
        if (MAX_OUTSTANDING != 0 && outstanding > MAX_OUTSTANDING)
          violation($sformatf("%0d writes outstanding", outstanding));
      end
      held_aw = req_i.aw_valid && !rsp_o.aw_ready;

      // W handshake
      if (req_i.w_valid && rsp_o.w_ready) begin
        w_open.data.push_back(req_i.w_data);
        w_open.strb.push_back(req_i.w_strb);
        beats_accepted++;
        if (req_i.w_last) begin
          w_queue.push_back(w_open);
          w_open.data.delete();
          w_open.strb.delete();
        end else if (w_open.data.size() > MAX_LEN + 1) begin
          violation("W burst longer than the longest burst without w_last");
        end
      end
      held_w = req_i.w_valid && !rsp_o.w_ready;
      req_q = req_i;
      match_bursts();

      // B channel, in order
      if (rsp_o.b_valid && req_i.b_ready) begin
        next.b_valid = 1'b0;
        outstanding--;
        void'(b_queue.pop_front());
      end
      if (!next.b_valid && b_queue.size() > 0) begin
        if (b_queue[0].delay > 0) begin
          b_queue[0].delay--;
        end else begin
          next.b_valid = 1'b1;
          next.b_id = b_queue[0].id;
          next.b_resp = b_queue[0].resp;
        end
      end

      next.aw_ready = chance(aw_ready_permille);
      next.w_ready = chance(w_ready_permille);
      rsp_o <= next;
    end
  end

  // outputs quiet and no requests while in reset
  always @(posedge clk_i) begin
    if (!rst_ni && (req_i.aw_valid || req_i.w_valid)) violation("valid raised while in reset");
  end

endmodule
