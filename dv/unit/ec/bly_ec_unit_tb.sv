// Entropy coder from decisions and levels to payload bytes, against the Python reference.
module bly_ec_unit_tb;

  import bly_pkg::*;
  import bly_ec_pkg::*;

  localparam int MAX_PAYLOAD = 16384;
  localparam int FALLBACK_COUNT = 32;
  localparam int CB_FINISH = 84;
  localparam int CR_FINISH = 144;
  localparam int LUMA_START = 24;
  localparam int LUMA4_CYCLES = 20;
  localparam int LUMA8_CYCLES = 52;
  localparam int LUMA16_CYCLES = 208;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // DUT
  bly_slot_t                                                seq_recon_slot;
  bly_slot_t                                                seq_code_slot;
  bly_slot_t                                                seq_decide_slot;
  bly_frame_ctx_t  [                     1:0]               ctrl_all_frame_ctx;
  bly_decision_t                                            decide_recon_decision;
  logic                                                     recon_ec_level_valid;
  bly_level_row_t                                           recon_ec_level_row;
  logic                                                     recon_ec_tu_valid;
  bly_tu_desc_t                                             recon_ec_tu;
  logic                                                     recon_ec_fallback_valid;
  bly_fallback_t                                            recon_ec_fallback;
  logic                                                     code_rc_bits_valid;
  logic            [              BITS_W-1:0]               code_rc_bits;
  bly_ctx_states_t                                          store_front_states;
  bly_ctx_states_t                                          store_code_states;
  bly_ctx_states_t                                          ec_decide_ctx_states;
  logic                                                     ec_recon_commit_valid;
  bly_commit_t                                              ec_recon_commit;
  logic                                                     front_code_wr_valid;
  logic            [      BIN_BUF_ADDR_W-1:0]               front_code_wr_addr;
  ec_group_word_t                                           front_code_wr_word;
  ec_handoff_t                                              front_code_handoff;
  logic                                                     front_store_commit_valid;
  logic                                                     front_store_fallback;
  logic            [       UNIT_CTX_BINS-1:0]               front_store_count_valid;
  logic            [       UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] front_store_count_id;
  logic            [       UNIT_CTX_BINS-1:0]               front_store_count_bin;
  bly_events_t                                              ec_ctrl_events;
  logic                                                     code_slice_wr_valid;
  logic                                                     code_slice_wr_half;
  logic            [    CODE_WORD_ADDR_W-1:0]               code_slice_wr_addr;
  logic            [        SLICE_BEAT_W-1:0]               code_slice_wr_data;
  logic                                                     code_slot_done;
  logic            [CODE_PAYLOAD_BYTES_W-1:0]               code_slot_payload_bytes;

  bly_ec_front u_front (.*);

  bly_ec_ctx_store u_store (.*);

  bly_ec_coder u_coder (
      .core_rst_warn(1'b0),
      .*
  );

  // VECTORS
  typedef struct {
    int             width;
    bly_frame_ctx_t frame;
    int             parity;
    int             length;
    byte            payload[$];
  } slice_t;

  typedef struct {
    int            slice;
    int            column;
    bly_decision_t decision;
    bly_fallback_t fallback;
    logic [15:0]   luma[16][16];
    logic [15:0]   cb[8][8];
    logic [15:0]   cr[8][8];
    int            expect_fallback;
    int            expect_bound;
    int            expect_ctx_bins;
    int            expect_cycles;
    int            expect_groups;
  } ctu_t;

  slice_t slices[$];
  ctu_t   ctus  [$];

  task automatic read_vectors(input string path);
    int    file;
    int    count;
    string word;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "BLY_TB cannot open %s", path);
    void'($fscanf(file, "%s %d", word, count));
    for (int slice_index = 0; slice_index < count; slice_index++) begin
      slice_t slice;
      int     chroma_420;
      int     mip_en;
      int     mts_en;
      int     dq_en;
      int     bpp16;
      void'($fscanf(
          file,
          "%s %d %d %d %d %d %d %d",
          word,
          slice.width,
          chroma_420,
          mip_en,
          mts_en,
          dq_en,
          bpp16,
          slice.parity
      ));
      slice.frame            = '0;
      slice.frame.ctu_cols   = CTU_COL_W'(slice.width);
      slice.frame.width      = PIXEL_W'(16 * slice.width);
      slice.frame.chroma_420 = chroma_420[0];
      slice.frame.mip_en     = mip_en[0];
      slice.frame.mts_en     = mts_en[0];
      slice.frame.dq_en      = dq_en[0];
      slice.frame.bpp16      = BPP16_W'(bpp16);
      for (int column = 0; column < slice.width; column++) begin
        ctu_t ctu;
        int   qp;
        int   split16;
        int   split8;
        int   chroma_mode;
        void'($fscanf(file, "%s %d %d %d %d", word, qp, split16, split8, chroma_mode));
        ctu.slice = slice_index;
        ctu.column = column;
        ctu.decision = '0;
        ctu.decision.qp = QP_W'(qp);
        ctu.decision.split16 = split16[0];
        ctu.decision.split8 = split8[3:0];
        ctu.decision.chroma_mode = bly_chroma_mode_e'(chroma_mode);
        for (int block = 0; block < 16; block++) begin
          int mip;
          int transpose;
          int index;
          void'($fscanf(file, "%d %d %d", mip, transpose, index));
          ctu.decision.luma_mode[block].mip = mip[0];
          ctu.decision.luma_mode[block].transpose = transpose[0];
          ctu.decision.luma_mode[block].index = 6'(index);
        end
        for (int block = 0; block < 16; block++) begin
          int mts;
          void'($fscanf(file, "%d", mts));
          ctu.decision.mts[block] = 3'(mts);
        end
        for (int block = 0; block < FALLBACK_OFFSETS; block++) begin
          int offset;
          void'($fscanf(file, "%d", offset));
          ctu.fallback.offset[block] = FALLBACK_OFFSET_W'(offset);
        end
        for (int y = 0; y < 16; y++)
        for (int x = 0; x < 16; x++) void'($fscanf(file, "%h", ctu.luma[y][x]));
        for (int y = 0; y < 8; y++)
        for (int x = 0; x < 8; x++) void'($fscanf(file, "%h", ctu.cb[y][x]));
        for (int y = 0; y < 8; y++)
        for (int x = 0; x < 8; x++) void'($fscanf(file, "%h", ctu.cr[y][x]));
        void'($fscanf(
            file,
            "%s %d %d %d %d %d",
            word,
            ctu.expect_fallback,
            ctu.expect_bound,
            ctu.expect_ctx_bins,
            ctu.expect_cycles,
            ctu.expect_groups
        ));
        ctus.push_back(ctu);
      end
      void'($fscanf(file, "%s %d", word, slice.length));
      if (slice.length == 0) void'($fscanf(file, "%s", word));
      for (int index = 0; index < slice.length; index++) begin
        int value;
        void'($fscanf(file, "%h", value));
        slice.payload.push_back(byte'(value));
      end
      slices.push_back(slice);
    end
    $fclose(file);
  endtask

  // LEVEL AND TU SCHEDULE
  // Each TU is announced when the reconstruct lanes would finish it: Cb at 84, Cr at 144, and the
  // luma TUs one after another from count 24 at 20, 52 or 208 cycles each. Its rows go out in the
  // cycles before, one per cycle, and a busy cycle pushes a row to the next free one.
  typedef struct {
    logic           valid;
    bly_level_row_t row;
    logic           announce;
    bly_tu_desc_t   tu;
  } row_event_t;

  function automatic void add_tu(ref row_event_t events[SLOT_CYCLES], input ctu_t ctu,
                                 input bly_comp_e comp, input int x0, input int y0, input int size,
                                 input int finish);
    int cycle;
    cycle = finish - size;
    for (int y = 0; y < size; y++) begin
      row_event_t event_item;
      event_item = '{default: '0};
      event_item.valid = 1'b1;
      event_item.row.comp = comp;
      event_item.row.y = 4'(y0 + y);
      event_item.row.x0 = 4'(x0);
      event_item.row.log2_size_m2 = (size == 4) ? 2'd0 : (size == 8) ? 2'd1 : 2'd2;
      for (int x = 0; x < size; x++) begin
        case (comp)
          COMP_CB: event_item.row.level[x] = ctu.cb[y0+y][x0+x];
          COMP_CR: event_item.row.level[x] = ctu.cr[y0+y][x0+x];
          default: event_item.row.level[x] = ctu.luma[y0+y][x0+x];
        endcase
      end
      if (y == size - 1) begin
        event_item.announce = 1'b1;
        event_item.tu.comp = comp;
        event_item.tu.x0 = 4'(x0);
        event_item.tu.y0 = 4'(y0);
        event_item.tu.log2_size_m2 = event_item.row.log2_size_m2;
      end
      while (events[cycle].valid) cycle++;
      events[cycle] = event_item;
      cycle++;
    end
  endfunction

  function automatic void build_events(ref row_event_t events[SLOT_CYCLES], input ctu_t ctu,
                                       input logic chroma_420);
    int finish;
    for (int cycle = 0; cycle < SLOT_CYCLES; cycle++) events[cycle] = '{default: '0};
    if (chroma_420) begin
      add_tu(events, ctu, COMP_CB, 0, 0, 8, CB_FINISH);
      add_tu(events, ctu, COMP_CR, 0, 0, 8, CR_FINISH);
    end
    finish = LUMA_START;
    for (int block = 0; block < 16; block++) begin
      int x;
      int y;
      x = 4 * ((block & 1) | ((block >> 1) & 2));
      y = 4 * (((block >> 1) & 1) | ((block >> 2) & 2));
      if (!ctu.decision.split16) begin
        if (block == 0) begin
          finish += LUMA16_CYCLES;
          add_tu(events, ctu, COMP_Y, 0, 0, 16, finish);
        end
      end else if (!ctu.decision.split8[block>>2]) begin
        if ((block & 3) == 0) begin
          finish += LUMA8_CYCLES;
          add_tu(events, ctu, COMP_Y, x, y, 8, finish);
        end
      end else begin
        finish += LUMA4_CYCLES;
        add_tu(events, ctu, COMP_Y, x, y, 4, finish);
      end
    end
  endfunction

  // SCOREBOARD
  int         errors;
  int         late;
  int         commits;
  int         fallbacks;
  int         slices_done;
  int         max_done_count;
  logic [7:0] written        [2][MAX_PAYLOAD];
  int         commit_index;
  int         recon_count;
  logic       done_seen;

  // Outputs are only looked at once the reset has been seen.
  always @(posedge clk)
    if (rst_n) begin
      if (u_front.u_grouper.grouper_commit_done && !done_seen && recon_count < COMMIT_COUNT) begin
        done_seen = 1'b1;
        if (ctus[commit_index].expect_fallback == 0 && recon_count > max_done_count) begin
          max_done_count = recon_count;
        end
      end
      if (seq_recon_slot.start) done_seen = 1'b0;
      if (code_slice_wr_valid) begin
        for (int lane = 0; lane < 8; lane++) begin
          written[code_slice_wr_half][8*code_slice_wr_addr+lane] = code_slice_wr_data[8*lane+:8];
        end
      end
      if (ec_recon_commit_valid) begin
        ctu_t ctu;
        ctu = ctus[commit_index];
        // A CTU the specification drops anyway may still be binarizing at the commit.
        if (!u_front.u_grouper.grouper_commit_done) begin
          late++;
          if (ctu.expect_fallback == 0 || !ec_recon_commit.fallback ||
            int'(ec_recon_commit.bound) != ctu.expect_bound) begin
            $display(
                "BLY_TB ERROR slice %0d ctu %0d binarizer not done at the commit, %0d of %0d records",
                ctu.slice, ctu.column, u_front.u_grouper.grouper_commit_groups, ctu.expect_groups);
            errors++;
          end
        end else if (int'(ec_recon_commit.fallback) != ctu.expect_fallback ||
                   int'(ec_recon_commit.bound) != ctu.expect_bound ||
                   int'(ec_recon_commit.ctx_bins) != ctu.expect_ctx_bins ||
                   (ctu.expect_groups <= MAX_GROUPS &&
                    int'(ec_recon_commit.coder_cycles) != ctu.expect_cycles)) begin
          $display("BLY_TB ERROR slice %0d ctu %0d commit %0d %0d %0d %0d expected %0d %0d %0d %0d",
                   ctu.slice, ctu.column, ec_recon_commit.fallback, ec_recon_commit.bound,
                   ec_recon_commit.ctx_bins, ec_recon_commit.coder_cycles, ctu.expect_fallback,
                   ctu.expect_bound, ctu.expect_ctx_bins, ctu.expect_cycles);
          errors++;
        end
        if (ec_recon_commit.fallback) fallbacks++;
        commits++;
        commit_index++;
      end
      if (code_slot_done) begin
        slice_t slice;
        slice = slices[slices_done];
        if (int'(code_slot_payload_bytes) != slice.length) begin
          $display("BLY_TB ERROR slice %0d length %0d expected %0d", slices_done,
                   code_slot_payload_bytes, slice.length);
          errors++;
        end else begin
          for (int index = 0; index < slice.length; index++) begin
            if (written[slice.parity][index] !== slice.payload[index]) begin
              $display("BLY_TB ERROR slice %0d byte %0d is %02x expected %02x", slices_done, index,
                       written[slice.parity][index], slice.payload[index]);
              errors++;
              break;
            end
          end
        end
        slices_done++;
      end
    end

  // SLOTS
  task automatic run();
    row_event_t events[SLOT_CYCLES];
    int         total;
    total = ctus.size();
    for (int slot = 0; slot <= total + 1; slot++) begin
      ctu_t recon_ctu;
      if (slot < total) begin
        recon_ctu = ctus[slot];
        ctrl_all_frame_ctx[slices[recon_ctu.slice].parity] = slices[recon_ctu.slice].frame;
        build_events(events, recon_ctu, slices[recon_ctu.slice].frame.chroma_420);
        decide_recon_decision = recon_ctu.decision;
      end
      for (int count = 0; count < SLOT_CYCLES; count++) begin
        recon_count = count;
        seq_recon_slot          <= '0;
        seq_code_slot           <= '0;
        seq_decide_slot         <= '0;
        recon_ec_level_valid    <= 1'b0;
        recon_ec_tu_valid       <= 1'b0;
        recon_ec_fallback_valid <= 1'b0;
        if (slot < total) begin
          slice_t slice;
          slice = slices[recon_ctu.slice];
          seq_recon_slot.busy            <= 1'b1;
          seq_recon_slot.start           <= (count == 0);
          seq_recon_slot.count           <= SLOT_COUNT_W'(count);
          seq_recon_slot.token.ctx       <= slice.parity[0];
          seq_recon_slot.token.row       <= CTU_ROW_W'(slice.parity);
          seq_recon_slot.token.col       <= CTU_COL_W'(recon_ctu.column);
          seq_recon_slot.token.qp        <= recon_ctu.decision.qp;
          seq_recon_slot.token.first_col <= (recon_ctu.column == 0);
          seq_recon_slot.token.last_col  <= (recon_ctu.column == slice.width - 1);
          if (count == FALLBACK_COUNT) begin
            recon_ec_fallback_valid <= 1'b1;
            recon_ec_fallback       <= recon_ctu.fallback;
          end
          if (events[count].valid) begin
            recon_ec_level_valid <= 1'b1;
            recon_ec_level_row   <= events[count].row;
            recon_ec_tu_valid    <= events[count].announce;
            recon_ec_tu          <= events[count].tu;
          end
        end
        if (slot >= 1 && slot - 1 < total) begin
          ctu_t   code_ctu;
          slice_t slice;
          code_ctu = ctus[slot-1];
          slice = slices[code_ctu.slice];
          seq_code_slot.busy            <= 1'b1;
          seq_code_slot.start           <= (count == 0);
          seq_code_slot.count           <= SLOT_COUNT_W'(count);
          seq_code_slot.token.row       <= CTU_ROW_W'(slice.parity);
          seq_code_slot.token.col       <= CTU_COL_W'(code_ctu.column);
          seq_code_slot.token.first_col <= (code_ctu.column == 0);
          seq_code_slot.token.last_col  <= (code_ctu.column == slice.width - 1);
        end
        @(posedge clk);
      end
    end
    seq_recon_slot <= '0;
    seq_code_slot  <= '0;
    repeat (300) @(posedge clk);
  endtask

  initial begin
    string path;
    errors                  = 0;
    late                    = 0;
    commits                 = 0;
    fallbacks               = 0;
    slices_done             = 0;
    commit_index            = 0;
    max_done_count          = 0;
    done_seen               = 1'b0;
    rst_n                   = 1'b0;
    seq_recon_slot          = '0;
    seq_code_slot           = '0;
    seq_decide_slot         = '0;
    ctrl_all_frame_ctx      = '0;
    decide_recon_decision   = '0;
    recon_ec_level_valid    = 1'b0;
    recon_ec_level_row      = '0;
    recon_ec_tu_valid       = 1'b0;
    recon_ec_tu             = '0;
    recon_ec_fallback_valid = 1'b0;
    recon_ec_fallback       = '0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "BLY_TB needs +vectors=");
    read_vectors(path);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run();
    if (commits != ctus.size() || slices_done != slices.size()) begin
      $display("BLY_TB ERROR %0d of %0d commits, %0d of %0d slices", commits, ctus.size(),
               slices_done, slices.size());
      errors++;
    end
    $display("BLY_TB INFO %0d CTUs, %0d fallbacks, %0d late, kept CTUs binarized by count %0d",
             commits, fallbacks, late, max_done_count);
    if (errors == 0) $display("BLY_TB PASS unit %0d CTUs %0d slices", commits, slices_done);
    else $display("BLY_TB FAIL unit %0d errors", errors);
    $finish;
  end

endmodule
