// Port properties of the register block: error responses and W1C
//
// The map below is the specification's register map, written out again here
// so that the checks do not take it from the design. Between two STATUS reads
// a bit that was set stays set unless a W1C write cleared it, and when no
// hardware event came in the meantime the second read is exactly the first
// with the written ones cleared. A level that is high when the reset ends
// counts as an event.
module elt_regs_props
  import elt_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter bit          HasHist  = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input elt_apb_req_t          apb_req,
    input elt_apb_rsp_t          apb_rsp,
    input logic                  irq,
    // Every setting the block drives, and its command strobes
    input logic         [1023:0] settings,
    input logic         [  15:0] strobes,
    // Inputs that can set STATUS bits: levels that change, and pulses
    input logic         [ 511:0] events,
    input logic         [  31:0] pulses
);
  localparam int unsigned StatusAddr = 'h010;
  localparam int unsigned EventLatency = 4;

  function automatic logic mapped(input logic [ApbAddrWidth-1:0] addr);
    logic [ApbAddrWidth-1:0] offset;
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr == 'h000 || addr == 'h004 || addr == 'h010 || addr == 'h014) return 1'b1;
    if (addr >= 'h040 && addr <= 'h058) return 1'b1;
    if (addr >= 'h060 && addr <= 'h068) return 1'b1;
    if (addr >= 'h070 && addr <= 'h08C) return 1'b1;
    if (addr >= 'h100 && addr < 'h100 + 'h040 * NumPorts) begin
      offset = (addr - 'h100) % 'h040;
      return offset <= 'h024;
    end
    if (addr >= 'h200 && addr <= 'h208) return 1'b1;
    if (addr >= 'h300 && addr <= 'h330) return 1'b1;
    if (addr >= 'h400 && addr <= 'h428) return 1'b1;
    if (addr >= 'h500 && addr <= 'h514) return 1'b1;
    if (addr >= 'h520 && addr <= 'h528) return 1'b1;
    if (HasHist && addr >= 'h600 && addr <= 'h614) return 1'b1;
    if (HasHist && addr >= 'h620 && addr < 'h620 + 'h008 * NumPorts) return 1'b1;
    return 1'b0;
  endfunction

  // Transfer phases
  logic setup;
  logic access;
  logic error_access;
  logic [3:0] error_after;
  logic [1023:0] settings_last;
  logic [EventLatency-1:0] event_history;
  logic [511:0] events_last;
  logic event_now;

  assign setup = apb_req.psel && !apb_req.penable;
  assign access = apb_req.psel && apb_req.penable && apb_rsp.pready;
  assign error_access = access && !mapped(apb_req.paddr);
  assign event_now = events != events_last || pulses != '0;

  // STATUS between two reads
  logic        status_known;
  logic [31:0] status_read;
  logic [31:0] status_cleared;
  logic        status_quiet;
  logic        status_read_now;
  logic        status_write_now;
  logic [31:0] status_write_mask;

  assign status_read_now  = access && !apb_req.pwrite && apb_req.paddr == StatusAddr;
  assign status_write_now = access && apb_req.pwrite && apb_req.paddr == StatusAddr;
  always_comb begin
    status_write_mask = '0;
    for (int b = 0; b < 4; b++) begin
      if (apb_req.pstrb[b]) status_write_mask[8*b+:8] = apb_req.pwdata[8*b+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_after    <= '0;
      event_history  <= '1;
      events_last    <= '0;
      status_known   <= 1'b0;
      status_cleared <= '0;
      status_quiet   <= 1'b0;
    end else begin
      error_after   <= {error_after[2:0], error_access};
      event_history <= {event_history[EventLatency-2:0], event_now};
      events_last   <= events;
      if (status_read_now) begin
        status_known   <= 1'b1;
        status_cleared <= '0;
        status_quiet   <= 1'b1;
      end else begin
        if (status_write_now) status_cleared <= status_cleared | status_write_mask;
        if (event_now) status_quiet <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    settings_last <= settings;
    if (status_read_now) status_read <= apb_rsp.prdata;
  end

  // A STATUS read that may be compared with the previous one
  logic status_compare;
  logic status_exact;
  assign status_compare = status_read_now && status_known;
  assign status_exact   = status_compare && status_quiet && event_history == '0 && !event_now;

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      if (access) assert (apb_rsp.pslverr == !mapped(apb_req.paddr));
      if (error_access && !apb_req.pwrite) assert (apb_rsp.prdata == '0);
      if (error_access || error_after[0]) assert (strobes == '0);
      if (error_after[0]) assert (settings == settings_last);
      if (status_compare) assert (((status_read & ~status_cleared) & ~apb_rsp.prdata) == '0);
      if (status_exact) assert (apb_rsp.prdata == (status_read & ~status_cleared));
    end
  end
`else
  // A random start state is only cleared by a reset, so nothing is checked
  // before a clock edge has seen the reset
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_error_iff_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) access |-> apb_rsp.pslverr == !mapped(
      apb_req.paddr
  ));
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) error_access && !apb_req.pwrite |-> apb_rsp.prdata == '0);
  a_error_no_command :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) error_access || error_after[0] |-> strobes == '0);
  a_error_no_setting_change :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) error_after[0] |-> settings == settings_last);
  a_w1c_keeps_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   status_compare |-> ((status_read & ~status_cleared) & ~apb_rsp.prdata) == '0);
  a_w1c_clears_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   status_exact |-> apb_rsp.prdata == (status_read & ~status_cleared));
`endif
endmodule
