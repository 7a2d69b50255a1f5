Eltanin-TSU interface specification
===================================

Eltanin-TSU keeps one PTP hardware clock (PHC) in the core clock domain and a
local time counter beside each of four 25GbE MAC clients. It stamps TX frame
starts, order-engine decisions and RX frames in the MAC clock, orders the
stamped events into a time-ordered audit log, and writes the log to a ring in
host memory through a 128-bit AXI4 write master. Software sees the block
through a 32-bit APB4 register map. This page gives everything that is visible
at the ports and registers, and is the reference for verification.

Clocks and resets
-----------------

=================  =========================  ===================================
Domain             Clock                      Reset
=================  =========================  ===================================
core               ``clk``, 360 MHz           ``rst_n``
port p (0 to 3)    ``port_clk[p]``,           ``port_rst_n[p]``, and the core reset
                   390.625 MHz
=================  =========================  ===================================

All clocks are asynchronous to each other. Every reset is active low, is
asserted asynchronously and is released synchronously in its own domain. The
core reset also resets every port's stamping logic.

+-------------------+---------------------------------------------------------------+
| Reset             | Effect                                                        |
+===================+===============================================================+
| ``rst_n`` alone   | Registers, PHC, merger, log buffer and DMA return to their    |
|                   | reset values. No APB transfer completes (``pready`` is low)   |
|                   | and no AXI request is made while it is asserted. Each port's  |
|                   | stamping logic is held in reset, so TX and RX traffic passes  |
|                   | unchanged and nothing is recorded until the core leaves reset |
|                   | and the ports reacquire.                                      |
+-------------------+---------------------------------------------------------------+
| ``port_rst_n[p]`` | Port p's local time, TX stamping and event writers return to  |
| alone             | reset. ``tx_client_ready[p]`` is low, ``tx_mac[p].tvalid`` is |
|                   | low and ``rx_client[p].tvalid`` is low while it is asserted.  |
|                   | Events port p wrote before the reset are still delivered. The |
|                   | port's streams are excluded (exclusion record) and included   |
|                   | again after the port reacquires (inclusion record). The rest  |
|                   | of the block runs on.                                         |
+-------------------+---------------------------------------------------------------+

The TX stream closes as soon as ``port_rst_n[p]`` falls, and the event writer
stops two port cycles later, so the stamps of frames that the MAC took just
before the reset are still recorded. The writer starts again one port cycle
before the TX stream opens, so the first frame after a reset is recorded (as
lost while the port is not yet acquired). A decision offered while the port is
in reset is ignored. The port's settings (enable and latencies) are kept
through a port reset and cleared only by the core reset.

Top-level ports
---------------

The structs are defined in ``elt_pkg`` and are type parameters of ``elt_tsu``.

====================== ====  ==========================  ===================================
Port                   Dir   Type                        Description
====================== ====  ==========================  ===================================
``clk``                in    logic                       core clock
``rst_n``              in    logic                       core reset
``apb_req``            in    ``elt_apb_req_t``           APB4 request (12-bit address)
``apb_rsp``            out   ``elt_apb_rsp_t``           APB4 response
``irq``                out   logic                       interrupt, level, registered
``axi_req``            out   ``elt_axi_req_t``           AXI4 AW, W and B-ready
``axi_rsp``            in    ``elt_axi_rsp_t``           AXI4 AW-ready, W-ready and B
``ref_in``             in    logic                       periodic reference input
``pps_out``            out   logic                       periodic output
``port_clk[p]``        in    logic                       MAC-client clock of port p
``port_rst_n[p]``      in    logic                       reset of port p
``tx_client[p]``       in    ``elt_axis_tx_t``           TX stream from the order engine
``tx_client_ready[p]`` out   logic                       TX ready to the order engine
``tx_mac[p]``          out   ``elt_axis_tx_t``           TX stream to the MAC
``tx_mac_ready[p]``    in    logic                       TX ready from the MAC
``decision[p]``        in    ``elt_decision_t``          commit or abort, no ready
``rx_mac[p]``          in    ``elt_axis_rx_t``           RX stream from the MAC, no ready
``rx_client[p]``       out   ``elt_axis_rx_client_t``    RX stream with stamp sideband
====================== ====  ==========================  ===================================

