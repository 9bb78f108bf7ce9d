// Start-of-frame decision of the input unit and its registered request to the frame contexts.
module bly_input_sof (
    input logic clk,
    input logic rst_n,
    input logic rst_warn_next,

    // BEAT AT THE PORT
    input logic ctrl_core_enable,
    input logic luma_port_first_accept,

    // FRAME CONTEXTS AND REGISTERS
    input  logic [1:0] ctrl_input_ctx_used,
    input  logic       reg_input_bank_valid,
    output logic       input_ctrl_sof_numbered,
    output logic       input_ctrl_sof_open,      // numbered and an entry is free for it
    output logic       input_ctrl_sof_ctx,

    // OUTCOME IN STAGE S1
    output logic sof_grant_s1,
    output logic sof_config_error_s1,
    output logic sof_no_free_s1
);

  logic [1:0] entry_taken;
  logic       entry_free;
  logic       free_index;
  logic       numbered;

  // OUTCOME
  // The request of the previous cycle meets the bank's range check of this cycle, which is the
  // check of the bank that the registers and the frame contexts take at the end of it.
  assign sof_grant_s1        = input_ctrl_sof_open & reg_input_bank_valid;
  assign sof_config_error_s1 = input_ctrl_sof_open & ~reg_input_bank_valid;
  assign sof_no_free_s1      = input_ctrl_sof_numbered & ~input_ctrl_sof_open;

  // REQUEST
  // An entry granted in s1 is written at the end of this cycle, so the used flags do not show it
  // yet. A start of frame whose next cycle is the core reset warning is not numbered, because the
  // registers would see its request in the warning cycle.
  assign entry_taken         = ctrl_input_ctx_used | ({1'b0, sof_grant_s1} << input_ctrl_sof_ctx);
  assign entry_free          = (entry_taken != 2'b11);
  assign free_index          = entry_taken[0];
  assign numbered            = luma_port_first_accept & ctrl_core_enable & ~rst_warn_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_ctrl_sof_numbered <= 1'b0;
      input_ctrl_sof_open     <= 1'b0;
      input_ctrl_sof_ctx      <= 1'b0;
    end else begin
      input_ctrl_sof_numbered <= numbered;
      input_ctrl_sof_open     <= numbered & entry_free;
      if (numbered) input_ctrl_sof_ctx <= free_index;
    end
  end

endmodule
