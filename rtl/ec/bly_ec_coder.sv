// Code stage: bin buffer, binary arithmetic coder and payload packer.
module bly_ec_coder
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic core_rst_warn,
    input bly_slot_t seq_code_slot,
    input ec_handoff_t front_code_handoff,  // valid at code count 0
    input logic front_code_wr_valid,
    input logic [BIN_BUF_ADDR_W-1:0] front_code_wr_addr,
    input ec_group_word_t front_code_wr_word,
    input bly_ctx_states_t store_code_states,
    output logic code_rc_bits_valid,
    output logic [BITS_W-1:0] code_rc_bits,
    output logic code_slice_wr_valid,
    output logic code_slice_wr_half,
    output logic [CODE_WORD_ADDR_W-1:0] code_slice_wr_addr,
    output logic [SLICE_BEAT_W-1:0] code_slice_wr_data,
    output logic code_slot_done,
    output logic [CODE_PAYLOAD_BYTES_W-1:0] code_slot_payload_bytes
);

  localparam int LOW_SUM_W = RANGE_W + 1 + 2 * 8 + 8 + 1;
  localparam int PRODUCT_W = RANGE_W + 8;

  typedef logic [RANGE_W-1:0] range_t;

  // Renormalization shift of a subrange below 256.
  function automatic logic [3:0] renorm_shift(input range_t subrange);
    logic [3:0] shift;
    shift = 4'd8;
    for (int bit_index = 0; bit_index < RANGE_W; bit_index++) begin
      if (subrange[bit_index]) shift = 4'(RANGE_W - 1 - bit_index);
    end
    return shift;
  endfunction

  // SLOT CONTROL
  logic                     slot_start;
  logic                     slot_first;
  logic                     slot_last;
  logic                     slot_half;
  logic [GROUP_COUNT_W-1:0] slot_groups;
  logic [GROUP_COUNT_W-1:0] read_index;
  logic                     reading;

  assign slot_start = seq_code_slot.start && seq_code_slot.busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_first  <= 1'b0;
      slot_last   <= 1'b0;
      slot_half   <= 1'b0;
      slot_groups <= '0;
      read_index  <= '0;
      reading     <= 1'b0;
    end else if (slot_start) begin
      slot_first  <= seq_code_slot.token.first_col;
      slot_last   <= seq_code_slot.token.last_col;
      slot_half   <= front_code_handoff.half;
      slot_groups <= front_code_handoff.groups;
      read_index  <= '0;
      reading     <= (front_code_handoff.groups != '0);
    end else if (reading) begin
      read_index <= read_index + GROUP_COUNT_W'(1);
      if (read_index + GROUP_COUNT_W'(1) == slot_groups) reading <= 1'b0;
    end
  end

  // BIN BUFFER
  // A word holds four records, so every word is read in four successive cycles.
  ec_group_word_t read_word;

  bly_sram_1r1w #(
      .DEPTH(BIN_BUF_DEPTH),
      .WIDTH(BIN_WORD_W)
  ) u_bin_buffer (
      .clk          (clk),
      .rst_warn     (core_rst_warn),
      .read_enable  (reading),
      .read_address ({slot_half, read_index[BIN_BUF_ADDR_W-2+WORD_RECORDS_W:WORD_RECORDS_W]}),
      .read_data    (read_word),
      .write_enable (front_code_wr_valid),
      .write_address(front_code_wr_addr),
      .write_data   (front_code_wr_word)
  );

  // RECORD STAGE
  logic                      valid_s1;
  logic [WORD_RECORDS_W-1:0] record_s1;
  logic                      first_s1;
  logic                      last_s1;
  logic                      slice_start_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1       <= 1'b0;
      record_s1      <= '0;
      first_s1       <= 1'b0;
      last_s1        <= 1'b0;
      slice_start_s1 <= 1'b0;
    end else begin
      valid_s1       <= reading;
      record_s1      <= read_index[WORD_RECORDS_W-1:0];
      first_s1       <= reading && (read_index == '0);
      last_s1        <= reading && (read_index + GROUP_COUNT_W'(1) == slot_groups);
      slice_start_s1 <= reading && (read_index == '0) && slot_first;
    end
  end

  // STATE LOOKUP
  bly_bin_group_t                 group_s1;
  logic                           valid_s2;
  logic                           first_s2;
  logic                           last_s2;
  logic                           slice_start_s2;
  logic           [1:0]           bin_valid_s2;
  logic           [1:0]           bin_lps_s2;
  logic           [1:0][3:0][7:0] rlps_row_s2;
  logic           [3:0]           bypass_count_s2;
  logic           [7:0]           bypass_bins_s2;

  assign group_s1 = read_word[record_s1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2       <= 1'b0;
      first_s2       <= 1'b0;
      last_s2        <= 1'b0;
      slice_start_s2 <= 1'b0;
    end else begin
      valid_s2       <= valid_s1;
      first_s2       <= first_s1;
      last_s2        <= last_s1;
      slice_start_s2 <= slice_start_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int bin = 0; bin < 2; bin++) begin
        logic [CTX_STATE_W-1:0] state;
        state = store_code_states[group_s1.ctx_id[bin]];
        bin_valid_s2[bin] <= (group_s1.ctx_count > 2'(bin));
        bin_lps_s2[bin]   <= group_s1.ctx_bin[bin] ^ state_mps(state);
        for (int quarter = 0; quarter < 4; quarter++) begin
          rlps_row_s2[bin][quarter] <= RLPS[lps_index(state)][quarter];
        end
      end
      bypass_count_s2 <= group_s1.bypass_count;
      bypass_bins_s2  <= group_s1.bypass_bins;
    end
  end

  // RANGE RECURRENCE
  range_t            range_q;
  range_t            range_in;
  range_t            range_mid;
  range_t            range_out;
  logic   [1:0][3:0] shift_step;
  range_t [1:0]      add_step;
  logic              valid_s3;
  logic              first_s3;
  logic              last_s3;
  logic              slice_start_s3;
  logic   [3:0]      shift0_s3;
  logic   [3:0]      shift1_s3;
  range_t            add0_s3;
  range_t            add1_s3;
  range_t            range_s3;
  logic   [3:0]      bypass_count_s3;
  logic   [7:0]      bypass_value_s3;

  assign range_in = slice_start_s2 ? range_t'(RANGE_START) : range_q;

  // One context-coded bin: subrange, low increment and renormalization.
  function automatic void code_bin(input range_t range, input logic valid, input logic lps,
                                   input logic [3:0][7:0] row, output range_t range_next,
                                   output range_t add, output logic [3:0] shift);
    range_t lps_range;
    range_t mps_range;
    range_t subrange;
    lps_range = range_t'(row[range[7:6]]);
    mps_range = range - lps_range;
    subrange = lps ? lps_range : mps_range;
    add = (valid && lps) ? mps_range : '0;
    shift = valid ? renorm_shift(subrange) : 4'd0;
    range_next = valid ? range_t'(subrange << shift) : range;
  endfunction

  always_comb begin
    code_bin(range_in, bin_valid_s2[0], bin_lps_s2[0], rlps_row_s2[0], range_mid, add_step[0],
             shift_step[0]);
    code_bin(range_mid, bin_valid_s2[1], bin_lps_s2[1], rlps_row_s2[1], range_out, add_step[1],
             shift_step[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_q        <= range_t'(RANGE_START);
      valid_s3       <= 1'b0;
      first_s3       <= 1'b0;
      last_s3        <= 1'b0;
      slice_start_s3 <= 1'b0;
    end else begin
      if (valid_s2) range_q <= range_out;
      valid_s3       <= valid_s2;
      first_s3       <= first_s2;
      last_s3        <= last_s2;
      slice_start_s3 <= slice_start_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      shift0_s3       <= shift_step[0];
      shift1_s3       <= shift_step[1];
      add0_s3         <= add_step[0];
      add1_s3         <= add_step[1];
      range_s3        <= range_out;
      bypass_count_s3 <= bypass_count_s2;
      bypass_value_s3 <= bypass_bins_s2 >> (4'd8 - bypass_count_s2);
    end
  end

  // BYPASS PRODUCT
  logic                   valid_s4;
  logic                   first_s4;
  logic                   last_s4;
  logic                   slice_start_s4;
  logic   [          3:0] shift0_s4;
  logic   [          3:0] shift1_s4;
  range_t                 add0_s4;
  range_t                 add1_s4;
  logic   [          3:0] bypass_count_s4;
  logic   [PRODUCT_W-1:0] product_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4       <= 1'b0;
      first_s4       <= 1'b0;
      last_s4        <= 1'b0;
      slice_start_s4 <= 1'b0;
    end else begin
      valid_s4       <= valid_s3;
      first_s4       <= first_s3;
      last_s4        <= last_s3;
      slice_start_s4 <= slice_start_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      shift0_s4       <= shift0_s3;
      shift1_s4       <= shift1_s3;
      add0_s4         <= add0_s3;
      add1_s4         <= add1_s3;
      bypass_count_s4 <= bypass_count_s3;
      product_s4      <= PRODUCT_W'(range_s3) * PRODUCT_W'(bypass_value_s3);
    end
  end

  // LOW RECURRENCE
  // Only the nine bits below the output point are kept; the rest leaves as the cycle's bits and
  // a carry into bits already sent.
  range_t                    low_q;
  range_t                    low_in;
  logic   [   LOW_SUM_W-1:0] low_sum;
  logic   [     SHIFT_W-1:0] cycle_shift;
  logic   [MAX_CYCLE_BITS:0] cycle_out;

  assign low_in      = slice_start_s4 ? '0 : low_q;
  assign cycle_shift = SHIFT_W'(shift0_s4) + SHIFT_W'(shift1_s4) + SHIFT_W'(bypass_count_s4);

  always_comb begin
    low_sum = LOW_SUM_W'(low_in) + LOW_SUM_W'(add0_s4);
    low_sum = (low_sum << shift0_s4) + LOW_SUM_W'(add1_s4);
    low_sum = (low_sum << (SHIFT_W'(shift1_s4) + SHIFT_W'(bypass_count_s4))) + LOW_SUM_W'(product_s4);
    cycle_out = (MAX_CYCLE_BITS + 1)'(low_sum >> RANGE_W);
  end

  // TERMINATION
  // The last CTU of a slice adds 255 to low: its carry and one more bit close the payload.
  logic                      terminate;
  logic [         RANGE_W:0] final_sum;
  logic                      packer_valid;
  logic                      packer_carry;
  logic [       SHIFT_W-1:0] packer_count;
  logic [MAX_CYCLE_BITS-1:0] packer_bits;
  logic                      packer_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q     <= '0;
      terminate <= 1'b0;
    end else begin
      if (valid_s4) low_q <= low_sum[RANGE_W-1:0];
      terminate <= valid_s4 && last_s4 && slot_last;
    end
  end

  assign final_sum = (RANGE_W + 1)'(low_q) + (RANGE_W + 1)'(255);

  always_comb begin
    packer_valid = valid_s4 || terminate;
    packer_final = terminate;
    if (terminate) begin
      packer_carry = final_sum[RANGE_W];
      packer_count = SHIFT_W'(1);
      packer_bits  = {final_sum[RANGE_W-1], (MAX_CYCLE_BITS - 1)'(0)};
    end else begin
      packer_carry = cycle_out[cycle_shift];
      packer_count = cycle_shift;
      packer_bits  = MAX_CYCLE_BITS'(cycle_out << (SHIFT_W'(MAX_CYCLE_BITS) - cycle_shift));
    end
  end

  // Inputs reach the packer one cycle after its start pulse, which clears its pending bits.
  logic                      packer_start;
  logic                      packer_valid_q;
  logic                      packer_carry_q;
  logic [       SHIFT_W-1:0] packer_count_q;
  logic [MAX_CYCLE_BITS-1:0] packer_bits_q;
  logic                      packer_final_q;

  assign packer_start = slice_start_s4 && valid_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packer_valid_q <= 1'b0;
      packer_final_q <= 1'b0;
    end else begin
      packer_valid_q <= packer_valid;
      packer_final_q <= packer_final;
    end
  end

  always_ff @(posedge clk) begin
    if (packer_valid) begin
      packer_carry_q <= packer_carry;
      packer_count_q <= packer_count;
      packer_bits_q  <= packer_bits;
    end
  end

  // EXACT BITS OF THE CTU
  logic [BITS_W-1:0] ctu_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctu_bits           <= '0;
      code_rc_bits_valid <= 1'b0;
      code_rc_bits       <= '0;
    end else begin
      code_rc_bits_valid <= valid_s4 && last_s4;
      if (valid_s4) begin
        if (first_s4) ctu_bits <= BITS_W'(cycle_shift);
        else ctu_bits <= ctu_bits + BITS_W'(cycle_shift);
      end
      if (valid_s4 && last_s4) begin
        code_rc_bits <= first_s4 ? BITS_W'(cycle_shift) : ctu_bits + BITS_W'(cycle_shift);
      end
    end
  end

  // PACKER
  bly_ec_packer u_packer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .coder_packer_start     (packer_start),
      .coder_packer_valid     (packer_valid_q),
      .coder_packer_carry     (packer_carry_q),
      .coder_packer_count     (packer_count_q),
      .coder_packer_bits      (packer_bits_q),
      .coder_packer_final     (packer_final_q),
      .code_slice_wr_valid    (code_slice_wr_valid),
      .code_slice_wr_half     (code_slice_wr_half),
      .code_slice_wr_addr     (code_slice_wr_addr),
      .code_slice_wr_data     (code_slice_wr_data),
      .code_slot_done         (code_slot_done),
      .code_slot_payload_bytes(code_slot_payload_bytes)
  );

endmodule
