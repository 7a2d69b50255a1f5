`timescale 1ns / 1fs
// APB4 master; every completed transfer goes to the register predictor
module elt_apb_master
  import elt_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    output elt_apb_req_t req,
    input  elt_apb_rsp_t rsp
);

  localparam int TimeoutCycles = 1000;

  // One request at a time, carried out by the driver below. Callers only
  // post and wait, which keeps each call site small.
  bit                      busy;
  bit                      posted;
  bit                      done;
  bit                      post_write;
  logic [ApbAddrWidth-1:0] post_addr;
  logic [            31:0] post_wdata;
  logic [             3:0] post_strb;
  bit                      post_at_edge;
  logic [            31:0] done_rdata;
  bit                      done_err;
  int                      transfers;

  // The driver writes a shadow of the request, which this block puts on the
  // bus. A back-to-back transfer ends one transfer and starts the next in one
  // time step, and of two nonblocking writes from a suspended process in one
  // time step Verilator keeps the first, so the driver writes no port itself.
  elt_apb_req_t drive;

  always @(drive) req <= drive;

  initial begin
    req = '0;
    drive = '0;
    busy = 0;
    posted = 0;
    done = 0;
    transfers = 0;
  end

  // Drive the setup phase after the next rising edge, or at once when the
  // caller is at an edge and asks for it
  task automatic transfer(input bit write, input logic [ApbAddrWidth-1:0] addr,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output bit err, input bit at_edge = 0);
    while (busy) @(posedge clk);
    busy = 1;
    post_write = write;
    post_addr = addr;
    post_wdata = wdata;
    post_strb = strb;
    post_at_edge = at_edge;
    posted = 1;
    wait (done);
    done  = 0;
    rdata = done_rdata;
    err   = done_err;
    busy  = 0;
  endtask

  task automatic write(input int unsigned addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    transfer(1'b1, addr[ApbAddrWidth-1:0], data, 4'hF, unused, err);
  endtask

  task automatic read(input int unsigned addr, output logic [31:0] data);
    bit err;
    transfer(1'b0, addr[ApbAddrWidth-1:0], 32'h0, 4'h0, data, err);
  endtask

  // Driver
  initial begin
    int waited;
    forever begin
      wait (posted);
      posted = 0;
      if (!post_at_edge) @(posedge clk);
      drive.psel    = 1'b1;
      drive.penable = 1'b0;
      drive.pwrite  = post_write;
      drive.paddr   = post_addr;
      drive.pwdata  = post_write ? post_wdata : 32'h0;
      drive.pstrb   = post_write ? post_strb : 4'h0;
      drive.pprot   = 3'b000;
      @(posedge clk);
      drive.penable = 1'b1;
      waited = 0;
      forever begin
        @(posedge clk);
        if (rsp.pready) break;
        if (rst_n) waited++;
        if (waited > TimeoutCycles) begin
          elt_tb_pkg::check(0, $sformatf("APB transfer to %03h got no pready", post_addr));
          break;
        end
      end
      done_rdata = rsp.prdata;
      done_err   = rsp.pslverr;
      drive.psel    = 1'b0;
      drive.penable = 1'b0;
      drive.pwdata  = 32'h0;
      transfers++;
      if (waited <= TimeoutCycles)
        elt_tb_pkg::apb_observed(post_write, 32'(post_addr), post_wdata, post_strb, done_rdata,
                                 done_err);
      done = 1;
    end
  end

endmodule
