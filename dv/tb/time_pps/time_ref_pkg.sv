// Reference time base and PPS generator, cycle by cycle from the rules of the time chapter.
package time_ref_pkg;

  typedef bit [95:0] time_bits_t;

  localparam longint FirstIncrement = 4;  // TB(m) is zero up to this cycle
  localparam longint CommitLatency = 5;  // a commit in cycle w is in force from cycle w+5
  localparam longint EdgeSpacing = 4;

  typedef struct {
    longint unsigned at;           // output cycle from which it is in force
    bit              rate_valid;
    bit [31:0]       rate;
    bit              phase_valid;
    time_bits_t      phase;
    bit              pps_valid;
    bit              pps_enable;
    time_bits_t      instant;
    bit [63:0]       offset;
    bit [63:0]       period;
    longint unsigned written;      // cycle of the commit
  } commit_t;

  class time_ref;
    longint unsigned        m;
    time_bits_t             tb;
    bit              [31:0] rate;
    commit_t                queue            [$];

    bit                     pps_enable;
    time_bits_t             instant;
    time_bits_t             target;
    bit              [63:0] offset;
    bit              [63:0] period;
    longint                 last_edge;
    longint                 last_pps_commit;
    longint                 prior_pps_commit;
    bit              [31:0] pulse;
    int unsigned            pulse_left;

    // outputs of cycle m
    bit                     edge_now;
    bit              [31:0] error;
    bit                     late;
    bit                     pps_level;
    time_bits_t             edge_time;
    int unsigned            edge_count;

    function new();
      reset();
    endfunction

    function void reset();
      m = 0;
      tb = '0;
      rate = 32'h2000_0000;
      queue.delete();
      pps_enable = 0;
      instant = '0;
      target = '0;
      offset = '0;
      period = '0;
      last_edge = -100;
      last_pps_commit = -100;
      prior_pps_commit = -100;
      pulse = 0;
      pulse_left = 0;
      edge_now = 0;
      error = 0;
      late = 0;
      pps_level = 0;
      edge_time = '0;
      edge_count = 0;
      evaluate();
    endfunction

    static function time_bits_t sext64(bit [63:0] value);
      return {{32{value[63]}}, value};
    endfunction

    // commit written in cycle w = m
    function void commit(commit_t c);
      c.written = m;
      c.at = m + CommitLatency;
      if (c.pps_valid) begin
        prior_pps_commit = last_pps_commit;
        last_pps_commit  = longint'(m);
      end
      queue.push_back(c);
    endfunction

    // PPS rules for the current cycle m
    function void evaluate();
      time_bits_t diff;
      bit blocked;
      foreach (queue[i]) begin
        if (queue[i].pps_valid && queue[i].at == m) begin
          pps_enable = queue[i].pps_enable;
          instant = queue[i].instant;
          offset = queue[i].offset;
          period = queue[i].period;
          target = instant + sext64(offset);
        end
      end
      // a PPS commit in cycle w cancels the comparisons that end in w+2 to w+4
      blocked = (longint'(m) >= last_pps_commit + 2 && longint'(m) <= last_pps_commit + 4) ||
          (longint'(m) >= prior_pps_commit + 2 && longint'(m) <= prior_pps_commit + 4) ||
          (longint'(m) < last_edge + EdgeSpacing);
      diff = tb - target;
      edge_now = pps_enable && !blocked && !diff[95];
      if (edge_now) begin
        late = (diff[95:32] != 0);
        error = late ? 32'hffff_ffff : diff[31:0];
        edge_time = tb;
        edge_count++;
        last_edge = longint'(m);
        instant = instant + {32'b0, period};
        target = target + {32'b0, period};
        pps_level = 1;
        pulse_left = (pulse == 0) ? 0 : pulse - 1;
      end else if (pulse_left != 0) begin
        pulse_left--;
      end else begin
        pps_level = 0;
      end
    endfunction

    // move from cycle m to m+1
    function void advance();
      time_bits_t increment;
      commit_t keep[$];
      foreach (queue[i]) begin
        if (queue[i].rate_valid && queue[i].at == m) begin
          rate = queue[i].rate;
        end
      end
      increment = {64'b0, rate};
      foreach (queue[i]) begin
        if (queue[i].phase_valid && queue[i].at == m) begin
          increment += queue[i].phase;
        end
      end
      if (m >= FirstIncrement) begin
        tb += increment;
      end
      foreach (queue[i]) begin
        if (queue[i].at > m) begin
          keep.push_back(queue[i]);
        end
      end
      queue = keep;
      m++;
      evaluate();
    endfunction

    // time base at a future cycle, assuming no further commits
    function time_bits_t predict(longint unsigned cycle);
      time_bits_t value = tb;
      bit [31:0] r = rate;
      for (longint unsigned k = m; k < cycle; k++) begin
        time_bits_t increment;
        foreach (queue[i]) begin
          if (queue[i].rate_valid && queue[i].at == k) r = queue[i].rate;
        end
        increment = {64'b0, r};
        foreach (queue[i]) begin
          if (queue[i].phase_valid && queue[i].at == k) increment += queue[i].phase;
        end
        if (k >= FirstIncrement) value += increment;
      end
      return value;
    endfunction
  endclass

endpackage
