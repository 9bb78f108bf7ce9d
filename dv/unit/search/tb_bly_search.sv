// Search stage against the C model's candidates and complexity, CTU by CTU with gaps.
module tb_bly_search;
  import bly_pkg::*;

  import "DPI-C" function int search_ref_setup(
    input int columns,
    input int rows,
    input int bit_depth,
    input int base_qp,
    input int seed,
    input int directed
  );
  import "DPI-C" function int search_ref_table_word(input int word);
  import "DPI-C" function int search_ref_original(
    input int component,
    input int x,
    input int y
  );
  import "DPI-C" function int search_ref_recon(
    input int component,
    input int x,
    input int y
  );
  import "DPI-C" function void search_ref_run(
    input int row,
    input int column,
    input int above_available,
    input int left_available,
    input int qp,
    input int mip_en
  );
  import "DPI-C" function int search_ref_mode(
    input int block,
    input int rank
  );
  import "DPI-C" function longint search_ref_cost(
    input int block,
    input int rank
  );
  import "DPI-C" function int search_ref_chroma(input int rank);
  import "DPI-C" function int search_ref_mip_mode(
    input int block,
    input int rank
  );
  import "DPI-C" function longint search_ref_mip_cost(
    input int block,
    input int rank
  );
  import "DPI-C" function longint search_ref_complexity();

  localparam int COLUMNS = 5;
  localparam int ROWS = 3;
  localparam int FETCH_FIRST_COUNT = 3;
  localparam int MIP_TABLE_WORDS = 1280;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  bly_slot_t                              slot;
  bly_frame_ctx_t   [                1:0] frame_ctx;
  bly_above_t                             above;
  logic                                   row_valid;
  bly_ctu_row_t                           row;
  logic                                   cand_valid;
  logic             [     BLOCK_ID_W-1:0] cand_block;
  bly_cand_list_t                         cand_list;
  bly_chroma_mode_e [CANDS_PER_BLOCK-1:0] cand_chroma;
  logic                                   complexity_valid;
  logic             [   COMPLEXITY_W-1:0] complexity;
  logic             [           QP_W-1:0] qp;
  logic                                   mip_prepare;
  logic                                   mip_write;
  logic             [     MIP_ADDR_W-1:0] mip_addr;
  logic             [               31:0] mip_data;

  bly_search_stage dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .rst_warn                  (1'b0),
      .seq_search_slot           (slot),
      .ctrl_all_frame_ctx        (frame_ctx),
      .nbr_search_above          (above),
      .fetch_search_row_valid    (row_valid),
      .fetch_search_row          (row),
      .ctrl_mip_wr_prepare       (mip_prepare),
      .ctrl_mip_wr_valid         (mip_write),
      .ctrl_mip_wr_addr          (mip_addr),
      .ctrl_mip_wr_data          (mip_data),
      .rc_search_qp              (qp),
      .search_decide_cand_valid  (cand_valid),
      .search_decide_cand_block  (cand_block),
      .search_decide_cand_list   (cand_list),
      .search_decide_cand_chroma (cand_chroma),
      .search_rc_complexity_valid(complexity_valid),
      .search_rc_complexity      (complexity)
  );

  int errors = 0;
  int lists_checked = 0;
  int ctus_checked = 0;
  int blocks_seen;

  // CTU SEQUENCE
  // Each slot searches the CTU fetched in the previous one. A slot may lack a token or a fetch, and
  // entries advance only with fetch loads.
  typedef struct {
    int row;
    int column;
    int entry;
  } ctu_t;

  ctu_t loaded[$];
  ctu_t searched;
  int searched_qp;
  bit searched_mip;
  int mip_lists = 0;
  int qp_limit;
  int load_count = 0;
  int next_ctu = 0;

  task automatic fetch_row(input ctu_t ctu, input int plane_row);
    bly_ctu_row_t value;
    int x0 = ctu.column * CTU_SIZE;
    int y0 = ctu.row * CTU_SIZE;
    value.entry = 2'(ctu.entry);
    value.row   = PLANE_ROW_W'(plane_row);
    if (plane_row < CTU_SIZE) begin
      for (int x = 0; x < CTU_SIZE; x++) begin
        value.samples[x] = SAMPLE_W'(search_ref_original(0, x0 + x, y0 + plane_row));
      end
      value.left[0] = ctu.column > 0 ? SAMPLE_W'(search_ref_original(0, x0 - 1, y0 + plane_row)) :
          SAMPLE_W'($urandom);
      value.left[1] = SAMPLE_W'($urandom);
    end else begin
      for (int x = 0; x < CTU_SIZE / 2; x++) begin
        value.samples[x] = SAMPLE_W'(search_ref_original(1, x0 / 2 + x, y0 / 2 + plane_row - 16));
        value.samples[8+x] = SAMPLE_W'(search_ref_original(2, x0 / 2 + x, y0 / 2 + plane_row - 16));
      end
      value.left[0] = ctu.column > 0 ?
          SAMPLE_W'(search_ref_original(1, x0 / 2 - 1, y0 / 2 + plane_row - 16)) :
          SAMPLE_W'($urandom);
      value.left[1] = ctu.column > 0 ?
          SAMPLE_W'(search_ref_original(2, x0 / 2 - 1, y0 / 2 + plane_row - 16)) :
          SAMPLE_W'($urandom);
    end
    row_valid <= 1'b1;
    row <= value;
  endtask

  task automatic run_slot(input bit search_token, input bit fetch_load, input bit above_enable);
    ctu_t load;
    bly_above_t row_above;
    if (fetch_load) begin
      load.row = next_ctu / COLUMNS;
      load.column = next_ctu % COLUMNS;
      load.entry = load_count % 4;
      load_count++;
      next_ctu++;
    end
    if (search_token) begin
      searched = loaded.pop_front();
      // Every CTU gets its own QP, which must be taken from rate control only at its lambda count.
      searched_qp = (searched.row * COLUMNS + searched.column) * 13 % (qp_limit + 1);
      // Frame context 1 has MIP off, and every fifth CTU takes it.
      searched_mip = (searched.row * COLUMNS + searched.column) % 5 != 2;
      search_ref_run(searched.row, searched.column, int'(above_enable && searched.row > 0),
                     int'(searched.column > 0), searched_qp, int'(searched_mip));
      row_above = '0;
      for (int i = 0; i < 3 * CTU_SIZE; i++) begin
        int x = searched.column * CTU_SIZE - CTU_SIZE + i;
        row_above.luma[i] = searched.row > 0 && x >= 0 && x < COLUMNS * CTU_SIZE ?
            SAMPLE_W'(search_ref_recon(0, x, searched.row * CTU_SIZE - 1)) : SAMPLE_W'($urandom);
      end
      for (int i = 0; i < 3 * CTU_CHROMA_SIZE; i++) begin
        int x = searched.column * CTU_CHROMA_SIZE - CTU_CHROMA_SIZE + i;
        bit known = searched.row > 0 && x >= 0 && x < COLUMNS * CTU_CHROMA_SIZE;
        row_above.cb[i] = known ?
            SAMPLE_W'(search_ref_recon(1, x, searched.row * CTU_CHROMA_SIZE - 1)) :
            SAMPLE_W'($urandom);
        row_above.cr[i] = known ?
            SAMPLE_W'(search_ref_recon(2, x, searched.row * CTU_CHROMA_SIZE - 1)) :
            SAMPLE_W'($urandom);
      end
      above = row_above;
      blocks_seen = 0;
    end
    for (int count = 0; count < SLOT_CYCLES; count++) begin
      @(negedge clk);
      slot.busy  <= search_token;
      slot.start <= search_token && count == 0;
      slot.count <= SLOT_COUNT_W'(count);
      if (search_token && count == SEARCH_LAMBDA_COUNT) qp <= QP_W'(searched_qp);
      if (search_token) begin
        slot.token.ctx <= !searched_mip;
        slot.token.row <= CTU_ROW_W'(searched.row);
        slot.token.col <= CTU_COL_W'(searched.column);
        slot.token.ctu_buf <= 2'(searched.entry);
        slot.token.first_col <= searched.column == 0;
        slot.token.last_col <= searched.column == COLUMNS - 1;
        slot.token.first_row <= searched.row == 0;
        slot.token.last_row <= searched.row == ROWS - 1;
        slot.token.above_available <= above_enable && searched.row > 0;
        slot.token.left_available <= searched.column > 0;
      end
      row_valid <= 1'b0;
      if (fetch_load && count >= FETCH_FIRST_COUNT && count < FETCH_FIRST_COUNT + PLANE_ROWS) begin
        fetch_row(load, count - FETCH_FIRST_COUNT);
      end
    end
    if (search_token) begin
      if (blocks_seen != NUM_BLOCKS) begin
        errors++;
        $display("ctu %0d,%0d: %0d lists written", searched.row, searched.column, blocks_seen);
      end
      ctus_checked++;
    end
    if (fetch_load) loaded.push_back(load);
  endtask

  // CHECKS
  int last_satd_count = 0;
  int mip_lists_checked = 0;
  int mip_entries[3][2] = '{default: 0};  // listed MIP modes by level (16x16, 8x8, 4x4) and transpose

  // The MIP list of each block is compared before the merge, in the cycle the lists unit reads it.
  always @(posedge clk) begin
    if (rst_n && dut.u_lists.readout_pipe[0]) begin
      int block;
      block = int'(dut.u_lists.readout_block_pipe[0]);
      for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) begin
        bly_cand_t entry;
        entry = dut.u_lists.merge_list[1][rank];
        if (longint'(entry.cost) != search_ref_mip_cost(block, rank) ||
            (entry.cost != '1 &&
             int'({entry.mode.mip, entry.mode.transpose, entry.mode.index}) !=
             search_ref_mip_mode(block, rank))) begin
          errors++;
          if (errors < 10) begin
            $display("ctu %0d,%0d block %0d MIP rank %0d: cost %0d mode %0d, model %0d mode %0d",
                     searched.row, searched.column, block, rank, entry.cost,
                     {entry.mode.mip, entry.mode.transpose, entry.mode.index},
                     search_ref_mip_cost(block, rank), search_ref_mip_mode(block, rank));
          end
        end
        if (entry.cost != '1) begin
          mip_entries[block == 20 ? 0 : block >= 16 ? 1 : 2][entry.mode.transpose]++;
        end
      end
      mip_lists_checked++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && slot.busy && dut.satd_valid && int'(slot.count) > last_satd_count) begin
      last_satd_count = int'(slot.count);
    end
  end

  always @(posedge clk) begin
    if (rst_n && cand_valid) begin
      for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) begin
        longint expected_cost;
        int expected_mode;
        expected_cost = search_ref_cost(int'(cand_block), rank);
        expected_mode = search_ref_mode(int'(cand_block), rank);
        if (longint'(cand_list[rank].cost) != expected_cost ||
            int'({cand_list[rank].mode.mip, cand_list[rank].mode.transpose,
                  cand_list[rank].mode.index}) != expected_mode ||
            int'(cand_chroma[rank]) != search_ref_chroma(
                rank
            )) begin
          errors++;
          if (errors < 10) begin
            $display("ctu %0d,%0d block %0d rank %0d: cost %0d mode %0d, model %0d mode %0d",
                     searched.row, searched.column, cand_block, rank, cand_list[rank].cost,
                     cand_list[rank].mode.index, expected_cost, expected_mode);
          end
        end
      end
      for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) begin
        if (cand_list[rank].mode.mip) mip_lists++;
      end
      if (int'(cand_block) != blocks_seen) begin
        errors++;
        $display("block %0d written in place of %0d", cand_block, blocks_seen);
      end
      blocks_seen++;
      lists_checked++;
    end
    if (rst_n && complexity_valid && longint'(complexity) != search_ref_complexity()) begin
      errors++;
      $display("ctu %0d,%0d: complexity %0d, model %0d", searched.row, searched.column, complexity,
               search_ref_complexity());
    end
  end

  initial begin
    int seed;
    int depth;
    int base_qp;
    int directed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("directed=%d", directed)) directed = 0;
    depth   = directed != 0 ? 12 : 8 + 2 * (seed % 3);
    base_qp = 10 + (seed * 7) % (42 + 6 * (depth - 8) - 10);
    if (search_ref_setup(COLUMNS, ROWS, depth, base_qp, seed, directed) != 0) begin
      $fatal(1, "model setup failed");
    end
    qp_limit = QP_MAX_8BIT + 6 * (depth - 8);
    qp = QP_W'(base_qp);
    frame_ctx = '0;
    frame_ctx[0].depth = bly_depth_e'((depth - 8) / 2);
    frame_ctx[0].base_qp = QP_W'(base_qp);
    frame_ctx[0].chroma_420 = 1'b1;
    frame_ctx[0].mip_en = 1'b1;
    frame_ctx[1] = frame_ctx[0];
    frame_ctx[1].mip_en = 1'b0;
    slot = '0;
    mip_prepare = 1'b0;
    mip_write = 1'b0;
    mip_addr = '0;
    mip_data = '0;
    row_valid = 1'b0;
    row = '0;
    above = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // MIP TABLE
    // Each word is prepared in one cycle and written in the next, as the register file does.
    for (int word = 0; word < MIP_TABLE_WORDS; word++) begin
      @(negedge clk);
      mip_prepare <= 1'b1;
      mip_addr <= MIP_ADDR_W'(word);
      @(negedge clk);
      mip_prepare <= 1'b0;
      mip_write <= 1'b1;
      mip_data <= search_ref_table_word(word);
      @(negedge clk);
      mip_write <= 1'b0;
    end

    // The first row is searched without the row above, the others with it, and the slots
    // include a search gap and a fetch gap.
    run_slot(1'b0, 1'b1, 1'b1);
    for (int slot_index = 0; next_ctu < COLUMNS * ROWS || loaded.size() > 0; slot_index++) begin
      bit gap;
      gap = slot_index % 7 == 3;
      run_slot(!gap && loaded.size() > 0, next_ctu < COLUMNS * ROWS && (gap || loaded.size() < 2),
               slot_index % 2 == 0 || seed % 2 == 1);
    end
    repeat (4) @(negedge clk);

    $display("seed %0d depth %0d qp %0d: %0d CTUs, %0d lists, %0d errors", seed, depth, base_qp,
             ctus_checked, lists_checked, errors);
    $display("last Hadamard result at count %0d, %0d MIP list entries", last_satd_count,
             mip_lists);
    $display("%0d MIP lists, entries 16x16 %0d/%0d, 8x8 %0d/%0d, 4x4 %0d/%0d (plain/transposed)",
             mip_lists_checked, mip_entries[0][0], mip_entries[0][1], mip_entries[1][0],
             mip_entries[1][1], mip_entries[2][0], mip_entries[2][1]);
    for (int level = 0; level < 3; level++) begin
      for (int transpose = 0; transpose < 2; transpose++) begin
        if (mip_entries[level][transpose] == 0) begin
          errors++;
          $display("no MIP list entry at level %0d, transpose %0d", level, transpose);
        end
      end
    end
    if (mip_lists == 0) begin
      errors++;
      $display("no MIP mode reached a merged list");
    end
    if (errors == 0 && ctus_checked == COLUMNS * ROWS) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
