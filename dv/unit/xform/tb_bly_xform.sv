// Unit testbench of the forward and inverse transforms against reference vectors.
module tb_bly_xform;

  import bly_pkg::*;
  import bly_xform_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MAX_TUS = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICES UNDER TEST
  logic                                   fwd_valid;
  logic                                   fwd_first;
  bly_xform_tu_t                          fwd_tu;
  logic signed   [LANES-1:0][RESID_W-1:0] fwd_residual;
  logic                                   fwd_ready;
  logic                                   fwd_out_valid;
  logic                                   fwd_out_first;
  logic                                   fwd_out_last;
  bly_xform_tu_t                          fwd_out_tu;
  logic signed   [LANES-1:0][ COEF_W-1:0] fwd_out_coef;

  logic                                   inv_valid;
  logic                                   inv_first;
  bly_xform_tu_t                          inv_tu;
  logic signed   [LANES-1:0][ COEF_W-1:0] inv_coef;
  logic                                   inv_ready;
  logic                                   inv_out_valid;
  logic                                   inv_out_first;
  logic                                   inv_out_last;
  bly_xform_tu_t                          inv_out_tu;
  logic signed   [LANES-1:0][RESID_W-1:0] inv_out_residual;

  bly_fwd_xform u_fwd (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_fwd_valid   (fwd_valid),
      .stage_fwd_first   (fwd_first),
      .stage_fwd_tu      (fwd_tu),
      .stage_fwd_residual(fwd_residual),
      .fwd_stage_ready   (fwd_ready),
      .fwd_stage_valid   (fwd_out_valid),
      .fwd_stage_first   (fwd_out_first),
      .fwd_stage_last    (fwd_out_last),
      .fwd_stage_tu      (fwd_out_tu),
      .fwd_stage_coef    (fwd_out_coef)
  );

  bly_inv_xform u_inv (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_inv_valid   (chain ? fwd_out_valid : inv_valid),
      .stage_inv_first   (chain ? fwd_out_first : inv_first),
      .stage_inv_tu      (chain ? fwd_out_tu : inv_tu),
      .stage_inv_coef    (chain ? fwd_out_coef : inv_coef),
      .inv_stage_ready   (inv_ready),
      .inv_stage_valid   (inv_out_valid),
      .inv_stage_first   (inv_out_first),
      .inv_stage_last    (inv_out_last),
      .inv_stage_tu      (inv_out_tu),
      .inv_stage_residual(inv_out_residual)
  );

  // VECTORS
  int tu_count;
  bly_xform_tu_t tus[MAX_TUS];
  int inputs[MAX_TUS][256];
  int expected[MAX_TUS][256];
  bit inverse;
  bit chain;  // forward output drives the inverse input, which is checked
  bit verbose;
  int gap_percent;

  function automatic int tu_size(bly_xform_tu_t tu);
    return 4 << tu.log2_size_m2;
  endfunction

  task automatic load_vectors(string path);
    int fd;
    int size_code;
    int hor;
    int ver;
    int depth;
    int size;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    tu_count = 0;
    while ($fscanf(
        fd, "%d %d %d %d", size_code, hor, ver, depth
    ) == 4) begin
      tus[tu_count].log2_size_m2 = 2'(size_code);
      tus[tu_count].hor = bly_kernel_e'(hor);
      tus[tu_count].ver = bly_kernel_e'(ver);
      tus[tu_count].depth = bly_depth_e'(depth);
      size = tu_size(tus[tu_count]);
      for (int index = 0; index < size * size; index++) begin
        if ($fscanf(fd, "%d", inputs[tu_count][index]) != 1) $fatal(1, "short input in %s", path);
      end
      for (int index = 0; index < size * size; index++) begin
        if ($fscanf(fd, "%d", expected[tu_count][index]) != 1) begin
          $fatal(1, "short expected block in %s", path);
        end
      end
      tu_count++;
    end
    $fclose(fd);
    if (tu_count == 0) $fatal(1, "no vectors in %s", path);
  endtask

  // LATENCY
  // Cycles from a TU's last input beat to its first output beat, which must equal the package
  // figure for its size.
  int last_in_cycle[MAX_TUS];
  int latency_min;
  int latency_max;
  int latency_errors;

  // DRIVER
  // Lane l of beat b carries row b x (16 / N) + l / N, column l mod N.
  task automatic drive();
    for (int tu_index = 0; tu_index < tu_count; tu_index++) begin
      int size;
      int beats;
      size  = tu_size(tus[tu_index]);
      beats = size * size / LANES;
      for (int beat = 0; beat < beats; beat++) begin
        while ($urandom_range(
            99
        ) < gap_percent) begin
          @(negedge clk);
        end
        fwd_tu = tus[tu_index];
        inv_tu = tus[tu_index];
        // ready depends on the size being offered, so let it settle before sampling
        #1;
        if (beat == 0) begin
          while (!(inverse && !chain ? inv_ready : fwd_ready)) begin
            @(negedge clk);
            #1;
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          int row;
          int column;
          row = beat * (LANES / size) + lane / size;
          column = lane % size;
          fwd_residual[lane] = RESID_W'(inputs[tu_index][row*size+column]);
          inv_coef[lane] = COEF_W'(inputs[tu_index][row*size+column]);
        end
        fwd_first = (beat == 0);
        inv_first = (beat == 0);
        fwd_valid = !inverse || chain;
        inv_valid = inverse && !chain;
        if (beat == beats - 1) last_in_cycle[tu_index] = cycles;
        @(negedge clk);
        fwd_valid = 1'b0;
        inv_valid = 1'b0;
      end
    end
  endtask

  // MONITOR
  int                   checked_tus;
  int                   errors;
  int                   out_beat;
  int                   out_tu;

  logic                 mon_valid;
  logic                 mon_first;
  logic                 mon_last;
  bly_xform_tu_t        mon_tu;
  logic          [15:0] mon_data    [LANES];

  always @(posedge clk) begin
    if (rst_n && chain && fwd_out_valid && fwd_out_first && !inv_ready) begin
      $display("ERROR chained TU %0d reaches the inverse transform while it is not ready", out_tu);
      errors++;
    end
    mon_valid = inverse || chain ? inv_out_valid : fwd_out_valid;
    mon_first = inverse || chain ? inv_out_first : fwd_out_first;
    mon_last  = inverse || chain ? inv_out_last : fwd_out_last;
    mon_tu    = inverse || chain ? inv_out_tu : fwd_out_tu;
    for (int lane = 0; lane < LANES; lane++) begin
      mon_data[lane] = inverse || chain ? 16'($signed(inv_out_residual[lane])) : fwd_out_coef[lane];
    end
    if (rst_n && mon_valid) begin
      int size;
      if (out_beat == 0) begin
        int latency;
        int wanted;
        latency = cycles - 1 - last_in_cycle[out_tu];
        wanted = inverse ? inv_xform_latency(tus[out_tu].log2_size_m2) :
            fwd_xform_latency(tus[out_tu].log2_size_m2);
        if (chain) begin
          wanted = fwd_xform_latency(tus[out_tu].log2_size_m2) + int'(xform_beats(
              tus[out_tu].log2_size_m2)) - 1 + inv_xform_latency(tus[out_tu].log2_size_m2);
        end
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (latency != wanted) begin
          if (latency_errors < 20) begin
            $display("ERROR TU %0d size %0d: latency %0d cycles, expected %0d", out_tu,
                     tu_size(tus[out_tu]), latency, wanted);
          end
          latency_errors++;
        end
      end
      if (verbose) $display("out beat %0d of TU %0d: %p", out_beat, out_tu, mon_data);
      size = tu_size(tus[out_tu]);
      if (mon_first != (out_beat == 0)) begin
        $display("ERROR TU %0d beat %0d: first flag %0b", out_tu, out_beat, mon_first);
        errors++;
      end
      if (mon_tu != tus[out_tu]) begin
        $display("ERROR TU %0d: descriptor mismatch", out_tu);
        errors++;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int row;
        int column;
        int want;
        row = out_beat * (LANES / size) + lane / size;
        column = lane % size;
        want = expected[out_tu][row*size+column];
        if (int'($signed(mon_data[lane])) != want) begin
          if (errors < 20) begin
            $display(
                "MISMATCH TU %0d size %0d kernels %0d/%0d depth %0d row %0d column %0d: got %0d want %0d",
                out_tu, size, mon_tu.hor, mon_tu.ver, mon_tu.depth, row, column,
                $signed(mon_data[lane]), want);
          end
          errors++;
        end
      end
      if (mon_last != (out_beat == size * size / LANES - 1)) begin
        $display("ERROR TU %0d beat %0d: last flag %0b", out_tu, out_beat, mon_last);
        errors++;
      end
      if (mon_last) begin
        out_beat = 0;
        out_tu++;
        checked_tus++;
      end else begin
        out_beat++;
      end
    end
  end

  // WATCHDOG
  int cycles;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d of %0d TUs out", checked_tus, tu_count);
  end

  // SEQUENCE
  initial begin
    string path;
    int seed;
    fwd_valid = 1'b0;
    inv_valid = 1'b0;
    fwd_first = 1'b0;
    inv_first = 1'b0;
    fwd_tu = '0;
    inv_tu = '0;
    fwd_residual = '0;
    inv_coef = '0;
    checked_tus = 0;
    latency_min = WATCHDOG_CYCLES;
    latency_max = 0;
    latency_errors = 0;
    cycles = 0;
    errors = 0;
    out_beat = 0;
    out_tu = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    chain   = $test$plusargs("chain");
    inverse = $test$plusargs("inverse");
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    load_vectors(path);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    drive();
    while (checked_tus < tu_count) @(posedge clk);
    repeat (20) @(posedge clk);
    errors += latency_errors;
    if (errors != 0) $fatal(1, "FAIL %s: %0d mismatches in %0d TUs", path, errors, tu_count);
    $display("PASS %s: %0d TUs %s, latency %0d to %0d cycles", path, tu_count,
             chain ? "chained" : inverse ? "inverse" : "forward", latency_min, latency_max);
    $finish;
  end

endmodule
