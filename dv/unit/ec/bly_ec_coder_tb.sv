// Code stage against payloads and bit counts of the Python reference.
module bly_ec_coder_tb;

  import bly_pkg::*;
  import bly_ec_pkg::*;

  localparam int MAX_PAYLOAD = 8192;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic                                       clk = 1'b0;
  logic                                       rst_n;
  bly_slot_t                                  seq_code_slot;
  ec_handoff_t                                front_code_handoff;
  logic                                       front_code_wr_valid;
  logic            [      BIN_BUF_ADDR_W-1:0] front_code_wr_addr;
  ec_group_word_t                             front_code_wr_word;
  bly_ctx_states_t                            store_code_states;
  logic                                       code_rc_bits_valid;
  logic            [              BITS_W-1:0] code_rc_bits;
  logic                                       code_slice_wr_valid;
  logic                                       code_slice_wr_half;
  logic            [    CODE_WORD_ADDR_W-1:0] code_slice_wr_addr;
  logic            [        SLICE_BEAT_W-1:0] code_slice_wr_data;
  logic                                       code_slot_done;
  logic            [CODE_PAYLOAD_BYTES_W-1:0] code_slot_payload_bytes;

  always #1 clk = ~clk;

  bly_ec_coder u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .core_rst_warn          (1'b0),
      .seq_code_slot          (seq_code_slot),
      .front_code_handoff     (front_code_handoff),
      .front_code_wr_valid    (front_code_wr_valid),
      .front_code_wr_addr     (front_code_wr_addr),
      .front_code_wr_word     (front_code_wr_word),
      .store_code_states      (store_code_states),
      .code_rc_bits_valid     (code_rc_bits_valid),
      .code_rc_bits           (code_rc_bits),
      .code_slice_wr_valid    (code_slice_wr_valid),
      .code_slice_wr_half     (code_slice_wr_half),
      .code_slice_wr_addr     (code_slice_wr_addr),
      .code_slice_wr_data     (code_slice_wr_data),
      .code_slot_done         (code_slot_done),
      .code_slot_payload_bytes(code_slot_payload_bytes)
  );

  // SCOREBOARD
  int         errors;
  int         expected_bits                                                  [$];
  int         expected_length                                                [$];
  byte        expected_payload                                               [$] [          $];
  logic [7:0] written                                                        [2] [MAX_PAYLOAD];
  int         checked_ctus;
  int         checked_slices;
  int         slice_end_cycle;  // end of the code slot of a slice's last CTU
  int         cycle;
  int         flush_cycles;

  // Outputs are only looked at once the reset has been seen.
  always @(posedge clk)
    if (rst_n) begin
      if (code_slice_wr_valid) begin
        for (int lane = 0; lane < 8; lane++) begin
          written[code_slice_wr_half][8*code_slice_wr_addr+lane] = code_slice_wr_data[8*lane+:8];
        end
      end
      if (code_rc_bits_valid) begin
        int bits;
        bits = expected_bits.pop_front();
        if (int'(code_rc_bits) != bits) begin
          $display("BLY_TB ERROR ctu %0d bits %0d expected %0d", checked_ctus, code_rc_bits, bits);
          errors++;
        end
        checked_ctus++;
      end
      cycle++;
      if (seq_code_slot.start && seq_code_slot.token.last_col) begin
        slice_end_cycle = cycle + SLOT_CYCLES - 1;
      end
      if (code_slot_done) begin
        int  length;
        byte payload[$];
        // The slot scheduler gives a slice T_FLUSH cycles after its last code slot.
        if (cycle - slice_end_cycle > flush_cycles) flush_cycles = cycle - slice_end_cycle;
        if (cycle - slice_end_cycle > T_FLUSH) begin
          $display("BLY_TB ERROR slice %0d done %0d cycles after its last code slot",
                   checked_slices, cycle - slice_end_cycle);
          errors++;
        end
        length  = expected_length.pop_front();
        payload = expected_payload.pop_front();
        if (int'(code_slot_payload_bytes) != length) begin
          $display("BLY_TB ERROR slice %0d length %0d expected %0d", checked_slices,
                   code_slot_payload_bytes, length);
          errors++;
        end
        for (int index = 0; index < length; index++) begin
          if (written[checked_slices&1][index] !== payload[index]) begin
            $display("BLY_TB ERROR slice %0d byte %0d is %02x expected %02x", checked_slices,
                     index, written[checked_slices&1][index], payload[index]);
            errors++;
            break;
          end
        end
        checked_slices++;
      end
    end

  // STIMULUS
  typedef struct {
    int              groups;
    bly_ctx_states_t states;
    logic [29:0]     records[$];
    logic            first;
    logic            last;
    logic            row_parity;
  } ctu_t;

  ctu_t ctus[$];

  task automatic read_vectors(input string path);
    int    file;
    int    slices;
    int    count;
    int    row_parity;
    string word;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "BLY_TB cannot open %s", path);
    void'($fscanf(file, "%s %d", word, slices));
    for (int slice_index = 0; slice_index < slices; slice_index++) begin
      int  length;
      byte payload[$];
      void'($fscanf(file, "%s %d %d", word, count, row_parity));
      for (int ctu_index = 0; ctu_index < count; ctu_index++) begin
        ctu_t ctu;
        int   bits;
        void'($fscanf(file, "%s %d", word, ctu.groups));
        for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
          int state;
          void'($fscanf(file, "%h", state));
          ctu.states[context_id] = CTX_STATE_W'(state);
        end
        for (int group = 0; group < ctu.groups; group++) begin
          logic [29:0] record;
          void'($fscanf(file, "%h", record));
          ctu.records.push_back(record);
        end
        void'($fscanf(file, "%s %d", word, bits));
        expected_bits.push_back(bits);
        ctu.first      = (ctu_index == 0);
        ctu.last       = (ctu_index == count - 1);
        ctu.row_parity = row_parity[0];
        ctus.push_back(ctu);
      end
      void'($fscanf(file, "%s %d", word, length));
      if (length == 0) void'($fscanf(file, "%s", word));
      for (int index = 0; index < length; index++) begin
        int value;
        void'($fscanf(file, "%h", value));
        payload.push_back(byte'(value));
      end
      expected_length.push_back(length);
      expected_payload.push_back(payload);
    end
    $fclose(file);
  endtask

  // Records of CTU n are written during slot n - 1 into half n mod 2, as the front end does.
  task automatic run_slots();
    for (int slot = 0; slot <= ctus.size(); slot++) begin
      for (int count = 0; count < SLOT_CYCLES; count++) begin
        front_code_wr_valid <= 1'b0;
        if (slot < ctus.size() && WORD_RECORDS * count < ctus[slot].groups) begin
          front_code_wr_valid <= 1'b1;
          front_code_wr_addr  <= {slot[0], (BIN_BUF_ADDR_W - 1)'(count)};
          for (int record = 0; record < WORD_RECORDS; record++) begin
            front_code_wr_word[record] <= (WORD_RECORDS * count + record < ctus[slot].groups) ?
                bly_bin_group_t'(ctus[slot].records[WORD_RECORDS*count+record]) : '0;
          end
        end
        seq_code_slot <= '0;
        if (slot > 0) begin
          seq_code_slot.busy            <= 1'b1;
          seq_code_slot.start           <= (count == 0);
          seq_code_slot.count           <= SLOT_COUNT_W'(count);
          seq_code_slot.token.first_col <= ctus[slot-1].first;
          seq_code_slot.token.last_col  <= ctus[slot-1].last;
          seq_code_slot.token.row       <= CTU_ROW_W'(ctus[slot-1].row_parity);
          front_code_handoff.half       <= slot[0] ^ 1'b1;
          front_code_handoff.groups     <= GROUP_COUNT_W'(ctus[slot-1].groups);
          store_code_states             <= ctus[slot-1].states;
        end
        @(posedge clk);
      end
    end
    seq_code_slot       <= '0;
    front_code_wr_valid <= 1'b0;
    repeat (200) @(posedge clk);
  endtask

  initial begin
    string path;
    errors              = 0;
    checked_ctus        = 0;
    checked_slices      = 0;
    slice_end_cycle     = 0;
    cycle               = 0;
    flush_cycles        = -SLOT_CYCLES;
    rst_n               = 1'b0;
    seq_code_slot       = '0;
    front_code_handoff  = '0;
    front_code_wr_valid = 1'b0;
    front_code_wr_addr  = '0;
    front_code_wr_word  = '0;
    store_code_states   = '0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "BLY_TB needs +vectors=");
    read_vectors(path);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_slots();
    if (expected_bits.size() != 0 || expected_length.size() != 0) begin
      $display("BLY_TB ERROR %0d CTU and %0d slice results missing", expected_bits.size(),
               expected_length.size());
      errors++;
    end
    $display("BLY_TB INFO slices done at most %0d cycles after their last code slot", flush_cycles);
    if (errors == 0)
      $display("BLY_TB PASS coder %0d CTUs %0d slices", checked_ctus, checked_slices);
    else $display("BLY_TB FAIL coder %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("BLY_TB FAIL watchdog");
    $finish;
  end

endmodule
