package bly_tb_pkg;

  import bly_pkg::*;

  localparam int COMPONENT_LUMA = 0;
  localparam int COMPONENT_CB = 1;
  localparam int COMPONENT_CR = 2;

  // line time of 2160 active lines in 30.24 ms at 480 MHz
  localparam int LINE_PERIOD_4K30 = 6720;

  // slot timing at the ports, in edges of clk
  localparam int ROW_START_DELAY = D_READY;  // from the accepted beat that completes a row
  localparam int SLICE_BUFFER_SLOTS = 4;  // fourth term of the row start
  localparam int COMMIT_SETTLE = 5;
  localparam int RESET_EDGES = 4;  // from a reset input edge to the logic
  localparam int RESET_WARNING_EDGE = RESET_EDGES - 1;
  localparam int FIRST_TRANSFER_EDGE = RESET_EDGES + 2;  // first beat or access after release
  localparam int HEADER_PAYLOAD_LENGTH = 18;  // two bytes, then the slice QP
  localparam int HEADER_SLICE_QP = 20;
  localparam int HEADER_SLICE_FLAGS = 23;  // byte with the late flag in bit 0
  localparam int HEADER_BYTES = 8 * HEADER_BEATS;
  localparam int CHROMA_LEAD = 4;  // chroma marker ahead of the luma marker that it pairs with

  // decoder results of the budget class
  localparam int DECODER_LENGTH = -5;
  localparam int DECODER_BIN_LIMIT = -9;
  localparam int DECODER_CYCLES = -10;
  localparam int DECODER_COMMIT = -11;

  // encoder tool sets of the C model
  localparam int MODEL_TOOLS_STAGES = 'h1B;  // regular and MIP search, DQ, decide on the first candidate
  localparam int MODEL_TOOLS_ALL = 15;  // search, MIP, MTS and dependent quantization

  // facts of a CTU decision that the model reports
  localparam int MODEL_CTU_FALLBACK = 0;
  localparam int MODEL_CTU_FULL_SPLIT = 1;
  localparam int MODEL_CTU_DST7_16 = 2;
  localparam int MODEL_CTU_QP = 3;
  localparam int MODEL_CTU_PARTITION = 4;  // split16 in bit 0, split8 of each quadrant above
  localparam int MODEL_CTU_MIP_SIZES = 5;  // bit 0 a 4x4 CU, bit 1 8x8, bit 2 16x16
  localparam int MODEL_CTU_ANGULAR_SIZES = 6;
  localparam int MODEL_CTU_ANGLE_STEPS = 7;  // bit 0 coarse, bit 1 first and bit 2 second refinement
  localparam int MODEL_CTU_MTS_PAIRS = 8;  // bit p: pair p on a luma CU with a nonzero level
  localparam int MODEL_CTU_MODE_CLASSES = 9;  // bit 8 size + class, size 0 for 4x4 and 2 for 16x16
  localparam int MODEL_CTU_CHROMA_MODE = 10;
  localparam int MODEL_CTU_CODER_CYCLES = 11;  // C of the normal coding
  localparam int MODEL_CTU_CONTEXT_BINS = 12;  // of the normal coding
  localparam int MODEL_CTU_NORMAL_BOUND = 13;  // U(k) of the normal coding
  localparam int MODEL_CTU_CU_SIZES = 14;  // bit 0 a 4x4 CU, bit 1 8x8, bit 2 16x16
  localparam int MODEL_CTU_MTS_SIZES = 15;  // bit 5 size + pair, on a luma CU with a nonzero level
  localparam int MODEL_CTU_MIP_KINDS = 16;  // bit 2 size, plus 1 when transposed

  // REGISTERS
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_CTRL = 16'h004;
  localparam logic [15:0] REG_STATUS = 16'h008;
  localparam logic [15:0] REG_FRAME_NUMBER = 16'h00C;
  localparam logic [15:0] REG_CFG_SIZE = 16'h010;
  localparam logic [15:0] REG_CFG_FORMAT = 16'h014;
  localparam logic [15:0] REG_CFG_RATE = 16'h018;
  localparam logic [15:0] REG_CFG_OFFSET = 16'h01C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h024;
  localparam logic [15:0] REG_LAST_SLICE = 16'h028;
  localparam logic [15:0] REG_COUNTERS = 16'h040;
  localparam logic [15:0] REG_CNT_PAYLOAD_BYTES = 16'h07C;
  localparam logic [15:0] REG_CNT_BUDGET_BYTES = 16'h080;
  localparam logic [15:0] REG_MIP_TABLE = 16'h1000;

  localparam logic [31:0] ID_VALUE = 32'h424C_5901;
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_COMMIT = 32'h2;
  localparam logic [31:0] CFG_SIZE_RESET = 32'h02D0_0500;
  localparam logic [31:0] CFG_FORMAT_RESET = 32'h0000_0810;
  localparam logic [31:0] CFG_RATE_RESET = 32'h0000_2020;
  localparam logic [31:0] CFG_OFFSET_RESET = 32'h0000_9340;
  localparam int MIP_TABLE_WORDS_TB = 1280;

  localparam int STATUS_BUSY = 0;
  localparam int STATUS_COMMIT_PENDING = 1;
  localparam int STATUS_CORE_RESET = 4;

  // event bits, also the counter index
  typedef enum int {
    EVENT_LINE_SHORT = 0,
    EVENT_LINE_LONG = 1,
    EVENT_NO_SOF_LINE = 2,
    EVENT_FRAME_SHORT = 3,
    EVENT_EXTRA_LINE = 4,
    EVENT_ROW_LATE = 5,
    EVENT_OVERRUN = 6,
    EVENT_CONFIG_ERROR = 7,
    EVENT_FRAME_DROP = 8,
    EVENT_FALLBACK = 9,
    EVENT_SLICE_SENT = 10,
    EVENT_SLICE_CUT = 11,
    EVENT_SLICE_DROP = 12,
    EVENT_LAST_BEAT_STALL = 13,
    EVENT_FRAME_DONE = 14
  } bly_tb_event_e;

  function automatic logic [15:0] counter_address(bly_tb_event_e event_bit);
    return REG_COUNTERS + 16'(4 * int'(event_bit));
  endfunction

  // DPI-C LINK
  import "DPI-C" function int bly_tb_image_load(input string path);
  import "DPI-C" function int bly_tb_image_view(
    input int source,
    input int width,
    input int height,
    input int x0,
    input int y0,
    input int depth
  );
  import "DPI-C" function int bly_tb_image_noise(
    input int width,
    input int height,
    input int depth,
    input int seed
  );
  import "DPI-C" function int bly_tb_image_flat_noise(
    input int width,
    input int height,
    input int depth,
    input int flat_columns,
    input int amplitude,
    input int seed
  );
  import "DPI-C" function int bly_tb_image_width(input int image);
  import "DPI-C" function int bly_tb_image_height(input int image);
  import "DPI-C" function int bly_tb_image_sample(
    input int image,
    input int component,
    input int x,
    input int y
  );
  import "DPI-C" function int bly_tb_model_encode(
    input int image,
    input int width,
    input int height,
    input int depth,
    input int chroma_420,
    input int bpp16,
    input int slot_offset,
    input int mip_en,
    input int mts_en,
    input int dq_en,
    input int inter_row_en,
    input int base_qp,
    input int frame_number,
    input longint capture_ns,
    input int tools
  );
  import "DPI-C" function int bly_tb_model_ctu(
    input int encoding,
    input int row,
    input int column,
    input int field
  );
  import "DPI-C" function int bly_tb_image_pattern(
    input int width,
    input int height,
    input int depth,
    input int kind,
    input int seed
  );
  import "DPI-C" function int bly_tb_image_modes(
    input int width,
    input int height,
    input int depth,
    input int inter_row_en,
    input int seed
  );
  import "DPI-C" function void bly_tb_image_cut_chroma_line(
    input int image,
    input int y,
    input int length
  );
  import "DPI-C" function int bly_tb_model_slice_bytes(
    input int encoding,
    input int row
  );
  import "DPI-C" function int bly_tb_model_slice_byte(
    input int encoding,
    input int row,
    input int index
  );
  import "DPI-C" function int bly_tb_model_recon(
    input int encoding,
    input int component,
    input int x,
    input int y
  );
  import "DPI-C" function void bly_tb_slice_clear();
  import "DPI-C" function void bly_tb_slice_push(input longint beat);
  import "DPI-C" function int bly_tb_slice_decode(
    input int encoding,
    input int row
  );
  import "DPI-C" function int bly_tb_slice_recon(
    input int component,
    input int x,
    input int y
  );
  import "DPI-C" function void bly_tb_observe(
    input int encoding,
    input int component,
    input int x,
    input int y,
    input int value
  );
  import "DPI-C" function int bly_tb_slice_mismatches(
    input int encoding,
    input int row
  );
  import "DPI-C" function void bly_tb_release(input int encoding);
  import "DPI-C" function void bly_tb_slice_skip(
    input int encoding,
    input int row
  );
  import "DPI-C" function void bly_tb_image_cut_line(
    input int image,
    input int y,
    input int length
  );
  import "DPI-C" function int bly_tb_mip_table_load(input string path);
  import "DPI-C" function int bly_tb_mip_table_word(input int index);

  // ERRORS
  // Every error has a class, named in its line and counted in the verdict. A decision error is a
  // slice byte, reconstructed sample or CU decision that differs from the model while the frame
  // stays inside its timing, budget and decoder checks. It never stops a run, so the later frames
  // of a test are still timed and decoded. The other classes together stop it at ERROR_LIMIT.
  typedef enum int {
    ERROR_DECISIONS,
    ERROR_TIMING,  // slot timing, stage slots, cut and drop rules, missing slices
    ERROR_BUDGET,  // slice budget, context-coded bins and the commit rule, from the decoder
    ERROR_DECODER,  // decode of the RTL slice against the RTL reconstruction
    ERROR_HEADER,  // header fields that no decision changes
    ERROR_STIMULUS,  // a test that did not reach what it was written to force
    ERROR_WATCHDOG,
    ERROR_OTHER
  } bly_tb_error_e;

  localparam int ERROR_CLASSES = 8;
  localparam int ERROR_LIMIT = 20;

  int unsigned error_count = 0;  // every class
  int unsigned fatal_count = 0;  // every class but decisions
  int unsigned class_count[ERROR_CLASSES];

  localparam string ERROR_CLASS_NAMES[ERROR_CLASSES] = '{
      "decisions", "timing", "budget", "decoder", "header", "stimulus", "watchdog", "other"
  };

  // counts of every class, as in the verdict line
  function automatic string error_classes();
    string text = "";
    for (int i = 0; i < ERROR_CLASSES; i++)
      text = {text, i == 0 ? "" : " ", $sformatf("%s=%0d", ERROR_CLASS_NAMES[i], class_count[i])};
    return text;
  endfunction

  // The tests name a miss of their own stimulus by a leading "stimulus:", so those errors are
  // given their class here. Verilator copies this function into each of its thousand or so
  // calls, so it stays small and the stop at ERROR_LIMIT is made by the scoreboard.
  function automatic void report_error(input string message,
                                       input bly_tb_error_e kind = ERROR_OTHER);
    if (kind == ERROR_OTHER && message.substr(0, 9) == "stimulus: ") kind = ERROR_STIMULUS;
    error_count++;
    class_count[kind]++;
    if (kind != ERROR_DECISIONS) fatal_count++;
    $display("BLY_TB ERROR %s %0t: %s", ERROR_CLASS_NAMES[kind], $time, message);
  endfunction

  // DERIVED NUMBERS
  function automatic int ctu_count(input int pixels);
    return (pixels + CTU_SIZE - 1) / CTU_SIZE;
  endfunction

  function automatic int slot_beats(input int width, input int bpp16);
    int budget = bpp16 * ctu_count(width) * CTU_SIZE;
    return HEADER_BEATS + (budget + SLICE_BEAT_W - 1) / SLICE_BEAT_W;
  endfunction

  function automatic int row_period(input int width);
    int columns = ctu_count(width);
    return SLOT_CYCLES * (columns > R_MIN ? columns : R_MIN);
  endfunction

  function automatic int offset_min(input int width);
    return (ctu_count(width) + NUM_STAGES - 1) * SLOT_CYCLES + T_FLUSH;
  endfunction

  // A row must arrive no faster than one row period, or row n + 2 overruns the half of row n.
  function automatic int input_line_period(input int width);
    int pipeline = row_period(width) / CTU_SIZE + 8;
    return pipeline > width / 2 + 64 ? pipeline : width / 2 + 64;
  endfunction

  function automatic int offset_max(input int width, input int bpp16);
    return 2 * row_period(width) - slot_beats(width, bpp16) - D_READY;
  endfunction

  // FRAME
  // One frame as the ISP sends it: configuration, stimulus shape and what was seen on the way.
  class bly_tb_frame;
    string name;
    int image;  // image handle of the DPI-C side
    int width;
    int height;
    int depth = 8;
    bit chroma_420 = 1;
    int bpp16 = 32;
    int slot_offset;
    bit mip_en;
    bit mts_en;
    bit dq_en;
    bit inter_row_en = 1;
    int base_qp = 32;
    int tools = MODEL_TOOLS_STAGES;  // tool set of the model's decisions

    // stimulus
    bit send_sof = 1;
    longint unsigned sof_at;  // edge at which the start of frame is offered, 0 for at once
    int luma_lines;  // height for a complete frame
    int luma_cut_beats = -1;  // beats of the last luma line of a cut frame
    int chroma_cut_beats = -1;
    int line_period;
    int fast_line = -1;  // first line sent at fast_period instead of line_period
    int fast_period;
    int chroma_delay = 2;
    int gap_percent;
    int broken_line = -1;
    int broken_beats;  // beats added to the broken line, negative for a short line
    bit send_luma = 1;
    bit send_chroma;  // chroma lines of a 4:0:0 frame
    int chroma_lead;  // cycles from the chroma marker to the luma marker
    int chroma_short_line = -1;  // chroma line that ends early with tlast
    int chroma_short_beats;
    bit scripted;  // lines come from a script, which owns the line end arrays

    // seen on the ports
    longint unsigned sof_cycle;
    logic [63:0] capture_ns;
    longint unsigned luma_end[];
    longint unsigned chroma_end[];
    bit sent;
    bit granted;  // start of frame taken by a frame context
    bit enabled_at_sof;  // ENABLE at the marked luma beat
    int number_at_sof;
    int ctx = -1;

    // expectation
    int grant_expected = -2;  // 1 taken, 0 refused, -1 either, -2 as the context model predicts
    int rows_expected;
    int rows_planned;  // rows whose slot is placed
    bit closed;
    longint unsigned closed_cycle;
    int frame_number;
    int encoding = -1;  // model result handle
    bit fallback_seen[int];  // commit of every observed CTU, by row x columns + column

    function new(string name, int image, int width, int height);
      this.name = name;
      this.image = image;
      this.width = width;
      this.height = height;
      this.luma_lines = height;
      this.line_period = input_line_period(width);
      this.slot_offset = offset_min(width);
      this.rows_expected = ctu_count(height);
    endfunction

    // start of luma line y after the start of frame
    function longint unsigned line_start(int y);
      if (fast_line < 0 || y <= fast_line) return longint'(y) * line_period;
      return longint'(fast_line) * line_period + longint'(y - fast_line) * fast_period;
    endfunction

    function int ctu_columns();
      return ctu_count(width);
    endfunction

    function int ctu_rows();
      return ctu_count(height);
    endfunction

    function int line_beats(int y, bit chroma);
      int beats = width / 2;
      if (!chroma && y == broken_line) beats += broken_beats;
      if (chroma && y / 2 == chroma_short_line) beats = chroma_short_beats;
      return beats < 1 ? 1 : beats;
    endfunction

    function logic [15:0] sample (int component, int x, int y);
      int limit_x = component == COMPONENT_LUMA ? width : width / 2;
      int limit_y = component == COMPONENT_LUMA ? height : height / 2;
      if (x >= limit_x || y >= limit_y) return 16'((x * 7 + y * 3) & ((1 << depth) - 1));
      return 16'(bly_tb_image_sample(image, component, x, y));
    endfunction

    // the cycle at which row n is complete on both streams, 0 while it is not
    function longint unsigned row_ready(int row);
      int last_line = (row + 1) * CTU_SIZE - 1;
      longint unsigned ready;
      if (last_line >= height) last_line = height - 1;
      if (last_line >= luma_end.size()) return 0;
      ready = luma_end[last_line];
      if (ready == 0) return 0;
      if (chroma_420) begin
        if (last_line / 2 >= chroma_end.size() || chroma_end[last_line/2] == 0) return 0;
        if (chroma_end[last_line/2] > ready) ready = chroma_end[last_line/2];
      end
      return ready;
    endfunction

    function logic [31:0] cfg_size();
      return {4'b0, 12'(height), 4'b0, 12'(width)};
    endfunction

    function logic [31:0] cfg_format();
      logic [1:0] code = depth == 12 ? 2'd2 : depth == 10 ? 2'd1 : 2'd0;
      return {20'b0, inter_row_en, dq_en, mts_en, mip_en, 3'b0, chroma_420, 2'b0, code};
    endfunction

    function logic [31:0] cfg_rate();
      return {17'b0, 7'(base_qp), 2'b0, 6'(bpp16)};
    endfunction

    function logic [31:0] cfg_offset();
      return {12'b0, 20'(slot_offset)};
    endfunction

    function string describe();
      return $sformatf(
          "%s %0dx%0d depth %0d %s bpp16 %0d offset %0d mip %0b mts %0b dq %0b row-above %0b qp %0d tools %0d",
          name,
          width,
          height,
          depth,
          chroma_420 ? "4:2:0" : "4:0:0",
          bpp16,
          slot_offset,
          mip_en,
          mts_en,
          dq_en,
          inter_row_en,
          base_qp,
          tools
      );
    endfunction
  endclass

  function automatic bit config_legal(bly_tb_frame frame, int max_width = MAX_WIDTH_LIMIT);
    return frame.width >= 64 && frame.width <= max_width && frame.width % 2 == 0 &&
           frame.height >= 16 && frame.height <= MAX_HEIGHT && frame.height % 2 == 0 &&
           frame.bpp16 >= BPP16_MIN && frame.bpp16 <= BPP16_MAX &&
           frame.base_qp <= QP_MAX_8BIT + 6 * (frame.depth - 8) &&
           frame.slot_offset >= offset_min(frame.width) &&
        frame.slot_offset <= offset_max(frame.width, frame.bpp16);
  endfunction

  // PLANNED SLOT
  // The slot of a ready row as the timing rules place it.
  class bly_tb_slot;
    bly_tb_frame frame;
    int row;
    longint unsigned ready;
    longint unsigned row_start;
    longint unsigned slot_start;
    longint unsigned slot_end;
    bit late;
  endclass

  // SLICE
  // One slice as the serializer received it.
  class bly_tb_slice;
    longint unsigned start_cycle;  // first cycle with tvalid and tuser[0]
    longint unsigned end_cycle;  // transfer of the tlast beat
    logic [63:0] beats[$];
    int stall_cycles;
    int gap_cycles;  // tvalid low inside the slice with tready high
    bit closed;  // tlast seen
    bit cut;  // tuser[1] on the closing beat
    bit discarded;  // a new marker arrived before tlast
    longint unsigned stall_cycle;  // first cycle with tvalid and tready low

    function int byte_count();
      return beats.size() * 8;
    endfunction

    function logic [7:0] get_byte(int index);
      return beats[index/8][8*(index%8)+:8];
    endfunction

    // header fields, valid once the first three beats are in
    function int header_frame_number();
      return beats.size() < 1 ? -1 : int'(beats[0][63:32]);
    endfunction

    function int header_row();
      return beats.size() < 3 ? -1 : int'(beats[2][15:0]);
    endfunction
  endclass

  // OBSERVED CTU
  // One committed CTU as the reconstruction monitor rebuilds it.
  class bly_tb_ctu;
    longint unsigned cycle;
    bly_token_t token;
    bit fallback;
    bly_sample_t luma[CTU_LUMA_SAMPLES];
    bly_sample_t cb[CTU_CHROMA_SAMPLES];
    bly_sample_t cr[CTU_CHROMA_SAMPLES];
  endclass

  bly_tb_ctu observed_ctus[$];

  // OBSERVED DECISION
  // The decision record of one CTU as reconstruct receives it from decide.
  class bly_tb_decision;
    longint unsigned cycle;
    bly_token_t token;
    int partition;  // as MODEL_CTU_PARTITION encodes it
    int qp;
  endclass

  bly_tb_decision observed_decisions[$];

endpackage
