// Search predictor lane of four predictors, with its gathers and Hadamard job issue.
module bly_search_lane
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_tools_pkg::*;
#(
    parameter int PRED_LATENCY = 7  // request to first beat of bly_pred
) (
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // Only the count, busy flag and edge flags of the slot are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t  stage_lane_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input bly_depth_e stage_lane_depth,

    // originals: words 0 to 3 are the luma 8x8 regions, 4 and 5 the Cb and Cr blocks
    input logic                                       stage_lane_original_valid,
    input logic        [SEARCH_WORD_W-1:0]              stage_lane_original_word,
    input bly_sample_t [            3:0][       15:0] stage_lane_original,

    // best angles of the blocks, one cycle after the read
    output logic [3:0]                       lane_lists_angle_read,
    output logic [3:0][    BLOCK_ID_W-1:0]   lane_lists_angle_block,
    input  logic [3:0][SEARCH_ANGLE_W-1:0]   lists_lane_angle,

    // references, selected by the stage in the cycle of the request
    output logic     [3:0]                 lane_stage_ref_valid,
    output logic     [3:0]                 lane_stage_ref_chroma,
    output logic     [3:0][BLOCK_ID_W-1:0] lane_stage_ref_block,  // component for chroma
    input  bly_ref_t [3:0]                 stage_lane_ref,

    output logic                                   lane_satd_valid,
    output logic                                   lane_satd_size8,
    output bly_search_job_t                        lane_satd_job,
    output logic signed [3:0][15:0][  RESID_W-1:0] lane_satd_residual
);

  localparam int PREDICTORS = 4;
  localparam int GATHERS = 4;
  localparam int LOOKAHEAD = 2;  // table read to request

  // REQUEST TABLE
  typedef struct packed {
    logic                  valid;
    bly_search_level_e     level;
    logic [BLOCK_ID_W-1:0] block;  // component for chroma
    logic [1:0]            step;
    logic [5:0]            mode;   // step 1 mode, or chroma mode
    logic                  upper;  // second mode of step 2 or 3
  } lane_request_t;

  typedef lane_request_t [SEARCH_TABLE_COUNTS-1:0][PREDICTORS-1:0] request_table_t;

  // Planar, DC, then the angles 2, 6, ... 34.
  function automatic logic [5:0] step1_mode(input int m);
    return m < 2 ? 6'(m) : 6'(4 * m - 6);
  endfunction

  function automatic lane_request_t make_request(
      input bly_search_level_e level, input logic [BLOCK_ID_W-1:0] block, input logic [1:0] step,
      input logic [5:0] mode, input logic upper);
    lane_request_t request;
    request.valid = 1'b1;
    request.level = level;
    request.block = block;
    request.step  = step;
    request.mode  = mode;
    request.upper = upper;
    return request;
  endfunction

  function automatic request_table_t build_requests();
    request_table_t table_out;
    for (int c = 0; c < SEARCH_TABLE_COUNTS; c++) table_out[c] = '0;
    for (int i = 0; i < PREDICTORS; i++) begin
      for (int m = 0; m < 11; m++) begin
        for (int q = 0; q < 4; q++) begin
          table_out[24+4*m+q][i] =
              make_request(SEARCH_LEVEL_4, 5'(4 * q + i), 2'd1, step1_mode(m), 1'b0);
        end
        table_out[68+4*m+i][i] = make_request(SEARCH_LEVEL_8, 5'(16 + i), 2'd1, step1_mode(m), 1'b0);
      end
      for (int r = 0; r < 3; r++) begin
        if (4 * r + i < 11) begin
          table_out[112+16*r+2*i][i] =
              make_request(SEARCH_LEVEL_16, 5'(BLOCK_16X16), 2'd1, step1_mode(4 * r + i),
                           1'b0);
        end
      end
      for (int k = 0; k < 2; k++) begin
        for (int q = 0; q < 4; q++) begin
          table_out[164+4*k+q][i] = make_request(SEARCH_LEVEL_4, 5'(4 * q + i), 2'd2, '0, 1'(k));
          table_out[202+4*k+q][i] = make_request(SEARCH_LEVEL_4, 5'(4 * q + i), 2'd3, '0, 1'(k));
        end
        table_out[172+4*k+i][i] = make_request(SEARCH_LEVEL_8, 5'(16 + i), 2'd2, '0, 1'(k));
        table_out[210+4*k+i][i] = make_request(SEARCH_LEVEL_8, 5'(16 + i), 2'd3, '0, 1'(k));
      end
    end
    for (int k = 0; k < 2; k++) begin
      table_out[183+2*k][k] = make_request(SEARCH_LEVEL_16, 5'(BLOCK_16X16), 2'd2, '0, 1'(k));
      table_out[220+2*k][k] = make_request(SEARCH_LEVEL_16, 5'(BLOCK_16X16), 2'd3, '0, 1'(k));
    end
    for (int n = 0; n < 8; n++) begin
      table_out[183+4*(n/2)+n%2][2+n%2] = make_request(SEARCH_LEVEL_CHROMA, 5'(n / 4), 2'd1, 6'(n % 4), 1'b0);
    end
    return table_out;
  endfunction

  localparam request_table_t REQUEST = build_requests();

  // BEAT AND JOB TABLES
  // Each instance takes its next gather at the first beat of a unit (a 4x4 beat, an 8x8 or chroma
  // block, or eight rows of the 16x16 block, which take two). Jobs are issued one per cycle, 16x16
  // jobs first and the others oldest first.
  typedef struct packed {
    logic              valid;
    bly_search_level_e level;
    logic [3:0]        beat;
    logic [1:0]        gather;  // left gather of a 16x16 row
    logic              last;    // the unit is complete after this beat
  } lane_write_t;

  typedef struct packed {
    logic                  valid;
    bly_search_level_e     level;
    logic [1:0]            predictor;
    logic [3:0][1:0]       gather;  // per instance for a 4x4 job, else index 0
    logic [SEARCH_WORD_W-1:0] word;
    logic [1:0]            part;
  } lane_issue_t;

  typedef lane_write_t [SEARCH_TABLE_COUNTS-1:0][PREDICTORS-1:0] write_table_t;
  typedef lane_issue_t [SEARCH_TABLE_COUNTS-1:0] issue_table_t;

  function automatic int unit_beats(input bly_search_level_e level);
    case (level)
      SEARCH_LEVEL_4:  return 1;
      SEARCH_LEVEL_16: return 16;
      default:         return 4;
    endcase
  endfunction

  function automatic write_table_t build_writes();
    write_table_t table_out;
    int pointer[PREDICTORS];
    int t;
    for (int c = 0; c < SEARCH_TABLE_COUNTS; c++) table_out[c] = '0;
    for (int i = 0; i < PREDICTORS; i++) pointer[i] = 0;
    for (int c = 0; c < SEARCH_TABLE_COUNTS; c++) begin
      for (int i = 0; i < PREDICTORS; i++) begin
        if (REQUEST[c][i].valid) begin
          for (int b = 0; b < unit_beats(REQUEST[c][i].level); b++) begin
            t = c + PRED_LATENCY + b;
            if (t < SEARCH_TABLE_COUNTS) begin
              table_out[t][i].valid = 1'b1;
              table_out[t][i].level = REQUEST[c][i].level;
              table_out[t][i].beat = 4'(b);
              table_out[t][i].gather = 2'(pointer[i]);
              table_out[t][i].last = (b == unit_beats(REQUEST[c][i].level) - 1) ||
                  (REQUEST[c][i].level == SEARCH_LEVEL_16 && b == 7);
            end
            if (b == unit_beats(REQUEST[c][i].level) - 1 ||
                (REQUEST[c][i].level == SEARCH_LEVEL_16 && b == 7)) begin
              pointer[i] = (pointer[i] + (REQUEST[c][i].level == SEARCH_LEVEL_16 ? 2 : 1)) %
                  GATHERS;
            end
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam write_table_t WRITE = build_writes();

  localparam int MAX_JOBS = 2 * SEARCH_TABLE_COUNTS;

  function automatic issue_table_t build_issues();
    issue_table_t table_out;
    lane_issue_t [MAX_JOBS-1:0] job;
    logic [MAX_JOBS-1:0][15:0] ready;
    logic [MAX_JOBS-1:0] taken;
    int jobs;
    int pick;
    int origin;
    table_out = '0;
    jobs = 0;

    // jobs in the order their units complete
    for (int t = 0; t < SEARCH_TABLE_COUNTS; t++) begin
      for (int i = 0; i < PREDICTORS; i++) begin
        if (WRITE[t][i].valid && WRITE[t][i].last) begin
          origin = t - PRED_LATENCY - int'(WRITE[t][i].beat);
          if (WRITE[t][i].level == SEARCH_LEVEL_4) begin
            if (i == 0) begin
              job[jobs] = '0;
              job[jobs].valid = 1'b1;
              job[jobs].level = SEARCH_LEVEL_4;
              for (int k = 0; k < PREDICTORS; k++) job[jobs].gather[k] = WRITE[t][k].gather;
              job[jobs].word = SEARCH_WORD_W'(REQUEST[origin][0].block / 4);
              job[jobs].part = 2'(REQUEST[origin][0].block / 4);
              ready[jobs] = 16'(t + 1);
              jobs++;
            end
          end else if (WRITE[t][i].level == SEARCH_LEVEL_16) begin
            for (int side = 0; side < 2; side++) begin
              job[jobs] = '0;
              job[jobs].valid = 1'b1;
              job[jobs].level = SEARCH_LEVEL_16;
              job[jobs].predictor = 2'(i);
              job[jobs].gather[0] = 2'((int'(WRITE[t][i].gather) + side) % GATHERS);
              job[jobs].part = 2'(2 * (int'(WRITE[t][i].beat) / 8) + side);
              job[jobs].word = SEARCH_WORD_W'(job[jobs].part);
              ready[jobs] = 16'(t + 1);
              jobs++;
            end
          end else begin
            job[jobs] = '0;
            job[jobs].valid = 1'b1;
            job[jobs].level = WRITE[t][i].level;
            job[jobs].predictor = 2'(i);
            job[jobs].gather[0] = WRITE[t][i].gather;
            if (WRITE[t][i].level == SEARCH_LEVEL_CHROMA) begin
              job[jobs].part = 2'(REQUEST[origin][i].block);
              job[jobs].word = SEARCH_WORD_W'(4 + int'(REQUEST[origin][i].block));
            end else begin
              job[jobs].word = SEARCH_WORD_W'(i);
            end
            ready[jobs] = 16'(t + 1);
            jobs++;
          end
        end
      end
    end

    for (int j = 0; j < MAX_JOBS; j++) taken[j] = 1'b0;
    for (int t = 0; t < SEARCH_TABLE_COUNTS; t++) begin
      pick = -1;
      for (int j = 0; j < jobs; j++) begin
        if (!taken[j] && int'(ready[j]) <= t && job[j].level == SEARCH_LEVEL_16 && pick < 0) pick = j;
      end
      for (int j = 0; j < jobs; j++) begin
        if (!taken[j] && int'(ready[j]) <= t && pick < 0) pick = j;
      end
      if (pick >= 0) begin
        taken[pick] = 1'b1;
        table_out[t] = job[pick];
      end
    end
    return table_out;
  endfunction

  localparam issue_table_t ISSUE = build_issues();

  // COUNTS
  logic [SLOT_COUNT_W-1:0] count;
  logic active;
  logic [SEARCH_TABLE_COUNT_W-1:0] lookahead_index;
  logic lookahead_valid;
  logic [SEARCH_TABLE_COUNT_W-1:0] count_index;
  logic count_valid;

  assign count = stage_lane_slot.count;
  assign active = stage_lane_slot.busy;
  assign lookahead_valid = active && count < SLOT_COUNT_W'(SEARCH_TABLE_COUNTS - LOOKAHEAD);
  assign lookahead_index = SEARCH_TABLE_COUNT_W'(count + SLOT_COUNT_W'(LOOKAHEAD));
  assign count_valid = active && count < SLOT_COUNT_W'(SEARCH_TABLE_COUNTS);
  assign count_index = SEARCH_TABLE_COUNT_W'(count);

  // REQUEST SETUP
  lane_request_t [PREDICTORS-1:0] request_s0;
  lane_request_t [PREDICTORS-1:0] request_s1;
  logic [PREDICTORS-1:0] request_valid_s1;

  always_comb begin
    for (int i = 0; i < PREDICTORS; i++) begin
      request_s0[i] = lookahead_valid ? REQUEST[lookahead_index][i] : '0;
      lane_lists_angle_read[i] = request_s0[i].valid && request_s0[i].step != 2'd1 &&
          request_s0[i].level != SEARCH_LEVEL_CHROMA;
      lane_lists_angle_block[i] = request_s0[i].block;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_s1 <= '0;
    end else begin
      for (int i = 0; i < PREDICTORS; i++) request_valid_s1[i] <= request_s0[i].valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PREDICTORS; i++) begin
      if (request_s0[i].valid) request_s1[i] <= request_s0[i];
    end
  end

  // MODE OF A REFINEMENT STEP
  typedef struct packed {
    bly_search_level_e     level;
    logic [BLOCK_ID_W-1:0] block;
    bly_luma_mode_t        mode;
    logic                  empty;
  } unit_info_t;

  unit_info_t [PREDICTORS-1:0] resolved_s1;
  unit_info_t [PREDICTORS-1:0] info_s2;
  logic       [PREDICTORS-1:0] valid_s2;

  always_comb begin
    for (int i = 0; i < PREDICTORS; i++) begin
      logic signed [7:0] angle;
      logic signed [7:0] delta;
      delta = request_s1[i].step == 2'd2 ? 8'sd2 : 8'sd1;
      angle = $signed({2'b00, lists_lane_angle[i]}) + (request_s1[i].upper ? delta : -delta);
      resolved_s1[i].level = request_s1[i].level;
      resolved_s1[i].block = request_s1[i].block;
      resolved_s1[i].mode = '{mip: 1'b0, transpose: 1'b0, index: request_s1[i].mode};
      resolved_s1[i].empty = 1'b0;
      if (request_s1[i].step != 2'd1 && request_s1[i].level != SEARCH_LEVEL_CHROMA) begin
        if (angle < 8'sd2 || angle > 8'sd34) begin
          resolved_s1[i].empty = 1'b1;
          resolved_s1[i].mode.index = MODE_DC;
        end else begin
          resolved_s1[i].mode.index = 6'(angle);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= '0;
    end else begin
      for (int i = 0; i < PREDICTORS; i++) valid_s2[i] <= request_valid_s1[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PREDICTORS; i++) begin
      if (request_valid_s1[i]) info_s2[i] <= resolved_s1[i];
    end
  end

  always_comb begin
    for (int i = 0; i < PREDICTORS; i++) begin
      lane_stage_ref_valid[i]  = valid_s2[i];
      lane_stage_ref_chroma[i] = info_s2[i].level == SEARCH_LEVEL_CHROMA;
      lane_stage_ref_block[i]  = info_s2[i].block;
    end
  end

  // PREDICTORS
  function automatic logic [5:0] chroma_intra_mode(input logic [1:0] chroma_mode);
    case (chroma_mode)
      2'd0:    return MODE_PLANAR;
      2'd1:    return MODE_DC;
      2'd2:    return MODE_HOR;
      default: return MODE_VER;
    endcase
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bly_ref_avail_t chroma_availability(input bly_token_t token);
    bly_ref_avail_t avail;
    avail = '0;
    avail.corner = token.above_available && token.left_available;
    for (int unit = 0; unit < 2; unit++) begin
      avail.above[unit]   = token.above_available;
      avail.above[2+unit] = token.above_available && !token.last_col;
      avail.left[unit]    = token.left_available;
    end
    return avail;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The beats arrive on the counts of the write table, so the handshake outputs of the predictors
  // are read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PREDICTORS-1:0] pred_ready;
  logic [PREDICTORS-1:0] pred_valid;
  logic [PREDICTORS-1:0] pred_first;
  logic [PREDICTORS-1:0] pred_last;
  /* verilator lint_on UNUSEDSIGNAL */
  bly_sample_t [PREDICTORS-1:0][LANES-1:0] pred_samples;

  for (genvar i = 0; i < PREDICTORS; i++) begin : g_pred
    bly_pred_req_t request;
    bly_ref_avail_t avail;
    // The lane sends no MIP request, so the table port stays idle.
    /* verilator lint_off UNUSEDSIGNAL */
    logic table_read;
    logic [MIP_ROW_ADDR_W-1:0] table_row;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      request = '0;
      request.chroma = info_s2[i].level == SEARCH_LEVEL_CHROMA;
      request.log2_size_m2 = request.chroma ? SIZE_8 :
          block_geometry(info_s2[i].block).log2_size_m2;
      request.mode = info_s2[i].mode;
      if (request.chroma) request.mode.index = chroma_intra_mode(info_s2[i].mode.index[1:0]);
      request.depth = stage_lane_depth;
    end

    assign avail = info_s2[i].level == SEARCH_LEVEL_CHROMA ?
        chroma_availability(stage_lane_slot.token) :
        luma_availability(info_s2[i].block, stage_lane_slot.token);

    bly_pred #(
        .SAMPLES_PER_CYCLE(LANES)
    ) u_pred (
        .clk               (clk),
        .rst_n             (rst_n),
        .stage_pred_valid  (valid_s2[i]),
        .stage_pred_req    (request),
        .stage_pred_ref    (stage_lane_ref[i]),
        .stage_pred_avail  (avail),
        .pred_stage_ready  (pred_ready[i]),
        .pred_table_read   (table_read),
        .pred_table_row    (table_row),
        .table_pred_weights('0),
        .pred_stage_valid  (pred_valid[i]),
        .pred_stage_first  (pred_first[i]),
        .pred_stage_last   (pred_last[i]),
        .pred_stage_samples(pred_samples[i])
    );
  end

  // UNIT INFO DELAY
  // The request of a unit meets its first beat PRED_LATENCY cycles later.
  logic       [PRED_LATENCY-1:0][PREDICTORS-1:0] info_valid_pipe;
  unit_info_t [PRED_LATENCY-1:0][PREDICTORS-1:0] info_pipe;
  unit_info_t [  PREDICTORS-1:0]                 held_info;
  unit_info_t [  PREDICTORS-1:0]                 beat_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_valid_pipe <= '0;
    end else begin
      info_valid_pipe[0] <= valid_s2;
      for (int stage = 1; stage < PRED_LATENCY; stage++) begin
        info_valid_pipe[stage] <= info_valid_pipe[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PREDICTORS; i++) begin
      if (valid_s2[i]) info_pipe[0][i] <= info_s2[i];
      for (int stage = 1; stage < PRED_LATENCY; stage++) begin
        if (info_valid_pipe[stage-1][i]) info_pipe[stage][i] <= info_pipe[stage-1][i];
      end
      if (info_valid_pipe[PRED_LATENCY-1][i]) held_info[i] <= info_pipe[PRED_LATENCY-1][i];
    end
  end

  always_comb begin
    for (int i = 0; i < PREDICTORS; i++) begin
      beat_info[i] = info_valid_pipe[PRED_LATENCY-1][i] ? info_pipe[PRED_LATENCY-1][i] :
          held_info[i];
    end
  end

  // GATHERS
  // A gather holds the four 4x4 quadrants of an 8x8 region, raster order inside each.
  typedef bly_sample_t [3:0][15:0] gather_t;

  lane_write_t [PREDICTORS-1:0] write_entry;
  gather_t [PREDICTORS-1:0][GATHERS-1:0] gather;
  unit_info_t [PREDICTORS-1:0][GATHERS-1:0] gather_info;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PREDICTORS-1:0][GATHERS-1:0] gather_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < PREDICTORS; i++) begin
      write_entry[i] = count_valid ? WRITE[count_index][i] : '0;
    end
  end

  // Row y (0 to 7) of an 8x8 region lands in quadrant 2 (y / 4) + x / 4 at 4 (y mod 4) + x mod 4.
  function automatic gather_t write_row(input gather_t value, input int y,
                                        input bly_sample_t [7:0] row);
    gather_t result;
    result = value;
    for (int x = 0; x < 8; x++) result[2*(y/4)+x/4][4*(y%4)+x%4] = row[x];
    return result;
  endfunction

  always_ff @(posedge clk) begin
    for (int i = 0; i < PREDICTORS; i++) begin
      for (int g = 0; g < GATHERS; g++) begin
        lane_write_t entry;
        logic left;
        logic right;
        entry = write_entry[i];
        left  = entry.valid && entry.gather == 2'(g);
        right = entry.valid && entry.level == SEARCH_LEVEL_16 && entry.gather == 2'((g + 3) % 4);
        if (left && entry.level == SEARCH_LEVEL_4) begin
          gather[i][g][0] <= pred_samples[i];
        end else if (left && entry.level == SEARCH_LEVEL_16) begin
          for (int y = 0; y < 8; y++) begin
            if (entry.beat[2:0] == 3'(y)) gather[i][g] <= write_row(gather[i][g], y,
                                                                    pred_samples[i][7:0]);
          end
        end else if (right) begin
          for (int y = 0; y < 8; y++) begin
            if (entry.beat[2:0] == 3'(y)) gather[i][g] <= write_row(gather[i][g], y,
                                                                    pred_samples[i][15:8]);
          end
        end else if (left) begin
          for (int beat = 0; beat < 4; beat++) begin
            if (entry.beat[1:0] == 2'(beat)) begin
              gather[i][g] <= write_row(write_row(gather[i][g], 2 * beat, pred_samples[i][7:0]),
                                        2 * beat + 1, pred_samples[i][15:8]);
            end
          end
        end
        if ((left || right) && entry.last) gather_info[i][g] <= beat_info[i];
      end
    end
  end

  // JOB ISSUE
  lane_issue_t issue;
  logic issue_valid_s1;
  bly_search_level_e issue_level_s1;
  gather_t prediction_s1;
  bly_search_job_t job_s1;

  assign issue = count_valid ? ISSUE[count_index] : '0;

  // The full flags are read only by the checker.
  logic [PREDICTORS-1:0][GATHERS-1:0] gather_written;
  logic [PREDICTORS-1:0][GATHERS-1:0] gather_filled;
  logic [PREDICTORS-1:0][GATHERS-1:0] gather_taken;

  always_comb begin
    for (int i = 0; i < PREDICTORS; i++) begin
      for (int g = 0; g < GATHERS; g++) begin
        gather_written[i][g] = write_entry[i].valid && (write_entry[i].gather == 2'(g) ||
            (write_entry[i].level == SEARCH_LEVEL_16 && write_entry[i].gather == 2'((g + 3) % 4)));
        gather_filled[i][g] = gather_written[i][g] && write_entry[i].last;
        gather_taken[i][g] = issue.valid &&
            ((issue.level == SEARCH_LEVEL_4 && issue.gather[i] == 2'(g)) ||
             (issue.level != SEARCH_LEVEL_4 && issue.predictor == 2'(i) &&
              issue.gather[0] == 2'(g)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_full <= '0;
    end else if (active && count == '0) begin
      gather_full <= '0;
    end else begin
      for (int i = 0; i < PREDICTORS; i++) begin
        for (int g = 0; g < GATHERS; g++) begin
          if (gather_filled[i][g]) gather_full[i][g] <= 1'b1;
          else if (gather_taken[i][g]) gather_full[i][g] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s1 <= 1'b0;
    end else begin
      issue_valid_s1 <= issue.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue.valid) begin
      issue_level_s1 <= issue.level;
      job_s1.level <= issue.level;
      job_s1.part <= issue.part;
      job_s1.predictor <= issue.predictor;
      if (issue.level == SEARCH_LEVEL_4) begin
        job_s1.block <= gather_info[0][issue.gather[0]].block;
        for (int k = 0; k < 4; k++) begin
          prediction_s1[k] <= gather[k][issue.gather[k]][0];
          job_s1.mode[k] <= gather_info[k][issue.gather[k]].mode;
          job_s1.empty[k] <= gather_info[k][issue.gather[k]].empty;
        end
      end else begin
        job_s1.block <= gather_info[issue.predictor][issue.gather[0]].block;
        prediction_s1 <= gather[issue.predictor][issue.gather[0]];
        for (int k = 0; k < 4; k++) begin
          job_s1.mode[k]  <= gather_info[issue.predictor][issue.gather[0]].mode;
          job_s1.empty[k] <= gather_info[issue.predictor][issue.gather[0]].empty;
        end
      end
    end
  end

  // ORIGINAL STORE
  localparam int ORIGINAL_BITS = 64 * SAMPLE_W;

  logic [ORIGINAL_BITS-1:0] luma_original;
  logic [ORIGINAL_BITS-1:0] chroma_original;
  bly_sample_t [3:0][15:0] original_s1;

  bly_sram_1r1w #(
      .DEPTH(4),
      .WIDTH(ORIGINAL_BITS)
  ) u_luma_original (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (issue.valid && issue.level != SEARCH_LEVEL_CHROMA),
      .read_address (issue.word[1:0]),
      .read_data    (luma_original),
      .write_enable (stage_lane_original_valid && !stage_lane_original_word[2]),
      .write_address(stage_lane_original_word[1:0]),
      .write_data   (stage_lane_original)
  );

  bly_sram_1r1w #(
      .DEPTH(2),
      .WIDTH(ORIGINAL_BITS)
  ) u_chroma_original (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (issue.valid && issue.level == SEARCH_LEVEL_CHROMA),
      .read_address (issue.word[0]),
      .read_data    (chroma_original),
      .write_enable (stage_lane_original_valid && stage_lane_original_word[2]),
      .write_address(stage_lane_original_word[0]),
      .write_data   (stage_lane_original)
  );

  assign original_s1 = issue_level_s1 == SEARCH_LEVEL_CHROMA ? chroma_original : luma_original;

  // RESIDUAL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_satd_valid <= 1'b0;
    end else begin
      lane_satd_valid <= issue_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s1) begin
      lane_satd_job   <= job_s1;
      lane_satd_size8 <= issue_level_s1 != SEARCH_LEVEL_4;
      for (int k = 0; k < 4; k++) begin
        for (int index = 0; index < 16; index++) begin
          lane_satd_residual[k][index] <= $signed({1'b0, original_s1[k][index]}) -
              $signed({1'b0, prediction_s1[k][index]});
        end
      end
    end
  end

endmodule
