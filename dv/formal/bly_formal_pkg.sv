// Expected values shared by the proofs and their simulation runs.
package bly_formal_pkg;
  import bly_pkg::*;
  import bly_ctrl_pkg::*;

  // OPENED FRAME CONTEXT ENTRY
  function automatic bly_frame_ctx_t expected_entry(input bly_cfg_bank_t bank,
                                                    input logic [FRAME_NUMBER_W-1:0] number,
                                                    input logic [TIME_W-1:0] capture_time);
    bly_frame_ctx_t entry;
    entry              = '0;
    entry.width        = bank.width;
    entry.height       = bank.height;
    entry.ctu_cols     = CTU_COL_W'(((PIXEL_W + 1)'(bank.width) + 13'd15) >> 4);
    entry.ctu_rows     = CTU_ROW_W'(((PIXEL_W + 1)'(bank.height) + 13'd15) >> 4);
    entry.depth        = bank.depth;
    entry.chroma_420   = bank.chroma_420;
    entry.bpp16        = bank.bpp16;
    entry.slot_offset  = bank.slot_offset;
    entry.mip_en       = bank.mip_en;
    entry.mts_en       = bank.mts_en;
    entry.dq_en        = bank.dq_en;
    entry.inter_row_en = bank.inter_row_en;
    entry.base_qp      = bank.base_qp;
    entry.frame_number = number;
    entry.capture_time = capture_time;
    return entry;
  endfunction

endpackage
