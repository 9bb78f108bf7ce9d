// Unit testbench of the five-pair forward transform against reference vectors.
module tb_bly_mts_former;

  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;

  localparam int MAX_TUS = 2048;
  localparam int MAX_SAMPLES = 256;
  localparam int MAX_GROUPS = 16;
  localparam int LONGEST_LATENCY = mts_former_latency(SIZE_16);
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic                                     in_valid;
  logic                                     in_first;
  bly_mts_tu_t                              in_tu;
  logic signed     [LANES-1:0][RESID_W-1:0] in_residual;
  logic                                     ready;
  logic                                     out_valid;
  logic                                     out_first;
  logic                                     out_last;
  logic            [      3:0]              out_group;
  bly_mts_tu_t                              out_tu;
  bly_pair_group_t                          out_coef;

  bly_mts_former u_former (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stage_former_valid   (in_valid),
      .stage_former_first   (in_first),
      .stage_former_tu      (in_tu),
      .stage_former_residual(in_residual),
      .former_stage_ready   (ready),
      .former_stage_valid   (out_valid),
      .former_stage_first   (out_first),
      .former_stage_last    (out_last),
      .former_stage_group   (out_group),
      .former_stage_tu      (out_tu),
      .former_stage_coef    (out_coef)
  );

  // VECTORS
  typedef struct {
    bly_mts_tu_t tu;
    int          size;
    int          residual[MAX_SAMPLES];
    int          coef[MAX_GROUPS][MTS_PAIRS][GROUP_SAMPLES];  // in leaving order
  } vector_t;

  vector_t vectors      [MAX_TUS];
  int      vector_count;
  int      size_count   [      3];

  task automatic load_vectors(string path);
    int fd;
    int id;
    int depth;
    int size_code;
    int groups;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    vector_count = 0;
    while ($fscanf(
        fd, "%d %d %d", id, depth, size_code
    ) == 3) begin
      vectors[vector_count].tu = '0;
      vectors[vector_count].tu.id = TU_ID_W'(id);
      vectors[vector_count].tu.log2_size_m2 = 2'(size_code);
      vectors[vector_count].tu.depth = bly_depth_e'(depth);
      vectors[vector_count].tu.mts_en = 1'b1;
      vectors[vector_count].size = 4 << size_code;
      for (int sample = 0; sample < (16 << (2 * size_code)); sample ++) begin
        void'($fscanf(fd, "%d", vectors[vector_count].residual[sample]));
      end
      groups = 1 << (2 * size_code);
      for (int depth_index = 0; depth_index < groups; depth_index++) begin
        for (int pair = 0; pair < MTS_PAIRS; pair++) begin
          for (int position = 0; position < GROUP_SAMPLES; position++) begin
            if ($fscanf(
                    fd, "%d", vectors[vector_count].coef[depth_index][pair][position]
                ) != 1) begin
              $fatal(1, "short line %0d in %s", vector_count + 1, path);
            end
          end
        end
      end
      vector_count++;
    end
    $fclose(fd);
    if (vector_count == 0) $fatal(1, "no vectors in %s", path);
  endtask

  function automatic int groups_of(int index);
    return (vectors[index].size / 4) * (vectors[index].size / 4);
  endfunction

  // EXPECTED GROUPS
  int expected_index[$];
  int expected_depth[$];
  int expected_cycle[$];
  int cycles;

  // MONITOR
  int checked_groups;
  int checked_tus;
  int errors;
  int saturated;  // expected coefficients at -32768 or 32767

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog");
    if (rst_n && out_valid) begin
      int index;
      int depth_index;
      int groups;
      if (expected_index.size() == 0) begin
        $display("ERROR unexpected group of TU %0d", out_tu.id);
        errors++;
      end else begin
        index = expected_index.pop_front();
        depth_index = expected_depth.pop_front();
        groups = groups_of(index);
        if (cycles != expected_cycle.pop_front()) begin
          $display("ERROR TU %0d group %0d: out at cycle %0d, not %0d after the last beat", index,
                   groups - 1 - depth_index, cycles,
                   mts_former_latency(vectors[index].tu.log2_size_m2) + depth_index);
          errors++;
        end
        if (out_tu != vectors[index].tu || int'(out_group) != groups - 1 - depth_index ||
            out_first != (depth_index == 0) || out_last != (depth_index == groups - 1)) begin
          $display("ERROR TU %0d: record %h group %0d first %b last %b, want %h group %0d", index,
                   out_tu, out_group, out_first, out_last, vectors[index].tu,
                   groups - 1 - depth_index);
          errors++;
        end
        for (int pair = 0; pair < MTS_PAIRS; pair++) begin
          for (int position = 0; position < GROUP_SAMPLES; position++) begin
            int value;
            value = int'($signed(out_coef[pair][position]));
            if (vectors[index].coef[depth_index][pair][position] == -32768 ||
                vectors[index].coef[depth_index][pair][position] == 32767) begin
              saturated++;
            end
            if (value != vectors[index].coef[depth_index][pair][position]) begin
              if (errors < 20) begin
                $display("MISMATCH TU %0d size %0d group %0d pair %0d position %0d: %0d, want %0d",
                         index, vectors[index].size, groups - 1 - depth_index, pair, position,
                         value, vectors[index].coef[depth_index][pair][position]);
              end
              errors++;
            end
          end
        end
        checked_groups++;
        if (depth_index == groups - 1) begin
          checked_tus++;
          size_count[vectors[index].tu.log2_size_m2]++;
        end
      end
    end
  end

  // DRIVER
  task automatic idle();
    in_valid = 1'b0;
    in_first = 1'($urandom);
    for (int lane = 0; lane < LANES; lane++) in_residual[lane] = RESID_W'($urandom);
  endtask

  // Lane l of beat b holds row b at 16 points, row 2b + l / 8 at 8 points and row l / 4 at 4.
  task automatic load_beat(int index, int beat);
    int size;
    size = vectors[index].size;
    for (int lane = 0; lane < LANES; lane++) begin
      int row;
      int column;
      row = (size == 16) ? beat : (size == 8) ? 2 * beat + lane / 8 : lane / 4;
      column = lane % size;
      in_residual[lane] = RESID_W'(vectors[index].residual[size*row+column]);
    end
  endtask

  // Beats of one TU, with a gap before a beat at the given percentage. The TU record is shown
  // until the unit is ready for it.
  task automatic send_tu(int index, int gap_percent, int beats_to_send, bit expect_out);
    int beats;
    beats = vectors[index].size * vectors[index].size / LANES;
    in_valid = 1'b0;
    in_tu = vectors[index].tu;
    #1;
    while (!ready) begin
      @(negedge clk);
      in_tu = vectors[index].tu;
      #1;
    end
    for (int beat = 0; beat < beats_to_send; beat++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        idle();
        @(negedge clk);
      end
      in_valid = 1'b1;
      in_first = (beat == 0);
      in_tu = vectors[index].tu;
      load_beat(index, beat);
      if (expect_out && beat == beats - 1) begin
        for (int depth_index = 0; depth_index < groups_of(index); depth_index++) begin
          expected_index.push_back(index);
          expected_depth.push_back(depth_index);
          expected_cycle.push_back(cycles + 1 + mts_former_latency(vectors[index].tu.log2_size_m2) +
                                   depth_index);
        end
      end
      @(negedge clk);
    end
    idle();
  endtask

  // SEQUENCE
  // The first half runs back to back, the second with 30% gaps. In the middle a reset hits the
  // unit with one TU in the column pass and part of the next in the row pass, and the next TU
  // starts in the first cycle after the reset.
  initial begin
    string path;
    int reset_index;
    idle();
    in_tu = '0;
    checked_groups = 0;
    checked_tus = 0;
    saturated = 0;
    errors = 0;
    cycles = 0;
    for (int size = 0; size < 3; size++) size_count[size] = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    load_vectors(path);
    reset_index = vector_count / 2;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int index = 0; index < vector_count; index++) begin
      if (index == reset_index) begin
        while (expected_index.size() != 0) @(negedge clk);
        send_tu(index, 0, vectors[index].size * vectors[index].size / LANES, 1'b0);
        send_tu(index + 1, 0, 1, 1'b0);
        repeat (2) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        index += 2;
      end
      send_tu(index, (index > reset_index + 2) ? 30 : 0,
              vectors[index].size * vectors[index].size / LANES, 1'b1);
    end
    repeat (LONGEST_LATENCY + MAX_GROUPS + 4) @(negedge clk);
    if (expected_index.size() != 0) begin
      $display("ERROR %0d groups never came out", expected_index.size());
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors in %0d TUs", path, errors, vector_count);
    $display("PASS %s: %0d TUs (%0d at 4x4, %0d at 8x8, %0d at 16x16), %0d groups in five pairs,",
             path, checked_tus, size_count[0], size_count[1], size_count[2], checked_groups);
    $display("two TUs dropped by a reset in traffic, %0d coefficients at the clip limits",
             saturated);
    $finish;
  end

endmodule
