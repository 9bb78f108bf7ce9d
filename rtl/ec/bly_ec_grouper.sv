// Coder group records from the binarizer's bins, with the bound sums and bin counts of the CTU.
module bly_ec_grouper
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_start,
    input logic slot_half,
    input logic write_enable,  // low from the commit on
    input bly_ctx_states_t store_front_states,
    input logic binarizer_grouper_valid,
    input ec_unit_t binarizer_grouper_unit,
    input logic binarizer_grouper_done,
    output logic grouper_buffer_wr_valid,
    output logic [BIN_BUF_ADDR_W-1:0] grouper_buffer_wr_addr,
    output ec_group_word_t grouper_buffer_wr_word,
    output logic [GROUP_COUNT_W-1:0] grouper_commit_groups,
    output logic grouper_commit_overflow,
    output logic [BOUND_SUM_W-1:0] grouper_commit_bound_sum,
    output logic [BITS_W-1:0] grouper_commit_bypass_bins,
    output logic grouper_commit_done,
    output logic [UNIT_CTX_BINS-1:0] front_store_count_valid,
    output logic [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] front_store_count_id,
    output logic [UNIT_CTX_BINS-1:0] front_store_count_bin
);

  localparam int WORD_INDEX_W = BIN_BUF_ADDR_W - 1;

  // INPUT STAGE
  logic     unit_valid;
  ec_unit_t unit;
  logic     done_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_valid <= 1'b0;
      done_seen  <= 1'b0;
    end else if (slot_start) begin
      unit_valid <= 1'b0;
      done_seen  <= 1'b0;
    end else begin
      unit_valid <= binarizer_grouper_valid;
      done_seen  <= binarizer_grouper_done;
    end
  end

  always_ff @(posedge clk) begin
    if (binarizer_grouper_valid) unit <= binarizer_grouper_unit;
  end

  // BOUND AND COUNTS
  // The state lookup of a unit and its sum take a stage each. The sum is still complete a cycle
  // before the done flag that the commit reads with it.
  logic [UNIT_CTX_BINS-1:0][7:0] bin_bound_s1;
  logic                          bound_valid_s1;
  logic [  BOUND_SUM_W-1:0]      unit_bound_s1;

  always_comb begin
    for (int bin = 0; bin < UNIT_CTX_BINS; bin++) begin
      front_store_count_valid[bin] = unit_valid && (unit.ctx_count > 4'(bin));
      front_store_count_id[bin] = unit.ctx_id[bin];
      front_store_count_bin[bin] = unit.ctx_bin[bin];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_s1 <= 1'b0;
    end else if (slot_start) begin
      bound_valid_s1 <= 1'b0;
    end else begin
      bound_valid_s1 <= unit_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (unit_valid) begin
      for (int bin = 0; bin < UNIT_CTX_BINS; bin++) begin
        logic [CTX_STATE_W-1:0] state;
        state = store_front_states[unit.ctx_id[bin]];
        bin_bound_s1[bin] <= (unit.ctx_count > 4'(bin)) ? BOUND16[lps_index(
            state
        )][unit.ctx_bin[bin]^state_mps(
            state
        )] : 8'd0;
      end
    end
  end

  // eight bounds summed as a tree
  always_comb begin
    logic [3:0][8:0] pair;
    logic [1:0][9:0] quad;
    for (int index = 0; index < 4; index++) begin
      pair[index] = 9'(bin_bound_s1[2*index]) + 9'(bin_bound_s1[2*index+1]);
    end
    for (int index = 0; index < 2; index++) begin
      quad[index] = 10'(pair[2*index]) + 10'(pair[2*index+1]);
    end
    unit_bound_s1 = BOUND_SUM_W'(quad[0]) + BOUND_SUM_W'(quad[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grouper_commit_bound_sum <= '0;
    end else if (slot_start) begin
      grouper_commit_bound_sum <= '0;
    end else if (bound_valid_s1) begin
      grouper_commit_bound_sum <= grouper_commit_bound_sum + unit_bound_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grouper_commit_bypass_bins <= '0;
    end else if (slot_start) begin
      grouper_commit_bypass_bins <= '0;
    end else if (unit_valid) begin
      grouper_commit_bypass_bins <= grouper_commit_bypass_bins + BITS_W'(unit.bypass_count);
    end
  end

  // RECORD BUILDER
  // A unit is taken in parts of at most two context-coded or eight bypass bins. The open
  // record closes when a context-coded bin follows a bypass bin, at a third context-coded bin or
  // at a ninth bypass bin, so each part closes at most one record.
  typedef struct packed {
    logic           close;
    bly_bin_group_t closed;
    bly_bin_group_t open_record;
    logic           open_valid;
  } step_t;

  function automatic step_t take_part(input bly_bin_group_t open_record, input logic open_valid,
                                      input bly_bin_group_t chunk);
    step_t step;
    step.close       = 1'b0;
    step.closed      = open_record;
    step.open_record = open_record;
    step.open_valid  = open_valid;
    if (chunk.ctx_count != '0) begin
      if (!open_valid) begin
        step.open_record = chunk;
        step.open_valid  = 1'b1;
      end else if (open_record.bypass_count != '0 || open_record.ctx_count == 2'd2) begin
        step.close       = 1'b1;
        step.open_record = chunk;
      end else if (chunk.ctx_count == 2'd1) begin
        step.open_record.ctx_count  = 2'd2;
        step.open_record.ctx_id[1]  = chunk.ctx_id[0];
        step.open_record.ctx_bin[1] = chunk.ctx_bin[0];
      end else begin
        step.close                  = 1'b1;
        step.closed.ctx_count       = 2'd2;
        step.closed.ctx_id[1]       = chunk.ctx_id[0];
        step.closed.ctx_bin[1]      = chunk.ctx_bin[0];
        step.open_record            = '0;
        step.open_record.ctx_count  = 2'd1;
        step.open_record.ctx_id[0]  = chunk.ctx_id[1];
        step.open_record.ctx_bin[0] = chunk.ctx_bin[1];
      end
    end else if (chunk.bypass_count != '0) begin
      if (!open_valid) begin
        step.open_record = chunk;
        step.open_valid  = 1'b1;
      end else if (5'(open_record.bypass_count) + 5'(chunk.bypass_count) <= 5'd8) begin
        step.open_record.bypass_count = open_record.bypass_count + chunk.bypass_count;
        step.open_record.bypass_bins = open_record.bypass_bins |
            (chunk.bypass_bins >> open_record.bypass_count);
      end else begin
        step.close = 1'b1;
        step.closed.bypass_count = 4'd8;
        step.closed.bypass_bins        = open_record.bypass_bins |
            (chunk.bypass_bins >> open_record.bypass_count);
        step.open_record = '0;
        step.open_record.bypass_count = chunk.bypass_count - (4'd8 - open_record.bypass_count);
        step.open_record.bypass_bins = chunk.bypass_bins << (4'd8 - open_record.bypass_count);
      end
    end
    return step;
  endfunction

  localparam int CTX_PARTS = UNIT_CTX_BINS / 2;
  localparam int PARTS = CTX_PARTS + 2;

  bly_bin_group_t             open_record;
  logic                       open_valid;
  bly_bin_group_t [PARTS-1:0] part;
  step_t          [PARTS-1:0] step;
  logic                       flush;

  assign flush = done_seen && open_valid && !unit_valid;

  // Context-coded bins come before the bypass bins of a unit.
  always_comb begin
    bly_bin_group_t             carried;
    logic                       carried_valid;
    logic           [      3:0] left;
    step_t          [PARTS-1:0] steps;
    part = '0;
    for (int index = 0; index < CTX_PARTS; index++) begin
      left = (unit.ctx_count > 4'(2 * index)) ? unit.ctx_count - 4'(2 * index) : 4'd0;
      part[index].ctx_count = (!unit_valid) ? 2'd0 : (left > 4'd2) ? 2'd2 : 2'(left);
      part[index].ctx_id = {unit.ctx_id[2*index+1], unit.ctx_id[2*index]};
      part[index].ctx_bin = unit.ctx_bin[2*index+:2];
    end
    if (unit_valid) begin
      part[CTX_PARTS].bypass_count = (unit.bypass_count > 5'd8) ? 4'd8 : 4'(unit.bypass_count);
      part[CTX_PARTS+1].bypass_count = (unit.bypass_count > 5'd8) ? 4'(unit.bypass_count - 5'd8) :
          4'd0;
    end
    part[CTX_PARTS].bypass_bins   = unit.bypass_bins[15:8];
    part[CTX_PARTS+1].bypass_bins = unit.bypass_bins[7:0];

    carried                       = open_record;
    carried_valid                 = open_valid;
    for (int index = 0; index < PARTS; index++) begin
      steps[index]  = take_part(carried, carried_valid, part[index]);
      carried       = steps[index].open_record;
      carried_valid = steps[index].open_valid;
    end
    if (flush) begin
      steps[PARTS-1].close      = 1'b1;
      steps[PARTS-1].closed     = open_record;
      steps[PARTS-1].open_valid = 1'b0;
    end
    step = steps;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_record <= '0;
      open_valid  <= 1'b0;
    end else if (slot_start) begin
      open_record <= '0;
      open_valid  <= 1'b0;
    end else begin
      open_record <= step[PARTS-1].open_record;
      open_valid  <= step[PARTS-1].open_valid;
    end
  end

  // RECORD QUEUE
  // Closed records queue up in order and leave four per bin buffer word; the last word of the CTU
  // may hold fewer.
  localparam int QUEUE_DEPTH = RECORD_QUEUE_DEPTH;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  bly_bin_group_t [ QUEUE_DEPTH-1:0] queue;
  logic           [ QUEUE_PTR_W-1:0] queue_write;
  logic           [ QUEUE_PTR_W-1:0] queue_read;
  logic           [   QUEUE_PTR_W:0] queue_used;
  logic           [             2:0] close_count;
  logic           [WORD_RECORDS_W:0] pop_count;
  logic                              stream_end;
  logic                              word_write;
  ec_group_word_t                    word;

  always_comb begin
    close_count = '0;
    for (int index = 0; index < PARTS; index++) close_count = close_count + 3'(step[index].close);
    stream_end = done_seen && !unit_valid && !open_valid;
    if (queue_used >= (QUEUE_PTR_W + 1)'(WORD_RECORDS))
      pop_count = (WORD_RECORDS_W + 1)'(WORD_RECORDS);
    else if (stream_end) pop_count = (WORD_RECORDS_W + 1)'(queue_used);
    else pop_count = '0;
    word_write = (pop_count != '0);
    for (int record = 0; record < WORD_RECORDS; record++) begin
      word[record] = ((WORD_RECORDS_W + 1)'(record) < pop_count) ?
          queue[queue_read+QUEUE_PTR_W'(record)] : '0;
    end
  end

  always_ff @(posedge clk) begin
    logic [QUEUE_PTR_W-1:0] slot;
    slot = queue_write;
    for (int index = 0; index < PARTS; index++) begin
      if (step[index].close) begin
        queue[slot] <= step[index].closed;
        slot = slot + QUEUE_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write             <= '0;
      queue_read              <= '0;
      queue_used              <= '0;
      grouper_commit_groups   <= '0;
      grouper_commit_overflow <= 1'b0;
      grouper_commit_done     <= 1'b0;
      grouper_buffer_wr_valid <= 1'b0;
    end else if (slot_start) begin
      queue_write             <= '0;
      queue_read              <= '0;
      queue_used              <= '0;
      grouper_commit_groups   <= '0;
      grouper_commit_overflow <= 1'b0;
      grouper_commit_done     <= 1'b0;
      grouper_buffer_wr_valid <= 1'b0;
    end else begin
      queue_write <= queue_write + QUEUE_PTR_W'(close_count);
      queue_read  <= queue_read + QUEUE_PTR_W'(pop_count);
      queue_used  <= queue_used + (QUEUE_PTR_W + 1)'(close_count) - (QUEUE_PTR_W + 1)'(pop_count);
      if (grouper_commit_groups + GROUP_COUNT_W'(close_count) <= GROUP_COUNT_W'(MAX_GROUPS)) begin
        grouper_commit_groups <= grouper_commit_groups + GROUP_COUNT_W'(close_count);
      end else begin
        grouper_commit_overflow <= 1'b1;
      end
      grouper_buffer_wr_valid <= word_write && write_enable;
      if (stream_end && queue_used == '0) grouper_commit_done <= 1'b1;
    end
  end

  // Words are numbered by the records already written.
  logic [GROUP_COUNT_W-1:0] records_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) records_written <= '0;
    else if (slot_start) records_written <= '0;
    else records_written <= records_written + GROUP_COUNT_W'(pop_count);
  end

  always_ff @(posedge clk) begin
    if (word_write) begin
      grouper_buffer_wr_addr <= {slot_half, WORD_INDEX_W'(records_written >> WORD_RECORDS_W)};
      grouper_buffer_wr_word <= word;
    end
  end

endmodule
