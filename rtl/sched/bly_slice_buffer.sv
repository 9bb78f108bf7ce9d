// Slice buffer: two single-port halves, written by code and read by the slot scheduler.
module bly_slice_buffer
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic clk,
    input logic core_rst_n,
    input logic core_rst_warn,

    // Only some fields of the shared records are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t                       seq_code_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            code_slice_wr_valid,
    input logic                            code_slice_wr_half,
    input logic      [   SLICE_ADDR_W-1:0] code_slice_wr_addr,
    input logic      [   SLICE_BEAT_W-1:0] code_slice_wr_data,
    input logic                            code_slot_done,
    input logic      [PAYLOAD_BYTES_W-1:0] code_slot_payload_bytes,

    input  logic                               sched_sbuf_rd_valid,
    input  logic            [SLICE_ADDR_W-1:0] sched_sbuf_rd_addr,
    output logic            [SLICE_BEAT_W-1:0] sbuf_sched_rd_data,
    output bly_slice_info_t                    sbuf_sched_info,
    input  logic                               sched_sbuf_slot_done
);

  // SLICE PARITIES
  // Halves follow a running slice count, not the row index, because a frame with an odd number
  // of rows would otherwise put two consecutive slices into one half.
  logic                  start_half_q;  // half of the next slice to start in code
  logic                  done_half_q;  // half of the next slice to finish in code
  logic                  read_half_q;  // half of the slot being read
  logic                  slice_start;
  bly_slice_info_t [1:0] started_q;
  bly_slice_info_t [1:0] info_q;

  assign slice_start = seq_code_slot.start && seq_code_slot.token.first_col;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      start_half_q <= 1'b0;
      done_half_q  <= 1'b0;
      read_half_q  <= 1'b0;
      started_q    <= '0;
      info_q       <= '0;
    end else begin
      if (slice_start) begin
        start_half_q <= ~start_half_q;
        started_q[start_half_q] <= '{
            ctx: seq_code_slot.token.ctx,
            row: seq_code_slot.token.row,
            qp: seq_code_slot.token.qp,
            payload_bytes: '0
        };
      end
      if (code_slot_done) begin
        done_half_q <= ~done_half_q;
        info_q[done_half_q] <= '{
            ctx: started_q[done_half_q].ctx,
            row: started_q[done_half_q].row,
            qp: started_q[done_half_q].qp,
            payload_bytes: code_slot_payload_bytes
        };
      end
      if (sched_sbuf_slot_done) read_half_q <= ~read_half_q;
    end
  end

  assign sbuf_sched_info = info_q[read_half_q];

  // HALVES
  logic [1:0][SLICE_BEAT_W-1:0] half_read_data;
  logic                         read_select_q;

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic write;
    logic read;

    assign write = code_slice_wr_valid && (code_slice_wr_half == 1'(half));
    assign read  = sched_sbuf_rd_valid && (read_half_q == 1'(half));

    bly_sram_sp #(
        .DEPTH(SLICE_WORDS),
        .WIDTH(SLICE_BEAT_W)
    ) u_half (
        .clk       (clk),
        .rst_warn  (core_rst_warn),
        .enable    (write || read),
        .write     (write),
        .address   (write ? code_slice_wr_addr : sched_sbuf_rd_addr),
        .write_data(code_slice_wr_data),
        .read_data (half_read_data[half])
    );
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_select_q <= 1'b0;
    end else if (sched_sbuf_rd_valid) begin
      read_select_q <= read_half_q;
    end
  end

  assign sbuf_sched_rd_data = half_read_data[read_select_q];

endmodule
