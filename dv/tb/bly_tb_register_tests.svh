// REGISTER HELPERS
localparam logic [31:0] CFG_SIZE_FIELDS = 32'h0FFF_0FFF;
localparam logic [31:0] CFG_FORMAT_FIELDS = 32'h0000_0F13;
localparam logic [31:0] CFG_RATE_FIELDS = 32'h0000_7F3F;
localparam logic [31:0] CFG_OFFSET_FIELDS = 32'h000F_FFFF;
localparam logic [31:0] EVENT_FIELDS = 32'h0000_7FFF;
localparam int STATUS_SHADOW_VALID = 5;
localparam logic [31:0] STATUS_LEGAL = 32'(1) << STATUS_SHADOW_VALID;  // legal shadow bank

logic [31:0] snapshot[int];

// the range rules of a configuration, BIT_DEPTH given as its code
function automatic bit range_legal(int width, int height, int depth_code, int bpp16, int base_qp,
                                   int offset);
  if (width < 64 || width > MAX_WIDTH_LIMIT || width % 2 != 0) return 0;
  if (height < 16 || height > MAX_HEIGHT || height % 2 != 0) return 0;
  if (depth_code > 2) return 0;
  if (bpp16 < BPP16_MIN || bpp16 > BPP16_MAX) return 0;
  if (base_qp > QP_MAX_8BIT + 12 * depth_code) return 0;
  return offset >= offset_min(width) && offset <= offset_max(width, bpp16);
endfunction

