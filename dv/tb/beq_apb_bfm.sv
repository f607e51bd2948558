`timescale 1ps / 1fs

module beq_apb_bfm (
  input  wire         pclk,
  input  wire  [63:0] edge_number,  // rising edges counted by the bench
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
  int          errors = 0;
  int          checks = 0;
  bit          verbose = 0;
  int          wait_limit = 1000;
  bit          busy = 0;
  longint      done_edge = -1;       // edge at which the last access completed

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
  end

  // Signals change only while the clock is low, so a call made in the low
  // phase has its setup phase sampled at the next rising edge and completes
  // at the one after it when PREADY is high.
  task automatic transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                          output logic [31:0] read_data, output bit error);
    int waited;
    if (busy) begin
      errors++;
      $error("APB transfer to 0x%03h started while another one is open", address);
    end
    busy = 1;
    if (pclk !== 1'b0) @(negedge pclk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    @(negedge pclk);
    penable = 1'b1;
    waited  = 0;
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
    error     = pslverr;
    @(negedge pclk);
    done_edge = longint'(edge_number);
    psel      = 1'b0;
    penable   = 1'b0;
    accesses++;
    busy = 0;
    if (verbose) begin
      if (write) $display("%t APB write 0x%03h = 0x%08h at edge %0d%s", $realtime, address, data, done_edge, error ? " (error)" : "");
      else $display("%t APB read 0x%03h = 0x%08h at edge %0d%s", $realtime, address, read_data, done_edge, error ? " (error)" : "");
    end
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    bit          error;
    transfer(1'b1, address, data, unused, error);
    checks++;
    if (error) begin
      errors++;
      $error("APB write 0x%03h = 0x%08h gave PSLVERR", address, data);
    end
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    transfer(1'b0, address, '0, data, error);
    checks++;
    if (error) begin
      errors++;
      $error("APB read 0x%03h gave PSLVERR", address);
    end
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(address, data);
    checks++;
    if ((data & mask) !== (expected & mask)) begin
      errors++;
      $error("APB read 0x%03h = 0x%08h, expected 0x%08h (mask 0x%08h)", address, data, expected, mask);
    end
  endtask

  task automatic write_expect_error(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    bit          error;
    transfer(1'b1, address, data, unused, error);
    checks++;
    if (error !== 1'b1) begin
      errors++;
      $error("APB write 0x%03h = 0x%08h gave no PSLVERR", address, data);
    end
  endtask

  task automatic read_expect_error(input logic [11:0] address);
    logic [31:0] data;
    bit          error;
    transfer(1'b0, address, '0, data, error);
    checks++;
    if (error !== 1'b1 || data !== 32'h0) begin
      errors++;
      $error("APB read 0x%03h gave PSLVERR %0d and data 0x%08h, expected PSLVERR 1 and 0", address, error, data);
    end
  endtask

endmodule
