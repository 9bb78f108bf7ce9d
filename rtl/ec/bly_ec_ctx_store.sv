// Context states frozen per CTU, their lagged update from bin counts, and the decide snapshot.
module bly_ec_ctx_store
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_tables_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bly_slot_t                                         seq_recon_slot,
    input  bly_slot_t                                         seq_decide_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              front_store_commit_valid,
    input  logic                                              front_store_fallback,
    input  logic            [UNIT_CTX_BINS-1:0]               front_store_count_valid,
    input  logic            [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] front_store_count_id,
    input  logic            [UNIT_CTX_BINS-1:0]               front_store_count_bin,
    output bly_ctx_states_t                                   store_front_states,
    output bly_ctx_states_t                                   store_code_states,
    output bly_ctx_states_t                                   ec_decide_ctx_states
);

  localparam int UPDATE_SUM_W = CTX_COUNT_W + 1;
  localparam int DELTA_W = CTX_COUNT_W + CTX_STATE_W + 3;
  localparam int LENGTH_W = 4;

  typedef logic [CTX_STATE_W-1:0] state_t;
  typedef logic [CTX_COUNT_W-1:0] count_t;

  function automatic bly_ctx_states_t initial_states();
    bly_ctx_states_t states;
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      states[context_id] = INIT_STATE[context_id];
    end
    return states;
  endfunction

  function automatic logic [LENGTH_W-1:0] bit_length(input logic [UPDATE_SUM_W-1:0] value);
    logic [LENGTH_W-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < UPDATE_SUM_W; bit_index++) begin
      if (value[bit_index]) length = LENGTH_W'(bit_index + 1);
    end
    return length;
  endfunction

  // SLOT EVENTS
  logic recon_end;
  logic slice_end;

  assign recon_end = seq_recon_slot.busy && (seq_recon_slot.count == SLOT_COUNT_W'(SLOT_CYCLES - 1));
  assign slice_end = seq_recon_slot.token.last_col;

  logic fallback_committed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fallback_committed <= 1'b0;
    else if (front_store_commit_valid) fallback_committed <= front_store_fallback;
  end

  // BIN COUNTS
  count_t [NUM_CONTEXTS-1:0] zeros_counted;
  count_t [NUM_CONTEXTS-1:0] ones_counted;
  count_t [NUM_CONTEXTS-1:0] zeros_frozen;
  count_t [NUM_CONTEXTS-1:0] ones_frozen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeros_counted <= '0;
      ones_counted  <= '0;
      zeros_frozen  <= '0;
      ones_frozen   <= '0;
    end else if (recon_end) begin
      zeros_counted <= '0;
      ones_counted  <= '0;
      if (slice_end || fallback_committed) begin
        zeros_frozen <= '0;
        ones_frozen  <= '0;
      end else begin
        zeros_frozen <= zeros_counted;
        ones_frozen  <= ones_counted;
      end
    end else begin
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        logic [3:0] zeros_step;
        logic [3:0] ones_step;
        zeros_step = '0;
        ones_step  = '0;
        for (int port = 0; port < UNIT_CTX_BINS; port++) begin
          if (front_store_count_valid[port] && (front_store_count_id[port] == CTX_ID_W'(context_id)))
          begin
            if (front_store_count_bin[port]) ones_step = ones_step + 4'd1;
            else zeros_step = zeros_step + 4'd1;
          end
        end
        if (zeros_counted[context_id] <= count_t'('1) - count_t'(zeros_step)) begin
          zeros_counted[context_id] <= zeros_counted[context_id] + count_t'(zeros_step);
        end else begin
          zeros_counted[context_id] <= '1;
        end
        if (ones_counted[context_id] <= count_t'('1) - count_t'(ones_step)) begin
          ones_counted[context_id] <= ones_counted[context_id] + count_t'(ones_step);
        end else begin
          ones_counted[context_id] <= '1;
        end
      end
    end
  end

  // LAGGED UPDATE
  // One context per cycle from count 0: the product in the first stage, the step in the second.
  bly_ctx_states_t                    current;
  bly_ctx_states_t                    coding;
  bly_ctx_states_t                    next_states;
  logic                               update_valid_s1;
  logic            [    CTX_ID_W-1:0] update_id_s1;
  state_t                             update_state_s1;
  logic            [UPDATE_SUM_W-1:0] update_total_s1;
  logic            [    LENGTH_W-1:0] update_length_s1;
  logic            [ CTX_COUNT_W-1:0] update_ones_s1;
  logic            [     DELTA_W-1:0] update_product_s1;
  logic                               update_issue;
  logic            [    CTX_ID_W-1:0] update_id;

  assign update_issue = seq_recon_slot.busy && (seq_recon_slot.count < SLOT_COUNT_W'(NUM_CONTEXTS));
  assign update_id = CTX_ID_W'(seq_recon_slot.count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) update_valid_s1 <= 1'b0;
    else update_valid_s1 <= update_issue;
  end

  always_ff @(posedge clk) begin
    if (update_issue) begin
      logic [UPDATE_SUM_W-1:0] total;
      total = UPDATE_SUM_W'(zeros_frozen[update_id]) + UPDATE_SUM_W'(ones_frozen[update_id]);
      update_id_s1      <= update_id;
      update_state_s1   <= current[update_id];
      update_total_s1   <= total;
      update_length_s1  <= bit_length(total);
      update_ones_s1    <= ones_frozen[update_id];
      update_product_s1 <= DELTA_W'(total) * DELTA_W'(current[update_id]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_states <= initial_states();
    end else if (update_valid_s1 && (update_id_s1 != CTX_ID_W'(CTX_FALLBACK))) begin
      logic signed [DELTA_W-1:0] delta;
      logic signed [DELTA_W-1:0] step;
      logic signed [DELTA_W-1:0] moved;
      delta = signed'(DELTA_W'(update_ones_s1) << CTX_STATE_W) - signed'(update_product_s1);
      step  = (delta + signed'(DELTA_W'(1) << update_length_s1)) >>> (update_length_s1 + 1);
      moved = signed'(DELTA_W'(update_state_s1)) + step;
      if (update_total_s1 == '0) next_states[update_id_s1] <= update_state_s1;
      else if (moved < 0) next_states[update_id_s1] <= '0;
      else if (moved > signed'(DELTA_W'(STATE_MAX)))
        next_states[update_id_s1] <= state_t'(STATE_MAX);
      else next_states[update_id_s1] <= state_t'(moved);
    end else if (update_valid_s1) begin
      next_states[update_id_s1] <= update_state_s1;
    end
  end

  // BANKS
  // The state of the CTU in reconstruct moves to the code stage at the end of the slot, and the
  // next CTU of the slice takes the update; a slice end restarts from the initial states.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current <= initial_states();
      coding  <= initial_states();
    end else if (recon_end) begin
      coding  <= current;
      current <= slice_end ? initial_states() : next_states;
    end
  end

  assign store_front_states   = current;
  assign store_code_states    = coding;
  assign ec_decide_ctx_states = seq_decide_slot.token.first_col ? initial_states() : current;

endmodule
