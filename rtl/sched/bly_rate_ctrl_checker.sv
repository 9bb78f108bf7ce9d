// Assertions on the inputs rate control pairs with each CTU and on the QP it sets.
module bly_rate_ctrl_checker
  import bly_pkg::*;
(
    input logic                  clk,
    input logic                  core_rst_n,
    input logic                  sample,
    input logic                  qp_step,
    input logic       [QP_W-1:0] qp,
    input logic       [QP_W-1:0] qp_limit,
    input logic       [QP_W-1:0] reference,
    input logic       [QP_W-1:0] load_floor,
    input logic       [    11:0] expected_recent,
    input logic       [    11:0] expected_older,
    input logic                  code_bits_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t             code_slot,
    input bly_token_t            search_token,
    input bly_token_t            spent_token_q,
    input bly_token_t            bound_token_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int OPENING_CTUS = 3;
  localparam int OPENING_STEP = 12;

  logic opening_qp;
  logic [CTU_COL_W-1:0] qp_column;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      opening_qp <= 1'b0;
      qp_column  <= '0;
    end else begin
      opening_qp <= qp_step && (search_token.col < CTU_COL_W'(OPENING_CTUS));
      if (qp_step) qp_column <= search_token.col;
    end
  end

  // REPORTS OF CTUS K - 4 AND K - 3
  a_spent_of_ctu_k4 :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      sample && (search_token.col >= 8'd4) |-> (spent_token_q.col == search_token.col - 8'd4)
      && (spent_token_q.row == search_token.row) && (spent_token_q.ctx == search_token.ctx))
  else $error("bits used for CTU k are not those of CTU k - 4 of the same row");

  a_bound_of_ctu_k3 :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      sample && (search_token.col >= 8'd3) |-> (bound_token_q.col == search_token.col - 8'd3)
      && (bound_token_q.row == search_token.row) && (bound_token_q.ctx == search_token.ctx))
  else $error("bound used for CTU k is not that of CTU k - 3 of the same row");

  a_code_bits_by_deadline :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      code_bits_valid |-> code_slot.busy && (code_slot.count <= SLOT_COUNT_W'(CODE_BITS_LAST_COUNT)))
  else $error("code bit report at count %0d, after %0d", code_slot.count, CODE_BITS_LAST_COUNT);

  // EXPECTED BITS
  a_no_expected_bits_at_first_col :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      sample && (search_token.col == '0) |-> (expected_recent == '0) && (expected_older == '0))
  else $error("expected bits of the previous row reach CTU 0");

  // QP
  a_qp_loads_at_qp_count :
  assert property (@(posedge clk) disable iff (!core_rst_n) !qp_step |=> $stable(qp))
  else $error("QP changed outside the QP count");

  a_qp_within_limits :
  assert property (@(posedge clk) disable iff (!core_rst_n) qp_step |=> (qp <= qp_limit))
  else $error("QP %0d above %0d", qp, qp_limit);

  a_opening_step :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      opening_qp |-> ((int'(qp) <= int'(reference) + OPENING_STEP)
      && (int'(qp) + OPENING_STEP >= int'(reference))) || (qp == load_floor))
  else $error("QP %0d of CTU %0d more than %0d from %0d", qp, qp_column, OPENING_STEP, reference);

  a_qp_on_or_above_load_floor :
  assert property (@(posedge clk) disable iff (!core_rst_n) qp_step |=> (qp >= load_floor))
  else $error("QP %0d of CTU %0d below its load floor %0d", qp, qp_column, load_floor);

endmodule

bind bly_rate_ctrl bly_rate_ctrl_checker u_rate_ctrl_checker (
    .clk(clk),
    .core_rst_n(core_rst_n),
    .sample(sample),
    .qp_step(qp_step),
    .qp(rc_qp_q),
    .qp_limit(qp_limit_b),
    .reference(reference_b),
    .load_floor(load_floor_b),
    .expected_recent(expected_recent_q),
    .expected_older(expected_older_q),
    .code_bits_valid(code_rc_bits_valid),
    .code_slot(seq_code_slot),
    .search_token(seq_search_slot.token),
    .spent_token_q(spent_copy_token_q),
    .bound_token_q(bound_token_q)
);
