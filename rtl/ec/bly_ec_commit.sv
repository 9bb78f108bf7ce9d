// Commit check of a CTU against the slice budget, and the fallback records that replace it.
module bly_ec_commit
  import bly_pkg::*;
  import bly_ec_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  bly_slot_t                           seq_recon_slot,
    input  logic           [     CTU_COL_W-1:0] frame_ctu_cols,
    input  logic           [       BPP16_W-1:0] frame_bpp16,
    input  logic                                frame_chroma_420,
    input  logic           [ GROUP_COUNT_W-1:0] grouper_commit_groups,
    input  logic                                grouper_commit_overflow,
    input  logic           [   BOUND_SUM_W-1:0] grouper_commit_bound_sum,
    input  logic           [        BITS_W-1:0] grouper_commit_bypass_bins,
    input  logic                                grouper_commit_done,
    input  logic           [   CTX_COUNT_W-1:0] binarizer_commit_ctx_bins,
    input  logic                                recon_ec_fallback_valid,
    input  bly_fallback_t                       recon_ec_fallback,
    input  logic                                code_rc_bits_valid,
    input  logic           [        BITS_W-1:0] code_rc_bits,
    output logic                                commit_slot_half,
    output logic                                commit_write_enable,
    output logic                                ec_recon_commit_valid,
    output bly_commit_t                         ec_recon_commit,
    output logic                                commit_buffer_wr_valid,
    output logic           [BIN_BUF_ADDR_W-1:0] commit_buffer_wr_addr,
    output ec_group_word_t                      commit_buffer_wr_word,
    output ec_handoff_t                         front_code_handoff
);

  localparam int FALLBACK_BITS = FALLBACK_OFFSETS * FALLBACK_OFFSET_BITS;  // 4:2:0 order
  localparam int FALLBACK_GROUPS_420 = 7;
  localparam int FALLBACK_GROUPS_400 = 5;
  localparam int MARGIN_COUNT = 3;
  localparam int PRODUCT_W = CTU_COL_W + BPP16_W;

  typedef logic signed [MARGIN_W-1:0] margin_t;

  logic [SLOT_COUNT_W-1:0] count;
  logic                    busy;
  logic                    slot_start;

  assign count      = seq_recon_slot.count;
  assign busy       = seq_recon_slot.busy;
  assign slot_start = seq_recon_slot.start && busy;

  // SLICE STATE
  // E, the exact bits of CTUs 0 .. k-2, takes the report of CTU k-2 at the start of CTU k.
  logic [BITS_W-1:0] exact_bits;
  logic [BITS_W-1:0] last_code_bits;
  logic [BITS_W-1:0] previous_bound;
  logic [CTU_COL_W-1:0] column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_code_bits <= '0;
    end else if (code_rc_bits_valid) begin
      last_code_bits <= code_rc_bits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exact_bits       <= '0;
      commit_slot_half <= 1'b0;
      column           <= '0;
    end else if (slot_start) begin
      commit_slot_half <= ~commit_slot_half;
      column           <= seq_recon_slot.token.col;
      if (seq_recon_slot.token.col < CTU_COL_W'(2)) exact_bits <= '0;
      else exact_bits <= exact_bits + last_code_bits;
    end
  end

  // MARGIN
  // Every term of the budget check but U(k) is known early in the slot, so the commit itself is
  // one compare.
  logic    [PRODUCT_W-1:0] budget_product;
  logic    [CTU_COL_W-1:0] columns_left;
  logic    [PRODUCT_W-1:0] reserve_product;
  margin_t                 margin;
  logic    [   BITS_W-1:0] fallback_cost;

  assign fallback_cost = frame_chroma_420 ? BITS_W'(FALLBACK_COST_420) : BITS_W'(FALLBACK_COST_400);

  always_ff @(posedge clk) begin
    if (busy && count == SLOT_COUNT_W'(1)) begin
      budget_product <= PRODUCT_W'(frame_bpp16) * PRODUCT_W'(frame_ctu_cols);
      columns_left   <= frame_ctu_cols - CTU_COL_W'(1) - column;
    end
    if (busy && count == SLOT_COUNT_W'(2)) begin
      reserve_product <= PRODUCT_W'(columns_left) * PRODUCT_W'(fallback_cost);
    end
    if (busy && count == SLOT_COUNT_W'(MARGIN_COUNT)) begin
      margin <= margin_t'({budget_product, 4'b0000}) - margin_t'(T_BITS) -
          margin_t'(reserve_product) - margin_t'(previous_bound) - margin_t'(exact_bits);
    end
  end

  // BOUND OF THE NORMAL CODING
  logic [BITS_W-1:0] normal_bound;
  logic              normal_ok;

  always_ff @(posedge clk) begin
    normal_bound <= BITS_W'((grouper_commit_bound_sum + BOUND_SUM_W'(15)) >> 4) +
        grouper_commit_bypass_bins + BITS_W'(1);
  end

  assign normal_ok = grouper_commit_done && !grouper_commit_overflow &&
      (grouper_commit_groups + GROUP_COUNT_W'(CODER_OVERHEAD) <= GROUP_COUNT_W'(C_MAX)) &&
      (binarizer_commit_ctx_bins <= CTX_COUNT_W'(CTX_BIN_LIMIT)) &&
      (margin_t'(normal_bound) <= margin);

  // COMMIT
  logic decide_now;
  logic fallback_q;
  logic [GROUP_COUNT_W-1:0] groups_q;

  assign decide_now = busy && (count == SLOT_COUNT_W'(COMMIT_COUNT - 1));
  assign commit_write_enable = busy && (count < SLOT_COUNT_W'(COMMIT_COUNT - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_recon_commit_valid <= 1'b0;
      ec_recon_commit       <= '0;
      previous_bound        <= '0;
      fallback_q            <= 1'b0;
      groups_q              <= '0;
    end else begin
      ec_recon_commit_valid <= decide_now;
      if (slot_start && seq_recon_slot.token.first_col) previous_bound <= '0;
      if (decide_now) begin
        fallback_q <= !normal_ok;
        ec_recon_commit.fallback <= !normal_ok;
        ec_recon_commit.bound <= normal_ok ? normal_bound : fallback_cost;
        ec_recon_commit.ctx_bins <= binarizer_commit_ctx_bins;
        ec_recon_commit.coder_cycles <= grouper_commit_groups + GROUP_COUNT_W'(CODER_OVERHEAD);
        previous_bound <= normal_ok ? normal_bound : fallback_cost;
        groups_q <= normal_ok ? grouper_commit_groups :
            frame_chroma_420 ? GROUP_COUNT_W'(FALLBACK_GROUPS_420) :
            GROUP_COUNT_W'(FALLBACK_GROUPS_400);
      end
    end
  end

  // FALLBACK RECORDS
  // The fallback flag and the offsets overwrite the start of the CTU's half after the commit, at
  // counts 433 and 434. The write port is registered because the word depends on the slot count
  // and the chroma format, which arrive on ports with most of the cycle spent.
  logic           [FALLBACK_BITS-1:0] fallback_bits;
  logic           [              1:0] word_index;
  logic                               fallback_writing;
  ec_group_word_t                     fallback_word;

  always_ff @(posedge clk) begin
    if (recon_ec_fallback_valid) begin
      for (int block = 0; block < FALLBACK_OFFSETS; block++) begin
        fallback_bits[FALLBACK_BITS-1-FALLBACK_OFFSET_BITS*block-:FALLBACK_OFFSET_BITS] <=
            recon_ec_fallback.offset[block][FALLBACK_OFFSET_BITS-1:0];
      end
    end
  end

  function automatic bly_bin_group_t fallback_record(input logic [2:0] index);
    bly_bin_group_t record;
    record = '0;
    if (index < 3'(groups_q)) begin
      record.bypass_bins  = fallback_bits[FALLBACK_BITS-1-8*index-:8];
      record.bypass_count = 4'd8;
      if (index == 3'd0) begin
        record.ctx_count  = 2'd1;
        record.ctx_bin[0] = 1'b1;
      end
      if (frame_chroma_420 && index == 3'(FALLBACK_GROUPS_420 - 1)) begin
        record.bypass_count = 4'd6;
        record.bypass_bins  = {fallback_bits[5:0], 2'b00};
      end
      if (!frame_chroma_420 && index == 3'(FALLBACK_GROUPS_400 - 1)) record.bypass_count = 4'd4;
    end
    return record;
  endfunction

  assign word_index = 2'(count - SLOT_COUNT_W'(COMMIT_COUNT));
  assign fallback_writing = fallback_q && busy && (count >= SLOT_COUNT_W'(COMMIT_COUNT)) &&
      (count < SLOT_COUNT_W'(COMMIT_COUNT) +
       SLOT_COUNT_W'((groups_q + GROUP_COUNT_W'(WORD_RECORDS - 1)) >> WORD_RECORDS_W));

  always_comb begin
    for (int record = 0; record < WORD_RECORDS; record++) begin
      fallback_word[record] = fallback_record(3'({word_index, 2'(record)}));
    end
  end

  // BIN BUFFER WRITE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_buffer_wr_valid <= 1'b0;
    end else begin
      commit_buffer_wr_valid <= fallback_writing;
    end
  end

  always_ff @(posedge clk) begin
    if (fallback_writing) begin
      commit_buffer_wr_addr <= {commit_slot_half, (BIN_BUF_ADDR_W - 1)'(word_index)};
      commit_buffer_wr_word <= fallback_word;
    end
  end

  // HANDOFF TO THE CODE SLOT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_code_handoff <= '0;
    end else if (busy && count == SLOT_COUNT_W'(SLOT_CYCLES - 1)) begin
      front_code_handoff.half   <= commit_slot_half;
      front_code_handoff.groups <= groups_q;
    end
  end

endmodule
