module bly_frame_ctx_sva
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
  import bly_formal_pkg::*;
(
    input logic                                clk,
    input logic                                core_rst_n,
    input bly_cfg_bank_t                       reg_ctx_bank,
    input logic                                reg_ctx_bank_valid,
    input logic           [FRAME_NUMBER_W-1:0] reg_ctx_frame_number,
    input logic                                input_ctrl_sof_open,
    input logic                                input_ctrl_sof_ctx,
    input logic           [        TIME_W-1:0] time_ns,
    input logic           [               1:0] ctx_reg_used,
    input logic           [               1:0] ctrl_input_ctx_used,
    input logic           [               1:0] seq_ctrl_ctx_release,
    input logic           [               1:0] ctrl_seq_ctx_open,
    input bly_frame_ctx_t [               1:0] ctrl_all_frame_ctx,
    input logic                                core_ctrl_busy
);

  // The checks start with the first core reset, because the state before it is random.
  logic reset_seen_q = 1'b0;
  logic checking;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) reset_seen_q <= 1'b1;
  end

  assign checking = core_rst_n && reset_seen_q;

  // REFERENCE OF ENTRY USE
  // A request opens its entry when the bank on offer in its cycle is in range.
  logic [1:0] model_used_q;
  logic [1:0] expect_open;
  logic [1:0] expect_open_q;

  assign expect_open = (input_ctrl_sof_open && reg_ctx_bank_valid) ?
      (input_ctrl_sof_ctx ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      model_used_q  <= 2'b00;
      expect_open_q <= 2'b00;
    end else begin
      model_used_q  <= expect_open | (model_used_q & ~seq_ctrl_ctx_release);
      expect_open_q <= expect_open;
    end
  end

  // CONTENTS OF AN OPENED ENTRY
  // The bank and number of the request's cycle, and the time of the cycle before it.
  bly_frame_ctx_t latched;
  logic [TIME_W-1:0] time_q;

  always_ff @(posedge clk) time_q <= time_ns;

  assign latched = expected_entry(reg_ctx_bank, reg_ctx_frame_number, time_q);

  // START OF FRAME
  a_used :
  assert property (@(posedge clk) disable iff (!checking) ctx_reg_used == model_used_q)
  else $error("entry use differs from requests and releases");

  a_used_to_input :
  assert property (@(posedge clk) disable iff (!checking) ctrl_input_ctx_used == ctx_reg_used)
  else $error("input sees other entries in use than the registers");

  a_request_free :
  assert property (@(posedge clk) disable iff (!checking)
      input_ctrl_sof_open |-> !ctx_reg_used[input_ctrl_sof_ctx])
  else $error("start of frame requested an entry in use");

  a_open :
  assert property (@(posedge clk) disable iff (!checking) ctrl_seq_ctx_open == expect_open_q)
  else $error("opened entry differs from the request");

  a_open_one :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_seq_ctx_open[0] |-> !ctrl_seq_ctx_open[1])
  else $error("two entries opened in one cycle");

  a_busy :
  assert property (@(posedge clk) disable iff (!checking) core_ctrl_busy == (ctx_reg_used != 2'b00))
  else $error("busy differs from entry use");

  // ENTRIES
  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    a_free_after_release :
    assert property (@(posedge clk) disable iff (!checking)
        ctx_reg_used[entry] && !seq_ctrl_ctx_release[entry] |=> ctx_reg_used[entry])
    else $error("entry freed without a release");

    a_entry_stable :
    assert property (@(posedge clk) disable iff (!checking) ctx_reg_used[entry] |=> $stable(
        ctrl_all_frame_ctx[entry]
    ))
    else $error("entry changed while in use");

    a_entry_latched :
    assert property (@(posedge clk) disable iff (!checking)
        expect_open[entry] |=> ctrl_all_frame_ctx[entry] == $past(
        latched
    ))
    else $error("entry does not hold the bank, number and time of its start of frame");
  end

endmodule

bind bly_frame_ctx bly_frame_ctx_sva u_frame_ctx_sva (
    .clk                 (clk),
    .core_rst_n          (core_rst_n),
    .reg_ctx_bank        (reg_ctx_bank),
    .reg_ctx_bank_valid  (reg_ctx_bank_valid),
    .reg_ctx_frame_number(reg_ctx_frame_number),
    .input_ctrl_sof_open (input_ctrl_sof_open),
    .input_ctrl_sof_ctx  (input_ctrl_sof_ctx),
    .time_ns             (time_ns),
    .ctx_reg_used        (ctx_reg_used),
    .ctrl_input_ctx_used (ctrl_input_ctx_used),
    .seq_ctrl_ctx_release(seq_ctrl_ctx_release),
    .ctrl_seq_ctx_open   (ctrl_seq_ctx_open),
    .ctrl_all_frame_ctx  (ctrl_all_frame_ctx),
    .core_ctrl_busy      (core_ctrl_busy)
);
