// Search and decide stages back to back against the Python reference vectors.
module bly_decide_tb;

  import bly_pkg::*;
  import bly_search_pkg::*;

  // VECTOR LAYOUT, one record of 32-bit words per CTU
  localparam int RECORD_WORDS = 576;
  localparam int MAX_CTUS = 64;
  localparam int WORD_DEPTH = 0;
  localparam int WORD_QP = 1;
  localparam int WORD_BASE_QP = 2;
  localparam int WORD_FLAGS = 3;
  localparam int WORD_LUMA = 4;
  localparam int WORD_LEFT = 260;
  localparam int WORD_ABOVE = 276;
  localparam int WORD_STATES = 324;
  localparam int WORD_COMPLEXITY = 452;
  localparam int WORD_CAND_COST = 453;
  localparam int WORD_SPLIT16 = 474;
  localparam int WORD_SPLIT8 = 475;
  localparam int WORD_DISTORTION = 476;
  localparam int WORD_RATE = 497;
  localparam int WORD_DQ = 518;
  localparam int WORD_DISTORTION_HIGH = 519;
  localparam int WORD_MTS = 540;
  localparam int WORD_MIP = 541;
  localparam int WORD_MODE = 544;
  localparam int WORD_CTUS = 0;  // words 0 and 1 of the file header record
  localparam int WORD_TABLE = 1;
  localparam int TABLE_WORDS = 1280;
  localparam int WATCHDOG_CYCLES = 448 * (MAX_CTUS + 4);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS
  logic [31:0] vectors[(MAX_CTUS+1)*RECORD_WORDS];
  int ctus;
  string vector_file;

  bly_slot_t search_slot;
  bly_slot_t decide_slot;
  bly_frame_ctx_t [1:0] frame_ctx;
  bly_above_t decide_above;
  bly_ctx_states_t decide_states;

  bly_decision_t decision;

  logic mip_prepare;
  logic mip_write;
  logic [MIP_ADDR_W-1:0] mip_address;
  logic [31:0] mip_data;

  logic fetch_row_valid;
  bly_ctu_row_t fetch_row;
  logic cand_write;
  logic [BLOCK_ID_W-1:0] cand_write_block;
  bly_cand_list_t cand_write_list;
  bly_chroma_mode_e [CANDS_PER_BLOCK-1:0] cand_write_chroma;

  bly_decide_stage u_decide (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_warn                 (1'b0),
      .ctrl_mip_wr_prepare      (mip_prepare),
      .ctrl_mip_wr_valid        (mip_write),
      .ctrl_mip_wr_addr         (mip_address),
      .ctrl_mip_wr_data         (mip_data),
      .seq_decide_slot          (decide_slot),
      .ctrl_all_frame_ctx       (frame_ctx),
      .nbr_decide_above         (decide_above),
      .ec_decide_ctx_states     (decide_states),
      .fetch_decide_row_valid   (fetch_row_valid),
      .fetch_decide_row         (fetch_row),
      .search_decide_cand_valid (cand_write),
      .search_decide_cand_block (cand_write_block),
      .search_decide_cand_list  (cand_write_list),
      .search_decide_cand_chroma(cand_write_chroma),
      .decide_recon_decision    (decision)
  );

  function automatic int word(input int ctu, input int index);
    return int'(vectors[(ctu+1)*RECORD_WORDS+index]);
  endfunction

  function automatic bly_token_t make_token(input int ctu);
    bly_token_t token;
    int flags;
    flags = word(ctu, WORD_FLAGS);
    token = '0;
    token.ctx = 1'(ctu % 2);
    token.col = CTU_COL_W'(ctu);
    token.qp = QP_W'(word(ctu, WORD_QP));
    token.ctu_buf = 2'(ctu);
    token.above_available = flags[0];
    token.left_available = flags[1];
    token.last_col = flags[2];
    token.first_col = !flags[1];
    return token;
  endfunction

  function automatic bly_above_t make_above(input int ctu);
    bly_above_t above;
    above = '0;
    for (int index = 0; index < 3 * CTU_SIZE; index++) begin
      above.luma[index] = SAMPLE_W'(word(ctu, WORD_ABOVE + index));
    end
    return above;
  endfunction

  function automatic bly_frame_ctx_t make_frame_ctx(input int ctu);
    bly_frame_ctx_t context_entry;
    context_entry = '0;
    context_entry.depth = bly_depth_e'(word(ctu, WORD_DEPTH));
    context_entry.base_qp = QP_W'(word(ctu, WORD_BASE_QP));
    context_entry.chroma_420 = 1'b1;
    context_entry.dq_en = word(ctu, WORD_DQ) != 0;
    context_entry.mts_en = word(ctu, WORD_MTS) != 0;
    context_entry.mip_en = word(ctu, WORD_MIP) != 0;
    return context_entry;
  endfunction

  // MIP TABLE
  // The table is written over the copy's write port before the first slot, one word in two
  // cycles, the prepare cycle first, as the register file does.
  logic [31:0] table_words[TABLE_WORDS];

  task automatic load_mip_table();
    $readmemh({vector_file, ".table"}, table_words);
    for (int index = 0; index < TABLE_WORDS; index++) begin
      mip_prepare = 1'b1;
      mip_address = MIP_ADDR_W'(index);
      mip_data = table_words[index];
      @(posedge clk);
      #1;
      mip_prepare = 1'b0;
      mip_write = 1'b1;
      @(posedge clk);
      #1;
      mip_write = 1'b0;
    end
  endtask

  // SLOTS
  // Search holds CTU k in slot t(k) and decide in slot t(k) + 1. With +gap=j one slot without a
  // token follows the search of CTU j, so a bubble runs through both stages. Frame context entry
  // k mod 2 holds the settings of CTU k.
  int slot;
  int cycle;
  int errors;
  int rates_checked;
  int distortions_checked;
  int gap_after;

  function automatic int search_slot_of(input int ctu);
    return ctu + ((gap_after >= 0 && ctu > gap_after) ? 1 : 0);
  endfunction

  function automatic int ctu_in_search(input int slot_index);
    for (int ctu = 0; ctu < ctus; ctu++) begin
      if (search_slot_of(ctu) == slot_index) return ctu;
    end
    return -1;
  endfunction

  // The CTU in search is written into decide's copy at the fetch counts, entry k mod 4, and its
  // candidate lists reach decide one block per cycle from CAND_WRITE_COUNT, written here from the
  // reference costs. The search stage has its own unit test against the C model.
  localparam int FETCH_ROW_COUNT = 3;

  task automatic drive_copy_and_candidates(input int ctu, input int count_value);
    int row;
    int block;
    fetch_row_valid = 1'b0;
    fetch_row = '0;
    cand_write = 1'b0;
    cand_write_block = '0;
    cand_write_list = '0;
    cand_write_chroma = '0;
    if (ctu < 0) return;
    row = count_value - FETCH_ROW_COUNT;
    if (row >= 0 && row < PLANE_ROWS) begin
      fetch_row_valid = 1'b1;
      fetch_row.entry = 2'(ctu);
      fetch_row.row = PLANE_ROW_W'(row);
      if (row < CTU_SIZE) begin
        for (int x = 0; x < CTU_SIZE; x++) begin
          fetch_row.samples[x] = SAMPLE_W'(word(ctu, WORD_LUMA + row * CTU_SIZE + x));
        end
        fetch_row.left[0] = SAMPLE_W'(word(ctu, WORD_LEFT + row));
      end
    end
    block = count_value - CAND_WRITE_COUNT;
    if (block >= 0 && block < NUM_BLOCKS) begin
      cand_write = 1'b1;
      cand_write_block = BLOCK_ID_W'(block);
      cand_write_list[0].mode = bly_luma_mode_t'(word(ctu, WORD_MODE + block));
      cand_write_list[0].cost = COST_W'(word(ctu, WORD_CAND_COST + block));
      for (int rank = 1; rank < CANDS_PER_BLOCK; rank++) begin
        cand_write_list[rank].mode = '0;
        cand_write_list[rank].cost = '1;
      end
      for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) cand_write_chroma[rank] = CHROMA_DC;
    end
  endtask

  task automatic drive_slot(input int slot_index, input int count_value);
    int search_ctu;
    int decide_ctu;
    search_ctu  = ctu_in_search(slot_index);
    decide_ctu  = ctu_in_search(slot_index - 1);
    search_slot = '0;
    decide_slot = '0;
    drive_copy_and_candidates(search_ctu, count_value);
    if (search_ctu >= 0) begin
      search_slot.busy = 1'b1;
      search_slot.start = count_value == 0;
      search_slot.count = SLOT_COUNT_W'(count_value);
      search_slot.token = make_token(search_ctu);
      frame_ctx[search_ctu%2] = make_frame_ctx(search_ctu);
    end
    if (decide_ctu >= 0) begin
      decide_slot.busy = 1'b1;
      decide_slot.start = count_value == 0;
      decide_slot.count = SLOT_COUNT_W'(count_value);
      decide_slot.token = make_token(decide_ctu);
      decide_above = count_value >= NBR_READY_COUNT ? make_above(decide_ctu) : '1;
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        decide_states[context_id] = CTX_STATE_W'(word(decide_ctu, WORD_STATES + context_id));
      end
      frame_ctx[decide_ctu%2] = make_frame_ctx(decide_ctu);
    end
  endtask

  // Block distortions and rates are compared as decide stores them, so a wrong decision can be
  // traced to its block.
  localparam int BLOCK_ORDER[NUM_BLOCKS] = '{
      20,
      16,
      17,
      18,
      19,
      0,
      1,
      2,
      3,
      4,
      5,
      6,
      7,
      8,
      9,
      10,
      11,
      12,
      13,
      14,
      15
  };

  // The latest count at which a TU is rated or measured.
  int last_tu_count;

  always @(posedge clk) begin
    if (rst_n && decide_slot.busy && (u_decide.tu_rate_valid || u_decide.tu_distortion_valid) &&
        int'(decide_slot.count) > last_tu_count) begin
      last_tu_count = int'(decide_slot.count);
    end
  end

  always @(posedge clk) begin
    int block;
    int ctu;
    logic [63:0] expected_distortion;
    ctu = ctu_in_search(slot - 1);
    if (rst_n && u_decide.tu_rate_valid) begin
      rates_checked++;
      block = BLOCK_ORDER[u_decide.u_cost.rate_order];
      if (int'(u_decide.tu_rate) != word(ctu, WORD_RATE + block)) begin
        $display("BLY_TB ERROR ctu %0d block %0d rate %0d expected %0d", ctu, block,
                 u_decide.tu_rate, word(ctu, WORD_RATE + block));
        errors++;
      end
    end
    if (rst_n && u_decide.tu_distortion_valid) begin
      distortions_checked++;
      block = BLOCK_ORDER[u_decide.u_cost.distortion_order];
      expected_distortion = {
        32'(word(ctu, WORD_DISTORTION_HIGH + block)), 32'(word(ctu, WORD_DISTORTION + block))
      };
      if (64'(u_decide.tu_distortion) != expected_distortion) begin
        $display("BLY_TB ERROR ctu %0d block %0d distortion %0d expected %0d", ctu, block,
                 u_decide.tu_distortion, expected_distortion);
        errors++;
      end
    end
  end

  // The decision of CTU k is in the decision buffer from count 0 of the slot after its decide.
  task automatic check_decision(input int ctu);
    logic [3:0] expected_split8;
    bly_luma_mode_t [CTU_SIZE-1:0] expected_modes;
    expected_split8 = 4'(word(ctu, WORD_SPLIT8));
    expected_modes = '0;
    if (word(ctu, WORD_SPLIT16) == 0) begin
      expected_modes[0] = bly_luma_mode_t'(word(ctu, WORD_MODE + BLOCK_16X16));
    end else begin
      for (int quadrant = 0; quadrant < QUADRANTS; quadrant++) begin
        if (expected_split8[quadrant]) begin
          for (int part = 0; part < 4; part++) begin
            expected_modes[4*quadrant+part] = bly_luma_mode_t'(word(ctu, WORD_MODE + 4 * quadrant + part));
          end
        end else begin
          expected_modes[4*quadrant] = bly_luma_mode_t'(word(ctu, WORD_MODE + BLOCK_8X8_BASE + quadrant));
        end
      end
    end
    if (decision.luma_mode != expected_modes) begin
      $display("BLY_TB ERROR ctu %0d luma modes of the decision", ctu);
      errors++;
    end
    if (decision.split16 != 1'(word(ctu, WORD_SPLIT16)) || decision.split8 != expected_split8) begin
      $display("BLY_TB ERROR ctu %0d split16 %0d split8 %b expected %0d %b", ctu, decision.split16,
               decision.split8, word(ctu, WORD_SPLIT16), expected_split8);
      errors++;
    end
    if (decision.qp != QP_W'(word(ctu, WORD_QP)) || decision.chroma_mode != CHROMA_DC) begin
      $display("BLY_TB ERROR ctu %0d qp %0d chroma mode %0d", ctu, decision.qp,
               decision.chroma_mode);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vector_file)) begin
      $display("BLY_TB FAIL no +vectors file");
      $finish;
    end
    $readmemh(vector_file, vectors);
    ctus = int'(vectors[WORD_CTUS]);
    if (ctus < 1 || ctus > MAX_CTUS) begin
      $display("BLY_TB FAIL vector file holds %0d CTUs", ctus);
      $finish;
    end
    if (!$value$plusargs("gap=%d", gap_after)) gap_after = -1;
    errors = 0;
    mip_prepare = 1'b0;
    mip_write = 1'b0;
    mip_address = '0;
    mip_data = '0;
    last_tu_count = 0;
    rates_checked = 0;
    distortions_checked = 0;
    search_slot = '0;
    decide_slot = '0;
    frame_ctx = '0;
    decide_above = '0;
    decide_states = '0;
    drive_copy_and_candidates(-1, 0);
    // The reset is raised first so that its assertion is an edge for every asynchronous flop.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    if (vectors[WORD_TABLE] != 0) load_mip_table();

    // In the slots after a bubble the decision buffer must still hold the last decision.
    for (slot = 0; slot <= search_slot_of(ctus - 1) + 1; slot++) begin
      for (int count_value = 0; count_value < SLOT_CYCLES; count_value++) begin
        drive_slot(slot, count_value);
        if (count_value == 1 && ctu_in_search(slot - 2) >= 0) begin
          check_decision(ctu_in_search(slot - 2));
        end else if (count_value == 1 && ctu_in_search(slot - 3) >= 0) begin
          check_decision(ctu_in_search(slot - 3));
        end
        @(posedge clk);
        #1;
      end
    end
    search_slot = '0;
    decide_slot = '0;
    drive_copy_and_candidates(-1, 0);
    repeat (2) @(posedge clk);
    check_decision(ctus - 1);

    if (rates_checked != ctus * NUM_BLOCKS || distortions_checked != ctus * NUM_BLOCKS) begin
      $display("BLY_TB ERROR %0d rates and %0d distortions compared, expected %0d each",
               rates_checked, distortions_checked, ctus * NUM_BLOCKS);
      errors++;
    end
    $display("last TU rated or measured at count %0d", last_tu_count);
    if (errors == 0) $display("BLY_TB PASS %0d CTUs", ctus);
    else $display("BLY_TB FAIL %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("BLY_TB FAIL watchdog after %0d cycles", cycle);
        $finish;
      end
    end
  end

endmodule
