// MIP IN THE SEARCH
// The target CUs of these frames are the exact MIP prediction of one mode from the original
// references that search sees, so that mode costs only its mode bits and leads its block's list.
// Every other CU is noise. Rows are coded with no row above, as the targets assume, and the
// model's decisions must contain the MIP CUs that the stimulus forces.

import "DPI-C" function int bly_tb_image_mip(
  input int width,
  input int height,
  input int depth,
  input int layout,
  input int seed
);

localparam int MODEL_CTU_MIP_BLOCKS = 17;  // bit b: a MIP CU at block number b

localparam int MIP_LAYOUT_KINDS = 0;  // every size plain and transposed in each CTU row pair
localparam int MIP_LAYOUT_BLOCKS = 1;  // a MIP CU at every block number
localparam int MIP_KINDS_ALL = 'h3F;
localparam int MIP_BLOCKS_ALL = 'h1F_FFFF;
localparam int MIP_BLOCKS_LEFT_EDGE = 'h15_0505;  // CUs with x = 0: blocks 0, 2, 8, 10, 16, 18, 20

function automatic bly_tb_frame mip_target_frame(string name, int layout, int width, int depth,
                                                 bit chroma_420);
  bly_tb_frame frame = new(name, bly_tb_image_mip(width, 32, depth, layout, seed), width, 32);
  frame.depth = depth;
  frame.chroma_420 = chroma_420;
  frame.inter_row_en = 0;
  frame.mip_en = 1;
  frame.mts_en = 0;
  frame.dq_en = (depth / 2 + int'(!chroma_420)) % 2 == 1;
  frame.bpp16 = BPP16_MAX;
  frame.base_qp = 32 + 6 * (depth - 8);
  return frame;
endfunction

function automatic string mip_kind_names(int kinds);
  string sizes[] = '{"4x4", "8x8", "16x16"};
  string names = "";
  for (int kind = 0; kind < 6; kind++)
    if (kinds[kind])
      names = {names, names == "" ? "" : ", ", sizes[kind/2], kind % 2 != 0 ? " transposed" : " plain"};
  return names == "" ? "none" : names;
endfunction

function automatic int mip_edge_blocks(bly_tb_frame frame);
  if (frame.encoding < 0) return 0;
  return bly_tb_model_ctu(frame.encoding, 0, 0, MODEL_CTU_MIP_BLOCKS) & MIP_BLOCKS_LEFT_EDGE;
endfunction

// The cover points of the test plan read these lines from the logs of passing tests.
function automatic void cover_mip(bly_tb_frame frame);
  int kinds = model_mask(frame, MODEL_CTU_MIP_KINDS);
  string sizes[] = '{"4x4", "8x8", "16x16"};
  foreach (sizes[size]) begin
    if (kinds[2*size]) $display("BLY_TB cover MIP %s plain", sizes[size]);
    if (kinds[2*size+1]) $display("BLY_TB cover MIP %s transposed", sizes[size]);
  end
  if (mip_edge_blocks(frame) != 0)
    $display("BLY_TB cover MIP CU at the left picture edge with no neighbours");
endfunction

// One frame of 64x32 at each depth and format. Column 0 holds 4x4 and 8x8 targets at the left
// picture edge, column 1 a 16x16 target, columns 2 and 3 8x8 and 4x4 targets, and the second
// row swaps plain and transposed.
task automatic test_search_mip();
  int depths[] = '{8, 10, 12};
  foreach (depths[i])
    for (int format = 0; format < 2; format++) begin
      bly_tb_frame frame = mip_target_frame(
          $sformatf("search-mip-%0d-%s", depths[i], format != 0 ? "400" : "420"), MIP_LAYOUT_KINDS,
          64, depths[i], format == 0);
      int kinds;
      configure(frame);
      run_and_drain(frame);
      cover_mip(frame);
      kinds = model_mask(frame, MODEL_CTU_MIP_KINDS);
      if (kinds != MIP_KINDS_ALL)
        report_error($sformatf("stimulus: MIP CUs of %s: %s in the model's decisions", frame.name,
                               mip_kind_names(kinds)));
      if (mip_edge_blocks(frame) == 0)
        report_error($sformatf(
                     "stimulus: no MIP CU at the left picture edge of CTU (0, 0) of %s in the model's decisions",
                     frame.name));
    end
endtask

// SEARCH SCHEDULE WITH MIP
// Search hands decide one block's list per cycle, block b at count CAND_WRITE_COUNT + b. With
// MIP on, a MIP result that misses the merge of its block leaves the block's first candidate
// wrong, and decide codes that candidate, so a MIP CU at every block number makes a late result
// show in the slices. The list contents themselves cannot be read here.
bit list_watch = 0;
int list_next_block = 0;
int list_slots = 0;
int list_errors = 0;

always @(posedge clk) begin
  if (list_watch && dut.core_rst_n) begin
    automatic int count = int'(dut.seq_search_slot.count);
    if (dut.seq_search_slot.start) list_next_block = 0;
    if (dut.search_decide_cand_valid) begin
      automatic int block = int'(dut.search_decide_cand_block);
      if (!dut.seq_search_slot.busy || block != list_next_block ||
          count != CAND_WRITE_COUNT + block) begin
        list_errors++;
        report_error($sformatf(
                     "search list of block %0d written at count %0d (busy %0b), expected block %0d at count %0d",
                     block, count, dut.seq_search_slot.busy, list_next_block,
                     CAND_WRITE_COUNT + list_next_block));
      end
      list_next_block++;
      if (block == 20) list_slots++;
    end
    if (dut.seq_search_slot.busy && count == CAND_WRITE_COUNT + 21 && list_next_block != 21) begin
      list_errors++;
      report_error($sformatf("search slot of CTU (%0d, %0d) wrote %0d of 21 lists by count %0d",
                             dut.seq_search_slot.token.col, dut.seq_search_slot.token.row,
                             list_next_block, count));
    end
  end
end

// One 12-bit 4:2:0 and one 8-bit 4:0:0 frame of 128x32 whose CTUs hold 4x4, 8x8 and 16x16
// targets in turn, so that the model codes a MIP CU at each of the 21 block numbers.
task automatic test_search_mip_schedule();
  int blocks = 0;
  list_watch = 1;
  for (int format = 0; format < 2; format++) begin
    int depth = format != 0 ? 8 : 12;
    bly_tb_frame frame = mip_target_frame(
        $sformatf("search-mip-schedule-%0d-%s", depth, format != 0 ? "400" : "420"),
        MIP_LAYOUT_BLOCKS, 128, depth, format == 0);
    configure(frame);
    run_and_drain(frame);
    cover_mip(frame);
    blocks |= model_mask(frame, MODEL_CTU_MIP_BLOCKS);
  end
  list_watch = 0;
  if (blocks != MIP_BLOCKS_ALL)
    report_error($sformatf("stimulus: MIP CUs at blocks %021b in the model's decisions, not all 21",
                           blocks));
  if (list_slots == 0) report_error("no search slot wrote its lists");
  $display("BLY_TB MEASURE search lists: %0d slots with all 21 lists, %0d writes off their count",
           list_slots, list_errors);
endtask

initial begin
  wait (test_started);
  if (test_name == "search_mip") begin
    test_search_mip();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "search_mip_schedule") begin
    test_search_mip_schedule();
    finish_test();
  end
end
