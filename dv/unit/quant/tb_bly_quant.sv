// Unit testbench of the quantizer and dequantizer against reference vectors.
module tb_bly_quant;

  import bly_pkg::*;
  import bly_xform_pkg::*;

  localparam int MAX_BEATS = 8192;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICES UNDER TEST
  logic                                   in_valid;
  logic                                   in_first;
  logic                                   in_last;
  bly_quant_tu_t                          in_tu;
  logic                                   in_dq_en;
  logic          [LANES-1:0]              in_q1;
  logic signed   [LANES-1:0][ COEF_W-1:0] in_coef;
  logic signed   [LANES-1:0][LEVEL_W-1:0] in_level;

  logic                                   quant_valid;
  logic                                   quant_first;
  logic                                   quant_last;
  logic signed   [LANES-1:0][LEVEL_W-1:0] quant_level;
  logic                                   dequant_valid;
  logic                                   dequant_first;
  logic                                   dequant_last;
  logic signed   [LANES-1:0][ COEF_W-1:0] dequant_coef;

  bly_quant u_quant (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_quant_valid(in_valid),
      .stage_quant_first(in_first),
      .stage_quant_last (in_last),
      .stage_quant_tu   (in_tu),
      .stage_quant_coef (in_coef),
      .quant_stage_valid(quant_valid),
      .quant_stage_first(quant_first),
      .quant_stage_last (quant_last),
      .quant_stage_level(quant_level)
  );

  bly_dequant u_dequant (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_dequant_valid(in_valid),
      .stage_dequant_first(in_first),
      .stage_dequant_last (in_last),
      .stage_dequant_tu   (in_tu),
      .stage_dequant_dq_en(in_dq_en),
      .stage_dequant_q1   (in_q1),
      .stage_dequant_level(in_level),
      .dequant_stage_valid(dequant_valid),
      .dequant_stage_first(dequant_first),
      .dequant_stage_last (dequant_last),
      .dequant_stage_coef (dequant_coef)
  );

  // VECTORS
  typedef struct {
    bly_quant_tu_t tu;
    bit            dq_en;
    int            q1_mask;
    int            coef[LANES];
    int            level_want[LANES];
    int            level[LANES];
    int            coef_want[LANES];
  } vector_t;

  vector_t vectors      [MAX_BEATS];
  int      vector_count;

  task automatic load_vectors(string path);
    int fd;
    int qp;
    int size_code;
    int depth;
    int dq_en;
    int mask;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    vector_count = 0;
    while ($fscanf(
        fd, "%d %d %d %d %d", qp, size_code, depth, dq_en, mask
    ) == 5) begin
      vectors[vector_count].tu.qp = QP_W'(qp);
      vectors[vector_count].tu.log2_size_m2 = 2'(size_code);
      vectors[vector_count].tu.depth = bly_depth_e'(depth);
      vectors[vector_count].dq_en = dq_en[0];
      vectors[vector_count].q1_mask = mask;
      for (int lane = 0; lane < LANES; lane++) begin
        void'($fscanf(fd, "%d", vectors[vector_count].coef[lane]));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        void'($fscanf(fd, "%d", vectors[vector_count].level_want[lane]));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        void'($fscanf(fd, "%d", vectors[vector_count].level[lane]));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if ($fscanf(fd, "%d", vectors[vector_count].coef_want[lane]) != 1) begin
          $fatal(1, "short line %0d in %s", vector_count + 1, path);
        end
      end
      vector_count++;
    end
    $fclose(fd);
    if (vector_count == 0) $fatal(1, "no vectors in %s", path);
  endtask

  // MONITOR
  int quant_checked;
  int dequant_checked;
  int errors;
  int cycles;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog");
    if (rst_n && quant_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (int'($signed(quant_level[lane])) != vectors[quant_checked].level_want[lane]) begin
          if (errors < 20) begin
            $display("MISMATCH quant beat %0d lane %0d qp %0d: coef %0d got %0d want %0d",
                     quant_checked, lane, vectors[quant_checked].tu.qp,
                     vectors[quant_checked].coef[lane], int'($signed(quant_level[lane])),
                     vectors[quant_checked].level_want[lane]);
          end
          errors++;
        end
      end
      if (quant_first != (quant_checked % 3 == 0) || quant_last != (quant_checked % 3 == 2)) begin
        $display("ERROR quant beat %0d: flags", quant_checked);
        errors++;
      end
      quant_checked++;
    end
    if (rst_n && dequant_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (int'($signed(dequant_coef[lane])) != vectors[dequant_checked].coef_want[lane]) begin
          if (errors < 20) begin
            $display("MISMATCH dequant beat %0d lane %0d qp %0d dq %0d: level %0d got %0d want %0d",
                     dequant_checked, lane, vectors[dequant_checked].tu.qp,
                     vectors[dequant_checked].dq_en, vectors[dequant_checked].level[lane],
                     int'($signed(dequant_coef[lane])), vectors[dequant_checked].coef_want[lane]);
          end
          errors++;
        end
      end
      if (dequant_first != (dequant_checked % 3 == 0)) begin
        $display("ERROR dequant beat %0d: flags", dequant_checked);
        errors++;
      end
      dequant_checked++;
    end
  end

  // SEQUENCE
  initial begin
    string path;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_last = 1'b0;
    in_tu = '0;
    in_dq_en = 1'b0;
    in_q1 = '0;
    in_coef = '0;
    in_level = '0;
    quant_checked = 0;
    dequant_checked = 0;
    errors = 0;
    cycles = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    load_vectors(path);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int index = 0; index < vector_count; index++) begin
      @(negedge clk);
      in_valid = ($urandom_range(3) != 0);
      in_tu = vectors[index].tu;
      in_dq_en = vectors[index].dq_en;
      in_first = (index % 3 == 0);
      in_last = (index % 3 == 2);
      for (int lane = 0; lane < LANES; lane++) begin
        in_q1[lane] = vectors[index].q1_mask[lane];
        in_coef[lane] = COEF_W'(vectors[index].coef[lane]);
        in_level[lane] = LEVEL_W'(vectors[index].level[lane]);
      end
      if (!in_valid) index--;
    end
    @(negedge clk);
    in_valid = 1'b0;
    while (quant_checked < vector_count || dequant_checked < vector_count) @(posedge clk);
    if (errors != 0) $fatal(1, "FAIL %s: %0d mismatches in %0d beats", path, errors, vector_count);
    $display("PASS %s: %0d beats quantized and dequantized", path, vector_count);
    $finish;
  end

endmodule
