// Testbench of the lane scheduler with behavioural lanes, loop delays and a band writer.
module tb_sched_unit;
  timeunit 1ps; timeprecision 1ps;
  import nen_pkg::*;

  // Context and lane numbers index the model arrays, so their upper bits are never read.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned Lanes = 3;
  localparam int unsigned Contexts = 12;
  localparam int unsigned Total = Lanes * Contexts;
  localparam longint unsigned RingBlocks = 16;
  localparam longint unsigned BlockSamples = 512;
  localparam int unsigned WaitBound = 2 * (Contexts - 1) + 1;
  localparam longint unsigned Prefetch = 32;  // lane takes its next pass this close to the end
  localparam longint unsigned ReleaseLatency = 6;  // event drive to release output
  localparam longint unsigned PriorityLatency = 4;  // state change to a decision that sees it
  localparam longint unsigned Watchdog = 2_000_000;
  localparam longint unsigned LoneGap = 12;  // writeback to next acceptance of a lone ready context

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1302 clk = ~clk;
  end

  // DEVICE UNDER TEST
  block_num_t published_block = '0;
  logic published_valid = 1'b0;
  block_num_t release_block;
  logic release_valid;
  pass_dispatch_t [Lanes-1:0] dispatch;
  logic [Lanes-1:0] dispatch_valid;
  logic [Lanes-1:0] dispatch_ready = '0;
  pass_done_t [Lanes-1:0] done = '0;
  logic [Lanes-1:0] done_valid = '0;
  ctx_event_t [Lanes-1:0] event_data = '0;
  logic [Lanes-1:0] event_valid = '0;

  nen_lane_sched #(
      .LANES   (Lanes),
      .CONTEXTS(Contexts)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .published_block_i(published_block),
      .published_valid_i(published_valid),
      .release_block_o  (release_block),
      .release_valid_o  (release_valid),
      .dispatch_o       (dispatch),
      .dispatch_valid_o (dispatch_valid),
      .dispatch_ready_i (dispatch_ready),
      .done_i           (done),
      .done_valid_i     (done_valid),
      .event_i          (event_data),
      .event_valid_i    (event_valid)
  );

  // PROOF PROPERTIES AND INVARIANTS
  // The reference state and properties of the proof are bound into the scheduler, and the
  // invariants compare that state with the scheduler's own, wired as in the proof harness.
  bind nen_lane_sched nen_lane_sched_props #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS)
  ) u_props (.*);

  localparam int unsigned LevelWidth = $clog2(RingBlocks + 2);

  block_num_t                                published_prev;
  block_num_t    [      2:0]                 sched_published;
  logic          [      2:0]                 sched_published_valid;
  logic          [Total-1:0]                 sched_settled;
  logic          [Total-1:0][LevelWidth-1:0] sched_level;
  block_num_t    [Total-1:0]                 sched_cursor_block;
  block_offset_t [Total-1:0]                 sched_cursor_offset;
  block_num_t    [Total-1:0]                 model_cursor_block;
  block_offset_t [Total-1:0]                 model_cursor_offset;
  block_num_t    [Total-1:0]                 model_pass_block;
  block_offset_t [Total-1:0]                 model_pass_offset;

  always @(posedge clk) published_prev <= published_block;

  assign sched_published = {u_dut.published_level_q, u_dut.published_diff_q, u_dut.published_q};
  assign sched_published_valid = {
    u_dut.published_valid_level_q, u_dut.published_valid_diff_q, u_dut.published_valid_q
  };

  for (genvar i = 0; i < Total; i++) begin : g_state
    assign sched_settled[i]       = u_dut.settle_q[i] == '0;
    assign sched_level[i]         = u_dut.level_q[i];
    assign sched_cursor_block[i]  = u_dut.cursor_block_q[i];
    assign sched_cursor_offset[i] = u_dut.cursor_offset_q[i];
    assign model_cursor_block[i]  = u_dut.u_props.cursor_block_m[i];
    assign model_cursor_offset[i] = u_dut.u_props.cursor_offset_m[i];
    assign model_pass_block[i]    = u_dut.u_props.pass_block_m[i];
    assign model_pass_offset[i]   = u_dut.u_props.pass_offset_m[i];
  end

  nen_lane_sched_inv #(
      .LANES      (Lanes),
      .CONTEXTS   (Contexts),
      .RING_BLOCKS(int'(RingBlocks))
  ) u_inv (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .published_prev_i       (published_prev),
      .sched_published_i      (sched_published),
      .sched_published_valid_i(sched_published_valid),
      .dispatch_i             (dispatch),
      .dispatch_valid_i       (dispatch_valid),
      .sched_enabled_i        (u_dut.enabled_q),
      .sched_in_flight_i      (u_dut.in_flight_q),
      .sched_wait_i           (u_dut.wait_q),
      .sched_resume_i         (u_dut.resume_q),
      .sched_cursor_block_i   (sched_cursor_block),
      .sched_cursor_offset_i  (sched_cursor_offset),
      .sched_settled_i        (sched_settled),
      .sched_level_i          (sched_level),
      .model_enabled_i        (u_dut.u_props.enabled_m),
      .model_in_flight_i      (u_dut.u_props.in_flight_m),
      .model_wait_i           (u_dut.u_props.wait_m),
      .model_resume_i         (u_dut.u_props.resume_m),
      .model_void_i           (u_dut.u_props.void_m),
      .model_cursor_block_i   (model_cursor_block),
      .model_cursor_offset_i  (model_cursor_offset),
      .model_pass_block_i     (model_pass_block),
      .model_pass_offset_i    (model_pass_offset)
  );

  // STIMULUS SETTINGS
  longint unsigned period_tenths = 40960;  // core cycles per block, in tenths
  int unsigned dump_percent = 30;  // chance that a scalar pass stops at a dump
  int unsigned churn_per_mille = 0;  // chance per cycle of a stop or start
  int unsigned stall_percent = 5;  // chance that a free lane holds ready low
  bit traffic = 1'b0;

  // CONTEXT MODEL
  // The lanes' view of every context: enable, position, wait and a generation raised by commits.
  bit enabled[Total];
  longint unsigned position_block[Total];
  longint unsigned position_offset[Total];
  bit waiting[Total];
  bit resume_due[Total];
  bit in_flight[Total];
  bit scalar[Total];
  int unsigned generation[Total] = '{default: 0};
  longint unsigned consumed[Total] = '{default: 0};  // next sample index the context must process
  longint unsigned dump_block[Total] = '{default: 0};  // block of its last dump
  bit dumped[Total];

  // what the scheduler could have seen one cycle earlier
  longint unsigned changed_cycle[Total] = '{default: 0};
  longint unsigned before_block[Total] = '{default: 0};
  longint unsigned before_offset[Total] = '{default: 0};
  bit before_enabled[Total];
  bit before_resume[Total];

  bit was_ready[Total];
  longint unsigned ready_since[Total] = '{default: 0};
  longint unsigned started_cycle[Total];
  int unsigned others[Total];

  // LANE MODEL
  typedef struct {
    bit              valid;
    int unsigned     ctx;
    bit              is_void;
    int unsigned     generation;
    longint unsigned block;
    longint unsigned offset;
    bit              resume;
    longint unsigned end_cycle;
    bit              dump;
    longint unsigned dump_offset;
  } pass_t;

  pass_t current[Lanes];
  pass_t queued[Lanes];
  bit held[Lanes];

  typedef struct {
    ctx_event_kind_e kind;
    int unsigned     ctx;
    longint unsigned block;
    int unsigned     generation;
  } event_t;

  event_t event_queue[Lanes][$];

  typedef struct {
    int unsigned     index;
    int unsigned     generation;
    longint unsigned due;
  } update_t;

  update_t updates[$];

  // SCOREBOARD
  longint unsigned cycle = 0;
  longint unsigned checks = 0;
  longint unsigned passes = 0;
  longint unsigned void_passes = 0;
  longint unsigned dumps = 0;
  longint unsigned samples = 0;
  longint unsigned overruns = 0;
  longint unsigned block_phase = 0;
  longint unsigned worst_wait = 0;
  longint unsigned worst_wait_phase = 0;
  longint unsigned worst_resume_wait = 0;  // update written to resumed pass accepted
  int unsigned worst_others = 0;
  longint unsigned worst_lag = 0;
  longint unsigned worst_lag_phase = 0;
  bit lag_checked = 1'b0;
  int unsigned lone = Total;  // context alone on its lane
  longint unsigned lone_passes = 0;
  longint unsigned lone_worst_gap = 0;
  longint unsigned lone_done_cycle = 0;
  longint unsigned release_checked_cycle = 0;

  function automatic int unsigned lane_of(int unsigned index);
    return index / Contexts;
  endfunction

  function automatic longint unsigned lag_of(int unsigned index);
    longint unsigned published;
    published = longint'(published_block);
    return (published >= position_block[index]) ? published - position_block[index] : 0;
  endfunction

  function automatic bit ready_now(int unsigned index);
    return enabled[index] && !in_flight[index] && !waiting[index] && published_valid
        && position_block[index] <= longint'(published_block);
  endfunction

  function automatic bit needed_now(int unsigned index);
    return enabled[index] || in_flight[index];
  endfunction

  function automatic bit oldest_now(int unsigned index);
    int unsigned base;
    base = lane_of(index) * Contexts;
    for (int unsigned k = base; k < base + Contexts; k++) begin
      if (k != index && needed_now(k) && position_block[k] < position_block[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic remember(int unsigned index);
    changed_cycle[index]  = cycle;
    before_block[index]   = position_block[index];
    before_offset[index]  = position_offset[index];
    before_enabled[index] = enabled[index];
    before_resume[index]  = resume_due[index];
  endtask

  task automatic reset_models();
    for (int unsigned i = 0; i < Total; i++) begin
      enabled[i] = 1'b0;
      position_block[i] = 0;
      position_offset[i] = 0;
      waiting[i] = 1'b0;
      resume_due[i] = 1'b0;
      in_flight[i] = 1'b0;
      generation[i] = generation[i] + 1;
      changed_cycle[i] = cycle;
      before_enabled[i] = 1'b0;
      before_resume[i] = 1'b0;
      was_ready[i] = 1'b0;
      others[i] = 0;
      dumped[i] = 1'b0;
      started_cycle[i] = cycle;
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      current[lane].valid = 1'b0;
      queued[lane].valid = 1'b0;
      held[lane] = 1'b0;
      event_queue[lane].delete();
    end
    updates.delete();
    dispatch_ready = '0;
    done_valid = '0;
    event_valid = '0;
  endtask

  // HOST ACTIONS
  task automatic request_start(int unsigned index, longint unsigned block);
    event_t item;
    item.kind = CtxStart;
    item.ctx = index % Contexts;
    item.block = block;
    item.generation = 0;
    event_queue[lane_of(index)].push_back(item);
  endtask

  task automatic request_stop(int unsigned index);
    event_t item;
    item.kind = CtxStop;
    item.ctx = index % Contexts;
    item.block = 0;
    item.generation = 0;
    event_queue[lane_of(index)].push_back(item);
  endtask

  // host stops a running context or restarts a stopped one
  task automatic churn(int unsigned index);
    if (index == lone) return;
    if (enabled[index]) request_stop(index);
    else request_start(index, longint'(published_block) + 1 - longint'($urandom_range(2)));
  endtask

  // OFFER CHECKS
  // An offer was chosen at the clock edge before it appeared, from state that the testbench
  // changed at most one cycle before that.
  task automatic check_offer(int unsigned lane);
    pass_dispatch_t offer;
    int unsigned index;
    bit recent;
    longint unsigned offer_lag;

    offer = dispatch[lane];
    if (int'(offer.ctx) >= Contexts) $fatal(1, "lane %0d offers context %0d", lane, offer.ctx);
    index  = lane * Contexts + int'(offer.ctx);
    recent = (changed_cycle[index] + 1 >= cycle);

    if (in_flight[index]) begin
      $fatal(1, "cycle %0d: context %0d offered with a pass in flight", cycle, index);
    end
    if (waiting[index]) begin
      $fatal(1, "cycle %0d: context %0d offered while waiting for its update", cycle, index);
    end
    if (longint'(offer.block) > longint'(published_block) || !published_valid) begin
      $fatal(1, "cycle %0d: context %0d offered block %0d beyond published %0d", cycle, index,
             offer.block, published_block);
    end
    if (!(enabled[index] && longint'(offer.block) == position_block[index]
          && longint'(offer.offset) == position_offset[index] && offer.resume == resume_due[index])
        && !(recent && before_enabled[index] && longint'(offer.block) == before_block[index]
          && longint'(offer.offset) == before_offset[index] && offer.resume == before_resume[index]))
    begin
      $fatal(1, "cycle %0d: context %0d offered at %0d.%0d resume %0d, expected %0d.%0d resume %0d",
             cycle, index, offer.block, offer.offset, offer.resume, position_block[index],
             position_offset[index], resume_due[index]);
    end
    checks += 4;

    // priority over the contexts that the scheduler has seen ready
    offer_lag = longint'(published_block) - longint'(offer.block);
    for (int unsigned k = lane * Contexts; k < (lane + 1) * Contexts; k++) begin
      if (k != index && was_ready[k] && ready_since[k] + PriorityLatency <= cycle) begin
        if (resume_due[k] && !offer.resume) begin
          $fatal(1, "cycle %0d: context %0d offered ahead of resuming context %0d", cycle, index,
                 k);
        end
        if (resume_due[k] == offer.resume && position_block[k] < longint'(offer.block)
            && offer_lag + 2 < RingBlocks) begin
          $fatal(1, "cycle %0d: context %0d at block %0d offered ahead of older context %0d at %0d",
                 cycle, index, offer.block, k, position_block[k]);
        end
        checks++;
      end
    end
  endtask

  // LANE ACCEPTS A PASS
  task automatic accept(int unsigned lane);
    pass_dispatch_t offer;
    pass_t pass;
    int unsigned index;

    offer = dispatch[lane];
    index = lane * Contexts + int'(offer.ctx);
    if (in_flight[index]) $fatal(1, "cycle %0d: context %0d accepted twice", cycle, index);
    checks++;

    pass.valid = 1'b1;
    pass.ctx = index;
    pass.generation = generation[index];
    pass.block = longint'(offer.block);
    pass.offset = longint'(offer.offset);
    pass.resume = offer.resume;
    pass.is_void = !enabled[index] || waiting[index] || pass.block != position_block[index]
                 || pass.offset != position_offset[index];
    pass.dump = 1'b0;
    pass.dump_offset = 0;
    pass.end_cycle = 0;
    in_flight[index] = 1'b1;
    resume_due[index] = 1'b0;

    // A stale pass can only follow a commit that the scheduler had not yet seen.
    if (pass.is_void && changed_cycle[index] + 1 < cycle && pass.generation == generation[index]
        && enabled[index]) begin
      $fatal(1, "cycle %0d: context %0d accepted at %0d.%0d, not at its position %0d.%0d", cycle,
             index, pass.block, pass.offset, position_block[index], position_offset[index]);
    end

    // waiting time from ready to acceptance
    if (was_ready[index] && !pass.is_void) begin
      if (cycle - ready_since[index] > worst_wait) worst_wait = cycle - ready_since[index];
      if (cycle - ready_since[index] > worst_wait_phase) begin
        worst_wait_phase = cycle - ready_since[index];
      end
      if (pass.resume && cycle - ready_since[index] > worst_resume_wait) begin
        worst_resume_wait = cycle - ready_since[index];
      end
    end
    if (index == lone) begin
      lone_passes++;
      if (lone_done_cycle != 0 && cycle - lone_done_cycle > lone_worst_gap) begin
        lone_worst_gap = cycle - lone_done_cycle;
      end
    end

    if (current[lane].valid) queued[lane] = pass;
    else start_pass(lane, pass);
  endtask

  task automatic start_pass(int unsigned lane, pass_t pass);
    longint unsigned last;
    longint unsigned length;
    last = pass.offset;
    if (pass.is_void) begin
      pass.end_cycle = cycle + 2 + longint'($urandom_range(4));
    end else begin
      // one dump at most in a block, and a resumed pass finishes its block
      if (scalar[pass.ctx] && !pass.resume && !(dumped[pass.ctx] && dump_block[pass.ctx] == pass.block)
          && $urandom_range(
              99
          ) < dump_percent) begin
        pass.dump = 1'b1;
        pass.dump_offset = pass.offset +
            longint'($urandom_range(32'(BlockSamples - 1 - pass.offset)));
        last = pass.dump_offset;
      end else begin
        last = BlockSamples;
      end
      length = (last - pass.offset + 1) / 2;
      pass.end_cycle = cycle + length + 4 + longint'($urandom_range(12));
    end
    current[lane] = pass;
  endtask

  // LANE WRITES A PASS BACK
  task automatic finish_pass(int unsigned lane);
    pass_t pass;
    int unsigned index;
    pass_done_t result;
    update_t update;

    pass = current[lane];
    index = pass.ctx;
    result = '0;
    result.ctx = context_t'(index % Contexts);
    if (pass.is_void || pass.generation != generation[index]) begin
      // a commit overtook the pass, whose writeback is dropped
      result.block   = block_num_t'(position_block[index]);
      result.offset  = block_offset_t'(position_offset[index]);
      result.stopped = !enabled[index];
      void_passes++;
    end else begin
      if (pass.block * BlockSamples + pass.offset != consumed[index]) begin
        $fatal(1, "cycle %0d: context %0d pass starts at sample %0d, next unprocessed is %0d",
               cycle, index, pass.block * BlockSamples + pass.offset, consumed[index]);
      end
      checks++;
      remember(index);
      if (pass.dump) begin
        result.block = block_num_t'(pass.block);
        result.offset = block_offset_t'(pass.dump_offset);
        result.wait_update = 1'b1;
        position_block[index] = pass.block;
        position_offset[index] = pass.dump_offset;
        waiting[index] = 1'b1;
        resume_due[index] = 1'b1;
        dumped[index] = 1'b1;
        dump_block[index] = pass.block;
        dumps++;
        update.index = index;
        update.generation = generation[index];
        update.due = cycle + 30 + longint'($urandom_range(1500));
        updates.push_back(update);
      end else begin
        result.block = block_num_t'(pass.block + 1);
        result.offset = '0;
        position_block[index] = pass.block + 1;
        position_offset[index] = 0;
      end
      samples += position_block[index] * BlockSamples + position_offset[index] - consumed[index];
      consumed[index] = position_block[index] * BlockSamples + position_offset[index];
      passes++;
      changed_cycle[index] = cycle;
    end
    in_flight[index] = 1'b0;
    // the lone context behind the writer is ready again at once
    if (index == lone) begin
      lone_done_cycle = (enabled[index] && !waiting[index]
                         && position_block[index] <= longint'(published_block)) ? cycle : 0;
    end
    done[lane] = result;
    done_valid[lane] = 1'b1;
    current[lane].valid = 1'b0;
  endtask

  // EVENTS ON THE PORT
  task automatic drive_event(int unsigned lane);
    event_t item;
    int unsigned index;
    ctx_event_t port;

    while (event_queue[lane].size() != 0) begin
      item  = event_queue[lane].pop_front();
      index = lane * Contexts + item.ctx;
      // an update for an earlier generation is dropped by the context RAM
      if (item.kind == CtxUpdated && (item.generation != generation[index] || !waiting[index])) begin
        continue;
      end
      port = '0;
      port.ctx = context_t'(item.ctx);
      port.kind = item.kind;
      port.block = block_num_t'(item.block);
      event_data[lane] = port;
      event_valid[lane] = 1'b1;
      remember(index);
      unique case (item.kind)
        CtxStart: begin
          enabled[index] = 1'b1;
          position_block[index] = item.block;
          position_offset[index] = 0;
          waiting[index] = 1'b0;
          resume_due[index] = 1'b0;
          generation[index]++;
          consumed[index] = item.block * BlockSamples;
          dumped[index] = 1'b0;
          started_cycle[index] = cycle;
        end
        CtxStop: begin
          enabled[index] = 1'b0;
          waiting[index] = 1'b0;
          resume_due[index] = 1'b0;
          generation[index]++;
        end
        default: begin
          waiting[index] = 1'b0;
        end
      endcase
      break;
    end
  endtask

  // RELEASE AND RING
  task automatic check_release();
    longint unsigned published;
    published = longint'(published_block);
    for (int unsigned i = 0; i < Total; i++) begin
      if (needed_now(
              i
          ) && started_cycle[i] + ReleaseLatency <= cycle && release_checked_cycle +
              ReleaseLatency <= cycle && position_block[i] + RingBlocks > published) begin
        if (!release_valid || longint'(release_block) > position_block[i]) begin
          $fatal(1, "cycle %0d: release %0d valid %0d passes block %0d of context %0d", cycle,
                 release_block, release_valid, position_block[i], i);
        end
        checks++;
      end
    end
  endtask

  task automatic publish_next();
    longint unsigned evicted;
    published_block = published_block + 1'b1;
    // the writer now fills the slot of the block sixteen back
    evicted = longint'(published_block) + 1 - RingBlocks;
    if (release_valid && longint'(release_block) <= evicted) overruns++;
    for (int unsigned i = 0; i < Total; i++) begin
      if (enabled[i] && lag_of(i) > worst_lag) worst_lag = lag_of(i);
      if (enabled[i] && lag_of(i) > worst_lag_phase && i != lone) worst_lag_phase = lag_of(i);
    end
    if (lag_checked && worst_lag_phase > 2) begin
      $fatal(1, "cycle %0d: a context fell %0d blocks behind the writer", cycle, worst_lag_phase);
    end
  endtask

  // CYCLE
  initial
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > Watchdog) $fatal(1, "watchdog: %0d cycles", cycle);
      done_valid  = '0;
      event_valid = '0;

      if (!rst_n) begin
        if (dispatch_valid != '0 || release_valid) $fatal(1, "outputs active in reset");
        reset_models();
        release_checked_cycle = cycle;
      end else begin
        // offers and acceptance
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          bool_ready(lane);
        end

        // passes written back
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (current[lane].valid && current[lane].end_cycle <= cycle) begin
            finish_pass(lane);
          end
        end

        // loop updates
        for (int unsigned n = updates.size(); n > 0; n--) begin
          update_t update;
          event_t  item;
          update = updates.pop_front();
          if (update.due <= cycle) begin
            item.kind = CtxUpdated;
            item.ctx = update.index % Contexts;
            item.block = 0;
            item.generation = update.generation;
            event_queue[lane_of(update.index)].push_back(item);
          end else begin
            updates.push_back(update);
          end
        end

        if (traffic && $urandom_range(999) < churn_per_mille) churn($urandom_range(Total - 1));

        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          drive_event(lane);
        end

        // the lanes start the passes they hold
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (!current[lane].valid && queued[lane].valid) begin
            start_pass(lane, queued[lane]);
            queued[lane].valid = 1'b0;
          end
        end

        check_release();
        track_ready();
      end

      // band writer
      if (traffic) begin
        block_phase += 10;
        if (block_phase >= period_tenths) begin
          block_phase -= period_tenths;
          publish_next();
        end
      end
    end

  task automatic bool_ready(int unsigned lane);
    bit free;
    if (dispatch_valid[lane] && !held[lane]) check_offer(lane);
    free = !queued[lane].valid
         && (!current[lane].valid || current[lane].end_cycle <= cycle + Prefetch);
    dispatch_ready[lane] = free && ($urandom_range(99) >= stall_percent);
    held[lane] = dispatch_valid[lane] && !dispatch_ready[lane];
    if (dispatch_valid[lane] && dispatch_ready[lane]) begin
      count_others(lane, int'(dispatch[lane].ctx));
      accept(lane);
    end
  endtask

  // Counts the passes accepted for other contexts while a context is ready, oldest on its lane
  // and inside the ring.
  task automatic count_others(int unsigned lane, int unsigned slot);
    for (int unsigned k = lane * Contexts; k < (lane + 1) * Contexts; k++) begin
      if (k != lane * Contexts + slot && was_ready[k] && ready_now(
              k
          ) && oldest_now(
              k
          ) && lag_of(
              k
          ) < RingBlocks) begin
        others[k]++;
        if (others[k] > worst_others) worst_others = others[k];
        if (others[k] > WaitBound) begin
          $fatal(1, "cycle %0d: context %0d passed over %0d times", cycle, k, others[k]);
        end
        checks++;
      end
    end
  endtask

  task automatic track_ready();
    bit started_on_lane[Lanes];
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      started_on_lane[lane] = event_valid[lane] && event_data[lane].kind == CtxStart;
    end
    for (int unsigned i = 0; i < Total; i++) begin
      bit ready;
      ready = ready_now(i);
      if (ready && !was_ready[i]) ready_since[i] = cycle;
      if (!ready || !oldest_now(i) || started_on_lane[lane_of(i)] || lag_of(i) >= RingBlocks) begin
        others[i] = 0;
      end
      was_ready[i] = ready;
    end
  endtask

  // PHASES
  task automatic run_blocks(int unsigned blocks);
    longint unsigned target;
    target = longint'(published_block) + longint'(blocks);
    while (longint'(published_block) < target) @(posedge clk);
  endtask

  task automatic begin_phase(string name);
    $display("%s", name);
    worst_wait_phase = 0;
    worst_lag_phase  = 0;
  endtask

  task automatic end_phase(string name);
    $display("  %s: worst wait %0d cycles, worst lag %0d blocks, passes %0d, dumps %0d", name,
             worst_wait_phase, worst_lag_phase, passes, dumps);
  endtask

  task automatic start_all(int unsigned skip_lane);
    for (int unsigned i = 0; i < Total; i++) begin
      if (lane_of(i) != skip_lane) request_start(i, longint'(published_block) + 1);
    end
  endtask

  initial begin
    for (int unsigned i = 0; i < Total; i++) scalar[i] = (i % 3) != 2;

    // reset, then starts in the first cycle out of it
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    published_block = block_num_t'(64'd1000);
    published_valid = 1'b1;
    traffic = 1'b1;
    @(negedge clk);
    #100 rst_n = 1'b1;
    start_all(Lanes);

    begin_phase("nominal rate, 4096 cycles per block");
    run_blocks(3);
    lag_checked = 1'b1;
    run_blocks(25);
    end_phase("nominal");

    begin_phase("every scalar context dumping in every block");
    dump_percent = 100;
    run_blocks(6);
    dump_percent = 30;
    end_phase("all dumping");

    begin_phase("fast sample clock, 4095.6 cycles per block, with stops and restarts");
    period_tenths = 40956;
    churn_per_mille = 2;
    lag_checked = 1'b0;
    run_blocks(30);
    end_phase("fast clock");

    begin_phase("reset under traffic");
    churn_per_mille = 0;
    repeat ($urandom_range(2000, 100)) @(posedge clk);
    #500 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    #100 rst_n = 1'b1;
    start_all(0);
    lone = 5;
    request_start(lone, longint'(published_block) - 5);
    run_blocks(2);
    lag_checked = 1'b0;
    run_blocks(10);
    end_phase("lone context five blocks behind");
    if (lone_passes < 12 || lag_of(lone) > 1) begin
      $fatal(1, "lone context made %0d passes and lags %0d blocks", lone_passes, lag_of(lone));
    end
    $display("  lone context: %0d passes, worst gap from writeback to next acceptance %0d cycles",
             lone_passes, lone_worst_gap);
    if (lone_worst_gap == 0 || lone_worst_gap > LoneGap) begin
      $fatal(1, "lone context idled %0d cycles between passes", lone_worst_gap);
    end

    if (overruns != 0) $fatal(1, "%0d ring overruns", overruns);
    if (checks == 0 || passes == 0) $fatal(1, "nothing checked");
    $display("passes %0d (void %0d), dumps %0d, samples %0d, checks %0d", passes, void_passes,
             dumps, samples, checks);
    $display(
        "worst wait %0d cycles, worst passes for others while oldest %0d (bound %0d), worst lag %0d",
        worst_wait, worst_others, WaitBound, worst_lag);
    $display("worst wait of a resuming context %0d cycles", worst_resume_wait);
    $display("PASS");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
