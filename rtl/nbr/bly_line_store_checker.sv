// Assertions of the line store: read deadline, write queue and row order of the words read.
module bly_line_store_checker
  import bly_pkg::*;
#(
    parameter int MAX_WIDTH = 3840
) (
    input logic                      clk,
    input logic                      rst_n,
    input bly_slot_t [          2:0] slot,
    input logic      [          2:0] job_pending,
    input logic                      return_valid,
    input logic      [          1:0] return_client,
    input logic                      read_issue,
    input logic      [          1:0] read_client,
    input logic                      write_issue,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [          1:0] queue_valid_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      recon_nbr_bottom_valid,
    input logic      [CTU_COL_W-1:0] recon_nbr_bottom_col,
    input logic      [CTU_COL_W-1:0] write_col,
    input logic      [CTU_COL_W-1:0] read_col
);

  localparam int WORDS = MAX_WIDTH / CTU_SIZE;

  // DEADLINE
  for (genvar client = 0; client < 3; client++) begin : g_client
    a_ready_by_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot[client].busy && slot[client].count == SLOT_COUNT_W'(NBR_READY_COUNT) |->
        !job_pending[client] && !(return_valid && return_client == 2'(client)));
  end

  // WRITE QUEUE
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_nbr_bottom_valid |-> !(queue_valid_q[1] && !write_issue));

  a_bottom_col_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_nbr_bottom_valid |-> int'(recon_nbr_bottom_col) < WORDS);

  // ROW ORDER
  // The checker keeps the row and frame context of the last write of every word, taken from
  // the reconstruct token when the bottom row was sent.
  logic [CTU_ROW_W-1:0] pending_row   [    2];
  logic                 pending_ctx   [    2];
  logic [          1:0] pending_count;
  logic [CTU_ROW_W-1:0] word_row      [WORDS];
  logic                 word_ctx      [WORDS];
  logic [    WORDS-1:0] word_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count <= '0;
      word_valid    <= '0;
    end else begin
      if (write_issue) begin
        word_row[write_col]   <= pending_row[0];
        word_ctx[write_col]   <= pending_ctx[0];
        word_valid[write_col] <= 1'b1;
        pending_row[0]        <= pending_row[1];
        pending_ctx[0]        <= pending_ctx[1];
      end
      if (recon_nbr_bottom_valid) begin
        if (pending_count - {1'b0, write_issue} == 2'd0) begin
          pending_row[0] <= slot[2].token.row;
          pending_ctx[0] <= slot[2].token.ctx;
        end else begin
          pending_row[1] <= slot[2].token.row;
          pending_ctx[1] <= slot[2].token.ctx;
        end
      end
      pending_count <= pending_count + {1'b0, recon_nbr_bottom_valid} - {1'b0, write_issue};
    end
  end

  logic read_word_written;

  assign read_word_written = word_valid[read_col] &&
      word_ctx[read_col] == slot[read_client].token.ctx &&
      word_row[read_col] + CTU_ROW_W'(1) == slot[read_client].token.row;

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> read_word_written);

endmodule

bind bly_line_store bly_line_store_checker #(
    .MAX_WIDTH(MAX_WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slot(slot),
    .job_pending({job_q[2].words != 3'b000, job_q[1].words != 3'b000, job_q[0].words != 3'b000}),
    .return_valid(return_valid),
    .return_client(return_client),
    .read_issue(read_issue),
    .read_client(read_client),
    .write_issue(write_issue),
    .queue_valid_q(queue_valid_q),
    .recon_nbr_bottom_valid(recon_nbr_bottom_valid),
    .recon_nbr_bottom_col(recon_nbr_bottom_col),
    .write_col(queue_q[0].col),
    .read_col(CTU_COL_W'(read_address))
);
