// Rate control: QP of the CTU entering search, from its complexity, its slice's spend and fallbacks.
module bly_rate_ctrl
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic clk,
    input logic core_rst_n,

    // Only some fields of the shared records are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_frame_ctx_t [1:0] ctrl_all_frame_ctx,
    input bly_slot_t            seq_search_slot,
    input bly_slot_t            seq_recon_slot,
    input bly_slot_t            seq_code_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                           search_rc_complexity_valid,
    input logic        [COMPLEXITY_W-1:0] search_rc_complexity,
    input logic                           ec_recon_commit_valid,
    // Only some fields of the shared records are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_commit_t                    ec_recon_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           code_rc_bits_valid,
    input logic        [      BITS_W-1:0] code_rc_bits,

    output logic [QP_W-1:0] rc_search_qp,
    output logic [QP_W-1:0] rc_seq_qp
);

  localparam logic [SLOT_COUNT_W-1:0] SAMPLE_COUNT = SLOT_COUNT_W'(RC_SAMPLE_COUNT);
  localparam logic [SLOT_COUNT_W-1:0] DEVIATION_COUNT = SLOT_COUNT_W'(RC_DEVIATION_COUNT);
  localparam logic [SLOT_COUNT_W-1:0] QP_COUNT = SLOT_COUNT_W'(RC_QP_COUNT);
  localparam logic [SLOT_COUNT_W-1:0] SPEND_COPY_COUNT = SLOT_COUNT_W'(SLOT_CYCLES - 1);
  localparam int LOG_IN_W = COMPLEXITY_W + 1;
  localparam int LOG_W = 8;  // eighths of an octave, up to 192
  localparam int LOG_FRACTION = 3;
  localparam int DELTA_W = LOG_W + 2;
  localparam int SCALED_DELTA_W = DELTA_W + 3;
  localparam int ESTIMATE_W = QP_W + 3;
  localparam int MARGIN_W = ESTIMATE_W + 1;
  localparam int EXPONENT_W = 7;  // -64 to 16
  localparam int TARGET_W = BPP16_W + 4;
  localparam int POWER_W = 9;
  localparam int PRODUCT_W = TARGET_W + POWER_W;
  localparam int EXPECTED_W = TARGET_W + 2;  // up to 4 T
  localparam int SPEND_W = BITS_W + 1;
  localparam int PLAN_W = BPP16_W + CTU_COL_W;
  localparam int DEVIATION_W = SPEND_W + 2;
  localparam int FALLBACK_COUNT_W = 4;
  localparam int FALLBACK_DQ_W = 7;
  localparam int PARTIAL_W = QP_W + 1;
  localparam int DQ_W = 6;
  localparam int SUM_W = QP_W + 3;
  localparam int SHIFT_LOW = 7;  // 3 + floor(log2(bpp16)) below 32
  localparam int SHIFT_HIGH = 8;  // from 32 up
  localparam int SLOPE = 7;  // QP steps per octave of complexity
  localparam int ANCHOR = -34;  // estimate at 8 bits for delta 0, before the clamp
  localparam int DEPTH_QP = 12;
  localparam int DEPTH_EIGHTHS = 16;  // two octaves per depth code
  localparam int FALLBACK_STEP = 6;
  localparam int OPENING_CTUS = 3;
  localparam int OPENING_STEP = 12;
  localparam int FIRST_BOUND_COL = 3;
  localparam int FIRST_SPENT_COL = 4;
  localparam int CYCLES_W = 10;
  localparam int LOAD_W = 9;  // QN, -53 to 96
  localparam int LOAD_MARGIN_W = 9;  // QP - QN, -96 to 128
  localparam int HEADROOM_W = 11;
  localparam int RELIEF_W = 5;
  localparam int LOAD_ANCHOR_420 = -48;
  localparam int LOAD_ANCHOR_400 = -53;
  localparam int LOAD_AIM = 420;  // coder cycles on the load line
  localparam int RELIEF_SHIFT = 4;
  localparam int RELIEF_MAX = 24;
  localparam int LOAD_LIFT = 7;
  localparam logic [FALLBACK_COUNT_W-1:0] FALLBACK_COUNT_MAX = '1;
  localparam logic signed [DQ_W-1:0] BUFFER_DQ_MIN = -DQ_W'(12);
  localparam logic signed [DQ_W-1:0] BUFFER_DQ_MAX = DQ_W'(24);
  localparam logic signed [EXPONENT_W-1:0] EXPONENT_MIN = -EXPONENT_W'(64);
  localparam logic signed [EXPONENT_W-1:0] EXPONENT_MAX = EXPONENT_W'(16);

  // 2^(i/8) in 256ths
  localparam logic [POWER_W-1:0] POWER[8] = '{
      9'd256,
      9'd279,
      9'd304,
      9'd332,
      9'd362,
      9'd395,
      9'd431,
      9'd470
  };

  // log2 in eighths: leading one position and the three bits below it
  function automatic logic [LOG_W-1:0] log_eighths(input logic [LOG_IN_W-1:0] value);
    logic [4:0] position;
    logic [LOG_FRACTION-1:0] mantissa;
    position = '0;
    for (int bit_index = 0; bit_index < LOG_IN_W; bit_index++) begin
      if (value[bit_index]) position = 5'(bit_index);
    end
    mantissa = LOG_FRACTION'({value, LOG_FRACTION'(0)} >> position);
    return {position, mantissa};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  bly_frame_ctx_t search_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CTU_COL_W-1:0] column;

  assign search_frame = ctrl_all_frame_ctx[seq_search_slot.token.ctx];
  assign column = seq_search_slot.token.col;

  // REPORTS OF THE OTHER STAGES
  // Code reports at a count that depends on its bins, so the running sum is copied at the end of
  // the code slot and the rule reads the copy, which then always stops at CTU k - 4.
  logic [BITS_W-1:0] spent_q;
  logic [BITS_W-1:0] spent_copy_q;
  logic [BITS_W-1:0] bound_q;
  logic [FALLBACK_COUNT_W-1:0] fallback_count_q;
  logic [CYCLES_W-1:0] cycles_q;
  logic last_fallback_q;
  logic [COMPLEXITY_W-1:0] complexity_q;
  // The report tokens are read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  bly_token_t spent_token_q;
  bly_token_t spent_copy_token_q;
  bly_token_t bound_token_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic spend_copy;
  logic [FALLBACK_COUNT_W-1:0] fallback_count_next;

  assign spend_copy = seq_code_slot.busy && (seq_code_slot.count == SPEND_COPY_COUNT);
  assign fallback_count_next = (fallback_count_q == FALLBACK_COUNT_MAX) ? fallback_count_q :
      fallback_count_q + FALLBACK_COUNT_W'(ec_recon_commit.fallback);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      spent_q            <= '0;
      spent_copy_q       <= '0;
      bound_q            <= '0;
      fallback_count_q   <= '0;
      cycles_q           <= '0;
      last_fallback_q    <= 1'b0;
      complexity_q       <= '0;
      spent_token_q      <= '0;
      spent_copy_token_q <= '0;
      bound_token_q      <= '0;
    end else begin
      if (code_rc_bits_valid) begin
        spent_q <= seq_code_slot.token.first_col ? code_rc_bits : spent_q + code_rc_bits;
        spent_token_q <= seq_code_slot.token;
      end
      if (spend_copy) begin
        spent_copy_q <= spent_q;
        spent_copy_token_q <= spent_token_q;
      end
      if (ec_recon_commit_valid) begin
        bound_q <= ec_recon_commit.bound;
        cycles_q <= ec_recon_commit.coder_cycles;
        last_fallback_q <= ec_recon_commit.fallback;
        fallback_count_q <= seq_recon_slot.token.first_col ?
            FALLBACK_COUNT_W'(ec_recon_commit.fallback) : fallback_count_next;
        bound_token_q <= seq_recon_slot.token;
      end
      if (search_rc_complexity_valid) complexity_q <= search_rc_complexity;
    end
  end

  // LOGARITHMS
  logic [LOG_W-1:0] complexity_log_q;
  logic [LOG_W-1:0] target_log_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      complexity_log_q <= '0;
      target_log_q     <= '0;
    end else begin
      complexity_log_q <= log_eighths(LOG_IN_W'(complexity_q) + LOG_IN_W'(1));
      target_log_q     <= log_eighths(LOG_IN_W'(search_frame.bpp16));
    end
  end

  // STAGE A: SPEND, PLAN, EXPECTED BITS, COMPLEXITY AND FALLBACKS
  logic sample;
  logic signed [DELTA_W-1:0] delta;
  logic [EXPECTED_W-1:0] expected_recent_q;
  logic [EXPECTED_W-1:0] expected_older_q;
  logic [SPEND_W-1:0] spend_a;
  logic [EXPECTED_W:0] expected_a;
  logic [PLAN_W-1:0] plan_a;
  logic signed [SCALED_DELTA_W-1:0] scaled_delta_a;
  logic [FALLBACK_COUNT_W-1:0] fallbacks_a;
  logic shift_high_a;
  logic signed [LOAD_MARGIN_W-1:0] load_margin_q[3];  // CTUs k - 1, k - 2 and k - 3
  logic [LOG_W+1:0] load_triple;
  logic signed [LOAD_W-1:0] load_anchor;
  logic signed [LOAD_W-1:0] load;
  logic signed [HEADROOM_W-1:0] headroom;
  logic signed [HEADROOM_W-1:0] relief_wide;
  logic relief_allowed;
  logic signed [LOAD_W-1:0] load_a;
  logic signed [LOAD_W-1:0] load_lifted_a;
  logic [RELIEF_W-1:0] relief_a;

  assign sample = seq_search_slot.busy && (seq_search_slot.count == SAMPLE_COUNT);
  assign delta = $signed(
      DELTA_W'(complexity_log_q)
  ) - $signed(
      DELTA_W'(target_log_q)
  ) - $signed(
      DELTA_W'(DEPTH_EIGHTHS * search_frame.depth)
  );

  // Load line and the relief that CTU k - 3 gives
  assign load_triple = (LOG_W + 2)'(complexity_log_q) + ((LOG_W + 2)'(complexity_log_q) << 1);
  assign load_anchor = search_frame.chroma_420 ? LOAD_W'(LOAD_ANCHOR_420) : LOAD_W'(LOAD_ANCHOR_400);
  assign load = $signed(LOAD_W'(load_triple >> 2)) + load_anchor;
  assign headroom = $signed(HEADROOM_W'(LOAD_AIM) - HEADROOM_W'(cycles_q)) >>> RELIEF_SHIFT;
  assign relief_wide = headroom - HEADROOM_W'(load_margin_q[2]);
  assign relief_allowed = (column >= CTU_COL_W'(FIRST_BOUND_COL)) && !last_fallback_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      load_a        <= '0;
      load_lifted_a <= '0;
      relief_a      <= '0;
    end else if (sample) begin
      load_a        <= load;
      load_lifted_a <= load + LOAD_W'(LOAD_LIFT);
      if (!relief_allowed || relief_wide < 0) begin
        relief_a <= '0;
      end else if (relief_wide > HEADROOM_W'(RELIEF_MAX)) begin
        relief_a <= RELIEF_W'(RELIEF_MAX);
      end else begin
        relief_a <= RELIEF_W'(relief_wide);
      end
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      spend_a        <= '0;
      expected_a     <= '0;
      plan_a         <= '0;
      scaled_delta_a <= '0;
      fallbacks_a    <= '0;
      shift_high_a   <= 1'b0;
    end else if (sample) begin
      spend_a <= ((column >= CTU_COL_W'(FIRST_SPENT_COL)) ? SPEND_W'(spent_copy_q) : '0)
          + ((column >= CTU_COL_W'(FIRST_BOUND_COL)) ? SPEND_W'(bound_q) : '0);
      expected_a <= (EXPECTED_W + 1)'(expected_recent_q) + (EXPECTED_W + 1)'(expected_older_q);
      plan_a <= PLAN_W'(column) * PLAN_W'(search_frame.bpp16);
      scaled_delta_a <= SCALED_DELTA_W'(SLOPE) * SCALED_DELTA_W'(delta);
      fallbacks_a <= (column >= CTU_COL_W'(FIRST_BOUND_COL)) ? fallback_count_q : '0;
      shift_high_a <= (search_frame.bpp16 >= BPP16_W'(1 << (SHIFT_HIGH - 3)));
    end
  end

  // STAGE B: BUFFER STEP, ESTIMATE AND LIMITS
  logic deviation_step;
  logic opening;
  logic signed [DEVIATION_W-1:0] known_signed;
  logic signed [DEVIATION_W-1:0] plan_signed;
  logic signed [DEVIATION_W-1:0] deviation;
  logic signed [DEVIATION_W-1:0] scaled;
  logic signed [ESTIMATE_W-1:0] anchor_signed;
  logic signed [ESTIMATE_W-1:0] limit_signed;
  logic signed [ESTIMATE_W-1:0] complexity_step;
  logic signed [ESTIMATE_W-1:0] estimate_complexity;
  logic signed [ESTIMATE_W-1:0] estimate_lifted;
  logic signed [ESTIMATE_W-1:0] estimate;
  logic signed [LOAD_W-1:0] load_line;
  logic [QP_W-1:0] load_floor;
  logic [QP_W-1:0] opening_floor;
  logic [QP_W-1:0] opening_ceiling;
  logic [QP_W-1:0] qp_limit;
  logic [QP_W-1:0] estimate_clamped;
  logic [QP_W-1:0] reference;
  logic [QP_W-1:0] rc_qp_q;
  logic signed [DQ_W-1:0] buffer_dq_b;
  logic [PARTIAL_W-1:0] partial_b;
  logic signed [ESTIMATE_W-1:0] estimate_b;
  logic [QP_W-1:0] reference_b;
  logic [QP_W-1:0] qp_floor_b;
  logic [QP_W-1:0] qp_ceiling_b;
  logic [QP_W-1:0] qp_limit_b;
  logic [QP_W-1:0] load_floor_b;

  assign deviation_step = seq_search_slot.busy && (seq_search_slot.count == DEVIATION_COUNT);
  assign opening = column < CTU_COL_W'(OPENING_CTUS);

  // Plan of 15/16 of the CTU target: k x 15 x bpp16
  assign known_signed = DEVIATION_W'(spend_a) + DEVIATION_W'(expected_a);
  assign plan_signed = DEVIATION_W'(plan_a);
  assign deviation = known_signed - (plan_signed <<< 4) + plan_signed;
  assign scaled = shift_high_a ? (deviation >>> SHIFT_HIGH) : (deviation >>> SHIFT_LOW);

  assign qp_limit = qp_max(search_frame.depth);
  assign anchor_signed = ESTIMATE_W'(ANCHOR + DEPTH_QP * search_frame.depth);
  assign limit_signed = ESTIMATE_W'(qp_limit);
  assign complexity_step = ESTIMATE_W'(scaled_delta_a >>> 3);
  assign estimate_complexity = anchor_signed + complexity_step;
  assign estimate_lifted = ESTIMATE_W'(load_lifted_a) - ESTIMATE_W'(relief_a);
  assign estimate = (estimate_lifted > estimate_complexity) ? estimate_lifted : estimate_complexity;
  assign load_line = load_a - LOAD_W'(relief_a);
  assign load_floor = (load_line < 0) ? '0 :
      (load_line > $signed(LOAD_W'(qp_limit))) ? qp_limit : QP_W'(load_line);
  assign estimate_clamped = (estimate < 0) ? '0 :
      (estimate > limit_signed) ? qp_limit : QP_W'(estimate);

  // The configuration check keeps BASE_QP within QP_MAX, so the opening window is never empty.
  assign reference = (column == '0) ? search_frame.base_qp : rc_qp_q;
  assign opening_floor = (opening && reference > QP_W'(OPENING_STEP)) ?
      reference - QP_W'(OPENING_STEP) : '0;
  assign opening_ceiling = (opening && (QP_W + 1)'(reference) + (QP_W + 1)'(OPENING_STEP)
      < (QP_W + 1)'(qp_limit)) ? reference + QP_W'(OPENING_STEP) : qp_limit;

  // The load floor is merged into both limits: max(clamp(Q, lo, hi), QF) is
  // clamp(Q, max(lo, QF), max(hi, QF)) because lo never exceeds hi.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      buffer_dq_b  <= '0;
      partial_b    <= '0;
      estimate_b   <= '0;
      reference_b  <= '0;
      qp_floor_b   <= '0;
      qp_ceiling_b <= '0;
      qp_limit_b   <= '0;
      load_floor_b <= '0;
    end else if (deviation_step) begin
      if (scaled < $signed(DEVIATION_W'(BUFFER_DQ_MIN))) begin
        buffer_dq_b <= BUFFER_DQ_MIN;
      end else if (scaled > $signed(DEVIATION_W'(BUFFER_DQ_MAX))) begin
        buffer_dq_b <= BUFFER_DQ_MAX;
      end else begin
        buffer_dq_b <= DQ_W'(scaled);
      end
      partial_b <= PARTIAL_W'(estimate_clamped)
          + PARTIAL_W'(FALLBACK_DQ_W'(FALLBACK_STEP) * FALLBACK_DQ_W'(fallbacks_a));
      estimate_b <= estimate;
      reference_b <= reference;
      qp_floor_b <= (opening_floor > load_floor) ? opening_floor : load_floor;
      qp_ceiling_b <= (opening_ceiling > load_floor) ? opening_ceiling : load_floor;
      load_floor_b <= load_floor;
      qp_limit_b <= qp_limit;
    end
  end

  // QP
  logic qp_step;
  logic signed [SUM_W-1:0] qp_sum;

  assign qp_step = seq_search_slot.busy && (seq_search_slot.count == QP_COUNT);
  assign qp_sum  = $signed(SUM_W'(partial_b)) + SUM_W'(buffer_dq_b);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rc_qp_q <= '0;
    end else if (qp_step) begin
      if (qp_sum < $signed(SUM_W'(qp_floor_b))) begin
        rc_qp_q <= qp_floor_b;
      end else if (qp_sum > $signed(SUM_W'(qp_ceiling_b))) begin
        rc_qp_q <= qp_ceiling_b;
      end else begin
        rc_qp_q <= QP_W'(qp_sum);
      end
    end
  end

  assign rc_search_qp = rc_qp_q;
  assign rc_seq_qp = rc_qp_q;

  // EXPECTED BITS OF THE CTU
  // G(k) = T x 2^(e / 8) from the margin of its estimate over its QP, shifted in at count 23 so
  // that H of the next CTU is the sum of the two registers.
  logic margin_step;
  logic product_step;
  logic expected_step;
  logic expected_clear;
  logic signed [MARGIN_W-1:0] margin;
  logic signed [MARGIN_W-1:0] margin_eighths;
  logic signed [EXPONENT_W-1:0] exponent_c;
  logic [TARGET_W-1:0] target_c;
  logic [PRODUCT_W-1:0] product_c;
  logic [PRODUCT_W+1:0] product_wide_c;
  logic signed [3:0] whole_c;
  logic [4:0] right_shift_c;
  logic [PRODUCT_W-1:0] product_d;
  logic [4:0] right_shift_d;

  assign margin_step = seq_search_slot.busy && (seq_search_slot.count == QP_COUNT + 1);

  // LOAD MARGINS OF THE LAST THREE CTUS
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      load_margin_q[0] <= '0;
      load_margin_q[1] <= '0;
      load_margin_q[2] <= '0;
    end else if (margin_step) begin
      load_margin_q[0] <= $signed(LOAD_MARGIN_W'(rc_qp_q)) - LOAD_MARGIN_W'(load_a);
      load_margin_q[1] <= load_margin_q[0];
      load_margin_q[2] <= load_margin_q[1];
    end
  end
  assign product_step = seq_search_slot.busy && (seq_search_slot.count == QP_COUNT + 2);
  assign expected_step = seq_search_slot.busy && (seq_search_slot.count == QP_COUNT + 3);
  assign expected_clear = seq_search_slot.start && seq_search_slot.token.first_col;

  assign margin = MARGIN_W'(estimate_b) - $signed(MARGIN_W'(rc_qp_q));
  assign margin_eighths = margin + (margin >>> 3);
  assign target_c = {search_frame.bpp16, 4'b0000};
  assign whole_c = 4'(exponent_c >>> 3);
  assign right_shift_c = 5'd10 - {whole_c[3], whole_c};
  assign product_wide_c = (PRODUCT_W + 2)'(product_d) << 2;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      exponent_c        <= '0;
      product_d         <= '0;
      right_shift_d     <= '0;
      expected_recent_q <= '0;
      expected_older_q  <= '0;
    end else begin
      if (margin_step) begin
        if (margin_eighths < $signed(MARGIN_W'(EXPONENT_MIN))) begin
          exponent_c <= EXPONENT_MIN;
        end else if (margin_eighths > $signed(MARGIN_W'(EXPONENT_MAX))) begin
          exponent_c <= EXPONENT_MAX;
        end else begin
          exponent_c <= EXPONENT_W'(margin_eighths);
        end
      end
      if (product_step) begin
        product_d <= product_c;
        right_shift_d <= right_shift_c;
      end
      if (expected_clear) begin
        expected_recent_q <= '0;
        expected_older_q  <= '0;
      end else if (expected_step) begin
        expected_recent_q <= EXPECTED_W'(product_wide_c >> right_shift_d);
        expected_older_q  <= expected_recent_q;
      end
    end
  end

  assign product_c = PRODUCT_W'(target_c) * PRODUCT_W'(POWER[exponent_c[2:0]]);

endmodule