TX stream
~~~~~~~~~

The TX stream is 64-bit AXI4-Stream (``tvalid``, ``tdata``, ``tkeep``,
``tlast``, ``tuser``) in ``port_clk[p]``. It passes from ``tx_client`` to
``tx_mac`` with no added stall, and ``tx_client_ready`` follows
``tx_mac_ready``. ``tuser`` is read on the first beat of a frame only and
carries the frame ID (32 bits), the speculative flag and the two-step request.

The first beat of a frame accepted by the MAC (``tx_mac.tvalid`` and
``tx_mac_ready`` both high, after reset or after a beat with ``tlast``) is the
start of frame (SOF). Its stamp is the port's local time in that cycle plus the
port's egress latency. This is the time of the first byte at the line.

Decisions
~~~~~~~~~

``decision[p]`` is valid for one ``port_clk[p]`` cycle per decision, with
``is_abort`` (0 commit, 1 abort) and the frame ID. It has no ready. A decision
is stamped the same way as a SOF, in the cycle its ``valid`` is high. A
decision in the SOF cycle of the next frame gives two events with the same
stamp, and the decision is ordered first.

RX stream
~~~~~~~~~

The RX stream has no ready. ``rx_client`` repeats ``rx_mac`` one or more
cycles later and adds a stamp sideband, valid with the frame's last beat: the
SOF time at the line (local time of the first beat minus the ingress latency),
with epoch, full 48-bit seconds, nanoseconds, sub-nanosecond and the lock flag.
Without RX stamping the sideband is zero.

Time formats
------------

===================  ==========================================================
Quantity             Format
===================  ==========================================================
PHC time             48-bit seconds, 30-bit nanoseconds (0 to 999,999,999),
                     32-bit fraction of a nanosecond
Addend               40 bits, 8 integer and 32 fraction bits of a nanosecond,
                     0x02_C71C71C7 (2.7778 ns) at reset
