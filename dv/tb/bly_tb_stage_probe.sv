module bly_tb_stage_probe
  import bly_pkg::*;
  import bly_tb_pkg::*;
#(
    parameter string NAME = "stage"
) (
    input logic      clk,
    input logic      rst_n,
    input bly_slot_t slot
);

  int unsigned busy_run = 0;
  int unsigned slots = 0;
  int unsigned shortest = 0;
  int unsigned longest = 0;
  int unsigned bad_slots = 0;
  logic        busy_previous = 0;
  int unsigned idle_run = 0;
  int unsigned idle_slots = 0;  // whole slots without a token inside a row period

  // A slot is the run of busy cycles that follows a start pulse and must be exactly 448 long.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_run = 0;
      busy_previous = 0;
      idle_run = 0;
    end else begin
      if (slot.start && busy_run != 0) close_slot();
      if (slot.busy && idle_run != 0) begin
        if (slots != 0 && idle_run < R_MIN * SLOT_CYCLES) idle_slots += idle_run / SLOT_CYCLES;
        idle_run = 0;
      end
      if (!slot.busy) idle_run++;
      if (slot.busy) busy_run++;
      else if (busy_previous) close_slot();
      if (slot.busy && slot.count != SLOT_COUNT_W'(busy_run - 1)) begin
        report_error($sformatf(
                     "%s: count %0d in cycle %0d of its slot", NAME, slot.count, busy_run - 1));
      end
      busy_previous = slot.busy;
    end
  end

  function automatic void close_slot();
    slots++;
    if (slots == 1 || busy_run < shortest) shortest = busy_run;
    if (busy_run > longest) longest = busy_run;
    if (busy_run != SLOT_CYCLES) begin
      bad_slots++;
      report_error($sformatf("%s: slot of %0d cycles", NAME, busy_run));
    end
    busy_run = 0;
  endfunction

  function automatic void print();
    $display(
        "BLY_TB MEASURE cycles per CTU in %-7s: %0d slots, shortest %0d, longest %0d, %0d slots without a token",
        NAME, slots, shortest, longest, idle_slots);
  endfunction

endmodule
