// Queue that turns level beats of one lane into coefficient buffer rows.
module bly_recon_level_rows
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           lane_rows_valid,
    input  logic                                           lane_rows_last,
    input  bly_recon_tu_t                                  lane_rows_tu,
    input  beat_index_t                                    lane_rows_beat,
    input  logic signed    [BEAT_SAMPLES-1:0][LEVEL_W-1:0] lane_rows_level,
    input  logic                                           top_rows_ready,
    output logic                                           rows_top_valid,
    output bly_level_row_t                                 rows_top_row,
    output logic                                           rows_top_tu_valid,
    output bly_tu_desc_t                                   rows_top_tu,
    output logic                                           rows_overflow
);

  localparam int POINTER_W = $clog2(DEPTH);

  typedef struct packed {
    logic                                        last;
    bly_recon_tu_t                               tu;
    beat_index_t                                 beat;
    logic signed [BEAT_SAMPLES-1:0][LEVEL_W-1:0] level;
  } entry_t;

  // BEAT QUEUE
  entry_t [    DEPTH-1:0] entries;
  logic   [POINTER_W-1:0] write_pointer;
  logic   [POINTER_W-1:0] read_pointer;
  logic   [  POINTER_W:0] fill;
  logic   [          1:0] row_in_beat;
  logic                   pop_row;
  logic                   pop_beat;
  logic                   beat_done;
  entry_t                 head;

  assign head      = entries[read_pointer];
  assign pop_row   = rows_top_valid && top_rows_ready;
  assign beat_done = (row_in_beat == 2'((BEAT_SAMPLES >> (head.tu.log2_size_m2 + 2)) - 1));
  assign pop_beat  = pop_row && beat_done;

  always_ff @(posedge clk) begin
    if (lane_rows_valid) begin
      entries[write_pointer] <= '{
          last: lane_rows_last,
          tu: lane_rows_tu,
          beat: lane_rows_beat,
          level: lane_rows_level
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      fill          <= '0;
      row_in_beat   <= '0;
    end else begin
      if (lane_rows_valid) write_pointer <= write_pointer + 1'b1;
      if (pop_beat) read_pointer <= read_pointer + 1'b1;
      fill <= fill + (POINTER_W + 1)'(lane_rows_valid) - (POINTER_W + 1)'(pop_beat);
      if (pop_beat) row_in_beat <= '0;
      else if (pop_row) row_in_beat <= row_in_beat + 1'b1;
    end
  end

  assign rows_overflow = lane_rows_valid && (fill == (POINTER_W + 1)'(DEPTH)) && !pop_beat;

  // ROW OF THE HEAD BEAT
  logic [3:0] row_in_tu;

  assign rows_top_valid = (fill != '0);
  assign row_in_tu      = beat_row(head.tu.log2_size_m2, head.beat, 0) + 4'(row_in_beat);

  // A beat holds four rows of a 4x4 TU, two of an 8x8 TU or one of a 16x16 TU, so the row is
  // picked by a case on the size rather than an index scaled by it.
  always_comb begin
    rows_top_row              = '0;
    rows_top_row.comp         = head.tu.comp;
    rows_top_row.y            = head.tu.y0 + row_in_tu;
    rows_top_row.x0           = head.tu.x0;
    rows_top_row.log2_size_m2 = head.tu.log2_size_m2;
    case (head.tu.log2_size_m2)
      SIZE_4: begin
        for (int u = 0; u < 4; u++) begin
          rows_top_row.level[u] = head.level[{row_in_beat, 2'(u)}];
        end
      end
      SIZE_8: begin
        for (int u = 0; u < 8; u++) begin
          rows_top_row.level[u] = head.level[{row_in_beat[0], 3'(u)}];
        end
      end
      default: begin
        for (int u = 0; u < CTU_SIZE; u++) begin
          rows_top_row.level[u] = head.level[u];
        end
      end
    endcase
  end

  // TU NOTICE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_top_tu_valid <= 1'b0;
    end else begin
      rows_top_tu_valid <= pop_beat && head.last;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_beat && head.last) begin
      rows_top_tu <= '{
          comp: head.tu.comp,
          x0: head.tu.x0,
          y0: head.tu.y0,
          log2_size_m2: head.tu.log2_size_m2,
          mts: head.tu.mts
      };
    end
  end

endmodule
