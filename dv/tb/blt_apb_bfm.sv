`timescale 1ps / 1fs

module blt_apb_bfm (
  input  wire         pclk,
  output logic        psel,
  output logic        penable,
  output logic        pwrite,
  output logic [11:0] paddr,
  output logic [31:0] pwdata,
  input  wire  [31:0] prdata,
  input  wire         pready,
  input  wire         pslverr
);

  int unsigned accesses = 0;
  bit          verbose = 0;
  int          errors = 0;
  int          wait_limit = 100000;
  semaphore    bus = new(1);

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
  end

  // One transfer: setup phase, then access phase until PREADY.
  task automatic transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                          output logic [31:0] read_data, output bit error);
    int waited;
    bus.get(1);
    @(posedge pclk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    @(posedge pclk);
    penable <= 1'b1;
    waited = 0;
    forever begin
      @(posedge pclk);
      if (pready === 1'b1) break;
      waited++;
      if (waited > wait_limit) begin
        errors++;
        $error("APB transfer to 0x%03h never completed", address);
        break;
      end
    end
    read_data = prdata;
    error = pslverr;
    if (verbose && write) $display("%t APB write 0x%03h = 0x%08h%s", $realtime, address, data, error ? " (error)" : "");
    psel    <= 1'b0;
    penable <= 1'b0;
    accesses++;
    bus.put(1);
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    bit          error;
    transfer(1'b1, address, data, unused, error);
    if (error) begin
      errors++;
      $error("APB write 0x%03h = 0x%08h gave PSLVERR", address, data);
    end
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    transfer(1'b0, address, '0, data, error);
    if (error) begin
      errors++;
      $error("APB read 0x%03h gave PSLVERR", address);
    end
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(address, data);
    if ((data & mask) !== (expected & mask)) begin
      errors++;
      $error("APB read 0x%03h = 0x%08h, expected 0x%08h (mask 0x%08h)", address, data, expected, mask);
    end
  endtask

  task automatic write_expect_error(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    bit          error;
    transfer(1'b1, address, data, unused, error);
    if (!error) begin
      errors++;
      $error("APB write 0x%03h = 0x%08h gave no PSLVERR", address, data);
    end
  endtask

  task automatic read_expect_error(input logic [11:0] address);
    logic [31:0] data;
    bit          error;
    transfer(1'b0, address, '0, data, error);
    if (!error || data !== 32'h0) begin
      errors++;
      $error("APB read 0x%03h gave error %0d data 0x%08h", address, error, data);
    end
  endtask

endmodule