function automatic void readable_registers(ref logic [15:0] addresses[$]);
  addresses.delete();
  for (int address = int'(REG_ID); address <= int'(REG_LAST_SLICE); address += 4)
    addresses.push_back(16'(address));
  for (int address = int'(REG_COUNTERS); address <= int'(REG_CNT_BUDGET_BYTES); address += 4)
    addresses.push_back(16'(address));
endfunction

// An access whose access phase is placed on a given edge. The caller must be at a falling edge
// before that edge. A write to the MIP table window completes one edge later, because it has one
// wait state, and no other access may wait.
task automatic apb_at(longint unsigned edge_cycle, bit write, logic [15:0] address,
                      logic [31:0] data, output logic [31:0] read_data, output bit slave_error,
                      input logic [3:0] strobe = 4'hF);
  longint unsigned expected_edge;
  expected_edge = edge_cycle;
  if (write && address >= REG_MIP_TABLE && address < REG_MIP_TABLE + 16'(4 * MIP_TABLE_WORDS_TB))
    expected_edge++;
  if (cycle + 1 > edge_cycle)
    report_error($sformatf("APB access for edge %0d placed at cycle %0d", edge_cycle, cycle));
  while (cycle + 1 < edge_cycle) @(negedge clk);
  apb.access(write, address, data, strobe, read_data, slave_error);
  if (apb.completed_at != expected_edge)
    report_error($sformatf(
                 "APB access to 0x%04h completed at edge %0d, expected %0d",
                 address,
                 apb.completed_at,
                 expected_edge
                 ));
endtask

task automatic read_at(longint unsigned edge_cycle, logic [15:0] address, logic [31:0] expected,
                       logic [31:0] mask, string what);
  logic [31:0] data;
  bit slave_error;
  apb_at(edge_cycle, 0, address, 0, data, slave_error);
  if (slave_error || (data & mask) !== (expected & mask))
    report_error($sformatf(
                 "%s: read of 0x%04h at edge %0d gave 0x%08h (pslverr %0b), expected 0x%08h mask 0x%08h",
                 what,
                 address,
                 edge_cycle,
                 data,
                 slave_error,
                 expected,
                 mask
                 ));
endtask

task automatic write_at(longint unsigned edge_cycle, logic [15:0] address, logic [31:0] data,
                        bit expect_error, string what);
  logic [31:0] unused;
  bit slave_error;
  apb_at(edge_cycle, 1, address, data, unused, slave_error);
  if (slave_error != expect_error)
    report_error($sformatf(
                 "%s: write to 0x%04h at edge %0d gave pslverr %0b, expected %0b",
                 what,
                 address,
                 edge_cycle,
                 slave_error,
                 expect_error
                 ));
endtask

task automatic expect_error_read(logic [15:0] address);
  logic [31:0] data;
  apb.read(address, data, 1);
  if (data !== 0)
    report_error($sformatf("read of 0x%04h with pslverr returned 0x%08h, not zero", address, data));
endtask

task automatic check_reset_values(string when);
  $display("BLY_TB checking reset values after %s", when);
  apb.check(REG_ID, ID_VALUE);
  apb.check(REG_CTRL, 0);
  apb.check(REG_STATUS, STATUS_LEGAL);
  apb.check(REG_FRAME_NUMBER, 0);
  apb.check(REG_CFG_SIZE, CFG_SIZE_RESET);
  apb.check(REG_CFG_FORMAT, CFG_FORMAT_RESET);
  apb.check(REG_CFG_RATE, CFG_RATE_RESET);
  apb.check(REG_CFG_OFFSET, CFG_OFFSET_RESET);
  apb.check(REG_IRQ_STATUS, 0);
  apb.check(REG_IRQ_ENABLE, 0);
  apb.check(REG_LAST_SLICE, 0);
  for (int address = int'(REG_COUNTERS); address <= int'(REG_CNT_BUDGET_BYTES); address += 4)
    apb.check(16'(address), 0);
  if (irq !== 1'b0) report_error($sformatf("irq is %b after %s", irq, when));
endtask

task automatic take_snapshot();
  logic [15:0] addresses[$];
  readable_registers(addresses);
  snapshot.delete();
  foreach (addresses[i]) begin
    logic [31:0] value;
    apb.read(addresses[i], value);
    snapshot[int'(addresses[i])] = value;
  end
endtask

task automatic compare_snapshot(string when);
  foreach (snapshot[address]) apb.check(16'(address), snapshot[address]);
  $display("BLY_TB compared %0d registers after %s", snapshot.size(), when);
endtask

// Each byte lane is set and cleared on its own, then a write without strobes changes nothing.
task automatic strobe_walk(logic [15:0] address, logic [31:0] fields, logic [31:0] restore);
  logic [31:0] expected = 0;
  apb.write(address, 0);
  apb.check(address, 0);
  for (int lane = 0; lane < 4; lane++) begin
    apb.write(address, '1, 0, 4'(1 << lane));
    expected |= fields & (32'hFF << (8 * lane));
    apb.check(address, expected);
  end
  for (int lane = 0; lane < 4; lane++) begin
    apb.write(address, 0, 0, 4'(1 << lane));
    expected &= ~(32'hFF << (8 * lane));
    apb.check(address, expected);
  end
  apb.write(address, '1, 0, 4'b0000);
  apb.check(address, 0);
  apb.write(address, restore);
  apb.check(address, restore);
endtask

task automatic shadow_case(int width, int height, int depth_code, int bpp16, int base_qp,
                           int offset);
  logic [31:0] status;
  bit legal = range_legal(width, height, depth_code, bpp16, base_qp, offset);
  apb.write(REG_CFG_SIZE, {4'b0, 12'(height), 4'b0, 12'(width)});
  apb.write(REG_CFG_FORMAT, 32'(depth_code) | 32'h10);
  apb.write(REG_CFG_RATE, {17'b0, 7'(base_qp), 2'b0, 6'(bpp16)});
  apb.write(REG_CFG_OFFSET, {12'b0, 20'(offset)});
  repeat (8) @(negedge clk);
  apb.read(REG_STATUS, status);
  if (status[STATUS_SHADOW_VALID] != legal)
    report_error($sformatf(
                 "SHADOW_VALID %0b for %0dx%0d depth code %0d bpp16 %0d QP %0d offset %0d, expected %0b",
                 status[STATUS_SHADOW_VALID],
                 width,
                 height,
                 depth_code,
                 bpp16,
                 base_qp,
                 offset,
                 legal
                 ));
endtask

// payload length of a slice as the model codes it
function automatic int model_payload(bly_tb_frame frame, int row);
  return bly_tb_model_slice_byte(frame.encoding, row, 18) |
      (bly_tb_model_slice_byte(frame.encoding, row, 19) << 8);
endfunction

task automatic print_counters(string when);
  logic [31:0] value;
  string line = "";
  for (int i = 0; i <= int'(EVENT_FRAME_DONE); i++) begin
    bly_tb_event_e event_bit = bly_tb_event_e'(i);
    apb.read(counter_address(event_bit), value);
    line = {line, $sformatf(" %s=%0d", event_bit.name(), value)};
  end
  $display("BLY_TB counters %s:%s", when, line);
endtask

// REGISTERS, FULL MAP
// Every register and field through the APB host: reset values, access types, strobes, reserved
// bits, errors, the interrupt, counters, both resets alone and accesses in the first cycle after.
task automatic test_registers_full();
  logic [31:0] value;
  bit slave_error;
  longint unsigned fall;
  longint unsigned last;
  logic [15:0] unmapped[] = '{
      16'h002C,
      16'h0030,
      16'h003C,
      16'h0084,
      16'h0100,
      16'h0FFC,
      16'h2400,
      16'h8000,
      16'hFFFC
  };
  logic [15:0] misaligned[] = '{
      16'h0001,
      16'h0002,
      16'h0003,
      16'h0005,
      16'h0011,
      16'h0026,
      16'h0043,
      16'h1001,
      16'h1002
  };
  logic [15:0] addresses[$];
  logic [31:0] status_bits;
  bly_tb_frame stray;
  bly_tb_frame refused;
  bly_tb_frame frame_a;
  bly_tb_frame frame_reuse;
  bly_tb_frame frame_rate;
  bly_tb_frame frame_c;
  bly_tb_frame frame_after;
  bly_tb_frame coded[$];
  logic [31:0] rate_b = {17'b0, 7'd28, 2'b0, 6'd40};
  int payload = 0;
  int budget = 0;

  // RESET VALUES
  check_reset_values("both resets");
  apb.read(REG_STATUS, value);
  $display("BLY_TB STATUS after both resets 0x%08h", value);

  // FIELDS, STROBES AND RESERVED BITS
  strobe_walk(REG_CFG_SIZE, CFG_SIZE_FIELDS, CFG_SIZE_RESET);
  strobe_walk(REG_CFG_FORMAT, CFG_FORMAT_FIELDS, CFG_FORMAT_RESET);
  strobe_walk(REG_CFG_RATE, CFG_RATE_FIELDS, CFG_RATE_RESET);
  strobe_walk(REG_CFG_OFFSET, CFG_OFFSET_FIELDS, CFG_OFFSET_RESET);
  strobe_walk(REG_IRQ_ENABLE, EVENT_FIELDS, 0);
  if (irq !== 1'b0) report_error("irq high with IRQ_STATUS clear");

  // NO WAIT STATE OUTSIDE THE MIP WINDOW
  // Every register is read and written back, and an error response is not delayed either.
  readable_registers(addresses);
  foreach (addresses[i]) begin
    logic [31:0] current;
    apb_at(cycle + 2, 0, addresses[i], 0, current, slave_error);
    if (slave_error) report_error($sformatf("read of 0x%04h gave pslverr", addresses[i]));
    apb_at(cycle + 2, 1, addresses[i], current, value, slave_error);
    if (slave_error != (addresses[i] inside {REG_ID, REG_STATUS, REG_FRAME_NUMBER, REG_LAST_SLICE}))
      report_error($sformatf("write of 0x%04h gave pslverr %0b", addresses[i], slave_error));
  end
  apb_at(cycle + 2, 0, unmapped[0], 0, value, slave_error);
  apb_at(cycle + 2, 1, misaligned[0], '1, value, slave_error);
  check_reset_values("writing every register back");

  // CTRL
  apb.write(REG_CTRL, 32'hFFFF_FFFC);
  apb.check(REG_CTRL, 0);
  apb.check(REG_STATUS, 0, 32'h2);
  apb.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, 0, 4'b1110);
  apb.check(REG_CTRL, 0);
  apb.check(REG_STATUS, 0, 32'h2);
  apb.write(REG_CTRL, CTRL_ENABLE);
  apb.check(REG_CTRL, CTRL_ENABLE);
  apb.write(REG_CTRL, 0);
  apb.check(REG_CTRL, 0);
  apb.write(REG_CTRL, CTRL_COMMIT);
  apb.check(REG_CTRL, CTRL_COMMIT);
  apb.check(REG_STATUS, 32'h2, 32'h2);
  apb.write(REG_CTRL, CTRL_COMMIT | CTRL_ENABLE, 0, 4'b0001);
  apb.check(REG_CTRL, CTRL_COMMIT | CTRL_ENABLE);
  apb.write(REG_CTRL, 0);
  apb.check(REG_CTRL, CTRL_COMMIT);

  // READ-ONLY, UNMAPPED AND MISALIGNED ADDRESSES
  apb.write(REG_ID, '1, 1);
  apb.write(REG_STATUS, '1, 1);
  apb.write(REG_FRAME_NUMBER, '1, 1);
  apb.write(REG_LAST_SLICE, '1, 1);
  apb.write(REG_ID, '1, 1, 4'b0000);
  apb.write(REG_STATUS, '1, 1, 4'b0100);
  apb.write(unmapped[0], '1, 1, 4'b0000);
  apb.write(misaligned[0], '1, 1, 4'b0000);
  foreach (unmapped[i]) begin
    expect_error_read(unmapped[i]);
    apb.write(unmapped[i], '1, 1);
  end
  foreach (misaligned[i]) begin
    expect_error_read(misaligned[i]);
    apb.write(misaligned[i], '1, 1);
  end
  expect_error_read(REG_MIP_TABLE);
  expect_error_read(REG_MIP_TABLE + 16'h0004);
  expect_error_read(REG_MIP_TABLE + 16'(4 * (MIP_TABLE_WORDS_TB - 1)));
  apb.check(REG_ID, ID_VALUE);
  apb.check(REG_CTRL, CTRL_COMMIT);
  apb.check(REG_STATUS, STATUS_LEGAL | 32'h2);
  apb.check(REG_FRAME_NUMBER, 0);
  apb.check(REG_CFG_SIZE, CFG_SIZE_RESET);
  apb.check(REG_CFG_FORMAT, CFG_FORMAT_RESET);
  apb.check(REG_CFG_RATE, CFG_RATE_RESET);
  apb.check(REG_CFG_OFFSET, CFG_OFFSET_RESET);
  apb.check(REG_IRQ_STATUS, 0);
  apb.check(REG_IRQ_ENABLE, 0);
  apb.check(REG_LAST_SLICE, 0);
  for (int address = int'(REG_COUNTERS); address <= int'(REG_CNT_BUDGET_BYTES); address += 4)
    apb.check(16'(address), 0);

  // PPROT IS IGNORED
  apb.prot = 3'b111;
  apb.write(REG_CFG_RATE, rate_b);
  apb.check(REG_CFG_RATE, rate_b);
  apb.prot = 3'b010;
  apb.write(REG_CFG_RATE, CFG_RATE_RESET);
  apb.check(REG_CFG_RATE, CFG_RATE_RESET);
  apb.prot = 3'b000;

  // MIP TABLE WINDOW
  // Words are rewritten with the seeded table, so the model keeps the same weights.
  apb.write(REG_MIP_TABLE, bly_tb_mip_table_word(0));
  apb.write(REG_MIP_TABLE + 16'(4 * (MIP_TABLE_WORDS_TB - 1)),
            bly_tb_mip_table_word(MIP_TABLE_WORDS_TB - 1));
  apb.write(REG_MIP_TABLE + 16'h4, '0, 1, 4'b0111);
  apb.write(REG_MIP_TABLE + 16'h4, '0, 1, 4'b1110);
  apb.write(REG_MIP_TABLE + 16'h4, '0, 1, 4'b0001);
  apb.write(REG_MIP_TABLE + 16'h4, '0, 1, 4'b0000);
  apb.write(REG_CTRL, CTRL_ENABLE);
  apb.write(REG_MIP_TABLE + 16'h8, '0, 1);
  apb.write(REG_CTRL, 0);
  apb.write(REG_MIP_TABLE + 16'h8, bly_tb_mip_table_word(2));

  // RANGE RULES THROUGH SHADOW_VALID
  shadow_case(1280, 720, 0, 32, 32, offset_min(1280));
  shadow_case(64, 720, 0, 32, 32, offset_min(64));
  shadow_case(62, 720, 0, 32, 32, offset_min(62));
  shadow_case(65, 720, 0, 32, 32, offset_min(65));
  shadow_case(66, 720, 0, 32, 32, offset_min(66));
  shadow_case(3840, 720, 0, 32, 32, offset_min(3840));
  shadow_case(3842, 720, 0, 32, 32, offset_min(3842));
  shadow_case(1280, 16, 0, 32, 32, offset_min(1280));
  shadow_case(1280, 14, 0, 32, 32, offset_min(1280));
  shadow_case(1280, 17, 0, 32, 32, offset_min(1280));
  shadow_case(1280, 18, 0, 32, 32, offset_min(1280));
  shadow_case(1280, 2160, 0, 32, 32, offset_min(1280));
  shadow_case(1280, 2162, 0, 32, 32, offset_min(1280));
  shadow_case(1280, 0, 0, 32, 32, offset_min(1280));
  shadow_case(1280, 720, 1, 32, 32, offset_min(1280));
  shadow_case(1280, 720, 2, 32, 32, offset_min(1280));
  shadow_case(1280, 720, 3, 32, 32, offset_min(1280));
  shadow_case(1280, 720, 0, 15, 32, offset_min(1280));
  shadow_case(1280, 720, 0, 16, 32, offset_min(1280));
  shadow_case(1280, 720, 0, 48, 32, offset_min(1280));
  shadow_case(1280, 720, 0, 49, 32, offset_min(1280));
  shadow_case(1280, 720, 0, 63, 32, offset_min(1280));
  shadow_case(1280, 720, 0, 32, 51, offset_min(1280));
  shadow_case(1280, 720, 0, 32, 52, offset_min(1280));
  shadow_case(1280, 720, 1, 32, 63, offset_min(1280));
  shadow_case(1280, 720, 1, 32, 64, offset_min(1280));
  shadow_case(1280, 720, 2, 32, 75, offset_min(1280));
  shadow_case(1280, 720, 2, 32, 76, offset_min(1280));
  shadow_case(1280, 720, 2, 32, 127, offset_min(1280));
  shadow_case(1280, 720, 0, 32, 32, offset_min(1280) - 1);
  shadow_case(1280, 720, 0, 32, 32, offset_max(1280, 32));
  shadow_case(1280, 720, 0, 32, 32, offset_max(1280, 32) + 1);
  shadow_case(1280, 720, 0, 48, 32, offset_max(1280, 48) + 1);
  shadow_case(1280, 720, 0, 32, 32, 0);
  shadow_case(1280, 720, 0, 32, 32, 'hFFFFF);
  shadow_case(1280, 720, 0, 32, 32, offset_min(1280));

  // EVENTS AND INTERRUPT
  // Lines with no start of frame are counted only while the encoder is enabled.
  stray = make_frame("stray-disabled", "gradient_256x64_10", 64, 16);
  stray.send_sof = 0;
  stray.chroma_420 = 0;
  stray.luma_lines = 2;
  run(stray);
  repeat (64) @(negedge clk);
  expect_counter(EVENT_NO_SOF_LINE, 0);
  apb.check(REG_IRQ_STATUS, 0);

  frame_a = make_frame("frame-a", "gradient_256x64_10", 64, 32);
  configure(frame_a);
  stray = make_frame("stray-enabled", "gradient_256x64_10", 64, 16);
  stray.send_sof = 0;
  stray.chroma_420 = 0;
  stray.luma_lines = 2;
  run(stray);
  repeat (64) @(negedge clk);
  expect_counter(EVENT_NO_SOF_LINE, 2);
  apb.check(REG_IRQ_STATUS, 32'h4);
  apb.write(REG_IRQ_STATUS, '1, 0, 4'b1110);
  apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFB);
  apb.check(REG_IRQ_STATUS, 32'h4);
  if (irq !== 1'b0) report_error("irq high with IRQ_ENABLE clear");

  // irq follows IRQ_ENABLE and IRQ_STATUS one cycle after the write
  write_at(cycle + 2, REG_IRQ_ENABLE, 32'h4, 0, "enable");
  if (irq !== 1'b0) report_error("irq rose in the cycle of the IRQ_ENABLE write");
  @(negedge clk);
  if (irq !== 1'b1) report_error("irq did not rise one cycle after the IRQ_ENABLE write");
  write_at(cycle + 2, REG_IRQ_ENABLE, EVENT_FIELDS & ~32'h4, 0, "mask");
  if (irq !== 1'b1) report_error("irq fell in the cycle of the IRQ_ENABLE write");
  @(negedge clk);
  if (irq !== 1'b0) report_error("irq did not fall one cycle after masking");
  apb.write(REG_IRQ_ENABLE, 32'h4);
  @(negedge clk);
  if (irq !== 1'b1) report_error("irq low with an enabled status bit set");
  write_at(cycle + 2, REG_IRQ_STATUS, 32'h4, 0, "clear");
  if (irq !== 1'b1) report_error("irq fell in the cycle of the IRQ_STATUS clear");
  @(negedge clk);
  if (irq !== 1'b0) report_error("irq did not fall one cycle after the IRQ_STATUS clear");
  apb.check(REG_IRQ_STATUS, 0);
  apb.write(REG_IRQ_STATUS, '1);
  apb.check(REG_IRQ_STATUS, 0);

  // a masked event sets its status bit and leaves irq low
  apb.write(REG_IRQ_ENABLE, EVENT_FIELDS & ~32'h4);
  stray.luma_lines = 1;
  run(stray);
  repeat (64) @(negedge clk);
  apb.check(REG_IRQ_STATUS, 32'h4);
  if (irq !== 1'b0) report_error("irq high for a masked event");
  apb.write(REG_IRQ_STATUS, 32'h4);
  apb.write(REG_IRQ_ENABLE, 0);

  // An out-of-range bank is taken and numbered, and its lines have no frame.
  refused = make_frame("refused-rate", "gradient_256x64_10", 64, 16);
  refused.chroma_420 = 0;
  refused.bpp16 = 49;
  refused.grant_expected = 0;
  write_config(refused);
  commit();
  repeat (COMMIT_SETTLE + 2) @(negedge clk);
  apb.check(REG_STATUS, 32'h2, 32'h2);
  run(refused);
  repeat (64) @(negedge clk);
  expect_counter(EVENT_CONFIG_ERROR, 1);
  expect_counter(EVENT_NO_SOF_LINE, 3 + 16);
  apb.check(REG_FRAME_NUMBER, 1);
  apb.check(REG_STATUS, 0, 32'hF);

  // COMMIT AND SHADOW WRITES IN THE LAST CYCLE OF A FRAME
  // Frame A takes the bank of its commit. A shadow write completes in the cycle that accepts the
  // last beat of A, and the next frame still reuses A. A commit in the last cycle of that frame is
  // taken by the frame after it, with the shadow write included.
  write_config(frame_a);
  commit();
  repeat (COMMIT_SETTLE + 2) @(negedge clk);
  frame_a.sof_at = cycle + 40;
  last = frame_a.sof_at + frame_a.line_start(frame_a.height - 1) + frame_a.width / 2 - 1;
  fork
    launch(frame_a);
    begin
      at_cycle(frame_a.sof_at + 5 * frame_a.line_period);
      apb.check(REG_STATUS, STATUS_LEGAL | 32'h5);
      apb.write(REG_CTRL, 0);
      enabled = 0;
      apb.write(REG_MIP_TABLE + 16'h8, '0, 1);
      apb.write(REG_CTRL, CTRL_ENABLE);
      enabled = 1;
      write_at(last, REG_CFG_RATE, rate_b, 0, "shadow write in the last cycle");
    end
  join
  wait_sent(frame_a);
  if (frame_a.luma_end[frame_a.height-1] != last)
    report_error($sformatf(
                 "stimulus: last beat of %s in cycle %0d, planned %0d",
                 frame_a.name,
                 frame_a.luma_end[frame_a.height-1],
                 last
                 ));
  coded.push_back(frame_a);

  frame_reuse = make_frame("reuse-a", "gradient_256x64_10", 64, 32, 8, 8, 8);
  frame_reuse.sof_at = last + 200;
  last = frame_reuse.sof_at + frame_reuse.line_start(frame_reuse.height - 1) +
      frame_reuse.width / 2 - 1;
  fork
    launch(frame_reuse);
    begin
      at_cycle(frame_reuse.sof_at + 20);
      apb.check(REG_STATUS, STATUS_LEGAL | 32'hD);
      write_at(last, REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, 0, "commit in the last cycle");
    end
  join
  wait_sent(frame_reuse);
  drain(4 * offset_min(64) + 4 * row_period(64));
  coded.push_back(frame_reuse);

  // A commit on the last beat of the last slot of a frame is taken by the next frame.
  frame_rate = make_frame("rate-b", "gradient_256x64_10", 64, 32, 8, 16, 0);
  frame_rate.bpp16 = 40;
  frame_rate.base_qp = 28;
  frame_c = make_frame("config-c", "gradient_256x64_10", 64, 32, 10, 24, 4);
  frame_c.chroma_420 = 0;
  frame_c.inter_row_en = 0;
  frame_c.bpp16 = 24;
  frame_c.base_qp = 36;
  frame_c.slot_offset = offset_min(64) + 300;
  fork
    launch(frame_rate);
    begin
      bly_tb_slot slot;
      while (frame_rate.sof_cycle == 0) @(negedge clk);
      repeat (10) @(negedge clk);
      write_config(frame_c);
      while (frame_rate.rows_planned < frame_rate.ctu_rows()) @(negedge clk);
      foreach (planned[i]) if (planned[i].frame == frame_rate && planned[i].row == 1) slot = planned[i];
      if (slot == null) report_error("no planned slot for the last row of rate-b");
      else write_at(slot.slot_end - 1, REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, 0, "commit on the last beat");
    end
  join
  wait_sent(frame_rate);
  drain(4 * offset_min(64) + 4 * row_period(64));
  coded.push_back(frame_rate);
  run_and_drain(frame_c);
  coded.push_back(frame_c);

  // COUNTERS AFTER FOUR FRAMES
  foreach (coded[i]) begin
    for (int row = 0; row < coded[i].ctu_rows(); row++) begin
      payload += model_payload(coded[i], row);
      budget += coded[i].bpp16 * ctu_count(coded[i].width) * CTU_SIZE / 8;
    end
  end
  expect_counter(EVENT_SLICE_SENT, 8);
  expect_counter(EVENT_FRAME_DONE, 4);
  expect_counter(EVENT_CONFIG_ERROR, 1);
  expect_counter(EVENT_NO_SOF_LINE, 19);
  expect_counter(EVENT_ROW_LATE, rows_late);
  foreach (coded[i])
    if (coded[i].frame_number != i + 1)
      report_error($sformatf("%s has frame number %0d", coded[i].name, coded[i].frame_number));
  for (int i = 0; i <= int'(EVENT_FRAME_DONE); i++)
    if (!(i inside {EVENT_NO_SOF_LINE, EVENT_ROW_LATE, EVENT_CONFIG_ERROR, EVENT_FALLBACK,
                    EVENT_SLICE_SENT, EVENT_FRAME_DONE}))
      expect_counter(bly_tb_event_e'(i), 0);
  apb.check(REG_CNT_PAYLOAD_BYTES, payload);
  apb.check(REG_CNT_BUDGET_BYTES, budget);
  apb.check(REG_LAST_SLICE, (1 << 16) | model_payload(frame_c, 1));
  apb.check(REG_FRAME_NUMBER, 5);
  apb.check(REG_IRQ_STATUS, 32'h4484, EVENT_FIELDS & ~32'h0220);
  print_counters("after four frames");

  // irq follows each status bit through its own enable bit alone
  apb.read(REG_IRQ_STATUS, status_bits);
  for (int i = 0; i <= int'(EVENT_FRAME_DONE); i++) begin
    apb.write(REG_IRQ_ENABLE, 32'(1) << i);
    @(negedge clk);
    if (irq !== status_bits[i])
      report_error($sformatf("irq %b with IRQ_STATUS 0x%08h and only enable bit %0d", irq,
                             status_bits, i));
  end
  apb.write(REG_IRQ_ENABLE, EVENT_FIELDS & ~status_bits);
  @(negedge clk);
  if (irq !== 1'b0) report_error("irq high with every set status bit masked");
  apb.write(REG_IRQ_ENABLE, 0);
  apb.check(REG_IRQ_STATUS, status_bits);

  // CORE RESET ALONE
  // The encoder is enabled and irq is high. CORE_RESET reads 1 from the warning cycle to the
  // edge at which the release reaches the logic.
  apb.write(REG_IRQ_ENABLE, 32'h4);
  @(negedge clk);
  if (irq !== 1'b1) report_error("irq low before the core reset");
  take_snapshot();
  at_cycle(cycle + 4);
  fall = cycle;
  rst_n = 0;
  fork
    begin
      at_cycle(fall + 6);
      rst_n = 1;
    end
    begin
      read_at(fall + RESET_EDGES - 1, REG_STATUS, 32'h10, 32'h10, "warning cycle");
      read_at(fall + RESET_EDGES + 1, REG_STATUS, 32'h10, 32'h10, "core reset");
      read_at(fall + RESET_EDGES + 3, REG_STATUS, 32'h10, 32'h10, "core reset");
      read_at(fall + 5 + RESET_EDGES, REG_STATUS, 32'h10, 32'h10, "core reset, last cycle");
      read_at(fall + 5 + FIRST_TRANSFER_EDGE, REG_STATUS, 32'h00, 32'h10,
              "first transfer edge after rst_n rises");
    end
    begin
      repeat (14) begin
        @(negedge clk);
        if (irq !== 1'b1) report_error($sformatf("irq fell in cycle %0d of the core reset", cycle));
      end
    end
  join
  core_restart(fall + RESET_EDGES);
  compare_snapshot("rst_n alone");
  $display("BLY_TB cover access in the first cycle after a core reset");

  // MIP writes are refused while the core is in reset and taken in the cycle after.
  apb.write(REG_CTRL, 0);
  enabled = 0;
  at_cycle(cycle + 4);
  fall = cycle;
  rst_n = 0;
  fork
    begin
      at_cycle(fall + 6);
      rst_n = 1;
    end
    begin
      read_at(fall + 1, REG_STATUS, 32'h00, 32'h10, "before the warning cycle");
      write_at(fall + 4, REG_MIP_TABLE + 16'hC, '0, 1, "MIP write in core reset");
      read_at(fall + 7, REG_STATUS, 32'h10, 32'h10, "core reset");
      write_at(fall + 6 + RESET_EDGES, REG_MIP_TABLE + 16'hC, bly_tb_mip_table_word(3), 0,
               "MIP write in the first cycle after the core reset");
      read_at(fall + 9 + RESET_EDGES, REG_STATUS, 32'h00, 32'h10, "after the core reset");
    end
  join
  core_restart(fall + RESET_EDGES);

  // The active configuration survives, so the next frame is coded with C without a commit.
  apb.write(REG_CTRL, CTRL_ENABLE);
  enabled = 1;
  frame_after = make_frame("after-core-reset", "gradient_256x64_10", 64, 32, 10, 40, 8);
  frame_after.chroma_420 = 0;
  frame_after.inter_row_en = 0;
  frame_after.bpp16 = 24;
  frame_after.base_qp = 36;
  frame_after.slot_offset = frame_c.slot_offset;
  run_and_drain(frame_after);
  expect_counter(EVENT_SLICE_SENT, 10);
  apb.check(REG_FRAME_NUMBER, 6);

  // COUNTER CLEAR AND PARTIAL W1C
  apb.write(counter_address(EVENT_SLICE_SENT), '1, 0, 4'b0000);
  expect_counter(EVENT_SLICE_SENT, 10);
  apb.write(counter_address(EVENT_SLICE_SENT), 32'h1234_5678, 0, 4'b1000);
  expect_counter(EVENT_SLICE_SENT, 0);
  for (int i = 0; i <= int'(EVENT_FRAME_DONE); i++)
    apb.write(counter_address(bly_tb_event_e'(i)), 0, 0, 4'b0100);
  for (int i = 0; i <= int'(EVENT_FRAME_DONE); i++) expect_counter(bly_tb_event_e'(i), 0);
  apb.write(REG_CNT_PAYLOAD_BYTES, 0, 0, 4'b0010);
  apb.write(REG_CNT_BUDGET_BYTES, '1, 0, 4'b0001);
  apb.check(REG_CNT_PAYLOAD_BYTES, 0);
  apb.check(REG_CNT_BUDGET_BYTES, 0);
  apb.read(REG_IRQ_STATUS, value);
  if ((value & 32'h4484) != 32'h4484)
    report_error($sformatf("IRQ_STATUS 0x%08h lacks the slice, frame and error bits", value));
  apb.write(REG_IRQ_STATUS, 1 << EVENT_CONFIG_ERROR);
  value &= ~(32'(1) << EVENT_CONFIG_ERROR);
  apb.check(REG_IRQ_STATUS, value);
  apb.write(REG_IRQ_STATUS, '1, 0, 4'b0001);
  apb.check(REG_IRQ_STATUS, value & 32'hFF00);
  apb.write(REG_IRQ_STATUS, '1, 0, 4'b0010);
  apb.check(REG_IRQ_STATUS, 0);

  // REGISTER RESET ALONE
  // An access set up while the register reset is asserted is held and completes at the first
  // edge that allows a transfer after preset_n rises. irq is low, everything reads its reset value, the MIP table stays.
  stray.luma_lines = 1;
  run(stray);
  repeat (64) @(negedge clk);
  apb.write(REG_IRQ_ENABLE, EVENT_FIELDS);
  write_config(frame_a);
  commit();
  @(negedge clk);
  if (irq !== 1'b1) report_error("irq low before the register reset");
  apb.check(REG_STATUS, 32'h2, 32'h2);
  at_cycle(cycle + 4);
  fall = cycle;
  preset_n = 0;
  fork
    begin
      at_cycle(fall + 6);
      preset_n = 1;
    end
    begin
      at_cycle(fall + 3);
      apb.access(0, REG_CFG_SIZE, 0, 0, value, slave_error);
      if (apb.completed_at != fall + 5 + FIRST_TRANSFER_EDGE || slave_error ||
          value != CFG_SIZE_RESET)
        report_error($sformatf(
                     "access held by the register reset completed at edge %0d (pslverr %0b, data 0x%08h), expected edge %0d with 0x%08h",
                     apb.completed_at,
                     slave_error,
                     value,
                     fall + 5 + FIRST_TRANSFER_EDGE,
                     CFG_SIZE_RESET
                     ));
    end
    begin
      at_cycle(fall + 4);
      repeat (10) begin
        if (irq !== 1'b0) report_error($sformatf("irq high in cycle %0d of the register reset", cycle));
        @(negedge clk);
      end
    end
  join
  enabled = 0;
  next_frame_number = 0;
  check_reset_values("preset_n alone");

  at_cycle(cycle + 4);
  fall = cycle;
  preset_n = 0;
  at_cycle(fall + 6);
  preset_n = 1;
  write_at(fall + 5 + FIRST_TRANSFER_EDGE, REG_CFG_RATE, rate_b, 0,
           "first access after the register reset");
  apb.check(REG_CFG_RATE, rate_b);
  apb.write(REG_CFG_RATE, CFG_RATE_RESET);
  check_reset_values("a second preset_n");
  $display("BLY_TB cover access in the first cycle after a register reset");
endtask

// ROW BUFFER OVERRUN
// Rows arrive faster than the encoder takes them. The first beat of the row that would overwrite
// a half not yet fetched closes the frame, and the rows ready before it are still coded.
// Lines of a frame whose tlast is taken after the edge that closed it have no frame. A line that
// ends on that very edge is left out of the stimulus, because the two streams meet there.
function automatic int lines_after(bly_tb_frame frame, longint unsigned closed_edge);
  int lines = 0;
  foreach (frame.luma_end[y]) begin
    if (frame.luma_end[y] == closed_edge)
      report_error($sformatf("stimulus: luma line %0d of %s ends on the closing edge", y, frame.name));
    if (frame.luma_end[y] > closed_edge) lines++;
  end
  if (frame.chroma_420)
    foreach (frame.chroma_end[y]) begin
      if (frame.chroma_end[y] == closed_edge)
        report_error($sformatf("stimulus: chroma line %0d of %s ends on the closing edge", y,
                               frame.name));
      if (frame.chroma_end[y] > closed_edge) lines++;
    end
  return lines;
endfunction

task automatic run_overrun(bly_tb_frame frame, int overrun_row, inout int no_frame_lines);
  longint unsigned overrun_edge;
  launch(frame);
  overrun_edge = frame.sof_cycle + frame.line_start(overrun_row * CTU_SIZE);
  at_cycle(overrun_edge + 1);
  close_frame(frame, overrun_edge);
  open_frame = null;
  if (frame.rows_expected != overrun_row)
    report_error($sformatf(
                 "stimulus: %s has %0d rows ready at the overrun, planned %0d",
                 frame.name,
                 frame.rows_expected,
                 overrun_row
                 ));
  wait_sent(frame);
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));
  no_frame_lines += lines_after(frame, overrun_edge);
endtask

task automatic test_overrun();
  bly_tb_frame frame;
  logic [31:0] value;
  int frames_coded = 0;
  int no_frame_lines = 0;
  apb.write(REG_IRQ_ENABLE, 1 << EVENT_OVERRUN);

  frame = make_frame("before", "texture_256x64_10", 128, 64, 10);
  configure(frame);
  run_and_drain(frame);
  frames_coded++;
  if (irq !== 1'b0) report_error("irq high before any overrun");

  // Every line at 80 cycles: row 2 reaches the half of row 0, which is still being fetched.
  frame = make_frame("fast", "texture_256x64_10", 128, 64, 10, 16, 0);
  frame.line_period = 80;
  run_overrun(frame, 2, no_frame_lines);
  frames_coded++;
  expect_counter(EVENT_OVERRUN, 1);
  expect_counter(EVENT_FRAME_SHORT, frames_short);
  expect_counter(EVENT_NO_SOF_LINE, no_frame_lines);
  if (no_frame_lines != 32 + 16)
    report_error($sformatf("stimulus: %0d lines after the overrun, planned 48", no_frame_lines));
  if (irq !== 1'b1) report_error("irq low after an overrun");
  apb.check(REG_IRQ_STATUS, 32'h68, 32'h68);
  print_counters("after the first overrun");

  frame = make_frame("resync", "texture_256x64_10", 128, 64, 10, 32, 0);
  run_and_drain(frame);
  frames_coded++;

  // Two rows at the normal pace, then fast lines in 4:0:0: row 3 overruns the half of row 1.
  apb.write(REG_IRQ_STATUS, 1 << EVENT_OVERRUN);
  @(negedge clk);
  if (irq !== 1'b0) report_error("irq high after the overrun bit was cleared");
  frame = make_frame("fast-later", "texture_256x64_10", 128, 64, 10, 48, 0);
  frame.chroma_420 = 0;
  frame.fast_line = 2 * CTU_SIZE;
  frame.fast_period = 80;
  write_config(frame);
  commit();
  repeat (COMMIT_SETTLE + 2) @(negedge clk);
  run_overrun(frame, 3, no_frame_lines);
  frames_coded++;
  expect_counter(EVENT_OVERRUN, 2);
  if (irq !== 1'b1) report_error("irq low after the second overrun");

  frame = make_frame("resync-420", "texture_256x64_10", 128, 64, 10, 64, 0);
  write_config(frame);
  commit();
  repeat (COMMIT_SETTLE + 2) @(negedge clk);
  run_and_drain(frame);
  frames_coded++;

  expect_counter(EVENT_OVERRUN, 2);
  expect_counter(EVENT_FRAME_SHORT, frames_short);
  expect_counter(EVENT_NO_SOF_LINE, no_frame_lines);
  if (no_frame_lines != 48 + 16)
    report_error($sformatf("stimulus: %0d lines after both overruns, planned 64", no_frame_lines));
  expect_counter(EVENT_ROW_LATE, rows_late);
  expect_counter(EVENT_SLICE_SENT, slices_checked);
  expect_counter(EVENT_FRAME_DONE, frames_coded);
  expect_counter(EVENT_FRAME_DROP, 0);
  expect_counter(EVENT_SLICE_CUT, 0);
  expect_counter(EVENT_SLICE_DROP, 0);
  apb.check(REG_FRAME_NUMBER, frames_coded);
  if (frames_short != 2) report_error($sformatf("%0d frames closed short, expected 2", frames_short));
  if (rows_late < 2) report_error($sformatf("%0d late rows, expected at least 2", rows_late));
  if (slices_checked != 4 + 2 + 4 + 3 + 4)
    report_error($sformatf("%0d slices checked, expected 17", slices_checked));
  print_counters("at the end");
endtask

// RESET TIMING AT THE PORTS
// Edges are counted from each change of a reset input, the first edge after the change being 1.
// The ports are checked from the first release on, because their state before it is undefined.
int unsigned core_since_fall = 0;
int unsigned core_since_rise = 0;
int unsigned core_run_before_fall = 0;  // edges out of reset before the last fall
int unsigned register_since_fall = 0;
int unsigned register_since_rise = 0;
bit core_armed = 0;
bit register_armed = 0;
int unsigned core_resets_timed = 0;
bit core_held;  // tready must be low at this edge
bit core_open;  // tready must be high at this edge
int unsigned register_resets_timed = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    if (core_since_fall == 0) core_run_before_fall = core_since_rise;
    core_since_fall++;
    core_since_rise = 0;
  end else begin
    if (core_since_rise == 0 && core_armed) core_resets_timed++;
    core_since_rise++;
    core_since_fall = 0;
  end
  if (!preset_n) begin
    register_since_fall++;
    register_since_rise = 0;
  end else begin
    if (register_since_rise == 0 && register_armed) register_resets_timed++;
    register_since_rise++;
    register_since_fall = 0;
  end

  if (core_armed) begin
    core_held = core_since_fall >= RESET_EDGES ||
        (core_since_rise >= 1 && core_since_rise < FIRST_TRANSFER_EDGE);
    core_open = core_since_rise >= FIRST_TRANSFER_EDGE ||
        (core_since_fall inside {[1 : RESET_EDGES - 1]} &&
         core_run_before_fall >= FIRST_TRANSFER_EDGE);
    if (core_held && (s_luma_tready !== 1'b0 || s_chroma_tready !== 1'b0))
      report_error($sformatf(
                   "tready high at edge %0d after rst_n %s",
                   rst_n ? core_since_rise : core_since_fall,
                   rst_n ? "rose" : "fell"
                   ));
    if (core_open && (s_luma_tready !== 1'b1 || s_chroma_tready !== 1'b1))
      report_error($sformatf(
                   "tready low at edge %0d after rst_n %s",
                   rst_n ? core_since_rise : core_since_fall,
                   rst_n ? "rose" : "fell"
                   ));
    if (core_held && m_slice_tvalid !== 1'b0)
      report_error($sformatf(
                   "m_slice_tvalid high at edge %0d after rst_n %s",
                   rst_n ? core_since_rise : core_since_fall,
                   rst_n ? "rose" : "fell"
                   ));
  end
  // pready is low in every cycle of the register reset and its warning. After release it is
  // specified in an access phase only, where no access completes before the first transfer edge.
  if (register_armed &&
      (register_since_fall >= RESET_EDGES ||
       (register_since_rise >= 1 && register_since_rise < FIRST_TRANSFER_EDGE))) begin
    if (pready !== 1'b0 && (register_since_rise <= RESET_EDGES || (psel && penable)))
      report_error($sformatf(
                   "pready high at edge %0d after preset_n %s",
                   preset_n ? register_since_rise : register_since_fall,
                   preset_n ? "rose" : "fell"
                   ));
    if ((register_since_fall > RESET_EDGES || register_since_rise >= 1) && irq !== 1'b0)
      report_error($sformatf(
                   "irq high at edge %0d after preset_n %s",
                   preset_n ? register_since_rise : register_since_fall,
                   preset_n ? "rose" : "fell"
                   ));
  end
  if (core_since_rise >= FIRST_TRANSFER_EDGE) core_armed = 1;
  if (register_since_rise >= FIRST_TRANSFER_EDGE) register_armed = 1;
end

// REGISTER EDGES
// The register rules on their exact edges. Each frame is 64 pixels wide, so the test stays short.
function automatic bly_tb_frame stray_line(string name, longint unsigned first_edge);
  bly_tb_frame line = make_frame(name, "gradient_256x64_10", 64, 16);
  line.send_sof = 0;
  line.chroma_420 = 0;
  line.luma_lines = 1;
  line.sof_at = first_edge;
  return line;
endfunction

// the first edge from now at which irq is sampled high
task automatic wait_irq(output longint unsigned seen);
  seen = 0;
  repeat (400) begin
    @(posedge clk);
    if (irq === 1'b1) begin
      seen = cycle;
      return;
    end
  end
  report_error("irq did not rise within 400 cycles of a line with no frame");
endtask

// A line of 32 beats with no gap ends 31 edges after its first beat.
task automatic check_line_timing(bly_tb_frame line);
  if (line.luma_end[0] != line.sof_at + 31)
    report_error($sformatf(
                 "stimulus: %s ended at edge %0d, planned %0d",
                 line.name,
                 line.luma_end[0],
                 line.sof_at + 31
                 ));
endtask

task automatic test_registers_edges();
  logic [31:0] value;
  longint unsigned written;
  longint unsigned seen;
  longint unsigned fall;
  longint unsigned event_edge;
  int number;
  int no_frame_lines;
  int fallbacks_expected;
  bly_tb_frame line;
  bly_tb_frame frame;

  // SHADOW_VALID SETTLING
  // SHADOW_VALID changes four edges after a shadow write, and a read returns the value it had
  // after the edge two before the read completes.
  apb.check(REG_STATUS, STATUS_LEGAL);
  write_at(cycle + 2, REG_CFG_RATE, {CFG_RATE_RESET[31:6], 6'd49}, 0, "out-of-range BPP16");
  written = apb.completed_at;
  read_at(written + 5, REG_STATUS, STATUS_LEGAL, '1, "five edges after an out-of-range shadow write");
  read_at(written + 7, REG_STATUS, 0, '1, "seven edges after an out-of-range shadow write");
  write_at(cycle + 2, REG_CFG_RATE, CFG_RATE_RESET, 0, "legal BPP16");
  written = apb.completed_at;
  read_at(written + 6, REG_STATUS, STATUS_LEGAL, '1, "six edges after a legal shadow write");
  write_at(cycle + 2, REG_CFG_SIZE, {CFG_SIZE_RESET[31:12], 12'd65}, 0, "odd WIDTH");
  written = apb.completed_at;
  read_at(written + 6, REG_STATUS, 0, '1, "six edges after an odd WIDTH");
  write_at(cycle + 2, REG_CFG_SIZE, CFG_SIZE_RESET, 0, "legal WIDTH");
  written = apb.completed_at;
  read_at(written + 5, REG_STATUS, 0, '1, "five edges after a legal WIDTH");
  read_at(written + 7, REG_STATUS, STATUS_LEGAL, '1, "seven edges after a legal WIDTH");

  // After preset_n SHADOW_VALID rises four edges after the release reaches the logic, so with an
  // illegal bank before the reset a read completing one edge before the sixth still returns it
  // clear.
  for (int edge_index = RESET_EDGES + 5; edge_index <= RESET_EDGES + 6; edge_index++) begin
    apb.write(REG_CFG_RATE, {CFG_RATE_RESET[31:6], 6'd49});
    repeat (8) @(negedge clk);
    apb.check(REG_STATUS, 0);
    fall = cycle;
    preset_n = 0;
    at_cycle(fall + 6);
    preset_n = 1;
    read_at(fall + 5 + edge_index, REG_STATUS, edge_index >= RESET_EDGES + 6 ? STATUS_LEGAL : 0, '1,
            $sformatf("edge %0d after preset_n rose", edge_index));
    apb.check(REG_CFG_RATE, CFG_RATE_RESET);
  end
  enabled = 0;
  next_frame_number = 0;

  // EVENT AGAINST W1C AND COUNTER CLEAR
  // A line with no frame sets NO_SOF_LINE and counts it at K, three edges after its tlast. A
  // read sees both from K + 2, and irq is sampled high from K + 2 too.
  apb.write(REG_CTRL, CTRL_ENABLE);
  enabled = 1;
  apb.write(REG_IRQ_STATUS, '1);
  apb.write(counter_address(EVENT_NO_SOF_LINE), 0);
  apb.write(REG_IRQ_ENABLE, 1 << EVENT_NO_SOF_LINE);
  for (int index = 0; index < 4; index++) begin
    int offset = 1 + index % 2;
    bit counter = index >= 2;
    line = stray_line($sformatf("event-edge-%0d", index), cycle + 20);
    event_edge = line.sof_at + 31 + 3;
    fork
      run(line);
      if (counter)
        read_at(event_edge + offset, counter_address(EVENT_NO_SOF_LINE), offset == 2 ? 1 : 0, '1,
                "NO_SOF_LINE counter near its event");
      else
        read_at(event_edge + offset, REG_IRQ_STATUS, offset == 2 ? 1 << EVENT_NO_SOF_LINE : 0, '1,
                "NO_SOF_LINE status near its event");
      if (index == 0) begin
        wait_irq(seen);
        if (seen != event_edge + 2)
          report_error($sformatf("irq first sampled high at edge %0d, expected %0d", seen,
                                 event_edge + 2));
      end
    join
    check_line_timing(line);
    apb.write(REG_IRQ_STATUS, 1 << EVENT_NO_SOF_LINE);
    apb.write(counter_address(EVENT_NO_SOF_LINE), 0);
  end
  apb.write(counter_address(EVENT_NO_SOF_LINE), 0);
  expect_counter(EVENT_NO_SOF_LINE, 0);

  // A W1C or a clear completing at K - 1 or K leaves the event, and at K + 1 removes it. The edge
  // is summed as a signed number, because an unsigned sum zero-extends an offset of -1 to 2^32 - 1.
  // Every case is read back at K + 3, the first edge at which a read sees both the event and a
  // write at K + 1. A read placed right after the write would complete at K + 1 for the offset of
  // -1 and return the value from before the event.
  for (int offset = -1; offset <= 1; offset++) begin
    apb.write(REG_IRQ_STATUS, 1 << EVENT_NO_SOF_LINE);
    line = stray_line($sformatf("w1c-%0d", offset + 1), cycle + 20);
    event_edge = line.sof_at + 31 + 3;
    fork
      run(line);
      write_at(longint'(event_edge) + offset, REG_IRQ_STATUS, 1 << EVENT_NO_SOF_LINE, 0,
               "W1C near the event");
    join
    check_line_timing(line);
    read_at(event_edge + 3, REG_IRQ_STATUS, offset <= 0 ? 1 << EVENT_NO_SOF_LINE : 0,
            1 << EVENT_NO_SOF_LINE, "NO_SOF_LINE status after a W1C near the event");
  end

  for (int offset = -1; offset <= 1; offset++) begin
    line = stray_line($sformatf("clear-%0d", offset + 1), cycle + 20);
    event_edge = line.sof_at + 31 + 3;
    fork
      run(line);
      write_at(longint'(event_edge) + offset, counter_address(EVENT_NO_SOF_LINE), 0, 0,
               "counter clear near the event");
    join
    check_line_timing(line);
    read_at(event_edge + 3, counter_address(EVENT_NO_SOF_LINE), offset <= 0 ? 1 : 0, '1,
            "NO_SOF_LINE counter after a clear near the event");
  end
  apb.write(REG_IRQ_ENABLE, 0);
  apb.write(REG_IRQ_STATUS, '1);

  // STATUS AND FRAME_NUMBER AROUND A START OF FRAME
  // The start of frame at t clears COMMIT_PENDING, sets BUSY and CTX0_USED and counts
  // FRAME_NUMBER at t + 1, so a read completing at t + 2 still returns the values before it and
  // one at t + 3 the new ones.
  frame = make_frame("status-at-sof", "gradient_256x64_10", 64, 32);
  configure(frame);
  number = next_frame_number;
  frame.sof_at = cycle + 40;
  fork
    launch(frame);
    begin
      read_at(frame.sof_at + 2, REG_STATUS, STATUS_LEGAL | 32'h2, '1, "STATUS at t + 2");
      read_at(frame.sof_at + 4, REG_STATUS, STATUS_LEGAL | 32'h5, '1, "STATUS at t + 4");
    end
  join
  wait_sent(frame);
  drain(4 * offset_min(64) + 4 * row_period(64));
  frame = make_frame("number-at-sof", "gradient_256x64_10", 64, 32, 8, 8, 0);
  frame.sof_at = cycle + 40;
  fork
    launch(frame);
    begin
      read_at(frame.sof_at + 1, REG_FRAME_NUMBER, number + 1, '1, "FRAME_NUMBER at t + 1");
      read_at(frame.sof_at + 3, REG_FRAME_NUMBER, number + 2, '1, "FRAME_NUMBER at t + 3");
    end
  join
  wait_sent(frame);
  drain(4 * offset_min(64) + 4 * row_period(64));

  // ENABLE WRITTEN ON A START-OF-FRAME EDGE
  // The start of frame sees ENABLE as it was before the write: taken when the write clears it,
  // refused without a number when the write sets it.
  frame = make_frame("enable-cleared-at-sof", "gradient_256x64_10", 64, 32);
  configure(frame);
  number = next_frame_number;
  frame.sof_at = cycle + 40;
  frame.grant_expected = 1;
  fork
    launch(frame);
    write_at(frame.sof_at, REG_CTRL, 0, 0, "ENABLE cleared on the start-of-frame edge");
  join
  enabled = 0;
  wait_sent(frame);
  drain(4 * offset_min(64) + 4 * row_period(64));
  apb.check(REG_FRAME_NUMBER, number + 1);

  apb.read(counter_address(EVENT_NO_SOF_LINE), value);
  no_frame_lines = int'(value);
  frame = make_frame("enable-set-at-sof", "gradient_256x64_10", 64, 16);
  frame.chroma_420 = 0;
  frame.luma_lines = 1;
  frame.grant_expected = 0;
  frame.sof_at = cycle + 40;
  fork
    launch(frame);
    write_at(frame.sof_at, REG_CTRL, CTRL_ENABLE, 0, "ENABLE set on the start-of-frame edge");
  join
  enabled = 1;
  wait_sent(frame);
  repeat (64) @(negedge clk);
  apb.check(REG_FRAME_NUMBER, number + 1);
  expect_counter(EVENT_NO_SOF_LINE, no_frame_lines + 1);

  // START OF FRAME ON THE FIRST EDGES OF A CORE RESET
  // tready is still high up to the warning edge after rst_n falls. A start of frame taken before
  // that edge is numbered and then lost with the reset, so no slice of it may appear. One on the
  // warning edge itself is refused and not numbered. The rest of the line is withdrawn at the next
  // edge, where tready is low.
  for (int edge_index = 1; edge_index <= RESET_WARNING_EDGE; edge_index++) begin
    frame = make_frame($sformatf("lost-in-core-reset-%0d", edge_index), "gradient_256x64_10", 64,
                       16, 8, 16 * edge_index, 0);
    frame.chroma_420 = 0;
    frame.luma_lines = 1;
    configure(frame);
    number = next_frame_number;
    frame.sof_at = cycle + 40;
    frame.grant_expected = edge_index < RESET_WARNING_EDGE;
    fall = frame.sof_at - edge_index + 1;
    fork
      launch(frame);
      begin
        at_cycle(fall);
        rst_n = 0;
        at_cycle(fall + RESET_WARNING_EDGE);
        isp.abort = 1;
        at_cycle(fall + 6);
        rst_n = 1;
      end
    join
    if (frame.sof_cycle != frame.sof_at)
      report_error($sformatf("start of frame on edge %0d after rst_n fell accepted at edge %0d, planned %0d",
                             edge_index, frame.sof_cycle, frame.sof_at));
    core_restart(fall + RESET_EDGES);
    open_frame = null;
    next_frame_number = number + (edge_index < RESET_WARNING_EDGE ? 1 : 0);
    wait_sent(frame);
    repeat (64) @(negedge clk);
    apb.check(REG_FRAME_NUMBER, next_frame_number);
    apb.check(REG_STATUS, STATUS_LEGAL | (edge_index < RESET_WARNING_EDGE ? 0 : 32'h2));
  end

  // PENDING BANK ACROSS A CORE RESET
  // A bank committed before rst_n stays pending and is taken by a start of frame that is offered
  // from the first edge after rst_n falls with tready low, waits at the port through the reset and
  // is accepted at the first edge after rst_n rises with tready high.
  frame = make_frame("pending-across-core-reset", "texture_256x64_10", 64, 32, 10);
  frame.chroma_420 = 0;
  frame.bpp16 = 40;
  frame.base_qp = 30;
  frame.slot_offset = offset_min(64) + 96;
  write_config(frame);
  commit();
  repeat (COMMIT_SETTLE + 2) @(negedge clk);
  apb.check(REG_STATUS, STATUS_LEGAL | 32'h2);
  number = next_frame_number;
  fall = cycle + 2;
  frame.sof_at = fall + RESET_EDGES - 1;
  fork
    launch(frame);
    begin
      at_cycle(fall);
      rst_n = 0;
      read_at(fall + 1, REG_STATUS, STATUS_LEGAL | 32'h2, '1, "second edge after rst_n fell");
      read_at(fall + 3, REG_STATUS, STATUS_LEGAL | 32'h12, '1, "fourth edge after rst_n fell");
      core_restart(fall + RESET_EDGES);
      open_frame = null;
      at_cycle(fall + 6);
      rst_n = 1;
      read_at(fall + 5 + RESET_EDGES, REG_STATUS, STATUS_LEGAL | 32'h12, '1,
              "release edge after rst_n rose");
      read_at(fall + 5 + FIRST_TRANSFER_EDGE, REG_STATUS, STATUS_LEGAL | 32'h2, '1,
              "start of frame edge t");
      read_at(fall + 8 + FIRST_TRANSFER_EDGE, REG_FRAME_NUMBER, number + 1, '1,
              "after the first start of frame");
      read_at(fall + 10 + FIRST_TRANSFER_EDGE, REG_STATUS, STATUS_LEGAL | 32'h5, '1,
              "after the first start of frame");
    end
  join
  if (frame.sof_cycle != fall + 5 + FIRST_TRANSFER_EDGE)
    report_error($sformatf(
                 "start of frame waiting through the core reset accepted at edge %0d, expected %0d",
                 frame.sof_cycle,
                 fall + 5 + FIRST_TRANSFER_EDGE
                 ));
  wait_sent(frame);
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(64));
  $display("BLY_TB cover beat in the first cycle after a core reset");

  // START OF FRAME ON THE EDGES OF A REGISTER RESET
  // A start of frame up to the warning edge of preset_n is taken, with the bank and number from
  // before the reset. From the next edge ENABLE reads as clear, so it is refused.
  for (int edge_index = 1; edge_index <= RESET_EDGES + 1; edge_index++) begin
    frame = make_frame($sformatf("register-reset-edge-%0d", edge_index), "gradient_256x64_10", 64,
                       32, 8, 8 * edge_index, 0);
    configure(frame);
    frame.sof_at = cycle + 40;
    frame.grant_expected = edge_index <= RESET_WARNING_EDGE;
    fork
      launch(frame);
      begin
        at_cycle(frame.sof_at - edge_index + 1);
        pulse_apb_reset();
      end
    join
    $display("BLY_TB start of frame on edge %0d after preset_n fell: %s", edge_index,
             frame.granted ? "taken" : "refused");
    wait_sent(frame);
    drain(4 * offset_min(64) + 4 * row_period(64));
    apb.check(REG_FRAME_NUMBER, 0);
  end

  // ACTIVE BANK AFTER A REGISTER RESET
  // Without a commit the encoder runs on the reset values, so 64-pixel lines are short for the
  // reset width of 1280. The line period is one a 1280-pixel line allows.
  apb.check(REG_STATUS, 0, 32'h1F);
  apb.write(REG_CTRL, CTRL_ENABLE);
  enabled = 1;
  frame = make_frame("reset-bank", "gradient_256x64_10", 64, 32);
  frame.luma_lines = 2;
  frame.line_period = 700;
  frame.grant_expected = 1;
  run(frame);
  repeat (64) @(negedge clk);
  expect_counter(EVENT_LINE_SHORT, 3);
  apb.check(REG_FRAME_NUMBER, 1);
  apb.check(REG_STATUS, 32'h5, 32'hF);
  frame = make_frame("after-reset-bank", "gradient_256x64_10", 64, 32, 8, 8, 8);
  configure(frame);
  run_and_drain(frame);
  expect_counter(EVENT_FRAME_SHORT, 1);
  expect_counter(EVENT_FRAME_DONE, 2);
  expect_counter(EVENT_SLICE_SENT, 2);
  apb.check(REG_FRAME_NUMBER, 2);

  // FALLBACK COUNTER
  apb.write(counter_address(EVENT_FALLBACK), 0);
  frame = new("noise", bly_tb_image_noise(64, 32, 12, seed), 64, 32);
  frame.depth = 12;
  frame.bpp16 = 16;
  frame.base_qp = 0;
  configure(frame);
  run_and_drain(frame);
  fallbacks_expected = model_ctus(frame, MODEL_CTU_FALLBACK);
  if (fallbacks_expected == 0) report_error("stimulus: the model made no fallback CTU on noise");
  expect_counter(EVENT_FALLBACK, fallbacks_expected);

  // LAST_SLICE AND FILL COUNTERS BEHIND A DROPPED SLOT
  // Row 0 is cut and the stall lasts into the slot of row 1, the last of the frame, which is
  // dropped. Only row 0 counts.
  for (int i = 0; i <= int'(EVENT_FRAME_DONE); i++)
    apb.write(counter_address(bly_tb_event_e'(i)), 0);
  apb.write(REG_CNT_PAYLOAD_BYTES, 0);
  apb.write(REG_CNT_BUDGET_BYTES, 0);
  frame = make_frame("cut-then-dropped", "gradient_256x64_10", 64, 32, 8, 24, 0);
  configure(frame);
  allow_drops = 1;
  serializer.drop_slice = int'(serializer.slice_count);
  serializer.drop_beat = 10;
  serializer.drop_length = 3000;
  run_and_drain(frame);
  allow_drops = 0;
  serializer.drop_slice = -1;
  expect_counter(EVENT_SLICE_SENT, 1);
  expect_counter(EVENT_SLICE_CUT, 1);
  expect_counter(EVENT_SLICE_DROP, 1);
  if (slices_cut != 1 || slices_dropped != 1)
    report_error($sformatf("%0d slices cut and %0d dropped, expected 1 and 1", slices_cut,
                           slices_dropped));
  apb.check(REG_LAST_SLICE, model_payload(frame, 0));
  apb.check(REG_CNT_PAYLOAD_BYTES, model_payload(frame, 0));
  apb.check(REG_CNT_BUDGET_BYTES, frame.bpp16 * ctu_count(frame.width) * CTU_SIZE / 8);
  $display("BLY_TB reset port timing checked over %0d core and %0d register resets",
           core_resets_timed, register_resets_timed);
endtask

// SKEW OVERRUN
// One long luma line holds the luma stream back while chroma keeps its pace. The first beat of
// chroma line 24 is accepted before luma line 31 is complete, which overruns the chroma half of
// row 1, so the frame is closed there and only row 0 is coded.
task automatic test_overrun_skew();
  bly_tb_frame frame = make_frame("luma-behind", "texture_256x64_10", 64, 64, 10);
  longint unsigned overrun_edge;
  longint unsigned chroma_first;
  frame.broken_line = 20;
  frame.broken_beats = 3900;
  configure(frame);
  apb.write(REG_IRQ_ENABLE, 1 << EVENT_OVERRUN);
  launch(frame);
  overrun_edge = frame.sof_cycle + frame.line_start(48) + longint'(frame.chroma_delay);
  at_cycle(overrun_edge + 1);
  close_frame(frame, overrun_edge);
  open_frame = null;
  wait_sent(frame);
  chroma_first = frame.chroma_end[24] - longint'(frame.line_beats(48, 1) - 1);
  if (chroma_first != overrun_edge || frame.luma_end[20] >= overrun_edge ||
      frame.luma_end[31] <= overrun_edge)
    report_error($sformatf(
                 "stimulus: chroma line 24 began at edge %0d, luma lines 20 and 31 ended at %0d and %0d, overrun planned at %0d",
                 chroma_first,
                 frame.luma_end[20],
                 frame.luma_end[31],
                 overrun_edge
                 ));
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));
  if (frame.rows_expected != 1)
    report_error($sformatf("%0d rows ready before the overrun, expected 1", frame.rows_expected));
  expect_counter(EVENT_OVERRUN, 1);
  expect_counter(EVENT_FRAME_SHORT, 1);
  expect_counter(EVENT_LINE_LONG, 1);
  expect_counter(EVENT_NO_SOF_LINE, lines_after(frame, overrun_edge));
  expect_counter(EVENT_SLICE_SENT, 1);
  expect_counter(EVENT_FRAME_DONE, 1);
  expect_counter(EVENT_ROW_LATE, 0);
  if (irq !== 1'b1) report_error("irq low after the skew overrun");
  print_counters("after the skew overrun");

  frame = make_frame("resync", "texture_256x64_10", 64, 64, 10, 16, 0);
  run_and_drain(frame);
  expect_counter(EVENT_OVERRUN, 1);
  expect_counter(EVENT_SLICE_SENT, 5);
  expect_counter(EVENT_FRAME_DONE, 2);
  if (slices_checked != 5) report_error($sformatf("%0d slices checked, expected 5", slices_checked));
endtask

// COMMIT AND SHADOW WRITES ON THE LAST EDGE OF A FRAME
// The last edge is the one that takes the tlast beat completing the frame's last row. Each frame
// here is 64 x 32 with no gaps, so that beat is the last luma beat and its edge is known ahead.
function automatic bly_tb_frame bank_frame(string name, int depth, bit chroma_420, int bpp16,
                                           int base_qp, int extra_offset, int x0);
  bly_tb_frame frame = make_frame(name, "gradient_256x64_10", 64, 32, depth, x0, 0);
  frame.chroma_420 = chroma_420;
  frame.bpp16 = bpp16;
  frame.base_qp = base_qp;
  frame.slot_offset = offset_min(64) + extra_offset;
  return frame;
endfunction

function automatic longint unsigned last_edge(bly_tb_frame frame);
  return frame.sof_at + frame.line_start(frame.height - 1) + longint'(frame.width / 2 - 1);
endfunction

task automatic check_last_edge(bly_tb_frame frame, longint unsigned planned_edge);
  longint unsigned ready = frame.row_ready(frame.ctu_rows() - 1);
  if (ready != planned_edge)
    report_error($sformatf(
                 "stimulus: last row of %s ready at edge %0d, planned %0d",
                 frame.name,
                 ready,
                 planned_edge
                 ));
endtask

task automatic test_commit_last_cycle();
  bly_tb_frame bank_a = bank_frame("bank-a", 8, 1, 24, 30, 0, 0);
  bly_tb_frame bank_b = bank_frame("bank-b", 8, 0, 40, 36, 200, 16);
  bly_tb_frame reuse_b = bank_frame("reuse-b", 8, 0, 40, 36, 200, 32);
  bly_tb_frame bank_d = bank_frame("bank-d", 10, 1, 32, 40, 96, 48);
  bly_tb_frame reuse_d = bank_frame("reuse-d", 10, 1, 32, 40, 96, 64);
  bly_tb_frame bank_e = bank_frame("bank-d-rate-e", 10, 1, 20, 44, 96, 80);
  bly_tb_frame bank_g = bank_frame("bank-g", 8, 1, 36, 28, 300, 96);
  bly_tb_frame reuse_g = bank_frame("reuse-g", 8, 1, 36, 28, 300, 112);
  logic [31:0] rate_c = {17'b0, 7'd20, 2'b0, 6'd48};  // written, never committed
  logic [31:0] rate_h = {17'b0, 7'd10, 2'b0, 6'd16};  // written, never committed
  longint unsigned last;
  logic [31:0] value;
  int payload = 0;
  int budget = 0;
  int fallbacks_expected = 0;
  bly_tb_frame coded[$];

  // A SHADOW WRITE ON THE LAST EDGE WITH A COMMIT PENDING
  // Bank B is committed while A runs. The write on A's last edge changes neither A nor the
  // pending bank, so B's frame is coded without it.
  configure(bank_a);
  bank_a.sof_at = cycle + 40;
  last = last_edge(bank_a);
  fork
    launch(bank_a);
    begin
      at_cycle(bank_a.sof_at + 4 * bank_a.line_period);
      write_config(bank_b);
      commit();
      apb.check(REG_STATUS, STATUS_LEGAL | 32'h2, STATUS_LEGAL | 32'h2);
      write_at(last, REG_CFG_RATE, rate_c, 0, "shadow write on the last edge");
      read_at(last + 2, REG_CFG_RATE, rate_c, '1, "shadow register after the last edge");
      read_at(last + 4, REG_STATUS, STATUS_LEGAL | 32'h2, STATUS_LEGAL | 32'h2,
              "bank still pending after the last edge");
      read_at(last + 6, REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, '1, "CTRL with a bank pending");
    end
  join
  wait_sent(bank_a);
  check_last_edge(bank_a, last);
  coded.push_back(bank_a);
  bank_b.sof_at = cycle + 40;
  run(bank_b);
  apb.check(REG_STATUS, STATUS_LEGAL, STATUS_LEGAL | 32'h2);
  drain(4 * longint'(bank_b.slot_offset) + 4 * row_period(64));
  coded.push_back(bank_b);

  // A COMMIT ON THE LAST EDGE
  // B is reused. D is written and committed on the last edge, and the rate written at the next
  // access stays in the shadow registers. The next start of frame, exactly COMMIT_SETTLE edges
  // after the commit, takes D.
  reuse_b.sof_at = cycle + 40;
  last = last_edge(reuse_b);
  fork
    begin
      launch(reuse_b);
      wait_sent(reuse_b);
      bank_d.sof_at = last + COMMIT_SETTLE;
      launch(bank_d);
    end
    begin
      at_cycle(reuse_b.sof_at + 4 * reuse_b.line_period);
      write_config(bank_d);
      write_at(last, REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, 0, "commit on the last edge");
      write_at(last + 2, REG_CFG_RATE, bank_e.cfg_rate(), 0, "shadow write after the commit");
    end
  join
  check_last_edge(reuse_b, last);
  if (bank_d.sof_cycle != last + COMMIT_SETTLE)
    report_error($sformatf(
                 "stimulus: start of frame of %s at edge %0d, planned %0d",
                 bank_d.name,
                 bank_d.sof_cycle,
                 last + COMMIT_SETTLE
                 ));
  wait_sent(bank_d);
  apb.check(REG_STATUS, STATUS_LEGAL, STATUS_LEGAL | 32'h2);
  drain(4 * longint'(bank_d.slot_offset) + 4 * row_period(64));
  coded.push_back(reuse_b);
  coded.push_back(bank_d);

  // A COMMIT ONE EDGE AFTER THE LAST EDGE
  // D is reused. The commit on the edge after its last edge takes the shadow registers, D with
  // rate E, for the start of frame COMMIT_SETTLE edges after it.
  reuse_d.sof_at = cycle + 40;
  last = last_edge(reuse_d);
  fork
    begin
      launch(reuse_d);
      wait_sent(reuse_d);
      bank_e.sof_at = last + 1 + COMMIT_SETTLE;
      launch(bank_e);
    end
    write_at(last + 1, REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, 0, "commit after the last edge");
  join
  check_last_edge(reuse_d, last);
  wait_sent(reuse_d);
  coded.push_back(reuse_d);

  // A SHADOW WRITE ONE EDGE AFTER THE LAST EDGE WITH A COMMIT PENDING
  // G is committed while D with rate E runs. The write on the edge after its last edge leaves the
  // pending bank alone, so G's frame and the one that reuses G are coded without it.
  last = last_edge(bank_e);
  at_cycle(bank_e.sof_at + 4 * bank_e.line_period);
  write_config(bank_g);
  commit();
  write_at(last + 1, REG_CFG_RATE, rate_h, 0, "shadow write after the last edge");
  wait_sent(bank_e);
  check_last_edge(bank_e, last);
  coded.push_back(bank_e);
  bank_g.sof_at = cycle + 40;
  run(bank_g);
  drain(4 * longint'(bank_g.slot_offset) + 4 * row_period(64));
  coded.push_back(bank_g);
  run_and_drain(reuse_g);
  coded.push_back(reuse_g);
  apb.check(REG_CFG_RATE, rate_h);
  apb.check(REG_STATUS, STATUS_LEGAL, STATUS_LEGAL | 32'h1F);

  // COUNTERS AFTER EIGHT FRAMES
  foreach (coded[i]) begin
    for (int row = 0; row < coded[i].ctu_rows(); row++) begin
      payload += model_payload(coded[i], row);
      budget += coded[i].bpp16 * ctu_count(coded[i].width) * CTU_SIZE / 8;
    end
    fallbacks_expected += model_ctus(coded[i], MODEL_CTU_FALLBACK);
  end
  if (slices_checked != 16) report_error($sformatf("%0d slices checked, expected 16", slices_checked));
  expect_counter(EVENT_SLICE_SENT, 16);
  expect_counter(EVENT_FRAME_DONE, 8);
  for (int i = 0; i <= int'(EVENT_FRAME_DONE); i++)
    if (!(i inside {EVENT_ROW_LATE, EVENT_FALLBACK, EVENT_SLICE_SENT, EVENT_FRAME_DONE}))
      expect_counter(bly_tb_event_e'(i), 0);
  expect_counter(EVENT_ROW_LATE, rows_late);
  expect_counter(EVENT_FALLBACK, fallbacks_expected);
  apb.check(REG_FRAME_NUMBER, 8);
  apb.check(REG_CNT_PAYLOAD_BYTES, payload);
  apb.check(REG_CNT_BUDGET_BYTES, budget);
  apb.check(REG_LAST_SLICE, (1 << 16) | model_payload(reuse_g, 1));
  print_counters("after eight frames");

  // FILL COUNTERS WITHOUT STROBES
  apb.write(REG_CNT_PAYLOAD_BYTES, '1, 0, 4'b0000);
  apb.write(REG_CNT_BUDGET_BYTES, '1, 0, 4'b0000);
  apb.check(REG_CNT_PAYLOAD_BYTES, payload);
  apb.check(REG_CNT_BUDGET_BYTES, budget);

  // REGISTER RESET ALONE AFTER TRAFFIC
  // Every counter, the fill counters, LAST_SLICE, FRAME_NUMBER, IRQ_STATUS, IRQ_ENABLE, CTRL and
  // the shadow registers hold values other than their reset values, and a bank is pending.
  apb.write(REG_IRQ_ENABLE, EVENT_FIELDS);
  apb.write(REG_CFG_SIZE, bank_g.cfg_size() ^ 32'h0010_0000);
  apb.write(REG_CFG_FORMAT, bank_d.cfg_format());
  apb.write(REG_CFG_OFFSET, bank_g.cfg_offset());
  commit();
  apb.read(REG_IRQ_STATUS, value);
  if ((value & 32'h4400) != 32'h4400)
    report_error($sformatf("IRQ_STATUS 0x%08h before the register reset lacks sent and done", value));
  @(negedge clk);
  if (irq !== 1'b1) report_error("irq low before the register reset");
  apb.check(REG_STATUS, STATUS_LEGAL | 32'h2, STATUS_LEGAL | 32'h2);
  pulse_apb_reset();
  repeat (8) @(negedge clk);
  check_reset_values("preset_n alone after eight frames");
endtask

// TEST SELECTION
initial begin
  wait (test_started);
  if (test_name == "registers_full") begin
    test_registers_full();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "overrun") begin
    test_overrun();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "registers_edges") begin
    test_registers_edges();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "overrun_skew") begin
    test_overrun_skew();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "commit_last_cycle") begin
    test_commit_last_cycle();
    finish_test();
  end
end
