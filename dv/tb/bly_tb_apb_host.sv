module bly_tb_apb_host
  import bly_tb_pkg::*;
(
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int WAIT_LIMIT = 64;

  int unsigned     errors = 0;
  int unsigned     accesses = 0;
  bit              busy = 0;
  logic [2:0]      prot = '0;  // driven on pprot with every access
  longint unsigned cycle = 0;
  longint unsigned completed_at;  // edge of the last access phase with pready high

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // ACCESS
  // Signals change on the falling edge so that a test can place an access on an exact rising edge.
  task automatic access (input bit write, input logic [15:0] address, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] read_data,
                         output bit slave_error);
    int waited = 0;
    while (busy) @(negedge clk);
    busy = 1;
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : '0;
    pstrb = write ? strobe : '0;
    pprot = prot;
    @(negedge clk);
    penable = 1;
    do begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        report_error($sformatf(
                     "APB %s at 0x%04h: pready low for %0d cycles",
                     write ? "write" : "read",
                     address,
                     WAIT_LIMIT
                     ));
        errors++;
        break;
      end
    end while (!pready);
    read_data    = prdata;
    slave_error  = pslverr;
    completed_at = cycle;
    accesses++;
    @(negedge clk);
    psel = 0;
    penable = 0;
    pwrite = 0;
    pprot = '0;
    busy = 0;
  endtask

  task automatic write(input logic [15:0] address, input logic [31:0] data,
                       input bit expect_error = 0, input logic [3:0] strobe = 4'hf);
    logic [31:0] unused;
    bit slave_error;
    access (1, address, data, strobe, unused, slave_error);
    if (slave_error != expect_error) begin
      report_error($sformatf(
                   "APB write 0x%08h to 0x%04h: pslverr %0b, expected %0b",
                   data,
                   address,
                   slave_error,
                   expect_error
                   ));
      errors++;
    end
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] data,
                      input bit expect_error = 0);
    bit slave_error;
    access (0, address, '0, '0, data, slave_error);
    if (slave_error != expect_error) begin
      report_error(
          $sformatf(
          "APB read of 0x%04h: pslverr %0b, expected %0b", address, slave_error, expect_error));
      errors++;
    end
  endtask

  task automatic check(input logic [15:0] address, input logic [31:0] expected,
                       input logic [31:0] mask = '1);
    logic [31:0] data;
    read(address, data);
    if ((data & mask) !== (expected & mask)) begin
      report_error(
          $sformatf(
          "APB read of 0x%04h: 0x%08h, expected 0x%08h (mask 0x%08h)", address, data, expected, mask
          ));
      errors++;
    end
  endtask

endmodule
