// Reference substitution and smoothing for one prediction request.
module bly_ref_gather
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           pred_gather_valid,
    input bly_pred_req_t  pred_gather_req,
    input bly_ref_t       pred_gather_ref,
    input bly_ref_avail_t pred_gather_avail,

    output logic          gather_pred_valid,
    output bly_pred_req_t gather_pred_req,
    output bly_ref_t      gather_pred_ref,       // substituted, smoothed where the mode asks
    output bly_ref_t      gather_pred_ref_plain  // substituted only, for DC, MIP and edge filters
);

  // Units are visited bottom-left to top-left, then the corner, then left to right along the top,
  // so scan position CORNER_SCAN - 1 - u is left unit u and CORNER_SCAN + 1 + u is above unit u.
  localparam int SCAN_UNITS = 2 * REF_UNITS + 1;
  localparam int CORNER_SCAN = REF_UNITS;

  function automatic logic [3:0] side_units(input logic [1:0] log2_size_m2);
    return 4'(4'd2 << log2_size_m2);
  endfunction

  // SCAN ORDER
  // first_sample and last_sample are the values visited first and last within each unit.
  logic              scan_avail  [SCAN_UNITS];
  bly_sample_t       first_sample[SCAN_UNITS];
  bly_sample_t       last_sample [SCAN_UNITS];
  logic        [3:0] used_units;

  always_comb begin
    used_units = side_units(pred_gather_req.log2_size_m2);
    for (int scan = 0; scan < SCAN_UNITS; scan++) begin
      scan_avail[scan]   = 1'b0;
      first_sample[scan] = '0;
      last_sample[scan]  = '0;
    end
    scan_avail[CORNER_SCAN]   = pred_gather_avail.corner;
    first_sample[CORNER_SCAN] = pred_gather_ref.corner;
    last_sample[CORNER_SCAN]  = pred_gather_ref.corner;
    for (int unit = 0; unit < REF_UNITS; unit++) begin
      if (4'(unit) < used_units) begin
        scan_avail[CORNER_SCAN-1-unit]   = pred_gather_avail.left[unit];
        first_sample[CORNER_SCAN-1-unit] = pred_gather_ref.left[REF_UNIT*unit+REF_UNIT-1];
        last_sample[CORNER_SCAN-1-unit]  = pred_gather_ref.left[REF_UNIT*unit];
        scan_avail[CORNER_SCAN+1+unit]   = pred_gather_avail.above[unit];
        first_sample[CORNER_SCAN+1+unit] = pred_gather_ref.above[REF_UNIT*unit];
        last_sample[CORNER_SCAN+1+unit]  = pred_gather_ref.above[REF_UNIT*unit+REF_UNIT-1];
      end
    end
  end

  // FILL VALUES
  // An unavailable unit takes the last sample of the nearest available unit before it, or the
  // first sample of the first available unit when none comes before it. Units past the block
  // size are never available, so they neither feed nor break the chain.
  bly_sample_t fill          [SCAN_UNITS];
  bly_sample_t leading;
  logic        any_available;
  bly_sample_t middle;

  always_comb begin
    leading = '0;
    any_available = 1'b0;
    for (int scan = SCAN_UNITS - 1; scan >= 0; scan--) begin
      if (scan_avail[scan]) leading = first_sample[scan];
      any_available = any_available | scan_avail[scan];
    end
    middle = bly_sample_t'(1) << (depth_bits(pred_gather_req.depth) - 4'd1);
    for (int scan = 0; scan < SCAN_UNITS; scan++) begin
      if (!any_available) fill[scan] = middle;
      else if (scan == 0) fill[scan] = leading;
      else if (scan_avail[scan-1]) fill[scan] = last_sample[scan-1];
      else fill[scan] = fill[scan-1];
    end
  end

  // SUBSTITUTION
  logic          valid_s1;
  bly_pred_req_t req_s1;
  bly_ref_t      plain_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= pred_gather_valid;
  end

  always_ff @(posedge clk) begin
    if (pred_gather_valid) begin
      req_s1 <= pred_gather_req;
      plain_s1.corner <= pred_gather_avail.corner ? pred_gather_ref.corner : fill[CORNER_SCAN];
      for (int sample = 0; sample < REF_SIDE; sample ++) begin
        logic [2:0] unit;
        unit = 3'(sample / REF_UNIT);
        plain_s1.left[sample] <= pred_gather_avail.left[unit] ? pred_gather_ref.left[sample]
                                                               : fill[CORNER_SCAN-1-int'(unit)];
        plain_s1.above[sample] <= pred_gather_avail.above[unit] ? pred_gather_ref.above[sample]
                                                                 : fill[CORNER_SCAN+1+int'(unit)];
      end
    end
  end

  // SMOOTHING DECISION
  logic [5:0] distance_hor;
  logic [5:0] distance_ver;
  logic [5:0] distance;
  logic       smooth_s1;

  always_comb begin
    distance_hor = (req_s1.mode.index > MODE_HOR) ? req_s1.mode.index - MODE_HOR
                                                 : MODE_HOR - req_s1.mode.index;
    distance_ver = (req_s1.mode.index > MODE_VER) ? req_s1.mode.index - MODE_VER
                                                 : MODE_VER - req_s1.mode.index;
    distance = (distance_hor < distance_ver) ? distance_hor : distance_ver;
    smooth_s1 = !req_s1.chroma && !req_s1.mode.mip && req_s1.mode.index != MODE_DC;
    case (req_s1.log2_size_m2)
      SIZE_8:  smooth_s1 = smooth_s1 && (distance > 6'd7);
      SIZE_16: smooth_s1 = smooth_s1 && (distance > 6'd1);
      default: smooth_s1 = 1'b0;
    endcase
  end

  // SMOOTHING
  // The last sample of each side keeps its value. Samples past 2N are never read.
  bly_ref_t smoothed_s1;

  function automatic bly_sample_t smooth3(input bly_sample_t prior, input bly_sample_t centre,
                                          input bly_sample_t later);
    logic [SAMPLE_W+1:0] sum;
    sum = (SAMPLE_W + 2)'(prior) + ((SAMPLE_W + 2)'(centre) << 1) + (SAMPLE_W + 2)'(later) +
          (SAMPLE_W + 2)'(2);
    return bly_sample_t'(sum >> 2);
  endfunction

  always_comb begin
    logic [5:0] last;
    last = 6'((6'd8 << req_s1.log2_size_m2) - 6'd1);
    smoothed_s1.corner = smooth3(plain_s1.left[0], plain_s1.corner, plain_s1.above[0]);
    for (int sample = 0; sample < REF_SIDE; sample ++) begin
      bly_sample_t left_before;
      bly_sample_t above_before;
      left_before = (sample == 0) ? plain_s1.corner : plain_s1.left[(sample+REF_SIDE-1)%REF_SIDE];
      above_before = (sample == 0) ? plain_s1.corner : plain_s1.above[(sample+REF_SIDE-1)%REF_SIDE];
      if (6'(sample) >= last) begin
        smoothed_s1.left[sample]  = plain_s1.left[sample];
        smoothed_s1.above[sample] = plain_s1.above[sample];
      end else begin
        smoothed_s1.left[sample] =
            smooth3(left_before, plain_s1.left[sample], plain_s1.left[(sample+1)%REF_SIDE]);
        smoothed_s1.above[sample] =
            smooth3(above_before, plain_s1.above[sample], plain_s1.above[(sample+1)%REF_SIDE]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gather_pred_valid <= 1'b0;
    else gather_pred_valid <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      gather_pred_req <= req_s1;
      gather_pred_ref_plain <= plain_s1;
      gather_pred_ref <= smooth_s1 ? smoothed_s1 : plain_s1;
    end
  end

endmodule
