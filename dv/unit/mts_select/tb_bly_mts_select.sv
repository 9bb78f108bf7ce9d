// Unit testbench of the MTS pair choice against reference vectors.
module tb_bly_mts_select;

  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;

  localparam int MAX_TUS = 4096;
  localparam int MAX_GROUPS = 16;
  localparam int LATENCY = 6;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic                                                  in_valid;
  logic                                                  in_first;
  logic                                                  in_last;
  bly_mts_tu_t                                           in_tu;
  logic            [SEARCH_LAMBDA_W-1:0]                 in_lambda;
  bly_pair_group_t                                       in_coef;

  logic                                                  out_valid;
  bly_mts_tu_t                                           out_tu;
  bly_mts_t                                              out_pair;
  logic            [      MTS_PAIRS-1:0][MTS_COST_W-1:0] out_cost;

  bly_mts_select u_select (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_select_valid (in_valid),
      .stage_select_first (in_first),
      .stage_select_last  (in_last),
      .stage_select_tu    (in_tu),
      .stage_select_lambda(in_lambda),
      .stage_select_coef  (in_coef),
      .select_stage_valid (out_valid),
      .select_stage_tu    (out_tu),
      .select_stage_pair  (out_pair),
      .select_stage_cost  (out_cost)
  );

  // VECTORS
  typedef struct {
    bly_mts_tu_t tu;
    int          lambda;
    int          groups;
    int          coef[MAX_GROUPS][MTS_PAIRS][GROUP_SAMPLES];
    int          cost[MTS_PAIRS];
    int          pair;
  } vector_t;

  vector_t vectors      [MAX_TUS];
  int      vector_count;

  task automatic load_vectors(string path);
    int fd;
    int id;
    int size_code;
    int depth;
    int chroma;
    int mts_en;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    vector_count = 0;
    while ($fscanf(
        fd, "%d %d %d %d %d %d", id, size_code, depth, chroma, mts_en, vectors[vector_count].lambda
    ) == 6) begin
      vectors[vector_count].tu.id = TU_ID_W'(id);
      vectors[vector_count].tu.log2_size_m2 = 2'(size_code);
      vectors[vector_count].tu.depth = bly_depth_e'(depth);
      vectors[vector_count].tu.chroma = chroma[0];
      vectors[vector_count].tu.mts_en = mts_en[0];
      vectors[vector_count].groups = 1 << (2 * size_code);
      for (int group = 0; group < vectors[vector_count].groups; group++) begin
        for (int pair = 0; pair < MTS_PAIRS; pair++) begin
          for (int lane = 0; lane < GROUP_SAMPLES; lane++) begin
            void'($fscanf(fd, "%d", vectors[vector_count].coef[group][pair][lane]));
          end
        end
      end
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        void'($fscanf(fd, "%d", vectors[vector_count].cost[pair]));
      end
      if ($fscanf(fd, "%d", vectors[vector_count].pair) != 1) begin
        $fatal(1, "short line %0d in %s", vector_count + 1, path);
      end
      vector_count++;
    end
    $fclose(fd);
    if (vector_count == 0) $fatal(1, "no vectors in %s", path);
  endtask

  // EXPECTED ORDER
  // The driver queues each TU whose last group it presented, with the cycle of that group.
  int expected_index[$];
  int expected_cycle[$];
  int cycles;

  // MONITOR
  int checked;
  int errors;
  int ties;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog");
    if (rst_n && out_valid) begin
      int index;
      int minimum;
      int count_at_minimum;
      if (expected_index.size() == 0) begin
        $display("ERROR unexpected choice for TU %0d", out_tu.id);
        errors++;
      end else begin
        index = expected_index.pop_front();
        if (cycles != expected_cycle.pop_front() + LATENCY) begin
          $display("ERROR TU %0d: choice at cycle %0d, not %0d after its last group", index,
                   cycles, LATENCY);
          errors++;
        end
        if (out_tu != vectors[index].tu) begin
          $display("ERROR TU %0d: record %h, want %h", index, out_tu, vectors[index].tu);
          errors++;
        end
        if (int'(out_pair) != vectors[index].pair) begin
          if (errors < 20) begin
            $display("MISMATCH TU %0d: pair %0d, want %0d", index, out_pair, vectors[index].pair);
          end
          errors++;
        end
        minimum = vectors[index].cost[0];
        for (int pair = 0; pair < MTS_PAIRS; pair++) begin
          if (int'(out_cost[pair]) != vectors[index].cost[pair]) begin
            if (errors < 20) begin
              $display("MISMATCH TU %0d pair %0d: cost %0d, want %0d", index, pair, out_cost[pair],
                       vectors[index].cost[pair]);
            end
            errors++;
          end
          if (vectors[index].cost[pair] < minimum) minimum = vectors[index].cost[pair];
        end
        count_at_minimum = 0;
        for (int pair = 0; pair < MTS_PAIRS; pair++) begin
          if (vectors[index].cost[pair] == minimum) count_at_minimum++;
        end
        if (count_at_minimum > 1) ties++;
        checked++;
      end
    end
  end

  // DRIVER
  task automatic drive_group(int index, int group);
    in_valid  = 1'b1;
    in_first  = (group == 0);
    in_last   = (group == vectors[index].groups - 1);
    in_tu     = vectors[index].tu;
    in_lambda = SEARCH_LAMBDA_W'(vectors[index].lambda);
    for (int pair = 0; pair < MTS_PAIRS; pair++) begin
      for (int lane = 0; lane < GROUP_SAMPLES; lane++) begin
        in_coef[pair][lane] = COEF_W'(vectors[index].coef[group][pair][lane]);
      end
    end
  endtask

  task automatic idle();
    in_valid = 1'b0;
    in_first = 1'b0;
    in_last  = 1'b0;
    in_tu    = bly_mts_tu_t'($urandom);
    in_coef  = {$urandom, $urandom, $urandom, $urandom};
  endtask

  // A TU is sent back to back or with random gaps, and the TU record of later groups is
  // scrambled, because the unit reads it with the first group only.
  task automatic send_tu(int index, bit gaps, int stop_after);
    for (int group = 0; group < vectors[index].groups && group != stop_after; group++) begin
      @(negedge clk);
      while (gaps && $urandom_range(
          9
      ) < 3) begin
        idle();
        @(negedge clk);
      end
      drive_group(index, group);
      if (group != 0) begin
        in_tu = bly_mts_tu_t'($urandom);
        in_lambda = SEARCH_LAMBDA_W'($urandom);
      end
      if (in_last) begin
        expected_index.push_back(index);
        expected_cycle.push_back(cycles + 1);
      end
    end
  endtask

  // SEQUENCE
  initial begin
    string path;
    int reset_index;
    int resets;
    idle();
    in_lambda = '0;
    checked = 0;
    errors = 0;
    ties = 0;
    cycles = 0;
    resets = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    load_vectors(path);
    reset_index = vector_count / 2;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int index = 0; index < vector_count; index++) begin
      if (index == reset_index && vectors[index].groups > 1) begin
        // Half a TU, then a reset: the unit must drop it and take the next TU cleanly.
        @(negedge clk);
        idle();
        while (expected_index.size() != 0) @(negedge clk);
        send_tu(index, 1'b0, vectors[index].groups / 2);
        @(negedge clk);
        idle();
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        resets++;
      end else if (index == reset_index) begin
        reset_index++;
        send_tu(index, 1'b0, -1);
      end else begin
        send_tu(index, (index % 4) == 1, -1);
      end
    end
    @(negedge clk);
    idle();
    repeat (LATENCY + 4) @(negedge clk);
    if (expected_index.size() != 0) begin
      $display("ERROR %0d TUs without a choice", expected_index.size());
      errors++;
    end
    if (resets != 1) begin
      $display("ERROR the reset in traffic did not run");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors in %0d TUs", path, errors, vector_count);
    $display("PASS %s: %0d TUs chosen, %0d with tied costs, one reset in traffic", path, checked,
             ties);
    $finish;
  end

endmodule
