// Unit testbench of the intra predictor against reference vectors.
module tb_bly_pred;

  import bly_pkg::*;
  import bly_xform_pkg::*;

  parameter int SAMPLES_PER_CYCLE = 16;

  localparam int MAX_BLOCKS = 4096;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic                                                     req_valid;
  bly_pred_req_t                                            req;
  bly_ref_t                                                 refs;
  bly_ref_avail_t                                           avail;
  logic                                                     ready;
  logic                                                     table_read;
  logic           [   MIP_ROW_ADDR_W-1:0]                   table_row;
  logic           [                 63:0][MIP_WEIGHT_W-1:0] table_weights;
  logic                                                     out_valid;
  logic                                                     out_first;
  logic                                                     out_last;
  bly_sample_t    [SAMPLES_PER_CYCLE-1:0]                   out_samples;

  bly_pred #(
      .SAMPLES_PER_CYCLE(SAMPLES_PER_CYCLE)
  ) u_pred (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_pred_valid  (req_valid),
      .stage_pred_req    (req),
      .stage_pred_ref    (refs),
      .stage_pred_avail  (avail),
      .pred_stage_ready  (ready),
      .pred_table_read   (table_read),
      .pred_table_row    (table_row),
      .table_pred_weights(table_weights),
      .pred_stage_valid  (out_valid),
      .pred_stage_first  (out_first),
      .pred_stage_last   (out_last),
      .pred_stage_samples(out_samples)
  );

  // VECTORS
  bly_pred_req_t  requests    [MAX_BLOCKS];
  bly_ref_t       ref_list    [MAX_BLOCKS];
  bly_ref_avail_t avail_list  [MAX_BLOCKS];
  int             expected    [MAX_BLOCKS] [256];
  int             block_count;

  task automatic load_vectors(string path);
    int fd;
    int fields[9];
    int value;
    int size;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    block_count = 0;
    while ($fscanf(
        fd, "%d", fields[0]
    ) == 1) begin
      for (int field = 1; field < 9; field++) begin
        if ($fscanf(fd, "%d", fields[field]) != 1) $fatal(1, "short request in %s", path);
      end
      requests[block_count] = '0;
      requests[block_count].log2_size_m2 = 2'(fields[0]);
      requests[block_count].chroma = fields[1][0];
      requests[block_count].mode.mip = fields[2][0];
      requests[block_count].mode.transpose = fields[3][0];
      requests[block_count].mode.index = 6'(fields[4]);
      requests[block_count].depth = bly_depth_e'(fields[5]);
      avail_list[block_count].corner = fields[6][0];
      avail_list[block_count].above = REF_UNITS'(fields[7]);
      avail_list[block_count].left = REF_UNITS'(fields[8]);
      void'($fscanf(fd, "%d", value));
      ref_list[block_count].corner = SAMPLE_W'(value);
      for (int sample = 0; sample < REF_SIDE; sample ++) begin
        void'($fscanf(fd, "%d", value));
        ref_list[block_count].above[sample] = SAMPLE_W'(value);
      end
      for (int sample = 0; sample < REF_SIDE; sample ++) begin
        void'($fscanf(fd, "%d", value));
        ref_list[block_count].left[sample] = SAMPLE_W'(value);
      end
      size = 4 << fields[0];
      for (int index = 0; index < size * size; index++) begin
        if ($fscanf(fd, "%d", expected[block_count][index]) != 1) begin
          $fatal(1, "short block %0d in %s", block_count, path);
        end
      end
      block_count++;
    end
    $fclose(fd);
    if (block_count == 0) $fatal(1, "no vectors in %s", path);
  endtask

  // LATENCY
  // Cycles from the cycle a request is taken to the cycle its first row is valid.
  int accept_cycle[MAX_BLOCKS];
  int latency_min;
  int latency_max;

  // MIP TABLE
  // The table answers a read with 64 consecutive bytes one cycle later.
  logic [MIP_WEIGHT_W-1:0] table_bytes[MIP_TABLE_BYTES];

  task automatic load_table(string path);
    int fd;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    for (int index = 0; index < MIP_TABLE_BYTES; index++) begin
      if ($fscanf(fd, "%d", value) != 1) $fatal(1, "short table %s", path);
      table_bytes[index] = MIP_WEIGHT_W'(value);
    end
    $fclose(fd);
  endtask

  logic                  table_prepare;
  logic                  table_write;
  logic [MIP_ADDR_W-1:0] table_write_word;
  logic [          31:0] table_write_data;

  bly_mip_table u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .rst_warn          (1'b0),
      .ctrl_mip_wr_prepare(table_prepare),
      .ctrl_mip_wr_valid (table_write),
      .ctrl_mip_wr_addr  (table_write_word),
      .ctrl_mip_wr_data  (table_write_data),
      .pred_table_read   (table_read),
      .pred_table_row    (table_row),
      .table_pred_weights(table_weights)
  );

  // Words go in every other cycle, as APB delivers them, with byte 4k in bits 7:0 of word k. The
  // setup phase prepares the write and the access phase completes it.
  task automatic write_table();
    for (int word = 0; word < MIP_TABLE_BYTES / 4; word++) begin
      @(negedge clk);
      table_write = 1'b0;
      table_prepare = 1'b1;
      table_write_word = MIP_ADDR_W'(word);
      table_write_data = {
        table_bytes[4*word+3], table_bytes[4*word+2], table_bytes[4*word+1], table_bytes[4*word]
      };
      @(negedge clk);
      table_prepare = 1'b0;
      table_write = 1'b1;
    end
    @(negedge clk);
    table_write = 1'b0;
  endtask

  // MONITOR
  // Rows per beat are min(N, lanes / N); lanes past the block are not checked.
  int checked;
  int out_beat;
  int errors;
  int cycles;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: %0d of %0d blocks out", checked, block_count);
    if (rst_n && out_valid) begin
      int size;
      int rows;
      int beats;
      if (out_beat == 0) begin
        if (cycles - 1 - accept_cycle[checked] < latency_min) begin
          latency_min = cycles - 1 - accept_cycle[checked];
        end
        if (cycles - 1 - accept_cycle[checked] > latency_max) begin
          latency_max = cycles - 1 - accept_cycle[checked];
        end
      end
      size  = 4 << requests[checked].log2_size_m2;
      rows  = (SAMPLES_PER_CYCLE / size < size) ? SAMPLES_PER_CYCLE / size : size;
      beats = size / rows;
      if (out_first != (out_beat == 0) || out_last != (out_beat == beats - 1)) begin
        $display("ERROR block %0d beat %0d: flags %0b %0b", checked, out_beat, out_first, out_last);
        errors++;
      end
      for (int lane = 0; lane < size * rows; lane++) begin
        int row;
        int column;
        row = out_beat * rows + lane / size;
        column = lane % size;
        if (int'(out_samples[lane]) != expected[checked][row*size+column]) begin
          if (errors < 20) begin
            $display("MISMATCH block %0d size %0d mode %0d chroma %0d (%0d, %0d): got %0d want %0d",
                     checked, size, requests[checked].mode.index, requests[checked].chroma, column,
                     row, out_samples[lane], expected[checked][row*size+column]);
          end
          errors++;
        end
      end
      if (out_beat == beats - 1) begin
        out_beat = 0;
        checked++;
      end else begin
        out_beat++;
      end
    end
  end

  // SEQUENCE
  initial begin
    string path;
    string table_path;
    int gap_percent;
    req_valid = 1'b0;
    req = '0;
    refs = '0;
    avail = '0;
    checked = 0;
    out_beat = 0;
    errors = 0;
    cycles = 0;
    latency_min = WATCHDOG_CYCLES;
    latency_max = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    load_vectors(path);
    table_prepare = 1'b0;
    table_write = 1'b0;
    table_write_word = '0;
    table_write_data = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if ($value$plusargs("table=%s", table_path)) begin
      load_table(table_path);
      write_table();
    end
    for (int index = 0; index < block_count; index++) begin
      @(negedge clk);
      while ($urandom_range(
          99
      ) < gap_percent) begin
        req_valid = 1'b0;
        @(negedge clk);
      end
      req_valid = 1'b1;
      req = requests[index];
      refs = ref_list[index];
      avail = avail_list[index];
      #1;
      while (!ready) begin
        @(negedge clk);
        #1;
      end
      accept_cycle[index] = cycles;
      @(posedge clk);
      #1;
      req_valid = 1'b0;
    end
    while (checked < block_count) @(posedge clk);
    if (errors != 0) $fatal(1, "FAIL %s: %0d mismatches in %0d blocks", path, errors, block_count);
    $display("PASS %s: %0d blocks at %0d samples per cycle, latency %0d to %0d cycles", path,
             block_count, SAMPLES_PER_CYCLE, latency_min, latency_max);
    $finish;
  end

endmodule
