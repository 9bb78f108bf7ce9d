// Trellis engine: two interleaved TUs through the step, then traceback by coefficient group.
module bly_trellis_engine
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    input bly_trellis_rate_set_t stage_trellis_rates,  // stable while any TU is in the engine

    output logic                     trellis_stage_turn,  // slot that may present a pair now
    output logic [TRELLIS_SLOTS-1:0] trellis_stage_ready,  // slot may present a first pair

    input logic                                        stage_trellis_valid,
    input logic                                        stage_trellis_slot,
    input logic                                        stage_trellis_first,
    input logic                                        stage_trellis_last,
    input bly_trellis_tu_t                             stage_trellis_tu,
    input logic            [1:0][    MAGNITUDE_W-1:0] stage_trellis_magnitude,
    input logic            [1:0][                1:0] stage_trellis_class,

    output logic                                                trellis_stage_valid,
    output logic                                                trellis_stage_slot,
    output logic                                                trellis_stage_first,
    output logic                                                trellis_stage_last,
    output logic [  GROUP_INDEX_W-1:0]                          trellis_stage_group,
    output logic [GROUP_POSITIONS-1:0][TRELLIS_LEVEL_W-1:0]     trellis_stage_level,
    output logic [GROUP_POSITIONS-1:0][        STATE_W-1:0]     trellis_stage_state
);

  localparam int BANKS = 2;
  localparam int GROUPS = 1 << GROUP_INDEX_W;
  localparam int DEPTH = TRELLIS_SLOTS * BANKS * GROUPS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORD_W = GROUP_PAIRS * DECISION_W;

  typedef bly_trellis_decision_t [GROUP_PAIRS-1:0] group_word_t;

  function automatic logic [GROUP_INDEX_W-1:0] last_group(input logic [1:0] log2_size_m2);
    case (log2_size_m2)
      2'd0:    return GROUP_INDEX_W'(0);
      2'd1:    return GROUP_INDEX_W'(3);
      default: return GROUP_INDEX_W'(15);
    endcase
  endfunction

  // TURN AND BANKS
  // A slot writes one bank while the other is traced back. A bank is busy from the first pair of
  // its TU to the end of its traceback, and a slot is ready when the bank it writes next is free.
  logic                                turn_q;
  logic [TRELLIS_SLOTS-1:0]            write_bank_q;
  logic [TRELLIS_SLOTS-1:0][BANKS-1:0] busy_q;
  logic [TRELLIS_SLOTS-1:0]            trace_done;
  logic [TRELLIS_SLOTS-1:0]            trace_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= 1'b0;
      write_bank_q <= '0;
      busy_q <= '0;
    end else begin
      turn_q <= !turn_q;
      for (int slot = 0; slot < TRELLIS_SLOTS; slot++) begin
        logic starts;
        starts = stage_trellis_valid && stage_trellis_first && stage_trellis_slot == 1'(slot);
        if (trace_done[slot]) busy_q[slot][trace_bank_q[slot]] <= 1'b0;
        if (starts) begin
          busy_q[slot][!write_bank_q[slot]] <= 1'b1;
          write_bank_q[slot] <= !write_bank_q[slot];
        end
      end
    end
  end

  assign trellis_stage_turn = turn_q;

  always_comb begin
    for (int slot = 0; slot < TRELLIS_SLOTS; slot++) begin
      trellis_stage_ready[slot] = !busy_q[slot][!write_bank_q[slot]];
    end
  end

  // STEP
  logic                  step_valid;
  logic                  step_slot;
  logic                  step_first;
  logic                  step_last;
  bly_trellis_tu_t       step_tu;
  bly_trellis_decision_t step_decision;
  bly_trellis_metrics_t  step_metric;

  bly_trellis_step u_step (
      .clk                 (clk),
      .rst_n               (rst_n),
      .stage_step_rates    (stage_trellis_rates),
      .stage_step_valid    (stage_trellis_valid),
      .stage_step_slot     (stage_trellis_slot),
      .stage_step_first    (stage_trellis_first),
      .stage_step_last     (stage_trellis_last),
      .stage_step_tu       (stage_trellis_tu),
      .stage_step_magnitude(stage_trellis_magnitude),
      .stage_step_class    (stage_trellis_class),
      .step_stage_valid    (step_valid),
      .step_stage_slot     (step_slot),
      .step_stage_first    (step_first),
      .step_stage_last     (step_last),
      .step_stage_tu       (step_tu),
      .step_stage_decision (step_decision),
      .step_stage_metric   (step_metric)
  );

  // DECISION WRITES
  // Pairs arrive from the last one down to pair 0. The seven upper pairs of a group wait in a
  // staging register of their slot, and pair 8g completes the word of group g.
  logic [TRELLIS_SLOTS-1:0][PAIR_INDEX_W-1:0] write_pair_q;
  logic [TRELLIS_SLOTS-1:0]                   fill_bank_q;
  group_word_t                                staging_q     [TRELLIS_SLOTS];
  logic [PAIR_INDEX_W-1:0]                    write_pair;
  logic                                       write_bank;
  logic                                       write_enable;
  group_word_t                                write_word;

  always_comb begin
    write_pair = step_first ? {last_group(step_tu.log2_size_m2), 3'b111} : write_pair_q[step_slot];
    write_bank = step_first ? !fill_bank_q[step_slot] : fill_bank_q[step_slot];
    write_enable = step_valid && write_pair[2:0] == 3'd0;
    write_word = staging_q[step_slot];
    write_word[0] = step_decision;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pair_q <= '0;
      fill_bank_q  <= '0;
    end else if (step_valid) begin
      write_pair_q[step_slot] <= write_pair - PAIR_INDEX_W'(1);
      fill_bank_q[step_slot]  <= write_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) staging_q[step_slot][write_pair[2:0]] <= step_decision;
  end

  // FINAL STATE
  logic                     final_valid_q;
  logic                     final_slot_q;
  logic                     final_bank_q;
  logic [      STATE_W-1:0] final_state_q;
  logic [GROUP_INDEX_W-1:0] final_groups_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_q <= 1'b0;
    end else begin
      final_valid_q <= step_valid && step_last;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid && step_last) begin
      logic [STATE_W-1:0] best;
      best = '0;
      for (int state = 1; state < TRELLIS_STATES; state++) begin
        if (step_metric[state] < step_metric[best]) best = STATE_W'(state);
      end
      final_state_q  <= best;
      final_slot_q   <= step_slot;
      final_bank_q   <= write_bank;
      final_groups_q <= last_group(step_tu.log2_size_m2);
    end
  end

  // PENDING TRACEBACKS
  // A short TU can finish while the previous TU of its slot is still traced back, so each bank
  // keeps its end state until the slot's tracer is free.
  logic [TRELLIS_SLOTS-1:0][BANKS-1:0]                    pending_q;
  logic [TRELLIS_SLOTS-1:0][BANKS-1:0][      STATE_W-1:0] pending_state_q;
  logic [TRELLIS_SLOTS-1:0][BANKS-1:0][GROUP_INDEX_W-1:0] pending_last_q;
  logic [TRELLIS_SLOTS-1:0]                               trace_start;
  logic [TRELLIS_SLOTS-1:0]                               start_bank;

  // TRACEBACK READS
  // Each slot reads one group in the cycles of its own turn, from group 0 up, so the two
  // tracebacks share the read port without a conflict.
  logic [TRELLIS_SLOTS-1:0]                    trace_active_q;
  logic [TRELLIS_SLOTS-1:0][GROUP_INDEX_W-1:0] trace_group_q;
  logic [TRELLIS_SLOTS-1:0][GROUP_INDEX_W-1:0] trace_last_q;
  logic [TRELLIS_SLOTS-1:0][      STATE_W-1:0] trace_state_q;
  logic                                        read_enable;
  logic [       ADDR_W-1:0]                    read_address;
  logic                                        read_slot;
  logic [       WORD_W-1:0]                    read_data;

  always_comb begin
    for (int slot = 0; slot < TRELLIS_SLOTS; slot++) begin
      trace_start[slot] = !trace_active_q[slot] && pending_q[slot] != '0;
      start_bank[slot]  = !pending_q[slot][0];
    end
    read_slot = turn_q;
    read_enable = trace_active_q[read_slot];
    read_address = {read_slot, trace_bank_q[read_slot], trace_group_q[read_slot]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= '0;
      trace_active_q <= '0;
      trace_group_q  <= '0;
    end else begin
      for (int slot = 0; slot < TRELLIS_SLOTS; slot++) begin
        if (trace_start[slot]) pending_q[slot][start_bank[slot]] <= 1'b0;
        if (final_valid_q && final_slot_q == 1'(slot)) pending_q[slot][final_bank_q] <= 1'b1;
        if (read_enable && read_slot == 1'(slot)) begin
          trace_group_q[slot] <= trace_group_q[slot] + GROUP_INDEX_W'(1);
          if (trace_group_q[slot] == trace_last_q[slot]) trace_active_q[slot] <= 1'b0;
        end
        if (trace_start[slot]) begin
          trace_active_q[slot] <= 1'b1;
          trace_group_q[slot]  <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid_q) begin
      pending_state_q[final_slot_q][final_bank_q] <= final_state_q;
      pending_last_q[final_slot_q][final_bank_q]  <= final_groups_q;
    end
    for (int slot = 0; slot < TRELLIS_SLOTS; slot++) begin
      if (trace_start[slot]) begin
        trace_bank_q[slot] <= start_bank[slot];
        trace_last_q[slot] <= pending_last_q[slot][start_bank[slot]];
      end
    end
  end

  bly_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_decisions (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_address({step_slot, write_bank, write_pair[PAIR_INDEX_W-1:3]}),
      .write_data   (write_word)
  );

  // STATE CHAIN
  // The eight pairs of a group are walked from pair 0 up in one cycle. Each link is a four-way
  // select of two bits, so the chain is short, and the slot's next word arrives two cycles later.
  logic                     data_valid_q;
  logic                     data_slot_q;
  logic                     data_first_q;
  logic                     data_last_q;
  logic [GROUP_INDEX_W-1:0] data_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      data_slot_q  <= read_slot;
      data_first_q <= trace_group_q[read_slot] == '0;
      data_last_q  <= trace_group_q[read_slot] == trace_last_q[read_slot];
      data_group_q <= trace_group_q[read_slot];
    end
  end

  assign trace_done = {TRELLIS_SLOTS{data_valid_q && data_last_q}} &
      (TRELLIS_SLOTS'(1) << data_slot_q);

  group_word_t                                          word;
  logic [GROUP_PAIRS:0][STATE_W-1:0]                    chain_state;
  logic [GROUP_PAIRS-1:0][STATE_W-1:0]                  chain_middle;
  bly_trellis_choice_t [GROUP_PAIRS-1:0]                chain_choice;

  always_comb begin
    logic [STATE_W-1:0] state;
    word = group_word_t'(read_data);
    state = trace_state_q[data_slot_q];
    chain_state[0] = state;
    for (int pair = 0; pair < GROUP_PAIRS; pair++) begin
      chain_choice[pair] = word[pair].choice[state];
      chain_middle[pair] = middle_state(chain_choice[pair].from, state);
      state = chain_choice[pair].from;
      chain_state[pair+1] = state;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < TRELLIS_SLOTS; slot++) begin
      if (trace_start[slot]) begin
        trace_state_q[slot] <= pending_state_q[slot][start_bank[slot]];
      end else if (data_valid_q && data_slot_q == 1'(slot)) begin
        trace_state_q[slot] <= chain_state[GROUP_PAIRS];
      end
    end
  end

  // LEVELS
  logic                                        level_valid_q;
  logic                                        level_slot_q;
  logic                                        level_first_q;
  logic                                        level_last_q;
  logic [GROUP_INDEX_W-1:0]                    level_group_q;
  bly_trellis_choice_t [GROUP_PAIRS-1:0]       level_choice_q;
  logic [GROUP_PAIRS-1:0][STATE_W-1:0]         level_middle_q;
  logic [GROUP_PAIRS-1:0][STEPS_W-1:0]         level_high_steps_q;
  logic [GROUP_PAIRS-1:0][STEPS_W-1:0]         level_low_steps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid_q <= 1'b0;
    end else begin
      level_valid_q <= data_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      level_slot_q   <= data_slot_q;
      level_first_q  <= data_first_q;
      level_last_q   <= data_last_q;
      level_group_q  <= data_group_q;
      level_choice_q <= chain_choice;
      level_middle_q <= chain_middle;
      for (int pair = 0; pair < GROUP_PAIRS; pair++) begin
        level_high_steps_q[pair] <= word[pair].high_steps;
        level_low_steps_q[pair]  <= word[pair].low_steps;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trellis_stage_valid <= 1'b0;
    end else begin
      trellis_stage_valid <= level_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (level_valid_q) begin
      trellis_stage_slot  <= level_slot_q;
      trellis_stage_first <= level_first_q;
      trellis_stage_last  <= level_last_q;
      trellis_stage_group <= level_group_q;
      for (int pair = 0; pair < GROUP_PAIRS; pair++) begin
        trellis_stage_level[2*pair] <= choice_level(level_low_steps_q[pair], level_middle_q[pair],
                                                    level_choice_q[pair].low_choice);
        trellis_stage_level[2*pair+1] <= choice_level(
            level_high_steps_q[pair], level_choice_q[pair].from, level_choice_q[pair].high_choice);
        trellis_stage_state[2*pair] <= level_middle_q[pair];
        trellis_stage_state[2*pair+1] <= level_choice_q[pair].from;
      end
    end
  end

endmodule