Frequency adjust     signed 32 bits in units of 2^-16 ppm
Step                 signed 48-bit seconds (two's complement) plus nanoseconds
                     0 to 999,999,999 (-0.5 s is seconds -1, nanoseconds
                     500,000,000)
Capture              4-bit epoch, 10-bit seconds, 30-bit nanoseconds, 4-bit
                     sub-nanosecond (1/16 ns, truncated)
Latency              unsigned 15 bits in units of 2^-8 ns (0 to 127.996 ns)
===================  ==========================================================

The PHC advances by the addend every core cycle. The effective addend is
``base + round(base x adj x 2^-16 x 10^-6)`` and is within one addend LSB of
that exact value for every frequency word. A new frequency word takes effect
within 100 core cycles of the write, in one step.

Steps
~~~~~

A step command, a time write and a servo step are all scheduled. The request
picks the application time T = now + 2,000 ns. The PHC applies the step in the
first cycle its time reaches T, and the epoch increments (modulo 16) in that
cycle. Each included port applies the same step when its own local time
reaches T. Its local time shows the stepped value and the new epoch two MAC
cycles after the first cycle in which it is at or past T, and that value is
the unstepped time of the cycle plus the step, so the port's time is
continuous in either epoch. A time write is converted to the step equal to the
written time minus the PHC time when the request takes effect, so the PHC
reads as the written time plus the time elapsed since then once the step
applies.

The request takes effect two core cycles after the access phase of the
write to STEP_SEC_HI or SET_SEC_HI. T is the PHC's seconds and nanoseconds in
that cycle (the fraction dropped) plus 2,000 ns, and a time write subtracts
the PHC time of that same cycle. A time write therefore reads, once the step
has applied, as the written time plus the time elapsed since that cycle.

Only one step is pending at a time. A step or time write requested while one
is pending is refused and sets ``STATUS.STEP_REFUSED``. When requests meet in
one cycle, a step wins over a time write, which wins over a servo step, and
the others are refused. A step completes (``STATUS.STEP_DONE``) when T has
passed and every port that was included at the request, and still is, has
applied it. Ports that are not included are not waited for, so a port whose
clock stops during a step cannot hold it pending.

A slew adds an extra amount to the addend every cycle until a signed offset is
consumed. The extra is ``SLEW_RATE`` ppm of the addend base (1 to 500 ppm), so
time stays monotonic and its rate excess never exceeds 500 ppm.

Lock
~~~~

========================  ======================================================
Rule                      Value
========================  ======================================================
acquired                  port error under 100 ns
locked                    filtered error under 0.75 ns for 32 markers
loses lock                filtered error above 1.25 ns, or no marker for
                          256 core cycles
loses acquisition         no marker for ``TIMEOUT_BOUND`` core cycles (at
                          least 256), an error over 100 ns, or a port reset
marker period             256 MAC cycles
stamp accuracy target     1.5 ns from the true line time, after lock
========================  ======================================================

A port is not made acquired while a step is pending, and an acquisition that
is under way when a step applies is restarted from the new PHC time and epoch.

The clock-stop bound is counted in core cycles from the cycle in which the
core half detects a port's marker. A port whose next marker has not been
detected 256 cycles later loses lock at once, so that stamps taken after its
clock resumes are marked unlocked. When ``TIMEOUT_BOUND`` cycles have passed
without a marker, the port loses acquisition and is reported as timed out
(``PORT_STATUS``, ``STATUS.PORT_TIMEOUT``) in the same cycle, and stays timed
out until it is acquired again. Markers arrive every 236 core cycles from a
port 100 ppm slow, give or take two for the synchronizer, so the bound has a
floor of 256 cycles, and a written value under 256 (0 included) acts as 256. A
value over 65,535 acts as 65,535 (182 us), far longer than any event FIFO can
wait. For example, with ``TIMEOUT_BOUND`` = 2,000 a stopped port loses lock
256 cycles after its last marker and is excluded 2,000 cycles after it. A port
whose clock pauses for less than the bound stays acquired until its next
marker shows the error.

A large error is removed by a port-only step applied 2,000 ns after the marker
that measured it. ``PORT_PHASE_ERR`` is the filtered error, a signed 24-bit
value in units of 2^-16 ns, sign-extended to 32 bits.

Audit log
---------

Events
~~~~~~

Every SOF, commit, abort and RX PTP event message becomes an event. Events of
port p are written in ``port_clk[p]`` into the port's TX or RX event FIFO and
read by the merger in the core clock. The merger emits records in
nondecreasing (epoch, time) order. A record is released only when every
included port's watermark has passed it, where a port's watermark is the
lower of its two streams' watermarks. A stream writes a watermark, with the
lowest time it can still produce, when it has been idle for 4 MAC cycles and
its FIFO is empty as seen by the writer.

Two-step TX SOF events (``tuser.two_step``) do not enter the log. They go to
the port's two-step completion FIFO, read over APB.

Event FIFO entries
~~~~~~~~~~~~~~~~~~

The entries are not visible at the ports, but their format sets the FIFO
depths and the loss behaviour. A TX entry is 54 bits and an RX entry 50
bits, with a 2-bit tag on top.

===  ========  ===============================================================
Tag  Entry     Body
===  ========  ===============================================================
0    event     payload in bits 51:15 (TX: kind, locked, speculative, two-step,
               frame ID) or 47:15 (RX: locked, PTP fields), and the time in
               bits 14:0 as a delta in 1/16 ns from the stream's previous
               entry (up to 2,047.9375 ns)
1    mark      the full 48-bit capture (epoch, 10-bit seconds, ns, sub-ns),
               written as a watermark and as the base for later deltas
2    loss      number of events dropped at the writer, 16 bits, saturating
3    restart   a mark that is the first entry after a writer reset
===  ========  ===============================================================

A mark is written first after a reset, on an epoch change, whenever a delta
does not fit, and as a watermark. The event that needed it follows with a
delta of 0.

The writer encodes each event in the cycle it arrives and writes at most one
entry per port cycle, from an output register. Behind that register the TX
writer can hold one more event, and a mark that is still to be written waits
in the writer's reference register. A decision and a SOF offered in one cycle
carry the same stamp, and both are kept even when the decision needs a mark.
The RX writer holds no second event, because an RX stream has at most one
event per frame. When the writer is empty and an event arrives in a new epoch
or after a restart, its mark is written to the FIFO in that same cycle, which
leaves room for an event in each of the following cycles.

An event is dropped and counted when, after that cycle's write, the writer
still holds a mark from an earlier cycle, or an event in the place the new
one would take (behind the output register for TX, in it for RX). The second
event of a cycle is also dropped when the output register is still taken.
No event is lost while the FIFO has room and a stream's events arrive in
cycles at least 3 port cycles apart, with one or two events in each. Nor is
one lost when a decision and a SOF open a new epoch at an empty writer and
an event follows in every cycle after them.

The writer decides on a watermark once 4 port cycles have passed with no
event and no write, nothing waits in the writer, no loss count is pending,
the FIFO is empty as it sees it, and its frontier is past the last written
time. The watermark carries the frontier of that fourth cycle and is written
in the next cycle, ahead of any event that arrives then. If that event opens
a new epoch or follows a restart, its own mark is written instead of the
watermark. A loss entry is written in a cycle when no mark or event waits.
Events still waiting at a port reset are added to the loss count.

Exclusion and inclusion
~~~~~~~~~~~~~~~~~~~~~~~

The two streams of a port are excluded and included together, and
``STREAM_INCL`` shows both bits of a port alike. A port is excluded when its
marker has not arrived for ``TIMEOUT_BOUND`` core cycles, when it is in
reset, and when it is no longer acquired or has been disabled.

Exclusion closes both streams at once. Their watermarks stop holding back
release, and the entries already in the two FIFOs are released in order with
the other ports. Then one exclusion record is written. It carries the port's
last watermark (the lower of the two streams' last watermarks), or the time
of the last released record when that is later. Entries still arriving after
the exclusion record, and every event of an excluded port, are counted as
lost. A port that keeps writing after it is closed (a disabled port, say) is
drained for at most 256 core cycles before its exclusion record.

A port is included again only on an acquisition that starts after its
exclusion. The merger waits for the port's acquired flag to be low at least
once after the exclusion, so a flag that stayed set through a timeout or a
disable does not count. The port must also have a watermark on each stream,
and no step may be pending. From then on its watermark holds back release.
Sixteen core cycles later its inclusion record is put in line at the time of
the last released record, and it is written once the port's watermark has
passed that time, with the epoch and time of the last released record at
that moment. Events of the port below the last released record are counted
as lost. A port whose acquisition ends before its inclusion record is put in
line goes back to excluded without a record.

Exclusion and inclusion records name the port, with the stream bit of the
payload 0.

Ordering rules
~~~~~~~~~~~~~~

The rules below settle the cases where ports, steps and exclusions meet.
They were checked on the Murphi models of the log (``make model``).

- Records of one port with equal (epoch, time) leave TX first. Records of
  different ports with equal (epoch, time) leave in an order that is not
  specified. The lower port goes first when both are waiting, but a record
  that becomes a port's head in the cycle an equal record of a higher port
  is released follows it.
- A record is compared with others on its epoch modulo 16, the parity of its
  seconds and its time within the second. This is exact for records less
  than 8 epochs and, within an epoch, less than one second apart. Events
  whose epoch is neither the current, the previous nor, while a step is
  pending, the next one are dropped before they are compared, and so is
  every record below the last released record.
- The merger accepts a scheduled step's epoch from the cycle the step is
  scheduled, because an acquired port can reach T up to 100 ns before the
  PHC does.
- A step is sent to, and waited for by, every acquired port, including one
  whose inclusion record is still to come.
- A port is acquired only on a marker captured in the PHC's current epoch
  and never while a step is pending.
- A port reset keeps the writer's loss count, like the FIFO pointers. Only
  the core reset clears it.
- After a core reset the last released record is taken as epoch 0, time 0
  (seconds 0, nanoseconds 0). An inclusion record written before any record
  has been released therefore carries epoch 0 and time 0, and so does a gap
  record written before any record.

Gap records
~~~~~~~~~~~

Every lost event, whether dropped at a full event FIFO, found late or
excluded at the merger, or not written because the log buffer was full, is
counted. Before the next record after a loss, one gap record is written with
the count of lost events in its payload. A gap record carries the epoch and
time of the last record written, so it never moves log time. Every captured
event therefore appears in the log exactly once or is counted in exactly one
gap record.

Lossless envelope
~~~~~~~~~~~~~~~~~

No event is lost while all of the following hold:

- egress latency plus the largest ingress latency is at most 160 ns;
- at most one RX frame in four is a PTP event message;
- the host ring has room and the AXI write latency is at most 2 us with up to
  30% of cycles stalled.

A TX event waits for the egress latency plus the largest ingress latency plus
about 40 ns of watermark, crossing and selection delay, so at most 200 ns.
Minimum-size frames (84 bytes on the line, 26.88 ns) give a SOF and a decision
per frame, 2 x 200 / 26.88 = 14.9 entries, which the 16-entry TX FIFO holds.
RX PTP events at one frame in four give 200 / (4 x 26.88) = 1.9 entries in
the 4-entry RX FIFO. Four ports at that load give 0.93 records per core cycle,
below the release rate of one per cycle.

Record formats
~~~~~~~~~~~~~~

The log is a stream of 8-byte and 16-byte records, little endian, packed back
to back in 8-byte units. A record may straddle the end of the ring. Bits 7:0
of the first word have the same layout in both formats.

16-byte record:

======  ===========  =========================================================
Word    Bits         Field
======  ===========  =========================================================
0       2:0          kind
0       3            size, 1
0       5:4          port
0       6            speculative
0       7            unlocked (stamp taken while the port was not locked)
0       11:8         epoch
0       15:12        sub-nanosecond (1/16 ns)
0       31:16        seconds 47:32
1       31:0         seconds 31:0
2       29:0         nanoseconds
2       31:30        zero
3       31:0         payload
======  ===========  =========================================================

8-byte record:

======  ===========  =========================================================
Word    Bits         Field
======  ===========  =========================================================
0       2:0          kind
0       3            size, 0
0       5:4          port
0       6            speculative
0       7            unlocked
0       31:8         delta from the previous record's time, in 1/16 ns
1       31:0         payload
======  ===========  =========================================================

A record is 8 bytes when its epoch equals the previous record's and its time
minus the previous record's time fits in 24 bits of 1/16 ns (up to 1.048 ms).
Otherwise, and for the first record after reset, it is 16 bytes. Gap,
exclusion and inclusion records are always 16 bytes, and count as the
previous record for the next one.

=====  ==============  ======================================================
Kind   Record          Payload
=====  ==============  ======================================================
0      TX SOF          frame ID
1      commit          frame ID
2      abort           frame ID
3      RX PTP event    bits 31:28 messageType, 23:16 domainNumber,
                       15:0 sequenceId
4      gap             number of lost events (port field 0)
5      exclusion       bit 0 stream (0 TX, 1 RX), bits 3:1 reason
6      inclusion       bit 0 stream (0 TX, 1 RX), bits 3:1 reason
=====  ==============  ======================================================

Exclusion reasons are 1 (marker timeout), 2 (port reset) and 3 (the port
is no longer acquired or has been disabled). The inclusion reason is 3
(acquired). A port whose clock stops is excluded with reason 1, because it
loses acquisition in the cycle its timeout is raised.

Host ring
---------

The host gives the ring base (4 KB aligned), its size as 2^``RING_LOG2``
bytes (4 KB to 1 GB) and its read pointer. Pointers are free-running 32-bit
byte counts, and a pointer's place in the ring is its value modulo the size.
The ring is full when the producer has issued exactly the ring size beyond
the read pointer. At most one producer-pointer write-back is outstanding. A
failed write-back halts the channel like a failed data burst and is sent
again after the restart. No buffer space is freed while the channel is
halted. A full ring stalls the engine. The log buffer then fills,
and further records are counted into a gap record.

The engine writes INCR bursts of 16-byte beats, at most 64 beats, never
across a 4 KB boundary or the ring end, with one AXI ID (0) and up to 16
bursts outstanding. Partial beats carry byte strobes in 8-byte units. Data is
counted as written only on an OKAY or EXOKAY response. ``RING_WRPTR`` is the
byte count written without a gap from the start. It is written back to
``WB_ADDR`` (a 4-byte write) only after every data burst below it has been
answered. A tail that is not a whole beat is sent after the log has been idle
for 64 cycles, and the rest of that beat is written by a later burst.

Every burst starts on a 16-byte boundary with ``AWSIZE`` 4 (16 bytes),
``AWBURST`` INCR and ``AWCACHE`` 0010, so that each response comes from the
memory itself. Strobes are set only on the 8-byte units that are new in a
beat. The write-back uses the beat at ``WB_ADDR`` rounded down to 16 bytes
with strobes on the four bytes at ``WB_ADDR``. While ``DMA_CTRL.enable`` is 0
the engine finishes the bursts it has issued and then issues nothing, not
even a write-back, so the pointer in host memory can lag ``RING_WRPTR`` until
the channel is enabled again.

An SLVERR or DECERR response halts the channel. The engine records the
failing burst's address and response, sets ``STATUS.DMA_ERROR``, collects the
responses of the bursts still outstanding and does not move ``RING_WRPTR``
past the failing burst. A write of ``DMA_CTRL.RESTART`` resumes from the
failing burst. No log data is lost.

Interrupt moderation raises ``STATUS.DMA_IRQ`` when the written-back pointer
has advanced by at least ``MOD_COUNT`` x 8 bytes since the last interrupt, or
``MOD_TIMER`` core cycles after the first write-back not yet signalled. A
zero value turns that trigger off.

APB register map
----------------

The slave has no wait states (``pready`` is high in every access phase outside
reset). Every unmapped or misaligned address returns ``pslverr`` with read
data 0 and changes no state. Writes to read-only registers are ignored
without an error. ``pstrb`` selects the bytes written, and a command register
acts on the merged value. ``pprot`` is ignored. Read data is selected, and
the side effects of a read (the TIME_NS shadow latch and the TS_FRAME_ID pop)
take place, in the setup phase of the transfer. A field given without a bit
range uses all 32 bits. The registers of a unit that a
build leaves out stay mapped, read 0 and ignore writes.

Access policies: RW read and write, RO read only, W1C write one to clear, W1S
write one to start (reads 0), RC read with a side effect, SH read from a
shadow. Volatile registers change without an APB write.

Global
~~~~~~

======  ===============  ======  ==========  ====  ==========================================
Addr    Name             Access  Reset       Vol   Fields
======  ===============  ======  ==========  ====  ==========================================
0x000   ID               RO      0x454C5401  no    block identifier
0x004   BUILD            RO      build       no    3:0 ports, 8 servo, 9 one-step, 10 RX
0x010   STATUS           W1C     0           yes   see below
0x014   INT_EN           RW      0           no    one enable per STATUS bit, 12:0
======  ===============  ======  ==========  ====  ==========================================

``BUILD`` reads 0x704 in the default build and 0x004 in the minimal build.

===  =================  ========================================================
Bit  STATUS field       Set when
===  =================  ========================================================
0    STEP_REFUSED       a step or time write was refused
1    STEP_DONE          a step completed
2    GAP                a gap record was written
3    DMA_IRQ            interrupt moderation fired
4    DMA_ERROR          the DMA channel halted on SLVERR or DECERR
5    TS_OVERFLOW        a two-step completion FIFO dropped a capture
6    TS_READY           a capture entered a two-step completion FIFO
7    PORT_TIMEOUT       a port's marker timed out
8    PORT_LOCKED        a port became locked
9    PORT_UNLOCKED      a port lost lock
10   REF_GLITCH         a reference glitch was discarded
11   REF_MISSING        a reference pulse was missing
12   SERVO_STATE        the servo changed state
===  =================  ========================================================

``irq`` is the OR over the bits of (STATUS AND INT_EN), from a register, one
cycle after the bits change. When a hardware event sets a STATUS bit in the
same cycle as a W1C write clears it, the bit stays set.

PHC
~~~

======  ===============  ======  ==========  ====  ==========================================
Addr    Name             Access  Reset       Vol   Fields
======  ===============  ======  ==========  ====  ==========================================
0x040   TIME_NS          RC      0           yes   29:0 ns. The read latches the whole time
                                                   into the read shadow.
0x044   TIME_SEC_LO      SH      0           yes   seconds 31:0 from the shadow
0x048   TIME_SEC_HI      SH      0           yes   15:0 seconds 47:32, 19:16 epoch
0x04C   TIME_FRAC        SH      0           yes   fraction from the shadow
0x050   SET_NS           RW      0           no    29:0 ns of a time write, saturated at
                                                   999,999,999
0x054   SET_SEC_LO       RW      0           no    seconds 31:0 of a time write
0x058   SET_SEC_HI       RW      0           no    15:0 seconds 47:32. The write requests the
                                                   time write.
0x060   STEP_NS          RW      0           no    29:0 ns of a step, saturated at 999,999,999
0x064   STEP_SEC_LO      RW      0           no    seconds 31:0 of a step
0x068   STEP_SEC_HI      RW      0           no    15:0 seconds 47:32 (signed). The write
                                                   requests the step.
0x070   ADDEND_FRAC      RW      0xC71C71C7  no    addend base fraction
0x074   ADDEND_INT       RW      0x2         no    7:0 addend base integer ns. The write
                                                   applies the base with ADDEND_FRAC.
0x078   FREQ_ADJ         RW      0           no    signed 2^-16 ppm. The write applies it.
0x07C   ADDEND_CUR_FRAC  RO      0xC71C71C7  yes   effective addend fraction
0x080   ADDEND_CUR_INT   RO      0x2         yes   7:0 effective addend integer ns
0x084   SLEW_OFFSET      RW      0           no    signed ns. The write starts a slew.
0x088   SLEW_RATE        RW      100         no    9:0 ppm, written values are clamped to
                                                   1..500
0x08C   PHC_STATUS       RO      0           yes   3:0 epoch, 4 step pending, 5 slew
                                                   active, 6 rate unit busy
======  ===============  ======  ==========  ====  ==========================================

The time read shadow is loaded from one register of the PHC, so a read during
a step sees the time entirely before or entirely after it. Reading
TIME_SEC_LO, TIME_SEC_HI or TIME_FRAC does not reload the shadow. Writing
ADDEND_INT also makes the PHC recompute the effective addend.

Ports
~~~~~

Port p has its block at 0x100 + 0x40 x p.

======  ===============  ======  ==========  ====  ==========================================
Offset  Name             Access  Reset       Vol   Fields
======  ===============  ======  ==========  ====  ==========================================
0x00    PORT_CTRL        RW      0           no    0 enable (stamping and log)
0x04    EGRESS_LAT       RW      0           no    14:0 egress latency, 2^-8 ns
0x08    INGRESS_LAT      RW      0           no    14:0 ingress latency, 2^-8 ns (RX builds)
0x0C    PORT_STATUS      RO      0           yes   0 acquired, 1 locked, 2 marker timeout,
                                                   3 included, 4 TX stream included,
                                                   5 RX stream included
0x10    PORT_PHASE_ERR   RO      0           yes   signed filtered error, 2^-16 ns
0x14    TS_STATUS        mixed   0           yes   4:0 fill level (RO), 8 overflow (W1C)
0x18    TS_FRAME_ID      RC      0           yes   the read pops the oldest capture into
                                                   the completion shadow and returns its
                                                   frame ID, or 0 when empty
0x1C    TS_NS            SH      0           yes   29:0 ns
0x20    TS_SEC_LO        SH      0           yes   seconds 31:0
0x24    TS_SEC_HI        SH      0           yes   15:0 seconds 47:32, 19:16 epoch,
                                                   23:20 sub-ns, 31 valid
======  ===============  ======  ==========  ====  ==========================================

EGRESS_LAT and INGRESS_LAT can be written only while PORT_CTRL.enable is 0.
A write to either while the port is enabled is ignored, because a change under
traffic would let a stream go backwards. The completion FIFO holds 4 captures.
When it is full the newest capture is dropped and TS_STATUS.overflow and
STATUS.TS_OVERFLOW are set.

Merger
~~~~~~

======  ===============  ======  ==========  ====  ==========================================
Addr    Name             Access  Reset       Vol   Fields
======  ===============  ======  ==========  ====  ==========================================
0x200   TIMEOUT_BOUND    RW      1024        no    marker timeout bound, core cycles
0x204   LOST_COUNT       RO      0           yes   lost events since reset, saturating
0x208   STREAM_INCL      RO      0           yes   bit 2p TX stream of port p, bit 2p+1 RX
======  ===============  ======  ==========  ====  ==========================================

DMA
~~~

======  ===============  ======  ==========  ====  ==========================================
Addr    Name             Access  Reset       Vol   Fields
======  ===============  ======  ==========  ====  ==========================================
0x300   DMA_CTRL         mixed   0           no    0 enable (RW), 1 restart (W1S)
0x304   DMA_STATUS       RO      0           yes   0 running, 1 halted, 3:2 error response
0x308   RING_BASE_LO     RW      0           no    31:12 base, 11:0 read 0
0x30C   RING_BASE_HI     RW      0           no    base 63:32
0x310   RING_LOG2        RW      12          no    4:0 ring size log2, written values are
                                                   clamped to 12..30
0x314   RING_RDPTR       RW      0           no    host read pointer, 2:0 read 0
0x318   RING_WRPTR       RO      0           yes   producer pointer
0x31C   WB_ADDR_LO       RW      0           no    31:2 write-back address, 1:0 read 0
0x320   WB_ADDR_HI       RW      0           no    write-back address 63:32
0x324   MOD_COUNT        RW      0           no    15:0 count in 8-byte units
0x328   MOD_TIMER        RW      0           no    timer in core cycles
0x32C   FAIL_ADDR_LO     RO      0           yes   failing burst address 31:0
0x330   FAIL_ADDR_HI     RO      0           yes   failing burst address 63:32
======  ===============  ======  ==========  ====  ==========================================

Servo
~~~~~

Present when the build has the servo. Otherwise the block reads 0.

======  ===============  ======  ==========  ====  ==========================================
Addr    Name             Access  Reset       Vol   Fields
======  ===============  ======  ==========  ====  ==========================================
0x400   SERVO_CTRL       RW      0           no    0 enable, 1 source (0 reference, 1 host)
0x404   SERVO_KP         RW      0           no    proportional gain
0x408   SERVO_KI         RW      0           no    integral gain
0x40C   SERVO_STEP_TH    RW      0           no    step threshold, ns
0x410   SERVO_CLAMP      RW      0           no    frequency clamp, 2^-16 ppm
0x414   SERVO_OFFSET     RW      0           no    host offset, signed 2^-8 ns; the write
                                                   feeds a sample
0x418   SERVO_STATE      RO      0           yes   1:0 free-run, acquire, locked, holdover
0x41C   SERVO_FREQ       RO      0           yes   frequency word in force
======  ===============  ======  ==========  ====  ==========================================

Reference I/O
~~~~~~~~~~~~~

======  ===============  ======  ==========  ====  ==========================================
Addr    Name             Access  Reset       Vol   Fields
======  ===============  ======  ==========  ====  ==========================================
0x500   REF_CTRL         RW      0           no    0 reference enable, 1 output enable
0x504   REF_PERIOD       RW      0           no    reference period, ns (10,000 to 10^9)
0x508   REF_WINDOW       RW      0           no    edge window, ns
0x50C   REF_MIN_WIDTH    RW      0           no    minimum pulse width, ns
0x510   REF_OFFSET       RO      0           yes   last reference offset, signed ns
0x520   OUT_START_NS     RW      0           no    first output edge, ns within the second
0x524   OUT_PERIOD       RW      0           no    output period, ns
0x528   OUT_WIDTH        RW      0           no    output high time, ns
======  ===============  ======  ==========  ====  ==========================================

Requests that meet
------------------

+------------------------------------------------+----------------------------------------------+
| Case                                           | Outcome                                      |
+================================================+==============================================+
| W1C write and a hardware set of one STATUS bit | the bit stays set                            |
| in the same cycle                              |                                              |
+------------------------------------------------+----------------------------------------------+
| a step or time write while a step is pending   | refused, STATUS.STEP_REFUSED, no change      |
+------------------------------------------------+----------------------------------------------+
| a time read during a step                      | the shadow holds the time entirely before or |
|                                                | entirely after the step                      |
+------------------------------------------------+----------------------------------------------+
| a decision in the SOF cycle of the next frame  | two events with the same stamp, the          |
|                                                | decision first                               |
+------------------------------------------------+----------------------------------------------+
| latency write while the port is enabled        | ignored                                      |
+------------------------------------------------+----------------------------------------------+
| TS_FRAME_ID read whose setup phase meets the   | the capture is queued behind the pop, and    |
| arrival of a capture                           | is kept even if the FIFO was full before     |
+------------------------------------------------+----------------------------------------------+
| FREQ_ADJ write while the rate unit is busy     | the newest word is applied after the current |
|                                                | computation                                  |
+------------------------------------------------+----------------------------------------------+
