// Latency histogram registers, decoded from the APB window at 0x600
//
// The register block forwards the window's read value and hit from here, so
// reads and errors follow its timing. Commands and the HIST_DATA address
// step act in the setup phase, and plain writes at the end of the access
// phase.
module elt_hist_regs
  import elt_pkg::*;
  import elt_hist_pkg::*;
#(
    parameter elt_cfg_t Cfg = ExtendedCfg,
    parameter type apb_req_t = elt_apb_req_t
) (
    input logic clk,
    input logic rst_n,

    // APB, seen beside the register block
    input  apb_req_t                    apb_req,
    input  logic                        apb_ready,
    output logic     [ApbDataWidth-1:0] read_value,
    output logic                        read_hit,
    output logic                        irq,

    // Settings
    output logic                                          enable,
    output logic [Cfg.NumPorts-1:0][HistLatencyWidth-1:0] base,
    output logic [Cfg.NumPorts-1:0][  HistShiftWidth-1:0] shift,

    // Commands and status of the banks
    output logic       swap_cmd,
    output logic       clear_cmd,
    input  logic       active,
    input  logic       clearing,
    input  logic       ready,
    input  logic       init,
    input  logic [7:0] init_dropped,
    input  logic       swap_refused,
    input  logic       swap_done,
    input  logic       clear_done,

    // Indirect read
    output elt_hist_addr_t                    host_addr,
    output elt_hist_addr_t                    host_addr_next,
    input  logic           [ApbDataWidth-1:0] host_word
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned DataWidth = ApbDataWidth;
  localparam int unsigned WordWidth = 4;
  localparam int unsigned EventCount = 3;
  localparam logic [5:0] Window = 6'h18;

  localparam logic [WordWidth-1:0] CtrlWord = 4'd0;
  localparam logic [WordWidth-1:0] CmdWord = 4'd1;
  localparam logic [WordWidth-1:0] StatusWord = 4'd2;
  localparam logic [WordWidth-1:0] IntEnWord = 4'd3;
  localparam logic [WordWidth-1:0] AddrWord = 4'd4;
  localparam logic [WordWidth-1:0] DataWord = 4'd5;

  // APB phases, as in the register block
  logic [WordWidth-1:0] word;
  logic                 in_window;
  logic                 decode;
  logic                 write;
  logic [DataWidth-1:0] byte_mask;
  logic                 port_word;
  logic [          1:0] word_port;

  assign word = apb_req.paddr[WordWidth+1:2];
  assign in_window = apb_req.paddr[ApbAddrWidth-1:6] == Window && apb_req.paddr[1:0] == 2'b00;
  assign decode = apb_req.psel && (!apb_req.penable || !apb_ready) && in_window;
  assign write = apb_req.psel && apb_req.penable && apb_ready && apb_req.pwrite && in_window;
  assign port_word = word[WordWidth-1] && (32'(word[2:1]) < NumPorts);
  assign word_port = word[2:1];

  for (genvar b = 0; b < DataWidth / 8; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{apb_req.pstrb[b]}};
  end

  logic [DataWidth-1:0] wdata;
  assign wdata = apb_req.pwdata & byte_mask;

  // Commands
  assign swap_cmd = decode && apb_req.pwrite && word == CmdWord && wdata[0];
  assign clear_cmd = decode && apb_req.pwrite && word == CmdWord && wdata[1];

  // Settings, written through a clock gate per byte lane
  localparam int unsigned Lanes = DataWidth / 8;

  logic [     Lanes-1:0]                       write_lanes;
  logic [ DataWidth-1:0]                       ctrl_value;
  logic [ DataWidth-1:0]                       int_en_value;
  logic [  NumPorts-1:0][       DataWidth-1:0] base_value;
  logic [  NumPorts-1:0][       DataWidth-1:0] shift_value;
  logic                                        enable_q;
  logic [EventCount-1:0]                       int_en_q;
  logic [  NumPorts-1:0][HistLatencyWidth-1:0] base_q;
  logic [  NumPorts-1:0][  HistShiftWidth-1:0] shift_q;

  assign write_lanes = {Lanes{write}} & apb_req.pstrb;

  elt_regs_field #(
      .Width(1)
  ) u_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .write(write_lanes & {Lanes{word == CtrlWord}}),
      .data (apb_req.pwdata),
      .value(ctrl_value)
  );

  elt_regs_field #(
      .Width(EventCount)
  ) u_int_en (
      .clk  (clk),
      .rst_n(rst_n),
      .write(write_lanes & {Lanes{word == IntEnWord}}),
      .data (apb_req.pwdata),
      .value(int_en_value)
  );

  assign enable_q = ctrl_value[0];
  assign int_en_q = int_en_value[EventCount-1:0];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic base_word;
    logic shift_word;

    assign base_word  = port_word && word_port == 2'(p) && !word[0];
    assign shift_word = port_word && word_port == 2'(p) && word[0];

    elt_regs_field #(
        .Width(HistLatencyWidth)
    ) u_base (
        .clk  (clk),
        .rst_n(rst_n),
        .write(write_lanes & {Lanes{base_word}}),
        .data (apb_req.pwdata),
        .value(base_value[p])
    );

    elt_regs_field #(
        .Width(HistShiftWidth)
    ) u_shift (
        .clk  (clk),
        .rst_n(rst_n),
        .write(write_lanes & {Lanes{shift_word}}),
        .data (apb_req.pwdata),
        .value(shift_value[p])
    );

    assign base_q[p]  = base_value[p][HistLatencyWidth-1:0];
    assign shift_q[p] = shift_value[p][HistShiftWidth-1:0];
  end

  // Status: three W1C events, a hardware set wins over a clear
  logic [EventCount-1:0] events_q;
  logic [EventCount-1:0] event_set;
  logic [EventCount-1:0] event_clear;
  logic                  irq_q;

  assign event_set   = {clear_done, swap_done, swap_refused};
  assign event_clear = (write && word == StatusWord) ? wdata[EventCount-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      events_q <= (events_q & ~event_clear) | event_set;
      irq_q    <= |(events_q & int_en_q);
    end
  end

  // Indirect address, stepped by every HIST_DATA read. After the last word
  // of a port, or any index past it, it goes to the next port's first word.
  elt_hist_addr_t addr_q;
  elt_hist_addr_t addr_step;
  logic           data_read;

  assign data_read = decode && !apb_req.pwrite && word == DataWord;

  always_comb begin
    addr_step = addr_q;
    if (addr_q.index >= HistIndexLast) begin
      addr_step.index = '0;
      addr_step.port  = addr_q.port + 1'b1;
    end else begin
      addr_step.index = addr_q.index + 1'b1;
    end
  end

  always_comb begin
    host_addr_next = addr_q;
    if (write && word == AddrWord) begin
      if (apb_req.pstrb[0]) begin
        host_addr_next.index   = apb_req.pwdata[6:0];
        host_addr_next.port[0] = apb_req.pwdata[7];
      end
      if (apb_req.pstrb[1]) begin
        host_addr_next.port[1] = apb_req.pwdata[8];
        host_addr_next.bank    = apb_req.pwdata[12];
      end
    end else if (data_read) begin
      host_addr_next = addr_step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q <= '0;
    end else begin
      addr_q <= host_addr_next;
    end
  end

  // Read multiplexer
  always_comb begin
    read_value = '0;
    read_hit   = in_window;
    if (port_word) begin
      read_value = word[0] ? shift_value[word_port] : base_value[word_port];
    end else begin
      case (word)
        CtrlWord:  read_value = ctrl_value;
        CmdWord:   read_value = '0;
        StatusWord: begin
          read_value = {8'b0, init_dropped, 4'b0, init, ready, clearing, active, 5'b0, events_q};
        end
        IntEnWord: read_value = int_en_value;
        AddrWord:  read_value = {19'b0, addr_q.bank, 3'b0, addr_q.port, addr_q.index};
        DataWord:  read_value = host_word;
        default:   read_hit = 1'b0;
      endcase
    end
    if (!read_hit || apb_req.pwrite) begin
      read_value = '0;
    end
  end

  // pprot is ignored, and the top of a written word past the widest field
  logic unused_request;
  assign unused_request = ^{apb_req.pprot, wdata[DataWidth-1:EventCount]};

  assign irq            = irq_q;
  assign enable         = enable_q;
  assign base           = base_q;
  assign shift          = shift_q;
  assign host_addr      = addr_q;

`ifndef SYNTHESIS
  a_address_steps :
  assert property (@(posedge clk) disable iff (!rst_n) data_read |=> addr_q == $past(addr_step))
  else $error("HIST_DATA read did not step the address by one word");

  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(events_q & int_en_q)))
  else $error("histogram irq does not follow its events");
`endif

endmodule
