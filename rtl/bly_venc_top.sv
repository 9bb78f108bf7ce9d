// Intra video encoder: stream inputs, five-stage CTU pipeline, slot scheduler and registers.
module bly_venc_top
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
#(
    parameter int MAX_WIDTH = MAX_WIDTH_LIMIT
) (
    input logic clk,
    input logic rst_n,
    input logic preset_n,

    input  logic                   s_luma_tvalid,
    output logic                   s_luma_tready,
    input  logic [2*IN_LANE_W-1:0] s_luma_tdata,
    input  logic [            0:0] s_luma_tuser,
    input  logic                   s_luma_tlast,

    input  logic                   s_chroma_tvalid,
    output logic                   s_chroma_tready,
    input  logic [2*IN_LANE_W-1:0] s_chroma_tdata,
    input  logic [            0:0] s_chroma_tuser,
    input  logic                   s_chroma_tlast,

    input logic [TIME_W-1:0] time_ns,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic                    m_slice_tvalid,
    input  logic                    m_slice_tready,
    output logic [SLICE_BEAT_W-1:0] m_slice_tdata,
    output logic                    m_slice_tlast,
    output logic [             1:0] m_slice_tuser,

    output logic irq
);

  // RESETS
  logic core_rst_n;
  logic core_rst_warn;
  logic core_rst_gate;
  logic core_rst_warn_next;
  logic core_rst_gate_next;
  logic apb_rst_n;
  logic apb_rst_warn;
  logic apb_rst_gate;
  logic apb_rst_warn_next;
  logic apb_rst_gate_next;

  bly_reset_sync u_core_reset_sync (
      .clk          (clk),
      .rst_n_in     (rst_n),
      .rst_n_out    (core_rst_n),
      .rst_warn     (core_rst_warn),
      .rst_gate     (core_rst_gate),
      .rst_warn_next(core_rst_warn_next),
      .rst_gate_next(core_rst_gate_next)
  );

  bly_reset_sync u_apb_reset_sync (
      .clk          (clk),
      .rst_n_in     (preset_n),
      .rst_n_out    (apb_rst_n),
      .rst_warn     (apb_rst_warn),
      .rst_gate     (apb_rst_gate),
      .rst_warn_next(apb_rst_warn_next),
      .rst_gate_next(apb_rst_gate_next)
  );

  // REGISTERS AND FRAME CONTEXTS
  logic                                 ctrl_core_enable;
  bly_cfg_bank_t                        reg_ctx_bank;
  logic                                 reg_ctx_bank_valid;
  logic           [ FRAME_NUMBER_W-1:0] reg_ctx_frame_number;
  logic           [                1:0] ctx_reg_used;
  bly_frame_ctx_t [                1:0] ctrl_all_frame_ctx;
  logic           [                1:0] ctrl_seq_ctx_open;
  logic           [                1:0] seq_ctrl_ctx_release;
  logic                                 core_ctrl_busy;

  logic                                 input_ctrl_sof_numbered;
  logic                                 input_ctrl_sof_open;
  logic                                 input_ctrl_sof_ctx;
  logic           [                1:0] ctrl_input_ctx_used;

  logic                                 ctrl_mip_wr_prepare;
  logic                                 ctrl_mip_wr_valid;
  logic           [     MIP_ADDR_W-1:0] ctrl_mip_wr_addr;
  logic           [     APB_DATA_W-1:0] ctrl_mip_wr_data;

  bly_events_t                          unit_ctrl_events;
  logic                                 sched_reg_slice_valid;
  logic           [PAYLOAD_BYTES_W-1:0] sched_reg_payload_bytes;
  logic           [PAYLOAD_BYTES_W-1:0] sched_reg_budget_bytes;
  logic           [      CTU_ROW_W-1:0] sched_reg_row;

  bly_reg_file #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_reg_file (
      .clk                    (clk),
      .apb_rst_n              (apb_rst_n),
      .apb_rst_gate_next      (apb_rst_gate_next),
      .core_rst_gate_next     (core_rst_gate_next),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .ctrl_core_enable       (ctrl_core_enable),
      .reg_ctx_bank           (reg_ctx_bank),
      .reg_ctx_bank_valid     (reg_ctx_bank_valid),
      .reg_ctx_frame_number   (reg_ctx_frame_number),
      .ctx_reg_sof_numbered   (input_ctrl_sof_numbered),
      .ctx_reg_bank_taken     (input_ctrl_sof_open),
      .ctx_reg_used           (ctx_reg_used),
      .unit_ctrl_events       (unit_ctrl_events),
      .sched_reg_slice_valid  (sched_reg_slice_valid),
      .sched_reg_payload_bytes(sched_reg_payload_bytes),
      .sched_reg_budget_bytes (sched_reg_budget_bytes),
      .sched_reg_row          (sched_reg_row),
      .ctrl_mip_wr_prepare    (ctrl_mip_wr_prepare),
      .ctrl_mip_wr_valid      (ctrl_mip_wr_valid),
      .ctrl_mip_wr_addr       (ctrl_mip_wr_addr),
      .ctrl_mip_wr_data       (ctrl_mip_wr_data),
      .irq                    (irq)
  );

  bly_frame_ctx u_frame_ctx (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .reg_ctx_bank        (reg_ctx_bank),
      .reg_ctx_bank_valid  (reg_ctx_bank_valid),
      .reg_ctx_frame_number(reg_ctx_frame_number),
      .ctx_reg_used        (ctx_reg_used),
      .input_ctrl_sof_open (input_ctrl_sof_open),
      .input_ctrl_sof_ctx  (input_ctrl_sof_ctx),
      .time_ns             (time_ns),
      .ctrl_input_ctx_used (ctrl_input_ctx_used),
      .seq_ctrl_ctx_release(seq_ctrl_ctx_release),
      .ctrl_seq_ctx_open   (ctrl_seq_ctx_open),
      .ctrl_all_frame_ctx  (ctrl_all_frame_ctx),
      .core_ctrl_busy      (core_ctrl_busy)
  );

  // INPUT, ROW BUFFER AND FETCH
  bly_events_t                      input_ctrl_events;
  logic                             input_seq_row_ready;
  logic             [CTU_ROW_W-1:0] input_seq_row;
  logic                             input_seq_row_ctx;
  logic                             input_seq_frame_close;
  logic                             input_seq_frame_ctx;
  logic             [CTU_ROW_W-1:0] input_seq_frame_rows;
  bly_slot_t                        seq_fetch_slot;
  bly_slot_t                        seq_search_slot;
  bly_slot_t                        seq_decide_slot;
  bly_slot_t                        seq_recon_slot;
  bly_slot_t                        seq_code_slot;
  logic                             fetch_stage_row_valid;
  bly_ctu_row_t                     fetch_stage_row;

  bly_input #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_input (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .rst_warn               (core_rst_warn),
      .rst_warn_next          (core_rst_warn_next),
      .s_luma_tvalid          (s_luma_tvalid),
      .s_luma_tready          (s_luma_tready),
      .s_luma_tdata           (s_luma_tdata),
      .s_luma_tlast           (s_luma_tlast),
      .s_luma_tuser           (s_luma_tuser),
      .s_chroma_tvalid        (s_chroma_tvalid),
      .s_chroma_tready        (s_chroma_tready),
      .s_chroma_tdata         (s_chroma_tdata),
      .s_chroma_tlast         (s_chroma_tlast),
      .s_chroma_tuser         (s_chroma_tuser),
      .ctrl_core_enable       (ctrl_core_enable),
      .ctrl_all_frame_ctx     (ctrl_all_frame_ctx),
      .ctrl_input_ctx_used    (ctrl_input_ctx_used),
      .reg_input_bank         (reg_ctx_bank),
      .reg_input_bank_valid   (reg_ctx_bank_valid),
      .input_ctrl_sof_numbered(input_ctrl_sof_numbered),
      .input_ctrl_sof_open    (input_ctrl_sof_open),
      .input_ctrl_sof_ctx     (input_ctrl_sof_ctx),
      .input_ctrl_events      (input_ctrl_events),
      .input_seq_row_ready    (input_seq_row_ready),
      .input_seq_row          (input_seq_row),
      .input_seq_row_ctx      (input_seq_row_ctx),
      .input_seq_frame_close  (input_seq_frame_close),
      .input_seq_frame_ctx    (input_seq_frame_ctx),
      .input_seq_frame_rows   (input_seq_frame_rows),
      .seq_fetch_slot         (seq_fetch_slot),
      .seq_search_slot        (seq_search_slot),
      .seq_decide_slot        (seq_decide_slot),
      .seq_recon_slot         (seq_recon_slot),
      .fetch_stage_row_valid  (fetch_stage_row_valid),
      .fetch_stage_row        (fetch_stage_row)
  );

  // SEQUENCER, RATE CONTROL AND SLOTS
  logic                      sched_seq_slot_end;
  logic                      sched_seq_slot_ctx;
  logic           [QP_W-1:0] rc_seq_qp;
  logic           [QP_W-1:0] rc_search_qp;
  logic                      seq_sched_push;
  bly_slot_desc_t            seq_sched_slot;
  logic                      seq_ctrl_row_late;
  logic                      seq_ctrl_frame_done;

  bly_seq u_seq (
      .clk                  (clk),
      .core_rst_n           (core_rst_n),
      .ctrl_all_frame_ctx   (ctrl_all_frame_ctx),
      .ctrl_seq_ctx_open    (ctrl_seq_ctx_open),
      .input_seq_row_ready  (input_seq_row_ready),
      .input_seq_row        (input_seq_row),
      .input_seq_row_ctx    (input_seq_row_ctx),
      .input_seq_frame_close(input_seq_frame_close),
      .input_seq_frame_ctx  (input_seq_frame_ctx),
      .input_seq_frame_rows (input_seq_frame_rows),
      .sched_seq_slot_end   (sched_seq_slot_end),
      .sched_seq_slot_ctx   (sched_seq_slot_ctx),
      .rc_seq_qp            (rc_seq_qp),
      .seq_fetch_slot       (seq_fetch_slot),
      .seq_search_slot      (seq_search_slot),
      .seq_decide_slot      (seq_decide_slot),
      .seq_recon_slot       (seq_recon_slot),
      .seq_code_slot        (seq_code_slot),
      .seq_sched_push       (seq_sched_push),
      .seq_sched_slot       (seq_sched_slot),
      .seq_ctrl_ctx_release (seq_ctrl_ctx_release),
      .seq_ctrl_row_late    (seq_ctrl_row_late),
      .seq_ctrl_frame_done  (seq_ctrl_frame_done)
  );

  logic                           search_rc_complexity_valid;
  logic        [COMPLEXITY_W-1:0] search_rc_complexity;
  logic                           ec_recon_commit_valid;
  bly_commit_t                    ec_recon_commit;
  logic                           code_rc_bits_valid;
  logic        [      BITS_W-1:0] code_rc_bits;

  bly_rate_ctrl u_rate_ctrl (
      .clk                       (clk),
      .core_rst_n                (core_rst_n),
      .ctrl_all_frame_ctx        (ctrl_all_frame_ctx),
      .seq_search_slot           (seq_search_slot),
      .seq_recon_slot            (seq_recon_slot),
      .seq_code_slot             (seq_code_slot),
      .search_rc_complexity_valid(search_rc_complexity_valid),
      .search_rc_complexity      (search_rc_complexity),
      .ec_recon_commit_valid     (ec_recon_commit_valid),
      .ec_recon_commit           (ec_recon_commit),
      .code_rc_bits_valid        (code_rc_bits_valid),
      .code_rc_bits              (code_rc_bits),
      .rc_search_qp              (rc_search_qp),
      .rc_seq_qp                 (rc_seq_qp)
  );

  logic                                  code_slice_wr_valid;
  logic                                  code_slice_wr_half;
  logic            [   SLICE_ADDR_W-1:0] code_slice_wr_addr;
  logic            [   SLICE_BEAT_W-1:0] code_slice_wr_data;
  logic                                  code_slot_done;
  logic            [PAYLOAD_BYTES_W-1:0] code_slot_payload_bytes;
  logic                                  sched_sbuf_rd_valid;
  logic            [   SLICE_ADDR_W-1:0] sched_sbuf_rd_addr;
  logic            [   SLICE_BEAT_W-1:0] sbuf_sched_rd_data;
  bly_slice_info_t                       sbuf_sched_info;
  logic                                  sched_sbuf_slot_done;
  logic                                  sched_ctrl_slice_sent;
  logic                                  sched_ctrl_slice_cut;
  logic                                  sched_ctrl_slice_dropped;
  logic                                  sched_ctrl_last_beat_stall;

  bly_slice_buffer u_slice_buffer (
      .clk                    (clk),
      .core_rst_n             (core_rst_n),
      .core_rst_warn          (core_rst_warn),
      .seq_code_slot          (seq_code_slot),
      .code_slice_wr_valid    (code_slice_wr_valid),
      .code_slice_wr_half     (code_slice_wr_half),
      .code_slice_wr_addr     (code_slice_wr_addr),
      .code_slice_wr_data     (code_slice_wr_data),
      .code_slot_done         (code_slot_done),
      .code_slot_payload_bytes(code_slot_payload_bytes),
      .sched_sbuf_rd_valid    (sched_sbuf_rd_valid),
      .sched_sbuf_rd_addr     (sched_sbuf_rd_addr),
      .sbuf_sched_rd_data     (sbuf_sched_rd_data),
      .sbuf_sched_info        (sbuf_sched_info),
      .sched_sbuf_slot_done   (sched_sbuf_slot_done)
  );

  bly_slot_sched u_slot_sched (
      .clk                       (clk),
      .core_rst_n                (core_rst_n),
      .core_rst_warn_next        (core_rst_warn_next),
      .ctrl_all_frame_ctx        (ctrl_all_frame_ctx),
      .seq_sched_push            (seq_sched_push),
      .seq_sched_slot            (seq_sched_slot),
      .sched_sbuf_rd_valid       (sched_sbuf_rd_valid),
      .sched_sbuf_rd_addr        (sched_sbuf_rd_addr),
      .sbuf_sched_rd_data        (sbuf_sched_rd_data),
      .sbuf_sched_info           (sbuf_sched_info),
      .sched_sbuf_slot_done      (sched_sbuf_slot_done),
      .m_slice_tvalid            (m_slice_tvalid),
      .m_slice_tready            (m_slice_tready),
      .m_slice_tdata             (m_slice_tdata),
      .m_slice_tlast             (m_slice_tlast),
      .m_slice_tuser             (m_slice_tuser),
      .sched_seq_slot_end        (sched_seq_slot_end),
      .sched_seq_slot_ctx        (sched_seq_slot_ctx),
      .sched_ctrl_slice_sent     (sched_ctrl_slice_sent),
      .sched_ctrl_slice_cut      (sched_ctrl_slice_cut),
      .sched_ctrl_slice_dropped  (sched_ctrl_slice_dropped),
      .sched_ctrl_last_beat_stall(sched_ctrl_last_beat_stall),
      .sched_reg_slice_valid     (sched_reg_slice_valid),
      .sched_reg_payload_bytes   (sched_reg_payload_bytes),
      .sched_reg_budget_bytes    (sched_reg_budget_bytes),
      .sched_reg_row             (sched_reg_row)
  );

  // LINE STORE
  bly_above_t                  nbr_search_above;
  bly_above_t                  nbr_decide_above;
  bly_above_t                  nbr_recon_above;
  logic                        recon_nbr_bottom_valid;
  logic        [CTU_COL_W-1:0] recon_nbr_bottom_col;
  bly_bottom_t                 recon_nbr_bottom;

  bly_line_store #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_line_store (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .rst_warn              (core_rst_warn),
      .seq_search_slot       (seq_search_slot),
      .seq_decide_slot       (seq_decide_slot),
      .seq_recon_slot        (seq_recon_slot),
      .nbr_search_above      (nbr_search_above),
      .nbr_decide_above      (nbr_decide_above),
      .nbr_recon_above       (nbr_recon_above),
      .recon_nbr_bottom_valid(recon_nbr_bottom_valid),
      .recon_nbr_bottom_col  (recon_nbr_bottom_col),
      .recon_nbr_bottom      (recon_nbr_bottom)
  );

  // SEARCH AND DECIDE
  logic                                   search_decide_cand_valid;
  logic             [     BLOCK_ID_W-1:0] search_decide_cand_block;
  bly_cand_list_t                         search_decide_cand_list;
  bly_chroma_mode_e [CANDS_PER_BLOCK-1:0] search_decide_cand_chroma;
  bly_ctx_states_t                        ec_decide_ctx_states;
  bly_decision_t                          decide_recon_decision;

  bly_search_stage u_search_stage (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .rst_warn                  (core_rst_warn),
      .seq_search_slot           (seq_search_slot),
      .ctrl_all_frame_ctx        (ctrl_all_frame_ctx),
      .nbr_search_above          (nbr_search_above),
      .fetch_search_row_valid    (fetch_stage_row_valid),
      .fetch_search_row          (fetch_stage_row),
      .ctrl_mip_wr_prepare       (ctrl_mip_wr_prepare),
      .ctrl_mip_wr_valid         (ctrl_mip_wr_valid),
      .ctrl_mip_wr_addr          (ctrl_mip_wr_addr),
      .ctrl_mip_wr_data          (ctrl_mip_wr_data),
      .rc_search_qp              (rc_search_qp),
      .search_decide_cand_valid  (search_decide_cand_valid),
      .search_decide_cand_block  (search_decide_cand_block),
      .search_decide_cand_list   (search_decide_cand_list),
      .search_decide_cand_chroma (search_decide_cand_chroma),
      .search_rc_complexity_valid(search_rc_complexity_valid),
      .search_rc_complexity      (search_rc_complexity)
  );

  bly_decide_stage u_decide_stage (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .rst_warn                 (core_rst_warn),
      .seq_decide_slot          (seq_decide_slot),
      .ctrl_all_frame_ctx       (ctrl_all_frame_ctx),
      .nbr_decide_above         (nbr_decide_above),
      .ec_decide_ctx_states     (ec_decide_ctx_states),
      .fetch_decide_row_valid   (fetch_stage_row_valid),
      .fetch_decide_row         (fetch_stage_row),
      .ctrl_mip_wr_prepare      (ctrl_mip_wr_prepare),
      .ctrl_mip_wr_valid        (ctrl_mip_wr_valid),
      .ctrl_mip_wr_addr         (ctrl_mip_wr_addr),
      .ctrl_mip_wr_data         (ctrl_mip_wr_data),
      .search_decide_cand_valid (search_decide_cand_valid),
      .search_decide_cand_block (search_decide_cand_block),
      .search_decide_cand_list  (search_decide_cand_list),
      .search_decide_cand_chroma(search_decide_cand_chroma),
      .decide_recon_decision    (decide_recon_decision)
  );

  // RECONSTRUCT
  logic           recon_ec_level_valid;
  bly_level_row_t recon_ec_level_row;
  logic           recon_ec_tu_valid;
  bly_tu_desc_t   recon_ec_tu;
  logic           recon_ec_fallback_valid;
  bly_fallback_t  recon_ec_fallback;

  bly_recon_stage u_recon_stage (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .rst_warn               (core_rst_warn),
      .seq_recon_slot         (seq_recon_slot),
      .seq_decide_slot        (seq_decide_slot),
      .ec_recon_ctx_states    (ec_decide_ctx_states),
      .ctrl_all_frame_ctx     (ctrl_all_frame_ctx),
      .fetch_recon_row_valid  (fetch_stage_row_valid),
      .fetch_recon_row        (fetch_stage_row),
      .nbr_recon_above        (nbr_recon_above),
      .decide_recon_decision  (decide_recon_decision),
      .ctrl_mip_wr_prepare    (ctrl_mip_wr_prepare),
      .ctrl_mip_wr_valid      (ctrl_mip_wr_valid),
      .ctrl_mip_wr_addr       (ctrl_mip_wr_addr),
      .ctrl_mip_wr_data       (ctrl_mip_wr_data),
      .ec_recon_commit_valid  (ec_recon_commit_valid),
      .ec_recon_commit        (ec_recon_commit),
      .recon_ec_level_valid   (recon_ec_level_valid),
      .recon_ec_level_row     (recon_ec_level_row),
      .recon_ec_tu_valid      (recon_ec_tu_valid),
      .recon_ec_tu            (recon_ec_tu),
      .recon_ec_fallback_valid(recon_ec_fallback_valid),
      .recon_ec_fallback      (recon_ec_fallback),
      .recon_nbr_bottom_valid (recon_nbr_bottom_valid),
      .recon_nbr_bottom_col   (recon_nbr_bottom_col),
      .recon_nbr_bottom       (recon_nbr_bottom)
  );

  // ENTROPY CODER
  bly_ctx_states_t store_front_states;
  bly_ctx_states_t store_code_states;
  logic front_code_wr_valid;
  logic [bly_ec_pkg::BIN_BUF_ADDR_W-1:0] front_code_wr_addr;
  bly_ec_pkg::ec_group_word_t front_code_wr_word;
  bly_ec_pkg::ec_handoff_t front_code_handoff;
  logic front_store_commit_valid;
  logic front_store_fallback;
  logic [bly_ec_pkg::UNIT_CTX_BINS-1:0] front_store_count_valid;
  logic [bly_ec_pkg::UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] front_store_count_id;
  logic [bly_ec_pkg::UNIT_CTX_BINS-1:0] front_store_count_bin;
  bly_events_t ec_ctrl_events;

  bly_ec_front u_ec_front (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .seq_recon_slot          (seq_recon_slot),
      .ctrl_all_frame_ctx      (ctrl_all_frame_ctx),
      .decide_recon_decision   (decide_recon_decision),
      .recon_ec_level_valid    (recon_ec_level_valid),
      .recon_ec_level_row      (recon_ec_level_row),
      .recon_ec_tu_valid       (recon_ec_tu_valid),
      .recon_ec_tu             (recon_ec_tu),
      .recon_ec_fallback_valid (recon_ec_fallback_valid),
      .recon_ec_fallback       (recon_ec_fallback),
      .code_rc_bits_valid      (code_rc_bits_valid),
      .code_rc_bits            (code_rc_bits),
      .store_front_states      (store_front_states),
      .ec_recon_commit_valid   (ec_recon_commit_valid),
      .ec_recon_commit         (ec_recon_commit),
      .front_code_wr_valid     (front_code_wr_valid),
      .front_code_wr_addr      (front_code_wr_addr),
      .front_code_wr_word      (front_code_wr_word),
      .front_code_handoff      (front_code_handoff),
      .front_store_commit_valid(front_store_commit_valid),
      .front_store_fallback    (front_store_fallback),
      .front_store_count_valid (front_store_count_valid),
      .front_store_count_id    (front_store_count_id),
      .front_store_count_bin   (front_store_count_bin),
      .ec_ctrl_events          (ec_ctrl_events)
  );

  bly_ec_ctx_store u_ec_ctx_store (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .seq_recon_slot          (seq_recon_slot),
      .seq_decide_slot         (seq_decide_slot),
      .front_store_commit_valid(front_store_commit_valid),
      .front_store_fallback    (front_store_fallback),
      .front_store_count_valid (front_store_count_valid),
      .front_store_count_id    (front_store_count_id),
      .front_store_count_bin   (front_store_count_bin),
      .store_front_states      (store_front_states),
      .store_code_states       (store_code_states),
      .ec_decide_ctx_states    (ec_decide_ctx_states)
  );

  bly_ec_coder u_ec_coder (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .core_rst_warn          (core_rst_warn),
      .seq_code_slot          (seq_code_slot),
      .front_code_handoff     (front_code_handoff),
      .front_code_wr_valid    (front_code_wr_valid),
      .front_code_wr_addr     (front_code_wr_addr),
      .front_code_wr_word     (front_code_wr_word),
      .store_code_states      (store_code_states),
      .code_rc_bits_valid     (code_rc_bits_valid),
      .code_rc_bits           (code_rc_bits),
      .code_slice_wr_valid    (code_slice_wr_valid),
      .code_slice_wr_half     (code_slice_wr_half),
      .code_slice_wr_addr     (code_slice_wr_addr),
      .code_slice_wr_data     (code_slice_wr_data),
      .code_slot_done         (code_slot_done),
      .code_slot_payload_bytes(code_slot_payload_bytes)
  );


  // EVENTS
  bly_events_t control_ctrl_events;

  always_comb begin
    control_ctrl_events                 = '0;
    control_ctrl_events.row_late        = seq_ctrl_row_late;
    control_ctrl_events.frame_done      = seq_ctrl_frame_done;
    control_ctrl_events.slice_sent      = sched_ctrl_slice_sent;
    control_ctrl_events.slice_cut       = sched_ctrl_slice_cut;
    control_ctrl_events.slice_dropped   = sched_ctrl_slice_dropped;
    control_ctrl_events.last_beat_stall = sched_ctrl_last_beat_stall;
  end

  assign unit_ctrl_events = input_ctrl_events | ec_ctrl_events | control_ctrl_events;

  // UNUSED
  // The busy flag has no load yet. The register file takes its reset gates from the look-ahead,
  // so the gates themselves have no load at the top.
  logic unused_top;
  assign unused_top = ^{
          core_ctrl_busy,
          core_rst_gate,
          apb_rst_gate,
          apb_rst_warn,
          apb_rst_warn_next
      };

endmodule
