// Input unit: stream sinks, line and frame checks, row buffer and fetch.
module bly_input
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
#(
    parameter int MAX_WIDTH = 3840
) (
    input logic clk,
    input logic rst_n,
    input logic rst_warn,
    input logic rst_warn_next,

    // LUMA STREAM
    input  logic                   s_luma_tvalid,
    output logic                   s_luma_tready,
    input  logic [2*IN_LANE_W-1:0] s_luma_tdata,
    input  logic                   s_luma_tlast,
    input  logic [            0:0] s_luma_tuser,

    // CHROMA STREAM
    input  logic                   s_chroma_tvalid,
    output logic                   s_chroma_tready,
    input  logic [2*IN_LANE_W-1:0] s_chroma_tdata,
    input  logic                   s_chroma_tlast,
    input  logic [            0:0] s_chroma_tuser,

    // FRAME CONTEXTS AND REGISTERS
    input  logic                 ctrl_core_enable,
    input  bly_frame_ctx_t [1:0] ctrl_all_frame_ctx,
    input  logic           [1:0] ctrl_input_ctx_used,
    input  bly_cfg_bank_t        reg_input_bank,
    input  logic                 reg_input_bank_valid,
    output logic                 input_ctrl_sof_numbered,
    output logic                 input_ctrl_sof_open,
    output logic                 input_ctrl_sof_ctx,
    output bly_events_t          input_ctrl_events,

    // SEQUENCER
    output logic                 input_seq_row_ready,
    output logic [CTU_ROW_W-1:0] input_seq_row,
    output logic                 input_seq_row_ctx,
    output logic                 input_seq_frame_close,
    output logic                 input_seq_frame_ctx,
    output logic [CTU_ROW_W-1:0] input_seq_frame_rows,

    // STAGES
    input  bly_slot_t    seq_fetch_slot,
    // The other slots are read by the bound checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bly_slot_t    seq_search_slot,
    input  bly_slot_t    seq_decide_slot,
    input  bly_slot_t    seq_recon_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         fetch_stage_row_valid,
    output bly_ctu_row_t fetch_stage_row
);

  localparam int CHROMA_LEAD = 4;  // cycles the chroma marker may precede the luma marker
  localparam int SLOT_W = $clog2(CHROMA_LEAD);
  localparam int WORD_W = 16 * SAMPLE_W;
  localparam int WORD_ADDR_W = $clog2(MAX_WIDTH / CTU_SIZE);
  localparam int LUMA_ADDR_W = 4 + WORD_ADDR_W;
  localparam int CHROMA_ADDR_W = 3 + WORD_ADDR_W;

  // SINK SIGNALS
  logic                           luma_port_first_accept;
  logic                           luma_valid_s1;
  logic                           luma_first_s1;
  logic                           luma_last_s1;
  logic                           luma_accept_s2;
  logic                           luma_half_s2;
  logic       [              3:0] luma_line_s2;
  // The chroma marker is taken from stage s1, not from the port.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           chroma_port_first_accept;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           chroma_valid_s1;
  logic                           chroma_first_s1;
  logic                           chroma_last_s1;
  logic                           chroma_accept_s2;
  logic                           chroma_half_s2;
  logic       [              2:0] chroma_line_s2;
  logic       [      PIXEL_W-1:0] luma_width_s2;
  bly_depth_e                     luma_depth_s2;
  logic       [      PIXEL_W-1:0] chroma_width_s2;
  bly_depth_e                     chroma_depth_s2;
  logic                           chroma_reclip_s2;
  logic                           chroma_hold_s2;
  logic       [       SLOT_W-1:0] chroma_hold_slot_s2;
  logic                           chroma_release_s2;
  logic                           chroma_release_half_s2;
  logic       [              2:0] chroma_release_line_s2;

  logic                           luma_rowbuf_write_valid;
  logic                           luma_rowbuf_write_half;
  logic       [  LUMA_ADDR_W-1:0] luma_rowbuf_write_address;
  logic       [       WORD_W-1:0] luma_rowbuf_write_data;
  logic                           luma_rowbuf_line_end;
  logic                           luma_rowbuf_line_half;
  logic       [              3:0] luma_rowbuf_line_index;
  logic       [      PIXEL_W-1:0] luma_rowbuf_line_length;
  // A luma line keeps one last sample, in the low half.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   2*SAMPLE_W-1:0] luma_rowbuf_line_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           luma_ctrl_line_short;
  logic                           luma_ctrl_line_long;
  logic                           chroma_rowbuf_write_valid;
  logic                           chroma_rowbuf_write_half;
  logic       [CHROMA_ADDR_W-1:0] chroma_rowbuf_write_address;
  logic       [       WORD_W-1:0] chroma_rowbuf_write_data;
  logic                           chroma_rowbuf_line_end;
  logic                           chroma_rowbuf_line_half;
  logic       [              2:0] chroma_rowbuf_line_index;
  logic       [      PIXEL_W-1:0] chroma_rowbuf_line_length;
  logic       [   2*SAMPLE_W-1:0] chroma_rowbuf_line_last;
  logic                           chroma_ctrl_line_short;
  logic                           chroma_ctrl_line_long;

  // LUMA SINK
  bly_line_sink #(
      .MAX_WIDTH (MAX_WIDTH),
      .CHROMA    (1'b0),
      .HELD_LINES(CHROMA_LEAD)
  ) u_luma_sink (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .rst_warn                    (rst_warn),
      .rst_warn_next               (rst_warn_next),
      .s_tvalid                    (s_luma_tvalid),
      .s_tready                    (s_luma_tready),
      .s_tdata                     (s_luma_tdata),
      .s_tlast                     (s_luma_tlast),
      .s_tuser                     (s_luma_tuser[0]),
      .port_first_accept           (luma_port_first_accept),
      .beat_valid_s1               (luma_valid_s1),
      .beat_first_s1               (luma_first_s1),
      .beat_last_s1                (luma_last_s1),
      .line_accept_s2              (luma_accept_s2),
      .line_half_s2                (luma_half_s2),
      .line_index_s2               (luma_line_s2),
      .line_width_s2               (luma_width_s2),
      .line_depth_s2               (luma_depth_s2),
      .line_reclip_s2              (1'b0),
      .line_hold_s2                (1'b0),
      .line_hold_slot_s2           ('0),
      .line_release_s2             (1'b0),
      .line_release_half_s2        (1'b0),
      .line_release_index_s2       ('0),
      .sink_rowbuf_write_valid_s3  (luma_rowbuf_write_valid),
      .sink_rowbuf_write_half_s3   (luma_rowbuf_write_half),
      .sink_rowbuf_write_address_s3(luma_rowbuf_write_address),
      .sink_rowbuf_write_data_s3   (luma_rowbuf_write_data),
      .sink_rowbuf_line_end_s3     (luma_rowbuf_line_end),
      .sink_rowbuf_line_half_s3    (luma_rowbuf_line_half),
      .sink_rowbuf_line_index_s3   (luma_rowbuf_line_index),
      .sink_rowbuf_line_length_s3  (luma_rowbuf_line_length),
      .sink_rowbuf_line_last_s3    (luma_rowbuf_line_last),
      .sink_ctrl_line_short_s3     (luma_ctrl_line_short),
      .sink_ctrl_line_long_s3      (luma_ctrl_line_long)
  );

  // CHROMA SINK
  bly_line_sink #(
      .MAX_WIDTH (MAX_WIDTH),
      .CHROMA    (1'b1),
      .HELD_LINES(CHROMA_LEAD)
  ) u_chroma_sink (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .rst_warn                    (rst_warn),
      .rst_warn_next               (rst_warn_next),
      .s_tvalid                    (s_chroma_tvalid),
      .s_tready                    (s_chroma_tready),
      .s_tdata                     (s_chroma_tdata),
      .s_tlast                     (s_chroma_tlast),
      .s_tuser                     (s_chroma_tuser[0]),
      .port_first_accept           (chroma_port_first_accept),
      .beat_valid_s1               (chroma_valid_s1),
      .beat_first_s1               (chroma_first_s1),
      .beat_last_s1                (chroma_last_s1),
      .line_accept_s2              (chroma_accept_s2),
      .line_half_s2                (chroma_half_s2),
      .line_index_s2               (chroma_line_s2),
      .line_width_s2               (chroma_width_s2),
      .line_depth_s2               (chroma_depth_s2),
      .line_reclip_s2              (chroma_reclip_s2),
      .line_hold_s2                (chroma_hold_s2),
      .line_hold_slot_s2           (chroma_hold_slot_s2),
      .line_release_s2             (chroma_release_s2),
      .line_release_half_s2        (chroma_release_half_s2),
      .line_release_index_s2       (chroma_release_line_s2),
      .sink_rowbuf_write_valid_s3  (chroma_rowbuf_write_valid),
      .sink_rowbuf_write_half_s3   (chroma_rowbuf_write_half),
      .sink_rowbuf_write_address_s3(chroma_rowbuf_write_address),
      .sink_rowbuf_write_data_s3   (chroma_rowbuf_write_data),
      .sink_rowbuf_line_end_s3     (chroma_rowbuf_line_end),
      .sink_rowbuf_line_half_s3    (chroma_rowbuf_line_half),
      .sink_rowbuf_line_index_s3   (chroma_rowbuf_line_index),
      .sink_rowbuf_line_length_s3  (chroma_rowbuf_line_length),
      .sink_rowbuf_line_last_s3    (chroma_rowbuf_line_last),
      .sink_ctrl_line_short_s3     (chroma_ctrl_line_short),
      .sink_ctrl_line_long_s3      (chroma_ctrl_line_long)
  );

  // START OF FRAME
  logic sof_grant_s1;
  logic sof_config_error_s1;
  logic sof_no_free_s1;

  bly_input_sof u_sof (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rst_warn_next          (rst_warn_next),
      .ctrl_core_enable       (ctrl_core_enable),
      .luma_port_first_accept (luma_port_first_accept),
      .ctrl_input_ctx_used    (ctrl_input_ctx_used),
      .reg_input_bank_valid   (reg_input_bank_valid),
      .input_ctrl_sof_numbered(input_ctrl_sof_numbered),
      .input_ctrl_sof_open    (input_ctrl_sof_open),
      .input_ctrl_sof_ctx     (input_ctrl_sof_ctx),
      .sof_grant_s1           (sof_grant_s1),
      .sof_config_error_s1    (sof_config_error_s1),
      .sof_no_free_s1         (sof_no_free_s1)
  );

  // FRAME TRACKING
  logic              fetch_input_release;
  logic              fetch_input_release_half;
  logic        [1:0] input_fetch_base_half;
  // Read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [1:0] input_half_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  bly_events_t       frame_events;
  bly_events_t       frame_chroma_events;

  bly_input_frame #(
      .CHROMA_LEAD(CHROMA_LEAD)
  ) u_frame (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_core_enable        (ctrl_core_enable),
      .ctrl_all_frame_ctx      (ctrl_all_frame_ctx),
      .reg_input_bank          (reg_input_bank),
      .sof_open_s1             (input_ctrl_sof_open),
      .sof_grant_s1            (sof_grant_s1),
      .sof_ctx_s1              (input_ctrl_sof_ctx),
      .sof_config_error_s1     (sof_config_error_s1),
      .sof_no_free_s1          (sof_no_free_s1),
      .luma_valid_s1           (luma_valid_s1),
      .luma_first_s1           (luma_first_s1),
      .luma_last_s1            (luma_last_s1),
      .chroma_valid_s1         (chroma_valid_s1),
      .chroma_first_s1         (chroma_first_s1),
      .chroma_last_s1          (chroma_last_s1),
      .luma_accept_s2          (luma_accept_s2),
      .luma_half_s2            (luma_half_s2),
      .luma_line_s2            (luma_line_s2),
      .chroma_accept_s2        (chroma_accept_s2),
      .chroma_half_s2          (chroma_half_s2),
      .chroma_line_s2          (chroma_line_s2),
      .luma_width_s2           (luma_width_s2),
      .luma_depth_s2           (luma_depth_s2),
      .chroma_width_s2         (chroma_width_s2),
      .chroma_depth_s2         (chroma_depth_s2),
      .chroma_reclip_s2        (chroma_reclip_s2),
      .chroma_hold_s2          (chroma_hold_s2),
      .chroma_hold_slot_s2     (chroma_hold_slot_s2),
      .chroma_release_s2       (chroma_release_s2),
      .chroma_release_half_s2  (chroma_release_half_s2),
      .chroma_release_line_s2  (chroma_release_line_s2),
      .fetch_input_release     (fetch_input_release),
      .fetch_input_release_half(fetch_input_release_half),
      .input_fetch_base_half   (input_fetch_base_half),
      .input_half_ready        (input_half_ready),
      .input_seq_row_ready     (input_seq_row_ready),
      .input_seq_row           (input_seq_row),
      .input_seq_row_ctx       (input_seq_row_ctx),
      .input_seq_frame_close   (input_seq_frame_close),
      .input_seq_frame_ctx     (input_seq_frame_ctx),
      .input_seq_frame_rows    (input_seq_frame_rows),
      .frame_events            (frame_events),
      .frame_chroma_events     (frame_chroma_events)
  );

  // EVENTS
  // Both streams can raise the same event in one cycle, while the counters take one pulse per
  // cycle. The second pulse is held in a small count and sent in a later cycle. The count
  // saturates at three, which only lines of one or two beats on both streams can reach.
  localparam int EVENT_W = $bits(bly_events_t);

  bly_events_t                    luma_side_events;
  bly_events_t                    chroma_side_events;
  logic        [EVENT_W-1:0][1:0] event_pending_q;
  logic        [EVENT_W-1:0][1:0] event_pending_n;
  logic        [EVENT_W-1:0]      event_emit;

  always_comb begin
    luma_side_events              = frame_events;
    luma_side_events.line_short   = luma_ctrl_line_short;
    luma_side_events.line_long    = luma_ctrl_line_long;
    chroma_side_events            = frame_chroma_events;
    chroma_side_events.line_short = chroma_ctrl_line_short;
    chroma_side_events.line_long  = chroma_ctrl_line_long;
    for (int index = 0; index < EVENT_W; index++) begin
      logic [2:0] total;
      total = {1'b0, event_pending_q[index]} + {2'b0, luma_side_events[index]} +
              {2'b0, chroma_side_events[index]};
      event_emit[index] = (total != 3'd0);
      total = total - {2'b0, event_emit[index]};
      event_pending_n[index] = (total > 3'd3) ? 2'd3 : total[1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) event_pending_q <= '0;
    else event_pending_q <= event_pending_n;
  end

  assign input_ctrl_events = event_emit;

  // ROW BUFFER
  logic                     fetch_rowbuf_read_half;
  logic                     fetch_rowbuf_luma_read;
  logic [  LUMA_ADDR_W-1:0] fetch_rowbuf_luma_address;
  logic                     fetch_rowbuf_chroma_read;
  logic [CHROMA_ADDR_W-1:0] fetch_rowbuf_chroma_address;
  logic [       WORD_W-1:0] rowbuf_fetch_luma_data;
  logic [       WORD_W-1:0] rowbuf_fetch_chroma_data;
  logic [      PIXEL_W-1:0] rowbuf_fetch_luma_length;
  logic [     SAMPLE_W-1:0] rowbuf_fetch_luma_last;
  logic [      PIXEL_W-1:0] rowbuf_fetch_chroma_length;
  logic [   2*SAMPLE_W-1:0] rowbuf_fetch_chroma_last;

  bly_row_buffer #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_row_buffer (
      .clk                        (clk),
      .rst_warn                   (rst_warn),
      .luma_rowbuf_write_valid    (luma_rowbuf_write_valid),
      .luma_rowbuf_write_half     (luma_rowbuf_write_half),
      .luma_rowbuf_write_address  (luma_rowbuf_write_address),
      .luma_rowbuf_write_data     (luma_rowbuf_write_data),
      .luma_rowbuf_line_end       (luma_rowbuf_line_end),
      .luma_rowbuf_line_half      (luma_rowbuf_line_half),
      .luma_rowbuf_line_index     (luma_rowbuf_line_index),
      .luma_rowbuf_line_length    (luma_rowbuf_line_length),
      .luma_rowbuf_line_last      (luma_rowbuf_line_last[SAMPLE_W-1:0]),
      .chroma_rowbuf_write_valid  (chroma_rowbuf_write_valid),
      .chroma_rowbuf_write_half   (chroma_rowbuf_write_half),
      .chroma_rowbuf_write_address(chroma_rowbuf_write_address),
      .chroma_rowbuf_write_data   (chroma_rowbuf_write_data),
      .chroma_rowbuf_line_end     (chroma_rowbuf_line_end),
      .chroma_rowbuf_line_half    (chroma_rowbuf_line_half),
      .chroma_rowbuf_line_index   (chroma_rowbuf_line_index),
      .chroma_rowbuf_line_length  (chroma_rowbuf_line_length),
      .chroma_rowbuf_line_last    (chroma_rowbuf_line_last),
      .fetch_rowbuf_read_half     (fetch_rowbuf_read_half),
      .fetch_rowbuf_luma_read     (fetch_rowbuf_luma_read),
      .fetch_rowbuf_luma_address  (fetch_rowbuf_luma_address),
      .fetch_rowbuf_chroma_read   (fetch_rowbuf_chroma_read),
      .fetch_rowbuf_chroma_address(fetch_rowbuf_chroma_address),
      .rowbuf_fetch_luma_data     (rowbuf_fetch_luma_data),
      .rowbuf_fetch_chroma_data   (rowbuf_fetch_chroma_data),
      .rowbuf_fetch_luma_length   (rowbuf_fetch_luma_length),
      .rowbuf_fetch_luma_last     (rowbuf_fetch_luma_last),
      .rowbuf_fetch_chroma_length (rowbuf_fetch_chroma_length),
      .rowbuf_fetch_chroma_last   (rowbuf_fetch_chroma_last)
  );

  // FETCH
  bly_fetch #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_fetch (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_fetch_slot             (seq_fetch_slot),
      .ctrl_all_frame_ctx         (ctrl_all_frame_ctx),
      .input_fetch_base_half      (input_fetch_base_half),
      .fetch_rowbuf_read_half     (fetch_rowbuf_read_half),
      .fetch_rowbuf_luma_read     (fetch_rowbuf_luma_read),
      .fetch_rowbuf_luma_address  (fetch_rowbuf_luma_address),
      .fetch_rowbuf_chroma_read   (fetch_rowbuf_chroma_read),
      .fetch_rowbuf_chroma_address(fetch_rowbuf_chroma_address),
      .rowbuf_fetch_luma_data     (rowbuf_fetch_luma_data),
      .rowbuf_fetch_chroma_data   (rowbuf_fetch_chroma_data),
      .rowbuf_fetch_luma_length   (rowbuf_fetch_luma_length),
      .rowbuf_fetch_luma_last     (rowbuf_fetch_luma_last),
      .rowbuf_fetch_chroma_length (rowbuf_fetch_chroma_length),
      .rowbuf_fetch_chroma_last   (rowbuf_fetch_chroma_last),
      .fetch_input_release        (fetch_input_release),
      .fetch_input_release_half   (fetch_input_release_half),
      .fetch_stage_row_valid      (fetch_stage_row_valid),
      .fetch_stage_row            (fetch_stage_row)
  );

endmodule
