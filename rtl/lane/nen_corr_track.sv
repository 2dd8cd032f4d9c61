// Chip, code epoch and whole-cycle tracking of a pass, with the dump check and the epoch latch.
module nen_corr_track
  import nen_pkg::*;
#(
    parameter nen_cfg_t CFG = NEN_CFG_DEFAULT,
    parameter int unsigned LANE = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,  // pipeline moves this cycle
    input logic load_i,  // a new pass starts
    /* verilator lint_off UNUSEDSIGNAL */  // the window, taps and commands stay in the sequencer
    input lane_pass_t pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic slot_valid_i,
    input lane_slot_t slot_i,
    output logic tap_valid_o,
    output lane_tap_slot_t tap_o,
    output logic latch_push_o,
    output epoch_latch_t latch_o,
    output logic stopped_o,  // the pass closed an integration and stops
    output logic busy_o,  // a chip move is still being applied
    output logic [WindowPointerWidth-1:0] pointer_o,
    output lane_final_t final_o  // state fields owned by this stage
);

  localparam int unsigned ChipSumWidth = CodeChipWidth + 2;

  // PASS CONSTANTS
  context_t                                ctx_q;
  channel_gen_t                            generation_q;
  block_num_t                              block_q;
  logic           [      ChipSumWidth-1:0] length_q;
  logic           [     CodeChipWidth-1:0] last_chip_q;
  logic           [    CodeEpochWidth-1:0] neg_periods_q;
  logic                                    epoch_valid_q;
  logic           [                  31:0] epoch_number_q;

  // STATE AT THE NEXT SAMPLE
  logic           [     CodeChipWidth-1:0] chip_q;
  logic           [    CodeEpochWidth-1:0] epoch_q;
  logic           [    CodeEpochWidth-1:0] remain_q;  // E - D, a dump is due when not negative
  logic           [WindowPointerWidth-1:0] pointer_q;
  logic signed    [    CarrWholeWidth-1:0] whole_q;
  logic           [    DumpCountWidth-1:0] dump_count_q;
  block_flags_t                            flags_q;
  chan_mode_e                              mode_q;
  logic           [    CarrPhaseWidth-1:0] phase_q;
  logic           [     CodeFracWidth-1:0] frac_q;
  logic           [    BlockOffsetWidth:0] cursor_q;
  logic                                    stopped_q;
  logic                                    latched_q;
  logic                                    overrun_q;

  // CHIP MOVE
  logic                                    fix_q;
  logic signed    [      ChipSumWidth-1:0] moved_q;
  logic                                    over_q;
  logic                                    under_q;

  // OUTPUT REGISTERS
  logic                                    tap_valid_q;
  lane_tap_slot_t                          tap_q;
  logic                                    latch_push_q;
  epoch_latch_t                            latch_q;

  // SLOT ARITHMETIC
  logic                                    sample_slot;
  logic                                    move_slot;
  logic                                    last_a;
  logic                                    wrap_ab;
  logic                                    wrap_total;
  logic           [     CodeChipWidth-1:0] chip_inc;
  logic           [     CodeChipWidth-1:0] chip_b;
  logic           [     CodeChipWidth-1:0] chip_next;
  logic           [    CodeEpochWidth-1:0] epoch_b;
  logic           [WindowPointerWidth-1:0] pointer_b;
  logic signed    [    CarrWholeWidth-1:0] whole_b;
  logic signed    [    CarrWholeWidth-1:0] whole_next;
  logic                                    dump_a;
  logic                                    dump_b;
  logic                                    dump;
  logic                                    stop;
  logic                                    valid_a;
  logic                                    valid_b;
  block_flags_t                            flags_at_a;  // G before sample a, after its dump check
  block_flags_t                            flags_with_a;
  block_flags_t                            flags_at_b;
  block_flags_t                            flags_next;
  block_offset_t                           offset_b;
  sample_index_t                           index_a;
  sample_index_t                           index_b;
  channel_t                                channel;
  logic signed    [      ChipSumWidth-1:0] moved;

  assign sample_slot = slot_valid_i && !slot_i.move && !stopped_q;
  assign move_slot = slot_valid_i && slot_i.move && !stopped_q;
  assign channel = channel_t'(LANE * CFG.contexts_per_lane) + channel_t'(ctx_q);

  // CHIP AND EPOCH
  // A slot carries at most one chip carry, because the step is below a quarter chip.
  assign last_a = (chip_q == last_chip_q);
  assign chip_inc = last_a ? '0 : chip_q + 1'b1;
  assign wrap_ab = slot_i.two && slot_i.carry_ab && last_a;
  assign wrap_total = slot_i.carry_total && last_a;
  assign chip_b = (slot_i.two && slot_i.carry_ab) ? chip_inc : chip_q;
  assign chip_next = slot_i.carry_total ? chip_inc : chip_q;
  assign epoch_b = epoch_q + CodeEpochWidth'(wrap_ab);
  assign pointer_b = pointer_q + WindowPointerWidth'(slot_i.two && slot_i.carry_ab);
  assign whole_b = whole_q + CarrWholeWidth'(slot_i.wrap_ab);
  assign whole_next = whole_q + CarrWholeWidth'(slot_i.wrap_total);

  // DUMP CHECK
  // Between dumps E - D stays negative, so a dump at b needs E - D = -1 and a code epoch from a to b.
  assign dump_a = !slot_i.resume_first && !remain_q[CodeEpochWidth-1];
  assign dump_b = slot_i.two && !dump_a && (&remain_q) && wrap_ab;
  assign dump = dump_a || dump_b;
  // The reserved mode code 3 runs as vector, as in the loop engine, which sends it no update.
  assign stop = dump && (mode_q inside {ModeScalar, ModeHybrid});
  assign valid_a = !(dump_a && stop);
  assign valid_b = slot_i.two && !stop;

  // DUMP FLAGS
  function automatic block_flags_t merge_flags(block_flags_t base, block_flags_t block, logic take);
    block_flags_t merged;
    merged = base;
    if (take) begin
      merged.gap = base.gap | block.gap;
      merged.overflow = base.overflow | block.overflow;
      merged.overrun = base.overrun | block.overrun;
      merged.blanked = base.blanked | block.blanked;
      merged.band_gen = block.band_gen;
    end
    return merged;
  endfunction

  function automatic dump_flags_t to_dump_flags(block_flags_t flags);
    dump_flags_t converted;
    converted.valid = !(flags.gap || flags.overflow || flags.overrun);
    converted.gap = flags.gap;
    converted.overflow = flags.overflow;
    converted.overrun = flags.overrun;
    converted.blanked = flags.blanked;
    converted.band_gen = flags.band_gen;
    return converted;
  endfunction

  assign flags_at_a = dump_a ? '0 : flags_q;
  assign flags_with_a = merge_flags(flags_at_a, slot_i.flags, valid_a);
  assign flags_at_b = dump_b ? '0 : flags_with_a;
  assign flags_next = merge_flags(flags_at_b, slot_i.flags, valid_b);

  assign offset_b = slot_i.offset + 1'b1;
  assign index_a = {block_q, slot_i.offset};
  assign index_b = {block_q, offset_b};

  // CHIP MOVE ARITHMETIC
  assign moved = ChipSumWidth'(chip_q) + ChipSumWidth'(slot_i.chip_move);

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      generation_q <= '0;
      block_q <= '0;
      length_q <= '0;
      last_chip_q <= '0;
      neg_periods_q <= '0;
      epoch_valid_q <= 1'b0;
      epoch_number_q <= '0;
      chip_q <= '0;
      epoch_q <= '0;
      remain_q <= '0;
      pointer_q <= '0;
      whole_q <= '0;
      dump_count_q <= '0;
      flags_q <= '0;
      mode_q <= ModeScalar;
      phase_q <= '0;
      frac_q <= '0;
      cursor_q <= '0;
      stopped_q <= 1'b0;
      latched_q <= 1'b0;
      overrun_q <= 1'b0;
      fix_q <= 1'b0;
      moved_q <= '0;
      over_q <= 1'b0;
      under_q <= 1'b0;
    end else if (advance_i) begin
      if (load_i) begin
        ctx_q <= pass_i.ctx;
        generation_q <= pass_i.generation;
        block_q <= pass_i.block;
        length_q <= ChipSumWidth'(pass_i.code.length);
        last_chip_q <= pass_i.code.length - 1'b1;
        neg_periods_q <= -CodeEpochWidth'(pass_i.periods);
        epoch_valid_q <= pass_i.epoch_valid;
        epoch_number_q <= pass_i.epoch_number;
        chip_q <= pass_i.state.code_chip;
        epoch_q <= pass_i.state.code_epoch;
        remain_q <= pass_i.state.code_epoch - pass_i.state.dump_epoch;
        pointer_q <= pass_i.state.pointer;
        whole_q <= pass_i.state.carr_whole;
        dump_count_q <= pass_i.state.dump_count;
        flags_q <= pass_i.state.flags;
        mode_q <= pass_i.state.mode;
        phase_q <= pass_i.state.carr_phase;
        frac_q <= pass_i.state.code_frac;
        cursor_q <= {1'b0, pass_i.offset};
        stopped_q <= 1'b0;
        latched_q <= 1'b0;
        overrun_q <= 1'b0;
        fix_q <= 1'b0;
      end else if (fix_q) begin
        // second cycle of a chip move: wrap the chip and carry into the epoch
        fix_q <= 1'b0;
        if (over_q) begin
          chip_q   <= CodeChipWidth'(moved_q - length_q);
          epoch_q  <= epoch_q + 1'b1;
          remain_q <= remain_q + 1'b1;
        end else if (under_q) begin
          chip_q   <= CodeChipWidth'(moved_q + length_q);
          epoch_q  <= epoch_q - 1'b1;
          remain_q <= remain_q - 1'b1;
        end else begin
          chip_q <= CodeChipWidth'(moved_q);
        end
      end else if (move_slot) begin
        fix_q <= 1'b1;
        moved_q <= moved;
        over_q <= !moved[ChipSumWidth-1] && (moved >= length_q);
        under_q <= moved[ChipSumWidth-1];
        pointer_q <= pointer_q + WindowPointerWidth'(slot_i.chip_move);
        whole_q <= whole_q + CarrWholeWidth'(slot_i.whole_move);
        mode_q <= slot_i.mode;
        phase_q <= slot_i.next_phase;
        frac_q <= slot_i.next_frac;
      end else if (sample_slot) begin
        overrun_q <= overrun_q || slot_i.flags.overrun;
        if (dump) begin
          dump_count_q <= dump_count_q + 1'b1;
        end
        if ((slot_i.epoch_a && valid_a) || (slot_i.epoch_b && valid_b)) begin
          latched_q <= 1'b1;
        end
        if (stop) begin
          // the state at the closing sample, before its accumulation
          stopped_q <= 1'b1;
          remain_q  <= neg_periods_q;
          flags_q   <= '0;
          if (dump_a) begin
            cursor_q <= {1'b0, slot_i.offset};
            phase_q  <= slot_i.phase_a;
            frac_q   <= slot_i.frac_a;
          end else begin
            chip_q <= chip_b;
            epoch_q <= epoch_b;
            pointer_q <= pointer_b;
            whole_q <= whole_b;
            cursor_q <= {1'b0, offset_b};
            phase_q <= slot_i.phase_b;
            frac_q <= slot_i.frac_b;
          end
        end else begin
          chip_q <= chip_next;
          epoch_q <= epoch_q + CodeEpochWidth'(wrap_total);
          remain_q <= dump ? neg_periods_q : remain_q + CodeEpochWidth'(wrap_total);
          pointer_q <= pointer_q + WindowPointerWidth'(slot_i.carry_total);
          whole_q <= whole_next;
          flags_q <= flags_next;
          cursor_q <= {1'b0, slot_i.offset} + (BlockOffsetWidth + 1)'(slot_i.two ? 2 : 1);
          phase_q <= slot_i.next_phase;
          frac_q <= slot_i.next_frac;
        end
      end
    end
  end

  // TAP SLOT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q <= 1'b0;
    end else if (advance_i) begin
      tap_valid_q <= sample_slot && !load_i && (valid_a || dump);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && sample_slot) begin
      tap_q.valid_a <= valid_a;
      tap_q.valid_b <= valid_b;
      tap_q.sample_a <= slot_i.sample_a;
      tap_q.sample_b <= slot_i.sample_b;
      tap_q.phase_a <= slot_i.phase_a[CarrPhaseWidth-1-:6];
      tap_q.phase_b <= slot_i.phase_b[CarrPhaseWidth-1-:6];
      tap_q.frac_a <= slot_i.frac_a[CodeFracWidth-1-:6];
      tap_q.frac_b <= slot_i.frac_b[CodeFracWidth-1-:6];
      tap_q.pointer_a <= pointer_q;
      tap_q.pointer_b <= pointer_b;
      tap_q.dump_a <= dump_a;
      tap_q.dump_b <= dump_b;
      tap_q.dump.channel <= channel;
      tap_q.dump.generation <= generation_q;
      tap_q.dump.mode <= mode_q;
      tap_q.dump.index <= dump_a ? index_a : index_b;
      tap_q.dump.code_epoch <= dump_a ? epoch_q : epoch_b;
      tap_q.dump.dump_count <= dump_count_q + 1'b1;
      tap_q.dump.flags <= to_dump_flags(dump_a ? flags_q : flags_with_a);
      tap_q.dump.acc <= '0;
    end
  end

  // EPOCH LATCH
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_push_q <= 1'b0;
    end else if (advance_i) begin
      latch_push_q <= sample_slot && !load_i && epoch_valid_q &&
          ((slot_i.epoch_a && valid_a) || (slot_i.epoch_b && valid_b));
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && sample_slot) begin
      latch_q.channel <= channel;
      latch_q.kind <= LatchPresent;
      latch_q.generation <= generation_q;
      latch_q.mode <= mode_q;
      latch_q.epoch <= epoch_number_q;
      if (slot_i.epoch_a) begin
        latch_q.index <= index_a;
        latch_q.code_frac <= slot_i.frac_a;
        latch_q.code_chip <= chip_q;
        latch_q.code_epoch <= epoch_q;
        latch_q.carr_phase <= slot_i.phase_a;
        latch_q.carr_whole <= whole_q;
        latch_q.dump_count <= dump_count_q + DumpCountWidth'(dump_a);
        latch_q.flags <= to_dump_flags(merge_flags(flags_at_a, slot_i.flags, 1'b1));
      end else begin
        latch_q.index <= index_b;
        latch_q.code_frac <= slot_i.frac_b;
        latch_q.code_chip <= chip_b;
        latch_q.code_epoch <= epoch_b;
        latch_q.carr_phase <= slot_i.phase_b;
        latch_q.carr_whole <= whole_b;
        latch_q.dump_count <= dump_count_q + DumpCountWidth'(dump);
        latch_q.flags <= to_dump_flags(merge_flags(flags_at_b, slot_i.flags, 1'b1));
      end
    end
  end

  // OUTPUTS
  assign tap_valid_o = tap_valid_q;
  assign tap_o = tap_q;
  assign latch_push_o = latch_push_q && advance_i;
  assign latch_o = latch_q;
  assign stopped_o = stopped_q;
  assign busy_o = fix_q;
  assign pointer_o = pointer_q;

  always_comb begin
    final_o = '0;
    final_o.ctx = ctx_q;
    final_o.block = cursor_q[BlockOffsetWidth] ? block_q + 1'b1 : block_q;
    final_o.offset = cursor_q[BlockOffsetWidth-1:0];
    final_o.wait_update = stopped_q;
    final_o.overrun = overrun_q;
    final_o.latched = latched_q;
    final_o.state.mode = mode_q;
    final_o.state.carr_phase = phase_q;
    final_o.state.carr_whole = whole_q;
    final_o.state.code_frac = frac_q;
    final_o.state.code_chip = chip_q;
    final_o.state.code_epoch = epoch_q;
    final_o.state.dump_epoch = epoch_q - remain_q;
    final_o.state.dump_count = dump_count_q;
    final_o.state.flags = flags_q;
    final_o.state.pointer = pointer_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset also disables the assertions, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  MoveSettles :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fix_q |-> !slot_valid_i);

  OneDumpPerSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && sample_slot && dump_a |-> !wrap_total);

  ChipInPeriod :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fix_q && !load_i |-> chip_q <= last_chip_q);

  DumpNotBehind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && sample_slot && !slot_i.resume_first |-> remain_q[CodeEpochWidth-1] ||
      remain_q == '0);

  NoSlotAfterLoad :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !slot_valid_i);

  // COVER POINTS
  logic taken_q;  // a sample of the running pass has been accumulated

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else if (advance_i) begin
      taken_q <= !load_i && (taken_q || (sample_slot && !fix_q && valid_a));
    end
  end

  CoverScalarToVector :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && !load_i && !fix_q && move_slot && taken_q && mode_q == ModeScalar &&
      slot_i.mode == ModeVector);

  CoverWrapDumpLatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && !load_i && !fix_q && sample_slot && epoch_valid_q &&
      ((dump_a && slot_i.epoch_a) || (dump_b && slot_i.epoch_b)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
