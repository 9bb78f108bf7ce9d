// Unit testbench of the reconstruct snapshot register and rate tables against the C model.
module tb_bly_recon_rates;

  import bly_pkg::*;
  import bly_trellis_pkg::*;

  localparam int VALID_COUNT = 20;
  localparam int WATCHDOG_CYCLES = 5_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  bly_slot_t             decide_slot;
  bly_ctx_states_t       ctx_states;
  logic                  start;
  logic [QP_W-1:0]       qp;
  bly_depth_e            depth;
  logic                  valid;
  bly_trellis_rate_set_t rate_set;

  bly_recon_rates u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_decide_slot    (decide_slot),
      .ec_recon_ctx_states(ctx_states),
      .top_rates_start    (start),
      .top_rates_qp       (qp),
      .top_rates_depth    (depth),
      .rates_top_valid    (valid),
      .rates_top_set      (rate_set)
  );

  // VECTORS
  typedef struct {
    int                    gap;
    int                    reset;
    bly_depth_e            depth;
    int                    qp;
    bly_ctx_states_t       states;
    bly_trellis_rate_set_t rates;
  } vector_t;

  vector_t vectors[$];
  int      handle;
  int      errors = 0;
  int      checks = 0;
  int      builds = 0;

  function automatic bly_depth_e depth_code(input int bits);
    return bits == 12 ? DEPTH_12 : bits == 10 ? DEPTH_10 : DEPTH_8;
  endfunction

  task automatic read_vectors();
    forever begin
      vector_t vector;
      int depth_bits;
      int contexts;
      longint value;
      if ($fscanf(handle, "%d %d %d %d %d", vector.gap, vector.reset, depth_bits, vector.qp,
                  contexts) != 5)
        break;
      vector.depth = depth_code(depth_bits);
      vector.states = '0;
      vector.rates = '0;
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        vector.states[context_id] = CTX_STATE_W'($urandom_range(0, 127));
      end
      for (int context_id = 0; context_id < contexts; context_id++) begin
        if ($fscanf(handle, "%d", value) != 1) $fatal(1, "short vector line");
        vector.states[context_id] = CTX_STATE_W'(value);
      end
      for (int table_index = 0; table_index < RATE_TABLES; table_index++) begin
        int classes;
        classes = table_index == int'(TABLE_CHROMA8) ? 2 : TRELLIS_CLASSES;
        if ($fscanf(handle, "%d", value) != 1) $fatal(1, "short vector line");
        vector.rates[table_index].remainder_unit = REMAINDER_UNIT_W'(value);
        for (int position_class = 0; position_class < classes; position_class++) begin
          for (int group = 0; group < STATE_GROUPS; group++) begin
            for (int kind = 0; kind < LEVEL_KINDS; kind++) begin
              if ($fscanf(handle, "%d", value) != 1) $fatal(1, "short vector line");
              if (value >= (longint'(1) << RATE_TERM_W)) $fatal(1, "rate term %0d too wide", value);
              vector.rates[table_index].term[position_class][group][kind] = RATE_TERM_W'(value);
            end
          end
        end
      end
      vectors.push_back(vector);
    end
  endtask

  // CHECKS
  // The chroma table has two position classes, and the third is not compared.
  function automatic int compare(input bly_trellis_rate_set_t seen,
                                 input bly_trellis_rate_set_t expected);
    int differences;
    differences = 0;
    for (int table_index = 0; table_index < RATE_TABLES; table_index++) begin
      int classes;
      classes = table_index == int'(TABLE_CHROMA8) ? 2 : TRELLIS_CLASSES;
      if (seen[table_index].remainder_unit != expected[table_index].remainder_unit) differences++;
      for (int position_class = 0; position_class < classes; position_class++) begin
        if (seen[table_index].term[position_class] != expected[table_index].term[position_class])
          differences++;
      end
    end
    return differences;
  endfunction

  // SLOTS
  // Slots are 448 cycles and aligned in both stages. Decide takes CTU k in the slot before
  // reconstruct does, and the context store drives noise on the snapshot outside the start pulse.
  int recon_index;
  bit recon_has_token;

  task automatic run_slot(input bit decide_token, input int decide_index, input bit reset_mid);
    for (int count = 0; count < SLOT_CYCLES; count++) begin
      @(negedge clk);

      // outputs of this count
      if (recon_has_token && rst_n && count >= VALID_COUNT) begin
        if (count == VALID_COUNT) builds++;
        if (!valid) begin
          $display("ERROR: CTU %0d tables not valid at count %0d", recon_index, count);
          errors++;
        end
        if (compare(rate_set, vectors[recon_index].rates) != 0) begin
          $display("ERROR: CTU %0d depth %0d QP %0d tables differ at count %0d", recon_index,
                   vectors[recon_index].depth, vectors[recon_index].qp, count);
          errors++;
        end
        checks++;
      end
      if (!rst_n && valid) begin
        $display("ERROR: tables valid in reset");
        errors++;
      end

      // inputs of this count
      decide_slot       = '0;
      decide_slot.busy  = decide_token;
      decide_slot.count = SLOT_COUNT_W'(count);
      decide_slot.start = decide_token && (count == 0);
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        ctx_states[context_id] = CTX_STATE_W'($urandom_range(0, 127));
      end
      if (decide_slot.start) ctx_states = vectors[decide_index].states;
      start = recon_has_token && (count == 0);
      qp    = recon_has_token ? QP_W'(vectors[recon_index].qp) : QP_W'($urandom_range(0, 75));
      depth = recon_has_token ? vectors[recon_index].depth : bly_depth_e'($urandom_range(0, 2));
      if (reset_mid && count == 200) begin
        rst_n = 1'b0;
        recon_has_token = 1'b0;
      end
      if (reset_mid && count == 203) rst_n = 1'b1;
    end
  endtask

  initial begin
    string path;
    int    decide_index;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE");
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    read_vectors();
    if (vectors.size() == 0) $fatal(1, "no vectors in %s", path);
    decide_slot = '0;
    ctx_states  = '0;
    start       = 1'b0;
    qp          = '0;
    depth       = DEPTH_8;
    recon_has_token = 1'b0;
    recon_index = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // A gap idles decide for whole slots, and a reset in mid-slot drops the token in flight.
    decide_index = 0;
    while (decide_index <= vectors.size()) begin
      bit decide_token;
      bit reset_mid;
      if (decide_index < vectors.size() && vectors[decide_index].gap != 0) begin
        for (int slot = 0; slot < vectors[decide_index].gap; slot++) begin
          run_slot(1'b0, 0, 1'b0);
          recon_has_token = 1'b0;
        end
      end
      decide_token = decide_index < vectors.size();
      reset_mid = decide_token && vectors[decide_index].reset != 0;
      run_slot(decide_token, decide_index, reset_mid);
      recon_has_token = decide_token && !reset_mid;
      recon_index = decide_index;
      decide_index++;
    end

    $display("rate tables: %0d CTUs built, %0d slot cycles compared, %0d errors", builds, checks,
             errors);
    if (errors != 0 || builds == 0) $fatal(1, "reconstruct rate tables failed");
    $display("PASS");
    $finish;
  end

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog");
  end

endmodule
