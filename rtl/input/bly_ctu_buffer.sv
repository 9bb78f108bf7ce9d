// Four-entry CTU buffer in flops, written by fetch and read by the stages named in the tokens.
module bly_ctu_buffer
  import bly_pkg::*;
(
    input logic clk,

    // FETCH WRITE
    input logic                              fetch_ctubuf_luma_valid,
    input logic        [                1:0] fetch_ctubuf_luma_entry,
    input logic        [                3:0] fetch_ctubuf_luma_line,
    input bly_sample_t [       CTU_SIZE-1:0] fetch_ctubuf_luma,
    input bly_sample_t                       fetch_ctubuf_luma_left,
    input logic                              fetch_ctubuf_chroma_valid,
    input logic        [                1:0] fetch_ctubuf_chroma_entry,
    input logic        [                2:0] fetch_ctubuf_chroma_line,
    input bly_sample_t [CTU_CHROMA_SIZE-1:0] fetch_ctubuf_cb,
    input bly_sample_t [CTU_CHROMA_SIZE-1:0] fetch_ctubuf_cr,
    input bly_sample_t                       fetch_ctubuf_cb_left,
    input bly_sample_t                       fetch_ctubuf_cr_left,

    // STAGE READS
    // Only the entry index of each token is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bly_slot_t        seq_search_slot,
    input  bly_slot_t        seq_decide_slot,
    input  bly_slot_t        seq_recon_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output bly_ctu_samples_t ctubuf_search_entry,
    output bly_ctu_samples_t ctubuf_decide_entry,
    output bly_ctu_samples_t ctubuf_recon_entry
);

  bly_ctu_samples_t [CTU_BUF_ENTRIES-1:0] entry_q;

  // LINE WRITES
  for (genvar entry = 0; entry < CTU_BUF_ENTRIES; entry++) begin : g_entry
    for (genvar line = 0; line < CTU_SIZE; line++) begin : g_luma_line
      always_ff @(posedge clk) begin
        if (fetch_ctubuf_luma_valid && fetch_ctubuf_luma_entry == 2'(entry) &&
            fetch_ctubuf_luma_line == 4'(line)) begin
          entry_q[entry].luma[line*CTU_SIZE+:CTU_SIZE] <= fetch_ctubuf_luma;
          entry_q[entry].left_luma[line]               <= fetch_ctubuf_luma_left;
        end
      end
    end
    for (genvar line = 0; line < CTU_CHROMA_SIZE; line++) begin : g_chroma_line
      always_ff @(posedge clk) begin
        if (fetch_ctubuf_chroma_valid && fetch_ctubuf_chroma_entry == 2'(entry) &&
            fetch_ctubuf_chroma_line == 3'(line)) begin
          entry_q[entry].cb[line*CTU_CHROMA_SIZE+:CTU_CHROMA_SIZE] <= fetch_ctubuf_cb;
          entry_q[entry].cr[line*CTU_CHROMA_SIZE+:CTU_CHROMA_SIZE] <= fetch_ctubuf_cr;
          entry_q[entry].left_cb[line]                             <= fetch_ctubuf_cb_left;
          entry_q[entry].left_cr[line]                             <= fetch_ctubuf_cr_left;
        end
      end
    end
  end

  // READ SELECT
  assign ctubuf_search_entry = entry_q[seq_search_slot.token.ctu_buf];
  assign ctubuf_decide_entry = entry_q[seq_decide_slot.token.ctu_buf];
  assign ctubuf_recon_entry  = entry_q[seq_recon_slot.token.ctu_buf];

endmodule
