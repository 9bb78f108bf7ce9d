// Candidate lists of the predictor lane and the MIP lane, merged into one list per block.
module bly_search_lists
  import bly_pkg::*;
  import bly_search_pkg::*;
  import bly_tools_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // Only the count and busy flag of the slot are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t             stage_lists_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [QP_W-1:0] stage_lists_qp,
    input logic                  stage_lists_chroma_420,

    // Hadamard results, lane 0 from the predictor lane and lane 1 from the MIP lane
    input logic            [1:0]                        satd_lists_valid,
    input bly_search_job_t [1:0]                        satd_lists_job,
    input logic            [1:0][3:0][      SATD_W-1:0] satd_lists_sum,

    // best angles, one cycle after the read; predictor i reads bank i or block 20
    input  logic [3:0]                       lane_lists_angle_read,
    input  logic [3:0][    BLOCK_ID_W-1:0]   lane_lists_angle_block,
    output logic [3:0][SEARCH_ANGLE_W-1:0]   lists_lane_angle,

    output logic                                   lists_stage_valid,
    output logic             [     BLOCK_ID_W-1:0] lists_stage_block,
    output bly_cand_list_t                         lists_stage_list,
    output bly_chroma_mode_e [CANDS_PER_BLOCK-1:0] lists_stage_chroma
);

  localparam int LANES_IN = 2;
  localparam int BANKS = 4;
  localparam int BANK_WORDS = QUADRANTS + 1;
  localparam int BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int BITS_COST_W = 16;
  localparam int NORM_W = SATD_W + 2;
  localparam int LIST_W = $bits(bly_cand_list_t);
  localparam int CHROMA_MODES = 4;
  localparam int READOUT_COUNT = CAND_WRITE_COUNT - 3;
  localparam int CHROMA_SORT_COUNT = 240;
  localparam int LAMBDA_W = bly_search_pkg::SEARCH_LAMBDA_W;
  localparam int PRODUCT_W = LAMBDA_W + 3;

  typedef enum logic [1:0] {
    BITS_2 = 2'd0,
    BITS_3 = 2'd1,
    BITS_5 = 2'd2,
    BITS_6 = 2'd3
  } bits_e;

  logic [SLOT_COUNT_W-1:0] count;
  logic active;

  assign count  = stage_lists_slot.count;
  assign active = stage_lists_slot.busy;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic at_count(input int value);
    return active && count == SLOT_COUNT_W'(value);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // RANKING
  // Entries rank by cost and then by mode code, so equal costs go to the lower code.
  function automatic logic ranks_before(input bly_cand_t a, input bly_cand_t b);
    return {a.cost, a.mode} < {b.cost, b.mode};
  endfunction

  function automatic bly_cand_list_t insert(input bly_cand_list_t list, input bly_cand_t entry);
    bly_cand_list_t result;
    logic [CANDS_PER_BLOCK-1:0] ahead;
    for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) begin
      ahead[rank] = ranks_before(list[rank], entry);
    end
    result[0] = ahead[0] ? list[0] : entry;
    result[1] = ahead[1] ? list[1] : (ahead[0] ? entry : list[0]);
    result[2] = ahead[2] ? list[2] : (ahead[1] ? entry : list[1]);
    return result;
  endfunction

  function automatic bly_cand_list_t empty_list();
    bly_cand_list_t list;
    for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) begin
      list[rank].mode = '0;
      list[rank].cost = EMPTY_COST;
    end
    return list;
  endfunction

  // The regular list holds at most two modes that are not angles.
  function automatic logic [SEARCH_ANGLE_W-1:0] best_angle(input bly_cand_list_t list);
    for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) begin
      if (!list[rank].mode.mip && list[rank].mode.index > MODE_DC &&
          list[rank].cost != EMPTY_COST) begin
        return list[rank].mode.index;
      end
    end
    return '0;
  endfunction

  function automatic bits_e mode_bits(input int lane, input bly_search_level_e level,
                                      input logic [5:0] index);
    if (level == SEARCH_LEVEL_CHROMA) return index <= 6'd1 ? BITS_2 : BITS_3;
    if (lane == 1) return level == SEARCH_LEVEL_4 ? BITS_6 : BITS_5;
    if (index == MODE_PLANAR) return BITS_2;
    if (index == MODE_DC) return BITS_3;
    return BITS_6;
  endfunction

  // MODE BIT COSTS
  logic [LAMBDA_W-1:0] lambda_s0;
  logic [3:0][BITS_COST_W-1:0] bits_cost;

  always_ff @(posedge clk) begin
    if (at_count(SEARCH_LAMBDA_COUNT)) lambda_s0 <= bly_search_pkg::search_lambda(stage_lists_qp);
    if (at_count(SEARCH_LAMBDA_COUNT + 1)) begin
      bits_cost[BITS_2] <= BITS_COST_W'((PRODUCT_W'(lambda_s0) * 3'd2) >> SEARCH_LAMBDA_SHIFT);
      bits_cost[BITS_3] <= BITS_COST_W'((PRODUCT_W'(lambda_s0) * 3'd3) >> SEARCH_LAMBDA_SHIFT);
      bits_cost[BITS_5] <= BITS_COST_W'((PRODUCT_W'(lambda_s0) * 3'd5) >> SEARCH_LAMBDA_SHIFT);
      bits_cost[BITS_6] <= BITS_COST_W'((PRODUCT_W'(lambda_s0) * 3'd6) >> SEARCH_LAMBDA_SHIFT);
    end
  end

  // READOUT ADDRESS
  logic readout;
  logic [BLOCK_ID_W-1:0] readout_block;
  logic [BANK_ADDR_W-1:0] readout_word;

  assign readout = active && count >= SLOT_COUNT_W'(READOUT_COUNT) &&
      count < SLOT_COUNT_W'(READOUT_COUNT + NUM_BLOCKS);
  assign readout_block = BLOCK_ID_W'(count - SLOT_COUNT_W'(READOUT_COUNT));
  assign readout_word = readout_block < BLOCK_ID_W'(BLOCK_8X8_BASE) ?
      BANK_ADDR_W'(readout_block[3:2]) : BANK_ADDR_W'(QUADRANTS);

  // Banks are cleared at counts 1 to 5, one word per count.
  logic clear;
  logic [BANK_ADDR_W-1:0] clear_word;

  assign clear = active && count >= SLOT_COUNT_W'(1) && count <= SLOT_COUNT_W'(BANK_WORDS);
  assign clear_word = BANK_ADDR_W'(count - SLOT_COUNT_W'(1));

  bly_cand_list_t [LANES_IN-1:0][BANKS-1:0] bank_data;
  bly_cand_list_t [LANES_IN-1:0] block20_list;
  bly_cand_list_t [LANES_IN-1:0] block20_next;
  logic [LANES_IN-1:0][BANKS-1:0] update_write;
  logic [LANES_IN-1:0][BANKS-1:0][BANK_ADDR_W-1:0] update_word_w;
  bly_cand_list_t [LANES_IN-1:0][BANKS-1:0] update_list_w;
  logic [LANES_IN-1:0] block20_write;
  // The update reads and block 20 results are read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES_IN-1:0] block20_done;
  logic [LANES_IN-1:0][BANKS-1:0] update_read;
  logic [LANES_IN-1:0][BANK_ADDR_W-1:0] update_read_word;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < LANES_IN; lane++) begin : g_lane

    // NORMALIZATION
    logic valid_n;
    bly_search_job_t job_n;
    logic [3:0][SATD_W-1:0] norm4_n;
    logic [NORM_W-1:0] norm8_n;
    logic [3:0][BITS_COST_W-1:0] bits_n;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_n <= 1'b0;
      else valid_n <= satd_lists_valid[lane];
    end

    always_ff @(posedge clk) begin
      if (satd_lists_valid[lane]) begin
        job_n <= satd_lists_job[lane];
        for (int k = 0; k < 4; k++) begin
          norm4_n[k] <= (satd_lists_sum[lane][k] + SATD_W'(1)) >> 1;
          bits_n[k] <= bits_cost[mode_bits(
              lane, satd_lists_job[lane].level, satd_lists_job[lane].mode[k].index
          )];
        end
        norm8_n <= (NORM_W'(satd_lists_sum[lane][0]) + NORM_W'(satd_lists_sum[lane][1]) +
            NORM_W'(satd_lists_sum[lane][2]) + NORM_W'(satd_lists_sum[lane][3]) + NORM_W'(2)) >> 2;
      end
    end

    // COSTS AND SUMS
    // A 16x16 cost sums the four quadrant jobs of one predictor, and a chroma cost the Cb and Cr
    // jobs of one mode. Both start from the mode bits.
    logic valid_c;
    bly_search_job_t job_c;
    logic [3:0][COST_W-1:0] cost_c;
    logic [3:0][COST_W-1:0] sum16;
    logic [CHROMA_MODES-1:0][COST_W-1:0] chroma_sum;
    logic done16_c;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_c  <= 1'b0;
        done16_c <= 1'b0;
      end else begin
        valid_c  <= valid_n;
        done16_c <= valid_n && job_n.level == SEARCH_LEVEL_16 && job_n.part == 2'd3;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_n) begin
        job_c <= job_n;
        for (int k = 0; k < 4; k++) begin
          cost_c[k] <= job_n.level == SEARCH_LEVEL_4 ? COST_W'(norm4_n[k]) + COST_W'(bits_n[k]) :
              COST_W'(norm8_n) + COST_W'(bits_n[0]);
        end
        if (job_n.level == SEARCH_LEVEL_16) begin
          sum16[job_n.predictor] <= job_n.part == 2'd0 ? COST_W'(norm8_n) + COST_W'(bits_n[0]) :
              sum16[job_n.predictor] + COST_W'(norm8_n);
        end
        if (job_n.level == SEARCH_LEVEL_CHROMA) begin
          chroma_sum[job_n.mode[0].index[1:0]] <= job_n.part == 2'd0 ?
              COST_W'(norm8_n) + COST_W'(bits_n[0]) :
              chroma_sum[job_n.mode[0].index[1:0]] + COST_W'(norm8_n);
        end
      end
    end

    // BANK UPDATE
    // The word is read in the cost cycle, the entry inserted in the next and the word written in
    // the one after, so a word must not be updated again within three cycles.
    logic read_c;
    logic [BANK_ADDR_W-1:0] read_word_c;
    logic valid_i;
    // The part and predictor fields are not needed after the costs.
    /* verilator lint_off UNUSEDSIGNAL */
    bly_search_job_t job_i;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [3:0][COST_W-1:0] cost_i;
    logic [BANK_ADDR_W-1:0] word_i;

    assign read_c = valid_c && (job_c.level == SEARCH_LEVEL_4 || job_c.level == SEARCH_LEVEL_8);
    assign read_word_c = job_c.level == SEARCH_LEVEL_4 ? BANK_ADDR_W'(job_c.block[3:2]) :
        BANK_ADDR_W'(QUADRANTS);

    assign block20_done[lane] = done16_c;
    assign update_read_word[lane] = read_word_c;
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_read
      assign update_read[lane][bank] = read_c &&
          (job_c.level == SEARCH_LEVEL_4 || job_c.block[1:0] == 2'(bank));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_i <= 1'b0;
      else valid_i <= read_c;
    end

    always_ff @(posedge clk) begin
      if (read_c) begin
        job_i  <= job_c;
        cost_i <= cost_c;
        word_i <= read_word_c;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        update_write[lane] <= '0;
      end else begin
        for (int bank = 0; bank < BANKS; bank++) begin
          update_write[lane][bank] <= valid_i && (job_i.level == SEARCH_LEVEL_4 ?
              !job_i.empty[bank] : (!job_i.empty[0] && job_i.block[1:0] == 2'(bank)));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_i) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          bly_cand_t entry;
          entry.mode = job_i.level == SEARCH_LEVEL_4 ? job_i.mode[bank] : job_i.mode[0];
          entry.cost = job_i.level == SEARCH_LEVEL_4 ? cost_i[bank] : cost_i[0];
          update_word_w[lane][bank] <= word_i;
          update_list_w[lane][bank] <= insert(bank_data[lane][bank], entry);
        end
      end
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic read_enable;
      logic [BANK_ADDR_W-1:0] read_word;
      logic write_enable;
      logic [BANK_ADDR_W-1:0] write_word;
      bly_cand_list_t write_list;

      assign read_enable = read_c || readout;
      assign read_word = readout ? readout_word : read_word_c;
      assign write_enable = clear || update_write[lane][bank];
      assign write_word = clear ? clear_word : update_word_w[lane][bank];
      assign write_list = clear ? empty_list() : update_list_w[lane][bank];

      bly_sram_1r1w #(
          .DEPTH(BANK_WORDS),
          .WIDTH(LIST_W)
      ) u_bank (
          .clk          (clk),
          .rst_warn     (rst_warn),
          .read_enable  (read_enable),
          .read_address (read_word),
          .read_data    (bank_data[lane][bank]),
          .write_enable (write_enable),
          .write_address(write_word),
          .write_data   (write_list)
      );
    end

    // BLOCK 20
    // The staggered 16x16 predictors finish a mode every two cycles, so block 20 inserts in one.
    assign block20_write[lane] = done16_c && !job_c.empty[0];
    assign block20_next[lane] = insert(block20_list[lane], '{mode: job_c.mode[0],
                                                             cost: sum16[job_c.predictor]});

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        block20_list[lane] <= empty_list();
      end else if (at_count(0)) begin
        block20_list[lane] <= empty_list();
      end else if (block20_write[lane]) begin
        block20_list[lane] <= block20_next[lane];
      end
    end

    // CHROMA LIST
    if (lane == 0) begin : g_chroma
      bly_chroma_mode_e [CANDS_PER_BLOCK-1:0] chroma_list;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chroma_list <= {CANDS_PER_BLOCK{CHROMA_DC}};
        end else if (at_count(CHROMA_SORT_COUNT)) begin
          for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) begin
            chroma_list[rank] <= CHROMA_DC;
            for (int mode = 0; mode < CHROMA_MODES; mode++) begin
              int position;
              position = 0;
              for (int other = 0; other < CHROMA_MODES; other++) begin
                if (other != mode && {chroma_sum[other], 2'(other)} < {chroma_sum[mode], 2'(mode)})
                  position++;
              end
              if (position == rank && stage_lists_chroma_420) begin
                chroma_list[rank] <= bly_chroma_mode_e'(mode);
              end
            end
          end
        end
      end

      assign lists_stage_chroma = chroma_list;
    end
  end

  // BEST ANGLES
  // Each bank of the regular list has a store of the best angle of its five blocks, written with
  // the list word. Block 20 keeps its angle in a register.
  logic [SEARCH_ANGLE_W-1:0] block20_angle;
  logic [BANKS-1:0][SEARCH_ANGLE_W-1:0] angle_data;
  logic [BANKS-1:0] angle_block20_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block20_angle <= '0;
    end else if (at_count(0)) begin
      block20_angle <= '0;
    end else if (block20_write[0]) begin
      block20_angle <= best_angle(block20_next[0]);
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_angle
    bly_sram_1r1w #(
        .DEPTH(BANK_WORDS),
        .WIDTH(SEARCH_ANGLE_W)
    ) u_angle (
        .clk          (clk),
        .rst_warn     (rst_warn),
        .read_enable  (lane_lists_angle_read[bank]),
        .read_address (lane_lists_angle_block[bank] < BLOCK_ID_W'(BLOCK_8X8_BASE) ?
                       BANK_ADDR_W'(lane_lists_angle_block[bank][3:2]) : BANK_ADDR_W'(QUADRANTS)),
        .read_data    (angle_data[bank]),
        .write_enable (update_write[0][bank]),
        .write_address(update_word_w[0][bank]),
        .write_data   (best_angle(update_list_w[0][bank]))
    );

    always_ff @(posedge clk) begin
      if (lane_lists_angle_read[bank]) begin
        angle_block20_q[bank] <= lane_lists_angle_block[bank] == BLOCK_ID_W'(BLOCK_16X16);
      end
    end

    assign lists_lane_angle[bank] = angle_block20_q[bank] ? block20_angle : angle_data[bank];
  end

  // MERGE
  // Block b is read at READOUT_COUNT + b. The nine comparisons between the two lists are made in
  // the next cycle and the three best of six picked in the one after.
  logic [1:0] readout_pipe;
  logic [1:0][BLOCK_ID_W-1:0] readout_block_pipe;
  bly_cand_list_t [LANES_IN-1:0] merge_list;
  logic [CANDS_PER_BLOCK-1:0][CANDS_PER_BLOCK-1:0] regular_first;  // [regular][mip]
  bly_cand_list_t [LANES_IN-1:0] merge_list_m;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_pipe      <= '0;
      lists_stage_valid <= 1'b0;
    end else begin
      readout_pipe      <= {readout_pipe[0], readout};
      lists_stage_valid <= readout_pipe[1];
    end
  end

  always_ff @(posedge clk) begin
    if (readout) readout_block_pipe[0] <= readout_block;
    if (readout_pipe[0]) readout_block_pipe[1] <= readout_block_pipe[0];
  end

  always_comb begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      if (readout_block_pipe[0] == BLOCK_ID_W'(BLOCK_16X16)) begin
        merge_list[lane] = block20_list[lane];
      end else begin
        merge_list[lane] = bank_data[lane][readout_block_pipe[0][1:0]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (readout_pipe[0]) begin
      merge_list_m <= merge_list;
      for (int a = 0; a < CANDS_PER_BLOCK; a++) begin
        for (int b = 0; b < CANDS_PER_BLOCK; b++) begin
          regular_first[a][b] <= !ranks_before(merge_list[1][b], merge_list[0][a]);
        end
      end
    end
  end

  // An entry's place is its own rank plus the entries of the other list ahead of it. Empty
  // entries of both lists tie, and the regular one is then taken first.
  always_ff @(posedge clk) begin
    if (readout_pipe[1]) begin
      lists_stage_block <= readout_block_pipe[1];
      for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) begin
        lists_stage_list[rank] <= merge_list_m[0][0];
        for (int a = 0; a < CANDS_PER_BLOCK; a++) begin
          int place;
          place = a;
          for (int b = 0; b < CANDS_PER_BLOCK; b++) place += regular_first[a][b] ? 0 : 1;
          if (place == rank) lists_stage_list[rank] <= merge_list_m[0][a];
        end
        for (int b = 0; b < CANDS_PER_BLOCK; b++) begin
          int place;
          place = b;
          for (int a = 0; a < CANDS_PER_BLOCK; a++) place += regular_first[a][b] ? 1 : 0;
          if (place == rank) lists_stage_list[rank] <= merge_list_m[1][b];
        end
      end
    end
  end

endmodule
