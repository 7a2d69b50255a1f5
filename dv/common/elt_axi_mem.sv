`timescale 1ns / 1fs
// Host memory model: AXI4 write slave with error ranges, stalls, latency and checks
//
// Settings follow the AXI memory model of "odma_pkg: Architecture and Design Description",
// section 3 (Verification components). Every alert is reported with $error and counted,
// so a test that ends with alerts fails.
module elt_axi_mem #(
  parameter type axi_req_t = elt_pkg::elt_axi_req_t,
  parameter type axi_rsp_t = elt_pkg::elt_axi_rsp_t,
  parameter int unsigned DataBytes = 16,
  parameter int unsigned MaxAccepted = 16
) (
  input  logic     clk,
  input  logic     rst_n,
  input  axi_req_t axi_req,
  output axi_rsp_t axi_rsp
);

  localparam int unsigned NumErrorRanges = 8;
  localparam int unsigned NumWindows = 4;
  localparam int unsigned NumFrozen = 2;
  localparam int unsigned PageBytes = 4096;
  localparam logic [2:0] BeatSize = 3'($clog2(DataBytes));

  typedef longint unsigned addr_t;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned received;
    logic [1:0]  resp;
  } burst_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
  } response_t;

  // Storage and byte history
  byte unsigned          mem                 [        addr_t];
  bit                    written             [        addr_t];

  // Settings
  bit                    error_on            [NumErrorRanges];
  addr_t                 error_first         [NumErrorRanges];
  addr_t                 error_last          [NumErrorRanges];
  logic            [1:0] error_resp          [NumErrorRanges];
  bit                    window_on           [    NumWindows];
  addr_t                 window_first        [    NumWindows];
  addr_t                 window_last         [    NumWindows];
  bit                    frozen_on           [     NumFrozen];
  addr_t                 frozen_first        [     NumFrozen];
  addr_t                 frozen_last         [     NumFrozen];
  int unsigned           max_beats = 256;
  int unsigned           stall_percent = 0;
  int unsigned           latency = 0;
  bit                    quiet = 0;

  // Statistics
  int unsigned           alerts = 0;
  int unsigned           bursts = 0;
  int unsigned           beats = 0;
  int unsigned           error_bursts = 0;
  longint unsigned       bytes_written = 0;
  int unsigned           max_outstanding = 0;
  longint unsigned       cycle = 0;

  burst_t                aw_queue            [             $];
  response_t             b_queue             [             $];

  initial begin
    for (int i = 0; i < NumErrorRanges; i++) error_on[i] = 0;
    for (int i = 0; i < NumFrozen; i++) frozen_on[i] = 0;
    for (int i = 0; i < NumWindows; i++) window_on[i] = 0;
    window_on[0] = 1;
    window_first[0] = 0;
    window_last[0] = '1;
  end

  // Settings
  function automatic void set_error(int idx, addr_t first, addr_t last, logic [1:0] resp);
    error_on[idx] = 1;
    error_first[idx] = first;
    error_last[idx] = last;
    error_resp[idx] = resp;
  endfunction

  function automatic void clear_error(int idx);
    error_on[idx] = 0;
  endfunction

  // Window 0 covers the whole space until it is set
  function automatic void set_window(int idx, addr_t first, addr_t last);
    window_on[idx] = 1;
    window_first[idx] = first;
    window_last[idx] = last;
  endfunction

  function automatic void clear_window(int idx);
    window_on[idx] = 0;
  endfunction

  // A strobed byte in a frozen range that changes its value raises an alert
  function automatic void set_frozen(int idx, addr_t first, addr_t last);
    frozen_on[idx] = 1;
    frozen_first[idx] = first;
    frozen_last[idx] = last;
  endfunction

  function automatic void clear_frozen(int idx);
    frozen_on[idx] = 0;
  endfunction

  function automatic void set_max_beats(int unsigned n);
    max_beats = n;
  endfunction

  function automatic void set_stall(int unsigned percent);
    stall_percent = (percent > 90) ? 90 : percent;
  endfunction

  function automatic void set_latency(int unsigned cycles);
    latency = cycles;
  endfunction

  // Backdoor
  function automatic void write8(addr_t addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function automatic byte unsigned read8(addr_t addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic int unsigned read32(addr_t addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read8(addr + addr_t'(i));
    return value;
  endfunction

  function automatic bit was_written(addr_t addr);
    return written.exists(addr);
  endfunction

  function automatic int unsigned written_in(addr_t first, addr_t last);
    int unsigned count = 0;
    for (addr_t a = first; a <= last; a++) if (written.exists(a)) count++;
    return count;
  endfunction

  function automatic void clear_memory();
    mem.delete();
    written.delete();
  endfunction

  function automatic void clear_stats();
    bursts = 0;
    beats = 0;
    error_bursts = 0;
    bytes_written = 0;
    max_outstanding = 0;
  endfunction

  function automatic int unsigned outstanding();
    return aw_queue.size() + b_queue.size();
  endfunction

  function automatic void alert(string message);
    alerts++;
    $error("elt_axi_mem: %s", message);
  endfunction

  function automatic logic [1:0] error_at(addr_t addr);
    for (int i = 0; i < NumErrorRanges; i++) begin
      if (error_on[i] && addr >= error_first[i] && addr <= error_last[i]) return error_resp[i];
    end
    return elt_pkg::AxiRespOkay;
  endfunction

  function automatic bit in_window(addr_t addr);
    for (int i = 0; i < NumWindows; i++) begin
      if (window_on[i] && addr >= window_first[i] && addr <= window_last[i]) return 1;
    end
    return 0;
  endfunction

  function automatic bit in_frozen(addr_t addr);
    for (int i = 0; i < NumFrozen; i++) begin
      if (frozen_on[i] && addr >= frozen_first[i] && addr <= frozen_last[i]) return 1;
    end
    return 0;
  endfunction

  function automatic bit stall_now();
    return stall_percent != 0 && ($urandom_range(99) < stall_percent);
  endfunction

  // Address checks
  function automatic void check_address(addr_t addr, int unsigned len, logic [2:0] size,
                                        logic [1:0] burst);
    addr_t first_page;
    addr_t last_page;
    if (burst != elt_pkg::AxiBurstIncr) alert($sformatf("burst type %0d at 0x%0h", burst, addr));
    if (size != BeatSize) alert($sformatf("AWSIZE %0d at 0x%0h", size, addr));
    if (len + 1 > max_beats) alert($sformatf("%0d beats at 0x%0h", len + 1, addr));
    first_page = addr / PageBytes;
    last_page = ((addr & ~addr_t'(DataBytes - 1)) + addr_t'((len + 1) * DataBytes) - 1) / PageBytes;
    if (first_page != last_page)
      alert($sformatf("burst of %0d beats at 0x%0h crosses 4 KB", len + 1, addr));
  endfunction

  // One write beat of the oldest burst: an error range blocks the whole beat and fails the burst
  function automatic void write_beat(input logic [8*DataBytes-1:0] data,
                                     input logic [DataBytes-1:0] strb, input logic last);
    burst_t burst;
    addr_t base;
    logic [1:0] resp;
    bit is_last;
    burst = aw_queue[0];
    base = (burst.addr & ~addr_t'(DataBytes - 1)) + addr_t'(burst.received * DataBytes);
    is_last = burst.received + 1 == burst.beats;
    if (last != is_last)
      alert($sformatf(
            "WLAST %0d on beat %0d of %0d at 0x%0h", last, burst.received, burst.beats, burst.addr
            ));
    if (burst.received == 0) begin
      for (int i = 0; i < DataBytes; i++) begin
        if (strb[i] && addr_t'(i) < (burst.addr & addr_t'(DataBytes - 1))) begin
          alert($sformatf("strobe below the start address 0x%0h", burst.addr));
        end
      end
    end
    resp = elt_pkg::AxiRespOkay;
    for (int i = 0; i < DataBytes; i++) begin
      if (strb[i] && error_at(base + addr_t'(i)) != elt_pkg::AxiRespOkay)
        resp = error_at(base + addr_t'(i));
    end
    if (resp != elt_pkg::AxiRespOkay) begin
      if (burst.resp == elt_pkg::AxiRespOkay) burst.resp = resp;
    end else begin
      for (int i = 0; i < DataBytes; i++) begin
        addr_t a;
        if (!strb[i]) continue;
        a = base + addr_t'(i);
        if (!in_window(a)) alert($sformatf("write to 0x%0h outside the window", a));
        if (in_frozen(a) && read8(a) != data[8*i+:8]) begin
          alert($sformatf(
                "frozen byte 0x%0h changed from 0x%02h to 0x%02h", a, read8(a), data[8*i+:8]));
        end
        mem[a] = data[8*i+:8];
        written[a] = 1;
        bytes_written++;
      end
    end
    burst.received++;
    beats++;
    aw_queue[0] = burst;
  endfunction

  // Channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      axi_rsp <= '0;
    end else begin
      burst_t burst;
      cycle++;

      // Address
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        check_address(axi_req.aw.addr, axi_req.aw.len, axi_req.aw.size, axi_req.aw.burst);
        burst.addr = axi_req.aw.addr;
        burst.beats = int'(axi_req.aw.len) + 1;
        burst.received = 0;
        burst.resp = elt_pkg::AxiRespOkay;
        aw_queue.push_back(burst);
        bursts++;
      end

      // Data, only for an accepted address
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (aw_queue.size() == 0) begin
          alert("write data without an accepted burst");
        end else begin
          write_beat(axi_req.w.data, axi_req.w.strb, axi_req.w.last);
          if (aw_queue[0].received == aw_queue[0].beats) begin
            response_t response;
            if (aw_queue[0].resp != elt_pkg::AxiRespOkay) error_bursts++;
            response.due  = cycle + latency;
            response.resp = aw_queue[0].resp;
            b_queue.push_back(response);
            void'(aw_queue.pop_front());
          end
        end
      end

      // Response, held until taken
      if (axi_rsp.b_valid && axi_req.b_ready) void'(b_queue.pop_front());
      if (!(axi_rsp.b_valid && !axi_req.b_ready)) begin
        if (b_queue.size() > 0 && b_queue[0].due <= cycle && !stall_now()) begin
          axi_rsp.b_valid <= 1'b1;
          axi_rsp.b_resp <= b_queue[0].resp;
          axi_rsp.b_id <= '0;
        end else begin
          axi_rsp.b_valid <= 1'b0;
        end
      end

      if (outstanding() > max_outstanding) max_outstanding = outstanding();

      // Ready for the next cycle
      axi_rsp.aw_ready <= (outstanding() < MaxAccepted) && !stall_now();
      axi_rsp.w_ready  <= (aw_queue.size() > 0) && !stall_now();
    end
  end

endmodule
