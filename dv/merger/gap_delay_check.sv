// Delay of a gap record behind the first loss it reports
module gap_delay_check
  import elt_pkg::*;
#(
    parameter int unsigned GapBound = 17
) (
    input logic                clk,
    input logic                rst_n,
    input logic                log_ready,
    input elt_log_rec_t        log_rec,
    input logic         [31:0] lost_count
);

  // Counted losses that no gap record has reported yet start the clock, and a full log
  // buffer in the meantime takes the case out of the check
  logic        [31:0] reported = '0;
  int unsigned        waiting = 0;
  bit                 room = 1'b1;
  int unsigned        late = 0;
  int unsigned        at_bound = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reported <= '0;
      waiting  <= 0;
      room     <= 1'b1;
    end else if (log_rec.valid && log_rec.long_rec && log_rec.data[2:0] == KindGap) begin
      if (room && waiting == GapBound) at_bound++;
      reported <= reported + log_rec.data[127:96];
      waiting  <= 0;
      room     <= 1'b1;
    end else if (lost_count != reported) begin
      if (room && waiting == GapBound) begin
        late++;
        $display("%t: gap record still not written %0d cycles after its first loss", $realtime,
                 GapBound + 1);
      end
      waiting <= waiting + 1;
      if (!log_ready) room <= 1'b0;
    end
  end

endmodule
