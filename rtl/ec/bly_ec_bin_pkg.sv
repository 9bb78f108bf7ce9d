// Scan tables and binarization functions of the entropy coder.
package bly_ec_bin_pkg;

  import bly_pkg::*;
  import bly_ec_pkg::*;

  typedef struct packed {
    logic [CODE_W-1:0]        bits;    // first bin in the MSB
    logic [CODE_LENGTH_W-1:0] length;
  } code_t;

  // UP-RIGHT DIAGONAL SCAN OF A 4x4 GROUP
  localparam logic [1:0] SCAN4_X[GROUP_POSITIONS] = '{
      2'd0,
      2'd0,
      2'd1,
      2'd0,
      2'd1,
      2'd2,
      2'd0,
      2'd1,
      2'd2,
      2'd3,
      2'd1,
      2'd2,
      2'd3,
      2'd2,
      2'd3,
      2'd3
  };
  localparam logic [1:0] SCAN4_Y[GROUP_POSITIONS] = '{
      2'd0,
      2'd1,
      2'd0,
      2'd2,
      2'd1,
      2'd0,
      2'd3,
      2'd2,
      2'd1,
      2'd0,
      2'd3,
      2'd2,
      2'd1,
      2'd3,
      2'd2,
      2'd3
  };

  // LAST POSITION PREFIX
  localparam logic [2:0] PREFIX_OF[16] = '{
      3'd0,
      3'd1,
      3'd2,
      3'd3,
      3'd4,
      3'd4,
      3'd5,
      3'd5,
      3'd6,
      3'd6,
      3'd6,
      3'd6,
      3'd7,
      3'd7,
      3'd7,
      3'd7
  };
  localparam logic [3:0] PREFIX_MIN[8] = '{4'd0, 4'd1, 4'd2, 4'd3, 4'd4, 4'd6, 4'd8, 4'd12};

  // DEPENDENT QUANTIZER STATE
  function automatic logic [1:0] next_state(input logic [1:0] state, input logic parity);
    case (state)
      2'd0: return parity ? 2'd2 : 2'd0;
      2'd1: return parity ? 2'd0 : 2'd2;
      2'd2: return parity ? 2'd3 : 2'd1;
      default: return parity ? 2'd1 : 2'd3;
    endcase
  endfunction

  // Z-ORDER OF 4x4 BLOCKS
  // Each coordinate takes every other bit of the block index.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] block_x(input logic [3:0] block);
    return {block[2], block[0]};
  endfunction

  function automatic logic [1:0] block_y(input logic [3:0] block);
    return {block[3], block[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [3:0] block_at(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

  // Group g of a TU with groups x groups groups, in scan order.
  function automatic logic [3:0] group_position(input logic [1:0] log2_size_m2,
                                                input logic [3:0] group);
    case (log2_size_m2)
      2'd0: return 4'd0;
      2'd1: return {1'b0, group[0], 1'b0, group[1]};
      default: return {SCAN4_Y[group], SCAN4_X[group]};
    endcase
  endfunction

  // Nonzero flag of the 4x4 group at (x, y) of a component, zero outside the plane.
  function automatic logic group_nonzero(input bly_comp_e comp, input logic [1:0] x,
                                         input logic [1:0] y, input logic [GROUPS_LUMA-1:0] luma,
                                         input logic [GROUPS_CHROMA-1:0] cb,
                                         input logic [GROUPS_CHROMA-1:0] cr);
    case (comp)
      COMP_CB: return (x < 2'd2 && y < 2'd2) ? cb[{y[0], x[0]}] : 1'b0;
      COMP_CR: return (x < 2'd2 && y < 2'd2) ? cr[{y[0], x[0]}] : 1'b0;
      default: return luma[{y, x}];
    endcase
  endfunction

  // BYPASS CODES
  function automatic logic [4:0] msb_index(input logic [16:0] value);
    logic [4:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < 17; bit_index++) begin
      if (value[bit_index]) index = 5'(bit_index);
    end
    return index;
  endfunction

  function automatic code_t fixed_code(input logic [15:0] value, input int length);
    code_t code;
    code.bits   = CODE_W'({value, (CODE_W - 16)'(0)} << (16 - length));
    code.length = CODE_LENGTH_W'(length);
    return code;
  endfunction

  // Order-k Exp-Golomb code after an optional run of leading ones.
  function automatic code_t exp_golomb(input logic [15:0] value, input logic [2:0] order,
                                       input logic [2:0] leading_ones);
    logic  [      16:0] shifted;
    logic  [       4:0] top;
    logic  [       4:0] ones;
    logic  [CODE_W-1:0] body;
    int                 length;
    code_t              code;
    shifted = 17'(value) + (17'(1) << order);
    top = msb_index(shifted);
    ones = top - 5'(order);
    length = int'(leading_ones) + int'(ones) + 1 + int'(top);
    body = CODE_W'(shifted) & ((CODE_W'(1) << top) - CODE_W'(1));
    body = body | (((CODE_W'(1) << (int'(leading_ones) + int'(ones))) - CODE_W'(1)) << (top + 1));
    code.bits = body << (CODE_W - length);
    code.length = CODE_LENGTH_W'(length);
    return code;
  endfunction

  function automatic code_t rice_code(input logic [15:0] value, input logic [2:0] parameter_r);
    logic  [15:0] quotient;
    code_t        code;
    int           length;
    quotient = value >> parameter_r;
    if (quotient < 16'd4) begin
      length = int'(quotient) + 1 + int'(parameter_r);
      code.bits = ((((CODE_W'(1) << quotient) - CODE_W'(1)) << (parameter_r + 1)) |
                   (CODE_W'(value) & ((CODE_W'(1) << parameter_r) - CODE_W'(1)))) <<
          (CODE_W - length);
      code.length = CODE_LENGTH_W'(length);
      return code;
    end
    return exp_golomb(value - (16'd4 << parameter_r), parameter_r + 3'd1, 3'd4);
  endfunction

  function automatic logic [2:0] rice_flag_mode(input logic [6:0] sum);
    if (sum < 7'd12) return 3'd0;
    if (sum < 7'd24) return 3'd1;
    if (sum < 7'd48) return 3'd2;
    return 3'd3;
  endfunction

  function automatic logic [2:0] rice_bypass_mode(input logic [6:0] sum);
    if (sum < 7'd4) return 3'd0;
    if (sum < 7'd10) return 3'd1;
    if (sum < 7'd22) return 3'd2;
    if (sum < 7'd46) return 3'd3;
    return 3'd4;
  endfunction

  function automatic logic [2:0] partial_level(input logic [LEVEL_W-1:0] magnitude);
    if (magnitude < LEVEL_W'(4)) return 3'(magnitude);
    return 3'd4 + 3'(magnitude[0]);
  endfunction

  // MOST PROBABLE MODES
  localparam logic [5:0] MODE_VERTICAL = 6'd26;

  function automatic logic [2:0][5:0] mpm_list(input logic [5:0] left, input logic [5:0] above);
    logic [2:0][5:0] list;
    if (left == above) begin
      if (left < 6'd2) begin
        list[0] = MODE_PLANAR;
        list[1] = MODE_DC;
        list[2] = MODE_VERTICAL;
      end else begin
        list[0] = left;
        list[1] = 6'd2 + 6'((left + 6'd29) & 6'd31);
        list[2] = 6'd2 + 6'((left - 6'd1) & 6'd31);
      end
    end else begin
      list[0] = left;
      list[1] = above;
      if (left != MODE_PLANAR && above != MODE_PLANAR) list[2] = MODE_PLANAR;
      else if (left != MODE_DC && above != MODE_DC) list[2] = MODE_DC;
      else list[2] = MODE_VERTICAL;
    end
    return list;
  endfunction

endpackage
