// Merger-private entry formats, record types and the capture order
package elt_merger_pkg;

  import elt_pkg::*;

  // Event FIFO entries: a tag, the whole capture and the event payload. A restart is
  // the first mark after a writer reset, so the read side can tell entries of a new
  // port life from old ones. A loss entry keeps its count in the capture field.
  localparam int unsigned EntryTagWidth = 2;
  localparam int unsigned EntryLossWidth = 16;
  localparam int unsigned CaptureWidth = $bits(elt_capture_t);

  typedef enum logic [EntryTagWidth-1:0] {
    TagEvent   = 2'd0,
    TagMark    = 2'd1,
    TagLoss    = 2'd2,
    TagRestart = 2'd3
  } elt_entry_tag_e;

  // Event payloads as carried in the FIFO
  typedef struct packed {
    logic [1:0]              kind;
    logic                    locked;
    logic                    speculative;
    logic                    two_step;
    logic [FrameIdWidth-1:0] frame_id;
  } elt_tx_payload_t;

  // RX events travel without the reserved bits of the PTP fields
  typedef struct packed {
    logic        locked;
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] sequence_id;
  } elt_rx_payload_t;

  localparam int unsigned TxPayloadWidth = $bits(elt_tx_payload_t);
  localparam int unsigned RxPayloadWidth = $bits(elt_rx_payload_t);
  localparam int unsigned EntryPayloadWidth =
      TxPayloadWidth > RxPayloadWidth ? TxPayloadWidth : RxPayloadWidth;

  typedef struct packed {
    elt_entry_tag_e               tag;
    elt_capture_t                 capture;
    logic [EntryPayloadWidth-1:0] payload;
  } elt_entry_t;

  // Rows of each stream's FIFO. Stream 0 is TX and stream 1 is RX.
  localparam int unsigned StreamRows = 32;
  localparam int unsigned StreamTx = 0;
  localparam int unsigned StreamRx = 1;

  // Record on the read side, before extension. An inclusion record is marked at_last
  // and takes the time of the last record written at the output.
  typedef struct packed {
    elt_kind_e               kind;
    logic [1:0]              port;
    logic                    speculative;
    logic                    unlocked;
    logic                    two_step;
    logic                    at_last;
    elt_capture_t            key;
    logic [PayloadWidth-1:0] payload;
  } elt_merger_rec_t;

  // Time in 1/16 ns within a second
  localparam int unsigned FineWidth = NsWidth + SubNsWidth;
  localparam logic [FineWidth-1:0] FinePerSec = {NsPerSec, {SubNsWidth{1'b0}}};

  // Capture order: epoch first, then seconds, both wrap-safe, then the fine time.
  // Valid while the two captures are less than 8 epochs and 512 s apart.
  function automatic logic capture_before(elt_capture_t a, elt_capture_t b);
    logic [ EpochWidth-1:0] epoch_diff;
    logic [LowSecWidth-1:0] sec_diff;
    epoch_diff = a.epoch - b.epoch;
    sec_diff   = a.sec - b.sec;
    if (epoch_diff != '0) begin
      return epoch_diff[EpochWidth-1];
    end
    if (sec_diff != '0) begin
      return sec_diff[LowSecWidth-1];
    end
    return {a.ns, a.subns} < {b.ns, b.subns};
  endfunction

  // Release order on the narrowed key: the epoch modulo 16, the parity of the second and
  // the time within the second. Two keys of one epoch must be less than a second apart,
  // which holds for everything at or above the last released record. With the parities
  // different, the key with the larger fine time is in the earlier second.
  function automatic logic key_before(elt_capture_t a, elt_capture_t b);
    logic [EpochWidth-1:0] epoch_diff;
    logic                  fine_less;
    logic                  fine_equal;
    epoch_diff = a.epoch - b.epoch;
    fine_less  = {a.ns, a.subns} < {b.ns, b.subns};
    fine_equal = {a.ns, a.subns} == {b.ns, b.subns};
    if (epoch_diff != '0) begin
      return epoch_diff[EpochWidth-1];
    end
    if (a.sec[0] == b.sec[0]) begin
      return fine_less;
    end
    return !fine_less && !fine_equal;
  endfunction

  // The same order as key_before, with the fine time compared in four groups that ripple
  // side by side, the highest unequal group deciding. The pre-merge's stream choice drives
  // the FIFO read in the same cycle, and a plain compare was mapped as one ripple chain of
  // about 1 ns.
  localparam int unsigned FineGroups = 4;
  localparam int unsigned FineGroupWidth = (FineWidth + FineGroups - 1) / FineGroups;
  localparam int unsigned FinePaddedWidth = FineGroups * FineGroupWidth;

  function automatic logic key_before_grouped(elt_capture_t a, elt_capture_t b);
    logic [     EpochWidth-1:0] epoch_diff;
    logic [FinePaddedWidth-1:0] a_fine;
    logic [FinePaddedWidth-1:0] b_fine;
    logic [     FineGroups-1:0] group_less;
    logic [     FineGroups-1:0] group_equal;
    logic                       fine_less;
    logic                       fine_equal;
    epoch_diff = a.epoch - b.epoch;
    a_fine     = FinePaddedWidth'({a.ns, a.subns});
    b_fine     = FinePaddedWidth'({b.ns, b.subns});
    for (int g = 0; g < FineGroups; g++) begin
      group_less[g]  = a_fine[g*FineGroupWidth+:FineGroupWidth] <
                       b_fine[g*FineGroupWidth+:FineGroupWidth];
      group_equal[g] = a_fine[g*FineGroupWidth+:FineGroupWidth] ==
                       b_fine[g*FineGroupWidth+:FineGroupWidth];
    end

    fine_less = group_less[0];
    for (int g = 1; g < FineGroups; g++) begin
      fine_less = group_less[g] || (group_equal[g] && fine_less);
    end
    fine_equal = &group_equal;

    if (epoch_diff != '0) begin
      return epoch_diff[EpochWidth-1];
    end
    if (a.sec[0] == b.sec[0]) begin
      return fine_less;
    end
    return !fine_less && !fine_equal;
  endfunction

  // Epochs that may meet in release: the current, the previous and, while a step is
  // pending, the next one, which a port can reach up to 100 ns before the PHC
  function automatic logic epoch_live(logic [EpochWidth-1:0] epoch, logic [EpochWidth-1:0] current,
                                      logic step_pending);
    return epoch == current || epoch == current - 1'b1 || (step_pending && epoch == current + 1'b1);
  endfunction

endpackage
