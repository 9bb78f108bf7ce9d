// Candidate lists of two CTUs: search writes one half block by block while decide reads the other.
module bly_cand_buffer
  import bly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // write side, one block per cycle, the last block completes the half
    input logic                                           search_decide_cand_valid,
    input logic             [           BLOCK_ID_W-1:0]   search_decide_cand_block,
    input bly_cand_list_t                                 search_decide_cand_list,
    input bly_chroma_mode_e [      CANDS_PER_BLOCK-1:0]   search_decide_cand_chroma,

    // read side, the half is chosen at the start of the decide slot
    input  logic                                          decide_slot_start,
    input  logic                                          decide_buffer_read,
    input  logic             [         BLOCK_ID_W-1:0]    decide_buffer_block,
    output bly_cand_list_t                                buffer_decide_list,      // one cycle later
    output bly_chroma_mode_e [    CANDS_PER_BLOCK-1:0]    buffer_decide_chroma,

    output logic write_half,
    output logic read_half
);

  localparam int HALVES = 2;
  localparam int LIST_W = $bits(bly_cand_list_t);

  // HALF SELECTION
  logic ready_half;  // last half completed by search
  logic write_last;

  assign write_last = search_decide_cand_valid &&
      search_decide_cand_block == BLOCK_ID_W'(NUM_BLOCKS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_half <= 1'b0;
      ready_half <= 1'b1;
      read_half  <= 1'b1;
    end else begin
      if (write_last) begin
        write_half <= !write_half;
        ready_half <= write_half;
      end
      if (decide_slot_start) read_half <= ready_half;
    end
  end

  // LISTS
  logic [HALVES-1:0][LIST_W-1:0] half_read_data;
  logic read_half_q;

  for (genvar half = 0; half < HALVES; half++) begin : g_half
    bly_sram_1r1w #(
        .DEPTH(NUM_BLOCKS),
        .WIDTH(LIST_W)
    ) u_lists (
        .clk          (clk),
        .rst_warn     (rst_warn),
        .read_enable  (decide_buffer_read && read_half == 1'(half)),
        .read_address (decide_buffer_block),
        .read_data    (half_read_data[half]),
        .write_enable (search_decide_cand_valid && write_half == 1'(half)),
        .write_address(search_decide_cand_block),
        .write_data   (search_decide_cand_list)
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_half_q <= 1'b0;
    end else if (decide_buffer_read) begin
      read_half_q <= read_half;
    end
  end

  assign buffer_decide_list = half_read_data[read_half_q];

  // CHROMA LISTS
  // The chroma list comes with every block write, and each half keeps the last one.
  bly_chroma_mode_e [HALVES-1:0][CANDS_PER_BLOCK-1:0] chroma_lists;

  always_ff @(posedge clk) begin
    for (int half = 0; half < HALVES; half++) begin
      if (search_decide_cand_valid && write_half == 1'(half)) begin
        chroma_lists[half] <= search_decide_cand_chroma;
      end
    end
  end

  assign buffer_decide_chroma = chroma_lists[read_half];

endmodule
