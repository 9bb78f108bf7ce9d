// Forward DST-VII and DCT-VIII of one beat from one set of constant sine products.
module bly_xform_sines
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter int IN_W = COEF_W
) (
    input logic clk,
    input logic rst_n,

    input logic                                    pass_sines_valid,
    input bly_xform_beat_t                         pass_sines_beat,
    input logic            [SHIFT_W-1:0]           pass_sines_shift,
    input logic signed     [  LANES-1:0][IN_W-1:0] pass_sines_data,

    output logic                                    sines_pass_valid,
    output bly_xform_beat_t                         sines_pass_beat,
    output logic signed     [LANES-1:0][COEF_W-1:0] sines_pass_dst7,
    output logic signed     [LANES-1:0][COEF_W-1:0] sines_pass_dct8
);

  // Input, sources, terms, sum, output: the stages of a forward bly_xform_rows, so that this
  // network runs beside a DCT-II pass on the same beats.
  localparam int PIPE_STAGES = FWD_PASS_STAGES;
  localparam int KERNELS = 2;  // DST-VII outputs, then DCT-VIII outputs
  localparam int PRODUCT_W = IN_W + KERNEL_COEF_W - 1;

  if (PRODUCT_W > XFORM_TERM_W) begin : g_width_check
    $error("bly_xform_sines terms are %0d bits and bly_xform_tree takes %0d", PRODUCT_W,
           XFORM_TERM_W);
  end

  // TERM MAP
  // Slot t of an output lane is input lane t of the same row. DCT-VIII entry (k, n) is (-1)^k times
  // DST-VII entry (k, N - 1 - n), so a DCT-VIII term is the DST-VII term of the mirrored lane with
  // the sign of its output row folded in. Both sets use the same input times the same magnitude,
  // which synthesis builds once.
  typedef struct packed {
    logic       used;
    logic [6:0] magnitude;
    logic       negative;
  } term_t;

  function automatic term_t sine_term(input int kernel, input int size_code, input int lane,
                                      input int slot);
    term_t term;
    int size;
    int k;
    int n;
    int coef;
    size = 4 << size_code;
    k = lane % size;
    n = slot % size;
    term = '0;
    if (lane / size != slot / size) return term;
    if (kernel == 0) begin
      coef = sine_entry(size_code, (2 * k + 1) * (n + 1));
    end else begin
      coef = sine_entry(size_code, (2 * k + 1) * (size - n));
      if (k % 2 == 1) coef = -coef;
    end
    term.used = (coef != 0);
    term.magnitude = 7'((coef < 0) ? -coef : coef);
    term.negative = (coef < 0);
    return term;
  endfunction

  function automatic int term_coef(input term_t term);
    if (!term.used) return 0;
    return term.negative ? -int'(term.magnitude) : int'(term.magnitude);
  endfunction

  // Both sets must equal the package kernels, DCT-VIII through the mirror identity.
  function automatic bit terms_match_kernels();
    for (int size_code = 0; size_code < 3; size_code++) begin
      for (int k = 0; k < (4 << size_code); k++) begin
        for (int n = 0; n < (4 << size_code); n++) begin
          if (term_coef(sine_term(0, size_code, k, n)) !=
                  int'(kernel_coef(KERNEL_DST7, 2'(size_code), 4'(k), 4'(n))) ||
              term_coef(sine_term(1, size_code, k, n)) !=
                  int'(kernel_coef(KERNEL_DCT8, 2'(size_code), 4'(k), 4'(n))))
            return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  if (!terms_match_kernels()) begin : g_table_check
    $error("bly_xform_sines terms differ from the kernel table");
  end

  // Inverted terms of every lane, added back with the rounding.
  typedef logic [KERNELS-1:0][2:0][LANES-1:0][4:0] inverted_table_t;

  function automatic inverted_table_t build_inverted_table();
    inverted_table_t table_out;
    table_out = '0;
    for (int kernel = 0; kernel < KERNELS; kernel++) begin
      for (int size_code = 0; size_code < 3; size_code++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int slot = 0; slot < LANES; slot++) begin
            if (term_coef(sine_term(kernel, size_code, lane, slot)) < 0) begin
              table_out[kernel][size_code][lane] = table_out[kernel][size_code][lane] + 5'd1;
            end
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam inverted_table_t INVERTED = build_inverted_table();

  // SIDEBAND PIPELINE
  localparam int SIDEBAND_W = $bits(bly_xform_beat_t) + SHIFT_W;

  logic                             valid_pipe   [PIPE_STAGES];
  logic            [SIDEBAND_W-1:0] sideband_pipe[PIPE_STAGES];
  bly_xform_beat_t                  beat_pipe    [PIPE_STAGES];
  logic            [   SHIFT_W-1:0] shift_pipe   [PIPE_STAGES];

  bly_xform_delay #(
      .STAGES(PIPE_STAGES),
      .WIDTH (SIDEBAND_W)
  ) u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (pass_sines_valid),
      .pass_delay_sideband({pass_sines_beat, pass_sines_shift}),
      .delay_pass_valid   (valid_pipe),
      .delay_pass_sideband(sideband_pipe)
  );

  always_comb begin
    for (int stage = 0; stage < PIPE_STAGES; stage++) begin
      {beat_pipe[stage], shift_pipe[stage]} = sideband_pipe[stage];
    end
  end

  // PRODUCT SOURCES
  logic signed [IN_W-1:0] input_s1 [LANES];
  logic signed [IN_W-1:0] source_s2[LANES];
  logic        [     1:0] size_s2;

  assign size_s2 = beat_pipe[1].tu.log2_size_m2;

  always_ff @(posedge clk) begin
    if (pass_sines_valid) begin
      for (int lane = 0; lane < LANES; lane++) input_s1[lane] <= $signed(pass_sines_data[lane]);
    end
    if (valid_pipe[0]) source_s2 <= input_s1;
  end

  // PRODUCTS AND SLOT SELECT
  logic signed [XFORM_TERM_W-1:0] terms_s3[KERNELS][LANES][LANES];

  for (genvar kernel = 0; kernel < KERNELS; kernel++) begin : g_kernel
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      for (genvar slot = 0; slot < LANES; slot++) begin : g_slot
        logic signed [XFORM_TERM_W-1:0] products[3];
        logic                           negative[3];

        for (genvar size_code = 0; size_code < 3; size_code++) begin : g_size
          localparam term_t TERM = sine_term(kernel, size_code, lane, slot);
          localparam logic signed [KERNEL_COEF_W-1:0] MAGNITUDE = KERNEL_COEF_W'(TERM.magnitude);

          if (TERM.used) begin : g_term
            logic signed [PRODUCT_W-1:0] product;
            assign product = source_s2[slot] * MAGNITUDE;
            assign products[size_code] = XFORM_TERM_W'(product);
            assign negative[size_code] = TERM.negative;
          end else begin : g_no_term
            assign products[size_code] = '0;
            assign negative[size_code] = 1'b0;
          end
        end

        always_ff @(posedge clk) begin
          if (valid_pipe[1]) begin
            terms_s3[kernel][lane][slot] <= products[size_s2] ^ {XFORM_TERM_W{negative[size_s2]}};
          end
        end
      end
    end
  end

  // ROUNDING AND INVERSION CORRECTION
  logic signed [XFORM_CORRECTION_W-1:0] correction_s3[KERNELS][LANES];

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int kernel = 0; kernel < KERNELS; kernel++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          correction_s3[kernel][lane] <=
              XFORM_CORRECTION_W'(INVERTED[kernel][size_s2][lane]) +
              (XFORM_CORRECTION_W'(1) <<< (shift_pipe[1] - SHIFT_W'(1)));
        end
      end
    end
  end

  // ADDER TREES
  logic signed [COEF_W-1:0] clipped[KERNELS][LANES];

  for (genvar kernel = 0; kernel < KERNELS; kernel++) begin : g_tree_kernel
    for (genvar lane = 0; lane < LANES; lane++) begin : g_tree
      bly_xform_tree u_tree (
          .clk                 (clk),
          .pass_tree_terms     (terms_s3[kernel][lane]),
          .pass_tree_correction(correction_s3[kernel][lane]),
          .pass_tree_valid     (valid_pipe[2]),
          .pass_tree_invert    (1'b0),
          .pass_tree_shift     (shift_pipe[3]),
          .tree_pass_clipped   (clipped[kernel][lane])
      );
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sines_pass_dst7[lane] <= clipped[0][lane];
        sines_pass_dct8[lane] <= clipped[1][lane];
      end
    end
  end

  assign sines_pass_valid = valid_pipe[PIPE_STAGES-1];
  assign sines_pass_beat  = beat_pipe[PIPE_STAGES-1];

endmodule
