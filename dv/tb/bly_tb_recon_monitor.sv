module bly_tb_recon_monitor
  import bly_pkg::*;
  import bly_tb_pkg::*;
(
    input logic                                 clk,
    input logic                                 valid,
    input bly_token_t                           token,
    input logic                                 fallback,
    input bly_sample_t [  CTU_LUMA_SAMPLES-1:0] luma,
    input bly_sample_t [CTU_CHROMA_SAMPLES-1:0] cb,
    input bly_sample_t [CTU_CHROMA_SAMPLES-1:0] cr
);

  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (valid) begin
      automatic bly_tb_ctu ctu = new();
      ctu.cycle = cycle;
      ctu.token = token;
      ctu.fallback = fallback;
      foreach (ctu.luma[i]) ctu.luma[i] = luma[i];
      foreach (ctu.cb[i]) ctu.cb[i] = cb[i];
      foreach (ctu.cr[i]) ctu.cr[i] = cr[i];
      observed_ctus.push_back(ctu);
    end
  end

endmodule
