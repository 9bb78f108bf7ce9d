// Unit testbench of the line store with stage slots of consecutive rows out of phase.
module bly_line_store_tb;
  import bly_pkg::*;

  parameter int MAX_WIDTH = 3840;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int STAGE_SEARCH = 1;
  localparam int STAGE_DECIDE = 2;
  localparam int STAGE_RECON = 3;
  localparam int BOTTOM_COUNT = 440;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("BLY_UNIT FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // DUT
  bly_slot_t                   slot                          [4];
  bly_above_t                  above                         [4];
  logic                        recon_nbr_bottom_valid = 1'b0;
  logic        [CTU_COL_W-1:0] recon_nbr_bottom_col = '0;
  bly_bottom_t                 recon_nbr_bottom = '0;

  initial for (int stage = 0; stage < 4; stage++) slot[stage] = '0;

  bly_line_store #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rst_warn              (1'b0),
      .seq_search_slot       (slot[STAGE_SEARCH]),
      .seq_decide_slot       (slot[STAGE_DECIDE]),
      .seq_recon_slot        (slot[STAGE_RECON]),
      .nbr_search_above      (above[STAGE_SEARCH]),
      .nbr_decide_above      (above[STAGE_DECIDE]),
      .nbr_recon_above       (above[STAGE_RECON]),
      .recon_nbr_bottom_valid(recon_nbr_bottom_valid),
      .recon_nbr_bottom_col  (recon_nbr_bottom_col),
      .recon_nbr_bottom      (recon_nbr_bottom)
  );

  // REFERENCE
  // Bottom rows are a hash of frame, row, column and position, so the expected row above
  // needs no stored picture.
  function automatic bly_sample_t bottom_sample(int frame, int row, int col, int index);
    int unsigned value;
    value = (frame * 7919 + row * 104729 + col * 1299709 + index * 15485863) ^ 32'h5bd1e995;
    value = value ^ (value >> 13);
    value = value * 32'h2c1b3c6d;
    return bly_sample_t'(value >> 7);
  endfunction

  function automatic bly_bottom_t bottom_of(int frame, int row, int col);
    bly_bottom_t bottom;
    for (int i = 0; i < CTU_SIZE; i++) bottom.luma[i] = bottom_sample(frame, row, col, i);
    for (int i = 0; i < CTU_CHROMA_SIZE; i++) begin
      bottom.cb[i] = bottom_sample(frame, row, col, 16 + i);
      bottom.cr[i] = bottom_sample(frame, row, col, 24 + i);
    end
    return bottom;
  endfunction

  function automatic bly_above_t expected_above(int frame, int row, int col, int cols,
                                                bit available);
    bly_above_t  result;
    bly_bottom_t word;
    result = '0;
    if (!available) return result;
    for (int part = 0; part < 3; part++) begin
      int source;
      source = col + part - 1;
      if (source < 0 || source >= cols) continue;
      word = bottom_of(frame, row - 1, source);
      result.luma[part*CTU_SIZE+:CTU_SIZE] = word.luma;
      result.cb[part*CTU_CHROMA_SIZE+:CTU_CHROMA_SIZE] = word.cb;
      result.cr[part*CTU_CHROMA_SIZE+:CTU_CHROMA_SIZE] = word.cr;
    end
    return result;
  endfunction

  // SCHEDULE
  int     frame_cols     [$];
  int     frame_rows     [$];
  bit     frame_inter_row[$];
  longint frame_start    [$];
  int     row_delta      [$];
  int     errors = 0;
  int     checks = 0;

  task automatic run_stage(input int stage);
    for (int frame = 0; frame < frame_cols.size(); frame++) begin
      longint start;
      int     period;
      period = (frame_cols[frame] > R_MIN) ? frame_cols[frame] : R_MIN;
      start  = frame_start[frame];
      for (int row = 0; row < frame_rows[frame]; row++) begin
        while (cycle < start + longint'(stage) * SLOT_CYCLES) @(negedge clk);
        for (int col = 0; col < frame_cols[frame]; col++) begin
          bit available;
          available = frame_inter_row[frame] && row > 0;
          for (int count = 0; count < SLOT_CYCLES; count++) begin
            slot[stage].start                 = (count == 0);
            slot[stage].busy                  = 1'b1;
            slot[stage].count                 = SLOT_COUNT_W'(count);
            slot[stage].token                 = '0;
            slot[stage].token.ctx             = 1'(frame);
            slot[stage].token.row             = CTU_ROW_W'(row);
            slot[stage].token.col             = CTU_COL_W'(col);
            slot[stage].token.first_col       = (col == 0);
            slot[stage].token.last_col        = (col == frame_cols[frame] - 1);
            slot[stage].token.first_row       = (row == 0);
            slot[stage].token.last_row        = (row == frame_rows[frame] - 1);
            slot[stage].token.above_available = available;
            slot[stage].token.left_available  = (col > 0);
            if (stage == STAGE_RECON) begin
              recon_nbr_bottom_valid = (count == BOTTOM_COUNT);
              recon_nbr_bottom_col   = CTU_COL_W'(col);
              recon_nbr_bottom       = bottom_of(frame, row, col);
            end
            if (count == NBR_READY_COUNT || count == SLOT_CYCLES - 1) begin
              bly_above_t want;
              want = expected_above(frame, row, col, frame_cols[frame], available);
              checks++;
              if (above[stage] !== want) begin
                errors++;
                if (errors < 10) begin
                  $display("ERROR stage %0d frame %0d row %0d col %0d count %0d", stage, frame,
                           row, col, count);
                end
              end
            end
            @(negedge clk);
          end
        end
        slot[stage] = '0;
        if (stage == STAGE_RECON) recon_nbr_bottom_valid = 1'b0;
        start = start + longint'(period) * SLOT_CYCLES + longint'(row_delta[row%5]);
      end
    end
  endtask

  // MAIN
  initial begin
    longint start;
    row_delta = '{0, 160, 1, 447, 311};
    frame_cols = '{4, 9, 7, MAX_WIDTH / CTU_SIZE, 5};
    frame_rows = '{4, 3, 3, 3, 2};
    frame_inter_row = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b1};

    // Frames follow each other with the least gap that keeps their slots apart.
    start = 100;
    for (int frame = 0; frame < frame_cols.size(); frame++) begin
      int period;
      period = (frame_cols[frame] > R_MIN) ? frame_cols[frame] : R_MIN;
      frame_start.push_back(start);
      for (int row = 0; row < frame_rows[frame]; row++) begin
        start = start + longint'(period) * SLOT_CYCLES + longint'(row_delta[row%5]);
      end
      start = start + 4 * SLOT_CYCLES;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fork
      run_stage(STAGE_SEARCH);
      run_stage(STAGE_DECIDE);
      run_stage(STAGE_RECON);
    join
    repeat (10) @(negedge clk);

    if (errors == 0 && checks > 0) begin
      $display("BLY_UNIT PASS %0d checks", checks);
      $finish;
    end else begin
      $display("BLY_UNIT FAIL %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
