// Slot counter of one pipeline stage.
module bly_seq_slot
  import bly_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       load,
    input  bly_token_t load_token,
    output bly_slot_t  slot,
    output logic       handoff
);

  localparam logic [SLOT_COUNT_W-1:0] LAST_COUNT = SLOT_COUNT_W'(SLOT_CYCLES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= '0;
    end else if (load) begin
      slot.start <= 1'b1;
      slot.busy  <= 1'b1;
      slot.count <= '0;
      slot.token <= load_token;
    end else begin
      slot.start <= 1'b0;
      if (slot.busy) begin
        slot.busy  <= (slot.count != LAST_COUNT);
        slot.count <= (slot.count == LAST_COUNT) ? '0 : slot.count + SLOT_COUNT_W'(1);
      end
    end
  end

  assign handoff = slot.busy && (slot.count == LAST_COUNT);

endmodule
