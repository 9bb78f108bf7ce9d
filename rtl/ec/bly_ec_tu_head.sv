// TU head of the binarizer: cbf, MTS index and last position prefixes as one bin list.
module bly_ec_tu_head
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_bin_pkg::*;
  import bly_ec_tables_pkg::*;
(
    input bly_comp_e tu_comp,
    input logic [1:0] tu_size,  // log2 size less 2
    input logic tu_cbf,
    input logic [3:0] tu_last_x,
    input logic [3:0] tu_last_y,
    input bly_mts_t tu_mts,
    input logic frame_mts_en,
    input logic [4:0] sequencer_head_index,
    output logic [4:0] head_sequencer_left,
    output logic [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] head_sequencer_ctx_id,
    output logic [UNIT_CTX_BINS-1:0] head_sequencer_ctx_bin,
    output logic head_sequencer_suffix_valid,
    output code_t head_sequencer_suffix
);

  logic                tu_chroma;
  logic [         2:0] prefix_max;
  logic [CTX_ID_W-1:0] prefix_offset;
  logic                prefix_shift;

  assign tu_chroma = (tu_comp != COMP_Y);

  always_comb begin
    prefix_max = (tu_size == 2'd0) ? 3'd3 : (tu_size == 2'd1) ? 3'd5 : 3'd7;
    prefix_offset = tu_chroma ? CTX_ID_W'(10) : (tu_size == 2'd0) ? CTX_ID_W'(0) :
        (tu_size == 2'd1) ? CTX_ID_W'(3) : CTX_ID_W'(6);
    prefix_shift = (tu_size != 2'd0);
  end

  // LIST LENGTH
  logic [2:0] prefix_x;
  logic [2:0] prefix_y;
  logic [2:0] mts_bins;
  logic [2:0] prefix_x_bins;
  logic [2:0] prefix_y_bins;
  logic [4:0] head_total;

  function automatic logic [2:0] unary_bins(input logic [2:0] value, input logic [2:0] maximum);
    return (value < maximum) ? value + 3'd1 : maximum;
  endfunction

  always_comb begin
    prefix_x      = PREFIX_OF[tu_last_x];
    prefix_y      = PREFIX_OF[tu_last_y];
    mts_bins      = (tu_cbf && !tu_chroma && frame_mts_en) ? unary_bins(tu_mts, 3'd4) : 3'd0;
    prefix_x_bins = tu_cbf ? unary_bins(prefix_x, prefix_max) : 3'd0;
    prefix_y_bins = tu_cbf ? unary_bins(prefix_y, prefix_max) : 3'd0;
    head_total    = 5'd1 + 5'(mts_bins) + 5'(prefix_x_bins) + 5'(prefix_y_bins);
  end

  assign head_sequencer_left = head_total - sequencer_head_index;

  // BINS
  function automatic void head_bin(input logic [4:0] index, output logic [CTX_ID_W-1:0] id,
                                   output logic bin);
    logic [4:0] rest;
    rest = index - 5'd1;
    if (index == '0) begin
      id  = tu_chroma ? CTX_ID_W'(CTX_CBF_CHROMA) + CTX_ID_W'(tu_comp == COMP_CR) :
          CTX_ID_W'(CTX_CBF_LUMA) + CTX_ID_W'(tu_size);
      bin = tu_cbf;
    end else if (rest < 5'(mts_bins)) begin
      id  = CTX_ID_W'(CTX_MTS) + CTX_ID_W'(rest);
      bin = (rest < 5'(tu_mts));
    end else if (rest - 5'(mts_bins) < 5'(prefix_x_bins)) begin
      rest = rest - 5'(mts_bins);
      id   = CTX_ID_W'(CTX_LAST_X) + prefix_offset + CTX_ID_W'(prefix_shift ? {1'b0, rest[4:1]} : rest);
      bin = (rest < 5'(prefix_x));
    end else begin
      rest = rest - 5'(mts_bins) - 5'(prefix_x_bins);
      id   = CTX_ID_W'(CTX_LAST_Y) + prefix_offset + CTX_ID_W'(prefix_shift ? {1'b0, rest[4:1]} : rest);
      bin = (rest < 5'(prefix_y));
    end
  endfunction

  always_comb begin
    for (int bin = 0; bin < UNIT_CTX_BINS; bin++) begin
      head_bin(sequencer_head_index + 5'(bin), head_sequencer_ctx_id[bin],
               head_sequencer_ctx_bin[bin]);
    end
  end

  // LAST POSITION SUFFIX
  // Both suffixes go out as one code with the first unit of the list.
  always_comb begin
    int         length_x;
    int         length_y;
    int         suffix_length;
    logic [3:0] suffix_bits;
    length_x = (prefix_x > 3'd3) ? int'(prefix_x[2:1]) - 1 : 0;
    length_y = (prefix_y > 3'd3) ? int'(prefix_y[2:1]) - 1 : 0;
    suffix_length = length_x + length_y;
    suffix_bits = 4'(((tu_last_x - PREFIX_MIN[prefix_x]) << length_y) |
                     (tu_last_y - PREFIX_MIN[prefix_y]));
    head_sequencer_suffix_valid = tu_cbf && (sequencer_head_index == '0) && (suffix_length != 0);
    head_sequencer_suffix = fixed_code(16'(suffix_bits), suffix_length);
  end

endmodule
