// Register map, event numbering and slot arithmetic of the control unit.
package bly_ctrl_pkg;

  import bly_pkg::*;

  // APB
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;

  // REGISTER ADDRESSES
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAME_NUMBER = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_SIZE = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_FORMAT = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_RATE = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_OFFSET = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_LAST_SLICE = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER_BASE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIP_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIP_END = 16'h2400;  // first address past the window

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h424C_5901;

  // CTRL AND STATUS BITS
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_COMMIT = 1;

  localparam int STATUS_BUSY = 0;
  localparam int STATUS_COMMIT_PENDING = 1;
  localparam int STATUS_CTX0_USED = 2;
  localparam int STATUS_CTX1_USED = 3;
  localparam int STATUS_CORE_RESET = 4;
  localparam int STATUS_SHADOW_VALID = 5;

  // CONFIGURATION FIELDS
  localparam int SIZE_WIDTH_LSB = 0;
  localparam int SIZE_HEIGHT_LSB = 16;
  localparam int FORMAT_DEPTH_LSB = 0;
  localparam int FORMAT_CHROMA_420 = 4;
  localparam int FORMAT_MIP_EN = 8;
  localparam int FORMAT_MTS_EN = 9;
  localparam int FORMAT_DQ_EN = 10;
  localparam int FORMAT_INTER_ROW_EN = 11;
  localparam int RATE_BPP16_LSB = 0;
  localparam int RATE_BASE_QP_LSB = 8;

  localparam logic [PIXEL_W-1:0] RESET_WIDTH = 12'd1280;
  localparam logic [PIXEL_W-1:0] RESET_HEIGHT = 12'd720;
  localparam logic [BPP16_W-1:0] RESET_BPP16 = 6'd32;
  localparam logic [QP_W-1:0] RESET_BASE_QP = 7'd32;
  localparam logic [OFFSET_W-1:0] RESET_OFFSET = 20'd37696;  // OFFSET_MIN at the reset width

  // EVENTS
  // Bit of IRQ_STATUS and IRQ_ENABLE, and counter index at ADDR_COUNTER_BASE + 4 x bit.
  localparam int EV_LINE_SHORT = 0;
  localparam int EV_LINE_LONG = 1;
  localparam int EV_NO_SOF_LINE = 2;
  localparam int EV_FRAME_SHORT = 3;
  localparam int EV_EXTRA_LINE = 4;
  localparam int EV_ROW_LATE = 5;
  localparam int EV_OVERRUN = 6;
  localparam int EV_CONFIG_ERROR = 7;
  localparam int EV_FRAME_DROP = 8;
  localparam int EV_FALLBACK = 9;
  localparam int EV_SLICE_SENT = 10;
  localparam int EV_SLICE_CUT = 11;
  localparam int EV_SLICE_DROP = 12;
  localparam int EV_LAST_BEAT_STALL = 13;
  localparam int EV_FRAME_DONE = 14;
  localparam int NUM_EVENTS = 15;

  localparam int CNT_PAYLOAD_BYTES = NUM_EVENTS;
  localparam int CNT_BUDGET_BYTES = NUM_EVENTS + 1;
  localparam int NUM_COUNTERS = NUM_EVENTS + 2;
  localparam int COUNTER_W = 32;

  // SLOT ARITHMETIC
  localparam int PERIOD_W = 18;  // P up to 240 x 448
  localparam int SLOT_TIME_W = 22;  // OFFSET + SLOT_BEATS
  localparam int PAYLOAD_BYTES_W = 16;
  localparam int SLICE_WORDS = 2880;  // payload words of one half at 3840 and 3 bpp
  localparam int SLICE_ADDR_W = $clog2(SLICE_WORDS);
  localparam int FLUSH_CODE_CYCLES = 4 * SLOT_CYCLES;  // code starts a row this late
  localparam int COMMIT_SETTLE = 5;
  localparam int QP_STEP_PER_DEPTH = 12;  // 6 x 2 bits per depth code

  localparam logic [31:0] SYNC_WORD = 32'h5359_4C42;
  localparam logic [7:0] HEADER_VERSION = 8'd1;

  // bank of configuration registers as committed
  typedef struct packed {
    logic [PIXEL_W-1:0]  width;
    logic [PIXEL_W-1:0]  height;
    bly_depth_e          depth;
    logic                chroma_420;
    logic                mip_en;
    logic                mts_en;
    logic                dq_en;
    logic                inter_row_en;
    logic [BPP16_W-1:0]  bpp16;
    logic [QP_W-1:0]     base_qp;
    logic [OFFSET_W-1:0] slot_offset;
  } bly_cfg_bank_t;

  localparam bly_cfg_bank_t CFG_RESET = '{
      width: RESET_WIDTH,
      height: RESET_HEIGHT,
      depth: DEPTH_8,
      chroma_420: 1'b1,
      mip_en: 1'b0,
      mts_en: 1'b0,
      dq_en: 1'b0,
      inter_row_en: 1'b1,
      bpp16: RESET_BPP16,
      base_qp: RESET_BASE_QP,
      slot_offset: RESET_OFFSET
  };

  // per-frame slot figures derived by the sequencer
  typedef struct packed {
    logic [PERIOD_W-1:0]        period;        // P
    logic [SLOT_BEATS_W-1:0]    slot_beats;
    logic [PAYLOAD_BYTES_W-1:0] budget_bytes;
  } bly_slot_figures_t;

  // slot descriptor from the sequencer to the slot scheduler
  typedef struct packed {
    logic                       ctx;
    logic [CTU_ROW_W-1:0]       row;
    logic                       late;
    logic [OFFSET_W-1:0]        offset;
    logic [SLOT_BEATS_W-1:0]    slot_beats;
    logic [PAYLOAD_BYTES_W-1:0] budget_bytes;
  } bly_slot_desc_t;

  // what code left in a slice buffer half
  typedef struct packed {
    logic                       ctx;
    logic [CTU_ROW_W-1:0]       row;
    logic [QP_W-1:0]            qp;
    logic [PAYLOAD_BYTES_W-1:0] payload_bytes;
  } bly_slice_info_t;

  // slots x 448 with two shifts, because 448 = 512 - 64
  function automatic logic [SLOT_TIME_W-1:0] slot_cycles(input logic [CTU_COL_W:0] slots);
    return (SLOT_TIME_W'(slots) << 9) - (SLOT_TIME_W'(slots) << 6);
  endfunction

  // header beats plus ceil(bpp16 x W / 4), the budget of 16 x bpp16 x W bits in 64-bit beats
  function automatic logic [SLOT_BEATS_W-1:0] slot_beat_count(
      input logic [BPP16_W+CTU_COL_W:0] product);
    return SLOT_BEATS_W'(HEADER_BEATS) + SLOT_BEATS_W'((product + 15'd3) >> 2);
  endfunction

  function automatic logic [CTU_COL_W:0] ctu_count(input logic [PIXEL_W-1:0] pixels);
    return (CTU_COL_W + 1)'(((PIXEL_W + 1)'(pixels) + 13'd15) >> 4);
  endfunction

  function automatic logic [QP_W-1:0] qp_max(input bly_depth_e depth);
    return QP_W'(QP_MAX_8BIT) + QP_W'(QP_STEP_PER_DEPTH) * QP_W'(depth);
  endfunction

endpackage
