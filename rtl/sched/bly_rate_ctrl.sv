// Rate control: QP of the CTU leaving search, from its slice's spend and its complexity.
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

    output logic [QP_W-1:0] rc_seq_qp
);

  localparam logic [SLOT_COUNT_W-1:0] SAMPLE_COUNT = SLOT_COUNT_W'(SLOT_CYCLES - 3);
  localparam logic [SLOT_COUNT_W-1:0] DEVIATION_COUNT = SLOT_COUNT_W'(SLOT_CYCLES - 2);
  localparam logic [SLOT_COUNT_W-1:0] LAST_COUNT = SLOT_COUNT_W'(SLOT_CYCLES - 1);
  localparam int LOG_W = 5;
  localparam int SPEND_W = BITS_W + 1;
  localparam int PLAN_W = BPP16_W + CTU_COL_W;
  localparam int DEVIATION_W = SPEND_W + 2;
  localparam int DQ_W = 6;
  localparam int SUM_W = QP_W + 2;
  localparam int SHIFT_LOW = 8;  // 4 + floor(log2(bpp16)) below 32
  localparam int SHIFT_HIGH = 9;  // from 32 up
  localparam int AVERAGE_SHIFT = 3;
  localparam int TARGET_SHIFT = 4;  // T = 16 x bpp16
  localparam int FIRST_BOUND_COL = 2;
  localparam int FIRST_SPENT_COL = 3;
  localparam logic signed [DQ_W-1:0] BUFFER_DQ_MIN = -DQ_W'(12);
  localparam logic signed [DQ_W-1:0] BUFFER_DQ_MAX = DQ_W'(24);
  localparam logic signed [DQ_W-1:0] COMPLEXITY_DQ_MIN = -DQ_W'(3);
  localparam logic signed [DQ_W-1:0] COMPLEXITY_DQ_MAX = DQ_W'(3);

  // floor(log2(x + 1)) of a complexity value
  function automatic logic [LOG_W-1:0] log_plus_one(input logic [COMPLEXITY_W-1:0] value);
    logic [COMPLEXITY_W:0] incremented;
    logic [LOG_W-1:0] position;
    incremented = {1'b0, value} + (COMPLEXITY_W + 1)'(1);
    position = '0;
    for (int bit_index = 0; bit_index <= COMPLEXITY_W; bit_index++) begin
      if (incremented[bit_index]) position = LOG_W'(bit_index);
    end
    return position;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  bly_frame_ctx_t search_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CTU_COL_W-1:0] column;

  assign search_frame = ctrl_all_frame_ctx[seq_search_slot.token.ctx];
  assign column = seq_search_slot.token.col;

  // REPORTS OF THE OTHER STAGES
  // Each report is kept with the token of the stage that made it, so the checker can match it
  // to CTU k - 3 or k - 2 of the same row.
  logic [BITS_W-1:0] spent_q;
  logic [BITS_W-1:0] bound_q;
  logic [COMPLEXITY_W-1:0] complexity_q;
  // The report tokens are read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  bly_token_t spent_token_q;
  bly_token_t bound_token_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      spent_q       <= '0;
      bound_q       <= '0;
      complexity_q  <= '0;
      spent_token_q <= '0;
      bound_token_q <= '0;
    end else begin
      if (code_rc_bits_valid) begin
        spent_q <= seq_code_slot.token.first_col ? code_rc_bits : spent_q + code_rc_bits;
        spent_token_q <= seq_code_slot.token;
      end
      if (ec_recon_commit_valid) begin
        bound_q       <= ec_recon_commit.bound;
        bound_token_q <= seq_recon_slot.token;
      end
      if (search_rc_complexity_valid) complexity_q <= search_rc_complexity;
    end
  end

  // LOGARITHMS
  logic [COMPLEXITY_W-1:0] average_q;
  logic [LOG_W-1:0] complexity_log_q;
  logic [LOG_W-1:0] average_log_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      complexity_log_q <= '0;
      average_log_q    <= '0;
    end else begin
      complexity_log_q <= log_plus_one(complexity_q);
      average_log_q    <= log_plus_one(average_q);
    end
  end

  // STAGE A: SPEND AND PLAN
  logic sample;
  logic [SPEND_W-1:0] spend_a;
  logic [PLAN_W-1:0] plan_a;
  logic signed [DQ_W-1:0] log_step_a;
  logic first_a;
  logic shift9_a;

  assign sample = seq_search_slot.busy && (seq_search_slot.count == SAMPLE_COUNT);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      spend_a    <= '0;
      plan_a     <= '0;
      log_step_a <= '0;
      first_a    <= 1'b0;
      shift9_a   <= 1'b0;
    end else if (sample) begin
      spend_a <= ((column >= CTU_COL_W'(FIRST_SPENT_COL)) ? SPEND_W'(spent_q) : '0)
          + ((column >= CTU_COL_W'(FIRST_BOUND_COL)) ? SPEND_W'(bound_q) : '0);
      plan_a <= (column >= CTU_COL_W'(FIRST_BOUND_COL)) ?
          PLAN_W'(column - CTU_COL_W'(1)) * PLAN_W'(search_frame.bpp16) : '0;
      log_step_a <= DQ_W'(complexity_log_q) - DQ_W'(average_log_q);
      first_a <= (column == '0);
      shift9_a <= (search_frame.bpp16 >= BPP16_W'(1 << (SHIFT_HIGH - TARGET_SHIFT)));
    end
  end

  // STAGE B: DEVIATION AND COMPLEXITY STEP
  logic signed [DEVIATION_W-1:0] deviation_b;
  logic signed [DQ_W-1:0] complexity_dq_b;
  logic shift9_b;
  logic deviation_step;

  assign deviation_step = seq_search_slot.busy && (seq_search_slot.count == DEVIATION_COUNT);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      deviation_b     <= '0;
      complexity_dq_b <= '0;
      shift9_b        <= 1'b0;
    end else if (deviation_step) begin
      deviation_b <= DEVIATION_W'(spend_a) - (DEVIATION_W'(plan_a) << TARGET_SHIFT);
      if (first_a) begin
        complexity_dq_b <= '0;
      end else if (log_step_a < COMPLEXITY_DQ_MIN) begin
        complexity_dq_b <= COMPLEXITY_DQ_MIN;
      end else if (log_step_a > COMPLEXITY_DQ_MAX) begin
        complexity_dq_b <= COMPLEXITY_DQ_MAX;
      end else begin
        complexity_dq_b <= log_step_a;
      end
      shift9_b <= shift9_a;
    end
  end

  // QP
  logic signed [DEVIATION_W-1:0] scaled;
  logic signed [DQ_W-1:0] buffer_dq;
  logic signed [SUM_W-1:0] qp_sum;
  logic [QP_W-1:0] qp_limit;

  assign scaled = shift9_b ? (deviation_b >>> SHIFT_HIGH) : (deviation_b >>> SHIFT_LOW);
  assign buffer_dq = (scaled < $signed(
      DEVIATION_W'(BUFFER_DQ_MIN)
  )) ? BUFFER_DQ_MIN : (scaled > $signed(
      DEVIATION_W'(BUFFER_DQ_MAX)
  )) ? BUFFER_DQ_MAX : DQ_W'(scaled);
  assign qp_sum = SUM_W'(search_frame.base_qp) + SUM_W'(buffer_dq) + SUM_W'(complexity_dq_b);
  assign qp_limit = qp_max(search_frame.depth);
  assign rc_seq_qp = (qp_sum < 0) ? '0 : (qp_sum > $signed(
      SUM_W'(qp_limit)
  )) ? qp_limit : QP_W'(qp_sum);

  // COMPLEXITY AVERAGE
  logic signed [COMPLEXITY_W:0] average_step;

  assign average_step = ($signed(
      {1'b0, complexity_q}
  ) - $signed(
      {1'b0, average_q}
  )) >>> AVERAGE_SHIFT;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      average_q <= '0;
    end else if (seq_search_slot.busy && (seq_search_slot.count == LAST_COUNT)) begin
      average_q <= (column == '0) ? complexity_q :
          COMPLEXITY_W'($signed({1'b0, average_q}) + average_step);
    end
  end

endmodule
