// Range check of a configuration bank, four pipeline stages deep.
module bly_cfg_check
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
#(
    parameter int MAX_WIDTH = MAX_WIDTH_LIMIT
) (
    input  logic          clk,
    input  logic          rst_n,
    // The tool flags and chroma format have no range to check.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bly_cfg_bank_t bank,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          bank_valid  // for the bank as it stood four cycles earlier
);

  localparam int COLS_W = CTU_COL_W + 1;
  localparam int PRODUCT_W = BPP16_W + COLS_W;  // bpp16 x W
  localparam logic [COLS_W-1:0] MIN_SLOTS = COLS_W'(R_MIN);
  localparam logic [SLOT_TIME_W-1:0] READY_DELAY = SLOT_TIME_W'(D_READY);

  // STAGE 1: FIELD LIMITS
  logic                basic_ok_s1;
  logic [  COLS_W-1:0] cols_s1;
  logic [ BPP16_W-1:0] bpp16_s1;
  logic [OFFSET_W-1:0] offset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basic_ok_s1 <= 1'b0;
      cols_s1     <= '0;
      bpp16_s1    <= '0;
      offset_s1   <= '0;
    end else begin
      basic_ok_s1 <= (bank.width >= PIXEL_W'(MIN_WIDTH)) && (bank.width <= PIXEL_W'(MAX_WIDTH))
          && !bank.width[0] && (bank.height >= PIXEL_W'(CTU_SIZE))
          && (bank.height <= PIXEL_W'(MAX_HEIGHT)) && !bank.height[0]
          && (bank.depth inside {DEPTH_8, DEPTH_10, DEPTH_12})
          && (bank.bpp16 >= BPP16_W'(BPP16_MIN)) && (bank.bpp16 <= BPP16_W'(BPP16_MAX))
          && (bank.base_qp <= qp_max(
          bank.depth
      ));
      cols_s1 <= ctu_count(bank.width);
      bpp16_s1 <= bank.bpp16;
      offset_s1 <= bank.slot_offset;
    end
  end

  // STAGE 2: PERIOD, MINIMUM OFFSET, BUDGET PRODUCT
  logic                   basic_ok_s2;
  logic [SLOT_TIME_W-1:0] period_s2;
  logic [SLOT_TIME_W-1:0] offset_min_s2;
  logic [  PRODUCT_W-1:0] product_s2;
  logic [   OFFSET_W-1:0] offset_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basic_ok_s2   <= 1'b0;
      period_s2     <= '0;
      offset_min_s2 <= '0;
      product_s2    <= '0;
      offset_s2     <= '0;
    end else begin
      basic_ok_s2   <= basic_ok_s1;
      period_s2     <= slot_cycles((cols_s1 > MIN_SLOTS) ? cols_s1 : MIN_SLOTS);
      offset_min_s2 <= slot_cycles(cols_s1 + COLS_W'(NUM_STAGES - 1)) + SLOT_TIME_W'(T_FLUSH);
      product_s2    <= PRODUCT_W'(bpp16_s1) * PRODUCT_W'(cols_s1);
      offset_s2     <= offset_s1;
    end
  end

  // STAGE 3: SLOT BEATS AND LOWER BOUND
  logic                   lower_ok_s3;
  logic [SLOT_TIME_W-1:0] upper_limit_s3;
  logic [SLOT_TIME_W-1:0] slot_beats_s3;
  logic [   OFFSET_W-1:0] offset_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lower_ok_s3    <= 1'b0;
      upper_limit_s3 <= '0;
      slot_beats_s3  <= '0;
      offset_s3      <= '0;
    end else begin
      lower_ok_s3 <= basic_ok_s2 && (SLOT_TIME_W'(offset_s2) >= offset_min_s2);
      upper_limit_s3 <= (period_s2 << 1) - READY_DELAY;
      slot_beats_s3 <= SLOT_TIME_W'(slot_beat_count(product_s2));
      offset_s3 <= offset_s2;
    end
  end

  // STAGE 4: UPPER BOUND
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid <= 1'b0;
    end else begin
      bank_valid <= lower_ok_s3 && (SLOT_TIME_W'(offset_s3) + slot_beats_s3 <= upper_limit_s3);
    end
  end

endmodule
