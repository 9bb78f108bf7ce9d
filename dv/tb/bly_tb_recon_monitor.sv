// Rebuilds each committed CTU from the reconstruction writes inside the reconstruct stage.
module bly_tb_recon_monitor
  import bly_pkg::*;
  import bly_recon_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  bly_slot_t                              slot,
    input  bly_commit_t                            commit,
    input  logic                                   luma_valid,
    input  bly_recon_tu_t                          luma_tu,
    input  beat_index_t                            luma_beat,
    input  beat_samples_t                          luma_samples,
    input  logic                                   chroma_valid,
    input  bly_recon_tu_t                          chroma_tu,
    input  beat_index_t                            chroma_beat,
    input  beat_samples_t                          chroma_samples,
    input  bly_sample_t   [  FALLBACK_OFFSETS-1:0] flat,
    output logic                                   obs_valid,
    output bly_token_t                             obs_token,
    output logic                                   obs_fallback,
    output bly_sample_t   [  CTU_LUMA_SAMPLES-1:0] obs_luma,
    output bly_sample_t   [CTU_CHROMA_SAMPLES-1:0] obs_cb,
    output bly_sample_t   [CTU_CHROMA_SAMPLES-1:0] obs_cr
);

  localparam int CB_BLOCK = 4;
  localparam int CR_BLOCK = 5;

  // NORMAL RECONSTRUCTION
  // Every rebuilt beat is placed where the TU puts it, so the arrays hold the CTU once its lanes
  // are done.
  bly_sample_t luma[  CTU_LUMA_SAMPLES];
  bly_sample_t cb  [CTU_CHROMA_SAMPLES];
  bly_sample_t cr  [CTU_CHROMA_SAMPLES];

  always @(posedge clk) begin
    if (luma_valid) begin
      for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
        int x;
        int y;
        x = int'(luma_tu.x0) + int'(beat_column(luma_tu.log2_size_m2, lane));
        y = int'(luma_tu.y0) + int'(beat_row(luma_tu.log2_size_m2, luma_beat, lane));
        luma[y*CTU_SIZE+x] = luma_samples[lane];
      end
    end
    if (chroma_valid) begin
      for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
        int index;
        index = int'(chroma_beat[1:0]) * BEAT_SAMPLES + lane;
        if (chroma_tu.comp == COMP_CR) cr[index] = chroma_samples[lane];
        else cb[index] = chroma_samples[lane];
      end
    end
  end

  // COMMITTED CTU
  // The commit decision at COMMIT_COUNT picks the normal or the flat reconstruction, shown one
  // cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_valid <= 1'b0;
    end else begin
      obs_valid <= slot.busy && (slot.count == SLOT_COUNT_W'(COMMIT_COUNT));
      if (slot.busy && (slot.count == SLOT_COUNT_W'(COMMIT_COUNT))) begin
        obs_token    <= slot.token;
        obs_fallback <= commit.fallback;
        for (int i = 0; i < CTU_LUMA_SAMPLES; i++) begin
          int block;
          block = 2 * ((i / CTU_SIZE) / CTU_CHROMA_SIZE) + (i % CTU_SIZE) / CTU_CHROMA_SIZE;
          obs_luma[i] <= commit.fallback ? flat[block] : luma[i];
        end
        for (int i = 0; i < CTU_CHROMA_SAMPLES; i++) begin
          obs_cb[i] <= commit.fallback ? flat[CB_BLOCK] : cb[i];
          obs_cr[i] <= commit.fallback ? flat[CR_BLOCK] : cr[i];
        end
      end
    end
  end

endmodule
