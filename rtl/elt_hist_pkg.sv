// Latency histogram types: samples, crossing entries and the indirect address
package elt_hist_pkg;

  // Latency in 1/16 ns, clamped to all ones
  localparam int unsigned HistLatencyWidth = 28;
  localparam logic [HistLatencyWidth-1:0] HistLatencyMax = '1;

  // Bins per port, and the words a port shows behind HIST_DATA
  localparam int unsigned HistBins = 64;
  localparam int unsigned HistBinWidth = $clog2(HistBins);
  localparam int unsigned HistIndexWidth = 7;
  localparam int unsigned HistShiftWidth = 5;
  localparam int unsigned HistCountWidth = 32;
  localparam int unsigned HistSumWidth = 64;
  localparam int unsigned HistPortWidth = 2;

  // Entry codes: a binned sample, one of the four causes, or a loss count
  typedef enum logic [2:0] {
    HistBinned          = 3'd0,
    HistEpochMismatch   = 3'd1,
    HistPortUnlocked    = 3'd2,
    HistTriggerUnlocked = 3'd3,
    HistTriggerLate     = 3'd4,
    HistLost            = 3'd5
  } elt_hist_code_e;

  // The value is the latency of a sample and the count of a loss entry
  typedef struct packed {
    elt_hist_code_e              code;
    logic [HistLatencyWidth-1:0] value;
  } elt_hist_entry_t;

  typedef struct packed {
    logic            valid;
    elt_hist_entry_t entry;
  } elt_hist_sample_t;

  // HIST_ADDR
  typedef struct packed {
    logic                      bank;
    logic [HistPortWidth-1:0]  port;
    logic [HistIndexWidth-1:0] index;
  } elt_hist_addr_t;

  // Word indices of the statistics
  localparam logic [HistIndexWidth-1:0] HistIndexBinned = 7'd64;
  localparam logic [HistIndexWidth-1:0] HistIndexFirstCause = 7'd69;
  localparam logic [HistIndexWidth-1:0] HistIndexLast = 7'd73;

endpackage
