// Unit testbench of the 4x4 inverse transform of any pair against reference vectors.
module tb_bly_inv_xform4;

  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;

  localparam int MAX_TUS = 8192;
  localparam int LATENCY = 6;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic                                             in_valid;
  bly_mts_tu_t                                      in_tu;
  bly_mts_t                                         in_pair;
  bly_coef_group_t                                  in_coef;
  logic                                             out_valid;
  bly_mts_tu_t                                      out_tu;
  logic signed     [GROUP_SAMPLES-1:0][RESID_W-1:0] out_residual;

  bly_inv_xform4 u_inv4 (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_inv4_valid   (in_valid),
      .stage_inv4_tu      (in_tu),
      .stage_inv4_pair    (in_pair),
      .stage_inv4_coef    (in_coef),
      .inv4_stage_valid   (out_valid),
      .inv4_stage_tu      (out_tu),
      .inv4_stage_residual(out_residual)
  );

  // VECTORS
  typedef struct {
    bly_mts_tu_t tu;
    int          pair;
    int          coef[GROUP_SAMPLES];
    int          residual[GROUP_SAMPLES];
  } vector_t;

  vector_t vectors      [  MAX_TUS];
  int      vector_count;
  int      pair_count   [MTS_PAIRS];

  task automatic load_vectors(string path);
    int fd;
    int id;
    int depth;
    int pair;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    vector_count = 0;
    while ($fscanf(
        fd, "%d %d %d", id, depth, pair
    ) == 3) begin
      vectors[vector_count].tu = '0;
      vectors[vector_count].tu.id = TU_ID_W'(id);
      vectors[vector_count].tu.depth = bly_depth_e'(depth);
      vectors[vector_count].tu.mts_en = 1'b1;
      vectors[vector_count].pair = pair;
      for (int position = 0; position < GROUP_SAMPLES; position++) begin
        void'($fscanf(fd, "%d", vectors[vector_count].coef[position]));
      end
      for (int lane = 0; lane < GROUP_SAMPLES; lane++) begin
        if ($fscanf(fd, "%d", vectors[vector_count].residual[lane]) != 1) begin
          $fatal(1, "short line %0d in %s", vector_count + 1, path);
        end
      end
      vector_count++;
    end
    $fclose(fd);
    if (vector_count == 0) $fatal(1, "no vectors in %s", path);
  endtask

  // EXPECTED ORDER
  int expected_index[$];
  int expected_cycle[$];
  int cycles;

  // MONITOR
  int checked;
  int errors;
  int saturated;  // expected residuals at -4096 or 4095

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog");
    if (rst_n && out_valid) begin
      int index;
      if (expected_index.size() == 0) begin
        $display("ERROR unexpected TU %0d", out_tu.id);
        errors++;
      end else begin
        index = expected_index.pop_front();
        if (cycles != expected_cycle.pop_front() + LATENCY) begin
          $display("ERROR TU %0d: out at cycle %0d, not %0d after its input", index, cycles,
                   LATENCY);
          errors++;
        end
        if (out_tu != vectors[index].tu) begin
          $display("ERROR TU %0d: record %h, want %h", index, out_tu, vectors[index].tu);
          errors++;
        end
        for (int lane = 0; lane < GROUP_SAMPLES; lane++) begin
          int value;
          value = int'($signed(out_residual[lane]));
          if (vectors[index].residual[lane] == -4096 || vectors[index].residual[lane] == 4095) begin
            saturated++;
          end
          if (value != vectors[index].residual[lane]) begin
            if (errors < 20) begin
              $display("MISMATCH TU %0d pair %0d lane %0d: %0d, want %0d", index,
                       vectors[index].pair, lane, value, vectors[index].residual[lane]);
            end
            errors++;
          end
        end
        pair_count[vectors[index].pair]++;
        checked++;
      end
    end
  end

  // DRIVER
  task automatic idle();
    in_valid = 1'b0;
    in_tu = bly_mts_tu_t'($urandom);
    in_pair = bly_mts_t'($urandom);
    for (int position = 0; position < GROUP_SAMPLES; position++)
      in_coef[position] = COEF_W'($urandom);
  endtask

  task automatic send(int index);
    in_valid = 1'b1;
    in_tu = vectors[index].tu;
    in_pair = bly_mts_t'(vectors[index].pair);
    for (int position = 0; position < GROUP_SAMPLES; position++) begin
      in_coef[position] = COEF_W'(vectors[index].coef[position]);
    end
    expected_index.push_back(index);
    expected_cycle.push_back(cycles + 1);
  endtask

  // SEQUENCE
  // The first half runs back to back, the second with 30% gaps. In the middle a reset hits the
  // pipeline with TUs in flight, which must not come out, and the next TU arrives in the first
  // cycle after the reset.
  initial begin
    string path;
    int reset_index;
    idle();
    checked = 0;
    saturated = 0;
    errors = 0;
    cycles = 0;
    for (int pair = 0; pair < MTS_PAIRS; pair++) pair_count[pair] = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    load_vectors(path);
    reset_index = vector_count / 2;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int index = 0; index < vector_count; index++) begin
      @(negedge clk);
      if (index == reset_index) begin
        idle();
        while (expected_index.size() != 0) @(negedge clk);
        for (int lost = 0; lost < 3; lost++) begin
          in_valid = 1'b1;
          in_tu = vectors[index+lost].tu;
          in_pair = bly_mts_t'(vectors[index+lost].pair);
          @(negedge clk);
        end
        idle();
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        index += 3;
      end
      while (index > reset_index + 3 && $urandom_range(
          9
      ) < 3) begin
        idle();
        @(negedge clk);
      end
      send(index);
    end
    @(negedge clk);
    idle();
    repeat (LATENCY + 4) @(negedge clk);
    if (expected_index.size() != 0) begin
      $display("ERROR %0d TUs never came out", expected_index.size());
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors in %0d TUs", path, errors, vector_count);
    $display("PASS %s: %0d TUs (pairs 0 to 4: %0d %0d %0d %0d %0d), three dropped by a reset", path,
             checked, pair_count[0], pair_count[1], pair_count[2], pair_count[3], pair_count[4]);
    $display("%0d residual samples at the clip limits", saturated);
    $finish;
  end

endmodule
