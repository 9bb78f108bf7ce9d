// Kernels, shifts and quantizer tables shared by the predictor, transform and quantizer units.
package bly_xform_pkg;

  import bly_pkg::*;

  // DATAPATH WIDTHS
  localparam int LANES = 16;  // samples per beat of every unit in this package
  localparam int RESID_W = SAMPLE_W + 1;
  localparam int KERNEL_COEF_W = 8;
  localparam int XFORM_COEF_MAX = (1 << (COEF_W - 1)) - 1;
  localparam int XFORM_COEF_MIN = -(1 << (COEF_W - 1));
  localparam int XFORM_TERM_W = COEF_W + KERNEL_COEF_W + 2;  // forward column product
  localparam int XFORM_SUM_W = 28;  // 16 products of a 16-bit input, with the rounding
  localparam int XFORM_CORRECTION_W = 14;  // rounding plus inverted term count
  localparam int MIP_WEIGHT_W = 8;
  localparam int MIP_ROW_BYTES = 64;  // one table read
  localparam int MIP_ROWS = 80;
  localparam int MIP_ROW_ADDR_W = 7;

  // TU SIZE CODES
  localparam logic [1:0] SIZE_4 = 2'd0;
  localparam logic [1:0] SIZE_8 = 2'd1;
  localparam logic [1:0] SIZE_16 = 2'd2;

  typedef enum logic [1:0] {
    KERNEL_DCT2 = 2'd0,
    KERNEL_DST7 = 2'd1,
    KERNEL_DCT8 = 2'd2
  } bly_kernel_e;

  // one TU as the transform and quantizer units see it
  typedef struct packed {
    logic [1:0]  log2_size_m2;  // 0, 1, 2 for 4, 8, 16
    bly_kernel_e hor;
    bly_kernel_e ver;
    bly_depth_e  depth;
  } bly_xform_tu_t;

  // sideband of one beat through a transform pass
  typedef struct packed {
    logic          first;
    logic          last;
    bly_xform_tu_t tu;
  } bly_xform_beat_t;

  localparam int SHIFT_W = 4;

  // LATENCIES
  // Register stages of one pass along the lanes. The forward pass adds a butterfly stage in front.
  localparam int FWD_PASS_STAGES = 5;
  localparam int INV_PASS_STAGES = 4;

  // Beats per TU at 16 lanes: 4x4 is one beat of four rows, 8x8 four beats of two rows and 16x16
  // sixteen beats of one row.
  function automatic logic [4:0] xform_beats(input logic [1:0] log2_size_m2);
    case (log2_size_m2)
      SIZE_4:  return 5'd1;
      SIZE_8:  return 5'd4;
      default: return 5'd16;
    endcase
  endfunction

  // Cycles from the last input beat of a TU to its first output beat. Each pass waits for the whole
  // TU in its transpose store, and the forward transform registers its output once more.
  function automatic int fwd_xform_latency(input logic [1:0] log2_size_m2);
    return 2 * FWD_PASS_STAGES + int'(xform_beats(log2_size_m2));
  endfunction

  function automatic int inv_xform_latency(input logic [1:0] log2_size_m2);
    return 2 * INV_PASS_STAGES - 1 + int'(xform_beats(log2_size_m2));
  endfunction

  function automatic logic [2:0] log2_rows_per_beat(input logic [1:0] log2_size_m2);
    case (log2_size_m2)
      SIZE_4:  return 3'd2;
      SIZE_8:  return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  typedef struct packed {
    logic [1:0]      log2_size_m2;
    logic [QP_W-1:0] qp;
    bly_depth_e      depth;
  } bly_quant_tu_t;

  // PREDICTION
  localparam int REF_SIDE = 2 * CTU_SIZE;  // above plus above-right, left plus below-left
  localparam int REF_UNIT = 4;  // availability granule in samples
  localparam int REF_UNITS = REF_SIDE / REF_UNIT;

  // reference samples of a block of size N: above[x] is at (x, -1) for x < 2N, left[y] at
  // (-1, y) for y < 2N, corner at (-1, -1)
  typedef struct packed {
    bly_sample_t                corner;
    bly_sample_t [REF_SIDE-1:0] above;
    bly_sample_t [REF_SIDE-1:0] left;
  } bly_ref_t;

  typedef struct packed {
    logic                 corner;
    logic [REF_UNITS-1:0] above;   // bit i covers above[4i +: 4]
    logic [REF_UNITS-1:0] left;
  } bly_ref_avail_t;

  // one prediction request; chroma requests carry the resolved chroma mode in mode.index
  typedef struct packed {
    logic [1:0]     log2_size_m2;
    logic           chroma;
    bly_luma_mode_t mode;
    bly_depth_e     depth;
  } bly_pred_req_t;

  localparam logic [5:0] MODE_HOR = 6'd10;
  localparam logic [5:0] MODE_VER = 6'd26;
  localparam logic [5:0] MODE_LAST = 6'd34;

  // KERNEL TABLES
  // DCT-II entries are 64 x sqrt(2) x cos(pi m / 32) rounded, with the customary adjustments at
  // m = 4, 12 and 13 that improve orthogonality.
  localparam logic [7:0] DCT2_COS[17] = '{
      8'd64,
      8'd90,
      8'd89,
      8'd87,
      8'd83,
      8'd80,
      8'd75,
      8'd70,
      8'd64,
      8'd57,
      8'd50,
      8'd43,
      8'd36,
      8'd25,
      8'd18,
      8'd9,
      8'd0
  };
  localparam logic [7:0] DST7_SIN_4[5] = '{8'd0, 8'd29, 8'd55, 8'd74, 8'd84};
  localparam logic [7:0] DST7_SIN_8[9] = '{
      8'd0,
      8'd17,
      8'd32,
      8'd46,
      8'd60,
      8'd71,
      8'd78,
      8'd85,
      8'd86
  };
  localparam logic [7:0] DST7_SIN_16[17] = '{
      8'd0,
      8'd8,
      8'd17,
      8'd25,
      8'd33,
      8'd40,
      8'd48,
      8'd55,
      8'd62,
      8'd68,
      8'd73,
      8'd77,
      8'd81,
      8'd85,
      8'd87,
      8'd88,
      8'd88
  };

  typedef logic [2:0][2:0][LANES-1:0][LANES-1:0][KERNEL_COEF_W-1:0] bly_kernel_table_t;

  function automatic int dst7_magnitude(input int log2_size_m2, input logic [4:0] index);
    case (log2_size_m2)
      0: return int'(DST7_SIN_4[index[2:0]]);
      1: return int'(DST7_SIN_8[index[3:0]]);
      default: return int'(DST7_SIN_16[index]);
    endcase
  endfunction

  // Value of a sine kernel at an angle of pi x angle / (2N + 1).
  function automatic int sine_entry(input int log2_size_m2, input int angle);
    int half_turn;
    int phase;
    int sign;
    half_turn = (8 << log2_size_m2) + 1;
    phase = angle % (2 * half_turn);
    if (phase < 0) phase += 2 * half_turn;
    sign = 1;
    if (phase >= half_turn) begin
      phase -= half_turn;
      sign = -1;
    end
    if (phase > half_turn / 2) phase = half_turn - phase;
    return sign * dst7_magnitude(log2_size_m2, 5'(phase));
  endfunction

  // Value of DCT-II basis k at sample n, the phase counted in 64ths of a turn.
  function automatic int dct2_entry(input int log2_size_m2, input int k, input int n);
    int phase;
    phase = (((2 * n + 1) * k) << (2 - log2_size_m2)) % 64;
    if (phase <= 16) return int'(DCT2_COS[phase]);
    if (phase <= 32) return -int'(DCT2_COS[32-phase]);
    if (phase <= 48) return -int'(DCT2_COS[phase-32]);
    return int'(DCT2_COS[64-phase]);
  endfunction

  // Entries outside the kernel size and the unused fourth kernel code stay zero.
  function automatic bly_kernel_table_t build_kernel_table();
    bly_kernel_table_t kernels;
    int size;
    for (int kernel = 0; kernel < 3; kernel++) begin
      for (int log2_size_m2 = 0; log2_size_m2 < 3; log2_size_m2++) begin
        size = 4 << log2_size_m2;
        for (int k = 0; k < 16; k++) begin
          for (int n = 0; n < 16; n++) begin
            if (k >= size || n >= size) kernels[kernel][log2_size_m2][k][n] = '0;
            else if (kernel == int'(KERNEL_DST7))
              kernels[kernel][log2_size_m2][k][n] = KERNEL_COEF_W'(sine_entry(
                  log2_size_m2, (2 * k + 1) * (n + 1)
              ));
            else if (kernel == int'(KERNEL_DCT8))
              kernels[kernel][log2_size_m2][k][n] = KERNEL_COEF_W'(sine_entry(
                  log2_size_m2, size - 2 * k * n - k - n
              ));
            else
              kernels[kernel][log2_size_m2][k][n] = KERNEL_COEF_W'(dct2_entry(log2_size_m2, k, n));
          end
        end
      end
    end
    return kernels;
  endfunction

  localparam bly_kernel_table_t KERNEL_TABLE = build_kernel_table();

  // Entry k, n of the forward kernel: basis function k evaluated at sample n.
  function automatic logic signed [KERNEL_COEF_W-1:0] kernel_coef(
      input bly_kernel_e kernel, input logic [1:0] log2_size_m2, input logic [3:0] k,
      input logic [3:0] n);
    return $signed(KERNEL_TABLE[kernel][log2_size_m2][k][n]);
  endfunction

  // MTS PAIRS
  function automatic bly_kernel_e mts_hor(input bly_mts_t mts);
    case (mts)
      3'd1, 3'd3: return KERNEL_DST7;
      3'd2, 3'd4: return KERNEL_DCT8;
      default:    return KERNEL_DCT2;
    endcase
  endfunction

  function automatic bly_kernel_e mts_ver(input bly_mts_t mts);
    case (mts)
      3'd1, 3'd2: return KERNEL_DST7;
      3'd3, 3'd4: return KERNEL_DCT8;
      default:    return KERNEL_DCT2;
    endcase
  endfunction

  // STAGE SHIFTS
  function automatic logic [3:0] depth_bits(input bly_depth_e depth);
    case (depth)
      DEPTH_10: return 4'd10;
      DEPTH_12: return 4'd12;
      default:  return 4'd8;
    endcase
  endfunction

  function automatic logic [3:0] fwd_shift_first(input bly_depth_e depth,
                                                 input logic [1:0] log2_size_m2);
    return 4'(depth_bits(depth) + 4'(log2_size_m2) - 4'd7);
  endfunction

  function automatic logic [3:0] fwd_shift_second(input logic [1:0] log2_size_m2);
    return 4'(4'd8 + 4'(log2_size_m2));
  endfunction

  localparam logic [3:0] INV_SHIFT_FIRST = 4'd7;

  function automatic logic [3:0] inv_shift_second(input bly_depth_e depth);
    return 4'(5'd20 - 5'(depth_bits(depth)));
  endfunction

  // QP TABLES
  // QP divided by 6 and its remainder by comparison, for QP' + 1 up to 76.

  function automatic logic [3:0] qp_div6(input logic [QP_W-1:0] qp);
    logic [3:0] quotient;
    quotient = '0;
    for (int step = 1; step <= 12; step++) begin
      if (qp >= QP_W'(6 * step)) quotient = 4'(step);
    end
    return quotient;
  endfunction

  function automatic logic [2:0] qp_mod6(input logic [QP_W-1:0] qp);
    return 3'(qp - QP_W'(6 * qp_div6(qp)));
  endfunction

  localparam logic [14:0] QUANT_SCALE[6] = '{
      15'd26214,
      15'd23302,
      15'd20560,
      15'd18396,
      15'd16384,
      15'd14564
  };
  localparam logic [6:0] DEQUANT_SCALE[6] = '{7'd40, 7'd45, 7'd51, 7'd57, 7'd64, 7'd72};
  localparam int QUANT_ROUND_NUM = 171;  // rounding offset of 171 / 512 of a step
  localparam int QUANT_ROUND_SHIFT = 9;

endpackage
