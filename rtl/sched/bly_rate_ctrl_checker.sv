// Assertions on the inputs rate control pairs with each CTU.
module bly_rate_ctrl_checker
  import bly_pkg::*;
(
    input logic                  clk,
    input logic                  core_rst_n,
    input logic                  sample,
    input logic       [QP_W-1:0] qp,
    input logic       [QP_W-1:0] qp_floor,
    input logic       [QP_W-1:0] qp_limit,
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_token_t            search_token,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_token_t            spent_token_q,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_token_t            bound_token_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  a_spent_of_ctu_k3 :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      sample && (search_token.col >= 8'd3) |-> (spent_token_q.col == search_token.col - 8'd3)
      && (spent_token_q.row == search_token.row) && (spent_token_q.ctx == search_token.ctx))
  else $error("bits used for CTU k are not those of CTU k - 3 of the same row");

  a_bound_of_ctu_k2 :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      sample && (search_token.col >= 8'd2) |-> (bound_token_q.col == search_token.col - 8'd2)
      && (bound_token_q.row == search_token.row) && (bound_token_q.ctx == search_token.ctx))
  else $error("bound used for CTU k is not that of CTU k - 2 of the same row");

  a_qp_within_limits :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      sample |-> ##2 (qp >= qp_floor) && (qp <= qp_limit))
  else $error("QP %0d outside %0d to %0d", qp, qp_floor, qp_limit);

endmodule

bind bly_rate_ctrl bly_rate_ctrl_checker u_rate_ctrl_checker (
    .clk(clk),
    .core_rst_n(core_rst_n),
    .sample(sample),
    .qp(rc_seq_qp),
    .qp_floor(qp_floor_b),
    .qp_limit(qp_limit_b),
    .search_token(seq_search_slot.token),
    .spent_token_q(spent_token_q),
    .bound_token_q(bound_token_q)
);
