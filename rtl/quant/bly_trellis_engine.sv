// Trellis engine: two interleaved TUs through the step, then traceback to levels.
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

    output logic                                 trellis_stage_valid,
    output logic                                 trellis_stage_slot,
    output logic                                 trellis_stage_first,
    output logic                                 trellis_stage_last,
    output logic [     PAIR_INDEX_W-1:0]         trellis_stage_pair,
    output logic [                  1:0][TRELLIS_LEVEL_W-1:0] trellis_stage_level,  // [0] is 2j
    output logic [                  1:0]         trellis_stage_q1
);

  localparam int BANKS = 2;
  localparam int PAIRS = 1 << PAIR_INDEX_W;
  localparam int DEPTH = TRELLIS_SLOTS * BANKS * PAIRS;
  localparam int ADDR_W = $clog2(DEPTH);

  function automatic logic [PAIR_INDEX_W-1:0] last_pair(input logic [1:0] log2_size_m2);
    case (log2_size_m2)
      2'd0:    return PAIR_INDEX_W'(7);
      2'd1:    return PAIR_INDEX_W'(31);
      default: return PAIR_INDEX_W'(127);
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
  // Pairs arrive from the last one down to pair 0, and the bank was chosen when the TU entered.
  logic [TRELLIS_SLOTS-1:0][PAIR_INDEX_W-1:0] write_pair_q;
  logic [TRELLIS_SLOTS-1:0]                   fill_bank_q;
  logic [PAIR_INDEX_W-1:0]                    write_pair;
  logic                                       write_bank;

  always_comb begin
    write_pair = step_first ? last_pair(step_tu.log2_size_m2) : write_pair_q[step_slot];
    write_bank = step_first ? !fill_bank_q[step_slot] : fill_bank_q[step_slot];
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

  // FINAL STATE
  logic                    final_valid_q;
  logic                    final_slot_q;
  logic                    final_bank_q;
  logic [STATE_W-1:0]      final_state_q;
  logic [PAIR_INDEX_W-1:0] final_pairs_q;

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
      final_state_q <= best;
      final_slot_q  <= step_slot;
      final_bank_q  <= write_bank;
      final_pairs_q <= last_pair(step_tu.log2_size_m2);
    end
  end

  // PENDING TRACEBACKS
  // A short TU can finish while the previous TU of its slot is still traced back, so each bank
  // keeps its end state until the slot's tracer is free.
  logic [TRELLIS_SLOTS-1:0][BANKS-1:0]                   pending_q;
  logic [TRELLIS_SLOTS-1:0][BANKS-1:0][     STATE_W-1:0] pending_state_q;
  logic [TRELLIS_SLOTS-1:0][BANKS-1:0][PAIR_INDEX_W-1:0] pending_last_q;
  logic [TRELLIS_SLOTS-1:0]                              trace_start;
  logic [TRELLIS_SLOTS-1:0]                              start_bank;

  // TRACEBACK
  // Each slot reads in the cycles of its own turn, one pair every two cycles from pair 0 up, so
  // the two tracebacks share the read port without a conflict.
  logic [TRELLIS_SLOTS-1:0]                   trace_active_q;
  logic [TRELLIS_SLOTS-1:0][PAIR_INDEX_W-1:0] trace_pair_q;
  logic [TRELLIS_SLOTS-1:0][PAIR_INDEX_W-1:0] trace_last_q;
  logic [TRELLIS_SLOTS-1:0][     STATE_W-1:0] trace_state_q;
  logic                                       read_enable;
  logic [      ADDR_W-1:0]                    read_address;
  logic                                       read_slot;
  logic [  DECISION_W-1:0]                    read_data;

  always_comb begin
    for (int slot = 0; slot < TRELLIS_SLOTS; slot++) begin
      trace_start[slot] = !trace_active_q[slot] && pending_q[slot] != '0;
      start_bank[slot]  = !pending_q[slot][0];
    end
    read_slot = turn_q;
    read_enable = trace_active_q[read_slot];
    read_address = {read_slot, trace_bank_q[read_slot], trace_pair_q[read_slot]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= '0;
      trace_active_q <= '0;
      trace_pair_q   <= '0;
    end else begin
      for (int slot = 0; slot < TRELLIS_SLOTS; slot++) begin
        if (trace_start[slot]) pending_q[slot][start_bank[slot]] <= 1'b0;
        if (final_valid_q && final_slot_q == 1'(slot)) pending_q[slot][final_bank_q] <= 1'b1;
        if (read_enable && read_slot == 1'(slot)) begin
          trace_pair_q[slot] <= trace_pair_q[slot] + PAIR_INDEX_W'(1);
          if (trace_pair_q[slot] == trace_last_q[slot]) trace_active_q[slot] <= 1'b0;
        end
        if (trace_start[slot]) begin
          trace_active_q[slot] <= 1'b1;
          trace_pair_q[slot]   <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid_q) begin
      pending_state_q[final_slot_q][final_bank_q] <= final_state_q;
      pending_last_q[final_slot_q][final_bank_q]  <= final_pairs_q;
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
      .WIDTH(DECISION_W)
  ) u_decisions (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (step_valid),
      .write_address({step_slot, write_bank, write_pair}),
      .write_data   (step_decision)
  );

  // LEVELS
  logic                    data_valid_q;
  logic                    data_slot_q;
  logic                    data_first_q;
  logic                    data_last_q;
  logic [PAIR_INDEX_W-1:0] data_pair_q;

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
      data_first_q <= trace_pair_q[read_slot] == '0;
      data_last_q  <= trace_pair_q[read_slot] == trace_last_q[read_slot];
      data_pair_q  <= trace_pair_q[read_slot];
    end
  end

  assign trace_done = {TRELLIS_SLOTS{data_valid_q && data_last_q}} &
      (TRELLIS_SLOTS'(1) << data_slot_q);

  bly_trellis_decision_t decision;
  bly_trellis_choice_t   choice;
  logic [STATE_W-1:0]    middle;

  always_comb begin
    decision = bly_trellis_decision_t'(read_data);
    choice = decision.choice[trace_state_q[data_slot_q]];
    middle = middle_state(choice.from, trace_state_q[data_slot_q]);
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < TRELLIS_SLOTS; slot++) begin
      if (trace_start[slot]) begin
        trace_state_q[slot] <= pending_state_q[slot][start_bank[slot]];
      end else if (data_valid_q && data_slot_q == 1'(slot)) begin
        trace_state_q[slot] <= choice.from;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trellis_stage_valid <= 1'b0;
    end else begin
      trellis_stage_valid <= data_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      trellis_stage_slot <= data_slot_q;
      trellis_stage_first <= data_first_q;
      trellis_stage_last <= data_last_q;
      trellis_stage_pair <= data_pair_q;
      trellis_stage_level[0] <= choice_level(decision.low_steps, middle, choice.low_choice);
      trellis_stage_level[1] <= choice_level(decision.high_steps, choice.from, choice.high_choice);
      trellis_stage_q1 <= {choice.from[1], middle[1]};
    end
  end

endmodule
