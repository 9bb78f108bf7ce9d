// Line store: the reconstructed row above, read by search, decide and reconstruct.
module bly_line_store
  import bly_pkg::*;
#(
    parameter  int MAX_WIDTH = 3840,
    localparam int WORDS     = MAX_WIDTH / CTU_SIZE,
    localparam int ADDR_W    = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // READING STAGES
    input  bly_slot_t  seq_search_slot,
    input  bly_slot_t  seq_decide_slot,
    input  bly_slot_t  seq_recon_slot,
    output bly_above_t nbr_search_above,
    output bly_above_t nbr_decide_above,
    output bly_above_t nbr_recon_above,

    // DELAYED WRITE
    input logic                        recon_nbr_bottom_valid,
    input logic        [CTU_COL_W-1:0] recon_nbr_bottom_col,
    input bly_bottom_t                 recon_nbr_bottom
);

  localparam int CLIENTS = 3;
  localparam int CLIENT_SEARCH = 0;
  localparam int CLIENT_DECIDE = 1;
  localparam int CLIENT_RECON = 2;
  localparam int WORD_W = $bits(bly_bottom_t);
  localparam int QUEUE_DEPTH = 2;

  typedef struct packed {
    logic [CTU_COL_W-1:0] col;
    logic [2:0]           words;  // left, own and right word still to read
  } read_job_t;

  typedef struct packed {
    logic [CTU_COL_W-1:0] col;
    logic                 held;    // waits for the next reconstruct reads
    bly_bottom_t          bottom;
  } write_entry_t;

  bly_slot_t [CLIENTS-1:0] slot;

  assign slot[CLIENT_SEARCH] = seq_search_slot;
  assign slot[CLIENT_DECIDE] = seq_decide_slot;
  assign slot[CLIENT_RECON]  = seq_recon_slot;

  // READ JOBS
  read_job_t [CLIENTS-1:0] job_q;
  read_job_t [CLIENTS-1:0] job_n;
  logic                    read_issue;
  logic      [        1:0] read_client;
  logic      [        1:0] read_part;
  logic      [ ADDR_W-1:0] read_address;
  logic                    recon_reads_done;

  // Search has the lowest priority. Each client queues at most three reads per slot, so no
  // client waits for more than six reads of the others.
  always_comb begin
    job_n            = job_q;
    read_issue       = 1'b0;
    read_client      = 2'(CLIENT_SEARCH);
    read_part        = 2'd0;
    read_address     = '0;
    recon_reads_done = 1'b0;

    for (int client = 0; client < CLIENTS; client++) begin
      if (job_q[client].words != 3'b000) begin
        read_issue  = 1'b1;
        read_client = 2'(client);
      end
    end

    if (read_issue) begin
      for (int part = 2; part >= 0; part--) begin
        if (job_q[read_client].words[part]) read_part = 2'(part);
      end
      read_address = ADDR_W'(job_q[read_client].col + CTU_COL_W'(read_part) - CTU_COL_W'(1));
      job_n[read_client].words[read_part] = 1'b0;
      if (read_client == 2'(CLIENT_RECON) && job_n[CLIENT_RECON].words == 3'b000) begin
        recon_reads_done = 1'b1;
      end
    end

    for (int client = 0; client < CLIENTS; client++) begin
      if (slot[client].start) begin
        job_n[client].col = slot[client].token.col;
        job_n[client].words = slot[client].token.above_available ?
            {~slot[client].token.last_col, 1'b1, ~slot[client].token.first_col} : 3'b000;
      end
    end

    if (slot[CLIENT_RECON].start && !slot[CLIENT_RECON].token.above_available) begin
      recon_reads_done = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_q <= '0;
    else job_q <= job_n;
  end

  // WRITE QUEUE
  write_entry_t [QUEUE_DEPTH-1:0] queue_q;
  logic         [QUEUE_DEPTH-1:0] queue_valid_q;
  write_entry_t [QUEUE_DEPTH-1:0] queue_n;
  logic         [QUEUE_DEPTH-1:0] queue_valid_n;
  logic                           write_issue;

  assign write_issue = queue_valid_q[0] && !queue_q[0].held && !read_issue;

  always_comb begin
    queue_n       = queue_q;
    queue_valid_n = queue_valid_q;

    if (recon_reads_done) begin
      for (int index = 0; index < QUEUE_DEPTH; index++) queue_n[index].held = 1'b0;
    end

    if (write_issue) begin
      queue_n[0]       = queue_n[1];
      queue_valid_n[0] = queue_valid_n[1];
      queue_valid_n[1] = 1'b0;
    end

    if (recon_nbr_bottom_valid) begin
      if (!queue_valid_n[0]) begin
        queue_n[0] = '{
            col: recon_nbr_bottom_col,
            held: ~seq_recon_slot.token.last_col,
            bottom: recon_nbr_bottom
        };
        queue_valid_n[0] = 1'b1;
      end else begin
        queue_n[1] = '{
            col: recon_nbr_bottom_col,
            held: ~seq_recon_slot.token.last_col,
            bottom: recon_nbr_bottom
        };
        queue_valid_n[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else begin
      queue_valid_q <= queue_valid_n;
    end
  end

  always_ff @(posedge clk) begin
    queue_q <= queue_n;
  end

  // LINE ARRAY
  logic [WORD_W-1:0] read_word;

  bly_sram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_line (
      .clk       (clk),
      .rst_warn  (rst_warn),
      .enable    (read_issue | write_issue),
      .write     (write_issue),
      .address   (read_issue ? read_address : ADDR_W'(queue_q[0].col)),
      .write_data(queue_q[0].bottom),
      .read_data (read_word)
  );

  // READ RETURN
  logic       return_valid;
  logic [1:0] return_client;
  logic [1:0] return_part;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid  <= 1'b0;
      return_client <= '0;
      return_part   <= '0;
    end else begin
      return_valid  <= read_issue;
      return_client <= read_client;
      return_part   <= read_part;
    end
  end

  bly_above_t  [CLIENTS-1:0] above_q;
  bly_bottom_t               returned;

  assign returned = read_word;

  // Words outside the row are delivered as zero, so the output is cleared at every slot start.
  for (genvar client = 0; client < CLIENTS; client++) begin : g_output
    always_ff @(posedge clk) begin
      if (slot[client].start) begin
        above_q[client] <= '0;
      end else if (return_valid && return_client == 2'(client)) begin
        above_q[client].luma[return_part*CTU_SIZE+:CTU_SIZE]             <= returned.luma;
        above_q[client].cb[return_part*CTU_CHROMA_SIZE+:CTU_CHROMA_SIZE] <= returned.cb;
        above_q[client].cr[return_part*CTU_CHROMA_SIZE+:CTU_CHROMA_SIZE] <= returned.cr;
      end
    end
  end

  assign nbr_search_above = above_q[CLIENT_SEARCH];
  assign nbr_decide_above = above_q[CLIENT_DECIDE];
  assign nbr_recon_above  = above_q[CLIENT_RECON];

endmodule
