// Unit testbench of the 4x4 loop trellis against vectors from the C model.
module tb_bly_recon_trellis4;

  import bly_pkg::*;
  import bly_recon_pkg::*;
  import bly_trellis_pkg::*;

  localparam int BLOCK_CYCLES = 20;
  localparam int COEF_CYCLE = 6;
  localparam int RESULT_CYCLE = 15;
  localparam int TABLE_ENTRIES = TRELLIS_CLASSES * STATE_GROUPS * LEVEL_KINDS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic                                                 issue;
  logic               [          QP_W-1:0]              qp;
  bly_depth_e                                           depth;
  bly_trellis_rates_t                                   rates;
  logic                                                 coef_valid;
  logic signed        [BLOCK4_SAMPLES-1:0][ COEF_W-1:0] coef;
  logic                                                 result_valid;
  logic signed        [BLOCK4_SAMPLES-1:0][LEVEL_W-1:0] result_level;
  logic signed        [BLOCK4_SAMPLES-1:0][ COEF_W-1:0] result_coef;

  bly_recon_trellis4 u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_trellis_issue(issue),
      .loop_trellis_qp   (qp),
      .loop_trellis_depth(depth),
      .loop_trellis_rates(rates),
      .loop_trellis_valid(coef_valid),
      .loop_trellis_coef (coef),
      .trellis_loop_valid(result_valid),
      .trellis_loop_level(result_level),
      .trellis_loop_coef (result_coef)
  );

  // VECTORS
  int   handle;
  int   blocks;
  int   errors;
  int   cycle;
  logic loaded;
  int   expect_level[BLOCK4_SAMPLES];
  int   expect_coef [BLOCK4_SAMPLES];
  int   next_coef   [BLOCK4_SAMPLES];
  int   cycles_seen;

  function automatic bly_depth_e depth_code(input int bits);
    return bits == 12 ? DEPTH_12 : bits == 10 ? DEPTH_10 : DEPTH_8;
  endfunction

  task automatic read_vector(output logic found);
    int depth_bits_value;
    int qp_value;
    longint unit;
    longint term;
    int value;
    int fields;
    found  = 1'b0;
    fields = $fscanf(handle, "%d %d %d", depth_bits_value, qp_value, unit);
    if (fields != 3) return;
    depth = depth_code(depth_bits_value);
    qp = QP_W'(qp_value);
    rates.remainder_unit = REMAINDER_UNIT_W'(unit);
    if (unit >= (longint'(1) << REMAINDER_UNIT_W)) $fatal(1, "remainder unit %0d too wide", unit);
    for (int pc = 0; pc < TRELLIS_CLASSES; pc++) begin
      for (int group = 0; group < STATE_GROUPS; group++) begin
        for (int kind = 0; kind < LEVEL_KINDS; kind++) begin
          if ($fscanf(handle, "%d", term) != 1) $fatal(1, "short vector line");
          if (term >= (longint'(1) << RATE_TERM_W)) $fatal(1, "rate term %0d too wide", term);
          rates.term[pc][group][kind] = RATE_TERM_W'(term);
        end
      end
    end
    for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) begin
      if ($fscanf(handle, "%d", value) != 1) $fatal(1, "short vector line");
      next_coef[lane] = value;
    end
    for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) begin
      if ($fscanf(handle, "%d", value) != 1) $fatal(1, "short vector line");
      expect_level[lane] = value;
    end
    for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) begin
      if ($fscanf(handle, "%d", value) != 1) $fatal(1, "short vector line");
      expect_coef[lane] = value;
    end
    found = 1'b1;
  endtask

  // STIMULUS
  initial begin
    string path;
    logic  found;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors file");
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    issue = 1'b0;
    coef_valid = 1'b0;
    coef = '0;
    qp = '0;
    depth = DEPTH_8;
    rates = '0;
    blocks = 0;
    errors = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    forever begin
      read_vector(found);
      if (!found) break;
      cycles_seen = -1;
      for (cycle = 0; cycle < BLOCK_CYCLES; cycle++) begin
        issue <= (cycle == 0);
        coef_valid <= (cycle == COEF_CYCLE);
        if (cycle == COEF_CYCLE) begin
          for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) coef[lane] <= COEF_W'(next_coef[lane]);
        end else begin
          coef <= 'x;
        end
        @(posedge clk);
        #1;
        if (result_valid) begin
          cycles_seen = cycle + 1;
          for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) begin
            if (int'($signed(
                    result_level[lane]
                )) != expect_level[lane] || int'($signed(
                    result_coef[lane]
                )) != expect_coef[lane]) begin
              if (errors < 10) begin
                $display("block %0d lane %0d: level %0d coef %0d, expected %0d and %0d", blocks,
                         lane, $signed(result_level[lane]), $signed(result_coef[lane]),
                         expect_level[lane], expect_coef[lane]);
              end
              errors++;
            end
          end
        end
      end
      if (cycles_seen != RESULT_CYCLE) begin
        $display("block %0d: result in cycle %0d, expected %0d", blocks, cycles_seen, RESULT_CYCLE);
        errors++;
      end
      blocks++;
    end
    $fclose(handle);
    if (blocks == 0) $fatal(1, "no vectors read");
    if (errors != 0) $fatal(1, "%0d mismatches in %0d blocks", errors, blocks);
    $display("PASS: %0d blocks, levels and dequantized coefficients equal to the model", blocks);
    $finish;
  end

  initial begin
    #50000000;
    $fatal(1, "watchdog");
  end

endmodule
