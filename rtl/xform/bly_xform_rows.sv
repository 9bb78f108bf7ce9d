// One-dimensional transform pass along the lanes of each beat, with constant kernel products.
module bly_xform_rows
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter bit INVERSE = 1'b0,
    parameter int IN_W = COEF_W,
    parameter int OUT_W = COEF_W
) (
    input logic clk,
    input logic rst_n,

    input logic                                    pass_rows_valid,
    input bly_xform_beat_t                         pass_rows_beat,
    input bly_kernel_e                             pass_rows_kernel,
    input logic            [SHIFT_W-1:0]           pass_rows_shift,
    input logic signed     [  LANES-1:0][IN_W-1:0] pass_rows_data,

    output logic                                   rows_pass_valid,
    output bly_xform_beat_t                        rows_pass_beat,
    output logic signed     [LANES-1:0][OUT_W-1:0] rows_pass_data
);

  // Forward: butterfly inputs, product sources, products, sum, output. The inverse takes its
  // product sources straight from the input.
  localparam int SOURCE_STAGE = INVERSE ? 0 : 1;  // valid_pipe index behind the source registers
  localparam int PIPE_STAGES = INVERSE ? INV_PASS_STAGES : FWD_PASS_STAGES;

  // The forward DCT-II multiplies butterfly outputs, one bit wider per level. The inverse
  // multiplies the coefficients themselves.
  localparam int ODD16_W = INVERSE ? IN_W : IN_W + 1;
  localparam int ODD8_W = INVERSE ? IN_W : IN_W + 2;
  localparam int ODD4_W = INVERSE ? IN_W : IN_W + 3;
  localparam int TERM_W = INVERSE ? IN_W + KERNEL_COEF_W - 1 : IN_W + KERNEL_COEF_W + 2;
  localparam int OUT_MAX = (1 << (OUT_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (OUT_W - 1));

  // The lane trees are one netlist for every pass, so no pass may have wider terms.
  if (TERM_W > XFORM_TERM_W || OUT_W > COEF_W) begin : g_width_check
    $error("bly_xform_rows terms are %0d bits and bly_xform_tree takes %0d", TERM_W, XFORM_TERM_W);
  end

  // TERM MAP
  // Every output lane is the sum of 16 tree slots. A slot holds a sine term (slot t is input
  // lane t) or a DCT-II term taken from one of four product groups: the 8 odd inputs of the
  // 16-point kernel in slots 0 to 7, the odd inputs of an 8-point kernel in slots 8 to 11, those of
  // a 4-point kernel in slots 12 and 13 and the even pair in slots 14 and 15. Negative entries
  // enter the tree inverted, and the count of inverted slots is added back with the rounding.
  typedef enum logic [2:0] {
    SOURCE_NONE,
    SOURCE_SINE,
    SOURCE_ODD16,
    SOURCE_ODD8,
    SOURCE_ODD4,
    SOURCE_EVEN
  } source_e;

  typedef struct packed {
    source_e    source;
    logic [1:0] unit;       // group of the 8-point and 4-point units
    logic [3:0] index;      // input of the unit, or input lane of a sine term
    logic [6:0] magnitude;
    logic       negative;
  } term_t;

  function automatic term_t make_term(input source_e source, input logic [1:0] unit,
                                      input logic [3:0] index, input int coef);
    term_t term;
    term.source = (coef == 0) ? SOURCE_NONE : source;
    term.unit = unit;
    term.index = index;
    term.magnitude = 7'((coef < 0) ? -coef : coef);
    term.negative = (coef < 0);
    return term;
  endfunction

  // Forward entry k, n of a kernel, or inverse entry read transposed. The entries come from the
  // package formulas, which elaborate much faster than lookups in the full table.
  function automatic int kernel_entry(input bly_kernel_e kernel, input int size_code, input int k,
                                      input int n);
    case (kernel)
      KERNEL_DST7: return sine_entry(size_code, (2 * k + 1) * (n + 1));
      KERNEL_DCT8: return sine_entry(size_code, (4 << size_code) - 2 * k * n - k - n);
      default: return dct2_entry(size_code, k, n);
    endcase
  endfunction

  function automatic int entry(input bly_kernel_e kernel, input int size_code, input int out_index,
                               input int in_index);
    if (INVERSE) return kernel_entry(kernel, size_code, in_index, out_index);
    return kernel_entry(kernel, size_code, out_index, in_index);
  endfunction

  // DST-VII term; DCT-VIII reuses it on reversed lanes.
  function automatic term_t sine_term(input int size_code, input int lane, input int slot);
    int size;
    size = 4 << size_code;
    if (lane / size != slot / size) return make_term(SOURCE_NONE, 2'd0, 4'd0, 0);
    return make_term(
        SOURCE_SINE, 2'd0, 4'(slot), entry(KERNEL_DST7, size_code, lane % size, slot % size)
    );
  endfunction

  // Forward: lane k takes the butterfly level that holds its frequency class. Inverse: lane n takes
  // every class, each input weighted by entry frequency, n.
  function automatic term_t cosine_term(input int size_code, input int lane, input int slot);
    int size;
    logic [1:0] unit;
    int k;
    int index;
    source_e source;
    size = 4 << size_code;
    unit = 2'(lane / size);
    k = lane % size;
    if (slot < 8) begin
      source = SOURCE_ODD16;
      index  = slot;
    end else if (slot < 12) begin
      source = SOURCE_ODD8;
      index  = slot - 8;
    end else if (slot < 14) begin
      source = SOURCE_ODD4;
      index  = slot - 12;
    end else begin
      source = SOURCE_EVEN;
      index  = slot - 14;
    end
    if (source == SOURCE_ODD16 && size != 16) return make_term(SOURCE_NONE, 2'd0, 4'd0, 0);
    if (source == SOURCE_ODD8 && size == 4) return make_term(SOURCE_NONE, 2'd0, 4'd0, 0);
    if (INVERSE) begin
      int frequency;
      case (source)
        SOURCE_ODD16: frequency = 2 * index + 1;
        SOURCE_ODD8: frequency = (size / 8) * (2 * index + 1);
        SOURCE_ODD4: frequency = (size / 4) * (2 * index + 1);
        default: frequency = index * size / 2;
      endcase
      return make_term(source, unit, 4'(index), entry(KERNEL_DCT2, size_code, k, frequency));
    end
    begin
      int levels;
      int level;
      source_e wanted;
      levels = $clog2(size) - 1;
      level  = 1;
      while (k != 0 && level <= levels && (k >> (level - 1)) % 2 == 0) level++;
      if (k == 0 || level > levels) wanted = SOURCE_EVEN;
      else if (levels - level == 2) wanted = SOURCE_ODD16;
      else if (levels - level == 1) wanted = SOURCE_ODD8;
      else wanted = SOURCE_ODD4;
      if (wanted != source) return make_term(SOURCE_NONE, 2'd0, 4'd0, 0);
      return make_term(source, unit, 4'(index), entry(KERNEL_DCT2, size_code, k, index));
    end
  endfunction

  // Inverted slots of every lane by kernel and size, DCT-VIII counting the inverse input signs.
  typedef logic [2:0][2:0][LANES-1:0][4:0] inverted_table_t;

  function automatic inverted_table_t build_inverted_table();
    inverted_table_t table_out;
    /* verilator lint_off UNUSEDSIGNAL */
    term_t term;  // only the source and sign count
    /* verilator lint_on UNUSEDSIGNAL */
    for (int kernel = 0; kernel < 3; kernel++) begin
      for (int size_code = 0; size_code < 3; size_code++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int count;
          count = 0;
          for (int slot = 0; slot < LANES; slot++) begin
            if (kernel == int'(KERNEL_DCT2)) term = cosine_term(size_code, lane, slot);
            else term = sine_term(size_code, lane, slot);
            if (term.source != SOURCE_NONE && term.magnitude != 7'd0 &&
                (term.negative ^ (INVERSE && kernel == int'(KERNEL_DCT8) && slot % 2 == 1)))
              count++;
          end
          table_out[kernel][size_code][lane] = 5'(count);
        end
      end
    end
    return table_out;
  endfunction

  localparam inverted_table_t INVERTED = build_inverted_table();

  // DCT-VIII entry k, n equals (-1)^k times DST-VII entry k, N - 1 - n on the integer tables.
  function automatic bit dct8_mirrors_dst7();
    for (int size_code = 0; size_code < 3; size_code++) begin
      for (int k = 0; k < (4 << size_code); k++) begin
        for (int n = 0; n < (4 << size_code); n++) begin
          if (kernel_entry(
                  KERNEL_DCT8, size_code, k, n
              ) != ((k % 2 == 1) ? -1 : 1) * kernel_entry(
                  KERNEL_DST7, size_code, k, (4 << size_code) - 1 - n
              ))
            return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  if (!dct8_mirrors_dst7()) begin : g_table_check
    $error("DCT-VIII table is not the mirrored DST-VII table");
  end

  function automatic logic [3:0] size_mask(input logic [1:0] log2_size_m2);
    return 4'((5'd4 << log2_size_m2) - 5'd1);
  endfunction

  // SIDEBAND PIPELINE
  localparam int SIDEBAND_W = $bits(bly_xform_beat_t) + SHIFT_W + $bits(bly_kernel_e);

  logic                             valid_pipe   [PIPE_STAGES];
  logic            [SIDEBAND_W-1:0] sideband_pipe[PIPE_STAGES];
  bly_xform_beat_t                  beat_pipe    [PIPE_STAGES];
  logic            [   SHIFT_W-1:0] shift_pipe   [PIPE_STAGES];
  bly_kernel_e                      kernel_pipe  [PIPE_STAGES];

  bly_xform_delay #(
      .STAGES(PIPE_STAGES),
      .WIDTH (SIDEBAND_W)
  ) u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (pass_rows_valid),
      .pass_delay_sideband({pass_rows_beat, pass_rows_shift, pass_rows_kernel}),
      .delay_pass_valid   (valid_pipe),
      .delay_pass_sideband(sideband_pipe)
  );

  always_comb begin
    for (int stage = 0; stage < PIPE_STAGES; stage++) begin
      {beat_pipe[stage], shift_pipe[stage], kernel_pipe[stage]} = sideband_pipe[stage];
    end
  end

  logic [1:0] size_s2;

  assign size_s2 = beat_pipe[SOURCE_STAGE].tu.log2_size_m2;

  // PRODUCT SOURCES
  logic signed [   IN_W-1:0] data_in  [LANES];
  logic signed [   IN_W-1:0] sine_s2  [LANES];
  logic signed [ODD16_W-1:0] odd16_s2 [8];
  logic signed [ ODD8_W-1:0] odd8_s2  [2][4];
  logic signed [ ODD4_W-1:0] odd4_s2  [4][2];
  logic signed [ ODD4_W-1:0] even_s2  [4][2];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) data_in[lane] = $signed(pass_rows_data[lane]);
  end

  if (!INVERSE) begin : g_forward_sources
    // First butterfly level for each size, then two more levels on the even halves.
    logic signed [IN_W-1:0] sine_s1  [LANES];
    logic        [     1:0] size_s1;
    logic signed [  IN_W:0] even16_s1[    8];
    logic signed [  IN_W:0] odd16_s1 [    8];
    logic signed [  IN_W:0] even8_s1 [    2] [4];
    logic signed [  IN_W:0] odd8_s1  [    2] [4];
    logic signed [  IN_W:0] even4_s1 [    4] [2];
    logic signed [  IN_W:0] odd4_s1  [    4] [2];

    assign size_s1 = beat_pipe[0].tu.log2_size_m2;

    always_ff @(posedge clk) begin
      if (pass_rows_valid) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (pass_rows_kernel == KERNEL_DCT8) begin
            sine_s1[lane] <= data_in[4'(lane)^size_mask(pass_rows_beat.tu.log2_size_m2)];
          end else begin
            sine_s1[lane] <= data_in[lane];
          end
        end
        for (int i = 0; i < 8; i++) begin
          even16_s1[i] <= (IN_W + 1)'(data_in[i]) + (IN_W + 1)'(data_in[15-i]);
          odd16_s1[i]  <= (IN_W + 1)'(data_in[i]) - (IN_W + 1)'(data_in[15-i]);
        end
        for (int unit = 0; unit < 2; unit++) begin
          for (int i = 0; i < 4; i++) begin
            even8_s1[unit][i] <= (IN_W + 1)'(data_in[8*unit+i]) + (IN_W + 1)'(data_in[8*unit+7-i]);
            odd8_s1[unit][i]  <= (IN_W + 1)'(data_in[8*unit+i]) - (IN_W + 1)'(data_in[8*unit+7-i]);
          end
        end
        for (int unit = 0; unit < 4; unit++) begin
          for (int i = 0; i < 2; i++) begin
            even4_s1[unit][i] <= (IN_W + 1)'(data_in[4*unit+i]) + (IN_W + 1)'(data_in[4*unit+3-i]);
            odd4_s1[unit][i]  <= (IN_W + 1)'(data_in[4*unit+i]) - (IN_W + 1)'(data_in[4*unit+3-i]);
          end
        end
      end
    end

    logic signed [IN_W+1:0] even16_level2[4];
    logic signed [IN_W+1:0] odd16_level2 [4];
    logic signed [IN_W+2:0] even16_level3[2];
    logic signed [IN_W+2:0] odd16_level3 [2];
    logic signed [IN_W+1:0] even8_level2 [2] [2];
    logic signed [IN_W+1:0] odd8_level2  [2] [2];

    always_comb begin
      for (int i = 0; i < 4; i++) begin
        even16_level2[i] = (IN_W + 2)'(even16_s1[i]) + (IN_W + 2)'(even16_s1[7-i]);
        odd16_level2[i]  = (IN_W + 2)'(even16_s1[i]) - (IN_W + 2)'(even16_s1[7-i]);
      end
      for (int i = 0; i < 2; i++) begin
        even16_level3[i] = (IN_W + 3)'(even16_level2[i]) + (IN_W + 3)'(even16_level2[3-i]);
        odd16_level3[i]  = (IN_W + 3)'(even16_level2[i]) - (IN_W + 3)'(even16_level2[3-i]);
      end
      for (int unit = 0; unit < 2; unit++) begin
        for (int i = 0; i < 2; i++) begin
          even8_level2[unit][i] = (IN_W + 2)'(even8_s1[unit][i]) + (IN_W + 2)'(even8_s1[unit][3-i]);
          odd8_level2[unit][i] = (IN_W + 2)'(even8_s1[unit][i]) - (IN_W + 2)'(even8_s1[unit][3-i]);
        end
      end
    end

    // Units not used by the size are fed zero.
    always_ff @(posedge clk) begin
      if (valid_pipe[0]) begin
        sine_s2  <= sine_s1;
        odd16_s2 <= odd16_s1;
        for (int unit = 0; unit < 2; unit++) begin
          for (int i = 0; i < 4; i++) begin
            if (size_s1 == SIZE_16) odd8_s2[unit][i] <= (unit == 0) ? odd16_level2[i] : '0;
            else if (size_s1 == SIZE_8) odd8_s2[unit][i] <= ODD8_W'(odd8_s1[unit][i]);
            else odd8_s2[unit][i] <= '0;
          end
        end
        for (int unit = 0; unit < 4; unit++) begin
          for (int i = 0; i < 2; i++) begin
            if (size_s1 == SIZE_16) begin
              odd4_s2[unit][i] <= (unit == 0) ? odd16_level3[i] : '0;
              even_s2[unit][i] <= (unit == 0) ? even16_level3[i] : '0;
            end else if (size_s1 == SIZE_8) begin
              odd4_s2[unit][i] <= (unit < 2) ? ODD4_W'(odd8_level2[unit%2][i]) : '0;
              even_s2[unit][i] <= (unit < 2) ? ODD4_W'(even8_level2[unit%2][i]) : '0;
            end else begin
              odd4_s2[unit][i] <= ODD4_W'(odd4_s1[unit][i]);
              even_s2[unit][i] <= ODD4_W'(even4_s1[unit][i]);
            end
          end
        end
      end
    end

  end else begin : g_inverse_sources
    // Each unit takes the coefficients of its frequency class.
    logic [1:0] size_in;

    assign size_in = pass_rows_beat.tu.log2_size_m2;

    always_ff @(posedge clk) begin
      if (pass_rows_valid) begin
        sine_s2 <= data_in;
        for (int i = 0; i < 8; i++) odd16_s2[i] <= data_in[2*i+1];
        for (int unit = 0; unit < 2; unit++) begin
          for (int i = 0; i < 4; i++) begin
            if (size_in == SIZE_16) odd8_s2[unit][i] <= (unit == 0) ? data_in[4*i+2] : '0;
            else if (size_in == SIZE_8) odd8_s2[unit][i] <= data_in[8*unit+2*i+1];
            else odd8_s2[unit][i] <= '0;
          end
        end
        for (int unit = 0; unit < 4; unit++) begin
          for (int i = 0; i < 2; i++) begin
            if (size_in == SIZE_16) begin
              odd4_s2[unit][i] <= (unit == 0) ? data_in[8*i+4] : '0;
              even_s2[unit][i] <= (unit == 0) ? data_in[8*i] : '0;
            end else if (size_in == SIZE_8) begin
              odd4_s2[unit][i] <= (unit < 2) ? data_in[8*(unit%2)+4*i+2] : '0;
              even_s2[unit][i] <= (unit < 2) ? data_in[8*(unit%2)+4*i] : '0;
            end else begin
              odd4_s2[unit][i] <= data_in[4*unit+2*i+1];
              even_s2[unit][i] <= data_in[4*unit+2*i];
            end
          end
        end
      end
    end
  end

  // PRODUCTS AND SLOT SELECT
  // A source times a magnitude is written alike in every slot that uses it, so synthesis keeps one
  // constant multiplier for each pair.
  logic                     select_dct_s2;
  logic                     flip_odd_s2;
  logic signed [TERM_W-1:0] terms_s3      [LANES][LANES];

  assign select_dct_s2 = (kernel_pipe[SOURCE_STAGE] == KERNEL_DCT2);
  assign flip_odd_s2   = INVERSE && (kernel_pipe[SOURCE_STAGE] == KERNEL_DCT8);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar slot = 0; slot < LANES; slot++) begin : g_slot
      logic signed [TERM_W-1:0] sine_products  [3];
      logic signed [TERM_W-1:0] cosine_products[3];
      logic                     sine_negative  [3];
      logic                     cosine_negative[3];

      for (genvar size_code = 0; size_code < 3; size_code++) begin : g_size
        localparam term_t SINE = sine_term(size_code, lane, slot);
        localparam term_t COSINE = cosine_term(size_code, lane, slot);
        localparam logic signed [KERNEL_COEF_W-1:0] SINE_MAGNITUDE = KERNEL_COEF_W'(SINE.magnitude);
        localparam logic signed [KERNEL_COEF_W-1:0] COSINE_MAGNITUDE =
            KERNEL_COEF_W'(COSINE.magnitude);
        localparam int SINE_INDEX = int'(SINE.index);
        localparam int COSINE_INDEX = int'(COSINE.index);
        localparam int COSINE_UNIT = int'(COSINE.unit);

        if (SINE.source == SOURCE_SINE) begin : g_sine
          logic signed [IN_W+KERNEL_COEF_W-2:0] product;
          assign product = sine_s2[SINE_INDEX] * SINE_MAGNITUDE;
          assign sine_products[size_code] = TERM_W'(product);
          assign sine_negative[size_code] = SINE.negative ^ (flip_odd_s2 && (slot % 2 == 1));
        end else begin : g_no_sine
          assign sine_products[size_code] = '0;
          assign sine_negative[size_code] = 1'b0;
        end

        if (COSINE.source == SOURCE_ODD16) begin : g_odd16
          logic signed [ODD16_W+KERNEL_COEF_W-2:0] product;
          assign product = odd16_s2[COSINE_INDEX%8] * COSINE_MAGNITUDE;
          assign cosine_products[size_code] = TERM_W'(product);
        end else if (COSINE.source == SOURCE_ODD8) begin : g_odd8
          logic signed [ODD8_W+KERNEL_COEF_W-2:0] product;
          assign product = odd8_s2[COSINE_UNIT%2][COSINE_INDEX%4] * COSINE_MAGNITUDE;
          assign cosine_products[size_code] = TERM_W'(product);
        end else if (COSINE.source == SOURCE_ODD4) begin : g_odd4
          logic signed [ODD4_W+KERNEL_COEF_W-2:0] product;
          assign product = odd4_s2[COSINE_UNIT][COSINE_INDEX%2] * COSINE_MAGNITUDE;
          assign cosine_products[size_code] = TERM_W'(product);
        end else if (COSINE.source == SOURCE_EVEN) begin : g_even
          logic signed [ODD4_W+KERNEL_COEF_W-2:0] product;
          assign product = even_s2[COSINE_UNIT][COSINE_INDEX%2] * COSINE_MAGNITUDE;
          assign cosine_products[size_code] = TERM_W'(product);
        end else begin : g_no_cosine
          assign cosine_products[size_code] = '0;
        end
        assign cosine_negative[size_code] = (COSINE.source != SOURCE_NONE) && COSINE.negative;
      end

      always_ff @(posedge clk) begin
        if (valid_pipe[SOURCE_STAGE]) begin
          if (select_dct_s2) begin
            terms_s3[lane][slot] <= cosine_products[size_s2] ^ {TERM_W{cosine_negative[size_s2]}};
          end else begin
            terms_s3[lane][slot] <= sine_products[size_s2] ^ {TERM_W{sine_negative[size_s2]}};
          end
        end
      end
    end
  end

  // ROUNDING AND INVERSION CORRECTION
  // Forward DCT-VIII negates its odd outputs. Those lanes add -(rounding + 1) here and invert the
  // sum at the end, which gives rounding - sum without another adder.
  logic signed [XFORM_CORRECTION_W-1:0] correction_s3[LANES];

  always_ff @(posedge clk) begin
    if (valid_pipe[SOURCE_STAGE]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [XFORM_CORRECTION_W-1:0] count;
        logic signed [XFORM_CORRECTION_W-1:0] rounding;
        count = XFORM_CORRECTION_W'(INVERTED[kernel_pipe[SOURCE_STAGE]][size_s2][lane]);
        rounding = XFORM_CORRECTION_W'(1) <<< (shift_pipe[SOURCE_STAGE] - SHIFT_W'(1));
        if (!INVERSE && kernel_pipe[SOURCE_STAGE] == KERNEL_DCT8 && lane % 2 == 1) begin
          correction_s3[lane] <= count - rounding - XFORM_CORRECTION_W'(1);
        end else begin
          correction_s3[lane] <= count + rounding;
        end
      end
    end
  end

  // ADDER TREES
  logic signed [COEF_W-1:0] clipped[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_tree
    logic                           invert;
    logic signed [XFORM_TERM_W-1:0] terms  [LANES];

    assign invert = !INVERSE && kernel_pipe[PIPE_STAGES-2] == KERNEL_DCT8 && lane % 2 == 1;

    always_comb begin
      for (int slot = 0; slot < LANES; slot++) terms[slot] = XFORM_TERM_W'(terms_s3[lane][slot]);
    end

    bly_xform_tree u_tree (
        .clk                 (clk),
        .pass_tree_terms     (terms),
        .pass_tree_correction(correction_s3[lane]),
        .pass_tree_valid     (valid_pipe[PIPE_STAGES-3]),
        .pass_tree_invert    (invert),
        .pass_tree_shift     (shift_pipe[PIPE_STAGES-2]),
        .tree_pass_clipped   (clipped[lane])
    );
  end

  // NARROWING AND LANE ORDER
  // The trees clip to the coefficient range, and a narrower output saturates again, which equals
  // one saturation to its own range.
  logic signed [OUT_W-1:0] narrowed[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (clipped[lane] > COEF_W'(OUT_MAX)) narrowed[lane] = OUT_W'(OUT_MAX);
      else if (clipped[lane] < COEF_W'(OUT_MIN)) narrowed[lane] = OUT_W'(OUT_MIN);
      else narrowed[lane] = OUT_W'(clipped[lane]);
    end
  end

  // The inverse DCT-VIII is the inverse DST-VII of the sign-alternated input, lanes reversed.
  always_ff @(posedge clk) begin
    if (valid_pipe[PIPE_STAGES-2]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (INVERSE && kernel_pipe[PIPE_STAGES-2] == KERNEL_DCT8) begin
          rows_pass_data[lane] <=
              narrowed[4'(lane)^size_mask(beat_pipe[PIPE_STAGES-2].tu.log2_size_m2)];
        end else begin
          rows_pass_data[lane] <= narrowed[lane];
        end
      end
    end
  end

  assign rows_pass_valid = valid_pipe[PIPE_STAGES-1];
  assign rows_pass_beat  = beat_pipe[PIPE_STAGES-1];

endmodule
