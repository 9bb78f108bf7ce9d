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
    input logic                             grouper_commit_done
);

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

  // BIN BUFFER
  // The front end writes only the half of the CTU it holds, never the one being coded.
  a_write_own_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_code_wr_valid |-> front_code_wr_addr[BIN_BUF_ADDR_W-1] == commit_slot_half);

  // The schedule is met when the binarizer is done before the commit; a miss is a fallback
  // the encoder model does not make, so it is covered rather than asserted.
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
    .grouper_commit_done(grouper_commit_done)
);
