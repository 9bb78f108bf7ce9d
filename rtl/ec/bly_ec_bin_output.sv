// Bin output of the binarizer: bypass accumulator and the unit handed to the grouper.
module bly_ec_bin_output
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_bin_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic sequencer_output_ctx_valid,
    input logic [3:0] sequencer_output_ctx_count,
    input logic [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] sequencer_output_ctx_id,
    input logic [UNIT_CTX_BINS-1:0] sequencer_output_ctx_bin,
    input logic [1:0] sequencer_output_push_count,
    input code_t [1:0] sequencer_output_push_code,
    input logic sequencer_output_list_push,  // a push inside a list
    input logic sequencer_output_list_final,
    output logic output_sequencer_empty,
    output logic output_sequencer_room,
    output logic output_sequencer_list_owned,
    output logic binarizer_grouper_valid,
    output ec_unit_t binarizer_grouper_unit
);

  localparam int ACC_COUNT_W = $clog2(BYPASS_ACC_W + 1);
  localparam int PUSH_LIMIT = BYPASS_ACC_W - 2 * CODE_W;

  logic [BYPASS_ACC_W-1:0] acc;
  logic [ ACC_COUNT_W-1:0] acc_count;
  logic                    acc_mine;  // the accumulator holds bits after the list
  logic [             4:0] drain_count;
  logic                    drain_enable;

  // DRAIN
  // Bypass bits wait in the accumulator, and a context-coded bin may leave only once it is empty,
  // so the stream keeps the syntax order.
  assign output_sequencer_empty = (acc_count == '0);
  assign output_sequencer_room = (acc_count <= ACC_COUNT_W'(PUSH_LIMIT));
  assign output_sequencer_list_owned = acc_mine;
  assign drain_enable = !output_sequencer_empty && (!acc_mine || sequencer_output_list_final);
  assign drain_count = !drain_enable ? 5'd0 :
      (acc_count > ACC_COUNT_W'(UNIT_BYPASS_BINS)) ? 5'(UNIT_BYPASS_BINS) : 5'(acc_count);

  // BYPASS ACCUMULATOR
  // The accumulator is cleared in every cycle outside the binarizer's window, count 0 included,
  // rather than by the slot start. The slot start comes from a port late in the cycle, and as a
  // clear it would reach every bit of the shift network behind it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc       <= '0;
      acc_count <= '0;
    end else if (!active) begin
      acc       <= '0;
      acc_count <= '0;
    end else begin
      logic [BYPASS_ACC_W-1:0] drained;
      logic [ ACC_COUNT_W-1:0] left;
      drained = acc << drain_count;
      left    = acc_count - ACC_COUNT_W'(drain_count);
      for (int slot = 0; slot < 2; slot++) begin
        if (2'(slot) < sequencer_output_push_count) begin
          drained = drained | (BYPASS_ACC_W'({sequencer_output_push_code[slot].bits,
                                              (BYPASS_ACC_W - CODE_W)'(0)}) >> left);
          left = left + ACC_COUNT_W'(sequencer_output_push_code[slot].length);
        end
      end
      acc       <= drained;
      acc_count <= left;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_mine <= 1'b0;
    end else if (!active) begin
      acc_mine <= 1'b0;
    end else begin
      if (sequencer_output_list_final) acc_mine <= 1'b0;
      else if (sequencer_output_list_push) acc_mine <= 1'b1;
    end
  end

  // OUTPUT UNIT
  always_comb begin
    binarizer_grouper_unit = '0;
    binarizer_grouper_valid = active && (sequencer_output_ctx_valid || drain_enable);
    binarizer_grouper_unit.bypass_count = drain_count;
    binarizer_grouper_unit.bypass_bins = acc[BYPASS_ACC_W-1-:UNIT_BYPASS_BINS] &
        ~({UNIT_BYPASS_BINS{1'b1}} >> drain_count);
    if (sequencer_output_ctx_valid) begin
      binarizer_grouper_unit.ctx_count = sequencer_output_ctx_count;
      binarizer_grouper_unit.ctx_id    = sequencer_output_ctx_id;
      binarizer_grouper_unit.ctx_bin   = sequencer_output_ctx_bin;
    end
  end

endmodule
