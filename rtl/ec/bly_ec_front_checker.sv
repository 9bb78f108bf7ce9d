// Assertions of the entropy front end: commit timing, bin limit and bin buffer ownership.
module bly_ec_front_checker
  import bly_pkg::*;
  import bly_ec_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t                        seq_recon_slot,
    input logic                             ec_recon_commit_valid,
    input bly_commit_t                      ec_recon_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             front_code_wr_valid,
    input logic        [BIN_BUF_ADDR_W-1:0] front_code_wr_addr,
    input logic                             commit_slot_half,
    input logic        [ GROUP_COUNT_W-1:0] grouper_commit_groups,
    input logic                             grouper_queue_room,
    input logic                             grouper_commit_done,
    input logic                             grouper_commit_overflow,
    input logic                             commit_bound_over,
    input logic                             coef_read,
    input bly_comp_e                        coef_read_comp,
    input logic        [               3:0] coef_read_group,
    input logic                             coef_take,
    input bly_comp_e                        coef_take_comp,
    input logic        [               3:0] coef_take_group,
    input logic                             binarizer_active
);

  // BINARIZER WINDOW
  // The binarizer registers its flag from the count of the cycle before.
  a_binarizer_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      binarizer_active == (seq_recon_slot.busy &&
      seq_recon_slot.count < SLOT_COUNT_W'(COMMIT_COUNT - 1)));

  // COMMIT
  a_commit_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ec_recon_commit_valid |-> seq_recon_slot.busy &&
      seq_recon_slot.count == SLOT_COUNT_W'(COMMIT_COUNT));

  a_commit_every_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_recon_slot.busy && seq_recon_slot.count == SLOT_COUNT_W'(COMMIT_COUNT) |->
      ec_recon_commit_valid);

  a_context_bin_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ec_recon_commit_valid |-> ec_recon_commit.ctx_bins <= CTX_COUNT_W'(CTX_BIN_LIMIT));

  a_normal_within_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      ec_recon_commit_valid && !ec_recon_commit.fallback |->
      ec_recon_commit.coder_cycles <= GROUP_COUNT_W'(C_MAX));

  a_record_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) grouper_queue_room);

  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      grouper_commit_groups <= GROUP_COUNT_W'(MAX_GROUPS));

  // COEFFICIENT READS
  // A group is prepared from the last read, which must have been issued at least two cycles
  // before and must name that group.
  bly_comp_e       last_read_comp;
  logic      [3:0] last_read_group;
  logic      [1:0] last_read_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read_comp  <= COMP_Y;
      last_read_group <= '0;
      last_read_age   <= '0;
    end else if (coef_read) begin
      last_read_comp  <= coef_read_comp;
      last_read_group <= coef_read_group;
      last_read_age   <= '0;
    end else if (last_read_age != 2'd3) begin
      last_read_age <= last_read_age + 2'd1;
    end
  end

  a_group_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_take |-> last_read_age != 2'd0 && last_read_comp == coef_take_comp &&
      last_read_group == coef_take_group);

  // BIN BUFFER
  // The front end writes only the half of the CTU it holds, never the one being coded.
  a_write_own_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_code_wr_valid |-> front_code_wr_addr[BIN_BUF_ADDR_W-1] == commit_slot_half);

  // BINARIZER DEADLINE
  // The binarizer must be done at the commit check unless the CTU already falls back whatever
  // its remaining bins. The record overflow is sticky and the bound sums only grow, so either one
  // seen early decides the fallback the encoder model makes as well.
  a_binarizer_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_recon_slot.busy && seq_recon_slot.count == SLOT_COUNT_W'(COMMIT_COUNT - 1) |->
      grouper_commit_done || grouper_commit_overflow || commit_bound_over);

  c_binarizer_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      ec_recon_commit_valid && !grouper_commit_done);

endmodule

bind bly_ec_front bly_ec_front_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_recon_slot(seq_recon_slot),
    .ec_recon_commit_valid(ec_recon_commit_valid),
    .ec_recon_commit(ec_recon_commit),
    .front_code_wr_valid(front_code_wr_valid),
    .front_code_wr_addr(front_code_wr_addr),
    .commit_slot_half(commit_slot_half),
    .grouper_commit_groups(grouper_commit_groups),
    .grouper_queue_room(int'(u_grouper.queue_used) + int'(u_grouper.close_count) <= RECORD_QUEUE_DEPTH),
    .grouper_commit_done(grouper_commit_done),
    .grouper_commit_overflow(grouper_commit_overflow),
    .commit_bound_over($signed({2'b00, u_commit.normal_bound}) > u_commit.margin),
    .coef_read(binarizer_coef_read),
    .coef_read_comp(binarizer_coef_comp),
    .coef_read_group({binarizer_coef_read_group_y, binarizer_coef_read_group_x}),
    .coef_take(binarizer_coef_take),
    .coef_take_comp(binarizer_coef_comp),
    .coef_take_group({binarizer_coef_group_y, binarizer_coef_group_x}),
    .binarizer_active(u_binarizer.active)
);
